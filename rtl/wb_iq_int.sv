module wb_iq_int
  import wb_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,

  input  ikill_t   [NUM_THREADS-1:0]                   i_kill,

  // writes from D2, queue 0 and queue 1
  input  logic     [1:0][RENAME_W-1:0]                 i_wr_valid,
  input  iq_uop_t  [RENAME_W-1:0]                      i_wr_uop,
  output logic     [1:0][IQ_CNT_W-1:0]                 o_free_cnt,
  output logic     [1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] o_thread_cnt,

  // wakeup
  input  wake_t    [NUM_WAKE-1:0]                      i_wake,
  output wake_t    [3:0]                               o_wake,
  input  poison_t                                      i_poison_kill,
  input  poison_t                                      i_poison_clear,

  // execute-at-head gating
  input  seq_t     [NUM_THREADS-1:0]                   i_head_seq,
  input  logic     [NUM_THREADS-1:0]                   i_window_empty,

  // issue ports ALU0, ALU/BR, ALU1, ALU/MUL/DIV
  output logic     [3:0]                               o_iss_valid,
  output iss_pkt_t [3:0]                               o_iss_pkt,
  output logic     [3:0]                               o_iss_cancel,

  output err_rpt_t                                     o_err
);

endmodule
