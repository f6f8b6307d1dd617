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
    input  logic        [        RETIRE_W-1:0]                i_retire_valid,
    input  logic        [        RETIRE_W-1:0]                i_retire_cand,
    input  retire_map_t [        RETIRE_W-1:0]                i_retire,
    input  seq_t        [     NUM_THREADS-1:0]                i_harden_cur,
    input  seq_t        [     NUM_THREADS-1:0]                i_harden_nxt,
    input  seq_t        [     NUM_THREADS-1:0]                i_harden_ahead,
    input  logic        [     NUM_THREADS-1:0]                i_harden_hold,
    output logic        [          SHADOW_W:0]                o_shadow_room,
    output logic        [(1<<NUM_THREADS)-1:0]                o_shadow_held_ok,
    input  logic        [     NUM_THREADS-1:0]                i_cmap_copy,
    output ptag_t       [     NUM_THREADS-1:0][ARCH_REGS-1:0] o_cmap,

    // rollback
    input  logic [NUM_THREADS-1:0] i_rb_start,
    input  seq_t [NUM_THREADS-1:0] i_rb_seq,
    input  logic [NUM_THREADS-1:0] i_ckstop,
    input  logic [NUM_THREADS-1:0] i_rb_busy,
    output logic [NUM_THREADS-1:0] o_held_nxt,

    output err_rpt_t o_err
);

  localparam int WORD_SHIFT = 5;
  localparam int NUM_WORDS = (PREGS + (1 << WORD_SHIFT) - 1) >> WORD_SHIFT;
  localparam int LANES = 4;
  localparam int LOW_W = 3;
  localparam int NUM_LOW = 1 << LOW_W;
  localparam int NUM_HIGH = (PREGS + NUM_LOW - 1) / NUM_LOW;

  typedef logic [PREGS-1:0] vec_t;
  typedef logic [NUM_WORDS-1:0] word_vec_t;

  preg_t     [      LANES-1:0]                walk_tag;
  preg_t     [      LANES-1:0]                retire_tag;
  vec_t                                       alloc_vec;
  vec_t                                       walk_vec;
  vec_t                                       shadow_vec;
  vec_t      [NUM_THREADS-1:0]                leave_vec;
  vec_t                                       release_vec;
  logic      [   RETIRE_W-1:0]                pop_free;
  preg_t     [   RETIRE_W-1:0]                pop_free_tag;
  preg_t     [NUM_THREADS-1:0][ARCH_REGS-1:0] map;

  logic      [     WALK_W-1:0]                undo;
  tid_t      [     WALK_W-1:0]                undo_tid;
  seq_t      [     WALK_W-1:0]                undo_seq;
  areg_t     [     WALK_W-1:0]                undo_arch;
  preg_t     [     WALK_W-1:0]                undo_prev;
  preg_t     [     WALK_W-1:0]                undo_new;

  word_vec_t                                  alloc_flip;
  word_vec_t [NUM_THREADS-1:0]                leave_flip;
  word_vec_t [NUM_THREADS-1:0]                walk_flip;

  logic                                       pool_perr;
  logic                                       pool_ptr_err;
  logic      [   RENAME_W-1:0]                alloc_kept;
  logic                                       masks_perr;
  logic      [            4:0]                masks_perr_mask;
  logic      [            5:0]                pool_perr_index;
  logic                                       pool_perr_queue;
  logic                                       cmap_perr;
  tid_t                                       cmap_perr_tid;
  areg_t                                      cmap_perr_arch;
  logic                                       shadow_perr;
  logic                                       shadow_perr_walk;
  tid_t                                       shadow_perr_tid;
  logic      [   SHADOW_W-1:0]                shadow_perr_index;
  logic                                       shadow_ptr_err;
  logic      [            2:0]                shadow_ptr_code;

`ifndef SYNTHESIS
  vec_t undo_view;
`endif

  // a compare per register maps to a smaller decoder than a shift of a one
  function automatic vec_t decode(preg_t tag);
    vec_t vec;
    for (int i = 0; i < PREGS; i++) begin
      vec[i] = (tag == preg_t'(i));
    end
    return vec;
  endfunction

  // one-hot vector of four lanes' tags. each tag is decoded in two halves, so
  // a register costs one and-or of four pairs instead of four full compares
  function automatic vec_t lane_vec(preg_t [LANES-1:0] tags, logic [LANES-1:0] valid);
    logic [LANES-1:0][ NUM_LOW-1:0] low;
    logic [LANES-1:0][NUM_HIGH-1:0] high;
    vec_t                           vec;
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < NUM_LOW; i++) begin
        low[l][i] = valid[l] && (tags[l][LOW_W-1:0] == LOW_W'(i));
      end
      for (int i = 0; i < NUM_HIGH; i++) begin
        high[l][i] = (tags[l] >> LOW_W) == preg_t'(i);
      end
    end
    for (int i = 0; i < PREGS; i++) begin
      vec[i] = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        vec[i] |= low[l][i%NUM_LOW] && high[l][i/NUM_LOW];
      end
    end
    return vec;
  endfunction

  function automatic word_vec_t word_of(preg_t tag);
    return word_vec_t'(1) << (tag >> WORD_SHIFT);
  endfunction

  if (RENAME_W != LANES || RETIRE_W != LANES || WALK_W != LANES) begin : g_lane_check
    $error("wb_freelist_domain: four lanes per port are assumed");
  end

  // a group renamed while the pool reports a bad pointer may hold tags that
  // another owner has, so its tags are not recorded as in flight; the
  // machine check kills it before it issues
  assign alloc_kept = pool_ptr_err ? '0 : i_alloc;

  // lane tags, each decoded once per vector
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      walk_tag[l]   = i_walk_lane[l].new_tag[PREG_W-1:0];
      retire_tag[l] = i_retire[l].new_tag[PREG_W-1:0];
    end
    alloc_vec = lane_vec(o_tag, alloc_kept);
    walk_vec  = lane_vec(walk_tag, i_walk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [LANES-1:0] retire_own;
      for (int l = 0; l < LANES; l++) begin
        retire_own[l] = i_retire_valid[l] && (int'(i_retire[l].tid) == t);
      end
      leave_vec[t] = ((int'(i_walk_tid) == t) ? walk_vec : '0) | lane_vec(retire_tag, retire_own);
    end
  end

  // the only thread pops nothing while it walks, so pops and walk steps share
  // one decode per lane
  if (NUM_THREADS > 1) begin : g_shadow_free
    vec_t pop_vec;
    vec_t undo_vec;

    assign pop_vec    = lane_vec(pop_free_tag, pop_free);
    assign undo_vec   = lane_vec(undo_new, undo);
    assign shadow_vec = pop_vec | undo_vec;

`ifndef SYNTHESIS
    assign undo_view = undo_vec;
`endif
  end else begin : g_shadow_free
    preg_t [LANES-1:0] lane_tag;

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign lane_tag[l] = undo[l] ? undo_new[l] : pop_free_tag[l];
    end

    assign shadow_vec = lane_vec(lane_tag, pop_free | undo);

`ifndef SYNTHESIS
    assign undo_view = lane_vec(undo_new, undo);

    a_pop_apart_from_walk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop_free & undo) == '0);

    a_shadow_free_lanes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_vec == (lane_vec(
        pop_free_tag, pop_free
    ) | undo_view));
`endif
  end

  // mask words whose parity flips, one per tag that enters or leaves
  always_comb begin
    alloc_flip = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      if (alloc_kept[l]) begin
        alloc_flip ^= word_of(o_tag[l]);
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      walk_flip[t] = '0;
      for (int l = 0; l < WALK_W; l++) begin
        if (i_walk[l] && (int'(i_walk_tid) == t)) begin
          walk_flip[t] ^= word_of(i_walk_lane[l].new_tag[PREG_W-1:0]);
        end
      end
      leave_flip[t] = walk_flip[t];
      for (int l = 0; l < RETIRE_W; l++) begin
        if (i_retire_valid[l] && (int'(i_retire[l].tid) == t)) begin
          leave_flip[t] ^= word_of(i_retire[l].new_tag[PREG_W-1:0]);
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
      .i_free      (walk_vec | shadow_vec),
      .i_release   (release_vec),
      .o_perr      (pool_perr),
      .o_perr_index(pool_perr_index),
      .o_perr_queue(pool_perr_queue),
      .o_ptr_err   (pool_ptr_err)
  );

  wb_freelist_masks #(
      .PREGS(PREGS)
  ) u_masks (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_tid       (i_alloc_tid),
      .i_alloc_vec       (alloc_vec),
      .i_alloc_flip      (alloc_flip),
      .i_ckpt_alloc      (i_ckpt_alloc),
      .i_ckpt_alloc_tid  (i_ckpt_alloc_tid),
      .i_ckpt_alloc_id   (i_ckpt_alloc_id),
      .i_ckpt_live       (i_ckpt_live),
      .i_ckpt_restore    (i_ckpt_restore),
      .i_ckpt_restore_tid(i_ckpt_restore_tid),
      .i_ckpt_restore_id (i_ckpt_restore_id),
      .i_inflight_release(i_inflight_release),
      .i_leave_vec       (leave_vec),
      .i_leave_flip      (leave_flip),
      .i_walk_flip       (walk_flip),
      .o_release         (release_vec),
      .o_perr            (masks_perr),
      .o_perr_mask       (masks_perr_mask)
  );

`ifndef SYNTHESIS
  // shadow rows as the ownership check below sees them
  typedef struct packed {
    tid_t  tid;
    seq_t  seq;
    areg_t arch;
    preg_t prev_tag;
    preg_t new_tag;
  } row_view_t;

  row_view_t [SHADOW_DEPTH-1:0] row_view;
  logic      [SHADOW_DEPTH-1:0] held_view;
  logic      [SHADOW_DEPTH-1:0] live_view;
  logic      [SHADOW_DEPTH-1:0] hole_view;
  logic      [SHADOW_DEPTH-1:0] pop_view;
`endif

  // walk buffer with two threads, in-place walk from RAM banks with one
  if (NUM_THREADS > 1) begin : g_buffer
    wb_freelist_shadow u_shadow (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_push        (i_retire_valid),
        .i_push_cand   (i_retire_cand),
        .i_retire      (i_retire),
        .i_harden_cur  (i_harden_cur),
        .i_harden_nxt  (i_harden_nxt),
        .i_harden_ahead(i_harden_ahead),
        .i_harden_hold (i_harden_hold),
        .o_room        (o_shadow_room),
        .o_held_ok     (o_shadow_held_ok),
        .o_free        (pop_free),
        .o_free_tag    (pop_free_tag),
        .i_rb_start    (i_rb_start),
        .i_rb_seq      (i_rb_seq),
        .i_ckstop      (i_ckstop),
        .o_walk        (undo),
        .o_walk_tid    (undo_tid),
        .o_walk_seq    (undo_seq),
        .o_walk_arch   (undo_arch),
        .o_walk_prev   (undo_prev),
        .o_walk_new    (undo_new),
        .o_held_nxt    (o_held_nxt),
        .o_perr        (shadow_perr),
        .o_perr_walk   (shadow_perr_walk),
        .o_perr_tid    (shadow_perr_tid),
        .o_perr_index  (shadow_perr_index),
        .o_ptr_err     (shadow_ptr_err),
        .o_ptr_code    (shadow_ptr_code)
    );
`ifndef SYNTHESIS
    assign row_view  = u_shadow.data_r;
    assign held_view = u_shadow.held_r;
    assign live_view = u_shadow.live_r;
    assign hole_view = u_shadow.hole_r;
    assign pop_view  = u_shadow.pop_clear;
`endif
  end else begin : g_tail
    wb_freelist_shadow_ram u_shadow (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_push        (i_retire_valid),
        .i_push_cand   (i_retire_cand),
        .i_retire      (i_retire),
        .i_harden_cur  (i_harden_cur),
        .i_harden_nxt  (i_harden_nxt),
        .i_harden_ahead(i_harden_ahead),
        .i_harden_hold (i_harden_hold),
        .o_room        (o_shadow_room),
        .o_held_ok     (o_shadow_held_ok),
        .o_free        (pop_free),
        .o_free_tag    (pop_free_tag),
        .i_rb_start    (i_rb_start),
        .i_rb_seq      (i_rb_seq),
        .i_ckstop      (i_ckstop),
        .i_rb_busy     (i_rb_busy),
        .o_walk        (undo),
        .o_walk_tid    (undo_tid),
        .o_walk_seq    (undo_seq),
        .o_walk_arch   (undo_arch),
        .o_walk_prev   (undo_prev),
        .o_walk_new    (undo_new),
        .o_held_nxt    (o_held_nxt),
        .o_perr        (shadow_perr),
        .o_perr_walk   (shadow_perr_walk),
        .o_perr_tid    (shadow_perr_tid),
        .o_perr_index  (shadow_perr_index),
        .o_ptr_err     (shadow_ptr_err),
        .o_ptr_code    (shadow_ptr_code)
    );
`ifndef SYNTHESIS
    assign row_view  = u_shadow.data_r;
    assign held_view = u_shadow.held_r;
    assign live_view = u_shadow.live_r;
    assign hole_view = u_shadow.hole_r;
    assign pop_view  = u_shadow.pop_clear;
`endif
  end

  wb_freelist_cmap u_cmap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_write    (i_retire_valid),
      .i_retire   (i_retire),
      .i_walk     (undo),
      .i_walk_tid (undo_tid),
      .i_walk_seq (undo_seq),
      .i_walk_arch(undo_arch),
      .i_walk_prev(undo_prev),
      .i_walk_idle(~i_rb_busy),
      .i_copy     (i_cmap_copy),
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

  // error report, free list ahead of committed map ahead of shadow rows ahead
  // of shadow pointers; a mask index sets bit 5 above the free-vector banks,
  // and a shadow pointer is named by an entry number past the rows. a
  // pointer error stays until reset, so it is reported in a later cycle if
  // it loses here, and it comes last to keep it off the late paths
  always_comb begin
    o_err = '0;
    if (pool_perr) begin
      o_err.valid = 1'b1;
      o_err.src   = ES_FREE_LIST;
      o_err.index = {DOM == DOM_FP, pool_perr_queue, pool_perr_index};
    end else if (masks_perr) begin
      o_err.valid = 1'b1;
      o_err.src   = ES_FREE_LIST;
      o_err.index = {DOM == DOM_FP, 2'b01, masks_perr_mask};
    end else if (cmap_perr) begin
      o_err.valid     = 1'b1;
      o_err.src       = ES_COMMIT_MAP;
      o_err.index     = {DOM == DOM_FP, 2'b00, cmap_perr_arch};
      o_err.tid_known = 1'b1;
      o_err.tid       = cmap_perr_tid;
    end else if (shadow_perr) begin
      o_err.valid     = 1'b1;
      o_err.src       = ES_SHADOW;
      o_err.index     = {DOM == DOM_FP, shadow_perr_walk, shadow_perr_index};
      o_err.tid_known = 1'b1;
      o_err.tid       = shadow_perr_tid;
    end else if (shadow_ptr_err) begin
      o_err.valid = 1'b1;
      o_err.src   = ES_SHADOW;
      o_err.index = {DOM == DOM_FP, 1'b0, 6'(SHADOW_DEPTH + int'(shadow_ptr_code))};
    end
  end

`ifndef SYNTHESIS
  // registers of a check-stopped thread stay allocated until reset
  vec_t        stopped_r;
  vec_t        stopped_nxt;
  preg_t       held_owned  [SHADOW_DEPTH];
  int unsigned own_count   [       PREGS];
  int unsigned map_bad;
  int unsigned unowned;
  logic        own_ok;
  int          own_bad;

  // a walk-buffer row owns its new mapping once an older row of the same
  // register has been restored, and its previous mapping before that
  always_comb begin
    for (int e = 0; e < SHADOW_DEPTH; e++) begin
      tid_t  tid;
      areg_t arch;
      tid = (NUM_THREADS > 1) ? row_view[e].tid : '0;
      arch = row_view[e].arch;
      held_owned[e] = (u_cmap.restored_view[tid][arch] &&
                       seq_older(u_cmap.restored_seq_view[tid][arch], row_view[e].seq)) ?
          row_view[e].new_tag : row_view[e].prev_tag;
    end
  end

  always_comb begin
    stopped_nxt = stopped_r;
    for (int e = 0; e < SHADOW_DEPTH; e++) begin
      if (i_ckstop[row_view[e].tid]) begin
        if (held_view[e]) begin
          stopped_nxt |= decode(held_owned[e]);
        end else if (live_view[e] && !hole_view[e] && !pop_view[e]) begin
          // a row that pops in the entry cycle has freed its register already
          stopped_nxt |= decode(row_view[e].prev_tag);
        end
      end
    end
    for (int l = 0; l < RETIRE_W; l++) begin
      if (i_retire_valid[l] && i_ckstop[i_retire[l].tid]) begin
        stopped_nxt |= decode(i_retire[l].prev_tag[PREG_W-1:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r <= '0;
    end else begin
      stopped_r <= stopped_nxt;
    end
  end

  // every register has exactly one owner
  // a committed-map entry that fails parity names no owner, since the register it held
  // is unknown until the machine check, so one register per bad entry may go unowned
  always_comb begin
    for (int r = 0; r < PREGS; r++) begin
      own_count[r] = int'(u_pool.own_free[r]) + int'(u_masks.own_inflight[r]) + int'(stopped_r[r]);
    end
    map_bad = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        if (u_cmap.entry_err[t][a]) begin
          map_bad += 1;
        end else if (int'(map[t][a]) < PREGS) begin
          own_count[map[t][a]] += 1;
        end
      end
    end
    for (int e = 0; e < SHADOW_DEPTH; e++) begin
      if (held_view[e]) begin
        if (int'(held_owned[e]) < PREGS) begin
          own_count[held_owned[e]] += 1;
        end
      end else if (live_view[e] && !hole_view[e] && (int'(row_view[e].prev_tag) < PREGS)) begin
        own_count[row_view[e].prev_tag] += 1;
      end
    end
    own_ok  = 1'b1;
    own_bad = -1;
    unowned = 0;
    for (int r = PREGS - 1; r >= 0; r--) begin
      if (own_count[r] == 0) begin
        unowned += 1;
      end
    end
    for (int r = PREGS - 1; r >= 0; r--) begin
      if ((own_count[r] > 1) || ((own_count[r] == 0) && (unowned > map_bad))) begin
        own_ok  = 1'b0;
        own_bad = r;
      end
    end
  end

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_ok)
  else
    $error("wb_freelist_domain %0d: register %0d has %0d owners", DOM, own_bad, own_count[own_bad]);

  a_undo_frees_walk_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (undo_view & (u_pool.own_free | u_masks.own_inflight | stopped_r)) == '0);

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
