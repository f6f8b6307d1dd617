module wb_ram_1r1w #(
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

  // arrays over the flow's memory limit go to a macro; smaller ones stay in flops
  localparam int MACRO_BITS = 4096;

  generate
    if (DEPTH * WIDTH > MACRO_BITS) begin : g_macro
      wb_regfile_macro #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_macro (
          .i_clk  (i_clk),
          .i_we   (i_we),
          .i_waddr(i_waddr),
          .i_wdata(i_wdata),
          .i_re   (i_re),
          .i_raddr(i_raddr),
          .o_rdata(o_rdata)
      );
    end else begin : g_flops
      logic [WIDTH-1:0] mem_r[DEPTH];
      logic [WIDTH-1:0] rdata_r;

      always_ff @(posedge i_clk) begin
        if (i_we) begin
          mem_r[i_waddr] <= i_wdata;
        end
        if (i_re) begin
          rdata_r <= mem_r[i_raddr];
        end
      end

      assign o_rdata = rdata_r;
    end
  endgenerate

endmodule
