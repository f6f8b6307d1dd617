  // speculation after a backoff, caps against entry-free lanes, the issue hold beside an
  // ordering-violation walk, check-stop, and the syndrome index of each completion port

  // own cycle count, so that a sample and a flip made in one cycle carry the same number
  longint lim_cyc = 0;

  // kills and traps of each thread, the issue hold and the ordering-violation reports
  typedef struct {
    longint cycle;
    kill_t kill;
  } lim_kill_t;

  bit lim_armed;
  lim_kill_t lim_kills[NUM_THREADS][$];
  longint lim_traps[NUM_THREADS][$];
  longint lim_hold[$];
  longint lim_ordv[$];

  // check-stop: kills and traps of a thread after its machine-check kill
  bit lim_stopped[NUM_THREADS];
  longint lim_stop_cycle[NUM_THREADS];
  int lim_after_stop[NUM_THREADS];
  string lim_after_first[NUM_THREADS];

  // lanes without a scheduler entry renamed while the cap watch is open
  bit lim_cap_watch;
  int lim_cap_lanes;
  bit lim_cap_fill;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        lim_stopped[t] = 1'b0;
        lim_after_stop[t] = 0;
        lim_after_first[t] = "";
      end
    end else begin
      if (lim_armed) begin
        if (u_dut.iss_hold) lim_hold.push_back(lim_cyc);
        if (i_lsu_ordv_valid) lim_ordv.push_back(lim_cyc);
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (o_kill[t].valid) lim_kills[t].push_back('{cycle: lim_cyc, kill: o_kill[t]});
          if (o_trap_valid[t]) lim_traps[t].push_back(lim_cyc);
        end
      end

      for (int t = 0; t < NUM_THREADS; t++) begin
        if (lim_stopped[t] && (o_kill[t].valid || o_trap_valid[t])) begin
          if (lim_after_stop[t] == 0)
            lim_after_first[t] = $sformatf("cycle %0d (%0d after the machine check): kill %0d reason %0d refetch %0d pc %h, trap %0d",
                                           lim_cyc, lim_cyc - lim_stop_cycle[t], o_kill[t].valid,
                                           o_kill[t].reason, o_kill[t].refetch, o_kill[t].pc,
                                           o_trap_valid[t]);
          lim_after_stop[t]++;
        end
        if (!lim_stopped[t] && o_trap_valid[t] && o_trap[t].kind == TK_MCHECK) begin
          env.check(o_kill[t].valid && o_kill[t].reason == KR_MCHECK && !o_kill[t].refetch,
                    $sformatf("thread %0d machine check trap with kill %0d reason %0d refetch %0d",
                              t, o_kill[t].valid, o_kill[t].reason, o_kill[t].refetch));
          lim_stopped[t] = 1'b1;
          lim_stop_cycle[t] = lim_cyc;
        end
      end

      if (lim_cap_watch && i_lsu_fill_valid && i_lsu_fill.cmpl.tid == '0) lim_cap_fill = 1'b1;
      if (lim_cap_watch && !lim_cap_fill)
        for (int l = 0; l < RENAME_W; l++)
          if (o_dec_ready[0][l] && i_dec_valid[0][l] &&
              (i_dec_uop[0][l].cls == CL_NOP || (!FP_EN && uop_is_fp(i_dec_uop[0][l]))))
            lim_cap_lanes++;
    end
    lim_cyc++;
  end

  task automatic lim_clear();
    lim_hold.delete();
    lim_ordv.delete();
    for (int t = 0; t < NUM_THREADS; t++) begin
      lim_kills[t].delete();
      lim_traps[t].delete();
    end
  endtask

  // Thread 0 alone streams loads into both memory ports, one integer or FP dependent for
  // every three loads. REPLAY is 0x0102, and the fifth and ninth load packets miss, which
  // turns speculation off for 16 cycles from the cycle after the second miss report. The
  // trip cycle may be counted from the report or from the cycle after it, so the first and
  // last cycle of the off time are left out of both checks.
  task automatic test_spec_return();
    localparam int OFF_CYCLES = 16;
    localparam int AFTER_CYCLES = 300;
    wb_prog_gen gen;
    logic err;
    logic [31:0] replays;
    int top;
    longint first;
    longint second;
    longint trip;
    longint on_from;
    int fast_before;
    int uses_off;
    int fast_off;
    int uses_after;
    int fast_after;
    longint first_fast;
    if (!LOAD_SPEC_EN) begin
      env.fail("spec_return needs load-hit speculation");
      return;
    end
    clear_programs();
    gen = new(env.prog[0]);
    top = gen.here();
    for (int i = 0; i < 64; i++) begin
      gen.ld(1 + i % 8, 0, 512 + 8 * (i % 32));
      gen.ld(20, 0, 768 + 8 * (i % 16));
      gen.ld(21, 0, 896 + 8 * (i % 16));
      if (FP_EN) gen.fcvt(OP_FCVT_IF, i % 32, 1 + i % 8);
      else gen.alu(OP_ADD, 9 + i % 8, 1 + i % 8, 0);
    end
    gen.jump_to(top);
    for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    env.fe_bubble_pct[0] = 0;
    env.check_first_take = 1'b0;
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    env.mem.fill_min = 6;
    env.mem.fill_max = 6;
    reset_dut(8);
    u_apb.write(12'h024, 32'h0102, 4'b0011, err);
    u_apb.expect_read(12'h024, 32'h0102, 1'b0, "REPLAY");
    first = env.mem.loads + 5;
    second = env.mem.loads + 9;
    env.mem.nth_kind[first] = LSU_MISS;
    env.mem.nth_kind[second] = LSU_MISS;
    env.ld_use_cycle.delete();
    env.ld_use_delta.delete();
    env.ld_use_record = 1'b1;
    env.fe_enable[0] = 1'b1;
    run(100 + OFF_CYCLES + AFTER_CYCLES);
    env.ld_use_record = 1'b0;
    u_apb.read(12'h058, replays, err);
    if (!env.mem.nth_issue.exists(first) || !env.mem.nth_issue.exists(second)) begin
      env.fail("the fifth or ninth load packet never issued");
      return;
    end

    // first uses of load hits by the issue cycle of their load
    trip = env.mem.nth_issue[second] + LSU_RPT_LAT;
    on_from = trip + OFF_CYCLES + 2;
    fast_before = 0;
    uses_off = 0;
    fast_off = 0;
    uses_after = 0;
    fast_after = 0;
    first_fast = -1;
    foreach (env.ld_use_cycle[i]) begin
      automatic longint born = env.ld_use_cycle[i] - env.ld_use_delta[i];
      if (born <= trip) fast_before += (env.ld_use_delta[i] == LSU_RPT_LAT);
      else if (born >= trip + 2 && born <= trip + OFF_CYCLES) begin
        uses_off++;
        if (env.ld_use_delta[i] < LSU_RPT_LAT + 3) begin
          fast_off++;
          env.fail($sformatf("load of cycle %0d, issued while speculation is off, woke a dependent issued %0d cycles later",
                             born, env.ld_use_delta[i]));
        end
      end else if (born >= on_from && born < on_from + AFTER_CYCLES) begin
        uses_after++;
        if (env.ld_use_delta[i] == LSU_RPT_LAT) begin
          fast_after++;
          if (first_fast < 0) first_fast = born;
        end
      end
    end
    $display("MEASURE spec_return: misses issued in cycles %0d and %0d, off from %0d to %0d, CNT_REPLAY %0d",
             env.mem.nth_issue[first], env.mem.nth_issue[second], trip + 1, trip + OFF_CYCLES,
             replays);
    $display("MEASURE spec_return: first uses at +%0d before the trip %0d, during the off time %0d (%0d early), in the %0d cycles after it %0d of %0d, the first for a load of cycle %0d",
             LSU_RPT_LAT, fast_before, uses_off, fast_off, AFTER_CYCLES, fast_after, uses_after,
             first_fast);
    env.check(!err && replays >= 2, $sformatf("CNT_REPLAY %0d after two misses", replays));
    env.check(fast_before > 0, "no dependent issued four cycles after its load before the trip");
    env.check(uses_off > 0, "no load issued during the off time had a dependent");
    env.check(uses_after >= AFTER_CYCLES / 4,
              $sformatf("only %0d loads after the off time had a dependent", uses_after));
    env.check(fast_after > 0,
              $sformatf("none of the %0d dependents of loads issued in the %0d cycles after the off time issued four cycles after its load",
                        uses_after, AFTER_CYCLES));
  endtask

  // Thread 0 renames a load that misses and ten loads on its destination, and then, with a
  // scheduler cap of 2, micro-ops that take no entry: NOPs, or FP micro-ops in a build
  // without FP, which trap at the head.
  task automatic cap_segment(bit fp);
    wb_prog_gen gen;
    logic err;
    logic [31:0] caps;
    longint base;
    string tag;
    tag = fp ? "FP micro-ops without FP" : "NOPs";
    clear_programs();
    gen = new(env.prog[0]);
    gen.ld(1, 0, 512);
    for (int k = 0; k < 10; k++) gen.ld(2 + k % 8, 1, 8 * k);
    for (int k = 0; k < 40; k++) begin
      if (fp) gen.fp_op(1'b1);
      else gen.nop();
    end
    gen_epilogue(gen);
    for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = (t == 0);
    env.fe_bubble_pct[0] = 0;
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    env.mem.fill_min = 60;
    env.mem.fill_max = 60;
    env.mem.nth_kind.delete();
    env.mem.nth_kind[env.mem.loads + 1] = LSU_MISS;
    lim_cap_watch = 1'b0;
    lim_cap_lanes = 0;
    lim_cap_fill = 1'b0;
    hang_reported = 1'b0;
    reset_dut(8);
    u_apb.read(12'h010, caps, err);
    base = env.fe_taken_lanes[0];

    // the eleven loads are renamed, then the front end pauses for the cap write
    for (int i = 0; i < 200 && env.fe_taken_lanes[0] < base + 11; i++) @(negedge i_clk);
    env.fe_enable[0] = 1'b0;
    env.check(env.fe_taken_lanes[0] >= base + 11,
              $sformatf("%s: only %0d lanes renamed", tag, env.fe_taken_lanes[0] - base));
    u_apb.write(12'h010, {16'd0, 8'd2, caps[7:0]}, 4'b0011, err);
    u_apb.expect_read(12'h010, {16'd0, 8'd2, caps[7:0]}, 1'b0, "CAP_T0");
    lim_cap_watch = 1'b1;
    env.fe_enable[0] = 1'b1;
    for (int i = 0; i < 200 && !lim_cap_fill; i++) @(negedge i_clk);
    lim_cap_watch = 1'b0;
    $display("MEASURE cap_noentry: %s, %0d renamed with scheduler cap 2 before the fill", tag,
             lim_cap_lanes);
    env.check(lim_cap_fill, $sformatf("%s: the missed load was never filled", tag));
    env.check(lim_cap_lanes > 0,
              $sformatf("%s: none renamed while the ten dependent loads held their entries", tag));
    u_apb.write(12'h010, caps, 4'b0011, err);
    run_until_done(6000);
    expect_done(0);
    env.check(!hang_reported, $sformatf("%s: watchdog", tag));
    if (fp) env.check(env.refm[0].traps >= 40, $sformatf("%s: only %0d traps", tag, env.refm[0].traps));
  endtask

  task automatic test_cap_noentry();
    cap_segment(1'b0);
    if (!FP_EN) cap_segment(1'b1);
  endtask

  // Both threads wait on a head load that misses for 300 cycles, so both windows stay empty.
  // Behind it thread 0 runs a dependent chain of one-cycle micro-ops, one select a cycle,
  // and thread 1 a store whose address waits on a second miss, a younger load of the same
  // doubleword and enough independent work to fill its reorder-buffer cap, so that the
  // ordering violation walks about 23 rows. Thread 0 starts once thread 1 has filled its
  // rows. Its chain then fills the integer queues, and from there it renames one link a
  // row, so its reorder-buffer cap ends the chain about 60 cycles after its start.
  localparam int ORDV_T = NUM_THREADS - 1;
  localparam int ORDV_HEAD_FILL = 300;
  localparam int ORDV_STORE_FILL = 40;

  localparam int ORDV_LEAD = 30;

  vaddr_t ordv_load_pc;
  longint ordv_start;

  task automatic ordv_setup();
    wb_prog_gen gen;
    logic err;
    err_setup();
    clear_programs();
    gen = new(env.prog[0]);
    gen.ld(1, 0, 1024);
    for (int i = 0; i < 200; i++) gen.alu(OP_ADDI, 13, 13, -1, 1);
    gen_epilogue(gen);
    gen = new(env.prog[ORDV_T]);
    gen.ld(1, 0, 1024);
    gen.ld(2, 0, 1032);
    gen.alu(OP_AND, 20, 2, 0);
    gen.st(20, 21, 512);
    ordv_load_pc = env.prog[ORDV_T].base + 39'(4 * gen.here());
    gen.ld(5, 0, 512);
    for (int i = 0; i < 120; i++) gen.li(6 + i % 20, i);
    gen_epilogue(gen);
    for (int t = 0; t < NUM_THREADS; t++) begin
      env.fe_enable[t] = 1'b0;
      env.fe_bubble_pct[t] = 0;
    end
    env.check_first_take = 1'b0;
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    env.mem.addr_fill.delete();
    env.mem.addr_fill[{1'b0, 64'd1024}] = ORDV_HEAD_FILL;
    env.mem.addr_fill[{1'b1, 64'd1024}] = ORDV_HEAD_FILL;
    env.mem.addr_fill[{1'b1, 64'd1032}] = ORDV_STORE_FILL;
    hang_reported = 1'b0;
    env.n_printed = 0;
    reset_dut(8);
    u_apb.write(12'h010, {16'd0, 8'd96, 8'd88}, 4'b0011, err);
    u_apb.write(12'h014, {16'd0, 8'd96, 8'd100}, 4'b0011, err);
    lim_clear();
    lim_armed = 1'b1;
    ordv_start = lim_cyc;

    // thread 1 fills its rows first, so that thread 0's chain still runs at the report
    env.fe_enable[ORDV_T] = 1'b1;
    run(ORDV_LEAD);
    env.fe_enable[0] = 1'b1;
  endtask

  // the thread 0 entry selected in this cycle: of the waiting chain links, the youngest with
  // its sources ready
  function automatic bit ordv_pick(output int q, output int e);
    bit found;
    seq_t best;
    found = 1'b0;
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < IQ_INT_DEPTH; i++) begin
        automatic iq_int_sched_t s = u_flip.iq_sched[k][i];
        automatic bit ready = 1'b1;
        for (int src = 0; src < INT_SRC_MAX; src++)
          ready &= !s.src_valid[src] || u_flip.iq_ready[k][i][src];
        if (u_flip.iq_valid[k][i] && s.tid == '0 && ready && (!found || seq_older(best, s.seq)))
        begin
          found = 1'b1;
          best = s.seq;
          q = k;
          e = i;
        end
      end
    end
    return found;
  endfunction

  // One run: no flip when offset is out of range, else a flip of the payload parity bit of
  // the entry selected offset cycles from the ordering-violation report. Returns the report
  // cycle counted from the start of the run.
  localparam int ORDV_NO_FLIP = 1000;

  task automatic ordv_segment(int offset, longint report_at, output longint report);
    string name[$];
    int bit_idx[$];
    int parity;
    int q;
    int e;
    longint start;
    longint flip;
    longint fail;
    longint hold_last;
    int order;
    longint flush[NUM_THREADS];
    longint refetch[NUM_THREADS];
    logic [31:0] synd;
    logic err;
    string tag;
    tag = (offset == ORDV_NO_FLIP) ? "no flip" : $sformatf("flip at report %0s%0d",
                                                            (offset < 0) ? "" : "+", offset);
    ordv_setup();
    start = ordv_start;
    flip = -1;
    if (offset != ORDV_NO_FLIP) begin
      u_flip.int_fields(name, bit_idx);
      parity = -1;
      foreach (name[k]) if (name[k] == "parity") parity = bit_idx[k];
      while (lim_cyc - start < report_at + offset) @(negedge i_clk);
      if (ordv_pick(q, e)) begin
        u_flip.flip_iq(q, e, parity);
        flip = lim_cyc;
      end
      env.check(flip >= 0, $sformatf("%s: no thread 0 entry in select", tag));
    end
    run_until_done(4000);
    lim_armed = 1'b0;

    report = (lim_ordv.size() > 0) ? lim_ordv[0] - start : -1;
    fail = -1;
    hold_last = -1;
    foreach (lim_hold[i]) if (fail < 0 && lim_hold[i] > flip) fail = lim_hold[i] - 1;
    if (fail >= 0) begin
      longint hold_first = fail + 1;
      hold_last = run_last(lim_hold, hold_first);
    end
    order = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush[t] = -1;
      refetch[t] = -1;
      foreach (lim_kills[t][i]) begin
        automatic lim_kill_t k = lim_kills[t][i];
        order += (k.kill.reason == KR_ORDER);
        if (k.kill.reason == KR_ORDER)
          env.check(t == ORDV_T && k.kill.refetch && k.kill.pc == ordv_load_pc,
                    $sformatf("%s: thread %0d ordering kill seq %0d refetch %0d pc %h, load at %h",
                              tag, t, k.kill.seq, k.kill.refetch, k.kill.pc, ordv_load_pc));
        if (fail >= 0 && k.cycle > fail && k.kill.reason == KR_ROLLBACK) begin
          if (flush[t] < 0) begin
            flush[t] = k.cycle;
            env.check(k.kill.seq == '0, $sformatf("%s: thread %0d rollback kill at seq %0d, head at seq 0",
                                                  tag, t, k.kill.seq));
          end
          if (k.kill.refetch && refetch[t] < 0) refetch[t] = k.cycle;
        end
      end
      env.check(lim_traps[t].size() == 0, $sformatf("%s: thread %0d trapped", tag, t));
      expect_done(t);
    end
    env.check(!hang_reported, $sformatf("%s: watchdog", tag));
    $display("MEASURE flip_iq_ordv %s: report %0d, flip %0d, failed check %0d, hold to %0d, flush kills %0d %0d, refetch kills %0d %0d, order kills %0d",
             tag, report, (flip < 0) ? -1 : flip - start, (fail < 0) ? -1 : fail - start,
             (hold_last < 0) ? -1 : hold_last - start, (flush[0] < 0) ? -1 : flush[0] - start,
             (flush[ORDV_T] < 0) ? -1 : flush[ORDV_T] - start, (refetch[0] < 0) ? -1 : refetch[0] - start,
             (refetch[ORDV_T] < 0) ? -1 : refetch[ORDV_T] - start, order);
    env.check(report >= 0, $sformatf("%s: no ordering violation reported", tag));
    if (offset == ORDV_NO_FLIP) begin
      env.check(lim_hold.size() == 0, $sformatf("%s: issue hold without a flip", tag));
      expect_cnt(12'h050, "CNT_CE", 0);
      return;
    end
    env.check(report == report_at,
              $sformatf("%s: ordering violation reported in cycle %0d, %0d without the flip", tag,
                        report, report_at));

    // the hold ends once both threads have had their flush at the head
    env.check(fail >= 0, $sformatf("%s: the issue hold never rose", tag));
    for (int t = 0; t < NUM_THREADS; t++)
      env.check(flush[t] >= 0 && refetch[t] >= flush[t],
                $sformatf("%s: thread %0d flush kill in cycle %0d, refetch in %0d", tag, t,
                          flush[t], refetch[t]));
    env.check(hold_last <= flush[0] || hold_last <= flush[ORDV_T],
              $sformatf("%s: hold still on in cycle %0d, flush kills in %0d and %0d", tag,
                        hold_last, flush[0], flush[ORDV_T]));
    u_apb.read(12'h040, synd, err);
    env.check(!err && synd[0] && synd[5:2] == 4'(ES_IQ_PAYLOAD) && !synd[15] && !synd[16],
              $sformatf("%s: SYND %h, expected a corrected ES_IQ_PAYLOAD without a thread", tag,
                        synd));
    expect_cnt(12'h050, "CNT_CE", 1);
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  task automatic test_flip_iq_ordv();
    longint report_at;
    longint report;
    if (NUM_THREADS < 2) begin
      env.note("flip_iq_ordv needs two threads, nothing to check in this build");
      env.pass();
      return;
    end
    ordv_segment(ORDV_NO_FLIP, 0, report_at);
    if (report_at < 0) return;
    for (int offset = -2; offset <= 4; offset++) ordv_segment(offset, report_at, report);
  endtask

  // HANG is 1 while every thread streams loads that hit, so each thread hangs, is flushed at
  // its head, hangs again at the refetched head and is check-stopped
  task automatic test_ckstop_quiet();
    wb_prog_gen gen;
    logic err;
    logic [31:0] synd;
    int top;
    bit all;
    err_setup();
    clear_programs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      top = gen.here();
      for (int i = 0; i < 64; i++) begin
        gen.ld(1 + i % 8, 0, 512 + 8 * (i % 32));
        gen.alu(OP_ADD, 9 + i % 8, 1 + i % 8, 9 + i % 8);
      end
      gen.jump_to(top);
      env.fe_bubble_pct[t] = 0;
      errs.mcheck_ok[t] = 1'b1;
    end
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    // Every thread retires before the limit drops, so that its machine check has a PC to
    // name. A steady stream retires in every cycle, so the front end pauses while HANG is
    // written, and the first micro-op after the pause waits at the head.
    reset_dut(8);
    run(100);
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_retired(t, 20);
      env.fe_enable[t] = 1'b0;
    end
    run(40);
    u_apb.write(REG_HANG, 32'd1, 4'b0011, err);
    u_apb.expect_read(REG_HANG, 32'd1, 1'b0, "HANG");
    for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b1;
    all = 1'b0;
    for (int i = 0; i < 3000 && !all; i++) begin
      @(negedge i_clk);
      all = 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) all &= lim_stopped[t];
    end
    run(400);
    for (int t = 0; t < NUM_THREADS; t++) begin
      $display("MEASURE ckstop_quiet: thread %0d machine check in cycle %0d, %0d kills or traps after it%s%s",
               t, lim_stopped[t] ? lim_stop_cycle[t] : -1, lim_after_stop[t],
               (lim_after_stop[t] > 0) ? ", the first in " : "", lim_after_first[t]);
      env.check(lim_stopped[t], $sformatf("thread %0d never check-stopped with HANG 1", t));
      env.check(lim_after_stop[t] == 0,
                $sformatf("thread %0d kill or trap after its machine-check kill, %s", t,
                          lim_after_first[t]));
      env.check(o_rt_ckstop[t], $sformatf("thread %0d o_rt_ckstop low at the end", t));
    end
    u_apb.read(12'h040, synd, err);
    env.check(!err && synd[0] && synd[5:2] == 4'(ES_HANG) && synd[16],
              $sformatf("SYND %h, expected a machine check ES_HANG", synd));
    expect_cnt(12'h05C, "CNT_MCHECK", NUM_THREADS);
  endtask

  // one late result error on each completion port in turn, each naming a retired load of
  // thread 0 inside its window, with SYND read and cleared after each
  task automatic test_err_synd_ports();
    localparam int MARGIN = 6;
    wb_prog_gen gen;
    logic err;
    logic [31:0] synd;
    int ports;
    int pick;
    int id;
    int rollbacks_before;
    err_setup();
    clear_programs();
    gen = new(env.prog[0]);
    for (int i = 0; i < 8000; i++) begin
      if (i % 4 == 0) gen.ld(1 + i % 29, 0, 512 + 8 * (i % 64));
      else gen.li(1 + i % 29, i);
    end
    gen_epilogue(gen);
    for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = (t == 0);
    env.fe_bubble_pct[0] = 0;
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    ports = FP_EN ? NUM_PORTS : P_FP0;
    reset_dut(8);
    run(200);
    for (int p = 0; p < ports; p++) begin
      // the front end pauses, and the report waits for a cycle with no issue and no
      // completion due on its port
      env.fe_enable[0] = 1'b0;
      pick = -1;
      for (int i = 0; i < 40 && pick < 0; i++) begin
        @(negedge i_clk);
        if (o_iss_valid != '0 || u_cluster.pending[p].size() > 0) continue;
        foreach (errs.history[0][j]) begin
          automatic retired_uop_t u = errs.history[0][j];
          if (env.prog[0].fetch(u.pc).uop[0].cls == CL_LOAD && errs.unhardened(0, u.seq) &&
              u.retire_cycle + HARDEN_DELAY >= cyc + MARGIN)
            pick = j;
        end
      end
      if (pick < 0) begin
        env.fail($sformatf("port %0d: no retired load with %0d cycles of its window left", p,
                           MARGIN));
        env.fe_enable[0] = 1'b1;
        run(100);
        continue;
      end
      rollbacks_before = errs.rollbacks[0];
      errs.late_port = p;
      id = errs.late_at(0, errs.history[0][pick], cyc + 2);
      wait_sent(id, 20);
      for (int i = 0; i < 8 && errs.rollbacks[0] == rollbacks_before; i++) @(negedge i_clk);
      errs.late_port = -1;
      env.check(errs.rollbacks[0] == rollbacks_before + 1 && errs.last_rollback_seq[0] == errs.late[id].seq,
                $sformatf("port %0d: %0d rollbacks to seq %0d, report on seq %0d", p,
                          errs.rollbacks[0] - rollbacks_before, errs.last_rollback_seq[0],
                          errs.late[id].seq));
      u_apb.read(12'h040, synd, err);
      $display("MEASURE err_synd_ports: port %0d, seq %0d retired in cycle %0d, report in cycle %0d, SYND %h, index %0d",
               p, errs.late[id].seq, errs.late[id].retire_cycle, errs.late[id].present, synd,
               synd[13:6]);
      env.check(!err && synd[0] && !synd[1] && synd[5:2] == 4'(ES_RESULT) && synd[13:6] == 8'(p) &&
                synd[15] && !synd[14] && !synd[16],
                $sformatf("port %0d: SYND %h (index %0d), expected valid, ES_RESULT, index %0d, thread 0 known, corrected",
                          p, synd, synd[13:6], p));
      u_apb.write(12'h044, 32'd1, 4'b0001, err);
      u_apb.expect_read(12'h040, 32'h0, 1'b0, "SYND after the clear");
      env.fe_enable[0] = 1'b1;
      run(100);
    end
    run_until_done(20000);
    expect_done(0);
    expect_cnt(12'h054, "CNT_ROLLBACK", ports);
    expect_cnt(12'h050, "CNT_CE", ports);
  endtask
