  // ordering violations inside an instruction whose MMIO load has left

  localparam vaddr_t ORDV_NR_PC = 39'h10_0068;
  localparam int ORDV_NR_LEAD = 10;
  localparam logic [IMM_W-1:0] ORDV_NR_MMIO_ADDR = 32'h4000_0100;
  localparam logic [IMM_W-1:0] ORDV_NR_SLOT = 32'h40;
  localparam logic [IMM_W-1:0] ORDV_NR_APART = 32'h48;
  localparam int ORDV_NR_FILL = 25;
  localparam int ORDV_NR_WAIT = 2000;
  localparam int ORDV_NR_TAIL = 40;
  localparam int ORDV_NR_EARLY = 8;
  localparam int ORDV_NR_LATE = 6;

  // ES_ORDER_NR, given by value so that the testbench also builds with a package without it
  localparam logic [3:0] ORDV_NR_SOURCE = 4'd13;

  // The LSU model names the load two cycles after the cancel cycle of the later store half, so
  // its report is seen three cycles after that packet.
  localparam int ORDV_NR_REPORT_LAT = 3;

  // the store of the instruction and the load it passes
  localparam int ORDV_NR_DATA = 0;
  localparam int ORDV_NR_ADDRESS = 1;
  localparam int ORDV_NR_DISJOINT = 2;
  localparam int ORDV_NR_YOUNGER = 3;

  bit ordv_nr_watch;
  longint ordv_nr_start;
  bit ordv_nr_load_seen;
  seq_t ordv_nr_load_seq;
  rob_idx_t ordv_nr_load_rob;
  longint ordv_nr_packets[$];
  longint ordv_nr_marked;
  longint ordv_nr_left;
  logic [IMM_W-1:0] ordv_nr_victim_addr;
  bit ordv_nr_victim_seen;
  uop_ref_t ordv_nr_victim;
  longint ordv_nr_sta[$];
  longint ordv_nr_std[$];
  logic [NUM_PORTS-1:0] ordv_nr_prev_valid;
  iss_pkt_t ordv_nr_prev_pkt[NUM_PORTS];
  longint ordv_nr_report;
  uop_ref_t ordv_nr_named;
  longint ordv_nr_cut;
  int ordv_nr_order_kills;
  longint ordv_nr_order_cycle;
  kill_t ordv_nr_order_kill;
  longint ordv_nr_mcheck;
  trap_t ordv_nr_trap;
  kill_t ordv_nr_mcheck_kill;
  seq_t ordv_nr_mcheck_harden;
  int ordv_nr_traps;
  string ordv_nr_kill_log;
  int ordv_nr_groups;
  int ordv_nr_lanes;
  bit ordv_nr_next_retired;
  longint ordv_nr_performs[$];
  int ordv_nr_count;
  uop_ref_t ordv_nr_forced;

  always @(posedge i_clk) begin
    int lanes;
    if (!i_rst_n) begin
      ordv_nr_count = 0;
      ordv_nr_prev_valid = '0;
    end else if (ordv_nr_watch) begin
      // A cancelled packet is dropped whole, so it is struck from the lists.
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!o_iss_cancel[p] || !ordv_nr_prev_valid[p]) continue;
        if (ordv_nr_prev_pkt[p].cls == CL_LOAD && ordv_nr_prev_pkt[p].imm == ORDV_NR_MMIO_ADDR &&
            ordv_nr_packets.size() > 0 && ordv_nr_packets[$] == cyc - 1) begin
          void'(ordv_nr_packets.pop_back());
          if (ordv_nr_left == cyc - 1) ordv_nr_left = -1;
        end
        if (ordv_nr_prev_pkt[p].cls == CL_LOAD && ordv_nr_prev_pkt[p].imm == ordv_nr_victim_addr &&
            ordv_nr_victim_seen && ordv_nr_victim.seq == ordv_nr_prev_pkt[p].seq)
          ordv_nr_victim_seen = 1'b0;
        if (ordv_nr_prev_pkt[p].cls == CL_STORE && ordv_nr_prev_pkt[p].part == PART_STA &&
            ordv_nr_sta.size() > 0 && ordv_nr_sta[$] == cyc - 1)
          void'(ordv_nr_sta.pop_back());
        if (ordv_nr_prev_pkt[p].cls == CL_STORE && ordv_nr_prev_pkt[p].part == PART_STD &&
            ordv_nr_std.size() > 0 && ordv_nr_std[$] == cyc - 1)
          void'(ordv_nr_std.pop_back());
      end

      // packets of the instruction, until a kill covers it
      for (int p = 0; p < NUM_PORTS; p++) begin
        ordv_nr_prev_valid[p] = 1'b0;
        if (!o_iss_valid[p] || o_iss_pkt[p].tid != '0 || ordv_nr_cut >= 0) continue;
        ordv_nr_prev_valid[p] = 1'b1;
        ordv_nr_prev_pkt[p] = o_iss_pkt[p];
        if (o_iss_pkt[p].cls == CL_LOAD && o_iss_pkt[p].imm == ORDV_NR_MMIO_ADDR) begin
          ordv_nr_load_seen = 1'b1;
          ordv_nr_load_seq = o_iss_pkt[p].seq;
          ordv_nr_load_rob = o_iss_pkt[p].rob;
          ordv_nr_packets.push_back(cyc);
          if (ordv_nr_marked >= 0 && ordv_nr_left < 0) ordv_nr_left = cyc;
        end
        if (o_iss_pkt[p].cls == CL_LOAD && o_iss_pkt[p].imm == ordv_nr_victim_addr &&
            !ordv_nr_victim_seen) begin
          ordv_nr_victim_seen = 1'b1;
          ordv_nr_victim = '{tid: '0, rob: o_iss_pkt[p].rob, seq: o_iss_pkt[p].seq};
        end
        if (o_iss_pkt[p].cls == CL_STORE && o_iss_pkt[p].part == PART_STA)
          ordv_nr_sta.push_back(cyc);
        if (o_iss_pkt[p].cls == CL_STORE && o_iss_pkt[p].part == PART_STD)
          ordv_nr_std.push_back(cyc);
      end

      // MMIO reports of the load
      for (int m = 0; m < NUM_MEM_PORTS; m++)
        if (i_lsu_rpt_valid[m] && i_lsu_rpt[m].tid == '0 && ordv_nr_load_seen &&
            ordv_nr_cut < 0 && i_lsu_rpt[m].seq == ordv_nr_load_seq && i_lsu_rpt[m].mmio &&
            ordv_nr_marked < 0)
          ordv_nr_marked = cyc;

      // the first violation report of thread 0 that no kill of its cycle drops
      if (i_lsu_ordv_valid && i_lsu_ordv.tid == '0 && ordv_nr_report < 0 &&
          !(o_kill[0].valid && seq_killed(i_lsu_ordv.seq, o_kill[0].seq))) begin
        ordv_nr_report = cyc;
        ordv_nr_named = i_lsu_ordv;
      end

      // kills and traps
      if (o_kill[0].valid) begin
        ordv_nr_kill_log = {ordv_nr_kill_log, $sformatf(" [cycle %0d seq %0d %s refetch %0d pc %h]",
                                                        cyc - ordv_nr_start, o_kill[0].seq,
                                                        o_kill[0].reason.name(),
                                                        o_kill[0].refetch, o_kill[0].pc)};
        if (ordv_nr_load_seen && ordv_nr_cut < 0 && seq_killed(ordv_nr_load_seq, o_kill[0].seq))
          ordv_nr_cut = cyc;
        if (o_kill[0].reason == KR_ORDER) begin
          if (ordv_nr_order_kills == 0) begin
            ordv_nr_order_cycle = cyc;
            ordv_nr_order_kill = o_kill[0];
          end
          ordv_nr_order_kills++;
        end
      end
      if (o_trap_valid[0]) begin
        ordv_nr_traps++;
        if (o_trap[0].kind == TK_MCHECK && ordv_nr_mcheck < 0) begin
          ordv_nr_mcheck = cyc;
          ordv_nr_trap = o_trap[0];
          ordv_nr_mcheck_kill = o_kill[0];
          ordv_nr_mcheck_harden = o_rt_harden[0];
        end
      end

      // retires of the instruction and of the next one
      if (o_rt_valid != '0 && o_rt_tid == '0) begin
        lanes = 0;
        for (int l = 0; l < RETIRE_W; l++) begin
          if (!o_rt_valid[l]) continue;
          if (o_rt_lane[l].pc == ORDV_NR_PC) lanes++;
          if (o_rt_lane[l].pc == ORDV_NR_PC + 39'd4) ordv_nr_next_retired = 1'b1;
        end
        if (lanes > 0) ordv_nr_groups++;
        ordv_nr_lanes += lanes;
      end
    end
  end

  // The device counter moves in the cycle after the packet, once the model has seen that no
  // cancel or kill drops it.
  always @(negedge i_clk) begin
    if (i_rst_n && ordv_nr_watch && env.mem.mmio_ctr[0] > ordv_nr_count) begin
      ordv_nr_count = env.mem.mmio_ctr[0];
      ordv_nr_performs.push_back(cyc - 1);
    end
  end

  // ten load hits, the instruction at ORDV_NR_PC and load hits after it
  task automatic ordv_nr_program(int shape);
    wb_prog_gen gen;
    tb_inst_t inst;
    clear_programs();
    env.prog[0].base = ORDV_NR_PC - vaddr_t'(4 * ORDV_NR_LEAD);
    gen = new(env.prog[0]);
    for (int i = 0; i < ORDV_NR_LEAD; i++) gen.ld(5 + i, 0, 32'h200 + 8 * i);

    inst.n = 3;
    inst.hint = HINT_RANDOM;
    inst.uop = '0;
    inst.uop[0] = wb_prog_gen::mk(CL_LOAD, OP_LD, 2, 0, -1, ORDV_NR_MMIO_ADDR);
    if (shape == ORDV_NR_ADDRESS)
      inst.uop[1] = wb_prog_gen::mk(CL_STORE, OP_SD, -1, 2, 0, ORDV_NR_SLOT);
    else inst.uop[1] = wb_prog_gen::mk(CL_STORE, OP_SD, -1, 0, 2, ORDV_NR_SLOT);
    inst.uop[2] = wb_prog_gen::mk(CL_LOAD, OP_LD, 3, 0, -1,
                                  (shape inside {ORDV_NR_DATA, ORDV_NR_ADDRESS}) ?
                                  ORDV_NR_SLOT : ORDV_NR_APART);
    gen.p.insts.push_back(inst);
    ordv_nr_victim_addr = (shape == ORDV_NR_YOUNGER) ? ORDV_NR_SLOT : inst.uop[2].imm;

    if (shape == ORDV_NR_YOUNGER) gen.ld(4, 0, ORDV_NR_SLOT);
    for (int i = 0; i < 4; i++) gen.ld(20 + i, 0, 32'h280 + 8 * i);
    gen.halt();
    env.fe_enable[0] = 1'b1;
    for (int t = 1; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    env.fe_bubble_pct[0] = 0;
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    env.mem.mmio_bank_pct = 0;
    env.mem.fill_min = ORDV_NR_FILL;
    env.mem.fill_max = ORDV_NR_FILL;
  endtask

  task automatic ordv_nr_begin(int shape, bit mcheck_ok);
    logic err;
    err_setup();
    errs.mcheck_ok[0] = mcheck_ok;
    ordv_nr_program(shape);
    env.n_printed = 0;
    env.order_kills_ok = 1'b1;
    ordv_nr_load_seen = 1'b0;
    ordv_nr_packets.delete();
    ordv_nr_marked = -1;
    ordv_nr_left = -1;
    ordv_nr_victim_seen = 1'b0;
    ordv_nr_victim = '0;
    ordv_nr_named = '0;
    ordv_nr_sta.delete();
    ordv_nr_std.delete();
    ordv_nr_report = -1;
    ordv_nr_cut = -1;
    ordv_nr_order_kills = 0;
    ordv_nr_order_cycle = -1;
    ordv_nr_mcheck = -1;
    ordv_nr_traps = 0;
    ordv_nr_kill_log = "";
    ordv_nr_groups = 0;
    ordv_nr_lanes = 0;
    ordv_nr_next_retired = 1'b0;
    ordv_nr_performs.delete();
    ordv_nr_watch = 1'b1;
    reset_dut(8);
    hang_reported = 1'b0;
    ordv_nr_start = cyc;
    u_apb.write(REG_HANG, 32'd0, 4'b0011, err);
    env.check(!err, "HANG write raised PSLVERR");
  endtask

  task automatic ordv_nr_end();
    for (int i = 0; i < ORDV_NR_WAIT && ordv_nr_mcheck < 0 && !env.refm[0].halted() &&
         !hang_reported; i++)
      @(negedge i_clk);
    run(ORDV_NR_TAIL);
    ordv_nr_watch = 1'b0;
  endtask

  // a violation naming the passed load, seen by the engine in cycle at
  task automatic ordv_nr_report_at(longint at);
    while (cyc < at) @(negedge i_clk);
    env.check(ordv_nr_victim_seen, "forced violation report before the passed load issued");
    ordv_nr_forced = ordv_nr_victim;
    force i_lsu_ordv = ordv_nr_forced;
    force i_lsu_ordv_valid = 1'b1;
    @(negedge i_clk);
    release i_lsu_ordv_valid;
    release i_lsu_ordv;
  endtask

  function automatic longint ordv_nr_rel(longint at);
    return (at < 0) ? -1 : at - ordv_nr_start;
  endfunction

  function automatic string ordv_nr_cycles(longint cycles[$]);
    longint shifted[$];
    foreach (cycles[i]) shifted.push_back(cycles[i] - ordv_nr_start);
    return cycle_list(shifted);
  endfunction

  function automatic longint ordv_nr_last(longint cycles[$]);
    return (cycles.size() > 0) ? cycles[$] : -1;
  endfunction

  task automatic ordv_nr_summary(string tag);
    $display("%s: MMIO load seq %0d rob %0d, packets%s, MMIO report %0d, passed load seq %0d rob %0d, store address%s, data%s, violation %0d on seq %0d, performs%s, kills%s, retire groups %0d with %0d lanes (cycles from reset)",
             tag, ordv_nr_load_seq, ordv_nr_load_rob, ordv_nr_cycles(ordv_nr_packets),
             ordv_nr_rel(ordv_nr_marked), ordv_nr_victim.seq, ordv_nr_victim.rob,
             ordv_nr_cycles(ordv_nr_sta), ordv_nr_cycles(ordv_nr_std), ordv_nr_rel(ordv_nr_report),
             ordv_nr_named.seq, ordv_nr_cycles(ordv_nr_performs), ordv_nr_kill_log,
             ordv_nr_groups, ordv_nr_lanes);
  endtask

  // The outcome follows from whether the load's packet after its MMIO report had left by the
  // cycle after the violation report. Returns 1 for a machine check and 0 for a kill.
  task automatic ordv_nr_check(string tag, int shape, output bit mcheck);
    longint t;
    int before_cut;
    longint first_perform;
    logic [31:0] synd;
    logic [31:0] count;
    logic err;
    t = ordv_nr_report;
    mcheck = shape != ORDV_NR_YOUNGER && ordv_nr_left >= 0 && ordv_nr_left <= t + 1;
    before_cut = 0;
    foreach (ordv_nr_performs[i])
      if (ordv_nr_cut < 0 || ordv_nr_performs[i] < ordv_nr_cut) before_cut++;
    first_perform = (ordv_nr_performs.size() > 0) ? ordv_nr_performs[0] : -1;
    ordv_nr_summary(tag);

    env.check(ordv_nr_load_seen && ordv_nr_victim_seen,
              $sformatf("%s: packets of the MMIO load %0d and of the passed load %0d", tag,
                        ordv_nr_load_seen, ordv_nr_victim_seen));
    env.check(t >= 0 && ordv_nr_named.seq == ordv_nr_victim.seq &&
              ordv_nr_named.rob == ordv_nr_victim.rob,
              $sformatf("%s: no violation report on seq %0d (first report in cycle %0d on seq %0d)",
                        tag, ordv_nr_victim.seq, ordv_nr_rel(t), ordv_nr_named.seq));
    env.check(ordv_nr_performs.size() == 1,
              $sformatf("%s: the MMIO access was performed %0d times, in cycles%s", tag,
                        ordv_nr_performs.size(), ordv_nr_cycles(ordv_nr_performs)));
    if (t < 0) return;
    u_apb.read(12'h040, synd, err);
    u_apb.read(12'h050, count, err);
    $display("%s: SYND %h, CNT_CE %0d", tag, synd, count);

    if (mcheck) begin
      env.check(ordv_nr_mcheck == t + 3,
                $sformatf("%s: violation in cycle %0d after the load left in cycle %0d, machine check in cycle %0d, expected %0d, kills%s",
                          tag, ordv_nr_rel(t), ordv_nr_rel(ordv_nr_left),
                          ordv_nr_rel(ordv_nr_mcheck), ordv_nr_rel(t + 3), ordv_nr_kill_log));
      if (ordv_nr_mcheck >= 0) begin
        env.check(ordv_nr_trap.cause == CAUSE_MCHECK && ordv_nr_trap.tval == '0 &&
                  ordv_nr_trap.pc == ORDV_NR_PC - 39'd4,
                  $sformatf("%s: machine check cause %0d tval %h pc %h, expected cause %0d at pc %h",
                            tag, ordv_nr_trap.cause, ordv_nr_trap.tval, ordv_nr_trap.pc,
                            CAUSE_MCHECK, ORDV_NR_PC - 39'd4));
        env.check(ordv_nr_mcheck_kill.valid && ordv_nr_mcheck_kill.reason == KR_MCHECK &&
                  !ordv_nr_mcheck_kill.refetch &&
                  ordv_nr_mcheck_kill.seq == ordv_nr_mcheck_harden + 1'b1,
                  $sformatf("%s: machine check kill valid %0d reason %0d refetch %0d seq %0d, expected reason %0d at H + 1 = %0d",
                            tag, ordv_nr_mcheck_kill.valid, ordv_nr_mcheck_kill.reason,
                            ordv_nr_mcheck_kill.refetch, ordv_nr_mcheck_kill.seq, KR_MCHECK,
                            ordv_nr_mcheck_harden + 1'b1));
      end
      env.check(ordv_nr_order_kills == 0 && ordv_nr_cut == ordv_nr_mcheck,
                $sformatf("%s: %0d ordering kills, first kill over the instruction in cycle %0d, kills%s",
                          tag, ordv_nr_order_kills, ordv_nr_rel(ordv_nr_cut), ordv_nr_kill_log));
      env.check(ordv_nr_groups == 0,
                $sformatf("%s: %0d micro-ops of the instruction at pc %h retired", tag,
                          ordv_nr_lanes, ORDV_NR_PC));
      env.check(!err && synd[0] && !synd[1] && synd[5:2] == ORDV_NR_SOURCE &&
                synd[13:6] == ordv_nr_victim.rob && synd[15:14] == 2'b10 && synd[16],
                $sformatf("%s: SYND %h, expected a machine check of source %0d, index %h, thread 0",
                          tag, synd, ORDV_NR_SOURCE, ordv_nr_victim.rob));
      expect_cnt(12'h05C, "CNT_MCHECK", 1);
      expect_cnt(12'h050, "CNT_CE", 0);
      return;
    end

    // an ordinary ordering kill, from the instruction of the named load
    begin
      seq_t first;
      vaddr_t pc;
      first = (shape == ORDV_NR_YOUNGER) ? ordv_nr_victim.seq : ordv_nr_load_seq;
      pc = (shape == ORDV_NR_YOUNGER) ? ORDV_NR_PC + 39'd4 : ORDV_NR_PC;
      env.check(ordv_nr_order_cycle == t + 2 && ordv_nr_order_kill.seq == first &&
                ordv_nr_order_kill.refetch && ordv_nr_order_kill.pc == pc,
                $sformatf("%s: violation in cycle %0d with the load's later packet in cycle %0d, first ordering kill in cycle %0d seq %0d refetch %0d pc %h, expected cycle %0d seq %0d refetch at %h, kills%s",
                          tag, ordv_nr_rel(t), ordv_nr_rel(ordv_nr_left),
                          ordv_nr_rel(ordv_nr_order_cycle), ordv_nr_order_kill.seq,
                          ordv_nr_order_kill.refetch, ordv_nr_order_kill.pc, ordv_nr_rel(t + 2),
                          first, pc, ordv_nr_kill_log));
    end
    env.check(ordv_nr_mcheck < 0 && ordv_nr_traps == 0,
              $sformatf("%s: %0d traps, machine check in cycle %0d", tag, ordv_nr_traps,
                        ordv_nr_rel(ordv_nr_mcheck)));
    if (shape == ORDV_NR_YOUNGER)
      env.check(ordv_nr_cut < 0, $sformatf("%s: a kill covered the MMIO load, kills%s", tag,
                                           ordv_nr_kill_log));
    else
      env.check(before_cut == 0,
                $sformatf("%s: the access was performed in cycle %0d and killed in cycle %0d",
                          tag, ordv_nr_rel(first_perform), ordv_nr_rel(ordv_nr_cut)));
    env.check(ordv_nr_groups == 1 && ordv_nr_lanes == 3 && ordv_nr_next_retired,
              $sformatf("%s: the instruction at pc %h retired in %0d groups with %0d lanes, next instruction retired %0d",
                        tag, ORDV_NR_PC, ordv_nr_groups, ordv_nr_lanes, ordv_nr_next_retired));
    expect_done(0);
    env.check(!err && !synd[0], $sformatf("%s: SYND %h after an ordinary ordering kill", tag,
                                          synd));
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  // the store's data or address waits for the MMIO fill, so the violation comes after the access
  task automatic test_ordv_nr_left();
    bit mcheck;
    string tag;

    tag = "store data from the MMIO load";
    ordv_nr_begin(ORDV_NR_DATA, 1'b1);
    ordv_nr_end();
    ordv_nr_check(tag, ORDV_NR_DATA, mcheck);
    env.check(mcheck, $sformatf("%s: the violation came before the load left", tag));

    // the model compares doublewords, so the report of the address half is placed here
    tag = "store address from the MMIO load";
    ordv_nr_begin(ORDV_NR_ADDRESS, 1'b1);
    for (int i = 0; i < ORDV_NR_WAIT && (ordv_nr_sta.size() == 0 || cyc <= ordv_nr_sta[$] + 1);
         i++)
      @(negedge i_clk);
    env.check(ordv_nr_sta.size() > 0 && ordv_nr_last(ordv_nr_std) >= 0 &&
              ordv_nr_last(ordv_nr_std) < ordv_nr_last(ordv_nr_sta),
              $sformatf("%s: store address packets%s, data packets%s", tag,
                        ordv_nr_cycles(ordv_nr_sta), ordv_nr_cycles(ordv_nr_std)));
    if (ordv_nr_sta.size() > 0) ordv_nr_report_at(ordv_nr_sta[$] + ORDV_NR_REPORT_LAT);
    ordv_nr_end();
    ordv_nr_check(tag, ORDV_NR_ADDRESS, mcheck);
    env.check(mcheck, $sformatf("%s: the violation came before the load left", tag));
  endtask

  task automatic test_ordv_nr_kill();
    bit mcheck;
    string tag;

    // reported while the load has had only its first issue
    tag = "violation two cycles after the first MMIO report";
    ordv_nr_begin(ORDV_NR_DISJOINT, 1'b0);
    for (int i = 0; i < ORDV_NR_WAIT && ordv_nr_marked < 0; i++) @(negedge i_clk);
    env.check(ordv_nr_marked >= 0, $sformatf("%s: no MMIO report", tag));
    if (ordv_nr_marked >= 0) ordv_nr_report_at(ordv_nr_marked + 2);
    ordv_nr_end();
    ordv_nr_check(tag, ORDV_NR_DISJOINT, mcheck);
    env.check(ordv_nr_left < 0 && ordv_nr_performs.size() > 0 &&
              ordv_nr_performs[0] > ordv_nr_cut && ordv_nr_cut >= 0,
              $sformatf("%s: later packet before the kill in cycle %0d, kill in %0d, performs%s",
                        tag, ordv_nr_rel(ordv_nr_left), ordv_nr_rel(ordv_nr_cut),
                        ordv_nr_cycles(ordv_nr_performs)));

    // the named load belongs to the next instruction
    tag = "violation on a load of the next instruction";
    ordv_nr_begin(ORDV_NR_YOUNGER, 1'b0);
    ordv_nr_end();
    ordv_nr_check(tag, ORDV_NR_YOUNGER, mcheck);
    env.check(ordv_nr_left >= 0 && ordv_nr_left <= ordv_nr_report + 1,
              $sformatf("%s: the load left in cycle %0d, violation in cycle %0d", tag,
                        ordv_nr_rel(ordv_nr_left), ordv_nr_rel(ordv_nr_report)));
  endtask

  // the report swept over the cycles around the load's later packet of an undisturbed run
  task automatic test_ordv_nr_sweep();
    bit mcheck;
    string tag;
    longint second;
    int outcomes[2];
    ordv_nr_begin(ORDV_NR_DISJOINT, 1'b0);
    ordv_nr_end();
    ordv_nr_summary("calibration");
    second = ordv_nr_rel(ordv_nr_left);
    env.check(second >= 0 && ordv_nr_groups == 1 && ordv_nr_performs.size() == 1 &&
              ordv_nr_kill_log == "",
              $sformatf("calibration: later packet in cycle %0d, %0d retire groups, performs%s, kills%s",
                        second, ordv_nr_groups, ordv_nr_cycles(ordv_nr_performs), ordv_nr_kill_log));
    expect_done(0);
    if (second < 0) return;

    outcomes = '{default: 0};
    for (int offset = -ORDV_NR_EARLY; offset <= ORDV_NR_LATE; offset++) begin
      tag = $sformatf("violation %0d cycles from the later packet", offset);
      ordv_nr_begin(ORDV_NR_DISJOINT, 1'b1);
      ordv_nr_report_at(ordv_nr_start + second + offset);
      ordv_nr_end();
      ordv_nr_check(tag, ORDV_NR_DISJOINT, mcheck);
      outcomes[mcheck]++;
    end
    $display("sweep: %0d ordering kills, %0d machine checks", outcomes[0], outcomes[1]);
    env.check(outcomes[0] > 0 && outcomes[1] > 0,
              $sformatf("the sweep met %0d ordering kills and %0d machine checks", outcomes[0],
                        outcomes[1]));
  endtask
