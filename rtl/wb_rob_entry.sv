module wb_rob_entry
  import wb_pkg::*;
#(
    localparam int NUM_RPT = NUM_PORTS + 1,
    localparam int CNT_W = SEQ_W - LANE_W,
    // a build without FP keeps no flags, and one row of zeros stands in for them
    localparam int FLAG_ROWS = FP_EN ? ROB_ROWS : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // completion and mmio reports
    input  logic     [    NUM_PORTS-1:0] i_cmpl_valid,
    input  cmpl_t    [    NUM_PORTS-1:0] i_cmpl,
    input  logic                         i_fill_valid,
    input  cmpl_t                        i_fill_cmpl,
    input  logic     [NUM_MEM_PORTS-1:0] i_lsu_rpt_valid,
    input  lsu_rpt_t [NUM_MEM_PORTS-1:0] i_lsu_rpt,
    output logic     [      NUM_RPT-1:0] o_rpt_acc,

    // row owners and kills
    input tid_t                              i_row_tid  [ROB_ROWS],
    input logic [      CNT_W-1:0]            i_row_cnt  [ROB_ROWS],
    input logic [   RENAME_W-1:0]            i_lane_kill[ROB_ROWS],
    input logic [   ROB_ROWS-1:0]            i_row_keep,
    input logic [   ROB_ROWS-1:0]            i_row_drop,
    input logic [NUM_THREADS-1:0][CNT_W-1:0] i_head_cnt,

    // row write, D2
    input logic                    i_wr_valid,
    input rob_row_t                i_wr_row,
    input logic     [RENAME_W-1:0] i_wr_lane,
    input logic     [RENAME_W-1:0] i_wr_done,
    input rob_wr_t  [RENAME_W-1:0] i_wr,

    // walk step and retire
    input logic [ROB_ROWS-1:0] i_walk_hit,
    input logic [RENAME_W-1:0] i_ret     [ROB_ROWS],

    output logic    [RENAME_W-1:0] o_live      [ ROB_ROWS],
    output logic    [RENAME_W-1:0] o_live_early[ ROB_ROWS],
    output logic    [RENAME_W-1:0] o_live_nxt  [ ROB_ROWS],
    output logic    [RENAME_W-1:0] o_walk      [ ROB_ROWS],
    output logic    [RENAME_W-1:0] o_walk_nxt  [ ROB_ROWS],
    output logic    [RENAME_W-1:0] o_sta       [ ROB_ROWS],
    output logic    [RENAME_W-1:0] o_std       [ ROB_ROWS],
    output logic    [RENAME_W-1:0] o_res_err   [ ROB_ROWS],
    output logic    [RENAME_W-1:0] o_mmio      [ ROB_ROWS],
    output logic    [RENAME_W-1:0] o_end       [ ROB_ROWS],
    output fflags_t [RENAME_W-1:0] o_fflags    [FLAG_ROWS],
    output logic    [RENAME_W-1:0] o_fflags_wr [FLAG_ROWS],

    // status parity of each entry, presence and progress
    output logic [RENAME_W-1:0] o_pres_par[ROB_ROWS],
    output logic [RENAME_W-1:0] o_prog_par[ROB_ROWS]
);

  localparam int RPT_FILL = NUM_PORTS;
  localparam int RING_W = ROB_ROW_W;

  typedef logic [RING_W-1:0] ring_t;

  // only csr micro-ops and memory accesses can trap after issue in RV64GC
  localparam logic [NUM_RPT-1:0] EXC_RPT = (NUM_RPT'(1) << P_ALUBR)
      | (NUM_RPT'(1) << P_MEM0) | (NUM_RPT'(1) << P_MEM1) | (NUM_RPT'(1) << RPT_FILL);

  // store halves come from the memory ports only
  localparam logic [NUM_RPT-1:0] HALF_RPT = (NUM_RPT'(1) << P_MEM0) | (NUM_RPT'(1) << P_MEM1);

  localparam logic [NUM_RPT-1:0] FFLAGS_RPT = FP_EN ?
      ((NUM_RPT'(1) << P_FP0) | (NUM_RPT'(1) << P_FP1)) : '0;

  // a build without FP has no FP pipes to report
  localparam logic [NUM_RPT-1:0] LIVE_RPT = FP_EN ?
      '1 : ~((NUM_RPT'(1) << P_FP0) | (NUM_RPT'(1) << P_FP1));

  // status, done is both halves seen
  logic     [RENAME_W-1:0]               live_r      [ ROB_ROWS];
  logic     [RENAME_W-1:0]               live_early  [ ROB_ROWS];
  logic     [RENAME_W-1:0]               live_nxt    [ ROB_ROWS];
  logic     [RENAME_W-1:0]               walk_r      [ ROB_ROWS];
  logic     [RENAME_W-1:0]               walk_nxt    [ ROB_ROWS];
  logic     [RENAME_W-1:0]               sta_r       [ ROB_ROWS];
  logic     [RENAME_W-1:0]               sta_nxt     [ ROB_ROWS];
  logic     [RENAME_W-1:0]               std_r       [ ROB_ROWS];
  logic     [RENAME_W-1:0]               std_nxt     [ ROB_ROWS];
  logic     [RENAME_W-1:0]               res_err_r   [ ROB_ROWS];
  logic     [RENAME_W-1:0]               res_err_nxt [ ROB_ROWS];
  logic     [RENAME_W-1:0]               mmio_r      [ ROB_ROWS];
  logic     [RENAME_W-1:0]               mmio_nxt    [ ROB_ROWS];
  logic     [RENAME_W-1:0]               end_r       [ ROB_ROWS];
  logic     [RENAME_W-1:0]               fflags_wr_r [FLAG_ROWS];
  fflags_t  [RENAME_W-1:0]               fflags_r    [FLAG_ROWS];

  // status parity per entry
  logic     [RENAME_W-1:0]               pres_par_r  [ ROB_ROWS];
  logic     [RENAME_W-1:0]               pres_par_nxt[ ROB_ROWS];
  logic     [RENAME_W-1:0]               prog_par_r  [ ROB_ROWS];
  logic     [RENAME_W-1:0]               prog_par_nxt[ ROB_ROWS];

  // reports
  cmpl_t    [ NUM_RPT-1:0]               rpt;
  logic     [ NUM_RPT-1:0]               rpt_valid;
  logic     [ NUM_RPT-1:0]               rpt_acc;
  rob_row_t [ NUM_RPT-1:0]               rpt_row;
  logic     [ NUM_RPT-1:0][  LANE_W-1:0] rpt_lane;
  logic     [ NUM_RPT-1:0][ROB_ROWS-1:0] row_hit;
  logic     [ NUM_RPT-1:0][RENAME_W-1:0] lane_sta;
  logic     [ NUM_RPT-1:0][RENAME_W-1:0] lane_std;
  logic     [ NUM_RPT-1:0][RENAME_W-1:0] lane_err;
  logic     [ROB_ROWS-1:0]               wr_hit;

  // The report names its own row, lane and owner, so each check is made once per port on the
  // row it names. A row with a live lane holds a count less than ROB_ROWS past its thread's
  // head, so the count is matched by its ring bits and the report's distance from the head.
  // Status set on a lane that is not live is overwritten by the row write that makes it live,
  // so only the ports that can record an exception read the live bits.
  function automatic logic rpt_owned(rob_row_t row, logic [LANE_W-1:0] lane, tid_t tid, seq_t seq,
                                     logic use_live);
    logic  [RENAME_W-1:0] row_live;
    ring_t                row_ring;
    tid_t                 row_tid;
    logic  [   CNT_W-1:0] head;
    logic                 far;
    logic                 ok;
    row_live = '0;
    row_ring = '0;
    row_tid  = '0;
    for (int r = 0; r < ROB_ROWS; r++) begin
      if (row == rob_row_t'(r)) begin
        row_live |= live_r[r];
        row_ring |= ring_t'(i_row_cnt[r]);
        row_tid |= i_row_tid[r];
      end
    end
    head = i_head_cnt[0];
    for (int t = 1; t < NUM_THREADS; t++) begin
      if (tid == tid_t'(t)) begin
        head = i_head_cnt[t];
      end
    end
    far = ((seq[SEQ_W-1:LANE_W] - head) >> RING_W) != '0;
    ok  = !far && (row_ring == ring_t'(seq[SEQ_W-1:LANE_W])) && (lane == seq[LANE_W-1:0]);
    if (use_live) begin
      ok &= row_live[lane];
    end
    if (NUM_THREADS > 1) begin
      ok &= (row_tid == tid) && !kill_hit(i_kill, tid, seq);
    end else begin
      ok &= !(i_kill[0].valid && seq_killed(seq, i_kill[0].seq));
    end
    return ok;
  endfunction

  // report acceptance and decode
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rpt[p] = i_cmpl[p];
      rpt_valid[p] = i_cmpl_valid[p] && LIVE_RPT[p];
    end
    rpt[RPT_FILL] = i_fill_cmpl;
    rpt_valid[RPT_FILL] = i_fill_valid;

    for (int p = 0; p < NUM_RPT; p++) begin
      logic whole;
      rpt_row[p] = rpt[p].rob[ROB_IDX_W-1:LANE_W];
      rpt_lane[p] = rpt[p].rob[LANE_W-1:0];
      rpt_acc[p] = rpt_valid[p] &&
          rpt_owned(rpt_row[p], rpt_lane[p], rpt[p].tid, rpt[p].seq, EXC_RPT[p]);

      whole = !HALF_RPT[p] || (rpt[p].part == PART_WHOLE);
      for (int r = 0; r < ROB_ROWS; r++) begin
        row_hit[p][r] = rpt_acc[p] && (rpt_row[p] == rob_row_t'(r));
      end
      for (int l = 0; l < RENAME_W; l++) begin
        logic here;
        here = rpt_lane[p] == LANE_W'(l);
        lane_sta[p][l] = here && (whole || (HALF_RPT[p] && (rpt[p].part == PART_STA)));
        lane_std[p][l] = here && (whole || (HALF_RPT[p] && (rpt[p].part == PART_STD)));
        lane_err[p][l] = here && rpt[p].res_err;
      end
    end
  end

  // mmio reports
  logic [NUM_MEM_PORTS-1:0][ROB_ROWS-1:0] mmio_row;
  logic [NUM_MEM_PORTS-1:0][RENAME_W-1:0] mmio_lane;

  always_comb begin
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      rob_row_t              row;
      logic     [LANE_W-1:0] lane;
      logic                  acc;
      row = i_lsu_rpt[m].rob[ROB_IDX_W-1:LANE_W];
      lane = i_lsu_rpt[m].rob[LANE_W-1:0];
      acc = i_lsu_rpt_valid[m] && i_lsu_rpt[m].mmio &&
          rpt_owned(row, lane, i_lsu_rpt[m].tid, i_lsu_rpt[m].seq, 1'b0);
      for (int r = 0; r < ROB_ROWS; r++) begin
        mmio_row[m][r] = acc && (row == rob_row_t'(r));
      end
      for (int l = 0; l < RENAME_W; l++) begin
        mmio_lane[m][l] = lane == LANE_W'(l);
      end
    end
  end

  // entry next state
  always_comb begin
    for (int r = 0; r < ROB_ROWS; r++) begin
      wr_hit[r] = i_wr_valid && (i_wr_row == rob_row_t'(r));

      for (int l = 0; l < RENAME_W; l++) begin
        logic sta_set;
        logic std_set;
        logic err_set;
        logic mmio_set;
        sta_set  = 1'b0;
        std_set  = 1'b0;
        err_set  = 1'b0;
        mmio_set = 1'b0;
        for (int p = 0; p < NUM_RPT; p++) begin
          sta_set |= row_hit[p][r] && lane_sta[p][l];
          std_set |= row_hit[p][r] && lane_std[p][l];
          err_set |= row_hit[p][r] && lane_err[p][l];
        end
        for (int m = 0; m < NUM_MEM_PORTS; m++) begin
          mmio_set |= mmio_row[m][r] && mmio_lane[m][l];
        end

        if (wr_hit[r]) begin
          live_early[r][l] = i_wr_lane[l] && !i_lane_kill[r][l];
          walk_nxt[r][l] = i_wr_lane[l] && i_lane_kill[r][l] && i_row_keep[r];
          sta_nxt[r][l] = i_wr_done[l];
          std_nxt[r][l] = i_wr_done[l];
          res_err_nxt[r][l] = 1'b0;
          mmio_nxt[r][l] = 1'b0;
        end else begin
          live_early[r][l] = live_r[r][l] && !i_lane_kill[r][l];
          walk_nxt[r][l] = (walk_r[r][l] && !i_walk_hit[r] && !(i_lane_kill[r][l] && !i_row_keep[r])
              && !i_row_drop[r]) || (live_r[r][l] && i_lane_kill[r][l] && i_row_keep[r]);
          sta_nxt[r][l] = sta_r[r][l] || sta_set;
          std_nxt[r][l] = std_r[r][l] || std_set;
          res_err_nxt[r][l] = res_err_r[r][l] || err_set;
          mmio_nxt[r][l] = mmio_r[r][l] || mmio_set;
        end
        live_nxt[r][l] = live_early[r][l] && !i_ret[r][l];
      end
    end
  end

  // Each entry keeps one parity bit over live, walk and mmio and one over the two completion
  // halves and the result-error mark. Every update flips the parity by the bits that it
  // changes, so a flipped bit stays visible until the row write replaces the entry. Retire is
  // late, so its share enters last. A row write sets both halves alike and no error, so its
  // progress parity is zero.
  always_comb begin
    for (int r = 0; r < ROB_ROWS; r++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        if (wr_hit[r]) begin
          pres_par_nxt[r][l] = live_early[r][l] ^ walk_nxt[r][l];
          prog_par_nxt[r][l] = 1'b0;
        end else begin
          pres_par_nxt[r][l] = pres_par_r[r][l] ^ live_r[r][l] ^ live_early[r][l] ^ walk_r[r][l]
              ^ walk_nxt[r][l] ^ mmio_r[r][l] ^ mmio_nxt[r][l];
          prog_par_nxt[r][l] = prog_par_r[r][l] ^ sta_r[r][l] ^ sta_nxt[r][l] ^ std_r[r][l]
              ^ std_nxt[r][l] ^ res_err_r[r][l] ^ res_err_nxt[r][l];
        end
        pres_par_nxt[r][l] ^= i_ret[r][l] && live_early[r][l];
      end
    end
  end

  // status parity, qualified like the status it covers
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < ROB_ROWS; r++) begin
      pres_par_r[r] <= pres_par_nxt[r];
      prog_par_r[r] <= prog_par_nxt[r];
    end
  end

  // live and walk marks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < ROB_ROWS; r++) begin
        live_r[r] <= '0;
        walk_r[r] <= '0;
      end
    end else begin
      for (int r = 0; r < ROB_ROWS; r++) begin
        live_r[r] <= live_nxt[r];
        walk_r[r] <= walk_nxt[r];
      end
    end
  end

  // entry status is qualified by live, so it carries no reset
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < ROB_ROWS; r++) begin
      sta_r[r] <= sta_nxt[r];
      std_r[r] <= std_nxt[r];
      res_err_r[r] <= res_err_nxt[r];
      mmio_r[r] <= mmio_nxt[r];
    end
  end

  // instruction ends change only at the row write
  for (genvar r = 0; r < ROB_ROWS; r++) begin : g_end
    logic                row_clk;
    logic [RENAME_W-1:0] row_end_r;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (wr_hit[r]),
        .i_test_en(1'b0),
        .o_gclk   (row_clk)
    );

    always_ff @(posedge row_clk) begin
      for (int l = 0; l < RENAME_W; l++) begin
        row_end_r[l] <= i_wr[l].inst_end;
      end
    end

    assign end_r[r] = row_end_r;
  end

  // only the FP pipes report flags, so a build without FP keeps none
  if (FP_EN) begin : g_fflags
    always_ff @(posedge i_clk) begin
      for (int r = 0; r < ROB_ROWS; r++) begin
        for (int l = 0; l < RENAME_W; l++) begin
          logic    hit;
          fflags_t flags;
          logic    flags_wr;
          hit = 1'b0;
          flags = '0;
          flags_wr = 1'b0;
          for (int p = 0; p < NUM_RPT; p++) begin
            if (FFLAGS_RPT[p] && row_hit[p][r] && (rpt_lane[p] == LANE_W'(l))) begin
              hit = 1'b1;
              flags |= rpt[p].fflags;
              flags_wr |= rpt[p].fflags_wr;
            end
          end
          if (wr_hit[r]) begin
            fflags_r[r][l] <= '0;
            fflags_wr_r[r][l] <= 1'b0;
          end else if (hit) begin
            fflags_r[r][l] <= flags;
            fflags_wr_r[r][l] <= flags_wr;
          end
        end
      end
    end
  end else begin : g_no_fflags
    assign fflags_r[0]    = '0;
    assign fflags_wr_r[0] = '0;
  end

  assign o_rpt_acc = rpt_acc;

  assign o_fflags    = fflags_r;
  assign o_fflags_wr = fflags_wr_r;

  assign o_pres_par  = pres_par_r;
  assign o_prog_par  = prog_par_r;

  always_comb begin
    for (int r = 0; r < ROB_ROWS; r++) begin
      o_live[r]       = live_r[r];
      o_live_early[r] = live_early[r];
      o_live_nxt[r]   = live_nxt[r];
      o_walk[r]       = walk_r[r];
      o_walk_nxt[r]   = walk_nxt[r];
      o_sta[r]        = sta_r[r];
      o_std[r]        = std_r[r];
      o_res_err[r]    = res_err_r[r];
      o_mmio[r]       = mmio_r[r];
      o_end[r]        = end_r[r];
    end
  end

`ifndef SYNTHESIS
  // the ring bits of a live row's count name it only this close to its thread's head
  for (genvar r = 0; r < ROB_ROWS; r++) begin : g_row_chk
    logic [CNT_W-1:0] row_ahead;

    assign row_ahead = i_row_cnt[r] - i_head_cnt[i_row_tid[r]];

    a_row_near_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live_r[r] != '0) |-> (row_ahead >> RING_W) == '0);
  end

  for (genvar p = 0; p < NUM_RPT; p++) begin : g_rpt_chk
    if (!EXC_RPT[p]) begin : g_no_exc
      a_no_exc :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rpt_valid[p] && rpt[p].exc));
    end

    if (!LIVE_RPT[p]) begin : g_no_rpt
      a_no_rpt :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cmpl_valid[p]);
    end

    if (!HALF_RPT[p]) begin : g_whole
      a_whole :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rpt_valid[p] |-> rpt[p].part == PART_WHOLE);
    end
  end
`endif

endmodule
