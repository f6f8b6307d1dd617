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

  // event trace of the RV64IM runs for triage, on with +rv_debug
  bit rv_debug = $test$plusargs("rv_debug");

  always @(posedge i_clk) begin
    if (rv_debug && i_rst_n) begin
      for (int l = 0; l < RETIRE_W; l++)
        if (o_rt_valid[l])
          env.note($sformatf("dbg retire t%0d seq %0d rob %0d pc %h dst %0d tag %h", o_rt_tid,
                             o_rt_lane[l].seq, o_rt_lane[l].rob, o_rt_lane[l].pc,
                             o_rt_lane[l].dst_valid, o_rt_lane[l].dst_tag));
      if (i_br_valid)
        env.note($sformatf("dbg branch t%0d seq %0d rob %0d mispredict %0d target %h", i_br.tid,
                           i_br.seq, i_br.rob, i_br.mispredict, i_br.target));
      if (i_lsu_ordv_valid)
        env.note($sformatf("dbg ordv t%0d seq %0d rob %0d", i_lsu_ordv.tid, i_lsu_ordv.seq,
                           i_lsu_ordv.rob));
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (o_iss_valid[p])
          env.note($sformatf("dbg issue p%0d t%0d seq %0d rob %0d cls %0d part %0d dst %h src %h %h",
                             p, o_iss_pkt[p].tid, o_iss_pkt[p].seq, o_iss_pkt[p].rob,
                             o_iss_pkt[p].cls, o_iss_pkt[p].part, o_iss_pkt[p].dst,
                             o_iss_pkt[p].src[0], o_iss_pkt[p].src[1]));
        if (o_iss_cancel[p]) env.note($sformatf("dbg cancel p%0d", p));
        if (i_cmpl_valid[p])
          env.note($sformatf("dbg cmpl p%0d t%0d seq %0d rob %0d part %0d err %0d", p,
                             i_cmpl[p].tid, i_cmpl[p].seq, i_cmpl[p].rob, i_cmpl[p].part,
                             i_cmpl[p].res_err));
      end
      if (i_lsu_fill_valid)
        env.note($sformatf("dbg fill t%0d seq %0d rob %0d", i_lsu_fill.cmpl.tid,
                           i_lsu_fill.cmpl.seq, i_lsu_fill.cmpl.rob));
      for (int t = 0; t < NUM_THREADS; t++)
        if (u_dut.u_recover.kill_r[t].valid)
          env.note($sformatf("dbg kill t%0d seq %0d keep %0d reason %0d walk %0d", t,
                             u_dut.u_recover.kill_r[t].seq, u_dut.u_recover.kill_r[t].keep_rows,
                             u_dut.u_recover.kill_ext_r[t].reason,
                             u_dut.u_recover.walk_act_r[t]));
    end
  end
