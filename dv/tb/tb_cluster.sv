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
  input  logic     [NUM_THREADS-1:0]            i_rt_rollback,
  input  seq_t     [NUM_THREADS-1:0]            i_rt_rollback_seq,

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
    areg_t arch;
    ptag_t prev;
  } harden_ev_t;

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

  // memory, FP and cancel state
  string src_bad[NUM_PORTS];
  wake_ev_t fwakes[$];
  logic fdiv_live;
  tid_t fdiv_tid;
  seq_t fdiv_seq;
  longint fdiv_busy_until;
  ptag_t fcmap[NUM_THREADS][32];
  harden_ev_t fharden_q[NUM_THREADS][$];
  longint ld_hit_cyc[NUM_PTAGS];

  // Test knob, off by default. The resolution of a branch that has retired is sent again, as a
  // mispredict with its completion, on a free ALU/BR slot, which the engine must drop.
  typedef struct {
    cmpl_ev_t ev;
    longint retired;
  } stale_br_t;

  int stale_br_pct = 0;
  int stale_br_sent = 0;
  logic stale_br_r;
  stale_br_t stale_pool[$];

  // report registers behind the cancel gate
  logic [NUM_PORTS-1:0] cmpl_valid_r;
  cmpl_t [NUM_PORTS-1:0] cmpl_r;
  logic [NUM_PORTS-1:0] cmpl_fresh_r;
  logic br_valid_r;
  br_rsl_t br_r;

  // A 1-cycle packet can complete in the cycle of its cancel. Half of such reports are
  // withdrawn there and half are sent, so that the engine's own drop of them is exercised.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++)
      o_cmpl_valid[p] = cmpl_valid_r[p] && !(cmpl_fresh_r[p] && i_iss_cancel[p]);
    o_cmpl = cmpl_r;
    o_br_valid = br_valid_r && !(cmpl_fresh_r[P_ALUBR] && i_iss_cancel[P_ALUBR]);
    o_br = br_r;
  end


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

  // a cancel drops one packet, so the other half of a store keeps its completion
  function automatic void drop_uop(tid_t tid, seq_t seq, logic all_younger,
                                   uop_part_e part = PART_WHOLE);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = pending[p].size() - 1; i >= 0; i--) begin
        if (pending[p][i].cmpl.tid == tid && (all_younger ? seq_killed(pending[p][i].cmpl.seq, seq)
                                              : pending[p][i].cmpl.seq == seq &&
                                                pending[p][i].cmpl.part == part))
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

    // FP divide
    for (int i = fwakes.size() - 1; i >= 0; i--) begin
      if (fwakes[i].tid == tid && (all_younger ? seq_killed(fwakes[i].seq, seq) : fwakes[i].seq == seq))
        fwakes.delete(i);
    end
    if (fdiv_live && fdiv_tid == tid && (all_younger ? seq_killed(fdiv_seq, seq) : fdiv_seq == seq))
      fdiv_live = 1'b0;
  endfunction

  function automatic logic src_used(iss_pkt_t pkt, int s);
    if (pkt.cls == CL_STORE && pkt.part == PART_STA) return s == 0;
    if (pkt.cls == CL_STORE && pkt.part == PART_STD) return s == 1;
    return 1'b1;
  endfunction

  // In the head instruction with the thread's window empty. An MMIO load can follow older
  // micro-ops of its own instruction, which must be free of exceptions.
  function automatic void check_at_head(int port, iss_pkt_t pkt, string what);
    int position;
    if (env.lost_sync[pkt.tid]) return;
    env.check(i_st_rel_seq[pkt.tid] == env.refm[pkt.tid].last_seq,
              $sformatf("%s issued with window open (H %0d, R %0d), %s", what,
                        i_st_rel_seq[pkt.tid], env.refm[pkt.tid].last_seq, pkt_str(port, pkt)));
    position = env.refm[pkt.tid].head_position(pkt);
    env.check(position >= 0 && (pkt.cls == CL_LOAD || position == 0),
              $sformatf("%s issued outside the head instruction at pc %h, %s", what,
                        env.refm[pkt.tid].pc, pkt_str(port, pkt)));
    env.check(env.refm[pkt.tid].exc_uop < 0 || env.refm[pkt.tid].exc_uop > position,
              $sformatf("%s issued behind micro-op %0d of its instruction, which has an exception, %s",
                        what, env.refm[pkt.tid].exc_uop, pkt_str(port, pkt)));
  endfunction

  // result error on a completion, targeted by pc or at the random rate
  function automatic logic result_error(int port, iss_pkt_t pkt);
    longint key;
    if (!errs.active) return 1'b0;
    foreach (errs.targets[i]) begin
      if (errs.targets[i].fails > 0 && int'(pkt.tid) == errs.targets[i].tid &&
          pkt.pc == errs.targets[i].pc && cyc >= errs.targets[i].after) begin
        errs.targets[i].fails--;
        errs.n_res_err++;
        if (env.verbose) env.note($sformatf("result error deposited, %s", pkt_str(port, pkt)));
        return 1'b1;
      end
    end

    // the random rate spares non-retryable and branch micro-ops and a recent victim
    if (errs.res_err_permille == 0 || pkt.cls inside {CL_CSR, CL_BR, CL_NOP}) return 1'b0;
    key = (longint'(pkt.tid) << 40) | longint'(pkt.pc);
    if (errs.last_hit.exists(key) && cyc - errs.last_hit[key] < 400) return 1'b0;
    if ($urandom_range(0, 999) >= errs.res_err_permille) return 1'b0;
    errs.last_hit[key] = cyc;
    errs.n_res_err++;
    return 1'b1;
  endfunction

  // retire history for late reports
  task automatic note_retire(tid_t t, rt_lane_t lane, logic first_lane);
    retired_uop_t u;
    u.seq = lane.seq;
    u.rob = lane.rob;
    u.pc = lane.pc;
    u.dst_valid = lane.dst_valid;
    u.dst_tag = lane.dst_tag;
    begin
      tb_inst_t inst;
      // a non-retryable micro-op is always an instruction of its own
      inst = env.prog[t].fetch(lane.pc);
      u.nonretry = (inst.n == 1) && inst.uop[0].nonretry;
    end
    u.retire_cycle = cyc - 1;
    errs.history[t].push_back(u);
    if (errs.history[t].size() > 512) void'(errs.history[t].pop_front());
    if (!first_lane) return;
    foreach (errs.late[i]) begin
      if (errs.late[i].state == LATE_ARMED && errs.late[i].tid == int'(t)) begin
        if (errs.late[i].skip > 0) errs.late[i].skip--;
        else begin
          errs.late[i].state = LATE_SCHEDULED;
          errs.late[i].seq = u.seq;
          errs.late[i].rob = u.rob;
          errs.late[i].pc = u.pc;
          errs.late[i].dst_tag = u.dst_tag;
          errs.late[i].retire_cycle = u.retire_cycle;
          errs.late[i].present = u.retire_cycle + errs.late[i].delay;
        end
      end
    end
  endtask

  // a rollback to seq restores the committed map mirror and frees the walked mappings
  task automatic rewind(tid_t t, seq_t seq);
    harden_ev_t ev;
    while (harden_q[t].size() > 0 && !seq_older(harden_q[t][$].seq, seq)) begin
      ev = harden_q[t].pop_back();
      ready_at[cmap[t][ev.arch]] = NEVER;
      cmap[t][ev.arch] = ev.prev;
    end
    while (fharden_q[t].size() > 0 && !seq_older(fharden_q[t][$].seq, seq)) begin
      ev = fharden_q[t].pop_back();
      ready_at[fcmap[t][ev.arch]] = NEVER;
      fcmap[t][ev.arch] = ev.prev;
    end
    while (errs.history[t].size() > 0 && !seq_older(errs.history[t][$].seq, seq))
      void'(errs.history[t].pop_back());
    drop_uop(t, seq, 1'b1);
  endtask

  // random late reports, naming any retired micro-op still in its window
  task automatic random_late();
    int t;
    int n;
    int pick;
    if (errs.late_permille == 0 || $urandom_range(0, 999) >= errs.late_permille) return;
    t = $urandom_range(0, NUM_THREADS - 1);
    n = 0;
    foreach (errs.history[t][i])
      if (errs.unhardened(t, errs.history[t][i].seq) && !errs.history[t][i].nonretry &&
          errs.history[t][i].retire_cycle + HARDEN_DELAY >= cyc + 2)
        n++;
    if (n == 0) return;
    pick = $urandom_range(0, n - 1);
    foreach (errs.history[t][i]) begin
      if (errs.unhardened(t, errs.history[t][i].seq) && !errs.history[t][i].nonretry &&
          errs.history[t][i].retire_cycle + HARDEN_DELAY >= cyc + 2) begin
        if (pick == 0) begin
          void'(errs.late_at(t, errs.history[t][i], cyc + 1));
          break;
        end
        pick--;
      end
    end
  endtask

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
    for (int t = 0; t < NUM_THREADS; t++) begin
      errs.history[t].delete();
      errs.harden[t] = '1;
    end
    last_valid = '0;
    div_live = 1'b0;
    mul_live = 1'b0;
    fwakes.delete();
    fdiv_live = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) src_bad[p] = "";
    for (int i = 0; i < NUM_PTAGS; i++) ld_hit_cyc[i] = -1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      fharden_q[t].delete();
      for (int i = 0; i < 32; i++) fcmap[t][i] = ptag_t'((1 << PREG_W) + 32 * t + i);
    end
    cmpl_valid_r <= '0;
    cmpl_r <= '0;
    cmpl_fresh_r <= '0;
    br_valid_r <= 1'b0;
    br_r <= '0;
    stale_br_r <= 1'b0;
    stale_pool.delete();
    o_vwake_valid <= '0;
    o_vwake_tag <= '0;
    o_cluster_err <= 1'b0;

    // reports armed or sent before the reset name micro-ops that no longer exist
    foreach (errs.late[i])
      if (errs.late[i].state != LATE_JUDGED) errs.late[i].state = LATE_JUDGED;
    errs.cluster_err_at.delete();
  endtask

  function automatic logic stale_ready();
    if ($urandom_range(0, 99) >= stale_br_pct) return 1'b0;
    foreach (stale_pool[i]) if (stale_pool[i].retired >= 0) return 1'b1;
    return 1'b0;
  endfunction

  // a retired branch's completion and resolution, turned into a mispredict to a wrong target
  task automatic stale_send(output logic sent);
    sent = 1'b0;
    for (int i = 0; i < stale_pool.size(); i++) begin
      if (stale_pool[i].retired >= 0) begin
        cmpl_t c;
        br_rsl_t b;
        c = stale_pool[i].ev.cmpl;
        c.res_err = 1'b0;
        b = stale_pool[i].ev.br;
        b.mispredict = 1'b1;
        b.target = b.target + 39'h40;
        cmpl_valid_r[P_ALUBR] <= 1'b1;
        cmpl_r[P_ALUBR] <= c;
        cmpl_fresh_r[P_ALUBR] <= 1'b0;
        br_valid_r <= 1'b1;
        br_r <= b;
        stale_br_r <= 1'b1;
        stale_br_sent++;
        stale_pool.delete(i);
        sent = 1'b1;
        break;
      end
    end
  endtask

  // first use of a load hit's value, and the wakeup rule without load-hit speculation
  function automatic void load_use(int port, iss_pkt_t pkt, int s);
    longint born;
    born = ld_hit_cyc[pkt.src[s]];
    if (born < 0) return;
    if (!LOAD_SPEC_EN)
      env.check(cyc >= born + LSU_RPT_LAT + 3,
                $sformatf("load hit of cycle %0d woke a dependent issued %0d cycles later without load-hit speculation, %s",
                          born, cyc - born, pkt_str(port, pkt)));
    if (env.ld_use_record) begin
      env.ld_use_cycle.push_back(cyc);
      env.ld_use_delta.push_back(int'(cyc - born));
    end
    ld_hit_cyc[pkt.src[s]] = -1;
  endfunction

  task automatic issue(int port, iss_pkt_t pkt);
    tb_result_t res;
    cmpl_ev_t ev;
    flight_t fl;
    wake_ev_t wk;
    logic [XLEN-1:0] val[2];
    longint done;
    tid_t tid;
    logic [XLEN-1:0] val3;
    logic [XLEN-1:0] addr;
    lsu_kind_e kind;
    logic mmio;
    logic fills;
    longint fill_due;
    logic port_cmpl;
    fflags_t flags;
    logic bad;

    // the pc travels on ALU/BR only, so the other integer ports take it from the renamed lane
    // for the error targets, and a micro-op that reads its pc must not issue there
    if (port != P_ALUBR && port <= P_ALUMD) begin
      pkt.pc = '0;
      if (tb_top.m_live[pkt.tid].exists(int'(pkt.seq))) begin
        automatic dec_uop_t lane = tb_top.m_live[pkt.tid][int'(pkt.seq)].uop;
        env.check(!lane.pc_used || (lane.cls != pkt.cls) || (lane.ctrl != pkt.ctrl),
                  $sformatf("micro-op that reads its pc issued without it, %s", pkt_str(port, pkt)));
        pkt.pc = lane.pc;
      end
    end

    tid = pkt.tid;
    kind = LSU_HIT;
    mmio = 1'b0;
    fills = 1'b0;
    fill_due = NEVER;
    port_cmpl = 1'b1;
    flags = '0;

    if (!FP_EN && port >= P_FP0) env.fail($sformatf("FP port issue in a build without FP, %s",
                                                   pkt_str(port, pkt)));
    if (!port_ok(port, pkt.cls)) env.fail($sformatf("class %0d issued on %s", pkt.cls,
                                                    pkt_str(port, pkt)));

    // every source must be ready at this cycle, judged in the next cycle because a cancel may follow
    src_bad[port] = "";
    for (int s = 0; s < NUM_SRC; s++) begin
      if (pkt.src_valid[s] && src_used(pkt, s)) begin
        if (ready_at[pkt.src[s]] == NEVER)
          src_bad[port] = $sformatf("source %0d tag %h has no live producer at issue, %s", s,
                                    pkt.src[s], pkt_str(port, pkt));
        else if (ready_at[pkt.src[s]] > cyc)
          src_bad[port] = $sformatf("source %0d tag %h ready in cycle %0d, issued %0d cycles early, %s",
                                    s, pkt.src[s], ready_at[pkt.src[s]],
                                    ready_at[pkt.src[s]] - cyc, pkt_str(port, pkt));
        else env.pass();
        load_use(port, pkt, s);
      end
    end
    for (int s = 0; s < 2; s++) val[s] = pkt.src_valid[s] ? env.regfile[pkt.src[s]] : '0;
    val3 = pkt.src_valid[2] ? env.regfile[pkt.src[2]] : '0;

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

    // memory micro-ops
    if (class_is_mem(pkt.cls) && (port == P_MEM0 || port == P_MEM1)) begin
      addr = mem_addr(val[0], pkt.imm);
      case (pkt.cls)
        CL_LOAD: begin
          env.mem.issue_load(port, pkt, addr, cyc, kind, mmio, fills, res.value, fill_due);
          res.value = rv_load(pkt.ctrl, res.value, val[0] + sext_imm(pkt.imm));
          port_cmpl = (kind == LSU_HIT) && !mmio;
          if (mmio && fills) check_at_head(port, pkt, "MMIO load");
          if (is_fault(addr)) begin
            if (kind != LSU_HIT)
              env.fail($sformatf("testbench sends a page fault only with a hit report, %s",
                                 pkt_str(port, pkt)));
            res.exc = 1'b1;
            res.cause = CAUSE_LOAD_PAGE_FAULT;
            res.tval = addr;
          end
        end
        CL_STORE: begin
          if (pkt.part == PART_WHOLE)
            env.fail($sformatf("store issued whole, not as address and data, %s",
                               pkt_str(port, pkt)));
          // a faulting address half reaches no store queue
          if (pkt.part == PART_STA && is_fault(addr)) begin
            res.exc = 1'b1;
            res.cause = CAUSE_STORE_ACCESS_FAULT;
            res.tval = addr;
          end else begin
            env.mem.issue_store_half(port, pkt,
                                     (pkt.part == PART_STD) ? val[1] : val[0] + sext_imm(pkt.imm),
                                     cyc);
          end
        end
        default: begin
          env.mem.fences++;
          check_at_head(port, pkt, "fence");
        end
      endcase
    end

    // FP micro-ops
    if (uop_on_fp_port(pkt.cls) && port >= P_FP0) begin
      res.value = exec_fp(pkt.cls, pkt.ctrl, val[0], val[1], val3);
      flags = fp_flags(pkt.cls, pkt.ctrl, pkt.imm, res.value);
      env.fp_count++;
      if (env.fp_record) begin
        env.fp_iss_cycle.push_back(cyc);
        env.fp_iss_class.push_back(pkt.cls);
        env.fp_iss_tid.push_back(int'(tid));
      end
      if (pkt.cls == CL_FDIV && fdiv_live && cyc < fdiv_busy_until)
        env.fail($sformatf("FP divide issued %0d cycles before the previous one frees FP1, %s",
                           fdiv_busy_until - cyc, pkt_str(port, pkt)));
    end
    if (pkt.dst_valid) ld_hit_cyc[pkt.dst] = (pkt.cls == CL_LOAD && kind == LSU_HIT && !mmio) ?
        cyc : -1;

    // a load that misses completes through the fill, which carries no error
    bad = port_cmpl && result_error(port, pkt);

    if (pkt.dst_valid) begin
      if (!pkt.dst[PTAG_W-1] && pkt.dst[PREG_W-1:0] < 32 * NUM_THREADS &&
          pkt.dst[4:0] == 5'd0)
        env.fail($sformatf("write to the x0 register %h, %s", pkt.dst, pkt_str(port, pkt)));
      env.regfile[pkt.dst] = res.value;

      // a bad result is really bad, so retiring it fails the reference check
      if (bad) env.regfile[pkt.dst] ^= 64'd1 << $urandom_range(0, XLEN - 1);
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
      CL_LOAD: begin
        done = cyc + LAT_LOAD;
        if (pkt.dst_valid)
          ready_at[pkt.dst] = (kind == LSU_HIT && !mmio) ? cyc + LAT_LOAD : fills ? fill_due : NEVER;
      end
      CL_STORE: done = cyc + 3;
      CL_FENCE: done = cyc + 1;
      CL_FMA, CL_FMISC: begin
        done = cyc + LAT_FMA;
        if (pkt.dst_valid) ready_at[pkt.dst] = cyc + LAT_FMA;
      end
      CL_FDIV: begin
        wk.due = cyc + $urandom_range(env.div_min, env.div_max);
        wk.tid = tid;
        wk.seq = pkt.seq;
        wk.tag = pkt.dst;
        fwakes.push_back(wk);
        if (pkt.dst_valid) ready_at[pkt.dst] = wk.due + 3;
        done = wk.due + 1;
        fdiv_live = 1'b1;
        fdiv_tid = tid;
        fdiv_seq = pkt.seq;
        fdiv_busy_until = wk.due + 2;
        env.fdiv_count++;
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
    ev.cmpl.fflags = flags;
    ev.cmpl.fflags_wr = uop_on_fp_port(pkt.cls) && fp_flags_replace(pkt.cls, pkt.ctrl);
    ev.cmpl.res_err = bad;

    ev.is_br = (pkt.cls == CL_BR);
    ev.br = '0;
    ev.br.tid = tid;
    ev.br.rob = pkt.rob;
    ev.br.seq = pkt.seq;
    ev.br.mispredict = (res.taken != pkt.ctrl[CTRL_PRED]);
    ev.br.target = res.next_pc;
    if (port_cmpl) pending[port].push_back(ev);

    fl.tid = tid;
    fl.seq = pkt.seq;
    fl.dst_valid = pkt.dst_valid;
    fl.dst = pkt.dst;
    flight[tid].push_back(fl);
    env.iss_count++;
    env.note_issue(tid, pkt.pc, cyc);
    if (env.verbose && port >= P_MEM0)
      env.note($sformatf("issue %s part %0d dst %h src %h %h %h%s", pkt_str(port, pkt), pkt.part,
                         pkt.dst, pkt.src[0], pkt.src[1], pkt.src[2],
                         (pkt.cls == CL_LOAD) ? $sformatf(" load kind %0d mmio %0d", kind, mmio) : ""));
  endtask

  always @(posedge i_clk) begin
    int pick;
    logic [NUM_PORTS-1:0] busy;
    logic sync_late;
    sync_late = 1'b0;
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
            harden_q[t].push_back('{seq: lane.seq, arch: lane.dst_arch,
                                    prev: cmap[t][lane.dst_arch]});
            cmap[t][lane.dst_arch] = lane.dst_tag;
          end
          if (lane.dst_valid && lane.dst_fp) begin
            fharden_q[t].push_back('{seq: lane.seq, arch: lane.dst_arch,
                                     prev: fcmap[t][lane.dst_arch]});
            fcmap[t][lane.dst_arch] = lane.dst_tag;
          end
          note_retire(t, lane, l == 0);
          foreach (stale_pool[i])
            if (stale_pool[i].ev.br.tid == t && stale_pool[i].ev.br.seq == lane.seq)
              stale_pool[i].retired = cyc;

        end
      end

      // a rollback hands the thread's retired sequence numbers out again, a killed branch never
      // retires, and an old entry could name a sequence number that has wrapped
      for (int i = stale_pool.size() - 1; i >= 0; i--)
        if (i_rt_rollback[stale_pool[i].ev.br.tid] ||
            (stale_pool[i].retired >= 0 && cyc - stale_pool[i].retired > 64) ||
            (stale_pool[i].retired < 0 && covered(stale_pool[i].ev.br.tid, stale_pool[i].ev.br.seq)))
          stale_pool.delete(i);

      // post-retire rollback
      for (int t = 0; t < NUM_THREADS; t++)
        if (i_rt_rollback[t]) rewind(tid_t'(t), i_rt_rollback_seq[t]);

      // a hardened previous mapping is free and may be reallocated
      for (int t = 0; t < NUM_THREADS; t++) begin
        errs.harden[t] = i_rt_harden[t];
        while (harden_q[t].size() > 0 && !seq_older(i_rt_harden[t], harden_q[t][0].seq)) begin
          ready_at[harden_q[t][0].prev] = NEVER;
          void'(harden_q[t].pop_front());
        end
        while (fharden_q[t].size() > 0 && !seq_older(i_rt_harden[t], fharden_q[t][0].seq)) begin
          ready_at[fharden_q[t][0].prev] = NEVER;
          void'(fharden_q[t].pop_front());
        end
      end

      // kills and cancels
      for (int t = 0; t < NUM_THREADS; t++)
        if (i_kill[t].valid) drop_uop(tid_t'(t), i_kill[t].seq, 1'b1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_iss_cancel[p]) begin
          if (!last_valid[p]) env.fail($sformatf("cancel on port %0d with no packet issued", p));
          else drop_uop(last_pkt[p].tid, last_pkt[p].seq, 1'b0, last_pkt[p].part);
        end
      end

      // memory side of kills and cancels, then the verdict on last cycle's sources
      for (int t = 0; t < NUM_THREADS; t++)
        if (i_kill[t].valid) env.mem.kill(tid_t'(t), i_kill[t].seq);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!last_valid[p]) continue;
        if (i_iss_cancel[p]) env.mem.cancel(p, last_pkt[p], cyc - 1);
        if (covered(last_pkt[p].tid, last_pkt[p].seq)) continue;
        if (i_iss_cancel[p]) begin
          env.cancels++;
          if (src_bad[p] != "") begin
            env.cancels_justified++;

            // a dependent cancelled on a load's report was woken speculatively, so it is recorded
            // as a first use LSU_RPT_LAT cycles after its load, although the load did not hit
            if (env.ld_use_record) begin
              env.ld_use_cycle.push_back(cyc - 1);
              env.ld_use_delta.push_back(LSU_RPT_LAT);
            end
          end else if (env.cancel_strict)
            env.fail($sformatf("cancel of a packet whose sources were all available, %s",
                               pkt_str(p, last_pkt[p])));
          if (!LOAD_SPEC_EN)
            env.fail($sformatf("cancel in a build without load-hit speculation, %s",
                               pkt_str(p, last_pkt[p])));
        end else if (src_bad[p] != "") env.fail({src_bad[p], ", and it was not cancelled"});
      end
      env.mem.confirm(cyc);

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
      busy = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        pick = -1;
        for (int i = 0; i < pending[p].size(); i++)
          if (pending[p][i].due <= cyc + 1 && (pick < 0 || pending[p][i].due < pending[p][pick].due))
            pick = i;
        if (pick >= 0) begin
          busy[p] = 1'b1;
          cmpl_valid_r[p] <= 1'b1;
          cmpl_r[p] <= pending[p][pick].cmpl;
          cmpl_fresh_r[p] <= last_valid[p] && pending[p][pick].cmpl.tid == last_pkt[p].tid &&
              pending[p][pick].cmpl.seq == last_pkt[p].seq &&
              pending[p][pick].cmpl.part == last_pkt[p].part && $urandom_range(0, 1) == 1;
          if (errs.sync_mispredict && pending[p][pick].is_br && pending[p][pick].br.mispredict &&
              int'(pending[p][pick].cmpl.tid) != errs.sync_tid)
            sync_late = 1'b1;
          if (p == P_ALUBR) begin
            br_valid_r <= pending[p][pick].is_br;
            br_r <= pending[p][pick].br;
            stale_br_r <= 1'b0;
            if (stale_br_pct > 0 && pending[p][pick].is_br && stale_pool.size() < 16)
              stale_pool.push_back('{ev: pending[p][pick], retired: -1});
          end
          pending[p].delete(pick);
        end else if (p == P_ALUBR && stale_br_pct > 0 && stale_ready()) begin
          logic sent;
          stale_send(sent);
          busy[p] = 1'b1;
        end else begin
          cmpl_valid_r[p] <= 1'b0;
          cmpl_r[p] <= '0;
          cmpl_fresh_r[p] <= 1'b0;
          if (p == P_ALUBR) begin
            br_valid_r <= 1'b0;
            br_r <= '0;
            stale_br_r <= 1'b0;
          end
        end
      end
      // an error on the other thread in the cycle of this mispredict
      if (sync_late) begin
        for (int i = errs.history[errs.sync_tid].size() - 1; i >= 0; i--) begin
          if (errs.unhardened(errs.sync_tid, errs.history[errs.sync_tid][i].seq) &&
              !errs.history[errs.sync_tid][i].nonretry &&
              errs.history[errs.sync_tid][i].retire_cycle + HARDEN_DELAY >= cyc + 2) begin
            void'(errs.late_at(errs.sync_tid, errs.history[errs.sync_tid][i], cyc + 1));
            errs.sync_mispredict = 1'b0;
            break;
          end
        end
        sync_late = 1'b0;
      end

      // late reports on ports without a completion in that cycle, never on an FP port that the
      // build leaves out
      if (errs.active) random_late();
      foreach (errs.late[i]) begin
        if (errs.late[i].state == LATE_SCHEDULED && errs.late[i].present <= cyc + 1) begin
          for (int p = NUM_PORTS - 1; p >= 0; p--) begin
            if (!busy[p] && (FP_EN || p < P_FP0) && (errs.late_port < 0 || p == errs.late_port))
            begin
              cmpl_t c;
              c = '0;
              c.tid = tid_t'(errs.late[i].tid);
              c.rob = errs.late[i].rob;
              c.seq = errs.late[i].seq;
              c.res_err = 1'b1;
              busy[p] = 1'b1;
              cmpl_valid_r[p] <= 1'b1;
              cmpl_r[p] <= c;
              cmpl_fresh_r[p] <= 1'b0;
              if (p == P_ALUBR) br_valid_r <= 1'b0;
              errs.late[i].state = LATE_SENT;
              errs.late[i].present = cyc + 1;
              errs.late[i].window = 0;
              for (int t = 0; t < NUM_THREADS; t++)
                errs.late[i].window += errs.window_size(t, 1'b1);
              errs.n_late++;
              if (errs.unhardened(errs.late[i].tid, errs.late[i].seq)) errs.n_late_window++;
              if (env.verbose)
                env.note($sformatf("late error report t%0d seq %0d rob %0d on port %0d, retired in cycle %0d, presented in %0d",
                                   errs.late[i].tid, c.seq, c.rob, p, errs.late[i].retire_cycle,
                                   cyc + 1));
              break;
            end
          end
        end
      end

      // untagged cluster error
      o_cluster_err <= 1'b0;
      if (errs.active && errs.cluster_err_per_10k > 0 &&
          $urandom_range(0, 9999) < errs.cluster_err_per_10k) begin
        logic clean;
        clean = 1'b1;
        for (int t = 0; t < NUM_THREADS; t++) clean &= !errs.window_has_nonretry(t);
        if (clean) errs.cluster_err_at.push_back(cyc + 1);
      end
      foreach (errs.cluster_err_at[i]) begin
        if (errs.cluster_err_at[i] == cyc + 1) begin
          o_cluster_err <= 1'b1;
          errs.n_cluster_err++;
        end
      end

      pick = -1;
      for (int i = 0; i < wakes.size(); i++) begin
        if (wakes[i].due == cyc + 1) begin
          if (pick >= 0) env.fail("two divide wakeups in one cycle");
          pick = i;
        end
      end
      o_vwake_valid[0] <= pick >= 0;
      o_vwake_tag[0] <= (pick >= 0) ? wakes[pick].tag : ptag_t'(0);
      if (pick >= 0) wakes.delete(pick);

      // FP divide wakeup
      pick = -1;
      for (int i = 0; i < fwakes.size(); i++) begin
        if (fwakes[i].due == cyc + 1) begin
          if (pick >= 0) env.fail("two FP divide wakeups in one cycle");
          pick = i;
        end
      end
      o_vwake_valid[1] <= pick >= 0;
      o_vwake_tag[1] <= (pick >= 0) ? fwakes[pick].tag : ptag_t'(0);
      if (pick >= 0) fwakes.delete(pick);
    end
    cyc++;
  end

endmodule
