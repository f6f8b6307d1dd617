module wb_iq_head
  import wb_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // entry fields and entries written this cycle
    input tid_t [DEPTH-1:0] i_tid,
    input seq_t [DEPTH-1:0] i_seq,
    input logic [DEPTH-1:0] i_wr,

    input seq_t [NUM_THREADS-1:0] i_head_seq,
    input logic [NUM_THREADS-1:0] i_window_empty,

    output logic [DEPTH-1:0] o_hit
);

  logic [DEPTH-1:0] hit_r;
  logic [DEPTH-1:0] hit_nxt;

  // The compare is registered to keep the head sequence number of wb_commit off the select
  // path. A match holds until the entry issues, because the head cannot retire past it and
  // the window cannot fill while it waits.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      tid_t thread;
      thread = (NUM_THREADS > 1) ? i_tid[e] : '0;
      hit_nxt[e] = !i_wr[e] && i_window_empty[thread] && (i_seq[e] == i_head_seq[thread]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= hit_nxt;
    end
  end

  assign o_hit = hit_r;

`ifndef SYNTHESIS
  a_no_hit_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 (o_hit & $past(i_wr)) == '0)
  else $error("head match kept for an entry written last cycle");
`endif

endmodule
