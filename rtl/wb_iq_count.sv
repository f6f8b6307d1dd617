module wb_iq_count
  import wb_pkg::*;
#(
    parameter  int DEPTH = IQ_INT_DEPTH,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // entries held now and in the next cycle, with their threads
    input logic [DEPTH-1:0] i_valid,
    input tid_t [DEPTH-1:0] i_tid,
    input logic [DEPTH-1:0] i_valid_nxt,
    input tid_t [DEPTH-1:0] i_tid_nxt,

    output logic [NUM_THREADS-1:0][CNT_W-1:0] o_thread_cnt
);

  logic [NUM_THREADS-1:0][DEPTH-1:0] mine_nxt;
  logic [NUM_THREADS-1:0][CNT_W-1:0] thread_cnt_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < DEPTH; e++) begin
        mine_nxt[t][e] = i_valid_nxt[e] && (i_tid_nxt[e] == tid_t'(t));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thread_cnt_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        thread_cnt_r[t] <= CNT_W'($countones(mine_nxt[t]));
      end
    end
  end

  assign o_thread_cnt = thread_cnt_r;

`ifndef SYNTHESIS
  logic [NUM_THREADS-1:0][CNT_W-1:0] thread_cnt_chk;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [DEPTH-1:0] mine;
      for (int e = 0; e < DEPTH; e++) begin
        mine[e] = i_valid[e] && (i_tid[e] == tid_t'(t));
      end
      thread_cnt_chk[t] = CNT_W'($countones(mine));
    end
  end

  a_thread_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) thread_cnt_r == thread_cnt_chk)
  else $error("thread count does not match the valid bits");
`endif

endmodule
