  // rollback of an empty window around the second MMIO issue

  localparam int PNR_LATE = 6;

  bit pnr_watch;
  int pnr_ctr_start;
  longint pnr_start;
  longint pnr_kill;
  longint pnr_perform;
  longint pnr_mcheck;
  longint pnr_exc;

  always @(posedge i_clk) begin
    if (i_rst_n && pnr_watch) begin
      if (pnr_perform < 0 && env.mem.mmio_ctr[0] > pnr_ctr_start) pnr_perform = cyc;
      if (o_kill[0].valid && pnr_kill < 0 && mmx_load_seen && mmx_groups == 0 &&
          seq_killed(mmx_load_seq, o_kill[0].seq) && o_kill[0].reason != KR_MCHECK)
        pnr_kill = cyc;
      if (o_trap_valid[0] && o_trap[0].kind == TK_MCHECK && pnr_mcheck < 0) pnr_mcheck = cyc;
      if (o_trap_valid[0] && o_trap[0].kind == TK_EXCEPTION && pnr_exc < 0) pnr_exc = cyc;
    end
  end

  // A divide ahead of the load (slow) keeps it at the head of an empty window once it is
  // marked, so a flush can wait out the quiet cycles before its second issue.
  task automatic pnr_begin(int n, int k, int after, bit slow = 1'b0);
    int index;
    @(negedge i_clk);
    err_setup();
    errs.mcheck_ok[0] = 1'b1;
    mmx_program(n, k, 1'b0, after);
    if (slow && k > 0) begin
      index = int'((mmx_pc - env.prog[0].base) / 4);
      env.prog[0].insts[index].uop[0] = wb_prog_gen::mk(CL_DIV, OP_DIVU, 3, 11, 11, 0);
      env.div_min = 40;
      env.div_max = 40;
    end
    env.mem.fill_min = 25;
    env.mem.fill_max = 25;
    mmx_start(0);
    pnr_ctr_start = env.mem.mmio_ctr[0];
    pnr_kill = -1;
    pnr_perform = -1;
    pnr_mcheck = -1;
    pnr_exc = -1;
    pnr_start = cyc;
    pnr_watch = 1'b1;
  endtask

  // packets of the load before the first kill that covers it
  function automatic int pnr_packets_live();
    int count;
    count = 0;
    foreach (mmx_load_issues[i])
      if (pnr_kill < 0 || mmx_load_issues[i] < pnr_kill) count++;
    return count;
  endfunction

  task automatic pnr_error_at(longint at, bit irq);
    while (cyc < at) @(negedge i_clk);
    if (irq) begin
      env.irq_enable[0] = 1'b1;
      env.irq_max_latency = 100000;
      u_trap.irq_next[0] = u_trap.cyc;
    end
    force i_cluster_err = 1'b1;
    @(negedge i_clk);
    release i_cluster_err;
  endtask

  task automatic pnr_end();
    mmx_wait_outcome();
    pnr_watch = 1'b0;
    env.irq_enable[0] = 1'b0;
  endtask

  // The outcome follows from whether a packet after the first MMIO report left before any
  // kill reached the load. Such a load has left on its port, so the rollback must end in a
  // machine check at the last retired micro-op and nothing of its instruction may retire.
  task automatic pnr_check(string tag, int n, int k, bit irq, longint error_cycle);
    bit left;
    logic [31:0] synd;
    logic err;
    int performs;
    left = pnr_packets_live() >= 2;
    performs = env.mem.mmio_ctr[0] - pnr_ctr_start;
    $display("%s: error %0d, load packets%s, perform %0d, covering kill %0d, machine check %0d, retire groups %0d",
             tag, error_cycle - pnr_start, cycle_list(mmx_load_issues), pnr_perform - pnr_start,
             (pnr_kill < 0) ? -1 : pnr_kill - pnr_start,
             (pnr_mcheck < 0) ? -1 : pnr_mcheck - pnr_start, mmx_groups);
    env.check(performs == 1, $sformatf("%s: the MMIO access was performed %0d times", tag,
                                       performs));
    if (left) begin
      env.check(pnr_mcheck >= 0 && mmx_groups == 0 && pnr_kill < 0,
                $sformatf("%s: the load left again before any kill, and the thread had %0d machine checks, %0d retires of the instruction and a covering kill in cycle %0d%s",
                          tag, mmx_traps[TK_MCHECK], mmx_groups, pnr_kill, mmx_kill_log));
      if (pnr_mcheck >= 0) begin
        env.check(mmx_trap.kind == TK_MCHECK && mmx_trap.pc == mmx_pc - 39'd4,
                  $sformatf("%s: machine check at pc %h, expected the last retired pc %h", tag,
                            mmx_trap.pc, mmx_pc - 39'd4));
        u_apb.read(12'h040, synd, err);
        env.check(!err && synd[0] && synd[5:2] == 4'(ES_ROLLBACK_NR) && synd[15] && !synd[14] &&
                  synd[16] && synd[13:6] == 8'(int'(mmx_load_rob) - k),
                  $sformatf("%s: SYND %h, expected ES_ROLLBACK_NR, thread 0, index %0d", tag, synd,
                            int'(mmx_load_rob) - k));
        expect_cnt(12'h05C, "CNT_MCHECK", 1);
      end
    end else begin
      env.check(pnr_mcheck < 0 && mmx_groups == 1 && mmx_lanes == n && mmx_next_retired,
                $sformatf("%s: the load had not left again before its kill, and the thread had %0d machine checks, %0d retire groups with %0d lanes, next retired %0d",
                          tag, mmx_traps[TK_MCHECK], mmx_groups, mmx_lanes, mmx_next_retired));
      expect_cnt(12'h05C, "CNT_MCHECK", 0);
    end
    if (irq)
      env.check(mmx_traps[TK_INTERRUPT] == (left ? 0 : 1),
                $sformatf("%s: %0d interrupts taken", tag, mmx_traps[TK_INTERRUPT]));
  endtask

  // the second packet of the load in an undisturbed run, from the start of the case
  task automatic pnr_calibrate(int n, int k, bit slow, output longint second);
    pnr_begin(n, k, MMX_ALU, slow);
    pnr_end();
    second = (mmx_load_issues.size() >= 2) ? mmx_load_issues[1] - pnr_start : -1;
    env.check(second >= 0 && mmx_groups == 1 && env.mem.mmio_ctr[0] - pnr_ctr_start == 1,
              $sformatf("calibration of %0d micro-ops with the load at %0d: packets%s, %0d retire groups",
                        n, k, cycle_list(mmx_load_issues), mmx_groups));
  endtask

  task automatic pnr_sweep(int n, int k, bit irq, bit slow = 1'b0);
    longint second;
    longint at;
    string tag;
    pnr_calibrate(n, k, slow, second);
    if (second < 0) return;
    for (int offset = -8; offset <= PNR_LATE; offset++) begin
      pnr_begin(n, k, MMX_ALU, slow);
      at = pnr_start + second + offset;
      pnr_error_at(at, irq);
      pnr_end();
      tag = $sformatf("load at micro-op %0d of %0d%s, cluster error%s %0d cycles from the second packet",
                      k + 1, n, slow ? " behind a divide" : "", irq ? " and interrupt" : "",
                      offset);
      pnr_check(tag, n, k, irq, at);
    end
  endtask

  task automatic test_probe_nr_second_issue();
    pnr_sweep(2, 1, 1'b0);
    pnr_sweep(2, 0, 1'b0);
    pnr_sweep(1, 0, 1'b0);
  endtask

  task automatic test_probe_nr_second_issue_irq();
    pnr_sweep(2, 1, 1'b1);
    pnr_sweep(1, 0, 1'b1);
    pnr_sweep(2, 1, 1'b1, 1'b1);
  endtask

  task automatic test_probe_nr_quiet_wait();
    pnr_sweep(2, 1, 1'b0, 1'b1);
    pnr_sweep(4, 3, 1'b0, 1'b1);
  endtask

  // An MMIO load and a store to a faulting address. The exception of the store can be taken
  // once the load has its fill, so the cluster error is swept across the cycle of that trap.
  // One of the exception trap and the machine check ends the instruction, and the trap may
  // only be taken ahead of the rollback that the error asks for.
  task automatic test_probe_nr_exc_race();
    longint trap_at;
    longint at;
    string tag;
    pnr_begin(2, 0, MMX_STORE);
    pnr_end();
    trap_at = (pnr_exc < 0) ? -1 : pnr_exc - pnr_start;
    env.check(trap_at >= 0 && mmx_traps[TK_EXCEPTION] == 1,
              $sformatf("exception calibration: traps %0d %0d %0d", mmx_traps[TK_EXCEPTION],
                        mmx_traps[TK_INTERRUPT], mmx_traps[TK_MCHECK]));
    if (trap_at < 0) return;
    for (int offset = -6; offset <= 1; offset++) begin
      pnr_begin(2, 0, MMX_STORE);
      at = pnr_start + trap_at + offset;
      pnr_error_at(at, 1'b0);
      pnr_end();
      tag = $sformatf("store fault, cluster error %0d cycles from the exception trap", offset);
      $display("%s: perform %0d, exception %0d, machine check %0d, retire groups %0d%s", tag,
               pnr_perform - pnr_start, (pnr_exc < 0) ? -1 : pnr_exc - pnr_start,
               (pnr_mcheck < 0) ? -1 : pnr_mcheck - pnr_start, mmx_groups, mmx_kill_log);
      env.check((pnr_exc >= 0) != (pnr_mcheck >= 0) && mmx_groups == 0,
                $sformatf("%s: exception trap in cycle %0d, machine check in cycle %0d, %0d retires",
                          tag, pnr_exc, pnr_mcheck, mmx_groups));
      env.check(pnr_exc < 0 || pnr_exc <= at + 2,
                $sformatf("%s: exception trap in cycle %0d, after the rollback of cycle %0d was due",
                          tag, pnr_exc, at));
      env.check(env.mem.mmio_ctr[0] - pnr_ctr_start == 1,
                $sformatf("%s: the MMIO access was performed %0d times", tag,
                          env.mem.mmio_ctr[0] - pnr_ctr_start));
    end
  endtask
