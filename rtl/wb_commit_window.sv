module wb_commit_window
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // retire group of the previous cycle, lanes compacted
    input logic                   i_push,
    input seq_t                   i_push_seq,
    input logic    [RETIRE_W-1:0] i_push_valid,
    input vaddr_t  [RETIRE_W-1:0] i_push_pc,
    input fflags_t                i_push_fflags_before,
    input fflags_t [RETIRE_W-1:0] i_push_fflags,
    input logic    [RETIRE_W-1:0] i_push_fflags_wr,
    input logic    [RETIRE_W-1:0] i_push_nonretry,
    input logic    [RETIRE_W-2:0] i_push_inst_end,

    input seq_t i_harden,

    // rollback to X: lookup and trim, pc and flags a cycle later
    input  logic    i_trim,
    input  seq_t    i_trim_seq,
    output logic    o_found_nonretry,
    output seq_t    o_found_inst_seq,
    output logic    o_found,
    output vaddr_t  o_found_pc,
    output fflags_t o_found_fflags,

    // oldest pc, read in the cycle before a machine-check kill
    input  logic   i_read_oldest,
    output logic   o_full,
    output logic   o_empty,
    output vaddr_t o_oldest_pc
);

  // the lanes of a row have consecutive pcs, so each lane is 0, 1 or 2 halfwords past the one
  // before
  localparam int STEP_W = 2;
  localparam int OFFSET_W = 3;

  // records, pc and flags apart
  typedef struct packed {
    vaddr_t pc;
    logic [RETIRE_W-1:1][STEP_W-1:0] step;
  } pc_record_t;

  typedef struct packed {
    fflags_t fflags_before;
    fflags_t [RETIRE_W-1:0] fflags;
    logic [RETIRE_W-1:0] fflags_wr;
  } flag_record_t;

  typedef enum logic [1:0] {
    OLDEST_PUSH   = 2'd0,
    OLDEST_RECORD = 2'd1,
    OLDEST_BYPASS = 2'd2
  } oldest_src_e;

  // Every live group lies within 72 sequence numbers of H and of a rollback target, so the
  // per-group compares take the low eight bits only.
  localparam int NEAR_W = 8;

  typedef logic [NEAR_W-1:0] near_t;

  localparam int CNT_W = WIN_W + 1;
  // both arrays go to a regfile macro in every build
  localparam int RECORD_MACRO_BITS = 256;

  // lookup state in flops
  logic         [WIN_GROUPS-1:0]               live_r;
  logic         [WIN_GROUPS-1:0]               live_nxt;
  seq_t         [WIN_GROUPS-1:0]               seq_r;
  logic         [WIN_GROUPS-1:0][RETIRE_W-1:0] valid_r;
  logic         [WIN_GROUPS-1:0][RETIRE_W-2:0] inst_end_r;
  logic         [WIN_GROUPS-1:0][RETIRE_W-1:0] nonretry_r;
  logic         [WIN_GROUPS-1:0]               group_we;
  logic         [     WIN_W-1:0]               head_r;
  logic         [     WIN_W-1:0]               tail_r;
  logic         [     WIN_W-1:0]               head_nxt;
  logic         [     WIN_W-1:0]               tail_nxt;
  logic         [     CNT_W-1:0]               count_r;
  logic         [     CNT_W-1:0]               count_nxt;
  logic         [WIN_GROUPS-1:0]               hardened;
  logic         [WIN_GROUPS-1:0][RETIRE_W-1:0] lane_kept;
  logic         [WIN_GROUPS-1:0]               group_dropped;
  logic         [     CNT_W-1:0]               hardened_cnt;
  logic         [     CNT_W-1:0]               dropped_cnt;
  logic                                        push_we;

  // lookup
  logic         [WIN_GROUPS-1:0]               cut;
  logic         [WIN_GROUPS-1:0][  LANE_W-1:0] cut_lane;
  logic         [WIN_GROUPS-1:0]               first_cut;
  logic         [WIN_GROUPS-1:0]               pick;
  logic         [     WIN_W-1:0]               found_idx;
  logic         [    LANE_W-1:0]               found_lane;
  logic         [  RETIRE_W-1:0]               found_kept;
  logic                                        found;

  // record read
  pc_record_t                                  push_pc_record;
  pc_record_t                                  pc_record_rd;
  flag_record_t                                flag_record_rd;
  logic                                        read_en;
  logic         [     WIN_W-1:0]               read_idx;
  logic                                        found_r;
  logic         [    LANE_W-1:0]               read_lane_r;
  logic         [  OFFSET_W-1:0]               read_off;
  vaddr_t                                      read_pc;
  logic         [  RETIRE_W-1:0]               found_kept_r;

  // oldest pc
  logic         [     WIN_W-1:0]               oldest_idx;
  seq_t                                        oldest_ahead;
  logic         [    LANE_W-1:0]               oldest_lane;
  oldest_src_e                                 oldest_src_r;
  vaddr_t                                      bypass_pc_r;

  // a group never spans two rows, so its last lane needs no carry into the row
  function automatic seq_t last_seq(seq_t first, logic [RETIRE_W-1:0] valid);
    logic [LANE_W-1:0] lane;
    lane = first[LANE_W-1:0];
    for (int l = 1; l < RETIRE_W; l++) begin
      if (valid[l]) begin
        lane = first[LANE_W-1:0] + LANE_W'(l);
      end
    end
    return {first[SEQ_W-1:LANE_W], lane};
  endfunction

  // lanes at or after X, and whole groups hardened or dropped
  always_comb begin
    hardened_cnt = '0;
    dropped_cnt  = '0;
    for (int g = 0; g < WIN_GROUPS; g++) begin
      near_t ahead;
      near_t behind;
      logic  all_cut;
      ahead   = near_t'(i_trim_seq) - near_t'(seq_r[g]);
      all_cut = (ahead == '0) || ahead[NEAR_W-1];
      for (int l = 0; l < RETIRE_W; l++) begin
        lane_kept[g][l] = valid_r[g][l] && !(i_trim && (all_cut ||
            ((ahead < near_t'(RETIRE_W)) && (LANE_W'(l) >= ahead[LANE_W-1:0]))));
      end
      behind = near_t'(last_seq(seq_r[g], valid_r[g])) - near_t'(i_harden);
      hardened[g] = live_r[g] && ((behind == '0) || behind[NEAR_W-1]);
      group_dropped[g] = live_r[g] && !hardened[g] && (lane_kept[g] == '0);
      hardened_cnt = hardened_cnt + CNT_W'(hardened[g]);
      dropped_cnt = dropped_cnt + CNT_W'(group_dropped[g]);
    end
  end

  // cut lanes and non-retryable lanes among them
  always_comb begin
    o_found_nonretry = 1'b0;
    for (int g = 0; g < WIN_GROUPS; g++) begin
      logic [RETIRE_W-1:0] cut_lanes;
      cut_lanes = valid_r[g] & ~lane_kept[g];
      cut[g] = 1'b0;
      cut_lane[g] = '0;
      for (int l = RETIRE_W - 1; l >= 0; l--) begin
        if (cut_lanes[l]) begin
          cut[g] = 1'b1;
          cut_lane[g] = LANE_W'(l);
        end
      end
      cut[g] = cut[g] && live_r[g] && !hardened[g];
      o_found_nonretry |= live_r[g] && !hardened[g] && ((cut_lanes & nonretry_r[g]) != '0);
    end
  end

  // Oldest cut group. The cut groups follow the kept and hardened ones in ring order, so the
  // oldest is the one whose predecessor is not cut, or the head when every group is cut.
  // Without a cut the head group is taken, as a lookup from the head would.
  always_comb begin
    found = |cut;
    found_idx = '0;
    for (int g = 0; g < WIN_GROUPS; g++) begin
      first_cut[g] = cut[g] && (!cut[(g+WIN_GROUPS-1)%WIN_GROUPS] || (head_r == WIN_W'(g)));
      pick[g] = found ? first_cut[g] : (head_r == WIN_W'(g));
      if (pick[g]) begin
        found_idx |= WIN_W'(g);
      end
    end
  end

  // first micro-op of the instruction at the cut, in the same group because
  // retire never splits an instruction
  always_comb begin
    logic [LANE_W-1:0] lane;
    logic [RETIRE_W-2:0] ends;
    logic [LANE_W-1:0] start;
    seq_t first;
    lane = '0;
    ends = '0;
    first = '0;
    found_kept = '0;
    for (int g = 0; g < WIN_GROUPS; g++) begin
      if (pick[g]) begin
        lane |= cut_lane[g];
        ends |= inst_end_r[g];
        first |= seq_r[g];
        found_kept |= lane_kept[g];
      end
    end
    start = '0;
    for (int l = 0; l < RETIRE_W - 1; l++) begin
      if ((LANE_W'(l) < lane) && ends[l]) begin
        start = LANE_W'(l + 1);
      end
    end
    found_lane = lane;
    o_found_inst_seq = first + seq_t'(start);
  end

  // group list
  assign push_we = i_push && !i_trim;

  always_comb begin
    live_nxt  = live_r & ~hardened & ~group_dropped;
    head_nxt  = head_r + WIN_W'(hardened_cnt);
    tail_nxt  = tail_r - WIN_W'(dropped_cnt);
    count_nxt = count_r - hardened_cnt - dropped_cnt;
    if (push_we) begin
      live_nxt[tail_r] = 1'b1;
      tail_nxt = tail_r + WIN_W'(1);
      count_nxt = count_r - hardened_cnt + CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      live_r  <= live_nxt;
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // a trim keeps the older lanes of the group that holds X
  always_comb begin
    for (int g = 0; g < WIN_GROUPS; g++) begin
      group_we[g] = push_we && (tail_r == WIN_W'(g));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < WIN_GROUPS; g++) begin
      if (group_we[g]) begin
        valid_r[g] <= i_push_valid;
      end else if (i_trim) begin
        valid_r[g] <= lane_kept[g];
      end
    end
  end

  // sequence numbers and lane flags, written by a push
  for (genvar g = 0; g < WIN_GROUPS; g++) begin : g_group
    logic                group_clk;
    seq_t                seq_q;
    logic [RETIRE_W-2:0] inst_end_q;
    logic [RETIRE_W-1:0] nonretry_q;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (group_we[g]),
        .i_test_en(1'b0),
        .o_gclk   (group_clk)
    );

    // entries are data and need no reset
    always_ff @(posedge group_clk) begin
      seq_q      <= i_push_seq;
      inst_end_q <= i_push_inst_end;
      nonretry_q <= i_push_nonretry;
    end

    assign seq_r[g]      = seq_q;
    assign inst_end_r[g] = inst_end_q;
    assign nonretry_r[g] = nonretry_q;
  end

  // first pc and the halfword step from each lane to the next
  always_comb begin
    push_pc_record.pc = i_push_pc[0];
    for (int l = 1; l < RETIRE_W; l++) begin
      push_pc_record.step[l] = i_push_pc[l][STEP_W:1] - i_push_pc[l-1][STEP_W:1];
    end
  end

  // a machine check ends any rollback of its thread, so its pc read goes first
  assign read_en  = i_trim || i_read_oldest;
  assign read_idx = i_read_oldest ? oldest_idx : found_idx;

  wb_ram_1r1w #(
      .DEPTH     (WIN_GROUPS),
      .WIDTH     ($bits(pc_record_t)),
      .MACRO_BITS(RECORD_MACRO_BITS)
  ) u_pc_ram (
      .i_clk  (i_clk),
      .i_we   (push_we),
      .i_waddr(tail_r),
      .i_wdata(push_pc_record),
      .i_re   (read_en),
      .i_raddr(read_idx),
      .o_rdata(pc_record_rd)
  );

  // The flags have their own array and read address, because the cycle before a machine-check
  // kill can be a rollback start of the same thread, and the pc read then takes the other one.
  if (FP_EN) begin : g_flags
    flag_record_t push_flag_record;

    always_comb begin
      push_flag_record.fflags_before = i_push_fflags_before;
      push_flag_record.fflags = i_push_fflags;
      push_flag_record.fflags_wr = i_push_fflags_wr;
    end

    wb_ram_1r1w #(
        .DEPTH     (WIN_GROUPS),
        .WIDTH     ($bits(flag_record_t)),
        .MACRO_BITS(RECORD_MACRO_BITS)
    ) u_flag_ram (
        .i_clk  (i_clk),
        .i_we   (push_we),
        .i_waddr(tail_r),
        .i_wdata(push_flag_record),
        .i_re   (i_trim),
        .i_raddr(found_idx),
        .o_rdata(flag_record_rd)
    );
  end else begin : g_no_flags
    logic unused_flags;

    assign unused_flags   = ^{i_push_fflags_before, i_push_fflags, i_push_fflags_wr};
    assign flag_record_rd = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_r <= 1'b0;
    end else begin
      found_r <= i_trim && found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_trim) begin
      found_kept_r <= found_kept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_en) begin
      read_lane_r <= i_read_oldest ? oldest_lane : found_lane;
    end
  end

  // pc of the lane read
  always_comb begin
    read_off = '0;
    for (int l = 1; l < RETIRE_W; l++) begin
      if (LANE_W'(l) <= read_lane_r) begin
        read_off += OFFSET_W'(pc_record_rd.step[l]);
      end
    end
    read_pc = pc_record_rd.pc + VADDR_W'({read_off, 1'b0});
  end

  assign o_found = found_r;
  assign o_found_pc = read_pc;

  // flags before the cut lane, none without FP
  always_comb begin
    o_found_fflags = flag_record_rd.fflags_before;
    for (int l = 0; l < RETIRE_W; l++) begin
      if (found_kept_r[l]) begin
        if (flag_record_rd.fflags_wr[l]) begin
          o_found_fflags = flag_record_rd.fflags[l];
        end else begin
          o_found_fflags = o_found_fflags | flag_record_rd.fflags[l];
        end
      end
    end
  end

  // one push can be in flight behind the retire that checks this flag
  assign o_full = count_r >= CNT_W'(WIN_GROUPS - 2);

  // the oldest unhardened lane; the groups that harden in this cycle leave the
  // next group in front, and after a hold of the hardening point they can be several
  always_comb begin
    oldest_idx   = head_r + WIN_W'(hardened_cnt);
    oldest_ahead = i_harden + 1'b1 - seq_r[oldest_idx];
    oldest_lane  = (oldest_ahead < seq_t'(RETIRE_W)) ? oldest_ahead[LANE_W-1:0] : '0;
  end

  // The hardening point is held in the read cycle, so the group read is still
  // the oldest in the next one. A group pushed in the read cycle is not yet in
  // the array and starts at the lane after H, which is its lane 0.
  always_ff @(posedge i_clk) begin
    if (i_read_oldest) begin
      bypass_pc_r <= i_push_pc[0];
      if (count_r != hardened_cnt) begin
        oldest_src_r <= OLDEST_RECORD;
      end else if (push_we) begin
        oldest_src_r <= OLDEST_BYPASS;
      end else begin
        oldest_src_r <= OLDEST_PUSH;
      end
    end
  end

  // the group pushed in this cycle retired in the last one, so a machine-check kill in this
  // cycle covers it, and it is the oldest when every older group hardens
  assign o_empty = (count_r == hardened_cnt) && !push_we;

  always_comb begin
    case (oldest_src_r)
      OLDEST_RECORD: o_oldest_pc = read_pc;
      OLDEST_BYPASS: o_oldest_pc = bypass_pc_r;
      default: o_oldest_pc = i_push_pc[0];
    endcase
  end

`ifndef SYNTHESIS
  // the cut groups are one run that ends at the tail, so exactly one group is picked
  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(pick));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r < CNT_W'(WIN_GROUPS));

  for (genvar g = 0; g < WIN_GROUPS; g++) begin : g_near
    seq_t last_distance;
    seq_t trim_distance;

    assign last_distance = last_seq(seq_r[g], valid_r[g]) - i_harden;
    assign trim_distance = i_trim_seq - seq_r[g];

    a_near_harden :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_r[g] |-> (last_distance < seq_t'(1 << (NEAR_W - 1))) ||
        (last_distance > seq_t'((1 << SEQ_W) - (1 << (NEAR_W - 1)))));

    a_near_trim :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_r[g] && i_trim |-> (trim_distance < seq_t'(1 << (NEAR_W - 1))) ||
        (trim_distance > seq_t'((1 << SEQ_W) - (1 << (NEAR_W - 1)))));
  end

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == CNT_W'($countones(live_r)));

  // non-retryable lanes lie within the first instruction of their group
  logic [RETIRE_W-1:1] nonretry_late;

  always_comb begin
    logic ended;
    ended = 1'b0;
    for (int l = 1; l < RETIRE_W; l++) begin
      ended = ended || i_push_inst_end[l-1];
      nonretry_late[l] = ended && i_push_valid[l] && i_push_nonretry[l];
    end
  end

  a_nonretry_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> nonretry_late == '0);

  logic [RETIRE_W-1:1] pc_gap;

  always_comb begin
    for (int l = 1; l < RETIRE_W; l++) begin
      pc_gap[l] = i_push_valid[l] &&
          !((i_push_pc[l] - i_push_pc[l-1]) inside {VADDR_W'(0), VADDR_W'(2), VADDR_W'(4)});
    end
  end

  a_pc_step_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> pc_gap == '0);
`endif

endmodule
