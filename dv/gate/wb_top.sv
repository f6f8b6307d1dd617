module wb_top
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // decode queues
    input  logic     [NUM_THREADS-1:0][RENAME_W-1:0] i_dec_valid,
    output logic     [NUM_THREADS-1:0][RENAME_W-1:0] o_dec_ready,
    input  dec_uop_t [NUM_THREADS-1:0][RENAME_W-1:0] i_dec_uop,

    // issue to the execution cluster
    output logic     [NUM_PORTS-1:0] o_iss_valid,
    output iss_pkt_t [NUM_PORTS-1:0] o_iss_pkt,
    output logic     [NUM_PORTS-1:0] o_iss_cancel,

    // completion and variable-latency wakeup
    input logic  [NUM_PORTS-1:0] i_cmpl_valid,
    input cmpl_t [NUM_PORTS-1:0] i_cmpl,
    input logic  [          1:0] i_vwake_valid,
    input ptag_t [          1:0] i_vwake_tag,
    input logic                  i_cluster_err,

    // branch resolution
    input logic    i_br_valid,
    input br_rsl_t i_br,

    // load-store unit
    input logic      [NUM_MEM_PORTS-1:0] i_lsu_rpt_valid,
    input lsu_rpt_t  [NUM_MEM_PORTS-1:0] i_lsu_rpt,
    input logic                          i_lsu_ordv_valid,
    input uop_ref_t                      i_lsu_ordv,
    input logic                          i_lsu_fill_valid,
    input lsu_fill_t                     i_lsu_fill,

    // store release
    output logic [NUM_THREADS-1:0] o_st_rel_valid,
    output seq_t [NUM_THREADS-1:0] o_st_rel_seq,

    // kill and refetch
    output kill_t [NUM_THREADS-1:0] o_kill,

    // trap unit
    output logic    [NUM_THREADS-1:0] o_trap_valid,
    output trap_t   [NUM_THREADS-1:0] o_trap,
    input  logic    [NUM_THREADS-1:0] i_irq,
    input  cause_t  [NUM_THREADS-1:0] i_irq_cause,
    output fflags_t [NUM_THREADS-1:0] o_fflags,

    // retire trace
    output logic     [   RETIRE_W-1:0] o_rt_valid,
    output tid_t                       o_rt_tid,
    output rt_lane_t [   RETIRE_W-1:0] o_rt_lane,
    output seq_t     [NUM_THREADS-1:0] o_rt_harden,
    output logic     [NUM_THREADS-1:0] o_rt_rollback,
    output seq_t     [NUM_THREADS-1:0] o_rt_rollback_seq,
    output logic     [NUM_THREADS-1:0] o_rt_ckstop,

    // apb4 slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr
);

  // the netlist ports are flat vectors of the same widths
  wb_top_netlist u_netlist (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dec_valid      (i_dec_valid),
      .o_dec_ready      (o_dec_ready),
      .i_dec_uop        (i_dec_uop),
      .o_iss_valid      (o_iss_valid),
      .o_iss_pkt        (o_iss_pkt),
      .o_iss_cancel     (o_iss_cancel),
      .i_cmpl_valid     (i_cmpl_valid),
      .i_cmpl           (i_cmpl),
      .i_vwake_valid    (i_vwake_valid),
      .i_vwake_tag      (i_vwake_tag),
      .i_cluster_err    (i_cluster_err),
      .i_br_valid       (i_br_valid),
      .i_br             (i_br),
      .i_lsu_rpt_valid  (i_lsu_rpt_valid),
      .i_lsu_rpt        (i_lsu_rpt),
      .i_lsu_ordv_valid (i_lsu_ordv_valid),
      .i_lsu_ordv       (i_lsu_ordv),
      .i_lsu_fill_valid (i_lsu_fill_valid),
      .i_lsu_fill       (i_lsu_fill),
      .o_st_rel_valid   (o_st_rel_valid),
      .o_st_rel_seq     (o_st_rel_seq),
      .o_kill           (o_kill),
      .o_trap_valid     (o_trap_valid),
      .o_trap           (o_trap),
      .i_irq            (i_irq),
      .i_irq_cause      (i_irq_cause),
      .o_fflags         (o_fflags),
      .o_rt_valid       (o_rt_valid),
      .o_rt_tid         (o_rt_tid),
      .o_rt_lane        (o_rt_lane),
      .o_rt_harden      (o_rt_harden),
      .o_rt_rollback    (o_rt_rollback),
      .o_rt_rollback_seq(o_rt_rollback_seq),
      .o_rt_ckstop      (o_rt_ckstop),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr)
  );

  // Placeholders for the engine signals that the testbench names by hierarchical path outside
  // the bit-flip module, which the gate build replaces with dv/gate/tb_flip.sv. The netlist has
  // none of them, so they read as zero, and only tests that use the ports alone give a result.

  // rename row and branch report, read by the memory trace and the checkpoint tests
  logic                       rob_wr_valid = 1'b0;
  tid_t                       rob_wr_tid = '0;
  rob_row_t                   rob_wr_row = '0;
  rob_wr_t    [RENAME_W-1:0]  rob_wr = '0;
  vaddr_t     [RENAME_W-1:0]  rob_wr_pc = '0;
  logic       [RENAME_W-1:0]  rob_wr_lane = '0;
  logic       [RENAME_W-1:0]  rob_wr_done = '0;
  logic                       walk_valid = 1'b0;
  tid_t                       walk_tid = '0;
  logic                       br_valid = 1'b0;

  // dispatch terms, read by the T2 cause monitor
  if (1) begin : u_dispatch
    logic [NUM_THREADS-1:0]               can_go = '0;
    logic [NUM_THREADS-1:0][RENAME_W-1:0] take = '0;
    logic [NUM_THREADS-1:0]               i_rename_block = '0;
    logic [NUM_THREADS-1:0]               rob_ok = '0;
    logic [  ROB_CNT_W-1:0]               i_rob_free_rows = '0;
    logic [NUM_DOMAINS-1:0][         2:0] i_fl_avail = '0;
    logic [ NUM_QUEUES-1:0][RENAME_W-1:0] queue_fit = '0;
    logic [NUM_THREADS-1:0][RENAME_W-1:0] cap_fit = '0;
    logic                                 pick_valid = 1'b0;
    tid_t                                 pick_tid = '0;
  end

  // recovery state, read by the program trace and the checkpoint tests
  if (1) begin : u_recover
    logic   [NUM_THREADS-1:0] walk_act_r = '0;
    logic   [NUM_THREADS-1:0] fallback = '0;
    logic   [NUM_THREADS-1:0] released_r = '0;
    ikill_t [NUM_THREADS-1:0] kill_r = '0;
    kill_t  [NUM_THREADS-1:0] kill_ext_r = '0;
  end

  // map state, read by the checkpoint tests
  if (1) begin : u_rat
    logic                                                    o_ckpt_alloc = 1'b0;
    tid_t                                                    o_ckpt_alloc_tid = '0;
    ckpt_id_t                                                o_ckpt_alloc_id = '0;
    logic                                                    o_ckpt_bad = 1'b0;
    logic [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] map_err = '0;
    ptag_t [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] map_tag_r = '0;
  end

  if (1) begin : u_rob
    rob_rd_t [NUM_THREADS-1:0][RETIRE_W-1:0] o_head = '0;
  end

  if (1) begin : u_commit
    logic [NUM_THREADS-1:0] window_empty = '0;
  end

  // retire, read by the ordering-violation probes
  logic retire_valid = 1'b0;
  tid_t retire_tid = '0;

  // head and issue hold, read by the non-retryable hold tests
  seq_t [NUM_THREADS-1:0] head_seq = '0;
  logic                   iss_hold = 1'b0;

  if (1) begin : u_iq_int
    wake_t [3:0] o_wake = '0;
    for (genvar q = 0; q < 2; q++) begin : g_queue
      if (1) begin : u_queue
        logic          [IQ_INT_DEPTH-1:0] valid_r = '0;
        iq_int_sched_t [IQ_INT_DEPTH-1:0] sched_r = '0;
        logic          [             1:0] o_sel_valid = '0;
        tid_t          [             1:0] o_sel_tid = '0;
        seq_t          [             1:0] o_sel_seq = '0;
      end
    end
  end

endmodule
