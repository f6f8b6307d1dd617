  // reorder-buffer status flips

  // a straight mixed program per thread, with stores, so entries wait with one half done
  task automatic robpar_programs(int n);
    wb_prog_gen gen;
    gen_weights_t w;
    w = err_weights();
    clear_programs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      gen = new(env.prog[t]);
      gen.mem_setup();
      gen.gen_mixed(n, w, 12, 12, 0, 0, 0, 1'b0);
      gen_epilogue(gen);
      env.fe_bubble_pct[t] = 5;
      env.fe_enable[t] = 1'b1;
    end
    env.cmpl_jitter_pct = 20;
  endtask

  // One status bit of an entry of thread 0 in the asked state, flipped under traffic of both
  // threads. A progress fault (halves, result-error mark, their parity) or a lost exception
  // record must end in a flush of thread 0's head and a correct finish. A result-error mark
  // set on a done entry is a result error at the head, which the retry flushes instead. A presence fault
  // (live, walk or mmio mark, their parity) at the head is a machine check of thread 0 only.
  // A walk mark that appears behind the head is dropped, which is a corrected error. The
  // reference model checks every retired micro-op either way.
  task automatic robpar_segment(string field, string where, bit at_head, bit mcheck);
    bit flipped;
    int row;
    int lane;
    logic [31:0] synd;
    logic [31:0] ce;
    logic [31:0] mc;
    logic err;
    string tag;
    err_setup();
    errs.mcheck_ok[0] = mcheck;
    robpar_programs(500);
    reset_dut(8);
    run(100);
    u_flip.flip_rob_status(field, where, at_head, 600, flipped, row, lane);
    // a flipped walk mark shows the row lists a walk pending while rename allocates, until
    // the mark is dropped two edges later, so assertions are off for those edges
    if (field == "walk") begin
      $assertoff;
      repeat (3) @(negedge i_clk);
      $asserton;
    end
    tag = $sformatf("%s of a %s entry (row %0d lane %0d)", field, where, row, lane);
    env.check(flipped, $sformatf("%s: no entry to flip", tag));
    if (!flipped) return;
    run_until_done(10000);
    u_apb.read(12'h040, synd, err);
    u_apb.read(12'h050, ce, err);
    u_apb.read(12'h05C, mc, err);
    $display("%s flipped: SYND %h, CNT_CE %0d, CNT_MCHECK %0d, machine checks %0d, rebuild kills %0d, retry kills %0d",
             tag, synd, ce, mc, errs.mchecks[0], kills_of(0, KR_REBUILD), kills_of(0, KR_RETRY));
    expect_synd(ES_ROB, 0, 1'b1);
    env.check(synd[16] == mcheck, $sformatf("%s: SYND kind %0d, expected %0d", tag, synd[16],
                                             mcheck));
    env.check(errs.mchecks[0] == int'(mcheck), $sformatf("%s: %0d machine checks of thread 0",
                                                          tag, errs.mchecks[0]));
    env.check(ce == 32'd1, $sformatf("%s: CNT_CE %0d, expected 1", tag, ce));
    if (mcheck) begin
      env.check(errs.ckstop[0], $sformatf("%s: thread 0 not stopped", tag));
    end else begin
      // a result-error mark set on a done entry takes the retry of the result-error path
      env.check(kills_of(0, KR_REBUILD) + kills_of(0, KR_RETRY) >= 1,
                $sformatf("%s: thread 0 never flushed", tag));
      expect_done(0);
    end
    for (int t = 1; t < NUM_THREADS; t++) expect_done(t);
  endtask

  // a store half flipped to done on an entry whose other half is done, so the entry reads
  // done before it executed, and a half of an idle entry
  task automatic test_flip_rob_done();
    robpar_segment("sta", "half", 1'b0, 1'b0);
    robpar_segment("std", "half", 1'b0, 1'b0);
    robpar_segment("sta", "idle", 1'b1, 1'b0);
    robpar_segment("std", "idle", 1'b1, 1'b0);
  endtask

  // every other status field of an entry, and the exception record
  task automatic test_flip_rob_status();
    robpar_segment("res_err", "clean", 1'b1, 1'b0);
    robpar_segment("prog_par", "live", 1'b1, 1'b0);
    robpar_segment("live", "live", 1'b1, 1'b1);
    robpar_segment("live", "retired", 1'b1, 1'b1);
    robpar_segment("mmio", "clean", 1'b1, 1'b1);
    robpar_segment("pres_par", "live", 1'b1, 1'b1);
    robpar_segment("walk", "spare", 1'b0, 1'b0);
    robpar_segment("exc_hold", "", 1'b0, 1'b0);
  endtask
