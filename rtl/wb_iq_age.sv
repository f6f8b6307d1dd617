module wb_iq_age #(
    parameter int DEPTH   = 24,
    parameter int NUM_WR  = 4,
    parameter int NUM_SEL = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // entries written this cycle, one vector per lane, lane 0 oldest
    input logic [NUM_WR-1:0][DEPTH-1:0] i_wr,

    // requests per port, ports served in index order
    input  logic [NUM_SEL-1:0][DEPTH-1:0] i_req,
    input  logic [NUM_SEL-1:0]            i_port_en,
    output logic [NUM_SEL-1:0][DEPTH-1:0] o_grant
);

  localparam int LANE_W = (NUM_WR > 1) ? $clog2(NUM_WR) : 1;

  // older_than[e][k] is set when entry k is older than entry e
  logic [DEPTH-1:0][ DEPTH-1:0] older_than;
  logic [DEPTH-1:0]             written;
  logic [DEPTH-1:0][LANE_W-1:0] lane_of;

  // writing lane of each entry, encoded once and shared by all pairs
  always_comb begin
    written = '0;
    lane_of = '0;
    for (int l = 0; l < NUM_WR; l++) begin
      written |= i_wr[l];
      for (int e = 0; e < DEPTH; e++) begin
        lane_of[e] |= i_wr[l][e] ? LANE_W'(l) : '0;
      end
    end
  end

  // one flop per pair, upper triangle only
  for (genvar i = 0; i < DEPTH; i++) begin : g_row
    assign older_than[i][i] = 1'b0;

    for (genvar j = i + 1; j < DEPTH; j++) begin : g_col
      logic older_r;
      logic older_nxt;

      // a new entry is younger than every entry present, lane order within a group
      assign older_nxt = written[j] && (!written[i] || (lane_of[i] < lane_of[j]));

      always_ff @(posedge i_clk) begin
        if (written[i] || written[j]) begin
          older_r <= older_nxt;
        end
      end

      assign older_than[j][i] = older_r;
      assign older_than[i][j] = ~older_r;
    end
  end

  // oldest request per port, earlier ports' grants masked
  always_comb begin
    logic [DEPTH-1:0] taken;
    logic [DEPTH-1:0] req;
    taken = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      req = i_req[p] & ~taken;
      for (int e = 0; e < DEPTH; e++) begin
        o_grant[p][e] = i_port_en[p] & req[e] & ~|(req & older_than[e]);
      end
      taken |= o_grant[p];
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_SEL; p++) begin : g_sel_chk
    a_grant_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant[p]))
    else $error("more than one grant on port %0d", p);

    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant[p] & ~i_req[p]) == '0)
    else $error("grant without request on port %0d", p);
  end

  a_first_port_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_port_en[0] && (i_req[0] != '0)) |-> (o_grant[0] != '0))
  else $error("first port has a request and no grant");

  for (genvar l = 0; l < NUM_WR; l++) begin : g_wr_chk
    a_write_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_wr[l]))
    else $error("lane %0d writes more than one entry", l);

    for (genvar m = l + 1; m < NUM_WR; m++) begin : g_pair_chk
      a_write_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr[l] & i_wr[m]) == '0)
      else $error("lanes %0d and %0d write one entry", l, m);
    end
  end

  // reference order from write stamps, cycle count times lanes plus lane
  longint unsigned                          stamp_cycle_r;
  longint unsigned                          stamp_r       [DEPTH];
  logic            [NUM_SEL-1:0][DEPTH-1:0] oldest;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_cycle_r <= '0;
    end else begin
      stamp_cycle_r <= stamp_cycle_r + 1;
      for (int l = 0; l < NUM_WR; l++) begin
        for (int e = 0; e < DEPTH; e++) begin
          if (i_wr[l][e]) begin
            stamp_r[e] <= stamp_cycle_r * NUM_WR + longint'(l);
          end
        end
      end
    end
  end

  always_comb begin
    logic [DEPTH-1:0] taken;
    int best;
    taken  = '0;
    oldest = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      best = -1;
      for (int e = 0; e < DEPTH; e++) begin
        if (i_port_en[p] && i_req[p][e] && !taken[e] && (best < 0 || stamp_r[e] < stamp_r[best])) begin
          best = e;
        end
      end
      if (best >= 0) begin
        oldest[p][best] = 1'b1;
      end
      taken |= oldest[p];
    end
  end

  a_oldest_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant == oldest)
  else $error("grant is not the oldest request");
`endif

endmodule
