module wb_dispatch_group
  import wb_pkg::*;
(
    // decode queue of one thread
    input logic     [RENAME_W-1:0] i_dec_valid,
    input dec_uop_t [RENAME_W-1:0] i_dec_uop,

    // resources left for this thread
    input logic                        i_rob_ok,
    input logic [NUM_DOMAINS-1:0][2:0] i_fl_avail,

    // bit k is set when k + 1 more lanes fit
    input logic [NUM_QUEUES-1:0][RENAME_W-1:0] i_queue_fit,
    input logic [  RENAME_W-1:0]               i_cap_fit,

    // alu steering
    input logic i_alu_split,
    input logic i_alu_q1,

    // lanes taken, and what rename adds to each decoded micro-op
    output logic [RENAME_W-1:0]                          o_take,
    output logic [RENAME_W-1:0]                          o_illegal,
    output logic [RENAME_W-1:0]                          o_dst_ren,
    output logic [RENAME_W-1:0]                          o_no_issue,
    output logic [RENAME_W-1:0][        1:0]             o_iq_sel,
    output logic [RENAME_W-1:0][NUM_SRC-1:0]             o_src_hit,
    output logic [RENAME_W-1:0][NUM_SRC-1:0][LANE_W-1:0] o_src_lane,
    output logic [RENAME_W-1:0]                          o_prev_hit,
    output logic [RENAME_W-1:0][ LANE_W-1:0]             o_prev_lane,
    output logic [RENAME_W-1:0]                          o_map_we,

    // scheduler lanes of the taken group
    output logic [NUM_QUEUES-1:0][2:0] o_queue_cnt,
    output logic [           2:0]      o_issue_cnt
);

  localparam int CNT_W = 3;

  // lane decode
  logic [RENAME_W-1:0] fp_uop;
  logic [RENAME_W-1:0] illegal_fp;
  logic [RENAME_W-1:0] no_issue;
  logic [RENAME_W-1:0] dst_ren;
  logic [RENAME_W-1:0] dst_fp;
  logic [RENAME_W-1:0] is_branch;
  logic [RENAME_W-1:0] is_alu;
  logic [RENAME_W-1:0] fixed_q0;
  logic [RENAME_W-1:0] fixed_q1;
  logic [RENAME_W-1:0] nonretry;
  logic [RENAME_W-1:0] inst_end;

  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      fp_uop[l] = class_is_fp(i_dec_uop[l].cls) || (i_dec_uop[l].dst.valid && i_dec_uop[l].dst.fp);
      for (int s = 0; s < NUM_SRC; s++) begin
        fp_uop[l] |= i_dec_uop[l].src[s].valid && i_dec_uop[l].src[s].fp;
      end
      illegal_fp[l] = fp_uop[l] && !FP_EN;
      no_issue[l] = (i_dec_uop[l].cls == CL_NOP) || i_dec_uop[l].exc || illegal_fp[l];
      dst_fp[l] = i_dec_uop[l].dst.fp;
      dst_ren[l] = i_dec_uop[l].dst.valid && (dst_fp[l] || (i_dec_uop[l].dst.idx != '0))
          && !no_issue[l];
      is_branch[l] = i_dec_uop[l].cls == CL_BR;
      is_alu[l] = (i_dec_uop[l].cls == CL_ALU) && !fp_uop[l] && !no_issue[l];
      fixed_q0[l] = (i_dec_uop[l].pc_used || (i_dec_uop[l].cls == CL_BR)
          || (i_dec_uop[l].cls == CL_CSR)) && !fp_uop[l] && !no_issue[l];
      fixed_q1[l] = ((i_dec_uop[l].cls == CL_MUL) || (i_dec_uop[l].cls == CL_DIV)) && !fp_uop[l]
          && !no_issue[l];
      nonretry[l] = i_dec_uop[l].nonretry;
      inst_end[l] = i_dec_uop[l].inst_end;
    end
  end

  // pc continuity with the previous lane
  // the upper bits are compared against the previous pc and its increment, so no
  // full-width adder sits in front of the compare
  localparam int PC_LOW_W = 3;
  localparam int PC_HIGH_W = VADDR_W - PC_LOW_W;

  logic [RENAME_W-1:0] pc_follows;

  always_comb begin
    pc_follows = '1;
    for (int l = 1; l < RENAME_W; l++) begin
      logic [PC_HIGH_W-1:0] prev_high;
      logic [PC_HIGH_W-1:0] lane_high;
      logic [PC_LOW_W-1:0] prev_low;
      logic [PC_LOW_W-1:0] lane_low;
      logic [PC_LOW_W:0] step2;
      logic [PC_LOW_W:0] step4;
      logic high_same;
      logic high_next;
      prev_high = i_dec_uop[l-1].pc[VADDR_W-1:PC_LOW_W];
      lane_high = i_dec_uop[l].pc[VADDR_W-1:PC_LOW_W];
      prev_low = i_dec_uop[l-1].pc[PC_LOW_W-1:0];
      lane_low = i_dec_uop[l].pc[PC_LOW_W-1:0];
      step2 = {1'b0, prev_low} + (PC_LOW_W + 1)'(2);
      step4 = {1'b0, prev_low} + (PC_LOW_W + 1)'(4);
      high_same = lane_high == prev_high;
      high_next = lane_high == (prev_high + 1'b1);
      if (inst_end[l-1]) begin
        pc_follows[l] = ((lane_low == step2[PC_LOW_W-1:0])
            && (step2[PC_LOW_W] ? high_next : high_same))
            || ((lane_low == step4[PC_LOW_W-1:0]) && (step4[PC_LOW_W] ? high_next : high_same));
      end else begin
        pc_follows[l] = high_same && (lane_low == prev_low);
      end
    end
  end

  // candidate group
  // a branch ends its group and a lane off the previous lane's path starts a new one,
  // so the lanes of a row have consecutive pcs
  logic [RENAME_W-1:0] lane_fits_rules;
  logic [RENAME_W-1:0] candidate;

  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      lane_fits_rules[l] = i_dec_valid[l];
      if (l > 0) begin
        lane_fits_rules[l] &= !nonretry[l] && !nonretry[0] && !is_branch[l-1] && pc_follows[l];
      end
    end
    for (int l = 0; l < RENAME_W; l++) begin
      candidate[l] = 1'b1;
      for (int j = 0; j <= l; j++) begin
        candidate[l] &= lane_fits_rules[j];
      end
    end
  end

  // steering
  logic                     alu_start_q1;
  logic [RENAME_W-1:0]      alu_odd;
  logic [RENAME_W-1:0][1:0] iq_sel;

  // a group with a branch or a multiply already loads one integer queue, so its
  // alu lanes start on the other one
  always_comb begin
    alu_start_q1 = i_alu_q1;
    if (i_alu_split) begin
      if ((|(fixed_q0 & i_dec_valid)) && !(|(fixed_q1 & i_dec_valid))) begin
        alu_start_q1 = 1'b1;
      end else if ((|(fixed_q1 & i_dec_valid)) && !(|(fixed_q0 & i_dec_valid))) begin
        alu_start_q1 = 1'b0;
      end
    end

    for (int l = 0; l < RENAME_W; l++) begin
      alu_odd[l] = 1'b0;
      for (int j = 0; j < l; j++) begin
        alu_odd[l] ^= is_alu[j];
      end
    end

    // fp loads and stores go to the memory queue, which owns the memory ports
    for (int l = 0; l < RENAME_W; l++) begin
      if (class_is_mem(i_dec_uop[l].cls)) begin
        iq_sel[l] = 2'(Q_MEM);
      end else if (fp_uop[l]) begin
        iq_sel[l] = 2'(Q_FP);
      end else if (fixed_q0[l]) begin
        iq_sel[l] = 2'(Q_INT0);
      end else if (fixed_q1[l]) begin
        iq_sel[l] = 2'(Q_INT1);
      end else if (alu_start_q1 ^ (i_alu_split && alu_odd[l])) begin
        iq_sel[l] = 2'(Q_INT1);
      end else begin
        iq_sel[l] = 2'(Q_INT0);
      end
    end
  end

  // needs of each prefix
  logic [  RENAME_W-1:0][   CNT_W-1:0]            need_issue;
  logic [NUM_QUEUES-1:0][RENAME_W-1:0][CNT_W-1:0] need_queue;

  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      need_issue[l] = CNT_W'(!no_issue[l]);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        need_queue[q][l] = CNT_W'(!no_issue[l] && (iq_sel[l] == 2'(q)));
      end
      if (l > 0) begin
        need_issue[l] += need_issue[l-1];
        for (int q = 0; q < NUM_QUEUES; q++) begin
          need_queue[q][l] += need_queue[q][l-1];
        end
      end
    end
  end

  // Room is checked on lane counts kept as thermometers (bit n-1 set for n or more lanes),
  // so no adder or compare sits between the lane decode and the take, which reaches
  // o_dec_ready in the same cycle.
  function automatic logic [RENAME_W-1:0] at_least(logic [RENAME_W-1:0] lanes);
    logic [RENAME_W-1:0] count;
    count = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      if (lanes[l]) begin
        count = {count[RENAME_W-2:0], 1'b1};
      end
    end
    return count;
  endfunction

  // exact count, one-hot in n-1, none for zero
  function automatic logic [RENAME_W-1:0] exactly(logic [RENAME_W-1:0] count);
    return count & ~(count >> 1);
  endfunction

  function automatic logic [RENAME_W-1:0] room(logic [2:0] avail);
    logic [RENAME_W-1:0] free;
    for (int n = 1; n <= RENAME_W; n++) begin
      free[n-1] = avail >= 3'(n);
    end
    return free;
  endfunction

  // longest prefix that fits and ends an instruction
  logic [  RENAME_W-1:0]               int_lanes;
  logic [NUM_QUEUES-1:0][RENAME_W-1:0] queue_lanes;
  logic [  RENAME_W-1:0]               fp_fits;
  logic [  RENAME_W-1:0]               fits;
  logic [  RENAME_W-1:0]               prefix_ok;

  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      int_lanes[l] = dst_ren[l] && !dst_fp[l];
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_lanes[q][l] = !no_issue[l] && (iq_sel[l] == 2'(q));
      end
    end

    for (int l = 0; l < RENAME_W; l++) begin
      logic [RENAME_W-1:0] upto;
      upto = RENAME_W'((1 << (l + 1)) - 1);
      fits[l] = i_rob_ok && fp_fits[l] &&
          ((at_least(int_lanes & upto) & ~room(i_fl_avail[DOM_INT])) == '0) &&
          ((exactly(at_least(~no_issue & upto)) & ~i_cap_fit) == '0);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        fits[l] &= (exactly(at_least(queue_lanes[q] & upto)) & ~i_queue_fit[q]) == '0;
      end
      prefix_ok[l] = candidate[l] && inst_end[l] && fits[l];
    end
    for (int l = 0; l < RENAME_W; l++) begin
      o_take[l] = |(prefix_ok >> l);
    end
  end

  // counts are picked by the last taken lane, so no adder follows the take decision
  logic [RENAME_W-1:0] take_last;

  always_comb begin
    o_queue_cnt = '0;
    o_issue_cnt = '0;
    take_last   = o_take & ~(o_take >> 1);
    for (int l = 0; l < RENAME_W; l++) begin
      if (take_last[l]) begin
        o_issue_cnt |= need_issue[l];
        for (int q = 0; q < NUM_QUEUES; q++) begin
          o_queue_cnt[q] |= need_queue[q][l];
        end
      end
    end
  end

  if (FP_EN) begin : g_fp_need
    always_comb begin
      for (int l = 0; l < RENAME_W; l++) begin
        fp_fits[l] = (at_least(dst_ren & dst_fp &
                               RENAME_W'((1 << (l + 1)) - 1)) & ~room(i_fl_avail[DOM_FP])) == '0;
      end
    end
  end else begin : g_no_fp_need
    // fp destinations are illegal here and never renamed
    assign fp_fits = '1;
  end

  // dependencies on earlier lanes
  logic [RENAME_W-1:0][RENAME_W-1:0] same_dst;

  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      for (int j = 0; j < RENAME_W; j++) begin
        same_dst[l][j] = dst_ren[l] && dst_ren[j] && (dst_fp[l] == dst_fp[j])
            && (i_dec_uop[l].dst.idx == i_dec_uop[j].dst.idx);
      end
    end
  end

  // the decoded fields go to D1 from the decode queue, and only these are added
  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      o_illegal[l] = illegal_fp[l] && !i_dec_uop[l].exc;
      o_dst_ren[l] = dst_ren[l];
      o_no_issue[l] = no_issue[l];
      o_iq_sel[l] = iq_sel[l];
      o_src_hit[l] = '0;
      o_src_lane[l] = '0;
      o_prev_hit[l] = 1'b0;
      o_prev_lane[l] = '0;

      for (int j = 0; j < l; j++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          if (!no_issue[l] && i_dec_uop[l].src[s].valid && dst_ren[j]
              && (i_dec_uop[l].src[s].fp == dst_fp[j])
              && (i_dec_uop[l].src[s].idx == i_dec_uop[j].dst.idx)) begin
            o_src_hit[l][s]  = 1'b1;
            o_src_lane[l][s] = LANE_W'(j);
          end
        end
        if (same_dst[l][j]) begin
          o_prev_hit[l]  = 1'b1;
          o_prev_lane[l] = LANE_W'(j);
        end
      end

      o_map_we[l] = dst_ren[l];
      for (int k = l + 1; k < RENAME_W; k++) begin
        if (o_take[k] && same_dst[k][l]) begin
          o_map_we[l] = 1'b0;
        end
      end
    end
  end

endmodule
