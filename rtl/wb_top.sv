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

  localparam int NUM_ERR = 6;

  // recovery
  ikill_t       [NUM_THREADS-1:0]                                 kill;
  logic         [NUM_THREADS-1:0]                                 rename_block;
  logic         [NUM_THREADS-1:0]                                 retire_block;
  logic                                                           ckpt_restore;
  tid_t                                                           ckpt_restore_tid;
  ckpt_id_t                                                       ckpt_restore_id;
  ckpt_mask_t   [NUM_THREADS-1:0]                                 ckpt_free;
  logic         [NUM_THREADS-1:0]                                 copy_commit;
  logic         [NUM_THREADS-1:0]                                 inflight_release;
  logic                                                           walk_req;
  tid_t                                                           walk_req_tid;
  logic         [NUM_THREADS-1:0]                                 walk_pending;
  logic                                                           walk_valid;
  tid_t                                                           walk_tid;
  walk_lane_t   [     WALK_W-1:0]                                 walk_lane;

  // caps
  thread_caps_t [NUM_THREADS-1:0]                                 caps;
  logic         [            7:0]                                 starve_limit;
  logic         [            7:0]                                 replay_limit;
  logic         [            7:0]                                 replay_backoff;

  // rename path
  logic         [  ROB_CNT_W-1:0]                                 rob_free_rows;
  logic         [NUM_THREADS-1:0][  ROB_CNT_W-1:0]                rob_thread_rows;
  rob_row_t                                                       rob_alloc_row;
  seq_t         [NUM_THREADS-1:0]                                 rob_alloc_seq;
  logic                                                           rob_alloc;
  tid_t                                                           rob_alloc_tid;
  logic                                                           rob_wr_valid;
  tid_t                                                           rob_wr_tid;
  rob_row_t                                                       rob_wr_row;
  rob_wr_t      [   RENAME_W-1:0]                                 rob_wr;
  vaddr_t       [   RENAME_W-1:0]                                 rob_wr_pc;
  logic         [      IMM_W-1:0]                                 rob_wr_tval;
  logic         [NUM_DOMAINS-1:0][            2:0]                fl_avail;
  logic         [   RENAME_W-1:0]                                 fl_alloc;
  logic         [   RENAME_W-1:0]                                 fl_alloc_fp;
  ptag_t        [   RENAME_W-1:0]                                 fl_new_tag;
  logic                                                           d1_valid;
  tid_t                                                           d1_tid;
  seq_t                                                           d1_seq;
  d1_lane_t     [   RENAME_W-1:0]                                 d1_lane;
  ptag_t        [   RENAME_W-1:0][    NUM_SRC-1:0]                rat_src_tag;
  logic         [   RENAME_W-1:0][    NUM_SRC-1:0]                rat_src_ready;
  poison_t      [   RENAME_W-1:0][    NUM_SRC-1:0]                rat_src_poison;
  ptag_t        [   RENAME_W-1:0]                                 rat_prev_tag;
  logic                                                           ckpt_alloc;
  tid_t                                                           ckpt_alloc_tid;
  ckpt_id_t                                                       ckpt_alloc_id;
  logic         [     LANE_W-1:0]                                 ckpt_alloc_lane;
  ckpt_mask_t   [NUM_THREADS-1:0]                                 ckpt_valid;
  seq_t         [NUM_THREADS-1:0][   NUM_CKPT-1:0]                ckpt_seq;
  ptag_t        [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] cmap;

  // schedulers
  logic         [ NUM_QUEUES-1:0][   IQ_CNT_W-1:0]                iq_free;
  logic         [ NUM_QUEUES-1:0][NUM_THREADS-1:0][ IQ_CNT_W-1:0] iq_thread_cnt;
  logic         [ NUM_QUEUES-1:0][   RENAME_W-1:0]                iq_wr_valid;
  iq_uop_t      [   RENAME_W-1:0]                                 iq_wr_uop;
  wake_t        [   NUM_WAKE-1:0]                                 wake;
  wake_t        [            3:0]                                 int_wake;
  poison_t                                                        poison_kill;
  poison_t                                                        poison_clear;

  // commit
  logic         [NUM_THREADS-1:0]                                 head_valid;
  rob_row_t     [NUM_THREADS-1:0]                                 head_row;
  rob_rd_t      [NUM_THREADS-1:0][   RETIRE_W-1:0]                head;
  logic         [NUM_THREADS-1:0][       XLEN-1:0]                head_tval;
  logic                                                           retire_valid;
  tid_t                                                           retire_tid;
  logic         [   RETIRE_W-1:0]                                 retire_mask;
  rob_row_t                                                       pc_rd_row;
  vaddr_t       [   RENAME_W-1:0]                                 pc_rd;
  retire_map_t  [   RETIRE_W-1:0]                                 retire_map;
  logic         [NUM_DOMAINS-1:0][     SHADOW_W:0]                shadow_room;
  seq_t         [NUM_THREADS-1:0]                                 harden_seq;
  logic         [NUM_THREADS-1:0]                                 flush_req;
  seq_t         [NUM_THREADS-1:0]                                 flush_seq;
  kill_reason_e [NUM_THREADS-1:0]                                 flush_reason;
  seq_t         [NUM_THREADS-1:0]                                 head_seq;
  logic         [NUM_THREADS-1:0]                                 window_empty;
  logic                                                           err_freeze;

  // errors
  err_rpt_t     [    NUM_ERR-1:0]                                 err;

  // dispatch
  wb_dispatch u_dispatch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dec_valid      (i_dec_valid),
      .o_dec_ready      (o_dec_ready),
      .i_dec_uop        (i_dec_uop),
      .i_kill           (kill),
      .i_rename_block   (rename_block),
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
      .o_rob_wr         (rob_wr),
      .o_rob_wr_pc      (rob_wr_pc),
      .o_rob_wr_tval    (rob_wr_tval),
      .i_fl_avail       (fl_avail),
      .o_fl_alloc       (fl_alloc),
      .o_fl_alloc_fp    (fl_alloc_fp),
      .i_fl_new_tag     (fl_new_tag),
      .o_d1_valid       (d1_valid),
      .o_d1_tid         (d1_tid),
      .o_d1_seq         (d1_seq),
      .o_d1_lane        (d1_lane),
      .i_rat_src_tag    (rat_src_tag),
      .i_rat_src_ready  (rat_src_ready),
      .i_rat_src_poison (rat_src_poison),
      .i_rat_prev_tag   (rat_prev_tag),
      .i_iq_free        (iq_free),
      .i_iq_thread_cnt  (iq_thread_cnt),
      .o_iq_wr_valid    (iq_wr_valid),
      .o_iq_wr_uop      (iq_wr_uop)
  );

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
      .o_src_poison      (rat_src_poison),
      .o_prev_tag        (rat_prev_tag),
      .o_ckpt_alloc      (ckpt_alloc),
      .o_ckpt_alloc_tid  (ckpt_alloc_tid),
      .o_ckpt_alloc_id   (ckpt_alloc_id),
      .o_ckpt_alloc_lane (ckpt_alloc_lane),
      .o_ckpt_valid      (ckpt_valid),
      .o_ckpt_seq        (ckpt_seq),
      .i_ckpt_restore    (ckpt_restore),
      .i_ckpt_restore_tid(ckpt_restore_tid),
      .i_ckpt_restore_id (ckpt_restore_id),
      .i_ckpt_free       (ckpt_free),
      .i_copy_commit     (copy_commit),
      .i_cmap            (cmap),
      .i_walk_valid      (walk_valid),
      .i_walk_tid        (walk_tid),
      .i_walk_lane       (walk_lane),
      .i_wake            (wake),
      .i_poison_kill     (poison_kill),
      .i_poison_clear    (poison_clear),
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
      .i_walk_lane       (walk_lane),
      .i_retire          (retire_map),
      .i_harden_seq      (harden_seq),
      .o_shadow_room     (shadow_room),
      .o_cmap            (cmap),
      .o_err             (err[1])
  );

  // reorder buffer
  wb_rob u_rob (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_kill        (kill),
      .i_alloc       (rob_alloc),
      .i_alloc_tid   (rob_alloc_tid),
      .o_alloc_row   (rob_alloc_row),
      .o_alloc_seq   (rob_alloc_seq),
      .o_free_rows   (rob_free_rows),
      .o_thread_rows (rob_thread_rows),
      .i_wr_valid    (rob_wr_valid),
      .i_wr_tid      (rob_wr_tid),
      .i_wr_row      (rob_wr_row),
      .i_wr          (rob_wr),
      .i_wr_pc       (rob_wr_pc),
      .i_wr_tval     (rob_wr_tval),
      .i_cmpl_valid  (i_cmpl_valid),
      .i_cmpl        (i_cmpl),
      .i_fill_valid  (i_lsu_fill_valid),
      .i_fill        (i_lsu_fill),
      .o_head_valid  (head_valid),
      .o_head_row    (head_row),
      .o_head        (head),
      .o_tval        (head_tval),
      .i_retire_valid(retire_valid),
      .i_retire_tid  (retire_tid),
      .i_retire_mask (retire_mask),
      .i_pc_rd_row   (pc_rd_row),
      .o_pc_rd       (pc_rd),
      .i_walk_req    (walk_req),
      .i_walk_tid    (walk_req_tid),
      .o_walk_valid  (walk_valid),
      .o_walk_tid    (walk_tid),
      .o_walk_lane   (walk_lane),
      .o_walk_pending(walk_pending),
      .o_err         (err[2])
  );

  // integer scheduler
  wb_iq_int u_iq_int (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_kill        (kill),
      .i_wr_valid    (iq_wr_valid[Q_INT1:Q_INT0]),
      .i_wr_uop      (iq_wr_uop),
      .o_free_cnt    (iq_free[Q_INT1:Q_INT0]),
      .o_thread_cnt  (iq_thread_cnt[Q_INT1:Q_INT0]),
      .i_wake        (wake),
      .o_wake        (int_wake),
      .i_poison_kill (poison_kill),
      .i_poison_clear(poison_clear),
      .i_head_seq    (head_seq),
      .i_window_empty(window_empty),
      .o_iss_valid   (o_iss_valid[P_ALUMD:P_ALU0]),
      .o_iss_pkt     (o_iss_pkt[P_ALUMD:P_ALU0]),
      .o_iss_cancel  (o_iss_cancel[P_ALUMD:P_ALU0]),
      .o_err         (err[3])
  );

  // memory scheduler
  poison_slot_t                     poison_slot;
  poison_t      [NUM_MEM_PORTS-1:0] mem_iss_poison;
  wake_t        [NUM_MEM_PORTS-1:0] mem_wake;
  logic                             load_spec_on;
  logic                             evt_replay;

  wb_iq_mem u_iq_mem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_kill         (kill),
      .i_wr_valid     (iq_wr_valid[Q_MEM]),
      .i_wr_uop       (iq_wr_uop),
      .o_free_cnt     (iq_free[Q_MEM]),
      .o_thread_cnt   (iq_thread_cnt[Q_MEM]),
      .i_wake         (wake),
      .i_poison_kill  (poison_kill),
      .i_poison_clear (poison_clear),
      .i_head_seq     (head_seq),
      .i_window_empty (window_empty),
      .i_poison_slot  (poison_slot),
      .i_lsu_rpt_valid(i_lsu_rpt_valid),
      .i_lsu_rpt      (i_lsu_rpt),
      .o_iss_valid    (o_iss_valid[P_MEM1:P_MEM0]),
      .o_iss_pkt      (o_iss_pkt[P_MEM1:P_MEM0]),
      .o_iss_poison   (mem_iss_poison),
      .o_iss_cancel   (o_iss_cancel[P_MEM1:P_MEM0]),
      .o_err          (err[4])
  );

  // load shadows, poison broadcast and replay backoff
  wb_replay u_replay (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_kill          (kill),
      .i_iss_valid     (o_iss_valid[P_MEM1:P_MEM0]),
      .i_iss_pkt       (o_iss_pkt[P_MEM1:P_MEM0]),
      .i_iss_poison    (mem_iss_poison),
      .i_iss_cancel    (o_iss_cancel[P_MEM1:P_MEM0]),
      .i_lsu_rpt_valid (i_lsu_rpt_valid),
      .i_lsu_rpt       (i_lsu_rpt),
      .i_replay_limit  (replay_limit),
      .i_replay_backoff(replay_backoff),
      .o_poison_slot   (poison_slot),
      .o_wake          (mem_wake),
      .o_poison_kill   (poison_kill),
      .o_poison_clear  (poison_clear),
      .o_spec_en       (load_spec_on),
      .o_evt_replay    (evt_replay)
  );

  // floating-point scheduler is not built yet
  assign iq_free[Q_FP] = '0;
  assign iq_thread_cnt[Q_FP] = '0;
  assign o_iss_valid[P_FP1:P_FP0] = '0;
  assign o_iss_pkt[P_FP1:P_FP0] = '0;
  assign o_iss_cancel[P_FP1:P_FP0] = '0;
  assign err[5] = '0;

  // inputs of the units that are not built yet
  logic unbuilt_unused;
  assign unbuilt_unused = ^iq_wr_valid[Q_FP];

  // the speculation state has no status register to read it
  logic spec_unused;
  assign spec_unused = load_spec_on;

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
    wake[W_FDIV].valid = FP_EN && i_vwake_valid[1];
    wake[W_FDIV].tag = i_vwake_tag[1];
  end

  // commit
  wb_commit u_commit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_kill        (kill),
      .i_retire_block(retire_block),
      .i_err_freeze  (err_freeze),
      .i_head_valid  (head_valid),
      .i_head_row    (head_row),
      .i_head        (head),
      .i_tval        (head_tval),
      .o_retire_valid(retire_valid),
      .o_retire_tid  (retire_tid),
      .o_retire_mask (retire_mask),
      .o_pc_rd_row   (pc_rd_row),
      .i_pc_rd       (pc_rd),
      .o_retire_map  (retire_map),
      .i_shadow_room (shadow_room),
      .o_harden_seq  (harden_seq),
      .o_flush_req   (flush_req),
      .o_flush_seq   (flush_seq),
      .o_flush_reason(flush_reason),
      .o_head_seq    (head_seq),
      .o_window_empty(window_empty),
      .i_irq         (i_irq),
      .i_irq_cause   (i_irq_cause),
      .o_trap_valid  (o_trap_valid),
      .o_trap        (o_trap),
      .o_st_rel_valid(o_st_rel_valid),
      .o_st_rel_seq  (o_st_rel_seq),
      .o_fflags      (o_fflags),
      .o_rt_valid    (o_rt_valid),
      .o_rt_tid      (o_rt_tid),
      .o_rt_lane     (o_rt_lane)
  );

  assign o_rt_harden = o_st_rel_seq;

  // post-retire rollback is not built yet
  assign o_rt_rollback = '0;
  assign o_rt_rollback_seq = '0;
  assign o_rt_ckstop = '0;

  // any error report freezes this cycle's hardening
  always_comb begin
    err_freeze = i_cluster_err;
    for (int p = 0; p < NUM_PORTS; p++) begin
      err_freeze |= i_cmpl_valid[p] && i_cmpl[p].res_err;
    end
    for (int e = 0; e < NUM_ERR; e++) begin
      err_freeze |= err[e].valid;
    end
  end

  // recovery sequencing
  wb_recover u_recover (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_br_valid        (i_br_valid),
      .i_br              (i_br),
      .i_ordv_valid      (i_lsu_ordv_valid),
      .i_ordv            (i_lsu_ordv),
      .i_flush_req       (flush_req),
      .i_flush_seq       (flush_seq),
      .i_flush_reason    (flush_reason),
      .i_ckpt_valid      (ckpt_valid),
      .i_ckpt_seq        (ckpt_seq),
      .o_ckpt_restore    (ckpt_restore),
      .o_ckpt_restore_tid(ckpt_restore_tid),
      .o_ckpt_restore_id (ckpt_restore_id),
      .o_ckpt_free       (ckpt_free),
      .o_copy_commit     (copy_commit),
      .o_inflight_release(inflight_release),
      .o_walk_req        (walk_req),
      .o_walk_tid        (walk_req_tid),
      .i_walk_pending    (walk_pending),
      .o_kill            (kill),
      .o_kill_ext        (o_kill),
      .o_rename_block    (rename_block),
      .o_retire_block    (retire_block)
  );

  // registers and error log
  wb_ras #(
      .NUM_ERR(NUM_ERR)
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
      .i_err           (err),
      .i_evt_rollback  ('0),
      .i_evt_retry     ('0),
      .i_evt_mcheck    ('0),
      .i_evt_replay    (evt_replay)
  );

endmodule
