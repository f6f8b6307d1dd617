`timescale 1ns / 10ps

module tb_cover
  import wb_pkg::*;
  import wb_tb_pkg::*;
(
  input logic                                 i_clk,
  input logic                                 i_rst_n,
  input logic     [NUM_THREADS-1:0][RENAME_W-1:0] i_dec_valid,
  input logic     [NUM_THREADS-1:0][RENAME_W-1:0] o_dec_ready,
  input dec_uop_t [NUM_THREADS-1:0][RENAME_W-1:0] i_dec_uop,
  input logic     [NUM_PORTS-1:0]                 o_iss_valid,
  input iss_pkt_t [NUM_PORTS-1:0]                 o_iss_pkt,
  input logic     [NUM_PORTS-1:0]                 o_iss_cancel,
  input logic     [1:0]                           i_vwake_valid,
  input kill_t    [NUM_THREADS-1:0]               o_kill,
  input logic     [NUM_THREADS-1:0]               o_trap_valid,
  input trap_t    [NUM_THREADS-1:0]               o_trap,
  input logic     [NUM_THREADS-1:0]               i_irq,
  input logic     [RETIRE_W-1:0]                  o_rt_valid,
  input tid_t                                     o_rt_tid
);

  localparam int WALK_SLACK = 4;
  localparam int ORDER_WINDOW = 12;
  localparam int SHADOW_RUN = HARDEN_DELAY + 4;
  localparam int SPEC_OFF_USES = 3;
  localparam int SPEC_OFF_CYCLES = 16;

  // Events are formed at the falling edge, where ports and testbench state are settled, and
  // sampled by the cover statements at the next rising edge. This keeps them clear of the
  // order in which the testbench blocks run at the rising edge.
  longint cyc;
  logic [NUM_THREADS-1:0] ev_mispredict_ckpt;
  logic [NUM_THREADS-1:0] ev_mispredict_walk;
  logic ev_ckpt_ends_walk;
  logic ev_both_recover;
  logic ev_cut_branch;
  logic ev_cut_nonretry;
  logic ev_cut_inst_end;
  logic ev_irq_stops_retire;
  logic ev_shadow_full;
  logic ev_starve_forced;
  logic ev_div_freed;
  logic ev_cancel_then_kill;
  logic ev_cancel_branch;
  logic ev_backoff_on_again;
  logic ev_mmio_first;
  logic ev_mmio_performed;
  logic ev_order_other_renames;
  logic ev_store_dropped;

  // monitor state
  longint walk_end[NUM_THREADS];
  seq_t walk_seq[NUM_THREADS];
  longint order_end[NUM_THREADS];
  logic [NUM_THREADS-1:0] irq_retired;
  int full_retire_run;
  logic div_busy;
  tid_t div_tid;
  seq_t div_seq;
  logic div_killed;
  longint seen_cancel_then_kill;
  longint seen_cancel_branch;
  longint seen_mmio_first;
  longint seen_mmio_perform;
  longint seen_store_kills;
  int use_index;
  int spec_off_uses;
  longint last_spec_use;

  function automatic logic [7:0] kill_row(seq_t seq);
    return 8'(seq[SEQ_W-1:LANE_W]) + 8'(seq[LANE_W-1:0] != '0);
  endfunction

  // the reason a presented group was cut before its last valid lane
  task automatic group_cuts(int t);
    int taken;
    int shown;
    logic branch_taken;
    logic ends_later;
    taken = $countones(o_dec_ready[t] & i_dec_valid[t]);
    shown = $countones(i_dec_valid[t]);
    if (taken == 0 || taken >= shown) return;
    branch_taken = 1'b0;
    for (int l = 0; l < taken; l++) branch_taken |= i_dec_uop[t][l].cls == CL_BR;
    ends_later = 1'b0;
    for (int l = taken; l < shown; l++) ends_later |= i_dec_uop[t][l].inst_end;
    if (branch_taken && i_dec_uop[t][taken].cls == CL_BR) ev_cut_branch = 1'b1;
    if (i_dec_uop[t][taken].nonretry || i_dec_uop[t][0].nonretry) ev_cut_nonretry = 1'b1;
    if (!ends_later) ev_cut_inst_end = 1'b1;
  endtask

  always @(negedge i_clk) begin
    ev_mispredict_ckpt = '0;
    ev_mispredict_walk = '0;
    ev_ckpt_ends_walk = 1'b0;
    ev_both_recover = 1'b0;
    ev_cut_branch = 1'b0;
    ev_cut_nonretry = 1'b0;
    ev_cut_inst_end = 1'b0;
    ev_irq_stops_retire = 1'b0;
    ev_shadow_full = 1'b0;
    ev_starve_forced = 1'b0;
    ev_div_freed = 1'b0;
    ev_cancel_then_kill = 1'b0;
    ev_cancel_branch = 1'b0;
    ev_backoff_on_again = 1'b0;
    ev_mmio_first = 1'b0;
    ev_mmio_performed = 1'b0;
    ev_order_other_renames = 1'b0;
    ev_store_dropped = 1'b0;

    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        walk_end[t] = -1;
        order_end[t] = -1;
      end
      irq_retired = '0;
      full_retire_run = 0;
      div_busy = 1'b0;
      div_killed = 1'b0;
    end else begin
      // recoveries
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (o_kill[t].valid && o_kill[t].reason == KR_MISPREDICT) begin
          if (tb_top.t2_has_ckpt[t]) begin
            ev_mispredict_ckpt[t] = 1'b1;
            if (cyc <= walk_end[t] && seq_older(o_kill[t].seq, walk_seq[t]))
              ev_ckpt_ends_walk = 1'b1;
          end else begin
            automatic logic [7:0] rows = tb_top.m_tail_row[t] - kill_row(o_kill[t].seq);
            if (rows >= 8'd2 && !rows[7]) begin
              ev_mispredict_walk[t] = 1'b1;
              walk_end[t] = cyc + 2 * longint'(rows) + WALK_SLACK;
              walk_seq[t] = o_kill[t].seq;
            end
          end
        end

        // the thread renames again only after its walk, and the walk alternates between threads
        if ((o_dec_ready[t] & i_dec_valid[t]) != '0) walk_end[t] = -1;
      end
      ev_both_recover = NUM_THREADS > 1 && (o_kill[0].valid && o_kill[NUM_THREADS-1].valid);

      // rename groups
      for (int t = 0; t < NUM_THREADS; t++) group_cuts(t);

      // interrupts taken after the thread retired with the request pending, so retire stopped
      // for the interrupt and the window drained
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (o_trap_valid[t] && o_trap[t].kind == TK_INTERRUPT && irq_retired[t])
          ev_irq_stops_retire = 1'b1;
        if (o_trap_valid[t] || !i_irq[t]) irq_retired[t] = 1'b0;
        else if (o_rt_valid != '0 && o_rt_tid == tid_t'(t)) irq_retired[t] = 1'b1;
      end
      full_retire_run = (o_rt_valid == '1) ? full_retire_run + 1 : 0;
      ev_shadow_full = full_retire_run >= SHADOW_RUN;

      // starvation guard
      for (int t = 0; t < NUM_THREADS && NUM_THREADS > 1; t++)
        if ((o_dec_ready[t] & i_dec_valid[t]) != '0 && i_dec_valid[NUM_THREADS-1-t][0] &&
            tb_top.m_wait[t] >= int'(tb_top.m_starve_limit))
          ev_starve_forced = 1'b1;

      // the divide on ALU/MUL/DIV, its kill and the next issue on that port
      if (div_busy && i_vwake_valid[0]) div_busy = 1'b0;
      if (div_busy && o_kill[div_tid].valid && seq_killed(div_seq, o_kill[div_tid].seq)) begin
        div_busy = 1'b0;
        div_killed = 1'b1;
      end
      if (o_iss_cancel[P_ALUMD]) div_busy = 1'b0;
      if (o_iss_valid[P_ALUMD]) begin
        if (div_killed) ev_div_freed = 1'b1;
        div_killed = 1'b0;
        if (o_iss_pkt[P_ALUMD].cls == CL_DIV) begin
          div_busy = 1'b1;
          div_tid = o_iss_pkt[P_ALUMD].tid;
          div_seq = o_iss_pkt[P_ALUMD].seq;
        end
      end

      // ordering-violation flush while the other thread renames
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (o_kill[t].valid && o_kill[t].reason == KR_ORDER) order_end[t] = cyc + ORDER_WINDOW;
        else if (NUM_THREADS > 1 && cyc <= order_end[t] &&
                 (o_dec_ready[NUM_THREADS-1-t] & i_dec_valid[NUM_THREADS-1-t]) != '0)
          ev_order_other_renames = 1'b1;
      end
    end

    // testbench counters, followed across resets
    ev_cancel_then_kill = tb_top.cancel_then_kill > seen_cancel_then_kill;
    ev_cancel_branch = tb_top.cancel_br > seen_cancel_branch;
    ev_mmio_first = env.mem.mmio_first > seen_mmio_first;
    ev_mmio_performed = env.mem.mmio_perform > seen_mmio_perform;
    ev_store_dropped = env.mem.store_kills > seen_store_kills;
    seen_cancel_then_kill = tb_top.cancel_then_kill;
    seen_cancel_branch = tb_top.cancel_br;
    seen_mmio_first = env.mem.mmio_first;
    seen_mmio_perform = env.mem.mmio_perform;
    seen_store_kills = env.mem.store_kills;

    // first uses of load hits as the replay tests record them, speculative ones within two
    // cycles of the report latency
    if (use_index > env.ld_use_delta.size()) begin
      use_index = 0;
      spec_off_uses = 0;
      last_spec_use = -1;
    end
    while (use_index < env.ld_use_delta.size()) begin
      if (env.ld_use_delta[use_index] <= LSU_RPT_LAT + 2) begin
        if (last_spec_use >= 0 && spec_off_uses >= SPEC_OFF_USES &&
            env.ld_use_cycle[use_index] - last_spec_use >= SPEC_OFF_CYCLES)
          ev_backoff_on_again = 1'b1;
        last_spec_use = env.ld_use_cycle[use_index];
        spec_off_uses = 0;
      end else spec_off_uses++;
      use_index++;
    end
    cyc++;
  end

  initial begin
    cyc = 0;
    seen_cancel_then_kill = 0;
    seen_cancel_branch = 0;
    seen_mmio_first = 0;
    seen_mmio_perform = 0;
    seen_store_kills = 0;
    use_index = 0;
    spec_off_uses = 0;
    last_spec_use = -1;
  end

  // cover points of the verification plan, written out per thread because the coverage data
  // merges the instances of a generate loop into one point
  c_mispredict_ckpt_t0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_mispredict_ckpt[0]);

  c_mispredict_walk_t0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_mispredict_walk[0]);

  c_ckpt_ends_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_ckpt_ends_walk);

  if (NUM_THREADS > 1) begin : g_two
    c_mispredict_ckpt_t1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_mispredict_ckpt[NUM_THREADS-1]);

    c_mispredict_walk_t1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_mispredict_walk[NUM_THREADS-1]);

    c_both_recover :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_both_recover);

    c_starve_forced :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_starve_forced);

    c_order_other_renames :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_order_other_renames);
  end

  c_cut_branch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_cut_branch);

  c_cut_nonretry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_cut_nonretry);

  c_cut_inst_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_cut_inst_end);

  c_irq_stops_retire :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_irq_stops_retire);

  c_shadow_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_shadow_full);

  c_div_freed_by_kill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_div_freed);

  c_cancel_then_kill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_cancel_then_kill);

  c_cancel_branch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_cancel_branch);

  c_backoff_on_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_backoff_on_again);

  c_mmio_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_mmio_first);

  c_mmio_performed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_mmio_performed);

  c_store_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_store_dropped);

endmodule

bind tb_top tb_cover u_cover (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_dec_valid   (i_dec_valid),
  .o_dec_ready   (o_dec_ready),
  .i_dec_uop     (i_dec_uop),
  .o_iss_valid   (o_iss_valid),
  .o_iss_pkt     (o_iss_pkt),
  .o_iss_cancel  (o_iss_cancel),
  .i_vwake_valid (i_vwake_valid),
  .o_kill        (o_kill),
  .o_trap_valid  (o_trap_valid),
  .o_trap        (o_trap),
  .i_irq         (i_irq),
  .o_rt_valid    (o_rt_valid),
  .o_rt_tid      (o_rt_tid)
);
