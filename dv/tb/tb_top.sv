`timescale 1ns / 10ps

module tb_top;
  import wb_pkg::*;
  import wb_tb_pkg::*;
  import wb_rv_pkg::*;

  import "DPI-C" function void exit(int code);
  import "DPI-C" function void tb_error_limit(int limit);
  import "DPI-C" function int tb_error_count();

  localparam int MAX_CYCLES = 400000;

  logic i_clk;
  logic i_rst_n;

  // dut ports
  logic     [NUM_THREADS-1:0][RENAME_W-1:0] i_dec_valid;
  logic     [NUM_THREADS-1:0][RENAME_W-1:0] o_dec_ready;
  dec_uop_t [NUM_THREADS-1:0][RENAME_W-1:0] i_dec_uop;
  logic     [NUM_PORTS-1:0]                 o_iss_valid;
  iss_pkt_t [NUM_PORTS-1:0]                 o_iss_pkt;
  logic     [NUM_PORTS-1:0]                 o_iss_cancel;
  logic     [NUM_PORTS-1:0]                 i_cmpl_valid;
  cmpl_t    [NUM_PORTS-1:0]                 i_cmpl;
  logic     [1:0]                           i_vwake_valid;
  ptag_t    [1:0]                           i_vwake_tag;
  logic                                     i_cluster_err;
  logic                                     i_br_valid;
  br_rsl_t                                  i_br;
  logic     [NUM_MEM_PORTS-1:0]             i_lsu_rpt_valid;
  lsu_rpt_t [NUM_MEM_PORTS-1:0]             i_lsu_rpt;
  logic                                     i_lsu_ordv_valid;
  uop_ref_t                                 i_lsu_ordv;
  logic                                     i_lsu_fill_valid;
  lsu_fill_t                                i_lsu_fill;
  logic     [NUM_THREADS-1:0]               o_st_rel_valid;
  seq_t     [NUM_THREADS-1:0]               o_st_rel_seq;
  kill_t    [NUM_THREADS-1:0]               o_kill;
  logic     [NUM_THREADS-1:0]               o_trap_valid;
  trap_t    [NUM_THREADS-1:0]               o_trap;
  logic     [NUM_THREADS-1:0]               i_irq;
  cause_t   [NUM_THREADS-1:0]               i_irq_cause;
  fflags_t  [NUM_THREADS-1:0]               o_fflags;
  logic     [RETIRE_W-1:0]                  o_rt_valid;
  tid_t                                     o_rt_tid;
  rt_lane_t [RETIRE_W-1:0]                  o_rt_lane;
  seq_t     [NUM_THREADS-1:0]               o_rt_harden;
  logic     [NUM_THREADS-1:0]               o_rt_rollback;
  seq_t     [NUM_THREADS-1:0]               o_rt_rollback_seq;
  logic     [NUM_THREADS-1:0]               o_rt_ckstop;
  logic                                     i_psel;
  logic                                     i_penable;
  logic                                     i_pwrite;
  logic     [APB_ADDR_W-1:0]                i_paddr;
  logic     [APB_DATA_W-1:0]                i_pwdata;
  logic     [APB_DATA_W/8-1:0]              i_pstrb;
  logic     [2:0]                           i_pprot;
  logic     [APB_DATA_W-1:0]                o_prdata;
  logic                                     o_pready;
  logic                                     o_pslverr;

  logic     [NUM_THREADS-1:0]               redirect_valid;
  vaddr_t   [NUM_THREADS-1:0]               redirect_pc;

  // clock, 2.6 ns
  initial i_clk = 1'b0;
  always #1.3 i_clk = ~i_clk;

  wb_top u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_dec_valid       (i_dec_valid),
    .o_dec_ready       (o_dec_ready),
    .i_dec_uop         (i_dec_uop),
    .o_iss_valid       (o_iss_valid),
    .o_iss_pkt         (o_iss_pkt),
    .o_iss_cancel      (o_iss_cancel),
    .i_cmpl_valid      (i_cmpl_valid),
    .i_cmpl            (i_cmpl),
    .i_vwake_valid     (i_vwake_valid),
    .i_vwake_tag       (i_vwake_tag),
    .i_cluster_err     (i_cluster_err),
    .i_br_valid        (i_br_valid),
    .i_br              (i_br),
    .i_lsu_rpt_valid   (i_lsu_rpt_valid),
    .i_lsu_rpt         (i_lsu_rpt),
    .i_lsu_ordv_valid  (i_lsu_ordv_valid),
    .i_lsu_ordv        (i_lsu_ordv),
    .i_lsu_fill_valid  (i_lsu_fill_valid),
    .i_lsu_fill        (i_lsu_fill),
    .o_st_rel_valid    (o_st_rel_valid),
    .o_st_rel_seq      (o_st_rel_seq),
    .o_kill            (o_kill),
    .o_trap_valid      (o_trap_valid),
    .o_trap            (o_trap),
    .i_irq             (i_irq),
    .i_irq_cause       (i_irq_cause),
    .o_fflags          (o_fflags),
    .o_rt_valid        (o_rt_valid),
    .o_rt_tid          (o_rt_tid),
    .o_rt_lane         (o_rt_lane),
    .o_rt_harden       (o_rt_harden),
    .o_rt_rollback     (o_rt_rollback),
    .o_rt_rollback_seq (o_rt_rollback_seq),
    .o_rt_ckstop       (o_rt_ckstop),
    .i_psel            (i_psel),
    .i_penable         (i_penable),
    .i_pwrite          (i_pwrite),
    .i_paddr           (i_paddr),
    .i_pwdata          (i_pwdata),
    .i_pstrb           (i_pstrb),
    .i_pprot           (i_pprot),
    .o_prdata          (o_prdata),
    .o_pready          (o_pready),
    .o_pslverr         (o_pslverr)
  );

  // neighbor models
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_fe
    tb_frontend #(
      .TID(t)
    ) u_fe (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_valid          (i_dec_valid[t]),
      .o_uop            (i_dec_uop[t]),
      .i_ready          (o_dec_ready[t]),
      .i_kill           (o_kill[t]),
      .i_redirect_valid (redirect_valid[t]),
      .i_redirect_pc    (redirect_pc[t])
    );
  end

  tb_cluster u_cluster (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_iss_valid       (o_iss_valid),
    .i_iss_pkt         (o_iss_pkt),
    .i_iss_cancel      (o_iss_cancel),
    .i_kill            (o_kill),
    .i_rt_valid        (o_rt_valid),
    .i_rt_tid          (o_rt_tid),
    .i_rt_lane         (o_rt_lane),
    .i_rt_harden       (o_rt_harden),
    .i_st_rel_seq      (o_st_rel_seq),
    .i_rt_rollback     (o_rt_rollback),
    .i_rt_rollback_seq (o_rt_rollback_seq),
    .o_cmpl_valid      (i_cmpl_valid),
    .o_cmpl            (i_cmpl),
    .o_vwake_valid     (i_vwake_valid),
    .o_vwake_tag       (i_vwake_tag),
    .o_cluster_err     (i_cluster_err),
    .o_br_valid        (i_br_valid),
    .o_br              (i_br)
  );

  tb_issue_check u_issue_check (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_iss_valid       (o_iss_valid),
    .i_iss_pkt         (o_iss_pkt),
    .i_iss_cancel      (o_iss_cancel),
    .i_kill            (o_kill),
    .i_rt_valid        (o_rt_valid),
    .i_rt_tid          (o_rt_tid),
    .i_rt_lane         (o_rt_lane),
    .i_rt_harden       (o_rt_harden),
    .i_rt_rollback     (o_rt_rollback),
    .i_rt_rollback_seq (o_rt_rollback_seq)
  );

  tb_lsu u_lsu (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_kill           (o_kill),
    .o_lsu_rpt_valid  (i_lsu_rpt_valid),
    .o_lsu_rpt        (i_lsu_rpt),
    .o_lsu_ordv_valid (i_lsu_ordv_valid),
    .o_lsu_ordv       (i_lsu_ordv),
    .o_lsu_fill_valid (i_lsu_fill_valid),
    .o_lsu_fill       (i_lsu_fill)
  );

  tb_trap u_trap (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_trap_valid     (o_trap_valid),
    .i_trap           (o_trap),
    .i_kill           (o_kill),
    .o_irq            (i_irq),
    .o_irq_cause      (i_irq_cause),
    .o_redirect_valid (redirect_valid),
    .o_redirect_pc    (redirect_pc)
  );

  tb_store_check u_store (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_st_rel_valid (o_st_rel_valid),
    .i_st_rel_seq   (o_st_rel_seq),
    .i_rt_harden    (o_rt_harden),
    .i_rt_valid     (o_rt_valid),
    .i_rt_tid       (o_rt_tid),
    .i_rt_lane      (o_rt_lane),
    .i_rt_rollback  (o_rt_rollback),
    .i_kill         (o_kill)
  );

  tb_flip u_flip (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n)
  );

  tb_apb u_apb (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .o_psel    (i_psel),
    .o_penable (i_penable),
    .o_pwrite  (i_pwrite),
    .o_paddr   (i_paddr),
    .o_pwdata  (i_pwdata),
    .o_pstrb   (i_pstrb),
    .o_pprot   (i_pprot),
    .i_prdata  (o_prdata),
    .i_pready  (o_pready),
    .i_pslverr (o_pslverr)
  );

  // scoreboard
  longint cyc;
  logic rst_prev;
  logic first_after_reset;
  longint last_retire_cycle;
  logic hang_reported;
  seq_t harden_prev[NUM_THREADS];
  logic [NUM_THREADS-1:0] kill_due;
  br_rsl_t br_pending[NUM_THREADS];
  logic br_port_prev_valid;
  iss_pkt_t br_port_prev;
  logic br_cancelled;
  logic [NUM_THREADS-1:0] t2_pending;
  longint t2_start[NUM_THREADS];
  int t2_hist[8] = '{default: 0};
  int take_hist[RENAME_W+1] = '{default: 0};
  int design_errors = 0;
  int stall_run[NUM_THREADS] = '{default: 0};
  longint stall_end[NUM_THREADS] = '{default: -100};
  fflags_t fflags_prev[NUM_THREADS];


  function automatic logic any_valid_out();
    logic any;
    any = |o_dec_ready || |o_iss_valid || |o_iss_cancel || |o_trap_valid || |o_rt_valid ||
        |o_rt_rollback || |o_st_rel_valid || o_pready || o_pslverr;
    for (int t = 0; t < NUM_THREADS; t++) any |= o_kill[t].valid;
    return any;
  endfunction

  function automatic logic all_halted();
    logic halted;
    halted = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) halted &= !env.fe_enable[t] || env.refm[t].halted();
    return halted;
  endfunction

  always @(posedge i_clk) begin
    int ready_threads;
    bit lost;
    logic [XLEN-1:0] got;
    string msg;
    int t;
    seq_t inst_base;
    env.cycle = cyc;
    if (tb_error_count() > design_errors) begin
      if (design_errors < 3)
        env.fail($sformatf("design assertion failed in cycle %0d, see the %%Error line", cyc));
      else env.n_fail++;
      design_errors = tb_error_count();
    end
    if (!i_rst_n) begin
      env.reset_models();
      if (!rst_prev)
        env.check(!any_valid_out(), "a valid, ready or PREADY output is high during reset");
      first_after_reset = 1'b1;
      for (int i = 0; i < NUM_THREADS; i++) env.lost_sync[i] = 1'b0;
      kill_due = '0;
      t2_pending = '0;
      last_retire_cycle = cyc;
      for (int i = 0; i < NUM_THREADS; i++) harden_prev[i] = '1;
      for (int i = 0; i < NUM_THREADS; i++) fflags_prev[i] = '0;
      err_monitor_reset();

    end else begin
      // decode handshake
      ready_threads = 0;
      for (int i = 0; i < NUM_THREADS; i++) ready_threads += (o_dec_ready[i] != '0);
      env.check(ready_threads <= 1, $sformatf("o_dec_ready high for %0d threads", ready_threads));
      if (first_after_reset && env.check_first_take)
        env.check((o_dec_ready & i_dec_valid) != '0,
                  "no decode lane taken in the first cycle after reset");
      first_after_reset = 1'b0;
      begin
        automatic int lanes = 0;
        for (int i = 0; i < NUM_THREADS; i++) lanes += $countones(o_dec_ready[i] & i_dec_valid[i]);
        take_hist[lanes]++;
      end

      // retire trace against the reference model
      if (o_rt_valid != '0) begin
        t = int'(o_rt_tid);
        env.check(((o_rt_valid + 1'b1) & o_rt_valid) == '0,
                  $sformatf("o_rt_valid %b is not a prefix", o_rt_valid));
        if (t >= NUM_THREADS) env.fail($sformatf("retire trace for thread %0d", t));
        else begin
          // A non-retryable or MMIO micro-op needs an empty window when its instruction
          // retires. Earlier lanes of the group move R, so R is taken at the first lane of
          // the instruction.
          inst_base = env.refm[t].last_seq;
          for (int l = 0; l < RETIRE_W; l++) begin
            if (o_rt_valid[l]) begin
              got = o_rt_lane[l].dst_valid ? env.regfile[o_rt_lane[l].dst_tag] : '0;
              if (env.refm[t].uidx == 0) inst_base = env.refm[t].last_seq;
              if (env.refm[t].cur.n > 0 &&
                  (env.refm[t].next_uop().nonretry || env.refm[t].next_is_mmio())) begin
                env.check(harden_prev[t] == inst_base,
                          $sformatf("thread %0d nonretry seq %0d retired with its window open (H %0d R %0d)",
                                    t, o_rt_lane[l].seq, harden_prev[t], inst_base));
                env.csr_retired++;
              end
              if (env.lost_sync[t]) continue;
              msg = env.refm[t].check_retire(o_rt_lane[l], got, lost);
              env.check(msg == "", $sformatf("thread %0d %s", t, msg));
              if (rv_on) begin
                msg = rv_check[t].retire(o_rt_lane[l], got);
                env.check(msg == "", $sformatf("spike log: %s", msg));
              end
              if (lost) begin
                env.lost_sync[t] = 1'b1;
                env.note($sformatf("thread %0d left program order, its later retires are not checked",
                                   t));
              end
              env.retired[t]++;
            end
          end
          env.check(o_rt_lane[$countones(o_rt_valid)-1].inst_end,
                    $sformatf("thread %0d retire group ends inside an instruction", t));
          last_retire_cycle = cyc;
        end
      end

      // committed FP flags, from the trace cycle or the one after
      for (int i = 0; i < NUM_THREADS; i++) begin
        if (!env.lost_sync[i] && o_fflags[i] != env.refm[i].fflags) begin
          if (o_fflags[i] == fflags_prev[i]) env.fflags_lag++;
          else
            env.fail($sformatf("thread %0d o_fflags %b, expected %b", i, o_fflags[i],
                               env.refm[i].fflags));
        end
        fflags_prev[i] = env.refm[i].fflags;
      end
      err_monitor();


      // kills, and the kill due for last cycle's mispredict
      for (int i = 0; i < NUM_THREADS; i++) begin
        if (o_kill[i].valid) begin
          env.kills++;
          env.check(o_kill[i].reason inside {KR_MISPREDICT, KR_EXCEPTION, KR_INTERRUPT} ||
                    (o_kill[i].reason == KR_ORDER && env.order_kills_ok) || errs.active,

                    $sformatf("thread %0d kill reason %0d with no error or load in flight", i,
                              o_kill[i].reason));
          if (env.verbose)
            env.note($sformatf("kill t%0d seq %0d reason %0d refetch %0d pc %h", i,
                               o_kill[i].seq, o_kill[i].reason, o_kill[i].refetch, o_kill[i].pc));
        end
        if (kill_due[i]) begin
          env.check(o_kill[i].valid, $sformatf("thread %0d no kill in the cycle after the mispredict of seq %0d",
                                               i, br_pending[i].seq));
          if (o_kill[i].valid && o_kill[i].reason == KR_MISPREDICT)
            env.check(o_kill[i].refetch && o_kill[i].pc == br_pending[i].target &&
                      seq_older(br_pending[i].seq, o_kill[i].seq),
                      $sformatf("thread %0d mispredict kill seq %0d refetch %0d pc %h, branch seq %0d target %h",
                                i, o_kill[i].seq, o_kill[i].refetch, o_kill[i].pc,
                                br_pending[i].seq, br_pending[i].target));
        end
      end
      // a resource stall of 5 cycles or more, remembered for a few cycles after it ends
      for (int i = 0; i < NUM_THREADS; i++) begin
        if (i_dec_valid[i][0] && !o_dec_ready[i][0]) stall_run[i]++;
        else begin
          if (stall_run[i] >= 5) stall_end[i] = cyc;
          stall_run[i] = 0;
        end
      end
      kill_due = '0;
      // the engine drops the resolution of a packet cancelled in the same cycle
      br_cancelled = o_iss_cancel[P_ALUBR] && br_port_prev_valid &&
          i_br.tid == br_port_prev.tid && i_br.seq == br_port_prev.seq;
      if (i_br_valid && i_br.mispredict && int'(i_br.tid) < NUM_THREADS && !br_cancelled &&
          !u_cluster.stale_br_r &&
          !(o_kill[i_br.tid].valid && seq_killed(i_br.seq, o_kill[i_br.tid].seq))) begin
        kill_due[i_br.tid] = 1'b1;
        br_pending[i_br.tid] = i_br;
        env.mispredicts++;
        if (stall_run[i_br.tid] >= 5 || cyc - stall_end[i_br.tid] <= 4) env.t2_after_stall++;
      end

      // T2, mispredict report to the first lane taken on that thread
      for (int i = 0; i < NUM_THREADS; i++) begin
        if (t2_pending[i] && (o_dec_ready[i] & i_dec_valid[i]) != '0) begin
          automatic int delta = int'(cyc - t2_start[i]);
          t2_pending[i] = 1'b0;
          env.t2_count++;
          env.t2_sum += delta;
          if (delta < env.t2_min) env.t2_min = delta;
          if (delta > env.t2_max) env.t2_max = delta;
          t2_hist[(delta < 7) ? delta : 7]++;
          if (delta != 2) begin
            env.t2_target_miss++;
            if (env.t2_enforce)
              env.fail($sformatf("T2 thread %0d first correct-path lane taken %0d cycles after the mispredict report",
                                 i, delta));
          end
        end
      end
      if (kill_due != '0) begin
        t2_pending[i_br.tid] = 1'b1;
        t2_start[i_br.tid] = cyc;
      end

      if (!errs.active)
        env.check((o_rt_rollback == '0 || env.rollback_ok) && o_rt_ckstop == '0,
                  $sformatf("rollback %b or check-stop %b with no error injected", o_rt_rollback,
                            o_rt_ckstop));

      // watchdog on retire progress
      if (!hang_reported && cyc - last_retire_cycle > env.hang_limit && !all_halted()) begin
        env.fail($sformatf("nothing retired for %0d cycles", env.hang_limit));
        hang_reported = 1'b1;
      end
    end
    for (int i = 0; i < NUM_THREADS; i++) harden_prev[i] = o_rt_harden[i];
    br_port_prev_valid = i_rst_n && o_iss_valid[P_ALUBR];
    br_port_prev = o_iss_pkt[P_ALUBR];
    rst_prev = i_rst_n;
    cyc++;
    if (cyc > MAX_CYCLES) begin
      env.fail($sformatf("cycle watchdog at %0d cycles", MAX_CYCLES));
      end_test();
    end
  end

  // starvation guard monitor on the last thread
  localparam int STARVED = NUM_THREADS - 1;
  localparam int STARVE_SLACK = 3;
  bit starve_watch;
  bit starve_enforce;
  int starve_limit;
  int starve_iq_cap;
  int starve_rob_cap;
  int starve_gap;
  int starve_gap_max;
  longint starve_gap_cycle;
  longint starve_checked;
  longint starve_behind_takes;
  longint iq_used[NUM_THREADS];
  longint rows_used[NUM_THREADS];
  longint lanes_used[NUM_THREADS];
  logic [7:0] last_row[NUM_THREADS];
  longint last_kill[NUM_THREADS];

  task automatic starve_restart(int limit, bit enforce);
    starve_limit = limit;
    starve_enforce = enforce;
    starve_gap = 0;
    starve_gap_max = 0;
    starve_gap_cycle = -1;
    starve_checked = 0;
    starve_behind_takes = 0;
    starve_watch = 1'b1;
  endtask

  // the use counts are upper bounds of what D0 sees, because a packet
  // leaves two cycles after its select and a trace lane one cycle after its retire
  function automatic longint rows_bound(int t);
    return (rows_used[t] + 1 < lanes_used[t]) ? rows_used[t] + 1 : lanes_used[t];
  endfunction

  always @(posedge i_clk) begin
    logic room;
    logic taken;
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        iq_used[t] = 0;
        rows_used[t] = 0;
        lanes_used[t] = 0;
        last_row[t] = 8'hff;
        last_kill[t] = -1000;
      end
      starve_gap = 0;
    end else begin
      room = i_dec_valid[STARVED][0] && !o_kill[STARVED].valid && cyc - last_kill[STARVED] > 40 &&
          iq_used[STARVED] + 8 <= starve_iq_cap &&
          iq_used[0] + iq_used[STARVED] + 8 <= 2 * IQ_INT_DEPTH &&
          (rows_bound(STARVED) + 1) * 4 <= starve_rob_cap &&
          rows_bound(0) + rows_bound(STARVED) + 2 <= ROB_ROWS;
      taken = (o_dec_ready[STARVED] & i_dec_valid[STARVED]) != '0;
      if (starve_watch && NUM_THREADS > 1) begin
        if (taken) begin
          if (iq_used[STARVED] > iq_used[0]) starve_behind_takes++;
          starve_gap = 0;
        end else if (room) begin
          starve_gap++;
          starve_checked++;
          if (starve_gap > starve_gap_max) begin
            starve_gap_max = starve_gap;
            starve_gap_cycle = cyc;
          end
          if (starve_enforce && starve_gap == starve_limit + STARVE_SLACK)
            env.fail($sformatf("thread %0d not taken for %0d cycles with valid lanes and room, STARVE %0d allows %0d (scheduler use %0d against %0d)",
                               STARVED, starve_gap, starve_limit,
                               starve_limit + STARVE_SLACK - 1, iq_used[STARVED], iq_used[0]));
        end else starve_gap = 0;
      end

      // use counts
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (o_kill[t].valid) last_kill[t] = cyc;
        if ((o_dec_ready[t] & i_dec_valid[t]) != '0) rows_used[t]++;
        lanes_used[t] += $countones(o_dec_ready[t] & i_dec_valid[t]);
        for (int l = 0; l < RENAME_W; l++)
          if (o_dec_ready[t][l] && i_dec_valid[t][l] && i_dec_uop[t][l].cls != CL_NOP &&
              !i_dec_uop[t][l].exc)
            iq_used[t]++;
      end
      for (int p = 0; p < NUM_PORTS; p++)
        if (o_iss_valid[p] && int'(o_iss_pkt[p].tid) < NUM_THREADS) iq_used[o_iss_pkt[p].tid]--;
      if (o_rt_valid != '0 && int'(o_rt_tid) < NUM_THREADS) begin
        lanes_used[o_rt_tid] -= $countones(o_rt_valid);
        for (int l = 0; l < RETIRE_W; l++) begin
          if (o_rt_valid[l] && o_rt_lane[l].seq[9:2] != last_row[o_rt_tid]) begin
            last_row[o_rt_tid] = o_rt_lane[l].seq[9:2];
            rows_used[o_rt_tid]--;
          end
        end
      end
    end
  end

  longint port_issued[NUM_PORTS];
  longint port_alu[NUM_PORTS];

  always @(posedge i_clk)
    for (int p = 0; p < NUM_PORTS; p++)
      if (i_rst_n && o_iss_valid[p]) begin
        port_issued[p]++;
        if (o_iss_pkt[p].cls == CL_ALU) port_alu[p]++;
      end

  // guard monitor on the last thread: its wait counts every cycle in which it has a
  // lane and room under its own caps, whether or not the shared resources have room
  localparam int GUARD_EARLY_SLACK = 4;
  localparam int GUARD_MARGIN = 6;
  bit guard_watch;
  bit guard_hold_check;
  bit guard_early_check;
  int guard_limit;
  int guard_wait;
  int guard_wait_other;
  int guard_wait_max;
  int guard_past_limit;
  int guard_early_checked;
  int guard_takes;

  task automatic guard_restart(int limit, bit hold_check, bit early_check);
    guard_limit = limit;
    guard_hold_check = hold_check;
    guard_early_check = early_check;
    guard_wait = 0;
    guard_wait_other = 0;
    guard_wait_max = 0;
    guard_past_limit = 0;
    guard_early_checked = 0;
    guard_takes = 0;
    guard_watch = 1'b1;
  endtask

  always @(posedge i_clk) begin
    logic wants;
    logic taken;
    logic other_taken;
    if (!i_rst_n) begin
      guard_wait = 0;
      guard_wait_other = 0;
    end else if (guard_watch && NUM_THREADS > 1) begin
      wants = i_dec_valid[STARVED][0] && !o_kill[STARVED].valid &&
          cyc - last_kill[STARVED] > 40 && iq_used[STARVED] + 1 <= starve_iq_cap &&
          (rows_bound(STARVED) + 1) * 4 <= starve_rob_cap;
      taken = (o_dec_ready[STARVED] & i_dec_valid[STARVED]) != '0;
      other_taken = (o_dec_ready[0] & i_dec_valid[0]) != '0;
      // thread 0 may go first only if it has waited at least as long itself
      if (guard_hold_check && other_taken && guard_wait >= guard_limit + STARVE_SLACK &&
          guard_wait > guard_wait_other + STARVE_SLACK)
        env.fail($sformatf("thread 0 renamed after a wait of %0d cycles while thread %0d had waited %0d cycles, STARVE %0d",
                           guard_wait_other, STARVED, guard_wait, guard_limit));
      if (other_taken) guard_wait_other = 0;
      else if (i_dec_valid[0][0] && !o_kill[0].valid) guard_wait_other++;
      if (taken) begin
        // holding clearly more scheduler entries, the thread can only win by the guard
        if (env.verbose)
          env.note($sformatf("guard: thread %0d taken after %0d cycles, scheduler use %0d against %0d",
                             STARVED, guard_wait, iq_used[STARVED], iq_used[0]));
        if (guard_early_check && iq_used[STARVED] >= iq_used[0] + GUARD_MARGIN &&
            i_dec_valid[0][0]) begin
          guard_early_checked++;
          env.check(guard_wait >= guard_limit - GUARD_EARLY_SLACK,
                    $sformatf("thread %0d taken after a wait of %0d cycles while holding %0d scheduler entries against %0d, STARVE %0d",
                              STARVED, guard_wait, iq_used[STARVED], iq_used[0], guard_limit));
        end
        guard_takes++;
        guard_wait = 0;
      end else if (wants) begin
        guard_wait++;
        if (guard_wait == guard_limit + STARVE_SLACK) guard_past_limit++;
        if (guard_wait > guard_wait_max) guard_wait_max = guard_wait;
      end
    end
  end

  // T2 cause monitor. It keeps its own rename model: sequence numbers as the interface
  // gives them (a row of four per group, a kill trims the counter to the row after its
  // last kept lane), the checkpoints held by live branches, and each thread's use of
  // the shared structures. Every mispredict not renamed in t + 2 gets one cause.
  typedef enum int {
    T2C_NO_CKPT,
    T2C_KILL,
    T2C_OTHER,
    T2C_FRONT_END,
    T2C_CAP,
    T2C_ROW,
    T2C_QUEUE,
    T2C_REG,
    T2C_NONE,
    T2C_NUM
  } t2_cause_e;

  typedef struct {
    logic branch;
    logic sched;
    logic dst;
    dec_uop_t uop;
    longint killed_at;
    longint retired_at;
  } t2_uop_t;

  // a killed lane can hold its row and register until a walk reaches it
  localparam int T2_LAG = 3;
  localparam int KILL_HOLD = ROB_ROWS + 8;
  localparam int FREE_INT_REGS = INT_PREGS - ARCH_REGS * NUM_THREADS - SHADOW_DEPTH;
  int t2_cause_hist[T2C_NUM] = '{default: 0};
  bit t2_cause_enforce;
  logic [7:0] m_tail_row[NUM_THREADS];
  t2_uop_t m_live[NUM_THREADS][int];
  longint m_ckpt_free_at[NUM_THREADS][int];
  logic m_ckpt_of[NUM_THREADS][int];
  logic [RENAME_W-1:0] m_d1_take[NUM_THREADS];
  dec_uop_t m_d1_uop[NUM_THREADS][RENAME_W];
  longint m_seq_miss;
  bit m_seq_enforce;
  longint pc_used_off_port;
  logic [7:0] m_rob_cap[NUM_THREADS];
  logic [7:0] m_iq_cap[NUM_THREADS];
  logic [7:0] m_starve_limit;
  int m_wait[NUM_THREADS];
  logic t2_has_ckpt[NUM_THREADS];
  int t2_age[NUM_THREADS];
  seq_t t2_seq[NUM_THREADS];
  logic t2_other_kill[NUM_THREADS];

  function automatic logic uop_sched(dec_uop_t u);
    return u.cls != CL_NOP && !u.exc;
  endfunction

  function automatic logic uop_dst(dec_uop_t u);
    return u.dst.valid && !u.dst.fp && u.dst.idx != '0 && uop_sched(u);
  endfunction

  function automatic logic m_held(longint at, int hold);
    return at < 0 || cyc - at < hold;
  endfunction

  // upper bounds of the rows, scheduler entries and registers thread t holds,
  // counting the group in D1
  function automatic void m_use(int t, output int rows, output int sched, output int regs);
    bit row_seen[int];
    sched = 0;
    regs = 0;
    foreach (m_live[t][k]) begin
      automatic t2_uop_t m = m_live[t][k];
      if (m.killed_at >= 0) begin
        if (m_held(m.killed_at, KILL_HOLD)) begin
          row_seen[k >> LANE_W] = 1'b1;
          regs += m.dst;
        end
        if (m_held(m.killed_at, T2_LAG)) sched += m.sched;
      end else begin
        if (m_held(m.retired_at, T2_LAG)) row_seen[k >> LANE_W] = 1'b1;
        if (m_held(m.retired_at, HARDEN_DELAY + T2_LAG)) regs += m.dst;
        sched += m.sched;
      end
    end
    rows = row_seen.num() + int'(m_d1_take[t] != '0);
    for (int l = 0; l < RENAME_W; l++) begin
      if (m_d1_take[t][l]) begin
        sched += uop_sched(m_d1_uop[t][l]);
        regs += uop_dst(m_d1_uop[t][l]);
      end
    end
  endfunction

  // the resource that the first presented instruction of thread t may lack, T2C_NONE when
  // every one of them has room
  function automatic t2_cause_e m_stall(int t);
    int rows[NUM_THREADS];
    int sched[NUM_THREADS];
    int regs[NUM_THREADS];
    int all_rows;
    int all_sched;
    int all_regs;
    int need_sched;
    int need_regs;
    int slack;
    dec_uop_t u;
    all_rows = 0;
    all_sched = 0;
    all_regs = 0;
    for (int i = 0; i < NUM_THREADS; i++) begin
      m_use(i, rows[i], sched[i], regs[i]);
      all_rows += rows[i];
      all_sched += sched[i];
      all_regs += regs[i];
    end
    // the micro-ops of the first instruction are renamed together, so all of them need room
    need_sched = 0;
    need_regs = 0;
    slack = 0;
    for (int l = 0; l < RENAME_W && i_dec_valid[t][l]; l++) begin
      u = i_dec_uop[t][l];
      if (uop_sched(u)) begin
        need_sched++;
        if (class_is_mem(u.cls)) slack = IQ_INT_DEPTH - IQ_MEM_DEPTH / 4;
        else if (class_is_fp(u.cls) || (u.dst.valid && u.dst.fp) ||
                 (u.src[0].valid && u.src[0].fp) || (u.src[1].valid && u.src[1].fp) ||
                 (u.src[2].valid && u.src[2].fp))
        begin
          int fp_slack = IQ_INT_DEPTH - (IQ_FP_DEPTH - 3 * (IQ_FP_DEPTH / 4 - 1) - 2);
          if (fp_slack > slack) slack = fp_slack;
        end
      end
      need_regs += int'(uop_dst(u));
      if (u.inst_end) break;
    end

    // a bank fill order can leave this many free entries unusable for more than one lane
    if (need_sched > 1 && slack == 0) slack = 3 * (IQ_INT_DEPTH / 4 - 1);
    if ((rows[t] + 1) * RENAME_W > int'(m_rob_cap[t]) ||
        (need_sched > 0 && sched[t] + need_sched > int'(m_iq_cap[t])))
      return T2C_CAP;
    if (all_rows + 1 > ROB_ROWS) return T2C_ROW;
    if (need_sched > 0 && all_sched + need_sched + slack > IQ_INT_DEPTH) return T2C_QUEUE;
    if (need_regs > 0 && all_regs + 2 * RENAME_W > FREE_INT_REGS) return T2C_REG;
    return T2C_NONE;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        m_tail_row[t] = '0;
        m_live[t].delete();
        m_ckpt_free_at[t].delete();
        m_ckpt_of[t].delete();
        m_d1_take[t] = '0;
        m_rob_cap[t] = (NUM_THREADS > 1) ? 8'd160 : 8'(ROB_ENTRIES);
        m_iq_cap[t] = (NUM_THREADS > 1) ? 8'd96 :
            8'(2 * IQ_INT_DEPTH + IQ_MEM_DEPTH + (FP_EN ? IQ_FP_DEPTH : 0));
        t2_age[t] = -1;
        m_wait[t] = 0;
      end
      m_starve_limit = 8'h10;
    end else begin
      // caps as written over APB
      if (i_psel && i_penable && i_pwrite && o_pready && !o_pslverr)
        for (int t = 0; t < NUM_THREADS; t++)
          if (i_paddr == 12'h010 + 12'(4 * t)) begin
            if (i_pstrb[0]) m_rob_cap[t] = i_pwdata[7:0];
            if (i_pstrb[1]) m_iq_cap[t] = i_pwdata[15:8];
          end
      if (i_psel && i_penable && i_pwrite && o_pready && !o_pslverr && i_paddr == 12'h020 &&
          i_pstrb[0])
        m_starve_limit = i_pwdata[7:0];

      for (int t = 0; t < NUM_THREADS; t++) begin
        // forget lanes and checkpoints gone long enough
        begin
          automatic int done[$];
          foreach (m_live[t][k])
            if (!m_held(m_live[t][k].killed_at, KILL_HOLD) ||
                !m_held(m_live[t][k].retired_at, HARDEN_DELAY + T2_LAG))
              done.push_back(k);
          foreach (done[i]) m_live[t].delete(done[i]);
          done.delete();
          foreach (m_ckpt_free_at[t][k])
            if (!m_held(m_ckpt_free_at[t][k], T2_LAG)) done.push_back(k);
          foreach (done[i]) m_ckpt_free_at[t].delete(done[i]);
        end

        // the group taken last cycle gets its row unless a kill drops it in D1
        if (m_d1_take[t] != '0 && !o_kill[t].valid) begin
          for (int l = 0; l < RENAME_W; l++) begin
            if (m_d1_take[t][l]) begin
              automatic int k = int'({m_tail_row[t], LANE_W'(l)});
              automatic t2_uop_t m;
              m.branch = m_d1_uop[t][l].cls == CL_BR;
              m.sched = uop_sched(m_d1_uop[t][l]);
              m.dst = uop_dst(m_d1_uop[t][l]);
              m.uop = m_d1_uop[t][l];
              m.killed_at = -1;
              m.retired_at = -1;
              m_live[t][k] = m;
              if (m.branch) begin
                m_ckpt_of[t][k] = m_ckpt_free_at[t].size() < NUM_CKPT;
                if (m_ckpt_of[t][k]) m_ckpt_free_at[t][k] = -1;
              end
            end
          end
          m_tail_row[t]++;
        end
        m_d1_take[t] = o_dec_ready[t] & i_dec_valid[t];
        for (int l = 0; l < RENAME_W; l++) m_d1_uop[t][l] = i_dec_uop[t][l];

        // a kill trims the tail and releases the killed lanes and checkpoints
        if (o_kill[t].valid) begin
          automatic logic [7:0] kill_tail =
              o_kill[t].seq[SEQ_W-1:LANE_W] + 8'(o_kill[t].seq[LANE_W-1:0] != '0);
          automatic logic [7:0] diff = m_tail_row[t] - kill_tail;
          if (diff != '0 && !diff[7]) m_tail_row[t] = kill_tail;
          foreach (m_live[t][k])
            if (m_live[t][k].killed_at < 0 && m_live[t][k].retired_at < 0 &&
                seq_killed(seq_t'(k), o_kill[t].seq))
              m_live[t][k].killed_at = cyc;
          foreach (m_ckpt_free_at[t][k])
            if (m_ckpt_free_at[t][k] < 0 && seq_killed(seq_t'(k), o_kill[t].seq))
              m_ckpt_free_at[t][k] = cyc;
        end
      end

      // issue, resolution and retire
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (o_iss_valid[p] && int'(o_iss_pkt[p].tid) < NUM_THREADS) begin
          automatic int t = int'(o_iss_pkt[p].tid);
          automatic int k = int'(o_iss_pkt[p].seq);
          // the pc is defined on ALU/BR only
          if (m_live[t].exists(k) && m_live[t][k].uop.cls == o_iss_pkt[p].cls &&
              m_live[t][k].uop.ctrl == o_iss_pkt[p].ctrl &&
              m_live[t][k].uop.imm == o_iss_pkt[p].imm &&
              (p != P_ALUBR || o_iss_pkt[p].pc == m_live[t][k].uop.pc)) begin
            // memory and FP entries can issue again after a report, so they stay counted until
            // retire or kill, which keeps the room an upper bound
            if (p <= P_ALUMD) m_live[t][k].sched = 1'b0;
            if (m_live[t][k].uop.pc_used && p != P_ALUBR) begin
              pc_used_off_port++;
              env.fail($sformatf("t%0d seq %0d pc %h reads its pc and issued on port %0d, not ALU/BR",
                                 t, o_iss_pkt[p].seq, m_live[t][k].uop.pc, p));
            end
          end else begin
            m_seq_miss++;
            if (m_seq_enforce)
              env.fail($sformatf("issue port %0d t%0d seq %0d pc %h cls %0d matches no renamed micro-op%s",
                                 p, t, o_iss_pkt[p].seq, o_iss_pkt[p].pc, o_iss_pkt[p].cls,
                                 m_live[t].exists(k) ?
                                 $sformatf(" (renamed there: pc %h cls %0d ctrl %h imm %h)",
                                           m_live[t][k].uop.pc, m_live[t][k].uop.cls,
                                           m_live[t][k].uop.ctrl, m_live[t][k].uop.imm) : ""));
          end
        end
      end
      if (i_br_valid && int'(i_br.tid) < NUM_THREADS && !u_cluster.stale_br_r &&
          m_ckpt_free_at[i_br.tid].exists(int'(i_br.seq)) &&
          m_ckpt_free_at[i_br.tid][int'(i_br.seq)] < 0)
        m_ckpt_free_at[i_br.tid][int'(i_br.seq)] = cyc;
      if (o_rt_valid != '0 && int'(o_rt_tid) < NUM_THREADS)
        for (int l = 0; l < RETIRE_W; l++)
          if (o_rt_valid[l] && m_live[o_rt_tid].exists(int'(o_rt_lane[l].seq)))
            m_live[o_rt_tid][int'(o_rt_lane[l].seq)].retired_at = cyc;

      // cause of a mispredict that misses t + 2, judged in t + 2 from the ports alone
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (t2_age[t] >= 0) t2_age[t]++;
        if (t2_age[t] >= 0 && (o_dec_ready[t] & i_dec_valid[t]) != '0) t2_age[t] = -1;
        if (t2_age[t] == 1) t2_other_kill[t] = NUM_THREADS > 1 && o_kill[(t + 1) % NUM_THREADS].valid;
        if (t2_age[t] == 2) begin
          automatic t2_cause_e cause;
          automatic int other = (t + 1) % NUM_THREADS;
          if (!t2_has_ckpt[t]) cause = T2C_NO_CKPT;
          else if (o_kill[t].valid || o_trap_valid[t]) cause = T2C_KILL;
          else if (!i_dec_valid[t][0]) cause = T2C_FRONT_END;
          else cause = m_stall(t);

          // Thread select prefers the thread killed in t + 1 whenever it has room, so the other
          // thread's take excuses the miss only when both were killed then or the starvation
          // guard can force it. The wait counted here bounds the guard's count.
          if (cause == T2C_NONE && NUM_THREADS > 1 &&
              (o_dec_ready[other] & i_dec_valid[other]) != '0 &&
              (t2_other_kill[t] || m_wait[other] >= int'(m_starve_limit)))
            cause = T2C_OTHER;
          t2_cause_hist[cause]++;
          if (cause == T2C_NONE && $test$plusargs("t2debug"))
            env.note($sformatf("t2debug t%0d can_go %b take %b block %b rob_ok %b free_rows %0d avail %h qfit %h capfit %h pick %0d/%0d walk %b",
                               t, u_dut.u_dispatch.can_go, u_dut.u_dispatch.take[t],
                               u_dut.u_dispatch.i_rename_block, u_dut.u_dispatch.rob_ok,
                               u_dut.u_dispatch.i_rob_free_rows, u_dut.u_dispatch.i_fl_avail,
                               u_dut.u_dispatch.queue_fit, u_dut.u_dispatch.cap_fit,
                               u_dut.u_dispatch.pick_valid, u_dut.u_dispatch.pick_tid,
                               u_dut.u_recover.walk_act_r));
          if (cause == T2C_NONE && t2_cause_enforce)
            env.fail($sformatf("T2 thread %0d mispredict of seq %0d has a checkpoint, its path presented and room, and is not renamed in t + 2",
                               t, t2_seq[t]));
        end
      end

      // a mispredict report not covered by a kill starts the count
      if (i_br_valid && i_br.mispredict && int'(i_br.tid) < NUM_THREADS && !u_cluster.stale_br_r &&
          !(o_kill[i_br.tid].valid && seq_killed(i_br.seq, o_kill[i_br.tid].seq))) begin
        t2_age[i_br.tid] = 0;
        t2_seq[i_br.tid] = i_br.seq;
        t2_has_ckpt[i_br.tid] = m_ckpt_of[i_br.tid].exists(int'(i_br.seq)) &&
            m_ckpt_of[i_br.tid][int'(i_br.seq)];
      end

      // cycles each thread has waited with a lane presented since its last take
      for (int t = 0; t < NUM_THREADS; t++) begin
        if ((o_dec_ready[t] & i_dec_valid[t]) != '0) m_wait[t] = 0;
        else if (i_dec_valid[t][0]) m_wait[t]++;
      end
    end
  end

  // test helpers
  task automatic reset_dut(int cycles);
    if ($test$plusargs("dump")) dump_programs();
    i_rst_n <= 1'b0;
    repeat (cycles) @(posedge i_clk);
    i_rst_n <= 1'b1;
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      @(posedge i_clk);
      if (hang_reported) break;
    end
  endtask

  function automatic longint total_retired();
    longint sum;
    sum = 0;
    for (int t = 0; t < NUM_THREADS; t++) sum += env.retired[t];
    return sum;
  endfunction

  task automatic clear_programs();
    for (int t = 0; t < NUM_THREADS; t++) env.prog[t].insts.delete();
  endtask

  function automatic gen_weights_t mix_weights(bit traps, bit csr);
    gen_weights_t w;
    w.alu = 40;
    w.mul = 8;
    w.div = 3;
    w.br = 12;
    w.multi = 8;
    w.nop = 2;
    w.csr = csr ? 2 : 0;
    w.exc = traps ? 2 : 0;
    w.loop = 4;
    return w;
  endfunction

  task automatic expect_retired(int t, longint minimum);
    env.check(env.retired[t] >= minimum,
              $sformatf("thread %0d retired %0d micro-ops, expected at least %0d", t,
                        env.retired[t], minimum));
  endtask

  task automatic print_stats();
    for (int t = 0; t < NUM_THREADS; t++)
      $display("thread %0d: retired %0d, traps %0d, interrupts %0d, decode lanes taken %0d", t,
               env.retired[t], env.refm[t].traps, env.irq_count[t], env.fe_taken_lanes[t]);
    $display("issued %0d, multiplies %0d, divides %0d, ALU on ALU/MUL/DIV %0d, mispredicts %0d, kills %0d",
             env.iss_count, env.mul_count, env.div_count, env.alu_on_md, env.mispredicts,
             env.kills);
    $display("source check: %0d packets, %0d on a source without a value and dropped, %0d violations",
             u_issue_check.checked, u_issue_check.dropped, u_issue_check.violations);
    $display("rename lanes per cycle (0..4): %0d %0d %0d %0d %0d", take_hist[0], take_hist[1],
             take_hist[2], take_hist[3], take_hist[4]);
    if (env.t2_count > 0)
      $display("T2 histogram (cycles 0..7+): %0d %0d %0d %0d %0d %0d %0d %0d", t2_hist[0],
               t2_hist[1], t2_hist[2], t2_hist[3], t2_hist[4], t2_hist[5], t2_hist[6], t2_hist[7]);
    if (env.t2_count > 0) begin
      $display("T2 misses of t + 2 by cause: no checkpoint %0d, another kill %0d, other thread's turn %0d, front end %0d, cap %0d, no ROB row %0d, no queue entry %0d, no free register %0d, unexplained %0d",
               t2_cause_hist[T2C_NO_CKPT], t2_cause_hist[T2C_KILL], t2_cause_hist[T2C_OTHER],
               t2_cause_hist[T2C_FRONT_END], t2_cause_hist[T2C_CAP], t2_cause_hist[T2C_ROW],
               t2_cause_hist[T2C_QUEUE], t2_cause_hist[T2C_REG], t2_cause_hist[T2C_NONE]);
      $display("T2 rename model: %0d issue packets with no matching renamed micro-op", m_seq_miss);
    end
  endtask

  task automatic dump_programs();
    tb_inst_t inst;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < env.prog[t].size(); i++) begin
        inst = env.prog[t].fetch(env.prog[t].base + 39'(4 * i));
        if (inst.n == 0) $display("t%0d %h: halt", t, env.prog[t].base + 39'(4 * i));
        for (int k = 0; k < inst.n; k++) $display("t%0d %s", t, uop_str(inst.uop[k]));
      end
    end
  endtask

  task automatic end_test();
    if (tb_error_count() > design_errors)
      env.fail($sformatf("design assertion failed in cycle %0d, see the %%Error line", cyc));
    print_stats();
    if (env.n_fail == 0) $display("PASS %s", env.test_name);
    else $display("FAIL %s: %s", env.test_name, env.first_fail);
    $finish;
  endtask

  final begin
    $display("%s: %0d passed, %0d failed", env.test_name, env.n_pass, env.n_fail);
    exit((env.n_fail != 0) ? 1 : 0);
  end

  // tests
  task automatic test_smoke();
    wb_prog_gen gen;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      for (int i = 0; i < 48; i++) gen.rand_alu();
      gen.jump_to(0);
      env.fe_bubble_pct[t] = 20;
    end
    reset_dut(8);
    run(3000);
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 500);
  endtask

  task automatic test_apb_regs();
    logic [31:0] data;
    logic err;
    wb_prog_gen gen;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.gen_independent(64);
    end
    reset_dut(8);

    // setup phase in the first cycle after reset
    u_apb.expect_read(12'h000, 32'h5742_0100, 1'b0, "ID after reset");
    u_apb.check_reset_values();

    // read-write registers with byte strobes
    u_apb.write(12'h020, 32'h0000_0033, 4'b0001, err);
    env.check(!err, "STARVE write raised PSLVERR");
    u_apb.expect_read(12'h020, 32'h33, 1'b0, "STARVE");
    u_apb.write(12'h024, 32'hffff_5a7e, 4'b0010, err);
    u_apb.expect_read(12'h024, 32'h5a08, 1'b0, "REPLAY after a byte-1 write");
    u_apb.write(12'h024, 32'h0000_4008, 4'b0011, err);
    u_apb.write(12'h010, 32'h0000_4080, 4'b0011, err);
    u_apb.expect_read(12'h010, 32'h4080, 1'b0, "CAP_T0");
    u_apb.write(12'h010, u_apb.cap_reset(), 4'b1111, err);
    u_apb.expect_read(12'h010, u_apb.cap_reset(), 1'b0, "CAP_T0 restored");
    if (NUM_THREADS > 1) begin
      u_apb.write(12'h014, 32'h0000_3050, 4'b1111, err);
      env.check(!err, "CAP_T1 write raised PSLVERR");
      u_apb.expect_read(12'h014, 32'h3050, 1'b0, "CAP_T1");
      u_apb.expect_read(12'h010, u_apb.cap_reset(), 1'b0, "CAP_T0 after a CAP_T1 write");
      u_apb.write(12'h014, 32'h0000_192c, 4'b0011, err);
      u_apb.expect_read(12'h014, 32'h192c, 1'b0, "CAP_T1 after a two-byte write");
      u_apb.write(12'h014, u_apb.cap_reset(), 4'b1111, err);
    end

    // read-only registers ignore writes
    u_apb.write(12'h000, 32'h1234_5678, 4'b1111, err);
    u_apb.expect_read(12'h000, 32'h5742_0100, 1'b0, "ID after a write");
    u_apb.write(12'h044, 32'h1, 4'b1111, err);
    env.check(!err, "SYND_CLR write raised PSLVERR");
    u_apb.expect_read(12'h040, 32'h0, 1'b0, "SYND after clear");

    // unmapped offsets
    u_apb.expect_read(12'h008, 32'h0, 1'b1, "unmapped 0x008");
    u_apb.expect_read(12'h030, 32'h0, 1'b1, "unmapped 0x030");
    u_apb.expect_read(12'h064, 32'h0, 1'b1, "unmapped 0x064");
    u_apb.expect_read(12'hffc, 32'h0, 1'b1, "unmapped 0xffc");
    u_apb.write(12'h100, 32'hffff_ffff, 4'b1111, err);
    env.check(err, "write to unmapped 0x100 without PSLVERR");
    u_apb.expect_read(12'h100, 32'h0, 1'b1, "unmapped 0x100 after a write");
    run(200);
  endtask

  task automatic measure_t1(int threads, real target);
    wb_prog_gen gen;
    longint start;
    real ipc;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.gen_independent(4096, $test$plusargs("t1_rotate") ? 1 : $test$plusargs("t1_nodst") ? 2 : 0);
      env.fe_enable[t] = (t < threads);
    end
    reset_dut(8);
    run(300);
    start = total_retired();
    run(20000);
    ipc = real'(total_retired() - start) / 20000.0;
    if (threads > 1)
      $display("T1 two threads: %.3f micro-ops retired per cycle over 20000 cycles (target %.1f)",
               ipc, target);
    else
      $display("T1 one thread: %.3f micro-ops retired per cycle over 20000 cycles (target %.1f)",
               ipc, target);
    env.check(ipc >= target, $sformatf("T1 %0d threads %.3f below %.1f", threads, ipc, target));
  endtask

  task automatic test_br_ckpt();
    wb_prog_gen gen;
    gen_weights_t w;
    w = mix_weights(1'b0, 1'b0);
    w.br = 30;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.gen_random(600, w);
      env.fe_bubble_pct[t] = 10;
    end
    env.fe_taken_pct = 50;
    reset_dut(8);
    run(15000);
    env.check(env.mispredicts >= 200, $sformatf("only %0d mispredicts", env.mispredicts));
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 3000);
  endtask

  // a long divide holds more branches than checkpoints, and the youngest ones mispredict
  task automatic test_br_nockpt();
    wb_prog_gen gen;
    gen_weights_t w;
    int start;
    gen = new(env.prog[0]);
    start = gen.here();
    gen.li(10, 100000);
    gen.li(11, 3);
    gen.div(12, 10, 11);
    for (int k = 0; k < NUM_CKPT + 4; k++) begin
      gen.br(OP_BEQ, 12, 0, 2, HINT_NOT_TAKEN);
      gen.alu(OP_ADDI, 13 + k % 8, 12, -1, k);
    end
    for (int k = 0; k < 4; k++) begin
      gen.br(OP_BNE, 12, 0, 2, HINT_NOT_TAKEN);
      gen.li(21 + k, k);
      gen.alu(OP_ADD, 25, 12, 13);
    end
    gen.jump_to(start);
    if (NUM_THREADS > 1) begin
      w = mix_weights(1'b0, 1'b0);
      w.br = 4;
      gen = new(env.prog[1]);
      gen.gen_random(300, w);
      env.fe_bubble_pct[1] = 30;
    end
    env.div_min = 100;
    env.div_max = 140;
    reset_dut(8);
    run(12000);
    env.check(env.mispredicts >= 60, $sformatf("only %0d mispredicts", env.mispredicts));
    expect_retired(0, 1000);
  endtask

  // older branch with a checkpoint waits on a divide, a younger one without resolves first
  task automatic test_br_nested();
    wb_prog_gen gen;
    int start;
    int older;
    int younger;
    gen_weights_t w;
    gen = new(env.prog[0]);
    start = gen.here();
    gen.li(10, 100000);
    gen.li(11, 7);
    gen.div(12, 10, 11);
    older = gen.here();
    gen.br(OP_BNE, 12, 0, 1, HINT_NOT_TAKEN);
    for (int k = 1; k < NUM_CKPT; k++) begin
      gen.br(OP_BEQ, 12, 0, 2, HINT_NOT_TAKEN);
      gen.alu(OP_ADDI, 13, 12, -1, k);
    end
    younger = gen.here();
    gen.br(OP_BEQ, 1, 1, 3, HINT_NOT_TAKEN);
    gen.li(14, 1);
    gen.li(15, 2);
    gen.alu(OP_ADD, 16, 1, 2);
    for (int k = 0; k < 3; k++) begin
      gen.br(OP_BEQ, 12, 0, 2, HINT_NOT_TAKEN);
      gen.alu(OP_XOR, 17, 16, 12);
    end
    gen.jump_to(start);
    gen.patch_branch(older, gen.here());
    for (int k = 0; k < 12; k++) gen.rand_alu();
    gen.mul(18, 12, 3);
    gen.alu(OP_ADD, 19, 18, 12);
    gen.jump_to(start);
    if (NUM_THREADS > 1) begin
      w = mix_weights(1'b0, 1'b0);
      gen = new(env.prog[1]);
      gen.gen_random(300, w);
      env.fe_bubble_pct[1] = 30;
      env.fe_taken_pct = 50;
    end
    env.div_min = 100;
    env.div_max = 140;
    reset_dut(8);
    run(12000);
    env.check(env.mispredicts >= 80, $sformatf("only %0d mispredicts", env.mispredicts));
    env.check(env.refm[0].retired >= 400, $sformatf("thread 0 retired only %0d",
                                                     env.refm[0].retired));
    $display("younger branch at pc %h, older at pc %h", env.prog[0].base + 4 * younger,
             env.prog[0].base + 4 * older);
  endtask

  // dependent chains of 1-cycle, multiply and divide producers
  task automatic test_b2b_dep();
    wb_prog_gen gen;
    int alu_first[NUM_THREADS];
    int alu_last[NUM_THREADS];
    int mul_first[NUM_THREADS];
    int mul_last[NUM_THREADS];
    longint span;
    localparam int CHAIN = 48;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      for (int i = 0; i < 8; i++) gen.rand_alu();
      alu_first[t] = gen.here();
      for (int i = 0; i < CHAIN; i++) gen.alu(OP_ADDI, 5, 5, -1, i + 1);
      alu_last[t] = gen.here() - 1;
      mul_first[t] = gen.here();
      for (int i = 0; i < CHAIN / 2; i++) gen.mul(6, 6, 7);
      mul_last[t] = gen.here() - 1;
      // the divides wait for the multiply chain, so they cannot hold ALU/MUL/DIV during it
      gen.alu(OP_ADD, 8, 8, 6);
      for (int i = 0; i < 12; i++) begin
        gen.div(8, 9, 8);
        gen.alu(OP_ADDI, 8, 8, -1, 3);
      end
      // mixed producers inside one rename group
      gen.alu(OP_ADD, 10, 10, 8);
      for (int i = 0; i < 40; i++) begin
        gen.alu(OP_ADD, 10, 10, 11);
        gen.mul(11, 10, 12);
        gen.alu(OP_XOR, 12, 11, 10);
        if (i % 4 == 0) gen.div(13, 12, 10);
        else gen.alu(OP_SUB, 13, 12, 13);
      end
      gen.halt();
      env.fe_bubble_pct[t] = 0;
    end

    // the other thread runs only 1-cycle chains, so ALU/MUL/DIV timing is thread 0's own
    if (NUM_THREADS > 1) begin
      env.prog[1].insts.delete();
      gen = new(env.prog[1]);
      alu_first[1] = gen.here();
      for (int i = 0; i < CHAIN; i++) gen.alu(OP_ADDI, 5, 5, -1, i + 1);
      alu_last[1] = gen.here() - 1;
      for (int i = 0; i < 200; i++) gen.alu(OP_XOR, 6 + i % 3, 6 + (i + 1) % 3, 9);
      gen.halt();
    end
    reset_dut(8);
    run(4000);
    for (int t = 0; t < NUM_THREADS; t++) begin
      env.check(env.refm[t].halted(), $sformatf("thread %0d did not reach the end of its program (pc %h)",
                                                t, env.refm[t].pc));
      span = env.issued(t, env.prog[t].base + 4 * alu_last[t]) -
          env.issued(t, env.prog[t].base + 4 * alu_first[t]);
      $display("thread %0d: %0d dependent ALU micro-ops issued over %0d cycles", t, CHAIN, span);
      env.check(span <= CHAIN - 1 + 4, $sformatf("thread %0d ALU chain of %0d took %0d cycles", t,
                                                 CHAIN, span));
      if (t > 0) continue;
      span = env.issued(t, env.prog[t].base + 4 * mul_last[t]) -
          env.issued(t, env.prog[t].base + 4 * mul_first[t]);
      $display("thread %0d: %0d dependent multiplies issued over %0d cycles", t, CHAIN / 2, span);
      env.check(span <= (CHAIN / 2 - 1) * LAT_MUL + 4,
                $sformatf("thread %0d multiply chain of %0d took %0d cycles", t, CHAIN / 2, span));
    end
  endtask

  task automatic test_md_collision();
    wb_prog_gen gen;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      // enough independent ALU work to need all four ALU ports around the multiplies
      for (int i = 0; i < 400; i++) begin
        case ($urandom_range(0, 15))
          0, 1: gen.mul(gen.rand_reg(), gen.rand_reg(), gen.rand_reg());
          2: gen.alu(OP_ADD, gen.rand_reg(), gen.rand_reg(), gen.rand_reg());
          default: gen.li(gen.rand_reg(), $urandom());
        endcase
      end
      gen.jump_to(0);
      env.fe_bubble_pct[t] = 0;
    end
    reset_dut(8);
    run(8000);
    $display("ALU micro-ops on ALU/MUL/DIV %0d, of them one or three cycles after a multiply %0d",
             env.alu_on_md, env.alu_near_mul);
    env.check(env.alu_on_md > 100, $sformatf("only %0d ALU micro-ops on ALU/MUL/DIV",
                                             env.alu_on_md));
    env.check(env.mul_count > 500, $sformatf("only %0d multiplies", env.mul_count));
  endtask

  task automatic test_irq_loop();
    wb_prog_gen gen;
    int top;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.li(1, 1);
      top = gen.here();
      for (int i = 0; i < 31; i++) gen.alu(OP_ADD, 2 + i % 20, 1, 2 + (i + 7) % 20);
      gen.jump_to(top);
      env.irq_enable[t] = 1'b1;
    end
    env.irq_gap_min = 150;
    env.irq_gap_max = 400;
    reset_dut(8);
    run(15000);
    $display("worst interrupt latency %0d cycles (bound %0d), %0d interrupts taken after a retire with the request pending",
             env.irq_worst_latency, env.irq_max_latency, irq_traps_after_retire);
    for (int t = 0; t < NUM_THREADS; t++)
      env.check(env.irq_count[t] >= 20, $sformatf("thread %0d took only %0d interrupts", t,
                                                  env.irq_count[t]));
  endtask

  task automatic test_exc_both();
    wb_prog_gen gen;
    gen_weights_t w;
    w = mix_weights(1'b1, 1'b0);
    w.exc = 4;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.gen_random(500, w);
      env.fe_bubble_pct[t] = 15;
    end
    env.fe_taken_pct = 30;
    reset_dut(8);
    run(15000);
    for (int t = 0; t < NUM_THREADS; t++)
      env.check(env.refm[t].traps >= 20, $sformatf("thread %0d took only %0d exceptions", t,
                                                   env.refm[t].traps));
  endtask

  task automatic test_csr_nonretry();
    wb_prog_gen gen;
    gen_weights_t w;
    w = mix_weights(1'b0, 1'b1);
    w.csr = 3;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.gen_random(400, w);
      env.fe_bubble_pct[t] = 10;
    end
    env.fe_taken_pct = 40;
    reset_dut(8);
    run(15000);
    env.check(env.csr_retired >= 20, $sformatf("only %0d nonretry micro-ops retired",
                                               env.csr_retired));
  endtask

  task automatic setup_rand_mix();
    wb_prog_gen gen;
    gen_weights_t w;
    w = mix_weights(!$test$plusargs("no_exc"), 1'b1);
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.gen_random(1500, w);
      env.fe_bubble_pct[t] = 25;
      env.irq_enable[t] = 1'b1;
    end
    env.irq_gap_min = 300;
    env.irq_gap_max = 1500;
    env.irq_max_latency = 200;
    env.fe_taken_pct = 40;
    env.cmpl_jitter_pct = 20;
    env.div_min = 4;
    env.div_max = 30;
  endtask

  task automatic test_rand_mix(bit t2_strict);
    setup_rand_mix();
    t2_cause_enforce = t2_strict;
    reset_dut(8);
    run(30000);
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 5000);
  endtask

  task automatic test_reset_mid();
    logic [31:0] data;
    logic err;
    longint retired_before;
    setup_rand_mix();
    reset_dut(8);
    run(5000 + $urandom_range(0, 100));
    for (int r = 0; r < 2; r++) begin
      retired_before = total_retired();
      reset_dut((r == 0) ? 5 : 2);
      u_apb.expect_read(12'h000, 32'h5742_0100, 1'b0, "ID in the first cycle after reset");
      run(4000 + $urandom_range(0, 100));
      env.check(total_retired() > retired_before + 1000, "little progress after a reset in mid-traffic");
    end
  endtask

  // caps rewritten over APB under random traffic
  task automatic test_cap_stress();
    logic err;
    logic [7:0] rob_cap;
    logic [7:0] iq_cap;
    setup_rand_mix();
    reset_dut(8);
    for (int i = 0; i < 12; i++) begin
      run(1500);
      for (int t = 0; t < NUM_THREADS; t++) begin
        rob_cap = 8'(4 * $urandom_range(2, ROB_ENTRIES / 4));
        iq_cap = 8'($urandom_range(4, 96));
        u_apb.write(12'h010 + 12'(4 * t), {16'd0, iq_cap, rob_cap}, 4'b0011, err);
        env.check(!err, "CAP write raised PSLVERR");
        u_apb.expect_read(12'h010 + 12'(4 * t), {16'd0, iq_cap, rob_cap}, 1'b0, "CAP");
        if ($test$plusargs("cap_diag")) begin
          logic [31:0] data;
          u_apb.read(12'h010 + 12'(4 * t), data, err);
          env.note($sformatf("diag CAP_T%0d reads %h after writing %h", t, data, {iq_cap, rob_cap}));
          u_apb.write(12'h010 + 12'(4 * t), {16'd0, iq_cap, rob_cap}, 4'b1111, err);
          u_apb.read(12'h010 + 12'(4 * t), data, err);
          env.note($sformatf("diag CAP_T%0d reads %h after a full-word write", t, data));
        end
      end
      u_apb.write(12'h020, 32'($urandom_range(1, 64)), 4'b0001, err);
    end
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 4000);
  endtask

  // mispredicting branch behind a long divide, wrong path fills the thread's share
  task automatic t2_program();
    wb_prog_gen gen;
    int start;
    int branch;
    clear_programs();
    gen = new(env.prog[0]);
    start = gen.here();
    gen.li(10, 5000);
    gen.li(11, 3);
    gen.div(12, 10, 11);
    branch = gen.here();
    gen.br(OP_BNE, 12, 0, 1, HINT_NOT_TAKEN);
    for (int i = 0; i < 220; i++) gen.li(1 + i % 29, i);
    gen.patch_branch(branch, gen.here());
    for (int i = 0; i < 8; i++) gen.alu(OP_ADDI, 1 + i, 12, -1, i);
    gen.jump_to(start);
    for (int t = 1; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    env.fe_bubble_pct[0] = 0;
  endtask

  task automatic test_t2_latency();
    logic err;
    int count_a;
    env.div_min = 90;
    env.div_max = 110;
    env.t2_enforce = 1'b1;
    t2_cause_enforce = 1'b1;
    t2_program();
    reset_dut(8);
    run(4000);
    count_a = env.t2_count;
    $display("T2 phase 1 (wrong path reaches the ROB cap): %0d mispredicts, min %0d max %0d cycles",
             count_a, env.t2_min, env.t2_max);

    // raise the cap to the whole ROB so that free registers run out first
    u_apb.write(12'h010, {16'h0060, 8'(ROB_ENTRIES)}, 4'b0011, err);
    run(4000);
    $display("T2 phase 2 (wrong path exhausts free registers): %0d mispredicts",
             env.t2_count - count_a);
    $display("T2: mispredict report in t to first correct-path lane: min %0d, max %0d, mean %.2f cycles over %0d (target 2)",
             env.t2_min, env.t2_max, real'(env.t2_sum) / real'((env.t2_count > 0) ? env.t2_count : 1),
             env.t2_count);
    env.check(env.t2_count >= 40, $sformatf("only %0d mispredicts measured", env.t2_count));
    $display("%0d of %0d mispredicts came within 4 cycles of a rename stall of at least 5 cycles",
             env.t2_after_stall, env.mispredicts);
    env.check(env.t2_after_stall * 10 >= env.mispredicts * 9,
              $sformatf("only %0d of %0d mispredicts came after a full wrong path", env.t2_after_stall,
                        env.mispredicts));
  endtask

  task automatic test_fp_illegal();
    wb_prog_gen gen;
    if (FP_EN) begin
      env.fail("fp_illegal needs the build without FP");
      return;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      for (int i = 0; i < 6; i++) gen.rand_alu();
      gen.fp_op(1'b1);
      for (int i = 0; i < 6; i++) gen.rand_alu();
      gen.fp_op(1'b0);
      gen.jump_to(0);
    end
    reset_dut(8);
    run(4000);
    for (int t = 0; t < NUM_THREADS; t++)
      env.check(env.refm[t].traps >= 20, $sformatf("thread %0d took only %0d illegal-instruction traps",
                                                   t, env.refm[t].traps));
  endtask

  // thread 1 holds a dozen divide dependents while thread 0 streams 1-cycle
  // work at two lanes a group, so select alone keeps picking thread 0
  task automatic test_starve_guard();
    wb_prog_gen gen;
    logic err;
    int top;
    int limits[3] = '{4, 8, 255};
    int gaps[3];
    if (NUM_THREADS < 2) begin
      env.note("starve_guard needs two threads, nothing to check in this build");
      env.pass();
      return;
    end
    clear_programs();
    gen = new(env.prog[0]);
    top = gen.here();
    for (int i = 0; i < 64; i++) begin
      gen.li(gen.rand_reg(), $urandom());
      gen.li(gen.rand_reg(), $urandom());
      gen.nop();
      gen.nop();
    end
    gen.jump_to(top);
    gen = new(env.prog[STARVED]);
    gen.li(10, 100000);
    gen.li(11, 7);
    top = gen.here();
    gen.div(12, 10, 11);
    for (int i = 0; i < 12; i++) gen.alu(OP_ADD, 13 + i % 8, 12, 12);
    for (int i = 0; i < 120; i++) gen.li(21 + i % 8, i);
    gen.jump_to(top);
    for (int t = 0; t < NUM_THREADS; t++) env.fe_bubble_pct[t] = 0;
    env.div_min = 36;
    env.div_max = 44;
    starve_iq_cap = 40;
    starve_rob_cap = 160;

    // the reorder buffer fills within about a thousand cycles because retire takes
    // one row a cycle from one thread, so every limit starts from a fresh reset
    for (int i = 0; i < 3; i++) begin
      starve_watch = 1'b0;
      reset_dut(8);
      u_apb.write(12'h010, {16'd0, 8'd96, 8'd96}, 4'b0011, err);
      env.check(!err, "CAP_T0 write raised PSLVERR");
      u_apb.write(12'h014, {16'd0, 8'(starve_iq_cap), 8'(starve_rob_cap)}, 4'b0011, err);
      u_apb.expect_read(12'h014, {16'd0, 8'(starve_iq_cap), 8'(starve_rob_cap)}, 1'b0, "CAP_T1");
      u_apb.write(12'h020, 32'(limits[i]), 4'b0001, err);
      env.check(!err, "STARVE write raised PSLVERR");
      starve_restart(limits[i], i < 2);
      run(1200);
      gaps[i] = starve_gap_max;
      $display("STARVE %0d: longest wait of thread %0d %0d cycles (ending in cycle %0d), %0d cycles checked, %0d takes while holding more scheduler entries",
               limits[i], STARVED, starve_gap_max, starve_gap_cycle, starve_checked,
               starve_behind_takes);
      env.check(starve_checked >= 300, $sformatf("STARVE %0d: only %0d cycles with valid lanes and room",
                                                 limits[i], starve_checked));
      if (i < 2)
        env.check(starve_behind_takes >= 20,
                  $sformatf("STARVE %0d: thread %0d taken only %0d times while holding more scheduler entries",
                            limits[i], STARVED, starve_behind_takes));
    end
    starve_watch = 1'b0;
    env.check(gaps[2] >= limits[1] + STARVE_SLACK,
              $sformatf("select alone left thread %0d waiting at most %0d cycles, so a dead guard would pass",
                        STARVED, gaps[2]));
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 300);
  endtask

  // memory monitors: cancels met by kills, cancelled branches, ordering-violation flushes
  typedef struct {
    longint cyc;
    tid_t tid;
    seq_t seq;
  } cancel_rec_t;
  cancel_rec_t recent_cancels[$];
  logic [NUM_PORTS-1:0] mon_iss_valid;
  iss_pkt_t mon_iss_pkt[NUM_PORTS];
  longint cancel_then_kill;
  longint cancel_br;
  longint cancel_load;
  longint order_kills[NUM_THREADS];
  longint order_windows;
  longint order_windows_other_ran;
  longint order_window_end;
  logic order_window_ran;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_cancels.delete();
      mon_iss_valid = '0;
      order_window_end = -1;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (o_iss_cancel[p] && mon_iss_valid[p]) begin
          recent_cancels.push_back('{cyc: cyc, tid: mon_iss_pkt[p].tid, seq: mon_iss_pkt[p].seq});
          if (mon_iss_pkt[p].cls == CL_BR) cancel_br++;
          if (mon_iss_pkt[p].cls == CL_LOAD) cancel_load++;
        end
      end
      while (recent_cancels.size() > 0 && recent_cancels[0].cyc < cyc - 3)
        void'(recent_cancels.pop_front());
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!o_kill[t].valid) continue;
        for (int i = recent_cancels.size() - 1; i >= 0; i--) begin
          if (recent_cancels[i].tid == tid_t'(t) &&
              seq_killed(recent_cancels[i].seq, o_kill[t].seq)) begin
            cancel_then_kill++;
            recent_cancels.delete(i);
          end
        end
        if (o_kill[t].reason == KR_ORDER) begin
          order_kills[t]++;
          if (t == 0 && NUM_THREADS > 1) begin
            if (order_window_end >= 0) begin
              order_windows++;
              order_windows_other_ran += order_window_ran;
            end
            order_window_end = cyc + 12;
            order_window_ran = 1'b0;
          end
        end
      end
      if (NUM_THREADS > 1 && order_window_end >= cyc && (o_dec_ready[NUM_THREADS-1] &
                                                         i_dec_valid[NUM_THREADS-1]) != '0)
        order_window_ran = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        mon_iss_valid[p] = o_iss_valid[p];
        mon_iss_pkt[p] = o_iss_pkt[p];
      end
    end
  end

  `include "tests_mem.svh"
  `include "tests_fp.svh"
  // error, rollback and bit-flip tests
  `include "tests_err.svh"
  `include "tests_ckpt.svh"
  `include "tests_reset.svh"
  `include "tests_walk.svh"
  `include "tests_review.svh"
  `include "tests_commit.svh"
  `include "tests_iq_flip.svh"
  `include "tests_iqpar.svh"
  `include "tests_nrhold.svh"
  `include "tests_corner.svh"
  `include "tests_starve.svh"
  `include "tests_boundary.svh"
  `include "tests_mmio_inst.svh"
  `include "tests_probe_nr.svh"
  `include "tests_probe_ordv.svh"
  `include "tests_mmio_rb.svh"
  `include "tests_mmio_first.svh"
  `include "tests_limits.svh"
  `include "tests_ordv_br.svh"
  `include "tests_rand_inst.svh"
  `include "tests_rand_mmio_err.svh"
  `include "tests_ordv_nr.svh"
  `include "tests_rand_ordv_nr.svh"
  // these tests reach into engine state that a netlist does not keep
`ifndef WB_GATE
  `include "tests_robpar.svh"
  `include "tests_flpar.svh"
  `include "tests_fpq.svh"
`endif

  // every group of four holds a branch, so its ALU lanes must start on the other
  // integer queue (ALU1 and ALU/MD ports), which then takes two of every three
  task automatic test_br_steer();
    wb_prog_gen gen;
    int start;
    longint retired_start;
    longint port_start[NUM_PORTS];
    longint alu_start[NUM_PORTS];
    longint alu_q0;
    longint alu_q1;
    real share;
    real ipc;
    real target;
    target = (NUM_THREADS > 1) ? 3.6 : 3.4;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      start = gen.here();
      for (int i = 0; i < 1024; i++) begin
        for (int k = 0; k < 3; k++) gen.alu(OP_ADDI, 1 + (3 * i + k) % 29, 0, -1, 3 * i + k);
        gen.br(OP_BNE, 0, 0, 1, HINT_NOT_TAKEN);
      end
      gen.jump_to(start);
      env.fe_bubble_pct[t] = 0;
    end
    reset_dut(8);
    run(300);
    retired_start = total_retired();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_start[p] = port_issued[p];
      alu_start[p] = port_alu[p];
    end
    run(20000);
    alu_q0 = port_alu[P_ALU0] - alu_start[P_ALU0] + port_alu[P_ALUBR] - alu_start[P_ALUBR];
    alu_q1 = port_alu[P_ALU1] - alu_start[P_ALU1] + port_alu[P_ALUMD] - alu_start[P_ALUMD];
    share = real'(alu_q1) / real'((alu_q0 + alu_q1 > 0) ? alu_q0 + alu_q1 : 1);
    $display("ALU micro-ops of branch groups issued from the second integer queue: %0d of %0d (%.3f, expected 2/3)",
             alu_q1, alu_q0 + alu_q1, share);
    env.check(share >= 0.62 && share <= 0.71,
              $sformatf("branch groups put %.3f of their ALU micro-ops on the second integer queue",
                        share));
    ipc = real'(total_retired() - retired_start) / 20000.0;
    $display("branch groups, %0d threads: %.3f micro-ops retired per cycle over 20000 cycles (target %.1f)",
             NUM_THREADS, ipc, target);
    $display("issued per port: ALU0 %0d, ALU/BR %0d, ALU1 %0d, ALU/MD %0d",
             port_issued[P_ALU0] - port_start[P_ALU0], port_issued[P_ALUBR] - port_start[P_ALUBR],
             port_issued[P_ALU1] - port_start[P_ALU1], port_issued[P_ALUMD] - port_start[P_ALUMD]);
    env.check(ipc >= target, $sformatf("branch groups %.3f below %.1f", ipc, target));
  endtask

  task automatic guard_programs(int dependents);
    wb_prog_gen gen;
    int top;
    clear_programs();
    gen = new(env.prog[0]);
    top = gen.here();
    for (int i = 0; i < 64; i++) begin
      gen.li(gen.rand_reg(), $urandom());
      gen.li(gen.rand_reg(), $urandom());
      gen.nop();
      gen.nop();
    end
    gen.jump_to(top);
    gen = new(env.prog[STARVED]);
    gen.li(10, 100000);
    gen.li(11, 7);
    top = gen.here();
    gen.div(12, 10, 11);
    for (int i = 0; i < dependents; i++) gen.alu(OP_ADD, 13 + i % 8, 12, 12);
    for (int i = 0; i < 60; i++) gen.li(21 + i % 8, i);
    gen.jump_to(top);
    for (int t = 0; t < NUM_THREADS; t++) env.fe_bubble_pct[t] = 0;
    env.div_min = 100;
    env.div_max = 110;
  endtask

  task automatic guard_setup(int limit, int iq_cap, int rob_cap);
    logic err;
    starve_iq_cap = iq_cap;
    starve_rob_cap = rob_cap;
    reset_dut(8);
    u_apb.write(12'h010, {16'd0, 8'd96, 8'(ROB_ENTRIES)}, 4'b0011, err);
    env.check(!err, "CAP_T0 write raised PSLVERR");
    u_apb.write(12'h014, {16'd0, 8'(iq_cap), 8'(rob_cap)}, 4'b0011, err);
    env.check(!err, "CAP_T1 write raised PSLVERR");
    u_apb.write(12'h020, 32'(limit), 4'b0001, err);
    env.check(!err, "STARVE write raised PSLVERR");
  endtask

  // thread 1 leaves decode idle for longer than the limit while its divide dependents
  // keep it the fuller thread, so on its return it must wait the whole limit again
  task automatic test_starve_idle();
    int takes;
    int limit = 16;
    if (NUM_THREADS < 2) begin
      env.note("starve_idle needs two threads, nothing to check in this build");
      env.pass();
      return;
    end
    guard_programs(24);
    guard_setup(limit, 96, 160);
    guard_restart(limit, 1'b1, 1'b1);
    run(300);
    for (int i = 0; i < 10; i++) begin
      takes = guard_takes;
      for (int c = 0; c < 400 && guard_takes == takes; c++) run(1);
      env.fe_enable[STARVED] = 1'b0;
      run(3 * limit);
      env.fe_enable[STARVED] = 1'b1;
    end
    guard_watch = 1'b0;
    $display("STARVE %0d after idle stretches: %0d takes judged, longest wait %0d cycles",
             limit, guard_early_checked, guard_wait_max);
    env.check(guard_early_checked >= 5,
              $sformatf("only %0d takes of thread %0d came while it held more scheduler entries",
                        guard_early_checked, STARVED));
    expect_retired(0, 300);
    expect_retired(STARVED, 100);
  endtask

  // thread 0 fills the reorder buffer and the divider behind a long divide with
  // low scheduler use, and thread 1's divide dependents fill the integer queues, so
  // thread 1 waits mostly in cycles with no shared room. thread 1's scheduler cap is
  // left high, so that only the shared structures hold it back.
  task automatic test_starve_hold();
    wb_prog_gen gen;
    int top;
    int limits[2] = '{8, 24};
    if (NUM_THREADS < 2) begin
      env.note("starve_hold needs two threads, nothing to check in this build");
      env.pass();
      return;
    end
    guard_programs(12);
    env.prog[0].insts.delete();
    gen = new(env.prog[0]);
    gen.li(10, 90000);
    gen.li(11, 3);
    top = gen.here();
    gen.div(12, 10, 11);
    for (int i = 0; i < 2; i++) gen.alu(OP_ADD, 13 + i, 12, 12);
    for (int i = 0; i < 200; i++) gen.nop();
    gen.jump_to(top);
    for (int i = 0; i < 2; i++) begin
      guard_watch = 1'b0;
      guard_setup(limits[i], 96, 64);
      guard_restart(limits[i], 1'b1, 1'b0);
      run(2500);
      $display("STARVE %0d with shared rows and entries held: wait reached the limit %0d times, longest wait %0d cycles, %0d takes",
               limits[i], guard_past_limit, guard_wait_max, guard_takes);
      env.check(guard_past_limit >= 3,
                $sformatf("STARVE %0d: the wait of thread %0d reached the limit only %0d times",
                          limits[i], STARVED, guard_past_limit));
    end
    guard_watch = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 300);
  endtask

  // thread 1 fills its own scheduler cap behind two chained divides and is held by
  // the cap for about a divide latency, while the dependents of the second divide
  // keep it the fuller thread, so once room returns only the guard lets it in
  task automatic test_starve_capped();
    wb_prog_gen gen;
    int top;
    int limit = 16;
    int iq_cap = 24;
    int blocked;
    int stretches;
    if (NUM_THREADS < 2) begin
      env.note("starve_capped needs two threads, nothing to check in this build");
      env.pass();
      return;
    end
    guard_programs(0);
    env.prog[STARVED].insts.delete();
    gen = new(env.prog[STARVED]);
    gen.li(10, 100000);
    gen.li(11, 7);
    top = gen.here();
    gen.div(12, 10, 11);
    for (int i = 0; i < 10; i++) gen.alu(OP_ADD, 13 + i % 4, 12, 12);
    gen.div(20, 12, 11);
    for (int i = 0; i < 16; i++) gen.alu(OP_ADD, 21 + i % 4, 20, 20);
    for (int i = 0; i < 24; i++) gen.li(25 + i % 4, i);
    gen.jump_to(top);
    guard_setup(limit, iq_cap, 160);
    guard_restart(limit, 1'b1, 1'b1);

    // cap-blocked stretches longer than twice the limit
    blocked = 0;
    stretches = 0;
    for (int c = 0; c < 4000; c++) begin
      run(1);
      if (i_dec_valid[STARVED][0] && iq_used[STARVED] >= iq_cap) blocked++;
      else begin
        if (blocked > 2 * limit) stretches++;
        blocked = 0;
      end
    end
    guard_watch = 1'b0;
    $display("STARVE %0d, scheduler cap %0d: %0d stretches blocked by the cap, %0d takes judged, longest wait %0d cycles",
             limit, iq_cap, stretches, guard_early_checked, guard_wait_max);
    env.check(stretches >= 5, $sformatf("thread %0d was blocked by its cap for over %0d cycles only %0d times",
                                        STARVED, 2 * limit, stretches));
    env.check(guard_early_checked >= 5,
              $sformatf("only %0d takes of thread %0d came while it held more scheduler entries",
                        guard_early_checked, STARVED));
    expect_retired(0, 300);
    expect_retired(STARVED, 100);
  endtask

  // cap write monitor on the last thread
  bit cap_edge_watch;
  bit cap_edge_raise;
  bit cap_edge_pending;
  int cap_edge_early;
  int cap_edge_delay;
  int cap_edge_delay_max;
  int cap_edge_blocked;
  longint cap_edge_div_cycle;

  always @(posedge i_clk) begin
    logic write_edge;
    logic taken;
    if (!i_rst_n || !cap_edge_watch) begin
      cap_edge_pending = 1'b0;
      cap_edge_blocked = 0;
    end else begin
      write_edge = i_psel && i_penable && i_pwrite && o_pready && (i_paddr == 12'h014);
      taken = (o_dec_ready[STARVED] & i_dec_valid[STARVED]) != '0;
      if (write_edge && cap_edge_raise && taken) begin
        cap_edge_early++;
        env.fail($sformatf("thread %0d renamed in the cycle of the CAP_T1 write that raised its scheduler cap from %0d",
                           STARVED, starve_iq_cap));
      end
      if (cap_edge_pending && taken) begin
        cap_edge_pending = 1'b0;
        if (cap_edge_delay > cap_edge_delay_max) cap_edge_delay_max = cap_edge_delay;
      end else if (cap_edge_pending) cap_edge_delay++;
      if (write_edge && cap_edge_raise) begin
        cap_edge_pending = 1'b1;
        cap_edge_delay = 0;
      end

      // cycles held at the cap with a lane waiting while thread 0 holds more entries
      if (!taken && i_dec_valid[STARVED][0] && iq_used[STARVED] >= starve_iq_cap &&
          iq_used[0] >= iq_used[STARVED] + 4)
        cap_edge_blocked++;
      else cap_edge_blocked = 0;
      for (int p = 0; p < NUM_PORTS; p++)
        if (o_iss_valid[p] && o_iss_pkt[p].tid == tid_t'(STARVED) && o_iss_pkt[p].cls == CL_DIV)
          cap_edge_div_cycle = cyc;
    end
  end

  // thread 1 sits at a scheduler cap of two behind a divide while thread 0 holds a
  // queue of divide dependents, so thread 1 wins select once its cap is raised. The
  // raise is written within 30 cycles of the divide's issue, well before its result
  // at 60 or more, so only the new cap could let thread 1 in during the write cycle.
  task automatic test_cap_write_edge();
    wb_prog_gen gen;
    int top;
    int raises;
    logic err;
    logic [31:0] caps;
    if (NUM_THREADS < 2) begin
      env.note("cap_write_edge needs two threads, nothing to check in this build");
      env.pass();
      return;
    end
    clear_programs();
    gen = new(env.prog[0]);
    gen.li(10, 100000);
    gen.li(11, 7);
    top = gen.here();
    gen.div(12, 10, 11);
    for (int i = 0; i < IQ_INT_DEPTH; i++) gen.alu(OP_ADD, 13 + i % 8, 12, 12);
    for (int i = 0; i < 60; i++) gen.li(21 + i % 8, i);
    gen.jump_to(top);
    gen = new(env.prog[STARVED]);
    gen.li(10, 90000);
    gen.li(11, 3);
    top = gen.here();
    gen.div(12, 10, 11);
    for (int i = 0; i < 6; i++) gen.alu(OP_ADD, 13 + i % 4, 12, 12);
    for (int i = 0; i < 20; i++) gen.li(21 + i % 4, i);
    gen.jump_to(top);
    for (int t = 0; t < NUM_THREADS; t++) env.fe_bubble_pct[t] = 0;
    env.div_min = 60;
    env.div_max = 70;
    reset_dut(8);
    u_apb.read(12'h014, caps, err);
    env.check(!err, "CAP_T1 read raised PSLVERR");
    starve_iq_cap = 2;
    u_apb.write(12'h014, {16'd0, 8'd2, caps[7:0]}, 4'b0011, err);
    env.check(!err, "CAP_T1 write raised PSLVERR");
    cap_edge_early = 0;
    cap_edge_delay_max = 0;
    cap_edge_div_cycle = -1000;
    cap_edge_raise = 1'b0;
    cap_edge_watch = 1'b1;

    raises = 0;
    for (int c = 0; c < 8000 && raises < 10; c++) begin
      run(1);
      if (cap_edge_blocked < 4 || cyc - cap_edge_div_cycle > 30) continue;
      cap_edge_raise = 1'b1;
      u_apb.write(12'h014, caps, 4'b0011, err);
      env.check(!err, "CAP_T1 write raised PSLVERR");
      cap_edge_raise = 1'b0;
      raises++;
      for (int w = 0; w < 64 && cap_edge_pending; w++) run(1);
      u_apb.write(12'h014, {16'd0, 8'd2, caps[7:0]}, 4'b0011, err);
      env.check(!err, "CAP_T1 write raised PSLVERR");
    end
    cap_edge_watch = 1'b0;
    $display("CAP_T1 scheduler cap raised %0d times from 2 while thread %0d waited at it, first take after at most %0d cycles",
             raises, STARVED, cap_edge_delay_max);
    env.check(raises >= 5, $sformatf("thread %0d was held at its cap only %0d times", STARVED, raises));
    env.check(!cap_edge_pending && cap_edge_delay_max <= 8,
              $sformatf("thread %0d took up to %0d cycles to rename after its cap was raised",
                        STARVED, cap_edge_pending ? 64 : cap_edge_delay_max));
    expect_retired(0, 100);
    expect_retired(STARVED, 40);
  endtask

  `include "tests_rv.svh"


  initial begin
    string name;
    i_rst_n = 1'b0;
    rst_prev = 1'b1;
    cyc = 0;
    hang_reported = 1'b0;
    tb_error_limit(1000000);
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    env.test_name = name;
    env.verbose = $test$plusargs("verbose");
    $display("test %s, %0d thread%s, FP %0d, ROB rows %0d, checkpoints %0d", name, NUM_THREADS,
             (NUM_THREADS > 1) ? "s" : "", FP_EN, ROB_ROWS, NUM_CKPT);
    case (name)
      "smoke": test_smoke();
      "apb_regs": test_apb_regs();
      "t1_two": measure_t1(2, 3.6);
      "t1_one": measure_t1(1, 3.4);
      "br_ckpt": test_br_ckpt();
      "br_nockpt": test_br_nockpt();
      "br_nested": test_br_nested();
      "b2b_dep": test_b2b_dep();
      "md_collision": test_md_collision();
      "irq_loop": test_irq_loop();
      "exc_both": test_exc_both();
      "csr_nonretry": test_csr_nonretry();
      "rand_mix": test_rand_mix(1'b0);
      "t2_mix": test_rand_mix(1'b1);
      "reset_mid": test_reset_mid();
      "reset_walk": test_reset_walk();
      "reset_rob_walk": test_reset_rob_walk();
      "reset_storm": test_reset_storm();
      "reset_mcheck": test_reset_mcheck();
      "reset_apb": test_reset_apb();
      "reset_one_edge": test_reset_one_edge();
      "t2_latency": test_t2_latency();
      "cap_stress": test_cap_stress();
      "fp_illegal": test_fp_illegal();
      "starve_guard": test_starve_guard();
      "mem_cancel": test_mem_cancel();
      "mem_miss_squash": test_mem_miss_squash();
      "mem_miss_branch": test_mem_miss_branch();
      "mem_replay_storm": test_mem_replay_storm();
      "mem_mmio_head": test_mem_mmio_head();
      "mem_mmio_once": test_mem_mmio_once();
      "mem_ordv": test_mem_ordv();
      "mem_store_rollback": test_mem_store_rollback();
      "mem_rand": test_mem_rand();
      "mem_nospec_wake": test_mem_nospec_wake();
      "fp_fma_chain": test_fp_fma_chain();
      "fp_div_pipe": test_fp_div_pipe();
      "fp_mixed_groups": test_fp_mixed_groups();
      "fp_ldst": test_fp_ldst();
      "fp_mispredict": test_fp_mispredict();
      "fp_exhaust": test_fp_exhaust();
      "fp_rand": test_fp_rand();
      "fp_cross_wake": test_fp_cross_wake();
      "err_baseline": test_err_baseline();
      "err_retry_pass": test_err_retry(1);
      "err_retry_twice": test_err_retry(2);
      "err_retry_mcheck": test_err_retry(3);
      "err_retry_alone": test_err_retry_alone();
      "err_window_last": test_err_window(HARDEN_DELAY);
      "err_window_late": test_err_window(HARDEN_DELAY + 1);
      "err_t3": test_err_t3();
      "err_older_walk": test_err_older_walk(1'b0);
      "err_shared_room": test_err_older_walk(1'b1);
      "err_extend_end": test_err_extend_end();
      "err_same_twice": test_err_same_twice();
      "err_kill_first": test_err_kill_first();
      "err_cluster_both": test_err_cluster_both();
      "err_mispredict_other": test_err_mispredict_other();
      "err_rollback_nonretry": test_err_rollback_nonretry();
      "err_ckpt_flush": test_err_ckpt_flush();
      "err_map_walk": test_err_map_walk();
      "err_ckpt_walk": test_err_ckpt_walk();
      "err_ckpt_walk_flush": test_err_ckpt_walk_flush();
      "br_retired": test_br_retired();
      "err_map_idle": test_err_map_idle();
      "err_map_nonretry": test_err_map_nonretry();
      "err_flush_collide": test_err_flush_collide();
      "err_ckstop_regs": test_err_ckstop_regs();
      "err_fflags_group": test_err_fflags_group();
      "err_rand_mix": test_err_rand_mix();
      "hang_flush": test_hang_flush();
      "hang_mcheck": test_hang_mcheck();
      "flip_campaign": test_flip_campaign();
      "flip_rob_heads": test_flip_rob_heads();
      "flip_rob_ctl": test_flip_rob_ctl();
`ifndef WB_GATE
      "flip_rob_done": test_flip_rob_done();
      "flip_rob_status": test_flip_rob_status();
`endif
      "flip_iq_fields": test_flip_iq_fields();
      "flip_free_mcheck": test_flip_free_mcheck();
`ifndef WB_GATE
      "flip_fl_ptr": test_flip_fl_ptr();
`endif
      "flip_iq_int_entry": test_flip_iq_entry(IQF_INT);
      "flip_iq_mem_entry": test_flip_iq_entry(IQF_MEM);
      "flip_iq_fp_entry": test_flip_iq_entry(IQF_FP);
      "flip_iq_at_head": test_flip_iq_at_head();
      "flip_iq_int_dst": test_flip_iq_int_dst();
      "flip_campaign_seed2": test_flip_campaign(10, SITE_ROB_STATUS);
      "flip_mem_issued": test_flip_mem_issued();
      "flip_mem_done": test_flip_mem_done();
      "flip_mem_mmio": test_flip_mem_mmio();
      "flip_mem_copy": test_flip_mem_copy();
      "flip_iq_valid": test_flip_iq_valid();
      "flip_iq_ready": test_flip_iq_ready();
      "flip_iq_age": test_flip_iq_age();
      "flip_mem_state": test_flip_mem_state();
`ifndef WB_GATE
      "flip_fp_state": test_flip_fp_state();
`endif
      "nrhold": test_nrhold();
      "err_mcheck_window": test_err_mcheck_window();
      "err_hold_rollback": test_err_hold_rollback();
      "starve_tie": test_starve_tie();
      "starve_idle": test_starve_idle();
      "br_steer": test_br_steer();
      "starve_hold": test_starve_hold();
      "starve_capped": test_starve_capped();
      "cap_write_edge": test_cap_write_edge();
      "walk_after_long_run": test_walk_after_long_run();
      "exc_head": test_exc_head();
      "pc_b2b": test_pc_b2b();
      "br_retire": test_br_retire();
      "hang_head": test_hang_head();
      "hang_collide": test_hang_collide();
      "spec_chain": test_spec_chain();
      "ckpt_ends_walk": test_ckpt_ends_walk();
      "ordv_first": test_ordv_first();
      "mmio_instr_flush": test_mmio_instr(1'b0);
      "mmio_instr_irq": test_mmio_instr(1'b1);
      "mmio_inst_later": test_mmio_inst_later();
      "mmio_inst_exc_flush": test_mmio_inst_exc_flush();
      "mmio_inst_err_later": test_mmio_inst_err_later();
      "probe_nr_second_issue": test_probe_nr_second_issue();
      "probe_nr_second_issue_irq": test_probe_nr_second_issue_irq();
      "probe_nr_exc_race": test_probe_nr_exc_race();
      "probe_nr_quiet_wait": test_probe_nr_quiet_wait();
      "probe_ordv_second_issue": test_probe_ordv_second_issue();
      "probe_ordv_walk_hidden": test_probe_ordv_walk_hidden();
      "mmio_rollback": test_mmio_rollback();
      "mmio_first_kill": test_mmio_first_kill();
      "spec_return": test_spec_return();
      "cap_noentry": test_cap_noentry();
      "flip_iq_ordv": test_flip_iq_ordv();
      "ckstop_quiet": test_ckstop_quiet();
      "err_synd_ports": test_err_synd_ports();
      "ordv_mispredict": test_ordv_mispredict();
      "rand_mmio_inst": test_rand_mmio_inst();
      "rand_ordv_br": test_rand_ordv_br();
      "rand_mmio_err": test_rand_mmio_err();
      "ordv_nr_left": test_ordv_nr_left();
      "ordv_nr_kill": test_ordv_nr_kill();
      "ordv_nr_sweep": test_ordv_nr_sweep();
      "rand_ordv_nr": test_rand_ordv_nr();
      default:
      if (name.len() > 3 && name.substr(0, 2) == "rv_") test_rv_prog(name.substr(3, name.len() - 1));
      else env.fail($sformatf("unknown test %s", name));
    endcase
    end_test();
  end

  // handshake rules
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_sva
    a_ready_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ((o_dec_ready[t] + 1'b1) & o_dec_ready[t]) == '0)
    else env.fail($sformatf("thread %0d ready lanes not a prefix", t));

    a_trap_with_kill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trap_valid[t] |-> o_kill[t].valid)
    else env.fail($sformatf("thread %0d trap without a kill", t));

    a_irq_low_after_trap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_trap_valid[t] && o_trap[t].kind == TK_INTERRUPT |=> !i_irq[t])
    else env.fail($sformatf("thread %0d interrupt request still high after its trap", t));
  end

  a_br_on_alubr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_br_valid |-> i_cmpl_valid[P_ALUBR])
  else env.fail("branch resolution without a completion on ALU/BR");

endmodule
