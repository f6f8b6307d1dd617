  // valid, ready and issued bits of FP scheduler entries

  localparam int FPQ_READY_SET = 0;
  localparam int FPQ_READY_CLEAR = 1;
  localparam int FPQ_STATE_PAR = 2;
  localparam int FPQ_VALID_SET = 3;
  localparam int FPQ_VALID_CLEAR = 4;
  localparam int FPQ_ISSUED_SET = 5;

  function automatic string fpq_kind_name(int kind);
    case (kind)
      FPQ_READY_SET: return "FP ready set";
      FPQ_READY_CLEAR: return "FP ready cleared";
      FPQ_STATE_PAR: return "FP state parity";
      FPQ_VALID_SET: return "FP valid set";
      FPQ_VALID_CLEAR: return "FP valid cleared";
      default: return "FP issued set";
    endcase
  endfunction

  // A free FP entry whose micro-op left it at least four cycles ago and was not killed, with
  // every source ready and no wait for the head, so that a set valid bit makes it request at
  // once. A sequence number is handed out again only after a kill, so until the first
  // recovery kill no new packet can carry the stale micro-op's number.
  int fpq_free_for[IQ_FP_DEPTH];

  function automatic bit fpq_stale(output int e);
    tid_t t;
    seq_t sq;
    for (int i = 0; i < IQ_FP_DEPTH; i++)
      fpq_free_for[i] = u_flip.fp_valid[i] ? 0 : fpq_free_for[i] + 1;
    for (e = 0; e < IQ_FP_DEPTH; e++) begin
      {t, sq} = u_flip.fp_id[e];
      if (fpq_free_for[e] < 4 || u_flip.fp_ready[e] != '1 || u_flip.fp_at_head[e]
          || int'(t) >= NUM_THREADS)
        continue;
      if (!m_live[t].exists(int'(sq)) || m_live[t][int'(sq)].killed_at >= 0) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // the first used source of the target whose ready bit is as asked, or -1
  function automatic int fpq_source(int e, bit ready);
    for (int s = 0; s < NUM_SRC; s++)
      if (u_flip.fp_src_valid[e][s] && u_flip.fp_ready[e][s] == ready) return s;
    return -1;
  endfunction

  // One flip into the waiting target of iqf_program, or into a stale free entry, and its
  // checks. Returns 0 when the target did not give the placement the kind needs.
  task automatic fpq_segment(int kind, int scen, output bit placed);
    vaddr_t pc;
    int seq;
    int where;
    int e;
    int src;
    int violations;
    bit payload;
    bit hung;
    bit want_error;
    logic [31:0] synd;
    logic [31:0] ce;
    logic err;
    string tag;
    placed = 1'b0;
    tag = $sformatf("%s, %s", fpq_kind_name(kind), iqf_scen_name(scen));
    err_setup();
    hang_reported = 1'b0;
    env.n_printed = 0;
    iqf_program(IQF_FP, scen, 0, pc);
    reset_dut(8);
    u_apb.write(REG_HANG, 32'd400, 4'b0011, err);
    iqf_find(IQF_FP, pc, 400, seq, where);
    if (where < 0) begin
      env.fail($sformatf("%s: the target never reached its queue", tag));
      placed = 1'b1;
      return;
    end
    e = where;
    iqf_tid = 0;
    iqf_seq = seq_t'(seq);
    iqf_rob = u_flip.fp_rob[e];
    iqf_rob_known = 1'b1;
    iqf_ports = '{P_FP0, P_FP1};
    iqf_kills = '{default: 0};
    iqf_issued = 0;
    iqf_window = -1;
    iqf_first_kill = -1;
    violations = u_issue_check.violations;

    // the source and the stale entry are picked at the falling edge of the flip
    src = 0;
    if (kind == FPQ_VALID_SET) begin
      bit found;
      tid_t t;
      found = 1'b0;
      fpq_free_for = '{default: 0};
      for (int i = 0; i < 50 && !found; i++) begin
        @(negedge i_clk);
        found = fpq_stale(e);
      end
      if (!found) begin
        env.fail($sformatf("%s: no free entry held a finished micro-op with its sources ready",
                           tag));
        placed = 1'b1;
        return;
      end
      {t, iqf_seq} = u_flip.fp_id[e];
      iqf_tid = int'(t);
      iqf_rob_known = 1'b0;
      $display("%s: stale entry %0d, t%0d seq %0d", tag, e, iqf_tid, iqf_seq);
    end else begin
      @(negedge i_clk);
      if (kind inside {FPQ_READY_SET, FPQ_READY_CLEAR}) begin
        src = fpq_source(e, kind == FPQ_READY_CLEAR);
        if (src < 0) return;
      end
      if (u_flip.fp_valid[e] != 1'b1 || u_flip.fp_issued[e]) return;
    end
    placed = 1'b1;

    // The thread counts registered before a valid flip disagree with the valid bits for one
    // edge, so assertions are off for that edge. Verilator ignores the scope of $assertoff.
    if (kind inside {FPQ_VALID_SET, FPQ_VALID_CLEAR}) $assertoff;
    case (kind)
      FPQ_READY_SET, FPQ_READY_CLEAR: u_flip.flip_fp_state(e, u_flip.FP_READY, src);
      FPQ_STATE_PAR: u_flip.flip_fp_state(e, u_flip.FP_STATE_PAR, 0);
      FPQ_ISSUED_SET: u_flip.flip_fp_state(e, u_flip.FP_ISSUED, 0);
      default: u_flip.flip_fp_state(e, u_flip.FP_VALID, 0);
    endcase
    iqf_armed = 1'b1;
    if (kind inside {FPQ_VALID_SET, FPQ_VALID_CLEAR}) begin
      @(negedge i_clk);
      $asserton;
    end

    run_until_done(3000);
    iqf_armed = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) expect_done(t);
    u_apb.read(12'h040, synd, err);
    u_apb.read(12'h050, ce, err);
    payload = synd[0] && synd[5:2] == 4'(ES_IQ_PAYLOAD);
    hung = !synd[0] && kills_of(0, KR_REBUILD) > 0 && ce >= 32'd1 && ce <= 32'(NUM_THREADS);
    $display("%s: entry %0d source %0d, SYND %h, CNT_CE %0d, kills %0d/%0d, window %0d at the first kill in cycle %0d, issued %0d, source violations %0d",
             tag, e, src, synd, ce, iqf_kills[0], (NUM_THREADS > 1) ? iqf_kills[1] : 0,
             iqf_window, iqf_first_kill, iqf_issued, u_issue_check.violations - violations);

    // A set ready or valid bit, or a flipped parity bit, must be caught at issue. A cleared
    // ready or valid bit, and an issued bit set in a waiting entry, which frees the entry
    // unissued, leave the head waiting until the head-hang flush.
    want_error = kind inside {FPQ_READY_SET, FPQ_STATE_PAR, FPQ_VALID_SET};
    if (want_error)
      env.check(payload && synd[15] == 1'b0,
                $sformatf("%s: SYND %h, CNT_CE %0d, expected the payload error without a thread",
                          tag, synd, ce));
    else
      env.check(hung, $sformatf("%s: SYND %h, CNT_CE %0d, rebuild kills %0d, expected the head-hang flush",
                                tag, synd, ce, kills_of(0, KR_REBUILD)));
    env.check(iqf_kills[iqf_tid] > 0, $sformatf("%s: no kill after the flip", tag));
    env.check(iqf_issued == 0, $sformatf("%s: the flipped entry issued %0d times before its thread's recovery",
                                         tag, iqf_issued));
    if (NUM_THREADS > 1 && scen == IQF_BOTH && want_error)
      env.check(iqf_kills[1] > 0, $sformatf("%s: thread 1 was busy and did not roll back", tag));
    env.check(u_issue_check.violations == violations,
              $sformatf("%s: %0d issues on a source with no live producer", tag,
                        u_issue_check.violations - violations));
    expect_cnt(12'h05C, "CNT_MCHECK", 0);
  endtask

  task automatic fpq_run(int kind);
    int last;
    bit placed;
    last = (NUM_THREADS > 1) ? IQF_BOTH : IQF_FULL;
    for (int scen = IQF_EMPTY; scen <= last; scen++) begin
      fpq_segment(kind, scen, placed);
      env.check(placed, $sformatf("%s, %s: the target had no source in the state the flip needs",
                                  fpq_kind_name(kind), iqf_scen_name(scen)));
    end
  endtask

  task automatic test_flip_fp_state();
    if (!FP_EN) begin
      env.fail("flip_fp_state needs the FP queue");
      return;
    end
    fpq_run(FPQ_READY_SET);
    fpq_run(FPQ_READY_CLEAR);
    fpq_run(FPQ_STATE_PAR);
    fpq_run(FPQ_VALID_SET);
    fpq_run(FPQ_VALID_CLEAR);
    if (LOAD_SPEC_EN) fpq_run(FPQ_ISSUED_SET);
  endtask
