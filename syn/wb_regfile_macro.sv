// synthesis body of rtl/wb_regfile_macro.sv
module wb_regfile_macro #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // shallowest asap7 regfile that holds every row, tiled across the width
  localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : 64;
  localparam int MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0] waddr;
  logic [MACRO_ADDR_W-1:0] raddr;
  logic [    PADDED_W-1:0] wdata;
  logic [    PADDED_W-1:0] rdata;

  assign waddr   = MACRO_ADDR_W'(i_waddr);
  assign raddr   = MACRO_ADDR_W'(i_raddr);
  assign wdata   = PADDED_W'(i_wdata);
  assign o_rdata = rdata[WIDTH-1:0];

  for (genvar c = 0; c < COLUMNS; c++) begin : g_column
    logic [MACRO_WIDTH-1:0] column_wdata;
    logic [MACRO_WIDTH-1:0] column_rdata;

    assign column_wdata = wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
    assign rdata[c*MACRO_WIDTH+:MACRO_WIDTH] = column_rdata;

    if (MACRO_DEPTH == 32) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .wen_in   (i_we),
          .raddr_in (raddr),
          .waddr_in (waddr),
          .wdata_in (column_wdata),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rdata_out(column_rdata)
      );
    end else begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .wen_in   (i_we),
          .raddr_in (raddr),
          .waddr_in (waddr),
          .wdata_in (column_wdata),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rdata_out(column_rdata)
      );
    end
  end

  if (DEPTH > 64) begin : g_too_deep
    $error("no asap7 regfile macro is %0d rows deep", DEPTH);
  end

endmodule
