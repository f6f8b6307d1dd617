module wb_iq_mem
  import wb_pkg::*;
#(
    parameter  int DEPTH = IQ_MEM_DEPTH,
    localparam int IDX_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // writes from D2
    input  logic    [   RENAME_W-1:0]               i_wr_valid,
    input  iq_uop_t [   RENAME_W-1:0]               i_wr_uop,
    output logic    [   IQ_CNT_W-1:0]               o_free_cnt,
    output logic    [   IQ_CNT_W-1:0]               o_free_entries,
    output logic    [NUM_THREADS-1:0][IQ_CNT_W-1:0] o_thread_cnt,

    // wakeup and poison
    input wake_t   [NUM_WAKE-1:0] i_wake,
    input poison_t                i_poison_kill,
    input poison_t                i_poison_clear,

    // execute-at-head gating
    input seq_t [NUM_THREADS-1:0] i_head_seq,
    input logic [NUM_THREADS-1:0] i_window_empty,

    // load reports, the slot of this cycle names the load issued LSU_RPT_LAT cycles ago
    input poison_slot_t                     i_poison_slot,
    input logic         [NUM_MEM_PORTS-1:0] i_lsu_rpt_valid,
    input lsu_rpt_t     [NUM_MEM_PORTS-1:0] i_lsu_rpt,

    // issue ports MEM0 and MEM1
    output logic     [NUM_MEM_PORTS-1:0] o_iss_valid,
    output iss_pkt_t [NUM_MEM_PORTS-1:0] o_iss_pkt,
    output poison_t  [NUM_MEM_PORTS-1:0] o_iss_poison,
    output logic     [NUM_MEM_PORTS-1:0] o_iss_cancel,

    // issue-time check failed, and the hold that follows it
    output logic o_iss_err,
    input  logic i_iss_hold,

    // ports that select no load this cycle
    input logic [NUM_MEM_PORTS-1:0] i_load_gap,

    output err_rpt_t o_err
);

  localparam int NUM_SEL = NUM_MEM_PORTS;
  localparam int NUM_BANKS = RENAME_W;
  localparam int BANK_DEPTH = DEPTH / NUM_BANKS;
  localparam int ROW_W = $clog2(BANK_DEPTH);

  // without FP registers src[2] is never valid and every tag is an integer tag
  localparam int MEM_SRCS = FP_EN ? NUM_SRC : SRC_FP_ONLY;
  localparam int TAG_W = FP_EN ? PTAG_W : PTAG_W - 1;

  // the payload banks go to regfile macros even though they are small, because a macro
  // replaces both the flops and the two read multiplexers
  localparam int PAYLOAD_MACRO_BITS = 0;

  // part index of the per-entry issue state
  localparam int PART_A = 0;
  localparam int PART_D = 1;
  localparam int NUM_PART = 2;

  // fields that wakeup, select and kill read, kept in the entry flops and in the payload row
  typedef struct packed {
    tid_t                           tid;
    seq_t                           seq;
    uop_class_e                     cls;
    logic [MEM_SRCS-1:0]            src_valid;
    logic [MEM_SRCS-1:0][TAG_W-1:0] src;
  } core_t;

  typedef struct packed {
    core_t core;
    logic  at_head;
    logic  parity;
  } sched_word_t;

  // the packet without its part, in one RAM per bank and port
  typedef struct packed {
    core_t             core;
    rob_idx_t          rob;
    logic [CTRL_W-1:0] ctrl;
    logic [IMM_W-1:0]  imm;
    logic              dst_valid;
    ptag_t             dst;
  } payload_t;

  typedef struct packed {
    payload_t payload;
    logic     parity;
  } payload_word_t;

  typedef struct packed {
    logic             valid;
    logic [IDX_W-1:0] index;
    logic             parity;
  } ring_t;

  function automatic uop_part_e part_of(uop_class_e cls, logic data_part);
    if (cls != CL_STORE) begin
      return PART_WHOLE;
    end
    return data_part ? PART_STD : PART_STA;
  endfunction

  // at_head goes to the entry flops alone
  // verilator lint_off UNUSEDSIGNAL
  function automatic payload_t payload_of(iq_mem_body_t body);
    payload_t payload;
    payload.core.tid = (NUM_THREADS > 1) ? body.tid : '0;
    payload.core.seq = body.seq;
    payload.core.cls = body.cls;
    for (int s = 0; s < MEM_SRCS; s++) begin
      payload.core.src_valid[s] = body.src_valid[s];
      payload.core.src[s] = body.src[s][TAG_W-1:0];
    end
    payload.rob = body.rob;
    payload.ctrl = body.ctrl;
    payload.imm = body.imm;
    payload.dst_valid = body.dst_valid;
    payload.dst = body.dst;
    return payload;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic iss_pkt_t pkt_of(payload_t payload, logic data_part);
    iss_pkt_t pkt;
    pkt.tid = payload.core.tid;
    pkt.rob = payload.rob;
    pkt.seq = payload.core.seq;
    pkt.cls = payload.core.cls;
    pkt.part = part_of(payload.core.cls, data_part);
    pkt.ctrl = payload.ctrl;
    pkt.imm = payload.imm;
    pkt.pc = '0;
    pkt.src_valid = '0;
    pkt.src = '0;
    for (int s = 0; s < MEM_SRCS; s++) begin
      pkt.src_valid[s] = payload.core.src_valid[s] && mem_part_srcs(pkt.part) [s];
      pkt.src[s] = ptag_t'(payload.core.src[s]);
    end
    pkt.dst_valid = payload.dst_valid && (payload.core.cls == CL_LOAD);
    pkt.dst = payload.dst;
    return pkt;
  endfunction

  // entry state
  logic          [        DEPTH-1:0]                                valid_r;
  logic          [        DEPTH-1:0]                                valid_nxt;
  logic          [        DEPTH-1:0]                                valid_keep;
  sched_word_t   [        DEPTH-1:0]                                entry_r;
  tid_t          [        DEPTH-1:0]                                entry_tid;
  logic          [        DEPTH-1:0][   MEM_SRCS-1:0]               ready_r;
  logic          [        DEPTH-1:0][   MEM_SRCS-1:0]               ready_nxt;
  logic          [        DEPTH-1:0][   MEM_SRCS-1:0]               ready_keep;
  logic          [    NUM_BANKS-1:0]                                bank_state_par;
  poison_t       [        DEPTH-1:0][   MEM_SRCS-1:0]               poison_r;
  poison_t       [        DEPTH-1:0][   MEM_SRCS-1:0]               poison_nxt;
  logic          [     NUM_PART-1:0][      DEPTH-1:0]               done_r;
  logic          [     NUM_PART-1:0][      DEPTH-1:0]               done_nxt;
  logic          [        DEPTH-1:0]                                mmio_r;
  logic          [        DEPTH-1:0]                                mmio_nxt;
  logic          [        DEPTH-1:0]                                state_par_r;
  logic          [        DEPTH-1:0]                                state_par_nxt;
  logic          [        DEPTH-1:0]                                state_bad;
  logic          [        DEPTH-1:0]                                killed;
  logic          [        DEPTH-1:0]                                head_ok;
  logic          [        DEPTH-1:0]                                head_hit_r;
  tid_t          [        DEPTH-1:0]                                head_tid;
  seq_t          [        DEPTH-1:0]                                head_seq;
  logic          [     NUM_PART-1:0][      DEPTH-1:0]               busy;
  logic          [     NUM_PART-1:0][      DEPTH-1:0]               part_req;
  logic          [     NUM_PART-1:0][      DEPTH-1:0]               part_back_ok;
  poison_t       [     NUM_PART-1:0][      DEPTH-1:0]               part_poison;
  logic          [     NUM_PART-1:0][      DEPTH-1:0][MEM_SRCS-1:0] part_srcs;
  poison_t       [        DEPTH-1:0]                                req_poison;
  logic          [        DEPTH-1:0]                                cancelled;
  logic          [        DEPTH-1:0][   MEM_SRCS-1:0]               src_hit;
  poison_t       [        DEPTH-1:0][   MEM_SRCS-1:0]               src_woken;

  // write state
  iq_mem_body_t  [    NUM_BANKS-1:0]                                bank_body;
  sched_word_t   [    NUM_BANKS-1:0]                                bank_sched;
  payload_word_t [    NUM_BANKS-1:0]                                bank_payload;
  logic          [    NUM_BANKS-1:0]                                bank_we;
  logic          [    NUM_BANKS-1:0][      ROW_W-1:0]               bank_row;
  logic          [    NUM_BANKS-1:0][    NUM_SRC-1:0]               bank_ready;
  poison_t       [    NUM_BANKS-1:0][    NUM_SRC-1:0]               bank_poison;
  logic          [        DEPTH-1:0]                                taken;
  logic          [        DEPTH-1:0]                                wr_any;
  logic          [     RENAME_W-1:0][      DEPTH-1:0]               lane_wr;

  // select stage
  logic          [        DEPTH-1:0]                                is_load;
  logic          [      NUM_SEL-1:0][      DEPTH-1:0]               request;
  logic          [      NUM_SEL-1:0][      DEPTH-1:0]               grant;
  logic          [      NUM_SEL-1:0]                                sel_any;
  logic          [      NUM_SEL-1:0]                                sel_std;
  logic          [      NUM_SEL-1:0]                                sel_killed;
  poison_t       [      NUM_SEL-1:0]                                sel_poison;
  logic          [      NUM_SEL-1:0]                                sel_pkill;
  logic          [      NUM_SEL-1:0]                                sel_live;

  // payload read stage
  logic          [      NUM_SEL-1:0]                                rd_valid_r;
  logic          [      NUM_SEL-1:0][      DEPTH-1:0]               rd_grant_r;
  logic          [      NUM_SEL-1:0]                                rd_std_r;
  poison_t       [      NUM_SEL-1:0]                                rd_poison_r;
  logic          [      NUM_SEL-1:0][      ROW_W-1:0]               sel_row;
  logic          [      NUM_SEL-1:0][  NUM_BANKS-1:0]               sel_bank;
  payload_word_t [      NUM_SEL-1:0][  NUM_BANKS-1:0]               rd_bank_word;
  logic          [      NUM_SEL-1:0][  NUM_BANKS-1:0]               rd_bank;
  logic          [        DEPTH-1:0]                                sched_bad;
  payload_word_t [      NUM_SEL-1:0]                                rd_payload;
  logic          [      NUM_SEL-1:0]                                rd_par_err;
  logic          [      NUM_SEL-1:0]                                rd_killed;
  logic          [      NUM_SEL-1:0]                                rd_pkill;
  logic          [      NUM_SEL-1:0]                                rd_live;

  // packet stage
  logic          [      NUM_SEL-1:0]                                pkt_valid_r;
  iss_pkt_t      [      NUM_SEL-1:0]                                pkt_r;
  logic          [      NUM_SEL-1:0][      DEPTH-1:0]               pkt_grant_r;
  logic          [      NUM_SEL-1:0]                                pkt_std_r;
  poison_t       [      NUM_SEL-1:0]                                pkt_poison_r;
  logic          [      NUM_SEL-1:0]                                iss_pkill;
  logic          [      NUM_SEL-1:0]                                confirm;
  logic          [      NUM_SEL-1:0]                                cancel_r;
  logic          [        DEPTH-1:0]                                wait_bad;
  logic          [        DEPTH-1:0]                                released;
  logic          [        NUM_SEL:0]                                rep_err;
  logic          [        NUM_SEL:0][      IDX_W-1:0]               rep_index;
  logic                                                             err;
  logic          [        IDX_W+1:0]                                err_index;

  // load reports
  ring_t         [NUM_MEM_PORTS-1:0][LSU_RPT_LAT-1:0]               ring_r;
  logic          [NUM_MEM_PORTS-1:0][      DEPTH-1:0]               rpt_sel;
  logic          [NUM_MEM_PORTS-1:0]                                ring_bad;
  logic          [        DEPTH-1:0]                                rpt_free;
  logic          [        DEPTH-1:0]                                rpt_retry;
  logic          [        DEPTH-1:0]                                rpt_mmio;

  // counts
  logic          [        CNT_W-1:0]                                room;
  logic          [        CNT_W-1:0]                                free_entries;
  logic          [  NUM_THREADS-1:0][      CNT_W-1:0]               thread_cnt;
  tid_t          [        DEPTH-1:0]                                tid_r;
  tid_t          [        DEPTH-1:0]                                tid_nxt;

  // sources and poison of each part
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      part_srcs[PART_A][e] = MEM_SRCS'(mem_part_srcs(part_of(entry_r[e].core.cls, 1'b0)));
      part_srcs[PART_D][e] = MEM_SRCS'(mem_part_srcs(PART_STD));
      for (int j = 0; j < NUM_PART; j++) begin
        part_poison[j][e] = '0;
        for (int s = 0; s < MEM_SRCS; s++) begin
          part_poison[j][e] |= part_srcs[j][e][s] ? poison_r[e][s] : '0;
        end
      end
    end
  end

  // kill, execute-at-head and part requests per entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic [NUM_PART-1:0] src_ok;

      killed[e]  = valid_r[e] && kill_hit(i_kill, entry_tid[e], entry_r[e].core.seq);
      head_ok[e] = !(entry_r[e].at_head || mmio_r[e]) || head_hit_r[e];

      for (int j = 0; j < NUM_PART; j++) begin
        src_ok[j] = &(ready_r[e] | ~part_srcs[j][e]);
        part_req[j][e] = valid_r[e] && !busy[j][e] && !done_r[j][e] && src_ok[j] && head_ok[e]
                         && part_back_ok[j][e];
      end
      req_poison[e] = part_req[PART_A][e] ? part_poison[PART_A][e] : part_poison[PART_D][e];
    end
  end

  // execute-at-head match, registered
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      head_tid[e] = entry_tid[e];
      head_seq[e] = entry_r[e].core.seq;
    end
  end

  wb_iq_head #(
      .DEPTH(DEPTH)
  ) u_head (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tid         (head_tid),
      .i_seq         (head_seq),
      .i_wr          (wr_any),
      .i_head_seq    (i_head_seq),
      .i_window_empty(i_window_empty),
      .o_hit         (head_hit_r)
  );

  // an entry in the payload or packet stage is busy in that part
  always_comb begin
    busy = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      busy[rd_std_r[p]] |= rd_valid_r[p] ? rd_grant_r[p] : '0;
      busy[pkt_std_r[p]] |= pkt_valid_r[p] ? pkt_grant_r[p] : '0;
    end
  end

  // write steering into the banks, an entry still in the pipeline is not free
  assign taken = valid_r | busy[PART_A] | busy[PART_D];

  wb_iq_mem_write #(
      .DEPTH(DEPTH)
  ) u_write (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_kill          (i_kill),
      .i_wr_valid      (i_wr_valid),
      .i_wr_uop        (i_wr_uop),
      .i_taken         (taken),
      .o_wr_any        (wr_any),
      .o_lane_wr       (lane_wr),
      .o_bank_body     (bank_body),
      .o_bank_ready    (bank_ready),
      .o_bank_poison   (bank_poison),
      .o_bank_state_par(bank_state_par),
      .o_room          (room),
      .o_free          (free_entries)
  );

  // bank words, whose parity bits share the term of the fields held twice
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    payload_t payload;
    logic     core_parity;
    logic     rest_parity;

    assign payload = payload_of(bank_body[b]);

    wb_parity #(
        .WIDTH($bits(core_t))
    ) u_core_parity (
        .i_data  (payload.core),
        .o_parity(core_parity)
    );

    wb_parity #(
        .WIDTH($bits(payload_t) - $bits(core_t))
    ) u_rest_parity (
        .i_data  (payload[$bits(payload_t)-$bits(core_t)-1:0]),
        .o_parity(rest_parity)
    );

    assign bank_sched[b] = '{
            core: payload.core,
            at_head: bank_body[b].at_head,
            parity: core_parity ^ bank_body[b].at_head
        };
    assign bank_payload[b] = '{payload: payload, parity: core_parity ^ rest_parity};
  end

  // entry rows, clock gated and fed by their own bank only
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic        entry_clk;
    sched_word_t sched_q;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (wr_any[e]),
        .i_test_en(1'b0),
        .o_gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      sched_q <= bank_sched[e%NUM_BANKS];
    end

    assign entry_r[e]   = sched_q;
    assign entry_tid[e] = (NUM_THREADS > 1) ? sched_q.core.tid : '0;
  end

  // payload rows, entry e in row e / NUM_BANKS of bank e % NUM_BANKS
  always_comb begin
    bank_we  = '0;
    bank_row = '0;
    for (int e = 0; e < DEPTH; e++) begin
      bank_we[e%NUM_BANKS] |= wr_any[e];
      bank_row[e%NUM_BANKS] |= wr_any[e] ? ROW_W'(e / NUM_BANKS) : '0;
    end
  end

  // wakeup matches, one set of slot terms per source
  for (genvar s = 0; s < MEM_SRCS; s++) begin : g_src_wake
    ptag_t   [DEPTH-1:0] tag;
    logic    [DEPTH-1:0] hit;
    // a killed slot wakes nothing here, so this output is always 0
    // verilator lint_off UNUSEDSIGNAL
    logic    [DEPTH-1:0] hit_killed;
    // verilator lint_on UNUSEDSIGNAL
    poison_t [DEPTH-1:0] woken;

    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        tag[e] = ptag_t'(entry_r[e].core.src[s]);
        src_hit[e][s] = hit[e];
        src_woken[e][s] = woken[e];
      end
    end

    wb_iq_wake #(
        .NUM_TAGS (DEPTH),
        .WAKE_EN  (mem_src_wake_en(s)),
        .INT_ONLY (!FP_EN),
        .KILL_DROP(1'b1)
    ) u_wake (
        .i_wake        (i_wake),
        .i_poison_kill (i_poison_kill),
        .i_poison_clear(i_poison_clear),
        .i_tag         (tag),
        .o_hit         (hit),
        .o_killed      (hit_killed),
        .o_poison      (woken)
    );
  end

  // ready bits, every source every cycle
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int s = 0; s < MEM_SRCS; s++) begin
        ready_keep[e][s] = (entry_r[e].core.src_valid[s] && src_hit[e][s])
                           || (ready_r[e][s] && !(|(poison_r[e][s] & i_poison_kill)));
        ready_nxt[e][s] = wr_any[e] ? bank_ready[e%NUM_BANKS][s] : ready_keep[e][s];
        if (wr_any[e]) begin
          poison_nxt[e][s] = bank_poison[e%NUM_BANKS][s];
        end else if (entry_r[e].core.src_valid[s] && src_hit[e][s]) begin
          poison_nxt[e][s] = src_woken[e][s];
        end else if (|(poison_r[e][s] & i_poison_kill)) begin
          poison_nxt[e][s] = '0;
        end else begin
          poison_nxt[e][s] = poison_r[e][s] & ~i_poison_clear;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ready_r <= ready_nxt;
  end

  // poison, cancel counts and cancels exist only with load-hit speculation
  if (LOAD_SPEC_EN) begin : g_spec
    logic [DEPTH-1:0][CANCEL_CNT_W-1:0] cancel_cnt_r;

    always_ff @(posedge i_clk) begin
      poison_r <= poison_nxt;
    end

    always_ff @(posedge i_clk) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (wr_any[e]) begin
          cancel_cnt_r[e] <= '0;
        end else if (cancelled[e] && (cancel_cnt_r[e] != '1)) begin
          cancel_cnt_r[e] <= cancel_cnt_r[e] + CANCEL_CNT_W'(1);
        end
      end
    end

    // after two cancels an entry waits until its sources carry no poison
    always_comb begin
      for (int j = 0; j < NUM_PART; j++) begin
        for (int e = 0; e < DEPTH; e++) begin
          part_back_ok[j][e] = (cancel_cnt_r[e] < CANCEL_CNT_W'(CANCEL_BACKOFF))
                               || (part_poison[j][e] == '0);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int p = 0; p < NUM_SEL; p++) begin
        rd_poison_r[p]  <= sel_poison[p] & ~i_poison_clear;
        pkt_poison_r[p] <= rd_poison_r[p] & ~i_poison_clear;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cancel_r <= '0;
      end else begin
        cancel_r <= iss_pkill;
      end
    end
  end else begin : g_no_spec
    assign poison_r = '0;
    assign part_back_ok = '1;
    assign rd_poison_r = '0;
    assign pkt_poison_r = '0;
    assign cancel_r = '0;

    // without speculation the poison terms have no reader
    // verilator lint_off UNUSEDSIGNAL
    logic unused_poison;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_poison = ^{poison_nxt, cancelled, sel_poison, i_poison_clear, src_woken};
  end

  // select, every port takes every class, no load in its load gap and nothing under an issue
  // hold
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      is_load[e] = entry_r[e].core.cls == CL_LOAD;
    end
    for (int p = 0; p < NUM_SEL; p++) begin
      request[p] = i_iss_hold ? '0 : (part_req[PART_A] | part_req[PART_D])
                                     & ~(i_load_gap[p] ? is_load : '0);
    end
  end

  wb_iq_age #(
      .DEPTH  (DEPTH),
      .NUM_WR (RENAME_W),
      .NUM_SEL(NUM_SEL)
  ) u_age (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (lane_wr),
      .i_req    (request),
      .i_port_en('1),
      .o_grant  (grant)
  );

  // a store entry offers its address part first
  for (genvar p = 0; p < NUM_SEL; p++) begin : g_sel
    wb_iq_mux #(
        .DEPTH(DEPTH),
        .WIDTH($bits(poison_t))
    ) u_poison_mux (
        .i_sel (grant[p]),
        .i_data(req_poison),
        .o_data(sel_poison[p])
    );

    assign sel_any[p] = |grant[p];
    assign sel_std[p] = |(grant[p] & ~part_req[PART_A]);
    assign sel_killed[p] = |(grant[p] & released);
    assign sel_pkill[p] = |(sel_poison[p] & i_poison_kill);
    assign sel_live[p] = sel_any[p] && !sel_killed[p] && !sel_pkill[p];
  end

  // payload read, the cycle after select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= sel_live;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_grant_r <= grant;
    rd_std_r   <= sel_std;
  end

  // payload row of each grant, read into the RAM's output register
  always_comb begin
    sel_row  = '0;
    sel_bank = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      for (int e = 0; e < DEPTH; e++) begin
        sel_bank[p][e%NUM_BANKS] |= grant[p][e];
        sel_row[p] |= grant[p][e] ? ROW_W'(e / NUM_BANKS) : '0;
      end
    end
  end

  // Every port has its own copy of each bank. A granted entry is never written in the same
  // cycle, because the write picks only entries that are neither valid nor in flight.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_payload
    for (genvar p = 0; p < NUM_SEL; p++) begin : g_port
      wb_ram_1r1w #(
          .DEPTH     (BANK_DEPTH),
          .WIDTH     ($bits(payload_word_t)),
          .MACRO_BITS(PAYLOAD_MACRO_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_we   (bank_we[b]),
          .i_waddr(bank_row[b]),
          .i_wdata(bank_payload[b]),
          .i_re   (sel_bank[p][b]),
          .i_raddr(sel_row[p]),
          .o_rdata(rd_bank_word[p][b])
      );
    end
  end

  always_comb begin
    rd_bank = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      for (int e = 0; e < DEPTH; e++) begin
        rd_bank[p][e%NUM_BANKS] |= rd_grant_r[p][e];
      end
    end
  end

  // The entry flops are checked in every entry and the result of the granted one is taken,
  // because the parity trees of all entries cost less than one port's read multiplexer.
  for (genvar e = 0; e < DEPTH; e++) begin : g_sched_chk
    wb_parity_chk #(
        .WIDTH($bits(sched_word_t) - 1)
    ) u_chk (
        .i_data  ({entry_r[e].core, entry_r[e].at_head}),
        .i_parity(entry_r[e].parity),
        .o_err   (sched_bad[e])
    );
  end

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_rd
    logic payload_bad;

    wb_iq_mux #(
        .DEPTH(NUM_BANKS),
        .WIDTH($bits(payload_word_t))
    ) u_payload_mux (
        .i_sel (rd_bank[p]),
        .i_data(rd_bank_word[p]),
        .o_data(rd_payload[p])
    );

    wb_parity_chk #(
        .WIDTH($bits(payload_t))
    ) u_payload_chk (
        .i_data  (rd_payload[p].payload),
        .i_parity(rd_payload[p].parity),
        .o_err   (payload_bad)
    );

    // a bad word is reported even when a kill covers it, since its tid and seq are suspect
    assign rd_par_err[p] = rd_valid_r[p] && (|(rd_grant_r[p] & (sched_bad | state_bad))
                                             || payload_bad);
    assign rd_killed[p] = kill_hit(
        i_kill, rd_payload[p].payload.core.tid, rd_payload[p].payload.core.seq
    );
    assign rd_pkill[p] = |(rd_poison_r[p] & i_poison_kill);
    assign rd_live[p] = rd_valid_r[p] && !rd_par_err[p] && !rd_killed[p] && !rd_pkill[p];
  end

  assign o_iss_err = |rd_par_err;

  // An issued load keeps its entry until its report, so the entry flops are checked in every
  // cycle from the packet stage to the report. The issue state and the ready and valid bits
  // are checked in every valid entry, because select reads them there and a set done bit
  // hides the entry from every other check. A bad entry is freed and its report slots
  // dropped.
  for (genvar e = 0; e < DEPTH; e++) begin : g_state_chk
    wb_parity_chk #(
        .WIDTH(NUM_PART + 2 + MEM_SRCS)
    ) u_chk (
        .i_data  ({done_r[PART_A][e], done_r[PART_D][e], mmio_r[e], ready_r[e], valid_r[e]}),
        .i_parity(state_par_r[e]),
        .o_err   (state_bad[e])
    );
  end

  always_comb begin
    logic [DEPTH-1:0] in_pkt;
    in_pkt = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      in_pkt |= pkt_valid_r[p] ? pkt_grant_r[p] : '0;
    end
    wait_bad = valid_r & ((sched_bad & ((done_r[PART_A] & done_r[PART_D]) | in_pkt)) | state_bad);
    released = killed | wait_bad;
  end

  // payload parity report, registered with the packet, faults found outside issue last
  always_comb begin
    logic [DEPTH-1:0] wait_first;
    wait_first = wait_bad & ~(wait_bad - DEPTH'(1));
    for (int p = 0; p < NUM_SEL; p++) begin
      rep_err[p]   = rd_par_err[p];
      rep_index[p] = IDX_W'(onehot_index(ONEHOT_MAX'(rd_grant_r[p])));
    end
    rep_err[NUM_SEL]   = (|wait_bad) || (|ring_bad);
    rep_index[NUM_SEL] = IDX_W'(onehot_index(ONEHOT_MAX'(wait_first)));
    for (int m = NUM_MEM_PORTS - 1; m >= 0; m--) begin
      if (ring_bad[m]) begin
        rep_index[NUM_SEL] = ring_r[m][i_poison_slot].index;
      end
    end
  end

  wb_iq_par_report #(
      .DEPTH  (DEPTH),
      .NUM_SEL(NUM_SEL + 1)
  ) u_par_report (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_err  (rep_err),
      .i_index(rep_index),
      .o_err  (err),
      .o_index(err_index)
  );

  // issue packet register, a packet read under an issue hold is dropped and its entry kept
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_valid_r <= '0;
    end else begin
      pkt_valid_r <= i_iss_hold ? '0 : rd_live;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEL; p++) begin
      pkt_r[p] <= pkt_of(rd_payload[p].payload, rd_std_r[p]);
    end
    pkt_grant_r <= rd_grant_r;
    pkt_std_r   <= rd_std_r;
  end

  // a packet whose poison is killed in its issue cycle is cancelled in the next
  always_comb begin
    for (int p = 0; p < NUM_SEL; p++) begin
      o_iss_valid[p] = pkt_valid_r[p] && !kill_hit(i_kill, pkt_r[p].tid, pkt_r[p].seq);
      iss_pkill[p] = o_iss_valid[p] && |(pkt_poison_r[p] & i_poison_kill);
      confirm[p] = o_iss_valid[p] && !iss_pkill[p];
    end
  end

  assign o_iss_pkt = pkt_r;
  assign o_iss_poison = pkt_poison_r;
  assign o_iss_cancel = cancel_r;

  // Load report slots, written at issue and read LSU_RPT_LAT cycles later. A slot's parity
  // covers its valid bit too, so a slot dropped by a release inverts its parity, and a slot
  // that fails when read matches nothing and leaves its load to the recovery kill.
  for (genvar m = 0; m < NUM_MEM_PORTS; m++) begin : g_ring
    ring_t now;
    ring_t next;

    assign now = ring_r[m][i_poison_slot];
    assign ring_bad[m] = ^now;

    always_comb begin
      rpt_sel[m] = '0;
      rpt_sel[m][now.index] = now.valid && !ring_bad[m] && i_lsu_rpt_valid[m];
    end

    // a load released in its issue cycle gets no slot
    always_comb begin
      next.valid  = confirm[m] && (pkt_r[m].cls == CL_LOAD) && !(|(pkt_grant_r[m] & released));
      // pkt_grant_r has no reset, and the parity of an empty slot is checked too
      next.index  = pkt_valid_r[m] ? IDX_W'(onehot_index(ONEHOT_MAX'(pkt_grant_r[m]))) : '0;
      next.parity = ^{next.valid, next.index};
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ring_r[m] <= '0;
      end else begin
        for (int k = 0; k < LSU_RPT_LAT; k++) begin
          if (ring_r[m][k].valid && released[ring_r[m][k].index]) begin
            ring_r[m][k].valid  <= 1'b0;
            ring_r[m][k].parity <= !ring_r[m][k].parity;
          end
        end
        ring_r[m][i_poison_slot] <= next;
      end
    end
  end

  // report outcome per entry
  always_comb begin
    rpt_free  = '0;
    rpt_retry = '0;
    rpt_mmio  = '0;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (rpt_sel[m][e]) begin
          case (i_lsu_rpt[m].kind)
            LSU_BANK: rpt_retry[e] = 1'b1;
            LSU_MISS: begin
              rpt_mmio[e]  = i_lsu_rpt[m].mmio && !mmio_r[e];
              rpt_retry[e] = rpt_mmio[e];
              rpt_free[e]  = !rpt_mmio[e];
            end
            default:  rpt_free[e] = 1'b1;
          endcase
        end
      end
    end
  end

  // issue state and entry valid
  always_comb begin
    logic [NUM_PART-1:0][DEPTH-1:0] issued;
    logic [DEPTH-1:0] issue_free;
    logic [DEPTH-1:0] par_free;

    issued = '0;
    par_free = wait_bad;
    cancelled = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      issued[pkt_std_r[p]] |= confirm[p] ? pkt_grant_r[p] : '0;
      par_free |= rd_par_err[p] ? rd_grant_r[p] : '0;
      cancelled |= (sel_any[p] && !sel_killed[p] && sel_pkill[p]) ? grant[p] : '0;
      cancelled |= (rd_valid_r[p] && !rd_par_err[p] && !rd_killed[p] && rd_pkill[p]) ?
          rd_grant_r[p] : '0;
      cancelled |= iss_pkill[p] ? pkt_grant_r[p] : '0;
    end

    // The state parity covers the issue state, the ready bits and the valid bit, and toggles
    // with each of them that changes, so a flipped bit keeps failing until the entry is
    // written again. A valid bit set in a free entry therefore fails at once.
    for (int e = 0; e < DEPTH; e++) begin
      if (wr_any[e]) begin
        done_nxt[PART_A][e] = 1'b0;
        done_nxt[PART_D][e] = bank_body[e%NUM_BANKS].cls != CL_STORE;
        mmio_nxt[e] = 1'b0;
      end else begin
        done_nxt[PART_A][e] = (done_r[PART_A][e] || issued[PART_A][e]) && !rpt_retry[e];
        done_nxt[PART_D][e] = done_r[PART_D][e] || issued[PART_D][e];
        mmio_nxt[e] = mmio_r[e] || rpt_mmio[e];
      end
      issue_free[e] = done_nxt[PART_A][e] && done_nxt[PART_D][e]
                      && (entry_r[e].core.cls != CL_LOAD);
    end

    valid_keep = valid_r & ~killed & ~issue_free & ~rpt_free & ~par_free;
    valid_nxt  = valid_keep | wr_any;

    // The write is muxed in last, because the bank's ready bits arrive late. The state bits
    // have no reset, so reset takes their parity with the valid bit low.
    for (int e = 0; e < DEPTH; e++) begin
      if (wr_any[e]) begin
        state_par_nxt[e] = bank_state_par[e%NUM_BANKS];
      end else if (!i_rst_n) begin
        state_par_nxt[e] = done_nxt[PART_A][e] ^ done_nxt[PART_D][e] ^ mmio_nxt[e]
                           ^ (^ready_keep[e]);
      end else begin
        state_par_nxt[e] = state_par_r[e] ^ (done_nxt[PART_A][e] ^ done_r[PART_A][e])
                           ^ (done_nxt[PART_D][e] ^ done_r[PART_D][e]) ^ (mmio_nxt[e] ^ mmio_r[e])
                           ^ (^(ready_keep[e] ^ ready_r[e])) ^ (valid_r[e] && !valid_keep[e]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    done_r <= done_nxt;
    mmio_r <= mmio_nxt;
  end

  always_ff @(posedge i_clk) begin
    state_par_r <= state_par_nxt;
  end

  // thread counts of the next cycle
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      tid_r[e]   = entry_tid[e];
      tid_nxt[e] = wr_any[e] ? bank_sched[e%NUM_BANKS].core.tid : entry_tid[e];
    end
  end

  wb_iq_count #(
      .DEPTH(DEPTH)
  ) u_count (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (valid_r),
      .i_tid       (tid_r),
      .i_valid_nxt (valid_nxt),
      .i_tid_nxt   (tid_nxt),
      .o_thread_cnt(thread_cnt)
  );

  always_comb begin
    o_free_cnt = IQ_CNT_W'(room);
    o_free_entries = IQ_CNT_W'(free_entries);
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_thread_cnt[t] = IQ_CNT_W'(thread_cnt[t]);
    end
  end

  // payload parity report, index is {queue, port, entry}, with port 0 for a fault found
  // outside issue
  always_comb begin
    o_err = '0;
    o_err.src = ES_IQ_PAYLOAD;
    o_err.valid = err;
    o_err.index = {2'(Q_MEM), err_index[IDX_W], 5'(err_index[IDX_W-1:0])};
  end

  // the write ports carry a third source that only FP builds store, and the report's
  // port field has room for one bit
  // verilator lint_off UNUSEDSIGNAL
  logic unused_write;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_write = ^{bank_ready, bank_poison, err_index[IDX_W+1]};

`ifndef SYNTHESIS
  a_ports_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[0] & grant[1]) == '0)
  else $error("both memory ports selected one entry");

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_sel_chk
    a_sel_at_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[p] & ~head_ok) == '0)
    else $error("port %0d selected an execute-at-head entry away from the head", p);

    // nothing issues on a cancelled source
    a_cancel_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_iss_valid[p] && |(o_iss_poison[p] & i_poison_kill)) |=> o_iss_cancel[p])
    else $error("port %0d issued on a killed poison bit without a cancel", p);

    // every poison bit of a packet is resolved in its issue cycle
    a_poison_resolved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_iss_valid[p] |-> ((o_iss_poison[p] & ~i_poison_kill & ~i_poison_clear) == '0))
    else $error("port %0d issued with a poison bit that outlives its issue cycle", p);
  end

  // slots dropped by a failed check, whose load the LSU may still report until the recovery
  // kill reaches it
  logic [NUM_MEM_PORTS-1:0][LSU_RPT_LAT-1:0] fault_drop_r;
  logic [DEPTH-1:0] slot_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_drop_r <= '0;
    end else begin
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        for (int k = 0; k < LSU_RPT_LAT; k++) begin
          if (ring_r[m][k].valid && wait_bad[ring_r[m][k].index]) begin
            fault_drop_r[m][k] <= 1'b1;
          end
        end
        fault_drop_r[m][i_poison_slot] <= confirm[m] && (pkt_r[m].cls == CL_LOAD)
                                          && |(pkt_grant_r[m] & wait_bad);
      end
    end
  end

  always_comb begin
    slot_live = '0;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      for (int k = 0; k < LSU_RPT_LAT; k++) begin
        if (ring_r[m][k].valid && !(^ring_r[m][k])) begin
          slot_live[ring_r[m][k].index] = 1'b1;
        end
      end
    end
  end

  a_release_drops_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) released != '0 |=> ($past(
      released
  ) & slot_live) == '0)
  else $error("a released memory entry kept a report slot");

  for (genvar m = 0; m < NUM_MEM_PORTS; m++) begin : g_rpt_chk
    // a live slot gets its report
    a_report_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (g_ring[m].now.valid && !ring_bad[m] && !released[g_ring[m].now.index])
      |-> i_lsu_rpt_valid[m])
    else $error("load on port %0d got no report", m);

    // Without a fault every report has a live slot. A failing slot, or a slot dropped by a
    // failed check, may still see the report of its load, which then acts on no entry.
    a_report_has_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lsu_rpt_valid[m] |-> (g_ring[m].now.valid || ring_bad[m]
                              || fault_drop_r[m][i_poison_slot]))
    else $error("report on port %0d names no issued load", m);

    a_report_seq :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (g_ring[m].now.valid && !ring_bad[m] && !sched_bad[g_ring[m].now.index]
       && i_lsu_rpt_valid[m])
      |-> (i_lsu_rpt[m].seq == entry_r[g_ring[m].now.index].core.seq))
    else $error("report on port %0d names another load", m);
  end

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_gap_chk
    a_gap_selects_no_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_gap[p] |-> ((grant[p] & is_load) == '0))
    else $error("port %0d selected a load in its load gap", p);
  end

  // issue hold
  a_hold_selects_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_iss_hold |-> (grant == '0))
  else $error("memory queue selected under an issue hold");

  a_hold_drops_packets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_iss_hold |=> (pkt_valid_r == '0))
  else $error("memory issue packet loaded under an issue hold");

  a_iss_err_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iss_err == (|rd_par_err))
  else $error("memory issue error not in the cycle of its check");

  a_wait_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wait_bad != '0) |=> err)
  else $error("fault in a waiting load not reported");

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(room) <= int'(free_entries)) && (int'(free_entries) <= $countones(
      ~taken
  )))
  else $error("free count above the free entries");

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_any & (valid_r | busy[0] | busy[1])) == '0)
  else $error("write into a live entry");
`endif

endmodule
