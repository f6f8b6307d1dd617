module tb_iq_int;
  import wb_pkg::*;

  localparam int MAX_ERRORS = 20;
  localparam int NUM_IQ = 2;
  localparam int NUM_SEL = 2;
  localparam int NUM_TAGS = 1 << PREG_W;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus
  ikill_t   [NUM_THREADS-1:0]                                kill;
  logic     [     NUM_IQ-1:0][   RENAME_W-1:0]               wr_valid;
  iq_uop_t  [   RENAME_W-1:0]                                wr_uop;
  wake_t    [   NUM_WAKE-1:0]                                ext_wake;
  wake_t    [   NUM_WAKE-1:0]                                wake;
  poison_t                                                   poison_kill;
  poison_t                                                   poison_clear;
  seq_t     [NUM_THREADS-1:0]                                head_seq;
  logic     [NUM_THREADS-1:0]                                window_empty;

  // responses
  logic     [     NUM_IQ-1:0][   IQ_CNT_W-1:0]               free_cnt;
  logic     [     NUM_IQ-1:0][   IQ_CNT_W-1:0]               free_entries;
  logic     [     NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] thread_cnt;
  wake_t    [            3:0]                                int_wake;
  logic     [            3:0]                                iss_valid;
  iss_pkt_t [            3:0]                                iss_pkt;
  logic     [            3:0]                                iss_cancel;
  err_rpt_t                                                  err;
  logic                                                      pc_rd_valid;
  rob_idx_t                                                  pc_rd_idx;
  vaddr_t                                                    alubr_pc;
  logic                                                      alubr_pc_busy;
  logic                                                      iss_err;
  logic                                                      iss_hold;

  wb_iq_int dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_kill        (kill),
      .i_wr_valid    (wr_valid),
      .i_wr_uop      (wr_uop),
      .o_free_cnt    (free_cnt),
      .o_free_entries(free_entries),
      .o_thread_cnt  (thread_cnt),
      .i_wake        (wake),
      .o_wake        (int_wake),
      .i_poison_kill (poison_kill),
      .i_poison_clear(poison_clear),
      .i_head_seq    (head_seq),
      .i_window_empty(window_empty),
      .o_alubr_pc_rd_valid(pc_rd_valid),
      .o_alubr_pc_rd_idx(pc_rd_idx),
      .i_alubr_pc(alubr_pc),
      .i_alubr_pc_busy(alubr_pc_busy),
      .o_iss_valid   (iss_valid),
      .o_iss_pkt     (iss_pkt),
      .o_iss_cancel  (iss_cancel),
      .o_iss_err     (iss_err),
      .i_iss_hold    (iss_hold),
      .o_err         (err)
  );

  // the integer slots come back from the scheduler itself, as in wb_top
  always_comb begin
    wake = ext_wake;
    wake[W_ALU0] = int_wake[0];
    wake[W_ALUBR] = int_wake[1];
    wake[W_ALU1] = int_wake[2];
    wake[W_ALUMD] = int_wake[3];
  end

  // pc copy of the reorder buffer, read data registered like the array's
  // every pc is a function of the rob index, so the copy needs no state
  function automatic vaddr_t pc_of(rob_idx_t rob);
    return vaddr_t'({rob, 4'h9, rob, 2'b00}) ^ vaddr_t'(39'h12_3456_7000);
  endfunction

  always_ff @(posedge clk) begin
    // an ordering-violation read takes the array, so a read beside it returns no pc
    alubr_pc <= (pc_rd_valid && !alubr_pc_busy) ? pc_of(pc_rd_idx) : vaddr_t'('x);
  end

  // reference entries, age is the order of writing
  typedef struct {
    bit                      valid;
    longint                  age;
    iq_uop_t                 uop;
    bit [INT_SRC_MAX-1:0]    ready;
    poison_t [INT_SRC_MAX-1:0] poison;
    bit                      held;
    int                      cancels;
    bit                      head_hit;
  } ment_t;

  // reference pipeline stage
  typedef struct {
    bit      valid;
    bit      held;
    int      entry;
    iq_uop_t uop;
    poison_t poison;
  } mstage_t;

  ment_t   model_q         [NUM_IQ]       [IQ_INT_DEPTH];
  mstage_t model_rd        [NUM_IQ]       [NUM_SEL];
  mstage_t model_pkt       [NUM_IQ]       [NUM_SEL];
  bit      model_cancel    [NUM_IQ]       [NUM_SEL];
  bit      model_mul_hist  [2];
  bit      model_div_busy;
  tid_t    model_div_tid;
  seq_t    model_div_seq;
  bit      model_div_read;
  bit      model_div_pkt;
  bit      model_div_iss;
  longint  age_count;

  // tag table of the testbench, standing in for the ready table
  bit      tag_ready       [NUM_TAGS];
  poison_t tag_poison      [NUM_TAGS];
  int      next_tag;
  int      recent          [NUM_THREADS]  [8];
  seq_t    thread_seq      [NUM_THREADS];

  // loads and divides in flight in the modelled cluster
  int      load_tag        [NUM_MEM_PORTS][LSU_RPT_LAT + 1];
  bit      load_spec       [NUM_MEM_PORTS][LSU_RPT_LAT + 1];
  int      fill_at         [NUM_TAGS];
  int      div_at;
  int      div_tag;
  bit      div_last;

  // knobs of the random traffic
  int      knob_write;
  int      knob_load;
  int      knob_miss;
  int      knob_kill;
  int      knob_head;
  int      knob_md;
  int      knob_chain;
  int      knob_pc_busy;

  // run-time loop bounds, so the simulator does not unroll the reference
  int      depth = IQ_INT_DEPTH;
  int      num_wake = NUM_WAKE;
  int      num_tags = NUM_TAGS;
  int      num_iq = NUM_IQ;

  int      cycle;
  int      errors;
  int      passed;
  int      failed;
  int      test_errors;
  int      issued;
  int      cancelled;
  int      read_woken;
  int      read_killed;
  int      read_cleared;

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int port_of(int q, int p);
    return (q == Q_INT0) ? ((p == 0) ? P_ALU0 : P_ALUBR) : ((p == 0) ? P_ALU1 : P_ALUMD);
  endfunction

  function automatic poison_t entry_poison(ment_t en);
    poison_t poison;
    poison = '0;
    for (int s = 0; s < INT_SRC_MAX; s++) begin
      poison |= en.poison[s];
    end
    return poison;
  endfunction

  function automatic bit class_on_port(int q, int p, uop_class_e cls);
    if (p == 0) begin
      return cls == CL_ALU;
    end
    if (q == Q_INT0) begin
      return (cls == CL_ALU) || (cls == CL_BR) || (cls == CL_CSR);
    end
    return ((cls == CL_ALU) && !model_mul_hist[1]) || (cls == CL_MUL) || (cls == CL_DIV);
  endfunction

  function automatic bit is_fast(iq_uop_t uop);
    return uop.dst_valid && ((uop.cls == CL_ALU) || (uop.cls == CL_BR) || (uop.cls == CL_CSR));
  endfunction

  // wakeup of one source against a bus
  task automatic bus_wake(input wake_t bus[NUM_WAKE], input ptag_t tag, output bit hit,
                          output poison_t poison);
    hit = 1'b0;
    poison = '0;
    for (int k = 0; k < num_wake; k++) begin
      if ((k != W_FDIV) && bus[k].valid && (bus[k].tag == tag)) begin
        hit = 1'b1;
        if (LOAD_SPEC_EN && WAKE_POISON_EN[k]) begin
          poison |= bus[k].poison;
        end
      end
    end
  endtask

  `include "dv/unit/iq_source_read.svh"

  // D2 read of the written sources, from the tag table and this cycle's bus
  task automatic table_read(input wake_t bus[NUM_WAKE]);
    for (int l = 0; l < RENAME_W; l++) begin
      if (wr_valid[Q_INT0][l] || wr_valid[Q_INT1][l]) begin
        for (int s = 0; s < INT_SRC_MAX; s++) begin
          bit      hit;
          bit      ready;
          poison_t poison;
          poison_t woken;
          if (!wr_uop[l].src_valid[s]) continue;
          ready = wr_uop[l].src_ready[s];
          poison = ready ? wr_uop[l].src_poison[s] : '0;
          bus_wake(bus, wr_uop[l].src[s], hit, woken);
          case (source_read(hit, woken, poison_kill, poison_clear, ready, poison))
            SRC_WOKEN: read_woken++;
            SRC_KILLED: read_killed++;
            SRC_CLEARED: read_cleared++;
            default: ;
          endcase
          wr_uop[l].src_ready[s]  = ready;
          wr_uop[l].src_poison[s] = poison;
        end
      end
    end
  endtask

  // the pc is defined on ALU/BR alone
  function automatic iss_pkt_t pkt_of(iq_uop_t uop, int port);
    iss_pkt_t pkt;
    pkt = '0;
    pkt.tid = uop.tid;
    pkt.rob = uop.rob;
    pkt.seq = uop.seq;
    pkt.cls = uop.cls;
    pkt.part = PART_WHOLE;
    pkt.ctrl = uop.ctrl;
    pkt.imm = uop.imm;
    pkt.pc = (port == P_ALUBR) ? uop.pc : '0;
    pkt.dst_valid = uop.dst_valid;
    pkt.dst = uop.dst;
    for (int s = 0; s < INT_SRC_MAX; s++) begin
      pkt.src_valid[s] = uop.src_valid[s];
      pkt.src[s] = uop.src[s];
    end
    return pkt;
  endfunction

  function automatic iss_pkt_t pkt_seen(int port);
    iss_pkt_t pkt;
    pkt = iss_pkt[port];
    if (port != P_ALUBR) begin
      pkt.pc = '0;
    end
    return pkt;
  endfunction

  // one cycle of the reference: check the outputs, then advance the state
  task automatic model_cycle();
    int      grant         [NUM_IQ][NUM_SEL];
    bit      sel_live      [NUM_IQ][NUM_SEL];
    poison_t sel_poison    [NUM_IQ][NUM_SEL];
    wake_t   bus           [NUM_WAKE];
    wake_t   exp_wake      [4];
    bit      leave         [NUM_IQ][IQ_INT_DEPTH];
    bit      iss_live      [NUM_IQ][NUM_SEL];
    bit      div_done;
    mstage_t next_rd       [NUM_IQ][NUM_SEL];
    mstage_t next_pkt      [NUM_IQ][NUM_SEL];
    bit      next_cancel   [NUM_IQ][NUM_SEL];
    bit      md_sel_mul;
    bit      md_sel_div;

    // select: oldest eligible request per port, port 0 first
    for (int q = 0; q < num_iq; q++) begin
      for (int p = 0; p < NUM_SEL; p++) begin
        grant[q][p] = -1;
        sel_live[q][p] = 1'b0;
        sel_poison[q][p] = '0;
        if ((q == Q_INT1) && (p == 1) && model_div_busy && !ext_wake[W_DIV].valid) begin
          continue;
        end
        if ((q == Q_INT0) && (p == 1) && alubr_pc_busy) begin
          continue;
        end
        for (int e = 0; e < depth; e++) begin
          ment_t en;
          en = model_q[q][e];
          if (!en.valid || en.held || (en.ready != '1)) continue;
          if (en.uop.at_head && !en.head_hit) continue;
          if ((en.cancels >= 2) && (entry_poison(en) != '0)) continue;
          if (!class_on_port(q, p, en.uop.cls)) continue;
          if (en.uop.pc_used && !((q == Q_INT0) && (p == 1))) continue;
          if ((p == 1) && (grant[q][0] == e)) continue;
          if ((grant[q][p] < 0) || (en.age < model_q[q][grant[q][p]].age)) begin
            grant[q][p] = e;
          end
        end
        sel_live[q][p] = (grant[q][p] >= 0)
            && !kill_hit(kill, model_q[q][grant[q][p]].uop.tid, model_q[q][grant[q][p]].uop.seq);
        sel_poison[q][p] = (grant[q][p] >= 0) ? entry_poison(model_q[q][grant[q][p]]) : '0;
      end
    end

    // issue packets and cancels
    for (int q = 0; q < num_iq; q++) begin
      for (int p = 0; p < NUM_SEL; p++) begin
        int port;
        port = port_of(q, p);
        iss_live[q][p] = model_pkt[q][p].valid
            && !kill_hit(kill, model_pkt[q][p].uop.tid, model_pkt[q][p].uop.seq);
        if (iss_valid[port] !== iss_live[q][p]) begin
          fail($sformatf("port %0d issue valid %b, expected %b", port, iss_valid[port],
                         iss_live[q][p]));
        end else if (iss_live[q][p] && (pkt_seen(port) !== pkt_of(model_pkt[q][p].uop, port))) begin
          fail($sformatf("port %0d packet seq %0d, expected seq %0d", port, iss_pkt[port].seq,
                         model_pkt[q][p].uop.seq));
        end
        if (iss_cancel[port] !== model_cancel[q][p]) begin
          fail($sformatf("port %0d cancel %b, expected %b", port, iss_cancel[port],
                         model_cancel[q][p]));
        end
        if (iss_live[q][p]) begin
          issued++;
        end
      end
    end

    // wakeups of this cycle
    for (int k = 0; k < num_wake; k++) begin
      bus[k] = ext_wake[k];
    end
    for (int q = 0; q < num_iq; q++) begin
      for (int p = 0; p < NUM_SEL; p++) begin
        int port;
        port = port_of(q, p);
        exp_wake[port] = '0;
        if (sel_live[q][p] && is_fast(model_q[q][grant[q][p]].uop)) begin
          exp_wake[port].valid = 1'b1;
          exp_wake[port].tag = model_q[q][grant[q][p]].uop.dst;
          exp_wake[port].poison = sel_poison[q][p];
        end
      end
    end
    if (iss_live[Q_INT1][1] && (model_pkt[Q_INT1][1].uop.cls == CL_MUL)
        && model_pkt[Q_INT1][1].uop.dst_valid) begin
      exp_wake[P_ALUMD].valid = 1'b1;
      exp_wake[P_ALUMD].tag = model_pkt[Q_INT1][1].uop.dst;
      exp_wake[P_ALUMD].poison = model_pkt[Q_INT1][1].poison;
    end
    for (int port = 0; port < 4; port++) begin
      if (int_wake[port].valid !== exp_wake[port].valid) begin
        fail($sformatf("wakeup %0d valid %b, expected %b (tag %h, grants %0d %0d %0d %0d)", port,
                       int_wake[port].valid, exp_wake[port].valid, exp_wake[port].tag,
                       grant[0][0], grant[0][1], grant[1][0], grant[1][1]));
        if (port == P_ALUMD) begin
          $display("  q1 grants %b %b, div busy %b model %b, mul hist %b model %b%b",
                   dut.g_queue[1].u_queue.grant[0], dut.g_queue[1].u_queue.grant[1],
                   dut.div_busy_r, model_div_busy, dut.mul_hist_r, model_mul_hist[1],
                   model_mul_hist[0]);
        end
      end else if (exp_wake[port].valid && ((int_wake[port].tag !== exp_wake[port].tag)
                 || (int_wake[port].poison !== exp_wake[port].poison))) begin
        fail($sformatf("wakeup %0d tag %h poison %h, expected %h %h", port, int_wake[port].tag,
                       int_wake[port].poison, exp_wake[port].tag, exp_wake[port].poison));
      end
      bus[port] = exp_wake[port];
    end
    table_read(bus);

    // counts
    for (int q = 0; q < num_iq; q++) begin
      int free;
      int mine[NUM_THREADS];
      free = 0;
      foreach (mine[t]) mine[t] = 0;
      for (int e = 0; e < depth; e++) begin
        if (!model_q[q][e].valid) free++;
        else mine[int'(model_q[q][e].uop.tid)]++;
      end
      if (int'(free_cnt[q]) > free) begin
        fail($sformatf("queue %0d reports room for %0d, %0d entries are free", q, free_cnt[q],
                       free));
      end
      if (int'(free_entries[q]) != free) begin
        fail($sformatf("queue %0d reports %0d free entries, %0d are", q, free_entries[q], free));
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (int'(thread_cnt[q][t]) != mine[t]) begin
          fail($sformatf("queue %0d thread %0d count %0d, expected %0d", q, t, thread_cnt[q][t],
                         mine[t]));
        end
      end
    end

    // pipeline advance
    for (int q = 0; q < num_iq; q++) begin
      for (int p = 0; p < NUM_SEL; p++) begin
        mstage_t rd;
        rd = model_rd[q][p];
        next_pkt[q][p] = '{default: '0};
        if (rd.valid && !kill_hit(kill, rd.uop.tid, rd.uop.seq)
            && ((rd.poison & poison_kill) == '0)) begin
          next_pkt[q][p] = rd;
          next_pkt[q][p].poison = rd.poison & ~poison_clear;
          next_pkt[q][p].held = rd.held && ((rd.poison & ~poison_clear) != '0);
        end
        next_rd[q][p] = '{default: '0};
        if (sel_live[q][p] && ((sel_poison[q][p] & poison_kill) == '0)) begin
          next_rd[q][p].valid = 1'b1;
          next_rd[q][p].entry = grant[q][p];
          next_rd[q][p].uop = model_q[q][grant[q][p]].uop;
          next_rd[q][p].poison = sel_poison[q][p] & ~poison_clear;
          next_rd[q][p].held = (sel_poison[q][p] & ~poison_clear) != '0;
        end
        next_cancel[q][p] = iss_live[q][p] && ((model_pkt[q][p].poison & poison_kill) != '0);
        if (next_cancel[q][p]) cancelled++;
      end
    end

    // entries leaving, held and cancelled
    for (int q = 0; q < num_iq; q++) begin
      for (int e = 0; e < depth; e++) begin
        leave[q][e] = 1'b0;
      end
      for (int p = 0; p < NUM_SEL; p++) begin
        mstage_t rd;
        mstage_t pk;
        rd = model_rd[q][p];
        pk = model_pkt[q][p];
        if (sel_live[q][p]) begin
          if ((sel_poison[q][p] & poison_kill) != '0) begin
            model_q[q][grant[q][p]].cancels++;
          end else if ((sel_poison[q][p] & ~poison_clear) == '0) begin
            leave[q][grant[q][p]] = 1'b1;
          end else begin
            model_q[q][grant[q][p]].held = 1'b1;
          end
        end
        if (rd.valid && rd.held) begin
          if ((rd.poison & poison_kill) != '0) begin
            model_q[q][rd.entry].held = 1'b0;
            model_q[q][rd.entry].cancels++;
          end else if ((rd.poison & ~poison_clear) == '0) begin
            leave[q][rd.entry] = 1'b1;
          end
        end
        if (pk.valid && pk.held) begin
          if ((pk.poison & poison_kill) != '0) begin
            model_q[q][pk.entry].held = 1'b0;
            model_q[q][pk.entry].cancels++;
          end else begin
            leave[q][pk.entry] = 1'b1;
          end
        end
      end
    end

    // multiply history and divide port
    md_sel_mul = sel_live[Q_INT1][1] && (model_q[Q_INT1][grant[Q_INT1][1]].uop.cls == CL_MUL);
    md_sel_div = sel_live[Q_INT1][1] && (model_q[Q_INT1][grant[Q_INT1][1]].uop.cls == CL_DIV)
                 && ((sel_poison[Q_INT1][1] & poison_kill) == '0);
    div_done = ext_wake[W_DIV].valid || kill_hit(kill, model_div_tid, model_div_seq)
               || (model_div_read && model_rd[Q_INT1][1].valid
                   && ((model_rd[Q_INT1][1].poison & poison_kill) != '0))
               || (model_div_iss && model_cancel[Q_INT1][1]);
    model_div_iss = model_div_pkt && iss_live[Q_INT1][1];
    model_div_pkt = model_div_read && next_pkt[Q_INT1][1].valid;
    model_div_read = md_sel_div;
    model_div_busy = md_sel_div || (model_div_busy && !div_done);
    if (md_sel_div) begin
      model_div_tid = model_q[Q_INT1][grant[Q_INT1][1]].uop.tid;
      model_div_seq = model_q[Q_INT1][grant[Q_INT1][1]].uop.seq;
    end
    model_mul_hist[1] = model_mul_hist[0];
    model_mul_hist[0] = md_sel_mul;

    // sources of the entries that stay
    for (int q = 0; q < num_iq; q++) begin
      for (int e = 0; e < depth; e++) begin
        ment_t en;
        en = model_q[q][e];
        if (!en.valid) continue;
        if (leave[q][e] || kill_hit(kill, en.uop.tid, en.uop.seq)) begin
          model_q[q][e].valid = 1'b0;
          continue;
        end
        for (int s = 0; s < INT_SRC_MAX; s++) begin
          bit      hit;
          poison_t woken;
          bus_wake(bus, en.uop.src[s], hit, woken);
          if (!en.uop.src_valid[s]) continue;
          if (hit) begin
            en.ready[s]  = (woken & poison_kill) == '0;
            en.poison[s] = en.ready[s] ? woken & ~poison_clear : '0;
          end else if ((en.poison[s] & poison_kill) != '0) begin
            en.ready[s]  = 1'b0;
            en.poison[s] = '0;
          end else begin
            en.poison[s] &= ~poison_clear;
          end
        end
        en.cancels = (model_q[q][e].cancels > 2) ? 2 : model_q[q][e].cancels;
        en.head_hit = en.uop.at_head && window_empty[en.uop.tid]
                      && (en.uop.seq == head_seq[en.uop.tid]);
        model_q[q][e] = en;
      end
    end

    // writes, sources as the table read gave them
    for (int q = 0; q < num_iq; q++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        ment_t en;
        int    slot;
        if (!wr_valid[q][l] || kill_hit(kill, wr_uop[l].tid, wr_uop[l].seq)) continue;
        slot = -1;
        for (int e = depth - 1; e >= 0; e--) begin
          if (!model_q[q][e].valid) slot = e;
        end
        if (slot < 0) begin
          fail($sformatf("queue %0d written while full", q));
          continue;
        end
        en.valid = 1'b1;
        en.age = age_count++;
        en.uop = wr_uop[l];
        en.held = 1'b0;
        en.cancels = 0;
        en.head_hit = 1'b0;
        for (int s = 0; s < INT_SRC_MAX; s++) begin
          en.ready[s]  = !wr_uop[l].src_valid[s] || wr_uop[l].src_ready[s];
          en.poison[s] = (LOAD_SPEC_EN && wr_uop[l].src_valid[s]) ? wr_uop[l].src_poison[s] : '0;
        end
        model_q[q][slot] = en;
      end
    end

    model_rd = next_rd;
    model_pkt = next_pkt;
    model_cancel = next_cancel;

    // the tag table follows the same bus
    for (int t = 0; t < num_tags; t++) begin
      bit      hit;
      poison_t woken;
      bus_wake(bus, ptag_t'(t), hit, woken);
      if (hit) begin
        tag_ready[t]  = (woken & poison_kill) == '0;
        tag_poison[t] = tag_ready[t] ? woken & ~poison_clear : '0;
      end else if ((tag_poison[t] & poison_kill) != '0) begin
        tag_ready[t]  = 1'b0;
        tag_poison[t] = '0;
      end else begin
        tag_poison[t] &= ~poison_clear;
      end
    end
  endtask

  task automatic clear_inputs();
    kill = '0;
    wr_valid = '0;
    wr_uop = '0;
    ext_wake = '0;
    poison_kill = '0;
    poison_clear = '0;
    alubr_pc_busy = 1'b0;
    iss_hold = 1'b0;
  endtask

  task automatic step();
    // let the combinational outputs settle on this cycle's inputs
    #1;
    model_cycle();
    @(posedge clk);
    #1;
    cycle++;
    clear_inputs();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    clear_inputs();
    head_seq = '0;
    window_empty = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    foreach (model_q[q, e]) model_q[q][e].valid = 1'b0;
    foreach (model_rd[q, p]) model_rd[q][p] = '{default: '0};
    foreach (model_pkt[q, p]) model_pkt[q][p] = '{default: '0};
    foreach (model_cancel[q, p]) model_cancel[q][p] = 1'b0;
    model_mul_hist = '{default: 1'b0};
    model_div_busy = 1'b0;
    model_div_read = 1'b0;
    model_div_pkt = 1'b0;
    model_div_iss = 1'b0;
    model_div_tid = '0;
    model_div_seq = '0;
    foreach (tag_ready[t]) tag_ready[t] = 1'b1;
    foreach (tag_poison[t]) tag_poison[t] = '0;
    foreach (fill_at[t]) fill_at[t] = -1;
    foreach (load_tag[m, c]) load_tag[m][c] = -1;
    next_tag = 64;
    div_at = -1;
    div_last = 1'b0;
    foreach (thread_seq[t]) thread_seq[t] = '0;
    foreach (recent[t, k]) recent[t][k] = -1;
  endtask

  function automatic bit tag_in_use(int tag);
    for (int q = 0; q < num_iq; q++) begin
      for (int e = 0; e < depth; e++) begin
        if (model_q[q][e].valid && (model_q[q][e].uop.dst == ptag_t'(tag))) return 1'b1;
        for (int s = 0; s < INT_SRC_MAX; s++) begin
          if (model_q[q][e].valid && (model_q[q][e].uop.src[s] == ptag_t'(tag))) return 1'b1;
        end
      end
    end
    if (fill_at[tag] >= 0) return 1'b1;
    return (div_at >= 0) && (div_tag == tag);
  endfunction

  // fresh integer tag, never one that a queued micro-op still names
  function automatic ptag_t fresh_tag();
    for (int n = 0; n < num_tags; n++) begin
      next_tag = (next_tag + 1) % (NUM_TAGS / 2);
      if ((next_tag >= 8) && !tag_in_use(next_tag)) break;
    end
    tag_ready[next_tag] = 1'b0;
    tag_poison[next_tag] = '0;
    return ptag_t'(next_tag);
  endfunction

  // a recent destination of the thread, so chains form, else a register that is ready
  function automatic ptag_t source_tag(int thread);
    int back;
    back = $urandom_range(0, knob_chain);
    if ((back < 8) && (recent[thread][back] >= 0)) begin
      return ptag_t'(recent[thread][back]);
    end
    return ptag_t'($urandom_range(1, 7));
  endfunction

  task automatic push_recent(int thread, int tag);
    for (int k = 7; k > 0; k--) begin
      recent[thread][k] = recent[thread][k-1];
    end
    recent[thread][0] = tag;
  endtask

  // one D2 group of one thread, steered over both queues
  task automatic random_group();
    int   room [NUM_IQ];
    int   placed [NUM_IQ];
    int   thread;
    for (int q = 0; q < num_iq; q++) begin
      room[q] = int'(free_cnt[q]);
      placed[q] = 0;
    end
    thread = $urandom_range(0, NUM_THREADS - 1);
    if (kill[thread].valid) return;
    for (int l = 0; l < RENAME_W; l++) begin
      int q;
      iq_uop_t u;
      if ($urandom_range(0, 99) >= knob_write) continue;
      q = $urandom_range(0, 1);
      // a single lane needs only a free entry
      if (!((placed[q] < room[q]) || ((placed[q] == 0) && (free_entries[q] != '0)))) continue;
      placed[q]++;
      u = '0;
      u.tid = tid_t'(thread);
      u.seq = thread_seq[thread] + seq_t'(l);
      u.rob = rob_idx_t'($urandom);
      u.ctrl = CTRL_W'($urandom);
      u.imm = $urandom;
      u.pc = pc_of(u.rob);
      if ($urandom_range(0, 99) < knob_md) begin
        u.cls = (q == Q_INT0) ? (($urandom_range(0, 1) == 0) ? CL_BR : CL_CSR)
                              : (($urandom_range(0, 2) == 0) ? CL_DIV : CL_MUL);
      end else begin
        u.cls = CL_ALU;
      end
      u.at_head = (u.cls == CL_CSR) && ($urandom_range(0, 99) < knob_head);
      // branches, and an alu micro-op that reads its pc (AUIPC), go to queue 0 only
      u.pc_used = (u.cls == CL_BR) || ((q == Q_INT0) && (u.cls == CL_ALU)
                                       && ($urandom_range(0, 3) == 0));
      for (int s = 0; s < INT_SRC_MAX; s++) begin
        if ($urandom_range(0, 3) != 0) begin
          u.src_valid[s] = 1'b1;
          u.src[s] = source_tag(thread);
          u.src_ready[s] = tag_ready[int'(u.src[s])];
          u.src_poison[s] = tag_poison[int'(u.src[s])];
        end
      end
      u.dst_valid = (u.cls == CL_DIV) || ($urandom_range(0, 7) != 0);
      if (u.dst_valid) begin
        u.dst = fresh_tag();
        push_recent(thread, int'(u.dst));
      end
      wr_valid[q][l] = 1'b1;
      wr_uop[l] = u;
    end
    thread_seq[thread] += seq_t'(RENAME_W);
  endtask

  // modelled cluster: divide reports, loads with speculative wakeups, fills
  task automatic cluster_inputs();
    // divide report some cycles after issue, none for a cancelled one; the cancel names the
    // packet of the previous cycle, so it is taken before this cycle's issue
    if (iss_cancel[P_ALUMD] && (div_at >= 0) && div_last) begin
      div_at = -1;
    end
    div_last = 1'b0;
    if (iss_valid[P_ALUMD] && (iss_pkt[P_ALUMD].cls == CL_DIV)) begin
      div_at = cycle + $urandom_range(3, 8);
      div_tag = int'(iss_pkt[P_ALUMD].dst);
      div_last = 1'b1;
    end
    if (div_at == cycle) begin
      ext_wake[W_DIV].valid = 1'b1;
      ext_wake[W_DIV].tag = ptag_t'(div_tag);
      div_at = -1;
    end

    // loads: speculative wakeup one cycle after issue, report four cycles after issue
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      int bit_index;
      int slot;
      slot = cycle % LSU_RPT_LAT;
      bit_index = m * LSU_RPT_LAT + slot;
      if (load_tag[m][slot] >= 0) begin
        if (!load_spec[m][slot]) begin
          fill_at[load_tag[m][slot]] = cycle;
        end else if ($urandom_range(0, 99) < knob_miss) begin
          poison_kill[bit_index] = 1'b1;
          fill_at[load_tag[m][slot]] = cycle + $urandom_range(2, 9);
        end else begin
          poison_clear[bit_index] = 1'b1;
        end
        load_tag[m][slot] = -1;
      end
      if ((load_tag[m][slot] < 0) && ($urandom_range(0, 99) < knob_load)) begin
        load_tag[m][slot] = int'(fresh_tag());
        load_spec[m][slot] = LOAD_SPEC_EN && ($urandom_range(0, 7) != 0);
        push_recent($urandom_range(0, NUM_THREADS - 1), load_tag[m][slot]);
      end
    end
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      int slot;
      slot = (cycle + LSU_RPT_LAT - 1) % LSU_RPT_LAT;
      if ((load_tag[m][slot] >= 0) && load_spec[m][slot] && !ext_wake[W_MEM0+m].valid) begin
        ext_wake[W_MEM0+m].valid = 1'b1;
        ext_wake[W_MEM0+m].tag = ptag_t'(load_tag[m][slot]);
        ext_wake[W_MEM0+m].poison[m*LSU_RPT_LAT+slot] = 1'b1;
      end
    end
    for (int t = 0; t < num_tags; t++) begin
      if (fill_at[t] == cycle) begin
        if (!ext_wake[W_FILL].valid) begin
          ext_wake[W_FILL].valid = 1'b1;
          ext_wake[W_FILL].tag = ptag_t'(t);
          fill_at[t] = -1;
        end else begin
          fill_at[t]++;
        end
      end
    end

    // execute-at-head: point each thread at its oldest queued micro-op
    for (int t = 0; t < NUM_THREADS; t++) begin
      longint oldest;
      oldest = -1;
      for (int q = 0; q < num_iq; q++) begin
        for (int e = 0; e < depth; e++) begin
          if (model_q[q][e].valid && (model_q[q][e].uop.tid == tid_t'(t))
              && ((oldest < 0) || (model_q[q][e].age < oldest))) begin
            oldest = model_q[q][e].age;
            head_seq[t] = model_q[q][e].uop.seq;
          end
        end
      end
      window_empty[t] = ($urandom_range(0, 3) != 0);
    end

    // the pc copy is busy in some cycles, as when an ordering violation reads it
    alubr_pc_busy = $urandom_range(0, 99) < knob_pc_busy;

    // thread kill from a random point of the thread's recent numbers
    if ($urandom_range(0, 999) < knob_kill) begin
      int t;
      t = $urandom_range(0, NUM_THREADS - 1);
      kill[t].valid = 1'b1;
      kill[t].seq = thread_seq[t] - seq_t'($urandom_range(1, 24));
      foreach (recent[t][k]) recent[t][k] = -1;
    end
  endtask

  task automatic run_random(string name, int cycles);
    int start_errors;
    start_errors = errors;
    issued = 0;
    cancelled = 0;
    read_woken = 0;
    read_killed = 0;
    read_cleared = 0;
    do_reset();
    for (int c = 0; c < cycles; c++) begin
      cluster_inputs();
      random_group();
      if (iss_err) fail("issue-time check failed without a fault");
      step();
    end
    // drain: no more writes or loads
    knob_load = 0;
    for (int c = 0; c < 200; c++) begin
      cluster_inputs();
      step();
    end
    for (int q = 0; q < num_iq; q++) begin
      for (int e = 0; e < depth; e++) begin
        if (model_q[q][e].valid && (model_q[q][e].ready == '1) && !model_q[q][e].uop.at_head) begin
          fail($sformatf("queue %0d micro-op seq %0d class %0d ready and never issued (held %b, cancels %0d, poison %h, divide busy %b)",
                         q, model_q[q][e].uop.seq, model_q[q][e].uop.cls, model_q[q][e].held,
                         model_q[q][e].cancels, entry_poison(model_q[q][e]), model_div_busy));
        end
      end
    end
    if (errors == start_errors) begin
      passed++;
      $display("PASS %s (%0d issued, %0d cancelled, written sources woken %0d, killed %0d, cleared %0d)",
               name, issued, cancelled, read_woken, read_killed, read_cleared);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  task automatic set_knobs(int write, int load, int miss, int kill_rate, int head, int md,
                           int chain);
    knob_write = write;
    knob_load = load;
    knob_miss = miss;
    knob_kill = kill_rate;
    knob_head = head;
    knob_md = md;
    knob_chain = chain;
  endtask

  // entry parity: one flipped bit of any field drops the micro-op and reports its entry
  typedef enum int {
    FLIP_IMM,
    FLIP_CTRL,
    FLIP_TID,
    FLIP_SEQ,
    FLIP_CLS,
    FLIP_ROB,
    FLIP_SRC_VALID,
    FLIP_SRC,
    FLIP_DST,
    FLIP_DST_VALID,
    FLIP_FAST,
    FLIP_AT_HEAD,
    FLIP_PC_USED
  } flip_field_e;

  task automatic flip_entry(int q, flip_field_e field);
    iq_int_sched_t   sched;
    iq_int_payload_t payload;
    sched   = '0;
    payload = '0;
    case (field)
      FLIP_IMM:       payload.imm[3] = 1'b1;
      FLIP_CTRL:      payload.ctrl[CTRL_W-1] = 1'b1;
      FLIP_TID:       sched.tid[0] = 1'b1;
      FLIP_SEQ:       sched.seq[4] = 1'b1;
      FLIP_CLS:       sched.cls[1] = 1'b1;
      FLIP_ROB:       sched.rob[ROB_IDX_W-1] = 1'b1;
      FLIP_SRC_VALID: sched.src_valid[1] = 1'b1;
      FLIP_SRC:       sched.src[1][2] = 1'b1;
      FLIP_DST:       sched.dst[0] = 1'b1;
      FLIP_DST_VALID: payload.dst_valid = 1'b1;
      FLIP_FAST:      sched.fast = 1'b1;
      FLIP_AT_HEAD:   sched.at_head = 1'b1;
      default:        sched.pc_used = 1'b1;
    endcase
    // entry 0 is row 0 of payload bank 0, held once per port
    if (q == Q_INT0) begin
      dut.g_queue[0].u_queue.g_entry[0].sched_q ^= sched;
      dut.g_queue[0].u_queue.g_payload[0].g_port[0].u_ram.g_macro.u_macro.mem_r[0] ^= payload;
      dut.g_queue[0].u_queue.g_payload[0].g_port[1].u_ram.g_macro.u_macro.mem_r[0] ^= payload;
    end else begin
      dut.g_queue[1].u_queue.g_entry[0].sched_q ^= sched;
      dut.g_queue[1].u_queue.g_payload[0].g_port[0].u_ram.g_macro.u_macro.mem_r[0] ^= payload;
      dut.g_queue[1].u_queue.g_payload[0].g_port[1].u_ram.g_macro.u_macro.mem_r[0] ^= payload;
    end
  endtask

  task automatic test_parity(int q, flip_field_e field);
    int start_errors;
    bit seen;
    bit err_seen;
    start_errors = errors;
    do_reset();
    wr_valid[q][0] = 1'b1;
    wr_uop[0] = '0;
    wr_uop[0].cls = CL_ALU;
    wr_uop[0].seq = seq_t'(37);
    wr_uop[0].rob = rob_idx_t'(5);
    wr_uop[0].imm = 32'h1234_5678;
    wr_uop[0].src_valid[0] = 1'b1;
    wr_uop[0].src[0] = ptag_t'(9);
    wr_uop[0].src_valid[1] = (field == FLIP_SRC);
    wr_uop[0].src[1] = ptag_t'(3);
    wr_uop[0].src_ready[1] = 1'b1;
    wr_uop[0].dst_valid = 1'b1;
    wr_uop[0].dst = ptag_t'(10);
    @(posedge clk);
    #1;
    clear_inputs();
    // design assertions describe fault-free state, and a flipped thread trips the count check
    $assertoff(0, dut);
    flip_entry(q, field);
    // the entry now waits for the head, so it is made the head to reach its check
    if (field == FLIP_AT_HEAD) begin
      head_seq[0] = seq_t'(37);
      window_empty[0] = 1'b1;
    end
    ext_wake[W_FILL].valid = 1'b1;
    ext_wake[W_FILL].tag = ptag_t'(9);
    seen = 1'b0;
    err_seen = 1'b0;
    for (int c = 0; c < 6; c++) begin
      err_seen |= iss_err;
      @(posedge clk);
      #1;
      clear_inputs();
      if (iss_valid != '0) fail($sformatf("micro-op with flipped field %s issued", field.name()));
      if (err.valid) begin
        seen = 1'b1;
        if ((err.src != ES_IQ_PAYLOAD) || (err.index[7:6] != 2'(q)) || (err.index[4:0] != '0)) begin
          fail($sformatf("parity report src %0d index %0d", err.src, err.index));
        end
      end
    end
    if (!seen) fail($sformatf("no parity report for field %s", field.name()));
    if (!err_seen) fail($sformatf("no issue-time error for field %s", field.name()));
    do_reset();
    $asserton(0, dut);
    if (errors == start_errors) begin
      passed++;
      $display("PASS parity_%s queue %0d", field.name(), q);
    end else begin
      failed++;
      $display("FAIL parity_%s queue %0d", field.name(), q);
    end
  endtask

  // valid and ready bits and their parity, flipped in entry 0
  typedef enum int {
    STATE_READY,
    STATE_VALID,
    STATE_PAR
  } state_flip_e;

  task automatic flip_state(int q, state_flip_e kind);
    if (q == Q_INT0) begin
      case (kind)
        STATE_READY: dut.g_queue[0].u_queue.ready_r[0][0] = ~dut.g_queue[0].u_queue.ready_r[0][0];
        STATE_VALID: dut.g_queue[0].u_queue.valid_r[0] = ~dut.g_queue[0].u_queue.valid_r[0];
        default: dut.g_queue[0].u_queue.state_par_r[0] = ~dut.g_queue[0].u_queue.state_par_r[0];
      endcase
    end else begin
      case (kind)
        STATE_READY: dut.g_queue[1].u_queue.ready_r[0][0] = ~dut.g_queue[1].u_queue.ready_r[0][0];
        STATE_VALID: dut.g_queue[1].u_queue.valid_r[0] = ~dut.g_queue[1].u_queue.valid_r[0];
        default: dut.g_queue[1].u_queue.state_par_r[0] = ~dut.g_queue[1].u_queue.state_par_r[0];
      endcase
    end
  endtask

  // A set ready bit of a source that was never woken, a set valid bit of an entry whose
  // micro-op has already issued, and a flipped parity bit must each stop the micro-op at its
  // payload read and report entry 0.
  task automatic test_state(int q, state_flip_e kind);
    int start_errors;
    bit seen;
    bit err_seen;
    bit issued;
    start_errors = errors;
    do_reset();
    $assertoff(0, dut);
    wr_valid[q][0] = 1'b1;
    wr_uop[0] = '0;
    wr_uop[0].cls = CL_ALU;
    wr_uop[0].seq = seq_t'(41);
    wr_uop[0].rob = rob_idx_t'(6);
    wr_uop[0].src_valid[0] = 1'b1;
    wr_uop[0].src[0] = ptag_t'(9);
    wr_uop[0].src_ready[0] = (kind == STATE_VALID);
    wr_uop[0].src_valid[1] = 1'b1;
    wr_uop[0].src[1] = ptag_t'(3);
    wr_uop[0].src_ready[1] = 1'b1;
    wr_uop[0].dst_valid = 1'b1;
    wr_uop[0].dst = ptag_t'(12);
    @(posedge clk);
    #1;
    clear_inputs();

    // the stale entry is revived only after its micro-op has issued
    issued = 1'b0;
    for (int c = 0; c < 4; c++) begin
      issued |= (iss_valid != '0);
      @(posedge clk);
      #1;
      clear_inputs();
    end
    if ((kind == STATE_VALID) != issued)
      fail($sformatf("micro-op before the %s flip %s", kind.name(), issued ? "issued" : "did not issue"));
    flip_state(q, kind);
    if (kind == STATE_PAR) begin
      ext_wake[W_FILL].valid = 1'b1;
      ext_wake[W_FILL].tag = ptag_t'(9);
    end
    seen = 1'b0;
    err_seen = 1'b0;
    for (int c = 0; c < 6; c++) begin
      err_seen |= iss_err;
      @(posedge clk);
      #1;
      clear_inputs();
      if (iss_valid != '0) fail($sformatf("micro-op issued after the %s flip", kind.name()));
      if (err.valid) begin
        seen = 1'b1;
        if ((err.src != ES_IQ_PAYLOAD) || (err.index[7:6] != 2'(q)) || (err.index[4:0] != '0)) begin
          fail($sformatf("state parity report src %0d index %0d", err.src, err.index));
        end
      end
    end
    if (!seen) fail($sformatf("no parity report for the %s flip", kind.name()));
    if (!err_seen) fail($sformatf("no issue-time error for the %s flip", kind.name()));
    do_reset();
    $asserton(0, dut);
    if (errors == start_errors) begin
      passed++;
      $display("PASS state_%s queue %0d", kind.name(), q);
    end else begin
      failed++;
      $display("FAIL state_%s queue %0d", kind.name(), q);
    end
  endtask

  // A producer whose payload fails its check has already woken its 1-cycle dependent. The
  // hold, set here like the recovery flop a cycle after the error and kept for HOLD_CYCLES,
  // must stop the dependent's packet, and nothing may issue in a cycle after a hold cycle.
  // With held set, the dependent waits on a load's poison, so it is held in its entry. With
  // named set, the producer carries the register of a third micro-op that never issues, as a
  // flipped destination would, and the dependent reads that register.
  task automatic test_hold(bit poisoned, bit named);
    localparam int HOLD_CYCLES = 6;
    int start_errors;
    int sel_at;
    int err_at;
    int hold_left;
    int dep_sel_at;
    bit hold_now;
    bit dep_issued;
    ptag_t woken;
    iq_int_payload_t payload;
    string name;
    start_errors = errors;
    woken = named ? ptag_t'(40) : ptag_t'(20);
    do_reset();
    // producer, held back by its source until the flip is in
    wr_valid[Q_INT0][0] = 1'b1;
    wr_uop[0].cls = CL_ALU;
    wr_uop[0].seq = seq_t'(10);
    wr_uop[0].rob = rob_idx_t'(10);
    wr_uop[0].src_valid[0] = 1'b1;
    wr_uop[0].src[0] = ptag_t'(9);
    wr_uop[0].dst_valid = 1'b1;
    wr_uop[0].dst = woken;
    // dependent, the other source a load result that is still speculative when held is set
    wr_valid[Q_INT0][1] = 1'b1;
    wr_uop[1].cls = CL_ALU;
    wr_uop[1].seq = seq_t'(11);
    wr_uop[1].rob = rob_idx_t'(11);
    wr_uop[1].src_valid[0] = 1'b1;
    wr_uop[1].src[0] = woken;
    wr_uop[1].src_valid[1] = poisoned;
    wr_uop[1].src[1] = ptag_t'(30);
    wr_uop[1].src_ready[1] = 1'b1;
    wr_uop[1].src_poison[1] = poison_t'(1);
    wr_uop[1].dst_valid = 1'b1;
    wr_uop[1].dst = ptag_t'(21);
    // owner of the named register, waiting on a source that is never woken
    wr_valid[Q_INT0][2] = named;
    wr_uop[2].cls = CL_ALU;
    wr_uop[2].seq = seq_t'(12);
    wr_uop[2].rob = rob_idx_t'(12);
    wr_uop[2].src_valid[0] = 1'b1;
    wr_uop[2].src[0] = ptag_t'(41);
    wr_uop[2].dst_valid = 1'b1;
    wr_uop[2].dst = ptag_t'(40);
    @(posedge clk);
    #1;
    clear_inputs();
    $assertoff(0, dut);
    payload = '0;
    payload.imm[7] = 1'b1;
    dut.g_queue[0].u_queue.g_payload[0].g_port[0].u_ram.g_macro.u_macro.mem_r[0] ^= payload;
    dut.g_queue[0].u_queue.g_payload[0].g_port[1].u_ram.g_macro.u_macro.mem_r[0] ^= payload;
    $asserton(0, dut);
    ext_wake[W_FILL].valid = 1'b1;
    ext_wake[W_FILL].tag = ptag_t'(9);
    sel_at = -1;
    err_at = -1;
    dep_sel_at = -1;
    hold_left = 0;
    dep_issued = 1'b0;
    for (int c = 0; c < 16; c++) begin
      #1;
      if (int_wake[P_ALU0].valid && (int_wake[P_ALU0].tag == woken)) sel_at = c;
      if (int_wake[P_ALUBR].valid && (int_wake[P_ALUBR].tag == woken)) sel_at = c;
      for (int p = 0; p < 4; p++) begin
        if (int_wake[p].valid && (int_wake[p].tag == ptag_t'(21)) && (dep_sel_at < 0)) begin
          dep_sel_at = c;
        end
      end
      if (iss_err) begin
        if (err_at >= 0) fail("second issue-time error");
        err_at = c;
      end
      for (int p = 0; p < 4; p++) begin
        if (iss_hold && int_wake[p].valid) fail($sformatf("wakeup sent in hold cycle %0d", c));
      end
      hold_now = iss_hold;
      @(posedge clk);
      #1;
      clear_inputs();
      if (hold_now && (iss_valid != '0)) fail($sformatf("issue in cycle %0d after a hold", c + 1));
      for (int p = 0; p < 4; p++) begin
        if (iss_valid[p] && (iss_pkt[p].seq == seq_t'(10))) fail("producer with a bad payload issued");
        if (iss_valid[p] && (iss_pkt[p].seq == seq_t'(11))) dep_issued = 1'b1;
        if (iss_valid[p] && (iss_pkt[p].seq == seq_t'(12))) begin
          fail("owner of the named register issued");
        end
      end
      // recovery hold from the cycle after the error, and the kill in its last cycle
      if (err_at == c) hold_left = HOLD_CYCLES;
      iss_hold = hold_left > 0;
      if (hold_left == 1) begin
        kill[0].valid = 1'b1;
        kill[0].seq   = seq_t'(10);
      end
      if (hold_left > 0) hold_left--;
    end
    if (sel_at < 0) fail("producer never selected");
    if (err_at != sel_at + 1) fail($sformatf("select in cycle %0d, error in cycle %0d", sel_at, err_at));
    if (dep_sel_at != sel_at + 1) begin
      fail($sformatf("producer selected in cycle %0d, dependent in cycle %0d", sel_at, dep_sel_at));
    end
    if (dep_issued) fail("dependent of the bad producer issued");
    do_reset();
    name = {poisoned ? "held" : "clean", named ? " named" : ""};
    if (errors == start_errors) begin
      passed++;
      $display("PASS hold %s", name);
    end else begin
      failed++;
      $display("FAIL hold %s", name);
    end
  endtask

  // a micro-op that reads its pc (a jump-and-link or AUIPC) and its 1-cycle dependent issue in
  // consecutive cycles, the first on ALU/BR with the pc read from the copy
  task automatic test_pc_b2b(uop_class_e cls);
    int start_errors;
    int pc_at;
    int dep_at;
    start_errors = errors;
    do_reset();
    wr_valid[Q_INT0][0] = 1'b1;
    wr_uop[0].cls = cls;
    wr_uop[0].pc_used = 1'b1;
    wr_uop[0].seq = seq_t'(4);
    wr_uop[0].rob = rob_idx_t'(4);
    wr_uop[0].pc = pc_of(rob_idx_t'(4));
    wr_uop[0].dst_valid = 1'b1;
    wr_uop[0].dst = ptag_t'(20);
    wr_valid[Q_INT0][1] = 1'b1;
    wr_uop[1].cls = CL_ALU;
    wr_uop[1].seq = seq_t'(5);
    wr_uop[1].rob = rob_idx_t'(5);
    wr_uop[1].pc = pc_of(rob_idx_t'(5));
    wr_uop[1].src_valid[0] = 1'b1;
    wr_uop[1].src[0] = ptag_t'(20);
    wr_uop[1].dst_valid = 1'b1;
    wr_uop[1].dst = ptag_t'(21);
    pc_at = -1;
    dep_at = -1;
    for (int c = 0; c < 8; c++) begin
      step();
      for (int port = 0; port < 4; port++) begin
        if (iss_valid[port] && (iss_pkt[port].seq == seq_t'(4))) begin
          pc_at = c;
          if ((port != P_ALUBR) || (iss_pkt[port].pc !== pc_of(rob_idx_t'(4)))) begin
            fail($sformatf("%s issued on port %0d with pc %h", cls.name(), port,
                           iss_pkt[port].pc));
          end
        end
        if (iss_valid[port] && (iss_pkt[port].seq == seq_t'(5))) dep_at = c;
      end
    end
    if ((pc_at < 0) || (dep_at != pc_at + 1)) begin
      fail($sformatf("%s issued in cycle %0d and its dependent in %0d", cls.name(), pc_at,
                     dep_at));
    end
    if (errors == start_errors) begin
      passed++;
      $display("PASS pc_b2b %s", cls.name());
    end else begin
      failed++;
      $display("FAIL pc_b2b %s", cls.name());
    end
  endtask

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    cycle  = 0;
    age_count = 0;
    rst_n = 1'b0;
    knob_pc_busy = 10;

    // write, load, miss, kill per mille, at-head, mul/div/br/csr, chain depth
    set_knobs(60, 0, 0, 0, 0, 0, 2);
    run_random("b2b_alu_chains", 2000);
    set_knobs(50, 0, 0, 0, 0, 70, 4);
    run_random("mul_div_ports", 3000);
    set_knobs(40, 0, 0, 0, 60, 40, 6);
    run_random("execute_at_head", 2000);
    set_knobs(60, 0, 0, 40, 20, 30, 6);
    run_random("thread_kill", 3000);
    if (LOAD_SPEC_EN) begin
      set_knobs(60, 40, 30, 0, 0, 20, 4);
      run_random("poison_cancel", 3000);
      set_knobs(60, 60, 80, 0, 0, 10, 3);
      run_random("poison_backoff", 3000);
    end
    set_knobs(70, 30, 20, 10, 20, 30, 8);
    run_random("random_traffic", 6000);
    test_pc_b2b(CL_BR);
    test_pc_b2b(CL_ALU);
    for (int f = FLIP_IMM; f <= FLIP_PC_USED; f++) begin
      test_parity((f == FLIP_CLS) ? Q_INT1 : Q_INT0, flip_field_e'(f));
    end
    test_parity(Q_INT1, FLIP_PC_USED);
    for (int k = STATE_READY; k <= STATE_PAR; k++) begin
      test_state(Q_INT0, state_flip_e'(k));
      test_state(Q_INT1, state_flip_e'(k));
    end
    test_hold(1'b0, 1'b0);
    test_hold(1'b0, 1'b1);
    if (LOAD_SPEC_EN) test_hold(1'b1, 1'b0);

    $display("tb_iq_int: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
