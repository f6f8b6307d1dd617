  // exception, pc and load-shadow monitors
  typedef struct {
    longint cyc;
    int tid;
    vaddr_t pc;
  } take_rec_t;

  int exc_pair_cycles;
  int exc_head_tight;
  longint last_rt_report[NUM_THREADS];
  longint pc_dst_issue[int];
  int pc_b2b;
  int br_with_retire;
  int rt_cycles;
  vaddr_t spec_dep_pc[vaddr_t];
  take_rec_t recent_takes[$];
  int spec_rpt[3];
  int spec_report_cycle_deps;
  int spec_stage_deps;
  int fp_cancels;
  logic [NUM_THREADS-1:0] irq_retired;
  int irq_traps_after_retire;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) last_rt_report[t] = -1;
      irq_retired = '0;
      pc_dst_issue.delete();
      recent_takes.delete();
    end else begin
      automatic int excs = 0;

      // exceptions on several ports, and on the head micro-op right behind a retire
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_cmpl_valid[p] && i_cmpl[p].exc && !i_cmpl[p].res_err &&
            int'(i_cmpl[p].tid) < NUM_THREADS) begin
          automatic int t = int'(i_cmpl[p].tid);
          automatic int k = int'(i_cmpl[p].seq);
          excs++;
          if (last_rt_report[t] >= cyc - 1 && m_live[t].exists(k) &&
              m_live[t][k].uop.pc == env.refm[t].pc)
            exc_head_tight++;
        end
      end
      if (excs >= 2) exc_pair_cycles++;

      // interrupt traps of a thread that retired while its request was pending
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (o_trap_valid[t] && o_trap[t].kind == TK_INTERRUPT && irq_retired[t])
          irq_traps_after_retire++;
        if (o_trap_valid[t] || !i_irq[t]) irq_retired[t] = 1'b0;
        else if (o_rt_valid != '0 && o_rt_tid == tid_t'(t)) irq_retired[t] = 1'b1;
      end
      if (o_rt_valid != '0 && int'(o_rt_tid) < NUM_THREADS) begin
        last_rt_report[o_rt_tid] = cyc;
        rt_cycles++;
      end

      // dependents issued in the cycle after a producer that reads its pc
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!o_iss_valid[p] || int'(o_iss_pkt[p].tid) >= NUM_THREADS) continue;
        for (int s = 0; s < NUM_SRC; s++)
          if (o_iss_pkt[p].src_valid[s] && pc_dst_issue.exists(int'(o_iss_pkt[p].src[s])) &&
              pc_dst_issue[int'(o_iss_pkt[p].src[s])] == cyc - 1)
            pc_b2b++;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic int t = int'(o_iss_pkt[p].tid);
        automatic int k = int'(o_iss_pkt[p].seq);
        if (o_iss_valid[p] && t < NUM_THREADS && o_iss_pkt[p].dst_valid && m_live[t].exists(k) &&
            m_live[t][k].uop.pc_used)
          pc_dst_issue[int'(o_iss_pkt[p].dst)] = cyc;
      end
      if (o_iss_valid[P_ALUBR] && o_iss_pkt[P_ALUBR].cls == CL_BR && o_rt_valid != '0)
        br_with_retire++;

      // lanes taken in the last three cycles, and the dependents among them of a load that
      // reports a miss or a bank conflict now
      while (recent_takes.size() > 0 && recent_takes[0].cyc < cyc - 2)
        void'(recent_takes.pop_front());
      for (int t = 0; t < NUM_THREADS; t++)
        for (int l = 0; l < RENAME_W; l++)
          if (o_dec_ready[t][l] && i_dec_valid[t][l])
            recent_takes.push_back('{cyc: cyc, tid: t, pc: i_dec_uop[t][l].pc});
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        automatic int t = int'(i_lsu_rpt[m].tid);
        automatic int k = int'(i_lsu_rpt[m].seq);
        if (!i_lsu_rpt_valid[m] || t >= NUM_THREADS) continue;
        if (int'(i_lsu_rpt[m].kind) < 3) spec_rpt[i_lsu_rpt[m].kind]++;
        if (i_lsu_rpt[m].kind == LSU_HIT || !m_live[t].exists(k) ||
            !spec_dep_pc.exists(m_live[t][k].uop.pc))
          continue;
        foreach (recent_takes[i])
          if (recent_takes[i].tid == t && recent_takes[i].pc == spec_dep_pc[m_live[t][k].uop.pc]) begin
            spec_stage_deps++;
            if (recent_takes[i].cyc == cyc) spec_report_cycle_deps++;
          end
      end
      if (o_iss_cancel[P_FP0] || o_iss_cancel[P_FP1]) fp_cancels++;
    end
  end

  // A load page fault and a CSR exception meet on MEM and ALU/BR. Both hang off one root, and
  // the hops before the CSR shift its completion a cycle at a time, so some iterations complete
  // both in the same cycle, at or near the head.
  task automatic test_exc_head();
    wb_prog_gen gen;
    int top;
    int hops;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.li(20, int'(FAULT_BASE));
      top = gen.here();
      for (int i = 0; i < 120; i++) begin
        gen.li(21, i + 1);
        gen.alu(OP_ADD, 24, 20, 21);
        hops = i % 4;
        if (i % 2 == 0) gen.ld(22, 24, 8 * (i % 64));
        gen.mul(23, 21, 21);
        for (int h = 0; h < hops; h++) gen.alu(OP_ADDI, 23, 23, -1, 1);
        gen.exc_op(4 + i % 4, 23, i);
        if (i % 2 == 1) gen.ld(22, 24, 8 * (i % 64));
        for (int k = 0; k < i % 5; k++) gen.alu(OP_ADDI, 1 + k, 0, -1, i);
      end
      gen.jump_to(top);
      env.fe_bubble_pct[t] = 0;
    end
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    reset_dut(8);
    run(20000);
    $display("cycles with exceptions on two ports: %0d, exceptions on the head right behind a retire: %0d",
             exc_pair_cycles, exc_head_tight);
    for (int t = 0; t < NUM_THREADS; t++)
      env.check(env.refm[t].traps >= 100, $sformatf("thread %0d took only %0d exceptions", t,
                                                    env.refm[t].traps));
    env.check(exc_pair_cycles >= 10, $sformatf("only %0d cycles with exceptions on two ports",
                                              exc_pair_cycles));
    env.check(exc_head_tight >= 20, $sformatf("only %0d exceptions reached the head without a bubble",
                                             exc_head_tight));
  endtask

  // AUIPC and jump-and-link feeding 1-cycle dependents, two pc reads in a row
  task automatic test_pc_b2b();
    wb_prog_gen gen;
    int top;
    m_seq_enforce = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      top = gen.here();
      for (int i = 0; i < 300; i++) begin
        case (i % 3)
          0: begin
            gen.auipc(1 + i % 8, 16 * i - 2048);
            gen.alu(OP_ADD, 10 + i % 8, 1 + i % 8, 9);
          end
          1: begin
            gen.br(OP_JAL, -1, -1, 1, HINT_TAKEN, 2 + i % 7);
            gen.alu(OP_ADDI, 18, 2 + i % 7, -1, i);
          end
          default: begin
            gen.auipc(3, i);
            gen.auipc(4, -i);
            gen.alu(OP_SUB, 5, 3, 4);
            gen.alu(OP_XOR, 6, 5, 3);
          end
        endcase
      end
      gen.jump_to(top);
      env.fe_bubble_pct[t] = 0;
    end
    reset_dut(8);
    run(8000);
    $display("dependents issued the cycle after a pc-reading producer: %0d, pc readers off ALU/BR: %0d",
             pc_b2b, pc_used_off_port);
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 4000);
    env.check(pc_b2b >= 500, $sformatf("only %0d back-to-back dependents of pc readers", pc_b2b));
    env.check(m_seq_miss == 0, $sformatf("%0d issue packets matched no renamed micro-op",
                                         m_seq_miss));
  endtask

  // every group ends in a correctly predicted branch whose target comes from its pc, so
  // ALU/BR reads the pc copy while retire reads the head row in most cycles
  task automatic test_br_retire();
    wb_prog_gen gen;
    int top;
    m_seq_enforce = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      top = gen.here();
      for (int i = 0; i < 512; i++) begin
        for (int k = 0; k < 3; k++) gen.alu(OP_ADDI, 1 + (3 * i + k) % 29, 0, -1, i);
        if (i % 2 == 0) gen.br(OP_BEQ, 0, 0, 1, HINT_TAKEN);
        else gen.br(OP_BNE, 0, 0, 1, HINT_NOT_TAKEN);
      end
      gen.jump_to(top);
      env.fe_bubble_pct[t] = 0;
    end
    reset_dut(8);
    run(8000);
    $display("branches issued in a cycle with a retire: %0d of %0d retire cycles, mispredicts %0d",
             br_with_retire, rt_cycles, env.mispredicts);
    env.check(env.mispredicts == 0, $sformatf("%0d mispredicts of correctly predicted branches",
                                              env.mispredicts));
    env.check(br_with_retire >= 4000, $sformatf("only %0d branches issued beside a retire",
                                                br_with_retire));
    env.check(m_seq_miss == 0, $sformatf("%0d issue packets matched no renamed micro-op",
                                         m_seq_miss));
  endtask

  // The wakeup and the completion of the divide of thread 0 at pc are dropped in the cluster
  // once it issues, so the divide stays at the head and its port stays busy until a kill. Only
  // the divide that retires next is dropped, because a wrong-path copy of it is killed anyway.
  task automatic drop_divide(vaddr_t pc, int max_cycles, output bit dropped);
    seq_t seq;
    dropped = 1'b0;
    for (int c = 0; c < max_cycles && !dropped; c++) begin
      @(negedge i_clk);
      if (env.refm[0].pc != pc) continue;
      for (int w = u_cluster.wakes.size() - 1; w >= 0 && !dropped; w--) begin
        automatic int k = int'(u_cluster.wakes[w].seq);
        if (u_cluster.wakes[w].tid == tid_t'(0) && m_live[0].exists(k) &&
            m_live[0][k].uop.pc == pc) begin
          seq = u_cluster.wakes[w].seq;
          u_cluster.wakes.delete(w);
          dropped = 1'b1;
        end
      end
    end
    if (!dropped) return;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = u_cluster.pending[p].size() - 1; i >= 0; i--)
        if (u_cluster.pending[p][i].cmpl.tid == tid_t'(0) && u_cluster.pending[p][i].cmpl.seq == seq)
          u_cluster.pending[p].delete(i);
  endtask

  // A divide is lost in the cluster three times. Each time the thread must be flushed at the
  // head and refetched at the divide, which then executes again.
  task automatic test_hang_head();
    localparam int HANGS = 3;
    wb_prog_gen gen;
    int top;
    int flushes;
    logic [31:0] data;
    logic err;
    vaddr_t hung_pc;
    bit dropped;
    gen = new(env.prog[0]);
    gen.li(10, 5000);
    gen.li(11, 3);
    top = gen.here();
    hung_pc = env.prog[0].base + vaddr_t'(4 * gen.here());
    gen.div(12, 10, 11);
    gen.alu(OP_ADD, 13, 12, 12);
    for (int i = 0; i < 40; i++) gen.li(1 + i % 9, i);
    gen.alu(OP_ADDI, 10, 13, -1, 7);
    gen.jump_to(top);
    env.fe_bubble_pct[0] = 0;
    for (int t = 1; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    env.div_min = 10;
    env.div_max = 20;
    env.hang_limit = 20000;
    err_setup();
    reset_dut(8);
    u_apb.write(12'h028, 32'd400, 4'b0011, err);
    env.check(!err, "HANG write raised PSLVERR");
    run(500);

    flushes = 0;
    for (int h = 0; h < HANGS; h++) begin
      automatic bit seen = 1'b0;
      drop_divide(hung_pc, 2000, dropped);
      env.check(dropped, $sformatf("hang %0d: no divide issued", h));
      if (!dropped) break;
      for (int c = 0; c < 15000 && !seen; c++) begin
        @(posedge i_clk);
        if (o_kill[0].valid && o_kill[0].refetch && o_kill[0].pc == hung_pc) seen = 1'b1;
      end
      env.check(seen, $sformatf("hang %0d: no flush and refetch at pc %h within 15000 cycles",
                                h, hung_pc));
      if (!seen) break;
      flushes++;
      run(300);
    end
    $display("head-hang flushes: %0d of %0d lost divides", flushes, HANGS);
    env.check(o_rt_ckstop == '0, "a head hang ended in check-stop");
    u_apb.read(12'h050, data, err);
    env.check(!err && data >= 32'(flushes), $sformatf("CNT_CE %0d after %0d head-hang flushes",
                                                     data, flushes));
    expect_retired(0, 1000);
  endtask

  // Each pass of thread 0 loses its divide, which stays at the head, and a younger branch that
  // waits on a chain of adds mispredicts. The chain grows by one add a pass, so the mispredict
  // moves across the cycle in which the hang limit flushes the head, and some flush requests
  // meet the mispredict in one cycle. A flush that loses must be requested again, so every lost
  // divide ends in a refetch at its pc.
  task automatic test_hang_collide();
    localparam int HANG = 40;
    localparam int SPREAD = 8;
    localparam int PASSES = 2 * (2 * SPREAD + 1);
    wb_prog_gen gen;
    int branch;
    int chain;
    int flushed;
    int near;
    vaddr_t div_pc[PASSES];
    longint mispredict;
    logic [31:0] data;
    logic err;
    bit dropped;
    err_setup();
    clear_programs();

    // the branch is fetched not taken and skips the wrong path when it resolves
    gen = new(env.prog[0]);
    gen.li(10, 100000);
    gen.li(11, 7);
    for (int i = 0; i < PASSES; i++) begin
      div_pc[i] = env.prog[0].base + vaddr_t'(4 * gen.here());
      gen.div(12, 10, 11);
      gen.alu(OP_ADD, 13, 12, 12);
      chain = HANG - 2 - SPREAD + i % (2 * SPREAD + 1);
      gen.alu(OP_ADDI, 14, 0, -1, 1);
      for (int k = 1; k < chain; k++) gen.alu(OP_ADDI, 14, 14, -1, 1);
      branch = gen.here();
      gen.br(OP_BNE, 14, 0, 1, HINT_NOT_TAKEN);
      for (int k = 0; k < 8; k++) gen.li(1 + k, k);
      gen.patch_branch(branch, gen.here());
      for (int k = 0; k < 8; k++) gen.alu(OP_ADDI, 15 + k, 0, -1, k);
    end
    gen_epilogue(gen);
    env.fe_bubble_pct[0] = 0;
    for (int t = 1; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    env.div_min = 30;
    env.div_max = 30;
    reset_dut(8);
    u_apb.write(12'h028, 32'(HANG), 4'b0011, err);
    env.check(!err, "HANG write raised PSLVERR");

    flushed = 0;
    near = 0;
    for (int i = 0; i < PASSES; i++) begin
      automatic bit seen = 1'b0;
      drop_divide(div_pc[i], 2000, dropped);
      env.check(dropped, $sformatf("pass %0d: its divide never issued", i));
      if (!dropped) break;

      // the flush and its refetch at the divide
      mispredict = -1;
      for (int c = 0; c < 6 * HANG + 200 && !seen; c++) begin
        @(posedge i_clk);
        if (i_br_valid && i_br.tid == tid_t'(0) && i_br.mispredict) mispredict = cyc;
        if (o_kill[0].valid && o_kill[0].refetch && o_kill[0].reason == KR_REBUILD &&
            o_kill[0].pc == div_pc[i])
          seen = 1'b1;
      end
      if (seen) flushed++;
      if (seen && mispredict >= cyc - 4) near++;
      env.check(seen, $sformatf("pass %0d, chain of %0d adds, last mispredict in cycle %0d: no flush and refetch at pc %h",
                                i, HANG - 2 - SPREAD + i % (2 * SPREAD + 1), mispredict,
                                div_pc[i]));
      if (env.verbose)
        env.note($sformatf("pass %0d mispredict %0d refetch %0d", i, mispredict, seen ? cyc : -1));
      if (!seen) break;
    end
    run_until_done(20000);
    $display("head-hang flushes %0d of %0d lost divides, %0d with a mispredict in the last four cycles",
             flushed, PASSES, near);
    expect_done(0);
    env.check(near >= 2, $sformatf("only %0d flushes met a mispredict", near));
    env.check(o_rt_ckstop == '0, "a head hang ended in check-stop");
    u_apb.read(12'h050, data, err);
    env.check(!err && data >= 32'(flushed), $sformatf("CNT_CE %0d after %0d head-hang flushes",
                                                     data, flushed));
  endtask

  // Each load feeds an integer, an FP and a load dependent in its shadow, and one more
  // dependent is placed a varying distance behind it, so that some are renamed while the load
  // reports. Cancels are judged packet by packet against the cluster's own readiness record.
  task automatic test_spec_chain();
    wb_prog_gen gen;
    int top;
    int load_idx;
    logic err;
    if (!FP_EN) begin
      env.fail("spec_chain needs a build with FP");
      return;
    end
    spec_dep_pc.delete();
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      top = gen.here();
      for (int i = 0; i < 150; i++) begin
        load_idx = gen.here();
        gen.ld(5, 0, 512 + 8 * (i % 32));
        gen.alu(OP_ADD, 6, 5, 7);
        gen.fcvt(OP_FCVT_IF, 3, 5);
        gen.fop(CL_FMA, OP_FADD, 4, 3, 1);
        gen.ld(9, 5, 0);
        gen.alu(OP_XOR, 8, 9, 6);
        for (int k = 0; k < 8 + i % 24; k++) gen.alu(OP_ADDI, 10 + k % 8, 0, -1, k);
        spec_dep_pc[env.prog[t].base + vaddr_t'(4 * load_idx)] =
            env.prog[t].base + vaddr_t'(4 * gen.here());
        gen.alu(OP_ADD, 18, 5, 6);
      end
      gen.jump_to(top);
      env.fe_bubble_pct[t] = 0;
    end
    env.mem.miss_pct = 20;
    env.mem.bank_pct = 10;
    env.mem.fill_min = 4;
    env.mem.fill_max = 20;
    reset_dut(8);
    u_apb.write(12'h024, 32'h0, 4'b0011, err);
    env.check(!err, "REPLAY write raised PSLVERR");
    run(15000);
    $display("load reports hit %0d, miss %0d, bank %0d; cancels %0d (loads %0d, FP ports %0d); dependents renamed in the report cycle %0d, in D0 to D2 %0d",
             spec_rpt[LSU_HIT], spec_rpt[LSU_MISS], spec_rpt[LSU_BANK], env.cancels, cancel_load,
             fp_cancels, spec_report_cycle_deps, spec_stage_deps);
    env.check(spec_rpt[LSU_MISS] >= 200 && spec_rpt[LSU_BANK] >= 100,
              $sformatf("only %0d misses and %0d bank conflicts", spec_rpt[LSU_MISS],
                        spec_rpt[LSU_BANK]));
    env.check(env.cancels == env.cancels_justified,
              $sformatf("%0d cancels, %0d of them on a source that was not ready", env.cancels,
                        env.cancels_justified));
    env.check(cancel_load >= 50, $sformatf("only %0d cancelled loads", cancel_load));
    env.check(fp_cancels >= 50, $sformatf("only %0d cancels on the FP ports", fp_cancels));
    env.check(spec_report_cycle_deps >= 10,
              $sformatf("only %0d dependents renamed in their load's report cycle",
                        spec_report_cycle_deps));
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 3000);
    mem_final_check();
  endtask

  // A younger branch without a checkpoint resolves behind a chain of adds and starts a walk
  // over the wrong path that fills the thread's share of the reorder buffer. The older branch,
  // which holds a checkpoint, waits on a divide whose latency is spread over that walk. The
  // chain cannot use multiplies, because the divide holds ALU/MUL/DIV until its wakeup.
  task automatic test_ckpt_ends_walk();
    localparam int CHAIN = 24;
    wb_prog_gen gen;
    int top;
    int older;
    int younger;
    int ended;
    int walks;
    bit walking;
    seq_t walk_seq;
    gen = new(env.prog[0]);
    top = gen.here();
    gen.li(10, 100000);
    gen.li(11, 7);
    gen.div(12, 10, 11);
    older = gen.here();
    gen.br(OP_BNE, 12, 0, 1, HINT_NOT_TAKEN);
    for (int k = 1; k < NUM_CKPT; k++) begin
      gen.br(OP_BEQ, 12, 0, 2, HINT_NOT_TAKEN);
      gen.alu(OP_ADDI, 13, 12, -1, k);
    end
    gen.alu(OP_ADDI, 20, 10, -1, 1);
    for (int k = 1; k < CHAIN; k++) gen.alu(OP_ADDI, 20, 20, -1, 1);
    younger = gen.here();
    gen.br(OP_BEQ, 20, 20, 1, HINT_NOT_TAKEN);
    for (int k = 0; k < 200; k++) gen.li(1 + k % 9, k);
    gen.patch_branch(younger, gen.here());
    gen.jump_to(top);
    gen.patch_branch(older, gen.here());
    for (int k = 0; k < 8; k++) gen.alu(OP_ADD, 1 + k, 12, 20);
    gen.jump_to(top);
    env.fe_bubble_pct[0] = 0;
    for (int t = 1; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    env.div_min = CHAIN + NUM_CKPT - 6;
    env.div_max = env.div_min + 30;
    reset_dut(8);

    ended = 0;
    walks = 0;
    walking = 1'b0;
    for (int c = 0; c < 12000; c++) begin
      @(posedge i_clk);
      if ((o_dec_ready[0] & i_dec_valid[0]) != '0) walking = 1'b0;
      if (o_kill[0].valid && o_kill[0].reason == KR_MISPREDICT) begin
        if (walking && seq_older(o_kill[0].seq, walk_seq)) begin
          ended++;
          walking = 1'b0;
        end else if (!t2_has_ckpt[0]) begin
          walks++;
          walking = 1'b1;
          walk_seq = o_kill[0].seq;
        end
      end
    end
    $display("walks %0d, ended by an older mispredict with a checkpoint before the next rename: %0d",
             walks, ended);
    env.check(ended >= 5, $sformatf("only %0d walks ended by an older checkpoint copy", ended));
    expect_retired(0, 1000);
  endtask
