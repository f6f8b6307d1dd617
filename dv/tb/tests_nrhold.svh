  // non-retryable head micro-op of an empty window under the issue hold

  localparam int NRH_CSR = 0;
  localparam int NRH_FENCE = 1;
  localparam int NRH_MMIO = 2;
  localparam int NRH_BOUND = 300;

  bit nrh_armed;
  seq_t nrh_seq;
  vaddr_t nrh_pc;
  bit nrh_nonretry;
  int nrh_issued;
  int nrh_issued_kills;
  int nrh_hold_cycles;

  // what the ports show of the target from the cycle it heads an empty window
  bit nrh_marked;
  seq_t nrh_marked_seq;
  longint nrh_flip_cycle;
  longint nrh_left_cycle;
  rob_idx_t nrh_left_rob;
  longint nrh_kill_cycle;
  kill_t nrh_kill;
  seq_t nrh_kill_harden;
  int nrh_kills;
  int nrh_traps;
  trap_t nrh_trap;
  longint nrh_trap_cycle;
  int nrh_retires;
  vaddr_t nrh_last_pc;
  logic [NUM_THREADS-1:0] nrh_rolling;
  int nrh_rollbacks[NUM_THREADS];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      nrh_marked = 1'b0;
      nrh_rolling = '0;
      nrh_rollbacks = '{default: 0};
    end else begin
      // target packets, at the head of an empty window and once non-retryable
      if (nrh_armed) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!o_iss_valid[p] || o_iss_pkt[p].tid != '0 || o_iss_pkt[p].seq != nrh_seq) continue;
          if (u_dut.head_seq[0] == nrh_seq && u_dut.u_commit.window_empty[0]) begin
            nrh_issued++;
            env.note($sformatf("target issued in cycle %0d on port %0d", cyc, p));
          end
          if (nrh_left_cycle < 0 &&
              (nrh_nonretry || (nrh_marked && nrh_marked_seq == nrh_seq))) begin
            nrh_left_cycle = cyc;
            nrh_left_rob = o_iss_pkt[p].rob;
          end
        end
      end

      // the MMIO report of a load, which a kill in the same cycle drops
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        if (i_lsu_rpt_valid[m] && i_lsu_rpt[m].tid == '0 && i_lsu_rpt[m].mmio) begin
          nrh_marked = 1'b1;
          nrh_marked_seq = i_lsu_rpt[m].seq;
        end
      end
      if (o_kill[0].valid && seq_killed(nrh_marked_seq, o_kill[0].seq)) nrh_marked = 1'b0;

      // post-retire rollbacks, without their extensions
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (o_kill[t].valid && o_kill[t].reason == KR_ROLLBACK && o_kill[t].refetch)
          nrh_rolling[t] = 1'b0;
        if (o_rt_rollback[t] && !nrh_rolling[t]) begin
          nrh_rolling[t] = 1'b1;
          nrh_rollbacks[t]++;
        end
      end

      if (nrh_armed) begin
        // kills over the target between a packet and its retire, other than its machine check
        if (o_kill[0].valid && o_kill[0].reason != KR_MCHECK &&
            seq_killed(nrh_seq, o_kill[0].seq) &&
            !(m_live[0].exists(int'(nrh_seq)) && m_live[0][int'(nrh_seq)].retired_at >= 0)) begin
          if (nrh_issued > 0) nrh_issued_kills++;
          nrh_issued = 0;
        end
        if (u_dut.iss_hold) nrh_hold_cycles++;

        // thread 0 kills and traps after the flip
        if (o_kill[0].valid && nrh_flip_cycle >= 0) begin
          if (nrh_kills == 0) begin
            nrh_kill_cycle = cyc;
            nrh_kill = o_kill[0];
            nrh_kill_harden = o_rt_harden[0];
          end
          nrh_kills++;
        end
        if (o_trap_valid[0] && nrh_flip_cycle >= 0) begin
          nrh_traps++;
          nrh_trap = o_trap[0];
          nrh_trap_cycle = cyc;
        end
      end
      if (o_rt_valid != '0 && o_rt_tid == '0) begin
        for (int l = 0; l < RETIRE_W; l++) begin
          if (!o_rt_valid[l]) continue;
          if (nrh_armed && o_rt_lane[l].seq == nrh_seq && o_rt_lane[l].pc == nrh_pc) nrh_retires++;
          nrh_last_pc = o_rt_lane[l].pc;
        end
      end
    end
  end

  // An older divide holds retire, so the target becomes the head and its window empties well
  // after its sources are ready. Thread 1 keeps both integer queues busy.
  task automatic nrh_program(int kind, output vaddr_t target_pc);
    wb_prog_gen gen;
    clear_programs();
    gen = new(env.prog[0]);
    for (int i = 0; i < 20; i++) gen.alu(OP_ADDI, 10 + i % 16, 0, -1, i);
    if (kind == NRH_MMIO) gen.mem_setup();
    gen.li(1, 100000);
    gen.li(2, 7);
    gen.div(4, 1, 2);
    target_pc = env.prog[0].base + 39'(4 * gen.here());
    case (kind)
      NRH_CSR: gen.csr(5, 2, 3);
      NRH_FENCE: gen.fence();
      default: gen.mmio_load();
    endcase
    for (int i = 0; i < 16; i++) gen.alu(OP_ADDI, 10 + i % 16, 0, -1, 3 * i);
    gen_epilogue(gen);
    for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b1;
    env.fe_bubble_pct[0] = 0;
    if (NUM_THREADS > 1) dense_program(1, 1500);
    env.div_min = 60;
    env.div_max = 60;
    env.mem.bank_pct = 0;
    env.mem.miss_pct = 0;
  endtask

  // payload parity of the valid integer entries of thread t, or of one micro-op
  task automatic nrh_flip_int(int t, int seq, output int flipped);
    string name[$];
    int bit_idx[$];
    int b;
    u_flip.int_fields(name, bit_idx);
    b = -1;
    foreach (name[k]) if (name[k] == "parity") b = bit_idx[k];
    flipped = 0;
    for (int e = 0; e < IQ_INT_DEPTH; e++) begin
      if (u_dut.u_iq_int.g_queue[0].u_queue.valid_r[e] &&
          int'(u_dut.u_iq_int.g_queue[0].u_queue.sched_r[e].tid) == t &&
          (seq < 0 || int'(u_dut.u_iq_int.g_queue[0].u_queue.sched_r[e].seq) == seq)) begin
        u_flip.flip_iq(0, e, b);
        flipped++;
      end
      if (u_dut.u_iq_int.g_queue[1].u_queue.valid_r[e] &&
          int'(u_dut.u_iq_int.g_queue[1].u_queue.sched_r[e].tid) == t &&
          (seq < 0 || int'(u_dut.u_iq_int.g_queue[1].u_queue.sched_r[e].seq) == seq)) begin
        u_flip.flip_iq(1, e, b);
        flipped++;
      end
    end
  endtask

  // One flip and its checks. Offset 0 flips in the cycle before the target's select, offset
  // 1 in its select cycle.
  task automatic nrh_segment(int kind, bit own, int offset, int hang);
    vaddr_t pc;
    int seq;
    int where;
    int flipped;
    bit found;
    bit err;
    bit left;
    int rollbacks;
    tb_inst_t inst;
    longint retired_at_flip[NUM_THREADS];
    longint flip_cycle;
    longint back[NUM_THREADS];
    logic [31:0] synd;
    string tag;
    tag = $sformatf("%s, %s entry, offset %0d, HANG %0d",
                    (kind == NRH_CSR) ? "CSR write" : (kind == NRH_FENCE) ? "fence" : "MMIO load",
                    own ? "own" : "other thread's", offset, hang);
    err_setup();
    errs.mcheck_ok[0] = 1'b1;
    hang_reported = 1'b0;
    env.n_printed = 0;
    nrh_program(kind, pc);
    reset_dut(8);
    u_apb.write(REG_HANG, 32'(hang), 4'b0011, err);

    // the first cycle with the target at the head of an empty window, whose select follows
    seq = -1;
    found = 1'b0;
    for (int i = 0; i < 2000 && !found; i++) begin
      @(negedge i_clk);
      if (seq < 0) seq = iqf_live_seq(0, pc);
      found = seq >= 0 && u_dut.u_commit.window_empty[0] && u_dut.head_seq[0] == seq_t'(seq);
    end
    if (!found) begin
      env.fail($sformatf("%s: the target never reached the head of an empty window", tag));
      return;
    end

    // the fence of the program generator carries nonretry like the CSR write, and the MMIO
    // load counts from its first MMIO report
    nrh_seq = seq_t'(seq);
    nrh_pc = pc;
    inst = env.prog[0].fetch(pc);
    nrh_nonretry = inst.uop[0].nonretry && kind != NRH_MMIO;
    nrh_issued = 0;
    nrh_issued_kills = 0;
    nrh_hold_cycles = 0;
    nrh_flip_cycle = -1;
    nrh_left_cycle = -1;
    nrh_kill_cycle = -1;
    nrh_kills = 0;
    nrh_traps = 0;
    nrh_retires = 0;
    nrh_armed = 1'b1;
    repeat (offset) @(negedge i_clk);

    if (!own) begin
      nrh_flip_int(1, -1, flipped);
    end else if (kind == NRH_CSR) begin
      nrh_flip_int(0, seq, flipped);
    end else begin
      where = u_flip.mem_entry(0, seq);
      flipped = (where >= 0) ? 1 : 0;
      if (where >= 0) u_flip.flip_row(SITE_IQ_MEM, 0, where, 0);
    end
    env.check(flipped > 0, $sformatf("%s: no entry to flip", tag));
    flip_cycle = cyc;
    nrh_flip_cycle = cyc;
    for (int t = 0; t < NUM_THREADS; t++) begin
      retired_at_flip[t] = env.retired[t];
      back[t] = -1;
    end

    for (int i = 0; i < NRH_BOUND; i++) begin
      @(posedge i_clk);
      for (int t = 0; t < NUM_THREADS; t++)
        if (back[t] < 0 && (env.retired[t] > retired_at_flip[t] || env.refm[t].halted()))
          back[t] = cyc - flip_cycle;
    end
    run_until_done(3000);
    nrh_armed = 1'b0;
    u_apb.read(12'h040, synd, err);

    // Whether the target left before the rollback is a race that the flip cycle does not
    // settle. A target packet ahead of the first kill of thread 0 after the flip decides it.
    left = nrh_left_cycle >= 0 && (nrh_kill_cycle < 0 || nrh_left_cycle < nrh_kill_cycle);
    $display("%s: %0d entries flipped, SYND %h, hold %0d cycles, target issued %0d, %s, back after %0d/%0d cycles",
             tag, flipped, synd, nrh_hold_cycles, nrh_issued,
             left ? $sformatf("left in cycle %0d, first kill in cycle %0d", nrh_left_cycle,
                              nrh_kill_cycle) : "held", back[0],
             (NUM_THREADS > 1) ? back[1] : 0);

    // other thread
    for (int t = 1; t < NUM_THREADS; t++) begin
      env.check(back[t] >= 0, $sformatf("%s: thread %0d retired nothing for %0d cycles after the flip",
                                        tag, t, NRH_BOUND));
      expect_done(t);
    end
    env.check(nrh_issued_kills == 0,
              $sformatf("%s: %0d kills covered the target after its issue", tag, nrh_issued_kills));
    env.check(nrh_rollbacks[0] == 0,
              $sformatf("%s: %0d post-retire rollbacks of thread 0, whose window was empty", tag,
                        nrh_rollbacks[0]));
    rollbacks = 0;
    foreach (nrh_rollbacks[t]) rollbacks += nrh_rollbacks[t];
    expect_cnt(12'h054, "CNT_ROLLBACK", rollbacks);

    if (left) begin
      // machine check in place of the flush, nothing of the target retires
      env.check(nrh_kills == 1 && nrh_kill.reason == KR_MCHECK && !nrh_kill.refetch &&
                nrh_kill.seq == nrh_kill_harden + 1'b1,
                $sformatf("%s: %0d kills of thread 0 after the flip, the first in cycle %0d seq %0d reason %0d refetch %0d with H %0d, expected one machine check kill at H + 1",
                          tag, nrh_kills, nrh_kill_cycle, nrh_kill.seq, nrh_kill.reason,
                          nrh_kill.refetch, nrh_kill_harden));
      env.check(nrh_traps == 1 && nrh_trap_cycle == nrh_kill_cycle && nrh_trap.kind == TK_MCHECK &&
                nrh_trap.cause == CAUSE_MCHECK && nrh_trap.tval == '0 && nrh_trap.pc == nrh_last_pc,
                $sformatf("%s: %0d traps of thread 0, the last in cycle %0d kind %0d cause %0d pc %h tval %h, expected one machine check at pc %h in cycle %0d",
                          tag, nrh_traps, nrh_trap_cycle, nrh_trap.kind, nrh_trap.cause,
                          nrh_trap.pc, nrh_trap.tval, nrh_last_pc, nrh_kill_cycle));
      env.check(nrh_retires == 0, $sformatf("%s: the target retired %0d times", tag, nrh_retires));
      env.check(synd[0] && synd[5:2] == 4'(ES_ROLLBACK_NR) && synd[13:6] == nrh_left_rob &&
                synd[15:14] == 2'b10 && synd[16],
                $sformatf("%s: SYND %h, expected a machine check of source %0d, index %h, thread 0",
                          tag, synd, ES_ROLLBACK_NR, nrh_left_rob));
      env.check(nrh_issued <= 1, $sformatf("%s: the target issued %0d times at the head", tag,
                                           nrh_issued));
      if (kind == NRH_MMIO)
        env.check(env.mem.mmio_ctr[0] <= 1,
                  $sformatf("%s: the MMIO access was performed %0d times", tag, env.mem.mmio_ctr[0]));
      expect_cnt(12'h05C, "CNT_MCHECK", 1);
    end else begin
      // flush at the head, then the target runs again
      env.check(nrh_kill_cycle >= 0 && nrh_kill.reason == KR_ROLLBACK && nrh_kill.seq == nrh_seq &&
                !nrh_kill.refetch,
                $sformatf("%s: first kill of thread 0 after the flip in cycle %0d seq %0d reason %0d refetch %0d, expected a rollback flush of seq %0d",
                          tag, nrh_kill_cycle, nrh_kill.seq, nrh_kill.reason, nrh_kill.refetch,
                          nrh_seq));
      env.check(nrh_traps == 0, $sformatf("%s: %0d traps of thread 0 after the flip", tag,
                                          nrh_traps));
      env.check(back[0] >= 0, $sformatf("%s: thread 0 retired nothing for %0d cycles after the flip",
                                        tag, NRH_BOUND));
      expect_done(0);
      env.check(synd[0] && synd[5:2] == 4'(ES_IQ_PAYLOAD),
                $sformatf("%s: SYND %h, expected the payload error", tag, synd));
      env.check(nrh_hold_cycles > 0, $sformatf("%s: the issue hold never rose", tag));
      // the refetched MMIO load issues once before its MMIO report
      env.check(nrh_issued <= ((kind == NRH_MMIO) ? 2 : 1),
                $sformatf("%s: the target issued %0d times at the head", tag, nrh_issued));
      if (kind == NRH_MMIO)
        env.check(env.mem.mmio_ctr[0] == 1,
                  $sformatf("%s: the MMIO access was performed %0d times", tag, env.mem.mmio_ctr[0]));
      expect_cnt(12'h05C, "CNT_MCHECK", 0);
    end
  endtask

  task automatic test_nrhold();
    for (int kind = NRH_CSR; kind <= NRH_MMIO; kind++)
      for (int own = (NUM_THREADS > 1) ? 0 : 1; own <= 1; own++)
        for (int offset = 0; offset <= 1; offset++) begin
          nrh_segment(kind, own[0], offset, 400);
          nrh_segment(kind, own[0], offset, 0);
        end
  endtask
