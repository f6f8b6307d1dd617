module wb_rob_pc
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // row write, D2, lane 0's pc and the halfword step to each further lane
    input logic                         i_wr_valid,
    input rob_row_t                     i_wr_row,
    input vaddr_t                       i_wr_pc,
    input logic     [RENAME_W-1:1][1:0] i_wr_pc_step,

    // retire read, lane pcs one cycle after the row
    input  rob_row_t                i_rd_row,
    output vaddr_t   [RENAME_W-1:0] o_rd_pc,

    // alu/br read of the second copy
    input  logic     i_alubr_rd_valid,
    input  rob_idx_t i_alubr_rd_idx,
    output vaddr_t   o_alubr_pc,
    output logic     o_alubr_busy,

    // ordering-violation read of the second copy, a cycle after the report
    input  logic                    i_ordv_valid,
    input  rob_row_t                i_ordv_row,
    output vaddr_t   [RENAME_W-1:0] o_ordv_pc
);

  localparam int STEP_W = 2;
  localparam int OFFSET_W = 3;
  localparam int LOW_W = OFFSET_W + 1;
  localparam int HIGH_W = VADDR_W - LOW_W;

  // lane 0's pc and the halfword step from each lane to the next
  typedef struct packed {
    vaddr_t pc;
    logic [RENAME_W-1:1][STEP_W-1:0] step;
  } pc_row_t;

  function automatic vaddr_t [RENAME_W-1:0] lane_pcs(input pc_row_t row);
    logic [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] high_inc;
    logic [OFFSET_W-1:0] offset;
    logic [LOW_W:0] low;
    vaddr_t [RENAME_W-1:0] pcs;
    high = row.pc[VADDR_W-1:LOW_W];
    high_inc = high + 1'b1;
    offset = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      if (l > 0) begin
        offset += OFFSET_W'(row.step[l]);
      end
      low = {1'b0, row.pc[LOW_W-1:0]} + {1'b0, offset, 1'b0};
      pcs[l] = {low[LOW_W] ? high_inc : high, low[LOW_W-1:0]};
    end
    return pcs;
  endfunction

  // row as written
  pc_row_t wr_row;

  assign wr_row.pc   = i_wr_pc;
  assign wr_row.step = i_wr_pc_step;

  // retire copy
  pc_row_t rd_row;

  wb_ram_1r1w #(
      .DEPTH     (ROB_ROWS),
      .WIDTH     ($bits(pc_row_t)),
      .MACRO_BITS(ROB_MACRO_BITS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_wr_valid),
      .i_waddr(i_wr_row),
      .i_wdata(wr_row),
      .i_re   (1'b1),
      .i_raddr(i_rd_row),
      .o_rdata(rd_row)
  );

  assign o_rd_pc = lane_pcs(rd_row);

  // second copy
  // the ordering-violation lookup takes its read port ahead of the alu/br port, and the
  // busy flag keeps that port from selecting in the same cycle
  logic                    ordv_valid_r;
  rob_row_t                ordv_row_r;
  logic     [  LANE_W-1:0] alubr_lane_r;
  pc_row_t                 copy_row;
  vaddr_t   [RENAME_W-1:0] copy_pcs;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ordv_valid_r <= 1'b0;
    end else begin
      ordv_valid_r <= i_ordv_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ordv_row_r   <= i_ordv_row;
    alubr_lane_r <= i_alubr_rd_idx[LANE_W-1:0];
  end

  wb_ram_1r1w #(
      .DEPTH     (ROB_ROWS),
      .WIDTH     ($bits(pc_row_t)),
      .MACRO_BITS(ROB_MACRO_BITS)
  ) u_copy_ram (
      .i_clk  (i_clk),
      .i_we   (i_wr_valid),
      .i_waddr(i_wr_row),
      .i_wdata(wr_row),
      .i_re   (ordv_valid_r || i_alubr_rd_valid),
      .i_raddr(ordv_valid_r ? ordv_row_r : i_alubr_rd_idx[ROB_IDX_W-1:LANE_W]),
      .o_rdata(copy_row)
  );

  assign copy_pcs     = lane_pcs(copy_row);
  assign o_alubr_pc   = copy_pcs[alubr_lane_r];
  assign o_alubr_busy = ordv_valid_r;
  assign o_ordv_pc    = copy_pcs;

`ifndef SYNTHESIS
  a_alubr_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alubr_busy |-> !i_alubr_rd_valid);
`endif

endmodule
