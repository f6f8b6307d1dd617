  // ordering violations in an instruction that holds an MMIO load

  localparam logic [IMM_W-1:0] POV_STORE_ADDR = 32'h300;
  localparam logic [IMM_W-1:0] POV_LOAD_ADDR = 32'h304;
  localparam logic [IMM_W-1:0] POV_YOUNG_STORE_ADDR = 32'h310;
  localparam logic [IMM_W-1:0] POV_YOUNG_LOAD_ADDR = 32'h314;
  localparam logic [CTRL_W-1:0] POV_WORD = CTRL_W'(12'h102);
  localparam int POV_FILLER = 120;

  typedef struct {
    longint report;
    seq_t first;
    rob_idx_t load_rob;
  } pov_report_t;

  bit pov_watch;
  longint pov_cyc;
  longint pov_mmio_packets[$];
  seq_t pov_mmio_seq;
  bit pov_mmio_seen;
  longint pov_first_report;
  seq_t pov_load_seq;
  rob_idx_t pov_load_rob;
  bit pov_load_issued;
  seq_t pov_young_seq;
  rob_idx_t pov_young_rob;
  bit pov_young_issued;
  longint pov_last_retire;
  pov_report_t pov_pending[$];
  int pov_reports;
  int pov_order_kills;
  int pov_mchecks;
  int pov_faults;
  int pov_offsets[$];
  int pov_mark_offsets[$];
  bit pov_hidden[$];
  int pov_mchecked_rob;
  bit pov_slow_after_report;
  int pov_ctr_start;
  uop_ref_t pov_force_ref;
  bit pov_first_pass;
  longint pov_first_ordv;
  longint pov_first_mark;
  longint pov_first_packets[$];

  // The expected outcome of every report that names the load of the watched instruction
  // follows from the packets of its MMIO load seen up to the cycle after the report.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      pov_cyc = 0;
    end else if (pov_watch) begin
      for (int p = P_MEM0; p <= P_MEM1; p++) begin
        if (!o_iss_valid[p] || o_iss_pkt[p].tid != '0 || o_iss_pkt[p].cls != CL_LOAD) continue;
        if (o_iss_pkt[p].imm == MMX_LOAD_IMM) begin
          pov_mmio_packets.push_back(pov_cyc);
          if (pov_first_pass) pov_first_packets.push_back(pov_cyc);
          pov_mmio_seq = o_iss_pkt[p].seq;
          pov_mmio_seen = 1'b1;
        end
        if (o_iss_pkt[p].imm == POV_LOAD_ADDR) begin
          pov_load_seq = o_iss_pkt[p].seq;
          pov_load_rob = o_iss_pkt[p].rob;
          pov_load_issued = 1'b1;
        end
        if (o_iss_pkt[p].imm == POV_YOUNG_LOAD_ADDR) begin
          pov_young_seq = o_iss_pkt[p].seq;
          pov_young_rob = o_iss_pkt[p].rob;
          pov_young_issued = 1'b1;
        end
      end

      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        if (i_lsu_rpt_valid[m] && i_lsu_rpt[m].tid == '0 && pov_mmio_seen &&
            i_lsu_rpt[m].seq == pov_mmio_seq && i_lsu_rpt[m].mmio && pov_first_report < 0) begin
          pov_first_report = pov_cyc;
          if (pov_first_pass) pov_first_mark = pov_cyc;
        end
      end

      if (u_dut.u_commit.o_retire_valid && u_dut.u_commit.o_retire_tid == '0)
        pov_last_retire = pov_cyc;

      // outcome of each report, the kill two cycles after it or the machine check one later
      for (int i = pov_pending.size() - 1; i >= 0; i--) begin
        automatic pov_report_t r = pov_pending[i];
        automatic int packets = 0;
        automatic bit left;
        foreach (pov_mmio_packets[j]) if (pov_mmio_packets[j] <= r.report + 1) packets++;
        left = packets >= 2;
        if (pov_cyc == r.report + 1) pov_hidden.push_back(left);
        if (pov_cyc == r.report + 2) begin
          if (left) begin
            if (o_kill[0].valid && o_kill[0].reason == KR_ORDER) begin
              pov_faults++;
              env.fail($sformatf("report in cycle %0d: the MMIO load left in cycle %0d, yet the kill of cycle %0d has reason ordering violation at seq %0d and refetches at pc %h",
                                 r.report, pov_mmio_packets[1], pov_cyc, o_kill[0].seq,
                                 o_kill[0].pc));
            end
          end else begin
            env.check(o_kill[0].valid && o_kill[0].reason == KR_ORDER && o_kill[0].seq == r.first &&
                      o_kill[0].refetch && o_kill[0].pc == mmx_pc,
                      $sformatf("report in cycle %0d with the MMIO load not yet left: kill valid %0d reason %0d seq %0d refetch %0d pc %h, expected an ordering kill at seq %0d and pc %h",
                                r.report, o_kill[0].valid, o_kill[0].reason, o_kill[0].seq,
                                o_kill[0].refetch, o_kill[0].pc, r.first, mmx_pc));
          end
        end
        if (pov_cyc == r.report + 3) begin
          if (left) begin
            env.check(o_kill[0].valid && o_kill[0].reason == KR_MCHECK && o_trap_valid[0] &&
                      o_trap[0].kind == TK_MCHECK,
                      $sformatf("report in cycle %0d with the MMIO load left in cycle %0d: kill valid %0d reason %0d, trap %0d, expected the machine check",
                                r.report, pov_mmio_packets[1], o_kill[0].valid, o_kill[0].reason,
                                o_trap_valid[0]));
            pov_mchecked_rob = int'(r.load_rob);
          end
          pov_pending.delete(i);
        end
      end

      if (i_lsu_ordv_valid && i_lsu_ordv.tid == '0 && pov_load_issued &&
          i_lsu_ordv.seq == pov_load_seq) begin
        pov_reports++;
        pov_pending.push_back('{report: pov_cyc, first: i_lsu_ordv.seq - seq_t'(3),
                                load_rob: i_lsu_ordv.rob});
        if (pov_reports == 1) begin
          pov_first_ordv = pov_cyc;
          if (pov_slow_after_report) begin
            env.div_min = 60;
            env.div_max = 60;
          end
        end
      end

      // a kill that covers the MMIO load starts its instruction afresh
      if (o_kill[0].valid) begin
        if (pov_first_ordv >= 0) pov_first_pass = 1'b0;
        if (o_kill[0].reason == KR_ORDER) pov_order_kills++;
        if (o_kill[0].reason == KR_MCHECK) pov_mchecks++;
        if (pov_mmio_seen && seq_killed(pov_mmio_seq, o_kill[0].seq)) begin
          pov_first_pass = 1'b0;
          pov_mmio_packets.delete();
          pov_mmio_seen = 1'b0;
          pov_first_report = -1;
          pov_load_issued = 1'b0;
        end
        if (pov_young_issued && seq_killed(pov_young_seq, o_kill[0].seq)) pov_young_issued = 1'b0;
      end
      pov_cyc++;
    end
  end

  function automatic dec_uop_t pov_word(dec_uop_t u);
    u.ctrl = POV_WORD;
    return u;
  endfunction

  // An MMIO load, a divide, a word store of the quotient and a word load from the other half
  // of the same doubleword. The load executes at once and the store data waits for the
  // divide, so the LSU reports the violation when the divide ends, with the loaded bytes
  // still correct. A chain of multiplies can delay the MMIO base and so the first MMIO
  // report, and a chain of divides ahead of the instruction times its last retire.
  task automatic pov_program(int muls, bit chain, bit young, int filler);
    wb_prog_gen gen;
    tb_inst_t inst;
    int base;
    clear_programs();
    gen = new(env.prog[0]);
    gen.mem_setup();
    for (int i = 0; i < 6; i++) gen.alu(OP_ADDI, 10 + i, 0, -1, i + 1);
    base = MMIO_REG;
    for (int i = 0; i < muls; i++) begin
      gen.mul(27, base, 10);
      base = 27;
    end
    if (chain) begin
      gen.div(3, 15, 11);
      gen.div(4, 3, 11);
      gen.br(OP_BNE, 4, 4, 1, HINT_NOT_TAKEN);
    end
    mmx_pc = env.prog[0].base + vaddr_t'(4 * gen.here());
    mmx_n = 4;

    inst.n = 4;
    inst.hint = HINT_RANDOM;
    inst.uop = '0;
    inst.uop[0] = wb_prog_gen::mk(CL_LOAD, OP_LD, 2, base, -1, MMX_LOAD_IMM);
    inst.uop[1] = wb_prog_gen::mk(CL_DIV, OP_DIVU, 5, chain ? 4 : 15, 11, 0);
    inst.uop[2] = pov_word(wb_prog_gen::mk(CL_STORE, OP_SD, -1, 0, 5, POV_STORE_ADDR));
    inst.uop[3] = pov_word(wb_prog_gen::mk(CL_LOAD, OP_LD, 9, 0, -1, POV_LOAD_ADDR));
    gen.p.insts.push_back(inst);
    mmx_after_cls = CL_DIV;
    mmx_after_imm = '0;

    if (young) begin
      inst.n = 2;
      inst.uop = '0;
      inst.uop[0] = pov_word(wb_prog_gen::mk(CL_STORE, OP_SD, -1, 0, 5, POV_YOUNG_STORE_ADDR));
      inst.uop[1] = pov_word(wb_prog_gen::mk(CL_LOAD, OP_LD, 7, 0, -1, POV_YOUNG_LOAD_ADDR));
      gen.p.insts.push_back(inst);
    end
    for (int i = 0; i < filler; i++) gen.alu(OP_ADDI, 16 + i % 8, 0, -1, i);
    gen.alu(OP_ADD, 24, 2, 9);
    gen_epilogue(gen);
    env.fe_enable[0] = 1'b1;
    for (int t = 1; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    env.fe_bubble_pct[0] = 0;
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    env.mem.mmio_bank_pct = 0;
    env.mem.fill_min = 25;
    env.mem.fill_max = 25;
  endtask

  task automatic pov_begin(int muls, bit chain, bit young, int filler, int latency);
    @(negedge i_clk);
    err_setup();
    errs.mcheck_ok[0] = 1'b1;
    pov_program(muls, chain, young, filler);
    env.div_min = latency;
    env.div_max = latency;
    pov_mmio_packets.delete();
    pov_mmio_seen = 1'b0;
    pov_first_report = -1;
    pov_load_issued = 1'b0;
    pov_young_issued = 1'b0;
    pov_last_retire = -1;
    pov_pending.delete();
    pov_reports = 0;
    pov_order_kills = 0;
    pov_mchecks = 0;
    pov_mchecked_rob = -1;
    pov_first_pass = 1'b1;
    pov_first_ordv = -1;
    pov_first_mark = -1;
    pov_first_packets.delete();
    mmx_start(0);
    pov_ctr_start = env.mem.mmio_ctr[0];
    pov_watch = 1'b1;
  endtask

  task automatic pov_end(string tag);
    logic [31:0] synd;
    logic err;
    int performs;
    mmx_wait_outcome();
    pov_watch = 1'b0;
    performs = env.mem.mmio_ctr[0] - pov_ctr_start;
    $display("%s: first violation %0d, first MMIO report %0d, MMIO packets before the first kill%s, reports %0d, ordering kills %0d, machine checks %0d, performs %0d, retires %0d%s",
             tag, pov_first_ordv, pov_first_mark, cycle_list(pov_first_packets), pov_reports,
             pov_order_kills, pov_mchecks, performs, mmx_groups, mmx_kill_log);
    if (pov_first_ordv >= 0) begin
      pov_offsets.push_back((pov_first_packets.size() >= 2) ?
                            int'(pov_first_packets[1] - pov_first_ordv) : 99);
      if (pov_first_mark >= 0) pov_mark_offsets.push_back(int'(pov_first_mark - pov_first_ordv));
    end
    env.check(performs <= 1, $sformatf("%s: the MMIO access was performed %0d times", tag,
                                       performs));
    if (mmx_traps[TK_MCHECK] > 0) begin
      env.check(mmx_groups == 0, $sformatf("%s: %0d retires of the instruction before its machine check",
                                           tag, mmx_groups));
      u_apb.read(12'h040, synd, err);
      env.check(!err && synd[0] && synd[5:2] == 4'(ES_ORDER_NR) && synd[15] && !synd[14] &&
                synd[16] && int'(synd[13:6]) == pov_mchecked_rob,
                $sformatf("%s: SYND %h, expected ES_ORDER_NR, thread 0, index %0d", tag, synd,
                          pov_mchecked_rob));
      expect_cnt(12'h05C, "CNT_MCHECK", 1);
    end else begin
      env.check(mmx_groups == 1 && mmx_next_retired && performs == 1,
                $sformatf("%s: no machine check, %0d retires of the instruction, next retired %0d",
                          tag, mmx_groups, mmx_next_retired));
    end
  endtask

  function automatic bit pov_has(int values[$], int value);
    foreach (values[i]) if (values[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string pov_list(int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
    return text;
  endfunction

  // The store data waits for a divide of the instruction, so the divide latency moves the
  // report across the first MMIO report and the second packet of the MMIO load.
  task automatic pov_sweep(int muls, int low, int high);
    string tag;
    for (int latency = low; latency <= high; latency++) begin
      pov_slow_after_report = 1'b1;
      pov_begin(muls, 1'b0, 1'b0, 12, latency);
      tag = $sformatf("MMIO base after %0d multiplies, divide of %0d cycles", muls, latency);
      pov_end(tag);
    end
  endtask

  task automatic test_probe_ordv_second_issue();
    pov_offsets.delete();
    pov_mark_offsets.delete();
    pov_sweep(0, 1, 30);
    pov_sweep(4, 1, 30);
    $display("second MMIO packet from the first violation:%s", pov_list(pov_offsets));
    $display("first MMIO report from the first violation:%s", pov_list(pov_mark_offsets));
    // a second packet due in the kill cycle never leaves, so that case shows as none
    for (int offset = -1; offset <= 1; offset++)
      env.check(pov_has(pov_offsets, offset),
                $sformatf("no case with the second MMIO packet %0d cycles from the violation",
                          offset));
    env.check(pov_has(pov_offsets, 99), "no case in which the violation came before the second MMIO packet");
    for (int offset = 0; offset <= 1; offset++)
      env.check(pov_has(pov_mark_offsets, offset),
                $sformatf("no case with the first MMIO report %0d cycles from the violation",
                          offset));
  endtask

  // The retire before the instruction, two violations of a younger load and the walk of their
  // kill can hide the head row from the last retire until after the MMIO load has left. A
  // report of the instruction's own load in that walk must still end in a machine check.
  task automatic pov_force_report(longint at, seq_t seq, rob_idx_t rob);
    while (pov_cyc < at) @(negedge i_clk);
    env.order_kills_ok = 1'b1;
    pov_force_ref = '{tid: '0, rob: rob, seq: seq};
    force i_lsu_ordv_valid = 1'b1;
    force i_lsu_ordv = pov_force_ref;
    @(negedge i_clk);
    release i_lsu_ordv_valid;
    release i_lsu_ordv;
  endtask

  task automatic pov_walk_case(int latency, int offset, longint retire, output bit hidden);
    string tag;
    pov_slow_after_report = 1'b0;
    pov_offsets.delete();
    pov_hidden.delete();
    pov_begin(0, 1'b1, 1'b1, POV_FILLER, latency);
    tag = $sformatf("divides of %0d cycles, younger reports %0d cycles from the last retire",
                    latency, offset);
    if (retire >= 0) begin
      while (!pov_young_issued && pov_cyc < retire + offset) @(negedge i_clk);
      if (pov_young_issued) begin
        pov_force_report(retire + offset, pov_young_seq, pov_young_rob);
        pov_force_report(retire + offset + 1, pov_young_seq, pov_young_rob);
      end else env.fail($sformatf("%s: the younger load had not issued", tag));
    end
    pov_end(tag);
    hidden = (pov_hidden.size() > 0) && pov_hidden[0];
    $display("%s: last retire %0d, first report of the instruction %0d, MMIO load left at that report %0d",
             tag, pov_last_retire, (pov_pending.size() > 0) ? pov_pending[0].report : -1, hidden);
  endtask

  task automatic test_probe_ordv_walk_hidden();
    longint retire;
    bit hidden;
    bit any_hidden;
    for (int latency = 12; latency <= 18; latency += 3) begin
      pov_walk_case(latency, 0, -1, hidden);
      retire = pov_last_retire;
      env.check(retire > 0 && pov_reports > 0,
                $sformatf("calibration with divides of %0d cycles: last retire %0d, %0d reports",
                          latency, retire, pov_reports));
      if (retire <= 0) continue;
      for (int offset = -2; offset <= 2; offset++) begin
        pov_walk_case(latency, offset, retire, hidden);
        any_hidden |= hidden;
      end
    end
    env.check(any_hidden, "no case in which the MMIO load had left before the report of its own instruction");
  endtask
