module wb_rob_exc
  import wb_pkg::*;
#(
    parameter int NUM_RPT       = NUM_PORTS + 1,
    parameter bit LAST_YOUNGEST = 1'b0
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
    output logic   [NUM_THREADS-1:0][XLEN-1:0] o_tval,

    // the record failed its parity check and is dropped
    output logic [NUM_THREADS-1:0] o_bad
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
  logic   [NUM_THREADS-1:0]              par_r;
  logic   [NUM_THREADS-1:0]              par_nxt;
  logic   [NUM_THREADS-1:0]              bad;

  // record parity, checked in every cycle because the head compares the record in every cycle
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      bad[t] = ^{hold_r[t], seq_r[t], cause_r[t], par_r[t]};
    end
  end

  // report i goes ahead of report j, ties to the lower index
  // the last report may be the row written in this cycle, which is younger than every
  // report and every held exception of its thread, so it needs no compare
  always_comb begin
    for (int i = 0; i < NUM_RPT; i++) begin
      for (int j = 0; j < NUM_RPT; j++) begin
        if (i == j) begin
          ahead[i][j] = 1'b1;
        end else if (LAST_YOUNGEST && (j == NUM_RPT - 1)) begin
          ahead[i][j] = 1'b1;
        end else if (LAST_YOUNGEST && (i == NUM_RPT - 1)) begin
          ahead[i][j] = 1'b0;
        end else if (i < j) begin
          ahead[i][j] = !seq_older(i_rpt_seq[j], i_rpt_seq[i]);
        end else begin
          ahead[i][j] = seq_older(i_rpt_seq[i], i_rpt_seq[j]);
        end
      end
    end
  end

  function automatic logic rpt_thread(tid_t tid, tid_t t);
    return (NUM_THREADS == 1) || (tid == t);
  endfunction

  // oldest report per thread against the held one
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      keep[t] = hold_r[t] && !i_drop[t] && !bad[t] &&
          !(i_kill[t].valid && seq_killed(seq_r[t], i_kill[t].seq));
      for (int i = 0; i < NUM_RPT; i++) begin
        win[t][i] = i_rpt_valid[i] && rpt_thread(i_rpt_tid[i], tid_t'(t));
        if (LAST_YOUNGEST && (i == NUM_RPT - 1)) begin
          win[t][i] &= !keep[t];
        end else begin
          win[t][i] &= !keep[t] || seq_older(i_rpt_seq[i], seq_r[t]);
        end
        for (int j = 0; j < NUM_RPT; j++) begin
          if (i_rpt_valid[j] && rpt_thread(i_rpt_tid[j], tid_t'(t)) && !ahead[i][j]) begin
            win[t][i] = 1'b0;
          end
        end
      end

      // at most one report wins, so the new record is an OR of the winner's fields
      hold_nxt[t]  = keep[t] || (win[t] != '0);
      seq_nxt[t]   = (win[t] == '0) ? seq_r[t] : '0;
      cause_nxt[t] = (win[t] == '0) ? cause_r[t] : '0;
      tval_nxt[t]  = (win[t] == '0) ? tval_r[t] : '0;
      for (int i = 0; i < NUM_RPT; i++) begin
        seq_nxt[t] |= win[t][i] ? i_rpt_seq[i] : '0;
        cause_nxt[t] |= win[t][i] ? i_rpt_cause[i] : '0;
        tval_nxt[t] |= win[t][i] ? i_rpt_tval[i] : '0;
      end

      // a record that fails its check is dropped, so the next record starts clean
      par_nxt[t] = ^{hold_nxt[t], seq_nxt[t], cause_nxt[t]};
    end
  end

  // The record is reset whole, so its parity holds from the first cycle. The trap value
  // leaves the unit in every cycle anyway.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r  <= '0;
      seq_r   <= '0;
      cause_r <= '0;
      tval_r  <= '0;
      par_r   <= '0;
    end else begin
      hold_r  <= hold_nxt;
      seq_r   <= seq_nxt;
      cause_r <= cause_nxt;
      tval_r  <= tval_nxt;
      par_r   <= par_nxt;
    end
  end

  assign o_valid = hold_r;
  assign o_seq   = seq_r;
  assign o_cause = cause_r;
  assign o_tval  = tval_r;
  assign o_bad   = bad;

`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_chk
    a_one_winner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(win[t]));
  end
`endif

endmodule
