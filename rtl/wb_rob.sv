module wb_rob
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // row allocation, D1
    input  logic                                      i_alloc,
    input  tid_t                                      i_alloc_tid,
    output rob_row_t                                  o_alloc_row,
    output seq_t     [NUM_THREADS-1:0]                o_alloc_seq,
    output logic     [  ROB_CNT_W-1:0]                o_free_rows,
    output logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0] o_thread_rows,

    // row write, D2
    input logic                         i_wr_valid,
    input tid_t                         i_wr_tid,
    input rob_row_t                     i_wr_row,
    input logic     [RENAME_W-1:0]      i_wr_lane,
    input logic     [RENAME_W-1:0]      i_wr_done,
    input rob_wr_t  [RENAME_W-1:0]      i_wr,
    input vaddr_t                       i_wr_pc,
    input logic     [RENAME_W-1:1][1:0] i_wr_pc_step,
    input logic     [   IMM_W-1:0]      i_wr_tval,

    // completion
    input  logic      [NUM_PORTS-1:0] i_cmpl_valid,
    input  cmpl_t     [NUM_PORTS-1:0] i_cmpl,
    output logic                      o_alubr_live,
    input  logic                      i_fill_valid,
    // the fill destination goes to the wakeup bus in the top, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lsu_fill_t                 i_fill,
    /* verilator lint_on UNUSEDSIGNAL */

    // an MMIO load report makes its entry non-retryable
    input logic     [NUM_MEM_PORTS-1:0] i_lsu_rpt_valid,
    input lsu_rpt_t [NUM_MEM_PORTS-1:0] i_lsu_rpt,

    // head rows and retire
    output logic     [NUM_THREADS-1:0]               o_head_valid,
    output rob_row_t [NUM_THREADS-1:0]               o_head_row,
    output rob_rd_t  [NUM_THREADS-1:0][RETIRE_W-1:0] o_head,
    output logic     [NUM_THREADS-1:0][RETIRE_W-1:0] o_head_live,
    output logic     [NUM_THREADS-1:0][RETIRE_W-1:0] o_head_bad,
    output logic     [NUM_THREADS-1:0][    XLEN-1:0] o_tval,
    input  logic                                     i_retire_valid,
    input  tid_t                                     i_retire_tid,
    input  logic     [   RETIRE_W-1:0]               i_retire_mask,

    // pc array, read data one cycle after the address
    input  rob_row_t                i_pc_rd_row,
    output vaddr_t   [RENAME_W-1:0] o_pc_rd,

    // second pc copy, read by the alu/br port in its select cycle
    input  logic     i_alubr_pc_rd_valid,
    input  rob_idx_t i_alubr_pc_rd_idx,
    output vaddr_t   o_alubr_pc,
    output logic     o_alubr_pc_busy,

    // ordering violation, registered here, instruction ends a cycle later and pcs two
    input  logic                    i_ordv_valid,
    input  tid_t                    i_ordv_tid,
    input  rob_row_t                i_ordv_row,
    output logic     [RENAME_W-1:0] o_ordv_end,
    output vaddr_t   [RENAME_W-1:0] o_ordv_pc,

    // reverse walk
    input  logic                         i_walk_req,
    input  tid_t                         i_walk_tid,
    output logic                         o_walk_valid,
    output tid_t                         o_walk_tid,
    output seq_t                         o_walk_seq,
    output walk_lane_t [     WALK_W-1:0] o_walk_lane,
    output logic       [NUM_THREADS-1:0] o_walk_pending,
    input  logic       [NUM_THREADS-1:0] i_walk_drop,

    output err_rpt_t o_err
);

  localparam int CNT_W = SEQ_W - LANE_W;
  localparam int NUM_RPT = NUM_PORTS + 1;
  localparam int RPT_FILL = NUM_PORTS;
  localparam int MAP_W = 2 + ARCH_W + 2 * PTAG_W;
  localparam int CTL_W = 3 + CAUSE_W;
  localparam int ERR_IDX_W = 8;
  localparam int NUM_ERR_SRC = WALK_W + NUM_THREADS * RETIRE_W + NUM_THREADS;
  localparam int FLAG_ROWS = FP_EN ? ROB_ROWS : 1;

  // only csr micro-ops and memory accesses can trap after issue in RV64GC
  localparam logic [NUM_RPT-1:0] EXC_RPT = (NUM_RPT'(1) << P_ALUBR)
      | (NUM_RPT'(1) << P_MEM0) | (NUM_RPT'(1) << P_MEM1) | (NUM_RPT'(1) << RPT_FILL);

  localparam int NUM_EXC_RPT = $countones(EXC_RPT);

  // row pool
  logic      [   ROB_ROWS-1:0]                free_r;
  logic      [   ROB_ROWS-1:0]                busy_r;
  logic      [   ROB_ROWS-1:0]                row_empty;
  tid_t                                       row_tid_r        [ ROB_ROWS];
  tid_t                                       pool_row_tid     [ ROB_ROWS];
  logic      [      CNT_W-1:0]                row_cnt_r        [ ROB_ROWS];
  rob_row_t                                   alloc_row_r;
  logic      [      CNT_W-1:0]                wr_cnt_r;
  logic      [  ROB_CNT_W-1:0]                free_cnt_r;

  // entry status
  logic      [   RENAME_W-1:0]                live_r           [ ROB_ROWS];
  logic      [   RENAME_W-1:0]                live_early       [ ROB_ROWS];
  logic      [   RENAME_W-1:0]                live_nxt         [ ROB_ROWS];
  logic      [   RENAME_W-1:0]                walk_r           [ ROB_ROWS];
  logic      [   RENAME_W-1:0]                walk_nxt         [ ROB_ROWS];
  logic      [   RENAME_W-1:0]                sta_r            [ ROB_ROWS];
  logic      [   RENAME_W-1:0]                std_r            [ ROB_ROWS];
  logic      [   RENAME_W-1:0]                res_err_r        [ ROB_ROWS];
  logic      [   RENAME_W-1:0]                mmio_r           [ ROB_ROWS];
  logic      [   RENAME_W-1:0]                end_r            [ ROB_ROWS];
  logic      [   RENAME_W-1:0]                fflags_wr_r      [FLAG_ROWS];
  fflags_t   [   RENAME_W-1:0]                fflags_r         [FLAG_ROWS];
  fflags_t   [NUM_THREADS-1:0][ RETIRE_W-1:0] head_fflags;
  logic      [NUM_THREADS-1:0][ RETIRE_W-1:0] head_fflags_wr;
  logic      [   RENAME_W-1:0]                ret_row          [ ROB_ROWS];

  // kill per row
  logic      [   ROB_ROWS-1:0]                row_keep;
  logic      [   RENAME_W-1:0]                lane_kill        [ ROB_ROWS];

  // row write
  rob_slot_t [   RENAME_W-1:0]                wr_slot;

  // completion reports
  cmpl_t     [    NUM_RPT-1:0]                rpt;
  logic      [    NUM_RPT-1:0]                rpt_acc;
  logic      [NUM_EXC_RPT-1:0]                exc_valid;
  tid_t      [NUM_EXC_RPT-1:0]                exc_tid;
  seq_t      [NUM_EXC_RPT-1:0]                exc_seq;
  cause_t    [NUM_EXC_RPT-1:0]                exc_cause;
  logic      [NUM_EXC_RPT-1:0][     XLEN-1:0] exc_tval;
  logic      [NUM_THREADS-1:0]                exc_hold;
  seq_t      [NUM_THREADS-1:0]                exc_hold_seq;
  cause_t    [NUM_THREADS-1:0]                exc_hold_cause;

  // thread lists
  logic      [NUM_THREADS-1:0][    CNT_W-1:0] head_cnt;
  logic      [NUM_THREADS-1:0][    CNT_W-1:0] tail_cnt;
  logic      [NUM_THREADS-1:0]                list_valid;
  rob_row_t  [NUM_THREADS-1:0]                head_row;
  rob_row_t  [NUM_THREADS-1:0]                head_row_nxt;
  logic      [NUM_THREADS-1:0]                head_move;
  logic      [NUM_THREADS-1:0]                head_drained;
  logic      [NUM_THREADS-1:0][    CNT_W-1:0] walk_top;
  rob_row_t  [NUM_THREADS-1:0]                walk_row;
  rob_row_t  [NUM_THREADS-1:0]                walk_row_nxt;
  logic      [NUM_THREADS-1:0]                alloc_thread;
  logic      [NUM_THREADS-1:0]                walk_step_thread;
  logic      [NUM_THREADS-1:0]                walk_pend_r;
  logic      [NUM_THREADS-1:0]                walk_pend_nxt;

  logic      [   ROB_ROWS-1:0]                row_drop;

  // row reads, one port per thread shared by its head and its walk
  rob_row_t  [NUM_THREADS-1:0]                rd_row;
  logic      [NUM_THREADS-1:0]                head_ready;
  logic      [NUM_THREADS-1:0]                head_show;
  logic      [NUM_THREADS-1:0]                walk_ready;
  rob_wr_t   [NUM_THREADS-1:0][ RENAME_W-1:0] rd_uop;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] rd_map_bad;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] rd_ctl_bad;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] rd_nr_bad;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] rd_nr_copy;

  // head read
  logic      [NUM_THREADS-1:0][ RETIRE_W-1:0] head_kill;
  logic      [NUM_THREADS-1:0][ RETIRE_W-1:0] head_ret;
  rob_rd_t   [NUM_THREADS-1:0][ RETIRE_W-1:0] head_rd;
  logic      [NUM_THREADS-1:0][ RETIRE_W-1:0] head_nr_copy;
  logic      [NUM_THREADS-1:0][ RETIRE_W-1:0] head_bad;

  // status checks at the head and in the walk
  logic      [   RENAME_W-1:0]                pres_par         [ ROB_ROWS];
  logic      [   RENAME_W-1:0]                prog_par         [ ROB_ROWS];
  logic      [NUM_THREADS-1:0]                head_pres_bad;
  logic      [NUM_THREADS-1:0][ RETIRE_W-1:0] head_prog_bad;
  logic      [NUM_THREADS-1:0][ RETIRE_W-1:0] head_lane_bad;
  logic      [NUM_THREADS-1:0][ RETIRE_W-1:0] head_first;
  logic      [NUM_THREADS-1:0]                head_lost_r;
  logic      [NUM_THREADS-1:0][ ROB_ROWS-1:0] head_hot_r;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] head_live;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] head_walk;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] head_mmio;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] head_sta;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] head_std;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] head_res_err;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] head_pres_par;
  logic      [NUM_THREADS-1:0][ RENAME_W-1:0] head_prog_par;
  logic      [NUM_THREADS-1:0]                head_busy;
  logic      [NUM_THREADS-1:0][    CNT_W-1:0] head_row_cnt;
  tid_t      [NUM_THREADS-1:0]                head_row_tid;
  logic      [NUM_THREADS-1:0]                exc_bad;
  logic      [NUM_THREADS-1:0]                exc_lost_r;
  logic      [NUM_THREADS-1:0]                exc_lost;
  logic                                       walk_pres_bad;
  logic                                       wr_due_r;
  rob_row_t                                   alloc_row_prev_r;
  logic      [NUM_THREADS-1:0]                walk_spur;
  logic      [NUM_THREADS-1:0]                walk_spur_r;
  logic      [NUM_THREADS-1:0]                spur_drop;

  // walk read
  logic                                       walk_step;
  rob_row_t                                   walk_rd_row;
  logic      [      CNT_W-1:0]                walk_rd_cnt;
  logic      [     WALK_W-1:0]                walk_rd_lane;
  logic      [     WALK_W-1:0]                walk_kill;
  rob_wr_t   [     WALK_W-1:0]                walk_uop;
  logic      [     WALK_W-1:0]                walk_bad;
  logic      [   ROB_ROWS-1:0]                walk_hit;

  // error report
  logic      [NUM_ERR_SRC-1:0]                err_cand;
  logic      [NUM_ERR_SRC-1:0][ROB_IDX_W-1:0] err_idx;
  tid_t      [NUM_ERR_SRC-1:0]                err_tid;
  logic      [NUM_ERR_SRC-1:0]                err_grant;
  logic      [NUM_THREADS-1:0][ RETIRE_W-1:0] seen_r;
  logic      [NUM_THREADS-1:0][ RETIRE_W-1:0] seen_nxt;
  err_rpt_t                                   err_r;
  err_rpt_t                                   err_nxt;

  // per-thread command decode
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      alloc_thread[t] = i_alloc && (i_alloc_tid == tid_t'(t));
      walk_step_thread[t] = i_walk_req && (i_walk_tid == tid_t'(t)) && walk_pend_r[t]
          && walk_ready[t];
      for (int l = 0; l < RETIRE_W; l++) begin
        head_kill[t][l] = i_kill[t].valid && (seq_killed({head_cnt[t], LANE_W'(0)}, i_kill[t].seq)
                                              || ((head_cnt[t] == i_kill[t].seq[SEQ_W-1:LANE_W]) &&
                                                  (LANE_W'(l) >= i_kill[t].seq[LANE_W-1:0])));
        head_ret[t][l] = i_retire_valid && (i_retire_tid == tid_t'(t)) && i_retire_mask[l];
      end
    end
  end

  // thread lists
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_list
    wb_rob_list u_list (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_kill        (i_kill[t]),
        .i_alloc       (alloc_thread[t]),
        .i_alloc_row   (alloc_row_r),
        .i_head_drained(head_drained[t]),
        .o_head_cnt    (head_cnt[t]),
        .o_tail_cnt    (tail_cnt[t]),
        .o_list_valid  (list_valid[t]),
        .o_head_row    (head_row[t]),
        .o_head_row_nxt(head_row_nxt[t]),
        .o_head_move   (head_move[t]),
        .i_walk_step   (walk_step_thread[t]),
        .i_walk_pending(walk_pend_r[t]),
        .i_walk_drop   (i_walk_drop[t]),
        .o_walk_top    (walk_top[t]),
        .o_walk_row    (walk_row[t]),
        .o_walk_row_nxt(walk_row_nxt[t])
    );
  end

  // Walk marks appear only with a kill that keeps rows. Marks that appear without one come from
  // a flip, and no walk would ever read them while the head waits for it, so they are dropped
  // in the next cycle and reported. A kept kill in that cycle starts a real walk, which reads
  // the flipped row and catches it there instead.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      walk_spur[t] = walk_pend_nxt[t] && !walk_pend_r[t] && !(i_kill[t].valid && i_kill[t].keep_rows);
      spur_drop[t] = walk_spur_r[t] && !(i_kill[t].valid && i_kill[t].keep_rows);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_spur_r <= '0;
    end else begin
      walk_spur_r <= walk_spur;
    end
  end

  // kill per row and lane
  always_comb begin
    for (int r = 0; r < ROB_ROWS; r++) begin
      logic              kill_all;
      logic              kill_row;
      logic [LANE_W-1:0] kill_lane;
      kill_all = 1'b0;
      kill_row = 1'b0;
      kill_lane = '0;
      row_keep[r] = 1'b0;
      row_drop[r] = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (row_tid_r[r] == tid_t'(t)) begin
          row_drop[r] = i_walk_drop[t] || spur_drop[t];
        end
        if ((row_tid_r[r] == tid_t'(t)) && i_kill[t].valid) begin
          kill_all = seq_killed({row_cnt_r[r], LANE_W'(0)}, i_kill[t].seq);
          kill_row = row_cnt_r[r] == i_kill[t].seq[SEQ_W-1:LANE_W];
          kill_lane = i_kill[t].seq[LANE_W-1:0];
          row_keep[r] = i_kill[t].keep_rows;
        end
      end
      for (int l = 0; l < RENAME_W; l++) begin
        lane_kill[r][l] = kill_all || (kill_row && (LANE_W'(l) >= kill_lane));
      end
    end
  end

  // exception reports, from the ports that can raise one
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rpt[p] = i_cmpl[p];
    end
    rpt[RPT_FILL] = i_fill.cmpl;
  end

  always_comb begin
    int k;
    k = 0;
    for (int p = 0; p < NUM_RPT; p++) begin
      if (EXC_RPT[p]) begin
        exc_valid[k] = rpt_acc[p] && rpt[p].exc;
        exc_tid[k]   = rpt[p].tid;
        exc_seq[k]   = rpt[p].seq;
        exc_cause[k] = rpt[p].cause;
        exc_tval[k]  = rpt[p].tval;
        k++;
      end
    end
  end

  // oldest reported exception, its cause and trap value
  // a decode exception enters the exception register at its row write
  logic   dec_exc_valid;
  cause_t dec_exc_cause;
  seq_t   dec_exc_seq;

  always_comb begin
    dec_exc_valid = 1'b0;
    dec_exc_cause = '0;
    dec_exc_seq   = '0;
    for (int l = RENAME_W - 1; l >= 0; l--) begin
      if (i_wr_valid && i_wr_lane[l] && i_wr[l].exc && !lane_kill[i_wr_row][l]) begin
        dec_exc_valid = 1'b1;
        dec_exc_cause = i_wr[l].cause;
        dec_exc_seq   = {wr_cnt_r, LANE_W'(l)};
      end
    end
  end

  // a report that named a micro-op retiring in its own cycle leaves a held exception
  // behind the head, which is dropped before its sequence number comes round again
  logic [NUM_THREADS-1:0] exc_drop;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [ CNT_W-1:0] held_cnt;
      logic [LANE_W-1:0] held_lane;
      held_cnt = exc_hold_seq[t][SEQ_W-1:LANE_W];
      held_lane = exc_hold_seq[t][LANE_W-1:0];
      exc_drop[t] = exc_hold[t] && list_valid[t] &&
          (seq_older(exc_hold_seq[t], {head_cnt[t], LANE_W'(0)}) ||
           ((held_cnt == head_cnt[t]) && !head_live[t][held_lane]));
    end
  end

  wb_rob_exc #(
      .NUM_RPT      (NUM_EXC_RPT + 1),
      .LAST_YOUNGEST(1'b1)
  ) u_exc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_kill     (i_kill),
      .i_drop     (exc_drop),
      .i_rpt_valid({dec_exc_valid, exc_valid}),
      .i_rpt_tid  ({i_wr_tid, exc_tid}),
      .i_rpt_seq  ({dec_exc_seq, exc_seq}),
      .i_rpt_cause({dec_exc_cause, exc_cause}),
      .i_rpt_tval ({XLEN'(signed'(i_wr_tval)), exc_tval}),
      .o_valid    (exc_hold),
      .o_seq      (exc_hold_seq),
      .o_cause    (exc_hold_cause),
      .o_tval     (o_tval),
      .o_bad      (exc_bad)
  );

  // parity of the mapping fields and of the control fields read at the head, and a copy of
  // nonretry, so that a bad entry can still be told apart as non-retryable
  for (genvar l = 0; l < RENAME_W; l++) begin : g_wr_par
    assign wr_slot[l].uop = i_wr[l];

    wb_parity #(
        .WIDTH(MAP_W)
    ) u_par (
        .i_data({
          i_wr[l].dst_valid, i_wr[l].dst_fp, i_wr[l].dst_arch, i_wr[l].new_tag, i_wr[l].prev_tag
        }),
        .o_parity(wr_slot[l].chk[ROB_CHK_MAP])
    );

    wb_parity #(
        .WIDTH(CTL_W)
    ) u_ctl_par (
        .i_data  ({i_wr[l].inst_end, i_wr[l].nonretry, i_wr[l].exc, i_wr[l].cause}),
        .o_parity(wr_slot[l].chk[ROB_CHK_CTL])
    );

    assign wr_slot[l].chk[ROB_CHK_NR] = i_wr[l].nonretry;
  end

  // walk step and retire per row
  always_comb begin
    walk_step   = 1'b0;
    walk_rd_row = '0;
    walk_rd_cnt = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_walk_tid == tid_t'(t)) begin
        walk_step   = i_walk_req && walk_pend_r[t] && walk_ready[t];
        walk_rd_row = walk_row[t];
        walk_rd_cnt = walk_top[t];
      end
    end

    for (int r = 0; r < ROB_ROWS; r++) begin
      walk_hit[r] = walk_step && (walk_rd_row == rob_row_t'(r));
      ret_row[r]  = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (head_row[t] == rob_row_t'(r)) begin
          ret_row[r] |= head_ret[t];
        end
      end
      row_empty[r] = busy_r[r] && (live_early[r] == '0) && (walk_nxt[r] == '0);
    end
  end

  // entry status
  wb_rob_entry u_entry (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_kill         (i_kill),
      .i_cmpl_valid   (i_cmpl_valid),
      .i_cmpl         (i_cmpl),
      .i_fill_valid   (i_fill_valid),
      .i_fill_cmpl    (i_fill.cmpl),
      .i_lsu_rpt_valid(i_lsu_rpt_valid),
      .i_lsu_rpt      (i_lsu_rpt),
      .o_rpt_acc      (rpt_acc),
      .i_row_tid      (row_tid_r),
      .i_row_cnt      (row_cnt_r),
      .i_lane_kill    (lane_kill),
      .i_row_keep     (row_keep),
      .i_row_drop     (row_drop),
      .i_head_cnt     (head_cnt),
      .i_wr_valid     (i_wr_valid),
      .i_wr_row       (i_wr_row),
      .i_wr_lane      (i_wr_lane),
      .i_wr_done      (i_wr_done),
      .i_wr           (i_wr),
      .i_walk_hit     (walk_hit),
      .i_ret          (ret_row),
      .o_live         (live_r),
      .o_live_early   (live_early),
      .o_live_nxt     (live_nxt),
      .o_walk         (walk_r),
      .o_walk_nxt     (walk_nxt),
      .o_sta          (sta_r),
      .o_std          (std_r),
      .o_res_err      (res_err_r),
      .o_mmio         (mmio_r),
      .o_end          (end_r),
      .o_fflags       (fflags_r),
      .o_fflags_wr    (fflags_wr_r),
      .o_pres_par     (pres_par),
      .o_prog_par     (prog_par)
  );

  // The head row of each thread is also kept one-hot, so that its status bits are read
  // without a decode of the row. They gate the head lanes that retire reads early.
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!i_rst_n) begin
        head_hot_r[t] <= ROB_ROWS'(1);
      end else begin
        head_hot_r[t] <= ROB_ROWS'(1) << head_row_nxt[t];
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_live[t] = '0;
      head_walk[t] = '0;
      head_mmio[t] = '0;
      head_sta[t] = '0;
      head_std[t] = '0;
      head_res_err[t] = '0;
      head_pres_par[t] = '0;
      head_prog_par[t] = '0;
      head_busy[t] = 1'b0;
      head_row_cnt[t] = '0;
      head_row_tid[t] = '0;
      for (int r = 0; r < ROB_ROWS; r++) begin
        if (head_hot_r[t][r]) begin
          head_live[t] |= live_r[r];
          head_walk[t] |= walk_r[r];
          head_mmio[t] |= mmio_r[r];
          head_sta[t] |= sta_r[r];
          head_std[t] |= std_r[r];
          head_res_err[t] |= res_err_r[r];
          head_pres_par[t] |= pres_par[r];
          head_prog_par[t] |= prog_par[r];
          head_busy[t] |= busy_r[r];
          head_row_cnt[t] |= row_cnt_r[r];
          head_row_tid[t] |= row_tid_r[r];
        end
      end
    end
  end

  // head drain, the retire mask is the late input
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [RETIRE_W-1:0] early;
      for (int l = 0; l < RETIRE_W; l++) begin
        if (i_wr_valid && (i_wr_row == head_row[t])) begin
          early[l] = i_wr_lane[l] && !head_kill[t][l];
        end else begin
          early[l] = list_valid[t] && (head_live[t][l] || head_pres_bad[t]) && !head_kill[t][l];
        end
      end
      head_drained[t] = (early & ~head_ret[t]) == '0;
    end
  end

  // row pool
  wb_rob_pool u_pool (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (i_alloc),
      .i_alloc_tid    (i_alloc_tid),
      .i_tail_cnt     (tail_cnt),
      .i_row_empty    (row_empty),
      .i_live_early   (live_early),
      .i_live_nxt     (live_nxt),
      .i_walk_nxt     (walk_nxt),
      .i_walk_drop    (i_walk_drop),
      .o_alloc_row    (alloc_row_r),
      .o_free_rows    (o_free_rows),
      .o_thread_rows  (o_thread_rows),
      .o_free         (free_r),
      .o_free_cnt     (free_cnt_r),
      .o_busy         (busy_r),
      .o_row_tid      (pool_row_tid),
      .o_row_cnt      (row_cnt_r),
      .o_walk_pend    (walk_pend_r),
      .o_walk_pend_nxt(walk_pend_nxt)
  );

  assign o_alloc_row = alloc_row_r;

  // a one-thread build owns every row
  for (genvar r = 0; r < ROB_ROWS; r++) begin : g_row_tid
    assign row_tid_r[r] = (NUM_THREADS > 1) ? pool_row_tid[r] : '0;
  end

  // row count of the row written in D2, taken at its allocation
  logic [CNT_W-1:0] alloc_cnt;

  always_comb begin
    alloc_cnt = tail_cnt[0];
    for (int t = 1; t < NUM_THREADS; t++) begin
      if (i_alloc_tid == tid_t'(t)) begin
        alloc_cnt = tail_cnt[t];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wr_cnt_r <= alloc_cnt;
  end

  // row payload, one copy per thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_read
    // the port reads the row its thread names in the next cycle, the walk row while the
    // thread holds rows to walk, so retire and the walk never wait for the read
    assign rd_row[t] = walk_pend_nxt[t] ? walk_row_nxt[t] : head_row_nxt[t];

    wb_rob_read u_read (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_we          (i_wr_valid && (i_wr_tid == tid_t'(t))),
        .i_waddr       (i_wr_row),
        .i_wdata       (wr_slot),
        .i_raddr       (rd_row[t]),
        .i_rwalk       (walk_pend_nxt[t]),
        .i_head_row    (head_row[t]),
        .i_walk_row    (walk_row[t]),
        .i_head_row_nxt(head_row_nxt[t]),
        .i_walk_row_nxt(walk_row_nxt[t]),
        .o_head_ready  (head_ready[t]),
        .o_walk_ready  (walk_ready[t]),
        .o_uop         (rd_uop[t]),
        .o_map_bad     (rd_map_bad[t]),
        .o_ctl_bad     (rd_ctl_bad[t]),
        .o_nr_bad      (rd_nr_bad[t]),
        .o_nr_copy     (rd_nr_copy[t])
    );
  end

  // pc arrays
  wb_rob_pc u_pc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wr_valid      (i_wr_valid),
      .i_wr_row        (i_wr_row),
      .i_wr_pc         (i_wr_pc),
      .i_wr_pc_step    (i_wr_pc_step),
      .i_rd_row        (i_pc_rd_row),
      .o_rd_pc         (o_pc_rd),
      .i_alubr_rd_valid(i_alubr_pc_rd_valid),
      .i_alubr_rd_idx  (i_alubr_pc_rd_idx),
      .o_alubr_pc      (o_alubr_pc),
      .o_alubr_busy    (o_alubr_pc_busy),
      .i_ordv_valid    (i_ordv_valid),
      .i_ordv_row      (i_ordv_row),
      .o_ordv_pc       (o_ordv_pc)
  );

  // instruction ends of the load's row, a cycle after the report
  // a lane that is no longer live ahead of the load has retired, and counts as an
  // instruction end, so a flipped end bit in it cannot move the refetch into retired code
  rob_row_t ordv_row_r;
  logic     ordv_valid_r;
  tid_t     ordv_tid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ordv_valid_r <= 1'b0;
    end else begin
      ordv_valid_r <= i_ordv_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ordv_row_r <= i_ordv_row;
    ordv_tid_r <= i_ordv_tid;
  end

  // the load and the store it passed may be done before the kill, which leaves a cycle
  // after the report, so the thread's head is not shown in that cycle
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_show[t] = head_ready[t] && !(ordv_valid_r && (ordv_tid_r == tid_t'(t)));
    end
  end

  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      o_ordv_end[l] = end_r[ordv_row_r][l] || !live_r[ordv_row_r][l];
    end
  end

  // flags of the head rows
  if (FP_EN) begin : g_head_flags
    always_comb begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int l = 0; l < RETIRE_W; l++) begin
          head_fflags[t][l]    = fflags_r[head_row[t]][l];
          head_fflags_wr[t][l] = fflags_wr_r[head_row[t]][l];
        end
      end
    end
  end else begin : g_no_head_flags
    logic unused_flags;

    assign head_fflags    = '0;
    assign head_fflags_wr = '0;
    assign unused_flags   = ^{fflags_r[0], fflags_wr_r[0]};
  end

  // Status checks of the head row. A row whose presence parity fails, or that is free or owned
  // by another count, cannot tell a retired lane from a live one, so it holds the head and
  // shows its lanes as bad non-retryable entries, which is a machine check. A live entry whose
  // progress parity fails, or any entry while the exception record is lost, is flushed like a
  // bad entry.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic owned;
      owned = head_busy[t] && (head_row_cnt[t][ROB_ROW_W-1:0] == head_cnt[t][ROB_ROW_W-1:0]);
      if (NUM_THREADS > 1) begin
        owned &= head_row_tid[t] == tid_t'(t);
      end
      // The head row's status is not yet valid in the cycle of its row write. The write port
      // arrives late, so the row allocated in the last cycle stands for it.
      head_pres_bad[t] = list_valid[t] && !(wr_due_r && (alloc_row_prev_r == head_row[t])) &&
          (((head_live[t] ^ head_walk[t] ^ head_mmio[t] ^ head_pres_par[t]) != '0) || !owned);
      head_prog_bad[t] = {RETIRE_W{list_valid[t]}} &
          (head_sta[t] ^ head_std[t] ^ head_res_err[t] ^ head_prog_par[t]);
      exc_lost[t] = exc_lost_r[t] || exc_bad[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_due_r <= 1'b0;
    end else begin
      wr_due_r <= i_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_row_prev_r <= alloc_row_r;
  end

  // A dropped exception record stays lost until every live lane of the head row is killed,
  // and a presence fault at the head stays until then too. The valid and live bits of the
  // head lanes leave early, so a head row with a presence fault is shown whole, and as bad,
  // from the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exc_lost_r  <= '0;
      head_lost_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic covered;
        covered = i_kill[t].valid && ((head_live[t] & ~head_kill[t]) == '0);
        exc_lost_r[t]  <= exc_lost[t] && list_valid[t] && !covered;
        head_lost_r[t] <= (head_pres_bad[t] || head_lost_r[t]) && list_valid[t] && !covered;
      end
    end
  end

  // head read
  // a reported exception stays out of its entry, because the per-thread register holds the
  // oldest one and no younger one can reach the head before that trap kills it
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int l = 0; l < RETIRE_W; l++) begin
        rob_wr_t uop;
        logic    held;
        uop = rd_uop[t][l];
        held = exc_hold[t] && (exc_hold_seq[t] == {head_cnt[t], LANE_W'(l)});
        head_rd[t][l] = '0;
        head_rd[t][l].valid = list_valid[t] && (head_live[t][l] || head_lost_r[t]) &&
            !head_kill[t][l] && head_show[t];
        head_rd[t][l].seq = {head_cnt[t], LANE_W'(l)};
        head_rd[t][l].inst_end = uop.inst_end;
        head_rd[t][l].nonretry = uop.nonretry || head_mmio[t][l];
        head_rd[t][l].done = head_sta[t][l] && head_std[t][l];
        head_rd[t][l].exc = uop.exc || held;
        head_rd[t][l].cause = held ? exc_hold_cause[t] : uop.cause;
        head_rd[t][l].res_err = head_res_err[t][l];
        head_rd[t][l].fflags = head_fflags[t][l];
        head_rd[t][l].fflags_wr = head_fflags_wr[t][l];
        head_rd[t][l].dst_valid = uop.dst_valid;
        head_rd[t][l].dst_fp = uop.dst_fp;
        head_rd[t][l].dst_arch = uop.dst_arch;
        head_rd[t][l].new_tag = uop.new_tag;
        head_rd[t][l].prev_tag = uop.prev_tag;
        head_nr_copy[t][l] = rd_nr_copy[t][l] || head_mmio[t][l];
        head_lane_bad[t][l] = rd_map_bad[t][l] || rd_ctl_bad[t][l] || rd_nr_bad[t][l] ||
            head_prog_bad[t][l];
        head_bad[t][l] = head_show[t] && (head_lane_bad[t][l] || head_pres_bad[t] || head_lost_r[t]
            || exc_lost[t]);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_head_valid[t] = 1'b0;
      for (int l = 0; l < RETIRE_W; l++) begin
        o_head[t][l] = head_rd[t][l];
        o_head[t][l].par_err = head_rd[t][l].valid && head_bad[t][l];
        // a single flip that fails the control parity leaves the copy of nonretry intact
        if (rd_ctl_bad[t][l]) begin
          o_head[t][l].nonretry = head_nr_copy[t][l];
        end
        if (head_pres_bad[t] || head_lost_r[t]) begin
          o_head[t][l].nonretry = 1'b1;
        end
        o_head_valid[t] |= head_rd[t][l].valid;
      end
    end
  end

  // retire select takes the lanes without the kill, which it applies per thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int l = 0; l < RETIRE_W; l++) begin
        o_head_live[t][l] = list_valid[t] && (head_live[t][l] || head_lost_r[t]) && head_show[t];
      end
    end
  end

  assign o_head_bad = head_bad;

  // walk read
  always_comb begin
    walk_uop = rd_uop[0];
    walk_bad = rd_map_bad[0];
    for (int t = 1; t < NUM_THREADS; t++) begin
      if (i_walk_tid == tid_t'(t)) begin
        walk_uop = rd_uop[t];
        walk_bad = rd_map_bad[t];
      end
    end
    // a walk row that fails its presence parity or is not the thread's row at that count is
    // not walked at all, and the rebuild that its report starts repairs the map
    walk_pres_bad = ((live_r[walk_rd_row] ^ walk_r[walk_rd_row] ^ mmio_r[walk_rd_row]
                      ^ pres_par[walk_rd_row]) != '0) || !busy_r[walk_rd_row] ||
        (row_cnt_r[walk_rd_row][ROB_ROW_W-1:0] != walk_rd_cnt[ROB_ROW_W-1:0]);
    if (NUM_THREADS > 1) begin
      walk_pres_bad |= row_tid_r[walk_rd_row] != i_walk_tid;
    end
    for (int l = 0; l < WALK_W; l++) begin
      walk_bad[l] |= walk_pres_bad;
      walk_rd_lane[l] = walk_r[walk_rd_row][l];
      walk_kill[l] = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if ((i_walk_tid == tid_t'(t)) && i_kill[t].valid && !i_kill[t].keep_rows) begin
          walk_kill[l] = seq_killed({walk_rd_cnt, LANE_W'(l)}, i_kill[t].seq);
        end
      end
    end
  end

  // a lane that fails parity is held back, so no corrupt tag is freed or mapped
  always_comb begin
    o_walk_valid = walk_step;
    o_walk_tid   = i_walk_tid;
    for (int l = 0; l < WALK_W; l++) begin
      o_walk_lane[l].valid = walk_step && walk_rd_lane[l] && walk_uop[l].dst_valid
          && !walk_kill[l] && !walk_bad[l];
      o_walk_lane[l].fp = walk_uop[l].dst_fp;
      o_walk_lane[l].arch = walk_uop[l].dst_arch;
      o_walk_lane[l].new_tag = walk_uop[l].new_tag;
      o_walk_lane[l].prev_tag = walk_uop[l].prev_tag;
    end
  end

  // a row-wide fault is reported once, on the first lane shown
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic seen_one;
      seen_one = 1'b0;
      for (int l = 0; l < RETIRE_W; l++) begin
        head_first[t][l] = o_head[t][l].valid && !seen_one;
        seen_one |= o_head[t][l].valid;
      end
    end
  end

  // parity error report
  always_comb begin
    for (int l = 0; l < WALK_W; l++) begin
      err_cand[l] = walk_step && walk_bad[l] && (walk_rd_lane[l] || walk_pres_bad);
      err_idx[l]  = {walk_rd_row, LANE_W'(l)};
      err_tid[l]  = i_walk_tid;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int l = 0; l < RETIRE_W; l++) begin
        err_cand[WALK_W+t*RETIRE_W+l] = o_head[t][l].par_err && !seen_r[t][l] &&
            (head_lane_bad[t][l] || head_first[t][l]);
        err_idx[WALK_W+t*RETIRE_W+l] = {head_row[t], LANE_W'(l)};
        err_tid[WALK_W+t*RETIRE_W+l] = tid_t'(t);
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      err_cand[WALK_W+NUM_THREADS*RETIRE_W+t] = spur_drop[t];
      err_idx[WALK_W+NUM_THREADS*RETIRE_W+t]  = {head_row[t], LANE_W'(0)};
      err_tid[WALK_W+NUM_THREADS*RETIRE_W+t]  = tid_t'(t);
    end

    err_grant = '0;
    err_nxt   = '0;
    for (int s = NUM_ERR_SRC - 1; s >= 0; s--) begin
      if (err_cand[s]) begin
        err_grant = '0;
        err_grant[s] = 1'b1;
        err_nxt.valid = 1'b1;
        err_nxt.src = ES_ROB;
        err_nxt.index = ERR_IDX_W'(err_idx[s]);
        err_nxt.tid_known = 1'b1;
        err_nxt.tid = err_tid[s];
      end
    end

    // a bad head lane stays at the head, so it is reported once per head row, and the
    // mark is held in a cycle that does not show the head
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int l = 0; l < RETIRE_W; l++) begin
        seen_nxt[t][l] = o_head[t][l].par_err && !head_move[t]
            && (seen_r[t][l] || err_grant[WALK_W+t*RETIRE_W+l]);
        if (!head_show[t]) begin
          seen_nxt[t][l] = seen_r[t][l] && !head_move[t];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r  <= '0;
      seen_r <= '0;
    end else begin
      err_r  <= err_nxt;
      seen_r <= seen_nxt;
    end
  end

  always_comb begin
    o_walk_pending = walk_pend_r;
    o_walk_seq = {walk_rd_cnt, LANE_W'(0)};
    o_err = err_r;
    o_alubr_live = rpt_acc[P_ALUBR];
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_alloc_seq[t] = {tail_cnt[t], LANE_W'(0)};
      o_head_row[t]  = head_row[t];
    end
  end

`ifndef SYNTHESIS
  // pool and ownership
  for (genvar r = 0; r < ROB_ROWS; r++) begin : g_row_chk
    a_free_or_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r[r] != busy_r[r]);

    a_free_row_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_r[r] |-> (live_r[r] == '0) && (walk_r[r] == '0));

    a_live_not_walk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (live_r[r] & walk_r[r]) == '0);
  end

  a_one_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_walk_drop));

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_cnt_r == ROB_CNT_W'($countones(
      free_r
  )));

  a_alloc_from_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> (free_cnt_r != '0) && free_r[alloc_row_r]);

  a_write_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> $past(
      i_alloc
  ) && ($past(
      alloc_row_r
  ) == i_wr_row) && ($past(
      i_alloc_tid
  ) == i_wr_tid));

  // completions
  for (genvar p = 0; p < NUM_RPT; p++) begin : g_rpt_chk
    a_cmpl_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rpt_acc[p] |-> busy_r[rpt[p].rob[ROB_IDX_W-1:LANE_W]]
          && !free_r[rpt[p].rob[ROB_IDX_W-1:LANE_W]]);
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_chk
    a_alloc_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n && alloc_thread[t]
    ) && !i_kill[t].valid |-> i_wr_valid);

    a_head_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_valid[t] && !head_pres_bad[t] && !head_lost_r[t] |-> busy_r[head_row[t]]
          && (row_tid_r[head_row[t]] == tid_t'(t)));

    a_walk_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_walk_req && (i_walk_tid == tid_t'(t))) |-> walk_pend_r[t]);

    a_drop_not_walked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_drop[t] |-> !walk_step_thread[t]);

    // the rows counted free in a drop cycle are free in the next one
    a_drop_rows_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_drop[t] |=> free_cnt_r >= $past(
        o_free_rows
    ));

    a_walk_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_step_thread[t] |-> busy_r[walk_row[t]] && (row_tid_r[walk_row[t]] == tid_t'(t))
          && (walk_r[walk_row[t]] != '0));

    a_head_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_hot_r[t] == (ROB_ROWS'(1) << head_row[t]));

    a_retire_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_retire_valid && (i_retire_tid == tid_t'(t))) |-> o_head_valid[t]);

    for (genvar l = 0; l < RETIRE_W; l++) begin : g_lane
      a_retire_done :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_ret[t][l] |-> o_head[t][l].valid && o_head[t][l].done);

      a_retire_checked :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_ret[t][l] |-> !o_head[t][l].par_err);

      // no lane retires from a read that missed a write of the same edge
      a_retire_read :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) head_ret[t][l] |-> head_show[t]);
    end
  end
`endif

endmodule
