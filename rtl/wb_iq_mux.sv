module wb_iq_mux #(
    parameter int DEPTH = 24,
    parameter int WIDTH = 8
) (
    input  logic [DEPTH-1:0]            i_sel,
    input  logic [DEPTH-1:0][WIDTH-1:0] i_data,
    output logic [WIDTH-1:0]            o_data
);

  // one-hot select as an and-or tree per bit
  always_comb begin
    logic [DEPTH-1:0] column;
    for (int b = 0; b < WIDTH; b++) begin
      for (int e = 0; e < DEPTH; e++) begin
        column[e] = i_sel[e] & i_data[e][b];
      end
      o_data[b] = |column;
    end
  end

endmodule
