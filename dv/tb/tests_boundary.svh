  // instruction boundaries under ordering kills, head flushes and interrupts

  localparam int ORD_BASE = 2048;
  localparam int ORD_OTHER = 1024;
  localparam int ORD_PASSES = 64;
  localparam int ORD_MIN_CASES = 10;
  localparam logic [IMM_W-1:0] ORD_MARK = 32'h0000_0abc;

  bit ord_watch;
  int ord_load_pos;
  vaddr_t ord_pc_of[int];
  int ord_load_addr[int];
  bit ord_first_seen[int];
  bit ord_pending;
  seq_t ord_first;
  seq_t ord_load;
  vaddr_t ord_pc;
  longint ord_report;
  vaddr_t ord_await_pc[$];
  longint ord_await_kill[$];
  int ord_cases[RENAME_W];
  int ord_kills;
  int ord_delay_min;
  int ord_delay_max;

  function automatic void ord_forget(seq_t kill_seq);
    int doomed[$];
    foreach (ord_load_addr[s]) if (seq_killed(seq_t'(s), kill_seq)) doomed.push_back(s);
    foreach (doomed[i]) ord_load_addr.delete(doomed[i]);
    doomed.delete();
    foreach (ord_first_seen[s]) if (seq_killed(seq_t'(s), kill_seq)) doomed.push_back(s);
    foreach (doomed[i]) ord_first_seen.delete(doomed[i]);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ord_pending = 1'b0;
      ord_load_addr.delete();
      ord_first_seen.delete();
      ord_await_pc.delete();
      ord_await_kill.delete();
    end else if (ord_watch) begin
      // the first micro-op and the named load of each instance, by their packets
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (o_iss_valid[p] && o_iss_pkt[p].tid == '0) begin
          if (o_iss_pkt[p].cls == CL_LOAD && ord_pc_of.exists(int'(o_iss_pkt[p].imm)))
            ord_load_addr[int'(o_iss_pkt[p].seq)] = int'(o_iss_pkt[p].imm);
          if (o_iss_pkt[p].cls == CL_ALU && o_iss_pkt[p].imm == ORD_MARK)
            ord_first_seen[int'(o_iss_pkt[p].seq)] = 1'b1;
        end
      end

      // nothing of the instance retires before its kill, and its refetch retires
      if (o_rt_valid != '0 && o_rt_tid == '0) begin
        for (int l = 0; l < RETIRE_W; l++) begin
          if (!o_rt_valid[l]) continue;
          if (ord_pending && !seq_older(o_rt_lane[l].seq, ord_first) &&
              !seq_older(ord_load, o_rt_lane[l].seq))
            env.fail($sformatf("seq %0d of the instruction at pc %h retired before the kill of its ordering violation on seq %0d",
                               o_rt_lane[l].seq, ord_pc, ord_load));
          for (int i = ord_await_pc.size() - 1; i >= 0; i--) begin
            if (ord_await_pc[i] == o_rt_lane[l].pc) begin
              ord_await_pc.delete(i);
              ord_await_kill.delete(i);
            end
          end
          ord_load_addr.delete(int'(o_rt_lane[l].seq));
          ord_first_seen.delete(int'(o_rt_lane[l].seq));
        end
      end

      // the first kill after the report
      if (o_kill[0].valid) begin
        if (ord_pending) begin
          env.check(o_kill[0].reason == KR_ORDER && o_kill[0].seq == ord_first &&
                    o_kill[0].refetch && o_kill[0].pc == ord_pc,
                    $sformatf("ordering violation on seq %0d (micro-op %0d, lane %0d) in cycle %0d: kill seq %0d reason %0d refetch %0d pc %h in cycle %0d, expected seq %0d (micro-op 0, lane %0d) reason %0d refetch at pc %h",
                              ord_load, ord_load_pos, ord_load[LANE_W-1:0], ord_report,
                              o_kill[0].seq, o_kill[0].reason, o_kill[0].refetch, o_kill[0].pc,
                              cyc, ord_first, ord_first[LANE_W-1:0], KR_ORDER, ord_pc));
          if (int'(cyc - ord_report) < ord_delay_min) ord_delay_min = int'(cyc - ord_report);
          if (int'(cyc - ord_report) > ord_delay_max) ord_delay_max = int'(cyc - ord_report);
          ord_kills++;
          ord_await_pc.push_back(ord_pc);
          ord_await_kill.push_back(cyc);
          ord_pending = 1'b0;
        end
        ord_forget(o_kill[0].seq);
      end

      // a report that this cycle's kill covers is dropped, and a younger one waits behind an older one
      if (i_lsu_ordv_valid && i_lsu_ordv.tid == '0 && ord_load_addr.exists(int'(i_lsu_ordv.seq)) &&
          !(o_kill[0].valid && seq_killed(i_lsu_ordv.seq, o_kill[0].seq)) &&
          (!ord_pending || seq_older(i_lsu_ordv.seq, ord_load))) begin
        ord_pending = 1'b1;
        ord_load = i_lsu_ordv.seq;
        ord_first = i_lsu_ordv.seq - seq_t'(ord_load_pos);
        ord_pc = ord_pc_of[ord_load_addr[int'(i_lsu_ordv.seq)]];
        ord_report = cyc;
        ord_cases[ord_first[LANE_W-1:0]]++;
        env.check(ord_first_seen.exists(int'(ord_first)),
                  $sformatf("ordering violation on seq %0d at pc %h: no first micro-op of its instruction issued as seq %0d",
                            ord_load, ord_pc, ord_first));
      end
    end
  end

  // n micro-ops with the named load at micro-op k. The micro-ops before it are filler: ALU
  // (0), NOP (1), a load (2) or a store (3) of a doubleword that nothing else touches.
  function automatic void ord_inst(wb_prog_gen gen, int n, int k, int addr, int filler);
    tb_inst_t inst;
    inst.n = n;
    inst.hint = HINT_RANDOM;
    inst.uop = '0;
    inst.uop[0] = wb_prog_gen::mk(CL_ALU, OP_ADDI, 12, 0, -1, ORD_MARK);
    for (int j = 1; j < k; j++) begin
      case (filler)
        0: inst.uop[j] = wb_prog_gen::mk(CL_ALU, OP_ADDI, 13, 12, -1, j);
        1: inst.uop[j] = wb_prog_gen::mk(CL_NOP, 4'd0, -1, -1, -1, 0);
        2: inst.uop[j] = wb_prog_gen::mk(CL_LOAD, OP_LD, 14, 0, -1, addr + ORD_OTHER);
        default: inst.uop[j] = wb_prog_gen::mk(CL_STORE, OP_SD, -1, 0, 12, addr + ORD_OTHER);
      endcase
    end
    inst.uop[k] = wb_prog_gen::mk(CL_LOAD, OP_LD, 5, 0, -1, addr);
    for (int j = k + 1; j < n; j++) inst.uop[j] = wb_prog_gen::mk(CL_ALU, OP_ADD, 15, 5, 12, 0);
    gen.p.insts.push_back(inst);
  endfunction

  // A store whose address waits on two multiplies is passed by the load of the instruction
  // behind it. The branch ends its rename group, so that instruction starts its row at the
  // given lane.
  task automatic ord_program(int start, int k);
    wb_prog_gen gen;
    int top;
    int addr;
    clear_programs();
    ord_pc_of.delete();
    gen = new(env.prog[0]);
    for (int i = 1; i <= 8; i++) gen.alu(OP_ADDI, i, 0, -1, 100 + i);
    top = gen.here();
    for (int i = 0; i < ORD_PASSES; i++) begin
      addr = ORD_BASE + 8 * i;
      gen.li(25, 1);
      gen.li(20, addr);
      gen.mul(24, 20, 25);
      gen.mul(24, 24, 25);
      gen.st(24, 1 + i % 8, 0);
      gen.br(OP_BNE, 0, 0, 1, HINT_NOT_TAKEN);
      for (int j = 0; j < start; j++) gen.alu(OP_ADDI, 9, 0, -1, j);
      ord_pc_of[addr] = env.prog[0].base + vaddr_t'(4 * gen.here());
      ord_inst(gen, $urandom_range(k + 1, RENAME_W - start), k, addr, $urandom_range(0, 3));
      gen.alu(OP_ADD, 6, 5, 6);
      gen.alu(OP_ADDI, 7, 6, -1, i);
    end
    gen.jump_to(top);
    for (int t = 1; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    env.fe_bubble_pct[0] = 0;
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
  endtask

  task automatic ord_segment(int start, int k);
    string tag;
    tag = $sformatf("instruction from lane %0d, load at micro-op %0d", start, k);
    ord_program(start, k);
    ord_load_pos = k;
    ord_cases = '{default: 0};
    ord_kills = 0;
    ord_delay_min = 1 << 30;
    ord_delay_max = 0;
    ord_watch = 1'b1;
    env.n_printed = 0;
    reset_dut(8);
    hang_reported = 1'b0;
    run(4000);

    // the refetch after the last kill retires within the watchdog limit
    for (int i = 0; i < env.hang_limit && !hang_reported && (ord_pending || ord_await_pc.size() > 0);
         i++)
      run(1);
    ord_watch = 1'b0;
    $display("%s: ordering violations by lane of the first micro-op %0d %0d %0d %0d, kills %0d, %0d to %0d cycles after the report, thread 0 retired %0d",
             tag, ord_cases[0], ord_cases[1], ord_cases[2], ord_cases[3], ord_kills,
             ord_delay_min, ord_delay_max, env.refm[0].retired);
    env.check(ord_cases[start] >= ORD_MIN_CASES,
              $sformatf("%s: only %0d ordering violations named micro-op %0d of an instruction starting at lane %0d",
                        tag, ord_cases[start], k, start));
    if (ord_await_pc.size() > 0)
      env.fail($sformatf("%s: nothing at pc %h retired after its ordering kill in cycle %0d, and %0d more such kills",
                         tag, ord_await_pc[0], ord_await_kill[0], ord_await_pc.size() - 1));
    env.check(!ord_pending, $sformatf("%s: no kill after the ordering violation on seq %0d in cycle %0d",
                                      tag, ord_load, ord_report));
    env.check(env.refm[0].retired >= 1000, $sformatf("%s: thread 0 retired only %0d micro-ops", tag,
                                                     env.refm[0].retired));
  endtask

  task automatic test_ordv_first();
    for (int k = 1; k < RENAME_W; k++) ord_segment(0, k);
    ord_segment(1, 2);
  endtask

  // an issued MMIO load that starts an instruction of two micro-ops, under a head flush or
  // an interrupt

  localparam int MMI_PASSES = 64;
  localparam int MMI_WAIT = 2000;
  localparam int MMI_TAIL = 100;

  bit mmi_watch;
  bit mmi_irq;
  int mmi_imm_of[int];
  rob_idx_t mmi_rob_of[int];
  vaddr_t mmi_pc_of[int];
  bit mmi_armed;
  seq_t mmi_seq;
  vaddr_t mmi_pc;
  int mmi_together;
  int mmi_alone;
  int mmi_kills;
  int mmi_covering;
  int mmi_flushes;
  int mmi_refetches;
  int mmi_traps;
  bit mmi_next_retired;
  vaddr_t mmi_last_pc;
  kill_t mmi_kill;
  seq_t mmi_kill_harden;
  longint mmi_kill_cycle;
  int mmi_mchecks;
  trap_t mmi_trap;
  longint mmi_trap_cycle;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      mmi_imm_of.delete();
      mmi_rob_of.delete();
    end else if (mmi_watch) begin
      for (int p = P_MEM0; p <= P_MEM1; p++) begin
        if (o_iss_valid[p] && o_iss_pkt[p].tid == '0 && o_iss_pkt[p].cls == CL_LOAD) begin
          mmi_imm_of[int'(o_iss_pkt[p].seq)] = int'(o_iss_pkt[p].imm);
          mmi_rob_of[int'(o_iss_pkt[p].seq)] = o_iss_pkt[p].rob;
        end
      end

      if (mmi_armed && o_rt_valid != '0 && o_rt_tid == '0) begin
        for (int l = 0; l < RETIRE_W; l++) begin
          if (!o_rt_valid[l]) continue;
          if (o_rt_lane[l].seq == mmi_seq) begin
            if (l + 1 < RETIRE_W && o_rt_valid[l+1] && o_rt_lane[l+1].seq == mmi_seq + 1'b1 &&
                o_rt_lane[l+1].pc == mmi_pc)
              mmi_together++;
            else begin
              mmi_alone++;
              env.fail($sformatf("MMIO load seq %0d at pc %h retired without its store (retire lanes %b, lane %0d)",
                                 mmi_seq, mmi_pc, o_rt_valid, l));
            end
          end
          if (o_rt_lane[l].pc == mmi_pc + 39'd4) mmi_next_retired = 1'b1;
        end
      end
      if (o_rt_valid != '0 && o_rt_tid == '0)
        mmi_last_pc = o_rt_lane[$countones(o_rt_valid)-1].pc;

      // kills, and the interrupt on the next instruction
      if (mmi_armed && o_kill[0].valid) begin
        if (mmi_kills == 0) begin
          mmi_kill = o_kill[0];
          mmi_kill_harden = o_rt_harden[0];
          mmi_kill_cycle = cyc;
        end
        mmi_kills++;
        if (o_kill[0].reason == KR_ROLLBACK) mmi_flushes++;
        if (mmi_irq && !seq_older(mmi_seq + 1'b1, o_kill[0].seq)) begin
          mmi_covering++;
          env.fail($sformatf("kill seq %0d reason %0d covers the MMIO instruction at pc %h (load seq %0d, store seq %0d)",
                             o_kill[0].seq, o_kill[0].reason, mmi_pc, mmi_seq, mmi_seq + 1'b1));
        end
        if (o_kill[0].refetch) begin
          mmi_refetches++;
          if (mmi_irq)
            env.check(o_kill[0].pc == mmi_pc + 39'd4,
                      $sformatf("refetch at pc %h with reason %0d, expected the instruction after the MMIO instruction at pc %h",
                                o_kill[0].pc, o_kill[0].reason, mmi_pc + 39'd4));
        end
      end
      if (mmi_armed && o_trap_valid[0] && o_trap[0].kind == TK_INTERRUPT) begin
        mmi_traps++;
        env.check(o_trap[0].pc == mmi_pc + 39'd4,
                  $sformatf("interrupt taken at pc %h, expected the instruction after the MMIO instruction at pc %h",
                            o_trap[0].pc, mmi_pc + 39'd4));
      end
      if (mmi_armed && o_trap_valid[0] && o_trap[0].kind == TK_MCHECK) begin
        mmi_mchecks++;
        mmi_trap = o_trap[0];
        mmi_trap_cycle = cyc;
      end
    end
  end

  // Each pass holds an instruction of an MMIO load and a store of its value to the address
  // it read. The load address is unique to the pass, so its packet names the instruction.
  task automatic mmi_program();
    wb_prog_gen gen;
    tb_inst_t inst;
    int top;
    clear_programs();
    mmi_pc_of.delete();
    gen = new(env.prog[0]);
    gen.mem_setup();
    top = gen.here();
    for (int i = 0; i < MMI_PASSES; i++) begin
      gen.li(10, 1000 + i);
      gen.alu(OP_ADDI, 11, 10, -1, i);
      mmi_pc_of[8 * i] = env.prog[0].base + vaddr_t'(4 * gen.here());
      inst.n = 2;
      inst.hint = HINT_RANDOM;
      inst.uop = '0;
      inst.uop[0] = wb_prog_gen::mk(CL_LOAD, OP_LD, 2, MMIO_REG, -1, 8 * i);
      inst.uop[1] = wb_prog_gen::mk(CL_STORE, OP_SD, -1, 2, 2, 0);
      gen.p.insts.push_back(inst);
      gen.alu(OP_ADDI, 12, 2, -1, i);
      gen.alu(OP_ADD, 13, 12, 11);
      for (int j = 0; j < 4; j++) gen.alu(OP_ADDI, 14 + j, 13, -1, j);
    end
    gen.jump_to(top);
    for (int t = 1; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    env.fe_bubble_pct[0] = 0;
    env.mem.fill_min = 20;
    env.mem.fill_max = 30;
  endtask

  // The stimulus follows the next MMIO access by delay cycles, while the load waits for its
  // fill as the head of an empty window. The load has left on its port, so a cluster error
  // ends thread 0 in a machine check, and an interrupt waits for the instruction to retire.
  task automatic mmi_case(bit irq, int delay);
    int count;
    int start;
    int performs;
    bit found;
    string tag;
    string what;
    logic [31:0] synd;
    logic err;
    count = env.mem.mmio_ctr[0];
    for (int i = 0; i < MMI_WAIT && env.mem.mmio_ctr[0] == count; i++) @(negedge i_clk);
    if (env.mem.mmio_ctr[0] == count) begin
      env.fail($sformatf("no MMIO access performed in %0d cycles", MMI_WAIT));
      return;
    end
    start = env.mem.mmio_ctr[0] - 1;
    found = 1'b0;
    foreach (env.mem.mmio_performs[k]) begin
      if (k[SEQ_W] == 1'b0) begin
        mmi_seq = k[SEQ_W-1:0];
        found = 1'b1;
      end
    end
    if (!found || !mmi_imm_of.exists(int'(mmi_seq)) ||
        !mmi_pc_of.exists(mmi_imm_of[int'(mmi_seq)])) begin
      env.fail($sformatf("the MMIO access performed in cycle %0d names no load of the program", cyc));
      return;
    end
    mmi_pc = mmi_pc_of[mmi_imm_of[int'(mmi_seq)]];
    // the access was performed after the cancel cycle of the packet, which left in cyc - 2
    if (irq) what = $sformatf("interrupt raised in cycle %0d", cyc + longint'(delay) + 1);
    else what = $sformatf("cluster error in cycle %0d", cyc + longint'(delay));
    tag = $sformatf("%s, load seq %0d at pc %h issued at the head in cycle %0d", what, mmi_seq,
                    mmi_pc, cyc - 2);
    mmi_irq = irq;
    mmi_together = 0;
    mmi_alone = 0;
    mmi_kills = 0;
    mmi_covering = 0;
    mmi_flushes = 0;
    mmi_refetches = 0;
    mmi_traps = 0;
    mmi_mchecks = 0;
    mmi_kill_cycle = -1;
    mmi_trap_cycle = -1;
    mmi_next_retired = 1'b0;
    mmi_armed = 1'b1;

    repeat (delay) @(negedge i_clk);
    if (irq) begin
      u_trap.irq_next[0] = u_trap.cyc;
    end else begin
      force i_cluster_err = 1'b1;
      @(negedge i_clk);
      release i_cluster_err;
    end

    for (int i = 0; i < MMI_WAIT && !mmi_next_retired && mmi_mchecks == 0; i++) @(negedge i_clk);
    run(irq ? 4 : MMI_TAIL);
    mmi_armed = 1'b0;
    performs = env.mem.mmio_ctr[0] - start;
    $display("%s: retired with its store %0d, alone %0d, performs %0d, kills %0d (rollback %0d, refetch %0d, covering it %0d), interrupts %0d",
             tag, mmi_together, mmi_alone, performs, mmi_kills, mmi_flushes, mmi_refetches,
             mmi_covering, mmi_traps);
    env.check(performs == 1, $sformatf("%s: the MMIO access was performed %0d times", tag, performs));
    if (irq) begin
      env.check(mmi_next_retired, $sformatf("%s: the next instruction never retired", tag));
      env.check(mmi_together == 1 && mmi_alone == 0,
                $sformatf("%s: the load retired %0d times with its store and %0d times alone",
                          tag, mmi_together, mmi_alone));
      env.check(mmi_traps == 1, $sformatf("%s: %0d interrupts taken", tag, mmi_traps));
      return;
    end

    // machine check at the last retired micro-op, and check-stop
    env.check(mmi_kills == 1 && mmi_kill.reason == KR_MCHECK && !mmi_kill.refetch &&
              mmi_kill.seq == mmi_kill_harden + 1'b1,
              $sformatf("%s: %0d kills of thread 0, the first in cycle %0d seq %0d reason %0d refetch %0d with H %0d, expected one machine check kill at H + 1",
                        tag, mmi_kills, mmi_kill_cycle, mmi_kill.seq, mmi_kill.reason,
                        mmi_kill.refetch, mmi_kill_harden));
    env.check(mmi_mchecks == 1 && mmi_traps == 0 && mmi_trap_cycle == mmi_kill_cycle &&
              mmi_trap.cause == CAUSE_MCHECK && mmi_trap.tval == '0 && mmi_trap.pc == mmi_last_pc,
              $sformatf("%s: %0d machine checks and %0d interrupts, the last check in cycle %0d cause %0d pc %h tval %h, expected one at pc %h in cycle %0d",
                        tag, mmi_mchecks, mmi_traps, mmi_trap_cycle, mmi_trap.cause, mmi_trap.pc,
                        mmi_trap.tval, mmi_last_pc, mmi_kill_cycle));
    env.check(mmi_together == 0 && mmi_alone == 0 && !mmi_next_retired,
              $sformatf("%s: the load retired %0d times with its store and %0d times alone, next instruction retired %0d",
                        tag, mmi_together, mmi_alone, mmi_next_retired));
    u_apb.read(12'h040, synd, err);
    env.check(!err && synd[0] && synd[5:2] == 4'(ES_ROLLBACK_NR) &&
              synd[13:6] == mmi_rob_of[int'(mmi_seq)] && synd[15:14] == 2'b10 && synd[16],
              $sformatf("%s: SYND %h, expected a machine check of source %0d, index %h, thread 0",
                        tag, synd, ES_ROLLBACK_NR, mmi_rob_of[int'(mmi_seq)]));
    expect_cnt(12'h05C, "CNT_MCHECK", 1);

    // thread 1 holds nothing, so both rollbacks are of an empty window
    for (int t = 0; t < NUM_THREADS; t++)
      env.check(errs.rollbacks[t] == 0,
                $sformatf("%s: %0d post-retire rollbacks of thread %0d", tag, errs.rollbacks[t], t));
    expect_cnt(12'h054, "CNT_ROLLBACK", 0);
  endtask

  task automatic test_mmio_instr(bit irq);
    int delays[6] = '{0, 1, 2, 3, 6, 10};
    mmi_program();
    if (irq) begin
      env.irq_enable[0] = 1'b1;
      env.irq_gap_min = 1000000;
      env.irq_gap_max = 1000000;
      env.irq_max_latency = 400;
      reset_dut(8);
      mmi_watch = 1'b1;
      run(100);
      foreach (delays[i]) mmi_case(irq, delays[i]);
    end else begin
      // the cluster errors are forced here, so the error monitors must expect their kills, and
      // each case starts from reset because thread 0 ends in check-stop
      mmi_watch = 1'b1;
      foreach (delays[i]) begin
        err_setup();
        errs.mcheck_ok[0] = 1'b1;
        env.fe_enable[0] = 1'b1;
        reset_dut(8);
        mmi_case(irq, delays[i]);
      end
    end
    mmi_watch = 1'b0;
    $display("MMIO accesses %0d, MMIO loads retired %0d, interrupts %0d", env.mem.mmio_ctr[0],
             env.refm[0].mmio_loads, env.irq_count[0]);
    // every case retires its own pass of ten micro-ops, and each pass waits for an empty
    // window and an MMIO fill, so the count is bounded by the cases, not by the run length
    if (irq) expect_retired(0, $size(delays) * 10);
  endtask
