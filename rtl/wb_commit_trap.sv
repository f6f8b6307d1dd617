module wb_commit_trap
  import wb_pkg::*;
#(
    parameter int NUM_HEAD_PORTS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,
    input logic   [NUM_THREADS-1:0] i_retire_block,
    input logic   [NUM_THREADS-1:0] i_ckstop,
    input logic   [NUM_THREADS-1:0] i_rb_start,

    // head row, decoded by retire
    input rob_row_t [NUM_THREADS-1:0]               i_head_row,
    input rob_rd_t  [NUM_THREADS-1:0][RETIRE_W-1:0] i_head,
    input logic     [NUM_THREADS-1:0][RETIRE_W-1:0] i_lane_live,
    input logic     [NUM_THREADS-1:0][RETIRE_W-1:0] i_lane_clean,
    input logic     [NUM_THREADS-1:0]               i_head_live,
    input logic     [NUM_THREADS-1:0]               i_head_any,
    input logic     [NUM_THREADS-1:0][RETIRE_W-1:0] i_head_inst,
    input logic     [NUM_THREADS-1:0]               i_inst_nonretry,
    input logic     [NUM_THREADS-1:0][  LANE_W-1:0] i_first_lane,
    input rob_rd_t  [NUM_THREADS-1:0]               i_first_uop,
    input logic     [NUM_THREADS-1:0]               i_first_killed,
    input logic     [NUM_THREADS-1:0][    XLEN-1:0] i_tval,
    input logic     [NUM_THREADS-1:0]               i_retired,
    input logic     [NUM_THREADS-1:0]               i_window_empty,
    input seq_t     [NUM_THREADS-1:0]               i_harden,

    // packets of the ports that can carry an execute-at-head micro-op
    input  logic     [NUM_HEAD_PORTS-1:0] i_iss_valid,
    input  tid_t     [NUM_HEAD_PORTS-1:0] i_iss_tid,
    input  rob_idx_t [NUM_HEAD_PORTS-1:0] i_iss_rob,
    output logic     [   NUM_THREADS-1:0] o_head_stop,

    // lanes kept for the ordering-violation check
    output logic [NUM_THREADS-1:0][RETIRE_W-1:0] o_nr_seen,

    // head flushes, retry and escalation
    input  logic         [NUM_THREADS-1:0] i_head_flush,
    input  kill_reason_e [NUM_THREADS-1:0] i_head_flush_reason,
    input  logic         [NUM_THREADS-1:0] i_flush_taken,
    input  logic         [     HANG_W-1:0] i_hang_limit,
    output logic         [NUM_THREADS-1:0] o_evt_hang,
    output logic         [NUM_THREADS-1:0] o_hang,
    output logic         [NUM_THREADS-1:0] o_hang_second,
    output logic         [NUM_THREADS-1:0] o_flush_pend,
    output logic         [NUM_THREADS-1:0] o_rollback_nr,
    output logic         [NUM_THREADS-1:0] o_head_err_nonretry,
    output logic         [NUM_THREADS-1:0] o_head_err_taken,
    output logic         [NUM_THREADS-1:0] o_evt_retry,
    input  retry_state_e [NUM_THREADS-1:0] i_retry_state,
    output logic         [NUM_THREADS-1:0] o_esc_req,
    output seq_t         [NUM_THREADS-1:0] o_esc_seq,
    output logic         [NUM_THREADS-1:0] o_mcheck_req,
    output err_rpt_t                       o_err,

    // flush requests to wb_recover
    output logic         [NUM_THREADS-1:0] o_flush_req,
    output seq_t         [NUM_THREADS-1:0] o_flush_seq,
    output kill_reason_e [NUM_THREADS-1:0] o_flush_reason,
    output logic         [NUM_THREADS-1:0] o_trap_cand,
    output tid_t                           o_trap_cand_tid,

    // interrupts and trap hand-off
    input  logic   [NUM_THREADS-1:0] i_irq,
    input  cause_t [NUM_THREADS-1:0] i_irq_cause,
    input  logic   [NUM_THREADS-1:0] i_mcheck_kill,
    input  vaddr_t [NUM_THREADS-1:0] i_mcheck_pc,
    input  vaddr_t [   RENAME_W-1:0] i_pc_rd,
    output logic   [NUM_THREADS-1:0] o_trap_valid,
    output trap_t  [NUM_THREADS-1:0] o_trap,
    output logic   [NUM_THREADS-1:0] o_refetch,
    output vaddr_t                   o_refetch_pc
);

  // exceptions and interrupts at the head
  logic         [NUM_THREADS-1:0]               exc_take;
  cause_t       [NUM_THREADS-1:0]               exc_cause;
  logic         [NUM_THREADS-1:0]               irq_take;
  logic         [NUM_THREADS-1:0]               trap_ready;
  logic                                         trap_any;
  tid_t                                         trap_tid;
  tid_t                                         trap_last_r;
  logic         [NUM_THREADS-1:0]               trap_next;
  logic         [NUM_THREADS-1:0]               trap_cand_r;
  tid_t                                         trap_cand_tid_r;
  logic         [NUM_THREADS-1:0]               flush_hold_r;
  logic         [NUM_THREADS-1:0]               flush_taken_r;
  kill_reason_e [NUM_THREADS-1:0]               flush_reason;

  // result errors, parity and pending head flushes
  logic         [NUM_THREADS-1:0]               head_err;
  logic         [NUM_THREADS-1:0]               head_err_nr;
  logic         [NUM_THREADS-1:0]               head_par;
  logic         [NUM_THREADS-1:0]               head_par_nr;
  logic         [NUM_THREADS-1:0]               row_nonretry;
  logic         [NUM_THREADS-1:0]               err_act;
  logic         [NUM_THREADS-1:0]               retry;
  logic         [NUM_THREADS-1:0]               escalate;
  logic         [NUM_THREADS-1:0]               retry_mcheck;
  logic         [NUM_THREADS-1:0]               err_flush;
  logic         [NUM_THREADS-1:0]               nr_wait;
  logic         [NUM_THREADS-1:0]               nr_exc;
  logic         [NUM_THREADS-1:0]               nr_iss_hit;
  logic         [NUM_THREADS-1:0]               nr_issued;
  logic         [NUM_THREADS-1:0]               nr_rollback;
  logic         [NUM_THREADS-1:0]               head_check;
  logic         [NUM_THREADS-1:0][RETIRE_W-1:0] nr_lane;
  logic         [NUM_THREADS-1:0][RETIRE_W-1:0] pkt_lanes;
  logic         [NUM_THREADS-1:0][RETIRE_W-1:0] pkt_keep;
  logic         [NUM_THREADS-1:0][RETIRE_W-1:0] seen_r;
  rob_row_t     [NUM_THREADS-1:0]               seen_row_r;
  logic         [NUM_THREADS-1:0]               head_stop;
  logic         [NUM_THREADS-1:0][         2:0] head_stop_age_r;
  logic         [NUM_THREADS-1:0]               nr_quiet;
  logic         [NUM_THREADS-1:0]               rebuild_act;
  logic         [NUM_THREADS-1:0]               flush_pend_r;
  kill_reason_e [NUM_THREADS-1:0]               flush_pend_reason_r;
  logic         [NUM_THREADS-1:0]               flush_pend_rb_r;
  logic                                         pend_refetch_r;
  err_rpt_t                                     err_r;

  // head hang
  logic         [NUM_THREADS-1:0][  HANG_W-1:0] hang_count_r;
  logic         [NUM_THREADS-1:0]               hang_count_en;
  logic         [NUM_THREADS-1:0]               hang;
  logic         [NUM_THREADS-1:0]               hang_again_r;
  logic         [NUM_THREADS-1:0]               hang_flush;
  logic         [NUM_THREADS-1:0]               hang_mcheck;

  // trap hand-off, one cycle after the request
  logic                                         trap_pend_r;
  tid_t                                         trap_tid_r;
  seq_t                                         trap_seq_r;
  trap_kind_e                                   trap_kind_r;
  cause_t                                       trap_cause_r;
  logic         [       XLEN-1:0]               trap_tval_r;
  logic         [     LANE_W-1:0]               trap_lane_r;

  // The instruction ends of a bad entry cannot be trusted, but its non-retryable bit has a
  // checked copy, so a bad entry in a head row that holds a non-retryable micro-op is a
  // machine check.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      row_nonretry[t] = 1'b0;
      for (int l = 0; l < RETIRE_W; l++) begin
        row_nonretry[t] |= i_lane_live[t][l] && i_head[t][l].nonretry;
      end
    end
  end

  // Exception and errors in the head instruction. A result error or a bad entry anywhere in
  // an instruction that holds a non-retryable micro-op is a machine check, because its access
  // may already be performed.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic prior_clean;

      exc_take[t]  = 1'b0;
      exc_cause[t] = i_first_uop[t].cause;
      head_err[t]  = 1'b0;
      head_par[t]  = 1'b0;
      prior_clean  = 1'b1;
      for (int l = 0; l < RETIRE_W; l++) begin
        if (i_head_inst[t][l] && i_lane_live[t][l] && i_head[t][l].done &&
            i_head[t][l].res_err) begin
          head_err[t] = 1'b1;
        end
        if (i_head_inst[t][l] && i_lane_live[t][l] && i_head[t][l].par_err) begin
          head_par[t] = 1'b1;
        end
        if (i_head_inst[t][l] && prior_clean && !exc_take[t] && i_lane_live[t][l] &&
            i_head[t][l].done && i_head[t][l].exc) begin
          exc_take[t]  = 1'b1;
          exc_cause[t] = i_head[t][l].cause;
        end
        prior_clean = prior_clean && (!i_head_inst[t][l] || i_lane_clean[t][l]);
      end
      head_err_nr[t] = head_err[t] && i_inst_nonretry[t];
      head_par_nr[t] = head_par[t] && (i_inst_nonretry[t] || row_nonretry[t]);

      // action of the retry state for a result error
      retry_mcheck[t] = head_err_nr[t] || (i_retry_state[t] == RS_ESCALATED);
      retry[t] = !retry_mcheck[t] && (i_retry_state[t] == RS_NONE);
      escalate[t] = !retry_mcheck[t] && (i_retry_state[t] == RS_RETRIED);

      // an instruction whose non-retryable micro-op has issued takes its own exception first
      exc_take[t] = exc_take[t] && i_head_live[t] && !i_first_killed[t];
      irq_take[t] = i_irq[t] && i_head_live[t] && !i_first_killed[t] &&
          (!i_inst_nonretry[t] || nr_quiet[t] || (exc_take[t] && !nr_issued[t]));
    end
  end

  // Packets that may perform an access. Only a packet of a lane already non-retryable, with the
  // window empty, can do so, because the first issue of an MMIO load is never performed. The
  // head lanes are not shown while a walk or an ordering-violation lookup holds the row read,
  // and a packet selected before can leave then, so such a packet counts for every lane it
  // names and is matched with the non-retryable lanes once they are shown.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int l = 0; l < RETIRE_W; l++) begin
        nr_lane[t][l] = i_head_inst[t][l] && i_head[t][l].nonretry;
      end
      pkt_lanes[t] = '0;
      for (int p = 0; p < NUM_HEAD_PORTS; p++) begin
        if (i_iss_valid[p] && (i_iss_tid[p] == tid_t'(t)) &&
            (i_iss_rob[p][ROB_IDX_W-1:LANE_W] == i_head_row[t])) begin
          pkt_lanes[t][i_iss_rob[p][LANE_W-1:0]] = 1'b1;
        end
      end
      pkt_keep[t]   = !i_window_empty[t] ? '0 : i_head_any[t] ? nr_lane[t] : '1;
      nr_iss_hit[t] = (pkt_lanes[t] & nr_lane[t]) != '0;
      nr_issued[t]  = (seen_r[t] & nr_lane[t]) != '0;
    end
  end

  // The kept lanes are also dropped when the head moves to another row, because a kill that
  // empties the row while it is hidden is not seen as a kill of the head.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
      seen_row_r <= '0;
      head_stop_age_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        seen_r[t] <= (i_retired[t] || i_first_killed[t]) ? '0 :
            (((i_head_row[t] == seen_row_r[t]) ? seen_r[t] : '0) | (pkt_lanes[t] & pkt_keep[t]));
        seen_row_r[t] <= i_head_row[t];
        head_stop_age_r[t] <= {head_stop_age_r[t][1:0] & {2{head_stop[t]}}, head_stop[t]};
      end
    end
  end

  assign o_nr_seen = seen_r;

  // A pending head flush or interrupt takes the head match away from the schedulers. An
  // unissued non-retryable head is flushed or interrupted only when the stop was also up in
  // each of the three cycles before, because a packet leaves two cycles after its select. No
  // packet of the head can leave from then on, and every earlier one is among the kept lanes.
  // The kill comes a cycle after the request.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_stop[t] = (flush_pend_r[t] || i_irq[t]) && !nr_issued[t];
      nr_quiet[t]  = head_stop_age_r[t][2] && head_stop[t];
    end
  end

  assign o_head_stop = head_stop;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      // a non-retryable micro-op can have issued only with the window empty, and the window
      // cannot fill while its instruction is the head
      nr_wait[t] = i_inst_nonretry[t] && !head_par[t] && i_window_empty[t] && !nr_quiet[t];

      // An exception in an instruction that holds a non-retryable micro-op is taken as a trap
      // also under a pending head flush, which the trap ends. A rebuild would refetch an
      // access that may already be performed.
      nr_exc[t] = i_inst_nonretry[t] && exc_take[t];

      // A rollback of both threads that meets an issued non-retryable micro-op is a machine
      // check ahead of any trap or retire of its instruction, because the error may lie in a
      // result of that instruction, which nothing can compute again.
      nr_rollback[t] = flush_pend_rb_r[t] && nr_issued[t];
      head_check[t] = i_head_live[t] && !i_first_killed[t] && !i_retire_block[t] && !i_ckstop[t];

      // a result error is retried or escalated, a bad entry or a bad map is
      // rebuilt; neither waits for the window, but a rebuild lets a
      // non-retryable micro-op that has issued retire first
      err_act[t] = head_err[t] && i_head_live[t] && !i_first_killed[t] && !i_retire_block[t] &&
          !flush_hold_r[t] && !i_ckstop[t];
      err_flush[t] = err_act[t] && (retry[t] || (escalate[t] && i_window_empty[t]));
      rebuild_act[t] = !head_err[t] && (head_par[t] || flush_pend_r[t]) && !head_par_nr[t] &&
          !nr_wait[t] && !nr_exc[t] && i_head_live[t] && !i_first_killed[t] &&
          !i_retire_block[t] && !flush_hold_r[t] && !i_ckstop[t];
      trap_ready[t] = ((exc_take[t] || irq_take[t]) && !head_err[t] && !head_par[t] &&
          (!flush_pend_r[t] || (nr_exc[t] && !nr_rollback[t])) && i_window_empty[t] &&
          !i_retire_block[t] && !flush_hold_r[t] && !i_ckstop[t]) || err_flush[t] ||
          rebuild_act[t];

      if (err_flush[t]) begin
        flush_reason[t] = retry[t] ? KR_RETRY : KR_ROLLBACK;
      end else if (rebuild_act[t]) begin
        flush_reason[t] = head_par[t] ? KR_REBUILD : flush_pend_reason_r[t];
      end else if (irq_take[t]) begin
        flush_reason[t] = KR_INTERRUPT;
      end else begin
        flush_reason[t] = KR_EXCEPTION;
      end
    end
  end

  // retry unit and escalation
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_head_err_nonretry[t] = head_err_nr[t];
      o_esc_req[t] = err_act[t] && escalate[t] && !i_window_empty[t];
      o_esc_seq[t] = i_harden[t] + 1'b1;
      o_mcheck_req[t] = (err_act[t] && retry_mcheck[t]) || hang_mcheck[t] ||
          ((head_par_nr[t] || nr_rollback[t]) && head_check[t]);
      o_head_err_taken[t] = (o_flush_req[t] && err_flush[t]) || o_esc_req[t];
      o_evt_retry[t] = o_flush_req[t] && err_flush[t] && retry[t];
    end
  end

  // a thread that can trap is registered as the candidate first, so the
  // candidate flop rather than the exception logic steals the pc read port
  // from retire; the request follows in the next cycle if still ready
  assign trap_tid = trap_cand_tid_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_flush_req[t] = trap_cand_r[t] && trap_ready[t];
      o_flush_seq[t] = i_first_uop[t].seq;
      o_flush_reason[t] = flush_reason[t];
      trap_next[t] = trap_ready[t] && !o_flush_req[t];
    end
  end

  assign trap_any = |o_flush_req;

  // head hang, off at a zero limit
  // The hang comes from the count alone and stops retire itself, because the
  // machine check of a second hang holds H, which reaches the room check of
  // retire and would close a loop through the retire decision.
  // The head lanes are taken without the kill compare, which the kill flag replaces, so the
  // hang stays off the kill path into retire.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic expired;
      expired = (i_hang_limit != '0) && (hang_count_r[t] >= i_hang_limit);
      hang[t] = i_head_any[t] && !i_kill[t].valid && !i_retire_block[t] && !i_ckstop[t] && expired;
      hang_count_en[t] = i_head_any[t] && !i_retired[t] && !i_kill[t].valid &&
          !i_retire_block[t] && !i_ckstop[t];
      hang_flush[t] = hang[t] && !hang_again_r[t];
      hang_mcheck[t] = hang[t] && hang_again_r[t];
      o_hang_second[t] = hang_again_r[t] && expired;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hang_count_r <= '0;
      hang_again_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!hang_count_en[t] || hang[t]) begin
          hang_count_r[t] <= '0;
        end else begin
          hang_count_r[t] <= hang_count_r[t] + 1'b1;
        end
        if (i_retired[t] || i_rb_start[t] || i_ckstop[t]) begin
          hang_again_r[t] <= 1'b0;
        end else if (hang_flush[t]) begin
          hang_again_r[t] <= 1'b1;
        end
      end
    end
  end

  assign o_evt_hang = hang_flush;
  assign o_hang = hang;

  // candidate and pending flush state
  // The taken flag of wb_recover clears the pending flush a cycle late, which keeps the
  // request loop through wb_recover out of this register. The flush hold blocks a second
  // request in that cycle, and a new head flush in it still wins.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trap_last_r <= '0;
      flush_hold_r <= '0;
      flush_taken_r <= '0;
      trap_cand_r <= '0;
      trap_cand_tid_r <= '0;
      flush_pend_r <= '0;
      flush_pend_reason_r <= {NUM_THREADS{KR_REBUILD}};
      flush_pend_rb_r <= '0;
    end else begin
      if (trap_any) begin
        trap_last_r <= trap_tid;
      end
      flush_hold_r  <= o_flush_req;
      flush_taken_r <= i_flush_taken;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_rb_start[t] || i_ckstop[t]) begin
          flush_pend_r[t] <= 1'b0;
          flush_pend_rb_r[t] <= 1'b0;
        end else if (i_head_flush[t] || hang_flush[t]) begin
          flush_pend_r[t] <= 1'b1;
          flush_pend_reason_r[t] <= i_head_flush[t] ? i_head_flush_reason[t] : KR_REBUILD;
          flush_pend_rb_r[t] <= (flush_pend_rb_r[t] && !flush_taken_r[t]) ||
              (i_head_flush[t] && (i_head_flush_reason[t] == KR_ROLLBACK));
        end else if (flush_taken_r[t]) begin
          flush_pend_r[t] <= 1'b0;
          flush_pend_rb_r[t] <= 1'b0;
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        trap_cand_r[t] <= (|trap_next) && (rr_pick(trap_next, trap_last_r) == tid_t'(t));
      end
      trap_cand_tid_r <= rr_pick(trap_next, trap_last_r);
    end
  end

  assign o_flush_pend = flush_pend_r;
  assign o_rollback_nr = nr_rollback;
  assign o_trap_cand = trap_cand_r;
  assign o_trap_cand_tid = trap_cand_tid_r;

  // trap hand-off
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trap_pend_r <= 1'b0;
    end else begin
      trap_pend_r <= trap_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_refetch_r <= 1'b0;
    end else if (trap_any) begin
      pend_refetch_r <= err_flush[trap_tid] || rebuild_act[trap_tid];
    end
  end

  always_ff @(posedge i_clk) begin
    if (trap_any) begin
      trap_tid_r  <= trap_tid;
      trap_seq_r  <= i_first_uop[trap_tid].seq;
      trap_lane_r <= i_first_lane[trap_tid];
      if (irq_take[trap_tid]) begin
        trap_kind_r  <= TK_INTERRUPT;
        trap_cause_r <= i_irq_cause[trap_tid];
        trap_tval_r  <= '0;
      end else begin
        trap_kind_r  <= TK_EXCEPTION;
        trap_cause_r <= exc_cause[trap_tid];
        trap_tval_r  <= i_tval[trap_tid];
      end
    end
  end

  // the trap leaves only with the kill that wb_recover made of the request; a
  // head flush for retry or rebuild hands its pc back for the refetch instead
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic pend_hit;
      pend_hit = trap_pend_r && (trap_tid_r == tid_t'(t)) && i_kill[t].valid &&
          !i_kill[t].keep_rows && (i_kill[t].seq == trap_seq_r) && !i_mcheck_kill[t];
      o_refetch[t] = pend_hit && pend_refetch_r;
      o_trap_valid[t] = (pend_hit && !pend_refetch_r) || i_mcheck_kill[t];
      if (i_mcheck_kill[t]) begin
        o_trap[t].kind  = TK_MCHECK;
        o_trap[t].cause = CAUSE_MCHECK;
        o_trap[t].pc    = i_mcheck_pc[t];
        o_trap[t].tval  = '0;
      end else begin
        o_trap[t].kind  = trap_kind_r;
        o_trap[t].cause = trap_cause_r;
        o_trap[t].pc    = i_pc_rd[trap_lane_r];
        o_trap[t].tval  = trap_tval_r;
      end
    end
  end

  assign o_refetch_pc = i_pc_rd[trap_lane_r];

  // result error or bad entry on a non-retryable micro-op, a rollback that meets one, or a
  // second hang
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= '0;
      for (int t = NUM_THREADS - 1; t >= 0; t--) begin
        if (o_mcheck_req[t]) begin
          err_r.valid <= 1'b1;
          if (hang_mcheck[t]) begin
            err_r.src <= ES_HANG;
          end else if (head_err[t]) begin
            err_r.src <= ES_RESULT;
          end else if (head_par[t]) begin
            err_r.src <= ES_ROB;
          end else begin
            err_r.src <= ES_ROLLBACK_NR;
          end
          err_r.index <= 8'({i_head_row[t], i_first_lane[t]});
          err_r.tid_known <= 1'b1;
          err_r.tid <= tid_t'(t);
        end
      end
    end
  end

  assign o_err = err_r;

`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert
    a_rebuild_spares_nonretry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_flush_req[t] && rebuild_act[t] && i_inst_nonretry[t] |-> !nr_issued[t] &&
        !nr_iss_hit[t]);

    // only a machine check or the exception trap of the instruction itself
    a_issued_nonretry_not_killed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        nr_issued[t] && i_first_killed[t] |->
        i_mcheck_kill[t] || (o_trap_valid[t] && (o_trap[t].kind == TK_EXCEPTION)));

    for (genvar p = 0; p < NUM_HEAD_PORTS; p++) begin : g_port
      logic [LANE_W-1:0] lane;
      logic nr_packet;
      logic older_done;

      always_comb begin
        lane = i_iss_rob[p][LANE_W-1:0];
        nr_packet = i_iss_valid[p] && (i_iss_tid[p] == tid_t'(t)) &&
            (i_iss_rob[p][ROB_IDX_W-1:LANE_W] == i_head_row[t]) && nr_lane[t][lane];
        older_done = 1'b1;
        for (int l = 0; l < RETIRE_W; l++) begin
          if (i_head_inst[t][l] && (LANE_W'(l) < lane)) begin
            older_done &= i_head[t][l].done && !i_head[t][l].exc;
          end
        end
      end

      // A late error report can mark an older lane after the registered head match, so a
      // result error is left out. Such an instruction ends in a machine check.
      a_nonretry_issue_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          nr_packet |-> older_done && i_window_empty[t]);
    end

    a_rollback_mark_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flush_pend_rb_r[t] |-> flush_pend_r[t]);

    a_rollback_nr_no_retire :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) nr_rollback[t] |-> !i_retired[t]);

    a_head_stop_drains :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_stop[t] [* 4] |-> !nr_iss_hit[t]);

    a_issued_needs_empty_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) nr_iss_hit[t] |-> i_window_empty[t]);

    a_trap_window_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_trap_valid[t] && !i_mcheck_kill[t] |-> i_window_empty[t]);

    a_ckstop_no_refetch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ckstop[t] |-> !o_refetch[t]);

    a_ckstop_no_trap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ckstop[t] |=> !o_trap_valid[t]);

    a_flush_taken_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_taken[t] |-> o_flush_req[t]);
  end
`endif

endmodule
