// Functional model of the PDK's integrated clock gate for the netlist image. The Liberty file
// gives the cell as a state table, which yosys does not read, so the latch is written here.
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable;

  always @(CLK or ENA or SE) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule
