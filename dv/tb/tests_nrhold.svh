  // non-retryable head micro-op of an empty window under the issue hold

  localparam int NRH_CSR = 0;
  localparam int NRH_FENCE = 1;
  localparam int NRH_MMIO = 2;
  localparam int NRH_BOUND = 300;

  bit nrh_armed;
  seq_t nrh_seq;
  int nrh_issued;
  int nrh_issued_kills;
  int nrh_hold_cycles;

  // packets of the target while it is the head of an empty window, and kills that cover it
  // after such a packet and before its retire
  always @(posedge i_clk) begin
    if (i_rst_n && nrh_armed) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (o_iss_valid[p] && o_iss_pkt[p].tid == '0 && o_iss_pkt[p].seq == nrh_seq &&
            u_dut.head_seq[0] == nrh_seq && u_dut.u_commit.window_empty[0]) begin
          nrh_issued++;
          env.note($sformatf("target issued in cycle %0d on port %0d", cyc, p));
        end
      end
      if (o_kill[0].valid && seq_killed(nrh_seq, o_kill[0].seq) &&
          !(m_live[0].exists(int'(nrh_seq)) && m_live[0][int'(nrh_seq)].retired_at >= 0)) begin
        if (nrh_issued > 0) nrh_issued_kills++;
        nrh_issued = 0;
      end
      if (u_dut.iss_hold) nrh_hold_cycles++;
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
    longint retired_at_flip[NUM_THREADS];
    longint flip_cycle;
    longint back[NUM_THREADS];
    logic [31:0] synd;
    string tag;
    tag = $sformatf("%s, %s entry, offset %0d, HANG %0d",
                    (kind == NRH_CSR) ? "CSR write" : (kind == NRH_FENCE) ? "fence" : "MMIO load",
                    own ? "own" : "other thread's", offset, hang);
    err_setup();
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
    repeat (offset) @(negedge i_clk);

    nrh_seq = seq_t'(seq);
    nrh_issued = 0;
    nrh_issued_kills = 0;
    nrh_hold_cycles = 0;
    nrh_armed = 1'b1;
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
    for (int t = 0; t < NUM_THREADS; t++) begin
      retired_at_flip[t] = env.retired[t];
      back[t] = -1;
    end

    // both threads retire again within the bound
    for (int i = 0; i < NRH_BOUND; i++) begin
      @(posedge i_clk);
      for (int t = 0; t < NUM_THREADS; t++)
        if (back[t] < 0 && (env.retired[t] > retired_at_flip[t] || env.refm[t].halted()))
          back[t] = cyc - flip_cycle;
    end
    for (int t = 0; t < NUM_THREADS; t++)
      env.check(back[t] >= 0, $sformatf("%s: thread %0d retired nothing for %0d cycles after the flip",
                                        tag, t, NRH_BOUND));

    run_until_done(3000);
    nrh_armed = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    u_apb.read(12'h040, synd, err);
    $display("%s: %0d entries flipped, SYND %h, hold %0d cycles, target issued %0d, back after %0d/%0d cycles",
             tag, flipped, synd, nrh_hold_cycles, nrh_issued, back[0],
             (NUM_THREADS > 1) ? back[1] : 0);
    env.check(synd[0] && synd[5:2] == 4'(ES_IQ_PAYLOAD),
              $sformatf("%s: SYND %h, expected the payload error", tag, synd));
    env.check(nrh_hold_cycles > 0, $sformatf("%s: the issue hold never rose", tag));
    // the refetched MMIO load issues once before its MMIO report
    env.check(nrh_issued <= ((kind == NRH_MMIO) ? 2 : 1),
              $sformatf("%s: the target issued %0d times at the head", tag, nrh_issued));
    env.check(nrh_issued_kills == 0,
              $sformatf("%s: %0d kills covered the target after its issue", tag, nrh_issued_kills));
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  task automatic test_nrhold();
    for (int kind = NRH_CSR; kind <= NRH_MMIO; kind++)
      for (int own = (NUM_THREADS > 1) ? 0 : 1; own <= 1; own++)
        for (int offset = 0; offset <= 1; offset++) begin
          nrh_segment(kind, own[0], offset, 400);
          nrh_segment(kind, own[0], offset, 0);
        end
  endtask
