module wb_recover
  import wb_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,

  // events
  input  logic                                         i_br_valid,
  input  br_rsl_t                                      i_br,
  input  logic                                         i_ordv_valid,
  input  uop_ref_t                                     i_ordv,
  input  logic     [NUM_THREADS-1:0]                   i_flush_req,
  input  seq_t     [NUM_THREADS-1:0]                   i_flush_seq,
  input  kill_reason_e [NUM_THREADS-1:0]               i_flush_reason,

  // checkpoints
  input  ckpt_mask_t [NUM_THREADS-1:0]                 i_ckpt_valid,
  input  seq_t     [NUM_THREADS-1:0][NUM_CKPT-1:0]     i_ckpt_seq,
  output logic                                         o_ckpt_restore,
  output tid_t                                         o_ckpt_restore_tid,
  output ckpt_id_t                                     o_ckpt_restore_id,
  output ckpt_mask_t [NUM_THREADS-1:0]                 o_ckpt_free,
  output logic     [NUM_THREADS-1:0]                   o_copy_commit,
  output logic     [NUM_THREADS-1:0]                   o_inflight_release,

  // reorder buffer walk
  output logic                                         o_walk_req,
  output tid_t                                         o_walk_tid,
  input  logic     [NUM_THREADS-1:0]                   i_walk_pending,

  // kill bundles
  output ikill_t   [NUM_THREADS-1:0]                   o_kill,
  output kill_t    [NUM_THREADS-1:0]                   o_kill_ext,
  output logic     [NUM_THREADS-1:0]                   o_rename_block,
  output logic     [NUM_THREADS-1:0]                   o_retire_block
);

endmodule
