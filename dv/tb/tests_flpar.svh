  // free-list queue pointers and counts under traffic

  // ownership as the free list acts on it, from a flip to the first machine-check kill.
  // The design's ownership view reads the pointers that a flip changes, so it is not the
  // judge here: the registers the pool holds are followed from the flip on, and every
  // register the free list records as allocated must come from them and every register
  // it takes back must lie outside them. A tag handed to a rename lane that the pool did
  // not hold names a micro-op that must never issue.
  bit                   fl_track;
  bit                   fl_own_check;
  logic [INT_PREGS-1:0] fl_pool;
  int                   fl_bad;
  string                fl_first;
  int                   fl_stale_tid[$];
  int                   fl_stale_seq[$];
  longint               fl_kill_cycle;

  function automatic void fl_note(string msg);
    if (fl_bad == 0) fl_first = msg;
    fl_bad++;
  endfunction

  always @(posedge i_clk) begin
    logic [INT_PREGS-1:0] recorded;
    logic [INT_PREGS-1:0] back;
    preg_t tag;
    int t;
    if (fl_track && i_rst_n) begin
      recorded = tb_top.u_dut.u_freelist.g_domain[0].u_domain.alloc_vec;
      back = tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.i_free
             | tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.i_release;
      if ((recorded & ~fl_pool) != '0)
        fl_note($sformatf("cycle %0d: allocation of registers the pool does not hold (%h)", cyc,
                          recorded & ~fl_pool));
      if ((back & fl_pool) != '0)
        fl_note($sformatf("cycle %0d: registers returned that the pool holds (%h)", cyc,
                          back & fl_pool));
      t = int'(tb_top.u_dut.u_freelist.i_alloc_tid);
      for (int l = 0; l < RENAME_W; l++) begin
        tag = tb_top.u_dut.u_freelist.g_domain[0].u_domain.o_tag[l];
        if (tb_top.u_dut.u_freelist.g_domain[0].u_domain.i_alloc[l] && !fl_pool[tag]) begin
          fl_stale_tid.push_back(t);
          fl_stale_seq.push_back(int'(tb_top.u_dut.u_rob.o_alloc_seq[t]) + l);
          $display("cycle %0d: lane %0d of thread %0d renamed with register %0d, which the pool does not hold",
                   cyc, l, t, tag);
        end
      end
      if (fl_own_check && !tb_top.u_dut.u_freelist.g_domain[0].u_domain.own_ok)
        fl_note($sformatf("cycle %0d: a register has %0d owners", cyc,
                          tb_top.u_dut.u_freelist.g_domain[0].u_domain.own_count[
                          tb_top.u_dut.u_freelist.g_domain[0].u_domain.own_bad]));
      fl_pool = (fl_pool & ~recorded) | back;
      for (int k = 0; k < NUM_THREADS; k++) begin
        if (o_kill[k].valid && o_kill[k].reason == KR_MCHECK) begin
          fl_track = 1'b0;
          fl_kill_cycle = cyc;
        end
      end
    end

    // a micro-op renamed with a register held elsewhere never issues
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (o_iss_valid[p]) begin
        foreach (fl_stale_tid[i]) begin
          if (o_iss_pkt[p].tid == tid_t'(fl_stale_tid[i]) && o_iss_pkt[p].seq == seq_t'(fl_stale_seq[i]))
            fl_note($sformatf("cycle %0d: thread %0d seq %0d issued on port %0d with a register held elsewhere",
                              cyc, fl_stale_tid[i], fl_stale_seq[i], p));
        end
      end
    end
  end

  // whether pointer k of the integer domain is read in this cycle in a way that shows its
  // flip: the refill queue allocating while it holds entries that are not live, the walk
  // pointer while a row is held, the others while the shadow queue holds rows
  function automatic bit fl_ptr_ready(int k);
    case (k)
      0, 1: return tb_top.u_dut.u_freelist.g_domain[0].u_domain.i_alloc != '0 &&
                   int'(tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.count_r) < FREE_QUEUE_DEPTH;
      6: return u_flip.fl_walk_used[0];
      default: return int'(u_flip.fl_shadow_count[0]) >= 8;
    endcase
  endfunction

  // one segment per bit of every protected pointer and count of the integer domain
  task automatic test_flip_fl_ptr();
    int fails_before;
    int asserts_before;
    int arch_fails;
    int segments;
    int id;
    bit flipped;
    longint flip_cycle;
    logic [31:0] synd;
    logic err;
    logic [7:0] index;
    err_src_e src;
    string first;
    segments = 0;
    for (int k = 0; k < u_flip.fl_num_ptrs(); k++) begin
      for (int b = 0; b < u_flip.fl_ptr_bits(k); b++) begin
        err_setup();
        for (int t = 0; t < NUM_THREADS; t++) begin
          errs.mcheck_ok[t] = 1'b1;
          env.fe_enable[t] = 1'b1;
          dense_program(t, 4000);
        end
        fl_stale_tid.delete();
        fl_stale_seq.delete();
        fl_bad = 0;
        fl_kill_cycle = -1;
        reset_dut(4);
        fails_before = env.n_fail;
        asserts_before = mon_assert_cycles;
        first = env.first_fail;
        run($urandom_range(100, 300));

        // the walk pointer is flipped while a rollback walks
        if (k == 6) begin
          id = errs.arm_late(0, HARDEN_DELAY - 1);
          wait_sent(id, 200);
        end
        flipped = 1'b0;
        for (int i = 0; i < 400 && !flipped; i++) begin
          @(negedge i_clk);
          if (fl_ptr_ready(k)) begin
            env.check(mon_assert_cycles == asserts_before,
                      $sformatf("%s bit %0d: design assertions before the flip", u_flip.fl_ptr_name(k), b));
            fl_pool = tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.own_free;
            fl_own_check = (NUM_THREADS > 1) && k >= 2;
            fl_track = 1'b1;
            flip_cycle = cyc;
            u_flip.flip_fl_ptr(DOM_INT, k, b);
            flipped = 1'b1;
          end
        end
        env.check(flipped, $sformatf("%s bit %0d: no cycle to flip in", u_flip.fl_ptr_name(k), b));
        for (int i = 0; i < 400; i++) begin
          bit stopped;
          @(posedge i_clk);
          stopped = 1'b1;
          for (int t = 0; t < NUM_THREADS; t++) stopped &= errs.ckstop[t];
          if (stopped) break;
        end
        run(40);
        fl_track = 1'b0;
        segments++;
        $display("%s bit %0d: flipped in cycle %0d, machine-check kill in cycle %0d, %0d stale lanes",
                 u_flip.fl_ptr_name(k), b, flip_cycle, fl_kill_cycle, fl_stale_tid.size());
        env.check(fl_bad == 0, $sformatf("%s bit %0d: %0d ownership faults, first: %s",
                                         u_flip.fl_ptr_name(k), b, fl_bad, fl_first));
        env.check(fl_kill_cycle >= 0 && fl_kill_cycle <= flip_cycle + 3,
                  $sformatf("%s bit %0d: machine-check kill in cycle %0d after a flip in cycle %0d",
                            u_flip.fl_ptr_name(k), b, fl_kill_cycle, flip_cycle));
        for (int t = 0; t < NUM_THREADS; t++)
          env.check(errs.mchecks[t] == 1, $sformatf("%s bit %0d: %0d machine checks of thread %0d",
                                                    u_flip.fl_ptr_name(k), b, errs.mchecks[t], t));
        src = (k < 2) ? ES_FREE_LIST : ES_SHADOW;
        index = (k < 2) ? (8'h60 | 8'(k)) : 8'(SHADOW_DEPTH + k - 2);
        u_apb.read(12'h040, synd, err);
        env.check(!err && synd[0] && synd[5:2] == 4'(src) && synd[13:6] == index && !synd[15] &&
                  synd[16],
                  $sformatf("%s bit %0d: SYND %h, expected a machine check of source %0d index %h without a thread",
                            u_flip.fl_ptr_name(k), b, synd, src, index));

        // design assertions describe fault-free state, so from the flip on they are listed
        // and the outcome is judged at the ports; the reset lets the last of them be counted
        i_rst_n <= 1'b0;
        repeat (2) @(posedge i_clk);
        arch_fails = env.n_fail - fails_before - (mon_assert_cycles - asserts_before);
        if (mon_assert_cycles > asserts_before)
          $display("%s bit %0d: design assertions in %0d cycles after the flip",
                   u_flip.fl_ptr_name(k), b, mon_assert_cycles - asserts_before);
        env.n_fail = fails_before + arch_fails;
        if (arch_fails == 0) env.first_fail = first;
      end
    end
    $display("%0d segments", segments);
  endtask
