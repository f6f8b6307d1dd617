`timescale 1ns / 10ps

package wb_tb_pkg;
  import wb_pkg::*;

  // micro-op operations in ctrl[3:0], by class
  localparam logic [3:0] OP_ADD = 4'd0;
  localparam logic [3:0] OP_SUB = 4'd1;
  localparam logic [3:0] OP_XOR = 4'd2;
  localparam logic [3:0] OP_ADDI = 4'd3;
  localparam logic [3:0] OP_LI = 4'd4;
  localparam logic [3:0] OP_SLT = 4'd5;
  localparam logic [3:0] OP_SLL = 4'd6;
  localparam logic [3:0] OP_AND = 4'd7;
  localparam int NUM_ALU_OPS = 8;

  localparam logic [3:0] OP_MUL = 4'd0;
  localparam logic [3:0] OP_MULHU = 4'd1;

  localparam logic [3:0] OP_DIVU = 4'd0;
  localparam logic [3:0] OP_REMU = 4'd1;

  localparam logic [3:0] OP_BEQ = 4'd0;
  localparam logic [3:0] OP_BNE = 4'd1;
  localparam logic [3:0] OP_BLT = 4'd2;
  localparam logic [3:0] OP_BGE = 4'd3;
  localparam logic [3:0] OP_JAL = 4'd4;

  localparam logic [3:0] OP_CSRRW = 4'd0;
  localparam logic [3:0] OP_EXC = 4'd1;

  // ctrl[9:4] is the cause of OP_EXC, ctrl[11] the front end's taken prediction
  localparam int CTRL_CAUSE_LSB = 4;
  localparam int CTRL_PRED = 11;

  // front-end prediction hints
  localparam int HINT_RANDOM = 0;
  localparam int HINT_TAKEN = 1;
  localparam int HINT_NOT_TAKEN = 2;

  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam vaddr_t PROG_BASE = 39'h00_0001_0000;
  localparam int NUM_PTAGS = 2 ** PTAG_W;

  typedef struct {
    int n;
    dec_uop_t [3:0] uop;
    int hint;
  } tb_inst_t;

  typedef struct packed {
    logic [XLEN-1:0] value;
    logic taken;
    vaddr_t next_pc;
    logic exc;
    cause_t cause;
    logic [XLEN-1:0] tval;
    logic [XLEN-1:0] csr_new;
  } tb_result_t;

  function automatic logic [XLEN-1:0] sext_imm(logic [IMM_W-1:0] imm);
    return {{(XLEN - IMM_W) {imm[IMM_W-1]}}, imm};
  endfunction

  function automatic logic [XLEN-1:0] init_value(int tid, int idx);
    logic [XLEN-1:0] v;
    if (idx == 0) return '0;
    v = 64'h9e37_79b9_7f4a_7c15 * longint'(tid * 32 + idx + 1);
    return v ^ (v >> 29);
  endfunction

  function automatic logic uop_is_fp(dec_uop_t u);
    logic fp;
    fp = class_is_fp(u.cls) || (u.dst.valid && u.dst.fp);
    for (int s = 0; s < NUM_SRC; s++) fp |= u.src[s].valid && u.src[s].fp;
    return fp;
  endfunction

  function automatic logic uop_has_dst(dec_uop_t u);
    return u.dst.valid && (u.dst.fp || (u.dst.idx != '0));
  endfunction

  // architectural result of one micro-op, shared by the cluster and the reference model
  function automatic tb_result_t exec_uop(uop_class_e cls, logic [CTRL_W-1:0] ctrl,
                                          logic [IMM_W-1:0] imm, vaddr_t pc,
                                          logic [XLEN-1:0] a, logic [XLEN-1:0] b,
                                          logic [XLEN-1:0] csr_old);
    tb_result_t r;
    logic [3:0] op;
    logic [XLEN-1:0] simm;
    logic [2*XLEN-1:0] prod;
    vaddr_t target;
    r = '0;
    op = ctrl[3:0];
    simm = sext_imm(imm);
    r.next_pc = pc + 39'd4;
    r.csr_new = csr_old;
    case (cls)
      CL_ALU: begin
        case (op)
          OP_ADD: r.value = a + b;
          OP_SUB: r.value = a - b;
          OP_XOR: r.value = a ^ b;
          OP_ADDI: r.value = a + simm;
          OP_LI: r.value = simm;
          OP_SLT: r.value = {63'd0, $signed(a) < $signed(b)};
          OP_SLL: r.value = a << b[5:0];
          OP_AND: r.value = a & b;
          default: r.value = a | b;
        endcase
      end
      CL_MUL: begin
        prod = a * b;
        r.value = (op == OP_MULHU) ? prod[2*XLEN-1:XLEN] : prod[XLEN-1:0];
      end
      CL_DIV: begin
        if (op == OP_REMU) r.value = (b == '0) ? a : a % b;
        else r.value = (b == '0) ? '1 : a / b;
      end
      CL_BR: begin
        case (op)
          OP_BEQ: r.taken = (a == b);
          OP_BNE: r.taken = (a != b);
          OP_BLT: r.taken = $signed(a) < $signed(b);
          OP_BGE: r.taken = $signed(a) >= $signed(b);
          default: r.taken = 1'b1;
        endcase
        target = pc + simm[VADDR_W-1:0];
        if (r.taken) r.next_pc = target;
        r.value = {{(XLEN - VADDR_W) {1'b0}}, pc + 39'd4};
      end
      CL_CSR: begin
        // an excepting access has no side effect, the other access is a nonretry read-modify-write
        if (op == OP_EXC) begin
          r.exc = 1'b1;
          r.cause = ctrl[CTRL_CAUSE_LSB+:CAUSE_W];
          r.tval = a + simm;
        end else begin
          r.value = csr_old;
          r.csr_new = csr_old + a + simm;
        end
      end
      default: r.value = '0;
    endcase
    return r;
  endfunction

  function automatic vaddr_t handler_pc(trap_t tr);
    // the trap unit resumes after an excepting instruction and at an interrupted one
    return (tr.kind == TK_EXCEPTION) ? tr.pc + 39'd4 : tr.pc;
  endfunction

  function automatic string uop_str(dec_uop_t u);
    return $sformatf("pc=%h cls=%0d ctrl=%h imm=%h src=%0d:%0d,%0d:%0d dst=%0d/%0d/%0d end=%0d nr=%0d exc=%0d", u.pc, u.cls, u.ctrl,
                     u.imm, u.src[0].valid, u.src[0].idx, u.src[1].valid, u.src[1].idx, u.dst.valid, u.dst.fp, u.dst.idx, u.inst_end, u.nonretry, u.exc);
  endfunction

  // micro-op program indexed by pc
  class wb_program;
    vaddr_t base;
    tb_inst_t insts[$];

    function new(vaddr_t base = PROG_BASE);
      this.base = base;
    endfunction

    function int size();
      return insts.size();
    endfunction

    function tb_inst_t fetch(vaddr_t pc);
      tb_inst_t inst;
      longint idx;
      idx = longint'(pc - base) >>> 2;
      if (pc >= base && pc[1:0] == 2'b00 && idx < longint'(insts.size())) inst = insts[idx];
      else begin
        inst.n = 1;
        inst.hint = HINT_RANDOM;
        inst.uop = '0;
        inst.uop[0].cls = CL_NOP;
      end
      for (int k = 0; k < 4; k++) begin
        inst.uop[k].pc = pc;
        inst.uop[k].inst_end = (k == inst.n - 1);
      end
      return inst;
    endfunction
  endclass

  // random mix weights
  typedef struct {
    int alu;
    int mul;
    int div;
    int br;
    int multi;
    int nop;
    int csr;
    int exc;
    int loop;
  } gen_weights_t;

  class wb_prog_gen;
    wb_program p;
    int num_dst_regs = 29;

    function new(wb_program p);
      this.p = p;
    endfunction

    function int here();
      return p.insts.size();
    endfunction

    static function dec_uop_t mk(uop_class_e cls, logic [3:0] op, int rd, int rs1, int rs2,
                                 logic [IMM_W-1:0] imm);
      dec_uop_t u;
      u = '0;
      u.cls = cls;
      u.ctrl = {8'd0, op};
      u.imm = imm;
      u.dst.valid = (rd >= 0);
      u.dst.idx = areg_t'((rd >= 0) ? rd : 0);
      u.src[0].valid = (rs1 >= 0);
      u.src[0].idx = areg_t'((rs1 >= 0) ? rs1 : 0);
      u.src[1].valid = (rs2 >= 0);
      u.src[1].idx = areg_t'((rs2 >= 0) ? rs2 : 0);
      return u;
    endfunction

    function void add1(dec_uop_t u, int hint = HINT_RANDOM);
      tb_inst_t inst;
      inst.n = 1;
      inst.hint = hint;
      inst.uop = '0;
      inst.uop[0] = u;
      p.insts.push_back(inst);
    endfunction

    function void alu(logic [3:0] op, int rd, int rs1, int rs2, int imm = 0);
      add1(mk(CL_ALU, op, rd, rs1, rs2, imm));
    endfunction

    function void li(int rd, int imm);
      add1(mk(CL_ALU, OP_LI, rd, -1, -1, imm));
    endfunction

    function void mul(int rd, int rs1, int rs2, logic [3:0] op = OP_MUL);
      add1(mk(CL_MUL, op, rd, rs1, rs2, 0));
    endfunction

    function void div(int rd, int rs1, int rs2, logic [3:0] op = OP_DIVU);
      add1(mk(CL_DIV, op, rd, rs1, rs2, 0));
    endfunction

    // offset in instructions from this branch
    function void br(logic [3:0] op, int rs1, int rs2, int offset, int hint = HINT_RANDOM,
                     int rd = -1);
      add1(mk(CL_BR, op, rd, rs1, rs2, offset * 4), hint);
    endfunction

    // point an earlier branch at target_idx
    function void patch_branch(int idx, int target_idx);
      p.insts[idx].uop[0].imm = IMM_W'((target_idx - idx) * 4);
    endfunction

    function void jump_to(int target_idx, int hint = HINT_TAKEN);
      br(OP_JAL, -1, -1, target_idx - here(), hint);
    endfunction

    function void csr(int rd, int rs1, int imm);
      dec_uop_t u;
      u = mk(CL_CSR, OP_CSRRW, rd, rs1, -1, imm);
      u.nonretry = 1'b1;
      add1(u);
    endfunction

    // a CSR access that raises an exception, executed on ALU/BR without nonretry
    function void exc_op(int cause, int rs1, int imm);
      dec_uop_t u;
      u = mk(CL_CSR, OP_EXC, -1, rs1, -1, imm);
      u.ctrl[CTRL_CAUSE_LSB+:CAUSE_W] = cause_t'(cause);
      add1(u);
    endfunction

    function void dec_exc(int cause, int tval);
      dec_uop_t u;
      u = mk(CL_ALU, OP_ADD, 5, 1, 2, tval);
      u.exc = 1'b1;
      u.cause = cause_t'(cause);
      add1(u);
    endfunction

    function void nop();
      add1(mk(CL_NOP, 4'd0, -1, -1, -1, 0));
    endfunction

    function void halt();
      tb_inst_t inst;
      inst.n = 0;
      inst.hint = HINT_RANDOM;
      inst.uop = '0;
      p.insts.push_back(inst);
    endfunction

    // FP micro-op, or an integer class with an FP operand
    function void fp_op(bit fp_class);
      dec_uop_t u;
      if (fp_class) u = mk(CL_FMA, 4'd0, 3, 4, 5, 0);
      else u = mk(CL_ALU, OP_ADD, 3, 4, -1, 0);
      u.dst.fp = 1'b1;
      if (fp_class) begin
        u.src[0].fp = 1'b1;
        u.src[1].fp = 1'b1;
      end
      add1(u);
    endfunction

    // one instruction of n micro-ops, an optional excepting micro-op at position exc_at
    function void multi(int n, int exc_at = -1);
      tb_inst_t inst;
      int rd;
      inst.n = n;
      inst.hint = HINT_RANDOM;
      inst.uop = '0;
      rd = rand_reg();
      inst.uop[0] = mk(CL_ALU, OP_ADDI, rd, rand_reg(), -1, $urandom());
      for (int k = 1; k < n; k++) begin
        if (k == exc_at) begin
          inst.uop[k] = mk(CL_CSR, OP_EXC, -1, rd, -1, $urandom());
          inst.uop[k].ctrl[CTRL_CAUSE_LSB+:CAUSE_W] = cause_t'(4 + $urandom_range(0, 3));
        end else if (k == 2 && ($urandom_range(0, 3) == 0)) begin
          inst.uop[k] = mk(CL_MUL, OP_MUL, rand_reg(), rd, rand_reg(), 0);
        end else begin
          inst.uop[k] = mk(CL_ALU, logic'($urandom_range(0, 1)) ? OP_ADD : OP_XOR, rand_reg(),
                           rd, rand_reg(), 0);
        end
      end
      p.insts.push_back(inst);
    endfunction

    function int rand_reg();
      return $urandom_range(1, num_dst_regs);
    endfunction

    function void rand_alu();
      logic [3:0] op;
      op = 4'($urandom_range(0, NUM_ALU_OPS - 1));
      alu(op, rand_reg(), ($urandom_range(0, 7) == 0) ? 0 : rand_reg(), rand_reg(), $urandom());
    endfunction

    // independent 1-cycle micro-ops, then a jump back to the start
    // mode 1 writes registers in rotation, mode 2 writes none
    function void gen_independent(int n, int mode = 0);
      int start;
      int rd;
      start = here();
      for (int i = 0; i < n; i++) begin
        rd = (mode == 1) ? 1 + i % num_dst_regs : (mode == 2) ? 0 : rand_reg();
        if (i[0]) li(rd, $urandom());
        else alu(OP_ADDI, rd, 0, -1, $urandom());
      end
      jump_to(start);
    endfunction

    function void gen_random(int n, gen_weights_t w, bit close_loop = 1'b1);
      int start;
      int total;
      int pick;
      int body;
      int end_idx;
      start = here();
      end_idx = start + n;
      li(31, 0);
      total = w.alu + w.mul + w.div + w.br + w.multi + w.nop + w.csr + w.exc + w.loop;
      while (here() < end_idx) begin
        pick = $urandom_range(0, total - 1);
        if ((pick -= w.alu) < 0) rand_alu();
        else if ((pick -= w.mul) < 0) mul(rand_reg(), rand_reg(), rand_reg(),
                                          logic'($urandom_range(0, 1)) ? OP_MULHU : OP_MUL);
        else if ((pick -= w.div) < 0) div(rand_reg(), rand_reg(), rand_reg(),
                                          logic'($urandom_range(0, 1)) ? OP_REMU : OP_DIVU);
        else if ((pick -= w.br) < 0) begin
          int offset;
          offset = $urandom_range(1, 8);
          if (here() + offset > end_idx) offset = end_idx - here();
          if (offset < 1) offset = 1;
          br(4'($urandom_range(0, 3)), rand_reg(), rand_reg(), offset, HINT_RANDOM,
             ($urandom_range(0, 3) == 0) ? rand_reg() : -1);
        end else if ((pick -= w.multi) < 0) multi($urandom_range(2, 4));
        else if ((pick -= w.nop) < 0) nop();
        else if ((pick -= w.csr) < 0) csr(rand_reg(), rand_reg(), $urandom());
        else if ((pick -= w.exc) < 0) begin
          case ($urandom_range(0, 2))
            0: exc_op($urandom_range(4, 7), rand_reg(), $urandom());
            1: dec_exc(($urandom_range(0, 1) != 0) ? 1 : 12, $urandom());
            default: multi($urandom_range(2, 4), 1);
          endcase
        end else begin
          int top;
          li(31, $urandom_range(2, 4));
          top = here();
          body = $urandom_range(2, 6);
          for (int k = 0; k < body; k++) begin
            if ($urandom_range(0, 4) == 0) mul(rand_reg(), rand_reg(), rand_reg());
            else rand_alu();
          end
          // a forward branch can enter the body past the counter load, so exit on x31 <= 0
          alu(OP_ADDI, 31, 31, -1, -1);
          br(OP_BLT, 0, 31, top - here(), HINT_RANDOM);
        end
      end
      if (close_loop) jump_to(start);
    endfunction
  endclass

  // error deposits and what the testbench expects from them
  typedef struct {
    int tid;
    vaddr_t pc;
    int fails;
    longint after;
  } err_target_t;

  // a report naming a retired micro-op, presented delay cycles after its retire
  typedef struct {
    int tid;
    int skip;
    int delay;
    int state;
    seq_t seq;
    rob_idx_t rob;
    vaddr_t pc;
    ptag_t dst_tag;
    longint retire_cycle;
    longint present;
    int window;
  } late_rpt_t;

  localparam int LATE_ARMED = 0;
  localparam int LATE_SCHEDULED = 1;
  localparam int LATE_SENT = 2;
  localparam int LATE_JUDGED = 3;

  typedef struct {
    seq_t seq;
    rob_idx_t rob;
    vaddr_t pc;
    logic dst_valid;
    ptag_t dst_tag;
    logic nonretry;
    longint retire_cycle;
  } retired_uop_t;

  class wb_err_env;
    bit active;

    // cluster deposits
    int res_err_permille;
    int late_permille;
    int cluster_err_per_10k;
    err_target_t targets[$];
    late_rpt_t late[$];
    longint cluster_err_at[$];
    longint last_hit[longint];
    bit sync_mispredict;
    int sync_tid;

    // observed history of retired micro-ops, per thread, with retire cycles
    retired_uop_t history[NUM_THREADS][$];
    seq_t harden[NUM_THREADS];

    // outcomes
    int n_res_err;
    int n_late;
    int n_late_window;
    int n_cluster_err;
    int rollbacks[NUM_THREADS];
    int retries[NUM_THREADS];
    int mchecks[NUM_THREADS];
    seq_t last_rollback_seq[NUM_THREADS];
    int rollback_older[NUM_THREADS];
    longint last_rollback_cycle[NUM_THREADS];
    longint last_refetch_cycle[NUM_THREADS];
    bit mcheck_ok[NUM_THREADS];
    bit ckstop[NUM_THREADS];
    longint ckstop_cycle[NUM_THREADS];

    function void clear_run();
      targets.delete();
      late.delete();
      cluster_err_at.delete();
      last_hit.delete();
      for (int t = 0; t < NUM_THREADS; t++) begin
        history[t].delete();
        harden[t] = '1;
        last_rollback_cycle[t] = -1;
        last_rollback_seq[t] = '0;
        last_refetch_cycle[t] = -1;
        ckstop[t] = 1'b0;
      end
    endfunction

    function void hit_pc(int tid, vaddr_t pc, int fails, longint after = 0);
      err_target_t tg;
      tg.tid = tid;
      tg.pc = pc;
      tg.fails = fails;
      tg.after = after;
      targets.push_back(tg);
    endfunction

    // name lane 0 of the thread's (skip+1)-th retire group from now
    function int arm_late(int tid, int delay, int skip = 0);
      late_rpt_t r;
      r = '{default: 0};
      r.tid = tid;
      r.skip = skip;
      r.delay = delay;
      r.state = LATE_ARMED;
      late.push_back(r);
      return late.size() - 1;
    endfunction

    // name a known retired micro-op, presented in an absolute cycle
    function int late_at(int tid, retired_uop_t u, longint present);
      late_rpt_t r;
      r = '{default: 0};
      r.tid = tid;
      r.state = LATE_SCHEDULED;
      r.seq = u.seq;
      r.rob = u.rob;
      r.pc = u.pc;
      r.dst_tag = u.dst_tag;
      r.retire_cycle = u.retire_cycle;
      r.present = present;
      late.push_back(r);
      return late.size() - 1;
    endfunction

    // a retired micro-op is in the window while the hardening point has not passed it
    function bit unhardened(int tid, seq_t seq);
      return seq_older(harden[tid], seq);
    endfunction

    function int window_size(int tid, bit dst_only);
      int n;
      n = 0;
      foreach (history[tid][i])
        if (unhardened(tid, history[tid][i].seq) && (!dst_only || history[tid][i].dst_valid)) n++;
      return n;
    endfunction

    function bit window_has_nonretry(int tid);
      foreach (history[tid][i])
        if (unhardened(tid, history[tid][i].seq) && history[tid][i].nonretry) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  wb_err_env errs = new();

  // bit-flip sites: one row per protected array, indexed by domain and entry
  typedef struct {
    string name;
    err_src_e src;
    int domains;
    int entries;
    int bits;
  } flip_site_t;

  localparam int SITE_SPEC_MAP = 0;
  localparam int SITE_SPEC_PAR = 1;
  localparam int SITE_CKPT = 2;
  localparam int SITE_CMAP = 3;
  localparam int SITE_CMAP_PAR = 4;
  localparam int SITE_FREE = 5;
  localparam int SITE_FREE_PAR = 6;
  localparam int SITE_REFILL = 7;
  localparam int SITE_REFILL_PAR = 8;
  localparam int SITE_SHADOW = 9;
  localparam int SITE_SHADOW_PAR = 10;
  localparam int SITE_ROB = 11;
  localparam int SITE_ROB_PAR = 12;
  localparam int SITE_IQ = 13;
  localparam int NUM_FLIP_SITES = 14;

  // the checkpoint array sits in a RAM macro except in the reduced build
`ifdef WB_REDUCED
  localparam bit CKPT_IN_MACRO = 1'b0;
`else
  localparam bit CKPT_IN_MACRO = 1'b1;
`endif
  localparam int CKPT_ROW_W = NUM_DOMAINS * ARCH_REGS * (PTAG_W + 1);
  localparam int SHADOW_ENTRY_W = 1 + THREAD_W + SEQ_W + ARCH_W + 2 * PREG_W;
  localparam int REFILL_DEPTH = 8;
  localparam int IQ_ENTRY_W = $bits(iss_pkt_t) + 3 - $bits(uop_part_e);

  function automatic flip_site_t flip_site(int s);
    flip_site_t st;
    case (s)
      SITE_SPEC_MAP: st = '{"speculative map", ES_SPEC_MAP, 1, NUM_THREADS * NUM_DOMAINS * ARCH_REGS, PTAG_W};
      SITE_SPEC_PAR: st = '{"speculative map parity", ES_SPEC_MAP, 1, NUM_THREADS * NUM_DOMAINS * ARCH_REGS, 1};
      SITE_CKPT: st = '{"checkpoint array", ES_CKPT, 1, CKPT_IN_MACRO ? NUM_THREADS * NUM_CKPT : 0, CKPT_ROW_W};
      SITE_CMAP: st = '{"committed map", ES_COMMIT_MAP, NUM_DOMAINS, NUM_THREADS * ARCH_REGS, PREG_W};
      SITE_CMAP_PAR: st = '{"committed map parity", ES_COMMIT_MAP, NUM_DOMAINS, NUM_THREADS * ARCH_REGS, 1};
      SITE_FREE: st = '{"free vector", ES_FREE_LIST, NUM_DOMAINS, 1, INT_PREGS};
      SITE_FREE_PAR: st = '{"free vector parity", ES_FREE_LIST, NUM_DOMAINS, 1, 4};
      SITE_REFILL: st = '{"refill queue", ES_FREE_LIST, NUM_DOMAINS, REFILL_DEPTH, PREG_W};
      SITE_REFILL_PAR: st = '{"refill queue parity", ES_FREE_LIST, NUM_DOMAINS, REFILL_DEPTH, 1};
      SITE_SHADOW: st = '{"shadow queue", ES_SHADOW, NUM_DOMAINS, SHADOW_DEPTH, SHADOW_ENTRY_W};
      SITE_SHADOW_PAR: st = '{"shadow queue parity", ES_SHADOW, NUM_DOMAINS, SHADOW_DEPTH, 1};
      SITE_ROB: st = '{"reorder-buffer entry", ES_ROB, 1, ROB_ENTRIES, $bits(rob_wr_t)};
      SITE_ROB_PAR: st = '{"reorder-buffer parity", ES_ROB, 1, ROB_ENTRIES, 1};
      default: st = '{"scheduler payload", ES_IQ_PAYLOAD, 2, IQ_INT_DEPTH, IQ_ENTRY_W};
    endcase
    return st;
  endfunction

  // the FP free vector has fewer registers than the integer one
  function automatic int flip_site_bits(int s, int d);
    if (s == SITE_FREE && d == DOM_FP) return FP_PREGS;
    return flip_site(s).bits;
  endfunction

  // per-thread architectural executor of the micro-op stream
  class wb_ref_model;
    typedef struct {
      seq_t seq;
      vaddr_t pc;
      int uidx;
      int areg;
      logic [XLEN-1:0] old_value;
      logic [XLEN-1:0] old_csr;
    } undo_t;

    int tid;
    wb_program prog;
    logic [XLEN-1:0] regs[32];
    logic [XLEN-1:0] csr;
    vaddr_t pc;
    int uidx;
    tb_inst_t cur;
    tb_result_t res[4];
    int exc_uop;
    vaddr_t inst_next_pc;
    seq_t last_seq;
    longint retired;
    longint traps;
    undo_t undo[$];

    function new(int tid, wb_program prog);
      this.tid = tid;
      this.prog = prog;
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < 32; i++) regs[i] = init_value(tid, i);
      csr = 64'h100 * longint'(tid + 1);
      pc = prog.base;
      uidx = 0;
      last_seq = '1;
      retired = 0;
      traps = 0;
      undo.delete();
      load_inst();
    endfunction

    function logic [XLEN-1:0] rd_reg(logic [XLEN-1:0] scratch[32], aop_t s);
      if (!s.valid || s.fp || s.idx == '0) return '0;
      return scratch[s.idx];
    endfunction

    // run the whole instruction on a scratch copy to find its results and first exception
    function void load_inst();
      logic [XLEN-1:0] scratch[32];
      logic [XLEN-1:0] scsr;
      dec_uop_t u;
      cur = prog.fetch(pc);
      exc_uop = -1;
      inst_next_pc = pc + 39'd4;
      scratch = regs;
      scsr = csr;
      for (int k = 0; k < cur.n; k++) begin
        u = cur.uop[k];
        if (u.exc) begin
          res[k] = '0;
          res[k].exc = 1'b1;
          res[k].cause = u.cause;
          res[k].tval = sext_imm(u.imm);
        end else if (!FP_EN && uop_is_fp(u)) begin
          res[k] = '0;
          res[k].exc = 1'b1;
          res[k].cause = CAUSE_ILLEGAL;
        end else begin
          res[k] = exec_uop(u.cls, u.ctrl, u.imm, pc, rd_reg(scratch, u.src[0]),
                            rd_reg(scratch, u.src[1]), scsr);
        end
        if (res[k].exc) begin
          exc_uop = k;
          break;
        end
        if (uop_has_dst(u) && !u.dst.fp) scratch[u.dst.idx] = res[k].value;
        if (u.cls == CL_CSR) scsr = res[k].csr_new;
        if (u.cls == CL_BR) inst_next_pc = res[k].next_pc;
      end
    endfunction

    function dec_uop_t next_uop();
      return cur.uop[uidx];
    endfunction

    function bit halted();
      return cur.n == 0;
    endfunction

    // one retire-trace lane, got is the value read through dst_tag
    // lost is set when the trace left the program order, after which this model cannot follow
    function string check_retire(rt_lane_t lane, logic [XLEN-1:0] got, output bit lost);
      dec_uop_t u;
      undo_t entry;
      string msg;
      lost = 1'b1;
      if (cur.n == 0) return $sformatf("retired seq %0d at pc %h past the end of the program",
                                       lane.seq, lane.pc);
      if (!seq_older(last_seq, lane.seq))
        return $sformatf("seq %0d not after previous retired seq %0d", lane.seq, last_seq);
      u = cur.uop[uidx];
      if (exc_uop >= 0)
        return $sformatf("seq %0d pc %h retired, expected a trap of its instruction (cause %0d)",
                         lane.seq, lane.pc, res[exc_uop].cause);
      if (lane.pc != pc)
        return $sformatf("seq %0d retired pc %h, expected pc %h micro-op %0d", lane.seq, lane.pc,
                         pc, uidx);
      if (lane.inst_end != u.inst_end)
        return $sformatf("seq %0d pc %h inst_end %0d, expected %0d", lane.seq, lane.pc,
                         lane.inst_end, u.inst_end);
      lost = 1'b0;
      msg = "";
      if (lane.dst_valid != uop_has_dst(u))
        msg = $sformatf("seq %0d pc %h dst_valid %0d, expected %0d", lane.seq, lane.pc,
                        lane.dst_valid, uop_has_dst(u));
      else if (uop_has_dst(u)) begin
        if (lane.dst_fp != u.dst.fp || lane.dst_arch != u.dst.idx)
          msg = $sformatf("seq %0d pc %h dst %0d/%0d, expected %0d/%0d", lane.seq, lane.pc,
                          lane.dst_fp, lane.dst_arch, u.dst.fp, u.dst.idx);
        else if (got !== res[uidx].value)
          msg = $sformatf("seq %0d pc %h x%0d via tag %h reads %h, expected %h", lane.seq,
                          lane.pc, u.dst.idx, lane.dst_tag, got, res[uidx].value);
      end

      // commit
      entry.seq = lane.seq;
      entry.pc = pc;
      entry.uidx = uidx;
      entry.areg = (uop_has_dst(u) && !u.dst.fp) ? int'(u.dst.idx) : -1;
      entry.old_value = (entry.areg > 0) ? regs[entry.areg] : '0;
      entry.old_csr = csr;
      undo.push_back(entry);
      if (undo.size() > 4 * SHADOW_DEPTH) void'(undo.pop_front());
      if (entry.areg > 0) regs[entry.areg] = res[uidx].value;
      if (u.cls == CL_CSR) csr = res[uidx].csr_new;
      last_seq = lane.seq;
      retired++;
      uidx++;
      if (uidx == cur.n) begin
        pc = inst_next_pc;
        uidx = 0;
        load_inst();
      end
      return msg;
    endfunction

    function string check_trap(trap_t tr, logic irq_pending, cause_t irq_cause);
      string msg;
      if (tr.kind == TK_MCHECK) begin
        if (!errs.mcheck_ok[tid])
          return $sformatf("machine check at pc %h cause %0d with none expected", tr.pc, tr.cause);
        // the scoreboard checks the pc once the retires before the trap have been applied
        return "";
      end
      if (uidx != 0)
        return $sformatf("trap at pc %h inside an instruction, %0d of its micro-ops retired", tr.pc,
                         uidx);
      if (tr.pc != pc) return $sformatf("trap kind %0d pc %h, expected pc %h", tr.kind, tr.pc, pc);
      msg = "";
      if (tr.kind == TK_INTERRUPT) begin
        if (!irq_pending) msg = $sformatf("interrupt trap at pc %h with no request", tr.pc);
        else if (tr.cause != irq_cause)
          msg = $sformatf("interrupt cause %0d, expected %0d", tr.cause, irq_cause);
      end else begin
        if (exc_uop < 0) msg = $sformatf("exception cause %0d at pc %h, none expected", tr.cause, pc);
        else if (tr.cause != res[exc_uop].cause || tr.tval != res[exc_uop].tval)
          msg = $sformatf("exception at pc %h cause %0d tval %h, expected cause %0d tval %h", pc,
                          tr.cause, tr.tval, res[exc_uop].cause, res[exc_uop].tval);
      end

      // follow the design past a wrong cause or value, so one fault reports once
      traps++;
      pc = handler_pc(tr);
      uidx = 0;
      load_inst();
      return msg;
    endfunction

    // undo every retire at or after seq, back to the start of its instruction
    function void rewind(seq_t seq);
      undo_t entry;
      bit mid;
      mid = 1'b0;
      while (undo.size() > 0 && (!seq_older(undo[$].seq, seq) || mid)) begin
        entry = undo.pop_back();
        if (entry.areg > 0) regs[entry.areg] = entry.old_value;
        csr = entry.old_csr;
        pc = entry.pc;
        uidx = entry.uidx;
        mid = (entry.uidx != 0);
        retired--;
      end
      last_seq = (undo.size() > 0) ? undo[$].seq : seq - 1'b1;
      uidx = 0;
      load_inst();
    endfunction
  endclass

  // shared testbench state and knobs
  class wb_tb_env;
    string test_name = "";
    int n_pass;
    int n_fail;
    int n_printed;
    string first_fail = "";
    longint cycle;
    bit verbose;

    wb_program prog[NUM_THREADS];
    wb_ref_model refm[NUM_THREADS];
    logic [XLEN-1:0] regfile[NUM_PTAGS];

    // front end
    bit fe_enable[NUM_THREADS];
    int fe_bubble_pct[NUM_THREADS];
    int fe_taken_pct;
    longint fe_taken_lanes[NUM_THREADS];

    // cluster
    int div_min = 4;
    int div_max = 24;
    int cmpl_jitter_pct;
    longint div_count;
    longint alu_on_md;
    longint alu_near_mul;
    longint mul_count;
    longint iss_count;

    // trap model
    bit irq_enable[NUM_THREADS];
    int irq_gap_min = 150;
    int irq_gap_max = 400;
    int irq_max_latency = 24;
    int irq_count[NUM_THREADS];
    int irq_worst_latency;

    // statistics
    longint retired[NUM_THREADS];
    longint mispredicts;
    longint kills;
    int t2_count;
    int t2_min = 1 << 30;
    int t2_max;
    int t2_sum;
    int t2_target_miss;
    bit t2_enforce;
    int t2_after_stall;
    bit lost_sync[NUM_THREADS];
    longint csr_retired;
    bit check_first_take = 1'b1;
    int hang_limit = 3000;

    function new();
      for (int t = 0; t < NUM_THREADS; t++) begin
        prog[t] = new(PROG_BASE + vaddr_t'(t) * 39'h10_0000);
        refm[t] = new(t, prog[t]);
        fe_enable[t] = 1'b1;
      end
    endfunction

    function void reset_models();
      for (int i = 0; i < NUM_PTAGS; i++) regfile[i] = 64'hdead_0000_0000_0000 | longint'(i);
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int i = 0; i < 32; i++) regfile[32 * t + i] = init_value(t, i);
        refm[t].reset();
      end
    endfunction

    function void pass();
      n_pass++;
    endfunction

    function void fail(string msg);
      n_fail++;
      if (first_fail == "") first_fail = msg;
      if (n_printed < 30) $display("[%0d] ERROR %s", cycle, msg);
      n_printed++;
    endfunction

    function void check(bit ok, string msg);
      if (ok) n_pass++;
      else fail(msg);
    endfunction

    longint issue_at[longint];

    function void note_issue(int tid, vaddr_t pc, longint cyc);
      issue_at[(longint'(tid) << 40) | longint'(pc)] = cyc;
    endfunction

    function longint issued(int tid, vaddr_t pc);
      longint key;
      key = (longint'(tid) << 40) | longint'(pc);
      return issue_at.exists(key) ? issue_at[key] : -1;
    endfunction

    function void note(string msg);
      $display("[%0d] %s", cycle, msg);
    endfunction
  endclass

  wb_tb_env env = new();

endpackage
