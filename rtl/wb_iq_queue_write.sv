module wb_iq_queue_write
  import wb_pkg::*;
#(
    parameter  int                  NUM_WR   = RENAME_W,
    localparam int                  NUM_CLS  = 2 ** $bits(uop_class_e),
    parameter  logic [NUM_WAKE-1:0] WAKE_EN  = '1,
    parameter  logic [ NUM_CLS-1:0] FAST_CLS = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // lanes from D2, lane 0 oldest
    input logic    [NUM_WR-1:0] i_wr_valid,
    input iq_uop_t [NUM_WR-1:0] i_wr_uop,

    // wakeup
    input wake_t   [NUM_WAKE-1:0] i_wake,
    input poison_t                i_poison_kill,
    input poison_t                i_poison_clear,

    // lane images with this cycle's wakeups, and lanes a kill of this cycle covers
    output iq_int_lane_t [NUM_WR-1:0] o_lane,
    output logic         [NUM_WR-1:0] o_killed
);

  localparam int SRCS = INT_SRC_MAX;

  iq_int_lane_t [     NUM_WR-1:0] lane;
  ptag_t        [NUM_WR*SRCS-1:0] lane_tag;
  logic         [NUM_WR*SRCS-1:0] lane_hit;
  // a killed slot wakes nothing here, so this is always 0
  // verilator lint_off UNUSEDSIGNAL
  logic         [NUM_WR*SRCS-1:0] lane_killed;
  // verilator lint_on UNUSEDSIGNAL
  poison_t      [NUM_WR*SRCS-1:0] lane_poison;

  // wakeups of the written lanes
  always_comb begin
    for (int l = 0; l < NUM_WR; l++) begin
      for (int s = 0; s < SRCS; s++) begin
        lane_tag[l*SRCS+s] = i_wr_uop[l].src[s];
      end
    end
  end

  wb_iq_wake #(
      .NUM_TAGS (NUM_WR * SRCS),
      .WAKE_EN  (WAKE_EN),
      .INT_ONLY (1'b1),
      .KILL_DROP(1'b1)
  ) u_lane_wake (
      .i_wake        (i_wake),
      .i_poison_kill (i_poison_kill),
      .i_poison_clear(i_poison_clear),
      .i_tag         (lane_tag),
      .o_hit         (lane_hit),
      .o_killed      (lane_killed),
      .o_poison      (lane_poison)
  );

  // lane images, with this cycle's wakeups applied
  for (genvar l = 0; l < NUM_WR; l++) begin : g_lane
    logic parity;

    always_comb begin
      lane[l].sched.tid = i_wr_uop[l].tid;
      lane[l].sched.seq = i_wr_uop[l].seq;
      lane[l].sched.cls = i_wr_uop[l].cls;
      lane[l].sched.rob = i_wr_uop[l].rob;
      lane[l].sched.dst = i_wr_uop[l].dst;
      lane[l].sched.fast = i_wr_uop[l].dst_valid && FAST_CLS[i_wr_uop[l].cls];
      lane[l].sched.at_head = i_wr_uop[l].at_head;
      lane[l].sched.pc_used = i_wr_uop[l].pc_used;
      lane[l].payload.ctrl = i_wr_uop[l].ctrl;
      lane[l].payload.imm = i_wr_uop[l].imm;
      lane[l].payload.dst_valid = i_wr_uop[l].dst_valid;
      lane[l].payload.parity = parity;

      for (int s = 0; s < SRCS; s++) begin
        lane[l].sched.src[s] = i_wr_uop[l].src[s];
        lane[l].sched.src_valid[s] = i_wr_uop[l].src_valid[s];
        if (!i_wr_uop[l].src_valid[s]) begin
          lane[l].ready[s]  = 1'b1;
          lane[l].poison[s] = '0;
        end else if (lane_hit[l*SRCS+s]) begin
          lane[l].ready[s]  = 1'b1;
          lane[l].poison[s] = lane_poison[l*SRCS+s];
        end else begin
          lane[l].ready[s]  = i_wr_uop[l].src_ready[s]
                              && !(LOAD_SPEC_EN && |(i_wr_uop[l].src_poison[s] & i_poison_kill));
          lane[l].poison[s] = (LOAD_SPEC_EN && lane[l].ready[s])
                              ? i_wr_uop[l].src_poison[s] & ~i_poison_clear : '0;
        end
      end
    end

    // the parity bit itself is not covered
    wb_parity #(
        .WIDTH(IQ_INT_PAR_W)
    ) u_parity (
        .i_data  (iq_int_par_word(lane[l].sched, lane[l].payload)),
        .o_parity(parity)
    );

    assign o_killed[l] = kill_hit(i_kill, i_wr_uop[l].tid, i_wr_uop[l].seq);
  end

  assign o_lane = lane;

`ifndef SYNTHESIS
  logic [NUM_WR-1:0] src_extra;

  always_comb begin
    for (int l = 0; l < NUM_WR; l++) begin
      src_extra[l] = |(i_wr_uop[l].src_valid >> SRCS);
    end
  end

  a_no_src2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_valid & src_extra) == '0)
  else $error("integer micro-op with a third source");
`endif

endmodule
