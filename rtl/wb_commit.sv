module wb_commit
  import wb_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,

  input  ikill_t   [NUM_THREADS-1:0]                   i_kill,
  input  logic     [NUM_THREADS-1:0]                   i_retire_block,
  input  logic                                         i_err_freeze,

  // reorder buffer head
  input  logic     [NUM_THREADS-1:0]                   i_head_valid,
  input  rob_row_t [NUM_THREADS-1:0]                   i_head_row,
  input  rob_rd_t  [NUM_THREADS-1:0][RETIRE_W-1:0]     i_head,
  input  logic     [NUM_THREADS-1:0][XLEN-1:0]         i_tval,
  output logic                                         o_retire_valid,
  output tid_t                                         o_retire_tid,
  output logic     [RETIRE_W-1:0]                      o_retire_mask,
  output rob_row_t                                     o_pc_rd_row,
  input  vaddr_t   [RENAME_W-1:0]                      i_pc_rd,

  // committed maps and shadow queues
  output retire_map_t [RETIRE_W-1:0]                   o_retire_map,
  input  logic     [NUM_DOMAINS-1:0][SHADOW_W:0]       i_shadow_room,
  output seq_t     [NUM_THREADS-1:0]                   o_harden_seq,

  // flush requests to wb_recover
  output logic     [NUM_THREADS-1:0]                   o_flush_req,
  output seq_t     [NUM_THREADS-1:0]                   o_flush_seq,
  output kill_reason_e [NUM_THREADS-1:0]               o_flush_reason,

  // execute-at-head
  output seq_t     [NUM_THREADS-1:0]                   o_head_seq,
  output logic     [NUM_THREADS-1:0]                   o_window_empty,

  // interrupts and trap hand-off
  input  logic     [NUM_THREADS-1:0]                   i_irq,
  input  cause_t   [NUM_THREADS-1:0]                   i_irq_cause,
  output logic     [NUM_THREADS-1:0]                   o_trap_valid,
  output trap_t    [NUM_THREADS-1:0]                   o_trap,

  // store release and status
  output logic     [NUM_THREADS-1:0]                   o_st_rel_valid,
  output seq_t     [NUM_THREADS-1:0]                   o_st_rel_seq,
  output fflags_t  [NUM_THREADS-1:0]                   o_fflags,

  // retire trace
  output logic     [RETIRE_W-1:0]                      o_rt_valid,
  output tid_t                                         o_rt_tid,
  output rt_lane_t [RETIRE_W-1:0]                      o_rt_lane
);

endmodule
