  // reset in mid-operation, included in tb_top

  localparam int RP_NORMAL = 0;
  localparam int RP_WALK = 1;
  localparam int RP_ROB_WALK = 2;
  localparam int RP_STORM = 3;

  // one-edge resets in reset_one_edge, two or three edges elsewhere
  bit reset_short;
  int reset_tries = 8;

  // reset monitor
  bit reset_watch;
  logic reset_prev = 1'b1;
  int reset_edges;
  int resets_checked;
  logic [NUM_THREADS-1:0] first_watch;
  logic [RENAME_W-1:0] first_taken[NUM_THREADS];
  dec_uop_t first_group[NUM_THREADS][RENAME_W];
  longint first_cycle[NUM_THREADS];
  int first_packets;
  int first_sources;

  function automatic string high_outputs();
    string names;
    names = "";
    if (o_dec_ready != '0) names = {names, " o_dec_ready"};
    if (o_iss_valid != '0) names = {names, " o_iss_valid"};
    if (o_iss_cancel != '0) names = {names, " o_iss_cancel"};
    for (int t = 0; t < NUM_THREADS; t++)
      if (o_kill[t].valid) names = {names, $sformatf(" o_kill[%0d].valid", t)};
    if (o_trap_valid != '0) names = {names, " o_trap_valid"};
    if (o_rt_valid != '0) names = {names, " o_rt_valid"};
    if (o_rt_rollback != '0) names = {names, " o_rt_rollback"};
    if (o_st_rel_valid != '0) names = {names, " o_st_rel_valid"};
    if (o_pready) names = {names, " o_pready"};
    if (o_pslverr) names = {names, " o_pslverr"};
    return names;
  endfunction

  function automatic ptag_t reset_tag(int t, aop_t op);
    return ptag_t'({op.fp, PREG_W'(32 * t + int'(op.idx))});
  endfunction

  // a source written by an earlier lane of the group reads that lane's new register
  function automatic logic first_bypassed(int t, int lane, aop_t op);
    for (int l = 0; l < lane; l++)
      if (first_taken[t][l] && first_group[t][l].dst.valid && first_group[t][l].dst.fp == op.fp &&
          first_group[t][l].dst.idx == op.idx)
        return 1'b1;
    return 1'b0;
  endfunction

  // the first group after reset has row 0 and reads the reset maps
  function automatic void check_first_issue(int port);
    iss_pkt_t pkt;
    dec_uop_t u;
    int t;
    int lane;
    pkt = o_iss_pkt[port];
    t = int'(pkt.tid);
    if (t >= NUM_THREADS || !first_watch[t] || pkt.seq[SEQ_W-1:LANE_W] != '0) return;
    lane = int'(pkt.seq[LANE_W-1:0]);
    if (!first_taken[t][lane]) begin
      env.fail($sformatf("thread %0d seq %0d issued on port %0d, but the first group after reset took lanes %b",
                         t, pkt.seq, port, first_taken[t]));
      return;
    end
    u = first_group[t][lane];
    env.check(pkt.cls == u.cls && (port != P_ALUBR || pkt.pc == u.pc),
              $sformatf("thread %0d seq %0d issued as class %0d pc %h, lane %0d of the first group after reset is class %0d pc %h",
                        t, pkt.seq, pkt.cls, pkt.pc, lane, u.cls, u.pc));
    for (int s = 0; s < NUM_SRC; s++) begin
      if (!pkt.src_valid[s] || !u.src[s].valid || first_bypassed(t, lane, u.src[s])) continue;
      first_sources++;
      env.check(pkt.src[s] == reset_tag(t, u.src[s]),
                $sformatf("thread %0d seq %0d source %0d (%s%0d) issued with tag %h, the reset map holds %h",
                          t, pkt.seq, s, u.src[s].fp ? "f" : "x", u.src[s].idx, pkt.src[s],
                          reset_tag(t, u.src[s])));
    end
    first_packets++;
  endfunction

  always @(posedge i_clk) begin
    if (reset_watch) begin
      if (!i_rst_n) begin
        reset_edges = reset_prev ? 1 : reset_edges + 1;
        env.check(!any_valid_out(), $sformatf("%s high in cycle %0d of reset", high_outputs(),
                                              reset_edges));

        // registered outputs hold their reset values from the first edge on
        if (reset_edges > 1)
          for (int t = 0; t < NUM_THREADS; t++)
            env.check(o_rt_harden[t] == '1 && !o_rt_ckstop[t] && o_fflags[t] == '0,
                      $sformatf("thread %0d in reset cycle %0d: o_rt_harden %0d o_rt_ckstop %0d o_fflags %b",
                                t, reset_edges, o_rt_harden[t], o_rt_ckstop[t], o_fflags[t]));
        first_watch = '0;
      end else if (!reset_prev) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          env.check(o_st_rel_valid[t] && o_st_rel_seq[t] == '1 && o_rt_harden[t] == '1 &&
                    !o_rt_ckstop[t] && o_fflags[t] == '0,
                    $sformatf("thread %0d in the first cycle after reset: o_st_rel_valid %0d o_st_rel_seq %0d o_rt_harden %0d o_rt_ckstop %0d o_fflags %b",
                              t, o_st_rel_valid[t], o_st_rel_seq[t], o_rt_harden[t],
                              o_rt_ckstop[t], o_fflags[t]));
          env.check(!o_kill[t].valid && !o_trap_valid[t] && !o_rt_rollback[t],
                    $sformatf("thread %0d kill, trap or rollback in the first cycle after reset", t));
          first_taken[t] = o_dec_ready[t] & i_dec_valid[t];
          for (int l = 0; l < RENAME_W; l++) first_group[t][l] = i_dec_uop[t][l];
          first_watch[t] = first_taken[t] != '0;
          first_cycle[t] = cyc;
        end
        env.check(o_rt_valid == '0 && o_iss_valid == '0 && o_iss_cancel == '0,
                  $sformatf("retire %b, issue %b or cancel %b in the first cycle after reset",
                            o_rt_valid, o_iss_valid, o_iss_cancel));
      end else begin
        for (int p = 0; p < NUM_PORTS; p++) if (o_iss_valid[p]) check_first_issue(p);
        for (int t = 0; t < NUM_THREADS; t++)
          if (o_kill[t].valid || cyc - first_cycle[t] > 200) first_watch[t] = 1'b0;
      end
    end
    reset_prev = i_rst_n;
  end

  // the first group reads three integer registers and, with FP, three FP ones
  task automatic reset_prologue(wb_prog_gen gen);
    gen.alu(OP_ADD, 1, 2, 3);
    gen.alu(OP_XOR, 4, 5, 6);
    gen.alu(OP_SUB, 7, 8, 1);
    if (FP_EN) gen.fop(CL_FMA, OP_FMADD, 9, 10, 11, 12);
    else gen.mul(9, 10, 11);
  endtask

  task automatic reset_programs(int kind);
    wb_prog_gen gen;
    gen_weights_t w;
    int top;
    int branch;
    clear_programs();
    w = mix_weights(1'b1, 1'b1);
    w.loop = 2;

    // a rollback of both threads over a retired CSR access would be a machine check
    if (kind == RP_WALK) w.csr = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      reset_prologue(gen);
      env.fe_enable[t] = 1'b1;
      env.fe_bubble_pct[t] = 15;
      if (kind == RP_STORM) begin
        storm_program(t);
        env.fe_bubble_pct[t] = 0;
      end else if (kind == RP_WALK && t == 0) begin
        // independent work retires four a cycle and keeps the window full
        for (int i = 0; i < 2400; i++) begin
          if (i[0]) gen.li(1 + i % 29, i);
          else gen.alu(OP_ADDI, 1 + i % 29, 0, -1, i);
        end
        gen_epilogue(gen);
        env.fe_bubble_pct[t] = 0;
      end else if (kind == RP_ROB_WALK && t == 0) begin
        // every checkpoint is held behind the divide, then a branch without one mispredicts
        top = gen.here();
        gen.li(10, 100000);
        gen.li(11, 3);
        gen.div(12, 10, 11);
        for (int k = 0; k < NUM_CKPT; k++) begin
          gen.br(OP_BEQ, 12, 0, 2, HINT_NOT_TAKEN);
          gen.alu(OP_ADDI, 13 + k % 8, 12, -1, k);
        end
        branch = gen.here();
        gen.br(OP_BNE, 12, 0, 1, HINT_NOT_TAKEN);
        for (int i = 0; i < 4 * ROB_ROWS; i++) gen.li(1 + i % 9, i);
        gen.patch_branch(branch, gen.here());
        for (int i = 0; i < 8; i++) gen.alu(OP_ADD, 21 + i % 4, 12, 13 + i % 8);
        gen.jump_to(top);
        env.fe_bubble_pct[t] = 0;
      end else begin
        gen.gen_random(kind == RP_NORMAL ? 500 : 1500, w, 1'b0);
        gen_epilogue(gen);
      end
    end
    env.mem.miss_pct = (kind == RP_STORM) ? 60 : 10;
    env.mem.bank_pct = (kind == RP_STORM) ? 10 : 5;
    env.mem.fill_min = 4;
    env.mem.fill_max = (kind == RP_STORM) ? 30 : 40;
    // the divide outlasts the renaming of every checkpointed branch, even with two threads
    env.div_min = (kind == RP_ROB_WALK) ? 160 : 4;
    env.div_max = (kind == RP_ROB_WALK) ? 200 : 24;
    env.fe_taken_pct = 40;
  endtask

  function automatic void reset_counts();
    resets_checked = 0;
    first_packets = 0;
    first_sources = 0;
  endfunction

  function automatic int reset_len(int i);
    return reset_short ? 1 : 2 + i % 2;
  endfunction

  // reset from now for a number of edges, with new programs loaded while it is held. The
  // error knobs change at the falling edge, after the monitors have judged the last cycle.
  task automatic reset_into(int cycles, int kind);
    i_rst_n <= 1'b0;
    @(negedge i_clk);
    reset_programs(kind);
    for (int t = 0; t < NUM_THREADS; t++) errs.mcheck_ok[t] = 1'b0;
    errs.res_err_permille = 0;
    errs.late_permille = 0;
    errs.cluster_err_per_10k = 0;
    repeat (cycles) @(posedge i_clk);
    i_rst_n <= 1'b1;
    hang_reported = 1'b0;
  endtask

  // registers away from their reset values, so the next reset must restore them
  task automatic dirty_registers(logic [15:0] replay);
    logic err;
    u_apb.write(12'h020, 32'h2c, 4'b0001, err);
    u_apb.write(12'h010, u_apb.cap_reset() - 32'h800, 4'b0011, err);
    u_apb.write(12'h024, {16'd0, replay}, 4'b0011, err);
    env.check(!err, "REPLAY write raised PSLVERR");
  endtask

  // the reset in mid-operation, the first APB access, then new traffic to its end
  task automatic reset_and_finish(int cycles);
    reset_into(cycles, RP_NORMAL);
    u_apb.check_reset_values();
    run_until_done(20000);
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    resets_checked++;
  endtask

  task automatic reset_summary(string what, int landed, int tries);
    if (tries > reset_tries) tries = reset_tries;
    $display("%s: %0d resets, %0d of them at the intended moment, %0d first-group packets and %0d sources checked against the reset maps",
             what, resets_checked, landed, first_packets, first_sources);
    env.check(landed * 2 >= tries, $sformatf("%s: only %0d of %0d resets at the intended moment",
                                             what, landed, tries));
    env.check(first_sources >= resets_checked,
              $sformatf("only %0d first-group sources checked in %0d resets", first_sources,
                        resets_checked));
  endtask

  // post-retire rollback walk; with two threads every fourth one is a cluster error
  task automatic test_reset_walk();
    int offsets[8] = '{0, 1, 2, 3, 5, 7, 9, 11};
    int landed;
    int rt;
    longint start;
    landed = 0;
    reset_counts();
    foreach (offsets[i]) begin
      if (i >= reset_tries) break;
      err_setup();
      reset_into(2, RP_WALK);
      reset_watch = 1'b1;
      dirty_registers(16'h4008);
      run(250 + $urandom_range(0, 40));
      start = cyc;
      if (NUM_THREADS > 1 && i % 4 == 3) errs.cluster_err_at.push_back(cyc + 2);
      else void'(errs.arm_late(0, HARDEN_DELAY - i % 3));
      rt = -1;
      for (int c = 0; c < 200 && rt < 0; c++) begin
        @(posedge i_clk);
        for (int t = NUM_THREADS - 1; t >= 0; t--) if (errs.last_rollback_cycle[t] > start) rt = t;
      end
      if (rt < 0) env.fail($sformatf("reset %0d: no rollback to reset in the middle of", i));
      else begin
        run(offsets[i]);
        if (errs.last_refetch_cycle[rt] < errs.last_rollback_cycle[rt]) landed++;
        if (env.verbose)
          env.note($sformatf("reset %0d cycles after the rollback of thread %0d to seq %0d",
                             offsets[i] + 1, rt, errs.last_rollback_seq[rt]));
      end
      reset_and_finish(reset_len(i));
    end
    reset_summary("reset_walk", landed, $size(offsets));
  endtask

  // reorder-buffer walk of a mispredict without a checkpoint
  task automatic test_reset_rob_walk();
    int offsets[8] = '{1, 2, 3, 4, 6, 9, 13, 18};
    int landed;
    logic found;
    logic renamed;
    landed = 0;
    reset_counts();
    foreach (offsets[i]) begin
      if (i >= reset_tries) break;
      reset_into(2, RP_ROB_WALK);
      reset_watch = 1'b1;
      dirty_registers(16'h4008);
      found = 1'b0;
      for (int c = 0; c < 3000 && !found; c++) begin
        @(posedge i_clk);
        found = i_br_valid && i_br.mispredict && i_br.tid == '0;
      end
      if (!found) env.fail($sformatf("reset %0d: no mispredict on thread 0", i));
      else begin
        renamed = 1'b0;
        for (int c = 0; c < offsets[i]; c++) begin
          @(posedge i_clk);
          if (c > 0 && (o_dec_ready[0] & i_dec_valid[0]) != '0) renamed = 1'b1;
        end
        landed += !renamed;
      end
      reset_and_finish(reset_len(i));
    end
    reset_summary("reset_rob_walk", landed, $size(offsets));
  endtask

  // loads that miss, with dependents, and speculation kept on or backing off
  task automatic test_reset_storm();
    int landed;
    longint cancels_before;
    longint misses_before;
    logic found;
    landed = 0;
    reset_counts();
    for (int i = 0; i < 6 && i < reset_tries; i++) begin
      reset_into(2, RP_STORM);
      reset_watch = 1'b1;
      dirty_registers(i[0] ? 16'h0104 : 16'h0000);
      run(150 + $urandom_range(0, 60));
      cancels_before = env.cancels;
      misses_before = env.mem.misses;
      found = 1'b0;
      for (int c = 0; c < 2000 && !found; c++) begin
        @(posedge i_clk);
        found = LOAD_SPEC_EN ? o_iss_cancel != '0 : env.mem.fill_q.size() >= 2;
      end
      run(i % 4);
      if (found && env.mem.fill_q.size() > 0) landed++;
      if (env.verbose)
        env.note($sformatf("storm reset %0d: %0d fills pending, %0d cancels and %0d misses since the wait began",
                           i, env.mem.fill_q.size(), env.cancels - cancels_before,
                           env.mem.misses - misses_before));
      reset_and_finish(reset_len(i));
    end
    reset_summary("reset_storm", landed, 6);
    env.check(!LOAD_SPEC_EN || env.cancels >= 10 * reset_tries,
              $sformatf("only %0d cancels in the storms", env.cancels));
  endtask

  // machine check from a report on a hardened micro-op, reset on its way and in check-stop
  task automatic test_reset_mcheck();
    int offsets[8] = '{0, 40, 2, 1, 6, 3, 12, 4};
    int landed;
    int stopped;
    int t;
    int id;
    int pick;
    landed = 0;
    reset_counts();
    stopped = 0;
    foreach (offsets[i]) begin
      if (i >= reset_tries) break;
      t = i % NUM_THREADS;
      err_setup();
      reset_into(2, RP_NORMAL);
      reset_watch = 1'b1;
      errs.mcheck_ok[t] = 1'b1;
      dirty_registers(16'h4008);
      run(150 + $urandom_range(0, 40));

      // the youngest micro-op that hardened a few cycles ago, so its number is not reused yet
      pick = -1;
      for (int k = errs.history[t].size() - 1; k >= 0 && pick < 0; k--)
        if (!errs.unhardened(t, errs.history[t][k].seq) &&
            errs.history[t][k].retire_cycle + HARDEN_DELAY + 4 < cyc)
          pick = k;
      if (pick < 0) begin
        env.fail($sformatf("reset %0d: thread %0d has no hardened micro-op to report", i, t));
        reset_and_finish(reset_len(i));
        continue;
      end
      id = errs.late_at(t, errs.history[t][pick], cyc + 2);
      wait_sent(id, 10);
      while (cyc < errs.late[id].present + offsets[i]) @(posedge i_clk);
      if (errs.mchecks[t] > 0) stopped++;
      else landed++;
      reset_and_finish(reset_len(i));
    end
    $display("reset_mcheck: %0d resets before the machine check trap, %0d in check-stop", landed,
             stopped);
    reset_summary("reset_mcheck", landed + stopped, $size(offsets));
    env.check(stopped >= 1 && landed >= 1,
              $sformatf("resets before the trap %0d and in check-stop %0d, expected both",
                        landed, stopped));
  endtask

  // reset in the setup or access phase of an APB transfer
  task automatic test_reset_apb();
    logic [11:0] addr[6] = '{12'h020, 12'h010, 12'h030, 12'h054, 12'h044, 12'h000};
    logic write[6] = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0};
    logic access_phase[6] = '{1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1};
    logic [31:0] data;
    logic err;
    int aborted;
    aborted = 0;
    reset_counts();
    foreach (addr[i]) begin
      if (i >= reset_tries) break;
      reset_into(2, RP_NORMAL);
      reset_watch = 1'b1;
      dirty_registers(16'h2010);
      run(60 + $urandom_range(0, 60));

      // the master is reset with the slave and drops the transfer
      fork
        begin
          if (write[i]) u_apb.write(addr[i], 32'hffff_ff77, 4'b1111, err);
          else u_apb.read(addr[i], data, err);
        end
        begin
          if (access_phase[i]) @(posedge i_clk);
          reset_into(reset_len(i), RP_NORMAL);
        end
      join
      aborted += u_apb.aborted;

      // first access after reset: a write and its read-back, or the reset values
      if (i[0]) begin
        u_apb.write(12'h020, 32'h21, 4'b0001, err);
        env.check(!err, "STARVE write in the first cycle after reset raised PSLVERR");
        u_apb.expect_read(12'h020, 32'h21, 1'b0, "STARVE written in the first cycle after reset");
        u_apb.write(12'h020, 32'h10, 4'b0001, err);
      end
      u_apb.check_reset_values();
      run_until_done(20000);
      for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
      resets_checked++;
    end
    env.check(aborted == resets_checked, $sformatf("only %0d of %0d APB transfers met the reset",
                                                   aborted, resets_checked));
    reset_summary("reset_apb", aborted, $size(addr));
  endtask

  // every case above with resets of one edge, three times each
  task automatic test_reset_one_edge();
    reset_short = 1'b1;
    reset_tries = 3;
    test_reset_walk();
    test_reset_rob_walk();
    test_reset_storm();
    test_reset_mcheck();
    test_reset_apb();
  endtask
