module wb_clk_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  // latch-based integrated clock gate; synthesis maps it to the PDK cell
  logic en_latch;

  always_latch begin
    if (!i_clk) begin
      en_latch = i_en | i_test_en;
    end
  end

  assign o_gclk = i_clk & en_latch;

endmodule
