module wb_iq_par_report #(
    parameter  int DEPTH   = 24,
    parameter  int NUM_SEL = 2,
    localparam int IDX_W   = $clog2(DEPTH),
    localparam int PORT_W  = $clog2(NUM_SEL)
) (
    input logic i_clk,
    input logic i_rst_n,

    // parity result of each port's payload read, with the entry read
    input logic [NUM_SEL-1:0]            i_err,
    input logic [NUM_SEL-1:0][IDX_W-1:0] i_index,

    // registered report, index is {port, entry}, the lowest failing port wins
    output logic                    o_err,
    output logic [PORT_W+IDX_W-1:0] o_index
);

  logic                    err_r;
  logic [PORT_W+IDX_W-1:0] index_r;
  logic [PORT_W+IDX_W-1:0] index_nxt;

  always_comb begin
    index_nxt = '0;
    for (int p = NUM_SEL - 1; p >= 0; p--) begin
      if (i_err[p]) begin
        index_nxt = {PORT_W'(p), i_index[p]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r   <= 1'b0;
      index_r <= '0;
    end else begin
      err_r   <= |i_err;
      index_r <= index_nxt;
    end
  end

  assign o_err   = err_r;
  assign o_index = index_r;

`ifndef SYNTHESIS
  a_report_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_err != '0) |=> o_err)
  else $error("failed parity check not reported");

  a_report_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_err == '0) |=> !o_err)
  else $error("parity report without a failed check");

  a_report_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_err[0] |=> (o_index[IDX_W-1:0] == $past(
      i_index[0]
  )) && (o_index[PORT_W+IDX_W-1:IDX_W] == '0))
  else $error("parity report does not name the lowest failing port");
`endif

endmodule
