module tb_iq_mem;
  import wb_pkg::*;

  localparam int MAX_ERRORS = 20;
  localparam int MAX_UOPS = 8192;
  localparam int NUM_TAGS = 2 ** PREG_W;
  localparam int FIRST_TAG = 32;
  localparam int HIST = 8;
  localparam int NEVER = 32'h3fff_ffff;
  localparam int NUM_EXT_WAKE = 4;

  // lsu outcomes the tests can force
  typedef enum int {
    OUT_RANDOM,
    OUT_HIT,
    OUT_MISS,
    OUT_BANK,
    OUT_MMIO
  } outcome_e;

  typedef struct {
    bit live;
    bit killed;
    tid_t tid;
    seq_t seq;
    rob_idx_t rob;
    uop_class_e cls;
    logic [CTRL_W-1:0] ctrl;
    logic [IMM_W-1:0] imm;
    logic [NUM_SRC-1:0] src_valid;
    ptag_t [NUM_SRC-1:0] src;
    logic dst_valid;
    ptag_t dst;
    bit at_head;
    bit [1:0] done;
    bit [1:0] pending;
    bit wait_rpt;
    bit mmio;
    int issues;
    int cancels;
    int last_issue;
    int first_issue;
  } muop_t;

  typedef struct {
    bit valid;
    int uid;
    int part;
    bit expect_cancel;
  } pend_t;

  typedef struct {
    int uid;
    int port;
    int due;
  } rpt_pend_t;

  typedef struct {
    ptag_t tag;
    int due;
    int uid;
  } sched_wake_t;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus
  ikill_t   [  NUM_THREADS-1:0]                 kill;
  logic     [     RENAME_W-1:0]                 wr_valid;
  iq_uop_t  [     RENAME_W-1:0]                 wr_uop;
  wake_t    [     NUM_WAKE-1:0]                 tb_wake;
  seq_t     [  NUM_THREADS-1:0]                 head_seq;
  logic     [  NUM_THREADS-1:0]                 window_empty;
  logic     [NUM_MEM_PORTS-1:0]                 rpt_valid;
  lsu_rpt_t [NUM_MEM_PORTS-1:0]                 rpt;
  logic     [              7:0]                 replay_limit;
  logic     [              7:0]                 replay_backoff;

  // responses
  wake_t    [     NUM_WAKE-1:0]                 wake;
  logic     [     IQ_CNT_W-1:0]                 free_cnt;
  logic     [     IQ_CNT_W-1:0]                 free_entries;
  logic     [  NUM_THREADS-1:0][IQ_CNT_W-1:0]   thread_cnt;
  logic     [NUM_MEM_PORTS-1:0]                 iss_valid;
  iss_pkt_t [NUM_MEM_PORTS-1:0]                 iss_pkt;
  poison_t  [NUM_MEM_PORTS-1:0]                 iss_poison;
  logic     [NUM_MEM_PORTS-1:0]                 iss_cancel;
  logic                                         iss_err;
  logic                                         iss_hold;
  err_rpt_t                                     err;
  poison_slot_t                                 poison_slot;
  wake_t    [NUM_MEM_PORTS-1:0]                 mem_wake;
  poison_t                                      poison_kill;
  poison_t                                      poison_clear;
  logic                                         spec_en;
  logic                                         evt_replay;
  logic     [NUM_MEM_PORTS-1:0]                 load_gap;

  always_comb begin
    wake = tb_wake;
    wake[W_MEM0] = mem_wake[0];
    wake[W_MEM1] = mem_wake[1];
  end

  wb_iq_mem dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_kill         (kill),
      .i_wr_valid     (wr_valid),
      .i_wr_uop       (wr_uop),
      .o_free_cnt     (free_cnt),
      .o_free_entries (free_entries),
      .o_thread_cnt   (thread_cnt),
      .i_wake         (wake),
      .i_poison_kill  (poison_kill),
      .i_poison_clear (poison_clear),
      .i_head_seq     (head_seq),
      .i_window_empty (window_empty),
      .i_poison_slot  (poison_slot),
      .i_lsu_rpt_valid(rpt_valid),
      .i_lsu_rpt      (rpt),
      .o_iss_valid    (iss_valid),
      .o_iss_pkt      (iss_pkt),
      .o_iss_poison   (iss_poison),
      .o_iss_cancel   (iss_cancel),
      .o_iss_err      (iss_err),
      .i_iss_hold     (iss_hold),
      .i_load_gap     (load_gap),
      .o_err          (err)
  );

  wb_replay replay (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_kill          (kill),
      .i_iss_valid     (iss_valid),
      .i_iss_pkt       (iss_pkt),
      .i_iss_poison    (iss_poison),
      .i_iss_cancel    (iss_cancel),
      .i_lsu_rpt_valid (rpt_valid),
      .i_lsu_rpt       (rpt),
      .i_replay_limit  (replay_limit),
      .i_replay_backoff(replay_backoff),
      .o_poison_slot   (poison_slot),
      .o_wake          (mem_wake),
      .o_poison_kill   (poison_kill),
      .o_poison_clear  (poison_clear),
      .o_load_gap      (load_gap),
      .o_spec_en       (spec_en),
      .o_evt_replay    (evt_replay)
  );

  // payload flip, one entry row at a time
  int  flip_entry;
  bit  flip_req;

  // The payload word ends in {imm, dst_valid, dst, parity}, with one copy per port in the
  // entry's bank, and the flip goes to imm bit 3 of both copies.
  localparam int FLIP_BIT = 1 + $bits(ptag_t) + 1 + 3;

  for (genvar e = 0; e < IQ_MEM_DEPTH; e++) begin : g_flip
    for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
      always begin
        @(negedge clk);
        if (flip_req && (flip_entry == e)) begin
          dut.g_payload[e%RENAME_W].g_port[p].u_ram.g_macro.u_macro.mem_r[e/RENAME_W][FLIP_BIT] =
              ~dut.g_payload[e%RENAME_W].g_port[p].u_ram.g_macro.u_macro.mem_r[e/RENAME_W][FLIP_BIT];
        end
      end
    end
  end

  // sequence number flip in an entry's flops
  bit seq_flip_req;

  for (genvar e = 0; e < IQ_MEM_DEPTH; e++) begin : g_seq_flip
    always begin
      @(negedge clk);
      if (seq_flip_req && (flip_entry == e)) begin
        dut.g_entry[e].sched_q.core.seq[0] = ~dut.g_entry[e].sched_q.core.seq[0];
      end
    end
  end

  // issue state flip in an entry's flops: done of the address part, done of the data part,
  // the MMIO mark, the ready bit of source 0 or the valid bit
  localparam int STATE_DONE_A = 0;
  localparam int STATE_DONE_D = 1;
  localparam int STATE_MMIO = 2;
  localparam int STATE_READY = 3;
  localparam int STATE_VALID = 4;

  int state_field;
  bit state_flip_req;

  always begin
    @(negedge clk);
    if (state_flip_req) begin
      case (state_field)
        STATE_DONE_A: dut.done_r[0][flip_entry] = ~dut.done_r[0][flip_entry];
        STATE_DONE_D: dut.done_r[1][flip_entry] = ~dut.done_r[1][flip_entry];
        STATE_READY: dut.ready_r[flip_entry][0] = ~dut.ready_r[flip_entry][0];
        STATE_VALID: dut.valid_r[flip_entry] = ~dut.valid_r[flip_entry];
        default: dut.mmio_r[flip_entry] = ~dut.mmio_r[flip_entry];
      endcase
    end
  end

  // reference model
  muop_t       uops         [MAX_UOPS];
  int          num_uops;
  int          order        [NUM_THREADS][$];
  seq_t        next_seq     [NUM_THREADS];
  int          avail_at     [NUM_TAGS];
  bit          rt_ready     [NUM_TAGS];
  poison_t     rt_poison    [NUM_TAGS];
  int          next_tag;
  int          recent_load  [NUM_THREADS][$];
  pend_t       pend         [NUM_MEM_PORTS];
  rpt_pend_t   rpt_q        [$];
  sched_wake_t ext_q        [$];
  sched_wake_t fill_q       [$];
  outcome_e    forced       [int][$];
  seq_t        head_hist    [HIST][NUM_THREADS];
  bit          window_hist  [HIST][NUM_THREADS];
  int          window_pct;
  bit          window_force;
  bit          window_value;
  int          cycle;
  int          errors;
  int          test_errors;
  int          passed;
  int          failed;
  int          total_cancels;
  int          total_issues;
  int          single_writes;

  // written sources that the table read took from this cycle's bus
  int          read_woken;
  int          read_killed;
  int          read_cleared;

  // counts of the last two cycles and the lanes written in them, as dispatch sees them
  int          room_seen   [2];
  int          free_seen   [2];
  int          lanes_sent  [2];
  int          err_reports;
  err_rpt_t    last_err;
  int          iss_errs;
  int          late_reports;
  bit          iss_err_prev;
  bit          hold_prev;

  // knobs of the random traffic
  int          pct_write;
  int          pct_kill;
  int          pct_store;
  int          pct_fence;
  int          pct_miss;
  int          pct_bank;
  int          pct_mmio;
  bit          writes_on;

  task automatic fail(string what);
    errors++;
    test_errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic ptag_t int_tag(int index);
    return {1'b0, PREG_W'(index)};
  endfunction

  function automatic int find_uop(tid_t tid, seq_t seq);
    for (int i = 0; i < order[tid].size(); i++) begin
      if (uops[order[tid][i]].live && (uops[order[tid][i]].seq == seq)) begin
        return order[tid][i];
      end
    end
    return -1;
  endfunction

  task automatic retire_uop(int uid);
    uops[uid].live = 1'b0;
    for (int i = 0; i < order[uops[uid].tid].size(); i++) begin
      if (order[uops[uid].tid][i] == uid) begin
        order[uops[uid].tid].delete(i);
        break;
      end
    end
  endtask

  function automatic int live_count();
    int n;
    n = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      n += order[t].size();
    end
    return n;
  endfunction

  function automatic bit tag_in_use(ptag_t tag);
    for (int t = 0; t < NUM_THREADS; t++) begin
      foreach (order[t][i]) begin
        if (uops[order[t][i]].dst == tag) begin
          return 1'b1;
        end
        for (int s = 0; s < NUM_SRC; s++) begin
          if (uops[order[t][i]].src[s] == tag) begin
            return 1'b1;
          end
        end
      end
      foreach (recent_load[t][i]) begin
        if (uops[recent_load[t][i]].dst == tag) begin
          return 1'b1;
        end
      end
    end
    foreach (ext_q[i]) begin
      if (ext_q[i].tag == tag) return 1'b1;
    end
    foreach (fill_q[i]) begin
      if (fill_q[i].tag == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic ptag_t new_tag();
    ptag_t tag;
    while (tag_in_use(int_tag(next_tag))) begin
      next_tag = (next_tag + 1 >= NUM_TAGS) ? FIRST_TAG : next_tag + 1;
    end
    tag = int_tag(next_tag);
    next_tag = (next_tag + 1 >= NUM_TAGS) ? FIRST_TAG : next_tag + 1;
    avail_at[int'(tag)] = NEVER;
    rt_ready[int'(tag)] = 1'b0;
    rt_poison[int'(tag)] = '0;
    return tag;
  endfunction

  // a source from an older register, an older load of the thread or a new external producer
  function automatic ptag_t pick_src(int thread, int low_delay, int high_delay);
    int kind;
    ptag_t tag;
    kind = rand_range(0, 9);
    if ((kind < 4) && (recent_load[thread].size() != 0)) begin
      int uid;
      uid = recent_load[thread][rand_range(0, recent_load[thread].size() - 1)];
      if (!uops[uid].killed) begin
        return uops[uid].dst;
      end
    end
    if (kind < 6) begin
      return int_tag(rand_range(1, FIRST_TAG - 1));
    end
    tag = new_tag();
    ext_q.push_back('{tag: tag, due: cycle + rand_range(low_delay, high_delay), uid: -1});
    return tag;
  endfunction

  task automatic clear_inputs();
    kill = '0;
    wr_valid = '0;
    wr_uop = '0;
    tb_wake = '0;
    rpt_valid = '0;
    rpt = '0;
    flip_req = 1'b0;
    seq_flip_req = 1'b0;
    state_flip_req = 1'b0;
  endtask

  // one micro-op into the D2 lanes, returns its id
  function automatic int add_uop(int lane, int thread, uop_class_e cls, logic [NUM_SRC-1:0] src_valid,
                                 ptag_t [NUM_SRC-1:0] src, bit dst_valid, bit at_head);
    int uid;
    uid = num_uops++;
    uops[uid] = '{cls: CL_NOP, default: '0};
    uops[uid].live = 1'b1;
    uops[uid].tid = tid_t'(thread);
    uops[uid].seq = next_seq[thread];
    next_seq[thread] = next_seq[thread] + 1'b1;
    uops[uid].rob = rob_idx_t'($urandom);
    uops[uid].cls = cls;
    uops[uid].ctrl = CTRL_W'($urandom);
    uops[uid].imm = $urandom;
    uops[uid].src_valid = src_valid;
    uops[uid].src = src;
    uops[uid].dst_valid = dst_valid;
    uops[uid].dst = dst_valid ? new_tag() : int_tag(0);
    uops[uid].at_head = at_head || (cls == CL_FENCE);
    uops[uid].done[1] = cls != CL_STORE;
    uops[uid].first_issue = NEVER;
    uops[uid].last_issue = NEVER;

    wr_valid[lane] = 1'b1;
    wr_uop[lane].tid = uops[uid].tid;
    wr_uop[lane].rob = uops[uid].rob;
    wr_uop[lane].seq = uops[uid].seq;
    wr_uop[lane].cls = cls;
    wr_uop[lane].ctrl = uops[uid].ctrl;
    wr_uop[lane].imm = uops[uid].imm;
    wr_uop[lane].pc = vaddr_t'($urandom);
    wr_uop[lane].src_valid = src_valid;
    wr_uop[lane].src = src;
    for (int s = 0; s < NUM_SRC; s++) begin
      wr_uop[lane].src_ready[s] = rt_ready[int'(src[s])];
      wr_uop[lane].src_poison[s] = rt_poison[int'(src[s])];
    end
    wr_uop[lane].dst_valid = dst_valid;
    wr_uop[lane].dst = uops[uid].dst;
    wr_uop[lane].at_head = at_head;

    if (kill_hit(kill, uops[uid].tid, uops[uid].seq)) begin
      uops[uid].live   = 1'b0;
      uops[uid].killed = 1'b1;
    end else begin
      order[thread].push_back(uid);
      if ((cls == CL_LOAD) && dst_valid) begin
        recent_load[thread].push_back(uid);
        if (recent_load[thread].size() > 6) begin
          void'(recent_load[thread].pop_front());
        end
      end
    end
    return uid;
  endfunction

  function automatic int add_load(int lane, int thread, ptag_t addr);
    ptag_t [NUM_SRC-1:0] src;
    src = '0;
    src[0] = addr;
    return add_uop(lane, thread, CL_LOAD, NUM_SRC'(1), src, 1'b1, 1'b0);
  endfunction

  function automatic int add_load2(int lane, int thread, ptag_t addr, ptag_t other);
    ptag_t [NUM_SRC-1:0] src;
    src = '0;
    src[0] = addr;
    src[1] = other;
    return add_uop(lane, thread, CL_LOAD, NUM_SRC'(3), src, 1'b1, 1'b0);
  endfunction

  function automatic int add_store(int lane, int thread, ptag_t addr, ptag_t data);
    ptag_t [NUM_SRC-1:0] src;
    src = '0;
    src[0] = addr;
    src[SRC_STORE_DATA] = data;
    return add_uop(lane, thread, CL_STORE, NUM_SRC'(3), src, 1'b0, 1'b0);
  endfunction

  // a thread kill from seq on, applied to the model at once
  task automatic kill_from(int thread, seq_t seq);
    kill[thread].valid = 1'b1;
    kill[thread].seq = seq;
    for (int i = order[thread].size() - 1; i >= 0; i--) begin
      int uid;
      uid = order[thread][i];
      if (seq_killed(uops[uid].seq, seq)) begin
        uops[uid].live   = 1'b0;
        uops[uid].killed = 1'b1;
        order[thread].delete(i);
      end
    end
  endtask

  function automatic outcome_e next_outcome(int uid);
    int r;
    if (forced.exists(uid) && (forced[uid].size() != 0)) begin
      return forced[uid].pop_front();
    end
    if (uops[uid].mmio) begin
      return OUT_MMIO;
    end
    r = rand_range(0, 99);
    if (r < pct_miss) return OUT_MISS;
    if (r < pct_miss + pct_bank) return OUT_BANK;
    if (r < pct_miss + pct_bank + pct_mmio) return OUT_MMIO;
    return OUT_HIT;
  endfunction

  // lsu reports, fills and external wakeups of this cycle
  outcome_e rpt_outcome[NUM_MEM_PORTS];
  int       rpt_uid    [NUM_MEM_PORTS];

  task automatic drive_neighbors();
    int slot;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      rpt_uid[m] = -1;
    end
    for (int i = rpt_q.size() - 1; i >= 0; i--) begin
      if (rpt_q[i].due == cycle) begin
        int uid;
        int m;
        uid = rpt_q[i].uid;
        m = rpt_q[i].port;
        rpt_q.delete(i);
        if (uops[uid].live) begin
          rpt_uid[m] = uid;
          rpt_outcome[m] = next_outcome(uid);
          rpt_valid[m] = 1'b1;
          rpt[m].tid = uops[uid].tid;
          rpt[m].rob = uops[uid].rob;
          rpt[m].seq = uops[uid].seq;
          case (rpt_outcome[m])
            OUT_HIT: rpt[m].kind = LSU_HIT;
            OUT_BANK: rpt[m].kind = LSU_BANK;
            default: rpt[m].kind = LSU_MISS;
          endcase
          rpt[m].mmio = rpt_outcome[m] == OUT_MMIO;
        end
      end
    end

    // one fill a cycle
    for (int i = 0; i < fill_q.size(); i++) begin
      if (fill_q[i].due <= cycle) begin
        tb_wake[W_FILL].valid = 1'b1;
        tb_wake[W_FILL].tag = fill_q[i].tag;
        avail_at[int'(fill_q[i].tag)] = cycle + 3;
        fill_q.delete(i);
        break;
      end
    end

    // external producers on the integer slots, poison free
    slot = 0;
    for (int i = ext_q.size() - 1; i >= 0; i--) begin
      if ((ext_q[i].due <= cycle) && (slot < NUM_EXT_WAKE)) begin
        tb_wake[W_ALU0+slot].valid = 1'b1;
        tb_wake[W_ALU0+slot].tag = ext_q[i].tag;
        avail_at[int'(ext_q[i].tag)] = cycle + 3;
        ext_q.delete(i);
        slot++;
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      head_seq[t] = (order[t].size() != 0) ? uops[order[t][0]].seq : next_seq[t];
      if (window_force) begin
        window_empty[t] = window_value;
      end else begin
        window_empty[t] = rand_range(0, 99) < window_pct;
      end
      head_hist[cycle%HIST][t] = head_seq[t];
      window_hist[cycle%HIST][t] = window_empty[t];
    end
  endtask

  // checks and model updates from the outputs of this cycle
  task automatic observe();
    // confirmations of last cycle's packets
    for (int p = 0; p < NUM_MEM_PORTS; p++) begin
      if (iss_cancel[p] && !pend[p].valid) begin
        fail($sformatf("cancel on port %0d with no packet last cycle", p));
      end
      if (pend[p].valid) begin
        int uid;
        uid = pend[p].uid;
        if (pend[p].expect_cancel && !iss_cancel[p]) begin
          fail($sformatf("seq %0d issued on a cancelled source and was not cancelled",
                         uops[uid].seq));
        end
        if (!pend[p].expect_cancel && iss_cancel[p]) begin
          fail($sformatf("seq %0d cancelled with every source available", uops[uid].seq));
        end
        if (uops[uid].live) begin
          uops[uid].pending[pend[p].part] = 1'b0;
          if (iss_cancel[p]) begin
            uops[uid].cancels++;
            total_cancels++;
          end else begin
            uops[uid].done[pend[p].part] = 1'b1;
            uops[uid].last_issue = cycle - 1;
            if (uops[uid].cls == CL_LOAD) begin
              uops[uid].wait_rpt = 1'b1;
              rpt_q.push_back('{uid: uid, port: p, due: cycle - 1 + LSU_RPT_LAT});
            end else if (uops[uid].done == 2'b11) begin
              retire_uop(uid);
            end
          end
        end
        pend[p].valid = 1'b0;
      end
    end

    // lsu reports of this cycle
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      int uid;
      uid = rpt_uid[m];
      if ((uid >= 0) && uops[uid].live) begin
        uops[uid].wait_rpt = 1'b0;
        case (rpt_outcome[m])
          OUT_HIT: begin
            avail_at[int'(uops[uid].dst)] = cycle;
            retire_uop(uid);
          end
          OUT_BANK: uops[uid].done[0] = 1'b0;
          OUT_MMIO: begin
            if (uops[uid].mmio) begin
              fill_q.push_back('{tag: uops[uid].dst, due: cycle + rand_range(1, 6), uid: uid});
              retire_uop(uid);
            end else begin
              uops[uid].mmio = 1'b1;
              uops[uid].done[0] = 1'b0;
            end
          end
          default: begin
            fill_q.push_back('{tag: uops[uid].dst, due: cycle + rand_range(2, 12), uid: uid});
            retire_uop(uid);
          end
        endcase
      end
    end

    // packets of this cycle
    for (int p = 0; p < NUM_MEM_PORTS; p++) begin
      if (iss_valid[p]) begin
        int uid;
        int part;
        int sel;
        uid = find_uop(iss_pkt[p].tid, iss_pkt[p].seq);
        if (uid < 0) begin
          fail($sformatf("port %0d issued seq %0d, which is not live", p, iss_pkt[p].seq));
          continue;
        end
        part = (iss_pkt[p].part == PART_STD) ? 1 : 0;
        if ((uops[uid].cls == CL_STORE) == (iss_pkt[p].part == PART_WHOLE)) begin
          fail($sformatf("seq %0d issued with part %0d", uops[uid].seq, iss_pkt[p].part));
        end
        if (uops[uid].done[part] || uops[uid].pending[part] || uops[uid].wait_rpt) begin
          fail($sformatf("seq %0d part %0d issued twice", uops[uid].seq, part));
        end
        if ((iss_pkt[p].rob != uops[uid].rob) || (iss_pkt[p].cls != uops[uid].cls)
            || (iss_pkt[p].ctrl != uops[uid].ctrl) || (iss_pkt[p].imm != uops[uid].imm)
            || (iss_pkt[p].src != uops[uid].src) || (iss_pkt[p].pc != '0)
            || (iss_pkt[p].src_valid != (uops[uid].src_valid & mem_part_srcs(iss_pkt[p].part)))
            || (iss_pkt[p].dst_valid != uops[uid].dst_valid)
            || (uops[uid].dst_valid && (iss_pkt[p].dst != uops[uid].dst))) begin
          fail($sformatf("seq %0d packet fields differ from what was written", uops[uid].seq));
        end

        // execute-at-head is judged in the cycle before select
        sel = (cycle + HIST - 3) % HIST;
        if ((uops[uid].at_head || uops[uid].mmio)
            && !((head_hist[sel][uops[uid].tid] == uops[uid].seq)
                 && window_hist[sel][uops[uid].tid])) begin
          fail($sformatf("seq %0d issued away from the head", uops[uid].seq));
        end

        pend[p] = '{valid: 1'b1, uid: uid, part: part, expect_cancel: 1'b0};
        for (int s = 0; s < NUM_SRC; s++) begin
          if (iss_pkt[p].src_valid[s] && (avail_at[int'(iss_pkt[p].src[s])] > cycle)) begin
            pend[p].expect_cancel = 1'b1;
            if ($test$plusargs("trace")) begin
              $display("cycle %0d: seq %0d part %0d source %0d tag %0d not available (%0d) poison %b",
                       cycle, uops[uid].seq, part, s, iss_pkt[p].src[s],
                       avail_at[int'(iss_pkt[p].src[s])], iss_poison[p]);
            end
          end
        end
        uops[uid].pending[part] = 1'b1;
        uops[uid].issues++;
        total_issues++;
        if (uops[uid].first_issue == NEVER) begin
          uops[uid].first_issue = cycle;
        end
      end
    end

    // a payload report follows its issue-time error by one cycle
    if (err.valid) begin
      err_reports++;
      last_err = err;
      if (!iss_err_prev) begin
        late_reports++;
      end
    end
    if (iss_err) begin
      iss_errs++;
    end

    // a packet register loaded under an issue hold holds no packet
    for (int p = 0; p < NUM_MEM_PORTS; p++) begin
      if (iss_valid[p] && hold_prev) begin
        fail($sformatf("port %0d issued after a cycle of issue hold", p));
      end
    end

    // ready table as the rename stage would hold it
    for (int k = 0; k < NUM_WAKE; k++) begin
      if (wake[k].valid && !(|(wake[k].poison & poison_kill))) begin
        rt_ready[int'(wake[k].tag)] = 1'b1;
        rt_poison[int'(wake[k].tag)] = wake[k].poison & ~poison_clear;
      end
    end
    for (int i = 0; i < NUM_TAGS; i++) begin
      if (|(rt_poison[i] & poison_kill)) begin
        rt_ready[i]  = 1'b0;
        rt_poison[i] = '0;
      end else begin
        rt_poison[i] &= ~poison_clear;
      end
    end
  endtask

  `include "dv/unit/iq_source_read.svh"

  // D2 read of the written sources from the ready table and this cycle's bus
  task automatic table_read();
    for (int l = 0; l < RENAME_W; l++) begin
      if (!wr_valid[l]) continue;
      for (int s = 0; s < NUM_SRC; s++) begin
        logic    ready;
        logic    hit;
        poison_t poison;
        poison_t woken;
        if (!wr_uop[l].src_valid[s]) continue;
        ready = wr_uop[l].src_ready[s];
        poison = ready ? wr_uop[l].src_poison[s] : '0;
        hit = 1'b0;
        woken = '0;
        for (int k = 0; k < NUM_WAKE; k++) begin
          if (wake[k].valid && (wake[k].tag == wr_uop[l].src[s])) begin
            hit = 1'b1;
            woken |= wake[k].poison;
          end
        end
        case (source_read(hit, woken, poison_kill, poison_clear, ready, poison))
          SRC_WOKEN: read_woken++;
          SRC_KILLED: read_killed++;
          SRC_CLEARED: read_cleared++;
          default: ;
        endcase
        wr_uop[l].src_ready[s] = ready;
        wr_uop[l].src_poison[s] = poison;
      end
    end
  endtask

  // one cycle: inputs are already driven, outputs are checked at mid-cycle
  task automatic step();
    drive_neighbors();
    #4;
    table_read();
    observe();
    iss_err_prev = iss_err;
    hold_prev = iss_hold;
    @(posedge clk);
    #1;
    cycle++;
    clear_inputs();
  endtask

  task automatic model_reset();
    num_uops = 0;
    next_tag = FIRST_TAG;
    for (int t = 0; t < NUM_THREADS; t++) begin
      order[t].delete();
      recent_load[t].delete();
      next_seq[t] = seq_t'($urandom);
    end
    for (int i = 0; i < NUM_TAGS; i++) begin
      avail_at[i]  = (i < FIRST_TAG) ? 0 : NEVER;
      rt_ready[i]  = i < FIRST_TAG;
      rt_poison[i] = '0;
    end
    for (int p = 0; p < NUM_MEM_PORTS; p++) begin
      pend[p] = '{default: '0};
    end
    rpt_q.delete();
    ext_q.delete();
    fill_q.delete();
    forced.delete();
    window_pct = 50;
    window_force = 1'b0;
    total_cancels = 0;
    total_issues = 0;
    read_woken = 0;
    read_killed = 0;
    read_cleared = 0;
    err_reports = 0;
    iss_errs = 0;
    late_reports = 0;
    iss_err_prev = 1'b0;
    hold_prev = 1'b0;
  endtask

  task automatic do_reset();
    clear_inputs();
    iss_hold = 1'b0;
    replay_limit = '0;
    replay_backoff = '0;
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
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %0d mismatches", name, test_errors);
    end
  endtask

  // run until the model holds nothing, then check the queue is empty
  task automatic drain(string name, int limit);
    int start;
    start = cycle;
    while (((live_count() != 0) || (fill_q.size() != 0) || (ext_q.size() != 0))
           && (cycle - start < limit)) begin
      step();
    end
    step();
    step();
    if (live_count() != 0) begin
      fail($sformatf("%s: %0d micro-ops never finished", name, live_count()));
      for (int t = 0; t < NUM_THREADS; t++) begin
        foreach (order[t][i]) begin
          if (i < 4) begin
            $display("  stuck seq %0d cls %0d done %b wait %0d mmio %0d issues %0d", uops[order[t][i]].seq,
                     uops[order[t][i]].cls, uops[order[t][i]].done, uops[order[t][i]].wait_rpt,
                     uops[order[t][i]].mmio, uops[order[t][i]].issues);
          end
        end
      end
    end
    if (free_cnt != IQ_CNT_W'(IQ_MEM_DEPTH)) begin
      fail($sformatf("%s: free count %0d after the drain", name, free_cnt));
    end
    if (free_entries != IQ_CNT_W'(IQ_MEM_DEPTH)) begin
      fail($sformatf("%s: %0d free entries after the drain", name, free_entries));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (thread_cnt[t] != '0) begin
        fail($sformatf("%s: thread %0d count %0d after the drain", name, t, thread_cnt[t]));
      end
    end
  endtask

  function automatic ptag_t ready_tag();
    return int_tag(rand_range(1, FIRST_TAG - 1));
  endfunction

  // an external producer woken in the given cycle
  function automatic ptag_t ext_tag(int due);
    ptag_t tag;
    tag = new_tag();
    ext_q.push_back('{tag: tag, due: due, uid: -1});
    return tag;
  endfunction

  // loads issued from spec_from on and those of them woken in the next cycle, sampled at the
  // clock edge
  bit                        spec_watch;
  int                        spec_from;
  int                        spec_loads;
  int                        spec_woken;
  logic  [NUM_MEM_PORTS-1:0] load_prev;
  ptag_t [NUM_MEM_PORTS-1:0] load_tag_prev;

  always @(posedge clk) begin
    if (rst_n && spec_watch) begin
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        if (load_prev[p] && (cycle > spec_from)) begin
          spec_loads++;
          if (mem_wake[p].valid && (mem_wake[p].tag == load_tag_prev[p])
              && (mem_wake[p].poison != '0)) begin
            spec_woken++;
          end
        end
        load_prev[p] = iss_valid[p] && (iss_pkt[p].cls == CL_LOAD) && iss_pkt[p].dst_valid;
        load_tag_prev[p] = iss_pkt[p].dst;
      end
    end else begin
      load_prev = '0;
    end
  end

  // directed tests
  task automatic test_store_split();
    int s0;
    int s1;
    start_test();
    s0 = add_store(0, 0, ext_tag(cycle + 2), ext_tag(cycle + 12));
    s1 = add_store(1, 0, ext_tag(cycle + 14), ext_tag(cycle + 3));
    step();
    repeat (8) step();
    if (!uops[s0].done[0] || uops[s0].done[1]) begin
      fail("store 0: address part should be issued alone");
    end
    if (uops[s1].done[0] || !uops[s1].done[1]) begin
      fail("store 1: data part should be issued alone");
    end
    if (free_cnt == IQ_CNT_W'(IQ_MEM_DEPTH)) begin
      fail("a half-issued store left its entry");
    end
    drain("store_split", 200);
    if (uops[s0].issues != 2 || uops[s1].issues != 2) begin
      fail("each store part issues exactly once");
    end
    end_test("store_split");
  endtask

  task automatic test_age_order();
    int  uid   [8];
    int  issued[$];
    start_test();
    for (int l = 0; l < RENAME_W; l++) begin
      uid[l] = add_load(l, 0, ready_tag());
    end
    step();
    for (int l = 0; l < RENAME_W; l++) begin
      uid[RENAME_W+l] = add_load(l, 0, ready_tag());
    end
    for (int c = 0; c < 20; c++) begin
      step();
    end
    for (int i = 0; i < 8; i++) begin
      for (int j = i + 1; j < 8; j++) begin
        if (uops[uid[j]].first_issue < uops[uid[i]].first_issue) begin
          fail($sformatf("load %0d issued before the older load %0d", j, i));
        end
      end
    end
    for (int i = 0; i < 8; i += 2) begin
      if (uops[uid[i]].first_issue != uops[uid[i+1]].first_issue) begin
        fail($sformatf("loads %0d and %0d should issue together", i, i + 1));
      end
    end
    if (uops[uid[0]].first_issue != uops[uid[2]].first_issue - 1) begin
      fail("ready loads do not issue two a cycle");
    end
    drain("age_order", 200);
    end_test("age_order");
  endtask

  // a missed load with dependents at issue, in payload, in select and waiting in the queue
  task automatic test_poison_stages();
    int load;
    int dep[4];
    int t0;
    start_test();
    t0 = cycle;
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_MISS};
    step();
    // the load issues in t0+3 and wakes in t0+4, its report is in t0+7
    dep[0] = add_load(0, 0, uops[load].dst);
    dep[1] = add_load2(1, 0, uops[load].dst, ext_tag(t0 + 5));
    dep[2] = add_load2(2, 0, uops[load].dst, ext_tag(t0 + 6));
    dep[3] = add_load2(3, 0, uops[load].dst, ext_tag(t0 + 9));
    drain("poison_stages", 200);
    if (uops[dep[0]].cancels != 1) begin
      fail($sformatf("dependent at issue: %0d cancels, expected 1", uops[dep[0]].cancels));
    end
    for (int d = 1; d < 4; d++) begin
      if (uops[dep[d]].cancels != 0) begin
        fail($sformatf("dependent %0d was issued on the missed load", d));
      end
      if (uops[dep[d]].first_issue < t0 + 8) begin
        fail($sformatf("dependent %0d issued before the fill", d));
      end
    end
    end_test("poison_stages");
  endtask

  // true in the cycle whose inputs carry the load's report
  function automatic bit report_now(int uid);
    foreach (rpt_q[i]) begin
      if ((rpt_q[i].uid == uid) && (rpt_q[i].due == cycle)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A miss or a bank conflict cancels the load's dependent chain and nothing else. The
  // dependent written in the report cycle reads the load's destination through the table,
  // whose read applies the report of that cycle.
  task automatic test_chain(outcome_e kind, string name);
    int load;
    int other;
    int dep;
    int grand;
    int late;
    int start;
    start_test();
    load = add_load(0, 0, ready_tag());
    forced[load] = '{kind, OUT_HIT};
    other = add_load(1, 0, ready_tag());
    step();
    dep = add_load(0, 0, uops[load].dst);
    grand = add_load(1, 0, uops[dep].dst);
    start = cycle;
    while (!report_now(load) && (cycle - start < 20)) begin
      step();
    end
    if (!report_now(load)) begin
      fail($sformatf("%s: no report of the load", name));
    end
    late = add_load(0, 0, uops[load].dst);
    drain(name, 200);
    if (uops[dep].cancels != 1) begin
      fail($sformatf("%s: dependent cancelled %0d times, expected 1", name, uops[dep].cancels));
    end
    if ((uops[other].cancels != 0) || (uops[grand].cancels != 0) || (uops[late].cancels != 0)) begin
      fail($sformatf("%s: cancels outside the chain (%0d, %0d, %0d)", name, uops[other].cancels,
                     uops[grand].cancels, uops[late].cancels));
    end
    if (uops[late].first_issue <= uops[load].last_issue) begin
      fail($sformatf("%s: dependent written in the report cycle issued before its load", name));
    end
    if ((kind == OUT_BANK) && (uops[load].issues != 2)) begin
      fail($sformatf("%s: load issued %0d times, expected 2", name, uops[load].issues));
    end
    end_test(name);
  endtask

  // A load cancelled on a missed parent kills its own bit as well. Its dependent, written in
  // that cycle, waits for the reissue and is never cancelled.
  task automatic test_cancelled_parent();
    int load;
    int dep;
    int child;
    int start;
    start_test();
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_MISS};
    step();
    dep = add_load(0, 0, uops[load].dst);
    forced[dep] = '{OUT_HIT};
    start = cycle;
    while ((pend[0].uid != dep || !pend[0].valid) && (pend[1].uid != dep || !pend[1].valid)
           && (cycle - start < 20)) begin
      step();
    end
    child = add_load(0, 0, uops[dep].dst);
    drain("cancelled_parent", 200);
    if (uops[dep].cancels != 1) begin
      fail($sformatf("cancelled_parent: parent cancelled %0d times, expected 1", uops[dep].cancels));
    end
    if (uops[child].cancels != 0) begin
      fail($sformatf("cancelled_parent: child cancelled %0d times", uops[child].cancels));
    end
    if (uops[child].first_issue <= uops[dep].last_issue) begin
      fail("cancelled_parent: child issued before its parent's reissue");
    end
    end_test("cancelled_parent");
  endtask

  // two bank conflicts cancel the dependent twice, then it waits for the hit report
  task automatic test_backoff();
    int load;
    int dep;
    start_test();
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_BANK, OUT_BANK, OUT_HIT};
    step();
    dep = add_load(0, 0, uops[load].dst);
    drain("backoff", 200);
    if (uops[load].issues != 3) begin
      fail($sformatf("load issued %0d times, expected 3", uops[load].issues));
    end
    if (uops[dep].cancels != 2) begin
      fail($sformatf("dependent cancelled %0d times, expected 2", uops[dep].cancels));
    end
    if (uops[dep].last_issue < uops[load].last_issue + LSU_RPT_LAT + 1) begin
      fail("backed-off dependent issued before the hit report");
    end
    end_test("backoff");
  endtask

  // two poison kills in an interval of a limit of 2 turn speculation off for 16 cycles
  task automatic test_rate_backoff();
    int load[3];
    int dep;
    int off_cycle;
    start_test();
    replay_limit = 8'd2;
    replay_backoff = 8'd1;
    load[0] = add_load(0, 0, ready_tag());
    load[1] = add_load(1, 0, ready_tag());
    forced[load[0]] = '{OUT_MISS};
    forced[load[1]] = '{OUT_BANK, OUT_BANK, OUT_HIT};
    step();
    off_cycle = -1;
    for (int c = 0; c < 20; c++) begin
      step();
      if (!spec_en && (off_cycle < 0)) begin
        off_cycle = cycle;
      end
    end
    if (off_cycle < 0) begin
      fail("speculation stayed on after two poison kills");
    end
    load[2] = add_load(0, 0, ready_tag());
    forced[load[2]] = '{OUT_HIT};
    step();
    dep = add_load(0, 0, uops[load[2]].dst);
    repeat (14) step();
    if (uops[dep].first_issue != uops[load[2]].last_issue + LSU_RPT_LAT + 3) begin
      fail($sformatf("dependent of a non-speculative load issued %0d cycles after it",
                     uops[dep].first_issue - uops[load[2]].last_issue));
    end
    repeat (16) step();
    if (!spec_en) begin
      fail("speculation did not come back after 16 cycles");
    end
    drain("rate_backoff", 200);
    replay_limit = '0;
    end_test("rate_backoff");
  endtask

  // A dense stream of independent loads keeps both ports issuing a load in nearly every cycle.
  // Two misses turn speculation off for 16 cycles, and from three cycles after it is back every
  // load must be woken speculatively in the cycle after its packet.
  task automatic test_spec_back();
    int load;
    int written;
    int on_cycle;
    bit was_off;
    start_test();
    replay_limit = 8'd2;
    replay_backoff = 8'd1;
    window_pct = 100;
    room_seen = '{0, 0};
    lanes_sent = '{0, 0};
    spec_from = NEVER;
    spec_loads = 0;
    spec_woken = 0;
    spec_watch = 1'b1;
    written = 0;
    on_cycle = -1;
    was_off = 1'b0;
    for (int c = 0; c < 200; c++) begin
      int n;
      n = 0;
      if ((c < 160) && (room_seen[0] >= lanes_sent[0] + lanes_sent[1] + 2)) begin
        n = 2;
        for (int l = 0; l < n; l++) begin
          load = add_load(l, 0, ready_tag());
          if ((written == 0) || (written == 4)) begin
            forced[load] = '{OUT_MISS};
          end
          written++;
        end
      end
      room_seen[0]  = room_seen[1];
      lanes_sent[0] = lanes_sent[1];
      room_seen[1]  = int'(free_cnt);
      lanes_sent[1] = n;
      step();
      was_off |= !spec_en;
      if (was_off && spec_en && (on_cycle < 0)) begin
        on_cycle = cycle;
        spec_from = cycle + LSU_RPT_LAT - 1;
      end
    end
    spec_watch = 1'b0;
    if (!was_off) begin
      fail("speculation never went off");
    end else if (on_cycle < 0) begin
      fail("speculation did not come back");
    end
    if (spec_loads < 64) begin
      fail($sformatf("only %0d loads issued after speculation came back", spec_loads));
    end
    if (spec_woken != spec_loads) begin
      fail($sformatf("%0d of %0d loads after speculation came back were not woken speculatively",
                     spec_loads - spec_woken, spec_loads));
    end
    $display("spec_back: speculation back in cycle %0d, %0d loads after it, %0d woken speculatively",
             on_cycle, spec_loads, spec_woken);
    drain("spec_back", 200);
    replay_limit = '0;
    end_test("spec_back");
  endtask

  // the first mmio report holds the load until it is at the head with an empty window
  task automatic test_mmio();
    int older;
    int load;
    int open_cycle;
    start_test();
    window_force = 1'b1;
    window_value = 1'b0;
    older = add_load(0, 0, ext_tag(cycle + 40));
    load = add_load(1, 0, ready_tag());
    forced[load] = '{OUT_MMIO, OUT_MMIO};
    repeat (30) step();
    if (uops[load].issues != 1 || !uops[load].mmio) begin
      fail($sformatf("mmio load issued %0d times before its head turn", uops[load].issues));
    end
    repeat (30) step();
    if (uops[load].issues != 1) begin
      fail("mmio load issued with the window not empty");
    end
    window_value = 1'b1;
    open_cycle = cycle;
    drain("mmio", 200);
    if (uops[load].issues != 2 || uops[load].last_issue < open_cycle) begin
      fail("mmio load did not issue once more at the head");
    end
    if (uops[older].live) begin
      fail("older load did not finish");
    end
    window_force = 1'b0;
    end_test("mmio");
  endtask

  task automatic test_bank();
    int load;
    start_test();
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_BANK, OUT_BANK, OUT_HIT};
    drain("bank", 100);
    if (uops[load].issues != 3) begin
      fail($sformatf("bank-conflict load issued %0d times, expected 3", uops[load].issues));
    end
    end_test("bank");
  endtask

  // a flipped payload bit is reported, not issued, and the entry is dropped
  task automatic test_parity();
    int load;
    int entry;
    start_test();
    load = add_load(0, 0, ext_tag(cycle + 6));
    step();
    entry = -1;
    for (int e = 0; e < IQ_MEM_DEPTH; e++) begin
      if (dut.valid_r[e] && (dut.entry_r[e].core.seq == uops[load].seq)) begin
        entry = e;
      end
    end
    flip_entry = entry;
    flip_req = 1'b1;
    if ($test$plusargs("verbose")) begin
      $display("flip entry %0d", entry);
    end
    step();
    repeat (19) step();
    if (uops[load].issues != 0) begin
      fail("a load with a flipped payload issued");
    end
    if (err_reports != 1) begin
      fail($sformatf("%0d parity reports, expected 1", err_reports));
    end else if ((last_err.src != ES_IQ_PAYLOAD) || last_err.tid_known
                 || (last_err.index[7:6] != 2'(Q_MEM)) || last_err.index[5]
                 || (int'(last_err.index[4:0]) != entry)) begin
      fail($sformatf("parity report %p does not name port 0 entry %0d", last_err, entry));
    end
    if (thread_cnt[0] != '0) begin
      fail("the bad entry was kept");
    end
    if ((iss_errs != 1) || (late_reports != 0)) begin
      fail($sformatf("%0d issue errors and %0d reports without one", iss_errs, late_reports));
    end
    retire_uop(load);
    drain("parity", 50);
    end_test("parity");
  endtask

  // two loads ready together go to MEM0 and MEM1, so the younger one's bad word names port 1
  task automatic test_parity_port1();
    int older;
    int younger;
    int entry;
    ptag_t addr;
    start_test();
    addr = ext_tag(cycle + 6);
    older = add_load(0, 0, addr);
    younger = add_load(1, 0, addr);
    step();
    entry = -1;
    for (int e = 0; e < IQ_MEM_DEPTH; e++) begin
      if (dut.valid_r[e] && (dut.entry_r[e].core.seq == uops[younger].seq)) begin
        entry = e;
      end
    end
    flip_entry = entry;
    flip_req = 1'b1;
    step();
    repeat (19) step();
    if (uops[younger].issues != 0) begin
      fail("a load with a flipped payload issued");
    end
    if (uops[older].issues != 1) begin
      fail($sformatf("the older load issued %0d times, expected 1", uops[older].issues));
    end
    if (err_reports != 1) begin
      fail($sformatf("%0d parity reports, expected 1", err_reports));
    end else if ((last_err.src != ES_IQ_PAYLOAD) || last_err.tid_known
                 || (last_err.index[7:6] != 2'(Q_MEM)) || !last_err.index[5]
                 || (int'(last_err.index[4:0]) != entry)) begin
      fail($sformatf("parity report %p does not name port 1 entry %0d", last_err, entry));
    end
    retire_uop(younger);
    drain("parity_port1", 50);
    end_test("parity_port1");
  endtask

  function automatic int entry_of(int uid);
    for (int e = 0; e < IQ_MEM_DEPTH; e++) begin
      if (dut.valid_r[e] && (dut.entry_r[e].core.seq == uops[uid].seq)) begin
        return e;
      end
    end
    return -1;
  endfunction

  task automatic wait_issued(int uid, int limit);
    for (int c = 0; c < limit && !uops[uid].wait_rpt; c++) begin
      step();
    end
    if (!uops[uid].wait_rpt) begin
      fail($sformatf("seq %0d did not issue", uops[uid].seq));
    end
  endtask

  function automatic bit names_entry(err_rpt_t rpt, int entry);
    return (rpt.src == ES_IQ_PAYLOAD) && !rpt.tid_known && (rpt.index[7:6] == 2'(Q_MEM))
           && (int'(rpt.index[4:0]) == entry);
  endfunction

  // Loads ready in every stage meet an issue hold of a few cycles. Nothing issues from a
  // cycle of hold, and every load issues once after it.
  task automatic test_iss_hold();
    int uid[2*RENAME_W];
    start_test();
    for (int k = 0; k < 4; k++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        uid[l] = add_load(l, 0, ready_tag());
      end
      step();
      for (int l = 0; l < RENAME_W; l++) begin
        uid[RENAME_W+l] = add_load(l, 0, ready_tag());
      end
      for (int c = 0; c < k; c++) begin
        step();
      end
      iss_hold = 1'b1;
      repeat (2 + k) step();
      iss_hold = 1'b0;
      drain($sformatf("iss_hold %0d", k), 200);
      for (int i = 0; i < 2 * RENAME_W; i++) begin
        if (uops[uid[i]].issues != 1) begin
          fail($sformatf("seq %0d issued %0d times", uops[uid[i]].seq, uops[uid[i]].issues));
        end
      end
    end
    if (iss_errs != 0) begin
      fail("issue error without a fault");
    end
    end_test("iss_hold");
  endtask

  // a flipped sequence number of a load waiting for its report is reported and its entry
  // freed before the report can use it
  task automatic test_wait_flip();
    int load;
    int entry;
    start_test();
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_HIT};
    step();
    entry = entry_of(load);
    flip_entry = entry;
    wait_issued(load, 20);
    seq_flip_req = 1'b1;
    repeat (3) step();
    if (err_reports != 1) begin
      fail($sformatf("%0d parity reports, expected 1", err_reports));
    end else if (!names_entry(last_err, entry)) begin
      fail($sformatf("parity report %p does not name entry %0d", last_err, entry));
    end
    if (thread_cnt[0] != '0) begin
      fail("the waiting load with a bad entry was kept");
    end
    if (iss_errs != 0) begin
      fail("a fault found in the wait raised an issue error");
    end
    retire_uop(load);
    drain("wait_flip", 50);
    if (uops[load].issues != 1) begin
      fail($sformatf("load issued %0d times, expected 1", uops[load].issues));
    end
    end_test("wait_flip");
  endtask

  // A flipped report slot matches no entry. The load stays until the kill of the recovery.
  task automatic test_ring_flip();
    int load;
    int entry;
    int slots;
    start_test();
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_BANK};
    step();
    entry = entry_of(load);
    wait_issued(load, 20);
    slots = 0;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      for (int k = 0; k < LSU_RPT_LAT; k++) begin
        if (dut.ring_r[m][k].valid && (int'(dut.ring_r[m][k].index) == entry)) begin
          dut.ring_r[m][k].index[0] = ~dut.ring_r[m][k].index[0];
          slots++;
        end
      end
    end
    if (slots != 1) begin
      fail($sformatf("%0d report slots name the load", slots));
    end
    repeat (LSU_RPT_LAT + 2) step();
    if (err_reports != 1) begin
      fail($sformatf("%0d parity reports, expected 1", err_reports));
    end else if ((last_err.src != ES_IQ_PAYLOAD) || (last_err.index[7:6] != 2'(Q_MEM))) begin
      fail($sformatf("report %p is not a memory payload report", last_err));
    end
    if ((thread_cnt[0] != 1) || ((dut.done_r[0] & dut.valid_r) != (IQ_MEM_DEPTH'(1) << entry))) begin
      fail($sformatf("a report from a bad slot changed an entry (count %0d, done %b, valid %b)",
                     thread_cnt[0], dut.done_r[0], dut.valid_r));
    end
    kill_from(0, uops[load].seq);
    drain("ring_flip", 50);
    if (uops[load].issues != 1) begin
      fail($sformatf("load issued %0d times, expected 1", uops[load].issues));
    end
    end_test("ring_flip");
  endtask

  // steps until the entry is in a packet register, looked at in the first half of a cycle
  task automatic step_to_packet(int entry, int limit);
    bit found;
    found = 1'b0;
    for (int c = 0; c < limit && !found; c++) begin
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        found |= dut.pkt_valid_r[p] && dut.pkt_grant_r[p][entry];
      end
      if (!found) begin
        step();
      end
    end
    if (!found) begin
      fail($sformatf("entry %0d never reached a packet register", entry));
    end
  endtask

  function automatic int slots_naming(int entry);
    int n;
    n = 0;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      for (int k = 0; k < LSU_RPT_LAT; k++) begin
        if (dut.ring_r[m][k].valid && (int'(dut.ring_r[m][k].index) == entry)) begin
          n++;
        end
      end
    end
    return n;
  endfunction

  // A flip found in the packet stage frees the entry while its load still issues. The load
  // must get no report slot, so its report, which the LSU sends here, acts on nothing.
  task automatic test_pkt_flip();
    int load;
    int entry;
    start_test();
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_BANK};
    step();
    entry = entry_of(load);
    flip_entry = entry;
    step_to_packet(entry, 20);
    seq_flip_req = 1'b1;
    step();
    if (slots_naming(entry) != 0) begin
      fail("a load released in its packet stage kept its report slot");
    end
    repeat (LSU_RPT_LAT + 4) step();
    if (err_reports != 1) begin
      fail($sformatf("%0d parity reports, expected 1", err_reports));
    end else if (!names_entry(last_err, entry)) begin
      fail($sformatf("parity report %p does not name entry %0d", last_err, entry));
    end
    if ((iss_errs != 0) || dut.valid_r[entry]) begin
      fail($sformatf("%0d issue errors, entry valid %0d", iss_errs, dut.valid_r[entry]));
    end
    if (uops[load].issues != 1) begin
      fail($sformatf("load issued %0d times, expected 1", uops[load].issues));
    end
    retire_uop(load);
    drain("pkt_flip", 50);
    end_test("pkt_flip");
  endtask

  // after a flip of an issue state bit: one report naming the entry, no issue error, the
  // entry freed with its report slots, and the micro-op issued as often as given
  task automatic check_state_flip(string name, int uid, int entry, int issues);
    if (err_reports != 1) begin
      fail($sformatf("%s: %0d parity reports, expected 1", name, err_reports));
    end else if (!names_entry(last_err, entry)) begin
      fail($sformatf("%s: parity report %p does not name entry %0d", name, last_err, entry));
    end
    if (iss_errs != 0) begin
      fail($sformatf("%s: %0d issue errors", name, iss_errs));
    end
    if (dut.valid_r[entry] || (slots_naming(entry) != 0)) begin
      fail($sformatf("%s: entry valid %0d with %0d report slots", name, dut.valid_r[entry],
                     slots_naming(entry)));
    end
    if (uops[uid].issues != issues) begin
      fail($sformatf("%s: issued %0d times, expected %0d", name, uops[uid].issues, issues));
    end
    retire_uop(uid);
    drain(name, 50);
    window_force = 1'b0;
    end_test(name);
  endtask

  // a done bit of a load that waits for its report, cleared, would issue the load again
  task automatic test_done_wait(int field);
    int load;
    int entry;
    string name;
    start_test();
    name = $sformatf("done_wait %0d", field);
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_HIT};
    step();
    entry = entry_of(load);
    flip_entry = entry;
    wait_issued(load, 20);
    state_field = field;
    state_flip_req = 1'b1;
    step();
    repeat (LSU_RPT_LAT + 4) step();
    check_state_flip(name, load, entry, 1);
  endtask

  // done set in a load that has not issued would leave it waiting for a report forever
  task automatic test_done_early();
    int load;
    int entry;
    start_test();
    load = add_load(0, 0, ext_tag(cycle + 30));
    step();
    entry = entry_of(load);
    flip_entry = entry;
    step();
    state_field = STATE_DONE_A;
    state_flip_req = 1'b1;
    step();
    repeat (6) step();
    check_state_flip("done_early", load, entry, 0);
  endtask

  // the address ready bit set in a load that waits for it would issue the load early
  task automatic test_ready_set();
    int load;
    int entry;
    start_test();
    load = add_load(0, 0, ext_tag(cycle + 30));
    step();
    entry = entry_of(load);
    flip_entry = entry;
    step();
    state_field = STATE_READY;
    state_flip_req = 1'b1;
    step();
    repeat (6) step();
    check_state_flip("ready_set", load, entry, 0);
  endtask

  // the address ready bit cleared in a store whose data part waits would leave it waiting
  task automatic test_ready_clear();
    int store;
    int entry;
    start_test();
    store = add_store(0, 0, ready_tag(), ext_tag(cycle + 30));
    step();
    entry = entry_of(store);
    flip_entry = entry;
    for (int c = 0; c < 20 && !uops[store].done[0]; c++) begin
      step();
    end
    state_field = STATE_READY;
    state_flip_req = 1'b1;
    step();
    repeat (6) step();
    check_state_flip("ready_clear", store, entry, 1);
  endtask

  // the valid bit set in the entry of a load that has left would revive it
  task automatic test_valid_set();
    int load;
    int entry;
    start_test();
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_HIT};
    step();
    entry = entry_of(load);
    flip_entry = entry;
    wait_issued(load, 20);
    for (int c = 0; c < 20 && dut.valid_r[entry]; c++) begin
      step();
    end
    // the registered thread count disagrees with the valid bits for one edge
    $assertoff;
    state_field = STATE_VALID;
    state_flip_req = 1'b1;
    step();
    step();
    $asserton;
    repeat (5) step();
    check_state_flip("valid_set", load, entry, 1);
  endtask

  // done set in the data part of a store whose address part has issued would free the entry
  // without the data part
  task automatic test_done_store();
    int store;
    int entry;
    start_test();
    store = add_store(0, 0, ready_tag(), ext_tag(cycle + 30));
    step();
    entry = entry_of(store);
    flip_entry = entry;
    for (int c = 0; c < 20 && !uops[store].done[0]; c++) begin
      step();
    end
    if (!uops[store].done[0]) begin
      fail("the address part of the store did not issue");
    end
    state_field = STATE_DONE_D;
    state_flip_req = 1'b1;
    step();
    repeat (6) step();
    check_state_flip("done_store", store, entry, 1);
  endtask

  // the MMIO mark cleared while the load waits for the head would issue it away from the head
  task automatic test_mmio_head_flip();
    int load;
    int entry;
    start_test();
    window_force = 1'b1;
    window_value = 1'b0;
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_MMIO, OUT_MMIO};
    step();
    entry = entry_of(load);
    flip_entry = entry;
    for (int c = 0; c < 20 && !uops[load].mmio; c++) begin
      step();
    end
    repeat (2) step();
    state_field = STATE_MMIO;
    state_flip_req = 1'b1;
    step();
    repeat (10) step();
    check_state_flip("mmio_head", load, entry, 1);
  endtask

  // the MMIO mark set while the load waits for its first report would free it without the
  // issue at the head
  task automatic test_mmio_report_flip();
    int load;
    int entry;
    start_test();
    window_force = 1'b1;
    window_value = 1'b0;
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_MMIO, OUT_MMIO};
    step();
    entry = entry_of(load);
    flip_entry = entry;
    wait_issued(load, 20);
    state_field = STATE_MMIO;
    state_flip_req = 1'b1;
    step();
    repeat (LSU_RPT_LAT + 4) step();
    check_state_flip("mmio_report", load, entry, 1);
  endtask

  // a payload flip while a load waits is found when the replayed load reads it again
  task automatic test_replay_flip();
    int load;
    start_test();
    load = add_load(0, 0, ready_tag());
    forced[load] = '{OUT_BANK, OUT_HIT};
    step();
    flip_entry = entry_of(load);
    wait_issued(load, 20);
    flip_req = 1'b1;
    repeat (LSU_RPT_LAT + 12) step();
    if (uops[load].issues != 1) begin
      fail($sformatf("replayed load with a flipped payload issued %0d times", uops[load].issues));
    end
    if (err_reports != 1) begin
      fail($sformatf("%0d parity reports, expected 1", err_reports));
    end else if (!names_entry(last_err, flip_entry)) begin
      fail($sformatf("parity report %p does not name entry %0d", last_err, flip_entry));
    end
    if ((iss_errs != 1) || (late_reports != 0)) begin
      fail($sformatf("%0d issue errors and %0d reports without one", iss_errs, late_reports));
    end
    retire_uop(load);
    drain("replay_flip", 50);
    end_test("replay_flip");
  endtask

  // a kill k cycles after a group is written, so it meets each stage
  task automatic test_kill_stages();
    int uid[RENAME_W];
    start_test();
    for (int k = 0; k < 8; k++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        uid[l] = add_load(l, 0, ready_tag());
      end
      for (int c = 0; c < k; c++) begin
        step();
      end
      kill_from(0, uops[uid[1+k%(RENAME_W-1)]].seq);
      drain($sformatf("kill_stages %0d", k), 100);
    end
    end_test("kill_stages");
  endtask

  // groups are sized as dispatch sizes them, from counts two cycles old less the lanes
  // written since: more lanes need the room, one lane needs only a free entry
  task automatic random_cycle();
    int thread;
    int n;
    int pipe;
    thread = rand_range(0, NUM_THREADS - 1);
    if ((rand_range(0, 99) < pct_kill) && (order[thread].size() != 0)) begin
      kill_from(thread, uops[order[thread][rand_range(0, order[thread].size() - 1)]].seq);
    end
    n = 0;
    pipe = lanes_sent[0] + lanes_sent[1];
    if (writes_on && (rand_range(0, 99) < pct_write)) begin
      n = rand_range(1, RENAME_W);
      if (room_seen[0] < pipe + n) begin
        n = (room_seen[0] > pipe) ? room_seen[0] - pipe : 0;
      end
      if ((n == 0) && (free_seen[0] > pipe)) begin
        n = 1;
        single_writes++;
      end
      for (int l = 0; l < n; l++) begin
        int r;
        r = rand_range(0, 99);
        if (r < pct_fence) begin
          void'(add_uop(l, thread, CL_FENCE, '0, '0, 1'b0, 1'b0));
        end else if (r < pct_fence + pct_store) begin
          void'(add_store(l, thread, pick_src(thread, 0, 8), pick_src(thread, 0, 8)));
        end else if (r < pct_fence + pct_store + 10) begin
          void'(add_load2(l, thread, pick_src(thread, 0, 8), pick_src(thread, 0, 8)));
        end else begin
          void'(add_load(l, thread, pick_src(thread, 0, 8)));
        end
      end
    end
    room_seen[0]  = room_seen[1];
    free_seen[0]  = free_seen[1];
    lanes_sent[0] = lanes_sent[1];
    room_seen[1]  = int'(free_cnt);
    free_seen[1]  = int'(free_entries);
    lanes_sent[1] = n;
    step();
  endtask

  task automatic test_random(int seed, int cycles, int kill_pct);
    start_test();
    void'($urandom(seed));
    pct_write = 60;
    pct_kill = kill_pct;
    pct_store = 30;
    pct_fence = 3;
    pct_miss = 12;
    pct_bank = 8;
    pct_mmio = 3;
    replay_limit = 8'd12;
    replay_backoff = 8'd2;
    writes_on = 1'b1;
    single_writes = 0;
    room_seen = '{0, 0};
    free_seen = '{0, 0};
    lanes_sent = '{0, 0};
    for (int c = 0; c < cycles; c++) begin
      random_cycle();
    end
    writes_on = 1'b0;
    pct_kill = 0;
    window_pct = 100;
    drain($sformatf("random seed %0d", seed), 3000);
    $display("random seed %0d: %0d issues, %0d cancels, %0d single lanes with no room", seed,
             total_issues, total_cancels, single_writes);
    $display("random seed %0d: written sources woken %0d, killed %0d, cleared %0d", seed,
             read_woken, read_killed, read_cleared);
    if (total_issues == 0) begin
      fail("random traffic issued nothing");
    end
    pct_miss = 0;
    pct_bank = 0;
    pct_mmio = 0;
    replay_limit = '0;
    end_test($sformatf("random seed %0d", seed));
  endtask

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    pct_miss = 0;
    pct_bank = 0;
    pct_mmio = 0;
    pct_kill = 0;
    writes_on = 1'b0;
    spec_watch = 1'b0;
    flip_entry = 0;
    do_reset();

    test_store_split();
    test_age_order();
    test_poison_stages();
    test_chain(OUT_MISS, "chain_miss");
    test_chain(OUT_BANK, "chain_bank");
    test_cancelled_parent();
    test_backoff();
    do_reset();
    test_rate_backoff();
    test_mmio();
    test_bank();
    test_parity();
    do_reset();
    test_parity_port1();
    do_reset();
    test_iss_hold();
    do_reset();
    test_wait_flip();
    do_reset();
    test_ring_flip();
    do_reset();
    test_replay_flip();
    do_reset();
    test_pkt_flip();
    do_reset();
    test_done_wait(STATE_DONE_A);
    do_reset();
    test_done_wait(STATE_DONE_D);
    do_reset();
    test_done_early();
    do_reset();
    test_done_store();
    do_reset();
    test_mmio_head_flip();
    do_reset();
    test_mmio_report_flip();
    do_reset();
    test_ready_set();
    do_reset();
    test_ready_clear();
    do_reset();
    test_valid_set();
    do_reset();
    test_kill_stages();
    do_reset();
    test_spec_back();
    do_reset();
    test_random(1, 4000, 2);
    do_reset();
    test_random(7, 4000, 6);

    $display("tb_iq_mem: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
