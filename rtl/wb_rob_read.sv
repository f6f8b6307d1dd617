module wb_rob_read
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // row write, D2
    input logic                     i_we,
    input rob_row_t                 i_waddr,
    input rob_slot_t [RENAME_W-1:0] i_wdata,

    // row read for the next cycle, for the head or for the walk
    input rob_row_t i_raddr,
    input logic     i_rwalk,

    // rows named in this cycle and in the next
    input  rob_row_t i_head_row,
    input  rob_row_t i_walk_row,
    input  rob_row_t i_head_row_nxt,
    input  rob_row_t i_walk_row_nxt,
    output logic     o_head_ready,
    output logic     o_walk_ready,

    output rob_wr_t [RENAME_W-1:0] o_uop,
    output logic    [RENAME_W-1:0] o_map_bad,
    output logic    [RENAME_W-1:0] o_ctl_bad,
    output logic    [RENAME_W-1:0] o_nr_bad,
    output logic    [RENAME_W-1:0] o_nr_copy
);

  localparam int MAP_W = 2 + ARCH_W + 2 * PTAG_W;
  localparam int CTL_W = 3 + CAUSE_W;

  rob_slot_t [RENAME_W-1:0] rdata;
  rob_row_t                 rd_row_r;
  logic                     rd_walk_r;
  logic                     rd_fresh_r;
  logic                     head_match_r;
  logic                     walk_match_r;

  wb_ram_1r1w #(
      .DEPTH     (ROB_ROWS),
      .WIDTH     (RENAME_W * $bits(rob_slot_t)),
      .MACRO_BITS(ROB_MACRO_BITS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata),
      .i_re   (1'b1),
      .i_raddr(i_raddr),
      .o_rdata(rdata)
  );

  // A read of the row written at the same edge returns the old row, so it is not used. The
  // compares of the row read against the rows named in the next cycle are registered, because
  // the head's ready gates the lanes that retire reads early.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_row_r     <= '0;
      rd_walk_r    <= 1'b0;
      rd_fresh_r   <= 1'b0;
      head_match_r <= 1'b1;
      walk_match_r <= 1'b1;
    end else begin
      rd_row_r     <= i_raddr;
      rd_walk_r    <= i_rwalk;
      rd_fresh_r   <= !(i_we && (i_waddr == i_raddr));
      head_match_r <= i_raddr == i_head_row_nxt;
      walk_match_r <= i_raddr == i_walk_row_nxt;
    end
  end

  assign o_head_ready = rd_fresh_r && !rd_walk_r && head_match_r;
  assign o_walk_ready = rd_fresh_r && rd_walk_r && walk_match_r;

  // checks on the row read
  for (genvar l = 0; l < RENAME_W; l++) begin : g_lane
    rob_wr_t uop;

    assign uop = rdata[l].uop;
    assign o_uop[l] = uop;

    wb_parity_chk #(
        .WIDTH(MAP_W)
    ) u_map_chk (
        .i_data  ({uop.dst_valid, uop.dst_fp, uop.dst_arch, uop.new_tag, uop.prev_tag}),
        .i_parity(rdata[l].chk[ROB_CHK_MAP]),
        .o_err   (o_map_bad[l])
    );

    wb_parity_chk #(
        .WIDTH(CTL_W)
    ) u_ctl_chk (
        .i_data  ({uop.inst_end, uop.nonretry, uop.exc, uop.cause}),
        .i_parity(rdata[l].chk[ROB_CHK_CTL]),
        .o_err   (o_ctl_bad[l])
    );

    assign o_nr_bad[l]  = uop.nonretry != rdata[l].chk[ROB_CHK_NR];
    assign o_nr_copy[l] = rdata[l].chk[ROB_CHK_NR];
  end

`ifndef SYNTHESIS
  // one user per read, and never a read that missed a write
  a_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_head_ready && o_walk_ready));

  a_stale_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_we && (i_waddr == i_raddr) |=> !o_head_ready && !o_walk_ready);

  a_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_match_r == (rd_row_r == i_head_row)) && (walk_match_r == (rd_row_r == i_walk_row)));

  a_head_row_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_ready |-> $past(
      i_raddr
  ) == i_head_row);

  a_walk_row_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_ready |-> $past(
      i_raddr
  ) == i_walk_row);
`endif

endmodule
