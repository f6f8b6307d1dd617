module wb_rat
  import wb_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,

  input  ikill_t   [NUM_THREADS-1:0]                   i_kill,

  // rename group, D1
  input  logic                                         i_d1_valid,
  input  tid_t                                         i_d1_tid,
  input  seq_t                                         i_d1_seq,
  input  d1_lane_t [RENAME_W-1:0]                      i_d1_lane,
  input  ptag_t    [RENAME_W-1:0]                      i_new_tag,
  output ptag_t    [RENAME_W-1:0][NUM_SRC-1:0]         o_src_tag,
  output logic     [RENAME_W-1:0][NUM_SRC-1:0]         o_src_ready,
  output poison_t  [RENAME_W-1:0][NUM_SRC-1:0]         o_src_poison,
  output ptag_t    [RENAME_W-1:0]                      o_prev_tag,

  // checkpoints
  output logic                                         o_ckpt_alloc,
  output tid_t                                         o_ckpt_alloc_tid,
  output ckpt_id_t                                     o_ckpt_alloc_id,
  output logic     [LANE_W-1:0]                        o_ckpt_alloc_lane,
  output ckpt_mask_t [NUM_THREADS-1:0]                 o_ckpt_valid,
  output seq_t     [NUM_THREADS-1:0][NUM_CKPT-1:0]     o_ckpt_seq,
  input  logic                                         i_ckpt_restore,
  input  tid_t                                         i_ckpt_restore_tid,
  input  ckpt_id_t                                     i_ckpt_restore_id,
  input  ckpt_mask_t [NUM_THREADS-1:0]                 i_ckpt_free,

  // committed map copy
  input  logic     [NUM_THREADS-1:0]                   i_copy_commit,
  input  ptag_t    [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] i_cmap,

  // reverse walk, lane 0 oldest
  input  logic                                         i_walk_valid,
  input  tid_t                                         i_walk_tid,
  input  walk_lane_t [WALK_W-1:0]                      i_walk_lane,

  // ready table
  input  wake_t    [NUM_WAKE-1:0]                      i_wake,
  input  poison_t                                      i_poison_kill,
  input  poison_t                                      i_poison_clear,

  output err_rpt_t                                     o_err
);

endmodule
