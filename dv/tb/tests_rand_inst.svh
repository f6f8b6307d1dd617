  // random instruction-shape tests

  // MMIO monitor
  bit rmi_watch;
  int rmi_retired_at[RENAME_W];
  int rmi_pos[NUM_THREADS];
  int rmi_seen[logic [SEQ_W:0]];
  bit rmi_open[NUM_THREADS][int];
  bit rmi_report[NUM_THREADS][int];
  bit rmi_error[NUM_THREADS][int];
  longint rmi_perform_count;
  longint rmi_performs;
  longint rmi_trapped;
  int rmi_mchecks;

  typedef bit rmi_marks_t[int];

  // marks of micro-ops not covered by a kill at seq
  function automatic rmi_marks_t rmi_kept(rmi_marks_t marks, seq_t seq);
    rmi_marks_t kept;
    foreach (marks[i]) if (!seq_killed(seq_t'(i), seq)) kept[i] = marks[i];
    return kept;
  endfunction

  function automatic void rmi_clear();
    rmi_seen.delete();
    rmi_perform_count = env.mem.mmio_perform;
    for (int t = 0; t < NUM_THREADS; t++) begin
      rmi_pos[t] = 0;
      rmi_open[t].delete();
      rmi_report[t].delete();
      rmi_error[t].delete();
    end
  endfunction

  // result error in an instruction holding a non-retryable micro-op
  function automatic bit rmi_mcheck_expected(int t);
    foreach (rmi_error[t][e]) begin
      if (!m_live[t].exists(e)) continue;
      if (m_live[t][e].uop.nonretry) return 1'b1;
      foreach (rmi_report[t][m])
        if (m_live[t].exists(m) && m >> LANE_W == e >> LANE_W &&
            m_live[t][m].uop.pc == m_live[t][e].uop.pc)
          return 1'b1;
    end
    return 1'b0;
  endfunction

  // Sampled at the falling edge, before the cluster model applies this cycle's kills to the
  // LSU model at the next rising edge.
  always @(negedge i_clk) begin
    tb_inst_t inst;
    int t;
    int k;
    int s;
    logic [SEQ_W:0] gone[$];
    if (!i_rst_n) begin
      rmi_clear();
    end else if (rmi_watch) begin
      // performs, from the LSU model's count per load
      if (env.mem.mmio_perform != rmi_perform_count) begin
        rmi_perform_count = env.mem.mmio_perform;
        foreach (env.mem.mmio_performs[key]) begin
          if (!rmi_seen.exists(key) || rmi_seen[key] < env.mem.mmio_performs[key]) begin
            t = int'(key[SEQ_W]);
            s = int'(key[SEQ_W-1:0]);
            rmi_seen[key] = env.mem.mmio_performs[key];
            rmi_performs++;
            if (rmi_open[t].exists(s))
              env.fail($sformatf("thread %0d MMIO load seq %0d performed again before it retired",
                                 t, s));
            rmi_open[t][s] = 1'b1;
          end
        end
      end

      // reports and result errors on the design's inputs
      for (int m = 0; m < NUM_MEM_PORTS; m++)
        if (i_lsu_rpt_valid[m] && i_lsu_rpt[m].mmio && int'(i_lsu_rpt[m].tid) < NUM_THREADS)
          rmi_report[i_lsu_rpt[m].tid][int'(i_lsu_rpt[m].seq)] = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++)
        if (i_cmpl_valid[p] && i_cmpl[p].res_err && int'(i_cmpl[p].tid) < NUM_THREADS)
          rmi_error[i_cmpl[p].tid][int'(i_cmpl[p].seq)] = 1'b1;

      // retires, by micro-op index of the MMIO load
      if (o_rt_valid != '0 && int'(o_rt_tid) < NUM_THREADS) begin
        t = int'(o_rt_tid);
        for (int l = 0; l < RETIRE_W; l++) begin
          if (o_rt_valid[l]) begin
            inst = env.prog[t].fetch(o_rt_lane[l].pc);
            k = rmi_pos[t];
            s = int'(o_rt_lane[l].seq);
            if (inst.n > 1 && k < inst.n && inst.uop[k].cls == CL_LOAD &&
                inst.uop[k].src[0].valid && inst.uop[k].src[0].idx == areg_t'(MMIO_REG))
              rmi_retired_at[k]++;
            rmi_pos[t] = o_rt_lane[l].inst_end ? 0 : k + 1;
            if (rmi_open[t].exists(s)) rmi_open[t].delete(s);
            if (rmi_report[t].exists(s)) rmi_report[t].delete(s);
            if (rmi_error[t].exists(s)) rmi_error[t].delete(s);
          end
        end
      end

      // Traps take an instruction whose access was performed. Any other kill of a performed
      // load would have it performed again.
      for (t = 0; t < NUM_THREADS; t++) begin
        if (o_trap_valid[t] && o_trap[t].kind == TK_MCHECK) begin
          rmi_mchecks++;
          env.check(rmi_mcheck_expected(t),
                    $sformatf("thread %0d machine check at pc %h with no result error on an instruction that holds a non-retryable micro-op",
                              t, o_trap[t].pc));
        end
        if (o_kill[t].valid) begin
          foreach (rmi_open[t][i]) begin
            if (seq_killed(seq_t'(i), o_kill[t].seq)) begin
              if (o_trap_valid[t] && o_trap[t].kind != TK_INTERRUPT) rmi_trapped++;
              else
                env.fail($sformatf("thread %0d kill seq %0d reason %0d covers MMIO load seq %0d, whose access was performed",
                                   t, o_kill[t].seq, o_kill[t].reason, i));
            end
          end
          gone.delete();
          foreach (rmi_seen[key])
            if (int'(key[SEQ_W]) == t && seq_killed(key[SEQ_W-1:0], o_kill[t].seq))
              gone.push_back(key);
          foreach (gone[i]) rmi_seen.delete(gone[i]);
          rmi_open[t] = rmi_kept(rmi_open[t], o_kill[t].seq);
          rmi_report[t] = rmi_kept(rmi_report[t], o_kill[t].seq);
          rmi_error[t] = rmi_kept(rmi_error[t], o_kill[t].seq);
        end
      end
    end
  end

  // A result error inside an instruction whose load has had its MMIO report can end in a
  // machine check, which the monitor above judges, so the error monitor allows one on every
  // thread.
  task automatic test_rand_mmio_inst();
    wb_prog_gen gen;
    gen_weights_t w;
    int pos_max;
    int resets;
    localparam int SEGMENTS = 4;
    localparam int SEGMENT = 5000;
    pos_max = 3;
    void'($value$plusargs("mmio_pos_max=%d", pos_max));
    err_setup();
    w = mix_weights(1'b1, 1'b1);
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      gen.mmio_inst_w = 8;
      gen.mmio_pos_max = pos_max;
      gen.mmio_fault_pct = 25;
      gen.gen_mixed(1500, w, 10, 8, 1, 1, FP_EN ? 6 : 0);
      env.fe_bubble_pct[t] = 20;
      env.irq_enable[t] = 1'b1;
    end
    env.irq_gap_min = 300;
    env.irq_gap_max = 1500;
    env.irq_max_latency = 400;
    env.fe_taken_pct = 40;
    env.cmpl_jitter_pct = 20;
    env.div_min = 4;
    env.div_max = 30;
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
    errs.res_err_permille = 3;
    for (int t = 0; t < NUM_THREADS; t++) errs.mcheck_ok[t] = 1'b1;
    mem_plusargs();
    reset_dut(8);
    rmi_watch = 1'b1;
    resets = 0;

    // a check-stopped thread retires nothing more, so a reset follows at once
    for (int c = 0; c < SEGMENTS * SEGMENT && !hang_reported; c += 100) begin
      run(100);
      if (errs.ckstop.or() == 1'b0 || c + 100 >= SEGMENTS * SEGMENT) continue;
      resets++;
      for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b1;
      reset_dut(8);
    end
    rmi_watch = 1'b0;

    mem_report();
    $display("MEASURE mmio inst: MMIO loads retired in longer instructions by micro-op %0d %0d %0d %0d, performs %0d, performs taken by a trap %0d, machine checks %0d, resets %0d",
             rmi_retired_at[0], rmi_retired_at[1], rmi_retired_at[2], rmi_retired_at[3],
             rmi_performs, rmi_trapped, rmi_mchecks, resets);
    $display("result errors %0d, retries %0d", errs.n_res_err, errs.retries.sum());
    for (int k = 0; k <= pos_max && k < RENAME_W; k++)
      env.check(rmi_retired_at[k] >= 5,
                $sformatf("only %0d MMIO loads retired as micro-op %0d of a longer instruction",
                          rmi_retired_at[k], k));
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 3000);
    mem_final_check();
  endtask

  // mispredicts at the kill point of an ordering-violation recovery
  bit obr_watch;
  seq_t obr_seq[NUM_THREADS];
  longint obr_at[NUM_THREADS];
  longint obr_cyc;
  int obr_met[2];
  int obr_gap[8];

  always @(negedge i_clk) begin
    int t;
    longint gap;
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_THREADS; i++) obr_at[i] = -1;
    end else if (obr_watch) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (o_kill[t].valid && o_kill[t].reason == KR_ORDER) begin
          obr_seq[t] = o_kill[t].seq;
          obr_at[t] = obr_cyc;
        end else if (o_kill[t].valid && !seq_older(obr_seq[t], o_kill[t].seq)) obr_at[t] = -1;
      end
      if (i_br_valid && i_br.mispredict && !u_cluster.stale_br_r &&
          int'(i_br.tid) < NUM_THREADS) begin
        t = int'(i_br.tid);
        gap = obr_cyc - obr_at[t];
        if (obr_at[t] >= 0 && gap <= 24 && i_br.seq + 1'b1 == obr_seq[t]) begin
          obr_met[m_ckpt_of[t].exists(int'(i_br.seq)) && m_ckpt_of[t][int'(i_br.seq)]]++;
          obr_gap[(gap < 7) ? gap : 7]++;
        end
      end
    end
    obr_cyc++;
  end

  task automatic test_rand_ordv_br();
    wb_prog_gen gen;
    gen_weights_t w;
    w = mix_weights(1'b0, 1'b0);
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      gen.ordv_br_w = 10;
      gen.ordv_nockpt_pct = 30;
      gen.gen_mixed(1500, w, 10, 6, 0, 0, 0);
      env.fe_bubble_pct[t] = 5;
    end
    env.fe_taken_pct = 40;
    env.cmpl_jitter_pct = 20;
    env.div_min = 8;
    env.div_max = 30;
    env.mem.miss_pct = 30;
    env.mem.bank_pct = 5;
    env.mem.fill_min = 8;
    env.mem.fill_max = 40;
    mem_plusargs();
    reset_dut(8);
    obr_watch = 1'b1;
    run(25000);
    obr_watch = 1'b0;
    mem_report();
    $display("MEASURE ordv branch: mispredicts at the kill point of an ordering-violation recovery %0d with a checkpoint, %0d without, by cycles after its kill %0d %0d %0d %0d %0d %0d %0d %0d",
             obr_met[1], obr_met[0], obr_gap[0], obr_gap[1], obr_gap[2], obr_gap[3],
             obr_gap[4], obr_gap[5], obr_gap[6], obr_gap[7]);
    env.check(obr_met[1] >= 5, $sformatf("only %0d such mispredicts of branches with a checkpoint",
                                         obr_met[1]));
    env.check(obr_met[0] >= 5, $sformatf("only %0d such mispredicts of branches without a checkpoint",
                                         obr_met[0]));
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 3000);
    mem_final_check();
  endtask
