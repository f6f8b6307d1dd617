  // scheduler entry flips with dependents waiting

  localparam int IQF_INT = 0;
  localparam int IQF_MEM = 1;
  localparam int IQF_FP = 2;

  // thread 0's window at the flip, and whether thread 1 runs beside it
  localparam int IQF_EMPTY = 0;
  localparam int IQF_FULL = 1;
  localparam int IQF_BOTH = 2;

  // the flipped micro-op, and what happened to it and to the threads after the flip
  bit iqf_armed;
  int iqf_tid;
  seq_t iqf_seq;
  rob_idx_t iqf_rob;
  bit iqf_rob_known;
  int iqf_ports[2];
  int iqf_kills[NUM_THREADS];
  int iqf_issued;
  int iqf_window;
  longint iqf_first_kill;

  always @(posedge i_clk) begin
    if (i_rst_n && iqf_armed) begin
      // the entry must not issue before its thread's first recovery kill
      for (int p = iqf_ports[0]; p <= iqf_ports[1]; p++) begin
        if (o_iss_valid[p] && iqf_kills[iqf_tid] == 0 &&
            (!iqf_rob_known ? (int'(o_iss_pkt[p].tid) == iqf_tid && o_iss_pkt[p].seq == iqf_seq) :
             (int'(o_iss_pkt[p].tid) == iqf_tid) ? (o_iss_pkt[p].seq == iqf_seq || o_iss_pkt[p].rob == iqf_rob) :
             (o_iss_pkt[p].seq == iqf_seq && o_iss_pkt[p].rob == iqf_rob))) begin
          iqf_issued++;
          env.note($sformatf("flipped entry issued in cycle %0d on port %0d as t%0d seq %0d rob %0d",
                             cyc, p, o_iss_pkt[p].tid, o_iss_pkt[p].seq, o_iss_pkt[p].rob));
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (o_kill[t].valid) begin
          if (t == iqf_tid && iqf_kills[t] == 0) begin
            iqf_window = errs.window_size(t, 1'b0);
            iqf_first_kill = cyc;
          end
          iqf_kills[t]++;
        end
      end
    end
  end

  // The target waits in its queue at the end of a dependency chain and has two dependents,
  // the first of them a 1-cycle one on the integer and memory sides. With an empty window an
  // older, independent divide holds retire while the chain runs, so nothing has retired for
  // more than the window's twelve cycles when the target issues. Without it the chain retires
  // up to the target.
  task automatic iqf_program(int kind, int scen, int pad, output vaddr_t target_pc);
    wb_prog_gen gen;
    clear_programs();
    gen = new(env.prog[0]);
    for (int i = 0; i < 40; i++) gen.alu(OP_ADDI, 10 + i % 16, 0, -1, i);
    gen.li(1, 100000);
    gen.li(2, 7);
    gen.li(3, 11);
    if (scen == IQF_EMPTY) gen.div(4, 1, 2);
    if (kind == IQF_FP) begin
      gen.fop(CL_FMA, OP_FADD, 5, 1, 2);
      for (int i = 0; i < 6; i++) gen.fop(CL_FMA, OP_FADD, 5, 5, 2);
    end else begin
      gen.alu(OP_ADDI, 5, 3, -1, 1);
      for (int i = 0; i < 20; i++) gen.alu(OP_ADDI, 5, 5, -1, i);
      if (kind == IQF_MEM) gen.alu(OP_AND, 5, 5, 0);
    end
    for (int i = 0; i < pad; i++) gen.alu(OP_ADD, 26 + i % 4, 5, 0);
    target_pc = env.prog[0].base + 39'(4 * gen.here());
    case (kind)
      IQF_INT: begin
        gen.alu(OP_ADD, 6, 5, 3);
        gen.alu(OP_ADDI, 7, 6, -1, 1);
        gen.alu(OP_ADD, 8, 6, 7);
      end
      IQF_MEM: begin
        gen.ld(6, 5, 512);
        gen.alu(OP_ADDI, 7, 6, -1, 1);
        gen.alu(OP_ADD, 8, 6, 7);
      end
      default: begin
        gen.fop(CL_FMA, OP_FADD, 6, 5, 3);
        gen.fop(CL_FMA, OP_FADD, 7, 6, 6);
        gen.fop(CL_FMA, OP_FMUL, 8, 6, 7);
        gen.fcvt(OP_FMV_XF, 9, 8);
      end
    endcase
    for (int i = 0; i < 24; i++) gen.alu(OP_ADDI, 10 + i % 16, 0, -1, 3 * i);
    gen_epilogue(gen);
    env.fe_bubble_pct[0] = 0;

    // a thread without a program fetches NOPs, so an idle thread halts at once
    if (NUM_THREADS > 1 && scen == IQF_BOTH) dense_program(1, 900);
    else if (NUM_THREADS > 1) begin
      gen = new(env.prog[1]);
      gen.halt();
    end
    env.div_min = 60;
    env.div_max = 60;
    env.mem.bank_pct = 0;
    env.mem.miss_pct = 0;
  endtask

  // sequence number of the renamed, live micro-op of thread t at pc
  function automatic int iqf_live_seq(int t, vaddr_t pc);
    foreach (m_live[t][k])
      if (m_live[t][k].uop.pc == pc && m_live[t][k].killed_at < 0 && m_live[t][k].retired_at < 0)
        return k;
    return -1;
  endfunction

  // waits for the target in its queue; returns the entry, or the queue for the integer side
  task automatic iqf_find(int kind, vaddr_t pc, int max_cycles, output int seq, output int where);
    int count;
    int age;
    seq = -1;
    where = -1;
    age = 0;
    for (int i = 0; i < max_cycles && where < 0; i++) begin
      @(negedge i_clk);
      if (seq < 0) seq = iqf_live_seq(0, pc);
      if (seq < 0) continue;

      // renamed in D1, so the entry is written two cycles on; until then an integer entry
      // that matches is a stale copy
      if (++age < 3) continue;
      case (kind)
        IQF_INT: begin
          u_flip.flip_int_uop(0, seq, -1, count, where);
          if (count == 0) where = -1;
        end
        IQF_MEM: where = u_flip.mem_entry(0, seq);
        default: where = u_flip.fp_entry(0, seq);
      endcase
    end
  endtask

  function automatic string iqf_kind_name(int kind);
    return (kind == IQF_INT) ? "integer" : (kind == IQF_MEM) ? "memory" : "FP";
  endfunction

  function automatic string iqf_scen_name(int scen);
    return (scen == IQF_EMPTY) ? "empty window" : (scen == IQF_FULL) ? "full window" :
        "both threads busy";
  endfunction

  // One flip and its checks. A flipped tag of the waiting source or a flipped class can leave
  // an entry that never issues, which the head hang check flushes as a corrected error, so
  // either reaction is taken there.
  task automatic iqf_segment(int kind, int scen, string field, int b, int pad,
                             output int queue);
    vaddr_t pc;
    int seq;
    int where;
    int count;
    int violations;
    bit hang_ok;
    bit hung;
    bit payload;
    logic [31:0] synd;
    logic [31:0] ce;
    logic err;
    string tag;
    queue = -1;
    tag = $sformatf("%s entry, %s, %s (bit %0d)", iqf_kind_name(kind), iqf_scen_name(scen),
                    field, b);
    err_setup();
    hang_reported = 1'b0;
    env.n_printed = 0;
    iqf_program(kind, scen, pad, pc);
    reset_dut(8);
    u_apb.write(REG_HANG, 32'd400, 4'b0011, err);
    iqf_find(kind, pc, 400, seq, where);
    if (where < 0) begin
      env.fail($sformatf("%s: the target never reached its queue", tag));
      return;
    end
    queue = (kind == IQF_INT) ? where : 0;
    iqf_tid = 0;
    iqf_seq = seq_t'(seq);
    iqf_ports = (kind == IQF_INT) ? '{P_ALU0, P_ALUMD} : (kind == IQF_MEM) ? '{P_MEM0, P_MEM1} :
        '{P_FP0, P_FP1};
    iqf_kills = '{default: 0};
    iqf_issued = 0;
    iqf_window = -1;
    iqf_first_kill = -1;
    violations = u_issue_check.violations;

    // the memory entry keeps its rob index in the payload macro, so only its seq is matched
    case (kind)
      IQF_INT: begin
        u_flip.flip_int_uop(0, seq, b, count, where);
        iqf_rob = rob_idx_t'(u_flip.match_rob);
        iqf_rob_known = 1'b1;
      end
      IQF_MEM: begin
        iqf_rob_known = 1'b0;
        u_flip.flip_row(SITE_IQ_MEM, 0, where, b);
      end
      default: begin
        iqf_rob = u_flip.fp_rob[where];
        iqf_rob_known = 1'b1;
        u_flip.flip_row(SITE_IQ_FP, 0, where, b);
      end
    endcase
    iqf_armed = 1'b1;
    if (field == "tid") begin
      $assertoff;
      @(negedge i_clk);
      $asserton;
    end

    run_until_done(3000);
    iqf_armed = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    u_apb.read(12'h040, synd, err);
    u_apb.read(12'h050, ce, err);
    payload = synd[0] && synd[5:2] == 4'(ES_IQ_PAYLOAD);
    hang_ok = (field == "src[0]" || field == "src_valid" || field == "cls");
    hung = !synd[0] && kills_of(0, KR_REBUILD) > 0 && ce == 32'd1;
    $display("%s: queue %0d, SYND %h, CNT_CE %0d, kills %0d/%0d, window %0d at the first kill in cycle %0d, issued %0d, source violations %0d",
             tag, queue, synd, ce, iqf_kills[0], (NUM_THREADS > 1) ? iqf_kills[1] : 0,
             iqf_window, iqf_first_kill, iqf_issued, u_issue_check.violations - violations);
    env.check(payload || (hang_ok && hung),
              $sformatf("%s: SYND %h, CNT_CE %0d, expected the payload error%s", tag, synd, ce,
                        hang_ok ? " or a head hang flush" : ""));
    if (payload)
      env.check(synd[15] == 1'b0, $sformatf("%s: SYND %h names a thread for a payload error", tag,
                                             synd));
    env.check(iqf_issued == 0, $sformatf("%s: the flipped entry issued %0d times before its thread's recovery",
                                         tag, iqf_issued));
    env.check(iqf_kills[0] > 0, $sformatf("%s: thread 0 was never killed after the flip", tag));
    if (NUM_THREADS > 1 && scen == IQF_BOTH && payload)
      env.check(iqf_kills[1] > 0, $sformatf("%s: thread 1 was busy and did not roll back", tag));
    if (payload && field != "at_head" && field != "src_valid")
      env.check((scen == IQF_EMPTY) == (iqf_window == 0),
                $sformatf("%s: thread 0's window held %0d micro-ops at its first kill, the stimulus missed the %s",
                          tag, iqf_window, iqf_scen_name(scen)));
    env.check(u_issue_check.violations == violations,
              $sformatf("%s: %0d issues on a source with no live producer", tag,
                        u_issue_check.violations - violations));
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  task automatic test_flip_iq_entry(int kind);
    string name[$];
    int bit_idx[$];
    int queue;
    int last;
    if (kind == IQF_INT) u_flip.int_fields(name, bit_idx);
    else u_flip.iq_fields((kind == IQF_MEM) ? SITE_IQ_MEM : SITE_IQ_FP, name, bit_idx);
    last = (NUM_THREADS > 1) ? IQF_BOTH : IQF_FULL;
    for (int scen = IQF_EMPTY; scen <= last; scen++)
      foreach (name[k]) iqf_segment(kind, scen, name[k], bit_idx[k], 0, queue);
  endtask

  // at_head set in an ALU micro-op of integer queue 1 whose dependents wait, with the thread's
  // window empty, as the miss of the bit-flip campaign
  task automatic test_flip_iq_at_head();
    string name[$];
    int bit_idx[$];
    int b;
    int queue;
    int seq;
    int where;
    bit found;
    vaddr_t pc;
    u_flip.int_fields(name, bit_idx);
    b = -1;
    foreach (name[k]) if (name[k] == "at_head") b = bit_idx[k];

    // pad micro-ops on the chain move the target between the queues
    found = 1'b0;
    for (int pad = 0; pad < 12 && !found; pad++) begin
      err_setup();
      iqf_program(IQF_INT, IQF_EMPTY, pad, pc);
      reset_dut(8);
      iqf_find(IQF_INT, pc, 400, seq, where);
      if (where != 1) continue;
      iqf_segment(IQF_INT, IQF_EMPTY, "at_head", b, pad, queue);
      found = queue == 1;
      if (NUM_THREADS > 1) iqf_segment(IQF_INT, IQF_BOTH, "at_head", b, pad, queue);
    end
    env.check(found, "no program put the target in integer queue 1");
  endtask

  // The target's destination is rewritten to the register of an older ALU micro-op that
  // waits on a divide, with the payload parity left wrong. The target's select-cycle wakeup
  // then wakes that register, and its one consumer, which waits for nothing else, is selected
  // in the next cycle, before the issue hold. Its packet must be dropped, so no consumer
  // issues on the waiting producer's register.
  bit iqd_armed;
  ptag_t iqd_tag;
  seq_t iqd_seq;
  longint iqd_wake_at;
  longint iqd_sel_at;
  longint iqd_hold_at;
  int iqd_issued;

  always @(posedge i_clk) begin
    if (i_rst_n && iqd_armed && iqf_kills[0] == 0) begin
      for (int p = P_ALU0; p <= P_ALUMD; p++) begin
        if (u_dut.u_iq_int.o_wake[p].valid && u_dut.u_iq_int.o_wake[p].tag == iqd_tag &&
            iqd_wake_at < 0)
          iqd_wake_at = cyc;
        if (o_iss_valid[p] && o_iss_pkt[p].tid == tid_t'(0) && o_iss_pkt[p].seq == iqd_seq) begin
          iqd_issued++;
          env.note($sformatf("consumer of the woken register issued in cycle %0d on port %0d",
                             cyc, p));
        end
      end
      for (int p = 0; p < 2; p++) begin
        if ((u_dut.u_iq_int.g_queue[0].u_queue.o_sel_valid[p] &&
             u_dut.u_iq_int.g_queue[0].u_queue.o_sel_tid[p] == tid_t'(0) &&
             u_dut.u_iq_int.g_queue[0].u_queue.o_sel_seq[p] == iqd_seq) ||
            (u_dut.u_iq_int.g_queue[1].u_queue.o_sel_valid[p] &&
             u_dut.u_iq_int.g_queue[1].u_queue.o_sel_tid[p] == tid_t'(0) &&
             u_dut.u_iq_int.g_queue[1].u_queue.o_sel_seq[p] == iqd_seq))
          if (iqd_sel_at < 0) iqd_sel_at = cyc;
      end
      if (u_dut.iss_hold && iqd_hold_at < 0) iqd_hold_at = cyc;
    end
  end

  task automatic iqd_segment(bit both);
    wb_prog_gen gen;
    vaddr_t base;
    int pc_producer;
    int pc_consumer;
    int pc_target;
    int seq;
    int seq_producer;
    int where;
    int count;
    int violations;
    int dst_bit;
    int parity_bit;
    ptag_t target_tag;
    ptag_t flips;
    bit payload;
    logic [31:0] synd;
    logic err;
    string name[$];
    int bit_idx[$];
    string tag;
    tag = both ? "woken waiting register, both threads busy" : "woken waiting register";
    err_setup();
    hang_reported = 1'b0;
    env.n_printed = 0;

    // divide, producer on it, consumer on the producer, then the chain and the target
    clear_programs();
    gen = new(env.prog[0]);
    for (int i = 0; i < 40; i++) gen.alu(OP_ADDI, 10 + i % 16, 0, -1, i);
    gen.li(1, 100000);
    gen.li(2, 7);
    gen.li(3, 11);
    gen.div(4, 1, 2);
    pc_producer = gen.here();
    gen.alu(OP_ADDI, 9, 4, -1, 1);
    pc_consumer = gen.here();
    gen.alu(OP_ADDI, 26, 9, -1, 1);
    gen.alu(OP_ADDI, 5, 3, -1, 1);
    for (int i = 0; i < 20; i++) gen.alu(OP_ADDI, 5, 5, -1, i);
    pc_target = gen.here();
    gen.alu(OP_ADD, 6, 5, 3);
    gen.alu(OP_ADDI, 7, 6, -1, 1);
    gen.alu(OP_ADD, 8, 6, 7);
    for (int i = 0; i < 24; i++) gen.alu(OP_ADDI, 10 + i % 16, 0, -1, 3 * i);
    gen_epilogue(gen);
    env.fe_bubble_pct[0] = 0;
    if (NUM_THREADS > 1 && both) dense_program(1, 900);
    else if (NUM_THREADS > 1) begin
      gen = new(env.prog[1]);
      gen.halt();
    end
    env.div_min = 60;
    env.div_max = 60;
    env.mem.bank_pct = 0;
    env.mem.miss_pct = 0;
    base = env.prog[0].base;

    reset_dut(8);
    u_apb.write(REG_HANG, 32'd400, 4'b0011, err);
    iqf_find(IQF_INT, base + 39'(4 * pc_target), 400, seq, where);
    seq_producer = iqf_live_seq(0, base + 39'(4 * pc_producer));
    iqd_seq = seq_t'(iqf_live_seq(0, base + 39'(4 * pc_consumer)));
    if (where < 0 || seq_producer < 0) begin
      env.fail($sformatf("%s: the target never reached its queue", tag));
      return;
    end

    // x9 and x6 are written only by the producer and the target
    iqd_tag = u_dut.u_rat.map_tag_r[0][DOM_INT][9];
    target_tag = u_dut.u_rat.map_tag_r[0][DOM_INT][6];
    u_flip.int_fields(name, bit_idx);
    dst_bit = -1;
    parity_bit = -1;
    foreach (name[k]) begin
      if (name[k] == "dst") dst_bit = bit_idx[k];
      if (name[k] == "parity") parity_bit = bit_idx[k];
    end
    iqf_tid = 0;
    iqf_seq = seq_t'(seq);
    iqf_ports = '{P_ALU0, P_ALUMD};
    iqf_kills = '{default: 0};
    iqf_issued = 0;
    iqf_window = -1;
    iqf_first_kill = -1;
    iqd_wake_at = -1;
    iqd_sel_at = -1;
    iqd_hold_at = -1;
    iqd_issued = 0;
    violations = u_issue_check.violations;

    flips = target_tag ^ iqd_tag;
    for (int b = 0; b < PTAG_W; b++)
      if (flips[b]) u_flip.flip_int_uop(0, seq, dst_bit + b, count, where);
    if (!(^flips)) u_flip.flip_int_uop(0, seq, parity_bit, count, where);
    iqf_rob = rob_idx_t'(u_flip.match_rob);
    iqf_rob_known = 1'b1;
    iqf_armed = 1'b1;
    iqd_armed = 1'b1;

    run_until_done(3000);
    iqf_armed = 1'b0;
    iqd_armed = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    u_apb.read(12'h040, synd, err);
    payload = synd[0] && synd[5:2] == 4'(ES_IQ_PAYLOAD);
    $display("%s: tag %h for %h, woken in cycle %0d, consumer selected in cycle %0d, hold from cycle %0d, consumer issued %0d, SYND %h, kills %0d, source violations %0d",
             tag, iqd_tag, target_tag, iqd_wake_at, iqd_sel_at, iqd_hold_at, iqd_issued, synd,
             iqf_kills[0], u_issue_check.violations - violations);
    env.check(iqd_wake_at >= 0, $sformatf("%s: the flipped destination was never woken", tag));
    env.check(iqd_sel_at == iqd_wake_at + 1,
              $sformatf("%s: the consumer was selected in cycle %0d, not the cycle after the wakeup in cycle %0d",
                        tag, iqd_sel_at, iqd_wake_at));
    env.check(iqd_hold_at == iqd_wake_at + 2,
              $sformatf("%s: the issue hold began in cycle %0d, not two cycles after the wakeup in cycle %0d",
                        tag, iqd_hold_at, iqd_wake_at));
    env.check(iqd_issued == 0, $sformatf("%s: the consumer issued %0d times before thread 0's recovery",
                                         tag, iqd_issued));
    env.check(iqf_issued == 0, $sformatf("%s: the flipped entry issued %0d times before thread 0's recovery",
                                         tag, iqf_issued));
    env.check(payload, $sformatf("%s: SYND %h, expected the payload error", tag, synd));
    env.check(iqf_kills[0] > 0, $sformatf("%s: thread 0 was never killed after the flip", tag));
    env.check(u_issue_check.violations == violations,
              $sformatf("%s: %0d issues on a source with no live producer", tag,
                        u_issue_check.violations - violations));
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  task automatic test_flip_iq_int_dst();
    iqd_segment(1'b0);
    if (NUM_THREADS > 1) iqd_segment(1'b1);
  endtask

  // A load stays in the memory queue from its issue to its LSU report, and after a bank
  // conflict it issues again from the same entry. A flip there must be caught where the
  // entry is next used: a hit report that no longer matches must not leave the load waiting,
  // and a reissue must meet the entry check.
  task automatic iqf_issued_segment(string field, int b, bit conflict);
    vaddr_t pc;
    int seq;
    int where;
    int port;
    int violations;
    bit payload;
    bit clean;
    logic [31:0] synd;
    logic [31:0] ce;
    logic err;
    string tag;
    tag = $sformatf("issued load, %s, %s (bit %0d)", conflict ? "bank conflict and reissue" :
                    "hit report", field, b);
    err_setup();
    hang_reported = 1'b0;
    env.n_printed = 0;
    iqf_program(IQF_MEM, IQF_FULL, 0, pc);
    env.mem.bank_pct = conflict ? 100 : 0;
    reset_dut(8);
    u_apb.write(REG_HANG, 32'd400, 4'b0011, err);
    seq = -1;
    port = -1;
    for (int i = 0; i < 400 && port < 0; i++) begin
      @(negedge i_clk);
      if (seq < 0) seq = iqf_live_seq(0, pc);
      if (seq < 0) continue;
      for (int p = P_MEM0; p <= P_MEM1; p++)
        if (o_iss_valid[p] && o_iss_pkt[p].tid == tid_t'(0) && o_iss_pkt[p].seq == seq_t'(seq))
          port = p;
    end
    where = (port >= 0) ? u_flip.mem_entry(0, seq) : -1;
    if (where < 0) begin
      env.fail($sformatf("%s: the load never issued or left no entry", tag));
      return;
    end

    violations = u_issue_check.violations;
    u_flip.flip_row(SITE_IQ_MEM, 0, where, b);
    if (field == "tid") $assertoff;

    // the cluster model takes the packet at the next rising edge and decides the report
    // there, so the rate drops after it and the reissue hits
    @(negedge i_clk);
    env.mem.bank_pct = 0;
    if (field == "tid") $asserton;

    run_until_done(3000);
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    u_apb.read(12'h040, synd, err);
    u_apb.read(12'h050, ce, err);
    payload = synd[0] && synd[5:2] == 4'(ES_IQ_PAYLOAD);
    clean = !synd[0] && ce == 32'd0;
    $display("%s: issued on port %0d, entry %0d, SYND %h, CNT_CE %0d, head flushes %0d, source violations %0d",
             tag, port, where, synd, ce, kills_of(0, KR_REBUILD),
             u_issue_check.violations - violations);
    if (conflict)
      env.check(payload, $sformatf("%s: SYND %h, CNT_CE %0d, expected the payload error at the reissue",
                                   tag, synd, ce));
    else
      env.check(payload || clean,
                $sformatf("%s: SYND %h, CNT_CE %0d, expected the payload error or no effect", tag,
                          synd, ce));
    env.check(u_issue_check.violations == violations,
              $sformatf("%s: %0d issues on a source with no live producer", tag,
                        u_issue_check.violations - violations));
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  task automatic test_flip_mem_issued();
    string name[$];
    int bit_idx[$];
    u_flip.iq_fields(SITE_IQ_MEM, name, bit_idx);
    for (int conflict = 0; conflict < 2; conflict++)
      foreach (name[k]) iqf_issued_segment(name[k], bit_idx[k], conflict[0]);
  endtask

  // the load of iqf_program on the MMIO page
  task automatic iqm_mmio_program(output vaddr_t target_pc);
    wb_prog_gen gen;
    clear_programs();
    gen = new(env.prog[0]);
    for (int i = 0; i < 40; i++) gen.alu(OP_ADDI, 10 + i % 16, 0, -1, i);
    gen.li(3, 11);
    gen.li(MMIO_REG, int'(MMIO_BASE));
    gen.alu(OP_ADDI, 5, 3, -1, 1);
    for (int i = 0; i < 20; i++) gen.alu(OP_ADDI, 5, 5, -1, i);
    gen.alu(OP_AND, 5, 5, 0);
    gen.alu(OP_ADD, 5, 5, MMIO_REG);
    target_pc = env.prog[0].base + 39'(4 * gen.here());
    gen.ld(6, 5, 8);
    gen.alu(OP_ADDI, 7, 6, -1, 1);
    gen.alu(OP_ADD, 8, 6, 7);
    for (int i = 0; i < 24; i++) gen.alu(OP_ADDI, 10 + i % 16, 0, -1, 3 * i);
    gen_epilogue(gen);
    env.fe_bubble_pct[0] = 0;
    if (NUM_THREADS > 1) begin
      gen = new(env.prog[1]);
      gen.halt();
    end
    env.mem.bank_pct = 0;
    env.mem.miss_pct = 0;
  endtask

  // issue state of a memory entry, as tb_flip numbers it
  localparam int IQM_DONE_A = 0;
  localparam int IQM_DONE_D = 1;
  localparam int IQM_MMIO = 2;

  // when the flip is made
  localparam int IQM_BEFORE_ISSUE = 0;
  localparam int IQM_AFTER_ISSUE = 1;
  localparam int IQM_HEAD_WAIT = 2;
  localparam int IQM_AFTER_HEAD_ISSUE = 3;

  function automatic string iqm_field_name(int field);
    return (field == IQM_DONE_A) ? "done[0]" : (field == IQM_DONE_D) ? "done[1]" : "mmio";
  endfunction

  function automatic string iqm_when_name(int when);
    case (when)
      IQM_BEFORE_ISSUE: return "before its issue";
      IQM_AFTER_ISSUE: return "after its issue";
      IQM_HEAD_WAIT: return "while it waits for the head";
      default: return "after its issue at the head";
    endcase
  endfunction

  // negedges until the target has issued n times; returns the port of the last issue
  task automatic iqm_wait_issues(vaddr_t pc, int n, int max_cycles, inout int seq,
                                 output int port);
    int count;
    count = 0;
    port = -1;
    for (int i = 0; i < max_cycles && count < n; i++) begin
      @(negedge i_clk);
      if (seq < 0) seq = iqf_live_seq(0, pc);
      if (seq < 0) continue;
      for (int p = P_MEM0; p <= P_MEM1; p++)
        if (o_iss_valid[p] && o_iss_pkt[p].tid == tid_t'(0) && o_iss_pkt[p].seq == seq_t'(seq)) begin
          count++;
          port = p;
        end
    end
    if (count < n) port = -1;
  endtask

  // The done bits and the MMIO mark of a memory entry change after it is written. A flip of
  // one must end as a payload error, or for an MMIO load that may already have been
  // performed in a logged machine check, and never in a second issue of the load before its
  // thread's recovery, a lost reissue, a second MMIO access or a head-hang flush. After the
  // issue at the head the access is performed, so the payload error's rollback meets it and
  // the machine check (ES_ROLLBACK_NR) replaces the payload error in SYND.
  task automatic iqm_state_segment(int field, bit mmio, int when, bit conflict);
    vaddr_t pc;
    int seq;
    int where;
    int port;
    int violations;
    int performs;
    bit payload;
    bit mcheck;
    bit meets;
    bit done;
    logic [31:0] synd;
    logic [31:0] ce;
    logic [31:0] mc;
    logic err;
    string tag;
    tag = $sformatf("%s load, %s flipped %s%s", mmio ? "MMIO" : "plain", iqm_field_name(field),
                    iqm_when_name(when), conflict ? ", bank conflict" : "");
    err_setup();
    hang_reported = 1'b0;
    env.n_printed = 0;
    if (mmio) begin
      iqm_mmio_program(pc);
      for (int t = 0; t < NUM_THREADS; t++) errs.mcheck_ok[t] = 1'b1;
    end else iqf_program(IQF_MEM, IQF_FULL, 0, pc);
    env.mem.bank_pct = conflict ? 100 : 0;
    reset_dut(8);
    u_apb.write(REG_HANG, 32'd400, 4'b0011, err);

    // the entry is looked up before the flip, since the lookup needs it valid
    seq = -1;
    where = -1;
    case (when)
      IQM_BEFORE_ISSUE: begin
        iqf_find(IQF_MEM, pc, 400, seq, where);
        port = 0;
      end
      IQM_AFTER_ISSUE: iqm_wait_issues(pc, 1, 400, seq, port);
      IQM_HEAD_WAIT: begin
        iqm_wait_issues(pc, 1, 400, seq, port);
        repeat (LSU_RPT_LAT + 2) @(negedge i_clk);
      end
      default: iqm_wait_issues(pc, 2, 800, seq, port);
    endcase
    if (when != IQM_BEFORE_ISSUE) begin
      @(negedge i_clk);
      if (port >= 0) where = u_flip.mem_entry(0, seq);
    end
    env.mem.bank_pct = 0;
    if (port < 0 || where < 0) begin
      env.fail($sformatf("%s: the load never reached the state of the flip", tag));
      return;
    end
    if (when == IQM_HEAD_WAIT)
      env.check(u_flip.mem_mmio(where), $sformatf("%s: entry %0d is not marked MMIO", tag, where));

    iqf_tid = 0;
    iqf_seq = seq_t'(seq);
    iqf_rob_known = 1'b0;
    iqf_ports = '{P_MEM0, P_MEM1};
    iqf_kills = '{default: 0};
    iqf_issued = 0;
    iqf_window = -1;
    iqf_first_kill = -1;
    violations = u_issue_check.violations;
    u_flip.flip_mem_state(where, field);
    iqf_armed = 1'b1;

    run_until_done(3000);
    iqf_armed = 1'b0;
    u_apb.read(12'h040, synd, err);
    u_apb.read(12'h050, ce, err);
    u_apb.read(12'h05C, mc, err);
    mcheck = mc != 0;
    meets = mmio && when == IQM_AFTER_HEAD_ISSUE;
    if (meets)
      payload = synd[0] && synd[5:2] == 4'(ES_ROLLBACK_NR) && ce != 0 && mcheck;
    else payload = synd[0] && synd[5:2] == 4'(ES_IQ_PAYLOAD);
    done = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) done &= errs.ckstop[t] || env.refm[t].halted();
    performs = env.mem.mmio_performs.exists(env.mem.key(tid_t'(0), seq_t'(seq))) ?
        env.mem.mmio_performs[env.mem.key(tid_t'(0), seq_t'(seq))] : 0;
    $display("%s: entry %0d, SYND %h, CNT_CE %0d, CNT_MCHECK %0d, kills %0d/%0d, issued %0d, MMIO performs %0d, source violations %0d",
             tag, where, synd, ce, mc, iqf_kills[0], (NUM_THREADS > 1) ? iqf_kills[1] : 0,
             iqf_issued, performs, u_issue_check.violations - violations);
    env.check(payload, $sformatf("%s: SYND %h, CNT_CE %0d, CNT_MCHECK %0d, expected the payload error%s",
                                 tag, synd, ce, mc,
                                 meets ? " and the machine check of its rollback" : ""));
    env.check(!mcheck || mmio, $sformatf("%s: machine check on a plain load", tag));
    env.check(done, $sformatf("%s: a thread neither finished nor stopped", tag));
    env.check(iqf_issued == 0, $sformatf("%s: the load issued %0d times more before its thread's recovery",
                                         tag, iqf_issued));
    env.check(iqf_kills[0] > 0, $sformatf("%s: thread 0 was never killed after the flip", tag));
    env.check(performs <= 1, $sformatf("%s: the MMIO access was made %0d times", tag, performs));
    env.check(u_issue_check.violations == violations,
              $sformatf("%s: %0d issues on a source with no live producer", tag,
                        u_issue_check.violations - violations));
  endtask

  task automatic test_flip_mem_done();
    for (int field = IQM_DONE_A; field <= IQM_DONE_D; field++)
      for (int conflict = 0; conflict < 2; conflict++)
        iqm_state_segment(field, 1'b0, IQM_AFTER_ISSUE, conflict[0]);
    iqm_state_segment(IQM_DONE_A, 1'b0, IQM_BEFORE_ISSUE, 1'b0);
  endtask

  task automatic test_flip_mem_mmio();
    iqm_state_segment(IQM_MMIO, 1'b0, IQM_AFTER_ISSUE, 1'b0);
    for (int when = IQM_AFTER_ISSUE; when <= IQM_AFTER_HEAD_ISSUE; when++)
      iqm_state_segment(IQM_MMIO, 1'b1, when, 1'b0);
  endtask

  // the copy of the scheduling fields in the payload row, flipped while the entry waits, must
  // fail the check at payload read as any other payload bit does
  task automatic test_flip_mem_copy();
    string name[$];
    int bit_idx[$];
    int queue;
    int last;
    u_flip.iq_fields(SITE_IQ_MEM, name, bit_idx);
    last = (NUM_THREADS > 1) ? IQF_BOTH : IQF_FULL;
    for (int scen = IQF_EMPTY; scen <= last; scen++)
      foreach (name[k]) begin
        if (!(name[k] inside {"tid", "seq", "cls"}) && name[k].substr(0, 2) != "src") continue;
        u_flip.mem_copy = 1'b1;
        iqf_segment(IQF_MEM, scen, {name[k], " copy"}, bit_idx[k], 0, queue);
        u_flip.mem_copy = 1'b0;
      end
  endtask
