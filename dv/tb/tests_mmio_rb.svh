  // rollback of both threads that meets an MMIO load at the head of thread 0

  localparam vaddr_t MRB_BASE = 39'h10_0000;
  localparam int MRB_PAD = 26;
  localparam int MRB_WAIT = 3000;
  localparam int MRB_TAIL = 40;
  localparam int MRB_FILL = 20;
  localparam int MRB_MISS_FILL = 60;
  localparam int MRB_OTHER_LOADS = 400;
  localparam logic [IMM_W-1:0] MRB_MMIO_ADDR = 32'h4000_0018;
  localparam logic [IMM_W-1:0] MRB_HIT_ADDR = 32'h300;
  localparam logic [IMM_W-1:0] MRB_AFTER_ADDR = 32'h308;
  localparam logic [IMM_W-1:0] MRB_MARK = 32'h0000_0bad;
  localparam logic [31:0] MRB_STATE_PAR = 6;

  // the target instruction
  localparam int MRB_ALU_FIRST = 0;
  localparam int MRB_HIT_FIRST = 1;
  localparam int MRB_STORE_AFTER = 2;
  localparam int MRB_LOAD_AFTER = 3;
  localparam int MRB_ALONE = 4;
  localparam int MRB_FAULT_AFTER = 5;
  localparam int MRB_MISS_FIRST = 6;

  // the error
  localparam int MRB_CLUSTER = 0;
  localparam int MRB_PAYLOAD = 1;

  // the cycle the error is placed from, taken from a run without it
  localparam int MRB_AT_REPORT = 0;
  localparam int MRB_AT_ISSUE = 1;
  localparam int MRB_AT_FILL = 2;
  localparam int MRB_AT_RETIRE = 3;

  // expected outcome
  localparam int MRB_HEAD_MCHECK = 0;
  localparam int MRB_RETIRED_MCHECK = 1;
  localparam int MRB_ANY_MCHECK = 2;
  localparam int MRB_REDO = 3;
  localparam int MRB_EITHER = 4;
  localparam int MRB_KEEP = 5;

  // state of thread 0's window that a point needs at its error
  localparam int MRB_WINDOW_ANY = 0;
  localparam int MRB_WINDOW_OPEN = 1;
  localparam int MRB_WINDOW_EMPTY = 2;

  typedef struct {
    int error;
    int anchor;
    int offset;
    int outcome;
    int window;
  } mrb_point_t;

  typedef struct {
    longint first_issue;
    longint second_issue;
    longint fill;
    longint retire;
  } mrb_times_t;

  bit mrb_watch;
  longint mrb_cycle;
  tb_inst_t mrb_inst;
  vaddr_t mrb_pc;

  bit mrb_head_seen;
  seq_t mrb_head_seq;
  rob_idx_t mrb_head_rob;
  bit mrb_load_seen;
  seq_t mrb_load_seq;
  longint mrb_load_issues[$];
  longint mrb_fill_cycle;

  longint mrb_error_cycle;
  bit mrb_error_empty;
  seq_t mrb_error_harden;
  int mrb_error_issues;

  seq_t mrb_last_seq;
  int mrb_groups;
  int mrb_lanes;
  longint mrb_retire_cycle;
  bit mrb_next_retired;
  int mrb_rollbacks;
  int mrb_kills;
  int mrb_covering;
  string mrb_kill_log;
  int mrb_traps[3];
  trap_t mrb_trap;
  longint mrb_trap_cycle;
  int mrb_other_rollbacks;

  always @(posedge i_clk) begin
    int lanes;
    if (!i_rst_n) begin
      mrb_cycle = 0;
      mrb_last_seq = '1;
    end else begin
      if (mrb_watch) begin
        // packets of the target instruction
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!o_iss_valid[p] || o_iss_pkt[p].tid != '0) continue;
          for (int j = 0; j < mrb_inst.n; j++) begin
            if (o_iss_pkt[p].cls != mrb_inst.uop[j].cls || o_iss_pkt[p].imm != mrb_inst.uop[j].imm)
              continue;
            if (j == 0) begin
              mrb_head_seen = 1'b1;
              mrb_head_seq = o_iss_pkt[p].seq;
              mrb_head_rob = o_iss_pkt[p].rob;
            end
            if (o_iss_pkt[p].cls == CL_LOAD && o_iss_pkt[p].imm == MRB_MMIO_ADDR) begin
              mrb_load_seen = 1'b1;
              mrb_load_seq = o_iss_pkt[p].seq;
              mrb_load_issues.push_back(mrb_cycle);
            end
          end
        end
        if (i_lsu_fill_valid && i_lsu_fill.cmpl.tid == '0 && mrb_load_seen &&
            i_lsu_fill.cmpl.seq == mrb_load_seq)
          mrb_fill_cycle = mrb_cycle;

        // retires of thread 0
        if (o_rt_valid != '0 && o_rt_tid == '0) begin
          lanes = 0;
          for (int l = 0; l < RETIRE_W; l++) begin
            if (!o_rt_valid[l]) continue;
            if (o_rt_lane[l].pc == mrb_pc) begin
              if (lanes == 0) begin
                mrb_groups++;
                mrb_retire_cycle = mrb_cycle - 1;
              end
              lanes++;
            end
            if (o_rt_lane[l].pc == mrb_pc + 39'd4) mrb_next_retired = 1'b1;
            mrb_last_seq = o_rt_lane[l].seq;
          end
          mrb_lanes += lanes;
        end
        if (o_rt_rollback[0]) begin
          mrb_rollbacks++;
          mrb_last_seq = o_rt_rollback_seq[0] - 1'b1;
        end

        if (i_cluster_err && mrb_error_cycle < 0) begin
          mrb_error_cycle = mrb_cycle;
          mrb_error_empty = o_rt_harden[0] == mrb_last_seq;
          mrb_error_harden = o_rt_harden[0];
          mrb_error_issues = mrb_load_issues.size();
        end

        // kills and traps
        if (o_kill[0].valid) begin
          mrb_kills++;
          mrb_kill_log = {mrb_kill_log, $sformatf(" [%0d seq %0d %s refetch %0d pc %h]", mrb_cycle,
                                                  o_kill[0].seq, o_kill[0].reason.name(),
                                                  o_kill[0].refetch, o_kill[0].pc)};
          if (mrb_groups == 0 && mrb_head_seen && seq_killed(mrb_head_seq, o_kill[0].seq) &&
              !(o_kill[0].reason inside {KR_EXCEPTION, KR_MCHECK}))
            mrb_covering++;
        end
        if (o_trap_valid[0] && int'(o_trap[0].kind) < 3) begin
          mrb_traps[o_trap[0].kind]++;
          if (o_trap[0].kind == TK_MCHECK && mrb_traps[TK_MCHECK] == 1) begin
            mrb_trap = o_trap[0];
            mrb_trap_cycle = mrb_cycle;
          end
        end
        for (int t = 1; t < NUM_THREADS; t++)
          if (o_kill[t].valid && o_kill[t].reason == KR_ROLLBACK) mrb_other_rollbacks++;
      end
      mrb_cycle++;
    end
  end

  function automatic string mrb_variant_name(int variant);
    case (variant)
      MRB_ALU_FIRST: return "ALU micro-op then MMIO load";
      MRB_HIT_FIRST: return "load hit then MMIO load";
      MRB_STORE_AFTER: return "MMIO load then store";
      MRB_LOAD_AFTER: return "MMIO load then load hit";
      MRB_ALONE: return "MMIO load alone";
      MRB_FAULT_AFTER: return "MMIO load then faulting store";
      default: return "load miss then MMIO load";
    endcase
  endfunction

  function automatic string mrb_window_name(bit empty);
    if (empty) return "empty";
    return "open";
  endfunction

  function automatic string mrb_outcome_name(int outcome);
    case (outcome)
      MRB_HEAD_MCHECK: return "machine check at the head";
      MRB_RETIRED_MCHECK: return "machine check of a rollback onto the retired load";
      MRB_ANY_MCHECK: return "machine check";
      MRB_REDO: return "kill and execution again";
      MRB_EITHER: return "machine check at the head or execution again";
      default: return "no effect on the hardened instruction";
    endcase
  endfunction

  // thread 0 runs 26 ALU instructions, the target at 0x100068 and readers of x2. Thread 1
  // runs a stream of load hits.
  task automatic mrb_program(int variant);
    wb_prog_gen gen;
    tb_inst_t inst;
    dec_uop_t mmio;
    clear_programs();
    env.prog[0].base = MRB_BASE;
    gen = new(env.prog[0]);
    for (int i = 0; i < MRB_PAD; i++) gen.alu(OP_ADDI, 10 + i % 16, 0, -1, i);
    mrb_pc = env.prog[0].base + vaddr_t'(4 * gen.here());

    mmio = wb_prog_gen::mk(CL_LOAD, OP_LD, 2, 0, -1, MRB_MMIO_ADDR);
    inst.n = 2;
    inst.hint = HINT_RANDOM;
    inst.uop = '0;
    case (variant)
      MRB_ALU_FIRST: begin
        inst.uop[0] = wb_prog_gen::mk(CL_ALU, OP_ADDI, 3, 0, -1, MRB_MARK);
        inst.uop[1] = mmio;
      end
      MRB_HIT_FIRST, MRB_MISS_FIRST: begin
        inst.uop[0] = wb_prog_gen::mk(CL_LOAD, OP_LD, 3, 0, -1, MRB_HIT_ADDR);
        inst.uop[1] = mmio;
      end
      MRB_STORE_AFTER: begin
        inst.uop[0] = mmio;
        inst.uop[1] = wb_prog_gen::mk(CL_STORE, OP_SD, -1, 0, 2, MRB_AFTER_ADDR);
      end
      MRB_LOAD_AFTER: begin
        inst.uop[0] = mmio;
        inst.uop[1] = wb_prog_gen::mk(CL_LOAD, OP_LD, 4, 0, -1, MRB_AFTER_ADDR);
      end
      MRB_FAULT_AFTER: begin
        inst.uop[0] = mmio;
        inst.uop[1] = wb_prog_gen::mk(CL_STORE, OP_SD, -1, 0, 2, IMM_W'(FAULT_BASE));
      end
      default: begin
        inst.n = 1;
        inst.uop[0] = mmio;
      end
    endcase
    gen.p.insts.push_back(inst);
    mrb_inst = inst;
    for (int i = 0; i < 6; i++) gen.alu(OP_ADDI, 16 + i, 2, -1, i);
    gen_epilogue(gen);

    for (int t = 1; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      for (int i = 0; i < MRB_OTHER_LOADS; i++) gen.ld(5 + i % 20, 0, 32'h400 + 8 * (i % 32));
      gen_epilogue(gen);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      env.fe_enable[t] = 1'b1;
      env.fe_bubble_pct[t] = 0;
    end
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    env.mem.fill_min = MRB_FILL;
    env.mem.fill_max = MRB_FILL;
  endtask

  task automatic mrb_start(int variant);
    logic err;
    err_setup();
    errs.mcheck_ok[0] = 1'b1;
    env.n_printed = 0;
    mrb_head_seen = 1'b0;
    mrb_load_seen = 1'b0;
    mrb_load_issues.delete();
    mrb_fill_cycle = -1;
    mrb_error_cycle = -1;
    mrb_error_empty = 1'b0;
    mrb_error_issues = 0;
    mrb_groups = 0;
    mrb_lanes = 0;
    mrb_retire_cycle = -1;
    mrb_next_retired = 1'b0;
    mrb_rollbacks = 0;
    mrb_kills = 0;
    mrb_covering = 0;
    mrb_kill_log = "";
    mrb_traps = '{default: 0};
    mrb_trap_cycle = -1;
    mrb_other_rollbacks = 0;
    for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b1;
    if (variant == MRB_MISS_FIRST) env.mem.addr_fill[{1'b0, 64'(MRB_HIT_ADDR)}] = MRB_MISS_FILL;
    reset_dut(8);
    hang_reported = 1'b0;
    mrb_watch = 1'b1;
    u_apb.write(REG_HANG, 32'd0, 4'b0011, err);
    env.check(!err, "HANG write raised PSLVERR");
  endtask

  task automatic mrb_wait_outcome();
    for (int i = 0; i < MRB_WAIT; i++) begin
      bit done;
      done = mrb_traps[TK_MCHECK] > 0 || env.refm[0].halted();
      for (int t = 1; t < NUM_THREADS; t++) done &= env.refm[t].halted() || errs.ckstop[t];
      if (done || hang_reported) break;
      @(negedge i_clk);
    end
    run(MRB_TAIL);
    mrb_watch = 1'b0;
  endtask

  // the run without an error gives the cycles the points are placed from
  task automatic mrb_probe(int variant, output mrb_times_t times);
    string tag;
    tag = $sformatf("%s, no error", mrb_variant_name(variant));
    mrb_program(variant);
    mrb_start(variant);
    errs.mcheck_ok[0] = 1'b0;
    mrb_wait_outcome();
    times.first_issue = (mrb_load_issues.size() > 0) ? mrb_load_issues[0] : -1;
    times.second_issue = (mrb_load_issues.size() > 1) ? mrb_load_issues[1] : -1;
    times.fill = mrb_fill_cycle;
    times.retire = mrb_retire_cycle;
    $display("%s: MMIO load packets in cycles%s, fill %0d, retire %0d (cycles from reset), head seq %0d rob %0d",
             tag, cycle_list(mrb_load_issues), times.fill, times.retire, mrb_head_seq, mrb_head_rob);

    if (variant == MRB_FAULT_AFTER) begin
      env.check(mrb_traps[TK_EXCEPTION] == 1 && mrb_groups == 0,
                $sformatf("%s: %0d exception traps and %0d retires of the instruction at pc %h",
                          tag, mrb_traps[TK_EXCEPTION], mrb_groups, mrb_pc));
    end else begin
      env.check(mrb_groups == 1 && mrb_lanes == mrb_inst.n && mrb_kills == 0,
                $sformatf("%s: the instruction at pc %h retired in %0d groups with %0d lanes, kills%s",
                          tag, mrb_pc, mrb_groups, mrb_lanes, mrb_kill_log));
    end
    env.check(mrb_load_issues.size() == 2 && times.fill > times.second_issue,
              $sformatf("%s: MMIO load packets in cycles%s and its fill in cycle %0d", tag,
                        cycle_list(mrb_load_issues), times.fill));
    env.check(env.mem.mmio_ctr[0] == 1,
              $sformatf("%s: the MMIO access was performed %0d times", tag, env.mem.mmio_ctr[0]));
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
  endtask

  task automatic mrb_point(int variant, mrb_point_t point, mrb_times_t times);
    longint base;
    longint at;
    int where;
    int performed;
    bit mcheck;
    bit head_shape;
    bit retired_shape;
    bit redo_shape;
    logic [31:0] synd;
    logic [31:0] count;
    logic err;
    int outcome;
    string tag;
    string what;
    string anchor;

    case (point.anchor)
      MRB_AT_REPORT: begin
        base = times.first_issue + LSU_RPT_LAT;
        anchor = "the first MMIO report";
      end
      MRB_AT_ISSUE: begin
        base = times.second_issue;
        anchor = "the second issue";
      end
      MRB_AT_FILL: begin
        base = times.fill;
        anchor = "the fill";
      end
      default: begin
        base = times.retire;
        anchor = "the retire";
      end
    endcase
    at = base + point.offset;
    if (point.error == MRB_CLUSTER) what = "cluster error";
    else what = "memory-queue state parity flip";
    tag = $sformatf("%s, %s %0d cycles from %s (cycle %0d from reset)", mrb_variant_name(variant),
                    what, point.offset, anchor, at);

    mrb_program(variant);
    mrb_start(variant);
    @(negedge i_clk);
    while (mrb_cycle < at && !hang_reported) @(negedge i_clk);
    if (mrb_cycle != at) begin
      env.fail($sformatf("%s: the error could not be placed, cycle %0d was already %0d", tag, at,
                         mrb_cycle));
      mrb_watch = 1'b0;
      return;
    end
    if (point.error == MRB_CLUSTER) begin
      force i_cluster_err = 1'b1;
      @(negedge i_clk);
      release i_cluster_err;
    end else begin
      // the flip is in the load's own entry, which the report then finds bad
      where = mrb_load_seen ? u_flip.mem_entry(0, mrb_load_seq) : -1;
      env.check(where >= 0, $sformatf("%s: the MMIO load holds no memory-queue entry", tag));
      if (where >= 0) u_flip.flip_mem_state(where, MRB_STATE_PAR);
      mrb_error_cycle = at;
      mrb_error_empty = o_rt_harden[0] == mrb_last_seq;
      mrb_error_harden = o_rt_harden[0];
      mrb_error_issues = mrb_load_issues.size();
    end
    mrb_wait_outcome();

    performed = env.mem.mmio_ctr[0];
    mcheck = mrb_traps[TK_MCHECK] > 0;
    head_shape = mcheck && mrb_groups == 0;
    retired_shape = mcheck && mrb_groups == 1 && mrb_retire_cycle < mrb_trap_cycle;
    redo_shape = !mcheck && mrb_groups == 1 && mrb_lanes == mrb_inst.n && mrb_covering > 0;
    u_apb.read(12'h040, synd, err);
    u_apb.read(12'h05C, count, err);
    $display("%s: error in cycle %0d with the window %s (H %0d), MMIO load packets in cycles%s, fill %0d, performs %0d, retire groups %0d with %0d lanes (cycle %0d), rollback starts %0d, kills %0d%s, traps %0d/%0d/%0d (machine check in cycle %0d at pc %h), SYND %h, head rob %0d, thread 1 rollback kills %0d",
             tag, mrb_error_cycle, mrb_window_name(mrb_error_empty), mrb_error_harden,
             cycle_list(mrb_load_issues), mrb_fill_cycle, performed, mrb_groups, mrb_lanes,
             mrb_retire_cycle, mrb_rollbacks, mrb_kills, mrb_kill_log, mrb_traps[TK_EXCEPTION],
             mrb_traps[TK_INTERRUPT], mrb_traps[TK_MCHECK], mrb_trap_cycle, mrb_trap.pc, synd,
             mrb_head_rob, mrb_other_rollbacks);

    // with its window open the load cannot have left, so a rollback to H + 1 must cover it
    outcome = point.outcome;
    if (outcome == MRB_EITHER && !mrb_error_empty) outcome = MRB_REDO;

    // placement against the run without the error
    env.check(mrb_error_cycle == at,
              $sformatf("%s: the error reached the engine in cycle %0d", tag, mrb_error_cycle));
    env.check(mrb_load_issues.size() > 0 && mrb_load_issues[0] == times.first_issue,
              $sformatf("%s: MMIO load packets in cycles%s, the first was in cycle %0d without the error",
                        tag, cycle_list(mrb_load_issues), times.first_issue));
    if (mrb_error_issues > 1)
      env.check(mrb_load_issues[1] == times.second_issue,
                $sformatf("%s: second MMIO load packet in cycle %0d, in cycle %0d without the error",
                          tag, mrb_load_issues[1], times.second_issue));
    if (point.window != MRB_WINDOW_ANY)
      env.check(mrb_error_empty == (point.window == MRB_WINDOW_EMPTY),
                $sformatf("%s: the window of thread 0 was %s at the error", tag,
                          mrb_window_name(mrb_error_empty)));
    if (outcome == MRB_REDO)
      env.check(mrb_error_issues == 1,
                $sformatf("%s: %0d MMIO load packets had left at the error, expected only the first",
                          tag, mrb_error_issues));

    // outcome on thread 0
    env.check(performed <= 1, $sformatf("%s: the MMIO access was performed %0d times (packets in cycles%s)",
                                        tag, performed, cycle_list(mrb_load_issues)));
    case (outcome)
      MRB_HEAD_MCHECK:
      env.check(head_shape, $sformatf("%s: expected a %s, got %0d machine checks and %0d retires of the instruction at pc %h",
                                      tag, mrb_outcome_name(outcome), mrb_traps[TK_MCHECK],
                                      mrb_groups, mrb_pc));
      MRB_RETIRED_MCHECK:
      env.check(retired_shape, $sformatf("%s: expected a %s, got %0d machine checks and %0d retires of the instruction at pc %h",
                                         tag, mrb_outcome_name(outcome),
                                         mrb_traps[TK_MCHECK], mrb_groups, mrb_pc));
      MRB_ANY_MCHECK:
      env.check(head_shape || retired_shape,
                $sformatf("%s: expected a %s, got %0d machine checks and %0d retires of the instruction at pc %h",
                          tag, mrb_outcome_name(outcome), mrb_traps[TK_MCHECK], mrb_groups,
                          mrb_pc));
      MRB_EITHER:
      env.check(head_shape || redo_shape,
                $sformatf("%s: expected a %s, got %0d machine checks, %0d retires of the instruction at pc %h and %0d kills over it",
                          tag, mrb_outcome_name(outcome), mrb_traps[TK_MCHECK], mrb_groups,
                          mrb_pc, mrb_covering));
      MRB_REDO:
      env.check(redo_shape, $sformatf("%s: expected a %s, got %0d machine checks, %0d retires of the instruction at pc %h and %0d kills over it",
                                      tag, mrb_outcome_name(outcome), mrb_traps[TK_MCHECK],
                                      mrb_groups, mrb_pc, mrb_covering));
      default:
      env.check(!mcheck && mrb_groups == 1 && mrb_covering == 0,
                $sformatf("%s: expected %s, got %0d machine checks, %0d retires of the instruction at pc %h and %0d kills over it",
                          tag, mrb_outcome_name(outcome), mrb_traps[TK_MCHECK], mrb_groups,
                          mrb_pc, mrb_covering));
    endcase

    if (head_shape) begin
      env.check(mrb_trap.pc == mrb_pc - 39'd4 && mrb_traps[TK_EXCEPTION] == 0 && mrb_covering == 0,
                $sformatf("%s: machine check at pc %h, expected %h, %0d exception traps, kills%s",
                          tag, mrb_trap.pc, mrb_pc - 39'd4, mrb_traps[TK_EXCEPTION],
                          mrb_kill_log));
      env.check(synd[0] && synd[5:2] == 4'(ES_ROLLBACK_NR) && synd[15] && !synd[14] && synd[16] &&
                synd[13:6] == mrb_head_rob,
                $sformatf("%s: SYND %h, expected ES_ROLLBACK_NR of thread 0, machine check, index %0d (head rob)",
                          tag, synd, mrb_head_rob));
    end
    if (retired_shape)
      env.check(synd[0] && synd[5:2] == 4'(ES_ROLLBACK_NR) && synd[15] && !synd[14] && synd[16] &&
                synd[13:6] == 8'(mrb_error_harden + 1'b1),
                $sformatf("%s: SYND %h, expected ES_ROLLBACK_NR of thread 0, machine check, index %0d (rollback target)",
                          tag, synd, 8'(mrb_error_harden + 1'b1)));
    if (mcheck) begin
      env.check(count == 32'd1, $sformatf("%s: CNT_MCHECK %0d", tag, count));
      if (mrb_error_issues > 1)
        env.check(performed == 1, $sformatf("%s: the MMIO access left in cycle %0d and was performed %0d times",
                                            tag, mrb_load_issues[$], performed));
    end else begin
      env.check(performed == 1 && count == 32'd0 && mrb_next_retired && mrb_traps[TK_EXCEPTION] == 0,
                $sformatf("%s: %0d MMIO accesses, CNT_MCHECK %0d, next instruction retired %0d, %0d exception traps",
                          tag, performed, count, mrb_next_retired, mrb_traps[TK_EXCEPTION]));
      expect_done(0);
    end
    if (redo_shape) begin
      // a rollback to H + 1 starts only for an open window, a head flush has no start
      env.check(mrb_error_empty ? mrb_rollbacks == 0 : mrb_rollbacks > 0,
                $sformatf("%s: %0d rollback starts of thread 0 with its window %s", tag,
                          mrb_rollbacks, mrb_window_name(mrb_error_empty)));
      env.check(synd[0] && !synd[16], $sformatf("%s: SYND %h, expected a corrected error", tag,
                                                 synd));
    end

    // the other thread
    for (int t = 1; t < NUM_THREADS; t++) begin
      env.check(mrb_other_rollbacks > 0 && errs.mchecks[t] == 0,
                $sformatf("%s: thread %0d had %0d rollback kills and %0d machine checks", tag, t,
                          mrb_other_rollbacks, errs.mchecks[t]));
      expect_done(t);
    end
  endtask

  task automatic mrb_sweep(int variant, mrb_point_t points[$]);
    mrb_times_t times;
    mrb_probe(variant, times);
    if (times.second_issue < 0 || times.fill < 0 || variant != MRB_FAULT_AFTER && times.retire < 0)
    begin
      env.fail($sformatf("%s: no cycles to place the error from", mrb_variant_name(variant)));
      return;
    end
    foreach (points[i]) mrb_point(variant, points[i], times);
  endtask

  task automatic test_mmio_rollback();
    mrb_point_t points[$];

    // the reported input and the sweep around the second issue
    points = '{
        '{MRB_CLUSTER, MRB_AT_REPORT, 1, MRB_REDO, MRB_WINDOW_OPEN},
        '{MRB_CLUSTER, MRB_AT_ISSUE, -6, MRB_EITHER, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, -5, MRB_EITHER, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, -4, MRB_EITHER, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, -3, MRB_EITHER, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, -2, MRB_EITHER, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, -1, MRB_EITHER, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, 0, MRB_EITHER, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, 1, MRB_HEAD_MCHECK, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, 2, MRB_HEAD_MCHECK, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, 4, MRB_HEAD_MCHECK, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, 10, MRB_HEAD_MCHECK, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_FILL, 0, MRB_ANY_MCHECK, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_RETIRE, 0, MRB_ANY_MCHECK, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_RETIRE, 4, MRB_RETIRED_MCHECK, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_RETIRE, 20, MRB_KEEP, MRB_WINDOW_ANY}
    };
    mrb_sweep(MRB_ALU_FIRST, points);

    points = '{
        '{MRB_CLUSTER, MRB_AT_ISSUE, 0, MRB_EITHER, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, 1, MRB_HEAD_MCHECK, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, 4, MRB_HEAD_MCHECK, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_FILL, 0, MRB_ANY_MCHECK, MRB_WINDOW_ANY}
    };
    mrb_sweep(MRB_HIT_FIRST, points);
    mrb_sweep(MRB_STORE_AFTER, points);
    mrb_sweep(MRB_LOAD_AFTER, points);
    mrb_sweep(MRB_ALONE, points);

    points = '{
        '{MRB_PAYLOAD, MRB_AT_ISSUE, 1, MRB_HEAD_MCHECK, MRB_WINDOW_ANY},
        '{MRB_PAYLOAD, MRB_AT_ISSUE, 3, MRB_HEAD_MCHECK, MRB_WINDOW_ANY}
    };
    mrb_sweep(MRB_ALU_FIRST, points);

    points = '{
        '{MRB_CLUSTER, MRB_AT_ISSUE, 1, MRB_HEAD_MCHECK, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, 4, MRB_HEAD_MCHECK, MRB_WINDOW_ANY},
        '{MRB_CLUSTER, MRB_AT_ISSUE, 10, MRB_HEAD_MCHECK, MRB_WINDOW_ANY}
    };
    mrb_sweep(MRB_FAULT_AFTER, points);

    // the older load of the instruction misses, so its empty window waits before the select
    points = '{'{MRB_CLUSTER, MRB_AT_ISSUE, -20, MRB_REDO, MRB_WINDOW_EMPTY}};
    mrb_sweep(MRB_MISS_FIRST, points);
  endtask
