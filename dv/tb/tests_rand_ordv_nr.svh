  // ordering violations inside instructions that hold an MMIO load

  localparam int ROV_CYCLES = 15000;
  localparam int ROV_TAIL = 1500;
  localparam int ROV_WEIGHT = 3;
  localparam int ROV_MIN = 5;

  localparam int ROV_KILL = 0;
  localparam int ROV_MCHECK = 1;
  localparam int ROV_EITHER = 2;
  localparam int ROV_OPEN = 3;

  // a violation report of cycle at, judged until at + 3
  typedef struct {
    int tid;
    longint at;
    seq_t load;
    rob_idx_t rob;
    seq_t first;
    seq_t last;
    vaddr_t pc;
    bit mmio;
    bit marked;
    bit performed;
    bit after_access;
    int outcome;
    longint left_at;
    bit closed;
  } rov_meet_t;

  typedef struct {
    int tid;
    longint at;
    bit owed;
    rob_idx_t rob;
  } rov_mcheck_t;

  bit rov_watch;
  longint rov_cyc;
  rov_meet_t rov_meets[$];
  rov_mcheck_t rov_segment[$];
  int rov_seen[logic [SEQ_W:0]];
  longint rov_perform_count;
  seq_t rov_retire_point[NUM_THREADS];
  bit rov_stopped[NUM_THREADS];
  longint rov_marked[NUM_THREADS][int];
  longint rov_left[NUM_THREADS][int];
  longint rov_soft[NUM_THREADS][int];
  longint rov_performed[NUM_THREADS][int];
  logic [NUM_PORTS-1:0] rov_prev_left;
  iss_pkt_t rov_prev_pkt[NUM_PORTS];
  bit rov_owed[NUM_THREADS];
  bit rov_ordered[NUM_THREADS];

  // outcomes
  int rov_reports;
  int rov_mcheck_by[3];
  int rov_mcheck_performed;
  int rov_kill_plain;
  int rov_kill_first;
  int rov_kill_marked;
  int rov_kill_late;
  int rov_kill_after;
  int rov_either[2];
  int rov_overtaken;
  int rov_mchecks;
  longint rov_performs;

  typedef longint rov_cycles_t[int];

  function automatic rov_cycles_t rov_kept(rov_cycles_t cycles, seq_t seq);
    rov_cycles_t kept;
    foreach (cycles[i]) if (!seq_killed(seq_t'(i), seq)) kept[i] = cycles[i];
    return kept;
  endfunction

  function automatic bit rov_inside(rov_meet_t m, seq_t seq);
    return !seq_older(seq, m.first) && !seq_older(m.last, seq);
  endfunction

  function automatic void rov_forget(int t, int s);
    if (rov_marked[t].exists(s)) rov_marked[t].delete(s);
    if (rov_left[t].exists(s)) rov_left[t].delete(s);
    if (rov_soft[t].exists(s)) rov_soft[t].delete(s);
    if (rov_performed[t].exists(s)) rov_performed[t].delete(s);
  endfunction

  function automatic void rov_clear();
    rov_meets.delete();
    rov_segment.delete();
    rov_seen.delete();
    rov_perform_count = env.mem.mmio_perform;
    rov_prev_left = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      rov_retire_point[t] = '1;
      rov_stopped[t] = 1'b0;
      rov_marked[t].delete();
      rov_left[t].delete();
      rov_soft[t].delete();
      rov_performed[t].delete();
    end
  endfunction

  function automatic string rov_str(rov_meet_t m);
    return $sformatf("thread %0d violation of cycle %0d names seq %0d (rob %h) of the instruction at pc %h, seq %0d to %0d",
                     m.tid, m.at, m.load, m.rob, m.pc, m.first, m.last);
  endfunction

  // performs, from the LSU model's count per load
  function automatic void rov_take_performs();
    int t;
    int s;
    if (env.mem.mmio_perform == rov_perform_count) return;
    rov_perform_count = env.mem.mmio_perform;
    foreach (env.mem.mmio_performs[key]) begin
      if (rov_seen.exists(key) && rov_seen[key] >= env.mem.mmio_performs[key]) continue;
      t = int'(key[SEQ_W]);
      s = int'(key[SEQ_W-1:0]);
      rov_seen[key] = env.mem.mmio_performs[key];
      rov_performs++;
      if (rov_performed[t].exists(s))
        env.fail($sformatf("thread %0d MMIO load seq %0d performed again before it retired", t, s));
      rov_performed[t][s] = rov_cyc;
    end
  endfunction

  // Retires move R, and nothing of an instruction whose violation is open may retire.
  function automatic void rov_take_retires();
    int t;
    if (o_rt_valid == '0 || int'(o_rt_tid) >= NUM_THREADS) return;
    t = int'(o_rt_tid);
    for (int l = 0; l < RETIRE_W; l++) begin
      if (!o_rt_valid[l]) continue;
      rov_retire_point[t] = o_rt_lane[l].seq;
      foreach (rov_meets[i]) begin
        if (rov_meets[i].closed || rov_meets[i].tid != t ||
            !rov_inside(rov_meets[i], o_rt_lane[l].seq))
          continue;
        env.fail($sformatf("%s: seq %0d retired in cycle %0d", rov_str(rov_meets[i]),
                           o_rt_lane[l].seq, rov_cyc - 1));
        rov_meets[i].closed = 1'b1;
      end
      rov_forget(t, int'(o_rt_lane[l].seq));
    end
  endfunction

  // a cancelled packet may still count as left
  function automatic void rov_take_cancels();
    int t;
    int s;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!o_iss_cancel[p] || !rov_prev_left[p]) continue;
      t = int'(rov_prev_pkt[p].tid);
      s = int'(rov_prev_pkt[p].seq);
      if (rov_left[t].exists(s) && rov_left[t][s] == rov_cyc - 1) begin
        rov_left[t].delete(s);
        if (!rov_soft[t].exists(s)) rov_soft[t][s] = rov_cyc - 1;
      end
    end
  endfunction

  function automatic bit rov_reported_now(int t, seq_t seq);
    for (int m = 0; m < NUM_MEM_PORTS; m++)
      if (i_lsu_rpt_valid[m] && i_lsu_rpt[m].mmio && int'(i_lsu_rpt[m].tid) == t &&
          i_lsu_rpt[m].seq == seq)
        return 1'b1;
    return 1'b0;
  endfunction

  // An MMIO packet after the first MMIO report has left. One in the report cycle, and a first
  // issue at the head of an empty window, may count as left or not.
  function automatic void rov_take_packets();
    iss_pkt_t pkt;
    dec_uop_t u;
    int t;
    int s;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rov_prev_left[p] = 1'b0;
      if (!o_iss_valid[p] || int'(o_iss_pkt[p].tid) >= NUM_THREADS) continue;
      pkt = o_iss_pkt[p];
      t = int'(pkt.tid);
      s = int'(pkt.seq);
      if (o_kill[t].valid && seq_killed(pkt.seq, o_kill[t].seq)) continue;
      if (pkt.cls != CL_LOAD || !rme_lookup(t, pkt, u) || !rme_mmio_uop(u)) continue;
      if (rov_marked[t].exists(s) && !rov_reported_now(t, pkt.seq)) begin
        if (!rov_left[t].exists(s)) rov_left[t][s] = rov_cyc;
        rov_prev_left[p] = 1'b1;
        rov_prev_pkt[p] = pkt;
      end else if (rov_marked[t].exists(s) || rov_reported_now(t, pkt.seq) ||
                   (o_rt_harden[t] == rov_retire_point[t] && !env.lost_sync[t] &&
                    env.refm[t].head_position(pkt) >= 0)) begin
        if (!rov_soft[t].exists(s)) rov_soft[t][s] = rov_cyc;
      end
    end
  endfunction

  function automatic void rov_take_reports();
    for (int m = 0; m < NUM_MEM_PORTS; m++)
      if (i_lsu_rpt_valid[m] && i_lsu_rpt[m].mmio && int'(i_lsu_rpt[m].tid) < NUM_THREADS &&
          !rov_marked[i_lsu_rpt[m].tid].exists(int'(i_lsu_rpt[m].seq)))
        rov_marked[i_lsu_rpt[m].tid][int'(i_lsu_rpt[m].seq)] = rov_cyc;
  endfunction

  // The outcome is fixed by the packets up to t + 1.
  function automatic rov_meet_t rov_decided(rov_meet_t m);
    bit unsure;
    seq_t q;
    int t;
    int s;
    t = m.tid;
    unsure = 1'b0;
    m.left_at = -1;
    for (int k = 0; k < RENAME_W; k++) begin
      q = m.first + seq_t'(k);
      s = int'(q);
      if (rov_left[t].exists(s) && rov_left[t][s] <= m.at + 1 &&
          (m.left_at < 0 || rov_left[t][s] < m.left_at))
        m.left_at = rov_left[t][s];
      if (rov_soft[t].exists(s) && rov_soft[t][s] <= m.at + 1) unsure = 1'b1;
      if (rov_marked[t].exists(s) && rov_marked[t][s] <= m.at + 1) m.marked = 1'b1;
      if (rov_performed[t].exists(s) && rov_performed[t][s] <= m.at) m.performed = 1'b1;
      if (q == m.last) break;
    end
    m.outcome = (m.left_at >= 0) ? ROV_MCHECK : unsure ? ROV_EITHER : ROV_KILL;
    if (env.verbose)
      env.note($sformatf("%s: outcome %0d, left in cycle %0d", rov_str(m), m.outcome, m.left_at));
    return m;
  endfunction

  function automatic void rov_count_kill(rov_meet_t m, int t);
    seq_t q;
    if (m.outcome == ROV_EITHER) rov_either[0]++;
    else if (!m.mmio) rov_kill_plain++;
    else if (!m.marked) rov_kill_first++;
    else begin
      rov_kill_marked++;
      for (int k = 0; k < RENAME_W; k++) begin
        q = m.first + seq_t'(k);
        if (rov_left[t].exists(int'(q)) && rov_left[t][int'(q)] == m.at + 2) rov_kill_late++;
        if (q == m.last) break;
      end
    end
    if (m.after_access) rov_kill_after++;
  endfunction

  // kills and traps against the open violations, in t + 1 to t + 3
  function automatic void rov_judge_kills();
    bit covers;
    bit mcheck;
    int t;
    for (int i = 0; i < NUM_THREADS; i++) begin
      rov_owed[i] = 1'b0;
      rov_ordered[i] = 1'b0;
    end
    foreach (rov_meets[i]) begin
      automatic rov_meet_t m = rov_meets[i];
      if (m.closed || rov_cyc <= m.at) continue;
      t = m.tid;
      covers = o_kill[t].valid && seq_killed(m.first, o_kill[t].seq);
      mcheck = o_trap_valid[t] && o_trap[t].kind == TK_MCHECK;
      if (rov_stopped[t]) begin
        rov_overtaken++;
        m.closed = 1'b1;
      end else if (rov_cyc == m.at + 1) begin
        if (covers) begin
          rov_overtaken++;
          m.closed = 1'b1;
        end
      end else if (rov_cyc == m.at + 2) begin
        if (m.outcome != ROV_MCHECK && o_kill[t].valid && o_kill[t].reason == KR_ORDER &&
            o_kill[t].seq == m.first) begin
          env.check(o_kill[t].refetch && o_kill[t].pc == m.pc,
                    $sformatf("%s: ordering kill refetch %0d pc %h", rov_str(m),
                              o_kill[t].refetch, o_kill[t].pc));
          rov_ordered[t] = 1'b1;
          rov_count_kill(m, t);
          m.closed = 1'b1;
        end else if (covers && (mcheck || o_kill[t].reason inside {KR_MISPREDICT, KR_EXCEPTION} ||
                                seq_older(o_kill[t].seq, m.first))) begin
          rov_overtaken++;
          m.closed = 1'b1;
        end else if (m.outcome == ROV_KILL || covers) begin
          rov_ordered[t] = 1'b1;
          env.fail($sformatf("%s: expected %s in cycle %0d, seen %s", rov_str(m),
                             (m.outcome == ROV_KILL) ? "its ordering kill" :
                             "no kill before the machine check", rov_cyc,
                             o_kill[t].valid ? $sformatf("kill seq %0d reason %0d", o_kill[t].seq,
                                                         o_kill[t].reason) : "no kill"));
          m.closed = 1'b1;
        end
      end else begin
        rov_owed[t] = 1'b1;
        if (mcheck && o_kill[t].reason == KR_MCHECK) begin
          env.check(o_kill[t].seq == o_rt_harden[t] + 1'b1,
                    $sformatf("%s: machine-check kill seq %0d, H is %0d", rov_str(m),
                              o_kill[t].seq, o_rt_harden[t]));
          rov_segment.push_back('{tid: t, at: rov_cyc, owed: 1'b1, rob: m.rob});
          if (m.outcome == ROV_EITHER) rov_either[1]++;
          else if (m.left_at < m.at) rov_mcheck_by[0]++;
          else rov_mcheck_by[int'(m.left_at - m.at) + 1]++;
          if (m.performed) rov_mcheck_performed++;
        end else begin
          env.fail($sformatf("%s: a packet of its MMIO load left in cycle %0d, expected a machine check in cycle %0d, seen %s",
                             rov_str(m), m.left_at, rov_cyc,
                             o_kill[t].valid ? $sformatf("kill seq %0d reason %0d", o_kill[t].seq,
                                                         o_kill[t].reason) : "no kill"));
        end
        m.closed = 1'b1;
      end
      rov_meets[i] = m;
    end
  endfunction

  // only a trap may take a performed access, and a machine check or ordering kill needs its
  // violation
  function automatic void rov_take_kills();
    logic [SEQ_W:0] gone[$];
    int t;
    rov_judge_kills();
    for (t = 0; t < NUM_THREADS; t++) begin
      if (o_trap_valid[t] && o_trap[t].kind == TK_MCHECK) begin
        rov_mchecks++;
        rov_stopped[t] = 1'b1;
        if (!rov_owed[t]) begin
          env.fail($sformatf("thread %0d machine check at pc %h in cycle %0d that no violation owes",
                             t, o_trap[t].pc, rov_cyc));
          rov_segment.push_back('{tid: t, at: rov_cyc, owed: 1'b0, rob: '0});
        end
      end
      if (o_rt_rollback[t])
        env.fail($sformatf("thread %0d rollback to seq %0d with no error deposited", t,
                           o_rt_rollback_seq[t]));
      if (!o_kill[t].valid) continue;
      if (o_kill[t].reason == KR_ORDER && !rov_ordered[t])
        env.fail($sformatf("thread %0d ordering kill seq %0d pc %h in cycle %0d that no violation owes",
                           t, o_kill[t].seq, o_kill[t].pc, rov_cyc));
      if (o_kill[t].reason inside {KR_RETRY, KR_REBUILD, KR_ROLLBACK})
        env.fail($sformatf("thread %0d kill seq %0d reason %0d with no error deposited", t,
                           o_kill[t].seq, o_kill[t].reason));
      foreach (rov_performed[t][i])
        if (seq_killed(seq_t'(i), o_kill[t].seq) &&
            !(o_trap_valid[t] && o_trap[t].kind inside {TK_EXCEPTION, TK_MCHECK}))
          env.fail($sformatf("thread %0d kill seq %0d reason %0d covers MMIO load seq %0d, whose access was performed in cycle %0d",
                             t, o_kill[t].seq, o_kill[t].reason, i, rov_performed[t][i]));
      gone.delete();
      foreach (rov_seen[key])
        if (int'(key[SEQ_W]) == t && seq_killed(key[SEQ_W-1:0], o_kill[t].seq)) gone.push_back(key);
      foreach (gone[i]) rov_seen.delete(gone[i]);
      rov_marked[t] = rov_kept(rov_marked[t], o_kill[t].seq);
      rov_left[t] = rov_kept(rov_left[t], o_kill[t].seq);
      rov_soft[t] = rov_kept(rov_soft[t], o_kill[t].seq);
      rov_performed[t] = rov_kept(rov_performed[t], o_kill[t].seq);
    end
  endfunction

  // a new report, unless a kill of its cycle covers the load
  function automatic void rov_take_report();
    rov_meet_t m;
    seq_t q;
    int t;
    int s;
    if (!i_lsu_ordv_valid || int'(i_lsu_ordv.tid) >= NUM_THREADS) return;
    rov_reports++;
    t = int'(i_lsu_ordv.tid);
    s = int'(i_lsu_ordv.seq);
    if (rov_stopped[t] || (o_kill[t].valid && seq_killed(i_lsu_ordv.seq, o_kill[t].seq))) begin
      rov_overtaken++;
      return;
    end
    if (!m_live[t].exists(s) || m_live[t][s].uop.cls != CL_LOAD || m_live[t][s].killed_at >= 0 ||
        m_live[t][s].retired_at >= 0) begin
      env.fail($sformatf("thread %0d violation of cycle %0d names seq %0d, which is no live load",
                         t, rov_cyc, s));
      return;
    end
    m = '{default: 0};
    m.tid = t;
    m.at = rov_cyc;
    m.load = i_lsu_ordv.seq;
    m.rob = i_lsu_ordv.rob;
    m.pc = m_live[t][s].uop.pc;
    m.outcome = ROV_OPEN;

    // the instruction's micro-ops are consecutive lanes of one row
    m.first = i_lsu_ordv.seq;
    while (m.first[LANE_W-1:0] != '0 && m_live[t].exists(int'(seq_t'(m.first - 1'b1))) &&
           !m_live[t][int'(seq_t'(m.first - 1'b1))].uop.inst_end &&
           m_live[t][int'(seq_t'(m.first - 1'b1))].uop.pc == m.pc)
      m.first = m.first - 1'b1;
    m.last = i_lsu_ordv.seq;
    while (!m_live[t][int'(m.last)].uop.inst_end && m_live[t].exists(int'(seq_t'(m.last + 1'b1))))
      m.last = m.last + 1'b1;
    for (int k = 0; k < RENAME_W; k++) begin
      q = m.first + seq_t'(k);
      if (rme_mmio_uop(m_live[t][int'(q)].uop)) m.mmio = 1'b1;
      if (q == m.last) break;
    end
    foreach (rov_performed[t][i]) if (seq_older(seq_t'(i), m.first)) m.after_access = 1'b1;
    rov_meets.push_back(m);
  endfunction

  // Sampled at the falling edge, after the cluster and LSU models have taken this cycle's
  // packets, kills and performs.
  always @(negedge i_clk) begin
    rov_cyc = cyc;
    if (!i_rst_n) begin
      rov_clear();
    end else if (rov_watch) begin
      rov_take_performs();
      rov_take_retires();
      rov_take_cancels();
      rov_take_packets();
      rov_take_reports();
      foreach (rov_meets[i])
        if (!rov_meets[i].closed && rov_meets[i].outcome == ROV_OPEN &&
            rov_cyc == rov_meets[i].at + 2)
          rov_meets[i] = rov_decided(rov_meets[i]);
      rov_take_kills();
      rov_take_report();
      for (int i = rov_meets.size() - 1; i >= 0; i--) if (rov_meets[i].closed) rov_meets.delete(i);
    end
  end

  // SYND names the first machine check of the segment, and overflow is set by a later one.
  task automatic rov_judge();
    logic [31:0] synd;
    logic [31:0] count;
    logic err;
    int seen;
    bit match;
    bit later;
    run(6);
    seen = rov_segment.size();
    u_apb.read(12'h040, synd, err);
    u_apb.read(12'h05C, count, err);
    env.check(count >= 32'(seen) && count <= 32'(rov_segment.size()),
              $sformatf("CNT_MCHECK %0d, %0d machine checks seen", count, rov_segment.size()));
    if (seen == 0 || !rov_segment[0].owed) return;
    match = 1'b0;
    later = 1'b0;
    foreach (rov_segment[i]) begin
      if (rov_segment[i].at != rov_segment[0].at) later = 1'b1;
      else if (synd[14] == rov_segment[i].tid[0] && synd[13:6] == rov_segment[i].rob) match = 1'b1;
    end
    env.check(synd[0] && synd[16] && synd[15] && synd[5:2] == ES_ORDER_NR && match &&
              (synd[1] == later || rov_segment.size() > seen),
              $sformatf("SYND %h after the machine check of thread %0d in cycle %0d, expected ES_ORDER_NR of rob %h%s",
                        synd, rov_segment[0].tid, rov_segment[0].at, rov_segment[0].rob,
                        later ? " with overflow" : ""));
  endtask

  task automatic rov_restart(int weight);
    wb_prog_gen gen;
    clear_programs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      gen.ordv_mmio_w = weight;
      gen.ordv_plain_pct = 25;
      gen.ordv_inner_pct = 30;
      gen.gen_mixed(1500, mix_weights(1'b1, 1'b1), 10, 8, 1, 1, FP_EN ? 6 : 0);
      env.fe_enable[t] = 1'b1;
    end
    reset_dut(8);
  endtask

  // A thread ends in its machine check, and the test resets both with new programs. The last
  // segment has none of the shapes, so that no thread is check-stopped when the memories are
  // compared.
  task automatic test_rand_ordv_nr();
    int resets;
    err_setup();
    for (int t = 0; t < NUM_THREADS; t++) begin
      env.fe_bubble_pct[t] = 20;
      errs.mcheck_ok[t] = 1'b1;
    end
    env.fe_taken_pct = 40;
    env.cmpl_jitter_pct = 20;
    env.div_min = 4;
    env.div_max = 30;
    env.mem.miss_pct = 15;
    env.mem.bank_pct = 6;
    env.mem.mmio_bank_pct = 10;
    env.mem.fill_min = 4;
    env.mem.fill_max = 24;
    mem_plusargs();
    rov_restart(ROV_WEIGHT);
    rov_watch = 1'b1;
    resets = 0;

    for (int c = 0; c < ROV_CYCLES && !hang_reported; c++) begin
      run(1);
      if (errs.ckstop.or() == 1'b0) continue;
      rov_judge();
      resets++;
      rov_restart(ROV_WEIGHT);
    end
    if (errs.ckstop.or()) rov_judge();
    rov_restart(0);
    run(ROV_TAIL);
    rov_watch = 1'b0;

    mem_report();
    $display("MEASURE ordv nr: violation reports %0d, MMIO performs %0d, machine checks %0d, resets %0d",
             rov_reports, rov_performs, rov_mchecks, resets);
    $display("MEASURE ordv nr: machine checks owed by a packet that left before the report %0d, in its cycle %0d, one cycle after %0d, of them with the access performed before the report %0d",
             rov_mcheck_by[0], rov_mcheck_by[1], rov_mcheck_by[2], rov_mcheck_performed);
    $display("MEASURE ordv nr: ordering kills in instructions without an MMIO load %0d, before the first MMIO report %0d, after it with no packet left %0d (a packet two cycles after the report %0d), behind a performed access %0d",
             rov_kill_plain, rov_kill_first, rov_kill_marked, rov_kill_late, rov_kill_after);
    $display("MEASURE ordv nr: a packet that may count as left, then an ordering kill %0d, a machine check %0d; reports taken over by another kill or a check-stop %0d",
             rov_either[0], rov_either[1], rov_overtaken);
    env.check(rov_mcheck_by.sum() >= ROV_MIN,
              $sformatf("only %0d machine checks owed by violations", rov_mcheck_by.sum()));
    env.check(rov_kill_first + rov_kill_marked >= ROV_MIN,
              $sformatf("only %0d ordering kills in instructions that hold an MMIO load",
                        rov_kill_first + rov_kill_marked));
    env.check(rov_kill_plain >= ROV_MIN,
              $sformatf("only %0d ordering kills in instructions without an MMIO load",
                        rov_kill_plain));
    for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 2000);
    mem_final_check();
  endtask
