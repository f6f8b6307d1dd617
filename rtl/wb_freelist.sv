module wb_freelist
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // allocation, D1
    input  logic                         i_alloc_valid,
    input  tid_t                         i_alloc_tid,
    input  logic  [   RENAME_W-1:0]      i_alloc_lane,
    input  logic  [   RENAME_W-1:0]      i_alloc_fp,
    output ptag_t [   RENAME_W-1:0]      o_new_tag,
    output logic  [NUM_DOMAINS-1:0][2:0] o_avail,

    // checkpoint masks
    input logic                         i_ckpt_alloc,
    input tid_t                         i_ckpt_alloc_tid,
    input ckpt_id_t                     i_ckpt_alloc_id,
    input logic       [     LANE_W-1:0] i_ckpt_alloc_lane,
    input logic                         i_ckpt_restore,
    input tid_t                         i_ckpt_restore_tid,
    input ckpt_id_t                     i_ckpt_restore_id,
    input ckpt_mask_t [NUM_THREADS-1:0] i_ckpt_free,

    // flush and walk release
    input logic       [NUM_THREADS-1:0] i_inflight_release,
    input logic                         i_walk_valid,
    input tid_t                         i_walk_tid,
    input walk_lane_t [     WALK_W-1:0] i_walk_lane,

    // retire and hardening
    input  retire_map_t [   RETIRE_W-1:0]                                      i_retire,
    input  logic        [   RETIRE_W-1:0]                                      i_retire_cand,
    input  seq_t        [NUM_THREADS-1:0]                                      i_harden_cur,
    input  seq_t        [NUM_THREADS-1:0]                                      i_harden_nxt,
    input  seq_t        [NUM_THREADS-1:0]                                      i_harden_ahead,
    input  logic        [NUM_THREADS-1:0]                                      i_harden_hold,
    output logic        [NUM_DOMAINS-1:0][          SHADOW_W:0]                o_shadow_room,
    output logic        [NUM_DOMAINS-1:0][(1<<NUM_THREADS)-1:0]                o_shadow_held_ok,
    input  logic        [NUM_THREADS-1:0]                                      i_cmap_copy,
    output ptag_t       [NUM_THREADS-1:0][     NUM_DOMAINS-1:0][ARCH_REGS-1:0] o_cmap,

    // post-retire rollback
    input  logic [NUM_THREADS-1:0] i_rb_start,
    input  seq_t [NUM_THREADS-1:0] i_rb_seq,
    input  logic [NUM_THREADS-1:0] i_ckstop,
    output logic [NUM_THREADS-1:0] o_rb_busy,
    output logic [NUM_THREADS-1:0] o_rb_done,

    output err_rpt_t o_err
);

  ckpt_mask_t [NUM_THREADS-1:0]                  ckpt_live_r;
  ckpt_mask_t [NUM_THREADS-1:0]                  ckpt_live_nxt;
  logic       [NUM_DOMAINS-1:0][   RENAME_W-1:0] alloc;
  logic       [NUM_DOMAINS-1:0][     WALK_W-1:0] walk;
  logic       [NUM_DOMAINS-1:0][   RETIRE_W-1:0] retire;
  logic       [NUM_DOMAINS-1:0][   RETIRE_W-1:0] retire_cand;
  preg_t      [NUM_DOMAINS-1:0][   RENAME_W-1:0] tag;
  err_rpt_t   [NUM_DOMAINS-1:0]                  err;
  logic       [NUM_DOMAINS-1:0][NUM_THREADS-1:0] held_nxt;
  logic       [NUM_THREADS-1:0]                  busy_r;
  logic       [NUM_THREADS-1:0]                  busy_nxt;
  logic       [NUM_THREADS-1:0]                  done_r;
  logic       [NUM_THREADS-1:0]                  done_nxt;

  // live checkpoints, a new one wins over a free of the same id
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ckpt_live_nxt[t] = ckpt_live_r[t] & ~i_ckpt_free[t];
      if (i_ckpt_alloc && (int'(i_ckpt_alloc_tid) == t)) begin
        ckpt_live_nxt[t][i_ckpt_alloc_id] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ckpt_live_r <= '0;
    end else begin
      ckpt_live_r <= ckpt_live_nxt;
    end
  end

  // lane steering by domain
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        alloc[d][l] = i_alloc_valid && i_alloc_lane[l] && (i_alloc_fp[l] == (d == DOM_FP));
      end
      for (int l = 0; l < WALK_W; l++) begin
        walk[d][l] = i_walk_valid && i_walk_lane[l].valid && (i_walk_lane[l].fp == (d == DOM_FP));
      end
      for (int l = 0; l < RETIRE_W; l++) begin
        retire[d][l] = i_retire[l].valid && (i_retire[l].fp == (d == DOM_FP));
        retire_cand[d][l] = i_retire_cand[l] && (i_retire[l].fp == (d == DOM_FP));
      end
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    ptag_t [NUM_THREADS-1:0][ARCH_REGS-1:0] cmap;

    wb_freelist_domain #(
        .DOM  (d),
        .PREGS((d == DOM_FP) ? FP_PREGS : INT_PREGS)
    ) u_domain (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_alloc           (alloc[d]),
        .i_alloc_tid       (i_alloc_tid),
        .o_tag             (tag[d]),
        .o_avail           (o_avail[d]),
        .i_ckpt_alloc      (i_ckpt_alloc),
        .i_ckpt_alloc_tid  (i_ckpt_alloc_tid),
        .i_ckpt_alloc_id   (i_ckpt_alloc_id),
        .i_ckpt_live       (ckpt_live_r),
        .i_ckpt_restore    (i_ckpt_restore),
        .i_ckpt_restore_tid(i_ckpt_restore_tid),
        .i_ckpt_restore_id (i_ckpt_restore_id),
        .i_inflight_release(i_inflight_release),
        .i_walk            (walk[d]),
        .i_walk_tid        (i_walk_tid),
        .i_walk_lane       (i_walk_lane),
        .i_retire_valid    (retire[d]),
        .i_retire_cand     (retire_cand[d]),
        .i_retire          (i_retire),
        .i_harden_cur      (i_harden_cur),
        .i_harden_nxt      (i_harden_nxt),
        .i_harden_ahead    (i_harden_ahead),
        .i_harden_hold     (i_harden_hold),
        .o_shadow_room     (o_shadow_room[d]),
        .o_shadow_held_ok  (o_shadow_held_ok[d]),
        .i_cmap_copy       (i_cmap_copy),
        .o_cmap            (cmap),
        .i_rb_start        (i_rb_start),
        .i_rb_seq          (i_rb_seq),
        .i_ckstop          (i_ckstop),
        .i_rb_busy         (busy_r),
        .o_held_nxt        (held_nxt[d]),
        .o_err             (err[d])
    );

    for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
      assign o_cmap[t][d] = cmap[t];
    end
  end

  // new tags, the domain bit comes from the lane
  for (genvar l = 0; l < RENAME_W; l++) begin : g_lane
    if (FP_EN) begin : g_fp
      assign o_new_tag[l] = i_alloc_fp[l] ? {1'b1, tag[DOM_FP][l]} : {1'b0, tag[DOM_INT][l]};
    end else begin : g_int
      assign o_new_tag[l] = {1'b0, tag[DOM_INT][l]};
    end
  end

  // walk state per thread over both domains
  always_comb begin
    busy_nxt = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      busy_nxt |= held_nxt[d];
    end
  end

  // a start that finds nothing still ends one cycle later
  assign done_nxt = (busy_r | i_rb_start) & ~i_ckstop & ~busy_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      done_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      done_r <= done_nxt;
    end
  end

  assign o_rb_busy = busy_r;
  assign o_rb_done = done_r;

  // integer domain reports first
  always_comb begin
    o_err = '0;
    for (int d = NUM_DOMAINS - 1; d >= 0; d--) begin
      if (err[d].valid) begin
        o_err = err[d];
      end
    end
  end

  // walk arch and prev_tag feed the speculative maps only
  logic unused_walk;
  assign unused_walk = ^{i_walk_lane[0].arch, i_walk_lane[0].prev_tag};

`ifndef SYNTHESIS
  logic x0_retired;

  always_comb begin
    x0_retired = 1'b0;
    for (int l = 0; l < RETIRE_W; l++) begin
      x0_retired |= i_retire[l].valid && !i_retire[l].fp && (i_retire[l].arch == '0);
    end
  end

  a_x0_never_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !x0_retired);

  a_alloc_within_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      alloc[DOM_INT]
  ) <= int'($past(
      o_avail[DOM_INT]
  )));

  a_fp_alloc_within_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !FP_EN || ($countones(
      alloc[NUM_DOMAINS-1]
  ) <= int'($past(
      o_avail[NUM_DOMAINS-1]
  ))));

  // a checkpoint mask starts empty, so no lane after the branch may allocate
  logic alloc_after_branch;

  always_comb begin
    alloc_after_branch = 1'b0;
    for (int l = 0; l < RENAME_W; l++) begin
      alloc_after_branch |= i_alloc_valid && i_alloc_lane[l] && (l > int'(i_ckpt_alloc_lane));
    end
  end

  a_branch_ends_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ckpt_alloc && alloc_after_branch));

  a_no_fp_without_domain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    FP_EN || !(i_alloc_valid && |(i_alloc_lane & i_alloc_fp)));

  logic retire_of_walking;

  always_comb begin
    retire_of_walking = 1'b0;
    for (int l = 0; l < RETIRE_W; l++) begin
      retire_of_walking |= i_retire[l].valid && (busy_r[i_retire[l].tid] || i_rb_start[i_retire[l].tid]);
    end
  end

  a_no_retire_during_rollback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !retire_of_walking);

  a_retire_push_within_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      retire[DOM_INT]
  ) <= int'(o_shadow_room[DOM_INT]));
`endif

endmodule
