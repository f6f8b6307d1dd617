module wb_iq_fp_write
  import wb_pkg::*;
#(
    localparam int DEPTH = IQ_FP_DEPTH,
    localparam int BANKS = IQ_FP_BANKS,
    localparam int CNT_W = IQ_FP_CNT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // lanes from D2
    input logic    [RENAME_W-1:0] i_wr_valid,
    input iq_uop_t [RENAME_W-1:0] i_wr_uop,

    // occupied entries
    input logic [DEPTH-1:0] i_valid,

    // entries written, per lane in lane order and merged
    output logic [RENAME_W-1:0][DEPTH-1:0] o_wr_lane,
    output logic [   DEPTH-1:0]            o_wr_any,

    // one write bus per bank
    output iq_fp_entry_t [BANKS-1:0]              o_bank_entry,
    output logic         [BANKS-1:0][NUM_SRC-1:0] o_bank_ready,
    output poison_t      [BANKS-1:0][NUM_SRC-1:0] o_bank_poison,

    // room of the bank fill order, and free entries
    output logic [CNT_W-1:0] o_free_cnt,
    output logic [CNT_W-1:0] o_free_entries
);

  localparam int PAR_W = $bits(iq_fp_body_t) + 1;

  logic     [RENAME_W-1:0]            lane_go;
  iq_lane_t [RENAME_W-1:0]            lane;
  iq_lane_t [   BANKS-1:0]            bank_lane;
  logic     [   DEPTH-1:0]            view;
  logic     [   DEPTH-1:0]            view_r;
  logic     [RENAME_W-1:0][DEPTH-1:0] claim;
  logic     [   DEPTH-1:0]            claim_any;

  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      lane_go[l] = i_wr_valid[l] && !kill_hit(i_kill, i_wr_uop[l].tid, i_wr_uop[l].seq);
      lane[l] = iq_lane_of(i_wr_uop[l]);
    end
  end

  // picks, ranks and counts leave out this cycle's frees to keep the select path out of
  // their flops, so an entry that leaves is written again two cycles later at the earliest.
  // an entry picked by a lane that a kill drops counts as taken for one cycle, which keeps
  // the kill compare off the room path.
  assign view = i_valid | claim_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_r <= '0;
    end else begin
      view_r <= view;
    end
  end

  // lane to bank steering and free entry picks, bank b holds entries 8b to 8b + 7
  wb_iq_bank_write #(
      .DEPTH     (DEPTH),
      .NUM_WR    (RENAME_W),
      .NUM_BANKS (BANKS),
      .WIDTH     ($bits(iq_lane_t)),
      .INTERLEAVE(1'b0)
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
      .o_room     (o_free_cnt),
      .o_free     (o_free_entries)
  );

  // entries written, without the lanes a kill drops
  always_comb begin
    o_wr_any = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      o_wr_lane[l] = lane_go[l] ? claim[l] : '0;
      o_wr_any |= o_wr_lane[l];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic parity;

    always_comb begin
      o_bank_entry[b].body.tid = bank_lane[b].tid;
      o_bank_entry[b].body.rob = bank_lane[b].rob;
      o_bank_entry[b].body.seq = bank_lane[b].seq;
      o_bank_entry[b].body.cls = bank_lane[b].cls;
      o_bank_entry[b].body.ctrl = bank_lane[b].ctrl;
      o_bank_entry[b].body.imm = bank_lane[b].imm;
      o_bank_entry[b].body.src_valid = bank_lane[b].src_valid;
      o_bank_entry[b].body.src = bank_lane[b].src;
      o_bank_entry[b].body.dst_valid = bank_lane[b].dst_valid;
      o_bank_entry[b].body.dst = bank_lane[b].dst;
      o_bank_entry[b].at_head = bank_lane[b].at_head;
      o_bank_entry[b].parity = parity;
    end

    wb_parity #(
        .WIDTH(PAR_W)
    ) u_parity (
        .i_data  ({o_bank_entry[b].body, o_bank_entry[b].at_head}),
        .o_parity(parity)
    );

    // sources with the ready table read of the write cycle
    always_comb begin
      for (int s = 0; s < NUM_SRC; s++) begin
        o_bank_ready[b][s] = !bank_lane[b].src_valid[s] || bank_lane[b].src_ready[s];
        o_bank_poison[b][s] = (LOAD_SPEC_EN && bank_lane[b].src_valid[s]) ?
            bank_lane[b].src_poison[s] : '0;
      end
    end
  end

  // fields the scheduler does not keep
  logic unused;
  always_comb begin
    unused = 1'b0;
    for (int l = 0; l < RENAME_W; l++) begin
      unused ^= ^i_wr_uop[l].pc;
    end
    if (!LOAD_SPEC_EN) begin
      unused ^= ^bank_lane;
    end
  end

`ifndef SYNTHESIS
  a_view_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid & ~view_r) == '0)
  else $error("an occupied entry is missing from the write view");

  for (genvar l = 0; l < RENAME_W; l++) begin : g_lane_chk
    a_int_source_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid[l] |->
        (!i_wr_uop[l].src_valid[1] || i_wr_uop[l].src[1][PTAG_W-1])
        && (!i_wr_uop[l].src_valid[2] || i_wr_uop[l].src[2][PTAG_W-1]))
    else $error("lane %0d names an integer register in source 1 or 2", l);
  end
`endif

endmodule
