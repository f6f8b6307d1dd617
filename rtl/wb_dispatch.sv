module wb_dispatch
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // decode queues
    input  logic     [NUM_THREADS-1:0][RENAME_W-1:0] i_dec_valid,
    output logic     [NUM_THREADS-1:0][RENAME_W-1:0] o_dec_ready,
    input  dec_uop_t [NUM_THREADS-1:0][RENAME_W-1:0] i_dec_uop,

    // recovery
    input ikill_t [NUM_THREADS-1:0] i_kill,
    input logic   [NUM_THREADS-1:0] i_rename_block,
    input logic   [NUM_THREADS-1:0] i_single_step,

    // caps and starvation guard
    input thread_caps_t [NUM_THREADS-1:0] i_caps,
    input logic         [            7:0] i_starve_limit,

    // reorder buffer
    input  logic     [  ROB_CNT_W-1:0]                i_rob_free_rows,
    input  logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0] i_rob_thread_rows,
    input  rob_row_t                                  i_rob_alloc_row,
    input  seq_t     [NUM_THREADS-1:0]                i_rob_alloc_seq,
    output logic                                      o_rob_alloc,
    output tid_t                                      o_rob_alloc_tid,
    output logic                                      o_rob_wr_valid,
    output tid_t                                      o_rob_wr_tid,
    output rob_row_t                                  o_rob_wr_row,
    output logic     [   RENAME_W-1:0]                o_rob_wr_lane,
    output logic     [   RENAME_W-1:0]                o_rob_wr_done,
    output rob_wr_t  [   RENAME_W-1:0]                o_rob_wr,
    output vaddr_t                                    o_rob_wr_pc,
    output logic     [   RENAME_W-1:1][          1:0] o_rob_wr_pc_step,
    output logic     [      IMM_W-1:0]                o_rob_wr_tval,

    // free lists
    input  logic  [NUM_DOMAINS-1:0][2:0] i_fl_avail,
    output logic  [   RENAME_W-1:0]      o_fl_alloc,
    output logic  [   RENAME_W-1:0]      o_fl_alloc_fp,
    input  ptag_t [   RENAME_W-1:0]      i_fl_new_tag,

    // rename maps, D1
    output logic                                 o_d1_valid,
    output tid_t                                 o_d1_tid,
    output seq_t                                 o_d1_seq,
    output d1_lane_t [RENAME_W-1:0]              o_d1_lane,
    input  ptag_t    [RENAME_W-1:0][NUM_SRC-1:0] i_rat_src_tag,
    input  logic     [RENAME_W-1:0][NUM_SRC-1:0] i_rat_src_ready,
    input  ptag_t    [RENAME_W-1:0]              i_rat_prev_tag,

    // ready table, D2
    output ptag_t [RENAME_W-1:0][NUM_SRC-1:0] o_d2_src_tag,

    // schedulers
    input  logic    [NUM_QUEUES-1:0][   IQ_CNT_W-1:0]               i_iq_free,
    input  logic    [NUM_QUEUES-1:0][   IQ_CNT_W-1:0]               i_iq_free_entries,
    input  logic    [NUM_QUEUES-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] i_iq_thread_cnt,
    output logic    [NUM_QUEUES-1:0][   RENAME_W-1:0]               o_iq_wr_valid,
    output iq_uop_t [  RENAME_W-1:0]                                o_iq_wr_uop
);

  localparam int OCC_W = IQ_CNT_W + 2;
  localparam int MARGIN_W = OCC_W + 1;
  localparam int PIPE_W = 4;
  localparam int LANE_CNT_W = 3;
  localparam int STARVE_W = 8;
  localparam int CAP_W = 8;
  localparam int PC_STEP_W = 2;

  // pipeline registers
  logic                                     d1_valid_r;
  tid_t                                     d1_tid_r;
  logic                                     d2_valid_r;
  tid_t                                     d2_tid_r;
  rob_row_t                                 d2_row_r;
  rob_wr_t  [  RENAME_W-1:0]                d2_rob_wr_r;
  vaddr_t                                   d2_pc_r;
  logic     [  RENAME_W-1:1][PC_STEP_W-1:0] d2_pc_step_r;
  logic     [  RENAME_W-1:0]                d2_rob_lane_r;
  logic     [  RENAME_W-1:0]                d2_rob_done_r;
  iq_uop_t  [  RENAME_W-1:0]                d2_iq_uop_r;
  logic     [NUM_QUEUES-1:0][ RENAME_W-1:0] d2_iq_wr_r;

  // stage kills
  logic                                     d1_killed;
  logic                                     d2_killed;
  logic                                     d1_live;
  logic                                     d2_live;

  always_comb begin
    d1_killed = 1'b0;
    d2_killed = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      d1_killed |= i_kill[t].valid && (d1_tid_r == tid_t'(t));
      d2_killed |= i_kill[t].valid && (d2_tid_r == tid_t'(t));
    end
  end

  assign d1_live = d1_valid_r && !d1_killed;
  assign d2_live = d2_valid_r && !d2_killed;

  // scheduler lanes held in D1 and D2, counted when the group was formed
  // a kill is not taken off these counts, so they run high in the kill cycle.
  // this keeps the kill out of the D0 path, and the killed thread cannot go then.
  logic [ NUM_QUEUES-1:0][LANE_CNT_W-1:0] d1_queue_cnt_r;
  logic [ LANE_CNT_W-1:0]                 d1_issue_cnt_r;
  logic [NUM_THREADS-1:0]                 d1_thread_r;
  logic [ NUM_QUEUES-1:0][    PIPE_W-1:0] pipe_queue_r;
  logic [NUM_THREADS-1:0][    PIPE_W-1:0] pipe_thread_r;
  logic [ NUM_QUEUES-1:0][  RENAME_W-1:0] d1_iq_wr;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        d1_iq_wr[q][l] = o_d1_lane[l].valid && !o_d1_lane[l].no_issue
            && (o_d1_lane[l].iq_sel == 2'(q));
      end
    end
  end

  // scheduler room, one compare per group size against a threshold taken from flops.
  // one lane needs only a free entry, because it goes to the bank with the most free
  // entries, and the room of the bank fill order bounds larger groups.
  logic [NUM_QUEUES-1:0][RENAME_W-1:0] queue_fit;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_fit[q][0] = i_iq_free_entries[q] > IQ_CNT_W'(pipe_queue_r[q]);
      for (int k = 1; k < RENAME_W; k++) begin
        queue_fit[q][k] = i_iq_free[q] >= (IQ_CNT_W'(pipe_queue_r[q]) + IQ_CNT_W'(k + 1));
      end
    end
  end

  // alu lanes alternate between the integer queues, starting on the emptier one,
  // unless one queue is nearly full and the other can take a whole group.
  // the choice uses last cycle's counts to keep it out of the D0 path. a stale
  // choice can shorten a group but never overfill a queue.
  logic [NUM_QUEUES-1:0][IQ_CNT_W-1:0] queue_left;
  logic                                alu_split_nxt;
  logic                                alu_q1_nxt;
  logic                                alu_split_r;
  logic                                alu_q1_r;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_left[q] = (i_iq_free[q] > IQ_CNT_W'(pipe_queue_r[q])) ?
          i_iq_free[q] - IQ_CNT_W'(pipe_queue_r[q]) : '0;
    end
    alu_split_nxt = 1'b1;
    alu_q1_nxt = queue_left[Q_INT1] > queue_left[Q_INT0];
    if ((queue_left[Q_INT0] < IQ_CNT_W'(2)) && (queue_left[Q_INT1] >= IQ_CNT_W'(RENAME_W))) begin
      alu_split_nxt = 1'b0;
      alu_q1_nxt = 1'b1;
    end else if ((queue_left[Q_INT1] < IQ_CNT_W'(2))
        && (queue_left[Q_INT0] >= IQ_CNT_W'(RENAME_W))) begin
      alu_split_nxt = 1'b0;
      alu_q1_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alu_split_r <= 1'b1;
      alu_q1_r <= 1'b0;
    end else begin
      alu_split_r <= alu_split_nxt;
      alu_q1_r <= alu_q1_nxt;
    end
  end

  // thread caps
  logic [NUM_THREADS-1:0][   OCC_W-1:0] occupancy;
  logic [NUM_THREADS-1:0][MARGIN_W-1:0] cap_margin;
  logic [NUM_THREADS-1:0][RENAME_W-1:0] cap_fit;
  logic [NUM_THREADS-1:0][   CAP_W-1:0] rows_held;
  logic [NUM_THREADS-1:0]               rob_cap_ok;
  logic [NUM_THREADS-1:0]               rob_ok;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      occupancy[t] = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        occupancy[t] += OCC_W'(i_iq_thread_cnt[q][t]);
      end
      cap_margin[t] = MARGIN_W'(i_caps[t].iq_cap) - MARGIN_W'(occupancy[t])
          - MARGIN_W'(pipe_thread_r[t]);
      for (int k = 0; k < RENAME_W; k++) begin
        cap_fit[t][k] = !cap_margin[t][MARGIN_W-1] && (cap_margin[t] >= MARGIN_W'(k + 1));
      end

      // the cap counts whole rows, including the new one
      rows_held[t] = CAP_W'(i_rob_thread_rows[t]) + CAP_W'(d1_thread_r[t]);
      rob_cap_ok[t] = rows_held[t] < CAP_W'(i_caps[t].rob_cap[CAP_W-1:LANE_W]);
      rob_ok[t] = (i_rob_free_rows != '0) && rob_cap_ok[t];
    end
  end

  // a thread in single-step mode offers only its first instruction
  logic [NUM_THREADS-1:0][RENAME_W-1:0] dec_valid;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic ended;
      ended = 1'b0;
      for (int l = 0; l < RENAME_W; l++) begin
        dec_valid[t][l] = i_dec_valid[t][l] && !(i_single_step[t] && ended);
        ended = ended || i_dec_uop[t][l].inst_end;
      end
    end
  end

  // group formation, one per thread
  logic     [NUM_THREADS-1:0][  RENAME_W-1:0]                             take;
  d1_lane_t [NUM_THREADS-1:0][  RENAME_W-1:0]                             group_lane;
  logic     [NUM_THREADS-1:0][  RENAME_W-1:0]                             group_illegal;
  logic     [NUM_THREADS-1:0][  RENAME_W-1:0]                             group_dst_ren;
  logic     [NUM_THREADS-1:0][  RENAME_W-1:0]                             group_no_issue;
  logic     [NUM_THREADS-1:0][  RENAME_W-1:0][           1:0]             group_iq_sel;
  logic     [NUM_THREADS-1:0][  RENAME_W-1:0][   NUM_SRC-1:0]             group_src_hit;
  logic     [NUM_THREADS-1:0][  RENAME_W-1:0][   NUM_SRC-1:0][LANE_W-1:0] group_src_lane;
  logic     [NUM_THREADS-1:0][  RENAME_W-1:0]                             group_prev_hit;
  logic     [NUM_THREADS-1:0][  RENAME_W-1:0][    LANE_W-1:0]             group_prev_lane;
  logic     [NUM_THREADS-1:0][  RENAME_W-1:0]                             group_map_we;
  logic     [NUM_THREADS-1:0][NUM_QUEUES-1:0][LANE_CNT_W-1:0]             group_queue_cnt;
  logic     [NUM_THREADS-1:0][LANE_CNT_W-1:0]                             group_issue_cnt;
  logic     [NUM_THREADS-1:0]                                             can_go;
  logic     [NUM_THREADS-1:0]                                             eligible;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_group
    wb_dispatch_group u_group (
        .i_dec_valid(dec_valid[t]),
        .i_dec_uop  (i_dec_uop[t]),
        .i_rob_ok   (rob_ok[t]),
        .i_fl_avail (i_fl_avail),
        .i_queue_fit(queue_fit),
        .i_cap_fit  (cap_fit[t]),
        .i_alu_split(alu_split_r),
        .i_alu_q1   (alu_q1_r),
        .o_take     (take[t]),
        .o_illegal  (group_illegal[t]),
        .o_dst_ren  (group_dst_ren[t]),
        .o_no_issue (group_no_issue[t]),
        .o_iq_sel   (group_iq_sel[t]),
        .o_src_hit  (group_src_hit[t]),
        .o_src_lane (group_src_lane[t]),
        .o_prev_hit (group_prev_hit[t]),
        .o_prev_lane(group_prev_lane[t]),
        .o_map_we   (group_map_we[t]),
        .o_queue_cnt(group_queue_cnt[t]),
        .o_issue_cnt(group_issue_cnt[t])
    );

    assign can_go[t] = take[t][0] && !i_rename_block[t] && !i_kill[t].valid;

    // D1 lanes of this thread's group
    always_comb begin
      for (int l = 0; l < RENAME_W; l++) begin
        group_lane[t][l] = '0;
        group_lane[t][l].valid = take[t][l];
        group_lane[t][l].uop = i_dec_uop[t][l];
        if (group_illegal[t][l]) begin
          group_lane[t][l].uop.exc   = 1'b1;
          group_lane[t][l].uop.cause = CAUSE_ILLEGAL;
          group_lane[t][l].uop.imm   = '0;
        end
        group_lane[t][l].uop.dst.valid = group_dst_ren[t][l];
        if (group_no_issue[t][l]) begin
          for (int s = 0; s < NUM_SRC; s++) begin
            group_lane[t][l].uop.src[s].valid = 1'b0;
          end
        end
        group_lane[t][l].src_hit   = group_src_hit[t][l];
        group_lane[t][l].src_lane  = group_src_lane[t][l];
        group_lane[t][l].prev_hit  = group_prev_hit[t][l];
        group_lane[t][l].prev_lane = group_prev_lane[t][l];
        group_lane[t][l].map_we    = group_map_we[t][l];
        group_lane[t][l].iq_sel    = group_iq_sel[t][l];
        group_lane[t][l].no_issue  = group_no_issue[t][l];
      end
    end

    // waiting for rename, whether or not the shared resources have room now
    assign eligible[t] = dec_valid[t][0] && !i_rename_block[t] && !i_kill[t].valid
        && rob_cap_ok[t] && cap_fit[t][0];
  end

  // thread select
  logic pick_valid;
  tid_t pick_tid;

  if (NUM_THREADS == 1) begin : g_one_thread
    assign pick_valid = can_go[0];
    assign pick_tid   = '0;

    // the starvation guard and the redirect priority need a second thread
    logic unused_select;
    assign unused_select = ^{i_starve_limit, eligible};
  end else begin : g_select
    logic [NUM_THREADS-1:0][STARVE_W-1:0] starve_r;
    tid_t                                 last_r;
    logic [NUM_THREADS-1:0]               redirect_r;
    logic [NUM_THREADS-1:0]               forced;
    logic [NUM_THREADS-1:0]               held;
    logic [NUM_THREADS-1:0]               go;

    // a thread past the limit holds the other one back from every shared resource
    // until it has renamed, because room freed in the meantime would go to the other thread.
    // both count while the shared structures are full, so of two forced threads the one
    // that has waited longer goes first, and the held one keeps counting to go next.
    tid_t                                 first;

    always_comb begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        forced[t] = eligible[t] && (starve_r[t] >= i_starve_limit);
      end
      if (starve_r[0] != starve_r[1]) begin
        first = tid_t'(starve_r[1] > starve_r[0]);
      end else begin
        first = ~last_r;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        held[t] = forced[1-t] && (!forced[t] || (first != tid_t'(t)));
        go[t]   = can_go[t] && !held[t];
      end
    end

    assign pick_valid = |go;

    // a thread whose correct path arrives after a kill wins that cycle, to keep T2
    always_comb begin
      if (go[0] != go[1]) begin
        pick_tid = tid_t'(go[1]);
      end else if (forced[0] != forced[1]) begin
        pick_tid = tid_t'(forced[1]);
      end else if (redirect_r[0] != redirect_r[1]) begin
        pick_tid = tid_t'(redirect_r[1]);
      end else if (occupancy[0] != occupancy[1]) begin
        pick_tid = tid_t'(occupancy[1] < occupancy[0]);
      end else begin
        pick_tid = ~last_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        starve_r   <= '0;
        last_r     <= tid_t'(1);
        redirect_r <= '0;
      end else begin
        if (pick_valid) begin
          last_r <= pick_tid;
        end
        for (int t = 0; t < NUM_THREADS; t++) begin
          redirect_r[t] <= i_kill[t].valid;
          if (pick_valid && (pick_tid == tid_t'(t))) begin
            starve_r[t] <= '0;
          end else if (eligible[t] && (starve_r[t] != '1)) begin
            starve_r[t] <= starve_r[t] + 1'b1;
          end
        end
      end
    end
  end

  // D0 handshake
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_dec_ready[t] = (pick_valid && (pick_tid == tid_t'(t))) ? take[t] : '0;
    end
  end

  d1_lane_t [RENAME_W-1:0] d1_lane_nxt;
  logic [NUM_QUEUES-1:0][LANE_CNT_W-1:0] d1_queue_cnt_nxt;
  logic [LANE_CNT_W-1:0] d1_issue_cnt_nxt;

  always_comb begin
    d1_lane_nxt = group_lane[0];
    d1_queue_cnt_nxt = group_queue_cnt[0];
    d1_issue_cnt_nxt = group_issue_cnt[0];
    for (int t = 1; t < NUM_THREADS; t++) begin
      if (pick_tid == tid_t'(t)) begin
        d1_lane_nxt = group_lane[t];
        d1_queue_cnt_nxt = group_queue_cnt[t];
        d1_issue_cnt_nxt = group_issue_cnt[t];
      end
    end
  end

  // the lanes of a group have consecutive pcs, so D2 carries lane 0's pc and the halfword
  // step to each further lane, as the reorder buffer keeps them
  logic [RENAME_W-1:1][PC_STEP_W-1:0] pc_step_nxt;

  always_comb begin
    for (int l = 1; l < RENAME_W; l++) begin
      pc_step_nxt[l] = o_d1_lane[l].uop.pc[PC_STEP_W:1] - o_d1_lane[l-1].uop.pc[PC_STEP_W:1];
    end
  end

  // D1
  seq_t d1_seq;

  always_comb begin
    d1_seq = i_rob_alloc_seq[0];
    for (int t = 1; t < NUM_THREADS; t++) begin
      if (d1_tid_r == tid_t'(t)) begin
        d1_seq = i_rob_alloc_seq[t];
      end
    end
  end

  // the lane valids are not masked by the kill, so every reader qualifies them with
  // o_d1_valid
  assign o_d1_valid = d1_live;
  assign o_d1_tid = d1_tid_r;
  assign o_d1_seq = d1_seq;
  assign o_rob_alloc = d1_live;
  assign o_rob_alloc_tid = d1_tid_r;

  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      o_fl_alloc[l] = d1_live && o_d1_lane[l].valid && o_d1_lane[l].uop.dst.valid;
      o_fl_alloc_fp[l] = o_fl_alloc[l] && o_d1_lane[l].uop.dst.fp;
    end
  end

  // renamed group into D2
  rob_wr_t [RENAME_W-1:0] rob_wr_nxt;
  iq_uop_t [RENAME_W-1:0] iq_uop_nxt;

  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      rob_wr_nxt[l].inst_end = o_d1_lane[l].uop.inst_end;
      rob_wr_nxt[l].nonretry = o_d1_lane[l].uop.nonretry;
      rob_wr_nxt[l].exc = o_d1_lane[l].uop.exc;
      rob_wr_nxt[l].cause = o_d1_lane[l].uop.cause;
      rob_wr_nxt[l].dst_valid = o_d1_lane[l].uop.dst.valid;
      rob_wr_nxt[l].dst_fp = o_d1_lane[l].uop.dst.fp;
      rob_wr_nxt[l].dst_arch = o_d1_lane[l].uop.dst.idx;
      rob_wr_nxt[l].new_tag = i_fl_new_tag[l];
      rob_wr_nxt[l].prev_tag = i_rat_prev_tag[l];

      iq_uop_nxt[l].tid = d1_tid_r;
      iq_uop_nxt[l].rob = {i_rob_alloc_row, LANE_W'(l)};
      iq_uop_nxt[l].seq = {d1_seq[SEQ_W-1:LANE_W], LANE_W'(l)};
      iq_uop_nxt[l].cls = o_d1_lane[l].uop.cls;
      iq_uop_nxt[l].ctrl = o_d1_lane[l].uop.ctrl;
      iq_uop_nxt[l].imm = o_d1_lane[l].uop.imm;
      // the schedulers read pcs from the reorder buffer's copy
      iq_uop_nxt[l].pc = '0;
      iq_uop_nxt[l].pc_used = o_d1_lane[l].uop.pc_used;
      for (int s = 0; s < NUM_SRC; s++) begin
        iq_uop_nxt[l].src_valid[s] = o_d1_lane[l].uop.src[s].valid;
      end
      iq_uop_nxt[l].src = i_rat_src_tag[l];
      iq_uop_nxt[l].src_ready = i_rat_src_ready[l];
      iq_uop_nxt[l].src_poison = '0;
      iq_uop_nxt[l].dst_valid = o_d1_lane[l].uop.dst.valid;
      iq_uop_nxt[l].dst = i_fl_new_tag[l];
      iq_uop_nxt[l].at_head = o_d1_lane[l].uop.nonretry;
    end
  end

  // next cycle's D1 and D2 lanes
  logic [ NUM_QUEUES-1:0][PIPE_W-1:0] pipe_queue_nxt;
  logic [NUM_THREADS-1:0][PIPE_W-1:0] pipe_thread_nxt;
  logic [NUM_THREADS-1:0]             d1_thread_nxt;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      pipe_queue_nxt[q] = PIPE_W'(pick_valid ? d1_queue_cnt_nxt[q] : '0)
          + PIPE_W'(d1_live ? d1_queue_cnt_r[q] : '0);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      d1_thread_nxt[t] = pick_valid && (pick_tid == tid_t'(t));
      pipe_thread_nxt[t] = PIPE_W'(d1_thread_nxt[t] ? d1_issue_cnt_nxt : '0)
          + PIPE_W'((d1_live && d1_thread_r[t]) ? d1_issue_cnt_r : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r    <= 1'b0;
      d1_tid_r      <= '0;
      d1_thread_r   <= '0;
      d2_valid_r    <= 1'b0;
      d2_tid_r      <= '0;
      pipe_queue_r  <= '0;
      pipe_thread_r <= '0;
    end else begin
      d1_valid_r    <= pick_valid;
      d1_tid_r      <= pick_tid;
      d1_thread_r   <= d1_thread_nxt;
      d2_valid_r    <= d1_live;
      d2_tid_r      <= d1_tid_r;
      pipe_queue_r  <= pipe_queue_nxt;
      pipe_thread_r <= pipe_thread_nxt;
    end
  end

  // payload moves every cycle and is qualified by the stage valid
  always_ff @(posedge i_clk) begin
    o_d1_lane      <= d1_lane_nxt;
    d1_queue_cnt_r <= d1_queue_cnt_nxt;
    d1_issue_cnt_r <= d1_issue_cnt_nxt;
    d2_row_r       <= i_rob_alloc_row;
    d2_rob_wr_r    <= rob_wr_nxt;
    d2_pc_r        <= o_d1_lane[0].uop.pc;
    d2_pc_step_r   <= pc_step_nxt;
    for (int l = 0; l < RENAME_W; l++) begin
      d2_rob_lane_r[l] <= o_d1_lane[l].valid;
      d2_rob_done_r[l] <= o_d1_lane[l].no_issue;
    end
    d2_iq_uop_r <= iq_uop_nxt;
    d2_iq_wr_r  <= d1_iq_wr;
  end

  // D2, the row is written even in its kill cycle, because its map writes are
  // already done and a walk must find them
  assign o_rob_wr_valid = d2_valid_r;
  assign o_rob_wr_tid = d2_tid_r;
  assign o_rob_wr_row = d2_row_r;
  assign o_rob_wr_pc = d2_pc_r;
  assign o_rob_wr_pc_step = d2_pc_step_r;
  assign o_iq_wr_valid = d2_live ? d2_iq_wr_r : '0;
  // wb_top adds this cycle's ready table read to the ready bits
  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      o_d2_src_tag[l] = d2_iq_uop_r[l].src;
      o_iq_wr_uop[l]  = d2_iq_uop_r[l];
    end
  end

  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      o_rob_wr[l] = d2_rob_wr_r[l];
      o_rob_wr_lane[l] = d2_valid_r && d2_rob_lane_r[l];
      o_rob_wr_done[l] = d2_rob_done_r[l];
    end
  end

  // trap value of the oldest decode exception in the row
  always_comb begin
    o_rob_wr_tval = '0;
    for (int l = RENAME_W - 1; l >= 0; l--) begin
      if (d2_rob_lane_r[l] && d2_rob_wr_r[l].exc) begin
        o_rob_wr_tval = d2_iq_uop_r[l].imm;
      end
    end
  end

  // the kill sequence is not needed because D0 to D2 hold only micro-ops younger
  // than any kill, and kept rows are the reorder buffer's concern
  logic unused_kill;
  logic unused_rob_cap;

  always_comb begin
    unused_kill = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      unused_kill ^= ^{i_kill[t].seq, i_kill[t].keep_rows};
    end
  end

  // the reorder-buffer cap is compared in whole rows
  always_comb begin
    unused_rob_cap = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      unused_rob_cap ^= ^i_caps[t].rob_cap[LANE_W-1:0];
    end
  end

`ifndef SYNTHESIS
  // taken group as registered into D1
  logic [NUM_THREADS-1:0]             ready_any;
  logic [   RENAME_W-1:0]             taken;
  logic [   RENAME_W-1:0]             taken_branch;
  logic                               taken_ends_inst;
  logic                               taken_nonretry_alone;
  logic                               taken_after_branch;
  logic                               taken_pc_break;
  logic                               taken_pc_off_q0;
  logic [     PIPE_W-1:0]             taken_int;
  logic [     PIPE_W-1:0]             taken_fp;
  logic [     PIPE_W-1:0]             taken_issue;
  logic [ NUM_QUEUES-1:0][PIPE_W-1:0] taken_queue;
  logic [ NUM_QUEUES-1:0][PIPE_W-1:0] written_queue;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ready_any[t] = |o_dec_ready[t];
    end
    taken_ends_inst = 1'b1;
    taken_nonretry_alone = 1'b1;
    taken_after_branch = 1'b0;
    taken_pc_break = 1'b0;
    taken_pc_off_q0 = 1'b0;
    taken_int = '0;
    taken_fp = '0;
    taken_issue = '0;
    taken_queue = '0;
    written_queue = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      taken[l] = pick_valid && d1_lane_nxt[l].valid;
      taken_branch[l] = taken[l] && (d1_lane_nxt[l].uop.cls == CL_BR);
      if ((l > 0) && taken[l]) begin
        taken_after_branch |= taken_branch[l-1];
        if (d1_lane_nxt[l-1].uop.inst_end) begin
          taken_pc_break |= (d1_lane_nxt[l].uop.pc != d1_lane_nxt[l-1].uop.pc + VADDR_W'(2))
              && (d1_lane_nxt[l].uop.pc != d1_lane_nxt[l-1].uop.pc + VADDR_W'(4));
        end else begin
          taken_pc_break |= d1_lane_nxt[l].uop.pc != d1_lane_nxt[l-1].uop.pc;
        end
      end
      if (taken[l] && (d1_lane_nxt[l].iq_sel != 2'(Q_INT0)) && !d1_lane_nxt[l].no_issue
          && d1_lane_nxt[l].uop.pc_used) begin
        taken_pc_off_q0 = 1'b1;
      end
      if (taken[l]) begin
        taken_ends_inst = d1_lane_nxt[l].uop.inst_end;
      end
      if (taken[l] && d1_lane_nxt[l].uop.nonretry &&
          ((l != 0) || (pick_valid && d1_lane_nxt[1].valid))) begin
        taken_nonretry_alone = 1'b0;
      end
      taken_int += PIPE_W'(taken[l] && d1_lane_nxt[l].uop.dst.valid && !d1_lane_nxt[l].uop.dst.fp);
      taken_fp += PIPE_W'(taken[l] && d1_lane_nxt[l].uop.dst.valid && d1_lane_nxt[l].uop.dst.fp);
      taken_issue += PIPE_W'(taken[l] && !d1_lane_nxt[l].no_issue);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        taken_queue[q] += PIPE_W'(taken[l] && !d1_lane_nxt[l].no_issue
            && (d1_lane_nxt[l].iq_sel == 2'(q)));
        written_queue[q] += PIPE_W'(o_iq_wr_valid[q][l]);
      end
    end
  end

  logic [PIPE_W-1:0] d1_lane_issue;

  always_comb begin
    d1_lane_issue = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      d1_lane_issue += PIPE_W'(o_d1_lane[l].valid && !o_d1_lane[l].no_issue);
    end
  end

  logic [NUM_QUEUES-1:0][PIPE_W-1:0] d1_lane_queue;

  always_comb begin
    d1_lane_queue = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        d1_lane_queue[q] += PIPE_W'(d1_iq_wr[q][l]);
      end
    end
  end

  a_d1_issue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d1_valid_r |-> (d1_lane_issue == PIPE_W'(d1_issue_cnt_r)));

  // scheduler lanes take their sequence numbers from the row's count
  a_alloc_seq_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_d1_valid |-> (o_d1_seq[LANE_W-1:0] == '0));

  a_one_thread_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ready_any));

  a_group_ends_inst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_ends_inst);

  a_group_ends_at_branch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !taken_after_branch);

  a_group_pc_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !taken_pc_break);

  a_pc_user_in_q0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !taken_pc_off_q0);

  a_group_nonretry_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_nonretry_alone);

  a_rob_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid |-> (i_rob_free_rows != '0));

  a_int_regs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken_int <= PIPE_W'(i_fl_avail[DOM_INT]));

  if (FP_EN) begin : g_assert_fp
    a_fp_regs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        taken_fp <= PIPE_W'(i_fl_avail[DOM_FP]));
  end else begin : g_assert_no_fp
    a_no_fp_regs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_fp == '0);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_assert_queue
    // single lanes taken on the free entries can hold more lanes in flight than the room
    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (taken_queue[q] == '0)
        || ((IQ_CNT_W'(taken_queue[q]) + IQ_CNT_W'(pipe_queue_r[q])) <= i_iq_free[q])
        || ((taken_queue[q] == PIPE_W'(1))
            && (IQ_CNT_W'(pipe_queue_r[q]) < i_iq_free_entries[q])));

    a_queue_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((d1_live ? d1_lane_queue[q] : '0) + written_queue[q]) <= pipe_queue_r[q]);

    a_queue_count_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_kill == '0) |-> ((d1_valid_r ? d1_lane_queue[q] : '0) + written_queue[q])
        == pipe_queue_r[q]);

    a_queue_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (IQ_CNT_W'(written_queue[q]) <= i_iq_free[q])
        || ((written_queue[q] == PIPE_W'(1)) && (i_iq_free_entries[q] != '0)));
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert_thread
    for (genvar l = 1; l < RENAME_W; l++) begin : g_lane
      a_ready_prefix :
      assert property (@(posedge i_clk) o_dec_ready[t][l] |-> o_dec_ready[t][l-1]);
    end

    a_ready_valid :
    assert property (@(posedge i_clk) (o_dec_ready[t] & ~i_dec_valid[t]) == '0);

    a_no_take_killed :
    assert property (@(posedge i_clk) i_kill[t].valid || i_rename_block[t] |->
        (o_dec_ready[t] == '0));

    a_no_write_killed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kill[t].valid |->
        !(o_d1_valid && (o_d1_tid == tid_t'(t)))
        && !(o_rob_alloc && (o_rob_alloc_tid == tid_t'(t)))
        && !((o_iq_wr_valid != '0) && (d2_tid_r == tid_t'(t))));

    // a group without a scheduler lane takes no entry, so it may pass a thread over its cap
    a_iq_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pick_valid && (pick_tid == tid_t'(t)) && (taken_issue != '0) |->
        (occupancy[t] + OCC_W'(pipe_thread_r[t]) + OCC_W'(taken_issue))
        <= OCC_W'(i_caps[t].iq_cap));

    a_rob_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pick_valid && (pick_tid == tid_t'(t)) |->
        ((10'(rows_held[t]) + 10'd1) * 10'(RENAME_W)) <= 10'(i_caps[t].rob_cap));
  end

  a_d1_lane_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_d1_valid |-> o_d1_lane[0].valid);

  for (genvar l = 1; l < RENAME_W; l++) begin : g_assert_d1_lane
    a_d1_lanes_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_d1_lane[l].valid |-> o_d1_lane[l-1].valid);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_assert_d1_count
    a_d1_queue_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        d1_valid_r |-> (d1_lane_queue[q] == PIPE_W'(d1_queue_cnt_r[q])));
  end

  a_fl_alloc_in_d1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_fl_alloc != '0) |-> o_d1_valid);

  a_fl_alloc_fp_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_fl_alloc_fp & ~o_fl_alloc) == '0);
  if (NUM_THREADS > 1) begin : g_assert_guard
    for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
      a_forced_holds_other :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          g_select.held[1-t] |-> !(pick_valid && (pick_tid != tid_t'(t))));

      a_forced_wins :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          g_select.forced[t] && !g_select.held[t] && can_go[t]
          |-> pick_valid && (pick_tid == tid_t'(t)));
    end

    a_one_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(g_select.held[0] && g_select.held[1]));
  end
`endif

endmodule
