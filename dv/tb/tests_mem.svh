  // memory tests, included in tb_top

  // +mem_trace=<thread> prints every port event of that thread between
  // +trace_from=<cycle> and +trace_to=<cycle>
  int mem_trace_tid = -1;
  longint mem_trace_from = 0;
  longint mem_trace_to = 64'h7fff_ffff;

  initial begin
    int value;
    if ($value$plusargs("mem_trace=%d", value)) mem_trace_tid = value;
    if ($value$plusargs("trace_from=%d", value)) mem_trace_from = value;
    if ($value$plusargs("trace_to=%d", value)) mem_trace_to = value;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && mem_trace_tid >= 0 && env.cycle >= mem_trace_from && env.cycle <= mem_trace_to) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (o_iss_valid[p] && int'(o_iss_pkt[p].tid) == mem_trace_tid)
          env.note($sformatf("trace issue port %0d seq %0d rob %0d cls %0d part %0d dst %h src %h %h %h",
                             p, o_iss_pkt[p].seq, o_iss_pkt[p].rob, o_iss_pkt[p].cls,
                             o_iss_pkt[p].part, o_iss_pkt[p].dst, o_iss_pkt[p].src[0],
                             o_iss_pkt[p].src[1], o_iss_pkt[p].src[2]));
        if (o_iss_cancel[p]) env.note($sformatf("trace cancel port %0d", p));
        if (i_cmpl_valid[p] && int'(i_cmpl[p].tid) == mem_trace_tid)
          env.note($sformatf("trace cmpl port %0d seq %0d rob %0d part %0d exc %0d err %0d", p,
                             i_cmpl[p].seq, i_cmpl[p].rob, i_cmpl[p].part, i_cmpl[p].exc,
                             i_cmpl[p].res_err));
      end
      if (i_br_valid && int'(i_br.tid) == mem_trace_tid)
        env.note($sformatf("trace branch seq %0d rob %0d mispredict %0d target %h", i_br.seq,
                           i_br.rob, i_br.mispredict, i_br.target));
      if (i_lsu_fill_valid && int'(i_lsu_fill.cmpl.tid) == mem_trace_tid)
        env.note($sformatf("trace fill seq %0d rob %0d", i_lsu_fill.cmpl.seq, i_lsu_fill.cmpl.rob));
      if (i_lsu_ordv_valid && int'(i_lsu_ordv.tid) == mem_trace_tid)
        env.note($sformatf("trace ordv seq %0d rob %0d", i_lsu_ordv.seq, i_lsu_ordv.rob));
      for (int m = 0; m < NUM_MEM_PORTS; m++)
        if (i_lsu_rpt_valid[m] && int'(i_lsu_rpt[m].tid) == mem_trace_tid)
          env.note($sformatf("trace lsu port %0d seq %0d kind %0d mmio %0d", m, i_lsu_rpt[m].seq,
                             i_lsu_rpt[m].kind, i_lsu_rpt[m].mmio));
      for (int l = 0; l < RETIRE_W; l++)
        if (o_rt_valid[l] && int'(o_rt_tid) == mem_trace_tid)
          env.note($sformatf("trace retire seq %0d rob %0d pc %h", o_rt_lane[l].seq,
                             o_rt_lane[l].rob, o_rt_lane[l].pc));
      if (o_kill[mem_trace_tid].valid)
        env.note($sformatf("trace kill seq %0d reason %0d", o_kill[mem_trace_tid].seq,
                           o_kill[mem_trace_tid].reason));
      if (o_rt_rollback[mem_trace_tid])
        env.note($sformatf("trace rollback seq %0d", o_rt_rollback_seq[mem_trace_tid]));
      if (u_dut.rob_wr_valid && int'(u_dut.rob_wr_tid) == mem_trace_tid)
        for (int l = 0; l < RENAME_W; l++)
          if (u_dut.rob_wr_lane[l])
            env.note($sformatf("trace rename row %0d lane %0d pc %h done %0d", u_dut.rob_wr_row, l,
                               u_dut.rob_wr_pc[l], u_dut.rob_wr_done[l]));
      env.note($sformatf("trace H %0d", o_st_rel_seq[mem_trace_tid]));
    end
  end

  // rate overrides for diagnosis, applied after the test's own settings
  task automatic mem_plusargs();
    int value;
    if ($value$plusargs("miss_pct=%d", value)) env.mem.miss_pct = value;
    if ($value$plusargs("bank_pct=%d", value)) env.mem.bank_pct = value;
    if ($value$plusargs("jitter_pct=%d", value)) env.cmpl_jitter_pct = value;
  endtask

  task automatic mem_report();
    $display("MEASURE mem: loads %0d (hit %0d, miss %0d, bank %0d), store halves %0d, forwards %0d, released %0d, drained %0d",
             env.mem.loads, env.mem.hits, env.mem.misses, env.mem.banks, env.mem.store_halves,
             env.mem.forwards, env.mem.released, env.mem.drained);
    $display("MEASURE mem: cancels %0d (source unavailable %0d, loads %0d, branches %0d, met by a kill %0d), fills dropped by kills %0d",
             env.cancels, env.cancels_justified, cancel_load, cancel_br, cancel_then_kill,
             env.mem.fills_killed);
    $display("MEASURE mem: MMIO first issues %0d, performs %0d, fences %0d, ordering violations found %0d sent %0d, order kills %0d",
             env.mem.mmio_first, env.mem.mmio_perform, env.mem.fences, env.mem.ordv_found,
             env.mem.ordv_sent, order_kills[0]);
    for (int t = 0; t < NUM_THREADS; t++)
      $display("MEASURE mem: thread %0d retired %0d loads, %0d stores, %0d MMIO loads, %0d FP micro-ops",
               t, env.refm[t].loads, env.refm[t].stores, env.refm[t].mmio_loads,
               env.refm[t].fp_retired);
    head_report();
  endtask

  // the micro-op each thread waits on, for a hang
  task automatic head_report();
    for (int t = 0; t < NUM_THREADS; t++)
      if (env.refm[t].cur.n > 0)
        $display("thread %0d head micro-op %0d of %s", t, env.refm[t].uidx,
                 uop_str(env.refm[t].next_uop()));
  endtask

  // stop fetch, let the window drain, then compare memories
  task automatic mem_final_check();
    logic [XLEN:0] k;
    for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    run(400);
    foreach (env.mem.stq[i])
      env.check(!env.mem.stq[i].retired,
                $sformatf("thread %0d store seq %0d retired in cycle %0d and still unreleased at the end",
                          env.mem.stq[i].tid, env.mem.stq[i].seq, env.mem.stq[i].retire_cycle));
    env.check(env.mem.drain_q.size() == 0,
              $sformatf("%0d released stores never reached memory", env.mem.drain_q.size()));
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (env.lost_sync[t]) begin
        env.fail($sformatf("thread %0d memory not compared, the reference model lost the program order",
                           t));
        continue;
      end
      foreach (env.refm[t].mem[addr])
        env.check(env.mem.mem_read(tid_t'(t), addr) == env.refm[t].mem[addr],
                  $sformatf("thread %0d memory at %h holds %h, reference %h", t, addr,
                            env.mem.mem_read(tid_t'(t), addr), env.refm[t].mem[addr]));
    end
    foreach (env.mem.mem[key]) begin
      k = key;
      if (int'(k[XLEN]) < NUM_THREADS)
        env.check(env.refm[k[XLEN]].mem.exists(k[XLEN-1:0]),
                  $sformatf("thread %0d memory at %h written, the reference has no store there",
                            k[XLEN], k[XLEN-1:0]));
    end
  endtask

  task automatic mem_expect_loads(int t, longint minimum);
    env.check(env.refm[t].loads >= minimum,
              $sformatf("thread %0d retired %0d loads, expected at least %0d", t,
                        env.refm[t].loads, minimum));
  endtask

  // load-use chains, loads feeding addresses, store data and multiplies
  task automatic mem_chain_program(int t, int n);
    wb_prog_gen gen;
    int top;
    int ra;
    int rb;
    int base;
    int imm;
    gen = new(env.prog[t]);
    gen.mem_setup();
    top = gen.here();
    for (int i = 0; i < n; i++) begin
      ra = gen.rand_reg();
      rb = gen.rand_reg();
      case ($urandom_range(0, 9))
        0, 1, 2, 3: begin
          gen.hot_addr(base, imm);
          gen.ld(ra, base, imm);
          gen.alu(OP_ADD, rb, ra, gen.rand_reg());
          if ($urandom_range(0, 1) != 0) gen.alu(OP_XOR, gen.rand_reg(), rb, ra);
        end
        4: begin
          gen.ld(ra, 0, 512 + 8 * $urandom_range(0, 31));
          gen.alu(OP_AND, ADDR_REG, ra, MASK_REG);
          gen.ld(rb, ADDR_REG, 8 * $urandom_range(0, 31));
        end
        5: gen.rand_store(1'b0);
        6: begin
          gen.ld(ra, 0, 512 + 8 * $urandom_range(0, 31));
          gen.hot_addr(base, imm);
          gen.st(base, ra, imm);
        end
        7: begin
          gen.ld(ra, 0, 512 + 8 * $urandom_range(0, 31));
          gen.mul(rb, ra, gen.rand_reg());
        end
        default: gen.rand_alu();
      endcase
    end
    gen.jump_to(top);
  endtask

  // every cancel is compared with the true dependence by the cluster model
  task automatic test_mem_cancel();
    for (int t = 0; t < NUM_THREADS; t++) begin
      mem_chain_program(t, 200);
      env.fe_bubble_pct[t] = 10;
    end
    env.mem.miss_pct = 25;
    env.mem.bank_pct = 10;
    env.mem.fill_min = 4;
    env.mem.fill_max = 30;
    mem_plusargs();
    reset_dut(8);
    // at these miss rates the reset REPLAY setting keeps speculation off for most
    // of the run, so the rate backoff is disabled here and left to mem_replay_storm
    begin
      logic err;
      u_apb.write(12'h024, 32'h0, 4'b0011, err);
      env.check(!err, "REPLAY write raised PSLVERR");
    end
    run(20000);
    mem_report();
    if (LOAD_SPEC_EN)
      env.check(env.cancels >= 200, $sformatf("only %0d cancels", env.cancels));
    else env.check(env.cancels == 0, $sformatf("%0d cancels without load-hit speculation", env.cancels));
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_retired(t, 2000);
      mem_expect_loads(t, 300);
    end
    mem_final_check();
  endtask

  // an older branch mispredicts while a younger load misses and its dependents are cancelled
  task automatic test_mem_miss_squash();
    wb_prog_gen gen;
    gen_weights_t w;
    int top;
    int branch;
    int base;
    int imm;
    gen = new(env.prog[0]);
    gen.mem_setup();
    gen.li(10, 7);
    gen.li(11, 3);
    top = gen.here();
    for (int i = 0; i < 120; i++) begin
      // the branch resolves three or six cycles after the first multiply, so the wrong-path
      // loads issued right behind it report before the kill
      gen.mul(12, 10, 11);
      if ($urandom_range(0, 1) != 0) gen.mul(12, 12, 11);
      branch = gen.here();
      gen.br(OP_BLT, 12, 13, 1, HINT_RANDOM);
      for (int k = $urandom_range(2, 3); k > 0; k--) begin
        gen.ld(5, 0, 512 + 8 * $urandom_range(0, 31));
        gen.alu(OP_ADD, 6, 5, 7);
        gen.alu(OP_XOR, 9, 5, 3);
      end
      gen.hot_addr(base, imm);
      gen.ld(14, base, imm);
      gen.alu(OP_ADD, 8, 14, 6);
      gen.st(0, 8, 512 + 8 * $urandom_range(0, 31));
      gen.patch_branch(branch, gen.here());
      gen.alu(OP_ADDI, 10, 10, -1, $urandom_range(1, 99));
      gen.alu(OP_XOR, 13, 13, 10);
    end
    gen.jump_to(top);
    if (NUM_THREADS > 1) begin
      w = mix_weights(1'b0, 1'b0);
      gen = new(env.prog[1]);
      gen.gen_random(300, w);
      env.fe_bubble_pct[1] = 20;
    end
    env.fe_taken_pct = 50;
    // completion jitter also delays branch resolutions, and so the kill, by one to six cycles
    env.cmpl_jitter_pct = 30;
    env.mem.miss_pct = 70;
    env.mem.bank_pct = 10;
    env.mem.fill_min = 4;
    env.mem.fill_max = 20;
    m_seq_enforce = 1'b1;
    mem_plusargs();
    reset_dut(8);
    // at this miss rate the reset REPLAY setting would keep speculation off for most of
    // the run, and with it every cancel, so the backoff is left to mem_replay_storm
    begin
      logic err;
      u_apb.write(12'h024, 32'h0, 4'b0011, err);
      env.check(!err, "REPLAY write raised PSLVERR");
    end
    run(20000);
    mem_report();
    $display("MEASURE miss squash: %0d cancelled packets covered by a kill within three cycles",
             cancel_then_kill);
    env.check(env.mispredicts >= 300, $sformatf("only %0d mispredicts", env.mispredicts));
    env.check(env.mem.fills_killed >= 20, $sformatf("only %0d pending fills dropped by kills",
                                                    env.mem.fills_killed));
    if (LOAD_SPEC_EN)
      env.check(cancel_then_kill >= 5,
                $sformatf("only %0d cancelled packets were covered by a kill within three cycles",
                          cancel_then_kill));
    expect_retired(0, 2000);
    mem_final_check();
  endtask

  // a branch that compares a loaded value is cancelled on a miss and must not resolve
  task automatic test_mem_miss_branch();
    wb_prog_gen gen;
    int top;
    int base;
    int imm;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      top = gen.here();
      for (int i = 0; i < 150; i++) begin
        gen.hot_addr(base, imm);
        gen.ld(5, base, imm);
        if ($urandom_range(0, 1) != 0) gen.rand_alu();
        gen.br(OP_BLT, 5, gen.rand_reg(), 2, HINT_RANDOM);
        gen.rand_alu();
        gen.rand_alu();
        if ($urandom_range(0, 3) == 0) gen.rand_store(1'b0);
      end
      gen.jump_to(top);
      env.fe_bubble_pct[t] = 10;
    end
    env.fe_taken_pct = 50;
    env.mem.miss_pct = 50;
    env.mem.bank_pct = 10;
    m_seq_enforce = 1'b1;
    mem_plusargs();
    reset_dut(8);
    run(20000);
    mem_report();
    env.check(env.mispredicts >= 300, $sformatf("only %0d mispredicts", env.mispredicts));
    if (LOAD_SPEC_EN)
      env.check(cancel_br >= 50, $sformatf("only %0d cancelled branches", cancel_br));
    for (int t = 0; t < NUM_THREADS; t++) mem_expect_loads(t, 500);
    mem_final_check();
  endtask

  // longest stretch without a speculative first use that still saw non-speculative ones
  function automatic int spec_off_gap(output int gaps, output int on_after);
    longint last_on;
    int off_seen;
    int longest;
    last_on = -1;
    off_seen = 0;
    longest = 0;
    gaps = 0;
    on_after = 0;
    foreach (env.ld_use_cycle[i]) begin
      if (env.ld_use_delta[i] <= LSU_RPT_LAT + 2) begin
        if (last_on >= 0 && off_seen >= 3) begin
          gaps++;
          on_after++;
          if (int'(env.ld_use_cycle[i] - last_on) > longest)
            longest = int'(env.ld_use_cycle[i] - last_on);
        end
        last_on = env.ld_use_cycle[i];
        off_seen = 0;
      end else off_seen++;
    end
    return longest;
  endfunction

  task automatic storm_program(int t);
    wb_prog_gen gen;
    int top;
    gen = new(env.prog[t]);
    gen.mem_setup();
    top = gen.here();
    for (int i = 0; i < 64; i++) begin
      gen.ld(1 + i % 8, 0, 512 + 8 * (i % 32));
      gen.alu(OP_ADD, 9 + i % 8, 1 + i % 8, 0);
    end
    gen.jump_to(top);
  endtask

  // replay storm: the backoff turns speculation off for REPLAY[15:8] x 16 cycles, then on again
  task automatic test_mem_replay_storm();
    logic err;
    logic [31:0] count[3];
    int backoff[2] = '{4, 12};
    int longest;
    int gaps;
    int on_after;
    for (int t = 0; t < NUM_THREADS; t++) begin
      storm_program(t);
      env.fe_bubble_pct[t] = 0;
    end
    env.mem.miss_pct = 60;
    env.mem.bank_pct = 0;
    env.mem.fill_min = 4;
    env.mem.fill_max = 12;
    mem_plusargs();
    reset_dut(8);
    u_apb.read(12'h058, count[0], err);
    for (int phase = 0; phase < 2; phase++) begin
      u_apb.write(12'h024, {16'd0, 8'(backoff[phase]), 8'd4}, 4'b0011, err);
      u_apb.expect_read(12'h024, {16'd0, 8'(backoff[phase]), 8'd4}, 1'b0, "REPLAY");
      env.ld_use_cycle.delete();
      env.ld_use_delta.delete();
      env.ld_use_record = 1'b1;
      run(8000);
      env.ld_use_record = 1'b0;
      u_apb.read(12'h058, count[phase+1], err);
      env.check(!err, "CNT_REPLAY read raised PSLVERR");
      longest = spec_off_gap(gaps, on_after);
      $display("MEASURE replay storm: REPLAY backoff %0d (%0d cycles), CNT_REPLAY %0d to %0d, %0d cancels seen, %0d load first uses, %0d speculation-off stretches, longest %0d cycles",
               backoff[phase], 16 * backoff[phase], count[phase], count[phase+1], env.cancels,
               env.ld_use_cycle.size(), gaps, longest);
      env.check(count[phase+1] > count[phase],
                $sformatf("CNT_REPLAY did not move (%0d to %0d) in a replay storm", count[phase],
                          count[phase+1]));
      env.check(gaps >= 2 && on_after >= 2,
                $sformatf("backoff %0d: speculation was not seen turning off and on again (%0d stretches)",
                          backoff[phase], gaps));
      env.check(longest >= 16 * backoff[phase] && longest <= 16 * backoff[phase] + 400,
                $sformatf("backoff %0d: longest stretch without speculation %0d cycles, expected %0d to %0d",
                          backoff[phase], longest, 16 * backoff[phase], 16 * backoff[phase] + 400));
    end
    mem_report();
  endtask

  // MMIO loads and fences execute at the head while the other thread runs
  task automatic test_mem_mmio_head();
    wb_prog_gen gen;
    gen_weights_t w;
    int top;
    gen = new(env.prog[0]);
    gen.mem_setup();
    top = gen.here();
    for (int i = 0; i < 120; i++) begin
      case ($urandom_range(0, 9))
        0, 1: gen.mmio_load();
        2: gen.fence();
        3, 4: gen.rand_load(1'b0);
        5: gen.rand_store(1'b0);
        default: gen.rand_alu();
      endcase
    end
    gen.jump_to(top);
    if (NUM_THREADS > 1) begin
      w = mix_weights(1'b0, 1'b0);
      gen = new(env.prog[1]);
      gen.mem_setup();
      gen.gen_mixed(600, w, 10, 6, 0, 0, 0);
      env.fe_bubble_pct[1] = 10;
    end
    env.mem.miss_pct = 10;
    env.mem.bank_pct = 5;
    mem_plusargs();
    reset_dut(8);
    run(20000);
    mem_report();
    env.check(env.refm[0].mmio_loads >= 40, $sformatf("only %0d MMIO loads retired",
                                                      env.refm[0].mmio_loads));
    env.check(env.mem.fences >= 20, $sformatf("only %0d fences issued", env.mem.fences));
    env.check(env.mem.mmio_perform <= env.refm[0].mmio_loads + 1,
              $sformatf("%0d MMIO performs for %0d retired MMIO loads", env.mem.mmio_perform,
                        env.refm[0].mmio_loads));
    if (NUM_THREADS > 1) expect_retired(1, 3000);
    mem_final_check();
  endtask

  // MMIO loads among mispredicts and interrupts, each performed exactly once
  task automatic test_mem_mmio_once();
    wb_prog_gen gen;
    int top;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      top = gen.here();
      for (int i = 0; i < 80; i++) begin
        gen.mmio_load();
        gen.br(4'($urandom_range(0, 3)), gen.rand_reg(), gen.rand_reg(), 2, HINT_RANDOM);
        gen.rand_alu();
        gen.rand_load(1'b0);
        if ($urandom_range(0, 2) == 0) gen.div(gen.rand_reg(), gen.rand_reg(), gen.rand_reg());
        gen.rand_alu();
      end
      gen.jump_to(top);
      env.irq_enable[t] = 1'b1;
      env.fe_bubble_pct[t] = 10;
    end
    env.irq_gap_min = 200;
    env.irq_gap_max = 600;
    env.irq_max_latency = 400;
    env.fe_taken_pct = 50;
    env.mem.miss_pct = 20;
    mem_plusargs();
    reset_dut(8);
    run(25000);
    mem_report();
    for (int t = 0; t < NUM_THREADS; t++) begin
      env.check(env.refm[t].mmio_loads >= 40, $sformatf("thread %0d retired only %0d MMIO loads",
                                                        t, env.refm[t].mmio_loads));
      env.check(env.irq_count[t] >= 5, $sformatf("thread %0d took only %0d interrupts", t,
                                                 env.irq_count[t]));
    end
    begin
      longint retired_mmio;
      retired_mmio = 0;
      for (int t = 0; t < NUM_THREADS; t++) retired_mmio += env.refm[t].mmio_loads;
      env.check(env.mem.mmio_perform <= retired_mmio + NUM_THREADS,
                $sformatf("%0d MMIO performs for %0d retired MMIO loads", env.mem.mmio_perform,
                          retired_mmio));
    end
  endtask

  // a store whose address waits on multiplies is passed by a younger load of its address
  task automatic test_mem_ordv();
    wb_prog_gen gen;
    gen_weights_t w;
    int top;
    int slot;
    gen = new(env.prog[0]);
    gen.mem_setup();
    top = gen.here();
    for (int i = 0; i < 100; i++) begin
      slot = 8 * $urandom_range(0, 15);
      // the random micro-ops below may overwrite x25, so the factor is set in every pass
      gen.li(25, 1);
      gen.li(20, 512 + slot);
      gen.mul(24, 20, 25);
      gen.mul(24, 24, 25);
      gen.st(24, gen.rand_reg(), 0);
      gen.rand_alu();
      gen.ld(5, 0, 512 + slot);
      gen.alu(OP_ADD, 6, 5, 6);
      if ($urandom_range(0, 1) != 0) gen.rand_load(1'b0);
    end
    gen.jump_to(top);
    if (NUM_THREADS > 1) begin
      w = mix_weights(1'b0, 1'b0);
      gen = new(env.prog[1]);
      gen.gen_random(300, w);
      env.fe_bubble_pct[1] = 10;
    end
    env.mem.miss_pct = 5;
    mem_plusargs();
    reset_dut(8);
    run(20000);
    mem_report();
    env.check(env.mem.ordv_sent >= 50, $sformatf("only %0d ordering violations sent",
                                                 env.mem.ordv_sent));
    env.check(order_kills[0] >= 30, $sformatf("only %0d ordering-violation kills", order_kills[0]));
    if (NUM_THREADS > 1) begin
      $display("MEASURE ordv: thread 1 renamed within 12 cycles after %0d of %0d thread 0 ordering flushes",
               order_windows_other_ran, order_windows);
      env.check(order_kills[1] == 0, $sformatf("thread 1 killed %0d times for ordering violations",
                                               order_kills[1]));
      env.check(order_windows_other_ran * 10 >= order_windows * 8,
                $sformatf("thread 1 renamed after only %0d of %0d ordering flushes of thread 0",
                          order_windows_other_ran, order_windows));
      expect_retired(1, 4000);
    end
    expect_retired(0, 1000);
    mem_final_check();
  endtask

  // cluster errors roll both threads back while stores wait for release
  task automatic test_mem_store_rollback();
    gen_weights_t w;
    wb_prog_gen gen;
    longint rollbacks;
    w = mix_weights(1'b0, 1'b0);
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      gen.gen_mixed(600, w, 10, 20, 0, 0, 0);
      env.fe_bubble_pct[t] = 5;
    end
    env.mem.miss_pct = 10;
    env.rollback_ok = 1'b1;
    // the forced untagged errors are deposited by the test itself, so the error
    // monitors must expect rollback kills and held hardening points
    err_setup();
    mem_plusargs();
    reset_dut(8);
    rollbacks = 0;
    for (int i = 0; i < 20; i++) begin
      run($urandom_range(300, 700));
      force i_cluster_err = 1'b1;
      @(posedge i_clk);
      release i_cluster_err;
      repeat (40) begin
        @(posedge i_clk);
        rollbacks += $countones(o_rt_rollback);
      end
    end
    mem_report();
    $display("MEASURE store rollback: %0d rollbacks, %0d retired stores dropped by a kill",
             rollbacks, env.mem.store_kills);
    env.check(rollbacks >= 10, $sformatf("only %0d rollbacks for 20 cluster errors", rollbacks));
    env.check(env.mem.store_kills >= 5,
              $sformatf("only %0d retired, unreleased stores dropped by rollback kills",
                        env.mem.store_kills));
    mem_final_check();
  endtask

  task automatic test_mem_rand();
    wb_prog_gen gen;
    gen_weights_t w;
    w = mix_weights(!$test$plusargs("no_exc"), 1'b1);
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      gen.gen_mixed(1500, w, 12, 8, 1, 1, (FP_EN && !$test$plusargs("no_fp")) ? 8 : 0);
      env.fe_bubble_pct[t] = 20;
      env.irq_enable[t] = 1'b1;
    end
    env.irq_gap_min = 300;
    env.irq_gap_max = 1500;
    env.irq_max_latency = 400;
    env.fe_taken_pct = 40;
    env.cmpl_jitter_pct = 20;
    env.div_min = 4;
    env.div_max = 30;
    env.mem.miss_pct = 20;
    env.mem.bank_pct = 5;
    mem_plusargs();
    reset_dut(8);
    run(30000);
    mem_report();
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_retired(t, 3000);
      mem_expect_loads(t, 300);
    end
    mem_final_check();
  endtask

  // without load-hit speculation a dependent issues no earlier than three cycles after the hit report
  task automatic test_mem_nospec_wake();
    int early;
    if (LOAD_SPEC_EN) begin
      env.fail("mem_nospec_wake needs the build without load-hit speculation");
      return;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      storm_program(t);
      env.fe_bubble_pct[t] = 0;
    end
    env.mem.miss_pct = 30;
    env.ld_use_record = 1'b1;
    mem_plusargs();
    reset_dut(8);
    run(10000);
    mem_report();
    early = 0;
    foreach (env.ld_use_delta[i]) if (env.ld_use_delta[i] < LSU_RPT_LAT + 3) early++;
    $display("MEASURE nospec: %0d first uses of load hits, %0d earlier than %0d cycles",
             env.ld_use_delta.size(), early, LSU_RPT_LAT + 3);
    env.check(env.ld_use_delta.size() >= 300, $sformatf("only %0d first uses of load hits",
                                                        env.ld_use_delta.size()));
    env.check(env.cancels == 0, $sformatf("%0d cancels", env.cancels));
  endtask
