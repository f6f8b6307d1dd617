  // head hang tests

  localparam logic [11:0] REG_HANG = 12'h028;

  // kills that start a recovery, by thread and reason; a refetch that follows a head flush is not
  // counted again
  int mon_kill_count[NUM_THREADS][8];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) mon_kill_count[t] = '{default: 0};
    end else begin
      for (int t = 0; t < NUM_THREADS; t++)
        if (o_kill[t].valid && !o_kill[t].refetch) mon_kill_count[t][o_kill[t].reason]++;
    end
  end

  // The next divide of thread 0 is lost in the cluster: its wakeup and its completion are never
  // sent. The divide stays at the head, and its port stays busy until a kill covers it.
  task automatic lose_next_div(int max_cycles, output seq_t seq);
    bit lost;
    lost = 1'b0;
    seq  = '0;
    for (int i = 0; i < max_cycles && !lost; i++) begin
      @(negedge i_clk);
      for (int w = u_cluster.wakes.size() - 1; w >= 0; w--) begin
        if (u_cluster.wakes[w].tid == tid_t'(0)) begin
          seq = u_cluster.wakes[w].seq;
          u_cluster.wakes.delete(w);
          lost = 1'b1;
        end
      end
    end
    env.check(lost, "no divide of thread 0 issued");
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = u_cluster.pending[p].size() - 1; c >= 0; c--)
        if (u_cluster.pending[p][c].cmpl.tid == tid_t'(0) &&
            u_cluster.pending[p][c].cmpl.seq == seq)
          u_cluster.pending[p].delete(c);
  endtask

  // a divide with its dependents, then independent work and the register read-back
  task automatic hang_program();
    wb_prog_gen gen;
    err_setup();
    clear_programs();
    gen = new(env.prog[0]);
    for (int i = 0; i < 40; i++) gen.alu(OP_ADDI, 1 + i % 9, 0, -1, i);
    gen.li(10, 100000);
    gen.li(11, 7);
    gen.div(12, 10, 11);
    gen.alu(OP_ADDI, 13, 12, -1, 5);
    gen.alu(OP_ADD, 14, 13, 12);
    for (int i = 0; i < 200; i++) gen.alu(OP_ADDI, 15 + i % 8, 14, -1, i);
    gen_epilogue(gen);
    // Thread 1 has no multiply or divide. The lost divide holds the ALU/MUL/DIV
    // port until its flush, so such a micro-op of thread 1 would wait there and
    // could hang as well.
    if (NUM_THREADS > 1) begin
      gen_weights_t w;
      w = err_weights();
      w.mul = 0;
      w.div = 0;
      gen = new(env.prog[1]);
      gen.gen_random(800, w, 1'b0);
      gen_epilogue(gen);
    end
    env.div_min = 20;
    env.div_max = 30;
  endtask

  function automatic int kills_of(int t, kill_reason_e reason);
    return mon_kill_count[t][reason];
  endfunction

  // one lost divide: the head is flushed after the programmed limit, refetched and retired
  task automatic test_hang_flush();
    logic err;
    seq_t seq;
    longint lost_cycle;
    hang_program();
    reset_dut(8);
    u_apb.write(REG_HANG, 32'd400, 4'b0011, err);
    u_apb.expect_read(REG_HANG, 32'd400, 1'b0, "HANG");
    lose_next_div(2000, seq);
    lost_cycle = cyc;
    run_until_done(20000);
    $display("divide seq %0d lost in cycle %0d, rebuild kills %0d, machine checks %0d", seq,
             lost_cycle, kills_of(0, KR_REBUILD), errs.mchecks[0]);
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    env.check(!hang_reported, "the engine stopped retiring after the lost divide");
    env.check(kills_of(0, KR_REBUILD) == 1, $sformatf("%0d head flushes of thread 0, expected 1",
                                                      kills_of(0, KR_REBUILD)));
    env.check(errs.mchecks[0] == 0, $sformatf("%0d machine checks", errs.mchecks[0]));
    expect_cnt(12'h050, "CNT_CE", 1);
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
    u_apb.expect_read(12'h040, 32'h0, 1'b0, "SYND");
  endtask

  // the refetched divide is lost again: the second hang at the same micro-op is a machine check
  task automatic test_hang_mcheck();
    logic err;
    seq_t seq;
    hang_program();
    errs.mcheck_ok[0] = 1'b1;
    reset_dut(8);
    u_apb.write(REG_HANG, 32'd300, 4'b0011, err);
    lose_next_div(2000, seq);
    for (int i = 0; i < 1000 && kills_of(0, KR_REBUILD) == 0; i++) @(posedge i_clk);
    env.check(kills_of(0, KR_REBUILD) == 1, "no head flush after the first hang");
    lose_next_div(400, seq);
    for (int i = 0; i < 1000 && errs.mchecks[0] == 0; i++) @(posedge i_clk);
    run_until_done(20000);
    if (NUM_THREADS > 1) expect_done(1);
    env.check(errs.mchecks[0] == 1, $sformatf("%0d machine checks after the second hang",
                                              errs.mchecks[0]));
    env.check(kills_of(0, KR_REBUILD) == 1, $sformatf("%0d head flushes of thread 0, expected 1",
                                                      kills_of(0, KR_REBUILD)));
    expect_synd(ES_HANG, 0, 1'b1);
    expect_cnt(12'h050, "CNT_CE", 1);
    expect_cnt(12'h05C, "CNT_MCHECK", 1);
  endtask
