module wb_ram_1r1w #(
    parameter  int DEPTH      = 64,
    parameter  int WIDTH      = 64,
    parameter  int MACRO_BITS = 4096,
    localparam int ADDR_W     = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // arrays over the threshold go to a macro and smaller ones stay in flops. The default is
  // the flow's memory limit, and an instance lowers it where a macro saves cells.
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
      logic [WIDTH-1:0] mem_r    [DEPTH];
      logic [WIDTH-1:0] rdata_r;
      logic [DEPTH-1:0] row_we;
      logic             read_clk;

      // write decoder
      always_comb begin
        row_we = '0;
        row_we[i_waddr] = i_we;
      end

      // a clock gate per row instead of a hold mux per bit, because ASAP7 has no enable flop
      for (genvar r = 0; r < DEPTH; r++) begin : g_row
        logic             row_clk;
        logic [WIDTH-1:0] row_r;

        wb_clk_gate u_gate (
            .i_clk    (i_clk),
            .i_en     (row_we[r]),
            .i_test_en(1'b0),
            .o_gclk   (row_clk)
        );

        always_ff @(posedge row_clk) begin
          row_r <= i_wdata;
        end

        assign mem_r[r] = row_r;
      end

      // read port
      wb_clk_gate u_gate (
          .i_clk    (i_clk),
          .i_en     (i_re),
          .i_test_en(1'b0),
          .o_gclk   (read_clk)
      );

      always_ff @(posedge read_clk) begin
        rdata_r <= mem_r[i_raddr];
      end

      assign o_rdata = rdata_r;

`ifndef SYNTHESIS
      // one row per write
      a_one_row_written :
      assert property (@(posedge i_clk) $onehot0(row_we));
`endif
    end
  endgenerate

endmodule
