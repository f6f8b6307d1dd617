// Functional models of the PDK's 1R1W register-file macros, with the behaviour that
// rtl/wb_regfile_macro.sv gives the RTL: a read of the row written at the same edge returns
// the old data, and the write mask is not used because the wrapper ties it high.
module fakeregfile_32x46 (
    output reg [45:0] rdata_out,
    input      [ 4:0] raddr_in,
    input             ren_in,
    input      [45:0] wdata_in,
    input      [ 4:0] waddr_in,
    input             wen_in,
    input      [45:0] wmask_in,
    input             rclk,
    input             wclk
);

  reg [45:0] mem[0:31];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= wdata_in;
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule

module fakeregfile_64x64 (
    output reg [63:0] rdata_out,
    input      [ 5:0] raddr_in,
    input             ren_in,
    input      [63:0] wdata_in,
    input      [ 5:0] waddr_in,
    input             wen_in,
    input      [63:0] wmask_in,
    input             rclk,
    input             wclk
);

  reg [63:0] mem[0:63];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= wdata_in;
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
