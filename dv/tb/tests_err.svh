  // rollback, check-stop and hardening monitor, called after the retire trace of each cycle
  typedef struct {
    seq_t seq;
    vaddr_t pc;
    longint retire_cycle;
  } mon_retire_t;

  typedef struct {
    longint cycle;
    seq_t seq;
  } mon_rollback_t;

  mon_retire_t mon_window[NUM_THREADS][$];
  mon_rollback_t mon_rollbacks[NUM_THREADS][$];
  seq_t mon_retire_point[NUM_THREADS];
  logic [NUM_THREADS-1:0] mon_kill_pending;
  seq_t mon_kill_target[NUM_THREADS];
  logic [NUM_THREADS-1:0] mon_retry_due;
  seq_t mon_retry_seq[NUM_THREADS];
  logic [NUM_THREADS-1:0] mon_pc_pending;
  vaddr_t mon_trap_pc[NUM_THREADS];
  seq_t mon_trap_h[NUM_THREADS];
  vaddr_t mon_last_pc[NUM_THREADS];
  longint mon_inflight_dst[NUM_THREADS];
  longint mon_inflight_max[NUM_THREADS];
  int mon_errors_seen;
  int mon_assert_cycles;

  // single-step retry: from the retry refetch to the next retire of the thread
  logic [NUM_THREADS-1:0] mon_step_watch;
  logic [NUM_THREADS-1:0] mon_step_ended;
  seq_t mon_step_issued[NUM_THREADS][$];
  int mon_step_checked[NUM_THREADS];

  function automatic void err_monitor_reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      mon_window[t].delete();
      mon_rollbacks[t].delete();
      mon_retire_point[t] = '1;
      mon_inflight_dst[t] = 0;
      mon_inflight_max[t] = 0;
      errs.ckstop[t] = 1'b0;
      errs.last_rollback_cycle[t] = -1;
      errs.last_refetch_cycle[t] = -1;
    end
    mon_kill_pending = '0;
    mon_retry_due = '0;
    mon_pc_pending = '0;
    mon_step_watch = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      mon_step_issued[t].delete();
      mon_step_checked[t] = 0;
    end
  endfunction

  // the retried instruction is renamed and issued alone, and nothing else of
  // its thread is renamed until it retires
  function automatic void step_monitor();
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (mon_step_watch[t]) begin
        for (int p = 0; p < NUM_PORTS; p++)
          if (o_iss_valid[p] && int'(o_iss_pkt[p].tid) == t)
            mon_step_issued[t].push_back(o_iss_pkt[p].seq);
        for (int l = 0; l < RENAME_W; l++) begin
          if (o_dec_ready[t][l] && i_dec_valid[t][l]) begin
            env.check(!mon_step_ended[t],
                      $sformatf("thread %0d renamed pc %h behind the retried instruction", t,
                                i_dec_uop[t][l].pc));
            if (i_dec_uop[t][l].inst_end) mon_step_ended[t] = 1'b1;
          end
        end
        if (o_rt_valid != '0 && int'(o_rt_tid) == t) begin
          foreach (mon_step_issued[t][k]) begin
            bit own;
            own = 1'b0;
            for (int l = 0; l < RETIRE_W; l++)
              own |= o_rt_valid[l] && o_rt_lane[l].seq == mon_step_issued[t][k];
            env.check(own, $sformatf("thread %0d issued seq %0d beside the retried instruction at pc %h",
                                     t, mon_step_issued[t][k], o_rt_lane[0].pc));
          end
          mon_step_checked[t]++;
          mon_step_watch[t] = 1'b0;
        end else if (o_kill[t].valid) begin
          mon_step_watch[t] = 1'b0;
        end
      end
      if (o_kill[t].valid && o_kill[t].reason == KR_RETRY && o_kill[t].refetch) begin
        mon_step_watch[t] = 1'b1;
        mon_step_ended[t] = 1'b0;
        mon_step_issued[t].delete();
      end
    end
  endfunction

  function automatic void err_monitor();
    seq_t h;
    seq_t x;
    int t;

    // cycles with a design assertion, each of which the scoreboard has counted as a failure
    if (tb_error_count() > mon_errors_seen) begin
      mon_assert_cycles++;
      mon_errors_seen = tb_error_count();
    end

    step_monitor();

    // retire trace
    if (o_rt_valid != '0 && int'(o_rt_tid) < NUM_THREADS) begin
      t = int'(o_rt_tid);
      if (errs.ckstop[t])
        env.fail($sformatf("thread %0d retired seq %0d in check-stop", t, o_rt_lane[0].seq));
      if (mon_kill_pending[t])
        env.fail($sformatf("thread %0d retired seq %0d before the kill of its rollback to %0d", t,
                           o_rt_lane[0].seq, mon_kill_target[t]));
      for (int l = 0; l < RETIRE_W; l++) begin
        if (o_rt_valid[l]) begin
          mon_window[t].push_back('{seq: o_rt_lane[l].seq, pc: o_rt_lane[l].pc,
                                    retire_cycle: cyc - 1});
          mon_last_pc[t] = o_rt_lane[l].pc;
          mon_retire_point[t] = o_rt_lane[l].seq;
          if (o_rt_lane[l].dst_valid) mon_inflight_dst[t]--;
        end
      end
    end

    // machine-check pc, once the retires before the trap have been applied: the
    // oldest micro-op of the window (H < seq <= R), or the last retired one
    // when the window is empty
    for (int i = 0; i < NUM_THREADS; i++) begin
      if (mon_pc_pending[i]) begin
        vaddr_t expect_pc;
        mon_pc_pending[i] = 1'b0;
        expect_pc = mon_last_pc[i];
        for (int j = mon_window[i].size() - 1; j >= 0; j--)
          if (seq_older(mon_trap_h[i], mon_window[i][j].seq)) expect_pc = mon_window[i][j].pc;
        if (!env.lost_sync[i])
          env.check(expect_pc == mon_trap_pc[i],
                    $sformatf("thread %0d machine check names pc %h, the oldest micro-op of its window is at %h",
                              i, mon_trap_pc[i], expect_pc));
      end
    end

    for (int i = 0; i < NUM_THREADS; i++) begin
      h = o_st_rel_seq[i];

      // rollback start
      if (o_rt_rollback[i]) begin
        x = o_rt_rollback_seq[i];
        errs.rollbacks[i]++;
        errs.last_rollback_seq[i] = x;
        errs.last_rollback_cycle[i] = cyc;
        mon_rollbacks[i].push_back('{cycle: cyc, seq: x});
        if (env.verbose) env.note($sformatf("rollback t%0d to seq %0d, H %0d", i, x, h));
        env.check(seq_older(h, x), $sformatf("thread %0d rollback to seq %0d, which is hardened (H %0d)",
                                             i, x, h));
        env.check(!errs.ckstop[i], $sformatf("thread %0d rollback in check-stop", i));
        errs.rollback_older[i] = 0;
        foreach (mon_window[i][j])
          if (seq_older(h, mon_window[i][j].seq) && seq_older(mon_window[i][j].seq, x))
            errs.rollback_older[i]++;
        while (mon_window[i].size() > 0 && !seq_older(mon_window[i][$].seq, x))
          void'(mon_window[i].pop_back());
        // every micro-op older than X has retired, and the numbers between the
        // youngest of them and X may be unused row slots
        mon_retire_point[i] = x - 1'b1;
        if (!env.lost_sync[i]) env.refm[i].rewind(x);
        mon_kill_pending[i] = 1'b1;
        mon_kill_target[i] = x;
      end

      // kills: the rollback kill, the refetch after the walk, retries
      if (o_kill[i].valid) begin
        if (o_kill[i].reason == KR_ROLLBACK && mon_kill_pending[i] &&
            !seq_older(mon_kill_target[i], o_kill[i].seq))
          mon_kill_pending[i] = 1'b0;
        if (o_kill[i].reason == KR_ROLLBACK && o_kill[i].refetch) begin
          errs.last_refetch_cycle[i] = cyc;
          if (!env.lost_sync[i])
            env.check(o_kill[i].pc == env.refm[i].pc,
                      $sformatf("thread %0d rollback refetch at pc %h, expected %h", i,
                                o_kill[i].pc, env.refm[i].pc));
        end
        // a retry kills with refetch clear, then refetches the same seq a cycle later
        if (o_kill[i].reason == KR_RETRY && !o_kill[i].refetch) errs.retries[i]++;
        if (o_kill[i].reason == KR_RETRY && o_kill[i].refetch && !env.lost_sync[i])
          env.check(mon_retry_due[i] && o_kill[i].seq == mon_retry_seq[i] &&
                    o_kill[i].pc == env.refm[i].pc,
                    $sformatf("thread %0d retry refetch of seq %0d at pc %h, head instruction at %h", i,
                              o_kill[i].seq, o_kill[i].pc, env.refm[i].pc));
      end
      // an older recovery in that cycle replaces the retry refetch
      if (mon_retry_due[i] && !env.lost_sync[i])
        env.check(o_kill[i].valid && (o_kill[i].refetch || !seq_older(mon_retry_seq[i], o_kill[i].seq)),
                  $sformatf("thread %0d no refetch in the cycle after the retry kill of seq %0d", i,
                            mon_retry_seq[i]));
      mon_retry_due[i] = o_kill[i].valid && o_kill[i].reason == KR_RETRY && !o_kill[i].refetch;
      if (mon_retry_due[i]) mon_retry_seq[i] = o_kill[i].seq;
      if (o_kill[i].valid) begin
        if (!errs.active)
          env.check(!(o_kill[i].reason inside {KR_RETRY, KR_ROLLBACK, KR_MCHECK, KR_REBUILD}),
                    $sformatf("thread %0d kill reason %0d with no error deposited", i,
                              o_kill[i].reason));
        mon_inflight_dst[i] = 0;
      end

      // hardening: never past the retire point, so never past a rolled-back micro-op
      env.check(h == mon_retire_point[i] || seq_older(h, mon_retire_point[i]),
                $sformatf("thread %0d hardening point %0d is past the retire point %0d", i, h,
                          mon_retire_point[i]));
      while (mon_window[i].size() > 0 && !seq_older(h, mon_window[i][0].seq)) begin
        env.check(cyc >= mon_window[i][0].retire_cycle + HARDEN_DELAY + 1,
                  $sformatf("thread %0d seq %0d retired in cycle %0d hardened in cycle %0d", i,
                            mon_window[i][0].seq, mon_window[i][0].retire_cycle, cyc));
        void'(mon_window[i].pop_front());
      end

      // machine check and check-stop
      if (o_trap_valid[i] && o_trap[i].kind == TK_MCHECK) begin
        errs.mchecks[i]++;
        env.check(errs.mcheck_ok[i], $sformatf("thread %0d machine check with none expected", i));
        env.check(o_trap[i].cause == CAUSE_MCHECK,
                  $sformatf("thread %0d machine check cause %0d, expected %0d", i, o_trap[i].cause,
                            CAUSE_MCHECK));
        errs.ckstop[i] = 1'b1;
        errs.ckstop_cycle[i] = cyc;
        env.fe_enable[i] = 1'b0;
        mon_pc_pending[i] = 1'b1;
        mon_trap_pc[i] = o_trap[i].pc;
        mon_trap_h[i] = h;
        if (env.verbose)
          env.note($sformatf("machine check t%0d pc %h", i, o_trap[i].pc));
      end else if (errs.ckstop[i] && cyc > errs.ckstop_cycle[i]) begin
        env.check(o_rt_ckstop[i], $sformatf("thread %0d o_rt_ckstop low after its machine check",
                                            i));
      end else if (!errs.ckstop[i]) begin
        env.check(!o_rt_ckstop[i], $sformatf("thread %0d o_rt_ckstop with no machine check", i));
      end

      // registers the thread holds in flight, from its decode takes
      for (int l = 0; l < RENAME_W; l++)
        if (o_dec_ready[i][l] && i_dec_valid[i][l] && uop_has_dst(i_dec_uop[i][l]) &&
            !i_dec_uop[i][l].exc && i_dec_uop[i][l].cls != CL_NOP)
          mon_inflight_dst[i]++;
      if (mon_inflight_dst[i] > mon_inflight_max[i]) mon_inflight_max[i] = mon_inflight_dst[i];
    end

    // each report naming a micro-op inside its window must start a rollback that covers it
    foreach (errs.late[k]) begin
      if (errs.late[k].state == LATE_SENT && cyc >= errs.late[k].present + 3) begin
        errs.late[k].state = LATE_JUDGED;
        if (errs.late[k].present > errs.late[k].retire_cycle + HARDEN_DELAY ||
            errs.ckstop[errs.late[k].tid])
          continue;
        begin
          bit covered;
          covered = 1'b0;
          foreach (mon_rollbacks[errs.late[k].tid][j])
            if (mon_rollbacks[errs.late[k].tid][j].cycle <= errs.late[k].present + 3 &&
                mon_rollbacks[errs.late[k].tid][j].cycle >= errs.late[k].present - 64 &&
                !seq_older(errs.late[k].seq, mon_rollbacks[errs.late[k].tid][j].seq))
              covered = 1'b1;
          env.check(covered, $sformatf("thread %0d report on seq %0d in cycle %0d, retired in cycle %0d, started no rollback",
                                       errs.late[k].tid, errs.late[k].seq, errs.late[k].present,
                                       errs.late[k].retire_cycle));
        end
      end
    end
  endfunction

  // setup shared by the error tests
  task automatic err_setup();
    errs.active = 1'b1;
    errs.clear_run();
    errs.res_err_permille = 0;
    errs.late_permille = 0;
    errs.cluster_err_per_10k = 0;
    errs.sync_mispredict = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      errs.mcheck_ok[t] = 1'b0;
      errs.rollbacks[t] = 0;
      errs.retries[t] = 0;
      errs.mchecks[t] = 0;
    end
  endtask

  // every architectural register read once at the end, so a wrong committed mapping shows
  task automatic gen_epilogue(wb_prog_gen gen);
    for (int i = 1; i < ARCH_REGS; i++) gen.alu(OP_ADD, i, i, 0);
    gen.halt();
  endtask

  function automatic gen_weights_t err_weights();
    gen_weights_t w;
    w = mix_weights(1'b0, 1'b0);
    w.loop = 0;
    w.div = 1;
    return w;
  endfunction

  // straight-line programs, so every pc runs once
  task automatic err_programs(int n, gen_weights_t w);
    wb_prog_gen gen;
    clear_programs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.gen_random(n, w, 1'b0);
      gen_epilogue(gen);
    end
  endtask

  // independent micro-ops with destinations, which retire up to four a cycle
  task automatic dense_program(int t, int n);
    wb_prog_gen gen;
    env.prog[t].insts.delete();
    gen = new(env.prog[t]);
    for (int i = 0; i < n; i++) begin
      if (i[0]) gen.li(1 + i % 29, i);
      else gen.alu(OP_ADDI, 1 + i % 29, 0, -1, i);
    end
    gen_epilogue(gen);
    env.fe_bubble_pct[t] = 0;
  endtask

  // index of a single-micro-op instruction with a destination at or after idx
  function automatic int find_target(int t, int idx);
    for (int i = idx; i < env.prog[t].size(); i++) begin
      if (env.prog[t].insts[i].n == 1 && env.prog[t].insts[i].uop[0].cls inside {CL_ALU, CL_MUL} &&
          uop_has_dst(env.prog[t].insts[i].uop[0]))
        return i;
    end
    return -1;
  endfunction

  task automatic run_until_done(int max_cycles);
    for (int i = 0; i < max_cycles; i++) begin
      @(posedge i_clk);
      if (hang_reported || all_halted()) break;
    end
    run(40);
  endtask

  task automatic expect_done(int t);
    env.check(env.refm[t].halted(), $sformatf("thread %0d did not finish its program (pc %h, %0d retired)",
                                              t, env.refm[t].pc, env.refm[t].retired));
  endtask

  task automatic wait_sent(int id, int max_cycles);
    for (int i = 0; i < max_cycles && errs.late[id].state < LATE_SENT; i++) @(posedge i_clk);
    env.check(errs.late[id].state >= LATE_SENT,
              $sformatf("late report %0d never presented (state %0d)", id, errs.late[id].state));
  endtask

  task automatic expect_synd(err_src_e src, int t, bit known);
    logic [31:0] data;
    logic err;
    u_apb.read(12'h040, data, err);
    env.check(!err && data[0] && data[5:2] == 4'(src) && data[15] == known &&
              (!known || data[14] == 1'(t)),
              $sformatf("SYND %h, expected valid, source %0d, thread %0d known %0d", data, src, t,
                        known));
  endtask

  task automatic expect_cnt(logic [11:0] addr, string name, int expected);
    logic [31:0] data;
    logic err;
    u_apb.read(addr, data, err);
    env.check(!err && data == 32'(expected), $sformatf("%s reads %0d, expected %0d", name, data,
                                                        expected));
  endtask

  // no deposit: nothing rolls back, checks or logs
  task automatic test_err_baseline();
    err_setup();
    err_programs(1200, err_weights());
    for (int t = 0; t < NUM_THREADS; t++) env.fe_bubble_pct[t] = 20;
    env.cmpl_jitter_pct = 20;
    reset_dut(8);
    run_until_done(30000);
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_done(t);
      env.check(errs.rollbacks[t] == 0 && errs.mchecks[t] == 0 && errs.retries[t] == 0,
                $sformatf("thread %0d %0d rollbacks, %0d retries, %0d machine checks", t,
                          errs.rollbacks[t], errs.retries[t], errs.mchecks[t]));
    end
    u_apb.expect_read(12'h040, 32'h0, 1'b0, "SYND");
    expect_cnt(12'h050, "CNT_CE", 0);
    expect_cnt(12'h054, "CNT_ROLLBACK", 0);
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
    expect_cnt(12'h060, "CNT_RETRY", 0);
  endtask

  // fails result errors on one micro-op: a retry, then a rollback, then a machine check
  task automatic test_err_retry(int fails);
    int idx;
    vaddr_t pc;
    gen_weights_t w;
    err_setup();
    err_programs(400, err_weights());

    // no branch in thread 0, so the chosen micro-op is on the executed path
    begin
      wb_prog_gen gen;
      env.prog[0].insts.delete();
      gen = new(env.prog[0]);
      w = err_weights();
      w.br = 0;
      gen.gen_random(400, w, 1'b0);
      gen_epilogue(gen);
    end
    idx = find_target(0, 150);
    pc = env.prog[0].base + 39'(4 * idx);
    errs.hit_pc(0, pc, fails);
    errs.mcheck_ok[0] = (fails >= 3);
    reset_dut(8);
    run_until_done(20000);
    $display("result errors on pc %h: %0d deposited, %0d retries, %0d rollbacks, %0d machine checks",
             pc, errs.n_res_err, errs.retries[0], errs.rollbacks[0], errs.mchecks[0]);
    env.check(errs.n_res_err == fails, $sformatf("%0d of %0d result errors deposited",
                                                  errs.n_res_err, fails));
    env.check(errs.retries[0] == 1, $sformatf("%0d retries, expected 1", errs.retries[0]));
    env.check(errs.rollbacks[0] == ((fails >= 2) ? 1 : 0),
              $sformatf("%0d rollbacks after %0d failures", errs.rollbacks[0], fails));
    if (errs.rollbacks[0] > 0)
      env.check(errs.rollback_older[0] == 0,
                $sformatf("escalation rolled back to seq %0d, leaving %0d older micro-ops unhardened",
                          errs.last_rollback_seq[0], errs.rollback_older[0]));
    env.check(errs.mchecks[0] == ((fails >= 3) ? 1 : 0),
              $sformatf("%0d machine checks after %0d failures", errs.mchecks[0], fails));
    if (NUM_THREADS > 1) expect_done(1);
    if (fails < 3) expect_done(0);
    expect_synd(ES_RESULT, 0, 1'b1);
    expect_cnt(12'h060, "CNT_RETRY", 1);
    expect_cnt(12'h054, "CNT_ROLLBACK", (fails >= 2) ? 1 : 0);
    expect_cnt(12'h05C, "CNT_MCHECK", (fails >= 3) ? 1 : 0);
    expect_cnt(12'h050, "CNT_CE", fails);
  endtask

  // one result error in a stream of independent micro-ops: the retried
  // instruction is renamed and issued alone, then the thread runs on
  task automatic test_err_retry_alone();
    int idx;
    vaddr_t pc;
    err_setup();
    dense_program(0, 1200);
    if (NUM_THREADS > 1) begin
      wb_prog_gen gen;
      env.prog[1].insts.delete();
      gen = new(env.prog[1]);
      gen.gen_random(600, err_weights(), 1'b0);
      gen_epilogue(gen);
    end
    idx = find_target(0, 400);
    pc = env.prog[0].base + 39'(4 * idx);
    errs.hit_pc(0, pc, 1);
    reset_dut(8);
    run_until_done(20000);
    $display("result error on pc %h: %0d retries, %0d single steps checked", pc, errs.retries[0],
             mon_step_checked[0]);
    env.check(errs.n_res_err == 1, $sformatf("%0d result errors deposited", errs.n_res_err));
    env.check(errs.retries[0] == 1 && mon_step_checked[0] == 1,
              $sformatf("%0d retries, %0d single steps checked, expected 1 of each",
                        errs.retries[0], mon_step_checked[0]));
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    expect_synd(ES_RESULT, 0, 1'b1);
    expect_cnt(12'h060, "CNT_RETRY", 1);
    expect_cnt(12'h050, "CNT_CE", 1);
  endtask

  // a report delay cycles after retire: inside the window it rolls back, past it it checks
  task automatic test_err_window(int delay);
    int id;
    bit late;
    late = (delay > HARDEN_DELAY);
    err_setup();
    dense_program(0, 1500);
    if (NUM_THREADS > 1) begin
      wb_prog_gen gen;
      env.prog[1].insts.delete();
      gen = new(env.prog[1]);
      gen.gen_random(800, err_weights(), 1'b0);
      gen_epilogue(gen);
    end
    errs.mcheck_ok[0] = late;
    reset_dut(8);
    run(200);
    id = errs.arm_late(0, delay);
    wait_sent(id, 200);
    run(4);
    $display("report on t0 seq %0d pc %h retired in cycle %0d, presented in cycle %0d",
             errs.late[id].seq, errs.late[id].pc, errs.late[id].retire_cycle, errs.late[id].present);
    if (late) begin
      env.check(errs.mchecks[0] == 1 && errs.rollbacks[0] == 0,
                $sformatf("report %0d cycles after retire: %0d machine checks, %0d rollbacks",
                          delay, errs.mchecks[0], errs.rollbacks[0]));
    end else begin
      env.check(errs.rollbacks[0] == 1 && errs.last_rollback_seq[0] == errs.late[id].seq &&
                errs.last_rollback_cycle[0] == errs.late[id].present + 2,
                $sformatf("report %0d cycles after retire: %0d rollbacks, last to seq %0d in cycle %0d, expected seq %0d in cycle %0d",
                          delay, errs.rollbacks[0], errs.last_rollback_seq[0],
                          errs.last_rollback_cycle[0], errs.late[id].seq,
                          errs.late[id].present + 2));
    end
    run_until_done(20000);
    if (NUM_THREADS > 1) expect_done(1);
    if (late) begin
      expect_synd(ES_UNKNOWN_TAG, 0, 1'b1);
      expect_cnt(12'h05C, "CNT_MCHECK", 1);
    end else begin
      expect_done(0);
      expect_synd(ES_RESULT, 0, 1'b1);
      expect_cnt(12'h054, "CNT_ROLLBACK", 1);
      expect_cnt(12'h050, "CNT_CE", 1);
    end
  endtask

  // T3: report on the oldest entry of a full shadow queue to the refetch, other thread retiring
  // lane 0 of the last thread 0 group known to have retired, when it and the seven groups
  // before it each retired four micro-ops with a destination in consecutive cycles
  function automatic int steady_group();
    int last;
    int first;
    longint r;
    last = errs.history[0].size() - 1;
    if (last < 32) return -1;
    r = errs.history[0][last].retire_cycle;
    for (int g = 0; g < 8; g++) begin
      first = last - 4 * g - 3;
      if (errs.history[0][first].retire_cycle != r - g ||
          errs.history[0][first-1].retire_cycle == r - g)
        return -1;
      for (int l = 0; l < 4; l++)
        if (errs.history[0][first+l].retire_cycle != r - g || !errs.history[0][first+l].dst_valid)
          return -1;
    end
    return last - 3;
  endfunction

  // shadow entries of thread 0 in the window at a report in cycle present that names the micro-op
  // retired in cycle r, counted from the retire trace: every destination retired in r .. r + 11
  function automatic int window_at(longint r, longint present);
    int n;
    n = 0;
    foreach (errs.history[0][i])
      if (errs.history[0][i].dst_valid && errs.history[0][i].retire_cycle >= r &&
          errs.history[0][i].retire_cycle < present)
        n++;
    return n;
  endfunction

  // The report goes out HARDEN_DELAY cycles after the group it names retires, so it names the
  // oldest entry of the window. A group is picked only behind a steady run of full retires, and
  // a report whose window is short of 48 is counted and followed by another attempt.
  task automatic test_err_t3();
    localparam int ATTEMPTS = 8;
    int pick;
    int id;
    int occupancy;
    int full;
    longint other_before;
    longint other_during;
    longint t3;
    longint t3_full;
    retired_uop_t named;
    wb_prog_gen gen;
    err_setup();
    clear_programs();
    gen = new(env.prog[0]);
    gen.gen_independent(4096, 1);
    env.fe_bubble_pct[0] = 0;

    // thread 1 retires NOPs, which take no shadow entry, and stays quiet while the window fills
    if (NUM_THREADS > 1) begin
      gen = new(env.prog[1]);
      for (int i = 0; i < 64; i++) gen.nop();
      gen.jump_to(0);
      env.fe_bubble_pct[1] = 0;
      env.fe_enable[1] = 1'b0;
    end
    reset_dut(8);
    run(600);

    full = 0;
    t3_full = -1;
    for (int n = 0; n < ATTEMPTS && full == 0; n++) begin
      pick = -1;
      for (int c = 0; c < 2000 && pick < 0; c++) begin
        @(posedge i_clk);
        pick = steady_group();
      end
      if (pick < 0) begin
        env.fail($sformatf("attempt %0d: no steady run of full retire groups", n));
        break;
      end
      named = errs.history[0][pick];
      id = errs.late_at(0, named, named.retire_cycle + HARDEN_DELAY);
      while (cyc + 3 < errs.late[id].present) @(posedge i_clk);
      if (NUM_THREADS > 1) env.fe_enable[1] = 1'b1;
      wait_sent(id, 20);
      other_before = (NUM_THREADS > 1) ? env.retired[1] : 0;
      while (cyc < errs.late[id].present + 1) @(posedge i_clk);
      occupancy = window_at(named.retire_cycle, errs.late[id].present);
      for (int i = 0; i < 200 && errs.last_refetch_cycle[0] < errs.late[id].present; i++)
        @(posedge i_clk);
      other_during = ((NUM_THREADS > 1) ? env.retired[1] : 0) - other_before;
      t3 = errs.last_refetch_cycle[0] - errs.late[id].present;
      $display("T3 attempt %0d: t0 seq %0d retired in cycle %0d, reported in %0d with %0d shadow entries, refetch after %0d cycles, thread 1 retired %0d meanwhile",
               n, named.seq, named.retire_cycle, errs.late[id].present, occupancy, t3,
               other_during);
      if (errs.last_refetch_cycle[0] < errs.late[id].present) begin
        env.fail($sformatf("T3 attempt %0d: no rollback refetch within 200 cycles", n));
        break;
      end
      env.check(t3 <= 20, $sformatf("T3 %0d cycles with %0d shadow entries, limit 20", t3,
                                    occupancy));
      env.check(occupancy <= SHADOW_DEPTH, $sformatf("T3 window held %0d shadow entries", occupancy));
      if (NUM_THREADS > 1)
        env.check(other_during > 0, $sformatf("attempt %0d: thread 1 retired nothing during the rollback", n));
      if (occupancy == SHADOW_DEPTH) begin
        full++;
        t3_full = t3;
      end
      if (NUM_THREADS > 1) env.fe_enable[1] = 1'b0;
      run(400);
    end
    if (full > 0) $display("MEASURE T3 %0d", t3_full);
    else $display("MEASURE T3 none (no report with a full window of %0d)", SHADOW_DEPTH);
    env.check(full > 0, $sformatf("no report in %0d attempts met a full window of %0d entries",
                                  ATTEMPTS, SHADOW_DEPTH));
    if (NUM_THREADS > 1) env.fe_enable[1] = 1'b1;
    run(1500);
    env.check(env.refm[0].retired > 2000, $sformatf("thread 0 retired only %0d after the rollback",
                                                     env.refm[0].retired));
  endtask

  // an older report of the same thread while the first rollback still walks
  task automatic test_err_older_walk(bit shared_room);
    int first;
    int second;
    int rt;
    int ot;
    int found;
    rt = (shared_room && NUM_THREADS > 1) ? 1 : 0;
    ot = 1 - rt;
    err_setup();
    dense_program(rt, 1500);
    if (NUM_THREADS > 1) begin
      if (shared_room) dense_program(ot, 1500);
      else begin
        wb_prog_gen gen;
        env.prog[ot].insts.delete();
        gen = new(env.prog[ot]);
        gen.gen_random(800, err_weights(), 1'b0);
        gen_epilogue(gen);
      end
    end
    reset_dut(8);
    run(300);
    first = errs.arm_late(rt, HARDEN_DELAY);
    for (int i = 0; i < 200 && errs.late[first].state != LATE_SCHEDULED; i++) @(posedge i_clk);

    // the next group of the thread is named two cycles before the older one
    found = -1;
    for (int i = 0; i < 4 && found < 0; i++) begin
      @(posedge i_clk);
      foreach (errs.history[rt][j])
        if (found < 0 && errs.history[rt][j].retire_cycle > errs.late[first].retire_cycle)
          found = j;
    end
    if (found < 0) begin
      env.fail("no second retire group within four cycles of the first");
      return;
    end
    second = errs.late_at(rt, errs.history[rt][found], errs.late[first].present - 2);
    wait_sent(first, 40);
    run(4);
    $display("reports on t%0d seq %0d in cycle %0d and older seq %0d in cycle %0d, rollbacks %0d",
             rt, errs.late[second].seq, errs.late[second].present, errs.late[first].seq,
             errs.late[first].present, errs.rollbacks[rt]);
    env.check(errs.rollbacks[rt] >= 1 && errs.last_rollback_seq[rt] == errs.late[first].seq,
              $sformatf("thread %0d last rollback to seq %0d, expected the older seq %0d", rt,
                        errs.last_rollback_seq[rt], errs.late[first].seq));
    run_until_done(20000);
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
  endtask

  // the older report lands at different points of the first walk, so one meets its last read
  task automatic test_err_extend_end();
    int first;
    int found;
    for (int k = 1; k <= 10; k++) begin
      err_setup();
      dense_program(0, 900);
      if (NUM_THREADS > 1) dense_program(1, 900);
      env.fe_bubble_pct[1 % NUM_THREADS] = 40;
      reset_dut(4);
      run(250);
      first = errs.arm_late(0, HARDEN_DELAY);
      for (int i = 0; i < 200 && errs.late[first].state != LATE_SCHEDULED; i++) @(posedge i_clk);
      found = -1;
      for (int i = 0; i < 6 && found < 0; i++) begin
        @(posedge i_clk);
        foreach (errs.history[0][j])
          if (found < 0 && errs.history[0][j].retire_cycle > errs.late[first].retire_cycle) found = j;
      end
      if (found < 0) begin
        env.fail($sformatf("offset %0d: no second retire group", k));
        continue;
      end
      void'(errs.late_at(0, errs.history[0][found], errs.late[first].present - k));
      wait_sent(first, 40);
      run_until_done(10000);
      env.check(errs.rollbacks[0] >= 1 && errs.last_rollback_seq[0] == errs.late[first].seq,
                $sformatf("offset %0d: last rollback to seq %0d, expected %0d", k,
                          errs.last_rollback_seq[0], errs.late[first].seq));
      for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    end
  endtask

  // two reports naming one micro-op: one rollback
  task automatic test_err_same_twice();
    int first;
    err_setup();
    dense_program(0, 1200);
    if (NUM_THREADS > 1) dense_program(1, 800);
    reset_dut(8);
    run(300);
    first = errs.arm_late(0, 5);
    wait_sent(first, 200);
    void'(errs.late_at(0, '{seq: errs.late[first].seq, rob: errs.late[first].rob,
                             pc: errs.late[first].pc, dst_valid: 1'b1,
                             dst_tag: errs.late[first].dst_tag, nonretry: 1'b0,
                             retire_cycle: errs.late[first].retire_cycle}, cyc + 2));
    run_until_done(20000);
    env.check(errs.rollbacks[0] == 1, $sformatf("%0d rollbacks for two reports on seq %0d",
                                                 errs.rollbacks[0], errs.late[first].seq));
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    expect_cnt(12'h054, "CNT_ROLLBACK", 1);
  endtask

  // repeated rollbacks: each kill reaches the neighbors before the thread retires again
  task automatic test_err_kill_first();
    int id;
    err_setup();
    dense_program(0, 3000);
    if (NUM_THREADS > 1) dense_program(1, 2000);
    env.fe_bubble_pct[1 % NUM_THREADS] = 30;
    reset_dut(8);
    run(200);
    for (int i = 0; i < 8; i++) begin
      id = errs.arm_late(0, 3 + i);
      wait_sent(id, 300);
      run(60);
    end
    run_until_done(20000);
    env.check(errs.rollbacks[0] == 8, $sformatf("%0d rollbacks for 8 reports", errs.rollbacks[0]));
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
  endtask

  // untagged cluster error: every thread rolls back to its hardening point
  task automatic test_err_cluster_both();
    err_setup();
    for (int t = 0; t < NUM_THREADS; t++) dense_program(t, 1500);
    reset_dut(8);
    run(400);
    errs.cluster_err_at.push_back(cyc + 2);
    run(8);
    for (int t = 0; t < NUM_THREADS; t++) begin
      env.check(errs.rollbacks[t] == 1 && errs.rollback_older[t] == 0,
                $sformatf("thread %0d: %0d rollbacks, the last to seq %0d left %0d older retired micro-ops unhardened",
                          t, errs.rollbacks[t], errs.last_rollback_seq[t], errs.rollback_older[t]));
    end
    run_until_done(20000);
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    expect_synd(ES_CLUSTER, 0, 1'b0);
  endtask

  // a report on thread 0 in the cycle thread 1 reports a mispredict
  task automatic test_err_mispredict_other();
    wb_prog_gen gen;
    gen_weights_t w;
    int events;
    if (NUM_THREADS < 2) begin
      env.note("err_mispredict_other needs two threads, nothing to check in this build");
      env.pass();
      return;
    end
    err_setup();
    dense_program(0, 4000);
    env.fe_bubble_pct[0] = 10;
    w = err_weights();
    w.br = 30;
    env.prog[1].insts.delete();
    gen = new(env.prog[1]);
    gen.gen_random(1500, w, 1'b0);
    gen_epilogue(gen);
    env.fe_taken_pct = 50;
    reset_dut(8);
    run(300);
    events = 0;
    for (int i = 0; i < 6; i++) begin
      errs.sync_tid = 0;
      errs.sync_mispredict = 1'b1;
      for (int c = 0; c < 2000 && errs.sync_mispredict; c++) @(posedge i_clk);
      if (errs.sync_mispredict) break;
      events++;
      run(80);
    end
    errs.sync_mispredict = 1'b0;
    run_until_done(30000);
    $display("%0d reports on thread 0 in a thread 1 mispredict cycle, %0d rollbacks", events,
             errs.rollbacks[0]);
    env.check(events >= 5, $sformatf("only %0d mispredict cycles met", events));
    env.check(errs.rollbacks[0] == events, $sformatf("%0d rollbacks for %0d reports",
                                                      errs.rollbacks[0], events));
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
  endtask

  // a rollback that reaches a retired non-retryable micro-op checks the thread
  task automatic test_err_rollback_nonretry();
    wb_prog_gen gen;
    int csr_idx;
    vaddr_t csr_pc;
    int found;
    err_setup();
    clear_programs();
    gen = new(env.prog[0]);
    for (int i = 0; i < 100; i++) gen.rand_alu();
    csr_idx = gen.here();
    gen.csr(5, 6, 16);
    for (int i = 0; i < 600; i++) gen.rand_alu();
    gen_epilogue(gen);
    csr_pc = env.prog[0].base + 39'(4 * csr_idx);
    if (NUM_THREADS > 1) begin
      gen = new(env.prog[1]);
      gen.gen_random(800, err_weights(), 1'b0);
      gen_epilogue(gen);
    end
    errs.mcheck_ok[0] = 1'b1;
    reset_dut(8);
    found = -1;
    for (int c = 0; c < 3000 && found < 0; c++) begin
      @(posedge i_clk);
      foreach (errs.history[0][j]) if (errs.history[0][j].pc == csr_pc) found = j;
    end
    if (found < 0) begin
      env.fail("the non-retryable micro-op never retired");
      return;
    end
    void'(errs.late_at(0, errs.history[0][found], errs.history[0][found].retire_cycle + 6));
    run_until_done(20000);
    env.check(errs.mchecks[0] == 1, $sformatf("%0d machine checks after a rollback onto the CSR at %h",
                                              errs.mchecks[0], csr_pc));
    if (NUM_THREADS > 1) expect_done(1);
    expect_synd(ES_ROLLBACK_NR, 0, 1'b1);
  endtask

  // retire cycle of the thread's youngest retired micro-op, in the cluster's count
  function automatic longint last_retire(int t);
    return (errs.history[t].size() > 0) ? errs.history[t][$].retire_cycle : -1;
  endfunction

  // the thread retired the pc after the given retire cycle
  function automatic bit retired_since(int t, vaddr_t pc, longint since);
    for (int i = errs.history[t].size() - 1; i >= 0; i--) begin
      if (errs.history[t][i].retire_cycle <= since) return 1'b0;
      if (errs.history[t][i].pc == pc) return 1'b1;
    end
    return 1'b0;
  endfunction

  // result errors on a divide with every checkpoint taken behind it
  task automatic test_err_ckpt_flush();
    wb_prog_gen gen;
    int start;
    int div_idx;
    vaddr_t div_pc;
    longint deadline;
    gen_weights_t w;
    err_setup();
    clear_programs();
    gen = new(env.prog[0]);
    start = gen.here();
    gen.li(10, 100000);
    gen.li(11, 3);
    div_idx = gen.here();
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
    div_pc = env.prog[0].base + 39'(4 * div_idx);
    reset_dut(8);

    // the next error is armed only once the failed divide has retired, because
    // the divider can hold its retry back for hundreds of cycles, and an error
    // on the retry is a second failure
    deadline = cyc + 12000;
    while (cyc < deadline) begin
      longint consumed;
      errs.hit_pc(0, div_pc, 1, cyc);
      while (cyc < deadline && errs.targets[$].fails > 0) @(posedge i_clk);
      consumed = last_retire(0);
      while (cyc < deadline && !retired_since(0, div_pc, consumed)) @(posedge i_clk);
      run($urandom_range(50, 400));
    end
    $display("divide result errors %0d, retries %0d, mispredicts %0d", errs.n_res_err,
             errs.retries[0], env.mispredicts);
    env.check(errs.retries[0] >= 8, $sformatf("only %0d retries", errs.retries[0]));
    env.check(env.mispredicts >= 40, $sformatf("only %0d mispredicts", env.mispredicts));
    expect_retired(0, 800);
  endtask

  // committed-map parity error while a rollback walks: machine check, the other thread goes on
  task automatic test_err_map_walk();
    int id;
    logic [31:0] data;
    logic err;
    err_setup();
    dense_program(0, 1500);
    if (NUM_THREADS > 1) begin
      wb_prog_gen gen;
      env.prog[1].insts.delete();
      gen = new(env.prog[1]);
      gen.gen_random(1200, err_weights(), 1'b0);
      gen_epilogue(gen);
    end
    errs.mcheck_ok[0] = 1'b1;
    reset_dut(8);
    run(300);
    id = errs.arm_late(0, 4);
    wait_sent(id, 200);
    for (int i = 0; i < 4 && errs.last_rollback_cycle[0] < errs.late[id].present; i++)
      @(posedge i_clk);
    env.check(errs.last_rollback_cycle[0] >= errs.late[id].present,
              "no rollback to flip the committed map under");

    // the dense program never writes x30, so no walked entry restores it before the copy into
    // the speculative map reads it
    u_flip.flip(SITE_CMAP, DOM_INT, 30, 0);
    run_until_done(20000);
    env.check(errs.mchecks[0] == 1, $sformatf("%0d machine checks after the map flip during the walk",
                                              errs.mchecks[0]));
    if (NUM_THREADS > 1) expect_done(1);

    // the late report that started the rollback is logged first, and the map error, a machine
    // check, replaces it with overflow set
    u_apb.read(12'h040, data, err);
    env.check(!err && data[0] && data[1] && data[5:2] == 4'(ES_COMMIT_MAP),
              $sformatf("SYND %h, expected the committed-map error with overflow", data));

    // the map is checked only where it is read, and a check-stopped thread never reads it again
    u_apb.write(12'h044, 32'd1, 4'b0001, err);
    run(100);
    u_apb.read(12'h040, data, err);
    env.check(!err && !data[0], $sformatf("SYND %h after the clear, expected empty", data));
  endtask

  // a bad head entry in every thread in one cycle: each is reported, every thread is flushed and
  // finishes
  task automatic test_flip_rob_heads();
    int flipped;
    logic [31:0] synd;
    logic err;
    err_setup();
    for (int t = 0; t < NUM_THREADS; t++) dense_program(t, 800);
    reset_dut(8);
    run(150);
    u_flip.flip_rob_heads(200, flipped);
    env.check(flipped == NUM_THREADS, $sformatf("%0d head entries flipped, expected %0d", flipped,
                                                NUM_THREADS));
    run_until_done(6000);
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    expect_synd(ES_ROB, 0, 1'b1);
    u_apb.read(12'h040, synd, err);
    env.check(synd[1] == (NUM_THREADS > 1), $sformatf("SYND overflow %0d with %0d bad entries",
                                                      synd[1], NUM_THREADS));
    expect_cnt(12'h050, "CNT_CE", NUM_THREADS);
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  // each control field of a head entry and each new check bit, one per segment: the entry
  // is reported, thread 0 is flushed at its head and every thread finishes. Last, nonretry
  // flipped in a non-retryable head entry must still end in a machine check.
  task automatic test_flip_rob_ctl();
    rob_wr_t mask[4];
    string name[6];
    int site[6];
    int bit_idx[6];
    bit flipped;
    wb_prog_gen gen;
    mask[0] = '0;
    mask[0].exc = 1'b1;
    mask[1] = '0;
    mask[1].cause = cause_t'(1);
    mask[2] = '0;
    mask[2].inst_end = 1'b1;
    mask[3] = '0;
    mask[3].nonretry = 1'b1;
    name = '{"exc", "cause bit 0", "inst_end", "nonretry", "control parity", "nonretry copy"};
    for (int k = 0; k < 4; k++) begin
      site[k] = SITE_ROB;
      bit_idx[k] = u_flip.rob_field_bit(mask[k]);
    end
    site[4] = SITE_ROB_PAR;
    bit_idx[4] = ROB_CHK_CTL;
    site[5] = SITE_ROB_PAR;
    bit_idx[5] = ROB_CHK_NR;

    for (int k = 0; k < 6; k++) begin
      err_setup();
      for (int t = 0; t < NUM_THREADS; t++) dense_program(t, 600);
      reset_dut(8);
      run(120);
      u_flip.flip_head(0, site[k], bit_idx[k], 1'b0, 200, flipped);
      env.check(flipped, $sformatf("%s: no head entry of thread 0 to flip", name[k]));
      run_until_done(6000);
      for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
      $display("%s flipped in a head entry of thread 0: %0d machine checks", name[k],
               errs.mchecks[0]);
      expect_synd(ES_ROB, 0, 1'b1);
      expect_cnt(12'h050, "CNT_CE", 1);
      expect_cnt(12'h05C, "CNT_MCHECK", 0);
    end

    // non-retryable entries at the head of thread 0
    err_setup();
    errs.mcheck_ok[0] = 1'b1;
    clear_programs();
    gen = new(env.prog[0]);
    for (int i = 0; i < 300; i++) begin
      if (i % 10 == 5) gen.csr(1 + i % 7, 2 + i % 5, 12'h340);
      else gen.alu(OP_ADDI, 1 + i % 29, 0, -1, i);
    end
    gen_epilogue(gen);
    env.fe_bubble_pct[0] = 0;
    if (NUM_THREADS > 1) dense_program(1, 600);
    reset_dut(8);
    run(60);
    u_flip.flip_head(0, SITE_ROB, bit_idx[3], 1'b1, 400, flipped);
    env.check(flipped, "no non-retryable head entry of thread 0 to flip");
    run_until_done(6000);
    env.check(errs.mchecks[0] == 1, $sformatf("%0d machine checks after nonretry flipped in a non-retryable entry",
                                              errs.mchecks[0]));
    if (NUM_THREADS > 1) expect_done(1);
    expect_synd(ES_ROB, 0, 1'b1);
  endtask

  // one bit of every field of a memory and an FP scheduler entry, flipped in an entry that
  // waits with its sources ready; the issue check drops it and rolls both threads back, as
  // for a payload bit. the programs have no branch, so no kill can free the entry first.
  task automatic test_flip_iq_fields();
    string name[$];
    int bit_idx[$];
    int sites[$];
    bit flipped;
    wb_prog_gen gen;
    gen_weights_t w;
    w = err_weights();
    w.br = 0;
    w.multi = 0;
    sites.push_back(SITE_IQ_MEM);
    if (FP_EN) sites.push_back(SITE_IQ_FP);
    foreach (sites[i]) begin
      u_flip.iq_fields(sites[i], name, bit_idx);
      foreach (name[k]) begin
        err_setup();
        clear_programs();
        for (int t = 0; t < NUM_THREADS; t++) begin
          gen = new(env.prog[t]);
          gen.mem_setup();
          gen.gen_mixed(300, w, 12, 8, 0, 0, FP_EN ? 24 : 0, 1'b0);
          gen_epilogue(gen);
          env.fe_bubble_pct[t] = 10;
        end
        reset_dut(8);
        run(80);
        u_flip.flip_iq_waiting(sites[i], bit_idx[k], 400, flipped);
        env.check(flipped, $sformatf("%s %s: no waiting entry to flip", flip_site(sites[i]).name,
                                     name[k]));
        run_until_done(8000);
        for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
        $display("%s %s (bit %0d) flipped: %0d rollbacks of thread 0",
                 flip_site(sites[i]).name, name[k], bit_idx[k], errs.rollbacks[0]);
        expect_synd(ES_IQ_PAYLOAD, 0, 1'b0);
        expect_cnt(12'h05C, "CNT_MCHECK", 0);
      end
    end
  endtask

  // a free-vector parity flip under dense traffic machine-checks both threads, and the
  // monitor checks that each trap names the oldest micro-op of its thread's window, as
  // the interface gives it
  task automatic test_flip_free_mcheck();
    logic [31:0] synd;
    logic err;
    for (int n = 0; n < 8; n++) begin
      err_setup();
      for (int t = 0; t < NUM_THREADS; t++) begin
        errs.mcheck_ok[t] = 1'b1;
        env.fe_enable[t] = 1'b1;
        dense_program(t, 800);
      end
      reset_dut(4);
      run($urandom_range(100, 300));
      u_flip.flip(SITE_FREE_PAR, DOM_INT, 0, $urandom_range(0, 3));
      run_until_done(4000);
      for (int t = 0; t < NUM_THREADS; t++)
        env.check(errs.mchecks[t] == 1, $sformatf("flip %0d: %0d machine checks of thread %0d",
                                                  n, errs.mchecks[t], t));
      u_apb.read(12'h040, synd, err);
      env.check(!err && synd[0] && synd[5:2] == 4'(ES_FREE_LIST),
                $sformatf("flip %0d: SYND %h, expected the free list", n, synd));
    end
  endtask

  // a check-stopped thread gives back its in-flight registers
  task automatic test_err_ckstop_regs();
    wb_prog_gen gen;
    int top;
    int id;
    if (NUM_THREADS < 2) begin
      env.note("err_ckstop_regs needs two threads, nothing to check in this build");
      env.pass();
      return;
    end
    err_setup();
    clear_programs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.li(10, 100000);
      gen.li(11, 3);
      top = gen.here();
      gen.div(12, 10, 11);
      for (int i = 0; i < 140; i++) gen.li(1 + i % 9 + 13 * t, i);
      gen.jump_to(top);
      env.fe_bubble_pct[t] = 0;
    end
    env.fe_enable[1] = 1'b0;
    env.div_min = 300;
    env.div_max = 320;
    errs.mcheck_ok[0] = 1'b1;
    reset_dut(8);
    run(250);
    $display("thread 0 holds %0d micro-ops with a destination in flight", mon_inflight_dst[0]);
    env.check(mon_inflight_dst[0] >= 100, $sformatf("thread 0 holds only %0d registers in flight",
                                                    mon_inflight_dst[0]));

    // a report naming a long-hardened micro-op check-stops thread 0
    id = errs.late_at(0, errs.history[0][0], cyc + 2);
    wait_sent(id, 10);
    run(10);
    env.check(errs.ckstop[0], "thread 0 not check-stopped by a report on a hardened micro-op");
    env.div_min = 60;
    env.div_max = 70;
    env.fe_enable[1] = 1'b1;
    run(6000);
    $display("thread 1 after the check-stop: %0d retired, at most %0d micro-ops with a destination in flight",
             env.refm[1].retired, mon_inflight_max[1]);
    env.check(mon_inflight_max[1] >= 120,
              $sformatf("thread 1 reached only %0d registers in flight, so thread 0 kept its own",
                        mon_inflight_max[1]));
    expect_retired(1, 3000);
    expect_synd(ES_UNKNOWN_TAG, 0, 1'b1);
  endtask

  // rollbacks into the middle of retire groups of FP micro-ops, which keep the flags of the
  // group's older lanes
  task automatic test_err_fflags_group();
    localparam int ATTEMPTS = 12;
    wb_prog_gen gen;
    int found;
    int lane;
    int found_lane;
    int id;
    int mid_group;
    int informative;
    fflags_t before_group;
    fflags_t restored;
    if (!FP_EN) begin
      env.fail("err_fflags_group needs a build with FP");
      return;
    end
    err_setup();
    clear_programs();

    // FP micro-ops with flags, cleared every few micro-ops so that each group changes them
    gen = new(env.prog[0]);
    for (int i = 0; i < 4000; i++) begin
      if (i % 5 == 0) gen.fsflags(($urandom_range(0, 3) == 0) ? $urandom_range(0, 31) : 0);
      else if (i % 5 == 4) gen.fop(CL_FMA, OP_FMUL, 1 + i % 24, 25 + i % 7, 26 + i % 5);
      else gen.fop(CL_FMA, OP_FADD, 1 + i % 24, 24 + i % 8, 25 + i % 6);
    end
    gen_epilogue(gen);
    env.fe_bubble_pct[0] = 0;
    if (NUM_THREADS > 1) dense_program(1, 1500);
    reset_dut(8);
    run(150);

    mid_group = 0;
    informative = 0;
    for (int n = 0; n < ATTEMPTS; n++) begin
      // a lane after lane 0 of a group retired in the last cycles
      found = -1;
      for (int c = 0; c < 40 && found < 0; c++) begin
        @(posedge i_clk);
        lane = 0;
        foreach (errs.history[0][j]) begin
          if (j > 0 && errs.history[0][j].retire_cycle == errs.history[0][j-1].retire_cycle)
            lane++;
          else lane = 0;
          if (lane >= 1 && errs.unhardened(0, errs.history[0][j].seq) &&
              errs.history[0][j].retire_cycle + HARDEN_DELAY >= cyc + 4) begin
            found = j;
            found_lane = lane;
          end
        end
      end
      if (found < 0) begin
        env.fail($sformatf("attempt %0d: no retire group of two or more lanes in the window", n));
        break;
      end

      // flags before the group, from the reference model
      before_group = env.refm[0].fflags;
      foreach (env.refm[0].undo[u])
        if (env.refm[0].undo[u].seq == errs.history[0][found-found_lane].seq)
          before_group = env.refm[0].undo[u].old_fflags;

      id = errs.late_at(0, errs.history[0][found], cyc + 2);
      wait_sent(id, 20);
      for (int c = 0; c < 200 && errs.last_refetch_cycle[0] < errs.late[id].present; c++)
        @(posedge i_clk);
      env.check(errs.last_refetch_cycle[0] >= errs.late[id].present,
                $sformatf("attempt %0d: no refetch after the rollback to seq %0d", n,
                          errs.late[id].seq));
      if (errs.last_rollback_seq[0] != errs.late[id].seq) continue;
      mid_group++;
      restored = env.refm[0].fflags;
      env.check(o_fflags[0] == restored,
                $sformatf("rollback to lane %0d of a group: o_fflags %b, expected %b (%b before the group)",
                          found_lane, o_fflags[0], restored, before_group));
      if (restored != before_group) informative++;
      run(60);
    end

    $display("rollbacks into a retire group: %0d, %0d of them keep flags of older lanes",
             mid_group, informative);
    env.check(mid_group >= ATTEMPTS - 2, $sformatf("only %0d rollbacks into a retire group",
                                                   mid_group));
    env.check(informative >= 2, $sformatf("only %0d rollbacks kept flags of older lanes",
                                          informative));
    run_until_done(30000);
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
  endtask

  // errors of every kind under random traffic, and a reset in mid-rollback
  task automatic test_err_rand_mix();
    gen_weights_t w;
    longint rollback_seen;
    err_setup();
    setup_rand_mix();
    w = mix_weights(1'b1, 1'b0);
    clear_programs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      wb_prog_gen gen;
      gen = new(env.prog[t]);
      gen.gen_random(1500, w);
    end
    errs.res_err_permille = 4;
    errs.late_permille = 4;
    errs.cluster_err_per_10k = 4;
    reset_dut(8);
    run(15000);
    rollback_seen = errs.last_rollback_cycle[0];
    for (int c = 0; c < 5000 && errs.last_rollback_cycle[0] == rollback_seen; c++) @(posedge i_clk);
    env.check(errs.last_rollback_cycle[0] != rollback_seen, "no rollback to reset in the middle of");
    run($urandom_range(0, 3));
    reset_dut(3);
    run(15000);
    $display("result errors %0d, late reports %0d (%0d in window), cluster errors %0d",
             errs.n_res_err, errs.n_late, errs.n_late_window, errs.n_cluster_err);
    for (int t = 0; t < NUM_THREADS; t++) begin
      $display("thread %0d: retries %0d, rollbacks %0d, machine checks %0d", t, errs.retries[t],
               errs.rollbacks[t], errs.mchecks[t]);
      expect_retired(t, 5000);
      env.check(errs.rollbacks[t] >= 10, $sformatf("thread %0d only %0d rollbacks", t,
                                                  errs.rollbacks[t]));
    end
  endtask

  // single-bit flips, one per run segment with a reset before each. A replay runs the
  // campaign's stream up to flip number replay and judges that flip alone. A replay of a
  // stream drawn before the control-state sites existed passes their first index as sites,
  // which also leaves out the hang limit that those sites brought.
  task automatic test_flip_campaign(int replay = -1, int sites = NUM_FLIP_SITES);
    int flips;
    int site_id;
    int dom;
    int entry;
    int bit_idx;
    int fails_before;
    int asserts_before;
    int arch_fails;
    int corrected[];
    int checked[];
    int missed[];
    int good;
    bit any_mcheck;
    bit done;
    logic [31:0] synd;
    logic err;
    string first;
    if (!$value$plusargs("FLIPS=%d", flips)) flips = 20;
    if (replay >= 0) flips = replay + 1;
    corrected = new[NUM_FLIP_SITES];
    checked = new[NUM_FLIP_SITES];
    missed = new[NUM_FLIP_SITES];
    for (int s = 0; s < NUM_FLIP_SITES; s++) begin
      corrected[s] = 0;
      checked[s] = 0;
      missed[s] = 0;
    end
    for (int n = 0; n < flips; n++) begin
      err_setup();
      for (int t = 0; t < NUM_THREADS; t++) errs.mcheck_ok[t] = 1'b1;
      err_programs(220, err_weights());
      for (int t = 0; t < NUM_THREADS; t++) begin
        env.fe_enable[t] = 1'b1;
        env.fe_bubble_pct[t] = 10;
      end
      hang_reported = 1'b0;
      fails_before = env.n_fail;
      asserts_before = mon_assert_cycles;
      first = env.first_fail;
      env.n_printed = 25;
      reset_dut(4);
      // A cleared valid or ready bit of a scheduler entry is left to the head-hang flush,
      // whose reset limit is longer than a segment, so the limit is set as in the directed
      // flip tests.
      if (sites > SITE_ROB_STATUS) u_apb.write(12'h028, 32'd400, 4'b0011, err);
      run($urandom_range(20, 250));
      u_flip.flip_random(site_id, dom, entry, bit_idx, sites);
      run_until_done(4000);
      any_mcheck = 1'b0;
      done = 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        any_mcheck |= errs.ckstop[t];
        if (!errs.ckstop[t]) done &= env.refm[t].halted();
      end
      u_apb.read(12'h040, synd, err);

      // design assertions describe fault-free state, so a flip may trip them on its way
      // to a machine check; they are listed but the outcome is judged at the ports
      arch_fails = env.n_fail - fails_before - (mon_assert_cycles - asserts_before);
      if (replay >= 0 && n != replay) begin
        env.n_fail = fails_before;
        env.first_fail = first;
        continue;
      end
      if (replay >= 0)
        $display("flip %0d: %s domain %0d entry %0d bit %0d", n, flip_site(site_id).name, dom,
                 entry, bit_idx);
      if (arch_fails == 0 && done && !any_mcheck) corrected[site_id]++;
      else if (arch_fails == 0 && done && synd[0] && synd[5:2] == 4'(flip_site(site_id).src))
        checked[site_id]++;
      else begin
        missed[site_id]++;
        $display("MISS flip %0d: %s domain %0d entry %0d bit %0d, %0d check failures, finished %0d, machine check %0d, SYND %h (%s)",
                 n, flip_site(site_id).name, dom, entry, bit_idx, arch_fails, done, any_mcheck,
                 synd, (env.n_fail > fails_before) ? env.first_fail : "");
      end
      if (mon_assert_cycles > asserts_before)
        $display("flip %0d: %s domain %0d entry %0d bit %0d, design assertions in %0d cycles",
                 n, flip_site(site_id).name, dom, entry, bit_idx,
                 mon_assert_cycles - asserts_before);
      env.n_fail = fails_before;
      env.first_fail = first;
    end
    good = 0;
    for (int s = 0; s < NUM_FLIP_SITES; s++) begin
      good += corrected[s] + checked[s];
      if (corrected[s] + checked[s] + missed[s] > 0)
        $display("flips in %s: %0d corrected, %0d machine-checked, %0d missed",
                 flip_site(s).name, corrected[s], checked[s], missed[s]);
    end
    if (replay >= 0) begin
      env.check(good == 1, $sformatf("flip %0d of the campaign stream missed", replay));
      return;
    end
    $display("MEASURE T4 %.1f of %0d", 100.0 * real'(good) / real'(flips), flips);
    env.check(good * 100 >= flips * 99, $sformatf("T4: %0d of %0d flips ended correctly, below 99%%",
                                                  good, flips));
  endtask
