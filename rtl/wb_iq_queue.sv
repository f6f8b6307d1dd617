module wb_iq_queue
  import wb_pkg::*;
#(
    parameter  int                               DEPTH    = IQ_INT_DEPTH,
    parameter  int                               NUM_WR   = RENAME_W,
    localparam int                               NUM_CLS  = 2 ** $bits(uop_class_e),
    parameter  logic [NUM_WAKE-1:0]              WAKE_EN  = '1,
    localparam int                               NUM_SEL  = 2,
    parameter  logic [ NUM_SEL-1:0][NUM_CLS-1:0] PORT_CLS = '1,
    parameter  logic [ NUM_SEL-1:0]              PC_EN    = '1,
    parameter  logic [ NUM_SEL-1:0]              PC_READ  = '1,
    localparam int                               IDX_W    = $clog2(DEPTH),
    localparam int                               CNT_W    = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // writes from D2, lane images shared by the queues
    input  logic         [     NUM_WR-1:0]            i_wr_valid,
    input  iq_int_lane_t [     NUM_WR-1:0]            i_wr_lane,
    input  logic         [     NUM_WR-1:0]            i_wr_killed,
    output logic         [      CNT_W-1:0]            o_free_cnt,
    output logic         [      CNT_W-1:0]            o_free_entries,
    output logic         [NUM_THREADS-1:0][CNT_W-1:0] o_thread_cnt,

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

    // no select and no packet load while an issue-time error is recovered
    input logic i_iss_hold,

    // select cycle
    output logic       [NUM_SEL-1:0] o_sel_valid,
    output logic       [NUM_SEL-1:0] o_sel_cancel,
    output uop_class_e [NUM_SEL-1:0] o_sel_cls,
    output tid_t       [NUM_SEL-1:0] o_sel_tid,
    output seq_t       [NUM_SEL-1:0] o_sel_seq,
    output rob_idx_t   [NUM_SEL-1:0] o_sel_rob,
    output wake_t      [NUM_SEL-1:0] o_sel_wake,

    // payload read cycle
    input  vaddr_t [NUM_SEL-1:0] i_rd_pc,
    output logic   [NUM_SEL-1:0] o_rd_drop,

    // issue packet cycle
    output logic     [NUM_SEL-1:0] o_iss_valid,
    output iss_pkt_t [NUM_SEL-1:0] o_iss_pkt,
    output poison_t  [NUM_SEL-1:0] o_iss_poison,
    output logic     [NUM_SEL-1:0] o_iss_cancel,
    output logic                   o_iss_err,
    output logic                   o_err,
    output logic     [    IDX_W:0] o_err_index
);

  localparam int NUM_BANKS = IQ_INT_BANKS;
  localparam int BANK_DEPTH = DEPTH / NUM_BANKS;
  localparam int WR_W = (NUM_WR > 1) ? $clog2(NUM_WR) : 1;
  localparam int SRCS = INT_SRC_MAX;

  // The payload goes to register-file macros although each holds only a few rows, because a
  // macro replaces the row flops, the row gates, both read multiplexers and the bank steering
  // of the payload.
  localparam int PAYLOAD_MACRO_BITS = 0;

  // what the entry rows take from the bank steering
  typedef struct packed {
    iq_int_sched_t      sched;
    logic [SRCS-1:0]    ready;
    logic               state_par;
    poison_t [SRCS-1:0] poison;
  } entry_image_t;

  // lane whose payload RAM holds the entry, with a parity bit of its own
  typedef struct packed {
    logic [WR_W-1:0] lane;
    logic            parity;
  } lane_tag_t;

  typedef struct packed {
    tid_t       tid;
    seq_t       seq;
    uop_class_e cls;
    rob_idx_t   rob;
    logic       state_par;
  } sel_info_t;

  typedef struct packed {
    ptag_t   dst;
    poison_t poison;
  } sel_wake_t;

  ptag_t           [  NUM_SEL-1:0]             sel_dst;

  // entry state
  logic            [    DEPTH-1:0]             valid_r;
  logic            [    DEPTH-1:0]             valid_nxt;
  logic            [    DEPTH-1:0]             valid_keep;
  iq_int_sched_t   [    DEPTH-1:0]             sched_r;
  logic            [    DEPTH-1:0][  SRCS-1:0] ready_r;
  logic            [    DEPTH-1:0][  SRCS-1:0] ready_nxt;
  logic            [    DEPTH-1:0][  SRCS-1:0] ready_keep;
  logic            [    DEPTH-1:0]             state_par_r;
  logic            [    DEPTH-1:0]             state_par_nxt;
  poison_t         [    DEPTH-1:0][  SRCS-1:0] poison_r;
  poison_t         [    DEPTH-1:0]             entry_poison;
  logic            [    DEPTH-1:0]             head_hit_r;
  logic            [    DEPTH-1:0]             head_hit_nxt;
  logic            [    DEPTH-1:0]             killed;
  logic            [    DEPTH-1:0]             at_head;
  logic            [    DEPTH-1:0]             pc_used;
  logic            [    DEPTH-1:0]             leave;
  logic            [    DEPTH-1:0]             held_r;
  logic            [    DEPTH-1:0]             backoff;

  // select state
  logic            [  NUM_SEL-1:0][ DEPTH-1:0] request;
  logic            [  NUM_SEL-1:0][ DEPTH-1:0] grant;
  logic            [    DEPTH-1:0]             src_ok;
  logic            [    DEPTH-1:0]             can_issue;
  poison_t         [  NUM_SEL-1:0]             sel_poison;
  logic            [  NUM_SEL-1:0]             sel_live;
  logic            [  NUM_SEL-1:0]             sel_hit;
  logic            [  NUM_SEL-1:0]             sel_dirty;
  logic            [  NUM_SEL-1:0]             port_en;
  logic            [  NUM_SEL-1:0]             sel_state_par;

  // write state
  logic            [   NUM_WR-1:0]             wr_en;
  logic            [   NUM_WR-1:0][ DEPTH-1:0] wr_sel;
  logic            [    DEPTH-1:0]             wr_any;
  entry_image_t    [   NUM_WR-1:0]             wr_image;
  entry_image_t    [NUM_BANKS-1:0]             bank_data;

  // payload RAMs, one per write lane and port
  logic            [   NUM_WR-1:0][ IDX_W-1:0] wr_index;
  logic            [  NUM_SEL-1:0][ IDX_W-1:0] sel_index;
  lane_tag_t       [    DEPTH-1:0]             lane_nxt;
  lane_tag_t       [    DEPTH-1:0]             lane_r;
  iq_int_payload_t [  NUM_SEL-1:0][NUM_WR-1:0] rd_lane_payload;

  // held entries seen by the payload and packet stages
  logic            [    DEPTH-1:0]             late_free;
  // read only by the poison flops, which a build without load-hit speculation leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [    DEPTH-1:0]             late_held_end;
  logic            [    DEPTH-1:0]             late_cancel;
  /* verilator lint_on UNUSEDSIGNAL */

  // counts
  tid_t            [    DEPTH-1:0]             tid_r;
  tid_t            [    DEPTH-1:0]             tid_nxt;

  // kill, sources and execute-at-head per entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      killed[e] = valid_r[e] && kill_hit(i_kill, sched_r[e].tid, sched_r[e].seq);
      src_ok[e] = &ready_r[e];
      at_head[e] = sched_r[e].at_head;
      pc_used[e] = sched_r[e].pc_used;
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

  // requests by port class, decoded only for the classes a port can take
  always_comb begin
    for (int p = 0; p < NUM_SEL; p++) begin
      for (int e = 0; e < DEPTH; e++) begin
        logic class_ok;
        class_ok = 1'b0;
        for (int c = 0; c < NUM_CLS; c++) begin
          if (PORT_CLS[p][c]) begin
            class_ok |= (sched_r[e].cls == uop_class_e'(c)) && i_cls_en[p][c];
          end
        end
        request[p][e] = can_issue[e] && class_ok && (PC_EN[p] || !pc_used[e]);
      end
    end
  end

  // lane to bank steering, the payload stays with its lane
  assign wr_en = i_wr_valid & ~i_wr_killed;

  always_comb begin
    for (int l = 0; l < NUM_WR; l++) begin
      wr_image[l].sched = i_wr_lane[l].sched;
      wr_image[l].ready = i_wr_lane[l].ready;
      wr_image[l].state_par = (^i_wr_lane[l].ready) ^ i_rst_n;
      wr_image[l].poison = i_wr_lane[l].poison;
    end
  end

  wb_iq_bank_write #(
      .DEPTH     (DEPTH),
      .NUM_WR    (NUM_WR),
      .NUM_BANKS (NUM_BANKS),
      .WIDTH     ($bits(entry_image_t)),
      .INTERLEAVE(1'b0)
  ) u_bank_write (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (i_wr_valid),
      .i_wr_en    (wr_en),
      .i_wr_data  (wr_image),
      .i_valid    (valid_r),
      .i_valid_nxt(valid_nxt),
      .o_wr_lane  (wr_sel),
      .o_wr_any   (wr_any),
      .o_bank_data(bank_data),
      .o_room     (o_free_cnt),
      .o_free     (o_free_entries)
  );

  // wakeup matches of the held entries
  ptag_t   [DEPTH*SRCS-1:0] entry_tag;
  logic    [DEPTH*SRCS-1:0] entry_hit;
  // a killed slot wakes nothing here, so entry_killed is always 0, and the woken poison is read
  // only by the poison flops, which a build without load-hit speculation leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [DEPTH*SRCS-1:0] entry_killed;
  poison_t [DEPTH*SRCS-1:0] entry_poison_woken;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int s = 0; s < SRCS; s++) begin
        entry_tag[e*SRCS+s] = sched_r[e].src[s];
      end
    end
  end

  wb_iq_wake #(
      .NUM_TAGS (DEPTH * SRCS),
      .WAKE_EN  (WAKE_EN),
      .INT_ONLY (1'b1),
      .KILL_DROP(1'b1)
  ) u_entry_wake (
      .i_wake        (i_wake),
      .i_poison_kill (i_poison_kill),
      .i_poison_clear(i_poison_clear),
      .i_tag         (entry_tag),
      .o_hit         (entry_hit),
      .o_killed      (entry_killed),
      .o_poison      (entry_poison_woken)
  );

  // entry rows, clock gated and written from their bank only
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    localparam int BANK = e / BANK_DEPTH;

    logic          entry_clk;
    iq_int_sched_t sched_q;
    lane_tag_t     lane_q;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (wr_any[e]),
        .i_test_en(1'b0),
        .o_gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      sched_q <= bank_data[BANK].sched;
      lane_q  <= lane_nxt[e];
    end

    assign sched_r[e] = sched_q;
    assign lane_r[e]  = lane_q;

    // ready bits, every source every cycle
    always_comb begin
      for (int s = 0; s < SRCS; s++) begin
        ready_keep[e][s] = !sched_r[e].src_valid[s] || entry_hit[e*SRCS+s]
                           || (ready_r[e][s] && !(|(poison_r[e][s] & i_poison_kill)));
        ready_nxt[e][s] = wr_any[e] ? bank_data[BANK].ready[s] : ready_keep[e][s];
      end
    end

    if (LOAD_SPEC_EN) begin : g_poison
      poison_t [SRCS-1:0] poison_q;
      logic    [     1:0] cancel_cnt_r;
      logic               cancel;
      logic               held_set;

      always_ff @(posedge i_clk) begin
        for (int s = 0; s < SRCS; s++) begin
          if (wr_any[e]) begin
            poison_q[s] <= bank_data[BANK].poison[s];
          end else if (!ready_keep[e][s] || !sched_r[e].src_valid[s]) begin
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
        cancel   = late_cancel[e];
        for (int p = 0; p < NUM_SEL; p++) begin
          held_set |= grant[p][e] && sel_live[p] && !sel_hit[p] && sel_dirty[p];
          cancel |= grant[p][e] && sel_live[p] && sel_hit[p];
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
            held_r[e] <= held_set || (held_r[e] && !late_held_end[e]);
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

  // State parity over the valid and ready bits, inverted by every change so that a flipped bit
  // keeps failing until the entry is written again. A write brings the parity of its lane,
  // formed ahead of the bank steering because the ready bits arrive late, and is muxed in last.
  // The ready bits have no reset, so reset takes their parity with the valid bit low.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      if (wr_any[e]) begin
        state_par_nxt[e] = bank_data[e/BANK_DEPTH].state_par;
      end else if (!i_rst_n) begin
        state_par_nxt[e] = ^ready_keep[e];
      end else begin
        state_par_nxt[e] = state_par_r[e] ^ (valid_r[e] && !valid_keep[e])
                           ^ (^(ready_r[e] ^ ready_keep[e]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    state_par_r <= state_par_nxt;
  end

  // payload rows, entry e in row e of the RAM of the lane that wrote it
  always_comb begin
    lane_nxt = '0;
    for (int l = 0; l < NUM_WR; l++) begin
      wr_index[l] = IDX_W'(onehot_index(ONEHOT_MAX'(wr_sel[l])));
      for (int e = 0; e < DEPTH; e++) begin
        lane_nxt[e].lane |= wr_sel[l][e] ? WR_W'(l) : '0;
      end
    end
    for (int e = 0; e < DEPTH; e++) begin
      lane_nxt[e].parity = ^lane_nxt[e].lane;
    end
    for (int p = 0; p < NUM_SEL; p++) begin
      sel_index[p] = IDX_W'(onehot_index(ONEHOT_MAX'(grant[p])));
    end
  end

  // Every port has its own copy of each lane's RAM, read in the select cycle into the
  // macro's output register. A granted entry is valid, so its row is never written then.
  for (genvar l = 0; l < NUM_WR; l++) begin : g_payload
    for (genvar p = 0; p < NUM_SEL; p++) begin : g_port
      wb_ram_1r1w #(
          .DEPTH     (DEPTH),
          .WIDTH     ($bits(iq_int_payload_t)),
          .MACRO_BITS(PAYLOAD_MACRO_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_we   (|wr_sel[l]),
          .i_waddr(wr_index[l]),
          .i_wdata(i_wr_lane[l].payload),
          .i_re   (|grant[p]),
          .i_raddr(sel_index[p]),
          .o_rdata(rd_lane_payload[p][l])
      );
    end
  end

  // select
  assign port_en = i_iss_hold ? '0 : i_port_en;

  wb_iq_age #(
      .DEPTH  (DEPTH),
      .NUM_WR (NUM_WR),
      .NUM_SEL(NUM_SEL)
  ) u_age (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr_sel),
      .i_req    (request),
      .i_port_en(port_en),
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
        info[e].rob = sched_r[e].rob;
        // valid with both sources ready, so it must read 1
        info[e].state_par = state_par_r[e];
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
      o_sel_cls[p] = info_out.cls;
      o_sel_tid[p] = info_out.tid;
      o_sel_seq[p] = info_out.seq;
      o_sel_rob[p] = info_out.rob;
      sel_state_par[p] = info_out.state_par;
      o_sel_wake[p].valid = fast_hit;
      o_sel_wake[p].tag = tag_out.dst;
      sel_dst[p] = tag_out.dst;
      o_sel_wake[p].poison = tag_out.poison;
    end
  end

  // entries leave at select when clean, else when their held micro-op issues clean
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      leave[e] = 1'b0;
      for (int p = 0; p < NUM_SEL; p++) begin
        leave[e] |= grant[p][e] && !sel_hit[p] && !sel_dirty[p];
      end
      leave[e] |= late_free[e];
    end
    valid_keep = valid_r & ~leave & ~killed;
    valid_nxt  = valid_keep | wr_any;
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
      tid_nxt[e] = wr_any[e] ? bank_data[e/BANK_DEPTH].sched.tid : sched_r[e].tid;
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

  // payload read and issue packet
  wb_iq_queue_issue #(
      .DEPTH  (DEPTH),
      .PC_READ(PC_READ),
      .NUM_WR (NUM_WR)
  ) u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_kill        (i_kill),
      .i_poison_kill (i_poison_kill),
      .i_poison_clear(i_poison_clear),
      .i_iss_hold    (i_iss_hold),
      .i_sched       (sched_r),
      .i_lane        (lane_r),
      .i_lane_payload(rd_lane_payload),
      .i_grant       (grant),
      .i_sel_live    (sel_live),
      .i_sel_hit     (sel_hit),
      .i_sel_dirty   (sel_dirty),
      .i_sel_poison  (sel_poison),
      .i_sel_tid     (o_sel_tid),
      .i_sel_seq     (o_sel_seq),
      .i_sel_cls     (o_sel_cls),
      .i_sel_rob     (o_sel_rob),
      .i_sel_dst     (sel_dst),
      .i_sel_state   (sel_state_par),
      .i_rd_pc       (i_rd_pc),
      .o_free        (late_free),
      .o_held_end    (late_held_end),
      .o_cancel      (late_cancel),
      .o_rd_drop     (o_rd_drop),
      .o_iss_valid   (o_iss_valid),
      .o_iss_pkt     (o_iss_pkt),
      .o_iss_poison  (o_iss_poison),
      .o_iss_cancel  (o_iss_cancel),
      .o_iss_err     (o_iss_err),
      .o_err         (o_err),
      .o_err_index   (o_err_index)
  );

`ifndef SYNTHESIS
  a_ports_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[0] & grant[1]) == '0)
  else $error("both ports selected one entry");

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_sel_chk
    a_sel_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[p] & ~(valid_r & src_ok)) == '0)
    else $error("port %0d selected an entry with a source not ready", p);

    a_sel_pc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        PC_EN[p] || ((grant[p] & pc_used) == '0))
    else $error("port %0d selected a micro-op that reads its pc", p);

    a_sel_at_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (grant[p] & at_head & ~head_hit_r) == '0)
    else $error("port %0d selected an execute-at-head entry away from the head", p);
  end

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_any & valid_r) == '0)
  else $error("write into a valid entry");

  a_write_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(wr_any) == $countones(wr_en))
  else $error("a lane found no free entry");

  a_hold_no_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_iss_hold |-> (grant == '0))
  else $error("select during an issue hold");

  for (genvar l = 0; l < NUM_WR; l++) begin : g_lane_chk
    for (genvar p = 0; p < NUM_SEL; p++) begin : g_port_chk
      a_payload_row_busy :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          ((wr_sel[l] != '0) && (grant[p] != '0)) |-> (wr_index[l] != sel_index[p]))
      else $error("payload row of lane %0d written while port %0d reads it", l, p);
    end
  end

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_free_cnt) <= $countones(~valid_r))
  else $error("free count above the free entries");
`endif

endmodule
