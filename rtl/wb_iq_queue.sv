module wb_iq_queue
  import wb_pkg::*;
#(
    parameter  int                  DEPTH    = IQ_INT_DEPTH,
    parameter  int                  NUM_WR   = RENAME_W,
    localparam int                  NUM_CLS  = 2 ** $bits(uop_class_e),
    parameter  logic [NUM_WAKE-1:0] WAKE_EN  = '1,
    parameter  logic [ NUM_CLS-1:0] FAST_CLS = '0,
    parameter  bit                  PC_EN    = 1'b1,
    localparam int                  NUM_SEL  = 2,
    localparam int                  IDX_W    = $clog2(DEPTH),
    localparam int                  CNT_W    = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // writes from D2
    input  logic    [     NUM_WR-1:0]            i_wr_valid,
    input  iq_uop_t [     NUM_WR-1:0]            i_wr_uop,
    output logic    [      CNT_W-1:0]            o_free_cnt,
    output logic    [      CNT_W-1:0]            o_free_entries,
    output logic    [NUM_THREADS-1:0][CNT_W-1:0] o_thread_cnt,

    // wakeup
    input wake_t   [NUM_WAKE-1:0] i_wake,
    input poison_t                i_poison_kill,
    input poison_t                i_poison_clear,

    // execute-at-head gating
    input seq_t [NUM_THREADS-1:0] i_head_seq,
    input logic [NUM_THREADS-1:0] i_window_empty,

    // port controls, port 0 selects first
    input logic [NUM_SEL-1:0][NUM_CLS-1:0] i_cls_en,
    input logic [NUM_SEL-1:0]              i_port_en,

    // select cycle
    output logic       [NUM_SEL-1:0] o_sel_valid,
    output logic       [NUM_SEL-1:0] o_sel_cancel,
    output uop_class_e [NUM_SEL-1:0] o_sel_cls,
    output tid_t       [NUM_SEL-1:0] o_sel_tid,
    output seq_t       [NUM_SEL-1:0] o_sel_seq,
    output wake_t      [NUM_SEL-1:0] o_sel_wake,

    // payload read cycle
    output logic [NUM_SEL-1:0] o_rd_drop,

    // issue packet cycle
    output logic     [NUM_SEL-1:0] o_iss_valid,
    output iss_pkt_t [NUM_SEL-1:0] o_iss_pkt,
    output poison_t  [NUM_SEL-1:0] o_iss_poison,
    output logic     [NUM_SEL-1:0] o_iss_cancel,
    output logic                   o_err,
    output logic     [    IDX_W:0] o_err_index
);

  localparam int NUM_BANKS = IQ_INT_BANKS;
  localparam int SRCS = INT_SRC_MAX;

  // fields the select cycle needs, kept with the entry
  typedef struct packed {
    tid_t             tid;
    seq_t             seq;
    uop_class_e       cls;
    ptag_t [SRCS-1:0] src;
    ptag_t            dst;
    logic             fast;
    logic             at_head;
  } sched_t;

  // fields read the cycle after select
  typedef struct packed {
    rob_idx_t          rob;
    logic [CTRL_W-1:0] ctrl;
    logic [IMM_W-1:0]  imm;
    vaddr_t            pc;
    logic [SRCS-1:0]   src_valid;
    logic              dst_valid;
    logic              parity;
  } payload_t;

  typedef struct packed {
    sched_t sched;
    payload_t payload;
    logic [SRCS-1:0] ready;
    poison_t [SRCS-1:0] poison;
  } lane_t;

  typedef struct packed {
    tid_t       tid;
    seq_t       seq;
    uop_class_e cls;
  } sel_info_t;

  typedef struct packed {
    ptag_t   dst;
    poison_t poison;
  } sel_wake_t;

  typedef struct packed {
    ptag_t [SRCS-1:0] src;
    logic             fast;
    logic             at_head;
  } sched_rest_t;

  localparam int PAR_W = $bits(iss_pkt_t) + 2;


  // at_head, fast and parity are not packet fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic iss_pkt_t pkt_of(sched_t sched, payload_t payload);
    iss_pkt_t pkt;
    pkt           = '0;
    pkt.tid       = sched.tid;
    pkt.rob       = payload.rob;
    pkt.seq       = sched.seq;
    pkt.cls       = sched.cls;
    pkt.part      = PART_WHOLE;
    pkt.ctrl      = payload.ctrl;
    pkt.imm       = payload.imm;
    pkt.pc        = payload.pc;
    pkt.dst_valid = payload.dst_valid;
    pkt.dst       = sched.dst;
    for (int s = 0; s < SRCS; s++) begin
      pkt.src_valid[s] = payload.src_valid[s];
      pkt.src[s]       = sched.src[s];
    end
    return pkt;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [IDX_W-1:0] index_of(logic [DEPTH-1:0] onehot);
    logic [IDX_W-1:0] idx;
    idx = '0;
    for (int e = 0; e < DEPTH; e++) begin
      idx |= onehot[e] ? IDX_W'(e) : '0;
    end
    return idx;
  endfunction

  // entry state
  logic      [    DEPTH-1:0]            valid_r;
  logic      [    DEPTH-1:0]            valid_nxt;
  sched_t    [    DEPTH-1:0]            sched_r;
  payload_t  [    DEPTH-1:0]            payload_r;
  logic      [    DEPTH-1:0][ SRCS-1:0] ready_r;
  logic      [    DEPTH-1:0][ SRCS-1:0] ready_nxt;
  poison_t   [    DEPTH-1:0][ SRCS-1:0] poison_r;
  poison_t   [    DEPTH-1:0]            entry_poison;
  logic      [    DEPTH-1:0]            head_hit_r;
  logic      [    DEPTH-1:0]            head_hit_nxt;
  logic      [    DEPTH-1:0]            killed;
  logic      [    DEPTH-1:0]            at_head;
  logic      [    DEPTH-1:0]            leave;
  logic      [    DEPTH-1:0]            held_r;
  logic      [    DEPTH-1:0]            backoff;

  // select state
  logic      [  NUM_SEL-1:0][DEPTH-1:0] request;
  logic      [  NUM_SEL-1:0][DEPTH-1:0] grant;
  logic      [    DEPTH-1:0]            src_ok;
  logic      [    DEPTH-1:0]            can_issue;
  poison_t   [  NUM_SEL-1:0]            sel_poison;
  logic      [  NUM_SEL-1:0]            sel_live;
  logic      [  NUM_SEL-1:0]            sel_hit;
  logic      [  NUM_SEL-1:0]            sel_dirty;

  // write state
  logic      [   NUM_WR-1:0][DEPTH-1:0] wr_sel;
  logic      [   NUM_WR-1:0]            wr_en;
  logic      [    DEPTH-1:0]            wr_any;
  lane_t     [   NUM_WR-1:0]            lane;
  lane_t     [NUM_BANKS-1:0]            bank_data;

  // payload read and packet stages
  logic      [  NUM_SEL-1:0]            rd_valid_r;
  logic      [  NUM_SEL-1:0]            rd_held_r;
  logic      [  NUM_SEL-1:0][DEPTH-1:0] rd_grant_r;
  logic      [  NUM_SEL-1:0][IDX_W-1:0] rd_index_r;
  poison_t   [  NUM_SEL-1:0]            rd_poison_r;
  sched_t    [  NUM_SEL-1:0]            rd_sched;
  sel_info_t [  NUM_SEL-1:0]            sel_info;
  sel_info_t [  NUM_SEL-1:0]            rd_info_r;
  ptag_t     [  NUM_SEL-1:0]            rd_dst_r;
  payload_t  [  NUM_SEL-1:0]            rd_payload;
  logic      [  NUM_SEL-1:0]            rd_par_err;
  logic      [  NUM_SEL-1:0]            rd_killed;
  logic      [  NUM_SEL-1:0]            rd_hit;
  logic      [  NUM_SEL-1:0]            rd_dirty;
  logic      [  NUM_SEL-1:0]            pkt_valid_r;
  logic      [  NUM_SEL-1:0]            pkt_held_r;
  logic      [  NUM_SEL-1:0][DEPTH-1:0] pkt_grant_r;
  iss_pkt_t  [  NUM_SEL-1:0]            pkt_r;
  poison_t   [  NUM_SEL-1:0]            pkt_poison_r;
  logic      [  NUM_SEL-1:0]            pkt_hit;
  logic      [  NUM_SEL-1:0]            cancel_r;

  // counts
  tid_t      [    DEPTH-1:0]            tid_r;
  tid_t      [    DEPTH-1:0]            tid_nxt;

  // kill, sources and execute-at-head per entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      killed[e] = valid_r[e] && kill_hit(i_kill, sched_r[e].tid, sched_r[e].seq);
      src_ok[e] = &ready_r[e];
      at_head[e] = sched_r[e].at_head;
      entry_poison[e] = '0;
      for (int s = 0; s < SRCS; s++) begin
        entry_poison[e] |= poison_r[e][s];
      end
      can_issue[e] = valid_r[e] && !held_r[e] && src_ok[e]
                     && (!sched_r[e].at_head || head_hit_r[e])
                     && !(backoff[e] && (entry_poison[e] != '0));
    end
  end

  // at-head match a cycle ahead, so the head sequence number stays out of the select
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      head_hit_nxt[e] = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        head_hit_nxt[e] |= !wr_any[e] && (sched_r[e].tid == tid_t'(t)) && i_window_empty[t]
                           && (sched_r[e].seq == i_head_seq[t]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_hit_r <= '0;
    end else begin
      head_hit_r <= head_hit_nxt;
    end
  end

  // requests by port class
  always_comb begin
    for (int p = 0; p < NUM_SEL; p++) begin
      for (int e = 0; e < DEPTH; e++) begin
        request[p][e] = can_issue[e] && i_cls_en[p][sched_r[e].cls];
      end
    end
  end

  // wakeup matches of the written lanes and of the held entries
  ptag_t   [  NUM_WR*SRCS-1:0] lane_tag;
  logic    [  NUM_WR*SRCS-1:0] lane_hit;
  logic    [  NUM_WR*SRCS-1:0] lane_killed;
  poison_t [  NUM_WR*SRCS-1:0] lane_poison;
  ptag_t   [   DEPTH*SRCS-1:0] entry_tag;
  logic    [   DEPTH*SRCS-1:0] entry_hit;
  logic    [   DEPTH*SRCS-1:0] entry_killed;
  // read only by the poison flops, which a build without load-hit speculation leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  poison_t [   DEPTH*SRCS-1:0] entry_poison_woken;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = 0; s < SRCS; s++) begin
      for (int l = 0; l < NUM_WR; l++) begin
        lane_tag[l*SRCS+s] = i_wr_uop[l].src[s];
      end
      for (int e = 0; e < DEPTH; e++) begin
        entry_tag[e*SRCS+s] = sched_r[e].src[s];
      end
    end
  end

  wb_iq_wake #(
      .NUM_TAGS(NUM_WR * SRCS),
      .WAKE_EN (WAKE_EN),
      .INT_ONLY(1'b1)
  ) u_lane_wake (
      .i_wake        (i_wake),
      .i_poison_kill (i_poison_kill),
      .i_poison_clear(i_poison_clear),
      .i_tag         (lane_tag),
      .o_hit         (lane_hit),
      .o_killed      (lane_killed),
      .o_poison      (lane_poison)
  );

  wb_iq_wake #(
      .NUM_TAGS(DEPTH * SRCS),
      .WAKE_EN (WAKE_EN),
      .INT_ONLY(1'b1)
  ) u_entry_wake (
      .i_wake        (i_wake),
      .i_poison_kill (i_poison_kill),
      .i_poison_clear(i_poison_clear),
      .i_tag         (entry_tag),
      .o_hit         (entry_hit),
      .o_killed      (entry_killed),
      .o_poison      (entry_poison_woken)
  );

  // lane images, with this cycle's wakeups applied
  for (genvar l = 0; l < NUM_WR; l++) begin : g_lane
    logic parity;

    always_comb begin
      lane[l].sched.tid = i_wr_uop[l].tid;
      lane[l].sched.seq = i_wr_uop[l].seq;
      lane[l].sched.cls = i_wr_uop[l].cls;
      lane[l].sched.dst = i_wr_uop[l].dst;
      lane[l].sched.fast = i_wr_uop[l].dst_valid && FAST_CLS[i_wr_uop[l].cls];
      lane[l].sched.at_head = i_wr_uop[l].at_head;
      lane[l].payload.rob = i_wr_uop[l].rob;
      lane[l].payload.ctrl = i_wr_uop[l].ctrl;
      lane[l].payload.imm = i_wr_uop[l].imm;
      lane[l].payload.pc = PC_EN ? i_wr_uop[l].pc : '0;
      lane[l].payload.dst_valid = i_wr_uop[l].dst_valid;
      lane[l].payload.parity = parity;

      for (int s = 0; s < SRCS; s++) begin
        lane[l].sched.src[s] = i_wr_uop[l].src[s];
        lane[l].payload.src_valid[s] = i_wr_uop[l].src_valid[s];
        if (!i_wr_uop[l].src_valid[s]) begin
          lane[l].ready[s]  = 1'b1;
          lane[l].poison[s] = '0;
        end else if (lane_hit[l*SRCS+s]) begin
          lane[l].ready[s]  = !lane_killed[l*SRCS+s];
          lane[l].poison[s] = lane[l].ready[s] ? lane_poison[l*SRCS+s] : '0;
        end else begin
          lane[l].ready[s]  = i_wr_uop[l].src_ready[s]
                              && !(LOAD_SPEC_EN && |(i_wr_uop[l].src_poison[s] & i_poison_kill));
          lane[l].poison[s] = (LOAD_SPEC_EN && lane[l].ready[s])
                              ? i_wr_uop[l].src_poison[s] & ~i_poison_clear : '0;
        end
      end
    end

    wb_parity #(
        .WIDTH(PAR_W)
    ) u_parity (
        .i_data({
          pkt_of(lane[l].sched, lane[l].payload), lane[l].sched.at_head, lane[l].sched.fast
        }),
        .o_parity(parity)
    );

    assign wr_en[l] = i_wr_valid[l] && !kill_hit(i_kill, i_wr_uop[l].tid, i_wr_uop[l].seq);
  end

  // lane to bank steering and free entry picks
  wb_iq_bank_write #(
      .DEPTH     (DEPTH),
      .NUM_WR    (NUM_WR),
      .NUM_BANKS (NUM_BANKS),
      .WIDTH     ($bits(lane_t)),
      .INTERLEAVE(1'b0)
  ) u_bank_write (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (i_wr_valid),
      .i_wr_en    (wr_en),
      .i_wr_data  (lane),
      .i_valid    (valid_r),
      .i_valid_nxt(valid_nxt),
      .o_wr_lane  (wr_sel),
      .o_wr_any   (wr_any),
      .o_bank_data(bank_data),
      .o_room     (o_free_cnt),
      .o_free     (o_free_entries)
  );

  // entry rows, clock gated and written from their bank only
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    localparam int BANK = e / (DEPTH / NUM_BANKS);

    logic     entry_clk;
    sched_t   sched_q;
    payload_t payload_q;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (wr_any[e]),
        .i_test_en(1'b0),
        .o_gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      sched_q   <= bank_data[BANK].sched;
      payload_q <= bank_data[BANK].payload;
    end

    assign sched_r[e]   = sched_q;
    assign payload_r[e] = payload_q;

    // ready bits, every source every cycle
    always_comb begin
      for (int s = 0; s < SRCS; s++) begin
        if (wr_any[e]) begin
          ready_nxt[e][s] = bank_data[BANK].ready[s];
        end else if (!payload_r[e].src_valid[s]) begin
          ready_nxt[e][s] = 1'b1;
        end else if (entry_hit[e*SRCS+s]) begin
          ready_nxt[e][s] = !entry_killed[e*SRCS+s];
        end else begin
          ready_nxt[e][s] = ready_r[e][s] && !(|(poison_r[e][s] & i_poison_kill));
        end
      end
    end

    if (LOAD_SPEC_EN) begin : g_poison
      poison_t [SRCS-1:0] poison_q;
      logic    [     1:0] cancel_cnt_r;
      logic               cancel;
      logic               held_set;
      logic               held_end;

      always_ff @(posedge i_clk) begin
        for (int s = 0; s < SRCS; s++) begin
          if (wr_any[e]) begin
            poison_q[s] <= bank_data[BANK].poison[s];
          end else if (!ready_nxt[e][s] || !payload_r[e].src_valid[s]) begin
            poison_q[s] <= '0;
          end else if (entry_hit[e*SRCS+s]) begin
            poison_q[s] <= entry_poison_woken[e*SRCS+s];
          end else begin
            poison_q[s] <= poison_q[s] & ~i_poison_clear;
          end
        end
      end

      assign poison_r[e] = poison_q;

      // a selected micro-op with poison stays held until it issues clean or is cancelled
      always_comb begin
        held_set = 1'b0;
        held_end = 1'b0;
        cancel   = 1'b0;
        for (int p = 0; p < NUM_SEL; p++) begin
          held_set |= grant[p][e] && sel_live[p] && !sel_hit[p] && sel_dirty[p];
          cancel |= grant[p][e] && sel_live[p] && sel_hit[p];
          held_end |= rd_grant_r[p][e] && rd_valid_r[p] && rd_held_r[p]
                      && (rd_hit[p] || !rd_dirty[p] || rd_par_err[p] || rd_killed[p]);
          held_end |= pkt_grant_r[p][e] && pkt_valid_r[p] && pkt_held_r[p];
          cancel |= rd_grant_r[p][e] && rd_valid_r[p] && rd_held_r[p] && rd_hit[p];
          cancel |= pkt_grant_r[p][e] && pkt_valid_r[p] && pkt_held_r[p] && pkt_hit[p];
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          held_r[e] <= 1'b0;
          cancel_cnt_r <= '0;
        end else begin
          if (wr_any[e]) begin
            held_r[e] <= 1'b0;
            cancel_cnt_r <= '0;
          end else begin
            held_r[e] <= held_set || (held_r[e] && !held_end);
            if (cancel && (cancel_cnt_r != 2'd2)) begin
              cancel_cnt_r <= cancel_cnt_r + 2'd1;
            end
          end
        end
      end

      // twice cancelled, the entry waits for its sources to be clean
      assign backoff[e] = cancel_cnt_r[1];
    end else begin : g_no_poison
      assign poison_r[e] = '0;
      assign held_r[e]   = 1'b0;
      assign backoff[e]  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    ready_r <= ready_nxt;
  end

  // select
  wb_iq_age #(
      .DEPTH  (DEPTH),
      .NUM_WR (NUM_WR),
      .NUM_SEL(NUM_SEL)
  ) u_age (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr_sel),
      .i_req    (request),
      .i_port_en(i_port_en),
      .o_grant  (grant)
  );

  // select-cycle outputs
  for (genvar p = 0; p < NUM_SEL; p++) begin : g_sel
    sel_info_t [DEPTH-1:0] info;
    sel_wake_t [DEPTH-1:0] tags;
    sel_info_t             info_out;
    sel_wake_t             tag_out;

    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        info[e].tid = sched_r[e].tid;
        info[e].seq = sched_r[e].seq;
        info[e].cls = sched_r[e].cls;
        tags[e].dst = sched_r[e].dst;
        tags[e].poison = entry_poison[e];
      end
    end

    wb_iq_mux #(
        .DEPTH(DEPTH),
        .WIDTH($bits(sel_info_t))
    ) u_info_mux (
        .i_sel (grant[p]),
        .i_data(info),
        .o_data(info_out)
    );

    wb_iq_mux #(
        .DEPTH(DEPTH),
        .WIDTH($bits(sel_wake_t))
    ) u_tag_mux (
        .i_sel (grant[p]),
        .i_data(tags),
        .o_data(tag_out)
    );

    always_comb begin
      logic fast_hit;
      fast_hit = 1'b0;
      for (int e = 0; e < DEPTH; e++) begin
        fast_hit |= grant[p][e] && !killed[e] && sched_r[e].fast;
      end
      sel_live[p] = |(grant[p] & ~killed);
      sel_poison[p] = tag_out.poison;
      sel_hit[p] = |(tag_out.poison & i_poison_kill);
      sel_dirty[p] = |(tag_out.poison & ~i_poison_clear);
      o_sel_valid[p] = sel_live[p];
      o_sel_cancel[p] = sel_live[p] && sel_hit[p];
      sel_info[p] = info_out;
      o_sel_cls[p] = info_out.cls;
      o_sel_tid[p] = info_out.tid;
      o_sel_seq[p] = info_out.seq;
      o_sel_wake[p].valid = fast_hit;
      o_sel_wake[p].tag = tag_out.dst;
      o_sel_wake[p].poison = tag_out.poison;
    end
  end

  // entries leave at select when clean, else when their held micro-op issues clean
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      leave[e] = 1'b0;
      for (int p = 0; p < NUM_SEL; p++) begin
        leave[e] |= grant[p][e] && !sel_hit[p] && !sel_dirty[p];
        leave[e] |= rd_grant_r[p][e] && rd_valid_r[p] && rd_held_r[p] && !rd_hit[p]
                    && (!rd_dirty[p] || rd_par_err[p]);
        leave[e] |= pkt_grant_r[p][e] && pkt_valid_r[p] && pkt_held_r[p] && !pkt_hit[p];
      end
    end
    valid_nxt = (valid_r & ~leave & ~killed) | wr_any;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  // thread counts of the next cycle
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      tid_r[e]   = sched_r[e].tid;
      tid_nxt[e] = wr_any[e] ? bank_data[e/(DEPTH/NUM_BANKS)].sched.tid : sched_r[e].tid;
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
      .o_thread_cnt(o_thread_cnt)
  );

  // payload read, the cycle after select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
      rd_held_r  <= '0;
    end else begin
      rd_valid_r <= sel_live & ~sel_hit;
      rd_held_r  <= sel_live & ~sel_hit & sel_dirty;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEL; p++) begin
      rd_grant_r[p]  <= grant[p];
      rd_index_r[p]  <= index_of(grant[p]);
      rd_poison_r[p] <= sel_poison[p] & ~i_poison_clear;
      rd_info_r[p]   <= sel_info[p];
      rd_dst_r[p]    <= o_sel_wake[p].tag;
    end
  end

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_rd
    logic        par_bad;

    sched_rest_t rest_out;

    // thread, number, class and destination were read in the select cycle
    always_comb begin
      rest_out.src = sched_r[rd_index_r[p]].src;
      rest_out.fast = sched_r[rd_index_r[p]].fast;
      rest_out.at_head = sched_r[rd_index_r[p]].at_head;
      rd_payload[p] = payload_r[rd_index_r[p]];
    end

    always_comb begin
      rd_sched[p].tid = rd_info_r[p].tid;
      rd_sched[p].seq = rd_info_r[p].seq;
      rd_sched[p].cls = rd_info_r[p].cls;
      rd_sched[p].dst = rd_dst_r[p];
      rd_sched[p].src = rest_out.src;
      rd_sched[p].fast = rest_out.fast;
      rd_sched[p].at_head = rest_out.at_head;
    end

    // at_head and fast are covered too, since a flip of either changes when the entry issues or wakes
    wb_parity_chk #(
        .WIDTH(PAR_W)
    ) u_parity_chk (
        .i_data({pkt_of(rd_sched[p], rd_payload[p]), rd_sched[p].at_head, rd_sched[p].fast}),
        .i_parity(rd_payload[p].parity),
        .o_err(par_bad)
    );

    // a bad word is reported even when a kill covers it, since its tid and seq are suspect
    assign rd_par_err[p] = rd_valid_r[p] && par_bad;
    assign rd_killed[p]  = kill_hit(i_kill, rd_sched[p].tid, rd_sched[p].seq);
    assign rd_hit[p]     = |(rd_poison_r[p] & i_poison_kill);
    assign rd_dirty[p]   = |(rd_poison_r[p] & ~i_poison_clear);
  end

  assign o_rd_drop = rd_valid_r & (rd_par_err | rd_hit);

  // payload parity report
  wb_iq_par_report #(
      .DEPTH  (DEPTH),
      .NUM_SEL(NUM_SEL)
  ) u_par_report (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_err  (rd_par_err),
      .i_index(rd_index_r),
      .o_err  (o_err),
      .o_index(o_err_index)
  );

  // issue packet register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_valid_r <= '0;
      pkt_held_r <= '0;
      cancel_r <= '0;
    end else begin
      pkt_valid_r <= rd_valid_r & ~rd_par_err & ~rd_killed & ~rd_hit;
      pkt_held_r <= rd_valid_r & ~rd_par_err & ~rd_killed & ~rd_hit & rd_held_r & rd_dirty;
      cancel_r <= o_iss_valid & pkt_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEL; p++) begin
      pkt_r[p] <= pkt_of(rd_sched[p], rd_payload[p]);
      pkt_grant_r[p] <= rd_grant_r[p];
      pkt_poison_r[p] <= rd_poison_r[p] & ~i_poison_clear;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_SEL; p++) begin
      o_iss_valid[p] = i_rst_n && pkt_valid_r[p] && !kill_hit(i_kill, pkt_r[p].tid, pkt_r[p].seq);
      pkt_hit[p] = |(pkt_poison_r[p] & i_poison_kill);
    end
  end

  assign o_iss_pkt = pkt_r;
  assign o_iss_poison = pkt_poison_r;
  assign o_iss_cancel = i_rst_n ? cancel_r : '0;

`ifndef SYNTHESIS
  logic [NUM_WR-1:0] src_extra;

  always_comb begin
    for (int l = 0; l < NUM_WR; l++) begin
      src_extra[l] = |(i_wr_uop[l].src_valid >> SRCS);
    end
  end

  a_ports_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[0] & grant[1]) == '0)
  else $error("both ports selected one entry");

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_sel_chk
    a_sel_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[p] & ~(valid_r & src_ok)) == '0)
    else $error("port %0d selected an entry with a source not ready", p);

    a_sel_at_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (grant[p] & at_head & ~head_hit_r) == '0)
    else $error("port %0d selected an execute-at-head entry away from the head", p);

    a_no_issue_on_cancelled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_iss_valid[p] && |(o_iss_poison[p] & i_poison_kill)) |=> o_iss_cancel[p])
    else $error("port %0d issued on a cancelled source without a cancel", p);

    a_issue_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_iss_valid[p] && !pkt_hit[p]) |-> ((pkt_poison_r[p] & ~i_poison_clear) == '0))
    else $error("port %0d issued with poison that no report resolves", p);
  end

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_free_cnt) <= $countones(~valid_r))
  else $error("free count above the free entries");

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_any & valid_r) == '0)
  else $error("write into a valid entry");

  a_write_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(wr_any) == $countones(wr_en))
  else $error("a lane found no free entry");

  a_no_src2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_valid & src_extra) == '0)
  else $error("integer micro-op with a third source");
`endif

endmodule
