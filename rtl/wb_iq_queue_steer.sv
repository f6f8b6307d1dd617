module wb_iq_queue_steer
  import wb_pkg::*;
#(
    parameter  int DEPTH      = IQ_INT_DEPTH,
    parameter  int NUM_WR     = RENAME_W,
    parameter  int WIDTH      = 8,
    localparam int NUM_BANKS  = IQ_INT_BANKS,
    localparam int BANK_DEPTH = DEPTH / NUM_BANKS,
    localparam int BANK_W     = $clog2(NUM_BANKS),
    localparam int CNT_W      = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // lanes from D2, lane 0 oldest
    input logic [NUM_WR-1:0]            i_wr_valid,
    input logic [NUM_WR-1:0]            i_wr_en,
    input logic [NUM_WR-1:0][WIDTH-1:0] i_wr_data,

    // entry state
    input logic [DEPTH-1:0] i_valid,
    input logic [DEPTH-1:0] i_valid_nxt,

    // one write port per entry
    output logic [   NUM_WR-1:0][DEPTH-1:0] o_wr_sel,
    output logic [    DEPTH-1:0]            o_wr_any,
    output logic [NUM_BANKS-1:0][WIDTH-1:0] o_bank_data,

    // writes that will fit, in lane order
    output logic [CNT_W-1:0] o_free_cnt
);

  logic [BANK_W-1:0] ptr_r;
  logic [BANK_W-1:0] ptr_nxt;
  logic [NUM_WR-1:0][BANK_W-1:0] lane_bank;
  logic [NUM_BANKS-1:0][NUM_WR-1:0] bank_lane;
  logic [NUM_BANKS-1:0] bank_we;
  logic [NUM_BANKS-1:0][BANK_DEPTH-1:0] bank_pick;
  logic [CNT_W-1:0] free_nxt;
  logic [CNT_W-1:0] free_cnt_r;

  // the n-th writing lane of the group goes to bank ptr + n
  always_comb begin
    logic [BANK_W-1:0] rank;
    rank = '0;
    for (int l = 0; l < NUM_WR; l++) begin
      lane_bank[l] = ptr_r + rank;
      rank += BANK_W'(i_wr_valid[l]);
    end
    ptr_nxt = ptr_r + rank;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else begin
      ptr_r <= ptr_nxt;
    end
  end

  // lane to bank steering, then the lowest free entry of the bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [BANK_DEPTH-1:0] free;

      logic [LANE_W-1:0] lane_index;

      lane_index = '0;
      for (int l = 0; l < NUM_WR; l++) begin
        bank_lane[b][l] = i_wr_en[l] && (lane_bank[l] == BANK_W'(b));
        if (i_wr_valid[l] && (lane_bank[l] == BANK_W'(b))) begin
          lane_index = LANE_W'(l);
        end
      end
      o_bank_data[b] = i_wr_data[lane_index];
      bank_we[b] = |bank_lane[b];

      free = ~i_valid[b*BANK_DEPTH+:BANK_DEPTH];
      for (int i = 0; i < BANK_DEPTH; i++) begin
        bank_pick[b][i] = free[i] && !(|(free & ((BANK_DEPTH'(1) << i) - BANK_DEPTH'(1))));
      end
    end

    for (int l = 0; l < NUM_WR; l++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        o_wr_sel[l][b*BANK_DEPTH+:BANK_DEPTH] = bank_lane[b][l] ? bank_pick[b] : '0;
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      o_wr_any[b*BANK_DEPTH+:BANK_DEPTH] = bank_we[b] ? bank_pick[b] : '0;
    end
  end

  // bank b takes writes b - ptr, b - ptr + 4, ..., so the next n writes fit while
  // n <= 4 * free(b) + (b - ptr) for every bank
  always_comb begin
    logic [CNT_W+1:0] fit;
    logic [CNT_W+1:0] least;
    least = '1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      fit = ((CNT_W + 2)'($countones(~i_valid_nxt[b*BANK_DEPTH+:BANK_DEPTH])) << BANK_W) +
          (CNT_W + 2)'(BANK_W'(BANK_W'(b) - ptr_nxt));
      if (fit < least) begin
        least = fit;
      end
    end
    free_nxt = CNT_W'(least);
  end

  assign o_free_cnt = free_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cnt_r <= CNT_W'(DEPTH);
    end else begin
      free_cnt_r <= free_nxt;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH % NUM_BANKS == 0 && NUM_WR == NUM_BANKS)
    else $error("queue depth must split into one bank per write lane");
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_chk
    a_bank_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_we[b] |-> (~i_valid[b*BANK_DEPTH+:BANK_DEPTH] != '0))
    else $error("write into full bank %0d", b);
  end
`endif

endmodule
