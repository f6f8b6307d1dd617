module wb_iq_int
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // writes from D2, queue 0 and queue 1
    input  logic    [         1:0][   RENAME_W-1:0]               i_wr_valid,
    input  iq_uop_t [RENAME_W-1:0]                                i_wr_uop,
    output logic    [         1:0][   IQ_CNT_W-1:0]               o_free_cnt,
    output logic    [         1:0][   IQ_CNT_W-1:0]               o_free_entries,
    output logic    [         1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] o_thread_cnt,

    // wakeup
    input  wake_t   [NUM_WAKE-1:0] i_wake,
    output wake_t   [         3:0] o_wake,
    input  poison_t                i_poison_kill,
    input  poison_t                i_poison_clear,

    // execute-at-head gating
    input seq_t [NUM_THREADS-1:0] i_head_seq,
    input logic [NUM_THREADS-1:0] i_window_empty,

    // pc copy of the reorder buffer, read for the alu/br port
    output logic     o_alubr_pc_rd_valid,
    output rob_idx_t o_alubr_pc_rd_idx,
    input  vaddr_t   i_alubr_pc,
    input  logic     i_alubr_pc_busy,

    // issue ports ALU0, ALU/BR, ALU1, ALU/MUL/DIV
    output logic     [3:0] o_iss_valid,
    output iss_pkt_t [3:0] o_iss_pkt,
    output logic     [3:0] o_iss_cancel,
    output logic           o_iss_err,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           i_iss_hold,
    /* verilator lint_on UNUSEDSIGNAL */

    output err_rpt_t o_err
);

  logic [1:0] iss_err;
  assign o_iss_err = |iss_err;

  localparam int NUM_IQ = 2;
  localparam int NUM_SEL = 2;
  localparam int NUM_CLS = 2 ** $bits(uop_class_e);
  localparam int IDX_W = $clog2(IQ_INT_DEPTH);
  localparam int CNT_W = $clog2(IQ_INT_DEPTH + 1);

  localparam logic [NUM_CLS-1:0] CLS_ALU = NUM_CLS'(1) << CL_ALU;
  localparam logic [NUM_CLS-1:0] CLS_BR = NUM_CLS'(1) << CL_BR;
  localparam logic [NUM_CLS-1:0] CLS_CSR = NUM_CLS'(1) << CL_CSR;
  localparam logic [NUM_CLS-1:0] CLS_MUL = NUM_CLS'(1) << CL_MUL;
  localparam logic [NUM_CLS-1:0] CLS_DIV = NUM_CLS'(1) << CL_DIV;

  // one-cycle classes wake their dependents in the select cycle
  localparam logic [NUM_CLS-1:0] FAST_CLS = CLS_ALU | CLS_BR | CLS_CSR;

  // an FP compare, move or conversion returns an integer result on its FP port, so every slot
  // that can name an integer register is compared. without FP those slots never fire.
  localparam logic [NUM_WAKE-1:0] WAKE_FP_SLOTS = (NUM_WAKE'(1) << W_FP0) | (NUM_WAKE'(1) << W_FP1);
  localparam logic [NUM_WAKE-1:0] WAKE_EN = FP_EN ? WAKE_INT_EN : WAKE_INT_EN & ~WAKE_FP_SLOTS;

  // the alu-only port of each queue selects first and the shared port takes the oldest of what
  // is left, so the oldest ready entry always issues and a branch, multiply or divide waits only
  // for older work
  localparam logic [NUM_CLS-1:0] CLS_PORT_ALU = CLS_ALU;
  localparam logic [NUM_CLS-1:0] CLS_PORT_ALUBR = CLS_ALU | CLS_BR | CLS_CSR;
  localparam logic [NUM_CLS-1:0] CLS_PORT_ALUMD = CLS_ALU | CLS_MUL | CLS_DIV;


  logic         [  NUM_IQ-1:0][    NUM_SEL-1:0][NUM_CLS-1:0] cls_en;
  logic         [  NUM_IQ-1:0][    NUM_SEL-1:0]              port_en;
  logic         [  NUM_IQ-1:0][      CNT_W-1:0]              free_cnt;
  logic         [  NUM_IQ-1:0][      CNT_W-1:0]              free_entries;
  logic         [  NUM_IQ-1:0][NUM_THREADS-1:0][  CNT_W-1:0] thread_cnt;
  logic         [  NUM_IQ-1:0][    NUM_SEL-1:0]              sel_valid;
  logic         [  NUM_IQ-1:0][    NUM_SEL-1:0]              sel_cancel;
  logic         [  NUM_IQ-1:0][    NUM_SEL-1:0]              rd_drop;
  logic         [  NUM_IQ-1:0][    NUM_SEL-1:0]              iss_cancel;
  uop_class_e   [  NUM_IQ-1:0][    NUM_SEL-1:0]              sel_cls;
  tid_t         [  NUM_IQ-1:0][    NUM_SEL-1:0]              sel_tid;
  seq_t         [  NUM_IQ-1:0][    NUM_SEL-1:0]              sel_seq;
  rob_idx_t     [  NUM_IQ-1:0][    NUM_SEL-1:0]              sel_rob;
  vaddr_t       [  NUM_IQ-1:0][    NUM_SEL-1:0]              rd_pc;
  wake_t        [  NUM_IQ-1:0][    NUM_SEL-1:0]              sel_wake;
  logic         [  NUM_IQ-1:0][    NUM_SEL-1:0]              iss_valid;
  iss_pkt_t     [  NUM_IQ-1:0][    NUM_SEL-1:0]              iss_pkt;
  poison_t      [  NUM_IQ-1:0][    NUM_SEL-1:0]              iss_poison;
  logic         [  NUM_IQ-1:0]                               err;
  logic         [  NUM_IQ-1:0][        IDX_W:0]              err_index;
  iq_int_lane_t [RENAME_W-1:0]                               wr_lane;
  logic         [RENAME_W-1:0]                               wr_killed;

  // alu/mul/div port state
  logic                                                      md_sel_alu;
  logic                                                      md_sel_mul;
  logic                                                      md_sel_div;
  logic         [         1:0]                               mul_hist_r;
  logic                                                      div_busy_r;
  logic                                                      div_read_r;
  logic                                                      div_pkt_r;
  logic                                                      div_iss_r;
  tid_t                                                      div_tid_r;
  seq_t                                                      div_seq_r;
  logic                                                      div_done;
  logic                                                      mul_wake;

  // port enables
  always_comb begin
    cls_en[Q_INT0][0] = CLS_PORT_ALU;
    cls_en[Q_INT0][1] = CLS_PORT_ALUBR;
    cls_en[Q_INT1][0] = CLS_PORT_ALU;
    cls_en[Q_INT1][1] = CLS_PORT_ALUMD;
    port_en = '1;

    // an alu result two cycles after a multiply select would share its writeback cycle
    cls_en[Q_INT1][1][CL_ALU] = !mul_hist_r[1];

    // the divide report frees the port in its own cycle
    port_en[Q_INT1][1] = !div_busy_r || i_wake[W_DIV].valid;

    // the pc copy cannot take a read
    port_en[Q_INT0][1] = !i_alubr_pc_busy;
  end

  // pc read in the select cycle, the lane's pc arrives with the payload read
  assign o_alubr_pc_rd_valid = sel_valid[Q_INT0][1] && !sel_cancel[Q_INT0][1];
  assign o_alubr_pc_rd_idx   = sel_rob[Q_INT0][1];

  always_comb begin
    rd_pc = '0;
    rd_pc[Q_INT0][1] = i_alubr_pc;
  end

  // lane images, shared by both queues
  wb_iq_queue_write #(
      .NUM_WR  (RENAME_W),
      .WAKE_EN (WAKE_EN),
      .FAST_CLS(FAST_CLS)
  ) u_write (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_kill        (i_kill),
      .i_wr_valid    (i_wr_valid[Q_INT0] | i_wr_valid[Q_INT1]),
      .i_wr_uop      (i_wr_uop),
      .i_wake        (i_wake),
      .i_poison_kill (i_poison_kill),
      .i_poison_clear(i_poison_clear),
      .o_lane        (wr_lane),
      .o_killed      (wr_killed)
  );

  // queues
  for (genvar q = 0; q < NUM_IQ; q++) begin : g_queue
    // only the alu/br packet carries a pc. queue 1 is never written a micro-op that reads its
    // pc, so a flipped bit there does not stop the entry before its parity check.
    localparam logic [NUM_SEL-1:0][NUM_CLS-1:0] PORT_CLS = (q == Q_INT0) ?
        {CLS_PORT_ALUBR, CLS_PORT_ALU} : {CLS_PORT_ALUMD, CLS_PORT_ALU};
    localparam logic [NUM_SEL-1:0] PC_EN = (q == Q_INT0) ? 2'b10 : 2'b11;
    localparam logic [NUM_SEL-1:0] PC_READ = (q == Q_INT0) ? 2'b10 : 2'b00;

    wb_iq_queue #(
        .DEPTH   (IQ_INT_DEPTH),
        .NUM_WR  (RENAME_W),
        .WAKE_EN (WAKE_EN),
        .PORT_CLS(PORT_CLS),
        .PC_EN   (PC_EN),
        .PC_READ (PC_READ)
    ) u_queue (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_kill        (i_kill),
        .i_wr_valid    (i_wr_valid[q]),
        .i_wr_lane     (wr_lane),
        .i_wr_killed   (wr_killed),
        .o_free_cnt    (free_cnt[q]),
        .o_free_entries(free_entries[q]),
        .o_thread_cnt  (thread_cnt[q]),
        .i_wake        (i_wake),
        .i_poison_kill (i_poison_kill),
        .i_poison_clear(i_poison_clear),
        .i_head_seq    (i_head_seq),
        .i_window_empty(i_window_empty),
        .i_cls_en      (cls_en[q]),
        .i_port_en     (port_en[q]),
        .o_sel_valid   (sel_valid[q]),
        .o_sel_cancel  (sel_cancel[q]),
        .o_sel_cls     (sel_cls[q]),
        .o_sel_tid     (sel_tid[q]),
        .o_sel_seq     (sel_seq[q]),
        .o_sel_rob     (sel_rob[q]),
        .o_sel_wake    (sel_wake[q]),
        .i_rd_pc       (rd_pc[q]),
        .o_rd_drop     (rd_drop[q]),
        .o_iss_valid   (iss_valid[q]),
        .o_iss_pkt     (iss_pkt[q]),
        .o_iss_poison  (iss_poison[q]),
        .o_iss_cancel  (iss_cancel[q]),
        .o_iss_err     (iss_err[q]),
        .o_err         (err[q]),
        .o_err_index   (err_index[q])
    );

    always_comb begin
      o_free_cnt[q] = IQ_CNT_W'(free_cnt[q]);
      o_free_entries[q] = IQ_CNT_W'(free_entries[q]);
      for (int t = 0; t < NUM_THREADS; t++) begin
        o_thread_cnt[q][t] = IQ_CNT_W'(thread_cnt[q][t]);
      end
    end
  end

  // multiply history
  assign md_sel_alu = sel_valid[Q_INT1][1] && (sel_cls[Q_INT1][1] == CL_ALU);
  assign md_sel_mul = sel_valid[Q_INT1][1] && (sel_cls[Q_INT1][1] == CL_MUL);
  assign md_sel_div = sel_valid[Q_INT1][1] && (sel_cls[Q_INT1][1] == CL_DIV);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_hist_r <= '0;
    end else begin
      mul_hist_r <= {mul_hist_r[0], md_sel_mul};
    end
  end

  // the cluster never reports a killed or cancelled divide, and a divide dropped for payload
  // parity or a poisoned source never reaches it, so each of these frees the port
  assign div_done = i_wake[W_DIV].valid || kill_hit(
      i_kill, div_tid_r, div_seq_r
  ) || (div_read_r && rd_drop[Q_INT1][1]) || (div_iss_r && iss_cancel[Q_INT1][1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_busy_r <= 1'b0;
      div_read_r <= 1'b0;
      div_pkt_r  <= 1'b0;
      div_iss_r  <= 1'b0;
    end else begin
      div_busy_r <= (md_sel_div && !sel_cancel[Q_INT1][1]) || (div_busy_r && !div_done);
      div_read_r <= md_sel_div && !sel_cancel[Q_INT1][1];
      div_pkt_r  <= div_read_r && !rd_drop[Q_INT1][1];
      div_iss_r  <= div_pkt_r && o_iss_valid[P_ALUMD];
    end
  end

  always_ff @(posedge i_clk) begin
    if (md_sel_div) begin
      div_tid_r <= sel_tid[Q_INT1][1];
      div_seq_r <= sel_seq[Q_INT1][1];
    end
  end

  // wakeup broadcast, a multiply from its packet register
  assign mul_wake = iss_valid[Q_INT1][1] && (iss_pkt[Q_INT1][1].cls == CL_MUL)
                    && iss_pkt[Q_INT1][1].dst_valid;

  always_comb begin
    o_wake[P_ALU0]  = sel_wake[Q_INT0][0];
    o_wake[P_ALUBR] = sel_wake[Q_INT0][1];
    o_wake[P_ALU1]  = sel_wake[Q_INT1][0];
    o_wake[P_ALUMD] = sel_wake[Q_INT1][1];
    if (mul_wake) begin
      o_wake[P_ALUMD].valid = 1'b1;
      o_wake[P_ALUMD].tag = iss_pkt[Q_INT1][1].dst;
      o_wake[P_ALUMD].poison = iss_poison[Q_INT1][1];
    end
  end

  // issue ports
  always_comb begin
    o_iss_valid[P_ALU0] = iss_valid[Q_INT0][0];
    o_iss_valid[P_ALUBR] = iss_valid[Q_INT0][1];
    o_iss_valid[P_ALU1] = iss_valid[Q_INT1][0];
    o_iss_valid[P_ALUMD] = iss_valid[Q_INT1][1];
    o_iss_pkt[P_ALU0] = iss_pkt[Q_INT0][0];
    o_iss_pkt[P_ALUBR] = iss_pkt[Q_INT0][1];
    o_iss_pkt[P_ALU1] = iss_pkt[Q_INT1][0];
    o_iss_pkt[P_ALUMD] = iss_pkt[Q_INT1][1];
  end

  always_comb begin
    o_iss_cancel[P_ALU0]  = iss_cancel[Q_INT0][0];
    o_iss_cancel[P_ALUBR] = iss_cancel[Q_INT0][1];
    o_iss_cancel[P_ALU1]  = iss_cancel[Q_INT1][0];
    o_iss_cancel[P_ALUMD] = iss_cancel[Q_INT1][1];
  end

  // payload parity report, index is {queue, port, entry}
  always_comb begin
    o_err = '0;
    o_err.src = ES_IQ_PAYLOAD;
    for (int q = NUM_IQ - 1; q >= 0; q--) begin
      if (err[q]) begin
        o_err.valid = 1'b1;
        o_err.index = {2'(q), err_index[q][IDX_W], 5'(err_index[q][IDX_W-1:0])};
      end
    end
  end

`ifndef SYNTHESIS
  a_mul_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) md_sel_mul |-> ##2 !md_sel_alu)
  else $error("alu selected into a multiply writeback cycle");

  a_div_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (div_busy_r && !i_wake[W_DIV].valid) |-> !sel_valid[Q_INT1][1])
  else $error("alu/mul/div port selected while a divide is busy");

  for (genvar l = 0; l < RENAME_W; l++) begin : g_steer_chk
    a_steer_q0 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[Q_INT0][l] |-> CLS_PORT_ALUBR[i_wr_uop[l].cls])
    else $error("lane %0d writes a class queue 0 cannot issue", l);

    a_steer_q1 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[Q_INT1][l] |-> CLS_PORT_ALUMD[i_wr_uop[l].cls])
    else $error("lane %0d writes a class queue 1 cannot issue", l);

    a_steer_pc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[Q_INT1][l] |-> !i_wr_uop[l].pc_used)
    else $error("lane %0d writes a micro-op that reads its pc into queue 1", l);
  end

  a_pc_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alubr_pc_busy |-> !sel_valid[Q_INT0][1])
  else $error("alu/br port selected while the pc copy is busy");

  a_md_wake_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mul_wake && sel_wake[Q_INT1][1].valid))
  else $error("two wakeups on the alu/mul/div slot");
`endif

endmodule
