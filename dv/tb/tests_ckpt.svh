  // checkpoint fallback, map rebuild and stale resolution tests

  int ckpt_flips;
  int ckpt_bad_reads;
  int ckpt_fallbacks;
  int ckpt_walk_steps;
  int ckpt_pend_row = -1;

  // the bad restores, the walks that replace them and their rows, counted to the end of a test
  always @(negedge i_clk) begin
    if (i_rst_n) begin
      if (u_dut.u_rat.o_ckpt_bad) ckpt_bad_reads++;
      if (u_dut.u_recover.fallback[0]) ckpt_fallbacks++;
      if (u_dut.walk_valid && u_dut.walk_tid == '0 && u_dut.u_recover.released_r[0])
        ckpt_walk_steps++;
    end
  end

  // one bit of every checkpoint that thread 0 saves is inverted in the cycle after the save
  task automatic ckpt_deposit(int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(negedge i_clk);
      if (ckpt_pend_row >= 0) begin
        u_flip.flip_ckpt(ckpt_pend_row,
                         $urandom_range(0, NUM_DOMAINS * ARCH_REGS * (PTAG_W + 1) - 1));
        ckpt_flips++;
        ckpt_pend_row = -1;
      end
      if (u_dut.u_rat.o_ckpt_alloc && u_dut.u_rat.o_ckpt_alloc_tid == '0)
        ckpt_pend_row = int'(u_dut.u_rat.o_ckpt_alloc_id);
    end
  endtask

  // the log names a corrected checkpoint error of thread 0, one count per bad read
  task automatic expect_ckpt_log();
    logic [31:0] synd;
    logic err;
    u_apb.read(12'h040, synd, err);
    env.check(!err && synd[0] && synd[5:2] == 4'(ES_CKPT) && synd[15] && synd[14] == 1'b0 &&
              !synd[16], $sformatf("SYND %h, expected a corrected checkpoint error of thread 0",
                                   synd));
    expect_cnt(12'h050, "CNT_CE", ckpt_bad_reads);
    expect_cnt(12'h054, "CNT_ROLLBACK", 0);
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  // bad checkpoints under mispredicts on thread 0 while thread 1 renames: every mispredict
  // that reads one walks the reorder buffer instead, and both threads stay correct
  task automatic test_err_ckpt_walk();
    wb_prog_gen gen;
    gen_weights_t w;
    longint other_before;
    err_setup();
    ckpt_flips = 0;
    ckpt_bad_reads = 0;
    ckpt_fallbacks = 0;
    ckpt_walk_steps = 0;
    clear_programs();
    w = mix_weights(1'b0, 1'b0);
    w.br = 30;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.gen_random(600, w);
      env.fe_bubble_pct[t] = 10;
    end
    env.fe_taken_pct = 50;
    reset_dut(8);
    ckpt_bad_reads = 0;
    ckpt_fallbacks = 0;
    ckpt_walk_steps = 0;
    run(200);
    other_before = env.retired[NUM_THREADS-1];
    ckpt_deposit(8000);
    run(200);
    $display("checkpoint flips %0d, bad reads %0d, walks instead %0d, walk steps %0d, mispredicts %0d",
             ckpt_flips, ckpt_bad_reads, ckpt_fallbacks, ckpt_walk_steps, env.mispredicts);
    env.check(ckpt_fallbacks >= 20, $sformatf("only %0d walks after a bad checkpoint",
                                              ckpt_fallbacks));
    env.check(ckpt_walk_steps >= ckpt_fallbacks, $sformatf(
              "%0d walk steps for %0d walks after a bad checkpoint", ckpt_walk_steps,
              ckpt_fallbacks));
    expect_retired(0, 3000);
    if (NUM_THREADS > 1)
      env.check(env.retired[1] - other_before >= 3000, $sformatf(
                "thread 1 retired %0d micro-ops while thread 0 walked",
                env.retired[1] - other_before));
    expect_ckpt_log();
  endtask

  // more branches than checkpoints behind a divide whose result fails, so the head flush of
  // the retry and the walks of the oldest branches meet with every checkpoint taken and bad
  task automatic test_err_ckpt_walk_flush();
    wb_prog_gen gen;
    gen_weights_t w;
    int start;
    int div_idx;
    vaddr_t div_pc;
    longint deadline;
    err_setup();
    ckpt_flips = 0;
    ckpt_bad_reads = 0;
    ckpt_fallbacks = 0;
    ckpt_walk_steps = 0;
    clear_programs();
    gen = new(env.prog[0]);
    start = gen.here();
    gen.li(10, 100000);
    gen.li(11, 3);
    div_idx = gen.here();
    gen.div(12, 10, 11);
    for (int k = 0; k < NUM_CKPT + 4; k++) begin
      gen.br((k % 3 == 0) ? OP_BNE : OP_BEQ, 12, 0, 2, HINT_NOT_TAKEN);
      gen.alu(OP_ADDI, 13 + k % 8, 12, -1, k);
      gen.alu(OP_ADD, 21 + k % 4, 12, 13 + k % 8);
    end
    gen.jump_to(start);
    if (NUM_THREADS > 1) begin
      w = mix_weights(1'b0, 1'b0);
      w.br = 4;
      gen = new(env.prog[1]);
      gen.gen_random(300, w);
      env.fe_bubble_pct[1] = 30;
    end
    env.div_min = 60;
    env.div_max = 100;
    div_pc = env.prog[0].base + 39'(4 * div_idx);
    reset_dut(8);
    ckpt_bad_reads = 0;
    ckpt_fallbacks = 0;
    ckpt_walk_steps = 0;

    // a second failure would escalate, so the next one waits for the divide to retire
    deadline = cyc + 10000;
    while (cyc < deadline) begin
      longint consumed;
      errs.hit_pc(0, div_pc, 1, cyc);
      while (cyc < deadline && errs.targets[$].fails > 0) ckpt_deposit(1);
      consumed = last_retire(0);
      while (cyc < deadline && !retired_since(0, div_pc, consumed)) ckpt_deposit(1);
      ckpt_deposit($urandom_range(50, 300));
    end
    run(200);
    $display("checkpoint flips %0d, bad reads %0d, walks instead %0d, retries %0d, mispredicts %0d",
             ckpt_flips, ckpt_bad_reads, ckpt_fallbacks, errs.retries[0], env.mispredicts);
    env.check(errs.retries[0] >= 8, $sformatf("only %0d retries", errs.retries[0]));
    env.check(ckpt_fallbacks >= 8, $sformatf("only %0d walks after a bad checkpoint",
                                             ckpt_fallbacks));
    expect_retired(0, 800);
    if (NUM_THREADS > 1) expect_retired(1, 3000);

    // the retries log result errors, so only the counts are checked
    expect_cnt(12'h050, "CNT_CE", ckpt_bad_reads + errs.n_res_err);
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  // the cluster model sends the resolution of a retired branch again, as a mispredict to a
  // wrong target; the engine drops every one of them and logs nothing
  task automatic test_br_retired();
    wb_prog_gen gen;
    gen_weights_t w;
    int taken;
    w = mix_weights(1'b0, 1'b0);
    w.br = 30;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.gen_random(600, w);
      env.fe_bubble_pct[t] = 10;
    end
    env.fe_taken_pct = 50;
    u_cluster.stale_br_pct = 40;
    reset_dut(8);
    taken = 0;
    for (int i = 0; i < 10000; i++) begin
      @(negedge i_clk);
      if (u_cluster.stale_br_r && u_dut.br_valid) taken++;
    end
    u_cluster.stale_br_pct = 0;
    run(100);
    $display("stale resolutions sent %0d, taken %0d, mispredicts %0d", u_cluster.stale_br_sent,
             taken, env.mispredicts);
    env.check(u_cluster.stale_br_sent >= 100, $sformatf("only %0d stale resolutions sent",
                                                        u_cluster.stale_br_sent));
    env.check(taken == 0, $sformatf("%0d stale resolutions taken", taken));
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 3000);
    u_apb.expect_read(12'h040, 32'h0, 1'b0, "SYND");
    expect_cnt(12'h050, "CNT_CE", 0);
  endtask

  // A speculative-map error on a thread whose program has ended, in the cycle its last group
  // retires. The thread has no micro-op to flush at its head, so its map is copied from the
  // committed map, its error report stops and its window hardens, and the other thread, which
  // shares the shadow queue, finishes.
  task automatic test_err_map_idle();
    int victim;
    int entry;
    logic [31:0] ce_first;
    logic [31:0] ce_last;
    logic err;
    err_setup();
    clear_programs();
    victim = NUM_THREADS - 1;
    dense_program(victim, 120);
    if (NUM_THREADS > 1) dense_program(0, 2500);
    reset_dut(8);
    for (int i = 0; i < 4000 && !env.refm[victim].halted(); i++) @(posedge i_clk);
    env.check(env.refm[victim].halted(), $sformatf("thread %0d did not finish its program", victim));
    entry = (victim * NUM_DOMAINS + DOM_INT) * ARCH_REGS + 16;
    u_flip.flip(SITE_SPEC_MAP, DOM_INT, entry, 6);
    run_until_done(20000);
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    env.check(!hang_reported, "the engine stopped retiring after the map error");
    env.check(u_dut.u_rat.map_err == '0, "a speculative map is still bad");
    expect_synd(ES_SPEC_MAP, victim, 1'b1);
    u_apb.read(12'h050, ce_first, err);
    run(200);
    u_apb.read(12'h050, ce_last, err);
    env.check(ce_first == ce_last && ce_last <= 8, $sformatf(
              "CNT_CE reads %0d and then %0d, the map error was not repaired", ce_first, ce_last));
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  // Speculative-map errors of thread 0 whenever a CSR write sits at its head, for 6,000 cycles,
  // with the window draining and with it empty. The rebuild flushes a CSR that cannot have issued
  // and lets one that may have issued retire first. The counter in x1 changes every pass, so a CSR
  // that ran twice returns the wrong old value at retire.
  task automatic test_err_map_nonretry();
    wb_prog_gen gen;
    gen_weights_t w;
    int top;
    int entry;
    int flips[2];
    int lane;
    int repair_max;
    longint retired_before;
    longint other_before;
    longint deadline;
    logic [31:0] ce;
    logic err;
    err_setup();
    clear_programs();

    // x16 is never written, so only the rebuild repairs its map entry
    gen = new(env.prog[0]);
    gen.li(1, 1);
    top = gen.here();
    gen.alu(OP_ADDI, 1, 1, -1, 1);
    gen.csr(17, 1, 0);
    for (int i = 0; i < 10; i++) gen.alu(OP_ADDI, 2 + i % 12, 17, -1, i);
    gen.mul(14, 17, 1);
    gen.alu(OP_ADD, 15, 14, 2);
    gen.jump_to(top);
    if (NUM_THREADS > 1) begin
      w = mix_weights(1'b0, 1'b0);
      gen = new(env.prog[1]);
      gen.gen_random(600, w);
      env.fe_bubble_pct[1] = 10;
    end
    env.fe_bubble_pct[0] = 0;
    reset_dut(8);
    run(300);

    flips = '{0, 0};
    repair_max = 0;
    entry = DOM_INT * ARCH_REGS + 16;
    if (NUM_THREADS > 1) other_before = env.retired[1];
    deadline = cyc + 6000;
    while (cyc < deadline && !hang_reported) begin
      int phase;
      int waited;

      // CSR at the head
      @(negedge i_clk);
      lane = u_flip.first_head_lane(0);
      if (lane < 0 || !u_dut.u_rob.o_head[0][lane].nonretry) continue;
      if (u_dut.u_rat.map_err[0]) continue;

      // flip at the next falling edge, counted by the head and window there
      u_flip.flip(SITE_SPEC_MAP, DOM_INT, entry, $urandom_range(0, PTAG_W - 1));
      lane = u_flip.first_head_lane(0);
      phase = int'(u_dut.u_commit.window_empty[0]);
      if (lane >= 0 && u_dut.u_rob.o_head[0][lane].nonretry) flips[phase]++;
      retired_before = env.retired[0];

      // repaired, and thread 0 retires past the CSR again
      waited = 0;
      while (waited < 2000 && (u_dut.u_rat.map_err[0] || env.retired[0] < retired_before + 20)) begin
        @(negedge i_clk);
        waited++;
      end
      env.check(waited < 2000, $sformatf(
                "thread 0 stopped after a map error with its window %s (map error %b, %0d retired)",
                phase ? "empty" : "draining", u_dut.u_rat.map_err[0],
                env.retired[0] - retired_before));
      if (waited >= 2000) break;
      if (waited > repair_max) repair_max = waited;
      run($urandom_range(20, 200));
    end
    run(200);
    $display("map errors at a CSR head: %0d while draining, %0d while empty, worst recovery %0d cycles, CSRs retired %0d",
             flips[0], flips[1], repair_max, env.csr_retired);
    env.check(flips[0] >= 4 && flips[1] >= 4, $sformatf(
              "only %0d map errors while draining and %0d while empty", flips[0], flips[1]));
    env.check(!hang_reported, "the engine stopped retiring after a map error");
    env.check(u_dut.u_rat.map_err == '0, "a speculative map is still bad");
    if (NUM_THREADS > 1)
      env.check(env.retired[1] - other_before >= 3000, $sformatf(
                "thread 1 retired %0d micro-ops while thread 0 rebuilt", env.retired[1] - other_before));
    expect_synd(ES_SPEC_MAP, 0, 1'b1);
    u_apb.read(12'h050, ce, err);
    env.check(!err && ce >= 32'(flips[0] + flips[1]), $sformatf("CNT_CE reads %0d after %0d map errors",
                                                           ce, flips[0] + flips[1]));
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  // thread 0 head flushes and mispredict resolutions, for err_flush_collide
  int collide_rebuilds;
  longint collide_rebuild_cycle;
  longint collide_mispredict_cycle;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      collide_rebuilds = 0;
      collide_rebuild_cycle = -1;
      collide_mispredict_cycle = -1;
    end else begin
      if (o_kill[0].valid && o_kill[0].reason == KR_REBUILD && !o_kill[0].refetch) begin
        collide_rebuilds++;
        collide_rebuild_cycle = cyc;
      end
      if (i_br_valid && i_br.tid == tid_t'(0) && i_br.mispredict) collide_mispredict_cycle = cyc;
    end
  end

  // A map error of thread 0 is found while the wrong path of a mispredicting branch is renamed,
  // and the flip is swept across the branch resolution, so that in some passes the rebuild flush
  // is requested in the cycle of the mispredict or of its kill. The older flush must win there,
  // or be requested again. x5 is read only on the wrong path, so the checkpoint copy repairs its
  // entry and a lost flush leaves no wrong value, only a count of errors without a flush.
  task automatic test_err_flush_collide();
    localparam int ROUNDS = 3;
    localparam int OFFSET_MIN = -8;
    localparam int OFFSET_MAX = 8;
    wb_prog_gen gen;
    int top;
    int entry;
    int found;
    int attempts;
    int detected;
    int lost;
    int near;
    seq_t last_div;
    longint due;
    longint flip_cycle;
    logic [31:0] ce_before;
    logic [31:0] ce_after;
    logic err;
    err_setup();
    clear_programs();

    // the branch waits on the divide and is fetched not taken, so every pass but the last
    // renames the wrong path while the divide runs
    gen = new(env.prog[0]);
    gen.li(10, 0);
    gen.li(11, 7);
    gen.li(5, 77);
    gen.li(13, 600);
    top = gen.here();
    gen.alu(OP_ADDI, 13, 13, -1, -1);
    gen.div(12, 10, 11);
    gen.alu(OP_ADD, 16, 12, 13);
    gen.br(OP_BNE, 16, 0, top - gen.here(), HINT_NOT_TAKEN);
    for (int k = 0; k < 120; k++) gen.alu(OP_ADD, 6 + k % 4, 5, 5);
    gen_epilogue(gen);
    env.fe_bubble_pct[0] = 0;
    if (NUM_THREADS > 1) begin
      gen = new(env.prog[1]);
      gen.gen_random(3000, err_weights(), 1'b0);
      gen_epilogue(gen);
    end
    env.div_min = 10;
    env.div_max = 10;
    reset_dut(8);
    run(200);

    entry = DOM_INT * ARCH_REGS + 5;
    attempts = 0;
    detected = 0;
    lost = 0;
    near = 0;
    last_div = '1;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int offset = OFFSET_MIN; offset <= OFFSET_MAX; offset++) begin
        int rebuilds_before;
        u_apb.read(12'h050, ce_before, err);

        // the next divide of thread 0, then the flip a set distance from its wakeup
        found = 0;
        for (int c = 0; c < 400 && !found; c++) begin
          @(negedge i_clk);
          foreach (u_cluster.wakes[w])
            if (u_cluster.wakes[w].tid == tid_t'(0) && u_cluster.wakes[w].seq != last_div &&
                u_cluster.wakes[w].due > cyc + 2) begin
              last_div = u_cluster.wakes[w].seq;
              due = u_cluster.wakes[w].due;
              found = 1;
            end
        end
        env.check(found, $sformatf("offset %0d: no divide of thread 0 issued", offset));
        if (!found) break;
        while (cyc < due + offset - 1) @(posedge i_clk);
        rebuilds_before = collide_rebuilds;
        u_flip.flip(SITE_SPEC_MAP, DOM_INT, entry, $urandom_range(0, PTAG_W - 1));
        flip_cycle = cyc;
        attempts++;

        // every error that was counted must end in a head flush
        run(150);
        u_apb.read(12'h050, ce_after, err);
        if (ce_after != ce_before) begin
          detected++;
          if (collide_mispredict_cycle >= flip_cycle - 2 && collide_mispredict_cycle <= flip_cycle + 8)
            near++;
          if (collide_rebuilds == rebuilds_before) lost++;
          env.check(collide_rebuilds > rebuilds_before, $sformatf(
                    "flip in cycle %0d, %0d cycles from the divide wakeup, mispredict in cycle %0d: CNT_CE went from %0d to %0d and thread 0 was not flushed with reason rebuild",
                    flip_cycle, offset, collide_mispredict_cycle, ce_before, ce_after));
        end
        if (env.verbose)
          env.note($sformatf("offset %0d flip %0d mispredict %0d rebuild %0d CNT_CE %0d -> %0d",
                             offset, flip_cycle, collide_mispredict_cycle, collide_rebuild_cycle,
                             ce_before, ce_after));
        if (env.refm[0].halted()) break;
      end
    end

    run_until_done(30000);
    $display("map errors %0d of %0d flips, %0d with a mispredict near the flip, %0d without a rebuild flush, rebuild flushes %0d",
             detected, attempts, near, lost, collide_rebuilds);
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    env.check(attempts == ROUNDS * (OFFSET_MAX - OFFSET_MIN + 1),
              $sformatf("only %0d of %0d flips placed", attempts,
                        ROUNDS * (OFFSET_MAX - OFFSET_MIN + 1)));
    env.check(detected >= attempts / 2, $sformatf("only %0d of %0d flips were found", detected,
                                                  attempts));
    env.check(u_dut.u_rat.map_err == '0, "a speculative map is still bad");
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask
