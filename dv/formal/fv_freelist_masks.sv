module fv_freelist_masks
  import wb_pkg::*;
#(
    parameter int PREGS = 48
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       [ PREGS-1:0] i_alloc_vec,
    input logic                    i_ckpt_alloc,
    input ckpt_id_t                i_ckpt_alloc_id,
    input logic       [ PREGS-1:0] i_ckpt_start_vec,
    input ckpt_mask_t              i_ckpt_live,
    input logic                    i_ckpt_restore,
    input ckpt_id_t                i_ckpt_restore_id,
    input logic                    i_inflight_release,
    input logic       [ PREGS-1:0] i_leave_vec,
    input logic       [PREG_W-1:0] i_watch
);

  logic [PREGS-1:0] release_vec;

  wb_freelist_masks #(
      .PREGS(PREGS)
  ) u_masks (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_tid       ('0),
      .i_alloc_vec       (i_alloc_vec),
      .i_ckpt_alloc      (i_ckpt_alloc),
      .i_ckpt_alloc_tid  ('0),
      .i_ckpt_alloc_id   (i_ckpt_alloc_id),
      .i_ckpt_start_vec  (i_ckpt_start_vec),
      .i_ckpt_live       (i_ckpt_live),
      .i_ckpt_restore    (i_ckpt_restore),
      .i_ckpt_restore_tid('0),
      .i_ckpt_restore_id (i_ckpt_restore_id),
      .i_inflight_release(i_inflight_release),
      .i_leave_vec       (i_leave_vec),
      .o_release         (release_vec)
  );

  // one register is followed, chosen freely at reset
  logic       started_r = 1'b0;
  preg_t      watch_r;
  logic       held_r;
  ckpt_mask_t live_ok_r;
  ckpt_mask_t start_sel;
  logic       ckpt_ok;

  always_comb begin
    for (int c = 0; c < NUM_CKPT; c++) begin
      start_sel[c] = i_ckpt_alloc && (int'(i_ckpt_alloc_id) == c);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b1;
      watch_r   <= i_watch;
      held_r    <= 1'b0;
      live_ok_r <= '0;
    end else begin
      held_r <= (held_r && !release_vec[watch_r] && !i_leave_vec[watch_r]) || i_alloc_vec[watch_r];
      live_ok_r <= (live_ok_r & i_ckpt_live) | start_sel;
    end
  end

  // a live checkpoint never holds the register while it is not in flight
  always_comb begin
    ckpt_ok = 1'b1;
    for (int c = 0; c < NUM_CKPT; c++) begin
      ckpt_ok &= !(i_ckpt_live[c] && u_masks.ckpt_r[0][c][watch_r]) || held_r;
    end
  end

  // caller duties: the pool hands out only registers not in flight, a new
  // checkpoint starts with lanes of its own group, only live checkpoints are
  // restored, and only registers in flight leave
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (int'(watch_r) < PREGS);
      assume (!i_alloc_vec[watch_r] || !held_r);
      assume ((i_ckpt_start_vec & ~i_alloc_vec) == '0);
      assume (i_ckpt_alloc || i_ckpt_start_vec == '0);
      assume ((i_ckpt_live & ~live_ok_r) == '0);
      assume (!i_ckpt_alloc || !i_ckpt_live[i_ckpt_alloc_id]);
      assume (!i_ckpt_restore || i_ckpt_live[i_ckpt_restore_id]);
      assume (!i_leave_vec[watch_r] || held_r);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      p_release_in_flight : assert (!release_vec[watch_r] || held_r);
      p_inflight_matches : assert (u_masks.inflight_r[0][watch_r] == held_r);
      p_ckpt_within : assert (ckpt_ok);
    end
  end

endmodule
