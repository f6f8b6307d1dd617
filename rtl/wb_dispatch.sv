module wb_dispatch
  import wb_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,

  // decode queues
  input  logic     [NUM_THREADS-1:0][RENAME_W-1:0]     i_dec_valid,
  output logic     [NUM_THREADS-1:0][RENAME_W-1:0]     o_dec_ready,
  input  dec_uop_t [NUM_THREADS-1:0][RENAME_W-1:0]     i_dec_uop,

  // recovery
  input  ikill_t   [NUM_THREADS-1:0]                   i_kill,
  input  logic     [NUM_THREADS-1:0]                   i_rename_block,

  // caps and starvation guard
  input  thread_caps_t [NUM_THREADS-1:0]               i_caps,
  input  logic     [7:0]                               i_starve_limit,

  // reorder buffer
  input  logic     [ROB_CNT_W-1:0]                     i_rob_free_rows,
  input  logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0]    i_rob_thread_rows,
  input  rob_row_t                                     i_rob_alloc_row,
  input  seq_t     [NUM_THREADS-1:0]                   i_rob_alloc_seq,
  output logic                                         o_rob_alloc,
  output tid_t                                         o_rob_alloc_tid,
  output logic                                         o_rob_wr_valid,
  output tid_t                                         o_rob_wr_tid,
  output rob_row_t                                     o_rob_wr_row,
  output rob_wr_t  [RENAME_W-1:0]                      o_rob_wr,
  output vaddr_t   [RENAME_W-1:0]                      o_rob_wr_pc,

  // free lists
  input  logic     [NUM_DOMAINS-1:0][2:0]              i_fl_avail,
  output logic     [RENAME_W-1:0]                      o_fl_alloc,
  output logic     [RENAME_W-1:0]                      o_fl_alloc_fp,
  input  ptag_t    [RENAME_W-1:0]                      i_fl_new_tag,

  // rename maps, D1
  output logic                                         o_d1_valid,
  output tid_t                                         o_d1_tid,
  output seq_t                                         o_d1_seq,
  output d1_lane_t [RENAME_W-1:0]                      o_d1_lane,
  input  ptag_t    [RENAME_W-1:0][NUM_SRC-1:0]         i_rat_src_tag,
  input  logic     [RENAME_W-1:0][NUM_SRC-1:0]         i_rat_src_ready,
  input  poison_t  [RENAME_W-1:0][NUM_SRC-1:0]         i_rat_src_poison,
  input  ptag_t    [RENAME_W-1:0]                      i_rat_prev_tag,

  // schedulers
  input  logic     [NUM_QUEUES-1:0][IQ_CNT_W-1:0]      i_iq_free,
  input  logic     [NUM_QUEUES-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] i_iq_thread_cnt,
  output logic     [NUM_QUEUES-1:0][RENAME_W-1:0]      o_iq_wr_valid,
  output iq_uop_t  [RENAME_W-1:0]                      o_iq_wr_uop
);

endmodule
