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
    input logic                    i_wr_valid,
    input tid_t                    i_wr_tid,
    input rob_row_t                i_wr_row,
    input rob_wr_t  [RENAME_W-1:0] i_wr,
    input vaddr_t   [RENAME_W-1:0] i_wr_pc,
    input logic     [   IMM_W-1:0] i_wr_tval,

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
  localparam int PAR_W = 2 + ARCH_W + 2 * PTAG_W;
  localparam int CTL_W = 3 + CAUSE_W;
  localparam int ERR_IDX_W = 8;
  localparam int NUM_ERR_SRC = WALK_W + NUM_THREADS * RETIRE_W;

  // only csr micro-ops and memory accesses can trap after issue in RV64GC
  localparam logic [NUM_RPT-1:0] EXC_RPT = (NUM_RPT'(1) << P_ALUBR)
      | (NUM_RPT'(1) << P_MEM0) | (NUM_RPT'(1) << P_MEM1) | (NUM_RPT'(1) << RPT_FILL);

  // store halves come from the memory ports only
  localparam logic [NUM_RPT-1:0] HALF_RPT = (NUM_RPT'(1) << P_MEM0) | (NUM_RPT'(1) << P_MEM1);

  localparam logic [NUM_RPT-1:0] FFLAGS_RPT = FP_EN ?
      ((NUM_RPT'(1) << P_FP0) | (NUM_RPT'(1) << P_FP1)) : '0;

  // a build without FP has no FP pipes to report
  localparam logic [NUM_RPT-1:0] LIVE_RPT = FP_EN ?
      '1 : ~((NUM_RPT'(1) << P_FP0) | (NUM_RPT'(1) << P_FP1));

  // row pool
  logic     [   ROB_ROWS-1:0]                             free_r;
  logic     [   ROB_ROWS-1:0]                             free_nxt;
  logic     [   ROB_ROWS-1:0]                             busy_r;
  logic     [   ROB_ROWS-1:0]                             busy_nxt;
  logic     [   ROB_ROWS-1:0]                             row_empty;
  logic     [   ROB_ROWS-1:0]                             alloc_hit;
  tid_t                                                   row_tid_r        [ROB_ROWS];
  logic     [      CNT_W-1:0]                             row_cnt_r        [ROB_ROWS];
  rob_row_t                                               alloc_row_r;
  rob_row_t                                               alloc_row_nxt;
  logic     [  ROB_CNT_W-1:0]                             free_cnt_r;
  logic     [  ROB_CNT_W-1:0]                             free_cnt_nxt;
  logic     [NUM_THREADS-1:0][  ROB_CNT_W-1:0]            thread_rows_r;
  logic     [NUM_THREADS-1:0][  ROB_CNT_W-1:0]            thread_rows_nxt;

  // entry status, done is both halves seen
  logic     [   RENAME_W-1:0]                             live_r           [ROB_ROWS];
  logic     [   RENAME_W-1:0]                             live_early       [ROB_ROWS];
  logic     [   RENAME_W-1:0]                             live_nxt         [ROB_ROWS];
  logic     [   RENAME_W-1:0]                             walk_r           [ROB_ROWS];
  logic     [   RENAME_W-1:0]                             walk_nxt         [ROB_ROWS];
  logic     [   RENAME_W-1:0]                             sta_r            [ROB_ROWS];
  logic     [   RENAME_W-1:0]                             sta_nxt          [ROB_ROWS];
  logic     [   RENAME_W-1:0]                             std_r            [ROB_ROWS];
  logic     [   RENAME_W-1:0]                             std_nxt          [ROB_ROWS];
  logic     [   RENAME_W-1:0]                             res_err_r        [ROB_ROWS];
  logic     [   RENAME_W-1:0]                             res_err_nxt      [ROB_ROWS];
  logic     [   RENAME_W-1:0]                             fflags_wr_r      [ROB_ROWS];
  fflags_t  [   RENAME_W-1:0]                             fflags_r         [ROB_ROWS];
  // the flag updates are unread in a build without FP
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [   RENAME_W-1:0]                             fflags_wr_nxt    [ROB_ROWS];
  fflags_t  [   RENAME_W-1:0]                             fflags_nxt       [ROB_ROWS];
  /* verilator lint_on UNUSEDSIGNAL */

  // entry payload, written in D2 only
  // valid and done are kept in the status flops, so these copies are unread and removed
  /* verilator lint_off UNUSEDSIGNAL */
  rob_wr_t  [   RENAME_W-1:0]                             pay_r            [ROB_ROWS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [   RENAME_W-1:0][  ROB_CHK_W-1:0]            par_r            [ROB_ROWS];

  // kill per row
  logic     [   ROB_ROWS-1:0]                             row_keep;
  logic     [   RENAME_W-1:0]                             lane_kill        [ROB_ROWS];

  // row write
  logic     [   RENAME_W-1:0][  ROB_CHK_W-1:0]            wr_par;
  logic     [   ROB_ROWS-1:0]                             wr_hit;

  // completion reports
  cmpl_t    [    NUM_RPT-1:0]                             rpt;
  logic     [    NUM_RPT-1:0]                             rpt_valid;
  logic     [    NUM_RPT-1:0]                             rpt_acc;
  rob_row_t [    NUM_RPT-1:0]                             rpt_row;
  logic     [    NUM_RPT-1:0][ROB_ENTRIES-1:0]            rpt_hit;
  logic     [    NUM_RPT-1:0]                             rpt_whole;
  logic     [    NUM_RPT-1:0]                             rpt_sta;
  logic     [    NUM_RPT-1:0]                             rpt_std;
  logic     [    NUM_RPT-1:0]                             rpt_err;
  logic     [    NUM_RPT-1:0]                             exc_valid;
  tid_t     [    NUM_RPT-1:0]                             exc_tid;
  seq_t     [    NUM_RPT-1:0]                             exc_seq;
  cause_t   [    NUM_RPT-1:0]                             exc_cause;
  logic     [    NUM_RPT-1:0][       XLEN-1:0]            exc_tval;
  logic     [NUM_THREADS-1:0]                             exc_hold;
  seq_t     [NUM_THREADS-1:0]                             exc_hold_seq;
  cause_t   [NUM_THREADS-1:0]                             exc_hold_cause;

  // thread lists
  logic     [NUM_THREADS-1:0][      CNT_W-1:0]            head_cnt;
  logic     [NUM_THREADS-1:0][      CNT_W-1:0]            tail_cnt;
  logic     [NUM_THREADS-1:0]                             list_valid;
  rob_row_t [NUM_THREADS-1:0]                             head_row;
  logic     [NUM_THREADS-1:0]                             head_move;
  logic     [NUM_THREADS-1:0]                             head_drained;
  logic     [NUM_THREADS-1:0][      CNT_W-1:0]            walk_top;
  rob_row_t [NUM_THREADS-1:0]                             walk_row;
  logic     [NUM_THREADS-1:0]                             alloc_thread;
  logic     [NUM_THREADS-1:0]                             walk_step_thread;
  logic     [NUM_THREADS-1:0]                             walk_pend_r;
  logic     [NUM_THREADS-1:0]                             walk_pend_nxt;

  // counts as they stand once a thread's kept rows are dropped
  logic     [   ROB_ROWS-1:0]                             row_drop;
  logic     [NUM_THREADS-1:0][  ROB_CNT_W-1:0]            drop_free_nxt;
  logic     [NUM_THREADS-1:0][  ROB_CNT_W-1:0]            drop_free_r;
  logic     [NUM_THREADS-1:0][  ROB_CNT_W-1:0]            drop_rows_nxt;
  logic     [NUM_THREADS-1:0][  ROB_CNT_W-1:0]            drop_rows_r;
  logic     [  ROB_CNT_W-1:0]                             free_out;

  // head read
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0]            head_kill;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0]            head_ret;
  rob_rd_t  [NUM_THREADS-1:0][   RETIRE_W-1:0]            head_rd;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0][PAR_W-1:0] head_word;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0]            head_par;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0]            head_map_bad;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0][CTL_W-1:0] head_ctl;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0]            head_ctl_par;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0]            head_ctl_bad;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0]            head_nr_copy;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0]            head_nr_bad;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0]            head_bad;

  // walk read
  logic                                                   walk_step;
  rob_row_t                                               walk_rd_row;
  logic     [      CNT_W-1:0]                             walk_rd_cnt;
  logic     [     WALK_W-1:0]                             walk_rd_lane;
  logic     [     WALK_W-1:0]                             walk_kill;
  logic     [     WALK_W-1:0][      PAR_W-1:0]            walk_word;
  logic     [     WALK_W-1:0]                             walk_par;
  logic     [     WALK_W-1:0]                             walk_bad;
  logic     [   ROB_ROWS-1:0]                             walk_hit;

  // error report
  logic     [NUM_ERR_SRC-1:0]                             err_cand;
  logic     [NUM_ERR_SRC-1:0][  ROB_IDX_W-1:0]            err_idx;
  tid_t     [NUM_ERR_SRC-1:0]                             err_tid;
  logic     [NUM_ERR_SRC-1:0]                             err_grant;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0]            seen_r;
  logic     [NUM_THREADS-1:0][   RETIRE_W-1:0]            seen_nxt;
  err_rpt_t                                               err_r;
  err_rpt_t                                               err_nxt;

  // balanced count and find-first over the rows, to keep the pool update shallow
  function automatic logic [ROB_CNT_W-1:0] count_rows(input logic [ROB_ROWS-1:0] rows);
    logic [ROB_CNT_W-1:0] part[ROB_ROWS];
    for (int i = 0; i < ROB_ROWS; i++) begin
      part[i] = ROB_CNT_W'(rows[i]);
    end
    for (int step = 1; step < ROB_ROWS; step *= 2) begin
      for (int i = 0; i + step < ROB_ROWS; i += 2 * step) begin
        part[i] = part[i] + part[i+step];
      end
    end
    return part[0];
  endfunction

  function automatic rob_row_t first_row(input logic [ROB_ROWS-1:0] rows);
    logic     found[ROB_ROWS];
    rob_row_t index[ROB_ROWS];
    for (int i = 0; i < ROB_ROWS; i++) begin
      found[i] = rows[i];
      index[i] = rob_row_t'(i);
    end
    for (int step = 1; step < ROB_ROWS; step *= 2) begin
      for (int i = 0; i + step < ROB_ROWS; i += 2 * step) begin
        if (!found[i]) begin
          index[i] = index[i+step];
        end
        found[i] = found[i] || found[i+step];
      end
    end
    return index[0];
  endfunction

  // per-thread command decode
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      alloc_thread[t] = i_alloc && (i_alloc_tid == tid_t'(t));
      walk_step_thread[t] = i_walk_req && (i_walk_tid == tid_t'(t)) && walk_pend_r[t];
      for (int l = 0; l < RETIRE_W; l++) begin
        head_kill[t][l] = i_kill[t].valid && seq_killed({head_cnt[t], LANE_W'(l)}, i_kill[t].seq);
        head_ret[t][l]  = i_retire_valid && (i_retire_tid == tid_t'(t)) && i_retire_mask[l];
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
        .o_head_move   (head_move[t]),
        .i_walk_step   (walk_step_thread[t]),
        .i_walk_pending(walk_pend_r[t]),
        .i_walk_drop   (i_walk_drop[t]),
        .o_walk_top    (walk_top[t]),
        .o_walk_row    (walk_row[t])
    );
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
          row_drop[r] = i_walk_drop[t];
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

  // report acceptance
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rpt[p] = i_cmpl[p];
      rpt_valid[p] = i_cmpl_valid[p] && LIVE_RPT[p];
    end
    rpt[RPT_FILL] = i_fill.cmpl;
    rpt_valid[RPT_FILL] = i_fill_valid;

    for (int p = 0; p < NUM_RPT; p++) begin
      logic in_range;
      rpt_row[p] = rpt[p].rob[ROB_IDX_W-1:LANE_W];
      in_range = 32'(rpt_row[p]) < ROB_ROWS;
      rpt_acc[p] = rpt_valid[p] && in_range && live_r[rpt_row[p]][rpt[p].rob[LANE_W-1:0]]
          && (row_tid_r[rpt_row[p]] == rpt[p].tid)
          && (row_cnt_r[rpt_row[p]] == rpt[p].seq[SEQ_W-1:LANE_W])
          && (rpt[p].rob[LANE_W-1:0] == rpt[p].seq[LANE_W-1:0])
          && !kill_hit(i_kill, rpt[p].tid, rpt[p].seq);

      rpt_hit[p] = '0;
      rpt_hit[p][rpt[p].rob] = rpt_acc[p];
      rpt_whole[p] = !HALF_RPT[p] || (rpt[p].part == PART_WHOLE);
      rpt_sta[p] = HALF_RPT[p] && (rpt[p].part == PART_STA);
      rpt_std[p] = HALF_RPT[p] && (rpt[p].part == PART_STD);
      rpt_err[p] = rpt[p].res_err;

      exc_valid[p] = EXC_RPT[p] && rpt_acc[p] && rpt[p].exc;
      exc_tid[p] = rpt[p].tid;
      exc_seq[p] = rpt[p].seq;
      exc_cause[p] = rpt[p].cause;
      exc_tval[p] = rpt[p].tval;
    end
  end

  // mmio reports, one decoder per port
  logic [RENAME_W-1:0] mmio_r[ROB_ROWS];
  logic [RENAME_W-1:0] mmio_nxt[ROB_ROWS];
  logic [NUM_MEM_PORTS-1:0][ROB_ENTRIES-1:0] mmio_hit;
  logic [ROB_ENTRIES-1:0] mmio_set;

  always_comb begin
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      rob_row_t row;
      logic     acc;
      row = i_lsu_rpt[m].rob[ROB_IDX_W-1:LANE_W];
      acc = i_lsu_rpt_valid[m] && i_lsu_rpt[m].mmio && (32'(row) < ROB_ROWS)
          && live_r[row][i_lsu_rpt[m].rob[LANE_W-1:0]]
          && (row_tid_r[row] == i_lsu_rpt[m].tid)
          && (row_cnt_r[row] == i_lsu_rpt[m].seq[SEQ_W-1:LANE_W])
          && (i_lsu_rpt[m].rob[LANE_W-1:0] == i_lsu_rpt[m].seq[LANE_W-1:0])
          && !kill_hit(i_kill, i_lsu_rpt[m].tid, i_lsu_rpt[m].seq);
      mmio_hit[m] = '0;
      mmio_hit[m][i_lsu_rpt[m].rob] = acc;
    end
    mmio_set = '0;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      mmio_set |= mmio_hit[m];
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
      if (i_wr_valid && i_wr[l].valid && i_wr[l].exc && !lane_kill[i_wr_row][l]) begin
        dec_exc_valid = 1'b1;
        dec_exc_cause = i_wr[l].cause;
        dec_exc_seq   = {row_cnt_r[i_wr_row], LANE_W'(l)};
      end
    end
  end

  wb_rob_exc #(
      .NUM_RPT(NUM_RPT + 1)
  ) u_exc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_kill     (i_kill),
      .i_rpt_valid({dec_exc_valid, exc_valid}),
      .i_rpt_tid  ({i_wr_tid, exc_tid}),
      .i_rpt_seq  ({dec_exc_seq, exc_seq}),
      .i_rpt_cause({dec_exc_cause, exc_cause}),
      .i_rpt_tval ({XLEN'(signed'(i_wr_tval)), exc_tval}),
      .o_valid    (exc_hold),
      .o_seq      (exc_hold_seq),
      .o_cause    (exc_hold_cause),
      .o_tval     (o_tval)
  );

  // parity of the mapping fields and of the control fields read at the head, and a copy of
  // nonretry, so that a bad entry can still be told apart as non-retryable
  for (genvar l = 0; l < RENAME_W; l++) begin : g_wr_par
    wb_parity #(
        .WIDTH(PAR_W)
    ) u_par (
        .i_data({
          i_wr[l].dst_valid, i_wr[l].dst_fp, i_wr[l].dst_arch, i_wr[l].new_tag, i_wr[l].prev_tag
        }),
        .o_parity(wr_par[l][ROB_CHK_MAP])
    );

    wb_parity #(
        .WIDTH(CTL_W)
    ) u_ctl_par (
        .i_data  ({i_wr[l].inst_end, i_wr[l].nonretry, i_wr[l].exc, i_wr[l].cause}),
        .o_parity(wr_par[l][ROB_CHK_CTL])
    );

    assign wr_par[l][ROB_CHK_NR] = i_wr[l].nonretry;
  end

  // entry next state
  always_comb begin
    walk_step   = 1'b0;
    walk_rd_row = '0;
    walk_rd_cnt = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_walk_tid == tid_t'(t)) begin
        walk_step   = i_walk_req && walk_pend_r[t];
        walk_rd_row = walk_row[t];
        walk_rd_cnt = walk_top[t];
      end
    end

    for (int r = 0; r < ROB_ROWS; r++) begin
      logic [RENAME_W-1:0] ret;
      wr_hit[r] = i_wr_valid && (i_wr_row == rob_row_t'(r));
      walk_hit[r] = walk_step && (walk_rd_row == rob_row_t'(r));
      ret = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (head_row[t] == rob_row_t'(r)) begin
          ret |= head_ret[t];
        end
      end

      for (int l = 0; l < RENAME_W; l++) begin
        logic    [NUM_RPT-1:0] hit;
        fflags_t               ff;
        logic                  ff_wr;
        for (int p = 0; p < NUM_RPT; p++) begin
          hit[p] = rpt_hit[p][r*RENAME_W+l];
        end
        ff = '0;
        ff_wr = 1'b0;
        for (int p = 0; p < NUM_RPT; p++) begin
          if (FFLAGS_RPT[p]) begin
            ff |= hit[p] ? rpt[p].fflags : '0;
            ff_wr |= hit[p] && rpt[p].fflags_wr;
          end
        end

        if (wr_hit[r]) begin
          live_early[r][l] = i_wr[l].valid && !lane_kill[r][l];
          walk_nxt[r][l] = i_wr[l].valid && lane_kill[r][l] && row_keep[r];
          sta_nxt[r][l] = i_wr[l].done;
          std_nxt[r][l] = i_wr[l].done;
          res_err_nxt[r][l] = 1'b0;
          mmio_nxt[r][l] = 1'b0;
          fflags_nxt[r][l] = '0;
          fflags_wr_nxt[r][l] = 1'b0;
        end else begin
          live_early[r][l] = live_r[r][l] && !lane_kill[r][l];
          walk_nxt[r][l] = (walk_r[r][l] && !walk_hit[r] && !(lane_kill[r][l] && !row_keep[r])
              && !row_drop[r]) || (live_r[r][l] && lane_kill[r][l] && row_keep[r]);
          sta_nxt[r][l] = sta_r[r][l] || ((hit & (rpt_whole | rpt_sta)) != '0);
          std_nxt[r][l] = std_r[r][l] || ((hit & (rpt_whole | rpt_std)) != '0);
          res_err_nxt[r][l] = res_err_r[r][l] || ((hit & rpt_err) != '0);
          mmio_nxt[r][l] = mmio_r[r][l] || mmio_set[r*RENAME_W+l];
          fflags_nxt[r][l] = ((hit & FFLAGS_RPT) != '0) ? ff : fflags_r[r][l];
          fflags_wr_nxt[r][l] = ((hit & FFLAGS_RPT) != '0) ? ff_wr : fflags_wr_r[r][l];
        end
        live_nxt[r][l] = live_early[r][l] && !ret[l];
      end

      // a row drained by retire is returned one cycle later, off the retire path
      row_empty[r] = busy_r[r] && (live_early[r] == '0) && (walk_nxt[r] == '0);
    end
  end

  // head drain, the retire mask is the late input
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [RETIRE_W-1:0] early;
      for (int l = 0; l < RETIRE_W; l++) begin
        if (i_wr_valid && (i_wr_row == head_row[t])) begin
          early[l] = i_wr[l].valid && !head_kill[t][l];
        end else begin
          early[l] = list_valid[t] && live_r[head_row[t]][l] && !head_kill[t][l];
        end
      end
      head_drained[t] = (early & ~head_ret[t]) == '0;
    end
  end

  // pool next state
  always_comb begin
    alloc_hit = '0;
    alloc_hit[alloc_row_r] = i_alloc;
    free_nxt = (free_r & ~alloc_hit) | row_empty;
    busy_nxt = (busy_r & ~row_empty) | alloc_hit;
    alloc_row_nxt = first_row(free_nxt);
    free_cnt_nxt = count_rows(free_nxt);

    // a row that holds only walk marks is returned if the thread drops its marks next cycle
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [ROB_ROWS-1:0] owned;
      logic [ROB_ROWS-1:0] marked;
      walk_pend_nxt[t] = 1'b0;
      for (int r = 0; r < ROB_ROWS; r++) begin
        owned[r] = busy_nxt[r]
            && (alloc_hit[r] ? (i_alloc_tid == tid_t'(t)) : (row_tid_r[r] == tid_t'(t)));
        marked[r] = owned[r] && !alloc_hit[r] && (live_nxt[r] == '0) && (walk_nxt[r] != '0);
        walk_pend_nxt[t] |= owned[r] && (walk_nxt[r] != '0);
      end
      thread_rows_nxt[t] = count_rows(owned);
      drop_rows_nxt[t]   = count_rows(owned & ~marked);
      drop_free_nxt[t]   = count_rows(free_nxt | marked);
    end
  end

  // row state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      busy_r <= '0;
      alloc_row_r <= '0;
      free_cnt_r <= ROB_CNT_W'(ROB_ROWS);
      thread_rows_r <= '0;
      drop_free_r <= '0;
      drop_rows_r <= '0;
      walk_pend_r <= '0;
      for (int r = 0; r < ROB_ROWS; r++) begin
        row_tid_r[r] <= '0;
        row_cnt_r[r] <= '0;
        live_r[r] <= '0;
        walk_r[r] <= '0;
      end
    end else begin
      free_r <= free_nxt;
      busy_r <= busy_nxt;
      alloc_row_r <= alloc_row_nxt;
      free_cnt_r <= free_cnt_nxt;
      thread_rows_r <= thread_rows_nxt;
      drop_free_r <= drop_free_nxt;
      drop_rows_r <= drop_rows_nxt;
      walk_pend_r <= walk_pend_nxt;
      for (int r = 0; r < ROB_ROWS; r++) begin
        if (alloc_hit[r]) begin
          row_tid_r[r] <= i_alloc_tid;
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (i_alloc_tid == tid_t'(t)) begin
              row_cnt_r[r] <= tail_cnt[t];
            end
          end
        end
        live_r[r] <= live_nxt[r];
        walk_r[r] <= walk_nxt[r];
      end
    end
  end

  // entry status is qualified by live, so it carries no reset
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < ROB_ROWS; r++) begin
      sta_r[r] <= sta_nxt[r];
      std_r[r] <= std_nxt[r];
      res_err_r[r] <= res_err_nxt[r];
      mmio_r[r] <= mmio_nxt[r];
    end
  end

  // only the FP pipes report flags, so a build without FP keeps none
  if (FP_EN) begin : g_fflags
    always_ff @(posedge i_clk) begin
      for (int r = 0; r < ROB_ROWS; r++) begin
        fflags_r[r] <= fflags_nxt[r];
        fflags_wr_r[r] <= fflags_wr_nxt[r];
      end
    end
  end else begin : g_no_fflags
    always_comb begin
      for (int r = 0; r < ROB_ROWS; r++) begin
        fflags_r[r] = '0;
        fflags_wr_r[r] = '0;
      end
    end
  end

  // payload rows are clock gated, because a hold mux per bit would double the array
  for (genvar r = 0; r < ROB_ROWS; r++) begin : g_row
    logic row_clk;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (wr_hit[r]),
        .i_test_en(1'b0),
        .o_gclk   (row_clk)
    );

    rob_wr_t [RENAME_W-1:0]                row_q;
    logic    [RENAME_W-1:0][ROB_CHK_W-1:0] par_q;

    always_ff @(posedge row_clk) begin
      row_q <= i_wr;
      par_q <= wr_par;
    end

    assign pay_r[r] = row_q;
    assign par_r[r] = par_q;
  end

  // pc array
  wb_ram_1r1w #(
      .DEPTH(ROB_ROWS),
      .WIDTH(RENAME_W * VADDR_W)
  ) u_pc_ram (
      .i_clk  (i_clk),
      .i_we   (i_wr_valid),
      .i_waddr(i_wr_row),
      .i_wdata(i_wr_pc),
      .i_re   (1'b1),
      .i_raddr(i_pc_rd_row),
      .o_rdata(o_pc_rd)
  );

  // second pc copy
  // retire reads the first copy every cycle, so the alu/br port and the ordering-violation
  // lookup share this one. The lookup is registered and takes the port in the next cycle,
  // and the busy flag keeps the alu/br port from selecting in that cycle.
  logic                    ordv_valid_r;
  rob_row_t                ordv_row_r;
  logic     [  LANE_W-1:0] alubr_lane_r;
  vaddr_t   [RENAME_W-1:0] pc_copy_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ordv_valid_r <= 1'b0;
    end else begin
      ordv_valid_r <= i_ordv_valid;
    end
  end

  // the load and the store it passed may be done before the kill, which leaves a cycle
  // after the report, so the thread's head is not shown in that cycle
  tid_t                   ordv_tid_r;
  logic [NUM_THREADS-1:0] ordv_hold;

  always_ff @(posedge i_clk) begin
    ordv_tid_r <= i_ordv_tid;
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ordv_hold[t] = ordv_valid_r && (ordv_tid_r == tid_t'(t));
    end
  end

  always_ff @(posedge i_clk) begin
    ordv_row_r   <= i_ordv_row;
    alubr_lane_r <= i_alubr_pc_rd_idx[LANE_W-1:0];
  end

  wb_ram_1r1w #(
      .DEPTH(ROB_ROWS),
      .WIDTH(RENAME_W * VADDR_W)
  ) u_pc_copy_ram (
      .i_clk  (i_clk),
      .i_we   (i_wr_valid),
      .i_waddr(i_wr_row),
      .i_wdata(i_wr_pc),
      .i_re   (ordv_valid_r || i_alubr_pc_rd_valid),
      .i_raddr(ordv_valid_r ? ordv_row_r : i_alubr_pc_rd_idx[ROB_IDX_W-1:LANE_W]),
      .o_rdata(pc_copy_rd)
  );

  assign o_alubr_pc      = pc_copy_rd[alubr_lane_r];
  assign o_alubr_pc_busy = ordv_valid_r;
  assign o_ordv_pc       = pc_copy_rd;

  // instruction ends of the load's row, a cycle after the report
  // a lane that is no longer live ahead of the load has retired, and counts as an
  // instruction end, so a flipped end bit in it cannot move the refetch into retired code
  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      o_ordv_end[l] = pay_r[ordv_row_r][l].inst_end || !live_r[ordv_row_r][l];
    end
  end

  // head read
  // a reported exception stays out of its entry, because the per-thread register holds the
  // oldest one and no younger one can reach the head before that trap kills it
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int l = 0; l < RETIRE_W; l++) begin
        rob_row_t row;
        logic     held;
        row = head_row[t];
        held = exc_hold[t] && (exc_hold_seq[t] == {head_cnt[t], LANE_W'(l)});
        head_rd[t][l] = '0;
        head_rd[t][l].valid = list_valid[t] && live_r[row][l] && !head_kill[t][l] && !ordv_hold[t];
        head_rd[t][l].seq = {head_cnt[t], LANE_W'(l)};
        head_rd[t][l].inst_end = pay_r[row][l].inst_end;
        head_rd[t][l].cls = pay_r[row][l].cls;
        head_rd[t][l].nonretry = pay_r[row][l].nonretry || mmio_r[row][l];
        head_rd[t][l].done = sta_r[row][l] && std_r[row][l];
        head_rd[t][l].exc = pay_r[row][l].exc || held;
        head_rd[t][l].cause = held ? exc_hold_cause[t] : pay_r[row][l].cause;
        head_rd[t][l].res_err = res_err_r[row][l];
        head_rd[t][l].fflags = fflags_r[row][l];
        head_rd[t][l].fflags_wr = fflags_wr_r[row][l];
        head_rd[t][l].dst_valid = pay_r[row][l].dst_valid;
        head_rd[t][l].dst_fp = pay_r[row][l].dst_fp;
        head_rd[t][l].dst_arch = pay_r[row][l].dst_arch;
        head_rd[t][l].new_tag = pay_r[row][l].new_tag;
        head_rd[t][l].prev_tag = pay_r[row][l].prev_tag;
        head_word[t][l] = {
          pay_r[row][l].dst_valid,
          pay_r[row][l].dst_fp,
          pay_r[row][l].dst_arch,
          pay_r[row][l].new_tag,
          pay_r[row][l].prev_tag
        };
        head_par[t][l] = par_r[row][l][ROB_CHK_MAP];
        head_ctl[t][l] = {
          pay_r[row][l].inst_end, pay_r[row][l].nonretry, pay_r[row][l].exc, pay_r[row][l].cause
        };
        head_ctl_par[t][l] = par_r[row][l][ROB_CHK_CTL];
        head_nr_copy[t][l] = par_r[row][l][ROB_CHK_NR] || mmio_r[row][l];
        head_nr_bad[t][l] = pay_r[row][l].nonretry != par_r[row][l][ROB_CHK_NR];
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_head_chk
    for (genvar l = 0; l < RETIRE_W; l++) begin : g_lane
      wb_parity_chk #(
          .WIDTH(PAR_W)
      ) u_chk (
          .i_data  (head_word[t][l]),
          .i_parity(head_par[t][l]),
          .o_err   (head_map_bad[t][l])
      );

      wb_parity_chk #(
          .WIDTH(CTL_W)
      ) u_ctl_chk (
          .i_data  (head_ctl[t][l]),
          .i_parity(head_ctl_par[t][l]),
          .o_err   (head_ctl_bad[t][l])
      );

      assign head_bad[t][l] = head_map_bad[t][l] || head_ctl_bad[t][l] || head_nr_bad[t][l];
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_head_valid[t] = 1'b0;
      for (int l = 0; l < RETIRE_W; l++) begin
        o_head[t][l] = head_rd[t][l];
        o_head[t][l].par_err = head_rd[t][l].valid && head_bad[t][l];
        // a single flip that fails the control parity leaves the copy of nonretry intact
        if (head_ctl_bad[t][l]) begin
          o_head[t][l].nonretry = head_nr_copy[t][l];
        end
        o_head_valid[t] |= head_rd[t][l].valid;
      end
    end
  end

  // retire select takes the lanes without the kill, which it applies per thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int l = 0; l < RETIRE_W; l++) begin
        o_head_live[t][l] = list_valid[t] && live_r[head_row[t]][l] && !ordv_hold[t];
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_head_bad[t] = ordv_hold[t] ? '0 : head_bad[t];
    end
  end

  // walk read
  always_comb begin
    for (int l = 0; l < WALK_W; l++) begin
      walk_rd_lane[l] = walk_r[walk_rd_row][l];
      walk_kill[l] = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if ((i_walk_tid == tid_t'(t)) && i_kill[t].valid && !i_kill[t].keep_rows) begin
          walk_kill[l] = seq_killed({walk_rd_cnt, LANE_W'(l)}, i_kill[t].seq);
        end
      end
      walk_word[l] = {
        pay_r[walk_rd_row][l].dst_valid,
        pay_r[walk_rd_row][l].dst_fp,
        pay_r[walk_rd_row][l].dst_arch,
        pay_r[walk_rd_row][l].new_tag,
        pay_r[walk_rd_row][l].prev_tag
      };
      walk_par[l] = par_r[walk_rd_row][l][ROB_CHK_MAP];
    end
  end

  for (genvar l = 0; l < WALK_W; l++) begin : g_walk_chk
    wb_parity_chk #(
        .WIDTH(PAR_W)
    ) u_chk (
        .i_data  (walk_word[l]),
        .i_parity(walk_par[l]),
        .o_err   (walk_bad[l])
    );
  end

  // a lane that fails parity is held back, so no corrupt tag is freed or mapped
  always_comb begin
    o_walk_valid = walk_step;
    o_walk_tid   = i_walk_tid;
    for (int l = 0; l < WALK_W; l++) begin
      o_walk_lane[l].valid = walk_step && walk_rd_lane[l] && pay_r[walk_rd_row][l].dst_valid
          && !walk_kill[l] && !walk_bad[l];
      o_walk_lane[l].fp = pay_r[walk_rd_row][l].dst_fp;
      o_walk_lane[l].arch = pay_r[walk_rd_row][l].dst_arch;
      o_walk_lane[l].new_tag = pay_r[walk_rd_row][l].new_tag;
      o_walk_lane[l].prev_tag = pay_r[walk_rd_row][l].prev_tag;
    end
  end

  // parity error report
  always_comb begin
    for (int l = 0; l < WALK_W; l++) begin
      err_cand[l] = walk_step && walk_rd_lane[l] && walk_bad[l];
      err_idx[l]  = {walk_rd_row, LANE_W'(l)};
      err_tid[l]  = i_walk_tid;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int l = 0; l < RETIRE_W; l++) begin
        err_cand[WALK_W+t*RETIRE_W+l] = o_head[t][l].par_err && !seen_r[t][l];
        err_idx[WALK_W+t*RETIRE_W+l]  = {head_row[t], LANE_W'(l)};
        err_tid[WALK_W+t*RETIRE_W+l]  = tid_t'(t);
      end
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

    // a bad head lane stays at the head, so it is reported once per head row
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int l = 0; l < RETIRE_W; l++) begin
        seen_nxt[t][l] = o_head[t][l].par_err && !head_move[t]
            && (seen_r[t][l] || err_grant[WALK_W+t*RETIRE_W+l]);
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

  // outputs; the rows that a drop returns are counted free from the drop cycle, because
  // they can be allocated from the next one, so rename sees them in time for T2
  always_comb begin
    free_out = free_cnt_r;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_walk_drop[t]) begin
        free_out = drop_free_r[t];
      end
    end
  end

  always_comb begin
    o_alloc_row = alloc_row_r;
    o_free_rows = free_out - ROB_CNT_W'(i_alloc);
    o_walk_pending = walk_pend_r;
    o_walk_seq = {walk_rd_cnt, LANE_W'(0)};
    o_err = err_r;
    o_alubr_live = rpt_acc[P_ALUBR];
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_thread_rows[t] = i_walk_drop[t] ? drop_rows_r[t] : thread_rows_r[t];
      o_alloc_seq[t] = {tail_cnt[t], LANE_W'(0)};
      o_head_row[t] = head_row[t];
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
      rpt_acc[p] |-> busy_r[rpt_row[p]] && !free_r[rpt_row[p]]);

    if (!EXC_RPT[p]) begin : g_no_exc
      a_no_exc :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rpt_valid[p] && rpt[p].exc));
    end

    if (!LIVE_RPT[p]) begin : g_no_rpt
      a_no_rpt :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cmpl_valid[p]);
    end

    if (!HALF_RPT[p]) begin : g_whole
      a_whole :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rpt_valid[p] |-> rpt[p].part == PART_WHOLE);
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_chk
    a_alloc_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n && alloc_thread[t]
    ) && !i_kill[t].valid |-> i_wr_valid);

    a_head_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_valid[t] |-> busy_r[head_row[t]] && (row_tid_r[head_row[t]] == tid_t'(t)));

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

    a_alubr_pc_not_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alubr_pc_busy |-> !i_alubr_pc_rd_valid);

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
    end
  end
`endif

endmodule
