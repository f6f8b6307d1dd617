module wb_iq_bank_write #(
    parameter  int DEPTH      = 24,
    parameter  int NUM_WR     = 4,
    parameter  int NUM_BANKS  = 4,
    parameter  int WIDTH      = 8,
    parameter  bit INTERLEAVE = 1'b0,
    localparam int BANK_DEPTH = DEPTH / NUM_BANKS,
    localparam int CNT_W      = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // lanes from D2, lane 0 oldest
    input logic [NUM_WR-1:0]            i_wr_valid,
    input logic [NUM_WR-1:0]            i_wr_en,
    input logic [NUM_WR-1:0][WIDTH-1:0] i_wr_data,

    // occupied entries in this cycle and the next
    input logic [DEPTH-1:0] i_valid,
    input logic [DEPTH-1:0] i_valid_nxt,

    // entry writes, per lane and merged
    output logic [NUM_WR-1:0][DEPTH-1:0] o_wr_lane,
    output logic [ DEPTH-1:0]            o_wr_any,

    // one write bus per bank
    output logic [NUM_BANKS-1:0][WIDTH-1:0] o_bank_data,

    // room of the bank fill order, and free entries
    output logic [CNT_W-1:0] o_room,
    output logic [CNT_W-1:0] o_free
);

  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int BANK_CNT_W = $clog2(BANK_DEPTH + 1);

  function automatic int entry_of(int bank, int row);
    return INTERLEAVE ? row * NUM_BANKS + bank : bank * BANK_DEPTH + row;
  endfunction

  logic [NUM_BANKS-1:0][    BANK_W-1:0] pos_r;
  logic [NUM_BANKS-1:0][    BANK_W-1:0] pos_nxt;
  logic [   NUM_WR-1:0][    BANK_W-1:0] rank;
  logic [NUM_BANKS-1:0][    NUM_WR-1:0] bank_lane;
  logic [NUM_BANKS-1:0]                 bank_we;
  logic [NUM_BANKS-1:0][BANK_DEPTH-1:0] pick;
  logic [NUM_BANKS-1:0][BANK_CNT_W-1:0] bank_free;
  logic [    CNT_W-1:0]                 room_nxt;
  logic [    CNT_W-1:0]                 free_nxt;
  logic [    CNT_W-1:0]                 room_r;
  logic [    CNT_W-1:0]                 free_r;

  // the n-th valid lane goes to the bank of rank n, a killed lane keeps its place
  always_comb begin
    logic [BANK_W-1:0] count;
    count = '0;
    for (int l = 0; l < NUM_WR; l++) begin
      rank[l] = count;
      count += BANK_W'(i_wr_valid[l]);
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int l = 0; l < NUM_WR; l++) begin
        bank_lane[b][l] = i_wr_valid[l] && (rank[l] == pos_r[b]);
      end
      bank_we[b] = |(bank_lane[b] & i_wr_en);
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    wb_iq_mux #(
        .DEPTH(NUM_WR),
        .WIDTH(WIDTH)
    ) u_lane_mux (
        .i_sel (bank_lane[b]),
        .i_data(i_wr_data),
        .o_data(o_bank_data[b])
    );
  end

  // lowest free row of each bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [BANK_DEPTH-1:0] open;
      logic [BANK_DEPTH-1:0] below;
      for (int k = 0; k < BANK_DEPTH; k++) begin
        open[k] = !i_valid[entry_of(b, k)];
      end
      below = '0;
      for (int k = 0; k < BANK_DEPTH; k++) begin
        pick[b][k] = open[k] && !(|below);
        below[k]   = open[k];
      end
    end

    o_wr_any  = '0;
    o_wr_lane = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int k = 0; k < BANK_DEPTH; k++) begin
        o_wr_any[entry_of(b, k)] = bank_we[b] && pick[b][k];
        for (int l = 0; l < NUM_WR; l++) begin
          o_wr_lane[l][entry_of(b, k)] = bank_lane[b][l] && i_wr_en[l] && pick[b][k];
        end
      end
    end
  end

  // banks ranked by free entries for the next cycle, most first, lower index on a tie
  always_comb begin
    logic [BANK_CNT_W-1:0] least;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [BANK_DEPTH-1:0] open;
      for (int k = 0; k < BANK_DEPTH; k++) begin
        open[k] = !i_valid_nxt[entry_of(b, k)];
      end
      bank_free[b] = BANK_CNT_W'($countones(open));
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      pos_nxt[b] = '0;
      for (int c = 0; c < NUM_BANKS; c++) begin
        if (c != b) begin
          pos_nxt[b] += BANK_W'((bank_free[c] > bank_free[b])
                                || ((bank_free[c] == bank_free[b]) && (c < b)));
        end
      end
    end

    // while lanes go to the banks with the most free rows, every sequence of groups that
    // totals no more than this room fits
    least = bank_free[0];
    for (int b = 1; b < NUM_BANKS; b++) begin
      if (bank_free[b] < least) begin
        least = bank_free[b];
      end
    end
    room_nxt = '0;
    free_nxt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      room_nxt += (bank_free[b] > least) ? CNT_W'(least) + CNT_W'(1) : CNT_W'(least);
      free_nxt += CNT_W'(bank_free[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= CNT_W'(DEPTH);
      free_r <= CNT_W'(DEPTH);
      for (int b = 0; b < NUM_BANKS; b++) begin
        pos_r[b] <= BANK_W'(b);
      end
    end else begin
      room_r <= room_nxt;
      free_r <= free_nxt;
      pos_r  <= pos_nxt;
    end
  end

  assign o_room = room_r;
  assign o_free = free_r;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH % NUM_BANKS == 0 && NUM_WR <= NUM_BANKS)
    else $error("queue depth must split into at least one bank per write lane");
  end

  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      i_wr_valid
  ) <= int'(room_r) || ($countones(
      i_wr_valid
  ) == 1 && free_r != '0))
  else $error("write of more lanes than the room allows");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_chk
    a_one_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_lane[b]))
    else $error("two lanes steered to bank %0d", b);

    a_bank_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_we[b] |-> (pick[b] != '0))
    else $error("write into full bank %0d", b);
  end

  for (genvar l = 0; l < NUM_WR; l++) begin : g_lane_chk
    a_lane_placed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en[l] |-> $onehot(o_wr_lane[l]))
    else $error("lane %0d found no entry", l);
  end
`endif

endmodule
