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
    output uop_class_e [NUM_SEL-1:0] o_sel_cls,
    output tid_t       [NUM_SEL-1:0] o_sel_tid,
    output seq_t       [NUM_SEL-1:0] o_sel_seq,
    output wake_t      [NUM_SEL-1:0] o_sel_wake,

    // payload read cycle
    output logic [NUM_SEL-1:0] o_rd_err,

    // issue packet cycle
    output logic     [NUM_SEL-1:0] o_iss_valid,
    output iss_pkt_t [NUM_SEL-1:0] o_iss_pkt,
    output poison_t  [NUM_SEL-1:0] o_iss_poison,
    output logic                   o_err,
    output logic     [    IDX_W:0] o_err_index
);

  typedef struct packed {
    tid_t                tid;
    rob_idx_t            rob;
    seq_t                seq;
    uop_class_e          cls;
    logic [CTRL_W-1:0]   ctrl;
    logic [IMM_W-1:0]    imm;
    vaddr_t              pc;
    logic [NUM_SRC-1:0]  src_valid;
    ptag_t [NUM_SRC-1:0] src;
    logic                dst_valid;
    ptag_t               dst;
  } body_t;

  typedef struct packed {
    body_t body;
    logic  at_head;
    logic  fast;
    logic  parity;
  } entry_t;

  typedef struct packed {
    tid_t       tid;
    seq_t       seq;
    uop_class_e cls;
  } sel_info_t;

  typedef struct packed {
    ptag_t   dst;
    poison_t poison;
  } sel_wake_t;

  localparam int PAR_W = $bits(iss_pkt_t) + 2;


  function automatic iss_pkt_t pkt_of(body_t en);
    iss_pkt_t pkt;
    pkt.tid = en.tid;
    pkt.rob = en.rob;
    pkt.seq = en.seq;
    pkt.cls = en.cls;
    pkt.part = PART_WHOLE;
    pkt.ctrl = en.ctrl;
    pkt.imm = en.imm;
    pkt.pc = en.pc;
    pkt.src_valid = en.src_valid;
    pkt.src = en.src;
    pkt.dst_valid = en.dst_valid;
    pkt.dst = en.dst;
    return pkt;
  endfunction

  function automatic logic [IDX_W-1:0] index_of(logic [DEPTH-1:0] onehot);
    logic [IDX_W-1:0] idx;
    idx = '0;
    for (int e = 0; e < DEPTH; e++) begin
      idx |= onehot[e] ? IDX_W'(e) : '0;
    end
    return idx;
  endfunction

  // entry state
  logic     [      DEPTH-1:0]              valid_r;
  entry_t   [      DEPTH-1:0]              entry_r;
  logic     [      DEPTH-1:0][NUM_SRC-1:0] ready_r;
  poison_t  [      DEPTH-1:0][NUM_SRC-1:0] poison_r;
  logic     [      DEPTH-1:0][NUM_SRC-1:0] ready_nxt;
  poison_t  [      DEPTH-1:0][NUM_SRC-1:0] poison_nxt;

  logic     [      DEPTH-1:0]              valid_nxt;
  logic     [      DEPTH-1:0]              killed;
  logic     [      DEPTH-1:0]              selected;

  // select state
  logic     [    NUM_SEL-1:0][  DEPTH-1:0] request;
  logic     [    NUM_SEL-1:0][  DEPTH-1:0] grant;
  logic     [      DEPTH-1:0]              src_ok;
  logic     [      DEPTH-1:0]              head_ok;
  logic     [      DEPTH-1:0]              can_issue;

  // write state
  logic     [     NUM_WR-1:0][  DEPTH-1:0] pick;
  logic     [     NUM_WR-1:0][  DEPTH-1:0] wr_sel;
  logic     [     NUM_WR-1:0]              wr_en;
  logic     [      DEPTH-1:0]              wr_any;
  entry_t   [     NUM_WR-1:0]              lane_entry;
  logic     [     NUM_WR-1:0][NUM_SRC-1:0] lane_ready;
  poison_t  [     NUM_WR-1:0][NUM_SRC-1:0] lane_poison;
  entry_t   [      DEPTH-1:0]              wr_entry;

  // payload read and packet stages
  logic     [    NUM_SEL-1:0]              rd_valid_r;
  logic     [    NUM_SEL-1:0][  DEPTH-1:0] rd_grant_r;
  poison_t  [    NUM_SEL-1:0]              rd_poison_r;
  entry_t   [    NUM_SEL-1:0]              rd_entry;
  logic     [    NUM_SEL-1:0]              rd_par_err;
  logic     [    NUM_SEL-1:0]              rd_killed;
  logic     [    NUM_SEL-1:0]              pkt_valid_r;
  iss_pkt_t [    NUM_SEL-1:0]              pkt_r;
  poison_t  [    NUM_SEL-1:0]              pkt_poison_r;
  logic                                    err_r;
  logic     [        IDX_W:0]              err_index_r;

  // counts
  logic     [      CNT_W-1:0]              free_cnt_r;
  logic     [NUM_THREADS-1:0][  CNT_W-1:0] thread_cnt_r;
  logic     [NUM_THREADS-1:0][  DEPTH-1:0] thread_nxt;

  // wakeup match of one source tag against the bus
  function automatic logic wake_hit(wake_t [NUM_WAKE-1:0] wake, ptag_t tag);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < NUM_WAKE; k++) begin
      hit |= WAKE_EN[k] && wake[k].valid && (wake[k].tag == tag);
    end
    return hit;
  endfunction

  function automatic poison_t wake_poison(wake_t [NUM_WAKE-1:0] wake, ptag_t tag);
    poison_t poison;
    poison = '0;
    for (int k = 0; k < NUM_WAKE; k++) begin
      if (WAKE_EN[k] && wake[k].valid && (wake[k].tag == tag)) begin
        poison |= wake[k].poison;
      end
    end
    return poison;
  endfunction

  // kill and execute-at-head per entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      killed[e]  = valid_r[e] && kill_hit(i_kill, entry_r[e].body.tid, entry_r[e].body.seq);
      head_ok[e] = !entry_r[e].at_head;
      for (int t = 0; t < NUM_THREADS; t++) begin
        head_ok[e] |= (entry_r[e].body.tid == tid_t'(t)) && i_window_empty[t]
                      && (entry_r[e].body.seq == i_head_seq[t]);
      end
      src_ok[e] = &ready_r[e];
      can_issue[e] = valid_r[e] && src_ok[e] && head_ok[e];
    end
  end

  // requests by port class
  always_comb begin
    for (int p = 0; p < NUM_SEL; p++) begin
      for (int e = 0; e < DEPTH; e++) begin
        request[p][e] = can_issue[e] && i_cls_en[p][entry_r[e].body.cls];
      end
    end
  end

  // free entry picks and lane write enables
  always_comb begin
    logic [DEPTH-1:0] free_low;
    logic [DEPTH-1:0] free_high;
    logic [DEPTH-1:0] lower;
    logic [DEPTH-1:0] higher;
    int rank;

    // pick alternately from the bottom and the top to halve the chain
    free_low  = ~valid_r;
    free_high = ~valid_r;
    for (int k = 0; k < NUM_WR; k++) begin
      for (int e = 0; e < DEPTH; e++) begin
        lower  = (DEPTH'(1) << e) - DEPTH'(1);
        higher = ~lower & ~(DEPTH'(1) << e);
        if ((k & 1) == 0) begin
          pick[k][e] = free_low[e] && !(|(free_low & lower));
        end else begin
          pick[k][e] = free_high[e] && !(|(free_high & higher));
        end
      end
      if ((k & 1) == 0) begin
        free_low &= ~pick[k];
      end else begin
        free_high &= ~pick[k];
      end
    end

    // the n-th writing lane takes the n-th pick
    rank = 0;
    for (int l = 0; l < NUM_WR; l++) begin
      wr_en[l]  = i_wr_valid[l] && !kill_hit(i_kill, i_wr_uop[l].tid, i_wr_uop[l].seq);
      wr_sel[l] = '0;
      for (int k = 0; k < NUM_WR; k++) begin
        if (rank == k) begin
          wr_sel[l] = wr_en[l] ? pick[k] : '0;
        end
      end
      rank += int'(i_wr_valid[l]);
    end

    wr_any = '0;
    for (int l = 0; l < NUM_WR; l++) begin
      wr_any |= wr_sel[l];
    end
  end

  // lane images, with this cycle's wakeups applied
  for (genvar l = 0; l < NUM_WR; l++) begin : g_lane
    logic parity;

    always_comb begin
      lane_entry[l].body.tid = i_wr_uop[l].tid;
      lane_entry[l].body.rob = i_wr_uop[l].rob;
      lane_entry[l].body.seq = i_wr_uop[l].seq;
      lane_entry[l].body.cls = i_wr_uop[l].cls;
      lane_entry[l].body.ctrl = i_wr_uop[l].ctrl;
      lane_entry[l].body.imm = i_wr_uop[l].imm;
      lane_entry[l].body.pc = PC_EN ? i_wr_uop[l].pc : '0;
      lane_entry[l].body.src_valid = i_wr_uop[l].src_valid;
      lane_entry[l].body.src = i_wr_uop[l].src;
      lane_entry[l].body.dst_valid = i_wr_uop[l].dst_valid;
      lane_entry[l].body.dst = i_wr_uop[l].dst;
      lane_entry[l].at_head = i_wr_uop[l].at_head;
      lane_entry[l].fast = i_wr_uop[l].dst_valid && FAST_CLS[i_wr_uop[l].cls];
      lane_entry[l].parity = parity;

      for (int s = 0; s < NUM_SRC; s++) begin
        if (!i_wr_uop[l].src_valid[s]) begin
          lane_ready[l][s]  = 1'b1;
          lane_poison[l][s] = '0;
        end else if (wake_hit(i_wake, i_wr_uop[l].src[s])) begin
          lane_ready[l][s]  = 1'b1;
          lane_poison[l][s] = wake_poison(i_wake, i_wr_uop[l].src[s]) & ~i_poison_clear;
        end else begin
          lane_ready[l][s] = i_wr_uop[l].src_ready[s]
                             && !(|(i_wr_uop[l].src_poison[s] & i_poison_kill));
          lane_poison[l][s] = lane_ready[l][s] ? i_wr_uop[l].src_poison[s] & ~i_poison_clear : '0;
        end
      end
    end

    wb_parity #(
        .WIDTH(PAR_W)
    ) u_parity (
        .i_data  ({pkt_of(lane_entry[l].body), lane_entry[l].at_head, lane_entry[l].fast}),
        .o_parity(parity)
    );
  end

  // write data per entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      wr_entry[e] = '0;
      for (int l = 0; l < NUM_WR; l++) begin
        wr_entry[e] |= wr_sel[l][e] ? lane_entry[l] : '0;
      end
    end
  end

  // entry rows, clock gated because a hold mux would double the array
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic   entry_clk;
    entry_t entry_q;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (wr_any[e]),
        .i_test_en(1'b0),
        .o_gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= wr_entry[e];
    end

    assign entry_r[e] = entry_q;
  end

  // ready and poison, every source every cycle
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (wr_any[e]) begin
          ready_nxt[e][s]  = 1'b0;
          poison_nxt[e][s] = '0;
          for (int l = 0; l < NUM_WR; l++) begin
            ready_nxt[e][s] |= wr_sel[l][e] && lane_ready[l][s];
            poison_nxt[e][s] |= wr_sel[l][e] ? lane_poison[l][s] : '0;
          end
        end else if (wake_hit(i_wake, entry_r[e].body.src[s])) begin
          ready_nxt[e][s]  = 1'b1;
          poison_nxt[e][s] = wake_poison(i_wake, entry_r[e].body.src[s]) & ~i_poison_clear;
        end else if (|(poison_r[e][s] & i_poison_kill)) begin
          ready_nxt[e][s]  = 1'b0;
          poison_nxt[e][s] = '0;
        end else begin
          ready_nxt[e][s]  = ready_r[e][s];
          poison_nxt[e][s] = poison_r[e][s] & ~i_poison_clear;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ready_r  <= ready_nxt;
    poison_r <= poison_nxt;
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

  always_comb begin
    selected = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      selected |= grant[p];
    end
  end

  // select-cycle outputs
  for (genvar p = 0; p < NUM_SEL; p++) begin : g_sel
    logic      [DEPTH-1:0] live;
    sel_info_t [DEPTH-1:0] info;
    sel_wake_t [DEPTH-1:0] tags;
    sel_info_t             info_out;
    sel_wake_t             tag_out;

    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        info[e].tid = entry_r[e].body.tid;
        info[e].seq = entry_r[e].body.seq;
        info[e].cls = entry_r[e].body.cls;
        tags[e].dst = entry_r[e].body.dst;
        tags[e].poison = '0;
        for (int s = 0; s < NUM_SRC; s++) begin
          tags[e].poison |= poison_r[e][s];
        end
      end
    end

    assign live = grant[p] & ~killed;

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
        fast_hit |= live[e] && entry_r[e].fast;
      end
      o_sel_valid[p] = |live;
      o_sel_cls[p] = info_out.cls;
      o_sel_tid[p] = info_out.tid;
      o_sel_seq[p] = info_out.seq;
      o_sel_wake[p].valid = fast_hit;
      o_sel_wake[p].tag = tag_out.dst;
      o_sel_wake[p].poison = tag_out.poison;
    end
  end

  // entry valid
  always_comb begin
    valid_nxt = (valid_r & ~selected & ~killed) | wr_any;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  // counts of the next cycle
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < DEPTH; e++) begin
        thread_nxt[t][e] = valid_nxt[e]
                           && ((wr_any[e] ? wr_entry[e].body.tid : entry_r[e].body.tid) == tid_t'(t));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cnt_r   <= CNT_W'(DEPTH);
      thread_cnt_r <= '0;
    end else begin
      free_cnt_r <= CNT_W'($countones(~valid_nxt));
      for (int t = 0; t < NUM_THREADS; t++) begin
        thread_cnt_r[t] <= CNT_W'($countones(thread_nxt[t]));
      end
    end
  end

  assign o_free_cnt   = free_cnt_r;
  assign o_thread_cnt = thread_cnt_r;

  // payload read, the cycle after select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= o_sel_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEL; p++) begin
      rd_grant_r[p]  <= grant[p];
      rd_poison_r[p] <= o_sel_wake[p].poison;
    end
  end

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_rd
    logic par_bad;

    wb_iq_mux #(
        .DEPTH(DEPTH),
        .WIDTH($bits(entry_t))
    ) u_payload_mux (
        .i_sel (rd_grant_r[p]),
        .i_data(entry_r),
        .o_data(rd_entry[p])
    );

    // at_head and fast are covered too, since a flip of either changes when the entry issues or wakes
    wb_parity_chk #(
        .WIDTH(PAR_W)
    ) u_parity_chk (
        .i_data  ({pkt_of(rd_entry[p].body), rd_entry[p].at_head, rd_entry[p].fast}),
        .i_parity(rd_entry[p].parity),
        .o_err   (par_bad)
    );

    // a bad word is reported even when a kill covers it, since its tid and seq are suspect
    assign rd_par_err[p] = rd_valid_r[p] && par_bad;
    assign rd_killed[p]  = kill_hit(i_kill, rd_entry[p].body.tid, rd_entry[p].body.seq);
  end

  assign o_rd_err = rd_par_err;

  // issue packet register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_valid_r <= '0;
      err_r <= 1'b0;
      err_index_r <= '0;
    end else begin
      pkt_valid_r <= rd_valid_r & ~rd_par_err & ~rd_killed;
      err_r <= |rd_par_err;
      err_index_r <= rd_par_err[0] ? {1'b0, index_of(
          rd_grant_r[0]
      )} : {1'b1, index_of(
          rd_grant_r[1]
      )};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEL; p++) begin
      pkt_r[p] <= pkt_of(rd_entry[p].body);
      pkt_poison_r[p] <= rd_poison_r[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_SEL; p++) begin
      o_iss_valid[p] = i_rst_n && pkt_valid_r[p] && !kill_hit(i_kill, pkt_r[p].tid, pkt_r[p].seq);
    end
  end

  assign o_iss_pkt = pkt_r;
  assign o_iss_poison = pkt_poison_r;
  assign o_err = err_r;
  assign o_err_index = err_index_r;

`ifndef SYNTHESIS
  logic [NUM_THREADS-1:0][CNT_W-1:0] thread_cnt_chk;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [DEPTH-1:0] mine;
      for (int e = 0; e < DEPTH; e++) begin
        mine[e] = valid_r[e] && (entry_r[e].body.tid == tid_t'(t));
      end
      thread_cnt_chk[t] = CNT_W'($countones(mine));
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[p] & ~head_ok) == '0)
    else $error("port %0d selected an execute-at-head entry away from the head", p);
  end

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_cnt_r == CNT_W'($countones(
      ~valid_r
  )))
  else $error("free count does not match the valid bits");

  a_thread_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) thread_cnt_r == thread_cnt_chk)
  else $error("thread count does not match the valid bits");

  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      i_wr_valid
  ) <= $countones(
      ~valid_r
  ))
  else $error("write into a full queue");

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_any & valid_r) == '0)
  else $error("write into a valid entry");
`endif

endmodule
