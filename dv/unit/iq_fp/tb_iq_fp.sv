module tb_iq_fp;
  import wb_pkg::*;

  localparam int MAX_ERRORS = 20;
  localparam int NUM_TAGS = 2 ** PTAG_W;
  localparam int BACKOFF = 2;

  localparam int TAG_FREE = 0;
  localparam int TAG_PENDING = 1;
  localparam int TAG_READY = 2;
  localparam int TAG_DEAD = 3;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus
  ikill_t   [NUM_THREADS-1:0]               kill;
  logic     [   RENAME_W-1:0]               wr_valid;
  iq_uop_t  [   RENAME_W-1:0]               wr_uop;
  wake_t    [   NUM_WAKE-1:0]               ext_wake;
  wake_t    [   NUM_WAKE-1:0]               wake;
  poison_t                                  poison_kill;
  poison_t                                  poison_clear;
  seq_t     [NUM_THREADS-1:0]               head_seq;
  logic     [NUM_THREADS-1:0]               window_empty;

  // responses
  logic     [   IQ_CNT_W-1:0]               free_cnt;
  logic     [   IQ_CNT_W-1:0]               free_entries;
  logic     [NUM_THREADS-1:0][IQ_CNT_W-1:0] thread_cnt;
  wake_t    [            1:0]               fp_wake;
  logic     [            1:0]               iss_valid;
  iss_pkt_t [            1:0]               iss_pkt;
  logic     [            1:0]               iss_cancel;
  logic                                     iss_err;
  logic                                     iss_hold;
  err_rpt_t                                 err;

  // the scheduler's own wakeups come back on the bus, as in the top
  always_comb begin
    wake = ext_wake;
    wake[W_FP0] = fp_wake[0];
    wake[W_FP1] = fp_wake[1];
  end

  wb_iq_fp dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_kill        (kill),
      .i_wr_valid    (wr_valid),
      .i_wr_uop      (wr_uop),
      .o_free_cnt    (free_cnt),
      .o_free_entries(free_entries),
      .o_thread_cnt  (thread_cnt),
      .i_wake        (wake),
      .o_wake        (fp_wake),
      .i_poison_kill (poison_kill),
      .i_poison_clear(poison_clear),
      .i_head_seq    (head_seq),
      .i_window_empty(window_empty),
      .o_iss_valid   (iss_valid),
      .o_iss_pkt     (iss_pkt),
      .o_iss_cancel  (iss_cancel),
      .o_iss_err     (iss_err),
      .i_iss_hold    (iss_hold),
      .o_err         (err)
  );

  // reference model of the queue
  typedef struct {
    tid_t               tid;
    seq_t               seq;
    rob_idx_t           rob;
    uop_class_e         cls;
    logic [CTRL_W-1:0]  ctrl;
    logic [IMM_W-1:0]   imm;
    logic [NUM_SRC-1:0] src_valid;
    ptag_t              src[NUM_SRC];
    logic               dst_valid;
    ptag_t              dst;
    bit                 at_head;
    bit                 head_hit;
    bit                 rdy[NUM_SRC];
    poison_t            poi[NUM_SRC];
    bit                 live;
    bit                 issued;
    int                 cnt;
    bit                 bad;
    int                 bad_entry;
  } muop_t;

  typedef struct {
    int    id;
    tid_t  tid;
    seq_t  seq;
    ptag_t tag;
  } wake_exp_t;

  typedef struct {
    int    cycle;
    int    slot;
    ptag_t tag;
    bit    load;
  } ext_ev_t;

  typedef struct {
    int      cycle;
    poison_t bits;
    bit      hit;
    ptag_t   tag;
    bit      refill;
  } report_t;

  typedef struct {
    int    cycle;
    ptag_t tag;
    tid_t  tid;
    seq_t  seq;
  } div_rpt_t;

  muop_t           uops         [int];
  int              order        [          $];
  int              next_id;
  int              rd_id        [          2];
  int              pkt_id       [          2];
  bit              wake_due     [          2];
  wake_exp_t       wake_exp     [          2];
  bit              cancel_due   [          2];
  bit              err_due;
  logic      [7:0] err_index;
  bit              div_busy;
  int              div_id;

  // issue log for directed checks
  int              issue_cycle  [int];
  int              issue_port   [int];
  int              issue_count  [int];
  int              cancel_count;
  int              issue_total;
  int              single_writes;
  int              read_woken;
  int              read_killed;
  int              read_cleared;
  int              room_seen     [2];
  int              free_seen     [2];
  int              lanes_sent    [2];
  int              wake_total;
  int              err_total;
  int              kill_total;
  int              id_of_seq    [NUM_THREADS] [int];

  // environment: tags, ready table, external producers, load reports, divide reports
  int              tag_state    [   NUM_TAGS];
  int              tag_refs     [   NUM_TAGS];
  int              tag_events   [   NUM_TAGS];
  bit              tb_ready     [   NUM_TAGS];
  poison_t         tb_poison    [   NUM_TAGS];
  ext_ev_t         ext_q        [          $];
  report_t         rpt_q        [          $];
  div_rpt_t        div_q        [          $];
  int              div_min;
  int              div_max;
  int              load_pct;
  int              miss_pct;
  bit              auto_refill;
  int              tag_owner    [   NUM_TAGS];
  seq_t            next_seq     [NUM_THREADS];

  int              cycle;
  bit              checking;
  int              errors;
  int              test_errors;
  int              passed;
  int              failed;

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

  function automatic bit killed_now(tid_t tid, seq_t seq);
    return kill[tid].valid && seq_killed(seq, kill[tid].seq);
  endfunction

  function automatic poison_t uop_poison(int id);
    poison_t p;
    p = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      p |= uops[id].poi[s];
    end
    return p;
  endfunction

  function automatic bit wake_hit(ptag_t tag, output poison_t poison);
    bit hit;
    hit = 1'b0;
    poison = '0;
    for (int k = 0; k < NUM_WAKE; k++) begin
      if (wake[k].valid && wake[k].tag == tag) begin
        hit = 1'b1;
        poison |= wake[k].poison;
      end
    end
    return hit;
  endfunction

  `include "dv/unit/iq_source_read.svh"

  // contract rule for one held source: wakeup, then poison broadcast, then clear
  task automatic update_source(inout bit rdy, inout poison_t poi, input ptag_t tag);
    poison_t wp;
    bit hit;
    hit = wake_hit(tag, wp);
    void'(source_read(hit, wp, poison_kill, poison_clear, rdy, poi));
  endtask

  // the head match is registered, so select sees the head of the cycle before
  function automatic bit head_ok(int id);
    if (!uops[id].at_head) return 1'b1;
    return uops[id].head_hit;
  endfunction

  function automatic bit eligible(int id);
    if (!uops[id].live || uops[id].issued || !head_ok(id)) return 1'b0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (!uops[id].rdy[s]) return 1'b0;
      if (uops[id].cnt >= BACKOFF && uops[id].poi[s] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic iss_pkt_t expected_pkt(int id);
    iss_pkt_t pkt;
    pkt = '0;
    pkt.tid = uops[id].tid;
    pkt.rob = uops[id].rob;
    pkt.seq = uops[id].seq;
    pkt.cls = uops[id].cls;
    pkt.part = PART_WHOLE;
    pkt.ctrl = uops[id].ctrl;
    pkt.imm = uops[id].imm;
    pkt.src_valid = uops[id].src_valid;
    for (int s = 0; s < NUM_SRC; s++) begin
      pkt.src[s] = uops[id].src[s];
    end
    pkt.dst_valid = uops[id].dst_valid;
    pkt.dst = uops[id].dst;
    return pkt;
  endfunction

  function automatic int live_count(int thread);
    int n;
    n = 0;
    foreach (order[i]) begin
      if (thread < 0 || uops[order[i]].tid == tid_t'(thread)) n++;
    end
    return n;
  endfunction

  task automatic remove_uop(int id);
    if (!uops[id].live) return;
    uops[id].live = 1'b0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (uops[id].src_valid[s]) tag_refs[uops[id].src[s]]--;
    end
    foreach (order[i]) begin
      if (order[i] == id) begin
        order.delete(i);
        break;
      end
    end
  endtask

  task automatic drop_div(int id);
    if (div_busy && div_id == id) div_busy = 1'b0;
  endtask

  task automatic count_cancel(int id);
    uops[id].issued = 1'b0;
    if (uops[id].cnt < BACKOFF) uops[id].cnt++;
  endtask

  // one cycle of the model, run at the falling edge after the inputs settled
  task automatic model_cycle();
    int pick[2];
    int rd_next[2];
    int pkt_next[2];
    bit wake_next[2];
    wake_exp_t wake_exp_next[2];
    bit cancel_next[2];
    bit err_next;
    logic [7:0] err_index_next;
    bit exp_valid[2];
    bit port1_en;
    int kill_list[$];

    rd_next = '{-1, -1};
    pkt_next = '{-1, -1};
    wake_next = '{0, 0};
    cancel_next = '{0, 0};
    err_next = 1'b0;
    err_index_next = '0;

    // outputs of this cycle
    for (int p = 0; p < 2; p++) begin
      exp_valid[p] = (pkt_id[p] >= 0) && !killed_now(uops[pkt_id[p]].tid, uops[pkt_id[p]].seq);
      if (iss_valid[p] != exp_valid[p]) begin
        fail($sformatf(
             "port FP%0d issue valid %0d, expected %0d%s",
             p,
             iss_valid[p],
             exp_valid[p],
             (pkt_id[p] >= 0) ? $sformatf(
                 " (seq %0d)", uops[pkt_id[p]].seq
             ) : ""
             ));
      end else if (exp_valid[p] && iss_pkt[p] != expected_pkt(pkt_id[p])) begin
        fail($sformatf("port FP%0d packet %p, expected %p", p, iss_pkt[p], expected_pkt(pkt_id[p])
             ));
      end
      if (iss_cancel[p] != cancel_due[p]) begin
        fail($sformatf("port FP%0d cancel %0d, expected %0d", p, iss_cancel[p], cancel_due[p]));
      end
      if (wake_due[p] && !killed_now(wake_exp[p].tid, wake_exp[p].seq)) begin
        poison_t exp_poison;
        exp_poison = uops[wake_exp[p].id].live ? uop_poison(wake_exp[p].id) : '0;
        if (!fp_wake[p].valid || fp_wake[p].tag != wake_exp[p].tag
            || fp_wake[p].poison != exp_poison) begin
          fail($sformatf(
               "port FP%0d wakeup %p, expected tag %h poison %h",
               p,
               fp_wake[p],
               wake_exp[p].tag,
               exp_poison
               ));
        end
      end else if (fp_wake[p].valid) begin
        fail($sformatf("port FP%0d unexpected wakeup of tag %h", p, fp_wake[p].tag));
      end
      if (fp_wake[p].valid) wake_total++;
      if (exp_valid[p]) begin
        issue_total++;
        issue_cycle[pkt_id[p]] = cycle;
        issue_port[pkt_id[p]]  = p;
        if (!issue_count.exists(pkt_id[p])) issue_count[pkt_id[p]] = 0;
        issue_count[pkt_id[p]]++;
      end
    end
    if (err.valid) err_total++;
    if (err.valid != err_due || (err_due && (err.index != err_index || err.src != ES_IQ_PAYLOAD
                                             || err.tid_known))) begin
      fail($sformatf("error report %p, expected valid %0d index %h", err, err_due, err_index));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (int'(thread_cnt[t]) != live_count(t)) begin
        fail($sformatf("thread %0d count %0d, model %0d", t, thread_cnt[t], live_count(t)));
      end
    end
    if (int'(free_cnt) > IQ_FP_DEPTH - live_count(-1)) begin
      fail($sformatf(
           "free count %0d above the %0d free entries", free_cnt, IQ_FP_DEPTH - live_count(-1)));
    end
    if ((int'(free_entries) > IQ_FP_DEPTH - live_count(-1)) || (free_entries < free_cnt)) begin
      fail($sformatf("%0d free entries reported, room %0d, model %0d", free_entries, free_cnt,
                     IQ_FP_DEPTH - live_count(-1)));
    end

    // select, oldest eligible first, FP0 never takes a divide, nothing under an issue hold
    port1_en = !div_busy || wake[W_FDIV].valid;
    pick = '{-1, -1};
    if (iss_hold) begin
      port1_en = 1'b0;
    end
    foreach (order[i]) begin
      if (pick[0] < 0 && !iss_hold && eligible(order[i]) && uops[order[i]].cls != CL_FDIV)
        pick[0] = order[i];
    end
    if (port1_en) begin
      foreach (order[i]) begin
        if (pick[1] < 0 && eligible(order[i]) && order[i] != pick[0]) pick[1] = order[i];
      end
    end
    if (wake[W_FDIV].valid) div_busy = 1'b0;

    // payload read stage
    for (int p = 0; p < 2; p++) begin
      int id;
      id = rd_id[p];
      if (id < 0) continue;
      if (uops[id].bad) begin
        err_next = 1'b1;
        err_index_next = {2'(Q_FP), 1'(p), 5'(uops[id].bad_entry)};
        remove_uop(id);
        drop_div(id);
      end else if (killed_now(uops[id].tid, uops[id].seq)) begin
        drop_div(id);
      end else if (|(uop_poison(id) & poison_kill)) begin
        count_cancel(id);
        drop_div(id);
      end else if (iss_hold) begin
        drop_div(id);
      end else begin
        pkt_next[p] = id;
      end
    end
    if (iss_err != err_next) begin
      fail($sformatf("issue error %0d, expected %0d", iss_err, err_next));
    end
    // port 0 is named when both words are bad
    if (rd_id[0] >= 0 && uops[rd_id[0]].bad) begin
      err_index_next = {2'(Q_FP), 1'b0, 5'(uops[rd_id[0]].bad_entry)};
    end

    // issue stage
    for (int p = 0; p < 2; p++) begin
      int id;
      id = pkt_id[p];
      if (id < 0) continue;
      if (!exp_valid[p]) begin
        drop_div(id);
      end else if (|(uop_poison(id) & poison_kill)) begin
        cancel_next[p] = 1'b1;
        cancel_count++;
        count_cancel(id);
        drop_div(id);
      end else if (uops[id].cls == CL_FDIV) begin
        div_rpt_t r;
        r.cycle = cycle + rand_range(div_min, div_max);
        r.tag   = uops[id].dst;
        r.tid   = uops[id].tid;
        r.seq   = uops[id].seq;
        div_q.push_back(r);
        tag_events[r.tag]++;
      end else if (uops[id].dst_valid) begin
        wake_next[p] = 1'b1;
        wake_exp_next[p].id = id;
        wake_exp_next[p].tid = uops[id].tid;
        wake_exp_next[p].seq = uops[id].seq;
        wake_exp_next[p].tag = uops[id].dst;
      end
    end

    // select stage
    for (int p = 0; p < 2; p++) begin
      int id;
      id = pick[p];
      if (id < 0 || killed_now(uops[id].tid, uops[id].seq)) continue;
      if (|(uop_poison(id) & poison_kill)) begin
        count_cancel(id);
      end else begin
        uops[id].issued = 1'b1;
        rd_next[p] = id;
        if (uops[id].cls == CL_FDIV) begin
          div_busy = 1'b1;
          div_id   = id;
        end
      end
    end

    // held sources
    foreach (order[i]) begin
      muop_t u;
      u = uops[order[i]];
      for (int s = 0; s < NUM_SRC; s++) begin
        if (u.src_valid[s]) update_source(u.rdy[s], u.poi[s], u.src[s]);
      end
      uops[order[i]] = u;
    end

    // thread kills
    foreach (order[i]) begin
      if (killed_now(uops[order[i]].tid, uops[order[i]].seq)) kill_list.push_back(order[i]);
    end
    foreach (kill_list[i]) begin
      if (uops[kill_list[i]].dst_valid) tag_state[uops[kill_list[i]].dst] = TAG_DEAD;
      drop_div(kill_list[i]);
      remove_uop(kill_list[i]);
    end
    if (div_busy && killed_now(uops[div_id].tid, uops[div_id].seq)) div_busy = 1'b0;
    for (int i = div_q.size() - 1; i >= 0; i--) begin
      if (killed_now(div_q[i].tid, div_q[i].seq)) begin
        tag_events[div_q[i].tag]--;
        div_q.delete(i);
      end
    end

    // head match of the held entries for the next cycle's select
    foreach (order[i]) begin
      int id;
      id = order[i];
      uops[id].head_hit = window_empty[uops[id].tid] && head_seq[uops[id].tid] == uops[id].seq;
    end

    // writes, sources as the table read gave them
    for (int l = 0; l < RENAME_W; l++) begin
      muop_t u;
      int id;
      if (!wr_valid[l]) continue;
      if (killed_now(wr_uop[l].tid, wr_uop[l].seq)) begin
        if (wr_uop[l].dst_valid) tag_state[wr_uop[l].dst] = TAG_DEAD;
        continue;
      end
      id = next_id++;
      u.tid = wr_uop[l].tid;
      u.seq = wr_uop[l].seq;
      u.rob = wr_uop[l].rob;
      u.cls = wr_uop[l].cls;
      u.ctrl = wr_uop[l].ctrl;
      u.imm = wr_uop[l].imm;
      u.src_valid = wr_uop[l].src_valid;
      u.dst_valid = wr_uop[l].dst_valid;
      u.dst = wr_uop[l].dst;
      u.at_head = wr_uop[l].at_head;
      u.head_hit = 1'b0;
      u.live = 1'b1;
      u.issued = 1'b0;
      u.cnt = 0;
      u.bad = 1'b0;
      u.bad_entry = 0;
      for (int s = 0; s < NUM_SRC; s++) begin
        u.src[s] = wr_uop[l].src[s];
        if (!u.src_valid[s]) begin
          u.rdy[s] = 1'b1;
          u.poi[s] = '0;
        end else begin
          u.rdy[s] = wr_uop[l].src_ready[s];
          u.poi[s] = LOAD_SPEC_EN ? wr_uop[l].src_poison[s] : '0;
          tag_refs[u.src[s]]++;
        end
      end
      uops[id] = u;
      order.push_back(id);
      id_of_seq[u.tid][int'(u.seq)] = id;
    end

    // entries leave once issued with clean poison
    for (int i = order.size() - 1; i >= 0; i--) begin
      int id;
      id = order[i];
      if (uops[id].issued && uop_poison(id) == '0) remove_uop(id);
    end

    // testbench ready table, read by the next cycle's writes
    for (int t = 0; t < NUM_TAGS; t++) begin
      bit r;
      poison_t p;
      r = tb_ready[t];
      p = tb_poison[t];
      update_source(r, p, ptag_t'(t));
      tb_ready[t]  = r;
      tb_poison[t] = p;
      if (wake_hit(ptag_t'(t), p) && tag_state[t] == TAG_PENDING) tag_state[t] = TAG_READY;
    end

    rd_id = rd_next;
    pkt_id = pkt_next;
    wake_due = wake_next;
    wake_exp = wake_exp_next;
    cancel_due = cancel_next;
    err_due = err_next;
    err_index = err_index_next;
  endtask

  // tags
  function automatic ptag_t new_tag(bit fp);
    for (int tries = 0; tries < 4 * NUM_TAGS; tries++) begin
      int t;
      t = fp ? rand_range(NUM_TAGS / 2, NUM_TAGS - 1) : rand_range(1, NUM_TAGS / 2 - 1);
      if (tag_state[t] == TAG_FREE) begin
        tag_state[t] = TAG_PENDING;
        tag_owner[t] = -1;
        tb_ready[t]  = 1'b0;
        tb_poison[t] = '0;
        return ptag_t'(t);
      end
    end
    $fatal(1, "tag pool exhausted");
  endfunction

  task automatic recycle_tags();
    for (int t = 1; t < NUM_TAGS; t++) begin
      if (tag_refs[t] != 0 || tag_events[t] != 0) continue;
      if (tag_state[t] == TAG_DEAD || (tag_state[t] == TAG_READY && tb_ready[t]
                                       && tb_poison[t] == '0 && $urandom_range(
              7
          ) == 0)) begin
        tag_state[t] = TAG_FREE;
      end
    end
  endtask

  // external producer that wakes a tag later, a load on a memory slot when load is set
  task automatic ext_producer(ptag_t tag, int delay, bit load);
    ext_ev_t ev;
    ev.cycle = cycle + delay;
    ev.tag = tag;
    ev.load = load;
    ev.slot = load ? W_MEM0 +
        rand_range(0, NUM_MEM_PORTS - 1) : (tag[PREG_W] ? W_FILL : rand_range(W_ALU0, W_DIV));
    ext_q.push_back(ev);
    tag_events[tag]++;
  endtask

  // drive this cycle's external wakeups, load reports and divide reports
  task automatic env_drive();
    bit used[NUM_WAKE];
    for (int k = 0; k < NUM_WAKE; k++) used[k] = 1'b0;

    for (int i = rpt_q.size() - 1; i >= 0; i--) begin
      if (rpt_q[i].cycle == cycle) begin
        if (rpt_q[i].hit) begin
          poison_clear |= rpt_q[i].bits;
        end else begin
          poison_kill |= rpt_q[i].bits;
          if (auto_refill) begin
            ext_producer(rpt_q[i].tag, rand_range(1, 8), rpt_q[i].refill ? 1'b0 : 1'b1);
          end
        end
        tag_events[rpt_q[i].tag]--;
        rpt_q.delete(i);
      end
    end

    for (int i = div_q.size() - 1; i >= 0; i--) begin
      if (div_q[i].cycle <= cycle && !used[W_FDIV]) begin
        used[W_FDIV] = 1'b1;
        ext_wake[W_FDIV].valid = 1'b1;
        ext_wake[W_FDIV].tag = div_q[i].tag;
        tag_events[div_q[i].tag]--;
        div_q.delete(i);
      end
    end

    for (int i = 0; i < ext_q.size(); i++) begin
      int slot;
      if (ext_q[i].cycle > cycle) continue;
      slot = ext_q[i].slot;
      if (ext_q[i].load && !LOAD_SPEC_EN) slot = W_FILL;
      if (used[slot]) continue;
      used[slot] = 1'b1;
      ext_wake[slot].valid = 1'b1;
      ext_wake[slot].tag = ext_q[i].tag;
      ext_wake[slot].poison = '0;
      if (ext_q[i].load && LOAD_SPEC_EN) begin
        report_t r;
        int m;
        m = slot - W_MEM0;
        ext_wake[slot].poison = poison_t'(1) << (m * LSU_RPT_LAT + ((cycle - 1) % LSU_RPT_LAT));
        r.cycle = cycle + 3;
        r.bits = ext_wake[slot].poison;
        r.hit = int'($urandom_range(99)) >= miss_pct;
        r.tag = ext_q[i].tag;
        r.refill = 1'($urandom_range(1));
        rpt_q.push_back(r);
        tag_events[r.tag]++;
      end
      tag_events[ext_q[i].tag]--;
      ext_q.delete(i);
      i--;
    end
  endtask

  task automatic clear_inputs();
    kill = '0;
    wr_valid = '0;
    wr_uop = '0;
    ext_wake = '0;
    poison_kill = '0;
    poison_clear = '0;
  endtask

  // D2 read of the written sources, from the testbench table and this cycle's bus
  task automatic table_read();
    for (int l = 0; l < RENAME_W; l++) begin
      if (!wr_valid[l]) continue;
      for (int s = 0; s < NUM_SRC; s++) begin
        bit      ready;
        bit      hit;
        poison_t poison;
        poison_t woken;
        if (!wr_uop[l].src_valid[s]) continue;
        ready = wr_uop[l].src_ready[s];
        poison = ready ? wr_uop[l].src_poison[s] : '0;
        hit = wake_hit(wr_uop[l].src[s], woken);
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

  // end the cycle, then open the next one with the environment's inputs
  task automatic step();
    @(negedge clk);
    table_read();
    if (checking) model_cycle();
    @(posedge clk);
    #1;
    cycle++;
    clear_inputs();
    recycle_tags();
    env_drive();
  endtask

  task automatic do_reset();
    clear_inputs();
    iss_hold = 1'b0;
    checking = 1'b0;
    head_seq = '0;
    window_empty = '1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    uops.delete();
    order.delete();
    ext_q.delete();
    rpt_q.delete();
    div_q.delete();
    issue_cycle.delete();
    issue_port.delete();
    issue_count.delete();
    for (int t = 0; t < NUM_THREADS; t++) begin
      id_of_seq[t].delete();
      next_seq[t] = seq_t'(t * 100);
    end
    rd_id = '{-1, -1};
    pkt_id = '{-1, -1};
    wake_due = '{0, 0};
    cancel_due = '{0, 0};
    err_due = 1'b0;
    div_busy = 1'b0;
    div_id = -1;
    cancel_count = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_state[t]  = TAG_FREE;
      tag_refs[t]   = 0;
      tag_events[t] = 0;
      tb_ready[t]   = 1'b1;
      tb_poison[t]  = '0;
    end
    tag_state[0] = TAG_READY;
    div_min = 4;
    div_max = 12;
    load_pct = 30;
    miss_pct = 30;
    auto_refill = 1'b1;
    checking = 1'b1;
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

  // stimulus helpers
  typedef struct {
    uop_class_e cls;
    int         nsrc;
    ptag_t      src[NUM_SRC];
    bit         has_dst;
    bit         at_head;
  } req_t;

  // write one lane of the current cycle, returns the destination tag
  function automatic ptag_t add_lane(int lane, int thread, req_t r);
    iq_uop_t u;
    u = '0;
    u.tid = tid_t'(thread);
    u.seq = next_seq[thread];
    next_seq[thread] = next_seq[thread] + seq_t'(1);
    u.rob = rob_idx_t'($urandom);
    u.cls = r.cls;
    u.ctrl = CTRL_W'($urandom);
    u.imm = $urandom;
    u.pc = vaddr_t'({$urandom, $urandom});
    u.at_head = r.at_head;
    for (int s = 0; s < r.nsrc; s++) begin
      u.src_valid[s] = 1'b1;
      u.src[s] = r.src[s];
      u.src_ready[s] = tb_ready[r.src[s]];
      u.src_poison[s] = tb_poison[r.src[s]];
    end
    for (int s = r.nsrc; s < NUM_SRC; s++) begin
      u.src[s] = ptag_t'($urandom);
    end
    if (r.has_dst) begin
      u.dst_valid = 1'b1;
      u.dst = new_tag(r.cls != CL_ALU);
      tag_owner[u.dst] = thread;
    end
    wr_valid[lane] = 1'b1;
    wr_uop[lane]   = u;
    return u.dst;
  endfunction

  function automatic req_t mk_req(uop_class_e cls, int nsrc, ptag_t s0 = '0, ptag_t s1 = '0,
                                  ptag_t s2 = '0);
    req_t r;
    r.cls = cls;
    r.nsrc = nsrc;
    r.src[0] = s0;
    r.src[1] = s1;
    r.src[2] = s2;
    r.has_dst = 1'b1;
    r.at_head = 1'b0;
    return r;
  endfunction

  // a tag that is ready now, in the FP domain
  function automatic ptag_t ready_tag();
    ptag_t t;
    t = new_tag(1'b1);
    tag_state[t] = TAG_READY;
    tb_ready[t] = 1'b1;
    return t;
  endfunction

  task automatic drain(int limit);
    int n;
    n = 0;
    while ((order.size() != 0 || ext_q.size() != 0 || div_q.size() != 0 || rpt_q.size() != 0
            || rd_id[0] >= 0 || rd_id[1] >= 0 || pkt_id[0] >= 0 || pkt_id[1] >= 0)
           && n < limit) begin
      step();
      n++;
    end
    repeat (4) step();
    if (order.size() != 0) begin
      fail($sformatf("%0d micro-ops still queued after %0d cycles", order.size(), limit));
      foreach (order[i]) begin
        muop_t u;
        u = uops[order[i]];
        $display("  waiting t%0d seq %0d sources %b %h/%0d %h/%0d %h/%0d", u.tid, u.seq,
                 u.src_valid, u.src[0], tag_state[u.src[0]], u.src[1], tag_state[u.src[1]],
                 u.src[2], tag_state[u.src[2]]);
      end
    end
    if (dut.valid_r != '0) fail($sformatf("queue not empty after drain, valid %h", dut.valid_r));
  endtask

  function automatic int id_of(int thread, seq_t seq);
    return id_of_seq[thread][int'(seq)];
  endfunction

  // tests
  task automatic test_age_order();
    ptag_t gate;
    seq_t first;
    int ids[$];
    start_test();
    gate = new_tag(1'b1);
    ext_producer(gate, 12, 1'b0);
    first = next_seq[0];

    // twelve FMAs over three groups, all waiting on one tag
    for (int g = 0; g < 3; g++) begin
      for (int l = 0; l < 4; l++) void'(add_lane(l, 0, mk_req(CL_FMA, 2, gate, ready_tag())));
      step();
    end
    drain(100);

    // oldest first, two a cycle
    for (int i = 0; i < 12; i++) ids.push_back(id_of(0, first + seq_t'(i)));
    for (int i = 0; i < 12; i++) begin
      if (!issue_cycle.exists(ids[i])) begin
        fail($sformatf("micro-op %0d never issued", i));
      end else if (issue_cycle[ids[i]] != issue_cycle[ids[0]] + i / 2) begin
        fail($sformatf(
             "micro-op %0d issued in cycle %0d, expected %0d",
             i,
             issue_cycle[ids[i]],
             issue_cycle[ids[0]] + i / 2
             ));
      end
    end
    end_test("age_order");
  endtask

  task automatic test_back_to_back();
    ptag_t tag;
    seq_t  first;
    start_test();
    tag   = ready_tag();
    first = next_seq[0];
    for (int i = 0; i < 6; i++) begin
      tag = add_lane(0, 0, mk_req((i % 2) ? CL_FMISC : CL_FMA, 2, tag, ready_tag()));
      step();
    end
    drain(100);
    for (int i = 1; i < 6; i++) begin
      int a;
      int b;
      a = id_of(0, first + seq_t'(i - 1));
      b = id_of(0, first + seq_t'(i));
      if (issue_cycle[b] - issue_cycle[a] != LAT_FMA) begin
        fail($sformatf(
             "dependent %0d issued %0d cycles after its producer, expected %0d",
             i,
             issue_cycle[b] - issue_cycle[a],
             LAT_FMA
             ));
      end
    end
    end_test("back_to_back");
  endtask

  task automatic test_divide();
    ptag_t quotient;
    int div0;
    int div1;
    int dep;
    int fmas[$];
    seq_t s;
    start_test();
    div_min = 10;
    div_max = 10;
    s = next_seq[0];
    quotient = add_lane(0, 0, mk_req(CL_FDIV, 2, ready_tag(), ready_tag()));
    void'(add_lane(1, 0, mk_req(CL_FDIV, 1, ready_tag())));
    void'(add_lane(2, 0, mk_req(CL_FMA, 2, quotient, ready_tag())));
    step();
    for (int i = 0; i < 6; i++) begin
      void'(add_lane(0, 0, mk_req(CL_FMA, 1, ready_tag())));
      step();
    end
    drain(200);
    div0 = id_of(0, s);
    div1 = id_of(0, s + seq_t'(1));
    dep  = id_of(0, s + seq_t'(2));
    if (issue_port[div0] != 1 || issue_port[div1] != 1) fail("a divide issued on FP0");
    // report in issue + 10, the next divide two cycles later
    if (issue_cycle[div1] != issue_cycle[div0] + 12) begin
      fail($sformatf(
           "second divide issued %0d cycles after the first, expected 12",
           issue_cycle[div1] - issue_cycle[div0]
           ));
    end
    if (issue_cycle[dep] != issue_cycle[div0] + 13) begin
      fail($sformatf(
           "divide dependent issued %0d cycles after the divide, expected 13",
           issue_cycle[dep] - issue_cycle[div0]
           ));
    end
    div_min = 4;
    div_max = 12;
    end_test("divide_busy");
  endtask

  // a kill in the payload cycle of the first divide after a reset that covers only the divide
  // read before the reset, whose thread and sequence number the divider still holds
  task automatic test_div_after_reset();
    seq_t old_seq;
    seq_t s;
    int   first;
    int   second;
    start_test();
    next_seq[0] = seq_t'(50);
    old_seq = next_seq[0];
    void'(add_lane(0, 0, mk_req(CL_FDIV, 2, ready_tag(), ready_tag())));
    step();
    drain(100);

    do_reset();
    div_min = 8;
    div_max = 8;
    s = next_seq[0];
    void'(add_lane(0, 0, mk_req(CL_FDIV, 2, ready_tag(), ready_tag())));
    void'(add_lane(1, 0, mk_req(CL_FDIV, 1, ready_tag())));
    step();
    step();
    kill[0].valid = 1'b1;
    kill[0].seq   = old_seq;
    step();
    drain(100);

    first  = id_of(0, s);
    second = id_of(0, s + seq_t'(1));
    if (!issue_cycle.exists(first) || !issue_cycle.exists(second)) begin
      fail("a divide after the reset never issued");
    end else if (issue_cycle[second] != issue_cycle[first] + 10) begin
      fail($sformatf(
           "second divide after the reset issued %0d cycles after the first, expected 10",
           issue_cycle[second] - issue_cycle[first]
           ));
    end
    div_min = 4;
    div_max = 12;
    end_test("div_after_reset");
  endtask

  // kill a micro-op in its queue, select, read, issue and wakeup cycles
  task automatic test_kill_stages();
    start_test();
    for (int stage = 0; stage < 5; stage++) begin
      ptag_t gate;
      ptag_t tag;
      int victim;
      int dep;
      seq_t s;
      gate = new_tag(1'b1);
      ext_producer(gate, 2, 1'b0);
      s   = next_seq[NUM_THREADS-1];
      tag = add_lane(0, NUM_THREADS - 1, mk_req(CL_FMA, 1, gate));
      void'(add_lane(1, NUM_THREADS - 1, mk_req(CL_FMA, 1, tag)));
      // the other thread keeps going
      if (NUM_THREADS > 1) void'(add_lane(2, 0, mk_req(CL_FMA, 1, ready_tag())));
      step();
      victim = id_of(NUM_THREADS - 1, s);
      dep = id_of(NUM_THREADS - 1, s + seq_t'(1));

      // gate wakes in the cycle after the write, select one cycle later
      repeat (1 + stage) step();
      kill[NUM_THREADS-1].valid = 1'b1;
      kill[NUM_THREADS-1].seq   = s;
      step();
      drain(50);
      if (stage < 4 && issue_count.exists(victim)) begin
        fail($sformatf("micro-op killed in stage %0d still issued", stage));
      end
      if (stage == 4 && !issue_count.exists(victim)) begin
        fail("micro-op killed after issue never issued");
      end
      if (issue_count.exists(dep)) fail($sformatf("killed dependent issued, stage %0d", stage));
    end
    end_test("kill_stages");
  endtask

  // a speculative load wakeup whose load misses, with the dependent in each stage
  task automatic test_poison();
    int cancels_before;
    start_test();
    miss_pct = 100;
    cancels_before = cancel_count;
    for (int i = 0; i < 4; i++) begin
      ptag_t load;
      load = new_tag(1'b1);
      ext_producer(load, 1 + i, 1'b1);
      void'(add_lane(0, 0, mk_req(CL_FMA, 2, load, ready_tag())));
      void'(add_lane(1, 0, mk_req(CL_FMA, 1, ready_tag())));
      step();
    end
    drain(200);
    if (cancel_count == cancels_before) fail("no issued micro-op was cancelled by a load miss");
    miss_pct = 30;
    end_test("poison_cancel");
  endtask

  // dependents written in the cycle of the load's wakeup and in the cycle of its report
  task automatic test_write_cycle(bit hit);
    int woken_before;
    int resolved_before;
    start_test();
    miss_pct = hit ? 0 : 100;
    woken_before = read_woken;
    resolved_before = hit ? read_cleared : read_killed;
    for (int i = 0; i < 2; i++) begin
      ptag_t load;
      load = new_tag(1'b1);
      ext_producer(load, 1, 1'b1);
      step();
      void'(add_lane(0, 0, mk_req(CL_FMA, 2, load, ready_tag())));
      repeat (LSU_RPT_LAT - 1) step();
      void'(add_lane(i, 0, mk_req(CL_FMA, 1, load)));
      step();
    end
    drain(200);
    if (read_woken == woken_before) fail("no source written in the cycle of its wakeup");
    if ((hit ? read_cleared : read_killed) == resolved_before) begin
      fail($sformatf("no source written in the cycle of its %s", hit ? "hit report" : "poison kill"));
    end
    miss_pct = 30;
    end_test(hit ? "write_cycle_hit" : "write_cycle_miss");
  endtask

  // a micro-op cancelled twice waits for clean poison
  task automatic test_backoff();
    ptag_t load;
    int id;
    seq_t s;
    start_test();
    miss_pct = 100;
    auto_refill = 1'b0;
    load = new_tag(1'b1);
    s = next_seq[0];
    void'(add_lane(0, 0, mk_req(CL_FMA, 1, load)));
    step();
    id = id_of(0, s);

    // two speculative wakeups of a load that misses, then one that hits
    for (int i = 0; i < 3; i++) begin
      if (i == 2) miss_pct = 0;
      ext_q.push_back('{cycle: cycle + 1, slot: W_MEM0, tag: load, load: 1'b1});
      tag_events[load]++;
      repeat (10) step();
      if (i == 1 && uops[id].cnt != BACKOFF) begin
        fail($sformatf("cancel count %0d after two misses", uops[id].cnt));
      end
    end
    drain(50);
    if (!issue_count.exists(id) || issue_count[id] != 3) begin
      fail($sformatf(
           "micro-op issued %0d times, expected 3", issue_count.exists(id) ? issue_count[id] : 0));
    end
    miss_pct = 30;
    auto_refill = 1'b1;
    end_test("backoff");
  endtask

  // flip a payload bit of a waiting entry, which must be dropped and reported
  logic flip_go;
  int   flip_entry;
  int   flip_bit;

  for (genvar e = 0; e < IQ_FP_DEPTH; e++) begin : g_flip
    always @(posedge flip_go) begin
      if (flip_entry == e) begin
        dut.g_entry[e].entry_q[flip_bit] = ~dut.g_entry[e].entry_q[flip_bit];
      end
    end
  end

  task automatic test_parity();
    ptag_t gate;
    int id;
    seq_t s;
    int entry;
    start_test();
    gate = new_tag(1'b1);
    ext_producer(gate, 6, 1'b0);
    s = next_seq[0];
    void'(add_lane(0, 0, mk_req(CL_FMA, 1, gate)));
    void'(add_lane(1, 0, mk_req(CL_FMA, 1, ready_tag())));
    step();
    id = id_of(0, s);
    entry = -1;
    for (int e = 0; e < IQ_FP_DEPTH; e++) begin
      if (dut.valid_r[e] && dut.entry_r[e].body.seq == s && dut.entry_r[e].body.tid == 0) entry = e;
    end
    if (entry < 0) begin
      fail("written entry not found");
    end else begin
      flip_entry = entry;
      // an immediate bit, above parity, at_head, dst and the sources
      flip_bit = 2 + PTAG_W + 1 + NUM_SRC * PTAG_W + NUM_SRC + 5;
      flip_go = 1'b1;
      #1 flip_go = 1'b0;
      uops[id].bad = 1'b1;
      uops[id].bad_entry = entry;
    end
    drain(50);
    if (issue_count.exists(id)) fail("entry with a parity error issued");
    end_test("parity");
  endtask

  // valid, ready, issued and state parity bits of one entry
  typedef enum int {
    STATE_READY_SET,
    STATE_READY_CLEAR,
    STATE_VALID_SET,
    STATE_VALID_CLEAR,
    STATE_ISSUED_SET,
    STATE_ISSUED_CLEAR,
    STATE_PAR
  } state_flip_e;

  int          state_entry;
  state_flip_e state_kind;
  event        state_ev;

  always @(state_ev) begin
    case (state_kind)
      STATE_READY_SET: dut.ready_r[state_entry][0] = ~dut.ready_r[state_entry][0];
      STATE_READY_CLEAR: dut.ready_r[state_entry][1] = ~dut.ready_r[state_entry][1];
      STATE_VALID_SET, STATE_VALID_CLEAR: dut.valid_r[state_entry] = ~dut.valid_r[state_entry];
      STATE_PAR: dut.state_par_r[state_entry] = ~dut.state_par_r[state_entry];
      default: ;
    endcase
  end

  if (LOAD_SPEC_EN) begin : g_issued_flip
    always @(state_ev) begin
      if (state_kind inside {STATE_ISSUED_SET, STATE_ISSUED_CLEAR})
        dut.g_spec.issued_q[state_entry] = ~dut.g_spec.issued_q[state_entry];
    end
  end

  task automatic state_cycle();
    @(posedge clk);
    #1;
    clear_inputs();
  endtask

  // A set ready bit of a source that was never woken, a set valid bit of an entry whose
  // micro-op has issued, a cleared issued bit of an issued entry held for its poison and a
  // flipped parity bit must each stop the micro-op at its payload read and report its entry.
  // A cleared ready or valid bit and an issued bit set in a waiting entry leave the micro-op
  // unissued and unreported, for the head-hang flush of the core.
  task automatic test_state(state_flip_e kind);
    bit want_error;
    bit issued;
    bit err_seen;
    bit report_seen;
    int entry;
    start_test();
    do_reset();
    checking = 1'b0;
    $assertoff(0, dut);
    want_error = kind inside {STATE_READY_SET, STATE_VALID_SET, STATE_ISSUED_CLEAR, STATE_PAR};

    // source 0 waits unless the micro-op must issue before the flip, source 1 is ready
    wr_valid[0] = 1'b1;
    wr_uop[0] = '0;
    wr_uop[0].cls = CL_FMA;
    wr_uop[0].seq = seq_t'(23);
    wr_uop[0].rob = rob_idx_t'(5);
    wr_uop[0].src_valid = 3'b011;
    wr_uop[0].src[0] = ptag_t'(NUM_TAGS / 2 + 9);
    wr_uop[0].src_ready[0] = kind inside {STATE_VALID_SET, STATE_ISSUED_CLEAR};
    wr_uop[0].src[1] = ptag_t'(NUM_TAGS / 2 + 3);
    wr_uop[0].src_ready[1] = 1'b1;
    // the poison of a load that never reports keeps the issued entry
    if (kind == STATE_ISSUED_CLEAR) wr_uop[0].src_poison[0] = poison_t'(1);
    wr_uop[0].dst_valid = 1'b1;
    wr_uop[0].dst = ptag_t'(NUM_TAGS / 2 + 12);
    state_cycle();
    entry = -1;
    for (int e = 0; e < IQ_FP_DEPTH; e++)
      if (dut.valid_r[e] && dut.entry_r[e].body.seq == seq_t'(23)) entry = e;
    if (entry < 0) fail("written entry not found");

    issued = 1'b0;
    for (int c = 0; c < 6; c++) begin
      issued |= (iss_valid != '0);
      state_cycle();
    end
    if ((kind inside {STATE_VALID_SET, STATE_ISSUED_CLEAR}) != issued)
      fail($sformatf("micro-op before the %s flip %s", kind.name(), issued ? "issued" : "did not issue"));
    if (kind == STATE_ISSUED_CLEAR && !(dut.valid_r[entry] && dut.issued_r[entry]))
      fail("issued micro-op not held for its poison");

    state_entry = (entry < 0) ? 0 : entry;
    state_kind  = kind;
    ->state_ev;
    #0;
    if (kind inside {STATE_READY_CLEAR, STATE_VALID_CLEAR, STATE_ISSUED_SET, STATE_PAR}) begin
      ext_wake[W_FILL].valid = 1'b1;
      ext_wake[W_FILL].tag = ptag_t'(NUM_TAGS / 2 + 9);
    end
    err_seen = 1'b0;
    report_seen = 1'b0;
    for (int c = 0; c < 8; c++) begin
      err_seen |= iss_err;
      state_cycle();
      if (iss_valid != '0) fail($sformatf("micro-op issued after the %s flip", kind.name()));
      if (err.valid) begin
        report_seen = 1'b1;
        if (err.src != ES_IQ_PAYLOAD || err.index[7:6] != 2'(Q_FP) || int'(err.index[4:0]) != entry)
          fail($sformatf("state parity report src %0d index %h", err.src, err.index));
      end
    end
    if (want_error && !report_seen) fail($sformatf("no report for the %s flip", kind.name()));
    if (want_error && !err_seen) fail($sformatf("no issue-time error for the %s flip", kind.name()));
    if (!want_error && (report_seen || err_seen))
      fail($sformatf("the %s flip was reported", kind.name()));
    // a caught entry is freed, and an issued bit set in a waiting entry frees it as done
    if ((want_error || kind inside {STATE_VALID_CLEAR, STATE_ISSUED_SET}) && dut.valid_r[state_entry])
      fail($sformatf("entry still valid after the %s flip", kind.name()));
    if (kind == STATE_READY_CLEAR && !dut.valid_r[state_entry])
      fail("entry left after its ready bit was cleared");
    do_reset();
    $asserton(0, dut);
    end_test($sformatf("state_%s", kind.name()));
  endtask

  // Ready micro-ops in every stage meet an issue hold. Nothing is selected or issued from a
  // cycle of hold, and a micro-op read under it is dropped, a divide releasing FP1.
  task automatic test_iss_hold();
    int issued_before;
    start_test();
    for (int k = 0; k < 4; k++) begin
      void'(add_lane(0, 0, mk_req(CL_FMA, 2, ready_tag(), ready_tag())));
      void'(add_lane(1, 0, mk_req(CL_FDIV, 2, ready_tag(), ready_tag())));
      void'(add_lane(2, 0, mk_req(CL_FMA, 3, ready_tag(), ready_tag(), ready_tag())));
      void'(add_lane(3, 0, mk_req(CL_FMA, 1, ready_tag())));
      for (int c = 0; c < k; c++) begin
        step();
      end
      iss_hold = 1'b1;
      step();
      issued_before = issue_total;
      repeat (1 + k) step();
      if (issue_total != issued_before) begin
        fail($sformatf("%0d packets issued under an issue hold", issue_total - issued_before));
      end
      iss_hold = 1'b0;
      drain(100);
    end
    end_test("iss_hold");
  endtask

  // execute-at-head entries wait for their thread's head
  task automatic test_at_head();
    req_t r;
    seq_t s;
    int   id;
    start_test();
    s = next_seq[0];
    r = mk_req(CL_FMISC, 1, ready_tag());
    r.at_head = 1'b1;
    void'(add_lane(0, 0, r));
    window_empty[0] = 1'b1;
    head_seq[0] = s - seq_t'(1);
    step();
    id = id_of(0, s);
    repeat (10) step();
    if (issue_count.exists(id)) fail("execute-at-head micro-op issued away from the head");
    head_seq[0] = s;
    window_empty[0] = 1'b0;
    repeat (10) step();
    if (issue_count.exists(id)) fail("execute-at-head micro-op issued with the window open");
    window_empty[0] = 1'b1;
    drain(20);
    if (!issue_count.exists(id)) fail("execute-at-head micro-op never issued at the head");
    end_test("at_head");
  endtask

  // every entry can be filled, and the free count reaches zero
  task automatic test_fill();
    ptag_t gate;
    int written;
    start_test();
    gate = new_tag(1'b1);
    written = 0;
    for (int c = 0; c < 20; c++) begin
      int room;
      room = int'(free_cnt);
      for (int l = 0; l < RENAME_W && l < room; l++) begin
        void'(add_lane(l, l % NUM_THREADS, mk_req(CL_FMA, 1, gate)));
        written++;
      end
      step();
    end
    if (written != IQ_FP_DEPTH)
      fail($sformatf("%0d entries written, expected %0d", written, IQ_FP_DEPTH));
    if (free_cnt != '0) fail($sformatf("free count %0d in a full queue", free_cnt));
    if (free_entries != '0) fail($sformatf("%0d free entries in a full queue", free_entries));
    ext_producer(gate, 1, 1'b0);
    drain(100);
    repeat (2) step();
    if (int'(free_cnt) != IQ_FP_DEPTH) fail($sformatf("free count %0d when empty", free_cnt));
    if (int'(free_entries) != IQ_FP_DEPTH)
      fail($sformatf("%0d free entries when empty", free_entries));
    end_test("fill");
  endtask

  // random traffic with kills, load misses, divides and flips
  task automatic test_random(int seed, int cycles);
    ptag_t recent[NUM_THREADS][$];
    int flips;
    start_test();
    void'($urandom(seed));
    flips = 0;
    issue_total = 0;
    single_writes = 0;
    read_woken = 0;
    read_killed = 0;
    read_cleared = 0;
    wake_total = 0;
    err_total = 0;
    kill_total = 0;
    cancel_count = 0;
    room_seen = '{0, 0};
    free_seen = '{0, 0};
    lanes_sent = '{0, 0};
    for (int c = 0; c < cycles; c++) begin
      int thread;
      int lanes;
      int pipe;
      // groups are sized as dispatch sizes them, from counts two cycles old less the lanes
      // written since: more lanes need the room, one lane needs only a free entry
      thread = rand_range(0, NUM_THREADS - 1);
      lanes = rand_range(0, RENAME_W);
      pipe = lanes_sent[0] + lanes_sent[1];
      if (room_seen[0] < pipe + lanes) lanes = (room_seen[0] > pipe) ? room_seen[0] - pipe : 0;
      if (lanes == 0 && free_seen[0] > pipe && rand_range(0, 1) == 1) begin
        lanes = 1;
        single_writes++;
      end
      room_seen[0] = room_seen[1];
      free_seen[0] = free_seen[1];
      lanes_sent[0] = lanes_sent[1];
      room_seen[1] = int'(free_cnt);
      free_seen[1] = int'(free_entries);
      lanes_sent[1] = lanes;
      for (int l = 0; l < lanes; l++) begin
        req_t r;
        int pick;
        ptag_t dst;
        pick = rand_range(0, 99);
        r = mk_req(
            pick < 50 ? CL_FMA : pick < 75 ? CL_FMISC : pick < 88 ? CL_FDIV : CL_ALU,
            rand_range(
                0, NUM_SRC)
        );
        if (r.cls == CL_FDIV && r.nsrc == 0) r.nsrc = 1;
        r.has_dst = (r.cls == CL_FDIV) || (rand_range(0, 9) != 0);
        for (int s = 0; s < r.nsrc; s++) begin
          int kind;
          kind = rand_range(0, 99);
          if (kind < 45 && recent[thread].size() > 0) begin
            r.src[s] = recent[thread][rand_range(0, recent[thread].size()-1)];
          end
          // only source 0 may name an integer register
          if (kind < 45 && recent[thread].size() > 0 && tag_state[r.src[s]] != TAG_FREE
              && tag_state[r.src[s]] != TAG_DEAD && tag_owner[r.src[s]] == thread
              && (s == 0 || r.src[s][PREG_W])) begin
            // an older producer of this thread
          end else if (kind < 85) begin
            r.src[s] = new_tag((s == 0) ? 1'(rand_range(0, 1)) : 1'b1);
            ext_producer(r.src[s], rand_range(0, 12), rand_range(0, 99) < load_pct);
          end else begin
            r.src[s] = ready_tag();
          end
        end
        dst = add_lane(l, thread, r);
        if (r.has_dst) begin
          recent[thread].push_back(dst);
          if (recent[thread].size() > 6) void'(recent[thread].pop_front());
        end
      end

      // a kill now and then, sometimes of the lanes being written
      if (rand_range(0, 199) == 0) begin
        int t;
        t = rand_range(0, NUM_THREADS - 1);
        kill[t].valid = 1'b1;
        kill[t].seq = next_seq[t] - seq_t'(rand_range(0, 12));
        kill_total++;
        recent[t].delete();
      end

      // a payload flip now and then in a waiting entry
      if (rand_range(0, 499) == 0 && flips < 4) begin
        foreach (order[i]) begin
          int id;
          id = order[i];
          // a dropped word never wakes its consumers, so only a producer without one is hit
          if (!uops[id].issued && !uops[id].bad && rd_id[0] != id && rd_id[1] != id
              && (!uops[id].dst_valid || tag_refs[uops[id].dst] == 0)) begin
            for (int e = 0; e < IQ_FP_DEPTH; e++) begin
              if (dut.valid_r[e] && dut.entry_r[e].body.seq == uops[id].seq
                  && dut.entry_r[e].body.tid == uops[id].tid) begin
                flip_entry = e;
                flip_bit = 0;
                flip_go = 1'b1;
                #1 flip_go = 1'b0;
                uops[id].bad = 1'b1;
                uops[id].bad_entry = e;
                flips++;
                if (uops[id].dst_valid) begin
                  tag_state[uops[id].dst] = TAG_DEAD;
                  foreach (recent[uops[id].tid][k]) begin
                    if (recent[uops[id].tid][k] == uops[id].dst) begin
                      recent[uops[id].tid].delete(k);
                      break;
                    end
                  end
                end
              end
            end
            break;
          end
        end
      end
      step();
    end
    drain(400);
    $display("random seed %0d: %0d issued, %0d cancelled, %0d wakeups, %0d kills", seed,
             issue_total, cancel_count, wake_total, kill_total);
    $display("random seed %0d: %0d parity reports, %0d single lanes with no room", seed, err_total,
             single_writes);
    $display("random seed %0d: written sources woken %0d, killed %0d, cleared %0d", seed,
             read_woken, read_killed, read_cleared);
    if (issue_total < cycles / 2 || wake_total == 0 || kill_total == 0
        || (LOAD_SPEC_EN && cancel_count == 0)) begin
      fail("random traffic too thin to exercise the queue");
    end
    end_test($sformatf("random seed %0d", seed));
  endtask

  // +FAULT=<name> breaks the scheduler on purpose, to show that the checks catch it
  string fault;
  int    extra_seeds;

  initial begin
    if (!$value$plusargs("FAULT=%s", fault)) fault = "";
    case (fault)
      "": ;
      "fdiv_busy": force dut.port_en[1] = 1'b1;
      "no_cancel": force dut.cancel_r = '0;
      "no_wake": force dut.wake_valid_r = '0;
      "no_kill_read": force dut.rd_killed = '0;
      "no_parity": force dut.rd_par_err = '0;
      "no_state_parity": force dut.sel_state_bad = '0;
      default: $fatal(1, "unknown fault %s", fault);
    endcase
  end

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    next_id = 0;
    flip_go = 1'b0;
    flip_entry = 0;
    flip_bit = 0;
    do_reset();

    test_age_order();
    test_back_to_back();
    test_divide();
    test_kill_stages();
    if (LOAD_SPEC_EN) begin
      test_poison();
      test_write_cycle(1'b1);
      test_write_cycle(1'b0);
      do_reset();
      test_backoff();
    end
    do_reset();
    test_parity();
    test_at_head();
    do_reset();
    test_iss_hold();
    for (int k = 0; k <= STATE_PAR; k++) begin
      if (LOAD_SPEC_EN || !(k inside {STATE_ISSUED_SET, STATE_ISSUED_CLEAR}))
        test_state(state_flip_e'(k));
    end
    do_reset();
    test_div_after_reset();
    do_reset();
    test_fill();
    do_reset();
    test_random(1, 4000);
    do_reset();
    test_random(7, 4000);

    // +SEEDS=<n> adds n longer random runs, seeds 100 and up
    if ($value$plusargs("SEEDS=%d", extra_seeds)) begin
      for (int i = 0; i < extra_seeds; i++) begin
        do_reset();
        test_random(100 + i, 20000);
      end
    end

    $display("tb_iq_fp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
