  // FP tests, included in tb_top

  task automatic fp_report();
    $display("MEASURE fp: %0d FP issues, %0d FP divides, o_fflags one cycle after the trace %0d times",
             env.fp_count, env.fdiv_count, env.fflags_lag);
    for (int t = 0; t < NUM_THREADS; t++)
      $display("MEASURE fp: thread %0d retired %0d FP micro-ops, flags %b", t,
               env.refm[t].fp_retired, env.refm[t].fflags);
    head_report();
  endtask

  function automatic bit fp_needed();
    if (FP_EN) return 1'b1;
    env.fail($sformatf("%s needs a build with FP", env.test_name));
    return 1'b0;
  endfunction

  task automatic fp_expect_retired(int t, longint minimum);
    env.check(env.refm[t].fp_retired >= minimum,
              $sformatf("thread %0d retired %0d FP micro-ops, expected at least %0d", t,
                        env.refm[t].fp_retired, minimum));
  endtask

  // dependent FMAs issue four cycles apart
  task automatic test_fp_fma_chain();
    wb_prog_gen gen;
    localparam int CHAIN = 32;
    longint first[NUM_THREADS];
    longint last[NUM_THREADS];
    int count[NUM_THREADS];
    if (!fp_needed()) return;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      for (int i = 0; i < 4; i++) gen.rand_alu();
      for (int i = 0; i < CHAIN; i++) gen.fop(CL_FMA, OP_FMADD, 1, 1, 2, 3);
      gen.halt();
      env.fe_bubble_pct[t] = 0;
    end
    env.fp_record = 1'b1;
    mem_plusargs();
    reset_dut(8);
    run(2000);
    fp_report();
    for (int t = 0; t < NUM_THREADS; t++) begin
      first[t] = -1;
      last[t] = -1;
      count[t] = 0;
    end
    foreach (env.fp_iss_cycle[i]) begin
      automatic int t = env.fp_iss_tid[i];
      if (env.fp_iss_class[i] != CL_FMA) continue;
      if (first[t] < 0) first[t] = env.fp_iss_cycle[i];
      last[t] = env.fp_iss_cycle[i];
      count[t]++;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      env.check(env.refm[t].halted(), $sformatf("thread %0d did not reach the end of its program",
                                                t));
      $display("MEASURE fp chain: thread %0d %0d dependent FMAs issued over %0d cycles", t,
               count[t], last[t] - first[t]);
      env.check(count[t] == CHAIN, $sformatf("thread %0d issued %0d FMAs for a chain of %0d", t,
                                             count[t], CHAIN));
      env.check(last[t] - first[t] <= (CHAIN - 1) * LAT_FMA + 4,
                $sformatf("thread %0d FMA chain of %0d took %0d cycles", t, CHAIN,
                          last[t] - first[t]));
    end
  endtask

  // divides and square roots hold FP1 while FMAs go on around them
  task automatic test_fp_div_pipe();
    wb_prog_gen gen;
    int top;
    if (!fp_needed()) return;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      top = gen.here();
      for (int i = 0; i < 40; i++) begin
        gen.fop(CL_FDIV, (i % 2 != 0) ? OP_FSQRT : OP_FDIV, 1 + i % 8, 10 + t, 11);
        gen.fop(CL_FMA, OP_FADD, 20 + i % 8, 1 + i % 8, 12);
        gen.fop(CL_FMA, OP_FMUL, 13, 13, 14);
        gen.fop(CL_FMA, OP_FMADD, 15, 16, 17, 15);
      end
      gen.jump_to(top);
      env.fe_bubble_pct[t] = 0;
    end
    env.div_min = 6;
    env.div_max = 20;
    mem_plusargs();
    reset_dut(8);
    run(10000);
    fp_report();
    env.check(env.fdiv_count >= 200, $sformatf("only %0d FP divides", env.fdiv_count));
    for (int t = 0; t < NUM_THREADS; t++) fp_expect_retired(t, 400);
  endtask

  // rename groups with integer, FP and cross-domain micro-ops
  task automatic test_fp_mixed_groups();
    wb_prog_gen gen;
    int top;
    if (!fp_needed()) return;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      top = gen.here();
      for (int i = 0; i < 300; i++) begin
        case ($urandom_range(0, 9))
          0, 1: gen.rand_alu();
          2: gen.fcvt(OP_FCVT_IF, gen.rand_freg(), gen.rand_reg());
          3: gen.fcvt(OP_FCVT_FI, gen.rand_reg(), gen.rand_freg());
          4: gen.fcvt(OP_FMV_FX, gen.rand_freg(), gen.rand_reg());
          5: gen.fcvt(OP_FMV_XF, gen.rand_reg(), gen.rand_freg());
          6: gen.fp_multi();
          7: gen.mul(gen.rand_reg(), gen.rand_reg(), gen.rand_reg());
          default: gen.rand_fp(2);
        endcase
      end
      gen.jump_to(top);
      env.fe_bubble_pct[t] = 10;
    end
    mem_plusargs();
    reset_dut(8);
    run(15000);
    fp_report();
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_retired(t, 3000);
      fp_expect_retired(t, 1000);
    end
  endtask

  // FP loads and stores, FP store data forwarded to integer loads and back
  task automatic test_fp_ldst();
    wb_prog_gen gen;
    int top;
    int base;
    int imm;
    if (!fp_needed()) return;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      top = gen.here();
      for (int i = 0; i < 200; i++) begin
        gen.hot_addr(base, imm);
        case ($urandom_range(0, 5))
          0: gen.ld(gen.rand_freg(), base, imm, 1'b1);
          1: gen.st(base, gen.rand_freg(), imm, 1'b1);
          2: gen.ld(gen.rand_reg(), base, imm);
          3: gen.st(base, gen.rand_reg(), imm);
          default: gen.rand_fp(3);
        endcase
      end
      gen.jump_to(top);
      env.fe_bubble_pct[t] = 10;
    end
    env.mem.miss_pct = 20;
    env.mem.bank_pct = 5;
    mem_plusargs();
    reset_dut(8);
    run(20000);
    mem_report();
    fp_report();
    for (int t = 0; t < NUM_THREADS; t++) begin
      mem_expect_loads(t, 500);
      fp_expect_retired(t, 500);
    end
    mem_final_check();
  endtask

  // mispredicts on paths full of FP micro-ops
  task automatic test_fp_mispredict();
    wb_prog_gen gen;
    int top;
    if (!fp_needed()) return;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      top = gen.here();
      for (int i = 0; i < 80; i++) begin
        gen.br(4'($urandom_range(0, 3)), gen.rand_reg(), gen.rand_reg(), 4, HINT_RANDOM);
        for (int k = 0; k < 6; k++) gen.rand_fp(8);
        gen.rand_alu();
      end
      gen.jump_to(top);
      env.fe_bubble_pct[t] = 10;
    end
    env.fe_taken_pct = 50;
    env.div_min = 6;
    env.div_max = 30;
    mem_plusargs();
    reset_dut(8);
    run(20000);
    fp_report();
    env.check(env.mispredicts >= 300, $sformatf("only %0d mispredicts", env.mispredicts));
    for (int t = 0; t < NUM_THREADS; t++) fp_expect_retired(t, 1500);
  endtask

  // a long FP divide holds more FP destinations behind it than there are free FP registers
  task automatic test_fp_exhaust();
    wb_prog_gen gen;
    gen_weights_t w;
    int top;
    if (!fp_needed()) return;
    gen = new(env.prog[0]);
    top = gen.here();
    gen.fop(CL_FDIV, OP_FDIV, 1, 2, 3);
    for (int i = 0; i < 120; i++) gen.fop(CL_FMA, OP_FADD, 4 + i % 28, 2, 3);
    gen.fop(CL_FMA, OP_FADD, 3, 1, 3);
    gen.jump_to(top);
    env.fe_bubble_pct[0] = 0;
    if (NUM_THREADS > 1) begin
      w = mix_weights(1'b0, 1'b0);
      gen = new(env.prog[1]);
      gen.gen_random(300, w);
      env.fe_bubble_pct[1] = 10;
    end
    env.div_min = 150;
    env.div_max = 200;
    mem_plusargs();
    reset_dut(8);
    run(15000);
    fp_report();
    fp_expect_retired(0, 3000);
    if (NUM_THREADS > 1) expect_retired(1, 5000);
  endtask

  task automatic test_fp_rand();
    wb_prog_gen gen;
    gen_weights_t w;
    if (!fp_needed()) return;
    w = mix_weights(!$test$plusargs("no_exc"), 1'b0);
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      gen.gen_mixed(1500, w, 8, 6, 0, 0, 40);
      env.fe_bubble_pct[t] = 20;
    end
    env.fe_taken_pct = 40;
    env.cmpl_jitter_pct = 20;
    env.div_min = 4;
    env.div_max = 30;
    env.mem.miss_pct = 15;
    env.mem.bank_pct = 5;
    mem_plusargs();
    reset_dut(8);
    run(30000);
    mem_report();
    fp_report();
    for (int t = 0; t < NUM_THREADS; t++) fp_expect_retired(t, 2000);
    mem_final_check();
  endtask

  // integer results of FP ports wake integer consumers, and the other way round
  task automatic test_fp_cross_wake();
    wb_prog_gen gen;
    if (!fp_needed()) return;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      for (int i = 0; i < 40; i++) begin
        gen.fcvt(OP_FCVT_FI, 5, 1 + i % 4);
        gen.alu(OP_ADD, 6, 5, 6);
        gen.fcvt(OP_FMV_XF, 7, 2 + i % 4);
        gen.mul(8, 7, 6);
        gen.fcvt(OP_FCVT_IF, 3, 8);
        gen.fop(CL_FMA, OP_FMADD, 4, 3, 3, 4);
        gen.fcvt(OP_FMV_FX, 9, 6);
        gen.fop(CL_FMA, OP_FADD, 10, 9, 4);
      end
      gen.halt();
      env.fe_bubble_pct[t] = 0;
    end
    mem_plusargs();
    reset_dut(8);
    run(4000);
    fp_report();
    for (int t = 0; t < NUM_THREADS; t++)
      env.check(env.refm[t].halted(), $sformatf("thread %0d did not reach the end of its program",
                                                t));
  endtask
