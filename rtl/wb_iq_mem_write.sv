module wb_iq_mem_write
  import wb_pkg::*;
#(
    parameter  int DEPTH     = IQ_MEM_DEPTH,
    localparam int NUM_BANKS = RENAME_W,
    localparam int CNT_W     = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // D2 lanes
    input logic    [RENAME_W-1:0] i_wr_valid,
    input iq_uop_t [RENAME_W-1:0] i_wr_uop,

    // entries held or in flight
    input logic [DEPTH-1:0] i_taken,

    output logic         [    DEPTH-1:0]              o_wr_any,
    output logic         [ RENAME_W-1:0][  DEPTH-1:0] o_lane_wr,
    output iq_mem_body_t [NUM_BANKS-1:0]              o_bank_body,
    output logic         [NUM_BANKS-1:0][NUM_SRC-1:0] o_bank_ready,
    output poison_t      [NUM_BANKS-1:0][NUM_SRC-1:0] o_bank_poison,
    output logic         [NUM_BANKS-1:0]              o_bank_state_par,

    // room of the bank fill order, and free entries
    output logic [CNT_W-1:0] o_room,
    output logic [CNT_W-1:0] o_free
);

  // without FP registers src[2] is never valid and every tag is an integer tag
  localparam int MEM_SRCS = FP_EN ? NUM_SRC : SRC_FP_ONLY;
  localparam int TAG_W = FP_EN ? PTAG_W : PTAG_W - 1;

  // the lane as the banks need it
  typedef struct packed {
    tid_t                           tid;
    rob_idx_t                       rob;
    seq_t                           seq;
    uop_class_e                     cls;
    logic [CTRL_W-1:0]              ctrl;
    logic [IMM_W-1:0]               imm;
    logic [MEM_SRCS-1:0]            src_valid;
    logic [MEM_SRCS-1:0][TAG_W-1:0] src;
    logic [MEM_SRCS-1:0]            src_ready;
    poison_t [MEM_SRCS-1:0]         src_poison;
    logic                           dst_valid;
    ptag_t                          dst;
    logic                           at_head;
    logic                           state_par;
  } lane_t;

  logic  [ RENAME_W-1:0]            wr_en;
  lane_t [ RENAME_W-1:0]            lane;
  lane_t [NUM_BANKS-1:0]            bank_lane;
  logic  [    DEPTH-1:0]            view;
  logic  [    DEPTH-1:0]            view_r;
  logic  [ RENAME_W-1:0][DEPTH-1:0] claim;
  logic  [    DEPTH-1:0]            claim_any;

  // lanes as written
  always_comb begin
    logic [MEM_SRCS-1:0] ready;
    for (int l = 0; l < RENAME_W; l++) begin
      wr_en[l] = i_wr_valid[l] && !kill_hit(i_kill, i_wr_uop[l].tid, i_wr_uop[l].seq);
      lane[l].tid = (NUM_THREADS > 1) ? i_wr_uop[l].tid : '0;
      lane[l].rob = i_wr_uop[l].rob;
      lane[l].seq = i_wr_uop[l].seq;
      lane[l].cls = i_wr_uop[l].cls;
      lane[l].ctrl = i_wr_uop[l].ctrl;
      lane[l].imm = i_wr_uop[l].imm;
      for (int s = 0; s < MEM_SRCS; s++) begin
        lane[l].src_valid[s] = i_wr_uop[l].src_valid[s];
        lane[l].src[s] = i_wr_uop[l].src[s][TAG_W-1:0];
        lane[l].src_ready[s] = i_wr_uop[l].src_ready[s];
        lane[l].src_poison[s] = i_wr_uop[l].src_poison[s];
      end
      lane[l].dst_valid = i_wr_uop[l].dst_valid;
      lane[l].dst = i_wr_uop[l].dst;
      lane[l].at_head = i_wr_uop[l].at_head;

      // State parity of the written entry with its valid bit, which reset keeps low. It is
      // formed in the lane, ahead of the bank steering, because the ready bits arrive late.
      for (int s = 0; s < MEM_SRCS; s++) begin
        ready[s] = !i_wr_uop[l].src_valid[s] || i_wr_uop[l].src_ready[s];
      end
      lane[l].state_par = (i_wr_uop[l].cls != CL_STORE) ^ (^ready) ^ i_rst_n;
    end
  end

  // Picks, ranks and counts see an entry freed by issue, report or kill one cycle late, so
  // the select and the reports stay out of the room flops. The entry picked by a lane that
  // a kill drops in D2 is counted as taken for one cycle too, which keeps the kill compare
  // off the room path.
  assign view = i_taken | claim_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_r <= '0;
    end else begin
      view_r <= view;
    end
  end

  // lane to bank steering and free entry picks, entry e in bank e mod 4
  wb_iq_bank_write #(
      .DEPTH     (DEPTH),
      .NUM_WR    (RENAME_W),
      .NUM_BANKS (NUM_BANKS),
      .WIDTH     ($bits(lane_t)),
      .INTERLEAVE(1'b1)
  ) u_bank_write (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (i_wr_valid),
      .i_wr_en    (i_wr_valid),
      .i_wr_data  (lane),
      .i_valid    (view_r),
      .i_valid_nxt(view),
      .o_wr_lane  (claim),
      .o_wr_any   (claim_any),
      .o_bank_data(bank_lane),
      .o_room     (o_room),
      .o_free     (o_free)
  );

  // entries written, without the lanes a kill drops
  always_comb begin
    o_wr_any = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      o_lane_wr[l] = wr_en[l] ? claim[l] : '0;
      o_wr_any |= o_lane_wr[l];
    end
  end

  // bank images
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    always_comb begin
      o_bank_body[b].tid = bank_lane[b].tid;
      o_bank_body[b].rob = bank_lane[b].rob;
      o_bank_body[b].seq = bank_lane[b].seq;
      o_bank_body[b].cls = bank_lane[b].cls;
      o_bank_body[b].ctrl = bank_lane[b].ctrl;
      o_bank_body[b].imm = bank_lane[b].imm;
      o_bank_body[b].src_valid = '0;
      o_bank_body[b].src = '0;
      for (int s = 0; s < MEM_SRCS; s++) begin
        o_bank_body[b].src_valid[s] = bank_lane[b].src_valid[s];
        o_bank_body[b].src[s] = ptag_t'(bank_lane[b].src[s]);
      end
      o_bank_body[b].dst_valid = bank_lane[b].dst_valid;
      o_bank_body[b].dst = bank_lane[b].dst;
      o_bank_body[b].at_head = bank_lane[b].at_head || (bank_lane[b].cls == CL_FENCE);

      o_bank_state_par[b] = bank_lane[b].state_par;

      o_bank_ready[b] = '1;
      o_bank_poison[b] = '0;
      for (int s = 0; s < MEM_SRCS; s++) begin
        o_bank_ready[b][s]  = !bank_lane[b].src_valid[s] || bank_lane[b].src_ready[s];
        o_bank_poison[b][s] = bank_lane[b].src_valid[s] ? bank_lane[b].src_poison[s] : '0;
      end
    end
  end

  // the pc is not sent on memory ports, and src[2] and the tag domain bit need FP
  // verilator lint_off UNUSEDSIGNAL
  logic unused_uop;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_uop = ^i_wr_uop;

`ifndef SYNTHESIS
  // src[2] names an FP register, so it is never valid without the FP domain
  for (genvar l = 0; l < RENAME_W; l++) begin : g_lane_chk
    logic fp_ok;

    assign fp_ok = FP_EN ? i_wr_uop[l].src[SRC_FP_ONLY][PTAG_W-1] : 1'b0;

    a_fp_only_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_valid[l] && i_wr_uop[l].src_valid[SRC_FP_ONLY] && !fp_ok))
    else $error("lane %0d names a non-FP register in src[2]", l);
  end

  // every tag is an integer tag without the FP domain
  if (!FP_EN) begin : g_int_chk
    for (genvar l = 0; l < RENAME_W; l++) begin : g_lane
      for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
        a_int_tag :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(i_wr_valid[l] && i_wr_uop[l].src_valid[s] && i_wr_uop[l].src[s][PTAG_W-1]))
        else $error("lane %0d src %0d names an FP register", l, s);
      end
    end
  end

  a_view_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_taken & ~view_r) == '0)
  else $error("a held entry is missing from the write view");
`endif

endmodule
