  // machine check beside a rollback start, and the issue hold behind a running rollback

  // Longest issue hold behind a running rollback, from the failing check in cycle c. The
  // hold runs from c + 1. A rollback already running from H + 1 sends no new kill, so the
  // hold lasts at most until its refetch kill. That rollback starts no later than c + 2, and
  // the payload error's own rollback of the other thread starts in c + 3, which is the last
  // start. The walk ends within 12 cycles of its last start, o_rb_done follows one cycle
  // later and the refetch kill one more, so the hold ends by c + 17.
  localparam int HOLD_BOUND = 17;

  // own cycle count, equal to the scoreboard's at every sample
  longint corner_cyc = 0;

  // issue, hold and kill cycles while a hold case is armed
  bit hold_armed;
  longint hold_issue[$];
  longint hold_high[$];
  longint hold_report[NUM_THREADS];
  longint hold_start[NUM_THREADS];
  longint hold_refetch[NUM_THREADS];
  longint hold_kills[NUM_THREADS][$];
  seq_t hold_report_seq;

  always @(posedge i_clk) begin
    if (i_rst_n && hold_armed) begin
      if (o_iss_valid != '0) hold_issue.push_back(corner_cyc);
      if (u_dut.iss_hold) hold_high.push_back(corner_cyc);
      for (int p = 0; p < NUM_PORTS; p++)
        if (i_cmpl_valid[p] && i_cmpl[p].res_err && i_cmpl[p].seq == hold_report_seq &&
            hold_report[int'(i_cmpl[p].tid)] < 0)
          hold_report[int'(i_cmpl[p].tid)] = corner_cyc;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (o_rt_rollback[t] && hold_start[t] < 0) hold_start[t] = corner_cyc;
        if (o_kill[t].valid) hold_kills[t].push_back(corner_cyc);
        if (o_kill[t].valid && o_kill[t].reason == KR_ROLLBACK && o_kill[t].refetch &&
            hold_refetch[t] < 0)
          hold_refetch[t] = corner_cyc;
      end
    end
    corner_cyc++;
  end

  // rollback thread's program: destinations on every micro-op, and with FP an FP add in every
  // four with its flags cleared now and then, so the restored flags change
  task automatic window_programs();
    wb_prog_gen gen;
    clear_programs();
    gen = new(env.prog[0]);
    for (int i = 0; i < 1500; i++) begin
      if (FP_EN && i % 20 == 19) gen.fsflags(0);
      else if (FP_EN && i % 4 == 3) gen.fop(CL_FMA, OP_FADD, 1 + i % 24, 24 + i % 8, 25 + i % 6);
      else if (i[0]) gen.li(1 + i % 29, i);
      else gen.alu(OP_ADDI, 1 + i % 29, 0, -1, i);
    end
    gen_epilogue(gen);
    env.fe_bubble_pct[0] = 0;
    if (NUM_THREADS > 1) dense_program(1, 1200);
    for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b1;
  endtask

  // A report inside its window rolls thread 0 back, and a report naming a hardened micro-op of
  // thread check_tid raises a machine check, offset cycles later, so that the machine-check
  // kill lands offset cycles after the rollback start.
  task automatic window_segment(int check_tid, int offset);
    int rollback_id;
    int check_id;
    int pick;
    longint report;
    longint start;
    longint mcheck;
    longint other_before;
    logic [31:0] synd;
    logic err;
    string tag;
    tag = $sformatf("machine check of thread %0d at rollback start + %0d", check_tid, offset);
    err_setup();
    window_programs();
    errs.mcheck_ok[check_tid] = 1'b1;
    reset_dut(8);
    run(150);

    // lane 0 of the next group of thread 0, six cycles after its retire, so older
    // micro-ops stay in the window
    rollback_id = errs.arm_late(0, 6);
    for (int i = 0; i < 100 && errs.late[rollback_id].state == LATE_ARMED; i++) @(posedge i_clk);
    if (errs.late[rollback_id].state == LATE_ARMED) begin
      env.fail($sformatf("%s: thread 0 retired no group", tag));
      return;
    end
    report = errs.late[rollback_id].present;
    pick = -1;
    foreach (errs.history[check_tid][j])
      if (errs.history[check_tid][j].retire_cycle + 3 * HARDEN_DELAY < cyc) pick = j;
    if (pick < 0) begin
      env.fail($sformatf("%s: no hardened micro-op to name", tag));
      return;
    end
    check_id = errs.late_at(check_tid, errs.history[check_tid][pick], report + offset);
    wait_sent(rollback_id, 40);
    wait_sent(check_id, 40);
    env.check(errs.late[check_id].present - errs.late[rollback_id].present == offset,
              $sformatf("%s: reports presented in cycles %0d and %0d", tag,
                        errs.late[rollback_id].present, errs.late[check_id].present));
    for (int i = 0; i < 20 && !errs.ckstop[check_tid]; i++) @(posedge i_clk);
    other_before = env.retired[NUM_THREADS-1];
    start = errs.last_rollback_cycle[0];
    mcheck = errs.ckstop[check_tid] ? errs.ckstop_cycle[check_tid] : -1;
    $display("%s: reports in cycles %0d and %0d, rollback start %0d, machine check %0d",
             tag, errs.late[rollback_id].present, errs.late[check_id].present, start, mcheck);

    // both kills two cycles after their reports
    env.check(mcheck == errs.late[check_id].present + 2,
              $sformatf("%s: machine check in cycle %0d, report in cycle %0d", tag, mcheck,
                        errs.late[check_id].present));
    if (check_tid != 0 || offset > 0)
      env.check(start == report + 2,
                $sformatf("%s: rollback start in cycle %0d, report in cycle %0d", tag, start,
                          report));
    run_until_done(8000);
    env.check(!hang_reported, $sformatf("%s: watchdog", tag));
    for (int t = 0; t < NUM_THREADS; t++)
      env.check(errs.mchecks[t] == ((t == check_tid) ? 1 : 0),
                $sformatf("%s: %0d machine checks of thread %0d", tag, errs.mchecks[t], t));

    if (check_tid != 0) begin
      // the rollback of thread 0 completes beside the check-stop of thread 1
      env.check(errs.last_refetch_cycle[0] > start,
                $sformatf("%s: no refetch after the rollback of thread 0", tag));
      expect_done(0);
    end else begin
      // the check-stop abandons the rollback, and the other thread runs on
      env.check(errs.last_refetch_cycle[0] < mcheck,
                $sformatf("%s: refetch of thread 0 in cycle %0d after its check-stop", tag,
                          errs.last_refetch_cycle[0]));

      // A rollback that started before the check-stop has undone its retires, so o_fflags keeps
      // the flags as of its target, which the model restored at the start. Without a rollback
      // the model keeps the flags of every retire.
      if (offset > 0)
        env.check(start >= 0 && start < mcheck,
                  $sformatf("%s: rollback start in cycle %0d, check-stop in %0d", tag, start,
                            mcheck));
      if (!env.lost_sync[0])
        env.check(o_fflags[0] == env.refm[0].fflags,
                  $sformatf("%s: o_fflags of thread 0 in check-stop %b, expected %b (rollback to seq %0d)",
                            tag, o_fflags[0], env.refm[0].fflags, errs.last_rollback_seq[0]));
      if (NUM_THREADS > 1) begin
        env.check(env.retired[NUM_THREADS-1] > other_before,
                  $sformatf("%s: thread 1 retired nothing after the machine check", tag));
        expect_done(NUM_THREADS - 1);
      end
    end

    u_apb.read(12'h040, synd, err);
    env.check(!err && synd[0] && synd[5:2] == 4'(ES_UNKNOWN_TAG) && synd[15] &&
              synd[14] == 1'(check_tid) && synd[16],
              $sformatf("%s: SYND %h, expected a machine check ES_UNKNOWN_TAG of thread %0d",
                        tag, synd, check_tid));
    expect_cnt(12'h05C, "CNT_MCHECK", 1);
    if (offset > 0) expect_cnt(12'h050, "CNT_CE", 2);
    if (check_tid != 0 || offset > 0) expect_cnt(12'h054, "CNT_ROLLBACK", 1);
  endtask

  task automatic test_err_mcheck_window();
    for (int t = NUM_THREADS - 1; t >= 0; t--)
      for (int offset = 0; offset <= 2; offset++) window_segment(t, offset);
  endtask

  // dst retires of thread t from the group retired in cycle r up to the report
  function automatic int window_count(int t, longint r, longint present);
    int n;
    n = 0;
    foreach (errs.history[t][i])
      if (errs.history[t][i].dst_valid && errs.history[t][i].retire_cycle >= r &&
          errs.history[t][i].retire_cycle < present)
        n++;
    return n;
  endfunction

  // lane 0 of the last group of thread t, when it and the seven groups before it each retired
  // four micro-ops with a destination in consecutive cycles
  function automatic int full_group(int t);
    int last;
    int first;
    longint r;
    last = errs.history[t].size() - 1;
    if (last < 32) return -1;
    r = errs.history[t][last].retire_cycle;
    for (int g = 0; g < 8; g++) begin
      first = last - 4 * g - 3;
      if (errs.history[t][first].retire_cycle != r - g ||
          errs.history[t][first-1].retire_cycle == r - g)
        return -1;
      for (int l = 0; l < 4; l++)
        if (errs.history[t][first+l].retire_cycle != r - g || !errs.history[t][first+l].dst_valid)
          return -1;
    end
    return last - 3;
  endfunction

  // first cycle of the run of cycles in list that holds the cycle, or -1
  function automatic longint run_first(ref longint list[$], longint at);
    longint first;
    first = -1;
    foreach (list[i]) begin
      if (i == 0 || list[i] != list[i-1] + 1) first = list[i];
      if (list[i] == at) return first;
    end
    return -1;
  endfunction

  function automatic longint run_last(ref longint list[$], longint at);
    longint first;
    first = run_first(list, at);
    if (first < 0) return -1;
    while (1) begin
      bit next;
      next = 1'b0;
      foreach (list[i]) next |= list[i] == first + 1;
      if (!next) return first;
      first++;
    end
  endfunction

  // The last thread fills its window with 48 destinations at four retires a cycle, and a report
  // names the oldest of them, so its rollback runs from H + 1. Thread 0 (the same thread in
  // one-thread builds) gets payload parity errors in the entries it selects from the cycle
  // before the report, so the first check fails in the report cycle and the rollback starts
  // before the error is classified. Returns the window, the hold and the failing check cycle
  // relative to the report, or a negative hold when the attempt could not be measured.
  task automatic hold_attempt(int enable_lead, output int window, output int hold,
                              output int check_offset);
    localparam int RT = NUM_THREADS - 1;
    wb_prog_gen gen;
    int pick;
    int id;
    int flipped;
    longint present;
    longint first_issue;
    longint fail_cycle;
    longint hold_first;
    longint hold_last;
    longint own_kill;
    retired_uop_t named;
    hold = -1;
    window = 0;
    check_offset = 0;
    err_setup();
    clear_programs();
    gen = new(env.prog[RT]);
    gen.gen_independent(4096, 1);
    env.fe_bubble_pct[RT] = 0;
    env.fe_enable[RT] = 1'b1;
    if (NUM_THREADS > 1) begin
      gen = new(env.prog[0]);
      gen.gen_independent(4096, 2);
      env.fe_bubble_pct[0] = 0;
      env.fe_enable[0] = 1'b0;
    end
    reset_dut(8);
    run(500);

    pick = -1;
    for (int c = 0; c < 2000 && pick < 0; c++) begin
      @(posedge i_clk);
      pick = full_group(RT);
    end
    if (pick < 0) begin
      env.note("no steady run of full retire groups");
      return;
    end
    named = errs.history[RT][pick];
    present = named.retire_cycle + HARDEN_DELAY;
    id = errs.late_at(RT, named, present);
    hold_issue.delete();
    hold_high.delete();
    for (int t = 0; t < NUM_THREADS; t++) begin
      hold_report[t] = -1;
      hold_start[t] = -1;
      hold_refetch[t] = -1;
      hold_kills[t].delete();
    end
    hold_report_seq = named.seq;
    hold_armed = 1'b1;

    // thread 0 starts a few cycles ahead, so that it has entries in the cycle before the report
    // and its first retire comes after it. It renames in bursts, so the first cycle from there
    // with entries of thread 0 takes the flip.
    if (NUM_THREADS > 1) begin
      while (cyc < present - enable_lead) @(negedge i_clk);
      env.fe_enable[0] = 1'b1;
    end
    while (cyc < present - 1) @(negedge i_clk);
    flipped = 0;
    for (int i = 0; i < 4 && flipped == 0; i++) begin
      if (i > 0) @(negedge i_clk);
      nrh_flip_int(0, -1, flipped);
    end

    // the retire history up to the report, before the rollback rewinds it
    if (cyc <= present + 1) begin
      while (cyc < present + 1) @(negedge i_clk);
      window = window_count(RT, named.retire_cycle, present);
    end
    run(60);
    hold_armed = 1'b0;

    env.check(hold_report[RT] == present,
              $sformatf("report presented in cycle %0d, scheduled for %0d", hold_report[RT],
                        present));
    env.check(hold_start[RT] == present + 2,
              $sformatf("thread %0d rollback start in cycle %0d, report in %0d", RT,
                        hold_start[RT], present));
    env.check(hold_refetch[RT] > 0 && hold_refetch[RT] - hold_start[RT] <= 15,
              $sformatf("thread %0d refetch in cycle %0d, rollback start in %0d", RT,
                        hold_refetch[RT], hold_start[RT]));
    if (flipped == 0 || hold_high.size() == 0) begin
      env.note($sformatf("%0d entries of thread 0 flipped, no hold", flipped));
      return;
    end

    // the hold rises the cycle after the failing check
    hold_first = run_first(hold_high, hold_high[0]);
    hold_last = run_last(hold_high, hold_high[0]);
    fail_cycle = hold_first - 1;
    check_offset = int'(fail_cycle - present);

    // The hold signal gives the length. A thread rolled back from H + 1 holds no row once the
    // rollback has freed them, so the release may come before that rollback's refetch kill,
    // but never after it. Thread 0 still holds rows, so with two threads the hold must last
    // until its first kill after the classification of the failure in c + 2.
    hold = int'(hold_last - hold_first + 1);
    first_issue = -1;
    foreach (hold_issue[i])
      if (hold_issue[i] > fail_cycle + 1 && first_issue < 0) first_issue = hold_issue[i];
    own_kill = -1;
    foreach (hold_kills[0][i])
      if (hold_kills[0][i] > fail_cycle + 2 && own_kill < 0) own_kill = hold_kills[0][i];
    if (check_offset >= 0) begin
      env.check(hold_last <= hold_refetch[RT],
                $sformatf("hold ended in cycle %0d, after the refetch kill in %0d", hold_last,
                          hold_refetch[RT]));
      if (NUM_THREADS > 1)
        env.check(own_kill > 0 && hold_last >= own_kill,
                  $sformatf("hold ended in cycle %0d, thread 0 killed in %0d", hold_last,
                            own_kill));

      // packets selected under the hold load invalid, and the first select after it leaves
      // two cycles later
      env.check(first_issue < 0 || first_issue >= hold_last + 3,
                $sformatf("packet in cycle %0d, hold released at the end of %0d", first_issue,
                          hold_last));
    end
    $display("hold attempt: window %0d, report %0d, check failed %0d, rollback start %0d, refetch %0d, thread 0 kill %0d, hold %0d to %0d (%0d cycles), first packet after it %0d",
             window, present, fail_cycle, hold_start[RT], hold_refetch[RT], own_kill,
             hold_first, hold_last, hold, first_issue);
    if (check_offset >= 0)
      env.check(hold <= HOLD_BOUND, $sformatf("hold of %0d cycles, derived bound %0d", hold,
                                              HOLD_BOUND));

    run(600);
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 400);
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  task automatic test_err_hold_rollback();
    int leads[6] = '{6, 7, 5, 8, 4, 6};
    int window;
    int hold;
    int offset;
    int best_hold;
    int best_window;
    best_hold = -1;
    best_window = 0;
    foreach (leads[n]) begin
      hold_attempt(leads[n], window, hold, offset);
      if (hold < 0) continue;
      if (offset == 0 && window >= best_window) begin
        best_window = window;
        best_hold = hold;
      end
      if (offset == 0 && window == SHADOW_DEPTH) break;
    end
    if (best_hold >= 0)
      $display("MEASURE HOLD %0d cycles with a window of %0d, derived bound %0d", best_hold,
               best_window, HOLD_BOUND);
    env.check(best_hold >= 0, "no attempt failed its check in the report cycle");
  endtask
