module wb_commit
  import wb_pkg::*;
#(
    parameter  int NUM_HEAD_PORTS = 3,
    localparam int HOLD_CASES     = 1 << NUM_THREADS
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,
    input logic   [NUM_THREADS-1:0] i_retire_block,
    input logic   [NUM_THREADS-1:0] i_err_hold,
    input logic   [NUM_THREADS-1:0] i_ckstop,

    // rollback commands from wb_recover
    input  logic   [NUM_THREADS-1:0] i_rb_hold,
    input  logic   [NUM_THREADS-1:0] i_rb_start,
    input  seq_t   [NUM_THREADS-1:0] i_rb_seq,
    output vaddr_t [NUM_THREADS-1:0] o_rb_pc,
    output logic   [NUM_THREADS-1:0] o_rb_nonretry,
    output seq_t   [NUM_THREADS-1:0] o_rb_inst_seq,

    // head flushes, retry and escalation
    input  logic         [NUM_THREADS-1:0] i_head_flush,
    input  kill_reason_e [NUM_THREADS-1:0] i_head_flush_reason,
    input  logic         [     HANG_W-1:0] i_hang_limit,
    output logic         [NUM_THREADS-1:0] o_evt_hang,
    output logic         [NUM_THREADS-1:0] o_head_err_nonretry,
    output logic         [NUM_THREADS-1:0] o_head_err_taken,
    output logic         [NUM_THREADS-1:0] o_evt_retry,
    input  retry_state_e [NUM_THREADS-1:0] i_retry_state,
    output logic         [NUM_THREADS-1:0] o_esc_req,
    output seq_t         [NUM_THREADS-1:0] o_esc_seq,
    output logic         [NUM_THREADS-1:0] o_mcheck_req,
    output err_rpt_t                       o_err,
    output logic         [NUM_THREADS-1:0] o_refetch,
    input  logic         [NUM_THREADS-1:0] i_mcheck_next,
    input  logic         [NUM_THREADS-1:0] i_mcheck_early,
    input  logic         [NUM_THREADS-1:0] i_mcheck_kill,

    // reorder buffer head
    input  logic     [NUM_THREADS-1:0]               i_head_valid,
    input  rob_row_t [NUM_THREADS-1:0]               i_head_row,
    input  rob_rd_t  [NUM_THREADS-1:0][RETIRE_W-1:0] i_head,
    input  logic     [NUM_THREADS-1:0][RETIRE_W-1:0] i_head_live,
    input  logic     [NUM_THREADS-1:0][RETIRE_W-1:0] i_head_bad,
    input  logic     [NUM_THREADS-1:0][    XLEN-1:0] i_tval,
    output logic                                     o_retire_pick,
    output tid_t                                     o_retire_tid,
    output logic     [   RETIRE_W-1:0]               o_retire_pick_mask,
    output rob_row_t                                 o_pc_rd_row,

    // committed maps and shadow queues
    output retire_map_t [   RETIRE_W-1:0]                 o_retire_pick_map,
    output logic        [ HOLD_CASES-1:0]                 o_held_by_err,
    output logic        [   RETIRE_W-1:0]                 o_retire_cand,
    input  logic        [NUM_DOMAINS-1:0][    SHADOW_W:0] i_shadow_room,
    input  logic        [NUM_DOMAINS-1:0][HOLD_CASES-1:0] i_shadow_held_ok,
    output seq_t        [NUM_THREADS-1:0]                 o_retire_seq,
    output seq_t        [NUM_THREADS-1:0]                 o_harden_cur,
    output seq_t        [NUM_THREADS-1:0]                 o_harden_nxt,
    output seq_t        [NUM_THREADS-1:0]                 o_harden_ahead,

    // flush requests to wb_recover
    output logic         [NUM_THREADS-1:0] o_flush_req,
    output seq_t         [NUM_THREADS-1:0] o_flush_seq,
    output kill_reason_e [NUM_THREADS-1:0] o_flush_reason,
    input  logic         [NUM_THREADS-1:0] i_flush_taken,

    // execute-at-head
    output seq_t     [   NUM_THREADS-1:0]               o_head_seq,
    output logic     [   NUM_THREADS-1:0]               o_window_empty,
    input  logic     [NUM_HEAD_PORTS-1:0]               i_iss_valid,
    input  tid_t     [NUM_HEAD_PORTS-1:0]               i_iss_tid,
    input  rob_idx_t [NUM_HEAD_PORTS-1:0]               i_iss_rob,
    output logic     [   NUM_THREADS-1:0][RETIRE_W-1:0] o_nr_seen,

    // interrupts and trap hand-off
    input  logic   [NUM_THREADS-1:0] i_irq,
    input  cause_t [NUM_THREADS-1:0] i_irq_cause,
    output logic   [NUM_THREADS-1:0] o_trap_valid,
    output trap_t  [NUM_THREADS-1:0] o_trap,
    output logic   [     LANE_W-1:0] o_trap_lane,
    output vaddr_t [NUM_THREADS-1:0] o_mcheck_pc,

    // store release and status
    output logic    [NUM_THREADS-1:0] o_st_rel_valid,
    output seq_t    [NUM_THREADS-1:0] o_st_rel_seq,
    output fflags_t [NUM_THREADS-1:0] o_fflags,

    // retire trace
    output logic     [RETIRE_W-1:0] o_rt_valid,
    output tid_t                    o_rt_tid,
    output rt_lane_t [RETIRE_W-1:0] o_rt_lane,
    output logic     [  LANE_W-1:0] o_rt_first,
    // pcs of the retire-trace lanes, read from the reorder buffer at o_rt_first; they reach
    // only the window of retired groups and the last-pc flops
    input  vaddr_t   [RETIRE_W-1:0] i_rt_pc
);

  localparam int FP_DOM = NUM_DOMAINS - 1;
  localparam int CNT_W = $clog2(RETIRE_W + 1);
  localparam int ROOM_W = SHADOW_W + 1;
  localparam seq_t SEQ_RESET = '1;


  // retire point, delay line, hardening point
  seq_t     [NUM_THREADS-1:0]                   retire_seq_r;
  seq_t     [NUM_THREADS-1:0]                   retire_seq_nxt;
  seq_t     [NUM_THREADS-1:0]                   keep_point;
  seq_t     [NUM_THREADS-1:0][HARDEN_DELAY-1:0] delay_r;
  seq_t     [NUM_THREADS-1:0]                   harden_r;
  seq_t     [NUM_THREADS-1:0]                   harden_nxt;
  logic     [NUM_THREADS-1:0][HARDEN_DELAY-2:0] capped_r;
  seq_t     [NUM_THREADS-1:0]                   cap_r;
  seq_t     [NUM_THREADS-1:0]                   cap_nxt;
  logic     [NUM_THREADS-1:0]                   ahead_capped;
  logic     [NUM_THREADS-1:0]                   window_empty;

  // head row decode
  logic     [NUM_THREADS-1:0][    RETIRE_W-1:0] lane_live;
  logic     [NUM_THREADS-1:0][    RETIRE_W-1:0] lane_clean;
  logic     [NUM_THREADS-1:0]                   head_live;
  logic     [NUM_THREADS-1:0][    RETIRE_W-1:0] lane_mask;

  // retire lanes, taken without the kill
  logic     [NUM_THREADS-1:0][    RETIRE_W-1:0] ret_live;
  logic     [NUM_THREADS-1:0][    RETIRE_W-1:0] ret_clean;
  logic     [NUM_THREADS-1:0][      LANE_W-1:0] ret_first;
  rob_rd_t  [NUM_THREADS-1:0]                   ret_first_uop;
  logic     [NUM_THREADS-1:0]                   first_killed;
  logic     [NUM_THREADS-1:0][    RETIRE_W-1:0] head_inst;
  logic     [NUM_THREADS-1:0]                   inst_nonretry;
  logic     [NUM_THREADS-1:0][      LANE_W-1:0] issue_lane;
  logic     [NUM_THREADS-1:0]                   ret_res_err;
  logic     [NUM_THREADS-1:0]                   ret_par_nr;
  logic     [NUM_THREADS-1:0]                   ret_any;

  // window of retired groups
  logic     [NUM_THREADS-1:0]                   win_full;
  logic     [NUM_THREADS-1:0]                   win_empty;
  vaddr_t   [NUM_THREADS-1:0]                   win_oldest_pc;
  logic     [NUM_THREADS-1:0]                   win_found;
  vaddr_t   [NUM_THREADS-1:0]                   win_found_pc;
  fflags_t  [NUM_THREADS-1:0]                   win_found_fflags;
  vaddr_t   [NUM_THREADS-1:0]                   last_pc_r;
  vaddr_t                                       last_pc_nxt;
  seq_t     [NUM_THREADS-1:0]                   trim_seq;

  // exceptions, errors and trap hand-off
  logic     [NUM_THREADS-1:0]                   flush_pend;
  logic     [NUM_THREADS-1:0]                   trap_cand;
  logic     [NUM_THREADS-1:0]                   hang;
  logic     [NUM_THREADS-1:0]                   hang_second;
  logic     [NUM_THREADS-1:0]                   rollback_nr;
  logic     [NUM_THREADS-1:0]                   head_stop;
  tid_t                                         trap_cand_tid;
  vaddr_t   [NUM_THREADS-1:0]                   mcheck_pc;

  // retire select
  logic     [NUM_THREADS-1:0]                   ready_early;
  logic     [NUM_THREADS-1:0]                   room_hold_early;
  logic     [ HOLD_CASES-1:0]                   held_fits;
  logic     [ HOLD_CASES-1:0]                   held_by_err;
  logic                                         held_ok;
  logic                                         retire_valid;
  logic     [NUM_THREADS-1:0]                   harden_hold;
  logic     [NUM_THREADS-1:0]                   retire_thread;
  tid_t                                         retire_tid;
  tid_t                                         retire_last_r;
  logic     [   RETIRE_W-1:0]                   retire_mask;

  // committed fp flags
  fflags_t  [NUM_THREADS-1:0]                   fflags_r;
  fflags_t                                      fflags_retired;

  // retire trace, pc joins a cycle later
  logic                                         rt_clk;
  logic     [   RETIRE_W-1:0]                   rt_valid_r;
  tid_t                                         rt_tid_r;
  rt_lane_t [   RETIRE_W-1:0]                   rt_lane_r;
  logic     [     LANE_W-1:0]                   rt_first_r;
  rt_lane_t [   RETIRE_W-1:0]                   rt_lane_nxt;
  logic     [   RETIRE_W-1:0]                   rt_valid_nxt;
  logic     [   RETIRE_W-1:0]                   rt_nonretry_r;
  logic     [   RETIRE_W-1:0]                   rt_fflags_wr_r;
  fflags_t                                      rt_fflags_before_r;
  logic     [   RETIRE_W-1:0]                   rt_nonretry_nxt;
  logic     [   RETIRE_W-1:0]                   rt_fflags_wr_nxt;

  // a build without FP has no flags and no FP destinations at the head
  rob_rd_t  [NUM_THREADS-1:0][    RETIRE_W-1:0] head;

  always_comb begin
    head = i_head;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int l = 0; l < RETIRE_W; l++) begin
        head[t][l].dst_fp    = FP_EN && i_head[t][l].dst_fp;
        head[t][l].fflags    = FP_EN ? i_head[t][l].fflags : '0;
        head[t][l].fflags_wr = FP_EN && i_head[t][l].fflags_wr;
      end
    end
  end

  // head row lanes
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_live[t] = 1'b0;
      for (int l = 0; l < RETIRE_W; l++) begin
        lane_live[t][l] = i_head_valid[t] && head[t][l].valid;
        lane_clean[t][l] = lane_live[t][l] && head[t][l].done && !head[t][l].exc &&
            !head[t][l].res_err && !head[t][l].par_err &&
            !(i_kill[t].valid && seq_killed(head[t][l].seq, i_kill[t].seq));
        head_live[t] |= lane_live[t][l];
      end
    end
  end

  // The same lanes without the kill, and a thread with a kill retires nothing. A kill takes
  // the row from some lane on, so while any lane survives it the first lane is the same with
  // or without it, and the trap logic takes this one.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic any_bad;
      logic any_nonretry;
      any_bad = 1'b0;
      any_nonretry = 1'b0;
      ret_first[t] = '0;
      ret_res_err[t] = 1'b0;
      for (int l = RETIRE_W - 1; l >= 0; l--) begin
        ret_live[t][l] = i_head_live[t][l];
        ret_clean[t][l] = ret_live[t][l] && head[t][l].done && !head[t][l].exc &&
            !head[t][l].res_err && !i_head_bad[t][l];
        ret_res_err[t] |= ret_live[t][l] && head[t][l].done && head[t][l].res_err;
        any_bad |= ret_live[t][l] && i_head_bad[t][l];
        any_nonretry |= ret_live[t][l] && head[t][l].nonretry;
        if (ret_live[t][l]) begin
          ret_first[t] = LANE_W'(l);
        end
      end
      ret_first_uop[t] = head[t][ret_first[t]];
      first_killed[t] = i_kill[t].valid && seq_killed(ret_first_uop[t].seq, i_kill[t].seq);
      ret_any[t] = |ret_live[t];

      // a bad entry in a row that holds a non-retryable micro-op is a machine check
      ret_par_nr[t] = any_bad && any_nonretry;
    end
  end

  // head instruction and its issue point
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic in_inst;
      logic found;
      in_inst = 1'b1;
      found = 1'b0;
      inst_nonretry[t] = 1'b0;
      issue_lane[t] = ret_first[t];
      for (int l = 0; l < RETIRE_W; l++) begin
        head_inst[t][l] = in_inst && ret_live[t][l];
        in_inst = in_inst && !(head_inst[t][l] && head[t][l].inst_end);
        inst_nonretry[t] |= head_inst[t][l] && head[t][l].nonretry;
        if (head_inst[t][l] && !found &&
            !(head[t][l].done && !head[t][l].exc && !head[t][l].res_err)) begin
          found = 1'b1;
          issue_lane[t] = LANE_W'(l);
        end
      end
    end
  end

  // retirable prefix of each thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [CNT_W-1:0] int_cnt;
      logic [CNT_W-1:0] fp_cnt;
      logic [RETIRE_W-1:0] take;
      logic run;
      logic room_ok;
      logic nonretry_ok;
      logic end_seen;

      int_cnt = '0;
      fp_cnt = '0;
      run = 1'b1;
      for (int l = 0; l < RETIRE_W; l++) begin
        if (ret_live[t][l] && head[t][l].dst_valid) begin
          if (head[t][l].dst_fp) begin
            fp_cnt = fp_cnt + 1'b1;
          end else begin
            int_cnt = int_cnt + 1'b1;
          end
        end
        room_ok = (ROOM_W'(int_cnt) <= i_shadow_room[DOM_INT]) &&
            ((fp_cnt == '0) || (FP_EN && (ROOM_W'(fp_cnt) <= i_shadow_room[FP_DOM])));
        nonretry_ok = !head[t][l].nonretry || (window_empty[t] && head_inst[t][l]);
        if (LANE_W'(l) >= ret_first[t]) begin
          run = run && ret_clean[t][l] && room_ok && nonretry_ok;
        end
        take[l] = run && (LANE_W'(l) >= ret_first[t]);
      end

      // whole instructions only
      end_seen = 1'b0;
      for (int l = RETIRE_W - 1; l >= 0; l--) begin
        end_seen = end_seen || (take[l] && head[t][l].inst_end);
        lane_mask[t][l] = take[l] && end_seen;
      end

      // A pending interrupt or head flush stops retire. A non-retryable lane of the head
      // instruction may already have issued, so that instruction still retires whole, in a
      // later cycle if its other lanes are not done, unless the flush is a rollback of both
      // threads, which ends in a machine check instead.
      if (i_irq[t] || flush_pend[t]) begin
        lane_mask[t] &= (inst_nonretry[t] && !rollback_nr[t]) ? head_inst[t] : '0;
      end
    end
  end


  // exceptions, result errors, head flushes and trap hand-off
  wb_commit_trap #(
      .NUM_HEAD_PORTS(NUM_HEAD_PORTS)
  ) u_trap (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_kill             (i_kill),
      .i_retire_block     (i_retire_block),
      .i_ckstop           (i_ckstop),
      .i_rb_start         (i_rb_start),
      .i_head_row         (i_head_row),
      .i_head             (head),
      .i_lane_live        (lane_live),
      .i_lane_clean       (lane_clean),
      .i_head_live        (head_live),
      .i_head_any         (ret_any),
      .i_head_inst        (head_inst),
      .i_inst_nonretry    (inst_nonretry),
      .i_first_lane       (ret_first),
      .i_first_uop        (ret_first_uop),
      .i_first_killed     (first_killed),
      .i_tval             (i_tval),
      .i_retired          (retire_thread),
      .i_window_empty     (window_empty),
      .i_harden           (harden_r),
      .i_iss_valid        (i_iss_valid),
      .i_iss_tid          (i_iss_tid),
      .i_iss_rob          (i_iss_rob),
      .o_head_stop        (head_stop),
      .o_nr_seen          (o_nr_seen),
      .i_head_flush       (i_head_flush),
      .i_head_flush_reason(i_head_flush_reason),
      .i_flush_taken      (i_flush_taken),
      .i_hang_limit       (i_hang_limit),
      .o_evt_hang         (o_evt_hang),
      .o_hang             (hang),
      .o_hang_second      (hang_second),
      .o_flush_pend       (flush_pend),
      .o_rollback_nr      (rollback_nr),
      .o_head_err_nonretry(o_head_err_nonretry),
      .o_head_err_taken   (o_head_err_taken),
      .o_evt_retry        (o_evt_retry),
      .i_retry_state      (i_retry_state),
      .o_esc_req          (o_esc_req),
      .o_esc_seq          (o_esc_seq),
      .o_mcheck_req       (o_mcheck_req),
      .o_err              (o_err),
      .o_flush_req        (o_flush_req),
      .o_flush_seq        (o_flush_seq),
      .o_flush_reason     (o_flush_reason),
      .o_trap_cand        (trap_cand),
      .o_trap_cand_tid    (trap_cand_tid),
      .i_irq              (i_irq),
      .i_irq_cause        (i_irq_cause),
      .i_mcheck_kill      (i_mcheck_kill),
      .o_trap_valid       (o_trap_valid),
      .o_trap             (o_trap),
      .o_refetch          (o_refetch),
      .o_trap_lane        (o_trap_lane)
  );

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ready_early[t] = (|lane_mask[t]) && !i_retire_block[t] && !(|trap_cand) && !hang[t] &&
          !win_full[t] && !i_ckstop[t] && !i_kill[t].valid;
    end
  end

  // held room of both domains for every value of the room hold
  always_comb begin
    for (int h = 0; h < HOLD_CASES; h++) begin
      held_fits[h] = 1'b1;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        held_fits[h] &= i_shadow_held_ok[d][h];
      end
    end
  end

  // held room for every value of the error hold
  always_comb begin
    for (int e = 0; e < HOLD_CASES; e++) begin
      held_by_err[e] = held_fits[NUM_THREADS'(e)|room_hold_early];
    end
  end

  // Retire select. The error hold comes late, so the thread and its lanes are picked without
  // it, and it only picks the held room flag that gates the result. The pick leaves ungated,
  // and the glue of wb_top applies the same flag, so the error hold does not cross the unit.
  assign held_ok      = held_by_err[i_err_hold];
  assign retire_tid   = rr_pick(ready_early, retire_last_r);
  assign retire_valid = held_ok && (|ready_early);
  assign retire_mask  = retire_valid ? lane_mask[retire_tid] : '0;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      retire_thread[t] = retire_valid && (retire_tid == tid_t'(t));
    end
  end

  assign o_retire_pick      = |ready_early;
  assign o_retire_tid       = retire_tid;
  assign o_retire_pick_mask = (|ready_early) ? lane_mask[retire_tid] : '0;
  assign o_held_by_err      = held_by_err;
  assign o_pc_rd_row        = (|trap_cand) ? i_head_row[trap_cand_tid] : i_head_row[retire_tid];

  // committed map writes and shadow pushes
  always_comb begin
    for (int l = 0; l < RETIRE_W; l++) begin
      o_retire_pick_map[l].valid = o_retire_pick_mask[l] && head[retire_tid][l].dst_valid;
      o_retire_pick_map[l].tid = retire_tid;
      o_retire_pick_map[l].seq = head[retire_tid][l].seq;
      o_retire_pick_map[l].fp = head[retire_tid][l].dst_fp;
      o_retire_pick_map[l].arch = head[retire_tid][l].dst_arch;
      o_retire_pick_map[l].new_tag = head[retire_tid][l].new_tag;
      o_retire_pick_map[l].prev_tag = head[retire_tid][l].prev_tag;
      o_retire_cand[l] = ret_live[retire_tid][l] && head[retire_tid][l].dst_valid &&
          (LANE_W'(l) >= ret_first[retire_tid]);
    end
  end

  // accrued flags
  always_comb begin
    fflags_retired = fflags_r[retire_tid];
    for (int l = 0; l < RETIRE_W; l++) begin
      if (retire_mask[l]) begin
        if (head[retire_tid][l].fflags_wr) begin
          fflags_retired = head[retire_tid][l].fflags;
        end else begin
          fflags_retired = fflags_retired | head[retire_tid][l].fflags;
        end
      end
    end
  end

  // a rollback to X trims the retire point and the delay line to X - 1
  function automatic seq_t trim(seq_t seq, logic en, seq_t last);
    return (en && seq_older(last, seq)) ? last : seq;
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      trim_seq[t] = i_rb_seq[t] - 1'b1;
    end
  end

  // the new retire point is the youngest retired lane; a rollback start blocks
  // retire, so only the kept point needs the trim
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      keep_point[t] = trim(retire_seq_r[t], i_rb_start[t], trim_seq[t]);
      retire_seq_nxt[t] = keep_point[t];
      for (int l = 0; l < RETIRE_W; l++) begin
        if (retire_thread[t] && retire_mask[l]) begin
          retire_seq_nxt[t] = head[t][l].seq;
        end
      end
    end
  end

  // the delay line takes this cycle's retire point, so a micro-op retired in
  // cycle r reaches H at the end of r+12; a held cycle holds H only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_seq_r <= {NUM_THREADS{SEQ_RESET}};
      delay_r <= {(NUM_THREADS * HARDEN_DELAY) {SEQ_RESET}};
      harden_r <= {NUM_THREADS{SEQ_RESET}};
      capped_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        retire_seq_r[t] <= retire_seq_nxt[t];
        delay_r[t][0]   <= retire_seq_nxt[t];
        for (int k = 1; k < HARDEN_DELAY - 1; k++) begin
          delay_r[t][k] <= delay_r[t][k-1];
        end
        delay_r[t][HARDEN_DELAY-1] <= o_harden_ahead[t];
        harden_r[t] <= harden_nxt[t];
        capped_r[t] <= {capped_r[t][HARDEN_DELAY-3:0] | {(HARDEN_DELAY - 2) {i_rb_start[t]}}, 1'b0};
      end
    end
  end

  // A stage is trimmed only as it enters the last one. A rollback flags the stages before it
  // and keeps one limit, the older of its own X - 1 and a limit still in use. Two rollbacks
  // close together can hold H back for up to twelve cycles this way, which only delays
  // hardening.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic keep_cap;
      logic ahead_old;
      logic ahead_new;
      keep_cap   = (|capped_r[t]) && seq_older(cap_r[t], trim_seq[t]);
      cap_nxt[t] = (i_rb_start[t] && !keep_cap) ? trim_seq[t] : cap_r[t];

      // next cycle's H without a hold, with both limits compared in parallel
      ahead_old  = seq_older(cap_r[t], delay_r[t][HARDEN_DELAY-2]);
      ahead_new  = seq_older(trim_seq[t], delay_r[t][HARDEN_DELAY-2]);
      if (i_rb_start[t]) begin
        ahead_capped[t] = keep_cap ? ahead_old : ahead_new;
      end else begin
        ahead_capped[t] = capped_r[t][HARDEN_DELAY-2] && ahead_old;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cap_r <= cap_nxt;
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      window_empty[t] = (harden_r[t] == retire_seq_r[t]);
    end
  end

  // the shadow queues pop in the hardening cycle itself, so at four retires a
  // cycle the 48 entries of twelve cycles are enough; the hold is late, so the
  // free list forms both outcomes from the two flop values and selects
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      harden_hold[t] = i_err_hold[t] || i_rb_hold[t] || o_esc_req[t] || i_mcheck_next[t];
      harden_nxt[t] = harden_hold[t] ? harden_r[t] : delay_r[t][HARDEN_DELAY-1];
      o_harden_nxt[t] = delay_r[t][HARDEN_DELAY-1];
      o_harden_ahead[t] = ahead_capped[t] ? cap_nxt[t] : delay_r[t][HARDEN_DELAY-2];
    end
  end

  // The room check of retire takes a superset of the hold that is formed without the kill and
  // without the machine-check request, which both pass the head compare. Any result error or
  // non-retryable bad entry at the head, a rollback flush that meets an issued non-retryable
  // micro-op and any armed second hang count as a hold, and so does the error hold, which
  // is left out here because it arrives late.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      room_hold_early[t] = i_rb_hold[t] || i_mcheck_early[t] || ret_res_err[t] || ret_par_nr[t] ||
          hang_second[t] || rollback_nr[t];
    end
  end

  assign o_harden_cur   = harden_r;
  assign o_retire_seq   = retire_seq_r;
  assign o_window_empty = window_empty & ~head_stop;
  assign o_st_rel_seq   = harden_r;

  // release is valid in every cycle out of reset, including the first
  assign o_st_rel_valid = {NUM_THREADS{i_rst_n}};

  // The execute-at-head match takes the first lane of the head instruction that is not done
  // without an exception or a result error, so a non-retryable micro-op inside an instruction
  // issues after the micro-ops before it. The schedulers drop a killed entry in the kill
  // cycle, so the lanes are taken without the kill.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_head_seq[t] = {head[t][0].seq[SEQ_W-1:LANE_W], issue_lane[t]};
    end
  end

  // fp flags, restored by a rollback from the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fflags_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (win_found[t]) begin
          fflags_r[t] <= win_found_fflags[t];
        end else if (retire_thread[t]) begin
          fflags_r[t] <= fflags_retired;
        end
      end
    end
  end

  assign o_fflags = fflags_r;

  // arbitration state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_last_r <= '0;
    end else if (retire_valid) begin
      retire_last_r <= retire_tid;
    end
  end

  // a machine check names the oldest micro-op of the window, or the last
  // retired one when the window is empty
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      mcheck_pc[t] = win_empty[t] ? last_pc_r[t] : win_oldest_pc[t];
    end
  end

  // retire trace, compacted by the first retired lane
  always_comb begin
    for (int k = 0; k < RETIRE_W; k++) begin
      logic [LANE_W-1:0] src;
      src = ret_first[retire_tid] + LANE_W'(k);
      rt_valid_nxt[k] = retire_mask[src];
      rt_lane_nxt[k].seq = {head[retire_tid][0].seq[SEQ_W-1:LANE_W], src};
      rt_lane_nxt[k].rob = {i_head_row[retire_tid], src};
      rt_lane_nxt[k].pc = '0;
      rt_lane_nxt[k].inst_end = head[retire_tid][src].inst_end;
      rt_lane_nxt[k].dst_valid = head[retire_tid][src].dst_valid;
      rt_lane_nxt[k].dst_fp = head[retire_tid][src].dst_fp;
      rt_lane_nxt[k].dst_arch = head[retire_tid][src].dst_arch;
      rt_lane_nxt[k].dst_tag = head[retire_tid][src].new_tag;
      rt_lane_nxt[k].fflags = head[retire_tid][src].fflags;
      rt_nonretry_nxt[k] = head[retire_tid][src].nonretry;
      rt_fflags_wr_nxt[k] = head[retire_tid][src].fflags_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_valid_r <= '0;
    end else begin
      rt_valid_r <= rt_valid_nxt;
    end
  end

  // trace data behind a clock gate, written only by a retire
  wb_clk_gate u_gate (
      .i_clk    (i_clk),
      .i_en     (retire_valid),
      .i_test_en(1'b0),
      .o_gclk   (rt_clk)
  );

  always_ff @(posedge rt_clk) begin
    rt_tid_r <= retire_tid;
    rt_lane_r <= rt_lane_nxt;
    rt_first_r <= ret_first[retire_tid];
    rt_nonretry_r <= rt_nonretry_nxt;
    rt_fflags_wr_r <= rt_fflags_wr_nxt;
    rt_fflags_before_r <= fflags_r[retire_tid];
  end

  // pc of the last retired micro-op of each thread, behind a clock gate that
  // stays open in reset
  always_comb begin
    last_pc_nxt = i_rt_pc[0];
    for (int k = 1; k < RETIRE_W; k++) begin
      if (rt_valid_r[k]) begin
        last_pc_nxt = i_rt_pc[k];
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_last_pc
    logic   last_pc_clk;
    vaddr_t last_pc_q;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (!i_rst_n || (rt_valid_r[0] && (rt_tid_r == tid_t'(t)))),
        .i_test_en(1'b0),
        .o_gclk   (last_pc_clk)
    );

    always_ff @(posedge last_pc_clk) begin
      if (!i_rst_n) begin
        last_pc_q <= '0;
      end else begin
        last_pc_q <= last_pc_nxt;
      end
    end

    assign last_pc_r[t] = last_pc_q;
  end

  // window of retired groups, one per thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_window
    vaddr_t  [RETIRE_W-1:0] push_pc;
    fflags_t [RETIRE_W-1:0] push_fflags;
    logic    [RETIRE_W-2:0] rt_inst_end;

    always_comb begin
      for (int k = 0; k < RETIRE_W; k++) begin
        push_pc[k] = i_rt_pc[k];
        push_fflags[k] = rt_lane_r[k].fflags;
      end
      for (int k = 0; k < RETIRE_W - 1; k++) begin
        rt_inst_end[k] = rt_lane_r[k].inst_end;
      end
    end

    wb_commit_window u_window (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_push              (rt_valid_r[0] && (rt_tid_r == tid_t'(t))),
        .i_push_seq          (rt_lane_r[0].seq),
        .i_push_valid        (rt_valid_r),
        .i_push_pc           (push_pc),
        .i_push_fflags_before(rt_fflags_before_r),
        .i_push_fflags       (push_fflags),
        .i_push_fflags_wr    (rt_fflags_wr_r),
        .i_push_nonretry     (rt_nonretry_r),
        .i_push_inst_end     (rt_inst_end),
        .i_harden            (harden_r[t]),
        .i_trim              (i_rb_start[t]),
        .i_trim_seq          (i_rb_seq[t]),
        .o_found             (win_found[t]),
        .o_found_pc          (win_found_pc[t]),
        .o_found_fflags      (win_found_fflags[t]),
        .o_found_nonretry    (o_rb_nonretry[t]),
        .o_found_inst_seq    (o_rb_inst_seq[t]),
        .i_read_oldest       (i_mcheck_next[t]),
        .o_full              (win_full[t]),
        .o_empty             (win_empty[t]),
        .o_oldest_pc         (win_oldest_pc[t])
    );
  end

  assign o_rb_pc = win_found_pc;

  always_comb begin
    for (int k = 0; k < RETIRE_W; k++) begin
      o_rt_valid[k] = rt_valid_r[k];
      o_rt_lane[k]  = rt_lane_r[k];
    end
  end

  assign o_rt_tid = rt_tid_r;
  assign o_rt_first = rt_first_r;
  assign o_mcheck_pc = mcheck_pc;

`ifndef SYNTHESIS
  logic [RETIRE_W-1:0] retire_bad;
  logic [RETIRE_W-1:0] retire_gap;
  logic [RETIRE_W-1:0] retire_prev;
  logic [RETIRE_W-1:0] retire_first;

  assign retire_prev  = {retire_mask[RETIRE_W-2:0], 1'b0};
  assign retire_first = RETIRE_W'(1) << ret_first[o_retire_tid];
  assign retire_gap   = retire_mask & ~retire_prev & ~retire_first;

  always_comb begin
    for (int l = 0; l < RETIRE_W; l++) begin
      retire_bad[l] = retire_mask[l] && !(lane_live[o_retire_tid][l] &&
          head[o_retire_tid][l].done && !head[o_retire_tid][l].exc);
    end
  end

  // in order from the first live lane, done lanes only
  a_retire_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_bad == '0);

  a_retire_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_gap == '0);

  a_retire_after_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_valid |-> seq_older(
      retire_seq_r[o_retire_tid], ret_first_uop[o_retire_tid].seq
  ));

  a_retire_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_valid |-> !i_retire_block[o_retire_tid]);

  a_retire_one_thread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(retire_thread));

  a_retire_not_in_rollback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rb_start & ~i_retire_block) == '0);

  a_retire_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_valid |-> !i_kill[o_retire_tid].valid);

  logic [RETIRE_W-1:0] retire_nonretry;

  always_comb begin
    for (int l = 0; l < RETIRE_W; l++) begin
      retire_nonretry[l] = retire_mask[l] && head[o_retire_tid][l].nonretry;
    end
  end

  // a non-retryable lane retires with its own instruction at the head and the window empty
  a_nonretry_retire_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_nonretry != '0 |-> window_empty[o_retire_tid] &&
      ((retire_nonretry & ~head_inst[o_retire_tid]) == '0));

  // the whole room hold
  logic [NUM_THREADS-1:0] room_hold;

  assign room_hold = i_err_hold | room_hold_early;

  a_room_hold_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (harden_hold & ~room_hold) == '0);

  a_held_ok_of_room_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_ok == held_fits[room_hold]);

  // the delay line trimmed at every stage, against which the limit is checked
  seq_t [NUM_THREADS-1:0][HARDEN_DELAY-1:0] trimmed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trimmed_r <= {(NUM_THREADS * HARDEN_DELAY) {SEQ_RESET}};
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        trimmed_r[t][0] <= retire_seq_nxt[t];
        for (int k = 1; k < HARDEN_DELAY; k++) begin
          trimmed_r[t][k] <= trim(trimmed_r[t][k-1], i_rb_start[t], trim_seq[t]);
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert
    a_cap_not_past_trim :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !seq_older(
        trimmed_r[t][HARDEN_DELAY-1], delay_r[t][HARDEN_DELAY-1]
    ));

    // the trace takes the row part of every lane's sequence number from lane 0
    for (genvar l = 0; l < RETIRE_W; l++) begin : g_lane
      a_head_seq_in_row :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          ret_live[t][l] |-> head[t][l].seq == {head[t][0].seq[SEQ_W-1:LANE_W], LANE_W'(l)});
    end

    a_harden_behind_retire :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !seq_older(
        retire_seq_r[t], harden_r[t]
    ));

    a_harden_forward :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> !seq_older(
        harden_r[t], $past(harden_r[t])
    ));
  end
`endif

endmodule
