module wb_iq_fp
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // writes from D2
    input  logic    [   RENAME_W-1:0]               i_wr_valid,
    input  iq_uop_t [   RENAME_W-1:0]               i_wr_uop,
    output logic    [   IQ_CNT_W-1:0]               o_free_cnt,
    output logic    [   IQ_CNT_W-1:0]               o_free_entries,
    output logic    [NUM_THREADS-1:0][IQ_CNT_W-1:0] o_thread_cnt,

    // wakeup, FP0 and FP1
    input  wake_t   [NUM_WAKE-1:0] i_wake,
    output wake_t   [         1:0] o_wake,
    input  poison_t                i_poison_kill,
    input  poison_t                i_poison_clear,

    // execute-at-head gating
    input seq_t [NUM_THREADS-1:0] i_head_seq,
    input logic [NUM_THREADS-1:0] i_window_empty,

    // issue ports FP0 and FP1
    output logic     [1:0] o_iss_valid,
    output iss_pkt_t [1:0] o_iss_pkt,
    output logic     [1:0] o_iss_cancel,

    // issue-time check failed, and the hold that follows it
    output logic o_iss_err,
    input  logic i_iss_hold,

    output err_rpt_t o_err
);

  localparam int DEPTH = IQ_FP_DEPTH;
  localparam int BANKS = IQ_FP_BANKS;
  localparam int BANK_DEPTH = IQ_FP_BANK_DEPTH;
  localparam int NUM_SEL = 2;
  localparam int IDX_W = IQ_FP_IDX_W;
  localparam int CNT_W = IQ_FP_CNT_W;
  localparam int PAR_W = $bits(iq_fp_body_t) + 1;
  localparam int FDIV_SEL = P_FDIV - P_FP0;

  typedef logic [1:0] cancel_cnt_t;
  localparam cancel_cnt_t BACKOFF_CNT = 2'd2;

  // only source 0 can name an integer register, so sources 1 and 2 watch the FP slots alone
  function automatic logic [NUM_WAKE-1:0] src_wake_en(int s);
    return (s == 0) ? (WAKE_INT_EN | WAKE_FP_EN) : WAKE_FP_EN;
  endfunction

  function automatic iss_pkt_t pkt_of(iq_fp_body_t body);
    iss_pkt_t pkt;
    pkt.tid = body.tid;
    pkt.rob = body.rob;
    pkt.seq = body.seq;
    pkt.cls = body.cls;
    pkt.part = PART_WHOLE;
    pkt.ctrl = body.ctrl;
    pkt.imm = body.imm;
    pkt.pc = '0;
    pkt.src_valid = body.src_valid;
    pkt.src = body.src;
    pkt.dst_valid = body.dst_valid;
    pkt.dst = body.dst;
    return pkt;
  endfunction

  // entry state
  logic         [      DEPTH-1:0]              valid_r;
  logic         [      DEPTH-1:0]              valid_nxt;
  iq_fp_entry_t [      DEPTH-1:0]              entry_r;
  logic         [      DEPTH-1:0][NUM_SRC-1:0] ready_r;
  logic         [      DEPTH-1:0][NUM_SRC-1:0] ready_nxt;
  poison_t      [      DEPTH-1:0][NUM_SRC-1:0] poison_r;
  poison_t      [      DEPTH-1:0]              entry_poison;
  logic         [      DEPTH-1:0]              issued_r;
  logic         [      DEPTH-1:0]              issued_nxt;
  logic         [      DEPTH-1:0]              state_par_r;
  logic         [      DEPTH-1:0]              state_par_nxt;
  logic         [      BANKS-1:0]              bank_par;
  logic         [      DEPTH-1:0]              killed;
  logic         [      DEPTH-1:0]              poisoned;
  logic         [      DEPTH-1:0]              done;
  logic         [      DEPTH-1:0]              bad_free;
  logic         [      DEPTH-1:0][NUM_SRC-1:0] src_hit;
  poison_t      [      DEPTH-1:0][NUM_SRC-1:0] src_woken;

  // write
  logic         [   RENAME_W-1:0][  DEPTH-1:0] wr_lane;
  logic         [      DEPTH-1:0]              wr_any;
  iq_fp_entry_t [      BANKS-1:0]              bank_entry;
  logic         [      BANKS-1:0][NUM_SRC-1:0] bank_ready;
  poison_t      [      BANKS-1:0][NUM_SRC-1:0] bank_poison;

  // select
  logic         [      DEPTH-1:0]              src_ok;
  logic         [      DEPTH-1:0]              head_ok;
  logic         [      DEPTH-1:0]              head_hit_r;
  tid_t         [      DEPTH-1:0]              head_tid;
  seq_t         [      DEPTH-1:0]              head_seq;
  logic         [      DEPTH-1:0]              can_issue;
  logic         [      DEPTH-1:0]              is_fdiv;
  logic         [    NUM_SEL-1:0][  DEPTH-1:0] request;
  logic         [    NUM_SEL-1:0]              port_en;
  logic         [    NUM_SEL-1:0][  DEPTH-1:0] grant;
  logic         [    NUM_SEL-1:0][  DEPTH-1:0] sel_live;
  logic         [    NUM_SEL-1:0]              sel_valid;
  logic         [    NUM_SEL-1:0]              sel_state_bad;
  poison_t      [    NUM_SEL-1:0]              sel_poison;
  logic         [      DEPTH-1:0]              sel_any;
  logic         [      DEPTH-1:0]              sel_drop;

  // payload read
  logic         [    NUM_SEL-1:0]              rd_valid_r;
  logic         [    NUM_SEL-1:0]              rd_state_bad_r;
  logic         [    NUM_SEL-1:0][  DEPTH-1:0] rd_grant_r;
  poison_t      [    NUM_SEL-1:0]              rd_poison_r;
  iq_fp_entry_t [    NUM_SEL-1:0]              rd_entry;
  logic         [    NUM_SEL-1:0]              rd_par_err;
  logic         [    NUM_SEL-1:0]              rd_killed;
  logic         [    NUM_SEL-1:0]              rd_poisoned;
  logic         [    NUM_SEL-1:0]              rd_pass;

  // issue packet
  logic         [    NUM_SEL-1:0]              pkt_valid_r;
  iss_pkt_t     [    NUM_SEL-1:0]              pkt_r;
  logic         [    NUM_SEL-1:0][  DEPTH-1:0] pkt_grant_r;
  poison_t      [    NUM_SEL-1:0]              pkt_poison_r;
  logic         [    NUM_SEL-1:0]              pkt_poisoned;
  logic         [    NUM_SEL-1:0]              cancel_r;

  // wakeup at issue plus one
  logic         [    NUM_SEL-1:0]              wake_valid_r;
  ptag_t        [    NUM_SEL-1:0]              wake_tag_r;
  poison_t      [    NUM_SEL-1:0]              wake_poison_r;
  tid_t         [    NUM_SEL-1:0]              wake_tid_r;
  seq_t         [    NUM_SEL-1:0]              wake_seq_r;

  // divide pipe
  logic                                        div_busy_r;
  logic                                        div_read_r;
  logic                                        div_pkt_r;
  logic                                        div_named_r;
  tid_t                                        div_tid_r;
  seq_t                                        div_seq_r;
  logic                                        div_start;
  logic                                        div_done;

  // error report
  logic         [    NUM_SEL-1:0][  IDX_W-1:0] rd_index;
  logic                                        err;
  logic         [        IDX_W:0]              err_index;

  // counts
  logic         [NUM_THREADS-1:0][  CNT_W-1:0] thread_cnt;
  tid_t         [      DEPTH-1:0]              tid_r;
  tid_t         [      DEPTH-1:0]              tid_nxt;
  logic         [      CNT_W-1:0]              free_cnt;
  logic         [      CNT_W-1:0]              free_entries;

  // lane steering and write images
  wb_iq_fp_write u_write (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_kill        (i_kill),
      .i_wr_valid    (i_wr_valid),
      .i_wr_uop      (i_wr_uop),
      .i_valid       (valid_r),
      .o_wr_lane     (wr_lane),
      .o_wr_any      (wr_any),
      .o_bank_entry  (bank_entry),
      .o_bank_ready  (bank_ready),
      .o_bank_poison (bank_poison),
      .o_free_cnt    (free_cnt),
      .o_free_entries(free_entries)
  );

  // payload rows, clock gated, each fed by its bank's write bus
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic         entry_clk;
    iq_fp_entry_t entry_q;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (wr_any[e]),
        .i_test_en(1'b0),
        .o_gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= bank_entry[e/BANK_DEPTH];
    end

    assign entry_r[e] = entry_q;
  end

  // kill, execute-at-head and readiness per entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      killed[e] = valid_r[e] && kill_hit(i_kill, entry_r[e].body.tid, entry_r[e].body.seq);
      head_ok[e] = !entry_r[e].at_head || head_hit_r[e];
      is_fdiv[e] = entry_r[e].body.cls == CL_FDIV;
      entry_poison[e] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        entry_poison[e] |= poison_r[e][s];
      end
      poisoned[e] = LOAD_SPEC_EN && |(entry_poison[e] & i_poison_kill);
    end
  end

  // execute-at-head match, registered
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      head_tid[e] = entry_r[e].body.tid;
      head_seq[e] = entry_r[e].body.seq;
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

  // a divide holds FP1 until its wakeup report, which frees the port in its own cycle
  assign port_en[0] = 1'b1;
  assign port_en[1] = !div_busy_r || i_wake[W_FDIV].valid;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      can_issue[e]  = valid_r[e] && !issued_r[e] && src_ok[e] && head_ok[e] && !i_iss_hold;
      request[0][e] = can_issue[e] && !is_fdiv[e];
      request[1][e] = can_issue[e];
    end
  end

  // FP0 selects first and FP1 takes the oldest of the rest, so the oldest ready entry always issues
  wb_iq_age #(
      .DEPTH  (DEPTH),
      .NUM_WR (RENAME_W),
      .NUM_SEL(NUM_SEL)
  ) u_age (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr_lane),
      .i_req    (request),
      .i_port_en(port_en),
      .o_grant  (grant)
  );

  // an entry whose source poison is broadcast in its select cycle is not issued
  always_comb begin
    sel_any  = '0;
    sel_drop = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      sel_live[p]  = grant[p] & ~killed & ~poisoned;
      sel_valid[p] = |sel_live[p];
      sel_any |= sel_live[p];
      sel_drop |= grant[p] & ~killed & poisoned;
      // valid, not issued and with every source ready, so its state parity must read 1
      sel_state_bad[p] = |(grant[p] & ~state_par_r);
    end
  end

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_sel
    poison_t poison_out;

    wb_iq_mux #(
        .DEPTH(DEPTH),
        .WIDTH(POISON_W)
    ) u_poison_mux (
        .i_sel (grant[p]),
        .i_data(entry_poison),
        .o_data(poison_out)
    );

    assign sel_poison[p] = LOAD_SPEC_EN ? poison_out & ~i_poison_clear : '0;
  end

  // payload read, the cycle after select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= sel_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_grant_r     <= sel_live;
    rd_poison_r    <= sel_poison;
    rd_state_bad_r <= sel_state_bad;
  end

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_rd
    logic par_bad;

    wb_iq_mux #(
        .DEPTH(DEPTH),
        .WIDTH($bits(iq_fp_entry_t))
    ) u_payload_mux (
        .i_sel (rd_grant_r[p]),
        .i_data(entry_r),
        .o_data(rd_entry[p])
    );

    wb_parity_chk #(
        .WIDTH(PAR_W)
    ) u_parity_chk (
        .i_data  ({rd_entry[p].body, rd_entry[p].at_head}),
        .i_parity(rd_entry[p].parity),
        .o_err   (par_bad)
    );

    // a bad word is reported and dropped even under a kill, since its tid and seq are suspect
    assign rd_par_err[p] = rd_valid_r[p] && (par_bad || rd_state_bad_r[p]);
    assign rd_killed[p] = kill_hit(i_kill, rd_entry[p].body.tid, rd_entry[p].body.seq);
    assign rd_poisoned[p] = LOAD_SPEC_EN && |(rd_poison_r[p] & i_poison_kill);
    // a packet read under an issue hold is dropped like a killed one
    assign rd_pass[p] = rd_valid_r[p] && !rd_par_err[p] && !rd_killed[p] && !rd_poisoned[p]
                        && !i_iss_hold;
  end

  assign o_iss_err = |rd_par_err;

  // payload parity report, registered with the packet
  always_comb begin
    for (int p = 0; p < NUM_SEL; p++) begin
      rd_index[p] = IDX_W'(onehot_index(ONEHOT_MAX'(rd_grant_r[p])));
    end
  end

  wb_iq_par_report #(
      .DEPTH  (DEPTH),
      .NUM_SEL(NUM_SEL)
  ) u_par_report (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_err  (rd_par_err),
      .i_index(rd_index),
      .o_err  (err),
      .o_index(err_index)
  );

  // issue packet register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_valid_r <= '0;
    end else begin
      pkt_valid_r <= rd_pass;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEL; p++) begin
      pkt_r[p] <= pkt_of(rd_entry[p].body);
      pkt_grant_r[p] <= rd_grant_r[p];
      pkt_poison_r[p] <= rd_poison_r[p] & ~i_poison_clear;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_SEL; p++) begin
      o_iss_valid[p]  = pkt_valid_r[p] && !kill_hit(i_kill, pkt_r[p].tid, pkt_r[p].seq);
      pkt_poisoned[p] = LOAD_SPEC_EN && o_iss_valid[p] && |(pkt_poison_r[p] & i_poison_kill);
    end
  end

  assign o_iss_pkt = pkt_r;

  // cancel of the packet issued last cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_r <= '0;
    end else begin
      cancel_r <= pkt_poisoned;
    end
  end

  assign o_iss_cancel = cancel_r;

  // fixed-latency wakeup one cycle after issue, so a dependent issues LAT_FMA cycles later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_SEL; p++) begin
        wake_valid_r[p] <= o_iss_valid[p] && pkt_r[p].dst_valid && (pkt_r[p].cls != CL_FDIV)
                           && !pkt_poisoned[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEL; p++) begin
      wake_tag_r[p] <= pkt_r[p].dst;
      wake_poison_r[p] <= pkt_poison_r[p] & ~i_poison_clear;
      wake_tid_r[p] <= pkt_r[p].tid;
      wake_seq_r[p] <= pkt_r[p].seq;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_SEL; p++) begin
      o_wake[p].valid = wake_valid_r[p] && !kill_hit(i_kill, wake_tid_r[p], wake_seq_r[p]);
      o_wake[p].tag = wake_tag_r[p];
      o_wake[p].poison = wake_poison_r[p];
    end
  end

  // divide pipe, busy from select until the wakeup report or until the divide is dropped
  assign div_start = |(sel_live[FDIV_SEL] & is_fdiv);

  always_comb begin
    div_done = i_wake[W_FDIV].valid;
    div_done |= div_read_r && !rd_pass[FDIV_SEL];
    div_done |= div_pkt_r && pkt_poisoned[FDIV_SEL];
    div_done |= div_named_r && kill_hit(i_kill, div_tid_r, div_seq_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_busy_r  <= 1'b0;
      div_read_r  <= 1'b0;
      div_pkt_r   <= 1'b0;
      div_named_r <= 1'b0;
    end else begin
      div_busy_r  <= div_start || (div_busy_r && !div_done);
      div_read_r  <= div_start;
      div_pkt_r   <= div_read_r && rd_pass[FDIV_SEL];
      div_named_r <= (div_read_r && rd_pass[FDIV_SEL]) || (div_named_r && !div_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (div_read_r) begin
      div_tid_r <= rd_entry[FDIV_SEL].body.tid;
      div_seq_r <= rd_entry[FDIV_SEL].body.seq;
    end
  end

  // wakeup matches, source 0 against every slot and sources 1 and 2 against the FP slots
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src_wake
    ptag_t   [DEPTH-1:0] tag;
    logic    [DEPTH-1:0] hit;
    // a killed slot wakes nothing here, so this output is always 0
    // verilator lint_off UNUSEDSIGNAL
    logic    [DEPTH-1:0] hit_killed;
    // verilator lint_on UNUSEDSIGNAL
    poison_t [DEPTH-1:0] woken;

    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        tag[e] = entry_r[e].body.src[s];
        src_hit[e][s] = hit[e];
        src_woken[e][s] = woken[e];
      end
    end

    wb_iq_wake #(
        .NUM_TAGS (DEPTH),
        .WAKE_EN  (src_wake_en(s)),
        .INT_ONLY (1'b0),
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

  // sources, poison, issue state and backoff
  if (LOAD_SPEC_EN) begin : g_spec
    logic        [DEPTH-1:0]              issued_q;
    logic        [DEPTH-1:0]              issued_set;
    logic        [DEPTH-1:0]              cancelled;
    poison_t     [DEPTH-1:0][NUM_SRC-1:0] poison_q;
    poison_t     [DEPTH-1:0][NUM_SRC-1:0] poison_nxt;
    poison_t     [DEPTH-1:0][NUM_SRC-1:0] poison_held;
    logic        [DEPTH-1:0][NUM_SRC-1:0] ready_held;
    cancel_cnt_t [DEPTH-1:0]              cancel_cnt_r;
    logic        [DEPTH-1:0]              backoff;

    // a backed-off entry takes a speculative wakeup but waits until its poison clears
    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        backoff[e] = cancel_cnt_r[e] >= BACKOFF_CNT;
        src_ok[e]  = 1'b1;
        for (int s = 0; s < NUM_SRC; s++) begin
          src_ok[e] &= ready_r[e][s] && (!backoff[e] || (poison_q[e][s] == '0));
        end
      end
    end

    // sources of the held entry, then the write of this cycle over them
    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          if (!entry_r[e].body.src_valid[s]) begin
            // an unused source field may hold any tag, so it must not pick up poison
            ready_held[e][s]  = 1'b1;
            poison_held[e][s] = '0;
          end else if (src_hit[e][s]) begin
            ready_held[e][s]  = 1'b1;
            poison_held[e][s] = src_woken[e][s];
          end else if (|(poison_q[e][s] & i_poison_kill)) begin
            ready_held[e][s]  = 1'b0;
            poison_held[e][s] = '0;
          end else begin
            ready_held[e][s]  = ready_r[e][s];
            poison_held[e][s] = poison_q[e][s] & ~i_poison_clear;
          end
          ready_nxt[e][s]  = wr_any[e] ? bank_ready[e/BANK_DEPTH][s] : ready_held[e][s];
          poison_nxt[e][s] = wr_any[e] ? bank_poison[e/BANK_DEPTH][s] : poison_held[e][s];
        end
      end
    end

    // a selected entry stays until its poison clears, and a cancel in any stage re-arms it
    always_comb begin
      cancelled = sel_drop;
      for (int p = 0; p < NUM_SEL; p++) begin
        cancelled |= rd_grant_r[p] & {DEPTH{rd_valid_r[p] && rd_poisoned[p]}};
        cancelled |= pkt_grant_r[p] & {DEPTH{pkt_poisoned[p]}};
      end
      for (int e = 0; e < DEPTH; e++) begin
        issued_set[e] = (issued_q[e] || sel_any[e]) && !cancelled[e];
        // a written entry is valid whatever done says, so done reads the held poison and the
        // write-cycle wakeup stays off the thread counts
        done[e] = issued_set[e] && (poison_held[e] == '0);
      end
    end

    always_ff @(posedge i_clk) begin
      poison_q <= poison_nxt;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        issued_q <= '0;
      end else begin
        issued_q <= issued_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cancel_cnt_r <= '0;
      end else begin
        for (int e = 0; e < DEPTH; e++) begin
          if (wr_any[e]) begin
            cancel_cnt_r[e] <= '0;
          end else if (cancelled[e] && !backoff[e]) begin
            cancel_cnt_r[e] <= cancel_cnt_r[e] + cancel_cnt_t'(1);
          end
        end
      end
    end

    assign issued_nxt = issued_set & valid_nxt & ~wr_any;
    assign issued_r   = issued_q;
    assign poison_r   = poison_q;
  end else begin : g_no_spec
    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        src_ok[e] = &ready_r[e];
        for (int s = 0; s < NUM_SRC; s++) begin
          if (wr_any[e]) begin
            ready_nxt[e][s] = bank_ready[e/BANK_DEPTH][s];
          end else begin
            ready_nxt[e][s] = ready_r[e][s] || !entry_r[e].body.src_valid[s] || src_hit[e][s];
          end
        end
      end
    end

    assign done = sel_any;
    assign issued_r = '0;
    assign issued_nxt = '0;
    assign poison_r = '0;

    logic unused;
    assign unused = ^{
      i_poison_kill, i_poison_clear, bank_poison, sel_drop, sel_poison, pkt_grant_r, src_woken
    };
  end

  always_ff @(posedge i_clk) begin
    ready_r <= ready_nxt;
  end

  // a word that failed parity is dropped with its entry, so it cannot issue again
  always_comb begin
    bad_free = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      bad_free |= rd_grant_r[p] & {DEPTH{rd_par_err[p]}};
    end
  end

  // entry valid
  assign valid_nxt = (valid_r & ~killed & ~done & ~bad_free) | wr_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  // State parity over the valid, ready and issued bits, inverted by every change so that a
  // flipped bit keeps failing until the entry is written again. The write is muxed in last,
  // because the bank's ready bits arrive late.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_par[b] = ^bank_ready[b];
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (wr_any[e]) begin
        state_par_nxt[e] = bank_par[e/BANK_DEPTH];
      end else begin
        state_par_nxt[e] = state_par_r[e] ^ (valid_r[e] ^ valid_nxt[e])
                           ^ (^(ready_r[e] ^ ready_nxt[e])) ^ (issued_r[e] ^ issued_nxt[e]);
      end
    end
  end

  // the ready bits have no reset, so reset takes their parity with valid and issued low
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < DEPTH; e++) begin
        state_par_r[e] <= ~^ready_nxt[e];
      end
    end else begin
      state_par_r <= state_par_nxt;
    end
  end

  // thread counts of the next cycle
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      tid_r[e]   = entry_r[e].body.tid;
      tid_nxt[e] = wr_any[e] ? bank_entry[e/BANK_DEPTH].body.tid : entry_r[e].body.tid;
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
    o_free_cnt = IQ_CNT_W'(free_cnt);
    o_free_entries = IQ_CNT_W'(free_entries);
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_thread_cnt[t] = IQ_CNT_W'(thread_cnt[t]);
    end
  end

  // payload parity report, index is {queue, port, entry}
  always_comb begin
    o_err = '0;
    o_err.src = ES_IQ_PAYLOAD;
    o_err.valid = err;
    o_err.index = {2'(Q_FP), err_index[IDX_W], 5'(err_index[IDX_W-1:0])};
  end

`ifndef SYNTHESIS
  a_ports_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[0] & grant[1]) == '0)
  else $error("both FP ports selected one entry");

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_sel_chk
    a_sel_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (grant[p] & ~(valid_r & src_ok & ~issued_r)) == '0)
    else $error("FP port %0d selected an entry that is not ready", p);

    a_sel_at_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[p] & ~head_ok) == '0)
    else $error("FP port %0d selected an execute-at-head entry away from the head", p);

    // nothing issues on a cancelled source: the entry's own poison is checked at issue
    if (LOAD_SPEC_EN) begin : g_cancel_chk
      poison_t held;

      always_comb begin
        held = '0;
        for (int e = 0; e < DEPTH; e++) begin
          held |= (pkt_grant_r[p][e] && valid_r[e]) ? entry_poison[e] : '0;
        end
        held |= pkt_poison_r[p];
      end

      a_no_issue_on_cancelled :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_iss_valid[p] && |(held & i_poison_kill)) |=> o_iss_cancel[p])
      else $error("FP port %0d issued on a cancelled source without a cancel", p);
    end

    a_cancel_after_issue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iss_cancel[p] |-> $past(
        o_iss_valid[p]
    ))
    else $error("FP port %0d cancels a cycle without a packet", p);
  end

  // issue hold
  a_hold_selects_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_iss_hold |-> (grant == '0))
  else $error("FP queue selected under an issue hold");

  a_hold_drops_packets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_iss_hold |=> (pkt_valid_r == '0))
  else $error("FP issue packet loaded under an issue hold");

  a_iss_err_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iss_err == (|rd_par_err))
  else $error("FP issue error not in the cycle of its check");

  a_fdiv_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_iss_valid[0] |-> (o_iss_pkt[0].cls != CL_FDIV))
  else $error("divide issued on FP0");

  a_fdiv_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (div_busy_r && !i_wake[W_FDIV].valid) |-> !sel_valid[FDIV_SEL])
  else $error("FP1 selected while a divide holds it");

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_cnt <= free_entries) && (int'(free_entries) <= $countones(
      ~valid_r
  )))
  else $error("FP free count above the free entries");

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_any & valid_r) == '0)
  else $error("FP write into a valid entry");

  // the contract gives a load's poison bit its report no later than its first dependent's issue
  if (LOAD_SPEC_EN) begin : g_late_chk
    logic [DEPTH-1:0] in_pipe;

    always_comb begin
      in_pipe = '0;
      for (int p = 0; p < NUM_SEL; p++) begin
        in_pipe |= rd_grant_r[p] | pkt_grant_r[p];
      end
    end

    a_no_late_poison :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r & issued_r & poisoned & ~in_pipe) == '0)
    else $error("poison broadcast for an FP entry already past its issue cycle");
  end
`endif

endmodule
