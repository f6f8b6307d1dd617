  // RV64IM programs against the spike commit log, included in tb_top

  // a thread that left program order never reaches the ecall in the reference model
  function automatic bit rv_done();
    for (int t = 0; t < NUM_THREADS; t++)
      if (!env.refm[t].halted() && !env.lost_sync[t]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic test_rv_prog(string prog);
    wb_rv_prog image;
    string dir;
    longint limit;
    tid_t tid;
    if (!$value$plusargs("RV_DIR=%s", dir)) dir = "build/rv";
    image = new();
    if (!image.load(dir, prog)) begin
      env.fail($sformatf("program %s not loaded, %s (scripts/rv_progs.sh builds it)", prog,
                         image.error));
      return;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      image.fill(env.prog[t]);
      rv_check[t] = new(t, image);
      env.fe_bubble_pct[t] = 10;
    end
    env.fe_taken_pct = 50;
    env.mem.miss_pct = 20;
    env.mem.bank_pct = 5;
    mem_plusargs();
    rv_on = 1'b1;
    reset_dut(8);

    // each thread gets its own copy of the data, once the last reset edge has cleared the models
    @(negedge i_clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      tid = tid_t'(t);
      foreach (image.image[addr]) begin
        env.refm[t].mem[addr] = image.image[addr];
        env.mem.mem[{tid, addr}] = image.image[addr];
      end
      env.refm[t].load_inst();
    end

    limit = 200 * longint'(image.expect_q.size());
    for (longint c = 0; c < limit && !rv_done() && !hang_reported; c += 100) run(100);
    for (int t = 0; t < NUM_THREADS; t++)
      env.check(env.refm[t].halted(), $sformatf("thread %0d did not reach the exit ecall (pc %h)",
                                                t, env.refm[t].pc));
    mem_final_check();
    for (int t = 0; t < NUM_THREADS; t++) begin
      env.check(rv_check[t].next == image.expect_q.size(),
                $sformatf("thread %0d retired %0d instructions, the spike log has %0d", t,
                          rv_check[t].next, image.expect_q.size()));
      $display("MEASURE rv %s: thread %0d retired %0d of %0d spike instructions, %0d matched, %0d mismatched",
               prog, t, rv_check[t].next, image.expect_q.size(), rv_check[t].matched,
               rv_check[t].mismatched);
    end
    rv_on = 1'b0;
    mem_report();
  endtask
