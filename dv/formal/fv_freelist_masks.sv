module fv_freelist_masks
  import wb_pkg::*;
#(
    parameter int PREGS  = 48,
    parameter bit PARITY = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input tid_t                                    i_alloc_tid,
    input logic       [      PREGS-1:0]            i_alloc_vec,
    input logic                                    i_ckpt_alloc,
    input tid_t                                    i_ckpt_alloc_tid,
    input ckpt_id_t                                i_ckpt_alloc_id,
    input ckpt_mask_t [NUM_THREADS-1:0]            i_ckpt_live,
    input logic                                    i_ckpt_restore,
    input tid_t                                    i_ckpt_restore_tid,
    input ckpt_id_t                                i_ckpt_restore_id,
    input logic       [NUM_THREADS-1:0]            i_inflight_release,
    input logic       [NUM_THREADS-1:0][PREGS-1:0] i_retire_vec,
    input logic       [NUM_THREADS-1:0][PREGS-1:0] i_walk_vec,
    input preg_t                                   i_watch
);

  localparam int NUM_WORDS = (PREGS + 31) / 32;

  typedef logic [NUM_WORDS-1:0] word_par_t;

  function automatic word_par_t word_parity(logic [PREGS-1:0] vec);
    word_par_t par;
    par = '0;
    for (int i = 0; i < PREGS; i++) begin
      par[i/32] ^= vec[i];
    end
    return par;
  endfunction

  logic      [      PREGS-1:0]            release_vec;
  logic      [NUM_THREADS-1:0][PREGS-1:0] leave_vec;
  word_par_t [NUM_THREADS-1:0]            leave_flip;
  word_par_t [NUM_THREADS-1:0]            walk_flip;
  logic                                   perr;
  logic      [            4:0]            perr_mask;

  // registers leave by retire or by a walk step
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_leave_flip
    assign leave_vec[t]  = i_retire_vec[t] | i_walk_vec[t];
    assign leave_flip[t] = word_parity(leave_vec[t]);
    assign walk_flip[t]  = word_parity(i_walk_vec[t]);
  end

  wb_freelist_masks #(
      .PREGS(PREGS)
  ) u_masks (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_tid       (i_alloc_tid),
      .i_alloc_vec       (i_alloc_vec),
      .i_alloc_flip      (word_parity(i_alloc_vec)),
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
      .o_perr            (perr),
      .o_perr_mask       (perr_mask)
  );

  // one register is followed, chosen freely at reset
  logic                         started_r = 1'b0;
  preg_t                        watch_r;
  logic       [NUM_THREADS-1:0] held_r;
  logic       [NUM_THREADS-1:0] held_nxt;
  ckpt_mask_t [NUM_THREADS-1:0] live_ok_r;
  ckpt_mask_t [NUM_THREADS-1:0] start_sel;
  logic                         ckpt_ok;
  logic                         inflight_ok;
  logic                         leave_ok;

  always_comb begin
    ckpt_ok     = 1'b1;
    inflight_ok = 1'b1;
    leave_ok    = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int c = 0; c < NUM_CKPT; c++) begin
        start_sel[t][c] = i_ckpt_alloc && (int'(i_ckpt_alloc_tid) == t) &&
            (int'(i_ckpt_alloc_id) == c);
        ckpt_ok &= !(i_ckpt_live[t][c] && u_masks.ckpt_r[t][c][watch_r]) || held_r[t];
      end
      held_nxt[t] = (held_r[t] && !release_vec[watch_r] && !leave_vec[t][watch_r]) ||
          (i_alloc_vec[watch_r] && (int'(i_alloc_tid) == t));
      inflight_ok &= u_masks.inflight_r[t][watch_r] == held_r[t];
      leave_ok &= !leave_vec[t][watch_r] || held_r[t];
    end
  end

  // whole masks for the word parity, with the restore that older masks follow
  ckpt_mask_t [NUM_THREADS-1:0] superset_r;
  logic       [NUM_THREADS-1:0] restored_r;
  logic                         vec_ok;
  logic                         nest_ok;
  logic                         parity_ok;

  always_comb begin
    vec_ok    = 1'b1;
    nest_ok   = 1'b1;
    parity_ok = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      vec_ok &= (leave_vec[t] & ~u_masks.inflight_r[t]) == '0;
      vec_ok &= (leave_vec[t] & release_vec) == '0;
      vec_ok &= (i_alloc_vec & u_masks.inflight_r[t]) == '0;
      vec_ok &= (i_retire_vec[t] & i_walk_vec[t]) == '0;
      nest_ok &= !restored_r[t] || ((i_ckpt_live[t] & ~superset_r[t]) == '0);
      for (int c = 0; c < NUM_CKPT; c++) begin
        vec_ok &= !i_ckpt_live[t][c] || ((i_retire_vec[t] & u_masks.ckpt_r[t][c]) == '0);
        vec_ok &= !i_ckpt_live[t][c] || ((i_walk_vec[t] & ~u_masks.ckpt_r[t][c]) == '0);
      end
      parity_ok &= word_parity(u_masks.inflight_r[t]) == u_masks.inflight_par_r[t];
      for (int c = 0; c < NUM_CKPT; c++) begin
        parity_ok &= !i_ckpt_live[t][c] || (word_parity(
            u_masks.ckpt_r[t][c]
        ) == u_masks.ckpt_par_r[t][c]);
        parity_ok &= !i_ckpt_live[t][c] || ((u_masks.ckpt_r[t][c] & ~u_masks.inflight_r[t]) == '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      restored_r[t] <= i_ckpt_restore && (int'(i_ckpt_restore_tid) == t) && !i_inflight_release[t];
      for (int c = 0; c < NUM_CKPT; c++) begin
        superset_r[t][c] <= ((release_vec & ~u_masks.ckpt_r[t][c]) == '0) ||
            (int'(i_ckpt_restore_id) == c) || start_sel[t][c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b1;
      watch_r   <= i_watch;
      held_r    <= '0;
      live_ok_r <= '0;
    end else begin
      held_r    <= held_nxt;
      live_ok_r <= (live_ok_r & i_ckpt_live) | start_sel;
    end
  end

  // caller duties: the pool hands out only registers not in flight, only
  // live checkpoints are restored, and only registers in flight leave, from
  // their own thread
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (int'(watch_r) < PREGS);
      assume (!i_alloc_vec[watch_r] || held_r == '0);
      for (int t = 0; t < NUM_THREADS; t++) begin
        assume ((i_ckpt_live[t] & ~live_ok_r[t]) == '0);
      end
      assume (!i_ckpt_alloc || !i_ckpt_live[i_ckpt_alloc_tid][i_ckpt_alloc_id]);
      assume (!i_ckpt_alloc || int'(i_ckpt_alloc_id) < NUM_CKPT);
      assume (!i_ckpt_restore || i_ckpt_live[i_ckpt_restore_tid][i_ckpt_restore_id]);
      assume (int'(i_alloc_tid) < NUM_THREADS && int'(i_ckpt_alloc_tid) < NUM_THREADS);
      assume (int'(i_ckpt_restore_tid) < NUM_THREADS);
      assume (leave_ok);
      if (PARITY) begin
        assume (vec_ok);
        assume (nest_ok);
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      p_release_in_flight : assert (!release_vec[watch_r] || held_r != '0);
      p_one_thread : assert ((held_r & (held_r - 1'b1)) == '0);
      p_inflight_matches : assert (inflight_ok);
      p_ckpt_within : assert (ckpt_ok);
      if (PARITY) begin
        p_word_parity : assert (parity_ok);
        p_no_false_error : assert (!perr);
      end
    end
  end

endmodule
