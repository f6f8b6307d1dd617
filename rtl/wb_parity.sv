module wb_parity #(
    parameter int WIDTH = 8
) (
    input  logic [WIDTH-1:0] i_data,
    output logic             o_parity
);

  // even parity, the stored bit makes the word plus parity even
  assign o_parity = ^i_data;

endmodule
