  // valid, ready and age bits of integer scheduler entries

  localparam logic [11:0] REG_STARVE = 12'h020;

  localparam int IQP_READY_SET = 0;
  localparam int IQP_READY_CLEAR = 1;
  localparam int IQP_STATE_PAR = 2;
  localparam int IQP_VALID_CLEAR = 3;
  localparam int IQP_VALID_SET = 4;
  localparam int IQP_AGE_ORDER = 5;
  localparam int IQP_AGE_CYCLE = 6;
  localparam int IQP_MEM_READY_SET = 7;
  localparam int IQP_MEM_READY_CLEAR = 8;
  localparam int IQP_MEM_VALID_SET = 9;
  localparam int IQP_MEM_VALID_CLEAR = 10;

  function automatic string iqp_kind_name(int kind);
    case (kind)
      IQP_READY_SET: return "ready set";
      IQP_READY_CLEAR: return "ready cleared";
      IQP_STATE_PAR: return "state parity";
      IQP_VALID_CLEAR: return "valid cleared";
      IQP_VALID_SET: return "valid set";
      IQP_AGE_ORDER: return "age, order";
      IQP_AGE_CYCLE: return "age, cycle";
      IQP_MEM_READY_SET: return "memory ready set";
      IQP_MEM_READY_CLEAR: return "memory ready cleared";
      IQP_MEM_VALID_SET: return "memory valid set";
      default: return "memory valid cleared";
    endcase
  endfunction

  // issue cycles of the target and of the waiter whose age pair is flipped
  bit iqp_watch;
  int iqp_watch_seq[2];
  longint iqp_issue_at[2];

  always @(posedge i_clk) begin
    if (i_rst_n && iqp_watch) begin
      for (int p = P_ALU0; p <= P_ALUMD; p++) begin
        for (int k = 0; k < 2; k++) begin
          if (o_iss_valid[p] && o_iss_pkt[p].tid == '0 && o_iss_pkt[p].seq == seq_t'(iqp_watch_seq[k])
              && iqp_issue_at[k] < 0)
            iqp_issue_at[k] = cyc;
        end
      end
    end
  end

  // A free entry of either queue whose micro-op was written in this segment and has left
  // its packet stage, whose sources are both ready and which does not wait for the head, so
  // that a set valid bit makes it request at once. An entry not written since reset may hold
  // a class that no port takes.
  int iqp_free_for[2][IQ_INT_DEPTH];

  function automatic bit iqp_stale(output int q, output int e);
    iq_int_sched_t sch;
    for (int k = 0; k < 2; k++)
      for (int i = 0; i < IQ_INT_DEPTH; i++)
        iqp_free_for[k][i] = u_flip.iq_valid[k][i] ? 0 : iqp_free_for[k][i] + 1;
    for (q = 0; q < 2; q++) begin
      for (e = 0; e < IQ_INT_DEPTH; e++) begin
        sch = u_flip.iq_sched[q][e];
        if (iqp_free_for[q][e] < 4 || u_flip.iq_ready[q][e] != '1 || int'(sch.tid) >= NUM_THREADS
            || sch.at_head)
          continue;
        if (!m_live[sch.tid].exists(int'(sch.seq))) continue;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The same for the memory queue, whose state check needs no ready sources. With no
  // finished memory micro-op yet, an entry not written since reset is taken.
  function automatic bit iqp_mem_stale(bit any, output int e);
    tid_t t;
    seq_t sq;
    for (e = 0; e < IQ_MEM_DEPTH; e++) begin
      {t, sq} = u_flip.mem_held_id(e);
      if (u_flip.mem_valid(e) || int'(t) >= NUM_THREADS) continue;
      if (any) return 1'b1;
      if (!m_live[t].exists(int'(sq))) continue;
      if (m_live[t][int'(sq)].retired_at < 0 && m_live[t][int'(sq)].killed_at < 0) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Waiters on the target's first source in the target's queue, oldest first. They wake in
  // the target's cycle, so each one's age pair with the target decides their order.
  function automatic void iqp_waiters(int q, int target, ref int waiters[$]);
    iq_int_sched_t t_sch;
    iq_int_sched_t sch;
    waiters.delete();
    t_sch = u_flip.iq_sched[q][target];
    for (int e = 0; e < IQ_INT_DEPTH; e++) begin
      sch = u_flip.iq_sched[q][e];
      if (e == target || !u_flip.iq_valid[q][e] || u_flip.iq_ready[q][e][0]) continue;
      if (sch.tid != t_sch.tid || !sch.src_valid[0] || sch.src[0] != t_sch.src[0]) continue;
      if (seq_t'(t_sch.seq - sch.seq) > seq_t'(1 << (SEQ_W - 1))) continue;
      waiters.push_back(e);
    end
    waiters.sort() with (seq_t'(t_sch.seq - u_flip.iq_sched[q][item].seq));
    waiters.reverse();
  endfunction

  // One flip into the waiting target of iqf_program, or into a stale free entry, and its
  // checks. Returns 0 when the program did not give the placement the kind needs.
  task automatic iqp_segment(int kind, int scen, int pad, output bit placed);
    vaddr_t pc;
    int seq;
    int where;
    int count;
    int q;
    int e;
    int partner;
    int waiters[$];
    int violations;
    bit mem;
    bit payload;
    bit hung;
    bit want_error;
    bit want_hang;
    logic [31:0] synd;
    logic [31:0] ce;
    logic err;
    string tag;
    placed = 1'b0;
    mem = kind >= IQP_MEM_READY_SET;
    tag = $sformatf("%s, %s, pad %0d", iqp_kind_name(kind), iqf_scen_name(scen), pad);
    err_setup();
    hang_reported = 1'b0;
    env.n_printed = 0;
    iqf_program(mem ? IQF_MEM : IQF_INT, scen, pad, pc);
    reset_dut(8);
    u_apb.write(REG_HANG, 32'd400, 4'b0011, err);

    // Thread 1's independent micro-ops hold fewer scheduler entries than thread 0's waiting
    // chain, so thread select would rename thread 0 only when the starvation guard forces it,
    // and the chain would resolve before its consumers are written. A guard of one cycle
    // makes the threads take turns.
    if (NUM_THREADS > 1 && scen == IQF_BOTH && kind inside {IQP_AGE_ORDER, IQP_AGE_CYCLE})
      u_apb.write(REG_STARVE, 32'd1, 4'b0001, err);

    iqf_find(mem ? IQF_MEM : IQF_INT, pc, 400, seq, where);
    if (where < 0) begin
      env.fail($sformatf("%s: the target never reached its queue", tag));
      placed = 1'b1;
      return;
    end
    if (mem) begin
      q = 2;
      e = where;
    end else begin
      u_flip.flip_int_uop(0, seq, -1, count, q);
      e = u_flip.match_entry;
    end
    partner = -1;
    // Two ports take the ready entries two at a time, oldest first, so the reordered pair
    // issues in two cycles only with an even number of waiters ahead of the target. Thread 1
    // competes for the ports when it is busy, and then any number is taken.
    if (kind == IQP_AGE_ORDER || kind == IQP_AGE_CYCLE) begin
      iqp_waiters(q, e, waiters);
      if ((kind == IQP_AGE_CYCLE && waiters.size() < 2) ||
          (kind == IQP_AGE_ORDER && (waiters.size() < 1 ||
           (scen != IQF_BOTH && (waiters.size() < 2 || waiters.size() % 2 != 0))))) begin
        $display("%s: queue %0d, target entry %0d, waiters %p, not placed", tag, q, e, waiters);
        return;
      end
      partner = (kind == IQP_AGE_CYCLE) ? waiters[0] : waiters[$];
    end
    placed = 1'b1;

    iqf_tid = 0;
    iqf_seq = seq_t'(seq);
    iqf_rob = rob_idx_t'(u_flip.match_rob);
    iqf_rob_known = !mem;
    iqf_ports = mem ? '{P_MEM0, P_MEM1} : '{P_ALU0, P_ALUMD};
    iqf_kills = '{default: 0};
    iqf_issued = 0;
    iqf_window = -1;
    iqf_first_kill = -1;
    iqp_watch_seq = '{seq, (partner >= 0) ? int'(u_flip.iq_sched[q][partner].seq) : -1};
    iqp_issue_at = '{-1, -1};
    violations = u_issue_check.violations;

    // the stale entry is picked at the falling edge of its flip
    if (kind == IQP_VALID_SET) begin
      bit found;
      found = 1'b0;
      iqp_free_for = '{default: 0};
      for (int i = 0; i < 50 && !found; i++) begin
        @(negedge i_clk);
        found = iqp_stale(q, e);
      end
      if (!found) begin
        env.fail($sformatf("%s: no free entry held a finished micro-op with both sources ready",
                           tag));
        return;
      end
      iqf_tid = int'(u_flip.iq_sched[q][e].tid);
      iqf_seq = u_flip.iq_sched[q][e].seq;
      iqf_rob_known = 1'b0;
      $display("%s: stale entry %0d of queue %0d, t%0d seq %0d", tag, e, q, iqf_tid, iqf_seq);
    end else if (kind == IQP_MEM_VALID_SET) begin
      bit found;
      tid_t t;
      found = 1'b0;
      for (int i = 0; i < 50 && !found; i++) begin
        @(negedge i_clk);
        found = iqp_mem_stale(i == 49, e);
      end
      if (!found) begin
        env.fail($sformatf("%s: no free memory entry held a finished micro-op", tag));
        return;
      end
      {t, iqf_seq} = u_flip.mem_held_id(e);
      iqf_tid = int'(t);
      $display("%s: stale memory entry %0d, t%0d seq %0d", tag, e, iqf_tid, iqf_seq);
    end else begin
      @(negedge i_clk);
    end

    // Design assertions hold the fault-free age order, so they are off while the flipped
    // pair still orders two valid entries. The thread counts registered before a valid flip
    // disagree with the valid bits for one edge, so they are off for that edge too. The
    // scope of $assertoff is ignored by Verilator.
    if (kind inside {IQP_VALID_SET, IQP_VALID_CLEAR, IQP_MEM_VALID_SET, IQP_MEM_VALID_CLEAR})
      $assertoff;
    case (kind)
      IQP_READY_SET: u_flip.flip_iq_state(q, e, u_flip.IQ_READY, 0);
      IQP_READY_CLEAR: u_flip.flip_iq_state(q, e, u_flip.IQ_READY, 1);
      IQP_STATE_PAR: u_flip.flip_iq_state(q, e, u_flip.IQ_STATE_PAR, 0);
      IQP_VALID_CLEAR, IQP_VALID_SET: u_flip.flip_iq_state(q, e, u_flip.IQ_VALID, 0);
      IQP_MEM_READY_SET: u_flip.flip_mem_state(e, 3);
      IQP_MEM_READY_CLEAR: u_flip.flip_mem_state(e, 4);
      IQP_MEM_VALID_SET, IQP_MEM_VALID_CLEAR: u_flip.flip_mem_state(e, 5);
      default: begin
        $display("%s: queue %0d, target entry %0d, waiters %p, pair with entry %0d", tag, q, e,
                 waiters, partner);
        $assertoff;
        u_flip.flip_iq_age(q, e, partner);
      end
    endcase
    iqf_armed = kind != IQP_AGE_ORDER;
    iqp_watch = 1'b1;
    if (kind inside {IQP_VALID_SET, IQP_VALID_CLEAR, IQP_MEM_VALID_SET, IQP_MEM_VALID_CLEAR}) begin
      @(negedge i_clk);
      $asserton;
    end
    if (partner >= 0) begin
      for (int i = 0; i < 3000 && u_flip.iq_valid[q][e] && u_flip.iq_valid[q][partner]; i++)
        @(negedge i_clk);
      $asserton;
    end

    run_until_done(3000);
    iqf_armed = 1'b0;
    iqp_watch = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    u_apb.read(12'h040, synd, err);
    u_apb.read(12'h050, ce, err);
    payload = synd[0] && synd[5:2] == 4'(ES_IQ_PAYLOAD);
    hung = !synd[0] && kills_of(0, KR_REBUILD) > 0 && ce >= 32'd1 && ce <= 32'(NUM_THREADS);
    $display("%s: queue %0d entry %0d, SYND %h, CNT_CE %0d, kills %0d/%0d, window %0d at the first kill in cycle %0d, issued %0d, target and partner issued in %0d and %0d, source violations %0d",
             tag, q, e, synd, ce, iqf_kills[0], (NUM_THREADS > 1) ? iqf_kills[1] : 0,
             iqf_window, iqf_first_kill, iqf_issued, iqp_issue_at[0], iqp_issue_at[1],
             u_issue_check.violations - violations);

    // A cleared bit leaves an entry that never issues, which only the head-hang flush finds.
    // A set ready or valid bit, or a flipped parity bit, must be caught at issue. The memory
    // queue checks a valid entry's ready bits in every cycle, so it catches a cleared one too.
    want_error = kind inside {IQP_READY_SET, IQP_STATE_PAR, IQP_VALID_SET, IQP_MEM_READY_SET,
                              IQP_MEM_READY_CLEAR, IQP_MEM_VALID_SET};
    want_hang = kind inside {IQP_READY_CLEAR, IQP_VALID_CLEAR, IQP_AGE_CYCLE, IQP_MEM_VALID_CLEAR};
    if (want_error)
      env.check(payload && synd[15] == 1'b0,
                $sformatf("%s: SYND %h, CNT_CE %0d, expected the payload error without a thread",
                          tag, synd, ce));
    else if (want_hang)
      env.check(hung, $sformatf("%s: SYND %h, CNT_CE %0d, rebuild kills %0d, expected the head-hang flush",
                                tag, synd, ce, kills_of(0, KR_REBUILD)));
    else
      env.check(!synd[0] && ce == '0,
                $sformatf("%s: SYND %h, CNT_CE %0d, expected no error", tag, synd, ce));
    if (kind != IQP_AGE_ORDER)
      env.check(iqf_kills[0] > 0 || (kind inside {IQP_VALID_SET, IQP_MEM_VALID_SET} && iqf_kills[iqf_tid] > 0),
                $sformatf("%s: no kill after the flip", tag));
    env.check(iqf_issued == 0, $sformatf("%s: the flipped entry issued %0d times before its thread's recovery",
                                         tag, iqf_issued));
    if (NUM_THREADS > 1 && scen == IQF_BOTH && want_error)
      env.check(iqf_kills[1] > 0, $sformatf("%s: thread 1 was busy and did not roll back", tag));

    // the flipped pair must have changed the order the stimulus set up
    if (kind == IQP_AGE_ORDER && scen != IQF_BOTH)
      env.check(iqp_issue_at[0] >= 0 && iqp_issue_at[1] > iqp_issue_at[0],
                $sformatf("%s: target issued in %0d and its younger-by-flip partner in %0d",
                          tag, iqp_issue_at[0], iqp_issue_at[1]));
    else if (kind == IQP_AGE_ORDER)
      env.check(iqp_issue_at[0] >= 0 && iqp_issue_at[1] >= iqp_issue_at[0],
                $sformatf("%s: target issued in %0d and its younger-by-flip partner in %0d",
                          tag, iqp_issue_at[0], iqp_issue_at[1]));
    env.check(u_issue_check.violations == violations,
              $sformatf("%s: %0d issues on a source with no live producer", tag,
                        u_issue_check.violations - violations));
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  task automatic iqp_run(int kind);
    int last;
    bit placed;
    last = (NUM_THREADS > 1) ? IQF_BOTH : IQF_FULL;
    for (int scen = IQF_EMPTY; scen <= last; scen++) begin
      placed = 1'b0;
      // pad micro-ops on the chain's result add waiters that wake with the target
      for (int pad = (kind inside {IQP_AGE_ORDER, IQP_AGE_CYCLE}) ? 2 : 0; pad < 12 && !placed;
           pad++) begin
        iqp_segment(kind, scen, pad, placed);
        if (!(kind inside {IQP_AGE_ORDER, IQP_AGE_CYCLE})) break;
      end
      env.check(placed, $sformatf("%s, %s: no program put the waiters the flip needs beside the target",
                                  iqp_kind_name(kind), iqf_scen_name(scen)));
    end
  endtask

  task automatic test_flip_iq_ready();
    iqp_run(IQP_READY_SET);
    iqp_run(IQP_READY_CLEAR);
    iqp_run(IQP_STATE_PAR);
  endtask

  task automatic test_flip_iq_valid();
    iqp_run(IQP_VALID_SET);
    iqp_run(IQP_VALID_CLEAR);
  endtask

  task automatic test_flip_mem_state();
    iqp_run(IQP_MEM_READY_SET);
    iqp_run(IQP_MEM_READY_CLEAR);
    iqp_run(IQP_MEM_VALID_SET);
    iqp_run(IQP_MEM_VALID_CLEAR);
  endtask

  task automatic test_flip_iq_age();
    iqp_run(IQP_AGE_ORDER);
    iqp_run(IQP_AGE_CYCLE);
  endtask
