module fv_freelist_domain
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       [   RENAME_W-1:0] i_alloc,
    input tid_t                         i_alloc_tid,
    input logic                         i_ckpt_alloc,
    input tid_t                         i_ckpt_alloc_tid,
    input ckpt_id_t                     i_ckpt_alloc_id,
    input ckpt_mask_t [NUM_THREADS-1:0] i_ckpt_free,
    input logic                         i_ckpt_restore,
    input tid_t                         i_ckpt_restore_tid,
    input ckpt_id_t                     i_ckpt_restore_id,
    input logic       [NUM_THREADS-1:0] i_inflight_release,

    input logic [WALK_W-1:0] i_walk,
    input tid_t              i_walk_tid,

    input logic  [RETIRE_W-1:0] i_retire_valid,
    input logic  [RETIRE_W-1:0] i_retire_cand,
    input tid_t                 i_retire_tid,
    input areg_t [RETIRE_W-1:0] i_retire_arch,

    input seq_t [NUM_THREADS-1:0] i_harden_ahead,
    input logic [NUM_THREADS-1:0] i_harden_hold,
    input logic [NUM_THREADS-1:0] i_room_hold,
    input logic [NUM_THREADS-1:0] i_cmap_copy,

    input logic [NUM_THREADS-1:0] i_rb_start,
    input seq_t [NUM_THREADS-1:0] i_rb_seq,
    input logic [NUM_THREADS-1:0] i_ckstop
);

  localparam int PREGS = INT_PREGS;
  localparam seq_t SEQ_RESET = '1;
  localparam int HOLD_CASES = 1 << NUM_THREADS;

  typedef logic [PREGS-1:0] vec_t;

  // caller state
  logic                                         started_r = 1'b0;
  logic        [            2:0]                avail_r;
  logic        [NUM_THREADS-1:0]                busy_r;
  logic        [NUM_THREADS-1:0]                stop_r;
  ckpt_mask_t  [NUM_THREADS-1:0]                live_r;
  ckpt_mask_t  [NUM_THREADS-1:0]                live_nxt;
  seq_t        [NUM_THREADS-1:0]                next_seq_r;
  seq_t        [NUM_THREADS-1:0]                next_seq_nxt;
  seq_t        [NUM_THREADS-1:0]                retired_r;
  seq_t        [NUM_THREADS-1:0]                retired_nxt;
  seq_t        [NUM_THREADS-1:0]                harden_r;
  seq_t        [NUM_THREADS-1:0]                harden_eff;
  seq_t        [NUM_THREADS-1:0]                ahead_r;
  seq_t        [NUM_THREADS-1:0]                target_r;
  ckpt_mask_t  [NUM_THREADS-1:0][ NUM_CKPT-1:0] younger_r;

  // domain inputs formed from the choices above
  walk_lane_t  [     WALK_W-1:0]                walk_lane;
  retire_map_t [   RETIRE_W-1:0]                retire;
  seq_t        [NUM_THREADS-1:0]                harden_cur;
  seq_t        [NUM_THREADS-1:0]                harden_nxt;
  logic        [            2:0]                avail;
  logic        [NUM_THREADS-1:0]                held_nxt;
  ptag_t       [NUM_THREADS-1:0][ARCH_REGS-1:0] cmap;
  logic        [     SHADOW_W:0]                shadow_room;
  logic        [ HOLD_CASES-1:0]                shadow_held_ok;
  preg_t       [   RENAME_W-1:0]                tag;
  err_rpt_t                                     err;

  // retire takes the lowest registers in flight for its thread and the walk
  // the highest, so that no tag is a free choice
  preg_t       [   RETIRE_W-1:0]                retire_tag;
  preg_t       [     WALK_W-1:0]                walk_tag;
  logic        [   RETIRE_W-1:0]                retire_found;
  logic        [     WALK_W-1:0]                walk_found;

  always_comb begin
    vec_t                 left;
    preg_t [RETIRE_W-1:0] low;
    int                   count;
    int                   rank;
    left  = u_domain.u_masks.inflight_r[i_retire_tid] & ~u_domain.release_vec;
    low   = '0;
    count = 0;
    for (int r = 0; r < PREGS; r++) begin
      if (left[r] && (count < RETIRE_W)) begin
        low[count] = preg_t'(r);
        count++;
      end
    end
    rank = 0;
    for (int l = 0; l < RETIRE_W; l++) begin
      retire_tag[l]   = low[rank];
      retire_found[l] = rank < count;
      rank += int'(i_retire_valid[l]);
    end
  end

  always_comb begin
    vec_t               left;
    preg_t [WALK_W-1:0] high;
    int                 count;
    int                 rank;
    left = u_domain.u_masks.inflight_r[i_walk_tid] & ~u_domain.release_vec;
    for (int l = 0; l < RETIRE_W; l++) begin
      if (i_retire_valid[l] && (i_retire_tid == i_walk_tid)) begin
        left[retire_tag[l]] = 1'b0;
      end
    end
    high  = '0;
    count = 0;
    for (int r = PREGS - 1; r >= 0; r--) begin
      if (left[r] && (count < WALK_W)) begin
        high[count] = preg_t'(r);
        count++;
      end
    end
    rank = 0;
    for (int l = 0; l < WALK_W; l++) begin
      walk_tag[l]   = high[rank];
      walk_found[l] = rank < count;
      rank += int'(i_walk[l]);
    end
  end

  assign harden_cur = harden_r;
  assign harden_nxt = ahead_r;

  for (genvar l = 0; l < WALK_W; l++) begin : g_walk_lane
    assign walk_lane[l] = '{
            valid: i_walk[l],
            fp: 1'b0,
            arch: '0,
            new_tag: ptag_t'(walk_tag[l]),
            prev_tag: '0
        };
  end

  // retire lanes of one thread, numbered in lane order, each previous
  // mapping the committed one or that of an earlier lane of the cycle
  always_comb begin
    seq_t seq;
    seq = next_seq_r[i_retire_tid];
    for (int l = 0; l < RETIRE_W; l++) begin
      preg_t prev;
      prev = cmap[i_retire_tid][i_retire_arch[l]][PREG_W-1:0];
      for (int k = 0; k < l; k++) begin
        if (i_retire_valid[k] && (i_retire_arch[k] == i_retire_arch[l])) begin
          prev = retire_tag[k];
        end
      end
      retire[l] = '{
          valid: i_retire_valid[l],
          tid: i_retire_tid,
          seq: seq,
          fp: 1'b0,
          arch: i_retire_arch[l],
          new_tag: ptag_t'(retire_tag[l]),
          prev_tag: ptag_t'(prev)
      };
      seq = seq + seq_t'(i_retire_valid[l]);
    end
  end

  wb_freelist_domain #(
      .DOM  (DOM_INT),
      .PREGS(PREGS)
  ) u_domain (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc           (i_alloc),
      .i_alloc_tid       (i_alloc_tid),
      .o_tag             (tag),
      .o_avail           (avail),
      .i_ckpt_alloc      (i_ckpt_alloc),
      .i_ckpt_alloc_tid  (i_ckpt_alloc_tid),
      .i_ckpt_alloc_id   (i_ckpt_alloc_id),
      .i_ckpt_live       (live_r),
      .i_ckpt_restore    (i_ckpt_restore),
      .i_ckpt_restore_tid(i_ckpt_restore_tid),
      .i_ckpt_restore_id (i_ckpt_restore_id),
      .i_inflight_release(i_inflight_release),
      .i_walk            (i_walk),
      .i_walk_tid        (i_walk_tid),
      .i_walk_lane       (walk_lane),
      .i_retire_valid    (i_retire_valid),
      .i_retire_cand     (i_retire_cand),
      .i_retire          (retire),
      .i_harden_cur      (harden_cur),
      .i_harden_nxt      (harden_nxt),
      .i_harden_ahead    (i_harden_ahead),
      .i_harden_hold     (i_harden_hold),
      .o_shadow_room     (shadow_room),
      .o_shadow_held_ok  (shadow_held_ok),
      .i_cmap_copy       (i_cmap_copy),
      .o_cmap            (cmap),
      .i_rb_start        (i_rb_start),
      .i_rb_seq          (i_rb_seq),
      .i_ckstop          (i_ckstop),
      .i_rb_busy         (busy_r),
      .o_held_nxt        (held_nxt),
      .o_err             (err)
  );

  // live checkpoints, retire points and hardening points
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      live_nxt[t] = live_r[t] & ~i_ckpt_free[t];
      if (i_ckpt_alloc && (int'(i_ckpt_alloc_tid) == t)) begin
        live_nxt[t][i_ckpt_alloc_id] = 1'b1;
      end
      next_seq_nxt[t] = next_seq_r[t];
      retired_nxt[t]  = retired_r[t];
      if ((int'(i_retire_tid) == t) && (i_retire_valid != '0)) begin
        next_seq_nxt[t] = next_seq_r[t] + seq_t'($countones(i_retire_valid));
        retired_nxt[t]  = next_seq_nxt[t] - 1'b1;
      end
      // the micro-ops from the target on are fetched again and take their numbers anew
      if (i_rb_start[t] && seq_older(i_rb_seq[t] - 1'b1, retired_nxt[t])) begin
        retired_nxt[t]  = i_rb_seq[t] - 1'b1;
        next_seq_nxt[t] = i_rb_seq[t];
      end
      harden_eff[t] = i_harden_hold[t] ? harden_r[t] : harden_nxt[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= 1'b1;
      avail_r    <= 3'(RENAME_W);
      busy_r     <= '0;
      stop_r     <= '0;
      live_r     <= '0;
      next_seq_r <= '0;
      retired_r  <= {NUM_THREADS{SEQ_RESET}};
      harden_r   <= {NUM_THREADS{SEQ_RESET}};
      ahead_r    <= {NUM_THREADS{SEQ_RESET}};
      target_r   <= '0;
      younger_r  <= '0;
    end else begin
      avail_r    <= avail;
      busy_r     <= held_nxt;
      stop_r     <= stop_r | i_ckstop;
      live_r     <= live_nxt;
      next_seq_r <= next_seq_nxt;
      retired_r  <= retired_nxt;
      harden_r   <= harden_eff;
      ahead_r    <= i_harden_ahead;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_rb_start[t]) begin
          target_r[t] <= i_rb_seq[t];
        end
      end
      if (i_ckpt_alloc) begin
        younger_r[i_ckpt_alloc_tid][i_ckpt_alloc_id] <= '0;
        for (int c = 0; c < NUM_CKPT; c++) begin
          if (live_r[i_ckpt_alloc_tid][c]) begin
            younger_r[i_ckpt_alloc_tid][c][i_ckpt_alloc_id] <= 1'b1;
          end
        end
      end
    end
  end

  // caller duties
  logic [NUM_THREADS-1:0] quiet;
  vec_t                   walk_vec;
  vec_t                   retire_vec;
  logic                   tags_ok;
  logic                   cand_ok;
  logic                   rollback_ok;
  logic                   harden_ok;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      quiet[t] = !stop_r[t] && !busy_r[t] && !i_rb_start[t] && !i_inflight_release[t] &&
          !i_ckstop[t];
    end
  end

  // walked and retired tags are distinct registers in flight for their
  // thread, and none is released in the same cycle
  always_comb begin
    walk_vec   = '0;
    retire_vec = '0;
    tags_ok    = ((i_walk & ~walk_found) == '0) && ((i_retire_valid & ~retire_found) == '0);
    for (int l = 0; l < WALK_W; l++) begin
      if (i_walk[l]) begin
        tags_ok &= int'(walk_tag[l]) < PREGS;
        tags_ok &= !walk_vec[walk_tag[l]];
        walk_vec[walk_tag[l]] = 1'b1;
      end
    end
    for (int l = 0; l < RETIRE_W; l++) begin
      if (i_retire_valid[l]) begin
        tags_ok &= int'(retire_tag[l]) < PREGS;
        tags_ok &= !retire_vec[retire_tag[l]];
        retire_vec[retire_tag[l]] = 1'b1;
      end
    end
    tags_ok &= (walk_vec & retire_vec) == '0;
    tags_ok &= ((walk_vec | retire_vec) & u_domain.release_vec) == '0;
    tags_ok &= (walk_vec & ~u_domain.u_masks.inflight_r[i_walk_tid]) == '0;
    tags_ok &= (retire_vec & ~u_domain.u_masks.inflight_r[i_retire_tid]) == '0;
  end

  // pushes are the first candidates
  always_comb begin
    cand_ok = (i_retire_valid & ~i_retire_cand) == '0;
    for (int l = 0; l < RETIRE_W; l++) begin
      for (int k = 0; k < l; k++) begin
        cand_ok &= !(i_retire_valid[l] && i_retire_cand[k] && !i_retire_valid[k]);
      end
    end
  end

  // sequence numbers are compared as distances from the older bound, so
  // that a bound cannot jump by half the range
  function automatic logic in_window(seq_t value, seq_t low, seq_t high);
    return seq_t'(value - low) <= seq_t'(high - low);
  endfunction

  // a rollback target is after the hardening point and at most one past the
  // last retire, and older than the target of the walk it extends; the next
  // hardening point lies between this one and the last retire
  always_comb begin
    rollback_ok = 1'b1;
    harden_ok   = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_rb_start[t]) begin
        rollback_ok &= !stop_r[t] && !i_ckstop[t] && i_inflight_release[t];
        rollback_ok &= in_window(i_rb_seq[t] - 1'b1, harden_eff[t], retired_r[t]);
        rollback_ok &= !busy_r[t] || (i_rb_seq[t] != target_r[t]);
      end
      if (i_ckstop[t]) begin
        rollback_ok &= !stop_r[t] && i_inflight_release[t];
      end
      harden_ok &= in_window(i_harden_ahead[t], harden_eff[t], retired_nxt[t]);
      // a one-thread queue reads its banks a cycle late, so hardening stays at
      // least a cycle behind retire there, as the delay line keeps it anyway
      if (NUM_THREADS == 1) begin
        harden_ok &= in_window(i_harden_ahead[t], harden_eff[t], retired_r[t]);
      end
      harden_ok &= !i_harden_hold[t] || i_room_hold[t];
    end
  end

  always_comb begin
    assume (started_r || !i_rst_n);
    if (started_r && i_rst_n) begin
      assume (int'(i_alloc_tid) < NUM_THREADS);
      assume (int'(i_ckpt_alloc_tid) < NUM_THREADS);
      assume (int'(i_ckpt_restore_tid) < NUM_THREADS);
      assume (int'(i_walk_tid) < NUM_THREADS);
      assume (int'(i_retire_tid) < NUM_THREADS);

      assume ($countones(i_alloc) <= int'(avail_r));
      assume (i_alloc == '0 || quiet[i_alloc_tid]);

      assume (!i_ckpt_alloc || (quiet[i_ckpt_alloc_tid] &&
                                !live_r[i_ckpt_alloc_tid][i_ckpt_alloc_id]));
      assume (!i_ckpt_restore || (!stop_r[i_ckpt_restore_tid] &&
                                  live_r[i_ckpt_restore_tid][i_ckpt_restore_id]));

      // a restore frees its checkpoint and every younger one, and the
      // thread renames nothing in that cycle
      assume (!i_ckpt_restore || i_ckpt_free[i_ckpt_restore_tid][i_ckpt_restore_id]);
      assume (!i_ckpt_restore || ((younger_r[i_ckpt_restore_tid][i_ckpt_restore_id] &
                                   ~i_ckpt_free[i_ckpt_restore_tid]) == '0));
      assume (!(i_ckpt_restore && i_ckpt_alloc && (i_ckpt_alloc_tid == i_ckpt_restore_tid)));
      assume (!(i_ckpt_restore && (i_alloc != '0) && (i_alloc_tid == i_ckpt_restore_tid)));

      assume (i_walk == '0 || quiet[i_walk_tid]);
      assume (i_retire_valid == '0 || quiet[i_retire_tid]);
      assume ($countones(i_retire_valid) <= int'(shadow_room));
      assume (i_retire_valid == '0 || i_room_hold == '0 || shadow_held_ok[i_room_hold]);
      assume (tags_ok);
      assume (cand_ok);

      assume (rollback_ok);
      assume (harden_ok);
    end
  end

  // owners as one vector each: the pool, each thread's in-flight mask, the
  // registers a check-stop left, each committed-map entry and each shadow row
  vec_t owned;
  vec_t owned_twice;

  function automatic vec_t decode(preg_t tag);
    return (int'(tag) < PREGS) ? vec_t'(1) << tag : '0;
  endfunction

  always_comb begin
    vec_t owner_vec;
    owned       = u_domain.u_pool.own_free;
    owned_twice = owned & u_domain.stopped_r;
    owned |= u_domain.stopped_r;
    for (int t = 0; t < NUM_THREADS; t++) begin
      owned_twice |= owned & u_domain.u_masks.inflight_r[t];
      owned |= u_domain.u_masks.inflight_r[t];
      for (int a = 0; a < ARCH_REGS; a++) begin
        owner_vec = decode(u_domain.map[t][a]);
        owned_twice |= owned & owner_vec;
        owned |= owner_vec;
      end
    end
    for (int e = 0; e < SHADOW_DEPTH; e++) begin
      if (u_domain.held_view[e]) begin
        owner_vec = decode(u_domain.held_owned[e]);
      end else if (u_domain.live_view[e] && !u_domain.hole_view[e]) begin
        owner_vec = decode(u_domain.row_view[e].prev_tag);
      end else begin
        owner_vec = '0;
      end
      owned_twice |= owned & owner_vec;
      owned |= owner_vec;
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      p_owned : assert (owned == '1);
      p_owned_once : assert (owned_twice == '0);
    end
  end

endmodule
