module wb_rob
  import wb_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,

  input  ikill_t   [NUM_THREADS-1:0]                   i_kill,

  // row allocation, D1
  input  logic                                         i_alloc,
  input  tid_t                                         i_alloc_tid,
  output rob_row_t                                     o_alloc_row,
  output seq_t     [NUM_THREADS-1:0]                   o_alloc_seq,
  output logic     [ROB_CNT_W-1:0]                     o_free_rows,
  output logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0]    o_thread_rows,

  // row write, D2
  input  logic                                         i_wr_valid,
  input  tid_t                                         i_wr_tid,
  input  rob_row_t                                     i_wr_row,
  input  rob_wr_t  [RENAME_W-1:0]                      i_wr,
  input  vaddr_t   [RENAME_W-1:0]                      i_wr_pc,

  // completion
  input  logic     [NUM_PORTS-1:0]                     i_cmpl_valid,
  input  cmpl_t    [NUM_PORTS-1:0]                     i_cmpl,
  input  logic                                         i_fill_valid,
  input  lsu_fill_t                                    i_fill,

  // head rows and retire
  output logic     [NUM_THREADS-1:0]                   o_head_valid,
  output rob_row_t [NUM_THREADS-1:0]                   o_head_row,
  output rob_rd_t  [NUM_THREADS-1:0][RETIRE_W-1:0]     o_head,
  output logic     [NUM_THREADS-1:0][XLEN-1:0]         o_tval,
  input  logic                                         i_retire_valid,
  input  tid_t                                         i_retire_tid,
  input  logic     [RETIRE_W-1:0]                      i_retire_mask,

  // pc array, read data one cycle after the address
  input  rob_row_t                                     i_pc_rd_row,
  output vaddr_t   [RENAME_W-1:0]                      o_pc_rd,

  // reverse walk
  input  logic                                         i_walk_req,
  input  tid_t                                         i_walk_tid,
  output logic                                         o_walk_valid,
  output tid_t                                         o_walk_tid,
  output walk_lane_t [WALK_W-1:0]                      o_walk_lane,
  output logic     [NUM_THREADS-1:0]                   o_walk_pending,

  output err_rpt_t                                     o_err
);

endmodule
