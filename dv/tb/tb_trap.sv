`timescale 1ns / 10ps

module tb_trap
  import wb_pkg::*;
  import wb_tb_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic     [NUM_THREADS-1:0]        i_trap_valid,
  input  trap_t    [NUM_THREADS-1:0]        i_trap,
  input  kill_t    [NUM_THREADS-1:0]        i_kill,
  output logic     [NUM_THREADS-1:0]        o_irq,
  output cause_t   [NUM_THREADS-1:0]        o_irq_cause,
  output logic     [NUM_THREADS-1:0]        o_redirect_valid,
  output vaddr_t   [NUM_THREADS-1:0]        o_redirect_pc
);

  longint cyc = 0;
  longint irq_next[NUM_THREADS];
  longint irq_raised[NUM_THREADS];
  logic irq_late_reported[NUM_THREADS];

  // fetch resumes at the handler from the cycle after the trap
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_redirect_valid[t] = i_rst_n && i_trap_valid[t] && (i_trap[t].kind != TK_MCHECK);
      o_redirect_pc[t] = handler_pc(i_trap[t]);
    end
  end

  function automatic longint gap();
    return longint'($urandom_range(env.irq_gap_min, env.irq_gap_max));
  endfunction

  always @(posedge i_clk) begin
    string msg;
    longint latency;
    kill_reason_e reason;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!i_rst_n) begin
        o_irq[t] <= 1'b0;
        o_irq_cause[t] <= '0;
        irq_next[t] = cyc + gap();
        irq_late_reported[t] = 1'b0;
      end else if (i_trap_valid[t]) begin
        reason = (i_trap[t].kind == TK_INTERRUPT) ? KR_INTERRUPT :
            (i_trap[t].kind == TK_MCHECK) ? KR_MCHECK : KR_EXCEPTION;
        env.check(i_kill[t].valid && !i_kill[t].refetch && i_kill[t].reason == reason,
                  $sformatf("thread %0d trap kind %0d without a matching kill (valid %0d refetch %0d reason %0d)",
                            t, i_trap[t].kind, i_kill[t].valid, i_kill[t].refetch, i_kill[t].reason));
        msg = env.lost_sync[t] ? "" : env.refm[t].check_trap(i_trap[t], o_irq[t], o_irq_cause[t]);
        env.check(msg == "", $sformatf("thread %0d %s", t, msg));
        if (env.verbose)
          env.note($sformatf("trap t%0d kind %0d cause %0d pc %h tval %h", t, i_trap[t].kind,
                             i_trap[t].cause, i_trap[t].pc, i_trap[t].tval));
        if (i_trap[t].kind == TK_INTERRUPT) begin
          latency = cyc - irq_raised[t];
          env.irq_count[t]++;
          if (latency > env.irq_worst_latency) env.irq_worst_latency = int'(latency);
          env.check(latency <= env.irq_max_latency,
                    $sformatf("thread %0d interrupt taken %0d cycles after the request, bound %0d",
                              t, latency, env.irq_max_latency));
          o_irq[t] <= 1'b0;
          irq_next[t] = cyc + gap();
          irq_late_reported[t] = 1'b0;
        end
      end else if (o_irq[t]) begin
        if (!irq_late_reported[t] && cyc - irq_raised[t] > env.irq_max_latency + 200) begin
          env.fail($sformatf("thread %0d interrupt raised in cycle %0d never taken", t,
                             irq_raised[t]));
          irq_late_reported[t] = 1'b1;
        end
      end else if (env.irq_enable[t] && cyc >= irq_next[t]) begin
        o_irq[t] <= 1'b1;
        o_irq_cause[t] <= cause_t'(($urandom_range(0, 2) * 4) + 3);
        irq_raised[t] = cyc + 1;
      end
    end
    cyc++;
  end

endmodule
