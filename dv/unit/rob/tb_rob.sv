module tb_rob;
  import wb_pkg::*;

  localparam int MAX_ERRORS = 20;
  localparam int CNT_W = SEQ_W - LANE_W;
  localparam int WATCHDOG = 2 * ROB_ROWS + 16;
  localparam vaddr_t PC_BASE = 39'h00_1000_0ff0;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus
  ikill_t     [NUM_THREADS-1:0]                 kill;
  logic                                         alloc;
  tid_t                                         alloc_tid;
  logic                                         wr_valid;
  tid_t                                         wr_tid;
  rob_row_t                                     wr_row;
  logic       [   RENAME_W-1:0]                 wr_lane;
  logic       [   RENAME_W-1:0]                 wr_done;
  rob_wr_t    [   RENAME_W-1:0]                 wr;
  vaddr_t     [   RENAME_W-1:0]                 wr_pc;
  logic       [   RENAME_W-1:1][           1:0] wr_pc_step;
  logic       [      IMM_W-1:0]                 wr_tval;
  logic       [  NUM_PORTS-1:0]                 cmpl_valid;
  cmpl_t      [  NUM_PORTS-1:0]                 cmpl;
  logic                                         fill_valid;
  lsu_fill_t                                    fill;
  logic       [NUM_MEM_PORTS-1:0]               lsu_rpt_valid;
  lsu_rpt_t   [NUM_MEM_PORTS-1:0]               lsu_rpt;
  logic                                         retire_valid;
  tid_t                                         retire_tid;
  logic       [   RETIRE_W-1:0]                 retire_mask;
  rob_row_t                                     pc_rd_row;
  logic                                         alubr_rd_valid;
  rob_idx_t                                     alubr_rd_idx;
  logic                                         ordv_valid;
  tid_t                                         ordv_tid;
  rob_row_t                                     ordv_row;
  logic                                         walk_req;
  tid_t                                         walk_tid;
  logic       [NUM_THREADS-1:0]                 walk_drop;

  // responses
  rob_row_t                                     alloc_row;
  seq_t       [NUM_THREADS-1:0]                 alloc_seq;
  logic       [  ROB_CNT_W-1:0]                 free_rows;
  logic       [NUM_THREADS-1:0][ROB_CNT_W-1:0]  thread_rows;
  logic                                         alubr_live;
  logic       [NUM_THREADS-1:0]                 head_valid;
  rob_row_t   [NUM_THREADS-1:0]                 head_row;
  rob_rd_t    [NUM_THREADS-1:0][ RETIRE_W-1:0]  head;
  logic       [NUM_THREADS-1:0][ RETIRE_W-1:0]  head_live;
  logic       [NUM_THREADS-1:0][ RETIRE_W-1:0]  head_bad;
  logic       [NUM_THREADS-1:0][     XLEN-1:0]  tval;
  vaddr_t     [   RENAME_W-1:0]                 pc_rd;
  vaddr_t                                       alubr_pc;
  logic                                         alubr_busy;
  logic       [   RENAME_W-1:0]                 ordv_end;
  vaddr_t     [   RENAME_W-1:0]                 ordv_pc;
  logic                                         walk_valid;
  tid_t                                         walk_out_tid;
  seq_t                                         walk_seq;
  walk_lane_t [     WALK_W-1:0]                 walk_lane;
  logic       [NUM_THREADS-1:0]                 walk_pending;
  err_rpt_t                                     err;

  wb_rob dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_kill             (kill),
      .i_alloc            (alloc),
      .i_alloc_tid        (alloc_tid),
      .o_alloc_row        (alloc_row),
      .o_alloc_seq        (alloc_seq),
      .o_free_rows        (free_rows),
      .o_thread_rows      (thread_rows),
      .i_wr_valid         (wr_valid),
      .i_wr_tid           (wr_tid),
      .i_wr_row           (wr_row),
      .i_wr_lane          (wr_lane),
      .i_wr_done          (wr_done),
      .i_wr               (wr),
      .i_wr_pc            (wr_pc[0]),
      .i_wr_pc_step       (wr_pc_step),
      .i_wr_tval          (wr_tval),
      .i_cmpl_valid       (cmpl_valid),
      .i_cmpl             (cmpl),
      .o_alubr_live       (alubr_live),
      .i_fill_valid       (fill_valid),
      .i_fill             (fill),
      .i_lsu_rpt_valid    (lsu_rpt_valid),
      .i_lsu_rpt          (lsu_rpt),
      .o_head_valid       (head_valid),
      .o_head_row         (head_row),
      .o_head             (head),
      .o_head_live        (head_live),
      .o_head_bad         (head_bad),
      .o_tval             (tval),
      .i_retire_valid     (retire_valid),
      .i_retire_tid       (retire_tid),
      .i_retire_mask      (retire_mask),
      .i_pc_rd_row        (pc_rd_row),
      .o_pc_rd            (pc_rd),
      .i_alubr_pc_rd_valid(alubr_rd_valid),
      .i_alubr_pc_rd_idx  (alubr_rd_idx),
      .o_alubr_pc         (alubr_pc),
      .o_alubr_pc_busy    (alubr_busy),
      .i_ordv_valid       (ordv_valid),
      .i_ordv_tid         (ordv_tid),
      .i_ordv_row         (ordv_row),
      .o_ordv_end         (ordv_end),
      .o_ordv_pc          (ordv_pc),
      .i_walk_req         (walk_req),
      .i_walk_tid         (walk_tid),
      .o_walk_valid       (walk_valid),
      .o_walk_tid         (walk_out_tid),
      .o_walk_seq         (walk_seq),
      .o_walk_lane        (walk_lane),
      .o_walk_pending     (walk_pending),
      .i_walk_drop        (walk_drop),
      .o_err              (err)
  );

  // reference model, one entry per reorder-buffer slot
  typedef struct {
    bit      live;
    bit      marked;
    tid_t    tid;
    seq_t    seq;
    rob_wr_t uop;
    vaddr_t  pc;
    bit      done;
    bit      exc;
    cause_t  cause;
    logic [XLEN-1:0] tval;
    bit      res_err;
    bit      mmio;
  } entry_t;

  entry_t           model          [ROB_ROWS][RENAME_W];
  bit               model_owned    [ROB_ROWS];
  tid_t             model_row_tid  [ROB_ROWS];
  logic [CNT_W-1:0] model_row_cnt  [ROB_ROWS];
  logic [CNT_W-1:0] model_tail     [NUM_THREADS];
  int               model_retired  [NUM_THREADS];

  // a group in D1 is written in the next cycle
  bit               d1_valid;
  tid_t             d1_tid;
  rob_row_t         d1_row;
  seq_t             d1_seq;

  int               cycle;
  int               errors;
  int               test_errors;
  int               passed;
  int               failed;
  int               stall          [NUM_THREADS];
  int               walk_steps;
  int               walk_first;
  int               walk_last;

  // pc reads answered in the next cycle
  bit               pc_check_r;
  rob_row_t         pc_row_r;
  bit               alubr_check_r;
  rob_idx_t         alubr_idx_r;
  bit               ordv_check_r;
  bit               ordv_check_rr;
  rob_row_t         ordv_row_r;
  rob_row_t         ordv_row_rr;

  // knobs of the random traffic
  int               pct_alloc;
  int               pct_cmpl;
  int               pct_exc;
  bit               flip_active;
  int               pct_err;
  int               pct_flush;
  int               pct_walk;
  bit               auto_retire;
  bit               dec_exc;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  task automatic fail(string what);
    errors++;
    test_errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [CNT_W-1:0] cnt_of(seq_t seq);
    return seq[SEQ_W-1:LANE_W];
  endfunction

  function automatic int find_row(int t, logic [CNT_W-1:0] cnt);
    for (int r = 0; r < ROB_ROWS; r++) begin
      if (model_owned[r] && (model_row_tid[r] == tid_t'(t)) && (model_row_cnt[r] == cnt)) begin
        return r;
      end
    end
    return -1;
  endfunction

  // oldest live entry of a thread, as row and lane
  function automatic bit oldest(int t, output int row, output int lane);
    logic [CNT_W-1:0] best;
    bit found;
    found = 1'b0;
    row = -1;
    lane = -1;
    best = '0;
    for (int r = 0; r < ROB_ROWS; r++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        if (model[r][l].live && (model_row_tid[r] == tid_t'(t))) begin
          if (!found || seq_older(model[r][l].seq, {best, LANE_W'(lane)})) begin
            best = model_row_cnt[r];
            row = r;
            lane = l;
            found = 1'b1;
          end
        end
      end
    end
    return found;
  endfunction

  // a random live entry of a thread that starts an instruction, where a kill may begin
  function automatic bit inst_start(int t, output int row, output int lane);
    row = rand_range(0, ROB_ROWS - 1);
    lane = rand_range(0, RENAME_W - 1);
    return model[row][lane].live && (model_row_tid[row] == tid_t'(t))
        && ((lane == 0) || model[row][lane-1].uop.inst_end);
  endfunction

  // stimulus helpers
  task automatic clear_inputs();
    kill           = '0;
    alloc          = 1'b0;
    alloc_tid      = '0;
    wr_valid       = 1'b0;
    wr_tid         = '0;
    wr_row         = '0;
    wr_lane        = '0;
    wr_done        = '0;
    wr             = '0;
    wr_pc          = '0;
    wr_pc_step     = '0;
    wr_tval        = '0;
    cmpl_valid     = '0;
    cmpl           = '0;
    fill_valid     = 1'b0;
    fill           = '0;
    lsu_rpt_valid  = '0;
    lsu_rpt        = '0;
    retire_valid   = 1'b0;
    retire_tid     = '0;
    retire_mask    = '0;
    pc_rd_row      = '0;
    alubr_rd_valid = 1'b0;
    alubr_rd_idx   = '0;
    ordv_valid     = 1'b0;
    ordv_tid       = '0;
    ordv_row       = '0;
    walk_req       = 1'b0;
    walk_tid       = '0;
    walk_drop      = '0;
  endtask

  task automatic model_reset();
    for (int r = 0; r < ROB_ROWS; r++) begin
      model_owned[r] = 1'b0;
      model_row_tid[r] = '0;
      model_row_cnt[r] = '0;
      for (int l = 0; l < RENAME_W; l++) begin
        model[r][l] = '{default: '0};
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      model_tail[t] = '0;
      model_retired[t] = 0;
      stall[t] = 0;
    end
    d1_valid = 1'b0;
    pc_check_r = 1'b0;
    alubr_check_r = 1'b0;
    ordv_check_r = 1'b0;
    ordv_check_rr = 1'b0;
  endtask

  task automatic do_reset();
    clear_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic start_test();
    test_errors = 0;
  endtask

  task automatic end_test(string name);
    if ($test$plusargs("verbose")) begin
      $display("%s done at cycle %0d", name, cycle);
    end
    if (test_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %0d mismatches", name, test_errors);
    end
  endtask

  // lanes of a new group; every lane gets a destination and a pc that follows the last
  function automatic rob_wr_t random_uop(int lane, int lanes, bit done);
    rob_wr_t u;
    u = '0;
    u.inst_end = (lane == lanes - 1) || ($urandom_range(3) != 0);
    u.dst_valid = $urandom_range(7) != 0;
    u.dst_fp = 1'b0;
    u.dst_arch = areg_t'(rand_range(1, ARCH_REGS - 1));
    u.new_tag = ptag_t'($urandom);
    u.prev_tag = ptag_t'($urandom);
    u.exc = dec_exc && done && ($urandom_range(15) == 0);
    u.cause = u.exc ? cause_t'(2) : '0;
    return u;
  endfunction

  // D1 allocation of a row; its write follows in the next cycle
  task automatic drive_alloc(int t);
    alloc = 1'b1;
    alloc_tid = tid_t'(t);
  endtask

  // D2 write of the row allocated in the last cycle; the pcs of lanes that end an
  // instruction step by 4 and the others repeat, and the port takes lane 0's pc with the
  // halfword step to each further lane
  task automatic drive_write(int lanes, bit all_done, vaddr_t pc);
    wr_valid = 1'b1;
    wr_tid = d1_tid;
    wr_row = d1_row;
    wr_tval = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      bit done;
      done = all_done || ($urandom_range(5) == 0);
      wr_lane[l] = l < lanes;
      wr_done[l] = done;
      wr[l] = random_uop(l, lanes, done);
      wr_pc[l] = pc;
      if (wr[l].inst_end) begin
        pc += 4;
      end
      if (wr[l].exc && (wr_tval == '0)) begin
        wr_tval = IMM_W'(pc);
      end
    end
    for (int l = 1; l < RENAME_W; l++) begin
      wr_pc_step[l] = wr_pc[l][2:1] - wr_pc[l-1][2:1];
    end
  endtask

  // kill a thread from seq on, with the model updated as the interface gives it
  task automatic drive_kill(int t, seq_t seq, bit keep);
    kill[t].valid = 1'b1;
    kill[t].seq = seq;
    kill[t].keep_rows = keep;
  endtask

  // completion of one live entry on a port
  task automatic drive_cmpl(int port, int row, int lane, bit exc, cause_t cause, bit res_err);
    cmpl_valid[port] = 1'b1;
    cmpl[port] = '0;
    cmpl[port].tid = model_row_tid[row];
    cmpl[port].rob = {rob_row_t'(row), LANE_W'(lane)};
    cmpl[port].seq = model[row][lane].seq;
    cmpl[port].part = PART_WHOLE;
    cmpl[port].exc = exc;
    cmpl[port].cause = cause;
    cmpl[port].tval = {32'hdead_0000, 32'(row * RENAME_W + lane)};
    cmpl[port].res_err = res_err;
  endtask

  // retire the longest clean prefix of whole instructions at the head of a thread
  function automatic logic [RETIRE_W-1:0] retire_prefix(int t);
    logic [RETIRE_W-1:0] take;
    logic [RETIRE_W-1:0] mask;
    bit run;
    bit seen;
    bit end_seen;
    run = 1'b1;
    seen = 1'b0;
    take = '0;
    for (int l = 0; l < RETIRE_W; l++) begin
      if (head_live[t][l]) begin
        seen = 1'b1;
        run = run && head[t][l].valid && head[t][l].done && !head[t][l].exc
            && !head[t][l].res_err && !head[t][l].par_err && !head_bad[t][l];
        take[l] = run;
      end
    end
    end_seen = 1'b0;
    mask = '0;
    for (int l = RETIRE_W - 1; l >= 0; l--) begin
      end_seen = end_seen || (take[l] && head[t][l].inst_end);
      mask[l] = take[l] && end_seen;
    end
    return seen ? mask : '0;
  endfunction

  // first lane of the head instruction that traps: an exception or a result error on a
  // done lane with every older lane of the instruction done and clean
  function automatic int head_fault(int t);
    for (int l = 0; l < RETIRE_W; l++) begin
      if (!head_live[t][l]) continue;
      if (!head[t][l].valid || !head[t][l].done) return -1;
      if (head[t][l].exc || head[t][l].res_err) return l;
      if (head[t][l].par_err || head_bad[t][l] || head[t][l].inst_end) return -1;
    end
    return -1;
  endfunction

  // every shown head lane against the model
  task automatic check_head();
    if (flip_active) return;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int row;
      int lane;
      bit any;
      bit oldest_exc;
      seq_t oldest_exc_seq;
      any = oldest(t, row, lane);
      if (head_valid[t] && !any) begin
        fail($sformatf("thread %0d shows a head with no live entry", t));
      end
      if (!any) begin
        stall[t] = 0;
        continue;
      end
      if (head_live[t] != '0) begin
        stall[t] = 0;
      end else begin
        stall[t]++;
        if (stall[t] == WATCHDOG) begin
          fail($sformatf("thread %0d head row %0d not shown for %0d cycles", t, row, WATCHDOG));
        end
      end
      // only the oldest reported exception of a thread is held, decode exceptions stay in
      // their entries
      oldest_exc = 1'b0;
      for (int r = 0; r < ROB_ROWS; r++) begin
        for (int l = 0; l < RENAME_W; l++) begin
          entry_t x;
          x = model[r][l];
          if (x.live && (x.tid == tid_t'(t)) && x.exc && !x.uop.exc
              && (!oldest_exc || seq_older(x.seq, oldest_exc_seq))) begin
            oldest_exc = 1'b1;
            oldest_exc_seq = x.seq;
          end
        end
      end
      if (head_valid[t] && (head_row[t] != rob_row_t'(row))) begin
        fail($sformatf("thread %0d head row %0d, expected %0d", t, head_row[t], row));
        continue;
      end
      for (int l = 0; l < RETIRE_W; l++) begin
        entry_t e;
        bit shown_exc;
        e = model[row][l];
        if (head_live[t][l] && !e.live) begin
          fail($sformatf("thread %0d head lane %0d live, model has it gone", t, l));
        end
        if (!head[t][l].valid) continue;
        if (!e.live) begin
          fail($sformatf("thread %0d head lane %0d valid, model has it gone", t, l));
          continue;
        end
        if (head[t][l].seq != e.seq)
          fail($sformatf("thread %0d lane %0d seq %0d, expected %0d", t, l, head[t][l].seq, e.seq));
        if (head[t][l].par_err)
          fail($sformatf("thread %0d lane %0d parity error with no flip", t, l));
        if (head[t][l].done != e.done)
          fail($sformatf("seq %0d done %0d, expected %0d", e.seq, head[t][l].done, e.done));
        if (head[t][l].inst_end != e.uop.inst_end)
          fail($sformatf("seq %0d inst_end %0d, expected %0d", e.seq, head[t][l].inst_end,
                         e.uop.inst_end));
        if (head[t][l].nonretry != (e.uop.nonretry || e.mmio))
          fail($sformatf("seq %0d nonretry %0d, expected %0d", e.seq, head[t][l].nonretry,
                         e.uop.nonretry || e.mmio));
        if (head[t][l].res_err != e.res_err)
          fail($sformatf("seq %0d res_err %0d, expected %0d", e.seq, head[t][l].res_err,
                         e.res_err));
        shown_exc = e.uop.exc || (e.exc && oldest_exc && (oldest_exc_seq == e.seq));
        if (head[t][l].exc != shown_exc)
          fail($sformatf("seq %0d exc %0d, expected %0d", e.seq, head[t][l].exc, shown_exc));
        if (shown_exc && (head[t][l].cause != e.cause))
          fail($sformatf("seq %0d cause %0d, expected %0d", e.seq, head[t][l].cause, e.cause));
        if ({head[t][l].dst_valid, head[t][l].dst_arch, head[t][l].new_tag, head[t][l].prev_tag}
            != {e.uop.dst_valid, e.uop.dst_arch, e.uop.new_tag, e.uop.prev_tag})
          fail($sformatf("seq %0d mapping differs", e.seq));
      end
    end
  endtask

  // the oldest exception of a thread gives the trap value
  task automatic check_tval(int t, int row, int lane);
    if (tval[t] != model[row][lane].tval) begin
      fail($sformatf("thread %0d tval %h, expected %h", t, tval[t], model[row][lane].tval));
    end
  endtask

  // results of reads started in the last cycle
  task automatic check_reads();
    if (pc_check_r) begin
      for (int l = 0; l < RENAME_W; l++) begin
        if (model[pc_row_r][l].live && (pc_rd[l] != model[pc_row_r][l].pc)) begin
          fail($sformatf("row %0d lane %0d pc %h, expected %h", pc_row_r, l, pc_rd[l],
                         model[pc_row_r][l].pc));
        end
      end
    end
    if (alubr_check_r) begin
      entry_t e;
      e = model[alubr_idx_r[ROB_IDX_W-1:LANE_W]][alubr_idx_r[LANE_W-1:0]];
      if (e.live && (alubr_pc != e.pc)) begin
        fail($sformatf("alu/br pc of %0d is %h, expected %h", alubr_idx_r, alubr_pc, e.pc));
      end
    end
    if (ordv_check_r) begin
      for (int l = 0; l < RENAME_W; l++) begin
        entry_t e;
        e = model[ordv_row_r][l];
        if (e.live && (ordv_end[l] != e.uop.inst_end)) begin
          fail($sformatf("ordering-violation row %0d lane %0d end %0d, expected %0d", ordv_row_r,
                         l, ordv_end[l], e.uop.inst_end));
        end
      end
      if (!alubr_busy) begin
        fail("alu/br pc port not busy in the ordering-violation read cycle");
      end
    end
    if (ordv_check_rr) begin
      for (int l = 0; l < RENAME_W; l++) begin
        entry_t e;
        e = model[ordv_row_rr][l];
        if (e.live && (ordv_pc[l] != e.pc)) begin
          fail($sformatf("ordering-violation row %0d lane %0d pc %h, expected %h", ordv_row_rr,
                         l, ordv_pc[l], e.pc));
        end
      end
    end
  endtask

  // model update at the clock edge, from the inputs of the cycle that ends
  task automatic model_edge();
    // walk step: the youngest marked row of the thread, lanes against the model
    if (walk_valid) begin
      int t;
      int row;
      if (walk_steps == 0) walk_first = cycle;
      walk_last = cycle;
      walk_steps++;
      t = int'(walk_out_tid);
      row = find_row(t, cnt_of(walk_seq));
      if (row < 0) begin
        fail($sformatf("walk of thread %0d row count %0d not held", t, cnt_of(walk_seq)));
      end else begin
        for (int r = 0; r < ROB_ROWS; r++) begin
          if (model_owned[r] && (model_row_tid[r] == tid_t'(t)) && (r != row)) begin
            for (int l = 0; l < RENAME_W; l++) begin
              if (model[r][l].marked && seq_older(model[row][0].seq, model[r][l].seq)) begin
                fail($sformatf("walk read row %0d before the younger marked row %0d", row, r));
              end
            end
          end
        end
        for (int l = 0; l < WALK_W; l++) begin
          entry_t e;
          bit expect_lane;
          e = model[row][l];
          expect_lane = e.marked && e.uop.dst_valid
              && !(kill[t].valid && !kill[t].keep_rows && seq_killed(e.seq, kill[t].seq));
          if (flip_active) begin
            // a flipped row is held back whole, which test_status_flips checks
          end else if (walk_lane[l].valid != expect_lane) begin
            fail($sformatf("walk row %0d lane %0d valid %0d, expected %0d", row, l,
                           walk_lane[l].valid, expect_lane));
          end else if (expect_lane && ({walk_lane[l].arch, walk_lane[l].new_tag,
              walk_lane[l].prev_tag} != {e.uop.dst_arch, e.uop.new_tag, e.uop.prev_tag})) begin
            fail($sformatf("walk row %0d lane %0d mapping differs", row, l));
          end
          model[row][l].marked = 1'b0;
        end
      end
    end

    // completions and exceptions
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (cmpl_valid[p]) begin
        int row;
        int lane;
        row = int'(cmpl[p].rob[ROB_IDX_W-1:LANE_W]);
        lane = int'(cmpl[p].rob[LANE_W-1:0]);
        if (model[row][lane].live && (model[row][lane].seq == cmpl[p].seq)
            && !(kill[cmpl[p].tid].valid && seq_killed(cmpl[p].seq, kill[cmpl[p].tid].seq))) begin
          model[row][lane].done = 1'b1;
          if (cmpl[p].res_err) model[row][lane].res_err = 1'b1;
          if (cmpl[p].exc) begin
            model[row][lane].exc = 1'b1;
            model[row][lane].cause = cmpl[p].cause;
            model[row][lane].tval = cmpl[p].tval;
          end
        end
      end
    end
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      if (lsu_rpt_valid[m] && lsu_rpt[m].mmio) begin
        int row;
        int lane;
        row = int'(lsu_rpt[m].rob[ROB_IDX_W-1:LANE_W]);
        lane = int'(lsu_rpt[m].rob[LANE_W-1:0]);
        if (model[row][lane].live && (model[row][lane].seq == lsu_rpt[m].seq)
            && !(kill[lsu_rpt[m].tid].valid
                 && seq_killed(lsu_rpt[m].seq, kill[lsu_rpt[m].tid].seq))) begin
          model[row][lane].mmio = 1'b1;
        end
      end
    end

    // retire
    if (retire_valid) begin
      int t;
      t = int'(retire_tid);
      for (int l = 0; l < RETIRE_W; l++) begin
        if (retire_mask[l]) begin
          model[head_row[t]][l].live = 1'b0;
          model_retired[t]++;
        end
      end
    end

    // row write of the group allocated in the last cycle
    if (wr_valid) begin
      for (int l = 0; l < RENAME_W; l++) begin
        entry_t e;
        e = '{default: '0};
        e.tid = wr_tid;
        e.seq = d1_seq + SEQ_W'(l);
        e.uop = wr[l];
        e.pc = wr_pc[l];
        e.done = wr_done[l];
        e.exc = wr[l].exc;
        e.cause = wr[l].cause;
        e.tval = XLEN'(signed'(wr_tval));
        e.live = wr_lane[l] && !(kill[wr_tid].valid && seq_killed(e.seq, kill[wr_tid].seq));
        e.marked = wr_lane[l] && !e.live && kill[wr_tid].keep_rows;
        model[wr_row][l] = e;
      end
    end

    // kills of this cycle
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (kill[t].valid) begin
        logic [CNT_W-1:0] kill_tail;
        for (int r = 0; r < ROB_ROWS; r++) begin
          if (model_owned[r] && (model_row_tid[r] == tid_t'(t))) begin
            for (int l = 0; l < RENAME_W; l++) begin
              if (model[r][l].live && seq_killed(model[r][l].seq, kill[t].seq)) begin
                model[r][l].live = 1'b0;
                model[r][l].marked = kill[t].keep_rows;
              end
              if (model[r][l].marked && !kill[t].keep_rows
                  && seq_killed(model[r][l].seq, kill[t].seq)) begin
                model[r][l].marked = 1'b0;
              end
            end
          end
        end
        kill_tail = cnt_of(kill[t].seq) + CNT_W'(kill[t].seq[LANE_W-1:0] != '0);
        if (seq_older({kill_tail, LANE_W'(0)}, {model_tail[t], LANE_W'(0)})) begin
          model_tail[t] = kill_tail;
        end
      end
      if (walk_drop[t]) begin
        for (int r = 0; r < ROB_ROWS; r++) begin
          for (int l = 0; l < RENAME_W; l++) begin
            if (model_owned[r] && (model_row_tid[r] == tid_t'(t))) model[r][l].marked = 1'b0;
          end
        end
      end
    end

    // allocation
    d1_valid = alloc;
    if (alloc) begin
      int t;
      t = int'(alloc_tid);
      if (model_owned[alloc_row]) begin
        fail($sformatf("row %0d handed out while held", alloc_row));
        if ($test$plusargs("verbose")) begin
          $display("  free %b count %0d rows out %0d", dut.free_r, dut.free_cnt_r, free_rows);
          for (int r = 0; r < ROB_ROWS; r++) begin
            $display("  row %0d owned %0d tid %0d cnt %0d live %b%b%b%b marked %b%b%b%b dut live %b walk %b",
                     r, model_owned[r], model_row_tid[r], model_row_cnt[r], model[r][3].live,
                     model[r][2].live, model[r][1].live, model[r][0].live, model[r][3].marked,
                     model[r][2].marked, model[r][1].marked, model[r][0].marked, dut.live_r[r],
                     dut.walk_r[r]);
          end
        end
      end
      if (alloc_seq[t] != {model_tail[t], LANE_W'(0)}) begin
        fail($sformatf("thread %0d allocation seq %0d, expected %0d", t, alloc_seq[t],
                       {model_tail[t], LANE_W'(0)}));
      end
      d1_tid = alloc_tid;
      d1_row = alloc_row;
      d1_seq = {model_tail[t], LANE_W'(0)};
      model_owned[alloc_row] = 1'b1;
      model_row_tid[alloc_row] = alloc_tid;
      model_row_cnt[alloc_row] = model_tail[t];
      for (int l = 0; l < RENAME_W; l++) begin
        model[alloc_row][l] = '{default: '0};
      end
      model_tail[t]++;
    end

    // rows with nothing live or marked go back to the pool
    for (int r = 0; r < ROB_ROWS; r++) begin
      bit held;
      held = d1_valid && (d1_row == rob_row_t'(r));
      for (int l = 0; l < RENAME_W; l++) begin
        held |= model[r][l].live || model[r][l].marked;
      end
      if (!held) model_owned[r] = 1'b0;
    end

    // reads answered in the next cycles
    // a read of a row written at the same edge returns the old row
    pc_check_r = !(wr_valid && (wr_row == pc_rd_row));
    pc_row_r = pc_rd_row;
    alubr_check_r = alubr_rd_valid && !(wr_valid && (wr_row == alubr_rd_idx[ROB_IDX_W-1:LANE_W]));
    alubr_idx_r = alubr_rd_idx;
    ordv_check_rr = ordv_check_r && !(wr_valid && (wr_row == ordv_row_r));
    ordv_row_rr = ordv_row_r;
    ordv_check_r = ordv_valid;
    ordv_row_r = ordv_row;
  endtask

  // one cycle: inputs are set, checks run before the edge, the model follows the edge
  task automatic step();
    #1;
    check_head();
    check_reads();
    @(posedge clk);
    model_edge();
    #1;
    cycle++;
    clear_inputs();
    #1;
  endtask

  // random traffic for one cycle
  int traffic_pc[NUM_THREADS];

  task automatic random_cycle();
    int t;
    bit killing;
    bit walking;
    t = (NUM_THREADS > 1) ? int'($urandom_range(NUM_THREADS - 1)) : 0;
    walking = walk_pending[t];
    killing = 1'b0;

    // D2 write of last cycle's allocation
    if (d1_valid) begin
      drive_write(rand_range(1, RENAME_W), 1'b0, vaddr_t'(traffic_pc[d1_tid]));
      traffic_pc[d1_tid] = int'(wr_pc[RENAME_W-1]) + 4;
    end

    // completions of random live entries, on the ports that can raise exceptions too;
    // a drain completes the oldest ones
    for (int k = 0; k < 3; k++) begin
      int row;
      int lane;
      int port;
      if ($urandom_range(99) >= pct_cmpl) continue;
      row = rand_range(0, ROB_ROWS - 1);
      lane = rand_range(0, RENAME_W - 1);
      if (pct_alloc == 0) begin
        for (int r = 0; r < ROB_ROWS; r++) begin
          for (int l = 0; l < RENAME_W; l++) begin
            if (model[r][l].live && !model[r][l].done
                && (!model[row][lane].live || model[row][lane].done
                    || seq_older(model[r][l].seq, model[row][lane].seq))) begin
              row = r;
              lane = l;
            end
          end
        end
      end
      port = (k == 0) ? P_ALU0 : (k == 1) ? P_MEM0 : P_MEM1;
      if (model[row][lane].live && !model[row][lane].done && !cmpl_valid[port]) begin
        drive_cmpl(port, row, lane, (k != 0) && ($urandom_range(99) < pct_exc),
                   cause_t'(rand_range(4, 15)), $urandom_range(99) < pct_err);
      end
    end

    // an mmio report marks a load non-retryable
    if ($urandom_range(99) == 0) begin
      int row;
      int lane;
      row = rand_range(0, ROB_ROWS - 1);
      lane = rand_range(0, RENAME_W - 1);
      if (model[row][lane].live) begin
        lsu_rpt_valid[0] = 1'b1;
        lsu_rpt[0].tid = model_row_tid[row];
        lsu_rpt[0].rob = {rob_row_t'(row), LANE_W'(lane)};
        lsu_rpt[0].seq = model[row][lane].seq;
        lsu_rpt[0].mmio = 1'b1;
      end
    end

    // retire or a head flush, as a commit stage would
    if (auto_retire) begin
      int row;
      int lane;
      int fault;
      fault = head_fault(t);
      if (oldest(t, row, lane) && (fault >= 0)) begin
        if (head[t][fault].exc) check_tval(t, row, fault);
        drive_kill(t, model[row][lane].seq, 1'b0);
        killing = 1'b1;
      end else if (!walking && ($urandom_range(99) < pct_flush) && inst_start(t, row, lane)) begin
        drive_kill(t, model[row][lane].seq, 1'b0);
        killing = 1'b1;
      end else if (!walking && ($urandom_range(99) < pct_walk) && inst_start(t, row, lane)) begin
        drive_kill(t, model[row][lane].seq, 1'b1);
        killing = 1'b1;
      end else begin
        retire_mask = retire_prefix(t);
        retire_valid = retire_mask != '0;
        retire_tid = tid_t'(t);
      end
    end

    // walk of a thread with marked rows
    for (int w = 0; w < NUM_THREADS; w++) begin
      if (walk_pending[w] && !walk_req && !(killing && (t == w))) begin
        walk_req = 1'b1;
        walk_tid = tid_t'(w);
      end
    end

    // allocation for a thread that neither walks nor is killed
    if ((free_rows != '0) && ($urandom_range(99) < pct_alloc)) begin
      int a;
      a = (NUM_THREADS > 1) ? int'($urandom_range(NUM_THREADS - 1)) : 0;
      if (!kill[a].valid && !walk_pending[a]) begin
        drive_alloc(a);
      end
    end

    // reads
    pc_rd_row = head_row[t];
    if ($urandom_range(3) == 0) begin
      ordv_valid = 1'b1;
      ordv_row = rob_row_t'(rand_range(0, ROB_ROWS - 1));
      ordv_tid = model_row_tid[ordv_row];
    end
    if (!alubr_busy && ($urandom_range(1) == 0)) begin
      alubr_rd_valid = 1'b1;
      alubr_rd_idx = rob_idx_t'(rand_range(0, ROB_ENTRIES - 1));
    end
  endtask

  task automatic random_knobs();
    pct_alloc = 60;
    pct_cmpl = 70;
    pct_exc = 3;
    pct_err = 2;
    pct_flush = 3;
    pct_walk = 4;
    auto_retire = 1'b1;
    dec_exc = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) traffic_pc[t] = int'(PC_BASE) + 'h100 * t;
  endtask

  task automatic test_random(int seed, int cycles);
    int ignore;
    start_test();
    ignore = $urandom(seed);
    random_knobs();
    for (int i = 0; i < cycles; i++) begin
      random_cycle();
      step();
    end
    // drain
    pct_alloc = 0;
    pct_exc = 0;
    pct_err = 0;
    pct_flush = 0;
    pct_walk = 0;
    pct_cmpl = 100;
    for (int i = 0; i < 600; i++) begin
      random_cycle();
      step();
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      int row;
      int lane;
      if (oldest(t, row, lane)) begin
        fail($sformatf("thread %0d did not drain", t));
        $display("  oldest row %0d lane %0d seq %0d done %0d exc %0d res_err %0d end %0d",
                 row, lane, model[row][lane].seq, model[row][lane].done, model[row][lane].exc,
                 model[row][lane].res_err, model[row][lane].uop.inst_end);
        $display("  exception record valid %0d seq %0d cause %0d", dut.exc_hold[t],
                 dut.exc_hold_seq[t], dut.exc_hold_cause[t]);
        $display("  head valid %0d row %0d live %b ready %0d show %0d walk pending %b", head_valid[t],
                 head_row[t], head_live[t], dut.head_ready[t], dut.head_show[t], walk_pending);
        for (int l = 0; l < RENAME_W; l++) begin
          $display("  lane %0d model live %0d done %0d end %0d, head valid %0d done %0d exc %0d err %0d row exc %0d",
                   l, model[row][l].live, model[row][l].done, model[row][l].uop.inst_end,
                   head[t][l].valid, head[t][l].done, head[t][l].exc, head[t][l].res_err,
                   dut.rd_uop[t][l].exc);
        end
      end
    end
    end_test($sformatf("random seed %0d", seed));
  endtask

  // groups of whole done rows retire a row a cycle once the head row has been read
  task automatic test_read_ahead();
    int rows;
    int first;
    int last;
    start_test();
    do_reset();
    dec_exc = 1'b0;
    rows = ROB_ROWS - 2;
    for (int i = 0; i < rows + 1; i++) begin
      if (d1_valid) drive_write(RENAME_W, 1'b1, PC_BASE + vaddr_t'(16 * i));
      if (i < rows) drive_alloc(0);
      step();
    end
    first = -1;
    last = -1;
    for (int i = 0; (i < 4 * rows) && (model_retired[0] < rows * RENAME_W); i++) begin
      retire_mask = retire_prefix(0);
      retire_valid = retire_mask != '0;
      if (retire_valid && (first < 0)) first = cycle;
      if (retire_valid) last = cycle;
      if (retire_valid && (retire_mask != '1) && (head[0][RETIRE_W-1].valid)) begin
        fail($sformatf("head row %0d not retired whole: mask %b", head_row[0], retire_mask));
      end
      pc_rd_row = head_row[0];
      step();
    end
    if (model_retired[0] != rows * RENAME_W) begin
      fail($sformatf("%0d retired of %0d", model_retired[0], rows * RENAME_W));
    end else if ((last - first + 1) != rows) begin
      fail($sformatf("%0d rows took %0d cycles", rows, last - first + 1));
    end
    dec_exc = 1'b1;
    end_test("read ahead at the head");
  endtask

  // a kill that keeps rows is walked a row a cycle, youngest first
  task automatic test_walk(bit kill_in_read);
    int row;
    int lane;
    seq_t kill_seq;
    start_test();
    do_reset();
    for (int i = 0; i < ROB_ROWS - 2; i++) begin
      if (d1_valid) drive_write(RENAME_W, 1'b0, PC_BASE + vaddr_t'(16 * i));
      drive_alloc(0);
      step();
    end
    drive_write(RENAME_W, 1'b0, PC_BASE);
    step();
    void'(oldest(0, row, lane));
    kill_seq = model[row][lane].seq + SEQ_W'(6);
    drive_kill(0, kill_seq, 1'b1);
    step();
    walk_steps = 0;
    for (int i = 0; (i < 4 * ROB_ROWS) && walk_pending[0]; i++) begin
      walk_req = 1'b1;
      walk_tid = '0;
      // a copy in the cycle after the first step ends the walk
      if (kill_in_read && (walk_steps == 1) && !kill[0].valid) begin
        drive_kill(0, kill_seq - SEQ_W'(2), 1'b0);
      end
      step();
    end
    if (walk_pending[0]) fail("walk did not finish");
    if (!kill_in_read && ((walk_last - walk_first + 1) != walk_steps)) begin
      fail($sformatf("%0d walk steps took %0d cycles", walk_steps, walk_last - walk_first + 1));
    end
    if (!kill_in_read && (walk_steps < ROB_ROWS - 4)) begin
      fail($sformatf("%0d walk steps", walk_steps));
    end
    if (kill_in_read && (walk_steps != 2)) begin
      fail($sformatf("%0d walk steps with the walk ended after the first", walk_steps));
    end
    for (int r = 0; r < ROB_ROWS; r++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        if (model[r][l].marked) fail($sformatf("row %0d lane %0d never walked", r, l));
      end
    end
    end_test(kill_in_read ? "kill in the walk read cycle" : "walk a row a cycle");
  endtask

  // fill one row with four single micro-op instructions, none done
  task automatic one_row(int t, output int row);
    drive_alloc(t);
    step();
    drive_write(RENAME_W, 1'b0, PC_BASE);
    for (int l = 0; l < RENAME_W; l++) begin
      wr_done[l] = 1'b0;
      wr[l].exc = 1'b0;
      wr[l].inst_end = 1'b1;
    end
    row = int'(d1_row);
    step();
  endtask

  // reports in the cycle before the head lane is retired and in the cycle it retires
  task automatic test_late_reports();
    int row;
    start_test();
    do_reset();
    one_row(0, row);
    repeat (3) step();

    // lane 0 done with an exception a cycle before retire would take it
    drive_cmpl(P_MEM0, row, 0, 1'b1, cause_t'(13), 1'b0);
    step();
    if (!head[0][0].exc || (head[0][0].cause != cause_t'(13))) begin
      fail("exception reported in the cycle before retire is not shown at the head");
    end
    if (retire_prefix(0)[0]) fail("lane with a fresh exception would retire");
    check_tval(0, row, 0);
    drive_kill(0, model[row][0].seq, 1'b0);
    step();

    // a result error in the cycle before retire holds the lane
    one_row(0, row);
    repeat (2) step();
    drive_cmpl(P_ALU0, row, 0, 1'b0, '0, 1'b1);
    step();
    if (!head[0][0].res_err) fail("result error in the cycle before retire is not shown");
    drive_kill(0, model[row][0].seq, 1'b0);
    step();

    // reports naming a lane that retires in their own cycle leave nothing behind
    one_row(0, row);
    drive_cmpl(P_ALU0, row, 0, 1'b0, '0, 1'b0);
    repeat (3) step();
    retire_mask = retire_prefix(0);
    retire_valid = 1'b1;
    if (retire_mask != 4'b0001) fail($sformatf("retire mask %b, expected 0001", retire_mask));
    drive_cmpl(P_MEM1, row, 0, 1'b1, cause_t'(5), 1'b1);
    step();
    for (int i = 0; i < 3; i++) begin
      drive_cmpl(P_ALU0, row, i + 1, 1'b0, '0, 1'b0);
      step();
    end
    repeat (2) step();
    retire_mask = retire_prefix(0);
    retire_valid = retire_mask != '0;
    if (retire_mask != 4'b1110) fail($sformatf("retire mask %b, expected 1110", retire_mask));
    step();

    // once the sequence numbers wrap, the seq of the report must not trap again
    pct_alloc = 70;
    pct_cmpl = 100;
    pct_exc = 0;
    pct_err = 0;
    pct_flush = 0;
    pct_walk = 0;
    auto_retire = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) traffic_pc[t] = int'(PC_BASE);
    for (int i = 0; i < 1200; i++) begin
      random_cycle();
      step();
    end
    end_test("reports before and in the retire cycle");
  endtask

  // exceptions on both memory ports in one cycle, the younger lane first
  task automatic test_two_exceptions();
    int row;
    start_test();
    do_reset();
    one_row(0, row);
    repeat (2) step();
    drive_cmpl(P_ALU0, row, 0, 1'b0, '0, 1'b0);
    drive_cmpl(P_MEM0, row, 2, 1'b1, cause_t'(7), 1'b0);
    drive_cmpl(P_MEM1, row, 1, 1'b1, cause_t'(5), 1'b0);
    step();
    step();
    if (!head[0][1].exc || (head[0][1].cause != cause_t'(5))) begin
      fail("older exception of two in one cycle is not shown");
    end
    check_tval(0, row, 1);
    retire_mask = retire_prefix(0);
    retire_valid = 1'b1;
    if (retire_mask != 4'b0001) fail($sformatf("retire mask %b, expected 0001", retire_mask));
    step();
    drive_kill(0, model[row][1].seq, 1'b0);
    step();
    repeat (3) step();
    if (head_valid[0]) fail("head left after the trap kill");
    end_test("two exceptions in one cycle");
  endtask

  // one status bit of an entry or of the exception record, inverted between two edges
  task automatic flip_status(string field, int row, int lane);
    case (field)
      "live": dut.u_entry.live_r[row][lane] = ~dut.u_entry.live_r[row][lane];
      "walk": dut.u_entry.walk_r[row][lane] = ~dut.u_entry.walk_r[row][lane];
      "mmio": dut.u_entry.mmio_r[row][lane] = ~dut.u_entry.mmio_r[row][lane];
      "pres_par": dut.u_entry.pres_par_r[row][lane] = ~dut.u_entry.pres_par_r[row][lane];
      "sta": dut.u_entry.sta_r[row][lane] = ~dut.u_entry.sta_r[row][lane];
      "std": dut.u_entry.std_r[row][lane] = ~dut.u_entry.std_r[row][lane];
      "res_err": dut.u_entry.res_err_r[row][lane] = ~dut.u_entry.res_err_r[row][lane];
      "prog_par": dut.u_entry.prog_par_r[row][lane] = ~dut.u_entry.prog_par_r[row][lane];
      "exc_hold": dut.u_exc.hold_r[0] = ~dut.u_exc.hold_r[0];
      "exc_seq": dut.u_exc.seq_r[0][lane] = ~dut.u_exc.seq_r[0][lane];
      "exc_cause": dut.u_exc.cause_r[0][lane] = ~dut.u_exc.cause_r[0][lane];
      "exc_par": dut.u_exc.par_r[0] = ~dut.u_exc.par_r[0];
      default: fail($sformatf("no status field %s", field));
    endcase
  endtask

  // reorder-buffer reports of the last cycles, counted by step_err
  int err_count;
  err_rpt_t err_last;

  task automatic step_err();
    step();
    if (err.valid) begin
      err_count++;
      err_last = err;
    end
  endtask

  // A flipped bit of a live head entry in thread 0, one field a segment. A progress field
  // must stop that lane alone and flag it for a flush, a presence field must hold the head
  // row and show it as a bad non-retryable entry, and an exception-record field must drop
  // the record and flag the head. Each fault is reported once, as ES_ROB.
  task automatic test_status_flips();
    string prog[$];
    string pres[$];
    string exc[$];
    int row;
    prog = '{"sta", "std", "res_err", "prog_par"};
    pres = '{"live", "mmio", "pres_par"};
    exc = '{"exc_hold", "exc_seq", "exc_cause", "exc_par"};
    start_test();

    foreach (prog[k]) begin
      do_reset();
      flip_active = 1'b1;
      err_count = 0;
      one_row(0, row);
      repeat (3) step_err();
      flip_status(prog[k], row, 1);
      drive_cmpl(P_ALU0, row, 0, 1'b0, '0, 1'b0);
      drive_cmpl(P_ALU1, row, 1, 1'b0, '0, 1'b0);
      step_err();
      drive_cmpl(P_ALU0, row, 2, 1'b0, '0, 1'b0);
      drive_cmpl(P_ALU1, row, 3, 1'b0, '0, 1'b0);
      #1;
      if (!head[0][1].par_err || !head_bad[0][1] || head_bad[0][0])
        fail($sformatf("%s flipped in lane 1: par_err %b, bad %b", prog[k],
                       {head[0][3].par_err, head[0][2].par_err, head[0][1].par_err,
                        head[0][0].par_err}, head_bad[0]));
      if (retire_prefix(0) != 4'b0001)
        fail($sformatf("%s flipped in lane 1: retire would take %b", prog[k], retire_prefix(0)));
      retire_mask = retire_prefix(0);
      retire_valid = 1'b1;
      step_err();
      repeat (4) step_err();
      #1;
      if (!head[0][1].par_err || head[0][1].nonretry)
        fail($sformatf("%s flipped in lane 1: not held as a retryable bad entry", prog[k]));
      if ((err_count != 1) || (err_last.src != ES_ROB) ||
          (err_last.index != 8'({rob_row_t'(row), LANE_W'(1)})))
        fail($sformatf("%s flipped in lane 1: %0d reports, last source %0d index %0d", prog[k],
                       err_count, err_last.src, err_last.index));
    end

    foreach (pres[k]) begin
      do_reset();
      flip_active = 1'b1;
      err_count = 0;
      one_row(0, row);
      repeat (3) step_err();
      flip_status(pres[k], row, 1);
      drive_cmpl(P_ALU0, row, 0, 1'b0, '0, 1'b0);
      step_err();
      step_err();
      #1;
      for (int l = 0; l < RETIRE_W; l++) begin
        if (!head[0][l].valid || !head[0][l].par_err || !head[0][l].nonretry || !head_bad[0][l])
          fail($sformatf("%s flipped in lane 1: head lane %0d valid %0d par_err %0d nonretry %0d",
                         pres[k], l, head[0][l].valid, head[0][l].par_err, head[0][l].nonretry));
      end
      if (retire_prefix(0) != '0) fail($sformatf("%s flipped in lane 1: retire would take %b",
                                                 pres[k], retire_prefix(0)));
      repeat (4) step_err();
      if (!head_valid[0] || (head_row[0] != rob_row_t'(row)))
        fail($sformatf("%s flipped in lane 1: head left row %0d", pres[k], row));
      if ((err_count != 1) || (err_last.src != ES_ROB))
        fail($sformatf("%s flipped in lane 1: %0d reports", pres[k], err_count));
    end

    // the lane flipped live in the last segment was live, a dead lane flipped live is a fault
    // of its row in the same way
    do_reset();
    flip_active = 1'b1;
    drive_alloc(0);
    step();
    drive_write(2, 1'b0, PC_BASE);
    row = int'(d1_row);
    step();
    repeat (3) step();
    flip_status("live", row, 3);
    step();
    #1;
    if (!head[0][3].valid || !head[0][3].par_err || !head[0][0].nonretry)
      fail("dead lane flipped live: head not shown as a bad non-retryable row");

    foreach (exc[k]) begin
      do_reset();
      flip_active = 1'b1;
      err_count = 0;
      one_row(0, row);
      repeat (2) step_err();
      // the record holds an exception of lane 2 before the flip, except for the hold bit
      if (exc[k] != "exc_hold") begin
        drive_cmpl(P_MEM0, row, 2, 1'b1, cause_t'(13), 1'b0);
        step_err();
      end
      flip_status(exc[k], row, 1);
      #1;
      if (!head[0][0].par_err) fail($sformatf("%s flipped: head not flagged", exc[k]));
      step_err();
      #1;
      if (dut.exc_hold[0]) fail($sformatf("%s flipped: record still held", exc[k]));
      drive_cmpl(P_ALU0, row, 0, 1'b0, '0, 1'b0);
      drive_cmpl(P_ALU1, row, 1, 1'b0, '0, 1'b0);
      step_err();
      repeat (3) step_err();
      #1;
      if (retire_prefix(0) != '0)
        fail($sformatf("%s flipped: retire would take %b with the record lost", exc[k],
                       retire_prefix(0)));
      if ((err_count != 1) || (err_last.src != ES_ROB))
        fail($sformatf("%s flipped: %0d reports", exc[k], err_count));
      // the flush of the head ends the loss
      drive_kill(0, model[row][0].seq, 1'b0);
      step();
      step();
      #1;
      if (dut.exc_lost_r[0]) fail($sformatf("%s flipped: record still lost after the flush", exc[k]));
    end

    // a walk mark that appears without a kept kill behind the head is dropped and reported
    do_reset();
    flip_active = 1'b1;
    err_count = 0;
    one_row(0, row);
    drive_alloc(0);
    step();
    drive_write(2, 1'b0, PC_BASE);
    row = int'(d1_row);
    step();
    repeat (3) step_err();
    flip_status("walk", row, 3);
    step_err();
    if (!walk_pending[0]) fail("flipped walk mark not seen as pending");
    repeat (3) step_err();
    if (walk_pending[0]) fail("flipped walk mark not dropped");
    #1;
    if (head[0][0].par_err || head[0][1].par_err) fail("row still flagged after the mark was dropped");
    if ((err_count != 1) || (err_last.src != ES_ROB))
      fail($sformatf("flipped walk mark: %0d reports", err_count));

    // a walk row whose presence parity fails is not walked, and is reported
    foreach (pres[k]) begin
      int marked;
      do_reset();
      flip_active = 1'b1;
      for (int i = 0; i < 3; i++) begin
        if (d1_valid) drive_write(RENAME_W, 1'b0, PC_BASE + vaddr_t'(16 * i));
        drive_alloc(0);
        step();
      end
      drive_write(RENAME_W, 1'b0, PC_BASE);
      marked = int'(d1_row);
      step();
      drive_kill(0, model[marked][0].seq - SEQ_W'(2 * RENAME_W), 1'b1);
      step();
      err_count = 0;
      flip_status((pres[k] == "live") ? "walk" : pres[k], marked, 1);
      walk_steps = 0;
      for (int i = 0; (i < 4 * ROB_ROWS) && walk_pending[0]; i++) begin
        walk_req = 1'b1;
        walk_tid = '0;
        #1;
        if (walk_valid && (walk_seq == model[marked][0].seq)) begin
          for (int l = 0; l < WALK_W; l++) begin
            if (walk_lane[l].valid)
              fail($sformatf("%s flipped in a marked row: lane %0d walked", pres[k], l));
          end
        end
        step_err();
      end
      if (walk_pending[0]) fail($sformatf("%s flipped in a marked row: walk did not end", pres[k]));
      if ((err_count != 1) || (err_last.src != ES_ROB) || (int'(err_last.index >> LANE_W) != marked))
        fail($sformatf("%s flipped in a marked row: %0d reports, index %0d", pres[k], err_count,
                       err_last.index));
    end

    flip_active = 1'b0;
    end_test("status flips");
  endtask

  // +trace_exc prints every change of the exception records
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_trace
    always @(posedge clk) begin
      if ($test$plusargs("trace_exc") && ((dut.u_exc.hold_nxt[t] != dut.u_exc.hold_r[t])
          || (dut.u_exc.seq_nxt[t] != dut.u_exc.seq_r[t]))) begin
        $display("cycle %0d thread %0d record %0d seq %0d to %0d seq %0d, drop %0d head cnt %0d",
                 cycle, t, dut.u_exc.hold_r[t], dut.u_exc.seq_r[t], dut.u_exc.hold_nxt[t],
                 dut.u_exc.seq_nxt[t], dut.exc_drop[t], dut.head_cnt[t]);
      end
    end
  end

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    cycle  = 0;
    random_knobs();
    do_reset();

    test_read_ahead();
    test_walk(1'b0);
    test_walk(1'b1);
    test_late_reports();
    test_two_exceptions();
    test_status_flips();
    do_reset();
    test_random(1, 3000);
    do_reset();
    test_random(99, 3000);

    $display("tb_rob: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
