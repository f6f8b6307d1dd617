module wb_iq_fp_write
  import wb_pkg::*;
#(
    localparam int DEPTH      = IQ_FP_DEPTH,
    localparam int BANKS      = IQ_FP_BANKS,
    localparam int BANK_DEPTH = IQ_FP_BANK_DEPTH,
    localparam int CNT_W      = IQ_FP_CNT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // lanes from D2
    input logic    [RENAME_W-1:0] i_wr_valid,
    input iq_uop_t [RENAME_W-1:0] i_wr_uop,

    // wakeups of the write cycle
    input wake_t   [NUM_WAKE-1:0] i_wake,
    input poison_t                i_poison_kill,
    input poison_t                i_poison_clear,

    // occupied entries
    input logic [DEPTH-1:0] i_valid,

    // entries written, per lane in lane order and merged
    output logic [RENAME_W-1:0][DEPTH-1:0] o_wr_lane,
    output logic [   DEPTH-1:0]            o_wr_any,

    // one write bus per bank
    output iq_fp_entry_t [BANKS-1:0]              o_bank_entry,
    output logic         [BANKS-1:0][NUM_SRC-1:0] o_bank_ready,
    output poison_t      [BANKS-1:0][NUM_SRC-1:0] o_bank_poison,

    output logic [CNT_W-1:0] o_free_cnt
);

  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_CNT_W = $clog2(BANK_DEPTH + 1);
  localparam int PAR_W = $bits(iq_fp_body_t) + 1;

  // only source 0 can name an integer register, so sources 1 and 2 watch the FP slots alone
  function automatic logic [NUM_WAKE-1:0] src_wake_en(int s);
    return (s == 0) ? (WAKE_INT_EN | WAKE_FP_EN) : WAKE_FP_EN;
  endfunction

  function automatic logic wake_hit(wake_t [NUM_WAKE-1:0] wake, int s, ptag_t tag);
    return wake_live(wake, src_wake_en(s), tag);
  endfunction

  function automatic poison_t wake_poison(wake_t [NUM_WAKE-1:0] wake, int s, ptag_t tag);
    return wake_poison_of(wake, src_wake_en(s) & WAKE_POISON_EN, tag);
  endfunction

  // bank state for this cycle's writes, taken from flops
  logic    [   BANKS-1:0][BANK_DEPTH-1:0] pick_r;
  logic    [   BANKS-1:0][    BANK_W-1:0] pos_r;
  logic    [   CNT_W-1:0]                 free_cnt_r;

  // lane steering
  logic    [RENAME_W-1:0][    BANK_W-1:0] rank;
  logic    [RENAME_W-1:0]                 lane_go;
  logic    [   BANKS-1:0][  RENAME_W-1:0] bank_lane;
  logic    [   BANKS-1:0]                 bank_we;
  iq_uop_t [   BANKS-1:0]                 bank_uop;

  // the n-th valid lane goes to the bank of rank n, a killed lane keeps its place
  always_comb begin
    logic [BANK_W-1:0] count;
    count = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      rank[l] = count;
      lane_go[l] = i_wr_valid[l] && !kill_hit(i_kill, i_wr_uop[l].tid, i_wr_uop[l].seq);
      count += BANK_W'(i_wr_valid[l]);
    end

    for (int b = 0; b < BANKS; b++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        bank_lane[b][l] = i_wr_valid[l] && (rank[l] == pos_r[b]);
      end
      bank_we[b] = |(bank_lane[b] & lane_go);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic parity;

    wb_iq_mux #(
        .DEPTH(RENAME_W),
        .WIDTH($bits(iq_uop_t))
    ) u_lane_mux (
        .i_sel (bank_lane[b]),
        .i_data(i_wr_uop),
        .o_data(bank_uop[b])
    );

    always_comb begin
      o_bank_entry[b].body.tid = bank_uop[b].tid;
      o_bank_entry[b].body.rob = bank_uop[b].rob;
      o_bank_entry[b].body.seq = bank_uop[b].seq;
      o_bank_entry[b].body.cls = bank_uop[b].cls;
      o_bank_entry[b].body.ctrl = bank_uop[b].ctrl;
      o_bank_entry[b].body.imm = bank_uop[b].imm;
      o_bank_entry[b].body.src_valid = bank_uop[b].src_valid;
      o_bank_entry[b].body.src = bank_uop[b].src;
      o_bank_entry[b].body.dst_valid = bank_uop[b].dst_valid;
      o_bank_entry[b].body.dst = bank_uop[b].dst;
      o_bank_entry[b].at_head = bank_uop[b].at_head;
      o_bank_entry[b].parity = parity;
    end

    wb_parity #(
        .WIDTH(PAR_W)
    ) u_parity (
        .i_data  ({o_bank_entry[b].body, o_bank_entry[b].at_head}),
        .o_parity(parity)
    );

    // sources against the write cycle's wakeups and poison broadcasts
    if (LOAD_SPEC_EN) begin : g_spec
      always_comb begin
        for (int s = 0; s < NUM_SRC; s++) begin
          if (!bank_uop[b].src_valid[s]) begin
            o_bank_ready[b][s]  = 1'b1;
            o_bank_poison[b][s] = '0;
          end else if (wake_hit(i_wake, s, bank_uop[b].src[s])) begin
            o_bank_ready[b][s] = !(|(wake_poison(i_wake, s, bank_uop[b].src[s]) & i_poison_kill));
            o_bank_poison[b][s] = o_bank_ready[b][s] ?
                wake_poison(i_wake, s, bank_uop[b].src[s]) & ~i_poison_clear : '0;
          end else begin
            o_bank_ready[b][s] = bank_uop[b].src_ready[s]
                                 && !(|(bank_uop[b].src_poison[s] & i_poison_kill));
            o_bank_poison[b][s] = o_bank_ready[b][s] ?
                bank_uop[b].src_poison[s] & ~i_poison_clear : '0;
          end
        end
      end
    end else begin : g_no_spec
      always_comb begin
        for (int s = 0; s < NUM_SRC; s++) begin
          o_bank_ready[b][s] = !bank_uop[b].src_valid[s] || bank_uop[b].src_ready[s] ||
              wake_hit(i_wake, s, bank_uop[b].src[s]);
          o_bank_poison[b][s] = '0;
        end
      end
    end
  end

  // entry write enables, each bank writes only its own rows
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < BANK_DEPTH; k++) begin
        o_wr_any[b*BANK_DEPTH+k] = bank_we[b] && pick_r[b][k];
        for (int l = 0; l < RENAME_W; l++) begin
          o_wr_lane[l][b*BANK_DEPTH+k] = bank_lane[b][l] && lane_go[l] && pick_r[b][k];
        end
      end
    end
  end

  // bank state for the next cycle. frees of this cycle are left out to keep the select path
  // out of these flops, which only makes the count low for one cycle.
  logic [     DEPTH-1:0]                 view;
  logic [     BANKS-1:0][BANK_CNT_W-1:0] bank_free;
  logic [     BANKS-1:0][BANK_DEPTH-1:0] pick_nxt;
  logic [     BANKS-1:0][    BANK_W-1:0] pos_nxt;
  logic [BANK_CNT_W-1:0]                 min_free;
  logic [     CNT_W-1:0]                 free_cnt_nxt;

  always_comb begin
    view = i_valid | o_wr_any;
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_DEPTH-1:0] open;
      logic [BANK_DEPTH-1:0] below;
      open = ~view[b*BANK_DEPTH+:BANK_DEPTH];
      bank_free[b] = BANK_CNT_W'($countones(open));
      below = '0;
      for (int k = 0; k < BANK_DEPTH; k++) begin
        pick_nxt[b][k] = open[k] && !(|below);
        below[k] = open[k];
      end
    end

    // banks ranked by free entries, most first, lower index on a tie
    for (int b = 0; b < BANKS; b++) begin
      pos_nxt[b] = '0;
      for (int c = 0; c < BANKS; c++) begin
        if (c != b) begin
          pos_nxt[b] += BANK_W'((bank_free[c] > bank_free[b])
                                || ((bank_free[c] == bank_free[b]) && (c < b)));
        end
      end
    end

    // with lanes always placed in the banks that have the most room, any sequence of groups
    // that totals no more than this count fits
    min_free = bank_free[0];
    for (int b = 1; b < BANKS; b++) begin
      if (bank_free[b] < min_free) begin
        min_free = bank_free[b];
      end
    end
    free_cnt_nxt = '0;
    for (int b = 0; b < BANKS; b++) begin
      free_cnt_nxt += (bank_free[b] > min_free) ? CNT_W'(min_free) + CNT_W'(1) : CNT_W'(min_free);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cnt_r <= CNT_W'(DEPTH);
      for (int b = 0; b < BANKS; b++) begin
        pick_r[b] <= BANK_DEPTH'(1);
        pos_r[b]  <= BANK_W'(b);
      end
    end else begin
      free_cnt_r <= free_cnt_nxt;
      pick_r <= pick_nxt;
      pos_r <= pos_nxt;
    end
  end

  assign o_free_cnt = free_cnt_r;

  // fields the scheduler does not keep
  logic unused;
  always_comb begin
    unused = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      unused ^= ^bank_uop[b].pc;
      if (!LOAD_SPEC_EN) begin
        unused ^= ^{bank_uop[b].src_poison, i_poison_kill, i_poison_clear};
      end
    end
  end

`ifndef SYNTHESIS
  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      i_wr_valid
  ) <= int'(free_cnt_r))
  else $error("write of more lanes than the free count allows");

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_chk
    a_pick_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_we[b] |-> $onehot(
        pick_r[b]
    ) && ((pick_r[b] & i_valid[b*BANK_DEPTH+:BANK_DEPTH]) == '0))
    else $error("bank %0d writes without a free entry", b);

    a_one_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_lane[b]))
    else $error("two lanes steered to bank %0d", b);
  end

  for (genvar l = 0; l < RENAME_W; l++) begin : g_lane_chk
    a_lane_placed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_go[l] |-> $onehot(o_wr_lane[l]))
    else $error("lane %0d found no entry", l);

    a_int_source_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid[l] |->
        (!i_wr_uop[l].src_valid[1] || i_wr_uop[l].src[1][PTAG_W-1])
        && (!i_wr_uop[l].src_valid[2] || i_wr_uop[l].src[2][PTAG_W-1]))
    else $error("lane %0d names an integer register in source 1 or 2", l);
  end
`endif

endmodule
