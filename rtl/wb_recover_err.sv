module wb_recover_err
  import wb_pkg::*;
#(
    parameter int NUM_UNIT_ERR = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // error reports
    input logic     [   NUM_PORTS-1:0] i_cmpl_valid,
    input cmpl_t    [   NUM_PORTS-1:0] i_cmpl,
    input logic                        i_cluster_err,
    input err_rpt_t [NUM_UNIT_ERR-1:0] i_unit_err,
    input ikill_t   [ NUM_THREADS-1:0] i_kill,

    // thread state, all registered
    input seq_t [NUM_THREADS-1:0] i_harden,
    input seq_t [NUM_THREADS-1:0] i_retire_seq,
    input seq_t [NUM_THREADS-1:0] i_alloc_seq,
    input logic [NUM_THREADS-1:0] i_ckstop,
    input logic [NUM_THREADS-1:0][ROB_CNT_W-1:0] i_thread_rows,

    // issue-time check failures of the schedulers, in the payload read cycle
    input logic i_iss_err_int,
    input logic i_iss_err_mem,
    input logic i_iss_err_fp,

    output logic                       o_iss_hold,
    output logic                       o_pending,
    output err_act_t [NUM_THREADS-1:0] o_act,
    output err_rpt_t                   o_err
);

  // reports of the last cycle
  logic     [   NUM_PORTS-1:0]                rpt_valid_r;
  tid_t     [   NUM_PORTS-1:0]                rpt_tid_r;
  seq_t     [   NUM_PORTS-1:0]                rpt_seq_r;
  logic                                       cluster_r;
  err_rpt_t [NUM_UNIT_ERR-1:0]                unit_r;

  // classification
  logic     [ NUM_THREADS-1:0][NUM_PORTS-1:0] late;
  logic     [ NUM_THREADS-1:0][NUM_PORTS-1:0] unknown;
  logic     [ NUM_THREADS-1:0][NUM_PORTS-1:0] in_flight;
  logic     [ NUM_THREADS-1:0]                win_open;
  logic     [ NUM_THREADS-1:0]                late_any;
  seq_t     [ NUM_THREADS-1:0]                late_seq;
  logic     [ NUM_THREADS-1:0]                all_rollback;
  logic     [ NUM_THREADS-1:0]                rebuild;
  logic     [ NUM_THREADS-1:0]                mcheck;
  err_rpt_t                                   err_nxt;

  // ports that no pipe of the build drives are not classified
  localparam logic [NUM_PORTS-1:0] PORT_EN = FP_EN ? '1 :
      ~((NUM_PORTS'(1) << P_FP0) | (NUM_PORTS'(1) << P_FP1));

  // a report covered by a kill of its own cycle is dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rpt_valid_r <= '0;
      cluster_r   <= 1'b0;
      unit_r      <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rpt_valid_r[p] <= PORT_EN[p] && i_cmpl_valid[p] && i_cmpl[p].res_err &&
            !kill_hit(i_kill, i_cmpl[p].tid, i_cmpl[p].seq);
      end
      cluster_r <= i_cluster_err;
      unit_r <= i_unit_err;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rpt_tid_r[p] <= i_cmpl[p].tid;
      rpt_seq_r[p] <= i_cmpl[p].seq;
    end
  end

  // reports that may still roll a thread back keep hardening held
  always_comb begin
    o_pending = (|rpt_valid_r) || cluster_r;
    for (int e = 0; e < NUM_UNIT_ERR; e++) begin
      o_pending |= unit_r[e].valid && (unit_r[e].src == ES_IQ_PAYLOAD);
    end
  end

  // a report names a retired micro-op in the window, an unretired one that
  // the reorder buffer has marked already, or nothing it can trust
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      win_open[t] = i_harden[t] != i_retire_seq[t];
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic mine;
        logic in_window;
        mine = rpt_valid_r[p] && !i_ckstop[t] &&
            ((rpt_tid_r[p] == tid_t'(t)) || ((NUM_THREADS == 1) && (t == 0)));
        in_window = seq_older(i_harden[t], rpt_seq_r[p]) &&
            !seq_older(i_retire_seq[t], rpt_seq_r[p]);
        in_flight[t][p] = mine && seq_older(i_retire_seq[t], rpt_seq_r[p]) &&
            seq_older(rpt_seq_r[p], i_alloc_seq[t]);
        late[t][p] = mine && in_window && (rpt_tid_r[p] == tid_t'(t));
        unknown[t][p] = mine && !in_flight[t][p] && !late[t][p];
      end
    end
  end

  // Oldest late report of each thread. A late report lies less than half the sequence space
  // after the hardening point, so the order of two late reports is their own sequence order,
  // which is compared from the report registers instead of after a subtract of the late
  // hardening input. Without a late report the value is that of port 0.
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] rpt_first;

  // one subtract per pair of ports
  always_comb begin
    rpt_first = '1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = p + 1; q < NUM_PORTS; q++) begin
        seq_t diff;
        diff = rpt_seq_r[q] - rpt_seq_r[p];
        if (PORT_EN[p] && PORT_EN[q]) begin
          rpt_first[p][q] = !(diff[SEQ_W-1] && (diff[SEQ_W-2:0] != '0));
          rpt_first[q][p] = !((diff != '0) && !diff[SEQ_W-1]);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [NUM_PORTS-1:0] oldest;
      late_any[t] = |late[t];
      late_seq[t] = late_any[t] ? '0 : rpt_seq_r[0];
      for (int p = 0; p < NUM_PORTS; p++) begin
        oldest[p] = late[t][p];
        for (int q = 0; q < NUM_PORTS; q++) begin
          if (q != p) begin
            oldest[p] &= !late[t][q] || rpt_first[p][q];
          end
        end
        if (oldest[p]) begin
          late_seq[t] |= rpt_seq_r[p];
        end
      end
    end
  end

  // shared and map errors; a bad checkpoint is only logged here, because wb_recover
  // walks the reorder buffer instead of restoring it
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      all_rollback[t] = cluster_r;
      rebuild[t] = 1'b0;
      mcheck[t] = |unknown[t];
      for (int e = 0; e < NUM_UNIT_ERR; e++) begin
        logic named;
        named = unit_r[e].valid && (!unit_r[e].tid_known || (unit_r[e].tid == tid_t'(t)));
        case (unit_r[e].src)
          ES_IQ_PAYLOAD: all_rollback[t] |= unit_r[e].valid;
          ES_SPEC_MAP, ES_ROB: rebuild[t] |= named;
          ES_COMMIT_MAP: mcheck[t] |= named;
          ES_FREE_LIST, ES_SHADOW: mcheck[t] |= unit_r[e].valid;
          default: ;
        endcase
      end
    end
  end

  // one action per thread; a shared error rolls back to the hardening point,
  // which an empty window turns into a flush at the head
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_act[t].mcheck = mcheck[t] && !i_ckstop[t];
      o_act[t].rollback = !o_act[t].mcheck && !i_ckstop[t] &&
          ((all_rollback[t] && win_open[t]) || late_any[t]);
      o_act[t].seq = (all_rollback[t] && win_open[t]) ? (i_harden[t] + 1'b1) : late_seq[t];
      o_act[t].head_flush = !o_act[t].mcheck && !o_act[t].rollback && !i_ckstop[t] &&
          ((all_rollback[t] && !win_open[t]) || rebuild[t]);
      o_act[t].reason = (all_rollback[t] && !win_open[t]) ? KR_ROLLBACK : KR_REBUILD;
    end
  end

  // log of every result report, whether it is retried, rolled back or checked;
  // of several in one cycle a machine check is logged first
  always_comb begin
    err_nxt = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic keep_unknown;
        keep_unknown = err_nxt.valid && (err_nxt.src == ES_UNKNOWN_TAG) && !unknown[t][p];
        if ((late[t][p] || unknown[t][p] || in_flight[t][p]) && !keep_unknown) begin
          err_nxt.valid = 1'b1;
          err_nxt.src = unknown[t][p] ? ES_UNKNOWN_TAG : ES_RESULT;
          err_nxt.index = 8'(p);
          err_nxt.tid_known = 1'b1;
          err_nxt.tid = rpt_tid_r[p];
        end
      end
    end
    if (!err_nxt.valid && cluster_r) begin
      err_nxt.valid = 1'b1;
      err_nxt.src   = ES_CLUSTER;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err <= '0;
    end else begin
      o_err <= err_nxt;
    end
  end

  // issue hold
  // The failing entry woke its dependents in its select cycle, so issue stops from the cycle
  // after the check until every thread has had a kill that leaves nothing unretired. A kill
  // counts only once the reports of every check failure in the hold have been classified,
  // because an earlier kill need not cover the recovery they start. A thread in check-stop
  // or without a reorder-buffer row has nothing to kill.
  logic                   iss_err;
  logic                   hold_r;
  logic                   hold_rpt_r;
  logic                   hold_cls_r;
  logic                   hold_open;
  logic [NUM_THREADS-1:0] hold_done_r;
  logic [NUM_THREADS-1:0] hold_done;

  assign iss_err   = i_iss_err_int || i_iss_err_mem || (FP_EN && i_iss_err_fp);
  assign hold_open = iss_err || hold_rpt_r || hold_cls_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      hold_done[t] = hold_done_r[t] || (!hold_open && (i_ckstop[t] ||
          (i_thread_rows[t] == '0) ||
          (i_kill[t].valid && !seq_older(i_retire_seq[t] + 1'b1, i_kill[t].seq))));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r      <= 1'b0;
      hold_rpt_r  <= 1'b0;
      hold_cls_r  <= 1'b0;
      hold_done_r <= '0;
    end else begin
      hold_r      <= iss_err || (hold_r && !(&hold_done));
      hold_rpt_r  <= iss_err;
      hold_cls_r  <= hold_rpt_r;
      hold_done_r <= hold_open ? '0 : hold_done;
    end
  end

  assign o_iss_hold = hold_r;

`ifndef SYNTHESIS
  // From a check failing in cycle c the hold runs from c + 1, the last rollback start comes in
  // c + 3, a full walk ends 12 cycles after it and o_rb_done and the refetch kill take two more,
  // so the hold is released by the end of c + 17.
  localparam int HOLD_MAX = 3 + SHADOW_DEPTH / WALK_W + 2;

  // A head flush may wait for an issued non-retryable head micro-op to complete and retire,
  // which the LSU times, or for a walk of its thread, which takes the thread's reorder-buffer
  // read port from the head, so the cycles from the flush request to its kill are not counted.
  // A younger kill leaves the flush pending, so the wait ends only with a kill of every
  // unretired micro-op of the thread, the flush itself or a rollback or machine check.
  logic [NUM_THREADS-1:0] flush_wait_r;
  logic [NUM_THREADS-1:0] flush_end;
  int unsigned hold_cycles;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_end[t] = i_ckstop[t] || (i_thread_rows[t] == '0) || (i_kill[t].valid &&
          (!i_kill[t].keep_rows || !seq_older(i_retire_seq[t] + 1'b1, i_kill[t].seq)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_wait_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        flush_wait_r[t] <= o_act[t].head_flush ||
            (flush_wait_r[t] && (iss_err || hold_r) && !flush_end[t]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !hold_r) begin
      hold_cycles <= 0;
    end else if (flush_wait_r == '0) begin
      hold_cycles <= hold_cycles + 1;
    end
  end

  a_hold_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iss_hold |-> hold_cycles < HOLD_MAX);

  a_hold_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) iss_err |=> o_iss_hold);

  a_hold_to_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iss_hold && hold_open |=> o_iss_hold);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert
    a_one_action :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {o_act[t].rollback, o_act[t].head_flush, o_act[t].mcheck}
    ));

    a_rollback_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_act[t].rollback |-> seq_older(
        i_harden[t], o_act[t].seq
    ) && !seq_older(
        i_retire_seq[t], o_act[t].seq
    ));
  end
`endif

endmodule
