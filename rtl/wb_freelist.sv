module wb_freelist
  import wb_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,

  // allocation, D1
  input  logic                                         i_alloc_valid,
  input  tid_t                                         i_alloc_tid,
  input  logic     [RENAME_W-1:0]                      i_alloc_lane,
  input  logic     [RENAME_W-1:0]                      i_alloc_fp,
  output ptag_t    [RENAME_W-1:0]                      o_new_tag,
  output logic     [NUM_DOMAINS-1:0][2:0]              o_avail,

  // checkpoint masks
  input  logic                                         i_ckpt_alloc,
  input  tid_t                                         i_ckpt_alloc_tid,
  input  ckpt_id_t                                     i_ckpt_alloc_id,
  input  logic     [LANE_W-1:0]                        i_ckpt_alloc_lane,
  input  logic                                         i_ckpt_restore,
  input  tid_t                                         i_ckpt_restore_tid,
  input  ckpt_id_t                                     i_ckpt_restore_id,
  input  ckpt_mask_t [NUM_THREADS-1:0]                 i_ckpt_free,

  // flush and walk release
  input  logic     [NUM_THREADS-1:0]                   i_inflight_release,
  input  logic                                         i_walk_valid,
  input  tid_t                                         i_walk_tid,
  input  walk_lane_t [WALK_W-1:0]                      i_walk_lane,

  // retire and hardening
  input  retire_map_t [RETIRE_W-1:0]                   i_retire,
  input  seq_t     [NUM_THREADS-1:0]                   i_harden_seq,
  output logic     [NUM_DOMAINS-1:0][SHADOW_W:0]       o_shadow_room,
  output ptag_t    [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] o_cmap,

  output err_rpt_t                                     o_err
);

endmodule
