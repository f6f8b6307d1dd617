module wb_commit
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,
    input logic   [NUM_THREADS-1:0] i_retire_block,
    input logic                     i_err_freeze,

    // reorder buffer head
    input  logic     [NUM_THREADS-1:0]               i_head_valid,
    input  rob_row_t [NUM_THREADS-1:0]               i_head_row,
    input  rob_rd_t  [NUM_THREADS-1:0][RETIRE_W-1:0] i_head,
    input  logic     [NUM_THREADS-1:0][    XLEN-1:0] i_tval,
    output logic                                     o_retire_valid,
    output tid_t                                     o_retire_tid,
    output logic     [   RETIRE_W-1:0]               o_retire_mask,
    output rob_row_t                                 o_pc_rd_row,
    input  vaddr_t   [   RENAME_W-1:0]               i_pc_rd,

    // committed maps and shadow queues
    output retire_map_t [   RETIRE_W-1:0]             o_retire_map,
    input  logic        [NUM_DOMAINS-1:0][SHADOW_W:0] i_shadow_room,
    output seq_t        [NUM_THREADS-1:0]             o_harden_seq,

    // flush requests to wb_recover
    output logic         [NUM_THREADS-1:0] o_flush_req,
    output seq_t         [NUM_THREADS-1:0] o_flush_seq,
    output kill_reason_e [NUM_THREADS-1:0] o_flush_reason,

    // execute-at-head
    output seq_t [NUM_THREADS-1:0] o_head_seq,
    output logic [NUM_THREADS-1:0] o_window_empty,

    // interrupts and trap hand-off
    input  logic   [NUM_THREADS-1:0] i_irq,
    input  cause_t [NUM_THREADS-1:0] i_irq_cause,
    output logic   [NUM_THREADS-1:0] o_trap_valid,
    output trap_t  [NUM_THREADS-1:0] o_trap,

    // store release and status
    output logic    [NUM_THREADS-1:0] o_st_rel_valid,
    output seq_t    [NUM_THREADS-1:0] o_st_rel_seq,
    output fflags_t [NUM_THREADS-1:0] o_fflags,

    // retire trace
    output logic     [RETIRE_W-1:0] o_rt_valid,
    output tid_t                    o_rt_tid,
    output rt_lane_t [RETIRE_W-1:0] o_rt_lane
);

  localparam int FP_DOM = NUM_DOMAINS - 1;
  localparam int CNT_W = $clog2(RETIRE_W + 1);
  localparam int ROOM_W = SHADOW_W + 1;
  localparam seq_t SEQ_RESET = '1;


  // retire point, delay line, hardening point
  seq_t       [NUM_THREADS-1:0]                   retire_seq_r;
  seq_t       [NUM_THREADS-1:0]                   retire_seq_nxt;
  seq_t       [NUM_THREADS-1:0][HARDEN_DELAY-1:0] delay_r;
  seq_t       [NUM_THREADS-1:0]                   harden_r;
  seq_t       [NUM_THREADS-1:0]                   harden_nxt;
  logic       [NUM_THREADS-1:0]                   window_empty;

  // head row decode
  logic       [NUM_THREADS-1:0][    RETIRE_W-1:0] lane_live;
  logic       [NUM_THREADS-1:0][    RETIRE_W-1:0] lane_clean;
  logic       [NUM_THREADS-1:0]                   head_live;
  logic       [NUM_THREADS-1:0][      LANE_W-1:0] first_lane;
  rob_rd_t    [NUM_THREADS-1:0]                   first_uop;
  logic       [NUM_THREADS-1:0]                   first_killed;
  logic       [NUM_THREADS-1:0][    RETIRE_W-1:0] lane_mask;

  // exceptions and interrupts at the head
  logic       [NUM_THREADS-1:0]                   exc_take;
  cause_t     [NUM_THREADS-1:0]                   exc_cause;
  logic       [NUM_THREADS-1:0]                   irq_take;
  logic       [NUM_THREADS-1:0]                   trap_ready;
  logic                                           trap_any;
  tid_t                                           trap_tid;
  tid_t                                           trap_last_r;
  logic       [NUM_THREADS-1:0]                   trap_next;
  logic       [NUM_THREADS-1:0]                   trap_cand_r;
  tid_t                                           trap_cand_tid_r;
  logic       [NUM_THREADS-1:0]                   flush_hold_r;

  // trap hand-off, one cycle after the request
  logic                                           trap_pend_r;
  tid_t                                           trap_tid_r;
  seq_t                                           trap_seq_r;
  trap_kind_e                                     trap_kind_r;
  cause_t                                         trap_cause_r;
  logic       [       XLEN-1:0]                   trap_tval_r;
  logic       [     LANE_W-1:0]                   trap_lane_r;

  // retire select
  logic       [NUM_THREADS-1:0]                   retire_ready;
  logic       [NUM_THREADS-1:0]                   retire_thread;
  tid_t                                           retire_tid;
  tid_t                                           retire_last_r;
  logic       [   RETIRE_W-1:0]                   retire_mask;
  seq_t                                           retire_last_seq;

  // committed fp flags
  fflags_t    [NUM_THREADS-1:0]                   fflags_r;
  fflags_t                                        fflags_retired;

  // retire trace, pc joins a cycle later
  logic       [   RETIRE_W-1:0]                   rt_valid_r;
  tid_t                                           rt_tid_r;
  rt_lane_t   [   RETIRE_W-1:0]                   rt_lane_r;
  logic       [     LANE_W-1:0]                   rt_first_r;
  rt_lane_t   [   RETIRE_W-1:0]                   rt_lane_nxt;
  logic       [   RETIRE_W-1:0]                   rt_valid_nxt;

  // head row lanes
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_live[t]  = 1'b0;
      first_lane[t] = '0;
      for (int l = RETIRE_W - 1; l >= 0; l--) begin
        lane_live[t][l] = i_head_valid[t] && i_head[t][l].valid;
        lane_clean[t][l] = lane_live[t][l] && i_head[t][l].done && !i_head[t][l].exc &&
            !i_head[t][l].res_err && !i_head[t][l].par_err &&
            !(i_kill[t].valid && seq_killed(i_head[t][l].seq, i_kill[t].seq));
        if (lane_live[t][l]) begin
          head_live[t]  = 1'b1;
          first_lane[t] = LANE_W'(l);
        end
      end
      first_uop[t] = i_head[t][first_lane[t]];
      first_killed[t] = i_kill[t].valid && seq_killed(first_uop[t].seq, i_kill[t].seq);
    end
  end

  // retirable prefix of each thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [CNT_W-1:0] int_cnt;
      logic [CNT_W-1:0] fp_cnt;
      logic [RETIRE_W-1:0] take;
      logic run;
      logic room_ok;
      logic nonretry_ok;
      logic end_seen;

      int_cnt = '0;
      fp_cnt = '0;
      run = 1'b1;
      for (int l = 0; l < RETIRE_W; l++) begin
        if (lane_live[t][l] && i_head[t][l].dst_valid) begin
          if (i_head[t][l].dst_fp) begin
            fp_cnt = fp_cnt + 1'b1;
          end else begin
            int_cnt = int_cnt + 1'b1;
          end
        end
        room_ok = (ROOM_W'(int_cnt) <= i_shadow_room[DOM_INT]) &&
            ((fp_cnt == '0) || (FP_EN && (ROOM_W'(fp_cnt) <= i_shadow_room[FP_DOM])));
        nonretry_ok = !i_head[t][l].nonretry || (window_empty[t] && (first_lane[t] == LANE_W'(l)));
        if (LANE_W'(l) >= first_lane[t]) begin
          run = run && lane_clean[t][l] && room_ok && nonretry_ok;
        end
        take[l] = run && (LANE_W'(l) >= first_lane[t]);
      end

      // whole instructions only
      end_seen = 1'b0;
      for (int l = RETIRE_W - 1; l >= 0; l--) begin
        end_seen = end_seen || (take[l] && i_head[t][l].inst_end);
        lane_mask[t][l] = take[l] && end_seen;
      end

      // a pending interrupt stops retire, except for a non-retryable micro-op
      // at the head, which may already have issued and so must not be killed
      if (i_irq[t]) begin
        if (first_uop[t].nonretry) begin
          lane_mask[t] &= RETIRE_W'(1) << first_lane[t];
        end else begin
          lane_mask[t] = '0;
        end
      end
    end
  end

  // exception in the head instruction
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic in_inst;
      logic prior_clean;

      exc_take[t] = 1'b0;
      exc_cause[t] = first_uop[t].cause;
      in_inst = 1'b0;
      prior_clean = 1'b1;
      for (int l = 0; l < RETIRE_W; l++) begin
        if (first_lane[t] == LANE_W'(l)) begin
          in_inst = 1'b1;
        end
        if (in_inst && prior_clean && !exc_take[t] && lane_live[t][l] && i_head[t][l].done &&
            i_head[t][l].exc) begin
          exc_take[t]  = 1'b1;
          exc_cause[t] = i_head[t][l].cause;
        end
        prior_clean = prior_clean && (!in_inst || lane_clean[t][l]);
        in_inst = in_inst && !i_head[t][l].inst_end;
      end
      exc_take[t] = exc_take[t] && head_live[t] && !first_killed[t];
      irq_take[t] = i_irq[t] && head_live[t] && !first_killed[t] &&
          (!first_uop[t].nonretry || exc_take[t]);
      trap_ready[t] = (exc_take[t] || irq_take[t]) && window_empty[t] && !i_retire_block[t] &&
          !flush_hold_r[t];
    end
  end

  // a thread that can trap is registered as the candidate first, so the
  // candidate flop rather than the exception logic steals the pc read port
  // from retire; the request follows in the next cycle if still ready
  assign trap_tid = trap_cand_tid_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_flush_req[t] = trap_cand_r[t] && trap_ready[t];
      o_flush_seq[t] = first_uop[t].seq;
      o_flush_reason[t] = irq_take[t] ? KR_INTERRUPT : KR_EXCEPTION;
      trap_next[t] = trap_ready[t] && !o_flush_req[t];
      retire_ready[t] = (|lane_mask[t]) && !i_retire_block[t] && !(|trap_cand_r);
    end
  end

  assign trap_any = |o_flush_req;

  // retire select
  assign retire_tid = rr_pick(retire_ready, retire_last_r);
  assign retire_mask = (|retire_ready) ? lane_mask[retire_tid] : '0;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      retire_thread[t] = (|retire_ready) && (retire_tid == tid_t'(t));
    end
  end

  assign o_retire_valid = |retire_ready;
  assign o_retire_tid = retire_tid;
  assign o_retire_mask = retire_mask;
  assign o_pc_rd_row = (|trap_cand_r) ? i_head_row[trap_cand_tid_r] : i_head_row[retire_tid];

  // committed map writes and shadow pushes
  always_comb begin
    for (int l = 0; l < RETIRE_W; l++) begin
      o_retire_map[l].valid = retire_mask[l] && i_head[retire_tid][l].dst_valid;
      o_retire_map[l].tid = retire_tid;
      o_retire_map[l].seq = i_head[retire_tid][l].seq;
      o_retire_map[l].fp = i_head[retire_tid][l].dst_fp;
      o_retire_map[l].arch = i_head[retire_tid][l].dst_arch;
      o_retire_map[l].new_tag = i_head[retire_tid][l].new_tag;
      o_retire_map[l].prev_tag = i_head[retire_tid][l].prev_tag;
    end
  end

  // youngest retired seq and accrued flags
  always_comb begin
    retire_last_seq = i_head[retire_tid][0].seq;
    fflags_retired  = fflags_r[retire_tid];
    for (int l = 0; l < RETIRE_W; l++) begin
      if (retire_mask[l]) begin
        retire_last_seq = i_head[retire_tid][l].seq;
        if (i_head[retire_tid][l].fflags_wr) begin
          fflags_retired = i_head[retire_tid][l].fflags;
        end else begin
          fflags_retired = fflags_retired | i_head[retire_tid][l].fflags;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      retire_seq_nxt[t] = retire_thread[t] ? retire_last_seq : retire_seq_r[t];
    end
  end

  // the delay line takes this cycle's retire point, so a micro-op retired in
  // cycle r reaches H at the end of r+12; a frozen cycle holds H only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_seq_r <= {NUM_THREADS{SEQ_RESET}};
      delay_r <= {(NUM_THREADS * HARDEN_DELAY) {SEQ_RESET}};
      harden_r <= {NUM_THREADS{SEQ_RESET}};
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        retire_seq_r[t] <= retire_seq_nxt[t];
        delay_r[t][0]   <= retire_seq_nxt[t];
        for (int k = 1; k < HARDEN_DELAY; k++) begin
          delay_r[t][k] <= delay_r[t][k-1];
        end
        harden_r[t] <= harden_nxt[t];
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      window_empty[t] = (harden_r[t] == retire_seq_r[t]);
    end
  end

  // the shadow queues pop in the hardening cycle itself, so at four retires a
  // cycle the 48 entries of twelve cycles are enough
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      harden_nxt[t] = i_err_freeze ? harden_r[t] : delay_r[t][HARDEN_DELAY-1];
    end
  end

  assign o_window_empty = window_empty;
  assign o_harden_seq   = harden_nxt;
  assign o_st_rel_seq   = harden_r;

  // release is valid in every cycle out of reset, including the first
  assign o_st_rel_valid = {NUM_THREADS{i_rst_n}};

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_head_seq[t] = first_uop[t].seq;
    end
  end

  // fp flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fflags_r <= '0;
    end else if (o_retire_valid) begin
      fflags_r[retire_tid] <= fflags_retired;
    end
  end

  assign o_fflags = fflags_r;

  // arbitration state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_last_r <= '0;
      trap_last_r <= '0;
      flush_hold_r <= '0;
      trap_cand_r <= '0;
      trap_cand_tid_r <= '0;
    end else begin
      if (o_retire_valid) begin
        retire_last_r <= retire_tid;
      end
      if (trap_any) begin
        trap_last_r <= trap_tid;
      end
      flush_hold_r <= o_flush_req;
      for (int t = 0; t < NUM_THREADS; t++) begin
        trap_cand_r[t] <= (|trap_next) && (rr_pick(trap_next, trap_last_r) == tid_t'(t));
      end
      trap_cand_tid_r <= rr_pick(trap_next, trap_last_r);
    end
  end

  // trap hand-off
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trap_pend_r <= 1'b0;
    end else begin
      trap_pend_r <= trap_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (trap_any) begin
      trap_tid_r  <= trap_tid;
      trap_seq_r  <= first_uop[trap_tid].seq;
      trap_lane_r <= first_lane[trap_tid];
      if (irq_take[trap_tid]) begin
        trap_kind_r  <= TK_INTERRUPT;
        trap_cause_r <= i_irq_cause[trap_tid];
        trap_tval_r  <= '0;
      end else begin
        trap_kind_r  <= TK_EXCEPTION;
        trap_cause_r <= exc_cause[trap_tid];
        trap_tval_r  <= i_tval[trap_tid];
      end
    end
  end

  // the trap leaves only with the kill that wb_recover made of the request
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_trap_valid[t] = i_rst_n && trap_pend_r && (trap_tid_r == tid_t'(t)) &&
          i_kill[t].valid && !i_kill[t].keep_rows && (i_kill[t].seq == trap_seq_r);
      o_trap[t].kind = trap_kind_r;
      o_trap[t].cause = trap_cause_r;
      o_trap[t].pc = i_pc_rd[trap_lane_r];
      o_trap[t].tval = trap_tval_r;
    end
  end

  // retire trace, compacted by the first retired lane
  always_comb begin
    for (int k = 0; k < RETIRE_W; k++) begin
      logic [LANE_W-1:0] src;
      src = first_lane[retire_tid] + LANE_W'(k);
      rt_valid_nxt[k] = retire_mask[src];
      rt_lane_nxt[k].seq = i_head[retire_tid][src].seq;
      rt_lane_nxt[k].rob = {i_head_row[retire_tid], src};
      rt_lane_nxt[k].pc = '0;
      rt_lane_nxt[k].inst_end = i_head[retire_tid][src].inst_end;
      rt_lane_nxt[k].dst_valid = i_head[retire_tid][src].dst_valid;
      rt_lane_nxt[k].dst_fp = i_head[retire_tid][src].dst_fp;
      rt_lane_nxt[k].dst_arch = i_head[retire_tid][src].dst_arch;
      rt_lane_nxt[k].dst_tag = i_head[retire_tid][src].new_tag;
      rt_lane_nxt[k].fflags = i_head[retire_tid][src].fflags;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_valid_r <= '0;
    end else begin
      rt_valid_r <= rt_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_retire_valid) begin
      rt_tid_r   <= retire_tid;
      rt_lane_r  <= rt_lane_nxt;
      rt_first_r <= first_lane[retire_tid];
    end
  end

  always_comb begin
    for (int k = 0; k < RETIRE_W; k++) begin
      o_rt_valid[k] = i_rst_n && rt_valid_r[k];
      o_rt_lane[k] = rt_lane_r[k];
      o_rt_lane[k].pc = i_pc_rd[rt_first_r+LANE_W'(k)];
    end
  end

  assign o_rt_tid = rt_tid_r;

`ifndef SYNTHESIS
  logic [RETIRE_W-1:0] retire_bad;
  logic [RETIRE_W-1:0] retire_gap;
  logic [RETIRE_W-1:0] retire_prev;
  logic [RETIRE_W-1:0] retire_first;

  assign retire_prev  = {o_retire_mask[RETIRE_W-2:0], 1'b0};
  assign retire_first = RETIRE_W'(1) << first_lane[o_retire_tid];
  assign retire_gap   = o_retire_mask & ~retire_prev & ~retire_first;

  always_comb begin
    for (int l = 0; l < RETIRE_W; l++) begin
      retire_bad[l] = o_retire_mask[l] && !(lane_live[o_retire_tid][l] &&
          i_head[o_retire_tid][l].done && !i_head[o_retire_tid][l].exc);
    end
  end

  // in order from the first live lane, done lanes only
  a_retire_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_bad == '0);

  a_retire_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_gap == '0);

  a_retire_after_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_valid |-> seq_older(
      retire_seq_r[o_retire_tid], first_uop[o_retire_tid].seq
  ));

  a_retire_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> !i_retire_block[o_retire_tid]);

  a_retire_one_thread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(retire_thread));

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert
    a_harden_behind_retire :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !seq_older(
        retire_seq_r[t], harden_r[t]
    ));

    a_harden_forward :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !seq_older(
        harden_r[t], $past(harden_r[t])
    ));

    a_trap_window_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trap_valid[t] |-> window_empty[t]);
  end
`endif

endmodule
