  // kill or flush of an MMIO load that has made only its first issue

  localparam logic [IMM_W-1:0] MFK_LOAD_IMM = 32'h28;
  localparam int MFK_FILLER = 80;
  localparam int MFK_DIV_LAT = 4;
  localparam int MFK_WAIT = 3000;
  localparam int MFK_HANG_RESET = 32'h4000;

  localparam int MFK_ROLLBACK = 0;
  localparam int MFK_HANG = 1;

  bit mfk_watch;
  bit mfk_hold;
  bit mfk_want_empty;
  bit mfk_send_error;
  int mfk_error_delay;
  vaddr_t mfk_divide_pc;
  vaddr_t mfk_pc;
  seq_t mfk_retire_point;
  longint mfk_divide_retired;

  bit mfk_bank_due;
  seq_t mfk_bank_seq;
  string mfk_packets;

  longint mfk_error_due;
  longint mfk_error_cycle;
  bit mfk_forced;

  seq_t mfk_load_seq;
  longint mfk_first_issue;
  bit mfk_first_empty;
  longint mfk_report;
  bit mfk_marked;
  int mfk_left_before;
  int mfk_left_after;

  longint mfk_kill_cycle;
  kill_reason_e mfk_kill_reason;
  bit mfk_kill_covers;
  bit mfk_kill_empty;
  string mfk_kills;
  bit mfk_rollback_seen;
  int mfk_retires;
  int mfk_traps[3];

  // controls that met their input, and their outcomes, by kind and shape
  int mfk_met[2][2];
  int mfk_performed_first[2][2];

  function automatic bit mfk_window_empty();
    return o_rt_harden[0] == mfk_retire_point;
  endfunction

  // a ternary of two string literals pads the shorter one with spaces in a format
  function automatic string mfk_pick(bit which, string yes, string no);
    if (which) return yes;
    return no;
  endfunction

  function automatic void mfk_clear();
    mfk_hold = 1'b1;
    mfk_retire_point = '1;
    mfk_divide_retired = -1;
    mfk_bank_due = 1'b0;
    mfk_packets = "";
    mfk_error_due = -1;
    mfk_error_cycle = -1;
    mfk_forced = 1'b0;
    mfk_load_seq = '0;
    mfk_first_issue = -1;
    mfk_first_empty = 1'b0;
    mfk_report = -1;
    mfk_marked = 1'b0;
    mfk_left_before = 0;
    mfk_left_after = 0;
    mfk_kill_cycle = -1;
    mfk_kill_covers = 1'b0;
    mfk_kill_empty = 1'b0;
    mfk_kills = "";
    mfk_rollback_seen = 1'b0;
    mfk_retires = 0;
    mfk_traps = '{default: 0};
  endfunction

  // The LSU answers the load with bank conflicts until its first issue may come, so that this
  // issue finds the load at the head in the window state asked for. The report of a packet is
  // queued at the edge that ends its issue cycle, so it is rewritten one cycle later.
  always @(negedge i_clk) begin
    logic [SEQ_W:0] key;
    bit first_lane;
    bit empty;
    string marks;
    if (mfk_forced) begin
      release i_cluster_err;
      mfk_forced = 1'b0;
    end
    if (i_rst_n && mfk_watch) begin
      if (cyc == mfk_error_due) begin
        force i_cluster_err = 1'b1;
        mfk_forced = 1'b1;
        mfk_error_cycle = cyc;
      end

      // bank conflict for last cycle's packet
      if (mfk_bank_due) begin
        key = env.mem.key('0, mfk_bank_seq);
        foreach (env.mem.rpt_q[i]) begin
          if (env.mem.rpt_q[i].rpt.tid == '0 && env.mem.rpt_q[i].rpt.seq == mfk_bank_seq &&
              env.mem.rpt_q[i].rpt.mmio && env.mem.rpt_q[i].rpt.kind == LSU_MISS &&
              !env.mem.fill_pending('0, mfk_bank_seq)) begin
            env.mem.rpt_q[i].rpt.kind = LSU_BANK;
            env.mem.rpt_q[i].rpt.mmio = 1'b0;
            if (env.mem.mmio_state.exists(key)) env.mem.mmio_state.delete(key);
          end
        end
        mfk_bank_due = 1'b0;
      end

      // retire point and the retires of the two instructions
      if (o_rt_valid != '0 && o_rt_tid == '0) begin
        for (int l = 0; l < RETIRE_W; l++) begin
          if (!o_rt_valid[l]) continue;
          first_lane = l == 0 || o_rt_lane[l-1].inst_end;
          if (o_rt_lane[l].pc == mfk_divide_pc && mfk_divide_retired < 0) mfk_divide_retired = cyc;
          if (o_rt_lane[l].pc == mfk_pc && first_lane) mfk_retires++;
          mfk_retire_point = o_rt_lane[l].seq;
        end
      end

      // the window as the cycle's packets and kills find it, before a rollback starting now
      empty = mfk_window_empty();
      if (o_rt_rollback[0]) begin
        mfk_rollback_seen = 1'b1;
        mfk_retire_point = o_rt_rollback_seq[0] - 1'b1;
      end

      // packets of the load
      for (int p = P_MEM0; p <= P_MEM1; p++) begin
        if (!o_iss_valid[p] || o_iss_pkt[p].tid != '0 || o_iss_pkt[p].cls != CL_LOAD ||
            o_iss_pkt[p].imm != MFK_LOAD_IMM)
          continue;
        mfk_load_seq = o_iss_pkt[p].seq;
        if (mfk_hold && (mfk_divide_retired < 0 || (mfk_want_empty && !empty))) begin
          mfk_bank_due = 1'b1;
          mfk_bank_seq = o_iss_pkt[p].seq;
          mfk_packets = {mfk_packets, $sformatf(" %0d:%0d bank", cyc, o_iss_pkt[p].seq)};
          continue;
        end
        mfk_hold = 1'b0;
        if (mfk_first_issue < 0) begin
          mfk_first_issue = cyc;
          mfk_first_empty = empty;
          if (mfk_send_error) mfk_error_due = cyc + LSU_RPT_LAT + mfk_error_delay;
        end
        if (mfk_marked) begin
          if (mfk_kill_cycle < 0) mfk_left_before++;
          else mfk_left_after++;
        end
        marks = mfk_pick(empty, " empty", " open");
        if (mfk_marked) marks = {" marked", marks};
        mfk_packets = {mfk_packets, $sformatf(" %0d:%0d%s", cyc, o_iss_pkt[p].seq, marks)};
      end

      // MMIO reports, of the only MMIO load of the program
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        if (i_lsu_rpt_valid[m] && i_lsu_rpt[m].tid == '0 && i_lsu_rpt[m].mmio &&
            i_lsu_rpt[m].kind == LSU_MISS) begin
          mfk_marked = 1'b1;
          if (mfk_report < 0) mfk_report = cyc;
        end
      end

      // kills and traps of thread 0
      if (o_kill[0].valid) begin
        mfk_kills = {mfk_kills, $sformatf(" [cycle %0d seq %0d %s refetch %0d%s]", cyc,
                                          o_kill[0].seq, o_kill[0].reason.name(),
                                          o_kill[0].refetch, mfk_pick(empty, " empty", " open"))};
        if (mfk_kill_cycle < 0) begin
          mfk_kill_cycle = cyc;
          mfk_kill_reason = o_kill[0].reason;
          mfk_kill_empty = empty;
          mfk_kill_covers = mfk_retires == 0 && seq_killed(mfk_load_seq, o_kill[0].seq);
        end
        if (seq_killed(mfk_load_seq, o_kill[0].seq)) mfk_marked = 1'b0;
      end
      if (o_trap_valid[0] && int'(o_trap[0].kind) < 3) mfk_traps[o_trap[0].kind]++;
    end
  end

  // Filler, a divide, and the target (the load alone or after an ALU micro-op), then readers
  // of the loaded x2. The load takes its address from the divide, whose dependent issues in
  // the cycle in which the retire of a completed divide shows on the trace.
  task automatic mfk_program(bit after_alu, bit other_thread);
    wb_prog_gen gen;
    tb_inst_t inst;
    clear_programs();
    gen = new(env.prog[0]);
    gen.mem_setup();
    gen.li(8, 1);
    for (int i = 0; i < MFK_FILLER; i++) gen.alu(OP_ADDI, 10 + i % 6, 0, -1, i);
    mfk_divide_pc = env.prog[0].base + vaddr_t'(4 * gen.here());
    gen.div(9, MMIO_REG, 8);
    mfk_pc = env.prog[0].base + vaddr_t'(4 * gen.here());

    inst.n = after_alu ? 2 : 1;
    inst.hint = HINT_RANDOM;
    inst.uop = '0;
    if (after_alu) inst.uop[0] = wb_prog_gen::mk(CL_ALU, OP_ADDI, 3, 0, -1, 5);
    inst.uop[inst.n-1] = wb_prog_gen::mk(CL_LOAD, OP_LD, 2, 9, -1, MFK_LOAD_IMM);
    gen.p.insts.push_back(inst);

    for (int i = 0; i < 6; i++) gen.alu(OP_ADDI, 16 + i, 2, -1, i);
    gen_epilogue(gen);
    env.fe_enable[0] = 1'b1;
    env.fe_bubble_pct[0] = 0;
    for (int t = 1; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    if (other_thread && NUM_THREADS > 1) begin
      dense_program(1, 1200);
      env.fe_enable[1] = 1'b1;
    end
    env.div_min = MFK_DIV_LAT;
    env.div_max = MFK_DIV_LAT;
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    env.mem.fill_min = 5;
    env.mem.fill_max = 5;
  endtask

  // kind is MFK_ROLLBACK with value the cycles from the first MMIO report to the cluster
  // error, or MFK_HANG with value the HANG limit
  task automatic mfk_case(int kind, bit after_alu, bit empty, int value);
    string tag;
    logic err;
    logic [31:0] synd;
    bit mcheck;
    bit met;
    bit allowed;
    string shape;
    string window;
    shape = "alone";
    if (after_alu) shape = "after an ALU micro-op";
    window = mfk_pick(empty, "empty", "open");
    if (kind == MFK_ROLLBACK) tag = $sformatf("cluster error %0d cycles after the MMIO report", value);
    else tag = $sformatf("hang flush with HANG %0d", value);
    tag = $sformatf("%s, MMIO load %s, window %s at its first issue", tag, shape, window);
    err_setup();
    errs.mcheck_ok[0] = kind == MFK_ROLLBACK && empty;
    env.n_printed = 0;
    mfk_program(after_alu, kind == MFK_ROLLBACK);
    mfk_clear();
    mfk_want_empty = empty;
    mfk_send_error = kind == MFK_ROLLBACK;
    mfk_error_delay = value;
    reset_dut(8);
    hang_reported = 1'b0;
    mfk_watch = 1'b1;

    // the limit is written once the stream retires, so that only the target can hang
    if (kind == MFK_HANG) begin
      for (int i = 0; i < 200 && env.retired[0] == 0; i++) @(posedge i_clk);
      u_apb.write(REG_HANG, 32'(value), 4'b0011, err);
      env.check(!err && mfk_first_issue < 0,
                $sformatf("%s: HANG written after the first issue of the load or with PSLVERR",
                          tag));
    end

    // a second hang before the next retire would be a machine check
    for (int i = 0; i < MFK_WAIT && mfk_kill_cycle < 0; i++) @(posedge i_clk);
    if (kind == MFK_HANG) u_apb.write(REG_HANG, MFK_HANG_RESET, 4'b0011, err);
    run_until_done(MFK_WAIT);
    mfk_watch = 1'b0;

    $display("%s: divide retired in cycle %0d, load packets%s, first MMIO report in cycle %0d, error in cycle %0d, kills%s, target retired %0d times, performs %0d, traps %0d/%0d/%0d",
             tag, mfk_divide_retired, mfk_packets, mfk_report, mfk_error_cycle, mfk_kills,
             mfk_retires, env.mem.mmio_ctr[0], mfk_traps[TK_EXCEPTION], mfk_traps[TK_INTERRUPT],
             mfk_traps[TK_MCHECK]);

    // the input
    env.check(mfk_divide_retired >= 0 && mfk_first_issue >= mfk_divide_retired,
              $sformatf("%s: first issue of the load in cycle %0d, retire of the divide before it in cycle %0d",
                        tag, mfk_first_issue, mfk_divide_retired));
    env.check(mfk_first_empty == empty,
              $sformatf("%s: window %s at the first issue in cycle %0d", tag,
                        mfk_pick(mfk_first_empty, "empty", "open"), mfk_first_issue));
    met = mfk_report >= 0 && mfk_kill_cycle > mfk_report && (empty || !mfk_kill_empty);
    if (!empty)
      env.check(met, $sformatf("%s: first MMIO report in cycle %0d, first kill in cycle %0d with the window %s",
                               tag, mfk_report, mfk_kill_cycle,
                               mfk_pick(mfk_kill_empty, "empty", "open")));
    else if (met) mfk_met[kind][after_alu]++;

    // A packet after the MMIO report and before the kill performs the access. Then a hang
    // flush waits for the instruction's retire, and a rollback of an empty window is a
    // machine check. Otherwise the kill must cover the load.
    mcheck = mfk_traps[TK_MCHECK] > 0;
    if (mfk_left_before > 0) begin
      if (empty) mfk_performed_first[kind][after_alu]++;
      env.check(empty, $sformatf("%s: the load issued after its MMIO report with the window open",
                                 tag));
      if (kind == MFK_ROLLBACK)
        allowed = mcheck && mfk_kill_reason == KR_MCHECK && mfk_retires == 0 &&
            env.mem.mmio_ctr[0] <= 1;
      else
        allowed = !mcheck && !mfk_kill_covers && mfk_retires == 1 && env.mem.mmio_ctr[0] == 1;
      env.check(allowed,
                $sformatf("%s: the access was performed before the kill, then kills%s, %0d machine checks, %0d retires of the target and %0d performs",
                          tag, mfk_kills, mfk_traps[TK_MCHECK], mfk_retires, env.mem.mmio_ctr[0]));
    end else begin
      env.check(mfk_kill_covers &&
                mfk_kill_reason == ((kind == MFK_ROLLBACK) ? KR_ROLLBACK : KR_REBUILD),
                $sformatf("%s: kills%s, the first does not cover the load seq %0d with reason %s",
                          tag, mfk_kills, mfk_load_seq,
                          mfk_pick(kind == MFK_ROLLBACK, "rollback", "rebuild")));
      env.check(!mcheck, $sformatf("%s: %0d machine checks", tag, mfk_traps[TK_MCHECK]));
      env.check(mfk_left_after > 0 && mfk_retires == 1,
                $sformatf("%s: after the kill the load issued %0d times after its MMIO report and the target retired %0d times",
                          tag, mfk_left_after, mfk_retires));
      env.check(env.mem.mmio_ctr[0] == 1,
                $sformatf("%s: the MMIO access was performed %0d times", tag,
                          env.mem.mmio_ctr[0]));
      if (kind == MFK_ROLLBACK)
        env.check(mfk_rollback_seen == !empty,
                  $sformatf("%s: o_rt_rollback[0] %s", tag,
                            mfk_pick(mfk_rollback_seen, "raised for an empty window", "never raised")));
    end
    if (!mcheck) expect_done(0);
    for (int t = 1; t < NUM_THREADS; t++) if (env.fe_enable[t]) expect_done(t);

    // logged error and counts
    u_apb.read(12'h040, synd, err);
    if (mcheck)
      env.check(synd[0] && synd[5:2] == 4'(ES_ROLLBACK_NR) && synd[16] && synd[15] && !synd[14],
                $sformatf("%s: SYND %h, expected a machine check ES_ROLLBACK_NR of thread 0", tag,
                          synd));
    else if (kind == MFK_ROLLBACK)
      env.check(synd[0] && synd[5:2] == 4'(ES_CLUSTER) && !synd[16] && !synd[15],
                $sformatf("%s: SYND %h, expected a corrected ES_CLUSTER", tag, synd));
    else env.check(synd == '0, $sformatf("%s: SYND %h after a hang flush", tag, synd));
    expect_cnt(12'h05C, "CNT_MCHECK", mcheck ? 1 : 0);
    if (kind == MFK_HANG) expect_cnt(12'h050, "CNT_CE", 1);
  endtask

  task automatic test_mmio_first_kill();
    int delays[3] = '{0, 1, 3};
    int early[5] = '{-3, -1, 0, 1, 3};
    for (int after_alu = 0; after_alu < 2; after_alu++) begin
      foreach (delays[d]) mfk_case(MFK_ROLLBACK, after_alu[0], 1'b0, delays[d]);
      mfk_case(MFK_HANG, after_alu[0], 1'b0, 6);
    end

    // Controls with the window empty at the first issue. A sweep of the error cycle and of
    // the limit places the flush around the first MMIO report, and a case whose kill comes
    // first is not counted as a control.
    mfk_met = '{default: 0};
    mfk_performed_first = '{default: 0};
    for (int after_alu = 0; after_alu < 2; after_alu++) begin
      foreach (early[d]) mfk_case(MFK_ROLLBACK, after_alu[0], 1'b1, early[d]);
      for (int hang = 12; hang <= 24; hang += 2) mfk_case(MFK_HANG, after_alu[0], 1'b1, hang);
    end
    $display("MEASURE mmio_first_kill: controls that met their input (rollback alone, after ALU, hang alone, after ALU) %0d %0d %0d %0d, of them performed before the kill %0d %0d %0d %0d",
             mfk_met[0][0], mfk_met[0][1], mfk_met[1][0], mfk_met[1][1],
             mfk_performed_first[0][0], mfk_performed_first[0][1], mfk_performed_first[1][0],
             mfk_performed_first[1][1]);
    for (int kind = MFK_ROLLBACK; kind <= MFK_HANG; kind++)
      for (int after_alu = 0; after_alu < 2; after_alu++)
        env.check(mfk_met[kind][after_alu] > 0,
                  $sformatf("no %s control with the MMIO load %s met its input",
                            mfk_pick(kind == MFK_ROLLBACK, "rollback", "hang"),
                            mfk_pick(after_alu != 0, "after an ALU micro-op", "alone")));
  endtask
