module wb_rob_exc
  import wb_pkg::*;
#(
    parameter int NUM_RPT = NUM_PORTS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // the held micro-op has retired
    input logic [NUM_THREADS-1:0] i_drop,

    // accepted exception reports
    input logic   [NUM_RPT-1:0]           i_rpt_valid,
    input tid_t   [NUM_RPT-1:0]           i_rpt_tid,
    input seq_t   [NUM_RPT-1:0]           i_rpt_seq,
    input cause_t [NUM_RPT-1:0]           i_rpt_cause,
    input logic   [NUM_RPT-1:0][XLEN-1:0] i_rpt_tval,

    // oldest reported exception per thread
    output logic   [NUM_THREADS-1:0]           o_valid,
    output seq_t   [NUM_THREADS-1:0]           o_seq,
    output cause_t [NUM_THREADS-1:0]           o_cause,
    output logic   [NUM_THREADS-1:0][XLEN-1:0] o_tval
);

  logic   [NUM_THREADS-1:0]              hold_r;
  logic   [NUM_THREADS-1:0]              hold_nxt;
  seq_t   [NUM_THREADS-1:0]              seq_r;
  seq_t   [NUM_THREADS-1:0]              seq_nxt;
  cause_t [NUM_THREADS-1:0]              cause_r;
  cause_t [NUM_THREADS-1:0]              cause_nxt;
  logic   [NUM_THREADS-1:0][   XLEN-1:0] tval_r;
  logic   [NUM_THREADS-1:0][   XLEN-1:0] tval_nxt;

  logic   [    NUM_RPT-1:0][NUM_RPT-1:0] ahead;
  logic   [NUM_THREADS-1:0][NUM_RPT-1:0] win;
  logic   [NUM_THREADS-1:0]              keep;

  // report i goes ahead of report j, ties to the lower index
  always_comb begin
    for (int i = 0; i < NUM_RPT; i++) begin
      for (int j = 0; j < NUM_RPT; j++) begin
        if (i == j) begin
          ahead[i][j] = 1'b1;
        end else if (i < j) begin
          ahead[i][j] = !seq_older(i_rpt_seq[j], i_rpt_seq[i]);
        end else begin
          ahead[i][j] = seq_older(i_rpt_seq[i], i_rpt_seq[j]);
        end
      end
    end
  end

  // oldest report per thread against the held one
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      keep[t] = hold_r[t] && !i_drop[t] &&
          !(i_kill[t].valid && seq_killed(seq_r[t], i_kill[t].seq));
      for (int i = 0; i < NUM_RPT; i++) begin
        win[t][i] = i_rpt_valid[i] && (i_rpt_tid[i] == tid_t'(t)) &&
            (!keep[t] || seq_older(i_rpt_seq[i], seq_r[t]));
        for (int j = 0; j < NUM_RPT; j++) begin
          if (i_rpt_valid[j] && (i_rpt_tid[j] == tid_t'(t)) && !ahead[i][j]) begin
            win[t][i] = 1'b0;
          end
        end
      end

      hold_nxt[t]  = keep[t] || (win[t] != '0);
      seq_nxt[t]   = seq_r[t];
      cause_nxt[t] = cause_r[t];
      tval_nxt[t]  = tval_r[t];
      for (int i = 0; i < NUM_RPT; i++) begin
        if (win[t][i]) begin
          seq_nxt[t]   = i_rpt_seq[i];
          cause_nxt[t] = i_rpt_cause[i];
          tval_nxt[t]  = i_rpt_tval[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r  <= '0;
      seq_r   <= '0;
      cause_r <= '0;
      tval_r  <= '0;
    end else begin
      hold_r  <= hold_nxt;
      seq_r   <= seq_nxt;
      cause_r <= cause_nxt;
      tval_r  <= tval_nxt;
    end
  end

  assign o_valid = hold_r;
  assign o_seq   = seq_r;
  assign o_cause = cause_r;
  assign o_tval  = tval_r;

`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_chk
    a_one_winner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(win[t]));
  end
`endif

endmodule
