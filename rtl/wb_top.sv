module wb_top
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // decode queues
    input  logic     [NUM_THREADS-1:0][RENAME_W-1:0] i_dec_valid,
    output logic     [NUM_THREADS-1:0][RENAME_W-1:0] o_dec_ready,
    input  dec_uop_t [NUM_THREADS-1:0][RENAME_W-1:0] i_dec_uop,

    // issue to the execution cluster
    output logic     [NUM_PORTS-1:0] o_iss_valid,
    output iss_pkt_t [NUM_PORTS-1:0] o_iss_pkt,
    output logic     [NUM_PORTS-1:0] o_iss_cancel,

    // completion and variable-latency wakeup
    input logic  [NUM_PORTS-1:0] i_cmpl_valid,
    input cmpl_t [NUM_PORTS-1:0] i_cmpl,
    input logic  [          1:0] i_vwake_valid,
    input ptag_t [          1:0] i_vwake_tag,
    input logic                  i_cluster_err,

    // branch resolution
    input logic    i_br_valid,
    input br_rsl_t i_br,

    // load-store unit
    input logic      [NUM_MEM_PORTS-1:0] i_lsu_rpt_valid,
    input lsu_rpt_t  [NUM_MEM_PORTS-1:0] i_lsu_rpt,
    input logic                          i_lsu_ordv_valid,
    input uop_ref_t                      i_lsu_ordv,
    input logic                          i_lsu_fill_valid,
    input lsu_fill_t                     i_lsu_fill,

    // store release
    output logic [NUM_THREADS-1:0] o_st_rel_valid,
    output seq_t [NUM_THREADS-1:0] o_st_rel_seq,

    // kill and refetch
    output kill_t [NUM_THREADS-1:0] o_kill,

    // trap unit
    output logic    [NUM_THREADS-1:0] o_trap_valid,
    output trap_t   [NUM_THREADS-1:0] o_trap,
    input  logic    [NUM_THREADS-1:0] i_irq,
    input  cause_t  [NUM_THREADS-1:0] i_irq_cause,
    output fflags_t [NUM_THREADS-1:0] o_fflags,

    // retire trace
    output logic     [   RETIRE_W-1:0] o_rt_valid,
    output tid_t                       o_rt_tid,
    output rt_lane_t [   RETIRE_W-1:0] o_rt_lane,
    output seq_t     [NUM_THREADS-1:0] o_rt_harden,
    output logic     [NUM_THREADS-1:0] o_rt_rollback,
    output seq_t     [NUM_THREADS-1:0] o_rt_rollback_seq,
    output logic     [NUM_THREADS-1:0] o_rt_ckstop,

    // apb4 slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr
);

  localparam int NUM_UNIT_ERR = 6;
  localparam int NUM_ERR = NUM_UNIT_ERR + 3;
  localparam int E_CLASSIFY = NUM_UNIT_ERR;
  localparam int E_COMMIT = NUM_UNIT_ERR + 1;
  localparam int E_RECOVER = NUM_UNIT_ERR + 2;

  // CSR writes issue on ALU/BR, fences and MMIO loads on the memory ports
  localparam int NUM_HEAD_PORTS = 3;
  localparam int HOLD_CASES = 1 << NUM_THREADS;
  localparam int HEAD_PORTS[NUM_HEAD_PORTS] = '{P_ALUBR, P_MEM0, P_MEM1};

  // recovery
  ikill_t       [     NUM_THREADS-1:0]                                 kill;
  logic         [     NUM_THREADS-1:0]                                 rename_block;
  logic         [     NUM_THREADS-1:0]                                 retire_block;
  logic                                                                ckpt_read;
  tid_t                                                                ckpt_read_tid;
  ckpt_id_t                                                            ckpt_read_id;
  logic                                                                ckpt_restore;
  tid_t                                                                ckpt_restore_tid;
  ckpt_id_t                                                            ckpt_restore_id;
  logic                                                                ckpt_bad;
  ckpt_mask_t   [     NUM_THREADS-1:0]                                 ckpt_free;
  logic         [     NUM_THREADS-1:0]                                 copy_commit;
  logic         [     NUM_THREADS-1:0]                                 inflight_release;
  logic                                                                walk_req;
  tid_t                                                                walk_req_tid;
  logic         [     NUM_THREADS-1:0]                                 walk_pending;
  logic                                                                walk_valid;
  tid_t                                                                walk_tid;
  seq_t                                                                walk_seq;
  walk_lane_t   [          WALK_W-1:0]                                 walk_lane;
  logic         [     NUM_THREADS-1:0]                                 walk_drop;
  logic         [          WALK_W-1:0]                                 walk_free;
  walk_lane_t   [          WALK_W-1:0]                                 walk_free_lane;

  // caps
  thread_caps_t [     NUM_THREADS-1:0]                                 caps;
  logic         [                 7:0]                                 starve_limit;
  logic         [                 7:0]                                 replay_limit;
  logic         [                 7:0]                                 replay_backoff;

  // rename path
  logic         [       ROB_CNT_W-1:0]                                 rob_free_rows;
  logic         [     NUM_THREADS-1:0][  ROB_CNT_W-1:0]                rob_thread_rows;
  rob_row_t                                                            rob_alloc_row;
  seq_t         [     NUM_THREADS-1:0]                                 rob_alloc_seq;
  logic                                                                rob_alloc;
  tid_t                                                                rob_alloc_tid;
  logic                                                                rob_wr_valid;
  tid_t                                                                rob_wr_tid;
  rob_row_t                                                            rob_wr_row;
  logic         [        RENAME_W-1:0]                                 rob_wr_lane;
  logic         [        RENAME_W-1:0]                                 rob_wr_done;
  rob_wr_t      [        RENAME_W-1:0]                                 rob_wr;
  vaddr_t                                                              rob_wr_pc;
  logic         [        RENAME_W-1:1][            1:0]                rob_wr_pc_step;
  logic         [           IMM_W-1:0]                                 rob_wr_tval;
  logic         [     NUM_DOMAINS-1:0][            2:0]                fl_avail;
  logic         [        RENAME_W-1:0]                                 fl_alloc;
  logic         [        RENAME_W-1:0]                                 fl_alloc_fp;
  ptag_t        [        RENAME_W-1:0]                                 fl_new_tag;
  logic                                                                d1_valid;
  tid_t                                                                d1_tid;
  seq_t                                                                d1_seq;
  d1_lane_t     [        RENAME_W-1:0]                                 d1_lane;
  ptag_t        [        RENAME_W-1:0][    NUM_SRC-1:0]                rat_src_tag;
  ptag_t        [        RENAME_W-1:0][    NUM_SRC-1:0]                d2_src_tag;
  logic         [        RENAME_W-1:0][    NUM_SRC-1:0]                d2_src_ready;
  poison_t      [        RENAME_W-1:0][    NUM_SRC-1:0]                d2_src_poison;
  ptag_t        [        RENAME_W-1:0]                                 rat_prev_tag;
  logic                                                                ckpt_alloc;
  tid_t                                                                ckpt_alloc_tid;
  ckpt_id_t                                                            ckpt_alloc_id;
  logic         [          LANE_W-1:0]                                 ckpt_alloc_lane;
  ckpt_mask_t   [     NUM_THREADS-1:0]                                 ckpt_valid;
  seq_t         [     NUM_THREADS-1:0][   NUM_CKPT-1:0]                ckpt_seq;
  ptag_t        [     NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] cmap;

  // schedulers
  logic         [      NUM_QUEUES-1:0][   IQ_CNT_W-1:0]                iq_free;
  logic         [      NUM_QUEUES-1:0][   IQ_CNT_W-1:0]                iq_free_entries;
  logic         [      NUM_QUEUES-1:0][NUM_THREADS-1:0][ IQ_CNT_W-1:0] iq_thread_cnt;
  logic         [      NUM_QUEUES-1:0][   RENAME_W-1:0]                iq_wr_valid;
  logic         [        RENAME_W-1:0][    NUM_SRC-1:0]                rat_src_ready;
  iq_uop_t      [        RENAME_W-1:0]                                 disp_iq_wr_uop;
  iq_uop_t      [        RENAME_W-1:0]                                 iq_wr_uop;
  wake_t        [        NUM_WAKE-1:0]                                 wake;
  wake_t        [                 3:0]                                 int_wake;
  wake_t        [                 1:0]                                 fp_wake;
  poison_t                                                             poison_kill;
  poison_t                                                             poison_clear;
  poison_slot_t                                                        poison_slot;

  // commit
  logic         [     NUM_THREADS-1:0]                                 head_valid;
  rob_row_t     [     NUM_THREADS-1:0]                                 head_row;
  rob_rd_t      [     NUM_THREADS-1:0][   RETIRE_W-1:0]                head;
  logic         [     NUM_THREADS-1:0][   RETIRE_W-1:0]                head_live;
  logic         [     NUM_THREADS-1:0][   RETIRE_W-1:0]                head_bad;
  logic         [     NUM_THREADS-1:0][       XLEN-1:0]                head_tval;
  logic                                                                retire_valid;
  tid_t                                                                retire_tid;
  logic         [        RETIRE_W-1:0]                                 retire_mask;
  rob_row_t                                                            pc_rd_row;
  vaddr_t       [        RENAME_W-1:0]                                 pc_rd;
  logic         [     NUM_THREADS-1:0]                                 commit_trap_valid;
  trap_t        [     NUM_THREADS-1:0]                                 commit_trap;
  logic         [          LANE_W-1:0]                                 trap_lane;
  vaddr_t       [     NUM_THREADS-1:0]                                 mcheck_pc;
  rt_lane_t     [        RETIRE_W-1:0]                                 commit_rt_lane;
  logic         [          LANE_W-1:0]                                 rt_first;
  vaddr_t       [        RETIRE_W-1:0]                                 rt_pc;
  logic         [        RENAME_W-1:0]                                 ordv_end;
  vaddr_t       [        RENAME_W-1:0]                                 ordv_pc;
  logic                                                                alubr_pc_rd_valid;
  rob_idx_t                                                            alubr_pc_rd_idx;
  vaddr_t                                                              alubr_pc;
  logic                                                                alubr_pc_busy;
  retire_map_t  [        RETIRE_W-1:0]                                 retire_map;
  logic         [        RETIRE_W-1:0]                                 retire_cand;
  logic         [     NUM_DOMAINS-1:0][     SHADOW_W:0]                shadow_room;
  logic         [     NUM_DOMAINS-1:0][ HOLD_CASES-1:0]                shadow_held_ok;
  seq_t         [     NUM_THREADS-1:0]                                 harden_cur;
  seq_t         [     NUM_THREADS-1:0]                                 harden_nxt;
  seq_t         [     NUM_THREADS-1:0]                                 harden_ahead;
  logic         [     NUM_THREADS-1:0]                                 harden_hold;
  logic                                                                retire_pick;
  logic         [        RETIRE_W-1:0]                                 retire_pick_mask;
  retire_map_t  [        RETIRE_W-1:0]                                 retire_pick_map;
  logic         [(1<<NUM_THREADS)-1:0]                                 held_by_err;
  logic                                                                retire_ok;
  seq_t         [     NUM_THREADS-1:0]                                 retire_seq;
  logic         [     NUM_THREADS-1:0]                                 flush_req;
  seq_t         [     NUM_THREADS-1:0]                                 flush_seq;
  kill_reason_e [     NUM_THREADS-1:0]                                 flush_reason;
  logic         [     NUM_THREADS-1:0]                                 flush_taken;
  seq_t         [     NUM_THREADS-1:0]                                 head_seq;
  logic         [     NUM_THREADS-1:0][   RETIRE_W-1:0]                nr_seen;
  logic         [     NUM_THREADS-1:0][   RETIRE_W-1:0]                nr_lanes;
  logic         [     NUM_THREADS-1:0]                                 window_empty;
  logic         [     NUM_THREADS-1:0]                                 err_hold;
  logic                                                                err_hold_any;

  // rollback, retry and check-stop
  err_act_t     [     NUM_THREADS-1:0]                                 err_act;
  logic                                                                err_pending;
  logic                                                                iss_err_int;
  logic                                                                iss_err_mem;
  logic                                                                iss_err_fp;
  logic                                                                iss_hold;
  logic         [     NUM_THREADS-1:0]                                 rb_start;
  seq_t         [     NUM_THREADS-1:0]                                 rb_seq;
  logic         [     NUM_THREADS-1:0]                                 rb_hold;
  vaddr_t       [     NUM_THREADS-1:0]                                 rb_pc;
  logic         [     NUM_THREADS-1:0]                                 rb_nonretry;
  seq_t         [     NUM_THREADS-1:0]                                 rb_inst_seq;
  logic         [     NUM_THREADS-1:0]                                 rb_done;
  logic         [     NUM_THREADS-1:0]                                 rb_busy;
  logic         [     NUM_THREADS-1:0]                                 ckstop_entry;
  logic         [     NUM_THREADS-1:0]                                 ckstop;
  logic         [     NUM_THREADS-1:0]                                 mcheck_next;
  logic         [     NUM_THREADS-1:0]                                 mcheck_early;
  logic         [          HANG_W-1:0]                                 hang_limit;
  logic         [     NUM_THREADS-1:0]                                 evt_hang;
  logic         [     NUM_THREADS-1:0]                                 evt_retry;
  logic         [     NUM_THREADS-1:0]                                 mcheck_kill;
  logic         [     NUM_THREADS-1:0]                                 head_err_nonretry;
  logic         [     NUM_THREADS-1:0]                                 head_err_taken;
  retry_state_e [     NUM_THREADS-1:0]                                 retry_state;
  logic         [     NUM_THREADS-1:0]                                 esc_req;
  seq_t         [     NUM_THREADS-1:0]                                 esc_seq;
  logic         [     NUM_THREADS-1:0]                                 mcheck_req;
  logic         [     NUM_THREADS-1:0]                                 refetch;
  vaddr_t                                                              refetch_pc;
  logic         [     NUM_THREADS-1:0]                                 head_flush;
  kill_reason_e [     NUM_THREADS-1:0]                                 head_flush_reason;
  logic         [     NUM_THREADS-1:0]                                 evt_rollback;

  // single-step retry
  logic         [     NUM_THREADS-1:0]                                 dec_take;
  logic         [     NUM_THREADS-1:0]                                 single_step;
  logic         [     NUM_THREADS-1:0]                                 step_block;
  logic         [     NUM_THREADS-1:0]                                 dispatch_block;

  // completions and resolution with the cancel of their packet dropped
  logic         [       NUM_PORTS-1:0]                                 cmpl_valid;
  logic                                                                br_valid;
  logic                                                                alubr_live;
  logic         [       NUM_PORTS-1:0]                                 iss_last_valid_r;
  logic         [       NUM_PORTS-1:0]                                 iss_valid;
  logic         [       NUM_PORTS-1:0]                                 iss_cancel;
  logic         [     NUM_THREADS-1:0][   RENAME_W-1:0]                dec_ready;
  logic         [     NUM_THREADS-1:0]                                 trap_valid;
  logic         [        RETIRE_W-1:0]                                 rt_valid;
  tid_t         [       NUM_PORTS-1:0]                                 iss_last_tid_r;
  seq_t         [       NUM_PORTS-1:0]                                 iss_last_seq_r;
  uop_part_e    [       NUM_PORTS-1:0]                                 iss_last_part_r;
  logic         [       NUM_PORTS-1:0]                                 cmpl_cancelled;

  // errors
  err_rpt_t     [         NUM_ERR-1:0]                                 err;

  // dispatch
  wb_dispatch u_dispatch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dec_valid      (i_dec_valid),
      .o_dec_ready      (dec_ready),
      .i_dec_uop        (i_dec_uop),
      .i_kill           (kill),
      .i_rename_block   (dispatch_block),
      .i_single_step    (single_step),
      .i_caps           (caps),
      .i_starve_limit   (starve_limit),
      .i_rob_free_rows  (rob_free_rows),
      .i_rob_thread_rows(rob_thread_rows),
      .i_rob_alloc_row  (rob_alloc_row),
      .i_rob_alloc_seq  (rob_alloc_seq),
      .o_rob_alloc      (rob_alloc),
      .o_rob_alloc_tid  (rob_alloc_tid),
      .o_rob_wr_valid   (rob_wr_valid),
      .o_rob_wr_tid     (rob_wr_tid),
      .o_rob_wr_row     (rob_wr_row),
      .o_rob_wr_lane    (rob_wr_lane),
      .o_rob_wr_done    (rob_wr_done),
      .o_rob_wr         (rob_wr),
      .o_rob_wr_pc      (rob_wr_pc),
      .o_rob_wr_pc_step (rob_wr_pc_step),
      .o_rob_wr_tval    (rob_wr_tval),
      .i_fl_avail       (fl_avail),
      .o_fl_alloc       (fl_alloc),
      .o_fl_alloc_fp    (fl_alloc_fp),
      .i_fl_new_tag     (fl_new_tag),
      .o_d1_valid       (d1_valid),
      .o_d1_tid         (d1_tid),
      .o_d1_seq         (d1_seq),
      .o_d1_lane        (d1_lane),
      .i_rat_src_ready  (rat_src_ready),
      .i_rat_src_tag    (rat_src_tag),
      .i_rat_prev_tag   (rat_prev_tag),
      .o_d2_src_tag     (d2_src_tag),
      .i_iq_free        (iq_free),
      .i_iq_free_entries(iq_free_entries),
      .i_iq_thread_cnt  (iq_thread_cnt),
      .o_iq_wr_valid    (iq_wr_valid),
      .o_iq_wr_uop      (disp_iq_wr_uop)
  );

  // The ready table read of D2 arrives late in the cycle, so it joins the
  // sources that are ready without it here, beside the scheduler write ports,
  // and passes through no other unit.
  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      iq_wr_uop[l] = disp_iq_wr_uop[l];
      for (int s = 0; s < NUM_SRC; s++) begin
        iq_wr_uop[l].src_ready[s]  = disp_iq_wr_uop[l].src_ready[s] || d2_src_ready[l][s];
        iq_wr_uop[l].src_poison[s] = disp_iq_wr_uop[l].src_ready[s] ? '0 : d2_src_poison[l][s];
      end
    end
  end

  // speculative maps, checkpoints, ready table
  wb_rat u_rat (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_kill            (kill),
      .i_d1_valid        (d1_valid),
      .i_d1_tid          (d1_tid),
      .i_d1_seq          (d1_seq),
      .i_d1_lane         (d1_lane),
      .i_new_tag         (fl_new_tag),
      .o_src_tag         (rat_src_tag),
      .o_src_ready       (rat_src_ready),
      .o_prev_tag        (rat_prev_tag),
      .i_d2_src_tag      (d2_src_tag),
      .o_d2_src_ready    (d2_src_ready),
      .o_d2_src_poison   (d2_src_poison),
      .o_ckpt_alloc      (ckpt_alloc),
      .o_ckpt_alloc_tid  (ckpt_alloc_tid),
      .o_ckpt_alloc_id   (ckpt_alloc_id),
      .o_ckpt_alloc_lane (ckpt_alloc_lane),
      .o_ckpt_valid      (ckpt_valid),
      .o_ckpt_seq        (ckpt_seq),
      .i_ckpt_read       (ckpt_read),
      .i_ckpt_read_tid   (ckpt_read_tid),
      .i_ckpt_read_id    (ckpt_read_id),
      .i_ckpt_restore    (ckpt_restore),
      .i_ckpt_restore_tid(ckpt_restore_tid),
      .i_ckpt_restore_id (ckpt_restore_id),
      .o_ckpt_bad        (ckpt_bad),
      .i_ckpt_free       (ckpt_free),
      .i_copy_commit     (copy_commit),
      .i_cmap            (cmap),
      .i_walk_valid      (walk_valid),
      .i_walk_tid        (walk_tid),
      .i_walk_lane       (walk_lane),
      .i_wake            (wake),
      .i_poison_kill     (poison_kill),
      .i_poison_clear    (poison_clear),
      .i_poison_slot     (poison_slot),
      .i_iss_err         (iss_err_int),
      .o_err             (err[0])
  );

  // free lists, committed maps, shadow queues
  wb_freelist u_freelist (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (d1_valid),
      .i_alloc_tid       (d1_tid),
      .i_alloc_lane      (fl_alloc),
      .i_alloc_fp        (fl_alloc_fp),
      .o_new_tag         (fl_new_tag),
      .o_avail           (fl_avail),
      .i_ckpt_alloc      (ckpt_alloc),
      .i_ckpt_alloc_tid  (ckpt_alloc_tid),
      .i_ckpt_alloc_id   (ckpt_alloc_id),
      .i_ckpt_alloc_lane (ckpt_alloc_lane),
      .i_ckpt_restore    (ckpt_restore),
      .i_ckpt_restore_tid(ckpt_restore_tid),
      .i_ckpt_restore_id (ckpt_restore_id),
      .i_ckpt_free       (ckpt_free),
      .i_inflight_release(inflight_release),
      .i_walk_valid      (walk_valid),
      .i_walk_tid        (walk_tid),
      .i_walk_lane       (walk_free_lane),
      .i_retire          (retire_map),
      .i_retire_cand     (retire_cand),
      .i_harden_cur      (harden_cur),
      .i_harden_nxt      (harden_nxt),
      .i_harden_ahead    (harden_ahead),
      .i_harden_hold     (harden_hold),
      .o_shadow_room     (shadow_room),
      .o_shadow_held_ok  (shadow_held_ok),
      .i_cmap_copy       (copy_commit),
      .o_cmap            (cmap),
      .i_rb_start        (rb_start),
      .i_rb_seq          (rb_seq),
      .i_ckstop          (ckstop_entry),
      .o_rb_busy         (rb_busy),
      .o_rb_done         (rb_done),
      .o_err             (err[1])
  );


  // a 1-cycle pipe reports in the cycle of its packet's cancel, so the report
  // of the packet that the port issued last cycle is dropped here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_last_valid_r <= '0;
    end else begin
      iss_last_valid_r <= iss_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      iss_last_tid_r[p]  <= o_iss_pkt[p].tid;
      iss_last_seq_r[p]  <= o_iss_pkt[p].seq;
      iss_last_part_r[p] <= o_iss_pkt[p].part;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cmpl_cancelled[p] = iss_cancel[p] && iss_last_valid_r[p] &&
          (i_cmpl[p].tid == iss_last_tid_r[p]) && (i_cmpl[p].seq == iss_last_seq_r[p]) &&
          (i_cmpl[p].part == iss_last_part_r[p]);
      cmpl_valid[p] = i_cmpl_valid[p] && !cmpl_cancelled[p];
    end
  end

  // a resolution comes with its branch's completion on ALU/BR, so it is taken only with that
  // completion, which the reorder buffer drops for a cancelled packet and for a branch that
  // is killed or already retired
  assign br_valid = i_br_valid && alubr_live;

  // a walk behind a bad checkpoint frees no register that the checkpoint has released
  always_comb begin
    for (int l = 0; l < WALK_W; l++) begin
      walk_free_lane[l] = walk_lane[l];
      walk_free_lane[l].valid = walk_lane[l].valid && walk_free[l];
    end
  end

  // reorder buffer
  wb_rob u_rob (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_kill             (kill),
      .i_alloc            (rob_alloc),
      .i_alloc_tid        (rob_alloc_tid),
      .o_alloc_row        (rob_alloc_row),
      .o_alloc_seq        (rob_alloc_seq),
      .o_free_rows        (rob_free_rows),
      .o_thread_rows      (rob_thread_rows),
      .i_wr_valid         (rob_wr_valid),
      .i_wr_tid           (rob_wr_tid),
      .i_wr_row           (rob_wr_row),
      .i_wr_lane          (rob_wr_lane),
      .i_wr_done          (rob_wr_done),
      .i_wr               (rob_wr),
      .i_wr_pc            (rob_wr_pc),
      .i_wr_pc_step       (rob_wr_pc_step),
      .i_wr_tval          (rob_wr_tval),
      .i_cmpl_valid       (cmpl_valid),
      .i_cmpl             (i_cmpl),
      .o_alubr_live       (alubr_live),
      .i_fill_valid       (i_lsu_fill_valid),
      .i_fill             (i_lsu_fill),
      .i_lsu_rpt_valid    (i_lsu_rpt_valid),
      .i_lsu_rpt          (i_lsu_rpt),
      .o_head_valid       (head_valid),
      .o_head_row         (head_row),
      .o_head             (head),
      .o_head_live        (head_live),
      .o_head_bad         (head_bad),
      .o_tval             (head_tval),
      .i_retire_valid     (retire_valid),
      .i_retire_tid       (retire_tid),
      .i_retire_mask      (retire_mask),
      .i_pc_rd_row        (pc_rd_row),
      .o_pc_rd            (pc_rd),
      .i_alubr_pc_rd_valid(alubr_pc_rd_valid),
      .i_alubr_pc_rd_idx  (alubr_pc_rd_idx),
      .o_alubr_pc         (alubr_pc),
      .o_alubr_pc_busy    (alubr_pc_busy),
      .i_ordv_valid       (i_lsu_ordv_valid),
      .i_ordv_tid         (i_lsu_ordv.tid),
      .i_ordv_row         (i_lsu_ordv.rob[ROB_IDX_W-1:LANE_W]),
      .o_ordv_end         (ordv_end),
      .o_ordv_pc          (ordv_pc),
      .i_walk_req         (walk_req),
      .i_walk_tid         (walk_req_tid),
      .o_walk_valid       (walk_valid),
      .o_walk_tid         (walk_tid),
      .o_walk_seq         (walk_seq),
      .o_walk_lane        (walk_lane),
      .o_walk_pending     (walk_pending),
      .i_walk_drop        (walk_drop),
      .o_err              (err[2])
  );

  // integer scheduler
  wb_iq_int u_iq_int (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_kill             (kill),
      .i_wr_valid         (iq_wr_valid[Q_INT1:Q_INT0]),
      .i_wr_uop           (iq_wr_uop),
      .o_free_cnt         (iq_free[Q_INT1:Q_INT0]),
      .o_free_entries     (iq_free_entries[Q_INT1:Q_INT0]),
      .o_thread_cnt       (iq_thread_cnt[Q_INT1:Q_INT0]),
      .i_wake             (wake),
      .o_wake             (int_wake),
      .i_poison_kill      (poison_kill),
      .i_poison_clear     (poison_clear),
      .i_head_seq         (head_seq),
      .i_window_empty     (window_empty),
      .o_alubr_pc_rd_valid(alubr_pc_rd_valid),
      .o_alubr_pc_rd_idx  (alubr_pc_rd_idx),
      .i_alubr_pc         (alubr_pc),
      .i_alubr_pc_busy    (alubr_pc_busy),
      .o_iss_valid        (iss_valid[P_ALUMD:P_ALU0]),
      .o_iss_pkt          (o_iss_pkt[P_ALUMD:P_ALU0]),
      .o_iss_cancel       (iss_cancel[P_ALUMD:P_ALU0]),
      .o_iss_err          (iss_err_int),
      .i_iss_hold         (iss_hold),
      .o_err              (err[3])
  );

  // issue-time errors of the memory and FP schedulers, not yet held on

  // floating-point scheduler
  if (FP_EN) begin : g_fp
    wb_iq_fp u_iq_fp (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_kill        (kill),
        .i_wr_valid    (iq_wr_valid[Q_FP]),
        .i_wr_uop      (iq_wr_uop),
        .o_free_cnt    (iq_free[Q_FP]),
        .o_free_entries(iq_free_entries[Q_FP]),
        .o_thread_cnt  (iq_thread_cnt[Q_FP]),
        .i_wake        (wake),
        .o_wake        (fp_wake),
        .i_poison_kill (poison_kill),
        .i_poison_clear(poison_clear),
        .i_head_seq    (head_seq),
        .i_window_empty(window_empty),
        .o_iss_valid   (iss_valid[P_FP1:P_FP0]),
        .o_iss_pkt     (o_iss_pkt[P_FP1:P_FP0]),
        .o_iss_cancel  (iss_cancel[P_FP1:P_FP0]),
        .o_iss_err     (iss_err_fp),
        .i_iss_hold    (iss_hold),
        .o_err         (err[5])
    );
  end else begin : g_no_fp
    assign iq_free[Q_FP] = '0;
    assign iq_free_entries[Q_FP] = '0;
    assign iq_thread_cnt[Q_FP] = '0;
    assign fp_wake = '0;
    assign iss_valid[P_FP1:P_FP0] = '0;
    assign o_iss_pkt[P_FP1:P_FP0] = '0;
    assign iss_cancel[P_FP1:P_FP0] = '0;
    assign err[5] = '0;
    assign iss_err_fp = 1'b0;

    logic fp_unused;
    assign fp_unused = ^iq_wr_valid[Q_FP];
  end

  // memory scheduler
  poison_t [NUM_MEM_PORTS-1:0] mem_iss_poison;
  wake_t   [NUM_MEM_PORTS-1:0] mem_wake;
  logic    [NUM_MEM_PORTS-1:0] load_gap;
  logic                        load_spec_on;
  logic                        evt_replay;

  wb_iq_mem u_iq_mem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_kill         (kill),
      .i_wr_valid     (iq_wr_valid[Q_MEM]),
      .i_wr_uop       (iq_wr_uop),
      .o_free_cnt     (iq_free[Q_MEM]),
      .o_free_entries (iq_free_entries[Q_MEM]),
      .o_thread_cnt   (iq_thread_cnt[Q_MEM]),
      .i_wake         (wake),
      .i_poison_kill  (poison_kill),
      .i_poison_clear (poison_clear),
      .i_head_seq     (head_seq),
      .i_window_empty (window_empty),
      .i_poison_slot  (poison_slot),
      .i_lsu_rpt_valid(i_lsu_rpt_valid),
      .i_lsu_rpt      (i_lsu_rpt),
      .o_iss_valid    (iss_valid[P_MEM1:P_MEM0]),
      .o_iss_pkt      (o_iss_pkt[P_MEM1:P_MEM0]),
      .o_iss_poison   (mem_iss_poison),
      .o_iss_cancel   (iss_cancel[P_MEM1:P_MEM0]),
      .o_iss_err      (iss_err_mem),
      .i_iss_hold     (iss_hold),
      .i_load_gap     (load_gap),
      .o_err          (err[4])
  );

  // load shadows, poison broadcast and replay backoff
  wb_replay u_replay (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_kill          (kill),
      .i_iss_valid     (iss_valid[P_MEM1:P_MEM0]),
      .i_iss_pkt       (o_iss_pkt[P_MEM1:P_MEM0]),
      .i_iss_poison    (mem_iss_poison),
      .i_iss_cancel    (iss_cancel[P_MEM1:P_MEM0]),
      .i_lsu_rpt_valid (i_lsu_rpt_valid),
      .i_lsu_rpt       (i_lsu_rpt),
      .i_replay_limit  (replay_limit),
      .i_replay_backoff(replay_backoff),
      .o_poison_slot   (poison_slot),
      .o_wake          (mem_wake),
      .o_poison_kill   (poison_kill),
      .o_poison_clear  (poison_clear),
      .o_load_gap      (load_gap),
      .o_spec_en       (load_spec_on),
      .o_evt_replay    (evt_replay)
  );

  // the speculation state and the walk-buffer status are not read at the top
  logic spec_unused;
  assign spec_unused = ^{load_spec_on, rb_busy};

  // wakeup bus
  always_comb begin
    wake = '0;
    wake[W_ALU0] = int_wake[0];
    wake[W_ALUBR] = int_wake[1];
    wake[W_ALU1] = int_wake[2];
    wake[W_ALUMD] = int_wake[3];
    wake[W_MEM0] = mem_wake[0];
    wake[W_MEM1] = mem_wake[1];
    wake[W_DIV].valid = i_vwake_valid[0];
    wake[W_DIV].tag = i_vwake_tag[0];
    wake[W_FILL].valid = i_lsu_fill_valid && i_lsu_fill.dst_valid;
    wake[W_FILL].tag = i_lsu_fill.dst;
    wake[W_FP0] = fp_wake[0];
    wake[W_FP1] = fp_wake[1];
    wake[W_FDIV].valid = FP_EN && i_vwake_valid[1];
    wake[W_FDIV].tag = i_vwake_tag[1];
  end

  // packets that can carry an execute-at-head micro-op
  logic     [NUM_HEAD_PORTS-1:0] head_iss_valid;
  tid_t     [NUM_HEAD_PORTS-1:0] head_iss_tid;
  rob_idx_t [NUM_HEAD_PORTS-1:0] head_iss_rob;

  always_comb begin
    for (int h = 0; h < NUM_HEAD_PORTS; h++) begin
      head_iss_valid[h] = iss_valid[HEAD_PORTS[h]];
      head_iss_tid[h]   = o_iss_pkt[HEAD_PORTS[h]].tid;
      head_iss_rob[h]   = o_iss_pkt[HEAD_PORTS[h]].rob;
    end
  end

  // Head-row lanes whose non-retryable micro-op has left, for the ordering-violation check.
  // The check falls in a cycle that hides the head row, so the lanes kept by the commit trap
  // and this cycle's packets are taken with the non-retryable bits of the head read. The MMIO
  // mark in them is a flop of the head row, but while a walk of the thread holds the read port
  // their decode part belongs to the walked row. A packet of a lane already marked leaves only
  // at the head with the window empty.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [RETIRE_W-1:0] packet_lanes;
      packet_lanes = '0;
      for (int h = 0; h < NUM_HEAD_PORTS; h++) begin
        if (head_iss_valid[h] && (head_iss_tid[h] == tid_t'(t)) &&
            (head_iss_rob[h][ROB_IDX_W-1:LANE_W] == head_row[t])) begin
          packet_lanes[head_iss_rob[h][LANE_W-1:0]] = 1'b1;
        end
      end
      for (int l = 0; l < RETIRE_W; l++) begin
        nr_lanes[t][l] = (nr_seen[t][l] || packet_lanes[l]) && head[t][l].nonretry;
      end
    end
  end

  // The retire pick of wb_commit is gated here by the held room that the error hold selects,
  // and the hold of the hardening point adds the late holds of other units, as wb_commit does
  // for its own use, so neither late input crosses wb_commit to another unit.
  assign retire_ok    = held_by_err[err_hold];
  assign retire_valid = retire_pick && retire_ok;
  assign retire_mask  = retire_ok ? retire_pick_mask : '0;

  always_comb begin
    retire_map = retire_pick_map;
    for (int l = 0; l < RETIRE_W; l++) begin
      retire_map[l].valid = retire_ok && retire_pick_map[l].valid;
    end
    harden_hold = err_hold | rb_hold | esc_req | mcheck_next;
  end

  // commit
  wb_commit #(
      .NUM_HEAD_PORTS(NUM_HEAD_PORTS)
  ) u_commit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_kill             (kill),
      .i_retire_block     (retire_block),
      .i_err_hold         (err_hold),
      .i_ckstop           (ckstop),
      .i_rb_hold          (rb_hold),
      .i_rb_start         (rb_start),
      .i_rb_seq           (rb_seq),
      .o_rb_pc            (rb_pc),
      .o_rb_nonretry      (rb_nonretry),
      .o_rb_inst_seq      (rb_inst_seq),
      .i_head_flush       (head_flush),
      .i_head_flush_reason(head_flush_reason),
      .i_hang_limit       (hang_limit),
      .o_evt_hang         (evt_hang),
      .o_head_err_nonretry(head_err_nonretry),
      .o_head_err_taken   (head_err_taken),
      .o_evt_retry        (evt_retry),
      .i_retry_state      (retry_state),
      .o_esc_req          (esc_req),
      .o_esc_seq          (esc_seq),
      .o_mcheck_req       (mcheck_req),
      .o_err              (err[E_COMMIT]),
      .o_refetch          (refetch),
      .i_mcheck_next      (mcheck_next),
      .i_mcheck_early     (mcheck_early),
      .i_mcheck_kill      (mcheck_kill),
      .i_head_valid       (head_valid),
      .i_head_row         (head_row),
      .i_head             (head),
      .i_head_live        (head_live),
      .i_head_bad         (head_bad),
      .i_tval             (head_tval),
      .o_retire_pick      (retire_pick),
      .o_retire_tid       (retire_tid),
      .o_retire_pick_mask (retire_pick_mask),
      .o_pc_rd_row        (pc_rd_row),
      .o_retire_pick_map  (retire_pick_map),
      .o_held_by_err      (held_by_err),
      .o_retire_cand      (retire_cand),
      .i_shadow_room      (shadow_room),
      .i_shadow_held_ok   (shadow_held_ok),
      .o_retire_seq       (retire_seq),
      .o_harden_cur       (harden_cur),
      .o_harden_nxt       (harden_nxt),
      .o_harden_ahead     (harden_ahead),
      .o_flush_req        (flush_req),
      .o_flush_seq        (flush_seq),
      .o_flush_reason     (flush_reason),
      .i_flush_taken      (flush_taken),
      .o_head_seq         (head_seq),
      .o_window_empty     (window_empty),
      .i_iss_valid        (head_iss_valid),
      .i_iss_tid          (head_iss_tid),
      .i_iss_rob          (head_iss_rob),
      .o_nr_seen          (nr_seen),
      .i_irq              (i_irq),
      .i_irq_cause        (i_irq_cause),
      .o_trap_valid       (commit_trap_valid),
      .o_trap             (commit_trap),
      .o_trap_lane        (trap_lane),
      .o_mcheck_pc        (mcheck_pc),
      .o_st_rel_valid     (o_st_rel_valid),
      .o_st_rel_seq       (o_st_rel_seq),
      .o_fflags           (o_fflags),
      .o_rt_valid         (rt_valid),
      .o_rt_tid           (o_rt_tid),
      .o_rt_lane          (commit_rt_lane),
      .o_rt_first         (rt_first),
      .i_rt_pc            (rt_pc)
  );

  // Machine-check trap and the pcs of the trap, the refetch and the retire trace, added to the
  // outputs of wb_commit from the late machine-check kill and the pc read. The pcs of the
  // retire trace go back into wb_commit, which keeps them in flops and its window of retired
  // groups for the pc of a rollback or a machine check.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      trap_valid[t] = commit_trap_valid[t] || mcheck_kill[t];
      if (mcheck_kill[t]) begin
        o_trap[t].kind  = TK_MCHECK;
        o_trap[t].cause = CAUSE_MCHECK;
        o_trap[t].pc    = mcheck_pc[t];
        o_trap[t].tval  = '0;
      end else begin
        o_trap[t] = commit_trap[t];
        o_trap[t].pc = pc_rd[trap_lane];
      end
    end
    refetch_pc = pc_rd[trap_lane];
    for (int k = 0; k < RETIRE_W; k++) begin
      rt_pc[k] = pc_rd[rt_first+LANE_W'(k)];
      o_rt_lane[k] = commit_rt_lane[k];
      o_rt_lane[k].pc = rt_pc[k];
    end
  end

  assign o_rt_harden = o_st_rel_seq;

  // Ports that start a transfer are low through reset, also before the first
  // reset edge. The units drive them from their registers alone, so that the
  // late reset input reaches no path between units.
  assign o_dec_ready = i_rst_n ? dec_ready : '0;
  assign o_iss_valid = i_rst_n ? iss_valid : '0;
  assign o_iss_cancel = i_rst_n ? iss_cancel : '0;
  assign o_trap_valid = i_rst_n ? trap_valid : '0;
  assign o_rt_valid = i_rst_n ? rt_valid : '0;
  assign o_rt_rollback = rb_start & {NUM_THREADS{i_rst_n}};
  assign o_rt_rollback_seq = rb_seq;
  assign o_rt_ckstop = ckstop;

  // any error report freezes this cycle's hardening, and the next one while
  // the report is classified; a unit error that persists after its thread
  // has check-stopped no longer holds the other thread
  always_comb begin
    err_hold_any = i_cluster_err || err_pending;
    for (int p = 0; p < NUM_PORTS; p++) begin
      err_hold_any |= cmpl_valid[p] && i_cmpl[p].res_err;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      err_hold[t] = err_hold_any;
      for (int e = 0; e < NUM_ERR; e++) begin
        err_hold[t] |= err[e].valid && (!err[e].tid_known || (err[e].tid == tid_t'(t))) &&
            !ckstop[t];
      end
    end
  end

  // error classification
  wb_recover_err #(
      .NUM_UNIT_ERR(NUM_UNIT_ERR)
  ) u_recover_err (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmpl_valid (cmpl_valid),
      .i_cmpl       (i_cmpl),
      .i_cluster_err(i_cluster_err),
      .i_unit_err   (err[NUM_UNIT_ERR-1:0]),
      .i_kill       (kill),
      .i_harden     (harden_cur),
      .i_retire_seq (retire_seq),
      .i_alloc_seq  (rob_alloc_seq),
      .i_ckstop     (ckstop),
      .i_thread_rows(rob_thread_rows),
      .i_iss_err_int(iss_err_int),
      .i_iss_err_mem(iss_err_mem),
      .i_iss_err_fp (iss_err_fp),
      .o_iss_hold   (iss_hold),
      .o_pending    (err_pending),
      .o_act        (err_act),
      .o_err        (err[E_CLASSIFY])
  );

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_flush[t] = err_act[t].head_flush;
      head_flush_reason[t] = err_act[t].reason;
    end
  end

  // single micro-op retry
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      dec_take[t] = (dec_ready[t] & i_dec_valid[t]) != '0;
    end
  end

  assign dispatch_block = rename_block | step_block;

  wb_replay_retry u_replay_retry (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_head_err_nonretry(head_err_nonretry),
      .i_head_err_taken   (head_err_taken),
      .i_refetch          (refetch),
      .i_refetch_pc       (refetch_pc),
      .i_ckstop           (ckstop),
      .i_kill             (kill),
      .i_dec_take         (dec_take),
      .o_single_step      (single_step),
      .o_step_block       (step_block),
      .i_rt_valid         (rt_valid),
      .i_rt_tid           (o_rt_tid),
      .i_rt_lane          (o_rt_lane),
      .o_state            (retry_state)
  );

  // recovery sequencing
  kill_t [NUM_THREADS-1:0] kill_ext;
  logic  [NUM_THREADS-1:0] ordv_pc_select;
  logic  [     LANE_W-1:0] ordv_lane;
  logic  [NUM_THREADS-1:0] recover_retire_block;
  logic  [NUM_THREADS-1:0] mcheck_nonretry;

  wb_recover u_recover (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_br_valid        (br_valid),
      .i_br              (i_br),
      .i_ordv_valid      (i_lsu_ordv_valid),
      .i_ordv            (i_lsu_ordv),
      .i_ordv_end        (ordv_end),
      .i_nr_lanes        (nr_lanes),
      .i_nr_row          (head_row),
      .i_flush_req       (flush_req),
      .i_flush_seq       (flush_seq),
      .i_flush_reason    (flush_reason),
      .o_flush_taken     (flush_taken),
      .i_ckpt_valid      (ckpt_valid),
      .i_ckpt_seq        (ckpt_seq),
      .o_ckpt_read       (ckpt_read),
      .o_ckpt_read_tid   (ckpt_read_tid),
      .o_ckpt_read_id    (ckpt_read_id),
      .o_ckpt_restore    (ckpt_restore),
      .o_ckpt_restore_tid(ckpt_restore_tid),
      .o_ckpt_restore_id (ckpt_restore_id),
      .i_ckpt_bad        (ckpt_bad),
      .o_ckpt_free       (ckpt_free),
      .o_copy_commit     (copy_commit),
      .o_inflight_release(inflight_release),
      .o_walk_req        (walk_req),
      .o_walk_tid        (walk_req_tid),
      .i_walk_pending    (walk_pending),
      .o_walk_drop       (walk_drop),
      .i_walk_tid        (walk_tid),
      .i_walk_seq        (walk_seq),
      .o_walk_free       (walk_free),
      .i_err_act         (err_act),
      .i_esc_req         (esc_req),
      .i_esc_seq         (esc_seq),
      .i_mcheck_req      (mcheck_req),
      .i_refetch         (refetch),
      .i_refetch_pc      (refetch_pc),
      .i_harden_cur      (harden_cur),
      .i_thread_rows     (rob_thread_rows),
      .o_rb_start        (rb_start),
      .o_rb_seq          (rb_seq),
      .o_rb_hold         (rb_hold),
      .i_rb_pc           (rb_pc),
      .i_rb_nonretry     (rb_nonretry),
      .i_rb_inst_seq     (rb_inst_seq),
      .i_rb_done         (rb_done),
      .o_mcheck_nonretry (mcheck_nonretry),
      .o_ckstop_entry    (ckstop_entry),
      .o_ckstop          (ckstop),
      .o_mcheck_kill     (mcheck_kill),
      .o_err             (err[E_RECOVER]),
      .o_evt_rollback    (evt_rollback),
      .o_kill            (kill),
      .o_kill_ext        (kill_ext),
      .o_ordv_pc_select  (ordv_pc_select),
      .o_ordv_lane       (ordv_lane),
      .o_rename_block    (rename_block),
      .o_retire_block    (recover_retire_block)
  );

  // The pc read of an ordering violation, the late reset, the error pending flag and the
  // machine-check requests of the classifier and of commit join the registered outputs of
  // wb_recover here. Inside the unit they would be paths from its inputs to its outputs, with
  // too little setup budget and too little minimum delay for its own layout.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_kill[t] = kill_ext[t];
      o_kill[t].valid = i_rst_n && kill_ext[t].valid;
      if (ordv_pc_select[t]) begin
        o_kill[t].pc = ordv_pc[ordv_lane];
      end
      retire_block[t] = recover_retire_block[t] || err_pending;
      mcheck_early[t] = mcheck_nonretry[t] || (err_act[t].mcheck && !ckstop[t]);
      mcheck_next[t]  = mcheck_early[t] || (mcheck_req[t] && !ckstop[t]);
    end
  end

  // registers and error log
  wb_ras #(
      .NUM_ERR    (NUM_ERR),
      .OUTCOME_ERR(NUM_ERR'((1 << E_COMMIT) | (1 << E_RECOVER)))
  ) u_ras (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_caps          (caps),
      .o_starve_limit  (starve_limit),
      .o_replay_limit  (replay_limit),
      .o_replay_backoff(replay_backoff),
      .o_hang_limit    (hang_limit),
      .i_err           (err),
      .i_evt_rollback  (evt_rollback),
      .i_evt_retry     (evt_retry),
      .i_evt_mcheck    (mcheck_kill),
      .i_evt_hang      (evt_hang),
      .i_evt_replay    (evt_replay)
  );

`ifndef SYNTHESIS
  // the resolution comes with its branch's completion on ALU/BR
  a_br_with_cmpl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_br_valid |-> i_cmpl_valid[P_ALUBR] && (i_cmpl[P_ALUBR].tid == i_br.tid) &&
      (i_cmpl[P_ALUBR].seq == i_br.seq));

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (o_dec_ready == '0));

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert
    a_mispredict_unretired :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_kill[t].valid && (o_kill[t].reason == KR_MISPREDICT) |-> seq_older(
        retire_seq[t], o_kill[t].seq
    ));

    // the machine-check accept formed here is the one that wb_recover registers
    a_mcheck_next_kill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mcheck_next[t] |=> mcheck_kill[t]);

    a_mcheck_kill_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mcheck_kill[t] |-> $past(
        mcheck_next[t]
    ));
  end
`endif

endmodule
