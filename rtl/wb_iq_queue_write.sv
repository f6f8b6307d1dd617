module wb_iq_queue_write
  import wb_pkg::*;
#(
    parameter  int                 NUM_WR   = RENAME_W,
    localparam int                 NUM_CLS  = 2 ** $bits(uop_class_e),
    parameter  logic [NUM_CLS-1:0] FAST_CLS = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // lanes from D2, lane 0 oldest
    input logic    [NUM_WR-1:0] i_wr_valid,
    input iq_uop_t [NUM_WR-1:0] i_wr_uop,

    // lane images, and lanes a kill of this cycle covers
    output iq_int_lane_t [NUM_WR-1:0] o_lane,
    output logic         [NUM_WR-1:0] o_killed
);

  localparam int SRCS = INT_SRC_MAX;

  iq_int_lane_t [NUM_WR-1:0] lane;

  // lane images, with the ready table read of this cycle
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
        lane[l].ready[s] = !i_wr_uop[l].src_valid[s] || i_wr_uop[l].src_ready[s];
        lane[l].poison[s] = (LOAD_SPEC_EN && i_wr_uop[l].src_valid[s]) ?
            i_wr_uop[l].src_poison[s] : '0;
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
