module wb_recover
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // events
    input  logic                                         i_br_valid,
    input  br_rsl_t                                      i_br,
    input  logic                                         i_ordv_valid,
    input  uop_ref_t                                     i_ordv,
    input  logic         [   RENAME_W-1:0]               i_ordv_end,
    input  logic         [NUM_THREADS-1:0][RETIRE_W-1:0] i_nr_lanes,
    input  rob_row_t     [NUM_THREADS-1:0]               i_nr_row,
    input  logic         [NUM_THREADS-1:0]               i_flush_req,
    input  seq_t         [NUM_THREADS-1:0]               i_flush_seq,
    input  kill_reason_e [NUM_THREADS-1:0]               i_flush_reason,
    output logic         [NUM_THREADS-1:0]               o_flush_taken,

    // checkpoints
    input  ckpt_mask_t [NUM_THREADS-1:0]               i_ckpt_valid,
    input  seq_t       [NUM_THREADS-1:0][NUM_CKPT-1:0] i_ckpt_seq,
    output logic                                       o_ckpt_read,
    output tid_t                                       o_ckpt_read_tid,
    output ckpt_id_t                                   o_ckpt_read_id,
    output logic                                       o_ckpt_restore,
    output tid_t                                       o_ckpt_restore_tid,
    output ckpt_id_t                                   o_ckpt_restore_id,
    input  logic                                       i_ckpt_bad,
    output ckpt_mask_t [NUM_THREADS-1:0]               o_ckpt_free,
    output logic       [NUM_THREADS-1:0]               o_copy_commit,
    output logic       [NUM_THREADS-1:0]               o_inflight_release,

    // reorder buffer walk
    output logic                   o_walk_req,
    output tid_t                   o_walk_tid,
    input  logic [NUM_THREADS-1:0] i_walk_pending,
    output logic [NUM_THREADS-1:0] o_walk_drop,
    input  tid_t                   i_walk_tid,
    input  seq_t                   i_walk_seq,
    output logic [     WALK_W-1:0] o_walk_free,

    // errors, retry escalation and head refetch
    input err_act_t [NUM_THREADS-1:0]                i_err_act,
    input logic     [NUM_THREADS-1:0]                i_esc_req,
    input seq_t     [NUM_THREADS-1:0]                i_esc_seq,
    input logic     [NUM_THREADS-1:0]                i_mcheck_req,
    input logic     [NUM_THREADS-1:0]                i_refetch,
    input vaddr_t                                    i_refetch_pc,
    input seq_t     [NUM_THREADS-1:0]                i_harden_cur,
    input logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0] i_thread_rows,

    // post-retire rollback
    output logic     [NUM_THREADS-1:0] o_rb_start,
    output seq_t     [NUM_THREADS-1:0] o_rb_seq,
    output logic     [NUM_THREADS-1:0] o_rb_hold,
    input  vaddr_t   [NUM_THREADS-1:0] i_rb_pc,
    input  logic     [NUM_THREADS-1:0] i_rb_nonretry,
    input  seq_t     [NUM_THREADS-1:0] i_rb_inst_seq,
    input  logic     [NUM_THREADS-1:0] i_rb_done,
    output logic     [NUM_THREADS-1:0] o_mcheck_nonretry,
    output logic     [NUM_THREADS-1:0] o_ckstop_entry,
    output logic     [NUM_THREADS-1:0] o_ckstop,
    output logic     [NUM_THREADS-1:0] o_mcheck_kill,
    output err_rpt_t                   o_err,
    output logic     [NUM_THREADS-1:0] o_evt_rollback,

    // kill bundles
    output ikill_t [NUM_THREADS-1:0] o_kill,
    output kill_t  [NUM_THREADS-1:0] o_kill_ext,
    output logic   [NUM_THREADS-1:0] o_ordv_pc_select,
    output logic   [     LANE_W-1:0] o_ordv_lane,
    output logic   [NUM_THREADS-1:0] o_rename_block,
    output logic   [NUM_THREADS-1:0] o_retire_block
);


  // how the maps of a thread are repaired
  typedef enum logic [1:0] {
    RK_CKPT_COPY   = 2'd0,
    RK_ROB_WALK    = 2'd1,
    RK_COMMIT_COPY = 2'd2
  } repair_kind_e;

  typedef struct packed {
    logic valid;
    seq_t seq;
    repair_kind_e kind;
    kill_reason_e reason;
    logic refetch;
    vaddr_t pc;
    ckpt_mask_t free;
  } rec_event_t;

  // per-thread recovery state
  logic       [NUM_THREADS-1:0] walk_act_r;
  seq_t       [NUM_THREADS-1:0] walk_seq_r;
  logic       [NUM_THREADS-1:0] walk_done;
  logic       [NUM_THREADS-1:0] cur_act;
  seq_t       [NUM_THREADS-1:0] cur_seq;

  // branch lookup
  logic       [NUM_THREADS-1:0] br_live;
  ckpt_mask_t [NUM_THREADS-1:0] br_match;
  ckpt_mask_t [NUM_THREADS-1:0] br_younger;
  ckpt_id_t   [NUM_THREADS-1:0] br_ckpt_id;
  ckpt_mask_t [NUM_THREADS-1:0] br_correct_free;

  // event arbitration
  rec_event_t [NUM_THREADS-1:0] ev_flush;
  rec_event_t [NUM_THREADS-1:0] ev_branch;
  rec_event_t [NUM_THREADS-1:0] ev_win;
  logic       [NUM_THREADS-1:0] ev_accept;
  logic       [NUM_THREADS-1:0] free_to_take;
  ckpt_mask_t [NUM_THREADS-1:0] ckpt_sweep;

  // registered commands
  ikill_t     [NUM_THREADS-1:0] kill_r;
  kill_t      [NUM_THREADS-1:0] kill_ext_r;
  logic       [NUM_THREADS-1:0] ckpt_copy_r;
  ckpt_id_t                     restore_id_r;
  tid_t                         restore_tid_r;
  ckpt_mask_t [NUM_THREADS-1:0] ckpt_free_r;
  logic       [NUM_THREADS-1:0] copy_commit_r;

  // walk engine
  logic       [NUM_THREADS-1:0] walk_want;
  tid_t                         walk_last_r;

  // rebuild of a thread with nothing in flight
  typedef enum logic [2:0] {
    IR_IDLE   = 3'd0,
    IR_DRAIN  = 3'd1,
    IR_CHECK  = 3'd2,
    IR_COPY   = 3'd3,
    IR_SETTLE = 3'd4
  } idle_rebuild_e;

  idle_rebuild_e [NUM_THREADS-1:0] idle_state_r;
  logic          [NUM_THREADS-1:0] idle_req;
  logic          [NUM_THREADS-1:0] idle_copy;
  logic          [NUM_THREADS-1:0] idle_block;

  // checkpoint fallback
  logic          [NUM_THREADS-1:0] fallback;
  logic          [NUM_THREADS-1:0] restore_ok;
  logic          [NUM_THREADS-1:0] copy_kill;
  logic          [NUM_THREADS-1:0] drop_r;
  logic          [NUM_THREADS-1:0] released_r;
  seq_t          [NUM_THREADS-1:0] released_seq_r;

  // post-retire rollback and check-stop
  logic          [NUM_THREADS-1:0] rb_act_r;
  seq_t          [NUM_THREADS-1:0] rb_seq_r;
  vaddr_t        [NUM_THREADS-1:0] rb_pc_r;
  logic          [NUM_THREADS-1:0] rb_start_r;
  logic          [NUM_THREADS-1:0] rb_read_r;
  logic          [NUM_THREADS-1:0] rb_fin_r;
  logic          [NUM_THREADS-1:0] rb_new_r;
  seq_t          [NUM_THREADS-1:0] rb_req_seq;
  logic          [NUM_THREADS-1:0] rb_accept;
  logic          [NUM_THREADS-1:0] rb_finish;
  logic          [NUM_THREADS-1:0] mc_req;
  logic          [NUM_THREADS-1:0] mc_accept;
  logic          [NUM_THREADS-1:0] ckstop_r;
  logic          [NUM_THREADS-1:0] mc_kill_r;
  logic          [NUM_THREADS-1:0] nr_hit_r;
  logic          [NUM_THREADS-1:0] inst_ext_r;
  seq_t          [NUM_THREADS-1:0] inst_ext_seq_r;
  logic          [NUM_THREADS-1:0] refetch_take;
  logic          [NUM_THREADS-1:0] release_r;
  err_rpt_t                        err_r;

  // ordering violations
  logic          [NUM_THREADS-1:0] ordv_live;
  logic          [NUM_THREADS-1:0] ordv_nr;
  logic          [NUM_THREADS-1:0] ordv_mc_r;
  rob_idx_t                        ordv_mc_idx_r;
  logic          [     LANE_W-1:0] ordv_first;
  logic          [   RENAME_W-1:0] ordv_lanes;
  rec_event_t    [NUM_THREADS-1:0] ev_ordv;
  logic          [NUM_THREADS-1:0] ordv_pc_r;
  logic          [     LANE_W-1:0] ordv_lane_r;
  logic                            ordv_valid_r;
  uop_ref_t                        ordv_r;

  // the rob indices are not needed, the sequence numbers carry the lane, and a walked row
  // starts at lane 0
  // verilator lint_off UNUSEDSIGNAL
  logic                            unread_inputs;
  assign unread_inputs = (^i_br.rob) ^ (^i_walk_seq[LANE_W-1:0]);
  // verilator lint_on UNUSEDSIGNAL

  // current kill point of each thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      cur_act[t] = kill_r[t].valid || walk_act_r[t] || rb_act_r[t] || ckstop_r[t];
      if (kill_r[t].valid) begin
        cur_seq[t] = kill_r[t].seq;
      end else if (rb_act_r[t] || ckstop_r[t]) begin
        cur_seq[t] = rb_seq_r[t];
      end else begin
        cur_seq[t] = walk_seq_r[t];
      end
    end
  end

  // rollback requests; an older one extends a running rollback, a younger one
  // is dropped, and a machine check ends everything of the thread. A report
  // inside a retired instruction extends its own rollback to the instruction's
  // first micro-op, which the window names in the start cycle. The escalation request
  // comes late through the retry unit, so the request and its compares are formed with
  // and without it, and it only selects. The report's point comes late too, so the three
  // candidate points are compared side by side before any select.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [1:0] case_ok;
      seq_t [1:0] case_seq;
      logic       esc_first;
      logic       inst_before_act;
      logic       inst_before_esc;
      logic       act_before_rb;
      logic       esc_before_rb;
      logic       inst_before_rb;

      esc_first = seq_older(i_esc_seq[t], i_err_act[t].seq);
      inst_before_act = seq_older(inst_ext_seq_r[t], i_err_act[t].seq);
      inst_before_esc = seq_older(inst_ext_seq_r[t], i_esc_seq[t]);
      act_before_rb = seq_older(i_err_act[t].seq, rb_seq_r[t]);
      esc_before_rb = seq_older(i_esc_seq[t], rb_seq_r[t]);
      inst_before_rb = seq_older(inst_ext_seq_r[t], rb_seq_r[t]);

      for (int e = 0; e < 2; e++) begin
        logic req;
        logic use_esc;
        logic use_inst;
        logic before_rb;
        req = i_err_act[t].rollback || (e != 0) || inst_ext_r[t];
        use_esc = (e != 0) && (!i_err_act[t].rollback || esc_first);
        use_inst = inst_ext_r[t] && (!(i_err_act[t].rollback || (e != 0)) ||
            (use_esc ? inst_before_esc : inst_before_act));
        if (use_inst) begin
          case_seq[e] = inst_ext_seq_r[t];
          before_rb   = inst_before_rb;
        end else if (use_esc) begin
          case_seq[e] = i_esc_seq[t];
          before_rb   = esc_before_rb;
        end else begin
          case_seq[e] = i_err_act[t].seq;
          before_rb   = act_before_rb;
        end
        case_ok[e] = req && !ckstop_r[t] && (!rb_act_r[t] || before_rb);
      end
      rb_req_seq[t] = case_seq[i_esc_req[t]];
      mc_req[t] = i_err_act[t].mcheck || i_mcheck_req[t] || nr_hit_r[t] || ordv_mc_r[t];
      mc_accept[t] = mc_req[t] && !ckstop_r[t];
      rb_accept[t] = case_ok[i_esc_req[t]] && !mc_req[t];
      rb_finish[t] = rb_act_r[t] && i_rb_done[t] && !rb_start_r[t] && !rb_accept[t] && !mc_req[t];
      refetch_take[t] = i_refetch[t] && !rb_accept[t] && !mc_req[t] && !rb_act_r[t] && !ckstop_r[t];
    end
  end

  // branch resolution and checkpoint lookup
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      br_live[t] = i_br_valid && (i_br.tid == tid_t'(t)) &&
          !(cur_act[t] && seq_killed(i_br.seq, cur_seq[t]));
      br_ckpt_id[t] = '0;
      for (int c = 0; c < NUM_CKPT; c++) begin
        br_match[t][c]   = i_ckpt_valid[t][c] && (i_ckpt_seq[t][c] == i_br.seq);
        br_younger[t][c] = i_ckpt_valid[t][c] && seq_older(i_br.seq, i_ckpt_seq[t][c]);
        if (br_match[t][c]) begin
          br_ckpt_id[t] = ckpt_id_t'(c);
        end
      end
      br_correct_free[t] = (br_live[t] && !i_br.mispredict) ? br_match[t] : '0;

      ev_branch[t].valid = br_live[t] && i_br.mispredict;
      ev_branch[t].seq = i_br.seq + 1'b1;
      ev_branch[t].kind = (|br_match[t]) ? RK_CKPT_COPY : RK_ROB_WALK;
      ev_branch[t].reason = KR_MISPREDICT;
      ev_branch[t].refetch = 1'b1;
      ev_branch[t].pc = i_br.target;
      ev_branch[t].free = br_match[t] | br_younger[t];

      ev_flush[t].valid = i_flush_req[t];
      ev_flush[t].seq = i_flush_seq[t];
      ev_flush[t].kind = RK_COMMIT_COPY;
      ev_flush[t].reason = i_flush_reason[t];
      ev_flush[t].refetch = 1'b0;
      ev_flush[t].pc = '0;
      ev_flush[t].free = i_ckpt_valid[t];
    end
  end

  // the report is taken a cycle late, in the cycle that reads its pc, so a kill of
  // its own cycle is applied here
  logic ordv_take;

  always_comb begin
    ordv_take = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      ordv_take |= i_ordv_valid && (i_ordv.tid == tid_t'(t)) &&
          !(cur_act[t] && seq_killed(i_ordv.seq, cur_seq[t]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ordv_valid_r <= 1'b0;
    end else begin
      ordv_valid_r <= ordv_take;
    end
  end

  always_ff @(posedge i_clk) begin
    ordv_r <= i_ordv;
  end

  // first micro-op and lanes of the load's instruction, which never spans rows
  always_comb begin
    logic in_inst;
    ordv_first = '0;
    for (int l = 0; l < RENAME_W - 1; l++) begin
      if ((LANE_W'(l) < ordv_r.seq[LANE_W-1:0]) && i_ordv_end[l]) begin
        ordv_first = LANE_W'(l + 1);
      end
    end
    in_inst = 1'b1;
    for (int l = 0; l < RENAME_W; l++) begin
      ordv_lanes[l] = in_inst && (LANE_W'(l) >= ordv_first);
      in_inst = in_inst && !((LANE_W'(l) >= ordv_first) && i_ordv_end[l]);
    end
  end

  // Ordering violation, repaired by the walk and refetched at the load. Its kill would also
  // take a non-retryable micro-op of the load's instruction that has left, whose access cannot
  // be repeated, so that case is a machine check instead.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ordv_live[t] = ordv_valid_r && (ordv_r.tid == tid_t'(t)) &&
          !(cur_act[t] && seq_killed(ordv_r.seq, cur_seq[t]));
      ordv_nr[t] = ordv_live[t] && (ordv_r.rob[ROB_IDX_W-1:LANE_W] == i_nr_row[t]) &&
          ((i_nr_lanes[t] & ordv_lanes) != '0);
      ev_ordv[t].valid = ordv_live[t] && !ordv_nr[t];
      ev_ordv[t].seq = {ordv_r.seq[SEQ_W-1:LANE_W], ordv_first};
      ev_ordv[t].kind = RK_ROB_WALK;
      ev_ordv[t].reason = KR_ORDER;
      ev_ordv[t].refetch = 1'b1;
      ev_ordv[t].pc = '0;
      for (int c = 0; c < NUM_CKPT; c++) begin
        ev_ordv[t].free[c] = i_ckpt_valid[t][c] &&
            seq_killed(i_ckpt_seq[t][c], {ordv_r.seq[SEQ_W-1:LANE_W], ordv_first});
      end
    end
  end

  // Oldest event per thread. On a tie of kill points a mispredict wins, because the branch
  // lies before that point, and a flush wins over an ordering violation. An event replaces
  // the current recovery when its kill point is older, and a mispredict also when it is the
  // same, since its refetch differs. The branch valid comes late from the completion reports,
  // so every compare is made without it and it selects last.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic branch_first;
      logic ordv_first_quiet;
      logic ordv_first_branch;
      logic take_branch;
      logic take_ordv;
      logic flush_ok;
      logic branch_ok;
      logic ordv_ok;

      branch_first = !ev_flush[t].valid || !seq_older(ev_flush[t].seq, ev_branch[t].seq);
      ordv_first_quiet = ev_ordv[t].valid &&
          (!ev_flush[t].valid || seq_older(ev_ordv[t].seq, ev_flush[t].seq));
      ordv_first_branch = ev_ordv[t].valid && seq_older(ev_ordv[t].seq, ev_branch[t].seq);
      take_branch = ev_branch[t].valid && branch_first && !ordv_first_branch;
      take_ordv = (ev_branch[t].valid && branch_first) ? ordv_first_branch : ordv_first_quiet;

      free_to_take[t] = !rb_accept[t] && !mc_req[t] && !rb_finish[t] && !refetch_take[t] &&
          !ckstop_r[t];
      flush_ok = ev_flush[t].valid && (!cur_act[t] || seq_older(ev_flush[t].seq, cur_seq[t]));
      branch_ok = !cur_act[t] || !seq_older(cur_seq[t], ev_branch[t].seq);
      ordv_ok = !cur_act[t] || seq_older(ev_ordv[t].seq, cur_seq[t]);

      if (take_branch) begin
        ev_win[t] = ev_branch[t];
        ev_accept[t] = free_to_take[t] && branch_ok;
      end else if (take_ordv) begin
        ev_win[t] = ev_ordv[t];
        ev_accept[t] = free_to_take[t] && ordv_ok;
      end else begin
        ev_win[t] = ev_flush[t];
        ev_accept[t] = free_to_take[t] && flush_ok;
      end
    end
  end

  // a checkpoint saved in the cycle before a kill is not yet in the view that
  // the event saw, so the kill cycle frees whatever live checkpoint it covers
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int c = 0; c < NUM_CKPT; c++) begin
        ckpt_sweep[t][c] = kill_r[t].valid && i_ckpt_valid[t][c] &&
            seq_killed(i_ckpt_seq[t][c], kill_r[t].seq);
      end
    end
  end

  // the first cycle of a walk is its kill cycle, where the pending flag is stale
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      walk_done[t] = walk_act_r[t] && !kill_r[t].valid && !i_walk_pending[t];
    end
  end

  // The rows of a checkpoint copy are kept through its kill cycle, where the restore checks
  // the checkpoint. A good one drops them in the next cycle and a bad one walks them instead.
  // The walk then restores the maps only, because the kill cycle has already released the
  // checkpoint's registers.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      copy_kill[t] = mc_accept[t] || rb_accept[t] || rb_finish[t] || refetch_take[t] ||
          (ev_accept[t] && (ev_win[t].kind == RK_COMMIT_COPY));
      fallback[t] = ckpt_copy_r[t] && i_ckpt_bad && !copy_kill[t];
      restore_ok[t] = ckpt_copy_r[t] && !i_ckpt_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
      released_r <= '0;
      released_seq_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        drop_r[t] <= restore_ok[t];
        if (copy_kill[t] || restore_ok[t] || walk_done[t]) begin
          released_r[t] <= 1'b0;
        end else if (fallback[t]) begin
          released_r[t] <= 1'b1;
          released_seq_r[t] <= kill_r[t].seq;
        end
      end
    end
  end

  // a walked lane frees its new mapping unless a checkpoint has released it
  always_comb begin
    for (int l = 0; l < WALK_W; l++) begin
      o_walk_free[l] = 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if ((i_walk_tid == tid_t'(t) || (NUM_THREADS == 1)) && released_r[t] && !seq_older(
                {i_walk_seq[SEQ_W-1:LANE_W], LANE_W'(l)}, released_seq_r[t]
            )) begin
          o_walk_free[l] = 1'b0;
        end
      end
    end
  end

  assign o_walk_drop = drop_r;

  // A rebuild flushes the thread at its head, so a thread with no micro-op in flight, such as
  // one whose program has ended, would keep its bad map and its error report. Rename of that
  // thread is held for the two cycles that a group needs to reach the row count, and if the
  // thread still has no row, the committed map, which then equals the speculative one, is
  // copied without a kill.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      idle_req[t] = i_err_act[t].head_flush && (i_err_act[t].reason == KR_REBUILD) &&
          (i_thread_rows[t] == '0) && !cur_act[t] && !rb_act_r[t] && !rb_fin_r[t] &&
          !ckstop_r[t];
      idle_copy[t] = (idle_state_r[t] == IR_CHECK) && idle_req[t] && !copy_kill[t] &&
          !ev_accept[t] && !mc_req[t];
      idle_block[t] = (idle_state_r[t] == IR_DRAIN) || (idle_state_r[t] == IR_CHECK) ||
          (idle_state_r[t] == IR_COPY);
    end
  end

  // the settle cycles ignore the reports that the map read before its copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_state_r <= {NUM_THREADS{IR_IDLE}};
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        case (idle_state_r[t])
          IR_IDLE:  if (idle_req[t]) idle_state_r[t] <= IR_DRAIN;
          IR_DRAIN: idle_state_r[t] <= IR_CHECK;
          IR_CHECK: idle_state_r[t] <= idle_copy[t] ? IR_COPY : IR_IDLE;
          IR_COPY:  idle_state_r[t] <= IR_SETTLE;
          default:  idle_state_r[t] <= IR_IDLE;
        endcase
      end
    end
  end

  // commands and recovery state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_r <= '0;
      kill_ext_r <= '0;
      ckpt_copy_r <= '0;
      restore_id_r <= '0;
      restore_tid_r <= '0;
      ckpt_free_r <= '0;
      copy_commit_r <= '0;
      walk_act_r <= '0;
      walk_seq_r <= '0;
      release_r <= '0;
      ordv_pc_r <= '0;
      ordv_lane_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        ordv_pc_r[t] <= ev_accept[t] && (ev_win[t].reason == KR_ORDER);
        kill_r[t].valid <= ev_accept[t] || mc_accept[t] || rb_accept[t] || rb_finish[t] ||
            refetch_take[t];
        kill_r[t].keep_rows <= ev_accept[t] && (ev_win[t].kind != RK_COMMIT_COPY) &&
            !mc_req[t] && !rb_accept[t];
        kill_ext_r[t].refetch <= (ev_accept[t] && ev_win[t].refetch) || rb_finish[t] ||
            refetch_take[t];
        if (mc_accept[t]) begin
          kill_r[t].seq <= i_harden_cur[t] + 1'b1;
          kill_ext_r[t].reason <= KR_MCHECK;
        end else if (rb_accept[t]) begin
          kill_r[t].seq <= rb_req_seq[t];
          kill_ext_r[t].reason <= KR_ROLLBACK;
        end else if (rb_finish[t]) begin
          kill_r[t].seq <= rb_seq_r[t];
          kill_ext_r[t].reason <= KR_ROLLBACK;
          kill_ext_r[t].pc <= rb_read_r[t] ? i_rb_pc[t] : rb_pc_r[t];
        end else if (refetch_take[t]) begin
          kill_ext_r[t].pc <= i_refetch_pc;
        end else begin
          kill_r[t].seq <= ev_win[t].seq;
          kill_ext_r[t].reason <= ev_win[t].reason;
          kill_ext_r[t].pc <= ev_win[t].pc;
        end
        ckpt_copy_r[t] <= ev_accept[t] && (ev_win[t].kind == RK_CKPT_COPY);
        copy_commit_r[t] <= (ev_accept[t] && (ev_win[t].kind == RK_COMMIT_COPY)) || rb_finish[t] ||
            idle_copy[t];
        release_r[t] <= (ev_accept[t] && (ev_win[t].kind == RK_COMMIT_COPY)) || rb_accept[t] ||
            mc_accept[t];
        // a checkpoint being freed now is never named again, since its id
        // may be handed out at the end of this cycle
        ckpt_free_r[t] <= ((ev_accept[t] ? ev_win[t].free : '0) |
            ((rb_accept[t] || mc_accept[t]) ? i_ckpt_valid[t] : '0) | br_correct_free[t] |
            ckpt_sweep[t]) & ~ckpt_free_r[t];

        // a copy ends a walk, and a walk at the same or an older point continues from there
        if (rb_accept[t] || mc_accept[t]) begin
          walk_act_r[t] <= 1'b0;
        end else if (ev_accept[t]) begin
          walk_act_r[t] <= (ev_win[t].kind == RK_ROB_WALK);
          walk_seq_r[t] <= ev_win[t].seq;
        end else if (fallback[t]) begin
          walk_act_r[t] <= 1'b1;
          walk_seq_r[t] <= kill_r[t].seq;
        end else if (walk_done[t]) begin
          walk_act_r[t] <= 1'b0;
        end
      end
      if (ordv_valid_r) begin
        ordv_lane_r <= ordv_first;
      end
      if (i_br_valid) begin
        restore_tid_r <= i_br.tid;
        restore_id_r  <= br_ckpt_id[i_br.tid];
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_flush_taken[t] = ev_accept[t] && (ev_win[t].kind == RK_COMMIT_COPY);
    end
  end

  assign o_kill = kill_r;
  assign o_ckpt_read = i_br_valid && i_br.mispredict;
  assign o_ckpt_read_tid = i_br.tid;
  assign o_ckpt_read_id = br_ckpt_id[i_br.tid];
  assign o_ckpt_restore = |ckpt_copy_r;
  assign o_ckpt_restore_tid = restore_tid_r;
  assign o_ckpt_restore_id = restore_id_r;
  assign o_ckpt_free = ckpt_free_r;
  assign o_copy_commit = copy_commit_r;
  assign o_inflight_release = release_r;

  // rollback and check-stop state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_act_r   <= '0;
      rb_seq_r   <= '0;
      rb_start_r <= '0;
      rb_read_r  <= '0;
      rb_fin_r   <= '0;
      rb_new_r   <= '0;
      ckstop_r   <= '0;
      mc_kill_r  <= '0;
      nr_hit_r   <= '0;
      ordv_mc_r  <= '0;
      inst_ext_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        rb_start_r[t] <= rb_accept[t];
        rb_read_r[t] <= rb_start_r[t];
        rb_new_r[t] <= rb_accept[t] && !rb_act_r[t];
        rb_fin_r[t] <= rb_finish[t];
        mc_kill_r[t] <= mc_accept[t];
        nr_hit_r[t] <= rb_start_r[t] && i_rb_nonretry[t] && !mc_accept[t];
        ordv_mc_r[t] <= ordv_nr[t] && !mc_accept[t];
        inst_ext_r[t] <= rb_start_r[t] && seq_older(
            i_rb_inst_seq[t], rb_seq_r[t]
        ) && !mc_accept[t] && !rb_accept[t];
        if (mc_accept[t]) begin
          ckstop_r[t] <= 1'b1;
          rb_act_r[t] <= 1'b0;
          rb_seq_r[t] <= i_harden_cur[t] + 1'b1;
        end else if (rb_accept[t]) begin
          rb_act_r[t] <= 1'b1;
          rb_seq_r[t] <= rb_req_seq[t];
        end else if (rb_finish[t]) begin
          rb_act_r[t] <= 1'b0;
        end
      end
    end
  end

  // the window answers the lookup in the start cycle and reads X's pc in the next
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (rb_start_r[t]) begin
        inst_ext_seq_r[t] <= i_rb_inst_seq[t];
      end
      if (rb_read_r[t]) begin
        rb_pc_r[t] <= i_rb_pc[t];
      end
    end
    if (ordv_valid_r) begin
      ordv_mc_idx_r <= ordv_r.rob;
    end
  end

  // a rollback that reaches a retired non-retryable micro-op, or an ordering violation that
  // meets one that has left
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= '0;
      for (int t = NUM_THREADS - 1; t >= 0; t--) begin
        if (nr_hit_r[t]) begin
          err_r.valid <= 1'b1;
          err_r.src <= ES_ROLLBACK_NR;
          err_r.index <= 8'(rb_seq_r[t]);
          err_r.tid_known <= 1'b1;
          err_r.tid <= tid_t'(t);
        end else if (ordv_mc_r[t]) begin
          err_r.valid <= 1'b1;
          err_r.src <= ES_ORDER_NR;
          err_r.index <= 8'(ordv_mc_idx_r);
          err_r.tid_known <= 1'b1;
          err_r.tid <= tid_t'(t);
        end
      end
    end
  end

  assign o_rb_start = rb_start_r;
  assign o_rb_seq = rb_seq_r;
  // the start cycle trims the delay line to X - 1, so H stays below X with
  // a hold in that cycle alone. X - 1 can lie inside an instruction, so the
  // cycle that extends the rollback to the instruction's start holds H too.
  assign o_rb_hold = rb_start_r | inst_ext_r;
  assign o_mcheck_nonretry = (nr_hit_r | ordv_mc_r) & ~ckstop_r;
  assign o_ckstop_entry = mc_kill_r;
  assign o_ckstop = ckstop_r;
  assign o_mcheck_kill = mc_kill_r;
  assign o_err = err_r;
  assign o_evt_rollback = rb_new_r;
  assign o_rename_block = walk_act_r | ckpt_copy_r | idle_block | rb_act_r | rb_fin_r | ckstop_r;
  // the head is hidden in the cycle of the violation's check and held in the next
  assign o_retire_block = rb_act_r | rb_fin_r | ckstop_r | ordv_mc_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_kill_ext[t] = kill_ext_r[t];
      o_kill_ext[t].valid = kill_r[t].valid;
      o_kill_ext[t].seq = kill_r[t].seq;
    end
  end

  assign o_ordv_pc_select = ordv_pc_r;
  assign o_ordv_lane = ordv_lane_r;

  // walk engine, one row a cycle, alternating by row; the request is gated by
  // the pending flag itself so that the last row is never asked for twice. Rows
  // being dropped are not walked, since their pending flag is stale.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      walk_want[t] = walk_act_r[t] && i_walk_pending[t] && !drop_r[t];
    end
  end

  assign o_walk_req = |walk_want;
  assign o_walk_tid = rr_pick(walk_want, walk_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_last_r <= '0;
    end else if (o_walk_req) begin
      walk_last_r <= o_walk_tid;
    end
  end

`ifndef SYNTHESIS
  // events that another event of the same cycle beats
  logic [NUM_THREADS-1:0] branch_beaten;
  logic [NUM_THREADS-1:0] ordv_beaten;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      branch_beaten[t] = (ev_flush[t].valid && seq_older(ev_flush[t].seq, ev_branch[t].seq)) ||
          (ev_ordv[t].valid && seq_older(ev_ordv[t].seq, ev_branch[t].seq));
      ordv_beaten[t] = (ev_flush[t].valid && !seq_older(ev_ordv[t].seq, ev_flush[t].seq)) ||
          (ev_branch[t].valid && !seq_older(ev_ordv[t].seq, ev_branch[t].seq));
    end
  end

  a_one_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ckpt_copy_r));

  a_one_ckpt_per_branch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_br_valid |-> $onehot0(
      br_match[i_br.tid]
  ));

  a_restore_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ckpt_restore |-> i_ckpt_valid[o_ckpt_restore_tid][o_ckpt_restore_id]);

  a_walk_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_req |-> i_walk_pending[o_walk_tid]);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert
    a_keep_rows_blocked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_kill[t].valid && o_kill[t].keep_rows) |-> o_rename_block[t]);

    a_restore_with_kill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ckpt_copy_r[t] |-> (o_kill[t].valid && o_kill[t].keep_rows));

    a_fallback_walks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fallback[t] && !ev_accept[t] |=> walk_act_r[t]);

    a_ckstop_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ckstop_r[t] |=> !kill_r[t].valid);

    a_kill_older :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cur_act[t] |=> (!o_kill[t].valid || !seq_older(
        $past(cur_seq[t]), o_kill[t].seq
    )));

    // a live mispredict or violation is the next kill unless another request wins the cycle
    a_mispredict_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ev_branch[t].valid && free_to_take[t] && !branch_beaten[t] |=> o_kill[t].valid &&
        (o_kill_ext[t].reason == KR_MISPREDICT) && o_kill_ext[t].refetch &&
        (o_kill[t].seq == $past(
        ev_branch[t].seq
    )) && (o_kill_ext[t].pc == $past(
        i_br.target
    )));

    a_ordv_nr_mcheck :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ordv_nr[t] && !mc_accept[t] |=> mc_accept[t]);

    a_ordv_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ev_ordv[t].valid && free_to_take[t] && !ordv_beaten[t] |=> o_kill[t].valid &&
        (o_kill_ext[t].reason == KR_ORDER) && o_kill_ext[t].refetch &&
        (o_kill[t].seq == $past(
        ev_ordv[t].seq
    )));

    a_ordv_pc_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ordv_pc_select[t] |-> o_kill_ext[t].valid && (o_kill_ext[t].reason == KR_ORDER));
  end
`endif

endmodule
