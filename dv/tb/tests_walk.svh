  // reorder-buffer walks after long runs without a kill, included in tb_top

  localparam int WALK_DATA_REGS = 16;
  localparam int WALK_FAR_MIN = 136;
  localparam int WALK_FAR_MAX = 248;
  localparam int WALK_EPISODES = 10;

  typedef enum int {
    WK_MISPREDICT,
    WK_ORDER
  } walk_kind_e;

  // walk kills seen per thread, and the row distance from the previous one
  bit walk_watch;
  int walk_kills[NUM_THREADS];
  int walk_far[NUM_THREADS][2];
  int walk_other_kills[NUM_THREADS];
  int walk_with_ckpt[NUM_THREADS];
  logic [7:0] walk_last_row[NUM_THREADS];
  int walk_dist[NUM_THREADS][$];

  task automatic walk_clear();
    for (int t = 0; t < NUM_THREADS; t++) begin
      walk_kills[t] = 0;
      walk_far[t] = '{0, 0};
      walk_other_kills[t] = 0;
      walk_with_ckpt[t] = 0;
      walk_dist[t].delete();
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) walk_last_row[t] = '0;
    end else if (walk_watch) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (o_kill[t].valid) begin
          automatic logic [7:0] row = o_kill[t].seq[SEQ_W-1:LANE_W];
          automatic logic [7:0] gap = row - walk_last_row[t];
          automatic int kind = -1;

          // every mispredict of these programs is a branch that finds all checkpoints taken
          if (o_kill[t].reason == KR_ORDER) kind = WK_ORDER;
          else if (o_kill[t].reason == KR_MISPREDICT) begin
            kind = WK_MISPREDICT;
            if (t2_has_ckpt[t]) walk_with_ckpt[t]++;
          end
          if (kind < 0) walk_other_kills[t]++;
          else begin
            walk_kills[t]++;
            walk_dist[t].push_back(int'(gap));
            if (int'(gap) >= WALK_FAR_MIN && int'(gap) <= WALK_FAR_MAX) walk_far[t][kind]++;
            if (env.verbose)
              env.note($sformatf("walk kill t%0d kind %0d seq %0d row %0d, %0d rows after the last",
                                 t, kind, o_kill[t].seq, row, gap));
            walk_last_row[t] = row;
          end
        end
      end
    end
  end

  // rows of independent adds over the data registers, each add reading the register written
  // eleven adds earlier. Each instruction is four micro-ops, which rename takes whole, so the
  // run takes exactly one reorder-buffer row per instruction even when groups are cut.
  function automatic void walk_run(wb_prog_gen gen, int rows);
    tb_inst_t inst;
    int i;
    i = 0;
    for (int row = 0; row < rows; row++) begin
      inst.n = RENAME_W;
      inst.hint = HINT_RANDOM;
      inst.uop = '0;
      for (int k = 0; k < RENAME_W; k++) begin
        inst.uop[k] = wb_prog_gen::mk(CL_ALU, OP_ADDI, 1 + i % WALK_DATA_REGS,
                                      1 + (i + 5) % WALK_DATA_REGS, -1, $urandom_range(1, 4095));
        i++;
      end
      gen.p.insts.push_back(inst);
    end
  endfunction

  // every data register read before it is written again
  function automatic void walk_read_all(wb_prog_gen gen);
    for (int r = 1; r <= WALK_DATA_REGS; r++)
      gen.alu(OP_ADD, r, r, 1 + r % WALK_DATA_REGS);
  endfunction

  // a divide holds every checkpoint behind it, then a branch without one mispredicts
  function automatic void walk_mispredict(wb_prog_gen gen);
    int branch;
    gen.li(17, 100000 + $urandom_range(0, 9999));
    gen.li(18, 3);
    gen.div(19, 17, 18);
    for (int k = 0; k < NUM_CKPT; k++) begin
      gen.br(OP_BEQ, 19, 0, 2, HINT_NOT_TAKEN);
      gen.alu(OP_ADDI, 1 + k % WALK_DATA_REGS, 1 + (k + 7) % WALK_DATA_REGS, -1, k + 1);
    end
    branch = gen.here();
    gen.br(OP_BEQ, 0, 0, 1, HINT_NOT_TAKEN);

    // wrong path over every data register
    for (int i = 0; i < 2 * WALK_DATA_REGS; i++)
      gen.li(1 + i % WALK_DATA_REGS, $urandom_range(1, 32'h7fff_ffff));
    gen.patch_branch(branch, gen.here());
    walk_read_all(gen);
  endfunction

  // a store whose address waits on a divide is passed by the younger load of its doubleword
  function automatic void walk_order(wb_prog_gen gen, int slot);
    gen.li(21, 1);
    gen.li(22, 512 + 8 * slot);
    gen.li(20, $urandom_range(1, 32'h7fff_ffff));
    gen.div(24, 22, 21);
    gen.st(24, 20, 0);
    gen.ld(23, 0, 512 + 8 * slot);
    for (int r = 1; r <= WALK_DATA_REGS / 2; r++) gen.alu(OP_ADD, r, r, 23);
    for (int r = WALK_DATA_REGS / 2 + 1; r <= WALK_DATA_REGS; r++)
      gen.li(r, $urandom_range(1, 32'h7fff_ffff));
    walk_read_all(gen);
  endfunction

  // episodes of both kinds, each after a run whose length aims at a row distance
  function automatic void walk_program(int t);
    wb_prog_gen gen;
    int rows[WALK_EPISODES] = '{190, 175, 205, 185, 215, 180, 300, 200, 170, 210};
    int shift;
    if (!$value$plusargs("walk_shift=%d", shift)) shift = 0;
    foreach (rows[e]) rows[e] += shift;
    gen = new(env.prog[t]);
    for (int r = 1; r <= WALK_DATA_REGS; r++) gen.li(r, $urandom_range(1, 32'h7fff_ffff));
    for (int e = 0; e < WALK_EPISODES; e++) begin
      // the rest of an episode adds about 30 rows (mispredict) or 20 rows (ordering)
      if ((e + t) % 2 == 0) begin
        walk_run(gen, rows[e] - 30);
        walk_mispredict(gen);
      end else begin
        walk_run(gen, rows[e] - 20);
        walk_order(gen, (e * 7 + t) % 32);
      end
    end
    walk_run(gen, 16);
    gen.halt();
  endfunction

  // other thread: random integer work with its own mispredicts
  function automatic void walk_other_program(int t);
    wb_prog_gen gen;
    gen_weights_t w;
    w = mix_weights(1'b0, 1'b0);
    gen = new(env.prog[t]);
    gen.gen_random(300, w);
  endfunction

  task automatic walk_phase(int walkers);
    longint start;
    i_rst_n <= 1'b0;
    @(negedge i_clk);
    clear_programs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (t < walkers) walk_program(t);
      else walk_other_program(t);
      env.fe_enable[t] = 1'b1;
      env.fe_bubble_pct[t] = (t < walkers) ? 0 : 20;
    end
    walk_clear();
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    walk_watch = 1'b1;
    start = cyc;
    while (cyc - start < 60000 && !hang_reported) begin
      logic done;
      @(posedge i_clk);
      done = 1'b1;
      for (int t = 0; t < walkers; t++) done &= env.refm[t].halted();
      if (done) break;
    end
    walk_watch = 1'b0;

    for (int t = 0; t < walkers; t++) begin
      string dists;
      dists = "";
      foreach (walk_dist[t][i]) dists = {dists, $sformatf(" %0d", walk_dist[t][i])};
      $display("MEASURE walk: %0d walking thread%s, thread %0d: %0d walk kills, rows after the previous one:%s; %0d mispredict and %0d ordering walks %0d to %0d rows after the previous one",
               walkers, (walkers > 1) ? "s" : "", t, walk_kills[t], dists, walk_far[t][WK_MISPREDICT],
               walk_far[t][WK_ORDER], WALK_FAR_MIN, WALK_FAR_MAX);
      env.check(env.refm[t].halted(), $sformatf("thread %0d did not reach the end of its program",
                                                t));
      env.check(!env.lost_sync[t], $sformatf("thread %0d left program order", t));
      env.check(walk_kills[t] == WALK_EPISODES,
                $sformatf("thread %0d: %0d walk kills, expected %0d", t, walk_kills[t],
                          WALK_EPISODES));
      env.check(walk_other_kills[t] == 0, $sformatf("thread %0d: %0d kills of another reason", t,
                                                    walk_other_kills[t]));
      env.check(walk_with_ckpt[t] == 0,
                $sformatf("thread %0d: %0d mispredicts judged to hold a checkpoint", t,
                          walk_with_ckpt[t]));
      env.check(walk_far[t][WK_MISPREDICT] >= 3 && walk_far[t][WK_ORDER] >= 3,
                $sformatf("thread %0d: only %0d mispredict and %0d ordering walks %0d to %0d rows after the previous one",
                          t, walk_far[t][WK_MISPREDICT], walk_far[t][WK_ORDER], WALK_FAR_MIN,
                          WALK_FAR_MAX));
    end
    mem_final_check();
  endtask

  // thread 0 alone, then every thread, each walk more than half the row range after the last
  task automatic test_walk_after_long_run();
    env.div_min = 50;
    env.div_max = 80;
    env.mem.miss_pct = 10;
    env.mem.bank_pct = 0;
    m_seq_enforce = 1'b1;
    mem_plusargs();
    walk_phase(1);
    walk_phase(NUM_THREADS);
    mem_report();
  endtask
