module wb_iq_mem_write
  import wb_pkg::*;
#(
    parameter  int DEPTH     = IQ_MEM_DEPTH,
    localparam int NUM_BANKS = RENAME_W,
    localparam int BANK_W    = $clog2(NUM_BANKS)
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

    input logic [DEPTH-1:0] i_alloc_ok,

    output logic         [   BANK_W-1:0]              o_wr_ptr_nxt,
    output logic         [    DEPTH-1:0]              o_wr_any,
    output logic         [ RENAME_W-1:0][  DEPTH-1:0] o_lane_wr,
    output iq_mem_body_t [NUM_BANKS-1:0]              o_bank_body,
    output logic         [NUM_BANKS-1:0]              o_bank_parity,
    output logic         [NUM_BANKS-1:0][NUM_SRC-1:0] o_bank_ready,
    output poison_t      [NUM_BANKS-1:0][NUM_SRC-1:0] o_bank_poison
);

  localparam int BANK_DEPTH = DEPTH / NUM_BANKS;
  localparam int RANK_W = $clog2(RENAME_W + 1);

  logic    [ RENAME_W-1:0]             wr_en;
  logic    [ RENAME_W-1:0][BANK_W-1:0] lane_bank;
  logic    [   BANK_W-1:0]             wr_ptr_r;
  logic    [NUM_BANKS-1:0][LANE_W-1:0] bank_lane;
  iq_uop_t [NUM_BANKS-1:0]             bank_uop;
  wake_t   [ NUM_WAKE-1:0]             wake_ok;
  logic    [NUM_BANKS-1:0]             bank_wr;
  logic    [NUM_BANKS-1:0][ DEPTH-1:0] bank_pick;

  // write steering, the n-th writing lane goes to bank (pointer + n)
  always_comb begin
    logic [RANK_W-1:0] rank;
    rank = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      wr_en[l] = i_wr_valid[l] && !kill_hit(i_kill, i_wr_uop[l].tid, i_wr_uop[l].seq);
      lane_bank[l] = BANK_W'(wr_ptr_r + BANK_W'(rank));
      rank += RANK_W'(wr_en[l]);
    end
    o_wr_ptr_nxt = BANK_W'(wr_ptr_r + BANK_W'(rank));

    bank_wr = '0;
    bank_lane = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        if (wr_en[l] && (lane_bank[l] == BANK_W'(b))) begin
          bank_wr[b]   = 1'b1;
          bank_lane[b] = LANE_W'(l);
        end
      end
    end
  end

  // lowest free entry of each bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic found;
      found = 1'b0;
      bank_pick[b] = '0;
      for (int j = 0; j < BANK_DEPTH; j++) begin
        if (i_alloc_ok[j*NUM_BANKS+b] && !found) begin
          bank_pick[b][j*NUM_BANKS+b] = 1'b1;
          found = 1'b1;
        end
      end
    end

    o_wr_any = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_wr_any |= bank_wr[b] ? bank_pick[b] : '0;
    end
    for (int l = 0; l < RENAME_W; l++) begin
      o_lane_wr[l] = wr_en[l] ? bank_pick[lane_bank[l]] : '0;
    end
  end

  // bank images, with the D2 cycle's wakeups and poison applied
  assign wake_ok = wake_alive(i_wake, i_poison_kill);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic parity;

    assign bank_uop[b] = i_wr_uop[bank_lane[b]];

    always_comb begin
      o_bank_body[b].tid = bank_uop[b].tid;
      o_bank_body[b].rob = bank_uop[b].rob;
      o_bank_body[b].seq = bank_uop[b].seq;
      o_bank_body[b].cls = bank_uop[b].cls;
      o_bank_body[b].ctrl = bank_uop[b].ctrl;
      o_bank_body[b].imm = bank_uop[b].imm;
      o_bank_body[b].src_valid = bank_uop[b].src_valid;
      o_bank_body[b].src = bank_uop[b].src;
      o_bank_body[b].dst_valid = bank_uop[b].dst_valid;
      o_bank_body[b].dst = bank_uop[b].dst;
      o_bank_body[b].at_head = bank_uop[b].at_head || (bank_uop[b].cls == CL_FENCE);
      o_bank_parity[b] = parity;

      for (int s = 0; s < NUM_SRC; s++) begin
        if (!bank_uop[b].src_valid[s]) begin
          o_bank_ready[b][s]  = 1'b1;
          o_bank_poison[b][s] = '0;
        end else if (wake_live(wake_ok, mem_src_wake_en(s), bank_uop[b].src[s])) begin
          o_bank_ready[b][s] = 1'b1;
          o_bank_poison[b][s] =
              wake_poison_of(wake_ok, mem_src_wake_en(s), bank_uop[b].src[s]) & ~i_poison_clear;
        end else begin
          o_bank_ready[b][s] = bank_uop[b].src_ready[s]
                             && !(|(bank_uop[b].src_poison[s] & i_poison_kill));
          o_bank_poison[b][s] = o_bank_ready[b][s] ? bank_uop[b].src_poison[s] & ~i_poison_clear : '0;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
    end else begin
      wr_ptr_r <= o_wr_ptr_nxt;
    end
  end


  // the pc is not sent on memory ports
  // verilator lint_off UNUSEDSIGNAL
  logic unused_pc;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_pc = ^i_wr_uop;

`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_room_chk
    a_write_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_wr[b] |-> (bank_pick[b] != '0))
    else $error("write into full bank %0d", b);
  end
`endif

endmodule
