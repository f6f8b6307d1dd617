  // starvation guard with both threads forced

  int tie_wait[NUM_THREADS];
  int tie_takes[NUM_THREADS];
  int tie_last;
  int tie_kills;

  // The reorder-buffer caps are raised past the whole buffer, so that neither thread meets
  // its own cap even when it holds every row, and every cycle with a valid lane and no
  // take adds to the thread's wait. The ports are read at the negedge, where the decode
  // lanes and o_dec_ready of the cycle have settled.
  task automatic tie_step();
    @(negedge i_clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (o_kill[t].valid) tie_kills++;
      if ((o_dec_ready[t] & i_dec_valid[t]) != '0) begin
        tie_wait[t] = 0;
        tie_takes[t]++;
        tie_last = t;
      end else if (i_dec_valid[t][0]) tie_wait[t]++;
    end
  endtask

  function automatic int tie_taker();
    for (int t = 0; t < NUM_THREADS; t++)
      if ((o_dec_ready[t] & i_dec_valid[t]) != '0) return t;
    return -1;
  endfunction

  // Both threads wait behind a divide at their heads with the reorder buffer full. The
  // front end of one thread is paused while the other, given by last, takes the last rows,
  // and then the two waits are brought to last's wait minus lead = the other's wait.
  task automatic starve_tie_round(int last, int limit, int lead);
    logic err;
    logic [31:0] caps;
    int other;
    int first;
    int quiet;
    int gap;
    int taker;
    int wait_at_take[NUM_THREADS];
    other = 1 - last;
    first = (lead > 0) ? last : other;

    for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b1;
    reset_dut(8);
    caps = u_apb.cap_reset();
    caps[7:0] = 8'hff;
    for (int t = 0; t < NUM_THREADS; t++) begin
      u_apb.write(12'h010 + 12'(4 * t), caps, 4'b0011, err);
      env.check(!err, "CAP write raised PSLVERR");
    end
    u_apb.write(12'h020, 32'(limit), 4'b0001, err);
    env.check(!err, "STARVE write raised PSLVERR");
    for (int t = 0; t < NUM_THREADS; t++) begin
      tie_wait[t] = 0;
      tie_takes[t] = 0;
    end
    tie_last = -1;
    tie_kills = 0;

    // last alone takes the final rows
    for (int c = 0; c < 200 && (tie_takes[last] < 1 || tie_takes[other] < 1); c++) tie_step();
    env.fe_enable[other] = 1'b0;
    quiet = 0;
    for (int c = 0; c < 200 && quiet < 4; c++) begin
      tie_step();
      quiet = (i_dec_valid[last][0] && tie_taker() < 0) ? quiet + 1 : 0;
    end
    if (quiet < 4 || tie_last != last) begin
      env.fail($sformatf("STARVE %0d: reorder buffer not full with thread %0d renaming last (last take thread %0d)",
                         limit, last, tie_last));
      env.fe_enable[other] = 1'b1;
      return;
    end

    // pause one front end a cycle at a time until the waits meet
    for (int c = 0; c < 64; c++) begin
      gap = tie_wait[last] - tie_wait[other] - lead;
      env.fe_enable[last] = gap <= 0;
      env.fe_enable[other] = gap >= 0;
      if (gap == 0) break;
      tie_step();
    end
    env.fe_enable[last] = 1'b1;
    env.fe_enable[other] = 1'b1;
    while (tie_wait[last] < limit + 4 || tie_wait[other] < limit + 4) begin
      tie_step();
      if (tie_taker() >= 0 || tie_wait[last] - tie_wait[other] != lead) break;
    end
    if (tie_taker() >= 0 || tie_wait[last] - tie_wait[other] != lead) begin
      env.fail($sformatf("STARVE %0d: waits %0d (thread %0d) and %0d could not be held at a difference of %0d with no take",
                         limit, tie_wait[last], last, tie_wait[other], lead));
      return;
    end

    // both forced, the first two takes
    for (int c = 0; c < 400 && tie_taker() < 0; c++) begin
      for (int t = 0; t < NUM_THREADS; t++) wait_at_take[t] = tie_wait[t];
      tie_step();
    end
    taker = tie_taker();
    if (env.verbose)
      env.note($sformatf("starve_tie: thread %0d renamed first, waits %0d (thread %0d) and %0d",
                         taker, wait_at_take[last], last, wait_at_take[other]));
    env.check(taker == first,
              $sformatf("STARVE %0d: thread %0d renamed first after waits of %0d (thread %0d, renamed last) and %0d, expected thread %0d",
                        limit, taker, wait_at_take[last], last, wait_at_take[other], first));
    env.check(wait_at_take[last] - wait_at_take[other] == lead && wait_at_take[last] >= limit &&
              wait_at_take[other] >= limit,
              $sformatf("STARVE %0d: waits %0d (thread %0d) and %0d at the first take, not both forced at a difference of %0d",
                        limit, wait_at_take[last], last, wait_at_take[other], lead));
    if (taker < 0) return;
    for (int c = 0; c < 200; c++) begin
      tie_step();
      if (tie_taker() >= 0) break;
    end
    env.check(tie_taker() == 1 - taker,
              $sformatf("STARVE %0d: after thread %0d renamed, the next take was thread %0d, expected the other forced thread",
                        limit, taker, tie_taker()));
    env.check(tie_kills == 0, $sformatf("STARVE %0d: %0d kills in a round without branches", limit,
                                        tie_kills));
    run(20);
  endtask

  // equal waits go to the thread that did not rename last, a longer wait goes first
  task automatic test_starve_tie();
    wb_prog_gen gen;
    if (NUM_THREADS < 2) begin
      env.note("starve_tie needs two threads, nothing to check in this build");
      env.pass();
      return;
    end
    clear_programs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.li(10, 100000 + t);
      gen.li(11, 7);
      gen.div(12, 10, 11);
      for (int i = 0; i < 4 * ROB_ROWS; i++) gen.nop();
      gen.jump_to(0);
      env.fe_bubble_pct[t] = 0;
    end
    env.div_min = 220;
    env.div_max = 230;
    starve_tie_round(1, 16, 0);
    starve_tie_round(0, 16, 0);
    starve_tie_round(1, 40, 0);
    starve_tie_round(0, 40, 0);
    starve_tie_round(1, 24, 2);
    starve_tie_round(0, 24, 2);
    for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b1;
  endtask
