`timescale 1ns / 10ps

module tb_cluster
  import wb_pkg::*;
  import wb_tb_pkg::*;
(
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,

  input  logic     [NUM_PORTS-1:0]              i_iss_valid,
  input  iss_pkt_t [NUM_PORTS-1:0]              i_iss_pkt,
  input  logic     [NUM_PORTS-1:0]              i_iss_cancel,
  input  kill_t    [NUM_THREADS-1:0]            i_kill,

  input  logic     [RETIRE_W-1:0]               i_rt_valid,
  input  tid_t                                  i_rt_tid,
  input  rt_lane_t [RETIRE_W-1:0]               i_rt_lane,
  input  seq_t     [NUM_THREADS-1:0]            i_rt_harden,
  input  seq_t     [NUM_THREADS-1:0]            i_st_rel_seq,

  output logic     [NUM_PORTS-1:0]              o_cmpl_valid,
  output cmpl_t    [NUM_PORTS-1:0]              o_cmpl,
  output logic     [1:0]                        o_vwake_valid,
  output ptag_t    [1:0]                        o_vwake_tag,
  output logic                                  o_cluster_err,
  output logic                                  o_br_valid,
  output br_rsl_t                               o_br
);

  typedef struct {
    longint due;
    cmpl_t cmpl;
    logic is_br;
    br_rsl_t br;
  } cmpl_ev_t;

  typedef struct {
    longint due;
    tid_t tid;
    seq_t seq;
    ptag_t tag;
  } wake_ev_t;

  typedef struct {
    tid_t tid;
    seq_t seq;
    logic dst_valid;
    ptag_t dst;
  } flight_t;

  typedef struct {
    seq_t seq;
    ptag_t prev;
  } harden_ev_t;

  // error deposit hook for the directed rollback tests
  typedef struct {
    seq_t  seq;
    areg_t arch;
    ptag_t new_tag;
    ptag_t prev_tag;
  } dep_hist_t;

  logic     [NUM_PORTS-1:0] base_cmpl_valid;
  cmpl_t    [NUM_PORTS-1:0] base_cmpl;
  bit                       dep_late_req;
  tid_t                     dep_late_tid;
  seq_t                     dep_late_seq;
  bit                       dep_cluster_req;
  int                       dep_tid;
  vaddr_t                   dep_pc;
  int                       dep_count;
  dep_hist_t                dep_hist[NUM_THREADS][$];
  ptag_t                    dep_cmap[NUM_THREADS][32];

  cmpl_ev_t pending[NUM_PORTS][$];
  wake_ev_t wakes[$];
  flight_t flight[NUM_THREADS][$];
  harden_ev_t harden_q[NUM_THREADS][$];
  longint ready_at[NUM_PTAGS];
  ptag_t cmap[NUM_THREADS][32];
  logic [XLEN-1:0] csr[NUM_THREADS];

  longint cyc = 0;
  logic [NUM_PORTS-1:0] last_valid;
  iss_pkt_t last_pkt[NUM_PORTS];
  logic div_live;
  tid_t div_tid;
  seq_t div_seq;
  longint div_busy_until;
  logic mul_live;
  tid_t mul_tid;
  seq_t mul_seq;
  longint mul_cycle;

  function automatic string pkt_str(int port, iss_pkt_t pkt);
    return $sformatf("port %0d t%0d seq %0d rob %0d pc %h cls %0d ctrl %h", port, pkt.tid,
                     pkt.seq, pkt.rob, pkt.pc, pkt.cls, pkt.ctrl);
  endfunction

  function automatic logic covered(tid_t tid, seq_t seq);
    return i_kill[tid].valid && seq_killed(seq, i_kill[tid].seq);
  endfunction

  function automatic logic port_ok(int port, uop_class_e cls);
    case (cls)
      CL_ALU: return port <= P_ALUMD;
      CL_BR, CL_CSR: return port == P_ALUBR;
      CL_MUL, CL_DIV: return port == P_ALUMD;
      CL_LOAD, CL_STORE, CL_FENCE: return port == P_MEM0 || port == P_MEM1;
      CL_FMA, CL_FMISC: return port == P_FP0 || port == P_FP1;
      CL_FDIV: return port == P_FP1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void drop_uop(tid_t tid, seq_t seq, logic all_younger);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = pending[p].size() - 1; i >= 0; i--) begin
        if (pending[p][i].cmpl.tid == tid && (all_younger ? seq_killed(pending[p][i].cmpl.seq, seq)
                                              : pending[p][i].cmpl.seq == seq))
          pending[p].delete(i);
      end
    end
    for (int i = wakes.size() - 1; i >= 0; i--) begin
      if (wakes[i].tid == tid && (all_younger ? seq_killed(wakes[i].seq, seq) : wakes[i].seq == seq))
        wakes.delete(i);
    end
    for (int i = flight[tid].size() - 1; i >= 0; i--) begin
      if (all_younger ? seq_killed(flight[tid][i].seq, seq) : flight[tid][i].seq == seq) begin
        if (flight[tid][i].dst_valid) ready_at[flight[tid][i].dst] = NEVER;
        flight[tid].delete(i);
      end
    end
    if (div_live && div_tid == tid && (all_younger ? seq_killed(div_seq, seq) : div_seq == seq))
      div_live = 1'b0;
    if (mul_live && mul_tid == tid && (all_younger ? seq_killed(mul_seq, seq) : mul_seq == seq))
      mul_live = 1'b0;
  endfunction

  task automatic reset_state();
    for (int p = 0; p < NUM_PORTS; p++) pending[p].delete();
    wakes.delete();
    for (int i = 0; i < NUM_PTAGS; i++) ready_at[i] = NEVER;
    for (int t = 0; t < NUM_THREADS; t++) begin
      flight[t].delete();
      harden_q[t].delete();
      csr[t] = 64'h100 * longint'(t + 1);
      for (int i = 0; i < 32; i++) begin
        cmap[t][i] = ptag_t'(32 * t + i);
        ready_at[32*t+i] = 0;
        if (FP_EN) ready_at[(1 << PREG_W) + 32*t+i] = 0;
      end
    end
    last_valid = '0;
    div_live = 1'b0;
    mul_live = 1'b0;
    base_cmpl_valid <= '0;
    base_cmpl <= '0;
    o_vwake_valid <= '0;
    o_vwake_tag <= '0;
    o_br_valid <= 1'b0;
    o_br <= '0;
  endtask

  task automatic issue(int port, iss_pkt_t pkt);
    tb_result_t res;
    cmpl_ev_t ev;
    flight_t fl;
    wake_ev_t wk;
    logic [XLEN-1:0] val[2];
    longint done;
    tid_t tid;
    tid = pkt.tid;

    if (!FP_EN && port >= P_FP0) env.fail($sformatf("FP port issue in a build without FP, %s",
                                                   pkt_str(port, pkt)));
    if (!port_ok(port, pkt.cls)) env.fail($sformatf("class %0d issued on %s", pkt.cls,
                                                    pkt_str(port, pkt)));

    // every source must be ready at this cycle
    for (int s = 0; s < NUM_SRC; s++) begin
      if (pkt.src_valid[s]) begin
        if (ready_at[pkt.src[s]] == NEVER)
          env.fail($sformatf("source %0d tag %h has no live producer at issue, %s", s, pkt.src[s],
                             pkt_str(port, pkt)));
        else if (ready_at[pkt.src[s]] > cyc)
          env.fail($sformatf("source %0d tag %h ready in cycle %0d, issued %0d cycles early, %s",
                             s, pkt.src[s], ready_at[pkt.src[s]], ready_at[pkt.src[s]] - cyc,
                             pkt_str(port, pkt)));
        else env.pass();
      end
    end
    for (int s = 0; s < 2; s++) val[s] = pkt.src_valid[s] ? env.regfile[pkt.src[s]] : '0;

    // port ALU/MUL/DIV rules
    if (port == P_ALUMD) begin
      if (div_live && cyc < div_busy_until)
        env.fail($sformatf("issue %0d cycles before the divide frees ALU/MUL/DIV, %s",
                           div_busy_until - cyc, pkt_str(port, pkt)));
      if (pkt.cls == CL_ALU && mul_live && mul_cycle == cyc - 2)
        env.fail($sformatf("ALU writeback collides with the multiply of cycle %0d, %s", mul_cycle,
                           pkt_str(port, pkt)));
      if (pkt.cls == CL_ALU) begin
        env.alu_on_md++;
        if (mul_live && (mul_cycle == cyc - 1 || mul_cycle == cyc - 3)) env.alu_near_mul++;
      end
    end

    // execute-at-head check
    if (pkt.cls == CL_CSR && pkt.ctrl[3:0] == OP_CSRRW && !env.lost_sync[tid]) begin
      env.check(env.refm[tid].next_uop().pc == pkt.pc && env.refm[tid].next_uop().cls == CL_CSR,
                $sformatf("CSR issued before it reached the head (head pc %h), %s",
                          env.refm[tid].next_uop().pc, pkt_str(port, pkt)));
      env.check(i_st_rel_seq[tid] == env.refm[tid].last_seq,
                $sformatf("CSR issued with window open (H %0d, R %0d), %s", i_st_rel_seq[tid],
                          env.refm[tid].last_seq, pkt_str(port, pkt)));
    end

    res = exec_uop(pkt.cls, pkt.ctrl, pkt.imm, pkt.pc, val[0], val[1], csr[tid]);
    if (res.exc && port != P_ALUBR)
      env.fail($sformatf("testbench would report an exception off ALU/BR, %s", pkt_str(port, pkt)));
    if (pkt.cls == CL_CSR && !res.exc) csr[tid] = res.csr_new;

    if (pkt.dst_valid) begin
      if (!pkt.dst[PTAG_W-1] && pkt.dst[PREG_W-1:0] < 32 * NUM_THREADS &&
          pkt.dst[4:0] == 5'd0)
        env.fail($sformatf("write to the x0 register %h, %s", pkt.dst, pkt_str(port, pkt)));
      env.regfile[pkt.dst] = res.value;
    end

    // latency and completion time
    case (pkt.cls)
      CL_MUL: begin
        done = cyc + LAT_MUL;
        if (pkt.dst_valid) ready_at[pkt.dst] = cyc + LAT_MUL;
        mul_live = 1'b1;
        mul_tid = tid;
        mul_seq = pkt.seq;
        mul_cycle = cyc;
        env.mul_count++;
      end
      CL_DIV: begin
        wk.due = cyc + $urandom_range(env.div_min, env.div_max);
        wk.tid = tid;
        wk.seq = pkt.seq;
        wk.tag = pkt.dst;
        if (pkt.dst_valid) begin
          wakes.push_back(wk);
          ready_at[pkt.dst] = wk.due + 3;
        end
        done = wk.due + 1;
        div_live = 1'b1;
        div_tid = tid;
        div_seq = pkt.seq;
        div_busy_until = wk.due + 2;
        env.div_count++;
      end
      default: begin
        done = cyc + LAT_ALU;
        if (pkt.dst_valid) ready_at[pkt.dst] = cyc + LAT_ALU;
      end
    endcase
    if ($urandom_range(0, 99) < env.cmpl_jitter_pct) done += $urandom_range(1, 6);

    ev.due = done;
    ev.cmpl = '0;
    ev.cmpl.tid = tid;
    ev.cmpl.rob = pkt.rob;
    ev.cmpl.seq = pkt.seq;
    ev.cmpl.part = pkt.part;
    ev.cmpl.exc = res.exc;
    ev.cmpl.cause = res.cause;
    ev.cmpl.tval = res.exc ? res.tval : '0;
    ev.cmpl.res_err = dep_hit(pkt);
    ev.is_br = (pkt.cls == CL_BR);
    ev.br = '0;
    ev.br.tid = tid;
    ev.br.rob = pkt.rob;
    ev.br.seq = pkt.seq;
    ev.br.mispredict = (res.taken != pkt.ctrl[CTRL_PRED]);
    ev.br.target = res.next_pc;
    pending[port].push_back(ev);

    fl.tid = tid;
    fl.seq = pkt.seq;
    fl.dst_valid = pkt.dst_valid;
    fl.dst = pkt.dst;
    flight[tid].push_back(fl);
    env.iss_count++;
    env.note_issue(tid, pkt.pc, cyc);
  endtask

  always @(posedge i_clk) begin
    int pick;
    if (!i_rst_n) begin
      reset_state();
    end else begin
      // retire trace: committed map mirror and in-flight list
      for (int l = 0; l < RETIRE_W; l++) begin
        if (i_rt_valid[l]) begin
          automatic tid_t t = i_rt_tid;
          automatic rt_lane_t lane = i_rt_lane[l];
          for (int i = flight[t].size() - 1; i >= 0; i--)
            if (!seq_older(lane.seq, flight[t][i].seq)) flight[t].delete(i);
          if (lane.dst_valid && !lane.dst_fp) begin
            harden_q[t].push_back('{seq: lane.seq, prev: cmap[t][lane.dst_arch]});
            cmap[t][lane.dst_arch] = lane.dst_tag;
          end
        end
      end

      // a hardened previous mapping is free and may be reallocated
      for (int t = 0; t < NUM_THREADS; t++) begin
        while (harden_q[t].size() > 0 && !seq_older(i_rt_harden[t], harden_q[t][0].seq)) begin
          ready_at[harden_q[t][0].prev] = NEVER;
          void'(harden_q[t].pop_front());
        end
      end

      // kills and cancels
      for (int t = 0; t < NUM_THREADS; t++)
        if (i_kill[t].valid) drop_uop(tid_t'(t), i_kill[t].seq, 1'b1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_iss_cancel[p]) begin
          if (!last_valid[p]) env.fail($sformatf("cancel on port %0d with no packet issued", p));
          else drop_uop(last_pkt[p].tid, last_pkt[p].seq, 1'b0);
        end
      end

      // new issues, dropping those covered by this cycle's kill
      for (int p = 0; p < NUM_PORTS; p++) begin
        last_valid[p] = 1'b0;
        if (i_iss_valid[p]) begin
          if (int'(i_iss_pkt[p].tid) >= NUM_THREADS)
            env.fail($sformatf("issue for thread %0d on port %0d", i_iss_pkt[p].tid, p));
          else if (!covered(i_iss_pkt[p].tid, i_iss_pkt[p].seq)) begin
            issue(p, i_iss_pkt[p]);
            last_valid[p] = 1'b1;
            last_pkt[p] = i_iss_pkt[p];
          end
        end
      end

      // reports for the next cycle, at most one per port
      for (int p = 0; p < NUM_PORTS; p++) begin
        pick = -1;
        for (int i = 0; i < pending[p].size(); i++)
          if (pending[p][i].due <= cyc + 1 && (pick < 0 || pending[p][i].due < pending[p][pick].due))
            pick = i;
        if (pick >= 0) begin
          base_cmpl_valid[p] <= 1'b1;
          base_cmpl[p] <= pending[p][pick].cmpl;
          if (p == P_ALUBR) begin
            o_br_valid <= pending[p][pick].is_br;
            o_br <= pending[p][pick].br;
          end
          pending[p].delete(pick);
        end else begin
          base_cmpl_valid[p] <= 1'b0;
          base_cmpl[p] <= '0;
          if (p == P_ALUBR) begin
            o_br_valid <= 1'b0;
            o_br <= '0;
          end
        end
      end
      pick = -1;
      for (int i = 0; i < wakes.size(); i++) begin
        if (wakes[i].due == cyc + 1) begin
          if (pick >= 0) env.fail("two divide wakeups in one cycle");
          pick = i;
        end
      end
      o_vwake_valid <= {1'b0, pick >= 0};
      o_vwake_tag <= {ptag_t'(0), (pick >= 0) ? wakes[pick].tag : ptag_t'(0)};
      if (pick >= 0) wakes.delete(pick);
    end
    cyc++;
  end

  // error deposit hook: a result error on the next executions of one pc, a
  // late error report on a free port, a cluster error, and the rewind of the
  // committed-map mirror when the engine rolls back
  function automatic logic dep_hit(iss_pkt_t pkt);
    if (dep_count > 0 && int'(pkt.tid) == dep_tid && pkt.pc == dep_pc) begin
      dep_count--;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void dep_rewind(int t, seq_t x);
    while (dep_hist[t].size() > 0 && !seq_older(dep_hist[t][$].seq, x)) begin
      cmap[t][dep_hist[t][$].arch] = dep_hist[t][$].prev_tag;
      dep_cmap[t][dep_hist[t][$].arch] = dep_hist[t][$].prev_tag;
      ready_at[dep_hist[t][$].new_tag] = NEVER;
      void'(dep_hist[t].pop_back());
    end
    for (int i = harden_q[t].size() - 1; i >= 0; i--)
      if (!seq_older(harden_q[t][i].seq, x)) harden_q[t].delete(i);
    for (int i = flight[t].size() - 1; i >= 0; i--)
      if (!seq_older(flight[t][i].seq, x)) flight[t].delete(i);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      dep_late_req <= 1'b0;
      dep_cluster_req <= 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        dep_hist[t].delete();
        for (int i = 0; i < 32; i++) dep_cmap[t][i] = ptag_t'(32 * t + i);
      end
    end else begin
      dep_late_req <= 1'b0;
      dep_cluster_req <= 1'b0;
      for (int l = 0; l < RETIRE_W; l++) begin
        if (i_rt_valid[l] && i_rt_lane[l].dst_valid && !i_rt_lane[l].dst_fp) begin
          dep_hist[i_rt_tid].push_back('{seq: i_rt_lane[l].seq, arch: i_rt_lane[l].dst_arch,
                                        new_tag: i_rt_lane[l].dst_tag,
                                        prev_tag: dep_cmap[i_rt_tid][i_rt_lane[l].dst_arch]});
          dep_cmap[i_rt_tid][i_rt_lane[l].dst_arch] = i_rt_lane[l].dst_tag;
        end
      end
      for (int t = 0; t < NUM_THREADS; t++)
        while (dep_hist[t].size() > 4 * SHADOW_DEPTH) void'(dep_hist[t].pop_front());
    end
  end

  always_comb begin
    int port;
    o_cmpl_valid = base_cmpl_valid;
    o_cmpl = base_cmpl;
    port = -1;
    for (int p = NUM_PORTS - 1; p >= 0; p--) if (!base_cmpl_valid[p]) port = p;
    if (!base_cmpl_valid[P_MEM0]) port = P_MEM0;
    if (dep_late_req && port >= 0) begin
      o_cmpl_valid[port] = 1'b1;
      o_cmpl[port] = '0;
      o_cmpl[port].tid = dep_late_tid;
      o_cmpl[port].seq = dep_late_seq;
      o_cmpl[port].res_err = 1'b1;
    end
  end

  assign o_cluster_err = dep_cluster_req;

endmodule
