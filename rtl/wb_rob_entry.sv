module wb_rob_entry
  import wb_pkg::*;
#(
    localparam int NUM_RPT = NUM_PORTS + 1,
    localparam int CNT_W   = SEQ_W - LANE_W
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
    output cmpl_t    [      NUM_RPT-1:0] o_rpt,
    output logic     [      NUM_RPT-1:0] o_rpt_acc,

    // row owners and kills
    input tid_t                i_row_tid  [ROB_ROWS],
    input logic [   CNT_W-1:0] i_row_cnt  [ROB_ROWS],
    input logic [RENAME_W-1:0] i_lane_kill[ROB_ROWS],
    input logic [ROB_ROWS-1:0] i_row_keep,
    input logic [ROB_ROWS-1:0] i_row_drop,

    // row write, D2
    input logic                    i_wr_valid,
    input rob_row_t                i_wr_row,
    input logic     [RENAME_W-1:0] i_wr_lane,
    input logic     [RENAME_W-1:0] i_wr_done,
    input rob_wr_t  [RENAME_W-1:0] i_wr,

    // walk step and retire
    input logic [ROB_ROWS-1:0] i_walk_hit,
    input logic [RENAME_W-1:0] i_ret     [ROB_ROWS],

    output logic    [RENAME_W-1:0] o_live      [ROB_ROWS],
    output logic    [RENAME_W-1:0] o_live_early[ROB_ROWS],
    output logic    [RENAME_W-1:0] o_live_nxt  [ROB_ROWS],
    output logic    [RENAME_W-1:0] o_walk      [ROB_ROWS],
    output logic    [RENAME_W-1:0] o_walk_nxt  [ROB_ROWS],
    output logic    [RENAME_W-1:0] o_done      [ROB_ROWS],
    output logic    [RENAME_W-1:0] o_res_err   [ROB_ROWS],
    output logic    [RENAME_W-1:0] o_mmio      [ROB_ROWS],
    output logic    [RENAME_W-1:0] o_end       [ROB_ROWS],
    output fflags_t [RENAME_W-1:0] o_fflags    [ROB_ROWS],
    output logic    [RENAME_W-1:0] o_fflags_wr [ROB_ROWS]
);

  localparam int RPT_FILL = NUM_PORTS;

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
  logic     [RENAME_W-1:0]                  live_r       [ROB_ROWS];
  logic     [RENAME_W-1:0]                  live_early   [ROB_ROWS];
  logic     [RENAME_W-1:0]                  live_nxt     [ROB_ROWS];
  logic     [RENAME_W-1:0]                  walk_r       [ROB_ROWS];
  logic     [RENAME_W-1:0]                  walk_nxt     [ROB_ROWS];
  logic     [RENAME_W-1:0]                  sta_r        [ROB_ROWS];
  logic     [RENAME_W-1:0]                  sta_nxt      [ROB_ROWS];
  logic     [RENAME_W-1:0]                  std_r        [ROB_ROWS];
  logic     [RENAME_W-1:0]                  std_nxt      [ROB_ROWS];
  logic     [RENAME_W-1:0]                  res_err_r    [ROB_ROWS];
  logic     [RENAME_W-1:0]                  res_err_nxt  [ROB_ROWS];
  logic     [RENAME_W-1:0]                  mmio_r       [ROB_ROWS];
  logic     [RENAME_W-1:0]                  mmio_nxt     [ROB_ROWS];
  logic     [RENAME_W-1:0]                  end_r        [ROB_ROWS];
  logic     [RENAME_W-1:0]                  end_nxt      [ROB_ROWS];
  logic     [RENAME_W-1:0]                  fflags_wr_r  [ROB_ROWS];
  fflags_t  [RENAME_W-1:0]                  fflags_r     [ROB_ROWS];
  // the flag updates are unread in a build without FP
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [RENAME_W-1:0]                  fflags_wr_nxt[ROB_ROWS];
  fflags_t  [RENAME_W-1:0]                  fflags_nxt   [ROB_ROWS];
  /* verilator lint_on UNUSEDSIGNAL */

  // reports
  cmpl_t    [ NUM_RPT-1:0]                  rpt;
  logic     [ NUM_RPT-1:0]                  rpt_valid;
  logic     [ NUM_RPT-1:0]                  rpt_acc;
  rob_row_t [ NUM_RPT-1:0]                  rpt_row;
  logic     [ NUM_RPT-1:0][ROB_ENTRIES-1:0] rpt_hit;
  logic     [ NUM_RPT-1:0]                  rpt_whole;
  logic     [ NUM_RPT-1:0]                  rpt_sta;
  logic     [ NUM_RPT-1:0]                  rpt_std;
  logic     [ NUM_RPT-1:0]                  rpt_err;
  logic     [ROB_ROWS-1:0]                  wr_hit;

  // report acceptance
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rpt[p] = i_cmpl[p];
      rpt_valid[p] = i_cmpl_valid[p] && LIVE_RPT[p];
    end
    rpt[RPT_FILL] = i_fill_cmpl;
    rpt_valid[RPT_FILL] = i_fill_valid;

    for (int p = 0; p < NUM_RPT; p++) begin
      logic in_range;
      rpt_row[p] = rpt[p].rob[ROB_IDX_W-1:LANE_W];
      in_range = 32'(rpt_row[p]) < ROB_ROWS;
      rpt_acc[p] = rpt_valid[p] && in_range && live_r[rpt_row[p]][rpt[p].rob[LANE_W-1:0]]
          && (i_row_tid[rpt_row[p]] == rpt[p].tid)
          && (i_row_cnt[rpt_row[p]] == rpt[p].seq[SEQ_W-1:LANE_W])
          && (rpt[p].rob[LANE_W-1:0] == rpt[p].seq[LANE_W-1:0])
          && !kill_hit(i_kill, rpt[p].tid, rpt[p].seq);

      rpt_hit[p] = '0;
      rpt_hit[p][rpt[p].rob] = rpt_acc[p];
      rpt_whole[p] = !HALF_RPT[p] || (rpt[p].part == PART_WHOLE);
      rpt_sta[p] = HALF_RPT[p] && (rpt[p].part == PART_STA);
      rpt_std[p] = HALF_RPT[p] && (rpt[p].part == PART_STD);
      rpt_err[p] = rpt[p].res_err;

    end
  end

  // mmio reports, one decoder per port
  logic [NUM_MEM_PORTS-1:0][ROB_ENTRIES-1:0] mmio_hit;
  logic [ROB_ENTRIES-1:0] mmio_set;

  always_comb begin
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      rob_row_t row;
      logic     acc;
      row = i_lsu_rpt[m].rob[ROB_IDX_W-1:LANE_W];
      acc = i_lsu_rpt_valid[m] && i_lsu_rpt[m].mmio && (32'(row) < ROB_ROWS)
          && live_r[row][i_lsu_rpt[m].rob[LANE_W-1:0]]
          && (i_row_tid[row] == i_lsu_rpt[m].tid)
          && (i_row_cnt[row] == i_lsu_rpt[m].seq[SEQ_W-1:LANE_W])
          && (i_lsu_rpt[m].rob[LANE_W-1:0] == i_lsu_rpt[m].seq[LANE_W-1:0])
          && !kill_hit(i_kill, i_lsu_rpt[m].tid, i_lsu_rpt[m].seq);
      mmio_hit[m] = '0;
      mmio_hit[m][i_lsu_rpt[m].rob] = acc;
    end
    mmio_set = '0;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      mmio_set |= mmio_hit[m];
    end
  end

  // entry next state
  always_comb begin
    for (int r = 0; r < ROB_ROWS; r++) begin
      wr_hit[r] = i_wr_valid && (i_wr_row == rob_row_t'(r));

      for (int l = 0; l < RENAME_W; l++) begin
        logic    [NUM_RPT-1:0] hit;
        fflags_t               ff;
        logic                  ff_wr;
        for (int p = 0; p < NUM_RPT; p++) begin
          hit[p] = rpt_hit[p][r*RENAME_W+l];
        end
        ff = '0;
        ff_wr = 1'b0;
        for (int p = 0; p < NUM_RPT; p++) begin
          if (FFLAGS_RPT[p]) begin
            ff |= hit[p] ? rpt[p].fflags : '0;
            ff_wr |= hit[p] && rpt[p].fflags_wr;
          end
        end

        if (wr_hit[r]) begin
          live_early[r][l] = i_wr_lane[l] && !i_lane_kill[r][l];
          walk_nxt[r][l] = i_wr_lane[l] && i_lane_kill[r][l] && i_row_keep[r];
          end_nxt[r][l] = i_wr[l].inst_end;
          sta_nxt[r][l] = i_wr_done[l];
          std_nxt[r][l] = i_wr_done[l];
          res_err_nxt[r][l] = 1'b0;
          mmio_nxt[r][l] = 1'b0;
          fflags_nxt[r][l] = '0;
          fflags_wr_nxt[r][l] = 1'b0;
        end else begin
          live_early[r][l] = live_r[r][l] && !i_lane_kill[r][l];
          walk_nxt[r][l] = (walk_r[r][l] && !i_walk_hit[r] && !(i_lane_kill[r][l] && !i_row_keep[r])
              && !i_row_drop[r]) || (live_r[r][l] && i_lane_kill[r][l] && i_row_keep[r]);
          end_nxt[r][l] = end_r[r][l];
          sta_nxt[r][l] = sta_r[r][l] || ((hit & (rpt_whole | rpt_sta)) != '0);
          std_nxt[r][l] = std_r[r][l] || ((hit & (rpt_whole | rpt_std)) != '0);
          res_err_nxt[r][l] = res_err_r[r][l] || ((hit & rpt_err) != '0);
          mmio_nxt[r][l] = mmio_r[r][l] || mmio_set[r*RENAME_W+l];
          fflags_nxt[r][l] = ((hit & FFLAGS_RPT) != '0) ? ff : fflags_r[r][l];
          fflags_wr_nxt[r][l] = ((hit & FFLAGS_RPT) != '0) ? ff_wr : fflags_wr_r[r][l];
        end
        live_nxt[r][l] = live_early[r][l] && !i_ret[r][l];
      end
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
      end_r[r] <= end_nxt[r];
      sta_r[r] <= sta_nxt[r];
      std_r[r] <= std_nxt[r];
      res_err_r[r] <= res_err_nxt[r];
      mmio_r[r] <= mmio_nxt[r];
    end
  end

  // only the FP pipes report flags, so a build without FP keeps none
  if (FP_EN) begin : g_fflags
    always_ff @(posedge i_clk) begin
      for (int r = 0; r < ROB_ROWS; r++) begin
        fflags_r[r] <= fflags_nxt[r];
        fflags_wr_r[r] <= fflags_wr_nxt[r];
      end
    end
  end else begin : g_no_fflags
    always_comb begin
      for (int r = 0; r < ROB_ROWS; r++) begin
        fflags_r[r] = '0;
        fflags_wr_r[r] = '0;
      end
    end
  end

  assign o_rpt = rpt;
  assign o_rpt_acc = rpt_acc;

  always_comb begin
    for (int r = 0; r < ROB_ROWS; r++) begin
      o_live[r]       = live_r[r];
      o_live_early[r] = live_early[r];
      o_live_nxt[r]   = live_nxt[r];
      o_walk[r]       = walk_r[r];
      o_walk_nxt[r]   = walk_nxt[r];
      o_done[r]       = sta_r[r] & std_r[r];
      o_res_err[r]    = res_err_r[r];
      o_mmio[r]       = mmio_r[r];
      o_end[r]        = end_r[r];
      o_fflags[r]     = fflags_r[r];
      o_fflags_wr[r]  = fflags_wr_r[r];
    end
  end

`ifndef SYNTHESIS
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
