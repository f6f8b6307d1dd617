module wb_freelist_domain
  import wb_pkg::*;
#(
    parameter int DOM   = DOM_INT,
    parameter int PREGS = INT_PREGS
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation, lanes of this domain only
    input  logic  [RENAME_W-1:0] i_alloc,
    input  tid_t                 i_alloc_tid,
    output preg_t [RENAME_W-1:0] o_tag,
    output logic  [         2:0] o_avail,

    // checkpoint masks
    input logic                         i_ckpt_alloc,
    input tid_t                         i_ckpt_alloc_tid,
    input ckpt_id_t                     i_ckpt_alloc_id,
    input logic       [     LANE_W-1:0] i_ckpt_alloc_lane,
    input ckpt_mask_t [NUM_THREADS-1:0] i_ckpt_live,
    input logic                         i_ckpt_restore,
    input tid_t                         i_ckpt_restore_tid,
    input ckpt_id_t                     i_ckpt_restore_id,
    input logic       [NUM_THREADS-1:0] i_inflight_release,

    // walk lanes of this domain
    input logic       [WALK_W-1:0] i_walk,
    input tid_t                    i_walk_tid,
    input walk_lane_t [WALK_W-1:0] i_walk_lane,

    // retire lanes of this domain
    input  logic        [   RETIRE_W-1:0]                i_retire_valid,
    input  retire_map_t [   RETIRE_W-1:0]                i_retire,
    input  seq_t        [NUM_THREADS-1:0]                i_harden_seq,
    output logic        [     SHADOW_W:0]                o_shadow_room,
    output ptag_t       [NUM_THREADS-1:0][ARCH_REGS-1:0] o_cmap,

    output err_rpt_t o_err
);

  typedef logic [PREGS-1:0] vec_t;

  vec_t                                   alloc_vec;
  vec_t                                   ckpt_start_vec;
  vec_t                                   walk_vec;
  vec_t                                   pop_vec;
  vec_t  [NUM_THREADS-1:0]                leave_vec;
  vec_t                                   release_vec;
  logic  [   RETIRE_W-1:0]                pop_free;
  preg_t [   RETIRE_W-1:0]                pop_free_tag;
  preg_t [NUM_THREADS-1:0][ARCH_REGS-1:0] map;

  logic                                   pool_perr;
  logic  [            5:0]                pool_perr_index;
  logic                                   pool_perr_queue;
  logic                                   cmap_perr;
  tid_t                                   cmap_perr_tid;
  areg_t                                  cmap_perr_arch;
  logic                                   shadow_perr;
  logic  [   SHADOW_W-1:0]                shadow_perr_index;

  // one-hot register vectors of this cycle
  always_comb begin
    alloc_vec      = '0;
    ckpt_start_vec = '0;
    walk_vec       = '0;
    pop_vec        = '0;
    leave_vec      = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      alloc_vec |= i_alloc[l] ? (vec_t'(1) << o_tag[l]) : '0;
      if (l > int'(i_ckpt_alloc_lane)) begin
        ckpt_start_vec |= i_alloc[l] ? (vec_t'(1) << o_tag[l]) : '0;
      end
    end
    for (int l = 0; l < WALK_W; l++) begin
      walk_vec |= i_walk[l] ? (vec_t'(1) << i_walk_lane[l].new_tag[PREG_W-1:0]) : '0;
    end
    for (int l = 0; l < RETIRE_W; l++) begin
      pop_vec |= pop_free[l] ? (vec_t'(1) << pop_free_tag[l]) : '0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      leave_vec[t] = (int'(i_walk_tid) == t) ? walk_vec : '0;
      for (int l = 0; l < RETIRE_W; l++) begin
        if (i_retire_valid[l] && (int'(i_retire[l].tid) == t)) begin
          leave_vec[t] |= vec_t'(1) << i_retire[l].new_tag[PREG_W-1:0];
        end
      end
    end
  end

  wb_freelist_pool #(
      .PREGS(PREGS)
  ) u_pool (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_alloc     (i_alloc),
      .o_tag       (o_tag),
      .o_avail     (o_avail),
      .i_free      (walk_vec | pop_vec),
      .i_release   (release_vec),
      .o_perr      (pool_perr),
      .o_perr_index(pool_perr_index),
      .o_perr_queue(pool_perr_queue)
  );

  wb_freelist_masks #(
      .PREGS(PREGS)
  ) u_masks (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_tid       (i_alloc_tid),
      .i_alloc_vec       (alloc_vec),
      .i_ckpt_alloc      (i_ckpt_alloc),
      .i_ckpt_alloc_tid  (i_ckpt_alloc_tid),
      .i_ckpt_alloc_id   (i_ckpt_alloc_id),
      .i_ckpt_start_vec  (ckpt_start_vec),
      .i_ckpt_live       (i_ckpt_live),
      .i_ckpt_restore    (i_ckpt_restore),
      .i_ckpt_restore_tid(i_ckpt_restore_tid),
      .i_ckpt_restore_id (i_ckpt_restore_id),
      .i_inflight_release(i_inflight_release),
      .i_leave_vec       (leave_vec),
      .o_release         (release_vec)
  );

  wb_freelist_shadow u_shadow (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_retire_valid),
      .i_retire    (i_retire),
      .i_harden_seq(i_harden_seq),
      .o_room      (o_shadow_room),
      .o_free      (pop_free),
      .o_free_tag  (pop_free_tag),
      .o_perr      (shadow_perr),
      .o_perr_index(shadow_perr_index)
  );

  wb_freelist_cmap u_cmap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_write    (i_retire_valid),
      .i_retire   (i_retire),
      .o_map      (map),
      .o_perr     (cmap_perr),
      .o_perr_tid (cmap_perr_tid),
      .o_perr_arch(cmap_perr_arch)
  );

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_cmap
    for (genvar a = 0; a < ARCH_REGS; a++) begin : g_arch
      assign o_cmap[t][a] = {DOM == DOM_FP, map[t][a]};
    end
  end

  // error report, free list ahead of committed map ahead of shadow queue
  always_comb begin
    o_err = '0;
    if (pool_perr) begin
      o_err.valid = 1'b1;
      o_err.src   = ES_FREE_LIST;
      o_err.index = {DOM == DOM_FP, pool_perr_queue, pool_perr_index};
    end else if (cmap_perr) begin
      o_err.valid     = 1'b1;
      o_err.src       = ES_COMMIT_MAP;
      o_err.index     = {DOM == DOM_FP, 2'b00, cmap_perr_arch};
      o_err.tid_known = 1'b1;
      o_err.tid       = cmap_perr_tid;
    end else if (shadow_perr) begin
      o_err.valid = 1'b1;
      o_err.src   = ES_SHADOW;
      o_err.index = {DOM == DOM_FP, 1'b0, shadow_perr_index};
    end
  end

`ifndef SYNTHESIS
  // every register has exactly one owner
  int unsigned own_count[PREGS];
  logic        own_ok;
  int          own_bad;

  always_comb begin
    for (int r = 0; r < PREGS; r++) begin
      own_count[r] = int'(u_pool.own_free[r]) + int'(u_masks.own_inflight[r]);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        if (int'(map[t][a]) < PREGS) begin
          own_count[map[t][a]] += 1;
        end
      end
    end
    for (int e = 0; e < SHADOW_DEPTH; e++) begin
      if (u_shadow.entry_live[e] && !u_shadow.entry_r[e].hole &&
          (int'(u_shadow.entry_r[e].prev_tag) < PREGS)) begin
        own_count[u_shadow.entry_r[e].prev_tag] += 1;
      end
    end
    own_ok  = 1'b1;
    own_bad = -1;
    for (int r = PREGS - 1; r >= 0; r--) begin
      if (own_count[r] != 1) begin
        own_ok  = 1'b0;
        own_bad = r;
      end
    end
  end

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_ok)
  else
    $error("wb_freelist_domain %0d: register %0d has %0d owners", DOM, own_bad, own_count[own_bad]);

  a_walk_frees_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (walk_vec & ~u_masks.own_inflight) == '0);

  logic leave_ok;

  always_comb begin
    leave_ok = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      leave_ok &= (leave_vec[t] & ~u_masks.inflight_r[t]) == '0;
    end
  end

  a_leave_from_own_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave_ok);
`endif

endmodule
