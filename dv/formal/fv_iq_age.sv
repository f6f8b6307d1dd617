module fv_iq_age #(
    parameter  int DEPTH   = 6,
    parameter  int NUM_WR  = 4,
    parameter  int NUM_SEL = 2,
    localparam int IDX_W   = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [ NUM_WR-1:0]            i_wr_valid,
    input logic [ NUM_WR-1:0][IDX_W-1:0] i_wr_index,
    input logic [  DEPTH-1:0]            i_leave,
    input logic [NUM_SEL-1:0][DEPTH-1:0] i_req,
    input logic [NUM_SEL-1:0]            i_port_en
);

  localparam int RANK_W = $clog2(DEPTH + 1);

  typedef logic [RANK_W-1:0] rank_t;

  logic [ NUM_WR-1:0][DEPTH-1:0] wr;
  logic [NUM_SEL-1:0][DEPTH-1:0] grant;

  for (genvar l = 0; l < NUM_WR; l++) begin : g_wr
    assign wr[l] = i_wr_valid[l] ? DEPTH'(1) << i_wr_index[l] : '0;
  end

  wb_iq_age #(
      .DEPTH  (DEPTH),
      .NUM_WR (NUM_WR),
      .NUM_SEL(NUM_SEL)
  ) u_age (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr     (wr),
      .i_req    (i_req),
      .i_port_en(i_port_en),
      .o_grant  (grant)
  );

  // reference order, rank is the number of live entries written earlier
  logic                           started_r = 1'b0;
  logic  [  DEPTH-1:0]            live_r;
  logic  [  DEPTH-1:0]            live_nxt;
  rank_t [  DEPTH-1:0]            rank_r;
  rank_t [  DEPTH-1:0]            rank_nxt;
  logic  [  DEPTH-1:0]            written;
  logic  [  DEPTH-1:0]            leaving;
  logic                           wr_distinct;
  logic  [NUM_SEL-1:0][DEPTH-1:0] expect_grant;
  logic                           order_ok;
  logic                           rank_ok;

  always_comb begin
    rank_t survivors;
    rank_t next_rank;
    written     = '0;
    wr_distinct = 1'b1;
    for (int l = 0; l < NUM_WR; l++) begin
      wr_distinct &= (written & wr[l]) == '0;
      written |= wr[l];
    end

    leaving   = i_leave & live_r;
    survivors = rank_t'($countones(live_r & ~leaving));
    rank_nxt  = rank_r;
    for (int e = 0; e < DEPTH; e++) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (leaving[k] && (rank_r[k] < rank_r[e])) begin
          rank_nxt[e] -= rank_t'(1);
        end
      end
    end
    next_rank = survivors;
    for (int l = 0; l < NUM_WR; l++) begin
      if (i_wr_valid[l]) begin
        rank_nxt[i_wr_index[l]] = next_rank;
        next_rank += rank_t'(1);
      end
    end
    live_nxt = (live_r & ~leaving) | written;
  end

  // the oldest request left after earlier ports
  always_comb begin
    logic [DEPTH-1:0] taken;
    taken        = '0;
    expect_grant = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      logic  found;
      rank_t best;
      found = 1'b0;
      best  = '0;
      for (int e = 0; e < DEPTH; e++) begin
        if (i_port_en[p] && i_req[p][e] && !taken[e] && (!found || rank_r[e] < best)) begin
          found = 1'b1;
          best = rank_r[e];
          expect_grant[p] = DEPTH'(1) << e;
        end
      end
      taken |= expect_grant[p];
    end
  end

  // the matrix agrees with the reference for every live pair
  always_comb begin
    order_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        if (i != j && live_r[i] && live_r[j]) begin
          order_ok &= u_age.older_than[j][i] == (rank_r[i] < rank_r[j]);
        end
      end
    end
  end

  // live ranks are exactly 0 to n-1
  always_comb begin
    rank_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      rank_ok &= !live_r[i] || (int'(rank_r[i]) < $countones(live_r));
      for (int j = i + 1; j < DEPTH; j++) begin
        rank_ok &= !(live_r[i] && live_r[j]) || (rank_r[i] != rank_r[j]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b1;
      live_r    <= '0;
      rank_r    <= '0;
    end else begin
      live_r <= live_nxt;
      rank_r <= rank_nxt;
    end
  end

  // caller duties, a new entry goes to a free slot and only live entries request
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (wr_distinct);
      for (int l = 0; l < NUM_WR; l++) begin
        assume (!i_wr_valid[l] || int'(i_wr_index[l]) < DEPTH);
      end
      assume ((written & live_r) == '0);
      for (int p = 0; p < NUM_SEL; p++) begin
        assume ((i_req[p] & ~live_r) == '0);
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      p_oldest_first : assert (grant == expect_grant);
      p_matrix_order : assert (order_ok);
      p_rank_order : assert (rank_ok);
    end
  end

endmodule
