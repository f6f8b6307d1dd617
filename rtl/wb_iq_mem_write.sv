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

    // wakeup and poison of the D2 cycle
    input wake_t   [NUM_WAKE-1:0] i_wake,
    input poison_t                i_poison_kill,
    input poison_t                i_poison_clear,

    // entries held or in flight
    input logic [DEPTH-1:0] i_taken,

    output logic         [    DEPTH-1:0]              o_wr_any,
    output logic         [ RENAME_W-1:0][  DEPTH-1:0] o_lane_wr,
    output iq_mem_body_t [NUM_BANKS-1:0]              o_bank_body,
    output logic         [NUM_BANKS-1:0]              o_bank_parity,
    output logic         [NUM_BANKS-1:0][NUM_SRC-1:0] o_bank_ready,
    output poison_t      [NUM_BANKS-1:0][NUM_SRC-1:0] o_bank_poison,

    // room of the bank fill order, and free entries
    output logic [CNT_W-1:0] o_room,
    output logic [CNT_W-1:0] o_free
);

  logic     [ RENAME_W-1:0]              wr_en;
  iq_lane_t [ RENAME_W-1:0]              lane;
  iq_lane_t [NUM_BANKS-1:0]              bank_lane;
  ptag_t    [NUM_BANKS-1:0][NUM_SRC-1:0] bank_tag;
  logic     [NUM_BANKS-1:0][NUM_SRC-1:0] bank_hit;
  poison_t  [NUM_BANKS-1:0][NUM_SRC-1:0] bank_woken;
  logic     [    DEPTH-1:0]              view;
  logic     [    DEPTH-1:0]              view_r;
  logic     [ RENAME_W-1:0][  DEPTH-1:0] claim;
  logic     [    DEPTH-1:0]              claim_any;

  // lanes as written
  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      wr_en[l] = i_wr_valid[l] && !kill_hit(i_kill, i_wr_uop[l].tid, i_wr_uop[l].seq);
      lane[l]  = iq_lane_of(i_wr_uop[l]);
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
      .WIDTH     ($bits(iq_lane_t)),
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

  // wakeups of the D2 cycle on the bank images
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_tag[b] = bank_lane[b].src;
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src_wake
    ptag_t   [NUM_BANKS-1:0] tag;
    logic    [NUM_BANKS-1:0] hit;
    // a killed slot wakes nothing here, so this output is always 0
    // verilator lint_off UNUSEDSIGNAL
    logic    [NUM_BANKS-1:0] killed;
    // verilator lint_on UNUSEDSIGNAL
    poison_t [NUM_BANKS-1:0] woken;

    always_comb begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        tag[b] = bank_tag[b][s];
        bank_hit[b][s] = hit[b];
        bank_woken[b][s] = woken[b];
      end
    end

    wb_iq_wake #(
        .NUM_TAGS (NUM_BANKS),
        .WAKE_EN  (mem_src_wake_en(s)),
        .INT_ONLY (1'b0),
        .KILL_DROP(1'b1)
    ) u_wake (
        .i_wake        (i_wake),
        .i_poison_kill (i_poison_kill),
        .i_poison_clear(i_poison_clear),
        .i_tag         (tag),
        .o_hit         (hit),
        .o_killed      (killed),
        .o_poison      (woken)
    );
  end

  // bank images
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic parity;

    always_comb begin
      o_bank_body[b].tid = bank_lane[b].tid;
      o_bank_body[b].rob = bank_lane[b].rob;
      o_bank_body[b].seq = bank_lane[b].seq;
      o_bank_body[b].cls = bank_lane[b].cls;
      o_bank_body[b].ctrl = bank_lane[b].ctrl;
      o_bank_body[b].imm = bank_lane[b].imm;
      o_bank_body[b].src_valid = bank_lane[b].src_valid;
      o_bank_body[b].src = bank_lane[b].src;
      if (!FP_EN) begin
        o_bank_body[b].src_valid[SRC_FP_ONLY] = 1'b0;
        o_bank_body[b].src[SRC_FP_ONLY] = '0;
      end
      o_bank_body[b].dst_valid = bank_lane[b].dst_valid;
      o_bank_body[b].dst = bank_lane[b].dst;
      o_bank_body[b].at_head = bank_lane[b].at_head || (bank_lane[b].cls == CL_FENCE);
      o_bank_parity[b] = parity;

      for (int s = 0; s < NUM_SRC; s++) begin
        if (!o_bank_body[b].src_valid[s]) begin
          o_bank_ready[b][s]  = 1'b1;
          o_bank_poison[b][s] = '0;
        end else if (bank_hit[b][s]) begin
          o_bank_ready[b][s]  = 1'b1;
          o_bank_poison[b][s] = bank_woken[b][s];
        end else begin
          o_bank_ready[b][s] = bank_lane[b].src_ready[s]
                             && !(|(bank_lane[b].src_poison[s] & i_poison_kill));
          o_bank_poison[b][s] = o_bank_ready[b][s] ?
              bank_lane[b].src_poison[s] & ~i_poison_clear : '0;
        end
      end
    end

    wb_parity #(
        .WIDTH($bits(iq_mem_body_t))
    ) u_parity (
        .i_data  (o_bank_body[b]),
        .o_parity(parity)
    );
  end

  // the pc is not sent on memory ports
  // verilator lint_off UNUSEDSIGNAL
  logic unused_pc;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_pc = ^i_wr_uop;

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

  a_view_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_taken & ~view_r) == '0)
  else $error("a held entry is missing from the write view");
`endif

endmodule
