`timescale 1ns / 10ps

module tb_lsu
  import wb_pkg::*;
  import wb_tb_pkg::*;
(
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  kill_t     [NUM_THREADS-1:0]           i_kill,

  output logic      [NUM_MEM_PORTS-1:0]         o_lsu_rpt_valid,
  output lsu_rpt_t  [NUM_MEM_PORTS-1:0]         o_lsu_rpt,
  output logic                                  o_lsu_ordv_valid,
  output uop_ref_t                              o_lsu_ordv,
  output logic                                  o_lsu_fill_valid,
  output lsu_fill_t                             o_lsu_fill
);

  longint cyc = 0;

  function automatic logic covered(tid_t tid, seq_t seq);
    return int'(tid) < NUM_THREADS && i_kill[tid].valid && seq_killed(seq, i_kill[tid].seq);
  endfunction

  // events are queued by the cluster model at least two cycles ahead, so the queues
  // are complete when this block sends next cycle's reports
  always @(posedge i_clk) begin
    int pick;
    if (!i_rst_n) begin
      o_lsu_rpt_valid <= '0;
      o_lsu_rpt <= '0;
      o_lsu_ordv_valid <= 1'b0;
      o_lsu_ordv <= '0;
      o_lsu_fill_valid <= 1'b0;
      o_lsu_fill <= '0;
    end else begin
      // hit, miss, bank conflict and MMIO reports at the fixed latency
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        for (int i = env.mem.rpt_q.size() - 1; i >= 0; i--) begin
          if (env.mem.rpt_q[i].port == P_MEM0 + m && env.mem.rpt_q[i].due <= cyc) begin
            env.fail($sformatf("LSU report of port %0d due in cycle %0d was not sent", m,
                               env.mem.rpt_q[i].due));
            env.mem.rpt_q.delete(i);
          end
        end
        pick = -1;
        for (int i = 0; i < env.mem.rpt_q.size(); i++) begin
          if (env.mem.rpt_q[i].port == P_MEM0 + m && env.mem.rpt_q[i].due == cyc + 1) begin
            if (pick >= 0) env.fail($sformatf("two LSU reports on port %0d in one cycle", m));
            pick = i;
          end
        end
        if (pick >= 0 && !covered(env.mem.rpt_q[pick].rpt.tid, env.mem.rpt_q[pick].rpt.seq)) begin
          o_lsu_rpt_valid[m] <= 1'b1;
          o_lsu_rpt[m] <= env.mem.rpt_q[pick].rpt;
          if (env.verbose)
            env.note($sformatf("lsu report port %0d t%0d seq %0d kind %0d mmio %0d", m,
                               env.mem.rpt_q[pick].rpt.tid, env.mem.rpt_q[pick].rpt.seq,
                               env.mem.rpt_q[pick].rpt.kind, env.mem.rpt_q[pick].rpt.mmio));
        end else begin
          o_lsu_rpt_valid[m] <= 1'b0;
          o_lsu_rpt[m] <= '0;
        end
        if (pick >= 0) env.mem.rpt_q.delete(pick);
      end

      // one miss completion a cycle, oldest due first
      pick = -1;
      for (int i = 0; i < env.mem.fill_q.size(); i++) begin
        if (covered(env.mem.fill_q[i].fill.cmpl.tid, env.mem.fill_q[i].fill.cmpl.seq)) continue;
        if (env.mem.fill_q[i].due <= cyc + 1 &&
            (pick < 0 || env.mem.fill_q[i].due < env.mem.fill_q[pick].due))
          pick = i;
      end
      o_lsu_fill_valid <= pick >= 0;
      o_lsu_fill <= (pick >= 0) ? env.mem.fill_q[pick].fill : '0;
      if (pick >= 0 && env.verbose)
        env.note($sformatf("lsu fill t%0d seq %0d dst %h", env.mem.fill_q[pick].fill.cmpl.tid,
                           env.mem.fill_q[pick].fill.cmpl.seq, env.mem.fill_q[pick].fill.dst));
      if (pick >= 0) env.mem.fill_q.delete(pick);

      // one ordering violation a cycle
      pick = -1;
      for (int i = 0; i < env.mem.ordv_q.size(); i++) begin
        if (covered(env.mem.ordv_q[i].load.tid, env.mem.ordv_q[i].load.seq)) continue;
        if (env.mem.ordv_q[i].due <= cyc + 1 &&
            (pick < 0 || env.mem.ordv_q[i].due < env.mem.ordv_q[pick].due))
          pick = i;
      end
      o_lsu_ordv_valid <= pick >= 0;
      o_lsu_ordv <= (pick >= 0) ? env.mem.ordv_q[pick].load : '0;
      if (pick >= 0) begin
        env.mem.ordv_sent++;
        if (env.verbose)
          env.note($sformatf("lsu ordering violation t%0d seq %0d", env.mem.ordv_q[pick].load.tid,
                             env.mem.ordv_q[pick].load.seq));
        env.order_kills_ok = 1'b1;
        env.mem.ordv_q.delete(pick);
      end
    end
    cyc++;
  end

endmodule
