module wb_parity_chk #(
    parameter int WIDTH = 8
) (
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_parity,
    output logic             o_err
);

  assign o_err = (^i_data) ^ i_parity;

endmodule
