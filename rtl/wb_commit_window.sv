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
    input logic    [RETIRE_W-1:0] i_push_inst_end,

    input seq_t i_harden,

    // rollback to X: lookup and trim
    input  logic    i_trim,
    input  seq_t    i_trim_seq,
    output logic    o_found,
    output vaddr_t  o_found_pc,
    output fflags_t o_found_fflags,
    output logic    o_found_nonretry,
    output seq_t    o_found_inst_seq,

    output logic   o_full,
    output logic   o_empty,
    output vaddr_t o_oldest_pc
);

  typedef struct packed {
    seq_t seq;
    fflags_t fflags_before;
    fflags_t [RETIRE_W-1:0] fflags;
    logic [RETIRE_W-1:0] fflags_wr;
    logic [RETIRE_W-1:0] nonretry;
    logic [RETIRE_W-1:0] inst_end;
  } group_t;

  localparam int CNT_W = WIN_W + 1;

  logic   [WIN_GROUPS-1:0]               live_r;
  logic   [WIN_GROUPS-1:0]               live_nxt;
  group_t [WIN_GROUPS-1:0]               group_r;
  logic   [WIN_GROUPS-1:0][RETIRE_W-1:0] valid_r;
  logic   [WIN_GROUPS-1:0]               group_we;
  vaddr_t [WIN_GROUPS-1:0][RETIRE_W-1:0] pc_r;
  logic   [     WIN_W-1:0]               head_r;
  logic   [     WIN_W-1:0]               tail_r;
  logic   [     WIN_W-1:0]               head_nxt;
  logic   [     WIN_W-1:0]               tail_nxt;
  logic   [     CNT_W-1:0]               count_r;
  logic   [     CNT_W-1:0]               count_nxt;
  logic   [WIN_GROUPS-1:0]               hardened;
  logic   [WIN_GROUPS-1:0][RETIRE_W-1:0] lane_kept;
  logic   [WIN_GROUPS-1:0]               group_dropped;
  logic   [     CNT_W-1:0]               hardened_cnt;
  logic   [     CNT_W-1:0]               dropped_cnt;
  group_t                                push_group;

  function automatic seq_t last_seq(seq_t first, logic [RETIRE_W-1:0] valid);
    seq_t seq;
    seq = first;
    for (int l = 1; l < RETIRE_W; l++) begin
      if (valid[l]) begin
        seq = first + seq_t'(l);
      end
    end
    return seq;
  endfunction

  // lanes at or after X, and whole groups hardened or dropped
  always_comb begin
    hardened_cnt = '0;
    dropped_cnt  = '0;
    for (int g = 0; g < WIN_GROUPS; g++) begin
      seq_t ahead;
      logic all_cut;
      ahead   = i_trim_seq - group_r[g].seq;
      all_cut = seq_killed(group_r[g].seq, i_trim_seq);
      for (int l = 0; l < RETIRE_W; l++) begin
        lane_kept[g][l] = valid_r[g][l] && !(i_trim && (all_cut ||
            ((ahead < seq_t'(RETIRE_W)) && (LANE_W'(l) >= ahead[LANE_W-1:0]))));
      end
      hardened[g] = live_r[g] && !seq_older(i_harden, last_seq(group_r[g].seq, valid_r[g]));
      group_dropped[g] = live_r[g] && !hardened[g] && (lane_kept[g] == '0);
      hardened_cnt = hardened_cnt + CNT_W'(hardened[g]);
      dropped_cnt = dropped_cnt + CNT_W'(group_dropped[g]);
    end
  end


  // per group: a lane at or after X and the first such lane
  logic [WIN_GROUPS-1:0]             cut;
  logic [WIN_GROUPS-1:0][LANE_W-1:0] cut_lane;
  logic [     WIN_W-1:0]             found_idx;

  always_comb begin
    o_found_nonretry = 1'b0;
    for (int g = 0; g < WIN_GROUPS; g++) begin
      cut[g] = 1'b0;
      cut_lane[g] = '0;
      for (int l = RETIRE_W - 1; l >= 0; l--) begin
        if (valid_r[g][l] && !lane_kept[g][l]) begin
          cut[g] = 1'b1;
          cut_lane[g] = LANE_W'(l);
        end
      end
      for (int l = 0; l < RETIRE_W; l++) begin
        o_found_nonretry |= live_r[g] && !hardened[g] && valid_r[g][l] &&
            !lane_kept[g][l] && group_r[g].nonretry[l];
      end
      cut[g] = cut[g] && live_r[g] && !hardened[g];
    end
  end

  // oldest cut group, found on the match vector rotated to the head, so
  // only one group is muxed out
  always_comb begin
    logic [WIN_GROUPS-1:0] rotated;
    logic [     WIN_W-1:0] offset;
    rotated = WIN_GROUPS'({cut, cut} >> head_r);
    offset  = '0;
    for (int k = WIN_GROUPS - 1; k >= 0; k--) begin
      if (rotated[k]) begin
        offset = WIN_W'(k);
      end
    end
    found_idx = head_r + offset;
    o_found = |cut;
    o_found_pc = pc_r[found_idx][cut_lane[found_idx]];
  end

  // flags that a rollback to the cut lane restores, formed for the found group only
  always_comb begin
    fflags_t [RETIRE_W-1:0] flags;
    logic    [RETIRE_W-1:0] flags_wr;
    logic    [RETIRE_W-1:0] kept;
    flags = group_r[found_idx].fflags;
    flags_wr = group_r[found_idx].fflags_wr;
    kept = lane_kept[found_idx];
    o_found_fflags = group_r[found_idx].fflags_before;
    for (int l = 0; l < RETIRE_W; l++) begin
      if (kept[l]) begin
        if (flags_wr[l]) begin
          o_found_fflags = flags[l];
        end else begin
          o_found_fflags = o_found_fflags | flags[l];
        end
      end
    end
  end

  // first micro-op of the instruction at the cut, which lies in the same
  // group because retire never splits an instruction
  always_comb begin
    logic [LANE_W-1:0] start;
    start = '0;
    for (int l = 0; l < RETIRE_W - 1; l++) begin
      if ((LANE_W'(l) < cut_lane[found_idx]) && group_r[found_idx].inst_end[l]) begin
        start = LANE_W'(l + 1);
      end
    end
    o_found_inst_seq = group_r[found_idx].seq + seq_t'(start);
  end

  always_comb begin
    push_group.seq = i_push_seq;
    push_group.fflags_before = i_push_fflags_before;
    push_group.fflags = i_push_fflags;
    push_group.fflags_wr = i_push_fflags_wr;
    push_group.nonretry = i_push_nonretry;
    push_group.inst_end = i_push_inst_end;
  end

  // hardened groups leave at the head, dropped ones at the tail; a group
  // pushed in a trim cycle is younger than X and is not kept
  always_comb begin
    live_nxt  = live_r & ~hardened & ~group_dropped;
    head_nxt  = head_r + WIN_W'(hardened_cnt);
    tail_nxt  = tail_r - WIN_W'(dropped_cnt);
    count_nxt = count_r - hardened_cnt - dropped_cnt;
    if (i_push && !i_trim) begin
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
      group_we[g] = i_push && !i_trim && (tail_r == WIN_W'(g));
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

  // records and pcs are written only by a push, one group a cycle
  for (genvar g = 0; g < WIN_GROUPS; g++) begin : g_group
    logic                  group_clk;
    group_t                group_q;
    vaddr_t [RETIRE_W-1:0] pc_q;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (group_we[g]),
        .i_test_en(1'b0),
        .o_gclk   (group_clk)
    );

    // entries are data and need no reset
    always_ff @(posedge group_clk) begin
      group_q <= push_group;
      pc_q    <= i_push_pc;
    end

    assign group_r[g] = group_q;
    assign pc_r[g]    = pc_q;
  end

  // one push can be in flight behind the retire that checks this flag
  assign o_full = count_r >= CNT_W'(WIN_GROUPS - 2);
  // the oldest unhardened lane; the groups that harden in this cycle leave the next
  // group in front, and after a hold of the hardening point they can be several
  logic [ WIN_W-1:0] oldest_idx;
  seq_t              oldest_ahead;
  logic [LANE_W-1:0] oldest_lane;

  always_comb begin
    oldest_idx   = head_r + WIN_W'(hardened_cnt);
    oldest_ahead = i_harden + 1'b1 - group_r[oldest_idx].seq;
    oldest_lane  = (oldest_ahead < seq_t'(RETIRE_W)) ? oldest_ahead[LANE_W-1:0] : '0;
  end

  // the group pushed in this cycle retired in the last one, so a machine-check kill in this
  // cycle covers it, and it is the oldest when every older group hardens
  assign o_empty = (count_r == hardened_cnt) && !(i_push && !i_trim);
  assign o_oldest_pc = (count_r == hardened_cnt) ? i_push_pc[0] : pc_r[oldest_idx][oldest_lane];

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r < CNT_W'(WIN_GROUPS));

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == CNT_W'($countones(live_r)));
`endif

endmodule
