  // non-retryable micro-ops met by rollbacks of both threads and by hang flushes

  localparam int RME_CYCLES = 20000;
  localparam int RME_OUTCOME = 200;
  localparam int RME_SIGN = 24;
  localparam int RME_QUIET = 40;

  // a rollback that met a thread, and the machine check that the thread then owes
  typedef struct {
    bit active;
    longint cycle;
    int seq;
    vaddr_t pc;
    bit retired;
    bit payload;
  } rme_due_t;

  bit rme_watch;
  longint rme_cyc;
  longint rme_perform_count;
  int rme_seen[logic [SEQ_W:0]];
  int rme_pos[NUM_THREADS];
  bit rme_marked[NUM_THREADS][int];
  longint rme_left[NUM_THREADS][int];
  bit rme_soft[NUM_THREADS][int];
  longint rme_performed[NUM_THREADS][int];
  bit rme_window[NUM_THREADS][int];
  logic [NUM_PORTS-1:0] rme_prev_valid;
  iss_pkt_t rme_prev_pkt[NUM_PORTS];
  rme_due_t rme_due[NUM_THREADS];
  longint rme_head_met[NUM_THREADS];
  longint rme_window_met[NUM_THREADS];
  longint rme_rebuild_at[NUM_THREADS];
  longint rme_retire_at[NUM_THREADS];
  longint rme_mcheck_at[NUM_THREADS];
  bit rme_mcheck_met[NUM_THREADS];
  longint rme_pulse_at;
  longint rme_last_pulse;
  longint rme_flip_at;
  longint rme_event_at;

  // stimulus
  int rme_pulse_per_10k;
  int rme_perform_pct;
  int rme_first_pct;
  int rme_report_pct;
  int rme_flip_per_10k;
  int rme_flip_pct;

  // outcomes
  int rme_met[2];
  int rme_met_nonretry;
  int rme_met_window;
  int rme_met_close;
  int rme_met_soft;
  int rme_pulses;
  int rme_flips;
  int rme_flips_lost;
  int rme_mchecks;
  int rme_synd_src[16];
  longint rme_performs;

  typedef longint rme_cycles_t[int];

  function automatic rme_cycles_t rme_kept_cycles(rme_cycles_t cycles, seq_t seq);
    rme_cycles_t kept;
    foreach (cycles[i]) if (!seq_killed(seq_t'(i), seq)) kept[i] = cycles[i];
    return kept;
  endfunction

  function automatic bit rme_mmio_uop(dec_uop_t u);
    return u.cls == CL_LOAD && u.src[0].valid && !u.src[0].fp &&
        u.src[0].idx == areg_t'(MMIO_REG);
  endfunction

  // the renamed micro-op that a packet names
  function automatic bit rme_lookup(int t, iss_pkt_t pkt, output dec_uop_t u);
    u = '0;
    if (!m_live[t].exists(int'(pkt.seq))) return 1'b0;
    u = m_live[t][int'(pkt.seq)].uop;
    return u.cls == pkt.cls && u.ctrl == pkt.ctrl && u.imm == pkt.imm;
  endfunction

  function automatic vaddr_t rme_pc(int t, int s);
    return m_live[t].exists(s) ? m_live[t][s].uop.pc : '0;
  endfunction

  function automatic void rme_forget(int t, int s);
    if (rme_marked[t].exists(s)) rme_marked[t].delete(s);
    if (rme_left[t].exists(s)) rme_left[t].delete(s);
    if (rme_soft[t].exists(s)) rme_soft[t].delete(s);
    if (rme_performed[t].exists(s)) rme_performed[t].delete(s);
  endfunction

  function automatic void rme_clear();
    rme_seen.delete();
    rme_perform_count = env.mem.mmio_perform;
    rme_prev_valid = '0;
    rme_pulse_at = -1;
    rme_last_pulse = -1000;
    rme_flip_at = -1;
    rme_event_at = -1000;
    for (int t = 0; t < NUM_THREADS; t++) begin
      rme_pos[t] = 0;
      rme_marked[t].delete();
      rme_left[t].delete();
      rme_soft[t].delete();
      rme_performed[t].delete();
      rme_window[t].delete();
      rme_due[t] = '{default: 0};
      rme_head_met[t] = -1000;
      rme_window_met[t] = -1000;
      rme_rebuild_at[t] = -1000;
      rme_retire_at[t] = -1000;
      rme_mcheck_at[t] = -1;
      rme_mcheck_met[t] = 1'b0;
    end
  endfunction

  function automatic bit rme_pending();
    for (int t = 0; t < NUM_THREADS; t++) if (rme_due[t].active && !errs.ckstop[t]) return 1'b1;
    return 1'b0;
  endfunction

  // What a rollback of both threads finds in thread t: the latest non-retryable micro-op that
  // left before cycle issued_by, whether another may count as left, and whether a retired one
  // is still in the window. Retired ones are kept past their hardening while a payload error
  // is pending, because that error may have come before H passed them.
  function automatic void rme_classify(int t, longint issued_by, output int definite,
                                       output bit unsure, output bit window);
    definite = -1;
    unsure = rme_soft[t].num() > 0;
    foreach (rme_left[t][s]) begin
      if (rme_left[t][s] < issued_by) definite = s;
      else unsure = 1'b1;
    end
    window = 1'b0;
    foreach (rme_window[t][s]) if (seq_older(o_rt_harden[t], seq_t'(s))) window = 1'b1;
    if (definite >= 0 || unsure) rme_head_met[t] = rme_cyc;
    if (window || rme_window[t].num() > 0) rme_window_met[t] = rme_cyc;
  endfunction

  // A rollback of both threads in cycle c. An issued non-retryable head micro-op, or a retired
  // one in the window, owes a machine check. A payload error is only known to have come
  // between the flip and the first recovery that it starts, so its issue must precede the flip.
  function automatic void rme_event(bit payload, longint c);
    longint issued_by;
    int definite;
    bit unsure;
    bit window;
    issued_by = payload ? rme_flip_at : c;
    rme_event_at = c;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (errs.ckstop[t]) continue;
      rme_classify(t, issued_by, definite, unsure, window);
      if (rme_due[t].active) continue;
      if (definite >= 0) begin
        rme_due[t] = '{active: 1'b1, cycle: c, seq: definite, pc: rme_pc(t, definite),
                       retired: 1'b0, payload: payload};
        if (rme_performed[t].exists(definite)) rme_met[payload]++;
        else rme_met_nonretry++;
        if (env.verbose)
          env.note($sformatf("rollback of both threads from cycle %0d meets t%0d seq %0d pc %h",
                             c, t, definite, rme_due[t].pc));
      end else if (window) begin
        rme_due[t] = '{active: 1'b1, cycle: c, seq: -1, pc: '0, retired: 1'b1, payload: payload};
        rme_met_window++;
      end else if (unsure) rme_met_soft++;
    end
  endfunction

  function automatic string rme_due_str(int t);
    if (rme_due[t].retired)
      return $sformatf("a rollback of both threads from cycle %0d covered a retired non-retryable micro-op",
                       rme_due[t].cycle);
    return $sformatf("a rollback of both threads from cycle %0d (%s) met seq %0d at pc %h, issued at the head",
                     rme_due[t].cycle, rme_due[t].payload ? "payload error" : "cluster error",
                     rme_due[t].seq, rme_due[t].pc);
  endfunction

  // pulse of i_cluster_err in cycle c, at most one in a quiet stretch
  function automatic void rme_aim(longint c);
    if (rme_pulse_at >= 0 || rme_flip_at >= 0 || c - rme_last_pulse < RME_QUIET) return;
    rme_pulse_at = c;
  endfunction

  // parity of a memory scheduler entry that waits to issue, which its payload read finds
  task automatic rme_flip();
    logic [THREAD_W+SEQ_W-1:0] id;
    int pick[$];
    int t;
    int s;
    for (int e = 0; e < IQ_MEM_DEPTH; e++) begin
      if (!u_flip.mem_waiting[e]) continue;
      id = u_flip.mem_held_id(e);
      t = int'(id[THREAD_W+SEQ_W-1:SEQ_W]);
      s = int'(id[SEQ_W-1:0]);
      if (t >= NUM_THREADS || errs.ckstop[t] || !m_live[t].exists(s)) continue;
      if (rme_mmio_uop(m_live[t][s].uop) || m_live[t][s].uop.nonretry) continue;
      pick.push_back(e);
    end
    if (pick.size() == 0) return;
    u_flip.flip_row(SITE_IQ_MEM, 0, pick[$urandom_range(0, pick.size() - 1)], 0);
    rme_flip_at = rme_cyc;
    rme_flips++;
    if (env.verbose) env.note($sformatf("payload parity flip in cycle %0d", rme_cyc));
  endtask

  // Sampled at the falling edge, after the cluster and LSU models have taken this cycle's
  // packets, kills and performs.
  always @(negedge i_clk) begin
    tb_inst_t inst;
    dec_uop_t u;
    iss_pkt_t pkt;
    bit trap_ok;
    bit sign;
    bit flip;
    bit late;
    int t;
    int s;
    int k;
    logic [SEQ_W:0] gone[$];
    int stale[$];
    rme_cyc = cyc;
    flip = 1'b0;
    if (!i_rst_n) begin
      rme_clear();
    end else if (rme_watch) begin
      // performs, from the LSU model's count per load
      if (env.mem.mmio_perform != rme_perform_count) begin
        rme_perform_count = env.mem.mmio_perform;
        foreach (env.mem.mmio_performs[key]) begin
          if (!rme_seen.exists(key) || rme_seen[key] < env.mem.mmio_performs[key]) begin
            t = int'(key[SEQ_W]);
            s = int'(key[SEQ_W-1:0]);
            rme_seen[key] = env.mem.mmio_performs[key];
            rme_performs++;
            if (rme_performed[t].exists(s))
              env.fail($sformatf("thread %0d MMIO load seq %0d performed again before it retired",
                                 t, s));
            rme_performed[t][s] = rme_cyc;
            if ($urandom_range(0, 99) < rme_perform_pct)
              rme_aim(rme_cyc + 1 + $urandom_range(0, 24));
            else if ($urandom_range(0, 99) < rme_flip_pct) flip = 1'b1;
          end
        end
      end

      // MMIO reports mark the load non-retryable
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        if (i_lsu_rpt_valid[m] && i_lsu_rpt[m].mmio && int'(i_lsu_rpt[m].tid) < NUM_THREADS) begin
          t = int'(i_lsu_rpt[m].tid);
          s = int'(i_lsu_rpt[m].seq);
          if (!rme_marked[t].exists(s) && $urandom_range(0, 99) < rme_report_pct)
            rme_aim(rme_cyc + $urandom_range(2, 16));
          rme_marked[t][s] = 1'b1;
        end
      end

      // a cancelled packet may still count as left
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!o_iss_cancel[p] || !rme_prev_valid[p]) continue;
        t = int'(rme_prev_pkt[p].tid);
        s = int'(rme_prev_pkt[p].seq);
        if (rme_left[t].exists(s) && rme_left[t][s] == rme_cyc - 1) begin
          rme_left[t].delete(s);
          rme_soft[t][s] = 1'b1;
        end
      end

      // packets of non-retryable micro-ops, and first MMIO issues at the head
      for (int p = 0; p < NUM_PORTS; p++) begin
        rme_prev_valid[p] = 1'b0;
        if (!o_iss_valid[p] || int'(o_iss_pkt[p].tid) >= NUM_THREADS) continue;
        pkt = o_iss_pkt[p];
        t = int'(pkt.tid);
        s = int'(pkt.seq);
        if (o_kill[t].valid && seq_killed(pkt.seq, o_kill[t].seq)) continue;
        rme_prev_valid[p] = 1'b1;
        rme_prev_pkt[p] = pkt;
        if (!rme_lookup(t, pkt, u)) continue;
        late = 1'b0;
        if (u.nonretry || (pkt.cls == CL_LOAD && rme_marked[t].exists(s))) begin
          if (!rme_left[t].exists(s)) rme_left[t][s] = rme_cyc;
          late = 1'b1;
        end else if (rme_mmio_uop(u)) begin
          if (o_rt_harden[t] == mon_retire_point[t] && !env.lost_sync[t] &&
              env.refm[t].head_position(pkt) >= 0) begin
            rme_soft[t][s] = 1'b1;
            late = 1'b1;
          end
          if ($urandom_range(0, 99) < rme_first_pct) rme_aim(rme_cyc + 1 + $urandom_range(0, 12));
        end

        // A head flush stops the head from being selected, but a packet selected before can
        // still leave two cycles later, so a rollback requested two cycles after its error
        // can meet a packet up to four cycles after it.
        if (late && (rme_flip_at >= 0 || rme_cyc <= rme_event_at + 4)) begin
          rme_head_met[t] = rme_cyc;
          rme_met_soft++;
        end
      end

      // retires, with the non-retryable micro-ops kept until they harden
      if (o_rt_valid != '0 && int'(o_rt_tid) < NUM_THREADS) begin
        t = int'(o_rt_tid);
        for (int l = 0; l < RETIRE_W; l++) begin
          if (!o_rt_valid[l]) continue;
          s = int'(o_rt_lane[l].seq);
          inst = env.prog[t].fetch(o_rt_lane[l].pc);
          k = rme_pos[t];
          if (k < inst.n && (inst.uop[k].nonretry || rme_mmio_uop(inst.uop[k])))
            rme_window[t][s] = 1'b1;
          rme_pos[t] = o_rt_lane[l].inst_end ? 0 : k + 1;
          if (rme_due[t].active && rme_cyc >= rme_due[t].cycle + 4) begin
            env.fail($sformatf("thread %0d retired seq %0d at pc %h after %s", t, s,
                               o_rt_lane[l].pc, rme_due_str(t)));
            rme_due[t].active = 1'b0;
          end
          rme_forget(t, s);
        end
        rme_retire_at[t] = rme_cyc;
      end
      for (t = 0; t < NUM_THREADS && rme_flip_at < 0; t++) begin
        stale.delete();
        foreach (rme_window[t][i]) if (!seq_older(o_rt_harden[t], seq_t'(i))) stale.push_back(i);
        foreach (stale[i]) rme_window[t].delete(stale[i]);
      end

      // A payload error is known by the first recovery it starts, taken before the kills
      // prune what it met.
      if (rme_flip_at >= 0) begin
        sign = o_rt_rollback != '0;
        for (t = 0; t < NUM_THREADS; t++)
          sign |= o_kill[t].valid && o_kill[t].reason inside {KR_ROLLBACK, KR_MCHECK};
        if (sign) begin
          rme_event(1'b1, rme_cyc - 2);
          rme_last_pulse = rme_cyc;
          rme_flip_at = -1;
        end else if (rme_cyc > rme_flip_at + RME_SIGN) begin
          rme_flips_lost++;
          rme_flip_at = -1;
        end
      end

      // kills: only an exception or a machine check may take a micro-op that has left
      for (t = 0; t < NUM_THREADS; t++) begin
        if (o_trap_valid[t] && o_trap[t].kind == TK_MCHECK) begin
          rme_mchecks++;
          rme_mcheck_at[t] = rme_cyc;
          rme_mcheck_met[t] = rme_due[t].active && !rme_due[t].retired;
        end
        if (!o_kill[t].valid) continue;
        trap_ok = o_trap_valid[t] && o_trap[t].kind inside {TK_EXCEPTION, TK_MCHECK};
        if (o_kill[t].reason == KR_REBUILD) rme_rebuild_at[t] = rme_cyc;
        if (rme_due[t].active) begin
          if (o_kill[t].reason == KR_MCHECK) rme_due[t].active = 1'b0;
          else if (o_kill[t].reason == KR_ROLLBACK && !o_kill[t].refetch) ;
          else if (o_kill[t].reason inside {KR_MISPREDICT, KR_ORDER} &&
                   (rme_due[t].retired || !seq_killed(seq_t'(rme_due[t].seq), o_kill[t].seq)))
            ;
          else if (rme_cyc <= rme_due[t].cycle + 2) begin
            // decided before the error arrived, and a trap then takes the head instruction
            rme_met_close++;
            if (o_trap_valid[t] && !rme_due[t].retired) rme_due[t].active = 1'b0;
          end else begin
            env.fail($sformatf("thread %0d kill seq %0d reason %0d after %s, expected a machine check",
                               t, o_kill[t].seq, o_kill[t].reason, rme_due_str(t)));
            rme_due[t].active = 1'b0;
          end
        end
        foreach (rme_left[t][i])
          if (seq_killed(seq_t'(i), o_kill[t].seq) && !trap_ok)
            env.fail($sformatf("thread %0d kill seq %0d reason %0d covers seq %0d at pc %h, a non-retryable micro-op that left in cycle %0d%s",
                               t, o_kill[t].seq, o_kill[t].reason, i, rme_pc(t, i),
                               rme_left[t][i], rme_performed[t].exists(i) ?
                               ", whose MMIO access was performed" : ""));
        gone.delete();
        foreach (rme_seen[key])
          if (int'(key[SEQ_W]) == t && seq_killed(key[SEQ_W-1:0], o_kill[t].seq))
            gone.push_back(key);
        foreach (gone[i]) rme_seen.delete(gone[i]);
        rme_marked[t] = rmi_kept(rme_marked[t], o_kill[t].seq);
        rme_soft[t] = rmi_kept(rme_soft[t], o_kill[t].seq);
        rme_window[t] = rmi_kept(rme_window[t], o_kill[t].seq);
        rme_left[t] = rme_kept_cycles(rme_left[t], o_kill[t].seq);
        rme_performed[t] = rme_kept_cycles(rme_performed[t], o_kill[t].seq);
      end

      // outcome deadline
      for (t = 0; t < NUM_THREADS; t++) begin
        if (rme_due[t].active && !errs.ckstop[t] && rme_cyc > rme_due[t].cycle + RME_OUTCOME) begin
          env.fail($sformatf("thread %0d no machine check %0d cycles after %s", t, RME_OUTCOME,
                             rme_due_str(t)));
          rme_due[t].active = 1'b0;
        end
      end

      // rollbacks of both threads
      if (i_cluster_err) begin
        if (env.verbose) env.note($sformatf("cluster error in cycle %0d", rme_cyc));
        rme_pulses++;
        rme_last_pulse = rme_cyc;
        rme_event(1'b0, rme_cyc);
      end

      // next cycle's stimulus
      if (rme_pulse_at < 0 && $urandom_range(0, 9999) < rme_pulse_per_10k)
        rme_aim(rme_cyc + 1);
      if (rme_pulse_at >= 0 && rme_pulse_at <= rme_cyc) rme_pulse_at = -1;
      if (rme_pulse_at == rme_cyc + 1) begin
        errs.cluster_err_at.push_back(u_cluster.cyc + 1);
        rme_pulse_at = -1;
      end
      if ($urandom_range(0, 9999) < rme_flip_per_10k) flip = 1'b1;
      if (flip && rme_flip_at < 0 && rme_pulse_at < 0 && rme_cyc - rme_last_pulse >= RME_QUIET)
        rme_flip();
    end
  end

  // The first check-stop ends the segment once every owed machine check has come. SYND then
  // names the cause of a machine check, and ES_ROLLBACK_NR needs a rollback that met an
  // issued non-retryable micro-op at the head or a retired one in the window.
  task automatic rme_judge();
    logic [31:0] synd;
    logic [31:0] count;
    logic err;
    int t;
    err_src_e src;
    for (int i = 0; i < RME_OUTCOME && rme_pending(); i++) run(1);
    run(4);
    u_apb.read(12'h040, synd, err);
    u_apb.read(12'h05C, count, err);
    src = err_src_e'(synd[5:2]);
    t = int'(synd[14]);
    rme_synd_src[synd[5:2]]++;
    env.check(synd[0] && synd[16], $sformatf("SYND %h after a check-stop, expected a logged machine check",
                                             synd));
    if (!synd[0] || !synd[16]) return;
    if (src == ES_ROLLBACK_NR) begin
      env.check(synd[15] && t < NUM_THREADS && rme_mcheck_at[t] >= 0 &&
                (rme_head_met[t] >= rme_mcheck_at[t] - RME_OUTCOME ||
                 rme_window_met[t] >= rme_mcheck_at[t] - RME_OUTCOME),
                $sformatf("SYND %h: thread %0d machine check in cycle %0d logs ES_ROLLBACK_NR, with no rollback of both threads that met an issued or retired non-retryable micro-op since cycle %0d",
                          synd, t, rme_mcheck_at[t], rme_mcheck_at[t] - RME_OUTCOME));
    end

    // a meeting is logged as such unless the thread hung since its last retire
    for (int i = 0; i < NUM_THREADS; i++) begin
      if (!rme_mcheck_met[i] || count != 32'd1 || rme_rebuild_at[i] > rme_retire_at[i]) continue;
      env.check(src == ES_ROLLBACK_NR && synd[15] && t == i,
                $sformatf("SYND %h after thread %0d machine check in cycle %0d that a rollback of both threads owed, expected ES_ROLLBACK_NR of the thread",
                          synd, i, rme_mcheck_at[i]));
    end
  endtask

  // a fresh program on every thread for each segment, so later segments do not repeat it
  task automatic rme_programs();
    wb_prog_gen gen;
    clear_programs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      gen.mmio_inst_w = 5;
      gen.mmio_pos_max = 3;
      gen.mmio_fault_pct = 15;
      gen.gen_mixed(1500, mix_weights(1'b1, 1'b1), 10, 8, 1, 1, FP_EN ? 6 : 0);
    end
  endtask

  // HANG per segment, small enough now and then to expire while the window is open
  task automatic rme_restart();
    logic err;
    int hang;
    rme_programs();
    reset_dut(8);
    case ($urandom_range(0, 9))
      0: hang = 6;
      1: hang = 10;
      2, 3, 4: hang = 32;
      default: hang = 48;
    endcase
    u_apb.write(REG_HANG, 32'(hang), 4'b0011, err);
    env.check(!err, "HANG write raised PSLVERR");
  endtask

  task automatic test_rand_mmio_err();
    int resets;
    err_setup();
    for (int t = 0; t < NUM_THREADS; t++) begin
      env.fe_bubble_pct[t] = 20;
      env.irq_enable[t] = 1'b1;
      errs.mcheck_ok[t] = 1'b1;
    end
    env.irq_gap_min = 300;
    env.irq_gap_max = 1500;
    env.irq_max_latency = 400;
    env.fe_taken_pct = 40;
    env.cmpl_jitter_pct = 20;
    env.div_min = 4;
    env.div_max = 30;
    env.mem.miss_pct = 15;
    env.mem.bank_pct = 6;
    env.mem.mmio_bank_pct = 20;
    env.mem.fill_min = 4;
    env.mem.fill_max = 24;
    rme_pulse_per_10k = 2;
    rme_perform_pct = 4;
    rme_first_pct = 1;
    rme_report_pct = 1;
    rme_flip_per_10k = 2;
    rme_flip_pct = 5;
    mem_plusargs();
    rme_restart();
    rme_watch = 1'b1;
    resets = 0;

    for (int c = 0; c < RME_CYCLES && !hang_reported; c++) begin
      run(1);
      if (errs.ckstop.or() == 1'b0) continue;
      rme_judge();
      resets++;
      for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b1;
      rme_restart();
    end
    rme_watch = 1'b0;

    mem_report();
    $display("MEASURE mmio err: performs %0d, cluster errors %0d, payload flips %0d (%0d without recovery), machine checks %0d, resets %0d",
             rme_performs, rme_pulses, rme_flips, rme_flips_lost, rme_mchecks, resets);
    $display("MEASURE mmio err: rollbacks of both threads that met a performed MMIO access %0d by cluster error, %0d by payload error, an issued CSR write or fence %0d, a retired non-retryable micro-op %0d, kills decided before the error %0d, a packet that may count as left or left after the error %0d",
             rme_met[0], rme_met[1], rme_met_nonretry, rme_met_window, rme_met_close,
             rme_met_soft);
    $display("MEASURE mmio err: SYND sources after a check-stop: rollback of a non-retryable micro-op %0d, hang %0d, other %0d",
             rme_synd_src[ES_ROLLBACK_NR], rme_synd_src[ES_HANG],
             rme_synd_src.sum() - rme_synd_src[ES_ROLLBACK_NR] - rme_synd_src[ES_HANG]);
    env.check(rme_met[0] + rme_met[1] > 0,
              "no rollback of both threads met a performed MMIO access at the head");
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 2000);
    mem_final_check();
  endtask
