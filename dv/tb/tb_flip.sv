`timescale 1ns / 10ps

module tb_flip
  import wb_pkg::*;
  import wb_tb_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n
);

  // invert one bit, at the falling edge so no flop samples a half-written value
  task automatic flip(int s, int d, int e, int b);
    int t;
    int a;
    int dom;
    @(negedge i_clk);
    t = e / ((s == SITE_SPEC_MAP || s == SITE_SPEC_PAR) ? NUM_DOMAINS * ARCH_REGS : ARCH_REGS);
    a = e % ARCH_REGS;
    dom = (e / ARCH_REGS) % NUM_DOMAINS;
    case (s)
      SITE_SPEC_MAP:
      tb_top.u_dut.u_rat.map_tag_r[t][dom][a][b] = ~tb_top.u_dut.u_rat.map_tag_r[t][dom][a][b];
      SITE_SPEC_PAR:
      tb_top.u_dut.u_rat.map_par_r[t][dom][a] = ~tb_top.u_dut.u_rat.map_par_r[t][dom][a];
      SITE_CKPT: flip_ckpt(e, b);
      SITE_IQ: flip_iq(d, e, b);
      SITE_ROB_STATUS: flip_rob_field(rob_status_name(b), e / RENAME_W, e % RENAME_W);
      SITE_ROB_EXC:
      if (b == 0) flip_rob_field("exc_hold", 0, 0);
      else flip_rob_field("exc_cause", 0, b - 1);
      SITE_REFILL_PTR, SITE_SHADOW_PTR: flip_fl_ptr_bit(d, (s == SITE_REFILL_PTR) ? 0 : 2, e);
      SITE_IQ_STATE:
      if (b < INT_SRC_MAX) flip_iq_state(d, e, IQ_READY, b);
      else flip_iq_state(d, e, (b == INT_SRC_MAX) ? IQ_VALID : IQ_STATE_PAR, 0);
      SITE_IQ_MEM_STATE: flip_mem_state(e, b);
      default: flip_row(s, d, e, b);
    endcase
  endtask

  function automatic string rob_status_name(int b);
    case (b)
      0: return "live";
      1: return "walk";
      2: return "mmio";
      3: return "pres_par";
      4: return "sta";
      5: return "std";
      6: return "res_err";
      default: return "prog_par";
    endcase
  endfunction

  // bit n of the pointers of domain d from pointer first on, counted through their widths
  task automatic flip_fl_ptr_bit(int d, int first, int n);
    int k;
    k = first;
    while (n >= fl_ptr_width(k)) begin
      n -= fl_ptr_width(k);
      k++;
    end
    flip_fl_ptr(d, k, n);
  endtask

  task automatic flip_ckpt(int e, int b);
`ifndef WB_REDUCED
    tb_top.u_dut.u_rat.u_ckpt_ram.g_macro.u_macro.mem_r[e][b] =
        ~tb_top.u_dut.u_rat.u_ckpt_ram.g_macro.u_macro.mem_r[e][b];
`else
    env.fail($sformatf("no checkpoint macro in this build, entry %0d bit %0d", e, b));
`endif
  endtask

  // row-gated and per-domain arrays are flipped from generated blocks, which name them
  // with constant indices
  int   row_site;
  int   row_dom;
  int   row_entry;
  int   row_bit;
  event row_ev;

  task automatic flip_row(int s, int d, int e, int b);
    if (d >= NUM_DOMAINS)
      env.fail($sformatf("no domain %0d in this build, site %0d entry %0d bit %0d", d, s, e, b));
    row_site  = s;
    row_dom   = d;
    row_entry = e;
    row_bit   = b;
    ->row_ev;
    #0;
  endtask

  // d names the integer queue, not a domain
  task automatic flip_iq(int d, int e, int b);
    row_site  = SITE_IQ;
    row_dom   = d;
    row_entry = e;
    row_bit   = b;
    ->row_ev;
    #0;
  endtask

  // integer queue entries, payload bits first and then the entry's own fields. The payload
  // of entry e sits in row e of the RAM of the lane that wrote it, and a flip goes to the
  // copy of both ports.
  localparam int IQ_PAYLOAD_W = $bits(iq_int_payload_t);

  for (genvar e = 0; e < IQ_INT_DEPTH; e++) begin : g_iq
    always @(row_ev) begin
      if (row_site == SITE_IQ && row_entry == e && row_bit >= IQ_PAYLOAD_W) begin
        if (row_dom == 0)
          tb_top.u_dut.u_iq_int.g_queue[0].u_queue.g_entry[e].sched_q[row_bit-IQ_PAYLOAD_W] =
              ~tb_top.u_dut.u_iq_int.g_queue[0].u_queue.g_entry[e].sched_q[row_bit-IQ_PAYLOAD_W];
        else
          tb_top.u_dut.u_iq_int.g_queue[1].u_queue.g_entry[e].sched_q[row_bit-IQ_PAYLOAD_W] =
              ~tb_top.u_dut.u_iq_int.g_queue[1].u_queue.g_entry[e].sched_q[row_bit-IQ_PAYLOAD_W];
      end
    end

    for (genvar l = 0; l < RENAME_W; l++) begin : g_lane
      for (genvar p = 0; p < 2; p++) begin : g_port
        always @(row_ev) begin
          if (row_site == SITE_IQ && row_entry == e && row_bit < IQ_PAYLOAD_W) begin
            if (row_dom == 0 && tb_top.u_dut.u_iq_int.g_queue[0].u_queue.g_entry[e].lane_q.lane == l)
              tb_top.u_dut.u_iq_int.g_queue[0].u_queue.g_payload[l].g_port[p].u_ram.g_macro.u_macro.mem_r[e][row_bit] =
                  ~tb_top.u_dut.u_iq_int.g_queue[0].u_queue.g_payload[l].g_port[p].u_ram.g_macro.u_macro.mem_r[e][row_bit];
            if (row_dom == 1 && tb_top.u_dut.u_iq_int.g_queue[1].u_queue.g_entry[e].lane_q.lane == l)
              tb_top.u_dut.u_iq_int.g_queue[1].u_queue.g_payload[l].g_port[p].u_ram.g_macro.u_macro.mem_r[e][row_bit] =
                  ~tb_top.u_dut.u_iq_int.g_queue[1].u_queue.g_payload[l].g_port[p].u_ram.g_macro.u_macro.mem_r[e][row_bit];
          end
        end
      end
    end
  end

  // reorder-buffer rows sit in one RAM per thread, and a flip goes to the copy of the
  // row's thread. A row that the thread's port has already read is flipped in the read
  // register too, so the head sees the flip in the cycle it is made.
  localparam int ROB_SLOT_W = $bits(rob_slot_t);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_rob
    always @(row_ev) begin
      int r;
      int pos;
      r = row_entry / RENAME_W;
      pos = (row_entry % RENAME_W) * ROB_SLOT_W + row_bit;
      if (row_site == SITE_ROB) pos += ROB_CHK_W;
      if (((row_site == SITE_ROB) || (row_site == SITE_ROB_PAR))
          && (tb_top.u_dut.u_rob.row_tid_r[r] == tid_t'(t))) begin
        tb_top.u_dut.u_rob.g_read[t].u_read.u_ram.g_macro.u_macro.mem_r[r][pos] =
            ~tb_top.u_dut.u_rob.g_read[t].u_read.u_ram.g_macro.u_macro.mem_r[r][pos];
        if (tb_top.u_dut.u_rob.g_read[t].u_read.rd_row_r == rob_row_t'(r))
          tb_top.u_dut.u_rob.g_read[t].u_read.u_ram.g_macro.u_macro.rdata_r[pos] =
              ~tb_top.u_dut.u_rob.g_read[t].u_read.u_ram.g_macro.u_macro.rdata_r[pos];
      end
    end
  end

  // A memory entry bit is named in {iq_mem_body_t, parity} and flipped where the field is
  // stored, in the entry's flops or in both port copies of its payload row. The fields that
  // both hold (thread, sequence number, class, sources) go to the flops, or to the payload
  // row while mem_copy is set. flip_random sets it for every second flip of the site. src[2]
  // and the tag domain bit exist only with FP, and a bit of them flips nothing in other
  // builds.
  localparam int MEM_SRCS = FP_EN ? NUM_SRC : SRC_FP_ONLY;
  localparam int MEM_TAG_W = FP_EN ? PTAG_W : PTAG_W - 1;
  localparam int MEM_CORE_W = THREAD_W + SEQ_W + $bits(uop_class_e) + MEM_SRCS
                              + MEM_SRCS * MEM_TAG_W;

  bit mem_copy;
  bit mem_copy_next;

  for (genvar e = 0; e < IQ_MEM_DEPTH; e++) begin : g_iq_mem
    for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
      always @(row_ev) begin
        iq_mem_body_t m;
        logic par;
        logic [MEM_SRCS-1:0][MEM_TAG_W-1:0] src;
        logic [MEM_CORE_W-1:0] core;
        if (row_site == SITE_IQ_MEM && row_entry == e) begin
          {m, par} = IQ_MEM_ENTRY_W'(1) << row_bit;
          for (int k = 0; k < MEM_SRCS; k++) src[k] = m.src[k][MEM_TAG_W-1:0];
          core = {m.tid, m.seq, m.cls, m.src_valid[MEM_SRCS-1:0], src};
          if (p == 0)
            tb_top.u_dut.u_iq_mem.g_entry[e].sched_q = tb_top.u_dut.u_iq_mem.g_entry[e].sched_q
                ^ {mem_copy ? MEM_CORE_W'(0) : core, m.at_head, par};
          tb_top.u_dut.u_iq_mem.g_payload[e%RENAME_W].g_port[p].u_ram.g_macro.u_macro.mem_r[e/RENAME_W] =
              tb_top.u_dut.u_iq_mem.g_payload[e%RENAME_W].g_port[p].u_ram.g_macro.u_macro.mem_r[e/RENAME_W]
              ^ {mem_copy ? core : MEM_CORE_W'(0), m.rob, m.ctrl, m.imm, m.dst_valid, m.dst, 1'b0};
        end
      end
    end
  end

  // state of a memory entry: done of the address part, done of the data part, the MMIO mark,
  // the ready bits of sources 0 and 1, the valid bit or the state parity
  task automatic flip_mem_state(int e, int field);
    case (field)
      0: tb_top.u_dut.u_iq_mem.done_r[0][e] = ~tb_top.u_dut.u_iq_mem.done_r[0][e];
      1: tb_top.u_dut.u_iq_mem.done_r[1][e] = ~tb_top.u_dut.u_iq_mem.done_r[1][e];
      3: tb_top.u_dut.u_iq_mem.ready_r[e][0] = ~tb_top.u_dut.u_iq_mem.ready_r[e][0];
      4: tb_top.u_dut.u_iq_mem.ready_r[e][1] = ~tb_top.u_dut.u_iq_mem.ready_r[e][1];
      5: tb_top.u_dut.u_iq_mem.valid_r[e] = ~tb_top.u_dut.u_iq_mem.valid_r[e];
      6: tb_top.u_dut.u_iq_mem.state_par_r[e] = ~tb_top.u_dut.u_iq_mem.state_par_r[e];
      default: tb_top.u_dut.u_iq_mem.mmio_r[e] = ~tb_top.u_dut.u_iq_mem.mmio_r[e];
    endcase
  endtask

  function automatic bit mem_valid(int e);
    return tb_top.u_dut.u_iq_mem.valid_r[e];
  endfunction

  // thread and sequence number held by a memory entry, valid or not
  function automatic logic [THREAD_W+SEQ_W-1:0] mem_held_id(int e);
    return mem_id[e];
  endfunction

  function automatic bit mem_mmio(int e);
    return tb_top.u_dut.u_iq_mem.mmio_r[e];
  endfunction

  // FP scheduler entries, every field with its parity bit
  if (FP_EN) begin : g_fp
    for (genvar e = 0; e < IQ_FP_DEPTH; e++) begin : g_iq_fp
      always @(row_ev) begin
        if (row_site == SITE_IQ_FP && row_entry == e)
          tb_top.u_dut.g_fp.u_iq_fp.g_entry[e].entry_q[row_bit] =
              ~tb_top.u_dut.g_fp.u_iq_fp.g_entry[e].entry_q[row_bit];
      end
    end
  end

  // entries that wait with every source ready, are in no issue stage and have a part left
  // to issue. A load stays valid after issue until its report, and a flip there is not
  // checked at issue, so such an entry is not chosen.
  logic [IQ_MEM_DEPTH-1:0] mem_waiting;
  logic [ IQ_FP_DEPTH-1:0] fp_waiting;

  always_comb begin
    for (int e = 0; e < IQ_MEM_DEPTH; e++) begin
      mem_waiting[e] = tb_top.u_dut.u_iq_mem.valid_r[e] && (&tb_top.u_dut.u_iq_mem.ready_r[e])
                       && !tb_top.u_dut.u_iq_mem.busy[0][e] && !tb_top.u_dut.u_iq_mem.busy[1][e]
                       && !(tb_top.u_dut.u_iq_mem.done_r[0][e]
                            && tb_top.u_dut.u_iq_mem.done_r[1][e]);
    end
  end

  if (FP_EN) begin : g_fp_wait
    always_comb begin
      for (int e = 0; e < IQ_FP_DEPTH; e++) begin
        fp_waiting[e] = tb_top.u_dut.g_fp.u_iq_fp.valid_r[e]
                        && (&tb_top.u_dut.g_fp.u_iq_fp.ready_r[e])
                        && !tb_top.u_dut.g_fp.u_iq_fp.issued_r[e];
      end
    end
  end else begin : g_no_fp_wait
    assign fp_waiting = '0;
  end

  // the thread field is the top of the entry body
  function automatic bit iq_tid_bit(int s, int b);
    if (s == SITE_IQ_MEM) return b >= 1 + $bits(iq_mem_body_t) - $bits(tid_t);
    return b >= 2 + $bits(iq_fp_body_t) - $bits(tid_t);
  endfunction

  // bit b of a waiting entry of the memory or FP queue, in the first cycle that has one
  task automatic flip_iq_waiting(int s, int b, int max_cycles, output bit flipped);
    flipped = 1'b0;
    for (int i = 0; i < max_cycles && !flipped; i++) begin
      @(negedge i_clk);
      if (s == SITE_IQ_MEM) begin
        for (int e = 0; e < IQ_MEM_DEPTH && !flipped; e++) begin
          if (mem_waiting[e]) begin
            flip_row(s, 0, e, b);
            flipped = 1'b1;
          end
        end
      end else begin
        for (int e = 0; e < IQ_FP_DEPTH && !flipped; e++) begin
          if (fp_waiting[e]) begin
            flip_row(s, 0, e, b);
            flipped = 1'b1;
          end
        end
      end
    end

    // The thread counts registered before a tid flip disagree with the entry for one edge,
    // so assertions are off for that edge. Verilator ignores the scope of $assertoff.
    if (flipped && iq_tid_bit(s, b)) begin
      $assertoff;
      @(negedge i_clk);
      $asserton;
    end
  endtask

  // lowest bit of each field of a memory entry ({body, parity}) and an FP entry
  // ({body, at_head, parity}), named as the testbench reports them
  function automatic int low_bit(logic [255:0] mask);
    for (int b = 0; b < 256; b++) begin
      if (mask[b]) return b;
    end
    return -1;
  endfunction

  task automatic iq_fields(int s, ref string name[$], ref int bit_idx[$]);
    iq_mem_body_t m;
    iq_fp_body_t f;
    int base;
    name.delete();
    bit_idx.delete();
    base = (s == SITE_IQ_MEM) ? 1 : 2;
    name.push_back("parity");
    bit_idx.push_back(0);
    if (s == SITE_IQ_FP) begin
      name.push_back("at_head");
      bit_idx.push_back(1);
    end
    for (int k = 0; k < 10 + NUM_SRC; k++) begin
      string n;
      m = '0;
      f = '0;
      case (k)
        0: begin n = "tid"; m.tid = '1; f.tid = '1; end
        1: begin n = "rob"; m.rob = '1; f.rob = '1; end
        2: begin n = "seq"; m.seq = '1; f.seq = '1; end
        3: begin n = "cls"; m.cls = uop_class_e'('1); f.cls = uop_class_e'('1); end
        4: begin n = "ctrl"; m.ctrl = '1; f.ctrl = '1; end
        5: begin n = "imm"; m.imm = '1; f.imm = '1; end
        6: begin n = "src_valid"; m.src_valid = '1; f.src_valid = '1; end
        7: begin n = "dst_valid"; m.dst_valid = '1; f.dst_valid = '1; end
        8: begin n = "dst"; m.dst = '1; f.dst = '1; end
        9: begin n = "at_head"; m.at_head = '1; end
        default: begin
          if (k - 10 >= NUM_SRC) continue;
          n = $sformatf("src[%0d]", k - 10);
          m.src[k-10] = '1;
          f.src[k-10] = '1;
        end
      endcase
      if (s == SITE_IQ_MEM && (m == '0 || (k - 10 >= MEM_SRCS))) continue;
      if (s == SITE_IQ_FP && f == '0) continue;
      name.push_back(n);
      bit_idx.push_back(base + ((s == SITE_IQ_MEM) ? low_bit(256'(m)) : low_bit(256'(f))));
    end
  endtask

  // integer queue entry fields as flip_iq numbers them, payload first
  task automatic int_fields(ref string name[$], ref int bit_idx[$]);
    iq_int_payload_t pay;
    iq_int_sched_t sch;
    name.delete();
    bit_idx.delete();
    for (int k = 0; k < 4; k++) begin
      pay = '0;
      case (k)
        0: begin name.push_back("parity"); pay.parity = 1'b1; end
        1: begin name.push_back("dst_valid"); pay.dst_valid = 1'b1; end
        2: begin name.push_back("imm"); pay.imm = '1; end
        default: begin name.push_back("ctrl"); pay.ctrl = '1; end
      endcase
      bit_idx.push_back(low_bit(256'(pay)));
    end
    for (int k = 0; k < 9 + INT_SRC_MAX; k++) begin
      sch = '0;
      case (k)
        0: begin name.push_back("pc_used"); sch.pc_used = 1'b1; end
        1: begin name.push_back("at_head"); sch.at_head = 1'b1; end
        2: begin name.push_back("fast"); sch.fast = 1'b1; end
        3: begin name.push_back("dst"); sch.dst = '1; end
        4: begin name.push_back("src_valid"); sch.src_valid = '1; end
        5: begin name.push_back("rob"); sch.rob = '1; end
        6: begin name.push_back("cls"); sch.cls = uop_class_e'('1); end
        7: begin name.push_back("seq"); sch.seq = '1; end
        8: begin name.push_back("tid"); sch.tid = '1; end
        default: begin
          name.push_back($sformatf("src[%0d]", k - 9));
          sch.src[k-9] = '1;
        end
      endcase
      bit_idx.push_back(IQ_PAYLOAD_W + low_bit(256'(sch)));
    end
  endtask

  // Bit b of every integer queue entry that names thread t and sequence number seq. The
  // entries carry no valid bit here, so a stale copy of the micro-op in a free entry is
  // flipped too, which changes nothing because a free entry is rewritten before use.
  int   match_tid;
  int   match_seq;
  int   match_bit;
  int   match_count;
  int   match_queue;
  int   match_entry;
  int   match_rob;
  int   match_payload[$];
  event match_ev;

  for (genvar q = 0; q < 2; q++) begin : g_match_queue
    for (genvar e = 0; e < IQ_INT_DEPTH; e++) begin : g_match
      always @(match_ev) begin
        iq_int_sched_t sch;
        sch = iq_int_sched_t'(tb_top.u_dut.u_iq_int.g_queue[q].u_queue.g_entry[e].sched_q);
        if (sch.tid == tid_t'(match_tid) && sch.seq == seq_t'(match_seq)) begin
          match_count++;
          match_queue = q;
          match_entry = e;
          match_rob = int'(sch.rob);
          if (match_bit < 0) ;
          else if (match_bit < IQ_PAYLOAD_W) match_payload.push_back(q * IQ_INT_DEPTH + e);
          else
            tb_top.u_dut.u_iq_int.g_queue[q].u_queue.g_entry[e].sched_q[match_bit-IQ_PAYLOAD_W] =
                ~tb_top.u_dut.u_iq_int.g_queue[q].u_queue.g_entry[e].sched_q[match_bit-IQ_PAYLOAD_W];
        end
      end
    end
  end

  // a negative bit flips nothing and only finds the queue
  task automatic flip_int_uop(int t, int seq, int b, output int count, output int queue);
    match_rob = -1;
    match_tid = t;
    match_seq = seq;
    match_bit = b;
    match_count = 0;
    match_queue = -1;
    match_payload.delete();
    ->match_ev;
    #0;
    // payload rows sit in the lane RAMs, which the row hook reaches
    foreach (match_payload[i]) flip_iq(match_payload[i] / IQ_INT_DEPTH, match_payload[i] % IQ_INT_DEPTH, b);
    count = match_count;
    queue = match_queue;
  endtask

  // Valid and ready bits, state parity and age pairs of the integer queues. They sit in
  // plain vectors, except the age pairs, which are one flop per pair of entries in
  // generated blocks.
  localparam int IQ_READY = 0;
  localparam int IQ_VALID = 1;
  localparam int IQ_STATE_PAR = 2;

  iq_int_sched_t                                     iq_sched [2][IQ_INT_DEPTH];
  logic          [IQ_INT_DEPTH-1:0]                  iq_valid [2];
  logic          [IQ_INT_DEPTH-1:0][INT_SRC_MAX-1:0] iq_ready [2];

  for (genvar q = 0; q < 2; q++) begin : g_state_queue
    assign iq_valid[q] = tb_top.u_dut.u_iq_int.g_queue[q].u_queue.valid_r;
    assign iq_ready[q] = tb_top.u_dut.u_iq_int.g_queue[q].u_queue.ready_r;
    for (genvar e = 0; e < IQ_INT_DEPTH; e++) begin : g_state
      assign iq_sched[q][e] = iq_int_sched_t'(tb_top.u_dut.u_iq_int.g_queue[q].u_queue.g_entry[e].sched_q);
    end
  end

  // made at the falling edge that the caller waits for; kind IQ_READY takes the source in b
  task automatic flip_iq_state(int q, int e, int kind, int b);
    if (q == 0) begin
      case (kind)
        IQ_READY:
        tb_top.u_dut.u_iq_int.g_queue[0].u_queue.ready_r[e][b] =
            ~tb_top.u_dut.u_iq_int.g_queue[0].u_queue.ready_r[e][b];
        IQ_VALID:
        tb_top.u_dut.u_iq_int.g_queue[0].u_queue.valid_r[e] =
            ~tb_top.u_dut.u_iq_int.g_queue[0].u_queue.valid_r[e];
        default:
        tb_top.u_dut.u_iq_int.g_queue[0].u_queue.state_par_r[e] =
            ~tb_top.u_dut.u_iq_int.g_queue[0].u_queue.state_par_r[e];
      endcase
    end else begin
      case (kind)
        IQ_READY:
        tb_top.u_dut.u_iq_int.g_queue[1].u_queue.ready_r[e][b] =
            ~tb_top.u_dut.u_iq_int.g_queue[1].u_queue.ready_r[e][b];
        IQ_VALID:
        tb_top.u_dut.u_iq_int.g_queue[1].u_queue.valid_r[e] =
            ~tb_top.u_dut.u_iq_int.g_queue[1].u_queue.valid_r[e];
        default:
        tb_top.u_dut.u_iq_int.g_queue[1].u_queue.state_par_r[e] =
            ~tb_top.u_dut.u_iq_int.g_queue[1].u_queue.state_par_r[e];
      endcase
    end
  endtask

  int   age_queue;
  int   age_low;
  int   age_high;
  event age_ev;

  for (genvar q = 0; q < 2; q++) begin : g_age_queue
    for (genvar i = 0; i < IQ_INT_DEPTH; i++) begin : g_age_row
      for (genvar j = i + 1; j < IQ_INT_DEPTH; j++) begin : g_age_col
        always @(age_ev) begin
          if (age_queue == q && age_low == i && age_high == j)
            tb_top.u_dut.u_iq_int.g_queue[q].u_queue.u_age.g_row[i].g_col[j].older_r =
                ~tb_top.u_dut.u_iq_int.g_queue[q].u_queue.u_age.g_row[i].g_col[j].older_r;
        end
      end
    end
  end

  // the one flop that orders entries a and b of queue q, at the caller's falling edge
  task automatic flip_iq_age(int q, int a, int b);
    age_queue = q;
    age_low = (a < b) ? a : b;
    age_high = (a < b) ? b : a;
    ->age_ev;
    #0;
  endtask

  // the valid memory and FP entries of a micro-op, found by thread and sequence number
  localparam int MEM_SCHED_W = THREAD_W + SEQ_W + $bits(uop_class_e) + MEM_SRCS
                               + MEM_SRCS * MEM_TAG_W + 2;
  logic [THREAD_W+SEQ_W-1:0] mem_id[IQ_MEM_DEPTH];
  logic [THREAD_W+SEQ_W-1:0] fp_id[IQ_FP_DEPTH];
  logic [IQ_FP_DEPTH-1:0] fp_valid;
  rob_idx_t fp_rob[IQ_FP_DEPTH];

  for (genvar e = 0; e < IQ_MEM_DEPTH; e++) begin : g_mem_id
    assign mem_id[e] = tb_top.u_dut.u_iq_mem.g_entry[e].sched_q[MEM_SCHED_W-1-:THREAD_W+SEQ_W];
  end

  if (FP_EN) begin : g_fp_id
    for (genvar e = 0; e < IQ_FP_DEPTH; e++) begin : g_entry
      iq_fp_entry_t entry;
      assign entry = tb_top.u_dut.g_fp.u_iq_fp.g_entry[e].entry_q;
      assign fp_id[e] = {entry.body.tid, entry.body.seq};
      assign fp_valid[e] = tb_top.u_dut.g_fp.u_iq_fp.valid_r[e];
      assign fp_rob[e] = entry.body.rob;
    end
  end else begin : g_no_fp_id
    always_comb for (int e = 0; e < IQ_FP_DEPTH; e++) begin
      fp_id[e] = '0;
      fp_rob[e] = '0;
    end
    assign fp_valid = '0;
  end

  function automatic int mem_entry(int t, int seq);
    for (int e = 0; e < IQ_MEM_DEPTH; e++)
      if (tb_top.u_dut.u_iq_mem.valid_r[e] && mem_id[e] == {tid_t'(t), seq_t'(seq)}) return e;
    return -1;
  endfunction

  function automatic int fp_entry(int t, int seq);
    for (int e = 0; e < IQ_FP_DEPTH; e++)
      if (fp_valid[e] && fp_id[e] == {tid_t'(t), seq_t'(seq)}) return e;
    return -1;
  endfunction

  // Valid, ready, issued and state parity bits of the FP queue. The issued bits exist only
  // with load-hit speculation.
  localparam int FP_VALID = 0;
  localparam int FP_READY = 1;
  localparam int FP_ISSUED = 2;
  localparam int FP_STATE_PAR = 3;

  logic [IQ_FP_DEPTH-1:0][NUM_SRC-1:0] fp_ready;
  logic [IQ_FP_DEPTH-1:0]              fp_issued;
  logic [IQ_FP_DEPTH-1:0]              fp_at_head;
  logic [IQ_FP_DEPTH-1:0][NUM_SRC-1:0] fp_src_valid;
  int                                  fp_state_entry;
  int                                  fp_state_kind;
  int                                  fp_state_src;
  event                                fp_state_ev;

  if (FP_EN) begin : g_fp_state
    assign fp_ready  = tb_top.u_dut.g_fp.u_iq_fp.ready_r;
    assign fp_issued = tb_top.u_dut.g_fp.u_iq_fp.issued_r;
    for (genvar e = 0; e < IQ_FP_DEPTH; e++) begin : g_head
      assign fp_at_head[e] = tb_top.u_dut.g_fp.u_iq_fp.entry_r[e].at_head;
      assign fp_src_valid[e] = tb_top.u_dut.g_fp.u_iq_fp.entry_r[e].body.src_valid;
    end

    always @(fp_state_ev) begin
      automatic int e = fp_state_entry;
      case (fp_state_kind)
        FP_VALID:
        tb_top.u_dut.g_fp.u_iq_fp.valid_r[e] = ~tb_top.u_dut.g_fp.u_iq_fp.valid_r[e];
        FP_READY:
        tb_top.u_dut.g_fp.u_iq_fp.ready_r[e][fp_state_src] =
            ~tb_top.u_dut.g_fp.u_iq_fp.ready_r[e][fp_state_src];
        FP_STATE_PAR:
        tb_top.u_dut.g_fp.u_iq_fp.state_par_r[e] = ~tb_top.u_dut.g_fp.u_iq_fp.state_par_r[e];
        default: ;
      endcase
    end

    if (LOAD_SPEC_EN) begin : g_issued
      always @(fp_state_ev) begin
        if (fp_state_kind == FP_ISSUED)
          tb_top.u_dut.g_fp.u_iq_fp.g_spec.issued_q[fp_state_entry] =
              ~tb_top.u_dut.g_fp.u_iq_fp.g_spec.issued_q[fp_state_entry];
      end
    end
  end else begin : g_no_fp_state
    assign fp_ready   = '0;
    assign fp_issued  = '0;
    assign fp_at_head = '0;
    assign fp_src_valid = '0;
  end

  // made at the falling edge that the caller waits for; kind FP_READY takes the source in b
  task automatic flip_fp_state(int e, int kind, int b);
    if (!FP_EN || (kind == FP_ISSUED && !LOAD_SPEC_EN))
      env.fail($sformatf("no FP state bit of kind %0d in this build, entry %0d", kind, e));
    fp_state_entry = e;
    fp_state_kind  = kind;
    fp_state_src   = b;
    ->fp_state_ev;
    #0;
  endtask

  // free-list arrays of each domain, the committed map indexed by thread and register,
  // the masks by thread and checkpoint with the in-flight mask last
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    always @(row_ev) begin
      automatic int mask_tid = row_entry / (NUM_CKPT + 1);
      automatic int mask = row_entry % (NUM_CKPT + 1);
      if (row_dom == d) begin
        case (row_site)
          SITE_FREE:
          tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.free_r[row_bit] =
              ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.free_r[row_bit];
          SITE_FREE_PAR:
          tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.free_par_r[row_bit] =
              ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.free_par_r[row_bit];
          SITE_REFILL:
          tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.queue_r[row_entry][row_bit] =
              ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.queue_r[row_entry][row_bit];
          SITE_REFILL_PAR:
          tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.queue_par_r[row_entry] =
              ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.queue_par_r[row_entry];
          SITE_MASK:
          if (mask == NUM_CKPT)
            tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_masks.inflight_r[mask_tid][row_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_masks.inflight_r[mask_tid][row_bit];
          else
            tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_masks.ckpt_r[mask_tid][mask][row_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_masks.ckpt_r[mask_tid][mask][row_bit];
          SITE_MASK_PAR:
          if (mask == NUM_CKPT)
            tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_masks.inflight_par_r[mask_tid][row_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_masks.inflight_par_r[mask_tid][row_bit];
          else
            tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_masks.ckpt_par_r[mask_tid][mask][row_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_masks.ckpt_par_r[mask_tid][mask][row_bit];
          default: ;
        endcase
      end
    end

    // with one thread every committed-map entry has its own gated register
    if (NUM_THREADS > 1) begin : g_map_rows
      always @(row_ev) begin
        automatic int t = row_entry / ARCH_REGS;
        automatic int a = row_entry % ARCH_REGS;
        if (row_dom == d && row_site == SITE_CMAP)
          tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_cmap.map_r[t][a][row_bit] =
              ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_cmap.map_r[t][a][row_bit];
        else if (row_dom == d && row_site == SITE_CMAP_PAR)
          tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_cmap.par_r[t][a] =
              ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_cmap.par_r[t][a];
      end
    end else begin : g_map_rows
      for (genvar a = 0; a < ARCH_REGS; a++) begin : g_entry
        always @(row_ev) begin
          if (row_dom == d && row_entry == a && row_site == SITE_CMAP)
            tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_cmap.g_write.g_entry[a].map_q[row_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_cmap.g_write.g_entry[a].map_q[row_bit];
          else if (row_dom == d && row_entry == a && row_site == SITE_CMAP_PAR)
            tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_cmap.g_write.g_entry[a].par_q =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_cmap.g_write.g_entry[a].par_q;
        end
      end
    end

    // with one thread the rows sit in eight RAM banks, row r in bank r % 8, and a
    // row that the banks have already read is flipped in the read register too
    if (NUM_THREADS > 1) begin : g_shadow_rows
      for (genvar e = 0; e < SHADOW_DEPTH; e++) begin : g_shadow
        always @(row_ev) begin
          if (row_dom == d && row_entry == e) begin
            if (row_site == SITE_SHADOW)
              tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.g_row[e].data_q[row_bit] =
                  ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.g_row[e].data_q[row_bit];
            else if (row_site == SITE_SHADOW_PAR)
              tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.g_row[e].par_q =
                  ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.g_row[e].par_q;
          end
        end
      end
    end else begin : g_shadow_banks
      localparam int SHADOW_BANKS = 2 * RETIRE_W;
      localparam int SHADOW_PAR_BIT = THREAD_W + SEQ_W + ARCH_W + 2 * PREG_W;

      for (genvar b = 0; b < SHADOW_BANKS; b++) begin : g_bank
        always @(row_ev) begin
          int pos;
          int base;
          if (row_dom == d && row_entry % SHADOW_BANKS == b &&
              (row_site == SITE_SHADOW || row_site == SITE_SHADOW_PAR)) begin
            pos  = (row_site == SITE_SHADOW) ? row_bit : SHADOW_PAR_BIT;
            base = int'(tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.base_r);
            tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.g_bank[b].u_ram.g_macro.u_macro.mem_r[row_entry/SHADOW_BANKS][pos] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.g_bank[b].u_ram.g_macro.u_macro.mem_r[row_entry/SHADOW_BANKS][pos];
            if ((row_entry - base + SHADOW_DEPTH) % SHADOW_DEPTH < SHADOW_BANKS)
              tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.g_bank[b].u_ram.g_macro.u_macro.rdata_r[pos] =
                  ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.g_bank[b].u_ram.g_macro.u_macro.rdata_r[pos];
          end
        end
      end
    end
  end

  // Free-list queue pointers and counts of domain d, numbered as their syndrome index
  // counts them: refill head and count, then shadow head, tail, count and pop step, the
  // walk pointer (the read base with one thread) and, with one thread, the hole count.
  // The caller picks the cycle, so the flip is not moved to a clock edge.
  int   ptr_dom;
  int   ptr_sel;
  int   ptr_bit;
  event ptr_ev;

  localparam int NUM_FL_PTRS = (NUM_THREADS > 1) ? 7 : 8;

  function automatic int fl_num_ptrs();
    return NUM_FL_PTRS;
  endfunction

  function automatic string fl_ptr_name(int k);
    case (k)
      0: return "refill head";
      1: return "refill count";
      2: return "shadow head";
      3: return "shadow tail";
      4: return "shadow count";
      5: return "shadow pop step";
      6: return (NUM_THREADS > 1) ? "walk pointer" : "read base";
      default: return "shadow holes";
    endcase
  endfunction

  // rows in each shadow queue, and whether its walk is reading rows
  logic [NUM_DOMAINS-1:0][SHADOW_W:0] fl_shadow_count;
  logic [NUM_DOMAINS-1:0]             fl_walk_used;

  task automatic flip_fl_ptr(int d, int k, int b);
    if (d >= NUM_DOMAINS || k >= NUM_FL_PTRS)
      env.fail($sformatf("no free-list pointer %0d in domain %0d of this build", k, d));
    ptr_dom = d;
    ptr_sel = k;
    ptr_bit = b;
    ->ptr_ev;
    #0;
  endtask

  function automatic int fl_ptr_bits(int k);
    case (k)
      0: return $clog2(FREE_QUEUE_DEPTH);
      1: return $clog2(FREE_QUEUE_DEPTH) + 1;
      2, 3, 6: return SHADOW_W;
      5: return 3;
      default: return SHADOW_W + 1;
    endcase
  endfunction

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_fl_ptr
    always @(ptr_ev) begin
      if (ptr_dom == d && ptr_sel == 0)
        tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.head_r[ptr_bit] =
            ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.head_r[ptr_bit];
      if (ptr_dom == d && ptr_sel == 1)
        tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.count_r[ptr_bit] =
            ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.u_pool.count_r[ptr_bit];
    end

    if (NUM_THREADS > 1) begin : g_shadow
      assign fl_shadow_count[d] = tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.count_r;
      assign fl_walk_used[d] = tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.held_r != '0;

      always @(ptr_ev) begin
        if (ptr_dom == d) begin
          case (ptr_sel)
            2: tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.head_r[ptr_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.head_r[ptr_bit];
            3: tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.tail_r[ptr_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.tail_r[ptr_bit];
            4: tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.count_r[ptr_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.count_r[ptr_bit];
            5: tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.pop_step_r[ptr_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.pop_step_r[ptr_bit];
            6: tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.g_buffer.walk_r[ptr_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_buffer.u_shadow.g_buffer.walk_r[ptr_bit];
            default: ;
          endcase
        end
      end
    end else begin : g_shadow
      assign fl_shadow_count[d] = tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.count_r;
      assign fl_walk_used[d] = tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.busy_r;

      always @(ptr_ev) begin
        if (ptr_dom == d) begin
          case (ptr_sel)
            2: tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.head_r[ptr_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.head_r[ptr_bit];
            3: tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.tail_r[ptr_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.tail_r[ptr_bit];
            4: tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.count_r[ptr_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.count_r[ptr_bit];
            5: tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.pop_step_r[ptr_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.pop_step_r[ptr_bit];
            6: tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.base_r[ptr_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.base_r[ptr_bit];
            7: tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.holes_r[ptr_bit] =
                ~tb_top.u_dut.u_freelist.g_domain[d].u_domain.g_tail.u_shadow.holes_r[ptr_bit];
            default: ;
          endcase
        end
      end
    end
  end

  // parity of the first live head entry of every thread, all in one cycle
  task automatic flip_rob_heads(int max_cycles, output int flipped);
    flipped = 0;
    for (int i = 0; i < max_cycles && flipped == 0; i++) begin
      @(negedge i_clk);
      if (heads_ready()) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          int l = first_head_lane(t);
          flip_row(SITE_ROB_PAR, 0, int'(tb_top.u_dut.u_rob.o_head_row[t]) * RENAME_W + l,
                   ROB_CHK_MAP);
          flipped++;
        end
      end
    end
  endtask

  // one bit of the first live head entry of thread t, in a cycle where that entry is
  // unflagged and its nonretry bit is as asked
  task automatic flip_head(int t, int s, int b, bit nonretry, int max_cycles, output bit flipped);
    flipped = 1'b0;
    for (int i = 0; i < max_cycles && !flipped; i++) begin
      int l;
      @(negedge i_clk);
      l = first_head_lane(t);
      if (l >= 0 && !tb_top.u_dut.u_rob.o_head[t][l].par_err &&
          tb_top.u_dut.u_rob.o_head[t][l].nonretry == nonretry) begin
        flip_row(s, 0, int'(tb_top.u_dut.u_rob.o_head_row[t]) * RENAME_W + l, b);
        flipped = 1'b1;
      end
    end
  endtask

  // Status flops of a reorder-buffer entry and the exception record of thread 0, read and
  // inverted by name. The exception fields take the lane as their bit.
  function automatic bit rob_status(string field, int r, int l);
    case (field)
      "live": return tb_top.u_dut.u_rob.u_entry.live_r[r][l];
      "walk": return tb_top.u_dut.u_rob.u_entry.walk_r[r][l];
      "mmio": return tb_top.u_dut.u_rob.u_entry.mmio_r[r][l];
      "pres_par": return tb_top.u_dut.u_rob.u_entry.pres_par_r[r][l];
      "sta": return tb_top.u_dut.u_rob.u_entry.sta_r[r][l];
      "std": return tb_top.u_dut.u_rob.u_entry.std_r[r][l];
      "res_err": return tb_top.u_dut.u_rob.u_entry.res_err_r[r][l];
      "prog_par": return tb_top.u_dut.u_rob.u_entry.prog_par_r[r][l];
      "exc_hold": return tb_top.u_dut.u_rob.u_exc.hold_r[0];
      "exc_cause": return tb_top.u_dut.u_rob.u_exc.cause_r[0][l];
      default: env.fail($sformatf("no reorder-buffer status field %s", field));
    endcase
    return 1'b0;
  endfunction

  task automatic flip_rob_field(string field, int r, int l);
    case (field)
      "live": tb_top.u_dut.u_rob.u_entry.live_r[r][l] = ~tb_top.u_dut.u_rob.u_entry.live_r[r][l];
      "walk": tb_top.u_dut.u_rob.u_entry.walk_r[r][l] = ~tb_top.u_dut.u_rob.u_entry.walk_r[r][l];
      "mmio": tb_top.u_dut.u_rob.u_entry.mmio_r[r][l] = ~tb_top.u_dut.u_rob.u_entry.mmio_r[r][l];
      "pres_par":
      tb_top.u_dut.u_rob.u_entry.pres_par_r[r][l] = ~tb_top.u_dut.u_rob.u_entry.pres_par_r[r][l];
      "sta": tb_top.u_dut.u_rob.u_entry.sta_r[r][l] = ~tb_top.u_dut.u_rob.u_entry.sta_r[r][l];
      "std": tb_top.u_dut.u_rob.u_entry.std_r[r][l] = ~tb_top.u_dut.u_rob.u_entry.std_r[r][l];
      "res_err":
      tb_top.u_dut.u_rob.u_entry.res_err_r[r][l] = ~tb_top.u_dut.u_rob.u_entry.res_err_r[r][l];
      "prog_par":
      tb_top.u_dut.u_rob.u_entry.prog_par_r[r][l] = ~tb_top.u_dut.u_rob.u_entry.prog_par_r[r][l];
      "exc_hold": tb_top.u_dut.u_rob.u_exc.hold_r[0] = ~tb_top.u_dut.u_rob.u_exc.hold_r[0];
      "exc_cause":
      tb_top.u_dut.u_rob.u_exc.cause_r[0][l] = ~tb_top.u_dut.u_rob.u_exc.cause_r[0][l];
      default: env.fail($sformatf("no reorder-buffer status field %s", field));
    endcase
  endtask

  // An entry of a row that thread 0 holds, in the state that where asks for: "live", "idle"
  // (live, neither half done), "half" (live, one half done), "clean" (live, no result error
  // or mmio mark), "retired" (not live and not marked, before a live lane of the head row)
  // and "spare" (not live and not marked, in a row at least two rows behind the head, which
  // the head cannot reach before a flipped mark is dropped). With at_head only the head row
  // is taken. One of the entries found is picked at random.
  function automatic bit rob_pick(string where, bit at_head, output int row, output int lane);
    int rows[$];
    int lanes[$];
    int head;
    int pick;
    head = int'(tb_top.u_dut.u_rob.o_head_row[0]);
    for (int r = 0; r < ROB_ROWS; r++) begin
      bit first_live;
      int behind;
      behind = int'(ROB_ROW_W'(tb_top.u_dut.u_rob.row_cnt_r[r][ROB_ROW_W-1:0]
                                - tb_top.u_dut.u_rob.head_cnt[0][ROB_ROW_W-1:0]));
      if (!tb_top.u_dut.u_rob.busy_r[r] || tb_top.u_dut.u_rob.row_tid_r[r] != tid_t'(0)) continue;
      if (!tb_top.u_dut.u_rob.list_valid[0] || (at_head && r != head)) continue;
      first_live = 1'b0;
      for (int l = RENAME_W - 1; l >= 0; l--) begin
        bit live;
        bit walk;
        bit ok;
        live = tb_top.u_dut.u_rob.u_entry.live_r[r][l];
        walk = tb_top.u_dut.u_rob.u_entry.walk_r[r][l];
        case (where)
          "live": ok = live;
          "idle": ok = live && !rob_status("sta", r, l) && !rob_status("std", r, l);
          "half": ok = live && (rob_status("sta", r, l) != rob_status("std", r, l));
          "clean": ok = live && !rob_status("res_err", r, l) && !rob_status("mmio", r, l);
          "retired": ok = (r == head) && !live && !walk && first_live;
          "spare": ok = (behind >= 2) && !live && !walk;
          default: ok = 1'b0;
        endcase
        if (live) first_live = 1'b1;
        if (ok) begin
          rows.push_back(r);
          lanes.push_back(l);
        end
      end
    end
    if (rows.size() == 0 || tb_top.u_dut.u_rob.walk_pend_r[0]) return 1'b0;
    pick = $urandom_range(0, rows.size() - 1);
    row = rows[pick];
    lane = lanes[pick];
    return 1'b1;
  endfunction

  // one status bit of an entry of thread 0 in the state asked for, flipped in the cycle it is
  // found; the exception fields flip bit 0 of the record
  task automatic flip_rob_status(string field, string where, bit at_head, int max_cycles,
                                 output bit flipped, output int row, output int lane);
    flipped = 1'b0;
    row = -1;
    lane = -1;
    for (int i = 0; i < max_cycles && !flipped; i++) begin
      @(negedge i_clk);
      if (field == "exc_hold") begin
        if (!tb_top.u_dut.u_rob.u_exc.hold_r[0] && tb_top.u_dut.u_rob.o_head_valid[0]) begin
          flip_rob_field(field, 0, 0);
          flipped = 1'b1;
        end
      end else if (field == "exc_cause") begin
        if (tb_top.u_dut.u_rob.u_exc.hold_r[0]) begin
          flip_rob_field(field, 0, 0);
          flipped = 1'b1;
        end
      end else if (rob_pick(where, at_head, row, lane)) begin
        flip_rob_field(field, row, lane);
        flipped = 1'b1;
      end
    end
  endtask

  // bit position of the one field set in a mask
  function automatic int rob_field_bit(rob_wr_t mask);
    for (int b = 0; b < $bits(rob_wr_t); b++) begin
      if (mask[b]) return b;
    end
    return -1;
  endfunction

  function automatic int first_head_lane(int t);
    for (int l = 0; l < RETIRE_W; l++) begin
      if (tb_top.u_dut.u_rob.o_head[t][l].valid) return l;
    end
    return -1;
  endfunction

  // a non-retryable head entry would turn the flip into a machine check
  function automatic bit heads_ready();
    for (int t = 0; t < NUM_THREADS; t++) begin
      int l = first_head_lane(t);
      if (l < 0 || tb_top.u_dut.u_rob.o_head[t][l].nonretry ||
          tb_top.u_dut.u_rob.o_head[t][l].par_err)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // a site row, then a domain, entry and bit of it, each uniformly
  task automatic flip_random(output int s, output int d, output int e, output int b,
                             input int sites = NUM_FLIP_SITES);
    do s = $urandom_range(0, sites - 1); while (flip_site(s).entries == 0);
    d = $urandom_range(0, flip_site(s).domains - 1);
    e = $urandom_range(0, flip_site(s).entries - 1);
    b = $urandom_range(0, flip_site_bits(s, d) - 1);
    if (s == SITE_IQ_MEM) begin
      mem_copy = mem_copy_next;
      mem_copy_next = !mem_copy_next;
    end
    flip(s, d, e, b);
    mem_copy = 1'b0;
  endtask

endmodule
