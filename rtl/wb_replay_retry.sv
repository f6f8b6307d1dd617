module wb_replay_retry
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // result error taken at the head
    input logic   [NUM_THREADS-1:0] i_head_err_nonretry,
    input logic   [NUM_THREADS-1:0] i_head_err_taken,
    input logic   [NUM_THREADS-1:0] i_refetch,
    input vaddr_t                   i_refetch_pc,
    input logic   [NUM_THREADS-1:0] i_ckstop,
    input ikill_t [NUM_THREADS-1:0] i_kill,

    // rename of the retried instruction
    input  logic [NUM_THREADS-1:0] i_dec_take,
    output logic [NUM_THREADS-1:0] o_single_step,
    output logic [NUM_THREADS-1:0] o_step_block,

    // retire trace
    input logic     [RETIRE_W-1:0] i_rt_valid,
    input tid_t                    i_rt_tid,
    input rt_lane_t [RETIRE_W-1:0] i_rt_lane,

    output retry_state_e [NUM_THREADS-1:0] o_state
);

  typedef enum logic [1:0] {
    STEP_NONE    = 2'd0,
    STEP_REFETCH = 2'd1,
    STEP_RENAME  = 2'd2,
    STEP_WAIT    = 2'd3
  } step_state_e;

  retry_state_e [NUM_THREADS-1:0] state_r;
  step_state_e  [NUM_THREADS-1:0] step_r;
  vaddr_t       [NUM_THREADS-1:0] pc_r;
  logic         [NUM_THREADS-1:0] pc_pending_r;
  logic         [NUM_THREADS-1:0] retired;
  logic         [NUM_THREADS-1:0] pc_retired;
  logic         [NUM_THREADS-1:0] retry_take;
  logic         [NUM_THREADS-1:0] escalate_take;

  // retry or escalation of a taken error
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      retry_take[t] = i_head_err_taken[t] && !i_head_err_nonretry[t] && (state_r[t] == RS_NONE);
      escalate_take[t] = i_head_err_taken[t] && !i_head_err_nonretry[t] &&
          (state_r[t] == RS_RETRIED);
    end
  end

  assign o_state = state_r;

  // retire of the thread, and of the failing instruction
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      retired[t] = (i_rt_valid != '0) && (i_rt_tid == tid_t'(t));
      pc_retired[t] = 1'b0;
      for (int l = 0; l < RETIRE_W; l++) begin
        pc_retired[t] |= retired[t] && i_rt_valid[l] && (i_rt_lane[l].pc == pc_r[t]);
      end
    end
  end

  // a retried instruction is the oldest of its thread, so any retire ends
  // the retry; after an escalation the older window is retired again first,
  // so the state then ends with the failing instruction's own pc
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {NUM_THREADS{RS_NONE}};
      pc_pending_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_ckstop[t]) begin
          state_r[t] <= RS_NONE;
        end else if (retry_take[t]) begin
          state_r[t] <= RS_RETRIED;
        end else if (escalate_take[t]) begin
          state_r[t] <= RS_ESCALATED;
        end else if ((state_r[t] == RS_RETRIED) && retired[t]) begin
          state_r[t] <= RS_NONE;
        end else if ((state_r[t] == RS_ESCALATED) && !pc_pending_r[t] && pc_retired[t]) begin
          state_r[t] <= RS_NONE;
        end
        if (retry_take[t]) begin
          pc_pending_r[t] <= 1'b1;
        end else if (i_refetch[t]) begin
          pc_pending_r[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_refetch[t] && pc_pending_r[t]) begin
        pc_r[t] <= i_refetch_pc;
      end
    end
  end

  // single step: after the retry kill and its refetch the thread renames the
  // failing instruction alone, then renames nothing until it retires
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= {NUM_THREADS{STEP_NONE}};
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_ckstop[t] || (i_head_err_taken[t] && !retry_take[t])) begin
          step_r[t] <= STEP_NONE;
        end else if (retry_take[t]) begin
          step_r[t] <= STEP_REFETCH;
        end else begin
          case (step_r[t])
            STEP_REFETCH: begin
              if (i_refetch[t]) begin
                step_r[t] <= STEP_RENAME;
              end
            end
            STEP_RENAME: begin
              if (i_dec_take[t]) begin
                step_r[t] <= STEP_WAIT;
              end
            end
            STEP_WAIT: begin
              if (retired[t] || i_kill[t].valid) begin
                step_r[t] <= STEP_NONE;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_single_step[t] = step_r[t] != STEP_NONE;
      o_step_block[t]  = step_r[t] == STEP_WAIT;
    end
  end

`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert
    a_step_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (step_r[t] == STEP_WAIT) |-> !i_dec_take[t]);
  end
`endif

endmodule
