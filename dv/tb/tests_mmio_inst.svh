  // MMIO loads at any position of an instruction of several micro-ops

  localparam int MMX_WAIT = 2000;
  localparam int MMX_TAIL = 100;
  localparam logic [IMM_W-1:0] MMX_LOAD_IMM = 32'h18;
  localparam logic [IMM_W-1:0] MMX_HIT_ADDR = 32'h300;
  localparam logic [IMM_W-1:0] MMX_MARK = 32'h0000_0bad;
  localparam int MMX_FAULT_REG = 20;

  // what follows the MMIO load in the instruction
  localparam int MMX_ALU = 0;
  localparam int MMX_HIT = 1;
  localparam int MMX_USE = 2;
  localparam int MMX_STORE = 3;

  // errors on the micro-op after the load
  localparam int MMX_ERR_CMPL = 0;
  localparam int MMX_ERR_REPORT = 1;
  localparam int MMX_ERR_ROB = 2;
  localparam int MMX_ERR_END = 3;

  bit mmx_watch;
  int mmx_n;
  vaddr_t mmx_pc;
  uop_class_e mmx_after_cls;
  logic [IMM_W-1:0] mmx_after_imm;

  bit mmx_load_seen;
  seq_t mmx_load_seq;
  rob_idx_t mmx_load_rob;
  longint mmx_load_issues[$];
  bit mmx_after_seen;
  seq_t mmx_after_seq;
  rob_idx_t mmx_after_rob;

  seq_t mmx_last_seq;
  seq_t mmx_h_prev;
  int mmx_groups;
  int mmx_lanes;
  int mmx_open_window;
  longint mmx_retire_cycle;
  bit mmx_next_retired;

  int mmx_kills;
  int mmx_covering;
  string mmx_kill_log;
  int mmx_traps[3];
  trap_t mmx_trap;
  longint mmx_trap_cycle;

  always @(posedge i_clk) begin
    int lanes;
    if (!i_rst_n) begin
      mmx_last_seq = '1;
    end else if (mmx_watch) begin
      // packets of the target instruction
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!o_iss_valid[p] || o_iss_pkt[p].tid != '0) continue;
        if (o_iss_pkt[p].cls == CL_LOAD && o_iss_pkt[p].imm == MMX_LOAD_IMM) begin
          mmx_load_seen = 1'b1;
          mmx_load_seq = o_iss_pkt[p].seq;
          mmx_load_rob = o_iss_pkt[p].rob;
          mmx_load_issues.push_back(cyc);
        end
        if (o_iss_pkt[p].cls == mmx_after_cls && o_iss_pkt[p].imm == mmx_after_imm) begin
          mmx_after_seen = 1'b1;
          mmx_after_seq = o_iss_pkt[p].seq;
          mmx_after_rob = o_iss_pkt[p].rob;
        end
      end

      // retires, with R before the first lane of the target
      if (o_rt_valid != '0 && o_rt_tid == '0) begin
        lanes = 0;
        for (int l = 0; l < RETIRE_W; l++) begin
          if (!o_rt_valid[l]) continue;
          if (o_rt_lane[l].pc == mmx_pc) begin
            if (lanes == 0) begin
              mmx_groups++;
              mmx_retire_cycle = cyc - 1;
              if (mmx_h_prev != mmx_last_seq) mmx_open_window++;
            end
            lanes++;
          end
          if (o_rt_lane[l].pc == mmx_pc + 39'd4) mmx_next_retired = 1'b1;
          mmx_last_seq = o_rt_lane[l].seq;
        end
        mmx_lanes += lanes;
      end
      if (o_rt_rollback[0]) mmx_last_seq = o_rt_rollback_seq[0] - 1'b1;

      // kills and traps of thread 0
      if (o_kill[0].valid) begin
        mmx_kills++;
        mmx_kill_log = {mmx_kill_log, $sformatf(" [cycle %0d seq %0d %s refetch %0d pc %h]", cyc,
                                                o_kill[0].seq, o_kill[0].reason.name(),
                                                o_kill[0].refetch, o_kill[0].pc)};
        if (mmx_groups == 0 && mmx_load_seen && seq_killed(mmx_load_seq, o_kill[0].seq) &&
            !(o_kill[0].reason inside {KR_EXCEPTION, KR_MCHECK}))
          mmx_covering++;
      end
      if (o_trap_valid[0] && int'(o_trap[0].kind) < 3) begin
        mmx_traps[o_trap[0].kind]++;
        mmx_trap = o_trap[0];
        mmx_trap_cycle = cyc;
      end
    end
    mmx_h_prev = o_rt_harden[0];
  end

  // n micro-ops with the MMIO load at micro-op k. Before it come ALU micro-ops or load hits,
  // after it the kind asked for. The instruction after it reads the loaded x2.
  task automatic mmx_program(int n, int k, bit hit_before, int after);
    wb_prog_gen gen;
    tb_inst_t inst;
    clear_programs();
    gen = new(env.prog[0]);
    gen.mem_setup();
    gen.li(MMX_FAULT_REG, int'(FAULT_BASE));
    for (int i = 0; i < 6; i++) gen.alu(OP_ADDI, 10 + i, 0, -1, i);
    mmx_pc = env.prog[0].base + vaddr_t'(4 * gen.here());
    mmx_n = n;

    inst.n = n;
    inst.hint = HINT_RANDOM;
    inst.uop = '0;
    for (int j = 0; j < k; j++) begin
      if (hit_before) inst.uop[j] = wb_prog_gen::mk(CL_LOAD, OP_LD, 3 + j, 0, -1, 8 * j);
      else inst.uop[j] = wb_prog_gen::mk(CL_ALU, OP_ADDI, 3 + j, 0, -1, j + 1);
    end
    inst.uop[k] = wb_prog_gen::mk(CL_LOAD, OP_LD, 2, MMIO_REG, -1, MMX_LOAD_IMM);
    for (int j = k + 1; j < n; j++) begin
      case (after)
        MMX_HIT: inst.uop[j] = wb_prog_gen::mk(CL_LOAD, OP_LD, 6 + j, 0, -1, MMX_HIT_ADDR);
        MMX_USE: inst.uop[j] = wb_prog_gen::mk(CL_ALU, OP_ADDI, 6 + j, 2, -1, MMX_MARK);
        MMX_STORE: inst.uop[j] = wb_prog_gen::mk(CL_STORE, OP_SD, -1, MMX_FAULT_REG, 2, 0);
        default: inst.uop[j] = wb_prog_gen::mk(CL_ALU, OP_ADDI, 6 + j, 0, -1, MMX_MARK + j);
      endcase
    end
    gen.p.insts.push_back(inst);
    mmx_after_cls = (k + 1 < n) ? inst.uop[k+1].cls : CL_NOP;
    mmx_after_imm = (k + 1 < n) ? inst.uop[k+1].imm : '1;

    for (int i = 0; i < 6; i++) gen.alu(OP_ADDI, 16 + i, 2, -1, i);
    gen_epilogue(gen);
    env.fe_enable[0] = 1'b1;
    for (int t = 1; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    env.fe_bubble_pct[0] = 0;
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    env.mem.fill_min = 20;
    env.mem.fill_max = 30;
  endtask

  task automatic mmx_start(int hang);
    logic err;
    env.n_printed = 0;
    mmx_load_seen = 1'b0;
    mmx_load_issues.delete();
    mmx_after_seen = 1'b0;
    mmx_groups = 0;
    mmx_lanes = 0;
    mmx_open_window = 0;
    mmx_retire_cycle = -1;
    mmx_next_retired = 1'b0;
    mmx_kills = 0;
    mmx_covering = 0;
    mmx_kill_log = "";
    mmx_traps = '{default: 0};
    mmx_trap_cycle = -1;
    reset_dut(8);
    hang_reported = 1'b0;
    mmx_watch = 1'b1;
    if (hang >= 0) begin
      u_apb.write(REG_HANG, 32'(hang), 4'b0011, err);
      env.check(!err, "HANG write raised PSLVERR");
    end
  endtask

  // the cycle in which the LSU performs the first access, -1 after a time-out
  task automatic mmx_wait_perform(output longint performed);
    performed = -1;
    for (int i = 0; i < MMX_WAIT && env.mem.mmio_ctr[0] == 0; i++) @(negedge i_clk);
    if (env.mem.mmio_ctr[0] > 0) performed = cyc;
  endtask

  task automatic mmx_wait_outcome();
    for (int i = 0; i < MMX_WAIT && !mmx_next_retired && mmx_traps[TK_MCHECK] == 0; i++)
      @(negedge i_clk);
    run(MMX_TAIL);
    mmx_watch = 1'b0;
  endtask

  function automatic string cycle_list(longint cycles[$]);
    string s;
    s = "";
    foreach (cycles[i]) s = {s, $sformatf(" %0d", cycles[i])};
    return (s == "") ? " none" : s;
  endfunction

  task automatic mmx_summary(string tag);
    $display("%s: MMIO load packets in cycles%s, performs %0d, retire groups %0d with %0d lanes (cycle %0d), kills %0d%s, traps %0d/%0d/%0d",
             tag, cycle_list(mmx_load_issues), env.mem.mmio_ctr[0], mmx_groups, mmx_lanes,
             mmx_retire_cycle, mmx_kills, mmx_kill_log, mmx_traps[TK_EXCEPTION],
             mmx_traps[TK_INTERRUPT], mmx_traps[TK_MCHECK]);
  endtask

  task automatic mmx_later_case(int n, int k, bit hit_before, int hang);
    string tag;
    string filler;
    filler = "";
    if (k > 0) filler = hit_before ? " behind load hits" : " behind ALU micro-ops";
    tag = $sformatf("MMIO load at micro-op %0d of %0d%s, HANG %0d", k + 1, n, filler, hang);
    mmx_program(n, k, hit_before, MMX_ALU);
    mmx_start(hang);
    mmx_wait_outcome();
    mmx_summary(tag);

    env.check(mmx_groups == 1 && mmx_lanes == n,
              $sformatf("%s: the instruction at pc %h retired in %0d groups with %0d of its %0d micro-ops by cycle %0d",
                        tag, mmx_pc, mmx_groups, mmx_lanes, n, cyc));
    env.check(mmx_open_window == 0,
              $sformatf("%s: the instruction at pc %h retired with its window open", tag, mmx_pc));
    env.check(env.mem.mmio_ctr[0] == 1,
              $sformatf("%s: the MMIO access was performed %0d times (load packets in cycles%s)",
                        tag, env.mem.mmio_ctr[0], cycle_list(mmx_load_issues)));
    env.check(mmx_kills == 0 && mmx_traps[TK_MCHECK] == 0,
              $sformatf("%s: %0d kills of thread 0%s and %0d machine checks", tag, mmx_kills,
                        mmx_kill_log, mmx_traps[TK_MCHECK]));
    env.check(mmx_next_retired, $sformatf("%s: the instruction after pc %h never retired", tag,
                                          mmx_pc));
    expect_done(0);
  endtask

  task automatic test_mmio_inst_later();
    int hangs[2] = '{0, 200};
    foreach (hangs[h]) begin
      mmx_later_case(2, 1, 1'b0, hangs[h]);
      mmx_later_case(2, 1, 1'b1, hangs[h]);
      mmx_later_case(2, 0, 1'b0, hangs[h]);
      mmx_later_case(4, 3, 1'b0, hangs[h]);
    end
  endtask

  // An MMIO load and a store of its value to a faulting address, whose address half
  // completes with an exception. The cluster error comes delay cycles after the access, while
  // the load waits for its fill as the head of an empty window. A negative delay sends none.
  // The load has left on its port, so the error ends thread 0 in a machine check in place of
  // the exception trap.
  task automatic mmx_exc_case(int delay);
    longint performed;
    int early;
    string tag;
    logic [31:0] synd;
    logic err;
    err_setup();
    errs.mcheck_ok[0] = delay >= 0;
    mmx_program(2, 0, 1'b0, MMX_STORE);
    mmx_start(0);
    mmx_wait_perform(performed);
    if (delay < 0) tag = "store fault without a cluster error";
    else tag = $sformatf("store fault, cluster error %0d cycles after the access", delay);
    early = 0;
    if (performed >= 0 && delay >= 0) begin
      repeat (delay) @(negedge i_clk);
      tag = $sformatf("%s (access in cycle %0d, error in cycle %0d)", tag, performed, cyc);
      early = mmx_kills;
      force i_cluster_err = 1'b1;
      @(negedge i_clk);
      release i_cluster_err;
    end
    mmx_wait_outcome();
    mmx_summary(tag);

    env.check(performed >= 0, $sformatf("%s: no MMIO access in %0d cycles", tag, MMX_WAIT));
    env.check(env.mem.mmio_ctr[0] == 1,
              $sformatf("%s: the MMIO access was performed %0d times (load packets in cycles%s)",
                        tag, env.mem.mmio_ctr[0], cycle_list(mmx_load_issues)));
    if (delay < 0) begin
      env.check(mmx_traps[TK_EXCEPTION] == 1 && mmx_traps[TK_INTERRUPT] == 0 &&
                mmx_traps[TK_MCHECK] == 0,
                $sformatf("%s: traps of thread 0 by kind %0d %0d %0d, expected one exception", tag,
                          mmx_traps[TK_EXCEPTION], mmx_traps[TK_INTERRUPT], mmx_traps[TK_MCHECK]));
      if (mmx_traps[TK_EXCEPTION] > 0)
        env.check(mmx_trap.pc == mmx_pc && mmx_trap.cause == CAUSE_STORE_ACCESS_FAULT &&
                  mmx_trap.tval == FAULT_BASE,
                  $sformatf("%s: trap in cycle %0d at pc %h cause %0d tval %h, expected pc %h cause %0d tval %h",
                            tag, mmx_trap_cycle, mmx_trap.pc, mmx_trap.cause, mmx_trap.tval, mmx_pc,
                            CAUSE_STORE_ACCESS_FAULT, FAULT_BASE));
      env.check(mmx_kills == mmx_traps[TK_EXCEPTION] && mmx_groups == 0,
                $sformatf("%s: kills of thread 0%s and %0d retires of the instruction at pc %h, expected only the kill of the trap",
                          tag, mmx_kill_log, mmx_groups, mmx_pc));
      env.check(mmx_next_retired, $sformatf("%s: the instruction after pc %h never retired", tag,
                                            mmx_pc));
      expect_done(0);
      expect_cnt(12'h05C, "CNT_MCHECK", 0);
      return;
    end

    // The exception trap waits for the fill, at least 20 cycles after the access, so every
    // delay puts the error ahead of it. No kill of thread 0 may come before the error.
    env.check(early == 0, $sformatf("%s: thread 0 was killed before the cluster error%s", tag,
                                    mmx_kill_log));

    // machine check at the ALU micro-op before the instruction, then check-stop
    env.check(mmx_traps[TK_EXCEPTION] == 0 && mmx_traps[TK_INTERRUPT] == 0 &&
              mmx_traps[TK_MCHECK] == 1,
              $sformatf("%s: traps of thread 0 by kind %0d %0d %0d, expected one machine check", tag,
                        mmx_traps[TK_EXCEPTION], mmx_traps[TK_INTERRUPT], mmx_traps[TK_MCHECK]));
    if (mmx_traps[TK_MCHECK] > 0)
      env.check(mmx_trap.kind == TK_MCHECK && mmx_trap.pc == mmx_pc - 39'd4 &&
                mmx_trap.cause == CAUSE_MCHECK && mmx_trap.tval == '0,
                $sformatf("%s: trap in cycle %0d kind %0d at pc %h cause %0d tval %h, expected a machine check at pc %h",
                          tag, mmx_trap_cycle, mmx_trap.kind, mmx_trap.pc, mmx_trap.cause,
                          mmx_trap.tval, mmx_pc - 39'd4));
    env.check(mmx_kills == 1 && mmx_groups == 0 && !mmx_next_retired,
              $sformatf("%s: kills of thread 0%s, %0d retires of the instruction at pc %h and next instruction retired %0d, expected only the kill of the machine check",
                        tag, mmx_kill_log, mmx_groups, mmx_pc, mmx_next_retired));
    u_apb.read(12'h040, synd, err);
    env.check(!err && synd[0] && synd[5:2] == 4'(ES_ROLLBACK_NR) && synd[13:6] == mmx_load_rob &&
              synd[15:14] == 2'b10 && synd[16],
              $sformatf("%s: SYND %h, expected a machine check of source %0d, index %h, thread 0",
                        tag, synd, ES_ROLLBACK_NR, mmx_load_rob));
    expect_cnt(12'h05C, "CNT_MCHECK", 1);

    // thread 1 holds nothing, so both rollbacks are of an empty window
    for (int t = 0; t < NUM_THREADS; t++)
      env.check(errs.rollbacks[t] == 0,
                $sformatf("%s: %0d post-retire rollbacks of thread %0d", tag, errs.rollbacks[t], t));
    expect_cnt(12'h054, "CNT_ROLLBACK", 0);
  endtask

  task automatic test_mmio_inst_exc_flush();
    int delays[5] = '{0, 1, 3, 8, -1};
    foreach (delays[i]) mmx_exc_case(delays[i]);
  endtask

  // A result error or an entry parity error on the micro-op after the MMIO load, once the
  // access is performed and before its fill.
  task automatic mmx_err_case(int kind);
    longint performed;
    string tag;
    err_src_e src;
    logic [31:0] synd;
    logic err;
    err_setup();
    errs.mcheck_ok[0] = 1'b1;
    case (kind)
      MMX_ERR_CMPL: begin
        tag = "result error on the completion of an ALU micro-op that reads the MMIO value";
        mmx_program(2, 0, 1'b0, MMX_USE);
      end
      MMX_ERR_REPORT: begin
        tag = "result error reported for a done load hit";
        mmx_program(2, 0, 1'b0, MMX_HIT);
      end
      MMX_ERR_ROB: begin
        tag = "entry parity error of a done load hit";
        mmx_program(2, 0, 1'b0, MMX_HIT);
      end
      default: begin
        tag = "flipped instruction end of the ALU micro-op before the MMIO load";
        mmx_program(2, 1, 1'b0, MMX_ALU);
      end
    endcase
    src = (kind inside {MMX_ERR_ROB, MMX_ERR_END}) ? ES_ROB : ES_RESULT;
    mmx_start(-1);
    mmx_wait_perform(performed);
    env.check(performed >= 0, $sformatf("%s: no MMIO access in %0d cycles", tag, MMX_WAIT));
    if (performed < 0) begin
      mmx_watch = 1'b0;
      return;
    end

    // The speculative dependents of the load issue in its report cycle and are cancelled,
    // so the deposit waits for the report to pass them by.
    case (kind)
      MMX_ERR_CMPL: errs.hit_pc(0, mmx_pc, 1, cyc + LSU_RPT_LAT);
      MMX_ERR_REPORT: begin
        retired_uop_t u;
        repeat (3) @(negedge i_clk);
        env.check(mmx_after_seen, $sformatf("%s: the load hit never issued", tag));
        // The report names a micro-op that has not retired, so the rollback rule of late
        // reports, which the error monitor judges by retire cycle, must not apply to it.
        u = '{default: 0};
        u.seq = mmx_after_seq;
        u.rob = mmx_after_rob;
        u.pc = mmx_pc;
        u.retire_cycle = cyc - HARDEN_DELAY - 2;
        errs.late_port = P_MEM1;
        void'(errs.late_at(0, u, cyc + 1));
      end
      MMX_ERR_ROB: begin
        repeat (3) @(negedge i_clk);
        env.check(mmx_after_seen, $sformatf("%s: the load hit never issued", tag));
        u_flip.flip(SITE_ROB_PAR, 0, int'(mmx_after_rob), ROB_CHK_CTL);
      end
      default: begin
        // the flip ends the instruction before the load, so only the row shows the load
        rob_wr_t mask;
        mask = '0;
        mask.inst_end = 1'b1;
        @(negedge i_clk);
        u_flip.flip(SITE_ROB, 0, int'(mmx_load_rob) - 1, u_flip.rob_field_bit(mask));
      end
    endcase
    tag = $sformatf("%s (access in cycle %0d, error from cycle %0d)", tag, performed, cyc);
    mmx_wait_outcome();
    mmx_summary(tag);

    env.check(mmx_traps[TK_MCHECK] == 1 && mmx_traps[TK_EXCEPTION] == 0,
              $sformatf("%s: %0d machine checks and %0d exceptions of thread 0, expected one machine check",
                        tag, mmx_traps[TK_MCHECK], mmx_traps[TK_EXCEPTION]));
    env.check(mmx_covering == 0 && mmx_groups == 0,
              $sformatf("%s: %0d kills over the instruction at pc %h before its machine check%s, %0d retires of it",
                        tag, mmx_covering, mmx_pc, mmx_kill_log, mmx_groups));
    env.check(env.mem.mmio_ctr[0] == 1,
              $sformatf("%s: the MMIO access was performed %0d times (load packets in cycles%s)",
                        tag, env.mem.mmio_ctr[0], cycle_list(mmx_load_issues)));
    expect_synd(src, 0, 1'b1);
    u_apb.read(12'h040, synd, err);
    env.check(synd[16], $sformatf("%s: SYND %h logs a corrected error, expected a machine check",
                                  tag, synd));
    expect_cnt(12'h05C, "CNT_MCHECK", 1);
    expect_cnt(12'h060, "CNT_RETRY", 0);
  endtask

  task automatic test_mmio_inst_err_later();
    mmx_err_case(MMX_ERR_CMPL);
    mmx_err_case(MMX_ERR_REPORT);
    mmx_err_case(MMX_ERR_ROB);
    mmx_err_case(MMX_ERR_END);
  endtask
