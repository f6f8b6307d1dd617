`timescale 1ns / 10ps

module tb_gate_reset;

  // port widths of the reduced build
  localparam THREADS = 1;
  localparam LANES = 4;
  localparam PORTS = 8;
  localparam MEM_PORTS = 2;
  localparam TID_W = 1;
  localparam SEQ_W = 10;
  localparam ROB_IDX_W = 6;
  localparam PTAG_W = 8;
  localparam VADDR_W = 39;
  localparam XLEN = 64;
  localparam CLASS_W = 4;
  localparam PART_W = 2;
  localparam CTRL_W = 12;
  localparam IMM_W = 32;
  localparam CAUSE_W = 6;
  localparam FFLAGS_W = 5;
  localparam ARCH_W = 5;
  localparam NUM_SRC = 3;
  localparam AOP_W = 2 + ARCH_W;
  localparam REF_W = TID_W + ROB_IDX_W + SEQ_W;
  localparam UOP_W = VADDR_W + 1 + CLASS_W + CTRL_W + IMM_W + (NUM_SRC + 1) * AOP_W + 3 + CAUSE_W;
  localparam ISS_PKT_W = REF_W + CLASS_W + PART_W + CTRL_W + IMM_W + VADDR_W + NUM_SRC * (1 + PTAG_W) +
      1 + PTAG_W;
  localparam CMPL_W = REF_W + PART_W + 1 + CAUSE_W + XLEN + FFLAGS_W + 2;
  localparam BR_W = REF_W + 1 + VADDR_W;
  localparam LSU_RPT_W = REF_W + 2 + 1;
  localparam FILL_W = CMPL_W + 1 + PTAG_W;
  localparam KILL_W = 1 + SEQ_W + 3 + 1 + VADDR_W;
  localparam TRAP_W = 2 + CAUSE_W + VADDR_W + XLEN;
  localparam RT_LANE_W = SEQ_W + ROB_IDX_W + VADDR_W + 3 + ARCH_W + PTAG_W + FFLAGS_W;
  localparam APB_ADDR_W = 12;
  localparam APB_DATA_W = 32;

  // kill bundle fields, valid first and pc last
  localparam KILL_VALID = KILL_W - 1;
  localparam KILL_REFETCH = VADDR_W;

  // values from the interface specification
  localparam RESET_CYCLES = 1;
  localparam SEQ_BEFORE_ZERO = 1023;
  localparam ID_VALUE = 32'h5742_0100;
  localparam CAP_RESET = 32'h0000_1C40;
  localparam ADDR_ID = 12'h000;
  localparam ADDR_CAP_T0 = 12'h010;

  localparam IDLE_CYCLES = 32;
  localparam real HALF_PERIOD = 1.3;
  localparam real INPUT_DELAY = 0.2;

  reg clk;
  reg rst_n;

  reg [THREADS*LANES-1:0] dec_valid;
  reg [THREADS*LANES*UOP_W-1:0] dec_uop;
  reg [PORTS-1:0] cmpl_valid;
  reg [PORTS*CMPL_W-1:0] cmpl;
  reg [1:0] vwake_valid;
  reg [2*PTAG_W-1:0] vwake_tag;
  reg cluster_err;
  reg br_valid;
  reg [BR_W-1:0] br;
  reg [MEM_PORTS-1:0] lsu_rpt_valid;
  reg [MEM_PORTS*LSU_RPT_W-1:0] lsu_rpt;
  reg lsu_ordv_valid;
  reg [REF_W-1:0] lsu_ordv;
  reg lsu_fill_valid;
  reg [FILL_W-1:0] lsu_fill;
  reg [THREADS-1:0] irq;
  reg [THREADS*CAUSE_W-1:0] irq_cause;
  reg psel;
  reg penable;
  reg pwrite;
  reg [APB_ADDR_W-1:0] paddr;
  reg [APB_DATA_W-1:0] pwdata;
  reg [APB_DATA_W/8-1:0] pstrb;
  reg [2:0] pprot;

  wire [THREADS*LANES-1:0] dec_ready;
  wire [PORTS-1:0] iss_valid;
  wire [PORTS*ISS_PKT_W-1:0] iss_pkt;
  wire [PORTS-1:0] iss_cancel;
  wire [THREADS-1:0] st_rel_valid;
  wire [THREADS*SEQ_W-1:0] st_rel_seq;
  wire [THREADS*KILL_W-1:0] kill;
  wire [THREADS-1:0] trap_valid;
  wire [THREADS*TRAP_W-1:0] trap;
  wire [THREADS*FFLAGS_W-1:0] fflags;
  wire [LANES-1:0] rt_valid;
  wire [TID_W-1:0] rt_tid;
  wire [LANES*RT_LANE_W-1:0] rt_lane;
  wire [THREADS*SEQ_W-1:0] rt_harden;
  wire [THREADS-1:0] rt_rollback;
  wire [THREADS*SEQ_W-1:0] rt_rollback_seq;
  wire [THREADS-1:0] rt_ckstop;
  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;

  wire [THREADS-1:0] kill_valid;
  wire [THREADS-1:0] kill_refetch;

  integer cycle;
  integer errors;
  integer unknown;
  reg before_edge;

  genvar t;

  wb_top u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_dec_valid      (dec_valid),
      .o_dec_ready      (dec_ready),
      .i_dec_uop        (dec_uop),
      .o_iss_valid      (iss_valid),
      .o_iss_pkt        (iss_pkt),
      .o_iss_cancel     (iss_cancel),
      .i_cmpl_valid     (cmpl_valid),
      .i_cmpl           (cmpl),
      .i_vwake_valid    (vwake_valid),
      .i_vwake_tag      (vwake_tag),
      .i_cluster_err    (cluster_err),
      .i_br_valid       (br_valid),
      .i_br             (br),
      .i_lsu_rpt_valid  (lsu_rpt_valid),
      .i_lsu_rpt        (lsu_rpt),
      .i_lsu_ordv_valid (lsu_ordv_valid),
      .i_lsu_ordv       (lsu_ordv),
      .i_lsu_fill_valid (lsu_fill_valid),
      .i_lsu_fill       (lsu_fill),
      .o_st_rel_valid   (st_rel_valid),
      .o_st_rel_seq     (st_rel_seq),
      .o_kill           (kill),
      .o_trap_valid     (trap_valid),
      .o_trap           (trap),
      .i_irq            (irq),
      .i_irq_cause      (irq_cause),
      .o_fflags         (fflags),
      .o_rt_valid       (rt_valid),
      .o_rt_tid         (rt_tid),
      .o_rt_lane        (rt_lane),
      .o_rt_harden      (rt_harden),
      .o_rt_rollback    (rt_rollback),
      .o_rt_rollback_seq(rt_rollback_seq),
      .o_rt_ckstop      (rt_ckstop),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (pprot),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr)
  );

  for (t = 0; t < THREADS; t = t + 1) begin : g_kill
    assign kill_valid[t]   = kill[t*KILL_W+KILL_VALID];
    assign kill_refetch[t] = kill[t*KILL_W+KILL_REFETCH];
  end

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // each unknown bit of a control output, by name
  task check_known;
    input [8*16-1:0] name;
    input [15:0] value;
    input integer width;
    integer b;
    begin
      for (b = 0; b < width; b = b + 1) begin
        if (value[b] !== 1'b0 && value[b] !== 1'b1) begin
          if (before_edge) $display("before the reset edge: %0s[%0d] is %b", name, b, value[b]);
          else $display("cycle %0d: %0s[%0d] is %b", cycle, name, b, value[b]);
          unknown = unknown + 1;
        end
      end
    end
  endtask

  task check_value;
    input [8*16-1:0] name;
    input [31:0] value;
    input [31:0] expected;
    begin
      if (value !== expected) begin
        $display("cycle %0d: %0s is %h, expected %h", cycle, name, value, expected);
        errors = errors + 1;
      end
    end
  endtask

  task check_controls;
    begin
      check_known("o_dec_ready", dec_ready, THREADS * LANES);
      check_known("o_iss_valid", iss_valid, PORTS);
      check_known("o_iss_cancel", iss_cancel, PORTS);
      check_known("o_st_rel_valid", st_rel_valid, THREADS);
      check_known("o_kill.valid", kill_valid, THREADS);
      check_known("o_kill.refetch", kill_refetch, THREADS);
      check_known("o_trap_valid", trap_valid, THREADS);
      check_known("o_rt_valid", rt_valid, LANES);
      check_known("o_rt_rollback", rt_rollback, THREADS);
      check_known("o_rt_ckstop", rt_ckstop, THREADS);
      check_known("o_pready", pready, 1);
      check_known("o_pslverr", pslverr, 1);
    end
  endtask

  // an idle engine after reset, as the reset section gives it
  task check_reset_values;
    integer i;
    begin
      check_value("o_iss_valid", iss_valid, 0);
      check_value("o_iss_cancel", iss_cancel, 0);
      check_value("o_kill.valid", kill_valid, 0);
      check_value("o_trap_valid", trap_valid, 0);
      check_value("o_rt_valid", rt_valid, 0);
      check_value("o_rt_rollback", rt_rollback, 0);
      check_value("o_rt_ckstop", rt_ckstop, 0);
      check_value("o_st_rel_valid", st_rel_valid, {THREADS{1'b1}});
      check_value("o_fflags", fflags, 0);
      for (i = 0; i < THREADS; i = i + 1) begin
        check_value("o_st_rel_seq", st_rel_seq[i*SEQ_W+:SEQ_W], SEQ_BEFORE_ZERO);
        check_value("o_rt_harden", rt_harden[i*SEQ_W+:SEQ_W], SEQ_BEFORE_ZERO);
      end
    end
  endtask

  task next_cycle;
    begin
      @(posedge clk);
      #INPUT_DELAY;
      cycle = cycle + 1;
    end
  endtask

  task apb_read;
    input [8*16-1:0] name;
    input [APB_ADDR_W-1:0] addr;
    input [APB_DATA_W-1:0] expected;
    begin
      psel  = 1'b1;
      paddr = addr;
      next_cycle;
      penable = 1'b1;
      @(negedge clk);
      check_controls;
      check_value("o_pready", pready, 1);
      check_value("o_pslverr", pslverr, 0);
      check_value(name, prdata, expected);
      next_cycle;
      psel    = 1'b0;
      penable = 1'b0;
      paddr   = 0;
    end
  endtask

  initial begin
    cycle          = 0;
    errors         = 0;
    unknown        = 0;

    // idle inputs, reset asserted before the first edge
    rst_n          = 1'b0;
    dec_valid      = 0;
    dec_uop        = 0;
    cmpl_valid     = 0;
    cmpl           = 0;
    vwake_valid    = 0;
    vwake_tag      = 0;
    cluster_err    = 1'b0;
    br_valid       = 1'b0;
    br             = 0;
    lsu_rpt_valid  = 0;
    lsu_rpt        = 0;
    lsu_ordv_valid = 1'b0;
    lsu_ordv       = 0;
    lsu_fill_valid = 1'b0;
    lsu_fill       = 0;
    irq            = 0;
    irq_cause      = 0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = 0;
    pwdata         = 0;
    pstrb          = 0;
    pprot          = 0;

    // informational only, because no flop has seen an edge yet
    #INPUT_DELAY;
    before_edge_report;

    repeat (RESET_CYCLES) next_cycle;
    rst_n = 1'b1;

    // first cycle with reset high and the idle cycles after it
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_controls;
      check_reset_values;
      next_cycle;
    end

    // an access read back from reset state
    apb_read("ID", ADDR_ID, ID_VALUE);
    apb_read("CAP_T0", ADDR_CAP_T0, CAP_RESET);

    $display(
        "gate reset: %0d unknown control bits, %0d wrong values in %0d cycles after a %0d-cycle reset",
        unknown, errors, cycle - RESET_CYCLES, RESET_CYCLES);
    if (unknown == 0 && errors == 0) $display("PASS gate_reset");
    else $display("FAIL gate_reset");
    $finish;
  end

  task before_edge_report;
    begin
      before_edge = 1'b1;
      check_controls;
      $display("before the reset edge: %0d unknown control bits, not counted", unknown);
      unknown = 0;
      before_edge = 1'b0;
    end
  endtask

endmodule
