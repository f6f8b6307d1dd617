module wb_ras
  import wb_pkg::*;
#(
  parameter int NUM_ERR = 6
) (
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,

  // apb4 slave
  input  logic                                         i_psel,
  input  logic                                         i_penable,
  input  logic                                         i_pwrite,
  input  logic     [APB_ADDR_W-1:0]                    i_paddr,
  input  logic     [APB_DATA_W-1:0]                    i_pwdata,
  input  logic     [APB_DATA_W/8-1:0]                  i_pstrb,
  input  logic     [2:0]                               i_pprot,
  output logic     [APB_DATA_W-1:0]                    o_prdata,
  output logic                                         o_pready,
  output logic                                         o_pslverr,

  // controls
  output thread_caps_t [NUM_THREADS-1:0]               o_caps,
  output logic     [7:0]                               o_starve_limit,
  output logic     [7:0]                               o_replay_limit,
  output logic     [7:0]                               o_replay_backoff,

  // events
  input  err_rpt_t [NUM_ERR-1:0]                       i_err,
  input  logic     [NUM_THREADS-1:0]                   i_evt_rollback,
  input  logic     [NUM_THREADS-1:0]                   i_evt_retry,
  input  logic     [NUM_THREADS-1:0]                   i_evt_mcheck,
  input  logic                                         i_evt_replay
);

endmodule
