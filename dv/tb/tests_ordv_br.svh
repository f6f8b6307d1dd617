  // mispredict at the kill point of an ordering-violation recovery

  localparam int ORDV_BR_LOADS = 40;
  localparam int ORDV_BR_FILL = 30;
  localparam int ORDV_BR_HOLD_FILL = 400;
  localparam int ORDV_BR_LATE = 100;
  localparam int ORDV_BR_BEFORE = 3;
  localparam int ORDV_BR_AFTER = 1;
  localparam int ORDV_BR_TRIES = 3;
  localparam int ORDV_BR_WAIT = 2000;
  localparam logic [XLEN-1:0] ORDV_BR_STORE_ADDR = 64'h800;
  localparam logic [XLEN-1:0] ORDV_BR_MISS_ADDR = 64'h900;
  localparam logic [XLEN-1:0] ORDV_BR_OTHER_ADDR = 64'ha00;
  localparam logic [XLEN-1:0] ORDV_BR_HOLD_ADDR = 64'hb00;
  localparam logic [XLEN-1:0] ORDV_BR_PATH_ADDR = 64'h1000;

  typedef struct {
    longint cycle;
    kill_t kill;
  } ordv_br_kill_t;

  bit ordv_br_watch;
  longint ordv_br_cycle;
  vaddr_t ordv_br_pc;
  vaddr_t ordv_br_path;
  seq_t ordv_br_seq;
  longint ordv_br_issue;
  longint ordv_br_resolve;
  longint ordv_br_report;
  seq_t ordv_br_report_seq;
  longint ordv_br_take;
  longint ordv_br_resume;
  int ordv_br_branches;
  logic ordv_br_port_valid;
  iss_pkt_t ordv_br_port_pkt;
  int ordv_br_older;
  ordv_br_kill_t ordv_br_kills[$];
  int ordv_br_path_retired;
  vaddr_t ordv_br_path_first;

  // thread 0 events, counted in cycles from the end of reset
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ordv_br_cycle = 0;
      ordv_br_issue = -1;
      ordv_br_resolve = -1;
      ordv_br_report = -1;
      ordv_br_take = -1;
      ordv_br_resume = -1;
      ordv_br_branches = 0;
      ordv_br_port_valid = 1'b0;
      ordv_br_older = -1;
      ordv_br_kills.delete();
      ordv_br_path_retired = 0;
    end else if (ordv_br_watch) begin
      automatic logic taken_resolution;
      ordv_br_cycle++;

      // a resolution of the packet cancelled in this cycle is dropped
      taken_resolution = i_br_valid && i_cmpl_valid[P_ALUBR] && i_br.tid == '0 &&
          !(o_iss_cancel[P_ALUBR] && ordv_br_port_valid && ordv_br_port_pkt.tid == i_br.tid &&
            ordv_br_port_pkt.seq == i_br.seq);
      ordv_br_port_valid = o_iss_valid[P_ALUBR];
      ordv_br_port_pkt = o_iss_pkt[P_ALUBR];

      if (o_iss_valid[P_ALUBR] && o_iss_pkt[P_ALUBR].tid == '0 &&
          o_iss_pkt[P_ALUBR].pc == ordv_br_pc) begin
        ordv_br_issue = ordv_br_cycle;
        ordv_br_seq = o_iss_pkt[P_ALUBR].seq;
      end
      if (taken_resolution && ordv_br_issue >= 0 && i_br.seq == ordv_br_seq && i_br.mispredict &&
          ordv_br_resolve < 0)
        ordv_br_resolve = ordv_br_cycle;
      if (i_lsu_ordv_valid && i_lsu_ordv.tid == '0 && ordv_br_report < 0) begin
        ordv_br_report = ordv_br_cycle;
        ordv_br_report_seq = i_lsu_ordv.seq;
      end

      // branches renamed and not yet resolved
      if (taken_resolution) ordv_br_branches--;
      for (int l = 0; l < RENAME_W; l++)
        if (o_dec_ready[0][l] && i_dec_valid[0][l] && i_dec_uop[0][l].cls == CL_BR) begin
          if (i_dec_uop[0][l].pc == ordv_br_pc && ordv_br_older < 0)
            ordv_br_older = ordv_br_branches;
          ordv_br_branches++;
        end

      // first renames after the first kill and after the mispredict's kill
      if ((o_dec_ready[0] & i_dec_valid[0]) != '0) begin
        if (ordv_br_kills.size() > 0 && ordv_br_take < 0) ordv_br_take = ordv_br_cycle;
        if (ordv_br_kills.size() > 0 && ordv_br_kills[$].kill.reason == KR_MISPREDICT &&
            ordv_br_resume < 0)
          ordv_br_resume = ordv_br_cycle;
      end
      if (o_kill[0].valid) ordv_br_kills.push_back('{cycle: ordv_br_cycle, kill: o_kill[0]});

      if (o_rt_valid != '0 && o_rt_tid == '0)
        for (int l = 0; l < RETIRE_W; l++)
          if (o_rt_valid[l] && o_rt_lane[l].pc >= ordv_br_path &&
              o_rt_lane[l].pc < ordv_br_path + vaddr_t'(4 * ORDV_BR_LOADS)) begin
            if (ordv_br_path_retired == 0) ordv_br_path_first = o_rt_lane[l].pc;
            ordv_br_path_retired++;
          end
    end
  end

  // The row is a missing load, a store of its value, a load and a branch fetched taken
  // that falls through. The taken path starts with a load of the store's doubleword, so
  // the violation names the micro-op after the branch. The branch waits only on the
  // divide, whose latency places its resolution. With hold set, older branches waiting
  // on a long miss take every checkpoint.
  task automatic ordv_br_program(bit hold);
    wb_prog_gen gen;
    int branch;
    clear_programs();
    gen = new(env.prog[0]);
    gen.li(1, int'(ORDV_BR_STORE_ADDR));
    gen.li(4, int'(ORDV_BR_STORE_ADDR));
    gen.li(6, int'(ORDV_BR_MISS_ADDR));
    gen.li(10, 100000);
    gen.li(11, 7);
    gen.div(12, 10, 11);
    if (hold) begin
      gen.ld(13, 0, int'(ORDV_BR_HOLD_ADDR));
      for (int k = 0; k < NUM_CKPT; k++) gen.br(OP_BNE, 13, 13, 1, HINT_NOT_TAKEN);
    end else gen.br(OP_BNE, 0, 0, 1, HINT_NOT_TAKEN);

    gen.ld(5, 6, 0);
    gen.st(1, 5, 0);
    gen.ld(9, 0, int'(ORDV_BR_OTHER_ADDR));
    branch = gen.here();
    ordv_br_pc = env.prog[0].base + vaddr_t'(4 * branch);
    gen.br(OP_BEQ, 12, 0, 1, HINT_TAKEN);

    gen.alu(OP_ADD, 7, 5, 9);
    gen.alu(OP_XOR, 8, 7, 12);
    gen_epilogue(gen);

    gen.patch_branch(branch, gen.here());
    ordv_br_path = env.prog[0].base + vaddr_t'(4 * gen.here());
    gen.ld(3, 4, 0);
    for (int i = 1; i < ORDV_BR_LOADS; i++)
      gen.ld(16 + i % 8, 0, int'(ORDV_BR_PATH_ADDR) + 8 * i);
    gen.halt();

    for (int t = 1; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
    env.fe_bubble_pct[0] = 0;
    env.mem.miss_pct = 0;
    env.mem.bank_pct = 0;
  endtask

  task automatic ordv_br_run(bit hold, int latency);
    env.div_min = latency;
    env.div_max = latency;
    env.mem.addr_fill.delete();
    env.mem.addr_fill[{1'b0, ORDV_BR_MISS_ADDR}] = ORDV_BR_FILL;
    if (hold) env.mem.addr_fill[{1'b0, ORDV_BR_HOLD_ADDR}] = ORDV_BR_HOLD_FILL;
    env.n_printed = 0;
    ordv_br_watch = 1'b1;
    reset_dut(8);
    hang_reported = 1'b0;
    for (int i = 0; i < ORDV_BR_WAIT && !hang_reported && !env.lost_sync[0] &&
         !env.refm[0].halted(); i++)
      run(1);
    run(20);
    ordv_br_watch = 1'b0;
  endtask

  function automatic string ordv_br_offset(longint cycle, longint kill);
    if (cycle < kill) return $sformatf("%0d", cycle - kill);
    return $sformatf("+%0d", cycle - kill);
  endfunction

  function automatic string ordv_br_kill_str(ordv_br_kill_t k, longint kill);
    return $sformatf("kill %s seq %0d reason %0d refetch %0d pc %h", ordv_br_offset(k.cycle, kill),
                     k.kill.seq, k.kill.reason, k.kill.refetch, k.kill.pc);
  endfunction

  // The mispredict is older than the load, so it wins against the violation in every
  // cycle. The violation kills only when its kill comes before the mispredict's.
  task automatic ordv_br_judge(string name, bit hold, output bit shaped, output bit ok);
    ordv_br_kill_t expected[$];
    ordv_br_kill_t k;
    longint kill;
    seq_t kill_seq;
    int fails;
    string seen;
    string tag;
    fails = env.n_fail;
    shaped = 1'b0;
    ok = 1'b0;
    kill = ordv_br_report + 2;
    tag = $sformatf("%s, resolution at kill %s", name, ordv_br_offset(ordv_br_resolve, kill));

    // the case itself
    env.check(ordv_br_issue >= 0 && ordv_br_resolve >= 0,
              $sformatf("%s: the branch at pc %h issued in cycle %0d and resolved in cycle %0d",
                        name, ordv_br_pc, ordv_br_issue, ordv_br_resolve));
    if (ordv_br_issue < 0 || ordv_br_resolve < 0) return;
    env.check(ordv_br_seq[LANE_W-1:0] == LANE_W'(RENAME_W - 1),
              $sformatf("%s: the branch is seq %0d, not in the last lane of its row", name,
                        ordv_br_seq));
    env.check(ordv_br_report >= 0 && ordv_br_report_seq == ordv_br_seq + 1'b1,
              $sformatf("%s: ordering violation in cycle %0d names seq %0d, expected seq %0d after the branch",
                        name, ordv_br_report, ordv_br_report_seq, ordv_br_seq + 1'b1));
    if (hold)
      env.check(ordv_br_older >= NUM_CKPT,
                $sformatf("%s: %0d older branches unresolved at its rename, %0d checkpoints", name,
                          ordv_br_older, NUM_CKPT));
    else
      env.check(ordv_br_older >= 0 && ordv_br_older < NUM_CKPT,
                $sformatf("%s: %0d older branches unresolved at its rename, %0d checkpoints", name,
                          ordv_br_older, NUM_CKPT));
    if (env.n_fail != fails) return;
    shaped = 1'b1;

    kill_seq = ordv_br_seq + 1'b1;
    if (kill < ordv_br_resolve + 1) begin
      k.cycle = kill;
      k.kill = '{valid: 1'b1, seq: kill_seq, reason: KR_ORDER, refetch: 1'b1, pc: ordv_br_path};
      expected.push_back(k);
    end
    k.cycle = ordv_br_resolve + 1;
    k.kill = '{valid: 1'b1, seq: kill_seq, reason: KR_MISPREDICT, refetch: 1'b1, pc: ordv_br_pc + 39'd4};
    expected.push_back(k);

    seen = "none";
    foreach (ordv_br_kills[i]) begin
      if (i == 0) seen = ordv_br_kill_str(ordv_br_kills[i], kill);
      else seen = {seen, ", ", ordv_br_kill_str(ordv_br_kills[i], kill)};
    end
    for (int i = 0; i < expected.size() || i < ordv_br_kills.size(); i++) begin
      if (i >= expected.size()) begin
        env.fail($sformatf("%s: unexpected %s (kills %s)", tag,
                           ordv_br_kill_str(ordv_br_kills[i], kill), seen));
        break;
      end
      if (i >= ordv_br_kills.size() || ordv_br_kills[i].cycle != expected[i].cycle ||
          ordv_br_kills[i].kill != expected[i].kill) begin
        env.fail($sformatf("%s: expected %s, seen kills %s", tag,
                           ordv_br_kill_str(expected[i], kill), seen));
        break;
      end
      env.pass();
    end

    env.check(ordv_br_path_retired == 0,
              $sformatf("%s: %0d micro-ops of the taken path retired, the first at pc %h", tag,
                        ordv_br_path_retired, ordv_br_path_first));
    env.check(!env.lost_sync[0] && env.refm[0].halted(),
              $sformatf("%s: thread 0 did not retire the fall-through path to its end (pc %h, %0d retired)",
                        tag, env.refm[0].pc, env.refm[0].retired));
    ok = env.n_fail == fails;
    if (ok) seen = {seen, ", ok"};
    else seen = {seen, ", FAILED"};
    $display("ORDV_BR %s: ordering kill %0d cycles after reset, %s", tag, kill, seen);
  endtask

  task automatic ordv_br_case(bit hold);
    string name;
    string failed;
    longint kill;
    longint walk_end;
    longint late;
    longint target;
    int latency;
    int passed;
    bit shaped;
    bit ok;
    if (hold) name = "branch without a checkpoint";
    else name = "branch with a checkpoint";
    ordv_br_program(hold);

    // a resolution long after the walk gives the report, the kill and the end of the walk
    ordv_br_run(hold, ORDV_BR_LATE);
    ordv_br_judge(name, hold, shaped, ok);
    if (!shaped) return;
    kill = ordv_br_report + 2;
    walk_end = ordv_br_take;
    late = ordv_br_resolve;
    env.check(walk_end > kill && late > walk_end + longint'(ORDV_BR_AFTER),
              $sformatf("%s: rename resumed %0d cycles after the ordering kill, resolution %0d cycles after it",
                        name, walk_end - kill, late - kill));
    if (walk_end <= kill || late <= walk_end + longint'(ORDV_BR_AFTER)) return;
    $display("ORDV_BR %s: ordering violation reported %0d cycles after reset, rename resumes %0d cycles after its kill, and %0d cycles after a later mispredict",
             name, ordv_br_report, walk_end - kill, ordv_br_resume - late);

    // each resolution from reset
    passed = 0;
    failed = "";
    for (int offset = -ORDV_BR_BEFORE; offset <= int'(walk_end - kill) + ORDV_BR_AFTER; offset++) begin
      // ALU/BR selects nothing in the cycle after the report, whose lookup takes the
      // PC read port, so no branch resolves at kill +2
      if (offset == 2) continue;

      target = kill + longint'(offset);
      latency = ORDV_BR_LATE + int'(target - late);
      for (int i = 0; i < ORDV_BR_TRIES; i++) begin
        ordv_br_run(hold, latency);
        if (ordv_br_resolve < 0 || ordv_br_resolve == target) break;
        latency += int'(target - ordv_br_resolve);
      end
      env.check(ordv_br_resolve == target,
                $sformatf("%s: no latency of the divide resolves the branch at kill %s", name,
                          ordv_br_offset(target, kill)));
      ordv_br_judge(name, hold, shaped, ok);
      if (ok) passed++;
      else failed = {failed, " ", ordv_br_offset(target, kill)};
    end
    if (failed == "") failed = " none";
    $display("ORDV_BR %s: resolutions from kill -%0d to kill +%0d, %0d correct, wrong at%s", name,
             ORDV_BR_BEFORE, walk_end - kill + longint'(ORDV_BR_AFTER), passed, failed);
  endtask

  task automatic test_ordv_mispredict();
    ordv_br_case(1'b0);
    ordv_br_case(1'b1);
  endtask
