module tb_freelist;
  import wb_pkg::*;

  localparam int DOMS = NUM_DOMAINS;
  localparam int OWN_FREE = 0;
  localparam int OWN_INFLIGHT = 1;
  localparam int OWN_COMMITTED = 2;
  localparam int OWN_SHADOW = 3;
  localparam int OWN_UNDO = 4;
  localparam int OWN_RESTORE = 5;
  localparam int OWN_STOPPED = 6;
  localparam int WALK_BOUND = SHADOW_DEPTH / WALK_W + 1;
  localparam int ROB_CAP = 96;
  localparam int SEQ_MOD = 1 << SEQ_W;
  localparam int HOLD_CASES = 1 << NUM_THREADS;

  function automatic int pregs_of(int d);
    return (d == DOM_FP) ? FP_PREGS : INT_PREGS;
  endfunction

  logic                                                          clk;
  logic                                                          rst_n;
  logic                                                          alloc_valid;
  tid_t                                                          alloc_tid;
  logic        [   RENAME_W-1:0]                                 alloc_lane;
  logic        [   RENAME_W-1:0]                                 alloc_fp;
  ptag_t       [   RENAME_W-1:0]                                 new_tag;
  logic        [NUM_DOMAINS-1:0][            2:0]                avail;
  logic                                                          ckpt_alloc;
  tid_t                                                          ckpt_alloc_tid;
  ckpt_id_t                                                      ckpt_alloc_id;
  logic        [     LANE_W-1:0]                                 ckpt_alloc_lane;
  logic                                                          ckpt_restore;
  tid_t                                                          ckpt_restore_tid;
  ckpt_id_t                                                      ckpt_restore_id;
  ckpt_mask_t  [NUM_THREADS-1:0]                                 ckpt_free;
  logic        [NUM_THREADS-1:0]                                 inflight_release;
  logic                                                          walk_valid;
  tid_t                                                          walk_tid;
  walk_lane_t  [     WALK_W-1:0]                                 walk_lane;
  retire_map_t [   RETIRE_W-1:0]                                 retire;
  logic        [   RETIRE_W-1:0]                                 retire_cand;
  seq_t        [NUM_THREADS-1:0]                                 harden_cur;
  seq_t        [NUM_THREADS-1:0]                                 harden_nxt;
  seq_t        [NUM_THREADS-1:0]                                 harden_ahead;
  logic        [NUM_THREADS-1:0]                                 harden_hold;
  logic        [NUM_THREADS-1:0]                                 rb_start;
  seq_t        [NUM_THREADS-1:0]                                 rb_seq;
  logic        [NUM_THREADS-1:0]                                 ckstop;
  logic        [NUM_THREADS-1:0]                                 rb_busy;
  logic        [NUM_THREADS-1:0]                                 rb_done;
  logic        [NUM_DOMAINS-1:0][     SHADOW_W:0]                shadow_room;
  logic        [NUM_DOMAINS-1:0][ HOLD_CASES-1:0]                shadow_held_case;
  logic        [NUM_DOMAINS-1:0]                                 shadow_held_ok;
  logic        [NUM_THREADS-1:0]                                 cmap_copy;
  ptag_t       [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] cmap;
  err_rpt_t                                                      err;

  wb_freelist dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_tid       (alloc_tid),
      .i_alloc_lane      (alloc_lane),
      .i_alloc_fp        (alloc_fp),
      .o_new_tag         (new_tag),
      .o_avail           (avail),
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
      .i_retire          (retire),
      .i_retire_cand     (retire_cand),
      .i_harden_cur      (harden_cur),
      .i_harden_nxt      (harden_nxt),
      .i_harden_ahead    (harden_ahead),
      .i_harden_hold     (harden_hold),
      .o_shadow_room     (shadow_room),
      .o_shadow_held_ok  (shadow_held_case),
      .i_cmap_copy       (cmap_copy),
      .o_cmap            (cmap),
      .i_rb_start        (rb_start),
      .i_rb_seq          (rb_seq),
      .i_ckstop          (ckstop),
      .o_rb_busy         (rb_busy),
      .o_rb_done         (rb_done),
      .o_err             (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // the room hold of this bench is the hold of H
  for (genvar d = 0; d < DOMS; d++) begin : g_held
    assign shadow_held_ok[d] = shadow_held_case[d][harden_hold];
  end

  // free and in-flight registers as the design holds them
  logic [DOMS-1:0][MAX_PREGS-1:0] design_free;
  logic [DOMS-1:0][MAX_PREGS-1:0] design_inflight;

  for (genvar d = 0; d < DOMS; d++) begin : g_peek
    assign design_free[d]     = MAX_PREGS'(dut.g_domain[d].u_domain.u_pool.own_free);
    assign design_inflight[d] = MAX_PREGS'(dut.g_domain[d].u_domain.u_masks.own_inflight);
  end

  // reference model
  typedef struct {
    int seq;
    bit dst;
    bit fp;
    int arch;
    int new_tag;
    int prev_tag;
    bit branch;
    int ckpt;
    bit resolved;
  } uop_t;

  typedef struct {
    int tid;
    int seq;
    int arch;
    int prev_tag;
    int new_tag;
    bit hole;
  } shadow_t;

  uop_t        rob              [NUM_THREADS] [        $];
  uop_t        walk_list        [NUM_THREADS] [        $];
  shadow_t     shadow_q         [       DOMS] [        $];
  int          owner            [       DOMS] [MAX_PREGS];
  int          owner_tid        [       DOMS] [MAX_PREGS];
  int          cmap_m           [NUM_THREADS] [     DOMS] [ARCH_REGS];
  bit          ck_live          [NUM_THREADS] [ NUM_CKPT];
  bit          ck_mask          [NUM_THREADS] [ NUM_CKPT] [     DOMS] [MAX_PREGS];
  int          retire_pt        [NUM_THREADS];
  int          r_hist           [NUM_THREADS] [        $];
  int          row_cnt          [NUM_THREADS];
  int          avail_m          [       DOMS];

  // hardening points and rollback state
  int          h_cur            [NUM_THREADS];
  bit          rb_walking       [NUM_THREADS];
  int          rb_entries       [NUM_THREADS];
  int          rb_start_cycle   [NUM_THREADS];
  int          rb_deadline      [NUM_THREADS];
  bit          rb_exact         [NUM_THREADS];
  int          rb_target        [NUM_THREADS];
  int          rb_done_cycle    [NUM_THREADS];
  bit          stopped          [NUM_THREADS];
  bit          stop_holes       [       DOMS];
  int          cnt_rollback;
  int          rb_pct;
  int          hold_pct;
  int          cnt_extend;
  int          cnt_last_step;
  int          cnt_done;

  // plan of the next cycle
  bit          p_rename;
  int          p_rename_tid;
  int          p_lanes;
  bit          p_dst            [   RENAME_W];
  bit          p_fp             [   RENAME_W];
  int          p_arch           [   RENAME_W];
  int          p_branch_lane;
  bit          p_ckpt;
  bit          p_retire;
  int          p_retire_tid;
  int          p_retire_n;
  bit          p_resolve;
  int          p_resolve_tid;
  int          p_resolve_idx;
  bit          p_mispredict;
  bit          p_release        [NUM_THREADS];
  bit          p_hold           [NUM_THREADS];
  bit          p_rb             [NUM_THREADS];
  int          p_rb_seq         [NUM_THREADS];
  bit          p_ckstop         [NUM_THREADS];

  // observed results
  int          granted          [       DOMS];
  int          retired_n;
  int          room_seen        [       DOMS];
  int          avail_seen       [       DOMS];
  int          errors;
  int          passed;
  int          failed;
  int          cycle_cnt;
  int          freed_by_release;
  int          cnt_alloc;
  int          cnt_retire;
  int          cnt_restore;
  int          cnt_walk;
  int          cnt_release;
  int unsigned rng;

  // loop bounds held in variables keep the simulator from unrolling the model
  int          n_threads;
  int          n_doms;
  int          n_ckpt;
  int          n_arch;
  int          n_lanes;
  int          n_max_pregs;

  function automatic int rnd(int n);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return (n <= 1) ? 0 : int'(rng % n);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) begin
      $display("  error at cycle %0d: %s", cycle_cnt, msg);
    end
  endfunction

  function automatic int harden_of(int t);
    int n;
    n = r_hist[t].size();
    return (n >= HARDEN_DELAY) ? r_hist[t][n-HARDEN_DELAY] : SEQ_MOD - 1;
  endfunction

  // the point H takes in the next cycle, after a trim of this cycle
  function automatic int ahead_of(int t, bit trim, int x);
    int n;
    int seq;
    n   = r_hist[t].size();
    seq = (n >= HARDEN_DELAY - 1) ? r_hist[t][n-HARDEN_DELAY+1] : SEQ_MOD - 1;
    if (trim && seq_older(seq_t'(x - 1), seq_t'(seq))) begin
      seq = (x - 1 + SEQ_MOD) % SEQ_MOD;
    end
    return seq;
  endfunction

  function automatic int free_count(int d);
    int n;
    n = 0;
    for (int r = 0; r < pregs_of(d); r++) begin
      n += int'(owner[d][r] == OWN_FREE);
    end
    return n;
  endfunction

  function automatic void clear_plan();
    p_rename      = 1'b0;
    p_lanes       = 0;
    p_branch_lane = -1;
    p_ckpt        = 1'b0;
    p_retire      = 1'b0;
    p_retire_n    = 0;
    p_resolve     = 1'b0;
    p_mispredict  = 1'b0;
    for (int l = 0; l < n_lanes; l++) begin
      p_dst[l]  = 1'b0;
      p_fp[l]   = 1'b0;
      p_arch[l] = 1;
    end
    for (int t = 0; t < n_threads; t++) begin
      p_release[t] = 1'b0;
      p_hold[t]    = 1'b0;
      p_rb[t]      = 1'b0;
      p_rb_seq[t]  = 0;
      p_ckstop[t]  = 1'b0;
    end
  endfunction

  function automatic void model_reset();
    for (int d = 0; d < n_doms; d++) begin
      shadow_q[d].delete();
      stop_holes[d] = 1'b0;
      avail_m[d] = RENAME_W;
      for (int r = 0; r < n_max_pregs; r++) begin
        owner[d][r]     = (r < ARCH_REGS * NUM_THREADS) ? OWN_COMMITTED : OWN_FREE;
        owner_tid[d][r] = r / ARCH_REGS;
      end
    end
    for (int t = 0; t < n_threads; t++) begin
      rob[t].delete();
      walk_list[t].delete();
      r_hist[t].delete();
      retire_pt[t]   = SEQ_MOD - 1;
      row_cnt[t]     = 0;
      h_cur[t]       = SEQ_MOD - 1;
      rb_walking[t]  = 1'b0;
      rb_entries[t]  = 0;
      rb_deadline[t] = 0;
      rb_exact[t]    = 1'b0;
      rb_target[t]   = 0;
      stopped[t]     = 1'b0;
      for (int d = 0; d < n_doms; d++) begin
        for (int a = 0; a < n_arch; a++) begin
          cmap_m[t][d][a] = ARCH_REGS * t + a;
        end
      end
      for (int c = 0; c < n_ckpt; c++) begin
        ck_live[t][c] = 1'b0;
        for (int d = 0; d < n_doms; d++) begin
          for (int r = 0; r < n_max_pregs; r++) begin
            ck_mask[t][c][d][r] = 1'b0;
          end
        end
      end
    end
  endfunction

  // a register leaves the in-flight state
  function automatic void leave_inflight(int t, int d, int r, int to);
    if (owner[d][r] != OWN_INFLIGHT || owner_tid[d][r] != t) begin
      fail($sformatf(
           "dom %0d reg %0d leaves flight but owner %0d tid %0d", d, r, owner[d][r], owner_tid[d][r]
           ));
    end
    owner[d][r] = to;
    owner_tid[d][r] = t;
    for (int c = 0; c < n_ckpt; c++) begin
      ck_mask[t][c][d][r] = 1'b0;
    end
  endfunction

  function automatic int first_free_ckpt(int t);
    for (int c = 0; c < n_ckpt; c++) begin
      if (!ck_live[t][c]) begin
        return c;
      end
    end
    return -1;
  endfunction

  function automatic int prev_of(int t, bit fp, int arch);
    int p;
    p = cmap_m[t][int'(fp)][arch];
    foreach (rob[t][i]) begin
      if (rob[t][i].dst && rob[t][i].fp == fp && rob[t][i].arch == arch) begin
        p = rob[t][i].new_tag;
      end
    end
    return p;
  endfunction

  function automatic void clear_inputs();
    alloc_valid      = 1'b0;
    alloc_tid        = '0;
    alloc_lane       = '0;
    alloc_fp         = '0;
    ckpt_alloc       = 1'b0;
    ckpt_alloc_tid   = '0;
    ckpt_alloc_id    = '0;
    ckpt_alloc_lane  = '0;
    ckpt_restore     = 1'b0;
    ckpt_restore_tid = '0;
    ckpt_restore_id  = '0;
    ckpt_free        = '0;
    inflight_release = '0;
    walk_valid       = 1'b0;
    walk_tid         = '0;
    walk_lane        = '0;
    retire           = '0;
    retire_cand      = '0;
    harden_cur       = '0;
    harden_nxt       = '0;
    harden_ahead     = '0;
    harden_hold      = '0;
    rb_start         = '0;
    rb_seq           = '0;
    ckstop           = '0;
    cmap_copy        = '0;
  endfunction

  function automatic void idle_inputs();
    clear_inputs();
    for (int t = 0; t < n_threads; t++) begin
      harden_cur[t]   = seq_t'(h_cur[t]);
      harden_nxt[t]   = seq_t'(harden_of(t));
      harden_ahead[t] = seq_t'(ahead_of(t, 1'b0, 0));
      harden_hold[t]  = 1'b1;
    end
  endfunction

  function automatic bit rb_any_walking();
    for (int t = 0; t < n_threads; t++) begin
      if (rb_walking[t]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the walk of thread t has ended, its effects are now exact
  function automatic void rb_finish(int t);
    for (int d = 0; d < n_doms; d++) begin
      for (int r = 0; r < pregs_of(d); r++) begin
        if (owner_tid[d][r] == t && owner[d][r] == OWN_UNDO) begin
          if (!design_free[d][r]) begin
            fail($sformatf("dom %0d reg %0d not freed by the walk of thread %0d", d, r, t));
          end
          owner[d][r] = OWN_FREE;
        end else if (owner_tid[d][r] == t && owner[d][r] == OWN_RESTORE) begin
          owner[d][r] = OWN_COMMITTED;
        end
      end
    end
    rb_walking[t] = 1'b0;
    rb_entries[t] = 0;
    rb_done_cycle[t] = cycle_cnt;
    cnt_done++;
  endfunction

  // done and busy against the model, at the start of a cycle
  function automatic void rb_check_outputs();
    for (int t = 0; t < n_threads; t++) begin
      if (rb_done[t]) begin
        if (!rb_walking[t]) begin
          fail($sformatf("done of thread %0d without a rollback", t));
        end else if (rb_exact[t] && cycle_cnt != rb_deadline[t]) begin
          fail(
              $sformatf(
              "empty rollback of thread %0d done at %0d, expected %0d", t, cycle_cnt, rb_deadline[t]
              ));
        end else if (cycle_cnt > rb_deadline[t]) begin
          fail($sformatf("walk of thread %0d done at %0d, bound %0d", t, cycle_cnt, rb_deadline[t]
               ));
        end
        if (rb_walking[t]) begin
          rb_finish(t);
        end
      end else if (rb_walking[t] && cycle_cnt >= rb_deadline[t]) begin
        fail($sformatf("walk of thread %0d not done by %0d", t, rb_deadline[t]));
        rb_finish(t);
      end
      if (rb_busy[t] && !rb_walking[t]) begin
        fail($sformatf("thread %0d busy without a rollback", t));
      end
      if (rb_walking[t] && rb_entries[t] > 0 && !rb_done[t] && cycle_cnt > rb_start_cycle[t] &&
          !rb_busy[t]) begin
        fail($sformatf("thread %0d walking but not busy", t));
      end
    end
  endfunction

  // thread t moves its shadow entries at and after x into the walk buffer
  function automatic void rb_extract(int t, int x);
    int n;
    shadow_t moved[$];
    n = 0;
    for (int d = 0; d < n_doms; d++) begin
      moved.delete();
      foreach (shadow_q[d][i]) begin
        if (shadow_q[d][i].tid == t && !shadow_q[d][i].hole && !seq_older(
                seq_t'(shadow_q[d][i].seq), seq_t'(x)
            )) begin
          shadow_q[d][i].hole = 1'b1;
          moved.push_back(shadow_q[d][i]);
        end
      end
      foreach (moved[i]) begin
        if (owner[d][moved[i].prev_tag] != OWN_SHADOW) begin
          fail($sformatf(
               "extracted prev reg %0d owner %0d", moved[i].prev_tag, owner[d][moved[i].prev_tag]));
        end
        owner[d][moved[i].prev_tag]     = OWN_RESTORE;
        owner_tid[d][moved[i].prev_tag] = t;
      end
      foreach (moved[i]) begin
        owner[d][moved[i].new_tag]     = OWN_UNDO;
        owner_tid[d][moved[i].new_tag] = t;
      end
      // with no walk buffer the walked rows leave the queue from its tail
      if (NUM_THREADS == 1) begin
        while (shadow_q[d].size() > 0 && shadow_q[d][$].hole && !stopped[t]) begin
          void'(shadow_q[d].pop_back());
        end
      end
      // reverse order, so the oldest previous mapping is the one left
      for (int i = moved.size() - 1; i >= 0; i--) begin
        cmap_m[t][d][moved[i].arch] = moved[i].prev_tag;
      end
      n += moved.size();
    end

    // the hardening delay line is trimmed below the target
    foreach (r_hist[t][i]) begin
      if (seq_older(seq_t'(x - 1), seq_t'(r_hist[t][i]))) begin
        r_hist[t][i] = (x - 1 + SEQ_MOD) % SEQ_MOD;
      end
    end
    if (seq_older(seq_t'(x - 1), seq_t'(retire_pt[t]))) begin
      retire_pt[t] = (x - 1 + SEQ_MOD) % SEQ_MOD;
    end

    if (rb_walking[t]) begin
      cnt_extend++;
    end else begin
      cnt_rollback++;
      rb_entries[t] = 0;
    end
    // a start of another thread may send the scan back to the head
    for (int u = 0; u < n_threads; u++) begin
      if (u != t && rb_walking[u] && !rb_exact[u] && rb_deadline[u] < cycle_cnt + WALK_BOUND) begin
        rb_deadline[u] = cycle_cnt + WALK_BOUND;
      end
    end
    rb_exact[t]   = !rb_walking[t] && n == 0;
    rb_walking[t] = 1'b1;
    rb_entries[t] += n;
    rb_start_cycle[t] = cycle_cnt;
    rb_deadline[t] = cycle_cnt + ((n == 0 && rb_exact[t]) ? 1 : WALK_BOUND);
    rb_target[t] = x;
  endfunction

  // a check-stopped thread keeps its committed and walk registers until reset
  function automatic void rb_stop(int t);
    for (int d = 0; d < n_doms; d++) begin
      foreach (shadow_q[d][i]) begin
        if (shadow_q[d][i].tid == t && !shadow_q[d][i].hole) begin
          shadow_q[d][i].hole = 1'b1;
        end
      end
      for (int r = 0; r < pregs_of(d); r++) begin
        if (owner_tid[d][r] == t) begin
          if (owner[d][r] == OWN_UNDO || owner[d][r] == OWN_RESTORE) begin
            owner[d][r] = design_free[d][r] ? OWN_FREE : OWN_STOPPED;
          end else if (owner[d][r] == OWN_COMMITTED || owner[d][r] == OWN_SHADOW) begin
            owner[d][r] = OWN_STOPPED;
          end
        end
      end
    end
    for (int d = 0; d < n_doms; d++) begin
      stop_holes[d] = (NUM_THREADS == 1) && rb_walking[t];
    end
    rb_walking[t] = 1'b0;
    rb_entries[t] = 0;
    stopped[t]    = 1'b1;
  endfunction

  // a rollback target that the contract allows: unhardened and at most R + 1;
  // with the point held in the start cycle only the registered point counts
  function automatic int pick_target(int t, bit extend, bit held);
    int cands[$];
    int nxt;
    int lim;
    nxt = harden_of(t);
    lim = extend ? rb_target[t] : (retire_pt[t] + 1) % SEQ_MOD;
    for (int d = 0; d < n_doms; d++) begin
      foreach (shadow_q[d][i]) begin
        if (shadow_q[d][i].tid == t && !shadow_q[d][i].hole && (held || seq_older(
                seq_t'(nxt), seq_t'(shadow_q[d][i].seq)
            )) && seq_older(
                seq_t'(h_cur[t]), seq_t'(shadow_q[d][i].seq)
            ) && seq_older(
                seq_t'(shadow_q[d][i].seq), seq_t'(lim)
            )) begin
          cands.push_back(shadow_q[d][i].seq);
        end
      end
    end
    if (!extend && (held || seq_older(
            seq_t'(nxt), seq_t'(lim)
        )) && seq_older(
            seq_t'(h_cur[t]), seq_t'(lim)
        )) begin
      cands.push_back(lim);
    end
    return (cands.size() == 0) ? -1 : cands[rnd(cands.size())];
  endfunction

  // one clock cycle of stimulus, model and checks
  task automatic cycle();
    int kill_from[NUM_THREADS];
    bit restore_now;
    int restore_t;
    int restore_c;
    int walk_t;
    int pops[DOMS];
    int pushes[DOMS];
    int h_eff[NUM_THREADS];
    bit stop;
    int lane;
    uop_t u;
    uop_t killed[$];

    rb_check_outputs();
    clear_inputs();
    for (int t = 0; t < n_threads; t++) begin
      kill_from[t]    = -1;
      harden_cur[t]   = seq_t'(h_cur[t]);
      harden_nxt[t]   = seq_t'(harden_of(t));
      harden_ahead[t] = seq_t'(ahead_of(t, p_rb[t] && !p_ckstop[t], p_rb_seq[t]));
      harden_hold[t]  = p_hold[t];
      h_eff[t]        = p_hold[t] ? h_cur[t] : harden_of(t);
      if (p_ckstop[t]) begin
        p_release[t] = 1'b1;
        p_rb[t]      = 1'b0;
        ckstop[t]    = 1'b1;
      end
      if (p_rb[t]) begin
        p_release[t] = 1'b1;
        rb_start[t]  = 1'b1;
        rb_seq[t]    = seq_t'(p_rb_seq[t]);
      end
    end
    for (int d = 0; d < n_doms; d++) begin
      granted[d] = 0;
      pushes[d]  = 0;
    end
    retired_n   = 0;
    restore_now = 1'b0;
    restore_t   = 0;
    restore_c   = 0;

    // branch resolution
    if (p_resolve && p_resolve_idx < rob[p_resolve_tid].size()) begin
      u = rob[p_resolve_tid][p_resolve_idx];
      rob[p_resolve_tid][p_resolve_idx].resolved = 1'b1;
      rob[p_resolve_tid][p_resolve_idx].ckpt = -1;
      if (!p_mispredict) begin
        if (u.ckpt >= 0) begin
          ckpt_free[p_resolve_tid][u.ckpt] = 1'b1;
        end
      end else begin
        kill_from[p_resolve_tid] = p_resolve_idx + 1;
        if (u.ckpt >= 0) begin
          restore_now = 1'b1;
          restore_t = p_resolve_tid;
          restore_c = u.ckpt;
          ckpt_free[p_resolve_tid][u.ckpt] = 1'b1;
        end
      end
    end
    for (int t = 0; t < n_threads; t++) begin
      if (p_release[t]) begin
        kill_from[t] = 0;
        inflight_release[t] = 1'b1;
        cnt_release++;
      end
    end

    // kills, younger checkpoints go with their branches
    for (int t = 0; t < n_threads; t++) begin
      if (kill_from[t] >= 0) begin
        killed.delete();
        while (rob[t].size() > kill_from[t]) begin
          u = rob[t].pop_back();
          killed.push_back(u);
          if (u.ckpt >= 0) begin
            ckpt_free[t][u.ckpt] = 1'b1;
          end
        end
        if (p_release[t] || (restore_now && restore_t == t)) begin
          walk_list[t].delete();
        end else begin
          foreach (killed[i]) begin
            if (killed[i].dst) begin
              walk_list[t].push_back(killed[i]);
            end
          end
        end
      end
    end
    if (restore_now) begin
      cnt_restore++;
      ckpt_restore     = 1'b1;
      ckpt_restore_tid = tid_t'(restore_t);
      ckpt_restore_id  = ckpt_id_t'(restore_c);
    end

    // one walk row, youngest entries first, lane 0 oldest
    walk_t = -1;
    for (int t = n_threads - 1; t >= 0; t--) begin
      if (walk_list[t].size() > 0 && kill_from[t] < 0) begin
        walk_t = t;
      end
    end
    if (walk_t >= 0) begin
      int n;
      n = (walk_list[walk_t].size() < WALK_W) ? walk_list[walk_t].size() : WALK_W;
      walk_valid = 1'b1;
      cnt_walk++;
      walk_tid = tid_t'(walk_t);
      for (int i = 0; i < n; i++) begin
        u                        = walk_list[walk_t].pop_front();
        lane                     = n - 1 - i;
        walk_lane[lane].valid    = 1'b1;
        walk_lane[lane].fp       = u.fp;
        walk_lane[lane].arch     = areg_t'(u.arch);
        walk_lane[lane].new_tag  = {u.fp, preg_t'(u.new_tag)};
        walk_lane[lane].prev_tag = {u.fp, preg_t'(u.prev_tag)};
      end
    end

    // rename group, lanes beyond the availability carry no destination
    if (p_rename) begin
      int want[DOMS];
      for (int d = 0; d < n_doms; d++) want[d] = 0;
      for (int l = 0; l < p_lanes; l++) begin
        if (p_dst[l]) begin
          if (want[int'(p_fp[l])] >= avail_m[int'(p_fp[l])]) begin
            p_dst[l] = 1'b0;
          end else begin
            want[int'(p_fp[l])]++;
          end
        end
      end
      alloc_valid = 1'b1;
      alloc_tid   = tid_t'(p_rename_tid);
      for (int l = 0; l < p_lanes; l++) begin
        alloc_lane[l] = p_dst[l];
        alloc_fp[l]   = p_fp[l];
      end
    end
    #1;

    // shadow pops and room
    for (int d = 0; d < n_doms; d++) begin
      int depth_before;
      int free_pops;
      int room_free;
      int room_held;
      depth_before = shadow_q[d].size();

      // the room output counts the pops with no point held
      free_pops = 0;
      while (free_pops < RETIRE_W && free_pops < shadow_q[d].size()) begin
        shadow_t e;
        e = shadow_q[d][free_pops];
        if (!e.hole && seq_older(seq_t'(harden_of(e.tid)), seq_t'(e.seq))) begin
          break;
        end
        free_pops++;
      end

      // with one thread the walk reads the queue banks, so no row pops under it
      pops[d] = 0;
      while (pops[d] < RETIRE_W && shadow_q[d].size() > 0) begin
        shadow_t e;
        e = shadow_q[d][0];
        if (!e.hole && seq_older(seq_t'(h_eff[e.tid]), seq_t'(e.seq))) begin
          break;
        end
        if (NUM_THREADS == 1 && rb_walking[e.tid]) begin
          break;
        end
        void'(shadow_q[d].pop_front());
        if (!e.hole) begin
          if (owner[d][e.prev_tag] != OWN_SHADOW) begin
            fail($sformatf("pop of dom %0d reg %0d not in shadow", d, e.prev_tag));
          end
          owner[d][e.prev_tag] = OWN_FREE;
        end
        pops[d]++;
      end
      room_seen[d] = int'(shadow_room[d]);
      room_free = SHADOW_DEPTH - depth_before + free_pops;
      room_held = SHADOW_DEPTH - depth_before + pops[d];
      // rows that an in-place walk had not reached when the thread stopped
      // pop as holes, which the model dropped at the start
      if (stop_holes[d] && room_seen[d] == room_free) begin
        stop_holes[d] = 1'b0;
      end
      // the head rows are read again in the cycle a one-thread walk ends, so
      // the room of that cycle counts no pops
      if (rb_any_walking() || stop_holes[d] ||
          (NUM_THREADS == 1 && rb_done_cycle[0] == cycle_cnt)) begin
        if (room_seen[d] > room_free) begin
          fail($sformatf(
               "dom %0d shadow room %0d above the free rows %0d", d, room_seen[d], room_free));
        end
      end else begin
        if (room_seen[d] != room_free) begin
          fail($sformatf("dom %0d shadow room %0d, expected %0d", d, room_seen[d], room_free));
        end
        if (shadow_held_ok[d] != ((harden_hold == '0) || (room_held >= RETIRE_W))) begin
          fail($sformatf(
               "dom %0d held room flag %0b with room %0d under hold %b",
               d,
               shadow_held_ok[d],
               room_held,
               harden_hold
               ));
        end
      end
    end

    // rollback extraction and check-stop, after this cycle's pops
    for (int t = 0; t < n_threads; t++) begin
      if (p_ckstop[t]) begin
        rb_stop(t);
      end else if (p_rb[t]) begin
        rb_extract(t, p_rb_seq[t]);
      end
    end

    // retire from the head, within the room
    // under a hold the engine retires only if the held room takes a whole group
    if (p_retire && kill_from[p_retire_tid] != 0 && !rb_walking[p_retire_tid] &&
        !stopped[p_retire_tid] && ((harden_hold == '0) || (&shadow_held_ok))) begin
      int t;
      t = p_retire_tid;
      lane = 0;
      stop = 1'b0;
      while (!stop && lane < p_retire_n && lane < RETIRE_W && rob[t].size() > 0) begin
        u = rob[t][0];
        if ((u.branch && !u.resolved) || (kill_from[t] == 0)) begin
          stop = 1'b1;
        end else if (u.dst && pushes[int'(u.fp)] >= room_seen[int'(u.fp)]) begin
          stop = 1'b1;
        end else begin
          void'(rob[t].pop_front());
          if (u.dst) begin
            retire[lane].valid    = 1'b1;
            retire[lane].tid      = tid_t'(t);
            retire[lane].seq      = seq_t'(u.seq);
            retire[lane].fp       = u.fp;
            retire[lane].arch     = areg_t'(u.arch);
            retire[lane].new_tag  = {u.fp, preg_t'(u.new_tag)};
            retire[lane].prev_tag = {u.fp, preg_t'(u.prev_tag)};
            pushes[int'(u.fp)]++;
            leave_inflight(t, int'(u.fp), u.new_tag, OWN_COMMITTED);
            if (owner[int'(u.fp)][u.prev_tag] != OWN_COMMITTED) begin
              fail($sformatf("retire prev reg %0d not committed", u.prev_tag));
            end
            owner[int'(u.fp)][u.prev_tag] = OWN_SHADOW;
            cmap_m[t][int'(u.fp)][u.arch] = u.new_tag;
            shadow_q[int'(u.fp)].push_back('{tid: t, seq: u.seq, arch: u.arch,
                                           prev_tag: u.prev_tag, new_tag: u.new_tag, hole: 1'b0
                                           });
          end
          retire_pt[t] = u.seq;
          cnt_retire++;
          lane++;
          retired_n++;
        end
      end
    end

    // lanes after the retired ones may be push candidates, which are never written
    for (int l = 0; l < RETIRE_W; l++) begin
      retire_cand[l] = retire[l].valid || ((l >= retired_n) && ($urandom_range(1) == 1));
    end

    // walk frees
    if (walk_t >= 0) begin
      for (int l = 0; l < n_lanes; l++) begin
        if (walk_lane[l].valid) begin
          leave_inflight(walk_t, int'(walk_lane[l].fp), int'(walk_lane[l].new_tag[PREG_W-1:0]),
                         OWN_FREE);
        end
      end
    end

    // checkpoint restore and in-flight release
    freed_by_release = 0;
    if (restore_now) begin
      for (int d = 0; d < n_doms; d++) begin
        for (int r = 0; r < pregs_of(d); r++) begin
          if (ck_mask[restore_t][restore_c][d][r]) begin
            leave_inflight(restore_t, d, r, OWN_FREE);
            freed_by_release++;
          end
        end
      end
    end
    for (int t = 0; t < n_threads; t++) begin
      if (p_release[t]) begin
        for (int d = 0; d < n_doms; d++) begin
          for (int r = 0; r < pregs_of(d); r++) begin
            if (owner[d][r] == OWN_INFLIGHT && owner_tid[d][r] == t) begin
              leave_inflight(t, d, r, OWN_FREE);
              freed_by_release++;
            end
          end
        end
      end
    end

    // every register of a killed micro-op is free or waits for the walk
    for (int t = 0; t < n_threads; t++) begin
      if (kill_from[t] >= 0) begin
        for (int d = 0; d < n_doms; d++) begin
          for (int r = 0; r < pregs_of(d); r++) begin
            if (owner[d][r] == OWN_INFLIGHT && owner_tid[d][r] == t) begin
              bit found;
              found = 1'b0;
              foreach (rob[t][i]) begin
                found |= rob[t][i].dst && rob[t][i].fp == (d == DOM_FP) && rob[t][i].new_tag == r;
              end
              foreach (walk_list[t][i]) begin
                found |= walk_list[t][i].fp == (d == DOM_FP) && walk_list[t][i].new_tag == r;
              end
              if (!found) begin
                fail($sformatf("dom %0d reg %0d of a killed micro-op left in flight", d, r));
              end
            end
          end
        end
      end
    end

    // allocation
    if (p_rename) begin
      int t;
      int ck;
      t  = p_rename_tid;
      ck = -1;
      if (p_branch_lane >= 0 && p_ckpt) begin
        ck = first_free_ckpt(t);
      end
      for (int l = 0; l < p_lanes; l++) begin
        u.seq      = (row_cnt[t] * RENAME_W + l) % SEQ_MOD;
        u.dst      = p_dst[l];
        u.fp       = p_fp[l];
        u.arch     = p_arch[l];
        u.branch   = (l == p_branch_lane);
        u.ckpt     = u.branch ? ck : -1;
        u.resolved = 1'b0;
        u.new_tag  = 0;
        u.prev_tag = 0;
        if (u.dst) begin
          int d;
          d = int'(u.fp);
          u.prev_tag = prev_of(t, u.fp, u.arch);
          u.new_tag = int'(new_tag[l][PREG_W-1:0]);
          if (new_tag[l][PTAG_W-1] != u.fp) begin
            fail($sformatf("lane %0d tag %0h has the wrong domain", l, new_tag[l]));
          end
          if (u.new_tag < pregs_of(
                  d
              ) && owner[d][u.new_tag] == OWN_UNDO && design_free[d][u.new_tag]) begin
            owner[d][u.new_tag] = OWN_FREE;
          end
          if (u.new_tag >= pregs_of(d) || owner[d][u.new_tag] != OWN_FREE) begin
            fail($sformatf(
                 "lane %0d allocated dom %0d reg %0d owned by %0d",
                 l,
                 d,
                 u.new_tag,
                 owner[d][u.new_tag]
                 ));
          end
          if (granted[d] >= avail_m[d]) begin
            fail($sformatf("lane %0d allocates beyond the availability", l));
          end
          owner[d][u.new_tag]     = OWN_INFLIGHT;
          owner_tid[d][u.new_tag] = t;
          granted[d]++;
          cnt_alloc++;
          for (int c = 0; c < n_ckpt; c++) begin
            if (ck_live[t][c]) begin
              ck_mask[t][c][d][u.new_tag] = 1'b1;
            end
          end
        end
        rob[t].push_back(u);
      end
      row_cnt[t]++;
      if (ck >= 0) begin
        ckpt_alloc      = 1'b1;
        ckpt_alloc_tid  = tid_t'(t);
        ckpt_alloc_id   = ckpt_id_t'(ck);
        ckpt_alloc_lane = LANE_W'(p_branch_lane);
      end
    end
    #1;

    for (int d = 0; d < n_doms; d++) begin
      avail_seen[d] = int'(avail[d]);
      if (avail_seen[d] > RENAME_W || avail_seen[d] > free_count(d)) begin
        fail($sformatf("dom %0d avail %0d with %0d free", d, avail_seen[d], free_count(d)));
      end
    end

    // checkpoint live state after this cycle
    for (int t = 0; t < n_threads; t++) begin
      for (int c = 0; c < n_ckpt; c++) begin
        if (ckpt_free[t][c]) begin
          ck_live[t][c] = 1'b0;
          for (int d = 0; d < n_doms; d++) begin
            for (int r = 0; r < n_max_pregs; r++) begin
              ck_mask[t][c][d][r] = 1'b0;
            end
          end
        end
      end
      if (ckpt_alloc && int'(ckpt_alloc_tid) == t) begin
        ck_live[t][int'(ckpt_alloc_id)] = 1'b1;
      end
      h_cur[t] = h_eff[t];
      r_hist[t].push_back(retire_pt[t]);
      if (r_hist[t].size() > 2 * HARDEN_DELAY) begin
        void'(r_hist[t].pop_front());
      end
    end

    @(posedge clk);
    cycle_cnt++;
    #1;
    for (int d = 0; d < n_doms; d++) begin
      avail_m[d] = avail_seen[d];
    end
    check_state();
    clear_plan();
  endtask

  // one process runs every cycle, so the large task has a single call site
  bit step_req;

  task automatic step();
    step_req = 1'b1;
    wait (!step_req);
  endtask

  initial begin
    step_req = 1'b0;
    forever begin
      wait (step_req);
      cycle();
      step_req = 1'b0;
    end
  end

  // every register has exactly one owner in the model, and the design agrees
  // on the free and in-flight ones; a walked register may be free early
  function automatic void check_state();
    for (int d = 0; d < n_doms; d++) begin
      for (int r = 0; r < pregs_of(d); r++) begin
        if (owner[d][r] != OWN_UNDO && design_free[d][r] != (owner[d][r] == OWN_FREE)) begin
          fail($sformatf(
               "dom %0d reg %0d free %0b, model owner %0d", d, r, design_free[d][r], owner[d][r]));
        end
        if (design_inflight[d][r] != (owner[d][r] == OWN_INFLIGHT)) begin
          fail($sformatf(
               "dom %0d reg %0d in flight %0b, model owner %0d",
               d,
               r,
               design_inflight[d][r],
               owner[d][r]
               ));
        end
      end
    end
    for (int t = 0; t < n_threads; t++) begin
      if (rb_walking[t] || stopped[t]) continue;
      for (int d = 0; d < n_doms; d++) begin
        for (int a = 0; a < n_arch; a++) begin
          if (cmap[t][d][a] != {d == DOM_FP, preg_t'(cmap_m[t][d][a])}) begin
            fail($sformatf(
                 "cmap t%0d d%0d a%0d is %0h, expected %0h", t, d, a, cmap[t][d][a], cmap_m[t][d][a]
                 ));
          end
        end
      end
    end
    if (err.valid) begin
      fail($sformatf("unexpected error report, source %0d index %0d", err.src, err.index));
    end
  endfunction

  task automatic do_reset();
    clear_inputs();
    clear_plan();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
  endtask

  // random plan for one cycle
  function automatic void plan_random(int rename_pct, int fp_pct, int branch_pct,
                                      int mispredict_pct, int release_pct);
    int t;
    int budget[DOMS];

    for (int d = 0; d < n_doms; d++) begin
      budget[d] = avail_m[d];
    end

    t = rnd(NUM_THREADS);
    if (rnd(100) < 60 && rob[t].size() > 0) begin
      p_resolve     = 1'b1;
      p_resolve_tid = t;
      p_resolve_idx = -1;
      foreach (rob[t][i]) begin
        if (rob[t][i].branch && !rob[t][i].resolved && p_resolve_idx < 0) begin
          if (rnd(100) < 50 || i == rob[t].size() - 1) begin
            p_resolve_idx = i;
          end
        end
      end
      if (p_resolve_idx < 0) begin
        p_resolve = 1'b0;
      end else begin
        p_mispredict = rnd(100) < mispredict_pct;
        if (p_mispredict && rob[t][p_resolve_idx].ckpt < 0 && walk_list[t].size() > 0) begin
          p_mispredict = 1'b0;
        end
      end
    end

    for (int tt = 0; tt < n_threads; tt++) begin
      if (rnd(1000) < release_pct * 10 && !(p_resolve && p_resolve_tid == tt)) begin
        p_release[tt] = 1'b1;
      end
    end

    // post-retire rollbacks, extensions and held hardening points
    if (rb_pct > 0) begin
      for (int tt = 0; tt < n_threads; tt++) begin
        int x;
        if (stopped[tt] || (p_resolve && p_resolve_tid == tt)) continue;
        p_hold[tt] = rnd(100) < hold_pct;
        if (!rb_walking[tt] && rnd(1000) < rb_pct * 10) begin
          x = pick_target(tt, 1'b0, p_hold[tt]);
          if (x >= 0) begin
            p_rb[tt]     = 1'b1;
            p_rb_seq[tt] = x;
          end
        end else if (rb_walking[tt] && rnd(100) < 15) begin
          x = pick_target(tt, 1'b1, p_hold[tt]);
          if (x >= 0) begin
            p_rb[tt]     = 1'b1;
            p_rb_seq[tt] = x;
          end
        end
      end
      if (NUM_THREADS > 1 && p_rb[0] && !rb_walking[n_threads-1] && !stopped[n_threads-1] &&
          !(p_resolve && p_resolve_tid == n_threads - 1) && rnd(
              100
          ) < 30) begin
        int x;
        x = pick_target(n_threads - 1, 1'b0, p_hold[n_threads-1]);
        if (x >= 0) begin
          p_rb[n_threads-1]     = 1'b1;
          p_rb_seq[n_threads-1] = x;
        end
      end
      for (int tt = 0; tt < n_threads; tt++) begin
        if (p_rb[tt]) p_release[tt] = 1'b1;
      end
    end

    t = rnd(NUM_THREADS);
    if (rnd(
            100
        ) < rename_pct && walk_list[t].size() == 0 && rob[t].size() < ROB_CAP && !p_release[t] &&
            !rb_walking[t] && !stopped[t] &&
            !(p_resolve && p_resolve_tid == t && p_mispredict)) begin
      p_rename     = 1'b1;
      p_rename_tid = t;
      p_lanes      = 1 + rnd(RENAME_W);
      p_ckpt       = rnd(100) < 50;
      for (int l = 0; l < p_lanes; l++) begin
        p_fp[l]   = FP_EN && (rnd(100) < fp_pct);
        p_arch[l] = p_fp[l] ? rnd(ARCH_REGS) : 1 + rnd(ARCH_REGS - 1);
        p_dst[l]  = (rnd(100) < 85) && (budget[int'(p_fp[l])] > 0);
        if (p_dst[l]) begin
          budget[int'(p_fp[l])]--;
        end
        // a branch ends its group
        if (rnd(100) < branch_pct) begin
          p_branch_lane = l;
          p_lanes       = l + 1;
        end
      end
    end

    p_retire     = 1'b1;
    p_retire_tid = rnd(NUM_THREADS);
    p_retire_n   = rnd(RENAME_W + 1);
  endfunction

  task automatic run_random(int seed, int cycles, int fp_pct, int mispredict_pct, int release_pct);
    rng = 32'h9e3779b9 ^ seed;
    for (int i = 0; i < cycles; i++) begin
      plan_random(85, fp_pct, 20, mispredict_pct, release_pct);
      step();
    end
  endtask

  // drain a thread through retire and hardening
  task automatic drain();
    for (int i = 0; i < 400; i++) begin
      clear_plan();
      p_retire     = 1'b1;
      p_retire_tid = i % NUM_THREADS;
      p_retire_n   = RETIRE_W;
      for (int t = 0; t < n_threads; t++) begin
        foreach (rob[t][j]) begin
          if (rob[t][j].branch && !rob[t][j].resolved && !p_resolve) begin
            p_resolve     = 1'b1;
            p_resolve_tid = t;
            p_resolve_idx = j;
          end
        end
      end
      step();
    end
  endtask

  task automatic finish_test(string name, int err_before);
    if (errors == err_before) begin
      passed++;
      $display("tb_freelist: %s passed", name);
    end else begin
      failed++;
      $display("tb_freelist: %s FAILED", name);
    end
  endtask

  function automatic void plan_group(int t, int n, bit fp_mix, int branch_lane);
    p_rename      = 1'b1;
    p_rename_tid  = t;
    p_lanes       = (branch_lane >= 0) ? branch_lane + 1 : n;
    p_branch_lane = branch_lane;
    p_ckpt        = 1'b1;
    for (int l = 0; l < n; l++) begin
      p_dst[l]  = 1'b1;
      p_fp[l]   = fp_mix;
      p_arch[l] = 1 + rnd(ARCH_REGS - 1);
    end
  endfunction

  // tests
  task automatic test_reset_state();
    int e;
    e = errors;
    do_reset();
    for (int d = 0; d < n_doms; d++) begin
      if (avail[d] != 3'(RENAME_W)) fail("avail not full after reset");
      if (int'(shadow_room[d]) != SHADOW_DEPTH) fail("shadow room not full after reset");
    end
    check_state();
    plan_group(0, RENAME_W, 1'b0, -1);
    step();
    if (FP_EN) begin
      plan_group(NUM_THREADS - 1, RENAME_W, 1'b1, -1);
      step();
    end
    finish_test("reset_state", e);
  endtask

  // pools smaller than the shadow queue plus the refill loop cannot sustain four a cycle
  localparam bit LARGE_POOL = (INT_PREGS - ARCH_REGS * NUM_THREADS) >= 128;

  task automatic sustained(bit fp_mix, bit mixed, string name);
    int e;
    int stalls;
    int total;
    int retire_lag;
    retire_lag = LARGE_POOL ? 8 * RENAME_W / NUM_THREADS : 1;
    e = errors;
    do_reset();
    stalls = 0;
    total = 0;
    rng = 32'h1234 + 32'(fp_mix);
    for (int i = 0; i < 300; i++) begin
      plan_group(i % NUM_THREADS, RENAME_W, fp_mix, -1);
      if (mixed) begin
        for (int l = 0; l < n_lanes; l++) begin
          p_fp[l]   = FP_EN && (rnd(2) == 1);
          p_arch[l] = p_fp[l] ? rnd(ARCH_REGS) : 1 + rnd(ARCH_REGS - 1);
        end
      end
      for (int d = 0; d < n_doms; d++) begin
        if (avail_m[d] < RENAME_W) stalls++;
      end
      p_retire     = 1'b1;
      p_retire_tid = (i + 1) % NUM_THREADS;
      p_retire_n   = (rob[p_retire_tid].size() >= retire_lag) ? RETIRE_W : 0;
      step();
      for (int d = 0; d < n_doms; d++) begin
        total += granted[d];
      end
    end
    $display("MEASURE %s: %0d registers in 300 cycles, %0d cycles with avail below 4", name, total,
             stalls);
    if (LARGE_POOL && stalls != 0) fail($sformatf("%0d cycles with avail below 4", stalls));
    if (LARGE_POOL && total != 300 * RENAME_W) fail("groups not fully allocated");
    drain();
    finish_test(name, e);
  endtask

  task automatic test_shadow_rate();
    int e;
    int low_room;
    int full;
    e = errors;
    do_reset();
    low_room = 0;
    full = 0;
    for (int i = 0; i < 200; i++) begin
      plan_group(0, RENAME_W, 1'b0, -1);
      p_retire     = 1'b1;
      p_retire_tid = 0;
      p_retire_n   = (i >= 1) ? RETIRE_W : 0;
      step();
      if (room_seen[DOM_INT] < RETIRE_W) low_room++;
      if (shadow_q[DOM_INT].size() == SHADOW_DEPTH) full++;
      if (LARGE_POOL && i >= 20 && room_seen[DOM_INT] != RETIRE_W) begin
        fail("room not exactly 4 at steady state");
      end
    end
    $display("MEASURE shadow_full_rate: queue full in %0d of 200 cycles", full);
    if (low_room != 0) fail($sformatf("%0d cycles with room below 4", low_room));
    if (LARGE_POOL && full < 150) fail($sformatf("queue full in only %0d cycles", full));
    drain();
    finish_test("shadow_full_rate", e);
  endtask

  task automatic test_ckpt_exhaust();
    int e;
    int idx_old;
    int branch_idx[NUM_CKPT+6];
    e = errors;
    do_reset();
    rng = 32'h5151;

    // every group ends with its branch, checkpoints run out after NUM_CKPT groups
    for (int i = 0; i < NUM_CKPT + 6; i++) begin
      plan_group(0, RENAME_W, 1'b0, i % RENAME_W);
      if (FP_EN) p_fp[0] = 1'b1;
      step();
      branch_idx[i] = rob[0].size() - 1;
    end
    for (int c = 0; c < n_ckpt; c++) begin
      if (!ck_live[0][c]) fail("checkpoints not exhausted");
    end

    // youngest branch without a checkpoint mispredicts, walk runs to the end
    p_resolve     = 1'b1;
    p_resolve_tid = 0;
    p_resolve_idx = branch_idx[NUM_CKPT+4];
    p_mispredict  = 1'b1;
    if (!rob[0][p_resolve_idx].branch || rob[0][p_resolve_idx].ckpt >= 0) begin
      fail("expected a branch without checkpoint in the younger groups");
    end
    step();
    while (walk_list[0].size() > 0) step();

    // then an older checkpoint restores, registers already walked are not freed again
    idx_old = branch_idx[NUM_CKPT-2];
    if (rob[0][idx_old].ckpt < 0) fail("expected a checkpoint on the older branch");
    p_resolve     = 1'b1;
    p_resolve_tid = 0;
    p_resolve_idx = idx_old;
    p_mispredict  = 1'b1;
    step();

    // second round: restore an older checkpoint while a walk is still pending
    for (int i = 0; i < NUM_CKPT + 6; i++) begin
      plan_group(0, RENAME_W, 1'b0, (i + 1) % RENAME_W);
      step();
    end
    p_resolve     = 1'b1;
    p_resolve_tid = 0;
    p_resolve_idx = rob[0].size() - 14;
    while (!rob[0][p_resolve_idx].branch) p_resolve_idx--;
    p_mispredict = 1'b1;
    if (rob[0][p_resolve_idx].ckpt >= 0) fail("expected a branch without checkpoint");
    step();
    step();
    idx_old = 2 * RENAME_W;
    while (rob[0][idx_old].ckpt < 0) idx_old++;
    p_resolve     = 1'b1;
    p_resolve_tid = 0;
    p_resolve_idx = idx_old;
    p_mispredict  = 1'b1;
    step();
    if (walk_list[0].size() != 0) fail("walk not abandoned by the restore");
    drain();
    finish_test("ckpt_exhaust_nested", e);
  endtask

  task automatic test_release_bypass(bit use_release);
    int e;
    int guard;
    e = errors;
    do_reset();
    rng = 32'h777;
    plan_group(0, RENAME_W, 1'b0, 0);
    step();
    guard = 0;
    while (free_count(
        DOM_INT
    ) > 0 && guard < 200) begin
      if (avail_m[DOM_INT] > 0) begin
        plan_group(0, avail_m[DOM_INT], 1'b0, -1);
      end
      step();
      guard++;
    end
    if (avail_m[DOM_INT] != 0) fail("integer pool not exhausted");
    p_resolve     = 1'b1;
    p_resolve_tid = 0;
    p_resolve_idx = 0;
    p_mispredict  = 1'b1;
    if (use_release) begin
      p_resolve    = 1'b0;
      p_release[0] = 1'b1;
    end
    step();
    if (freed_by_release < (INT_PREGS - ARCH_REGS * NUM_THREADS) / 2) begin
      fail($sformatf("only %0d registers released", freed_by_release));
    end
    if (avail_seen[DOM_INT] == 0) fail("released registers missing from the refill");
    step();
    if (avail_seen[DOM_INT] != RENAME_W) begin
      fail($sformatf("avail %0d the cycle after the release", avail_seen[DOM_INT]));
    end
    plan_group(0, RENAME_W, 1'b0, -1);
    step();
    drain();
    finish_test(use_release ? "inflight_release_bypass" : "ckpt_release_bypass", e);
  endtask

  task automatic test_inflight_release();
    int e;
    e = errors;
    do_reset();
    rng = 32'h4242;
    for (int i = 0; i < 30; i++) begin
      plan_group(i % NUM_THREADS, RENAME_W, FP_EN && (i % 3 == 0), (i % 5 == 0) ? 1 : -1);
      p_retire     = 1'b1;
      p_retire_tid = (i + 1) % NUM_THREADS;
      p_retire_n   = (i % 4 == 0) ? 2 : 0;
      step();
    end
    p_release[0] = 1'b1;
    p_retire     = 1'b1;
    p_retire_tid = NUM_THREADS - 1;
    p_retire_n   = RETIRE_W;
    step();
    for (int c = 0; c < n_ckpt; c++) begin
      if (ck_live[0][c]) fail("checkpoint left live after release");
    end
    if (rob[0].size() != 0) fail("thread 0 not empty after release");
    for (int i = 0; i < 10; i++) begin
      plan_group(0, RENAME_W, 1'b0, -1);
      step();
    end
    drain();
    finish_test("inflight_release", e);
  endtask

  task automatic test_cmap_order();
    int e;
    int want;
    e = errors;
    do_reset();
    plan_group(0, RENAME_W, 1'b0, -1);
    for (int l = 0; l < n_lanes; l++) p_arch[l] = 7;
    step();
    want = rob[0][RENAME_W-1].new_tag;
    plan_group(0, RENAME_W, FP_EN, -1);
    p_arch[0] = 3;
    p_arch[1] = 5;
    p_arch[2] = 3;
    p_arch[3] = 5;
    step();
    p_retire     = 1'b1;
    p_retire_tid = 0;
    p_retire_n   = RETIRE_W;
    step();
    p_retire     = 1'b1;
    p_retire_tid = 0;
    p_retire_n   = RETIRE_W;
    step();
    if (int'(cmap[0][DOM_INT][7][PREG_W-1:0]) != want) fail("last lane did not win");
    drain();
    finish_test("cmap_lane_order", e);
  endtask

  task automatic expect_err(err_src_e src, logic [7:0] index, string what);
    @(posedge clk);
    #1;
    if (!err.valid || err.src != src || err.index != index) begin
      fail($sformatf(
           "%s: error %0b source %0d index %0h, expected %0d %0h",
           what,
           err.valid,
           err.src,
           err.index,
           src,
           index
           ));
    end
  endtask

  task automatic expect_err_now(err_src_e src, logic [7:0] index, string what);
    #1;
    if (!err.valid || err.src != src || err.index != index) begin
      fail($sformatf(
           "%s: error %0b source %0d index %0h, expected %0d %0h",
           what,
           err.valid,
           err.src,
           err.index,
           src,
           index
           ));
    end
  endtask

  function automatic void expect_quiet(string what);
    if (err.valid) begin
      fail($sformatf("%s: error source %0d index %0h before any read", what, err.src, err.index));
    end
  endfunction

  // a few renamed and retired groups, then idle until the allocation queue is full
  task automatic parity_setup();
    do_reset();
    for (int i = 0; i < 8; i++) begin
      plan_group(0, RENAME_W, 1'b0, -1);
      p_retire     = 1'b1;
      p_retire_tid = 0;
      p_retire_n   = (i > 2) ? RETIRE_W : 0;
      step();
    end
    idle_inputs();
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      #1;
    end
    if (dut.g_domain[0].u_domain.u_pool.count_r != 4'd8) fail("allocation queue not full");
  endtask

  // one group of the given lanes from thread 0, outside the model
  task automatic raw_alloc(int lanes);
    alloc_valid = 1'b1;
    alloc_tid   = '0;
    alloc_lane  = RENAME_W'((1 << lanes) - 1);
    alloc_fp    = '0;
    @(posedge clk);
    #1;
    alloc_valid = 1'b0;
    alloc_lane  = '0;
  endtask

  // every array reports a flip only where it is read
  task automatic test_parity();
    int e;
    int head;
    int row;
    int ck;
    e = errors;

    // a free-vector bank at refill
    parity_setup();
    dut.g_domain[0].u_domain.u_pool.free_par_r[2] = ~dut.g_domain[0].u_domain.u_pool.free_par_r[2];
    #1;
    expect_quiet("free vector bank 2");
    raw_alloc(1);
    expect_err_now(ES_FREE_LIST, 8'h02, "free vector bank 2 at refill");

    // a queue entry once it is among the next four handed out
    parity_setup();
    head = int'(dut.g_domain[0].u_domain.u_pool.head_r);
    row = (head + 5) % 8;
    dut.g_domain[0].u_domain.u_pool.queue_par_r[row] =
        ~dut.g_domain[0].u_domain.u_pool.queue_par_r[row];
    #1;
    expect_quiet("allocation queue entry");
    raw_alloc(2);
    expect_err_now(ES_FREE_LIST, 8'h40 | 8'(row), "allocation queue entry offered");

    // the committed map at the copy into the speculative map
    parity_setup();
    force_map_parity(NUM_THREADS - 1, 9);
    #1;
    expect_quiet("committed map arch 9");
    cmap_copy[NUM_THREADS-1] = 1'b1;
    expect_err_now(ES_COMMIT_MAP, 8'h09, "committed map arch 9 at copy");
    if (err.tid_known != 1'b1 || int'(err.tid) != NUM_THREADS - 1) fail("map error thread");
    cmap_copy = '0;

    // a shadow row away from the head, then one in the head group
    parity_setup();
    head = int'(shadow_head);
    if (shadow_count < 7) fail("too few shadow rows");
    row = (head + 6) % SHADOW_DEPTH;
    force_row_parity(row);
    #1;
    expect_quiet("shadow row behind the head group");
    force_row_parity(row);
    row = (head + 1) % SHADOW_DEPTH;
    force_row_parity(row);
    expect_err_now(ES_SHADOW, 8'(row), "shadow row in the head group");
    if (err.tid_known != 1'b1 || err.tid != 0) fail("shadow error thread");
    force_row_parity(row);
    #1;
    if (err.valid) fail("error report stays after the flip is undone");

    // the in-flight mask at its release
    parity_setup();
    dut.g_domain[0].u_domain.u_masks.inflight_par_r[0][1] =
        ~dut.g_domain[0].u_domain.u_masks.inflight_par_r[0][1];
    #1;
    expect_quiet("in-flight mask word 1");
    inflight_release[0] = 1'b1;
    expect_err_now(ES_FREE_LIST, 8'h20 | 8'(NUM_CKPT), "in-flight mask at release");
    inflight_release = '0;

    // a checkpoint mask at its restore
    do_reset();
    ck = first_free_ckpt(0);
    plan_group(0, RENAME_W, 1'b0, 1);
    step();
    plan_group(0, RENAME_W, 1'b0, -1);
    step();
    idle_inputs();
    if (!ck_live[0][ck]) fail("no checkpoint taken");
    dut.g_domain[0].u_domain.u_masks.ckpt_par_r[0][ck][0] =
        ~dut.g_domain[0].u_domain.u_masks.ckpt_par_r[0][ck][0];
    #1;
    expect_quiet("checkpoint mask word 0");
    ckpt_restore     = 1'b1;
    ckpt_restore_tid = '0;
    ckpt_restore_id  = ckpt_id_t'(ck);
    expect_err_now(ES_FREE_LIST, 8'h20 | 8'(ck), "checkpoint mask at restore");
    ckpt_restore = 1'b0;

    do_reset();
    finish_test("parity_errors", e);
  endtask

  // flips in the walk buffer and in the committed map while a walk runs
  task automatic test_parity_rollback();
    int e;
    int row;
    e = errors;
    do_reset();
    rng = 32'h8383;
    fill_window(0, 8, 1'b0);
    p_rb[0]     = 1'b1;
    p_rb_seq[0] = oldest_unhardened(0, DOM_INT);
    p_hold[0]   = 1'b1;
    step();
    idle_inputs();

    // a row under the walk, which the buffer scan reaches from the oldest
    // held row and the in-place walk from the tail
    row = -1;
    for (int k = 0; k < 2 * SHADOW_DEPTH / WALK_W && row < 0; k++) begin
      for (int j = WALK_W - 1; j >= 0; j--) begin
        if (shadow_walk_held[j]) begin
          row = int'(shadow_walk_row[j]);
        end
      end
      if (row < 0) begin
        step();
        idle_inputs();
      end
    end
    if (row < 0) fail("no row under the walk");
    if (NUM_THREADS > 1 && !shadow_held[row]) begin
      fail("row under the walk not in the walk buffer");
    end
    if (!rb_busy[0]) fail("walk not running");
    force_row_parity(row);
    expect_err_now(ES_SHADOW, {2'b01, 6'(row)}, "walk buffer row");
    if (err.tid_known != 1'b1 || err.tid != 0) fail("walk buffer error thread");
    force_row_parity(row);
    #1;
    if (err.valid) fail("error report stays after the walk buffer flip is undone");

    // the map is read by the copy that follows the walk
    force_map_parity(0, 5);
    #1;
    expect_quiet("committed map during the walk");
    if (!rb_busy[0]) fail("walk not running during the map flip");
    cmap_copy[0] = 1'b1;
    expect_err_now(ES_COMMIT_MAP, 8'h05, "committed map at copy");
    if (err.tid_known != 1'b1 || err.tid != 0) fail("map error thread");
    cmap_copy = '0;
    do_reset();
    finish_test("parity_rollback", e);
  endtask

  // queue pointers and counts: a flip is reported in the cycle it is made and
  // in the next one, and nothing is taken in, handed out, popped or pushed
  localparam int NUM_PTRS = 8;

  function automatic string ptr_name(int k);
    case (k)
      0: return "refill head";
      1: return "refill count";
      2: return "shadow head";
      3: return "shadow tail";
      4: return "shadow count";
      5: return "shadow pop step";
      6: return (NUM_THREADS > 1) ? "walk pointer" : "read base";
      default: return "shadow holes";
    endcase
  endfunction

  function automatic logic [7:0] ptr_index(int k);
    if (k < 2) return 8'h60 | 8'(k);
    return 8'(SHADOW_DEPTH + k - 2);
  endfunction

  task automatic test_ptr_parity();
    int e;
    e = errors;
    for (int k = 0; k < NUM_PTRS; k++) begin
      if (k == 7 && NUM_THREADS > 1) continue;
      parity_setup();

      // the scan pointer is only read while a row is held
      if (k == 6 && NUM_THREADS > 1) begin
        force_ptr(k, 0);
        #1;
        expect_quiet("walk pointer with no row held");
        force_ptr(k, 0);
        fill_window(0, 8, 1'b0);
        p_rb[0]     = 1'b1;
        p_rb_seq[0] = oldest_unhardened(0, DOM_INT);
        p_hold[0]   = 1'b1;
        step();
        idle_inputs();
        if (shadow_held == '0) fail("no row held for the walk pointer flip");
      end

      force_ptr(k, 0);
      expect_err_now((k < 2) ? ES_FREE_LIST : ES_SHADOW, ptr_index(k), ptr_name(k));
      if (err.tid_known) fail($sformatf("%s: error names a thread", ptr_name(k)));
      if (k < 2 && avail[0] != '0) fail($sformatf("%s: %0d registers offered", ptr_name(k), avail[0]));
      if (k >= 2 && shadow_held_ok[0]) fail($sformatf("%s: held room flag set", ptr_name(k)));

      // the design's own checks describe fault-free state, so they are off
      // until the reset that follows
      $assertoff;
      ptr_hold_state(k < 2);
      @(posedge clk);
      #1;
      expect_err_now((k < 2) ? ES_FREE_LIST : ES_SHADOW, ptr_index(k), {ptr_name(k), ", next cycle"});
      ptr_same_state(ptr_name(k));
      if (k == 6 && NUM_THREADS > 1 && !rb_busy[0]) fail("walk ended under a bad walk pointer");
      do_reset();
      $asserton;
    end
    finish_test("pointer_parity", e);
  endtask

  // state that must not move while a pointer is bad
  logic [MAX_PREGS-1:0] held_free;
  logic [MAX_PREGS-1:0] held_inflight;
  logic [SHADOW_W-1:0]  held_shadow_head;
  logic [SHADOW_W:0]    held_shadow_count;

  task automatic ptr_hold_state(bit alloc);
    idle_inputs();
    alloc_valid = alloc;
    alloc_tid   = '0;
    alloc_lane  = alloc ? '1 : '0;
    alloc_fp    = '0;
    held_free         = design_free[0];
    held_inflight     = design_inflight[0];
    held_shadow_head  = shadow_head;
    held_shadow_count = shadow_count;
  endtask

  function automatic void ptr_same_state(string what);
    if (design_free[0] != held_free) fail($sformatf("%s: free registers changed", what));
    if (design_inflight[0] != held_inflight) fail($sformatf("%s: allocation recorded", what));
    if (shadow_head != held_shadow_head || shadow_count != held_shadow_count)
      fail($sformatf("%s: shadow rows popped", what));
  endfunction

  // a generate index must be constant, so each row has its own flipper
  event                                  flip_event;
  int                                    flip_row_sel;
  logic [    SHADOW_W-1:0]               shadow_head;
  logic [      SHADOW_W:0]               shadow_count;
  logic [      WALK_W-1:0]               shadow_walk_held;
  logic [      WALK_W-1:0][SHADOW_W-1:0] shadow_walk_row;
  logic [SHADOW_DEPTH-1:0]               shadow_held;

  if (NUM_THREADS > 1) begin : g_flip_rows
    assign shadow_head      = dut.g_domain[0].u_domain.g_buffer.u_shadow.head_r;
    assign shadow_count     = dut.g_domain[0].u_domain.g_buffer.u_shadow.count_r;
    assign shadow_walk_held = dut.g_domain[0].u_domain.g_buffer.u_shadow.walk_held;
    assign shadow_walk_row  = dut.g_domain[0].u_domain.g_buffer.u_shadow.walk_row;
    assign shadow_held      = dut.g_domain[0].u_domain.g_buffer.u_shadow.held_r;

    for (genvar g = 0; g < SHADOW_DEPTH; g++) begin : g_flip
      always @(flip_event) begin
        if (flip_row_sel == g) begin
          dut.g_domain[0].u_domain.g_buffer.u_shadow.g_row[g].par_q =
              ~dut.g_domain[0].u_domain.g_buffer.u_shadow.g_row[g].par_q;
        end
      end
    end

    always @(ptr_event) begin
      case (ptr_sel)
        2: dut.g_domain[0].u_domain.g_buffer.u_shadow.head_r[ptr_bit] =
               ~dut.g_domain[0].u_domain.g_buffer.u_shadow.head_r[ptr_bit];
        3: dut.g_domain[0].u_domain.g_buffer.u_shadow.tail_r[ptr_bit] =
               ~dut.g_domain[0].u_domain.g_buffer.u_shadow.tail_r[ptr_bit];
        4: dut.g_domain[0].u_domain.g_buffer.u_shadow.count_r[ptr_bit] =
               ~dut.g_domain[0].u_domain.g_buffer.u_shadow.count_r[ptr_bit];
        5: dut.g_domain[0].u_domain.g_buffer.u_shadow.pop_step_r[ptr_bit] =
               ~dut.g_domain[0].u_domain.g_buffer.u_shadow.pop_step_r[ptr_bit];
        6: dut.g_domain[0].u_domain.g_buffer.u_shadow.g_buffer.walk_r[ptr_bit] =
               ~dut.g_domain[0].u_domain.g_buffer.u_shadow.g_buffer.walk_r[ptr_bit];
        default: ;
      endcase
    end
  end else begin : g_flip_banks
    // rows sit in eight banks, row r in bank r % 8; a row held in the read
    // register is flipped there too, so the check sees it in the same cycle
    localparam int FLIP_BANKS = 2 * RETIRE_W;
    localparam int PAR_BIT = THREAD_W + SEQ_W + ARCH_W + 2 * PREG_W;

    assign shadow_head      = dut.g_domain[0].u_domain.g_tail.u_shadow.head_r;
    assign shadow_count     = dut.g_domain[0].u_domain.g_tail.u_shadow.count_r;
    assign shadow_walk_held = dut.g_domain[0].u_domain.g_tail.u_shadow.walk_held;
    assign shadow_walk_row  = dut.g_domain[0].u_domain.g_tail.u_shadow.walk_row;
    assign shadow_held      = '0;

    always @(ptr_event) begin
      case (ptr_sel)
        2: dut.g_domain[0].u_domain.g_tail.u_shadow.head_r[ptr_bit] =
               ~dut.g_domain[0].u_domain.g_tail.u_shadow.head_r[ptr_bit];
        3: dut.g_domain[0].u_domain.g_tail.u_shadow.tail_r[ptr_bit] =
               ~dut.g_domain[0].u_domain.g_tail.u_shadow.tail_r[ptr_bit];
        4: dut.g_domain[0].u_domain.g_tail.u_shadow.count_r[ptr_bit] =
               ~dut.g_domain[0].u_domain.g_tail.u_shadow.count_r[ptr_bit];
        5: dut.g_domain[0].u_domain.g_tail.u_shadow.pop_step_r[ptr_bit] =
               ~dut.g_domain[0].u_domain.g_tail.u_shadow.pop_step_r[ptr_bit];
        6: dut.g_domain[0].u_domain.g_tail.u_shadow.base_r[ptr_bit] =
               ~dut.g_domain[0].u_domain.g_tail.u_shadow.base_r[ptr_bit];
        7: dut.g_domain[0].u_domain.g_tail.u_shadow.holes_r[ptr_bit] =
               ~dut.g_domain[0].u_domain.g_tail.u_shadow.holes_r[ptr_bit];
        default: ;
      endcase
    end

    for (genvar b = 0; b < FLIP_BANKS; b++) begin : g_flip
      always @(flip_event) begin
        if (flip_row_sel % FLIP_BANKS == b) begin
          int base;
          base = int'(dut.g_domain[0].u_domain.g_tail.u_shadow.base_r);
          dut.g_domain[0].u_domain.g_tail.u_shadow.g_bank[b].u_ram.g_macro.u_macro.mem_r[flip_row_sel / FLIP_BANKS][PAR_BIT] =
              ~dut.g_domain[0].u_domain.g_tail.u_shadow.g_bank[b].u_ram.g_macro.u_macro.mem_r[flip_row_sel / FLIP_BANKS][PAR_BIT];
          if ((flip_row_sel - base + SHADOW_DEPTH) % SHADOW_DEPTH < FLIP_BANKS) begin
            dut.g_domain[0].u_domain.g_tail.u_shadow.g_bank[b].u_ram.g_macro.u_macro.rdata_r[PAR_BIT] =
                ~dut.g_domain[0].u_domain.g_tail.u_shadow.g_bank[b].u_ram.g_macro.u_macro.rdata_r[PAR_BIT];
          end
        end
      end
    end
  end

  // with one thread every committed-map entry has its own gated register
  event map_event;
  int   map_tid_sel;
  int   map_arch_sel;

  if (NUM_THREADS > 1) begin : g_flip_map
    always @(map_event) begin
      dut.g_domain[0].u_domain.u_cmap.par_r[map_tid_sel][map_arch_sel] =
          ~dut.g_domain[0].u_domain.u_cmap.par_r[map_tid_sel][map_arch_sel];
    end
  end else begin : g_flip_map
    for (genvar a = 0; a < ARCH_REGS; a++) begin : g_flip
      always @(map_event) begin
        if (map_arch_sel == a) begin
          dut.g_domain[0].u_domain.u_cmap.g_write.g_entry[a].par_q =
              ~dut.g_domain[0].u_domain.u_cmap.g_write.g_entry[a].par_q;
        end
      end
    end
  end

  task automatic force_map_parity(int tid, int arch);
    map_tid_sel  = tid;
    map_arch_sel = arch;
    ->map_event;
    #0;
  endtask

  // pointer k of ptr_name, bit b
  event ptr_event;
  int   ptr_sel;
  int   ptr_bit;

  always @(ptr_event) begin
    if (ptr_sel == 0)
      dut.g_domain[0].u_domain.u_pool.head_r[ptr_bit] = ~dut.g_domain[0].u_domain.u_pool.head_r[ptr_bit];
    else if (ptr_sel == 1)
      dut.g_domain[0].u_domain.u_pool.count_r[ptr_bit] = ~dut.g_domain[0].u_domain.u_pool.count_r[ptr_bit];
  end

  task automatic force_ptr(int k, int b);
    ptr_sel = k;
    ptr_bit = b;
    ->ptr_event;
    #0;
  endtask

  task automatic force_row_parity(int row);
    flip_row_sel = row;
    ->flip_event;
    #0;
  endtask

  task automatic test_random(int seed, int fp_pct, int mispredict_pct, int release_pct,
                             string name);
    int e;
    e = errors;
    do_reset();
    cnt_alloc   = 0;
    cnt_retire  = 0;
    cnt_restore = 0;
    cnt_walk    = 0;
    cnt_release = 0;
    run_random(seed, 3000, fp_pct, mispredict_pct, release_pct);
    drain();
    $display("MEASURE %s: %0d allocated, %0d retired, %0d restores, %0d walk rows, %0d releases",
             name, cnt_alloc, cnt_retire, cnt_restore, cnt_walk, cnt_release);
    for (int d = 0; d < n_doms; d++) begin
      if (free_count(d) != pregs_of(d) - ARCH_REGS * NUM_THREADS) begin
        fail($sformatf("dom %0d has %0d free after drain", d, free_count(d)));
      end
    end
    finish_test(name, e);
  endtask

  // retire groups of thread t with its hardening point held, so the window fills
  task automatic fill_window(int t, int cycles, bit fp_mix);
    for (int i = 0; i < cycles; i++) begin
      plan_group(t, RENAME_W, 1'b0, -1);
      if (fp_mix) begin
        for (int l = 0; l < n_lanes; l++) begin
          p_fp[l]   = FP_EN && (rnd(2) == 1);
          p_arch[l] = p_fp[l] ? rnd(ARCH_REGS) : 1 + rnd(ARCH_REGS - 1);
        end
      end
      p_hold[t]    = 1'b1;
      p_retire     = 1'b1;
      p_retire_tid = t;
      p_retire_n   = RETIRE_W;
      step();
    end
  endtask

  // the caller holds the hardening point in the start cycle
  function automatic int oldest_unhardened(int t, int d);
    foreach (shadow_q[d][i]) begin
      if (shadow_q[d][i].tid == t && !shadow_q[d][i].hole && seq_older(
              seq_t'(h_cur[t]), seq_t'(shadow_q[d][i].seq)
          )) begin
        return shadow_q[d][i].seq;
      end
    end
    return -1;
  endfunction

  function automatic int thread_entries(int t, int d);
    int n;
    n = 0;
    foreach (shadow_q[d][i]) begin
      n += int'(shadow_q[d][i].tid == t && !shadow_q[d][i].hole);
    end
    return n;
  endfunction

  // every free register of the model, after a drain
  function automatic void check_drained(string what);
    for (int d = 0; d < n_doms; d++) begin
      int stuck;
      stuck = 0;
      for (int r = 0; r < pregs_of(d); r++) begin
        stuck += int'(owner[d][r] == OWN_STOPPED);
      end
      if (free_count(d) != pregs_of(d) - ARCH_REGS * NUM_THREADS - stuck + stuck_committed(d)) begin
        fail($sformatf("%s: dom %0d has %0d free after drain", what, d, free_count(d)));
      end
    end
  endfunction

  function automatic int stuck_committed(int d);
    int n;
    n = 0;
    for (int t = 0; t < n_threads; t++) begin
      if (stopped[t]) n += ARCH_REGS;
    end
    return n;
  endfunction

  // a full window of one thread rolled back to its oldest entry, the other
  // thread retiring through the holes
  task automatic test_rollback_full();
    int e;
    int x;
    int start;
    int walk_cycles;
    int other_retired;
    e = errors;
    do_reset();
    rng = 32'h3131;
    fill_window(0, 16, 1'b0);
    if (thread_entries(0, DOM_INT) != SHADOW_DEPTH) begin
      fail($sformatf(
           "window holds %0d entries, expected %0d", thread_entries(0, DOM_INT), SHADOW_DEPTH));
    end
    x = oldest_unhardened(0, DOM_INT);
    if (NUM_THREADS > 1) begin
      for (int i = 0; i < 2; i++) begin
        plan_group(n_threads - 1, RENAME_W, 1'b0, -1);
        p_hold[0] = 1'b1;
        step();
      end
    end
    p_rb[0]     = 1'b1;
    p_rb_seq[0] = x;
    p_hold[0]   = 1'b1;
    step();
    start         = cycle_cnt - 1;
    other_retired = 0;
    while (rb_walking[0] && cycle_cnt < start + 40) begin
      p_hold[0] = 1'b1;
      if (NUM_THREADS > 1) begin
        plan_group(n_threads - 1, RENAME_W, 1'b0, -1);
        p_retire     = 1'b1;
        p_retire_tid = n_threads - 1;
        p_retire_n   = RETIRE_W;
      end
      step();
      other_retired += retired_n;
    end
    walk_cycles = rb_done_cycle[0] - start;
    $display(
        "MEASURE rollback_full: %0d entries, start to done %0d cycles, other thread retired %0d",
        SHADOW_DEPTH, walk_cycles, other_retired);
    if (walk_cycles > WALK_BOUND) fail($sformatf("walk took %0d cycles", walk_cycles));
    if (NUM_THREADS > 1 && other_retired < 8) fail("other thread did not retire during the walk");
    drain();
    check_drained("rollback_full");
    finish_test("rollback_full", e);
  endtask

  function automatic int middle_entry(int t, int d);
    int seqs[$];
    foreach (shadow_q[d][i]) begin
      if (shadow_q[d][i].tid == t && !shadow_q[d][i].hole) seqs.push_back(shadow_q[d][i].seq);
    end
    return (seqs.size() == 0) ? -1 : seqs[seqs.size()/2];
  endfunction

  // rollback into the middle of a window with both domains, then an older extension
  task automatic test_rollback_extend();
    int e;
    int x;
    e = errors;
    do_reset();
    rng = 32'h4747;
    fill_window(0, 10, 1'b1);
    x           = middle_entry(0, DOM_INT);
    p_rb[0]     = 1'b1;
    p_rb_seq[0] = x;
    p_hold[0]   = 1'b1;
    step();
    for (int i = 0; i < 2; i++) begin
      p_hold[0] = 1'b1;
      step();
    end
    x = pick_target(0, 1'b1, 1'b1);
    if (x < 0 || !rb_walking[0]) begin
      fail("no older target for the extension");
    end else begin
      p_rb[0]     = 1'b1;
      p_rb_seq[0] = x;
      p_hold[0]   = 1'b1;
      step();
    end
    while (rb_walking[0]) begin
      p_hold[0] = 1'b1;
      step();
    end
    if (cnt_extend == 0) fail("no extension seen");

    // an extension in the cycle of the last walk step; the inputs of the
    // previous step carry no start, so the design's next busy state predicts it
    fill_window(0, 6, 1'b1);
    x           = middle_entry(0, DOM_INT);
    p_rb[0]     = 1'b1;
    p_rb_seq[0] = x;
    p_hold[0]   = 1'b1;
    step();
    while (rb_walking[0]) begin
      p_hold[0] = 1'b1;
      if (dut.busy_r[0] && !dut.busy_nxt[0]) begin
        x = pick_target(0, 1'b1, 1'b1);
        if (x >= 0) begin
          p_rb[0]     = 1'b1;
          p_rb_seq[0] = x;
          cnt_last_step++;
        end
      end
      step();
    end
    if (cnt_last_step == 0) fail("no extension in the last walk step");

    // a start that finds no entry is done one cycle later
    p_rb[0]     = 1'b1;
    p_rb_seq[0] = (retire_pt[0] + 1) % SEQ_MOD;
    step();
    step();
    if (rb_walking[0]) fail("empty rollback still walking");
    drain();
    check_drained("rollback_extend");
    finish_test("rollback_extend", e);
  endtask

  // both threads roll back in one cycle and walk at once
  task automatic test_rollback_both_threads();
    int e;
    e = errors;
    do_reset();
    rng = 32'h5353;
    for (int i = 0; i < 12; i++) begin
      plan_group(i % NUM_THREADS, RENAME_W, 1'b0, -1);
      for (int l = 0; l < n_lanes; l++) begin
        p_fp[l]   = FP_EN && (rnd(3) == 0);
        p_arch[l] = p_fp[l] ? rnd(ARCH_REGS) : 1 + rnd(ARCH_REGS - 1);
      end
      for (int t = 0; t < n_threads; t++) p_hold[t] = 1'b1;
      p_retire     = 1'b1;
      p_retire_tid = (i + 1) % NUM_THREADS;
      p_retire_n   = RETIRE_W;
      step();
    end
    for (int t = 0; t < n_threads; t++) begin
      p_rb[t]     = 1'b1;
      p_rb_seq[t] = oldest_unhardened(t, DOM_INT);
      if (p_rb_seq[t] < 0) p_rb_seq[t] = (retire_pt[t] + 1) % SEQ_MOD;
      p_hold[t] = 1'b1;
    end
    step();
    if (NUM_THREADS > 1 && !(rb_busy[0] && rb_busy[NUM_THREADS-1])) begin
      fail("both threads not walking");
    end
    while (rb_any_walking()) begin
      for (int t = 0; t < n_threads; t++) p_hold[t] = 1'b1;
      step();
    end
    drain();
    check_drained("rollback_both_threads");
    finish_test("rollback_both_threads", e);
  endtask

  // check-stop in mid-walk, the other thread keeps popping and allocating
  task automatic test_ckstop_walk();
    int e;
    int other_alloc;
    int other_retired;
    e = errors;
    do_reset();
    rng = 32'h6161;
    fill_window(0, 10, 1'b1);
    p_rb[0]     = 1'b1;
    p_rb_seq[0] = oldest_unhardened(0, DOM_INT);
    p_hold[0]   = 1'b1;
    step();
    p_hold[0] = 1'b1;
    step();
    p_ckstop[0] = 1'b1;
    step();
    if (rb_busy[0]) fail("check-stopped thread still busy");
    other_alloc   = 0;
    other_retired = 0;
    for (int i = 0; i < 200; i++) begin
      if (NUM_THREADS > 1) begin
        plan_group(n_threads - 1, RENAME_W, FP_EN && (i % 4 == 0), -1);
        p_retire     = 1'b1;
        p_retire_tid = n_threads - 1;
        p_retire_n   = (rob[n_threads-1].size() > 8) ? RETIRE_W : 0;
      end
      step();
      other_retired += retired_n;
      for (int d = 0; d < n_doms; d++) other_alloc += granted[d];
    end
    $display("MEASURE ckstop_walk: other thread allocated %0d and retired %0d in 200 cycles",
             other_alloc, other_retired);
    if (NUM_THREADS > 1 && other_alloc < 400) fail("other thread starved after check-stop");
    for (int d = 0; d < n_doms; d++) begin
      foreach (shadow_q[d][i]) begin
        if (shadow_q[d][i].tid == 0 && !shadow_q[d][i].hole) fail("check-stopped entry left");
      end
    end
    drain();
    check_drained("ckstop_walk");
    finish_test("ckstop_walk", e);
  endtask

  // pops follow the held or the advanced hardening point
  task automatic test_hold_select();
    int e;
    int room_before;
    e = errors;
    do_reset();
    rng = 32'h7272;
    fill_window(0, 8, 1'b0);
    for (int i = 0; i < HARDEN_DELAY; i++) begin
      p_hold[0] = 1'b1;
      step();
    end
    room_before = room_seen[DOM_INT];
    p_hold[0]   = 1'b1;
    step();
    if (room_seen[DOM_INT] != room_before) fail("held point popped entries");
    step();
    // the room counts the pops of its own cycle with no point held, so the
    // pops of the released cycle show in the room of the cycle after
    p_hold[0] = 1'b1;
    step();
    if (room_seen[DOM_INT] <= room_before) fail("released point popped nothing");
    for (int i = 0; i < 60; i++) begin
      plan_group(0, RENAME_W, 1'b0, -1);
      p_retire     = 1'b1;
      p_retire_tid = 0;
      p_retire_n   = RETIRE_W;
      p_hold[0]    = (i % 3) != 0;
      step();
    end
    drain();
    check_drained("hold_select");
    finish_test("hold_select", e);
  endtask

  task automatic test_random_rollback(int seed, int pct, string name);
    int e;
    e = errors;
    do_reset();
    cnt_rollback = 0;
    cnt_extend   = 0;
    cnt_done     = 0;
    rb_pct       = pct;
    hold_pct     = 20;
    run_random(seed, 3000, 30, 10, 0);
    rb_pct   = 0;
    hold_pct = 0;
    drain();
    $display("MEASURE %s: %0d rollbacks, %0d extensions, %0d walks done", name, cnt_rollback,
             cnt_extend, cnt_done);
    if (cnt_rollback < 20) fail("too few rollbacks");
    check_drained(name);
    finish_test(name, e);
  endtask

  task automatic test_reset_mid_traffic();
    int e;
    e = errors;
    do_reset();
    run_random(99, 400, 30, 20, 1);
    rst_n = 1'b0;
    for (int i = 0; i < 2; i++) begin
      alloc_valid = 1'b1;
      alloc_lane  = RENAME_W'(rnd(1 << RENAME_W));
      alloc_fp    = FP_EN ? RENAME_W'(rnd(1 << RENAME_W)) : '0;
      ckpt_restore = 1'b1;
      inflight_release = '1;
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;
    model_reset();
    clear_plan();
    for (int d = 0; d < n_doms; d++) begin
      if (avail[d] != 3'(RENAME_W)) fail("avail not full after reset");
    end
    check_state();
    plan_group(0, RENAME_W, 1'b0, 0);
    step();
    run_random(100, 300, 30, 20, 1);
    drain();
    finish_test("reset_mid_traffic", e);
  endtask

  initial begin
    n_threads   = NUM_THREADS;
    n_doms      = DOMS;
    n_ckpt      = NUM_CKPT;
    n_arch      = ARCH_REGS;
    n_lanes     = RENAME_W;
    n_max_pregs = MAX_PREGS;
    errors      = 0;
    passed      = 0;
    failed      = 0;
    cycle_cnt   = 0;
    rng         = 32'h1;
    rb_pct      = 0;
    hold_pct    = 0;
    rst_n       = 1'b0;
    clear_inputs();
    clear_plan();
    model_reset();
    @(posedge clk);
    #1;

    test_reset_state();
    sustained(1'b0, 1'b0, "int_sustained");
    if (FP_EN) sustained(1'b1, 1'b0, "fp_sustained");
    sustained(1'b0, 1'b1, "mixed_sustained");
    test_shadow_rate();
    test_ckpt_exhaust();
    test_release_bypass(1'b0);
    test_release_bypass(1'b1);
    test_inflight_release();
    test_cmap_order();
    test_parity();
    test_random(1, 30, 30, 1, "random_seed1");
    test_random(2, 50, 10, 0, "random_seed2");
    test_rollback_full();
    test_rollback_extend();
    test_rollback_both_threads();
    test_ckstop_walk();
    test_hold_select();
    test_random_rollback(3, 3, "random_rollback_seed3");
    test_random_rollback(4, 8, "random_rollback_seed4");
    test_parity_rollback();
    test_ptr_parity();
    test_reset_mid_traffic();

    $display("tb_freelist: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_freelist: failures");
    end
    $finish;
  end

endmodule
