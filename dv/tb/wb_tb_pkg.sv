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

  // memory and FP operations
  localparam logic [3:0] OP_LD = 4'd0;
  localparam logic [3:0] OP_SD = 4'd0;
  localparam logic [3:0] OP_FENCE = 4'd0;

  localparam logic [3:0] OP_FMADD = 4'd0;
  localparam logic [3:0] OP_FADD = 4'd1;
  localparam logic [3:0] OP_FMUL = 4'd2;
  localparam logic [3:0] OP_FMSUB = 4'd3;

  localparam logic [3:0] OP_FCVT_IF = 4'd0;
  localparam logic [3:0] OP_FCVT_FI = 4'd1;
  localparam logic [3:0] OP_FMV_FX = 4'd2;
  localparam logic [3:0] OP_FMV_XF = 4'd3;
  localparam logic [3:0] OP_FSFLAGS = 4'd4;

  localparam logic [3:0] OP_FDIV = 4'd0;
  localparam logic [3:0] OP_FSQRT = 4'd1;

  // mixes with memory micro-ops keep x28 as the MMIO base, x29 as the address mask and x30 as the address
  localparam int MMIO_REG = 28;
  localparam int MASK_REG = 29;
  localparam int ADDR_REG = 30;

  // loads from this page are MMIO, reads of a per-thread device counter
  localparam logic [63:0] MMIO_BASE = 64'h0000_0000_4000_0000;
  localparam int MMIO_PAGE_W = 12;

  // loads from this page take a load page fault and stores a store access fault on their
  // address half, with the address as trap value
  localparam logic [63:0] FAULT_BASE = 64'h0000_0000_5000_0000;
  localparam cause_t CAUSE_LOAD_PAGE_FAULT = 6'd13;
  localparam cause_t CAUSE_STORE_ACCESS_FAULT = 6'd7;

  // ctrl[9:4] is the cause of OP_EXC, ctrl[11] the front end's taken prediction
  localparam int CTRL_CAUSE_LSB = 4;
  localparam int CTRL_PRED = 11;

  // RV64IM micro-ops
  // ctrl[8] selects this block for the ALU, MUL, DIV, BR, LOAD and STORE classes. ctrl[3:0] is the
  // operation, ctrl[4] takes the immediate as operand b and ctrl[5] is a W form (32-bit operation,
  // sign-extended result). Loads and stores put the log2 size in ctrl[1:0] and zero extension in
  // ctrl[2], and a store merges its bytes into the doubleword.
  localparam int CTRL_RV = 8;
  localparam int CTRL_RV_IMM = 4;
  localparam int CTRL_RV_WORD = 5;
  localparam int CTRL_RV_UNSIGNED = 2;

  localparam logic [3:0] RV_ADD = 4'd0;
  localparam logic [3:0] RV_SUB = 4'd1;
  localparam logic [3:0] RV_SLL = 4'd2;
  localparam logic [3:0] RV_SLT = 4'd3;
  localparam logic [3:0] RV_SLTU = 4'd4;
  localparam logic [3:0] RV_XOR = 4'd5;
  localparam logic [3:0] RV_SRL = 4'd6;
  localparam logic [3:0] RV_SRA = 4'd7;
  localparam logic [3:0] RV_OR = 4'd8;
  localparam logic [3:0] RV_AND = 4'd9;
  localparam logic [3:0] RV_AUIPC = 4'd10;

  localparam logic [3:0] RV_MUL = 4'd0;
  localparam logic [3:0] RV_MULH = 4'd1;
  localparam logic [3:0] RV_MULHSU = 4'd2;
  localparam logic [3:0] RV_MULHU = 4'd3;

  localparam logic [3:0] RV_DIV = 4'd0;
  localparam logic [3:0] RV_DIVU = 4'd1;
  localparam logic [3:0] RV_REM = 4'd2;
  localparam logic [3:0] RV_REMU = 4'd3;

  localparam logic [3:0] RV_BEQ = 4'd0;
  localparam logic [3:0] RV_BNE = 4'd1;
  localparam logic [3:0] RV_BLT = 4'd2;
  localparam logic [3:0] RV_BGE = 4'd3;
  localparam logic [3:0] RV_BLTU = 4'd4;
  localparam logic [3:0] RV_BGEU = 4'd5;
  localparam logic [3:0] RV_JAL = 4'd6;
  localparam logic [3:0] RV_JALR = 4'd7;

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

  // RV64IM results
  function automatic logic [XLEN-1:0] sext_word(logic [XLEN-1:0] v);
    return {{(XLEN - 32) {v[31]}}, v[31:0]};
  endfunction

  function automatic logic [XLEN-1:0] rv_div(logic [3:0] op, logic [XLEN-1:0] a,
                                             logic [XLEN-1:0] b);
    logic [XLEN-1:0] min_int;
    min_int = {1'b1, {(XLEN - 1) {1'b0}}};
    case (op)
      RV_DIV: begin
        if (b == '0) return '1;
        if (a == min_int && b == '1) return a;
        return $signed(a) / $signed(b);
      end
      RV_DIVU: return (b == '0) ? '1 : a / b;
      RV_REM: begin
        if (b == '0) return a;
        if (a == min_int && b == '1) return '0;
        return $signed(a) % $signed(b);
      end
      default: return (b == '0) ? a : a % b;
    endcase
  endfunction

  // W forms of divide work on the low words, extended by the signedness of the operation
  function automatic logic [XLEN-1:0] rv_div_word(logic [3:0] op, logic [XLEN-1:0] a,
                                                  logic [XLEN-1:0] b);
    logic [31:0] a32;
    logic [31:0] b32;
    logic [31:0] q;
    a32 = a[31:0];
    b32 = b[31:0];
    case (op)
      RV_DIV: begin
        if (b32 == '0) q = '1;
        else if (a32 == 32'h8000_0000 && b32 == '1) q = a32;
        else q = $signed(a32) / $signed(b32);
      end
      RV_DIVU: q = (b32 == '0) ? '1 : a32 / b32;
      RV_REM: begin
        if (b32 == '0) q = a32;
        else if (a32 == 32'h8000_0000 && b32 == '1) q = '0;
        else q = $signed(a32) % $signed(b32);
      end
      default: q = (b32 == '0) ? a32 : a32 % b32;
    endcase
    return sext_word({32'd0, q});
  endfunction

  function automatic tb_result_t exec_rv(uop_class_e cls, logic [CTRL_W-1:0] ctrl,
                                         logic [IMM_W-1:0] imm, vaddr_t pc, logic [XLEN-1:0] a,
                                         logic [XLEN-1:0] b, logic [XLEN-1:0] csr_old);
    tb_result_t r;
    logic [3:0] op;
    logic word;
    logic [XLEN-1:0] simm;
    logic [XLEN-1:0] bb;
    logic [5:0] shamt;
    logic [2*XLEN-1:0] wide_a;
    logic [2*XLEN-1:0] wide_b;
    logic [2*XLEN-1:0] prod;
    r = '0;
    op = ctrl[3:0];
    word = ctrl[CTRL_RV_WORD];
    simm = sext_imm(imm);
    bb = ctrl[CTRL_RV_IMM] ? simm : b;
    shamt = word ? {1'b0, bb[4:0]} : bb[5:0];
    r.next_pc = pc + 39'd4;
    r.csr_new = csr_old;
    case (cls)
      CL_ALU: begin
        case (op)
          RV_ADD: r.value = a + bb;
          RV_SUB: r.value = a - bb;
          RV_SLL: r.value = a << shamt;
          RV_SLT: r.value = {63'd0, $signed(a) < $signed(bb)};
          RV_SLTU: r.value = {63'd0, a < bb};
          RV_XOR: r.value = a ^ bb;
          RV_SRL: r.value = word ? {32'd0, a[31:0]} >> shamt : a >> shamt;
          // kept out of a conditional, whose unsigned arm would make the shift logical
          RV_SRA: begin
            if (word) r.value = $signed(sext_word(a)) >>> shamt;
            else r.value = $signed(a) >>> shamt;
          end
          RV_OR: r.value = a | bb;
          RV_AND: r.value = a & bb;
          RV_AUIPC: r.value = {{(XLEN - VADDR_W) {1'b0}}, pc} + simm;
          default: r.value = '0;
        endcase
        if (word) r.value = sext_word(r.value);
      end
      CL_MUL: begin
        wide_a = {{XLEN{a[XLEN-1] && op inside {RV_MULH, RV_MULHSU}}}, a};
        wide_b = {{XLEN{b[XLEN-1] && op == RV_MULH}}, b};
        prod = wide_a * wide_b;
        r.value = (op == RV_MUL) ? prod[XLEN-1:0] : prod[2*XLEN-1:XLEN];
        if (word) r.value = sext_word(r.value);
      end
      CL_DIV: r.value = word ? rv_div_word(op, a, b) : rv_div(op, a, b);
      CL_BR: begin
        case (op)
          RV_BEQ: r.taken = (a == b);
          RV_BNE: r.taken = (a != b);
          RV_BLT: r.taken = $signed(a) < $signed(b);
          RV_BGE: r.taken = $signed(a) >= $signed(b);
          RV_BLTU: r.taken = a < b;
          RV_BGEU: r.taken = a >= b;
          default: r.taken = 1'b1;
        endcase
        if (r.taken) r.next_pc = pc + simm[VADDR_W-1:0];
        if (op == RV_JALR) r.next_pc = vaddr_t'((a + simm) & ~64'd1);
        r.value = {{(XLEN - VADDR_W) {1'b0}}, pc + 39'd4};
      end
      default: r.value = '0;
    endcase
    return r;
  endfunction

  // a load takes its bytes out of the doubleword at mem_addr
  function automatic logic [XLEN-1:0] rv_load(logic [CTRL_W-1:0] ctrl, logic [XLEN-1:0] dword,
                                              logic [XLEN-1:0] byte_addr);
    logic [XLEN-1:0] v;
    logic zero_ext;
    if (!ctrl[CTRL_RV] || ctrl[1:0] == 2'd3) return dword;
    v = dword >> (8 * byte_addr[2:0]);
    zero_ext = ctrl[CTRL_RV_UNSIGNED];
    case (ctrl[1:0])
      2'd0: return {{(XLEN - 8) {v[7] && !zero_ext}}, v[7:0]};
      2'd1: return {{(XLEN - 16) {v[15] && !zero_ext}}, v[15:0]};
      default: return {{(XLEN - 32) {v[31] && !zero_ext}}, v[31:0]};
    endcase
  endfunction

  function automatic logic [XLEN-1:0] rv_store_mask(logic [CTRL_W-1:0] ctrl,
                                                    logic [XLEN-1:0] byte_addr);
    if (!ctrl[CTRL_RV] || ctrl[1:0] == 2'd3) return '1;
    case (ctrl[1:0])
      2'd0: return 64'hff << (8 * byte_addr[2:0]);
      2'd1: return 64'hffff << (8 * byte_addr[2:0]);
      default: return 64'hffff_ffff << (8 * byte_addr[2:0]);
    endcase
  endfunction

  function automatic logic [XLEN-1:0] rv_store_data(logic [CTRL_W-1:0] ctrl,
                                                    logic [XLEN-1:0] data,
                                                    logic [XLEN-1:0] byte_addr);
    if (!ctrl[CTRL_RV] || ctrl[1:0] == 2'd3) return data;
    return (data << (8 * byte_addr[2:0])) & rv_store_mask(ctrl, byte_addr);
  endfunction

  function automatic logic [XLEN-1:0] merge_bytes(logic [XLEN-1:0] old, logic [XLEN-1:0] data,
                                                  logic [XLEN-1:0] mask);
    return (old & ~mask) | (data & mask);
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
    if (ctrl[CTRL_RV] && cls inside {CL_ALU, CL_MUL, CL_DIV, CL_BR})
      return exec_rv(cls, ctrl, imm, pc, a, b, csr_old);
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

  // FP results are the testbench's own 64-bit arithmetic, not IEEE
  function automatic logic [XLEN-1:0] exec_fp(uop_class_e cls, logic [CTRL_W-1:0] ctrl,
                                              logic [XLEN-1:0] a, logic [XLEN-1:0] b,
                                              logic [XLEN-1:0] c);
    logic [3:0] op;
    logic [XLEN-1:0] root;
    op = ctrl[3:0];
    case (cls)
      CL_FMA: begin
        case (op)
          OP_FMADD: return a * b + c;
          OP_FADD: return a + b;
          OP_FMUL: return a * b;
          default: return a * b - c;
        endcase
      end
      CL_FMISC: begin
        case (op)
          OP_FCVT_IF: return {a[31:0], a[63:32]};
          OP_FCVT_FI: return a ^ 64'h5555_0000_aaaa_0000;
          OP_FMV_FX, OP_FMV_XF: return a;
          default: return '0;
        endcase
      end
      CL_FDIV: begin
        if (op == OP_FSQRT) begin
          root = '0;
          for (int i = 31; i >= 0; i--)
            if ((root | (64'd1 << i)) * (root | (64'd1 << i)) <= {32'd0, a[63:32]})
              root |= 64'd1 << i;
          return root ^ {32'd0, a[31:0]};
        end
        return (b == '0) ? '1 : a / b;
      end
      default: return '0;
    endcase
  endfunction

  // each flag is set for about one result in eight
  function automatic fflags_t fp_flags(uop_class_e cls, logic [CTRL_W-1:0] ctrl,
                                       logic [IMM_W-1:0] imm, logic [XLEN-1:0] value);
    fflags_t f;
    if (cls == CL_FMISC && ctrl[3:0] == OP_FSFLAGS) return imm[FFLAGS_W-1:0];
    if (cls == CL_FMISC && (ctrl[3:0] == OP_FMV_FX || ctrl[3:0] == OP_FMV_XF)) return '0;
    for (int i = 0; i < FFLAGS_W; i++) f[i] = &value[7*i+:3];
    return f;
  endfunction

  function automatic logic fp_flags_replace(uop_class_e cls, logic [CTRL_W-1:0] ctrl);
    return cls == CL_FMISC && ctrl[3:0] == OP_FSFLAGS;
  endfunction

  function automatic logic uop_on_fp_port(uop_class_e cls);
    return cls == CL_FMA || cls == CL_FMISC || cls == CL_FDIV;
  endfunction

  function automatic logic [XLEN-1:0] mem_addr(logic [XLEN-1:0] base, logic [IMM_W-1:0] imm);
    return (base + sext_imm(imm)) & ~64'h7;
  endfunction

  function automatic logic is_mmio(logic [XLEN-1:0] addr);
    return (addr >> MMIO_PAGE_W) == (MMIO_BASE >> MMIO_PAGE_W);
  endfunction

  // contents of a doubleword that no store has written
  function automatic logic is_fault(logic [XLEN-1:0] addr);
    return addr[XLEN-1:MMIO_PAGE_W] == FAULT_BASE[XLEN-1:MMIO_PAGE_W];
  endfunction

  function automatic logic [XLEN-1:0] mem_init(int tid, logic [XLEN-1:0] addr);
    logic [XLEN-1:0] v;
    v = (addr + 64'h1234_5678_9abc_def1 * longint'(tid + 3)) * 64'h9e37_79b9_7f4a_7c15;
    return v ^ (v >> 31);
  endfunction

  function automatic logic [XLEN-1:0] mmio_value(int tid, int count);
    return 64'hd000_0000_0000_0000 | (longint'(tid) << 40) | longint'(count);
  endfunction

  function automatic logic [XLEN-1:0] fp_init_value(int tid, int idx);
    return init_value(tid, idx + 64) ^ 64'h0f0f_0000_0000_0f0f;
  endfunction

  function automatic vaddr_t handler_pc(trap_t tr);
    // the trap unit resumes after an excepting instruction and at an interrupted one
    return (tr.kind == TK_EXCEPTION) ? tr.pc + 39'd4 : tr.pc;
  endfunction

  function automatic string uop_str(dec_uop_t u);
    return $sformatf("pc=%h cls=%0d ctrl=%h imm=%h src=%0d:%s%0d,%0d:%s%0d,%0d:%s%0d dst=%0d/%0d/%0d end=%0d nr=%0d exc=%0d", u.pc, u.cls, u.ctrl,
                     u.imm, u.src[0].valid, u.src[0].fp ? "f" : "x", u.src[0].idx, u.src[1].valid,
                     u.src[1].fp ? "f" : "x", u.src[1].idx, u.src[2].valid, u.src[2].fp ? "f" : "x",
                     u.src[2].idx, u.dst.valid, u.dst.fp, u.dst.idx, u.inst_end, u.nonretry, u.exc);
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
      u.pc_used = (cls == CL_BR);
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

    function void auipc(int rd, int imm);
      dec_uop_t u;
      u = mk(CL_ALU, RV_AUIPC, rd, -1, -1, imm);
      u.ctrl[CTRL_RV] = 1'b1;
      u.pc_used = 1'b1;
      add1(u);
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
    // memory and FP micro-ops
    function void ld(int rd, int base, int imm, bit fp = 1'b0);
      dec_uop_t u;
      u = mk(CL_LOAD, OP_LD, rd, base, -1, imm);
      u.dst.fp = fp;
      add1(u);
    endfunction

    function void st(int base, int data, int imm, bit fp = 1'b0);
      dec_uop_t u;
      u = mk(CL_STORE, OP_SD, -1, base, data, imm);
      u.src[1].fp = fp;
      add1(u);
    endfunction

    function void fence();
      dec_uop_t u;
      u = mk(CL_FENCE, OP_FENCE, -1, -1, -1, 0);
      u.nonretry = 1'b1;
      add1(u);
    endfunction

    // every operand in the FP file
    function void fop(uop_class_e cls, logic [3:0] op, int fd, int fa, int fb, int fc = -1);
      dec_uop_t u;
      u = mk(cls, op, fd, fa, fb, 0);
      u.dst.fp = 1'b1;
      u.src[0].fp = 1'b1;
      u.src[1].fp = 1'b1;
      if (fc >= 0) begin
        u.src[2].valid = 1'b1;
        u.src[2].fp = 1'b1;
        u.src[2].idx = areg_t'(fc);
      end
      add1(u);
    endfunction

    // conversions and moves between the files
    function void fcvt(logic [3:0] op, int rd, int rs);
      dec_uop_t u;
      u = mk(CL_FMISC, op, rd, rs, -1, 0);
      u.src[0].fp = (op == OP_FCVT_FI || op == OP_FMV_XF);
      u.dst.fp = !u.src[0].fp;
      add1(u);
    endfunction

    function void fsflags(int flags);
      add1(mk(CL_FMISC, OP_FSFLAGS, -1, -1, -1, flags));
    endfunction

    // one instruction whose micro-ops cross between the files
    function void fp_multi();
      tb_inst_t inst;
      int rd;
      int fd;
      inst.n = 3;
      inst.hint = HINT_RANDOM;
      inst.uop = '0;
      rd = rand_reg();
      fd = rand_freg();
      inst.uop[0] = mk(CL_ALU, OP_ADDI, rd, rand_reg(), -1, $urandom());
      inst.uop[1] = mk(CL_FMISC, OP_FCVT_IF, fd, rd, -1, 0);
      inst.uop[1].dst.fp = 1'b1;
      inst.uop[2] = mk(CL_FMA, OP_FMADD, rand_freg(), fd, rand_freg(), 0);
      inst.uop[2].dst.fp = 1'b1;
      inst.uop[2].src[0].fp = 1'b1;
      inst.uop[2].src[1].fp = 1'b1;
      inst.uop[2].src[2] = '{valid: 1'b1, fp: 1'b1, idx: areg_t'(fd)};
      p.insts.push_back(inst);
    endfunction

    function void mem_setup();
      num_dst_regs = 27;
      li(MMIO_REG, int'(MMIO_BASE));
      li(MASK_REG, 32'h1f8);
    endfunction

    function int rand_freg();
      return $urandom_range(0, 31);
    endfunction

    // a doubleword in a 1 KiB region, so that loads meet older stores
    function void hot_addr(output int base, output int imm);
      imm = 8 * $urandom_range(0, 31);
      if ($urandom_range(0, 2) == 0) begin
        base = 0;
        imm += 512;
      end else begin
        alu(OP_AND, ADDR_REG, rand_reg(), MASK_REG);
        base = ADDR_REG;
      end
    endfunction

    function void rand_load(bit fp_ok);
      int base;
      int imm;
      hot_addr(base, imm);
      if (fp_ok && $urandom_range(0, 3) == 0) ld(rand_freg(), base, imm, 1'b1);
      else ld(rand_reg(), base, imm);
    endfunction

    function void rand_store(bit fp_ok);
      int base;
      int imm;
      hot_addr(base, imm);
      if (fp_ok && $urandom_range(0, 3) == 0) st(base, rand_freg(), imm, 1'b1);
      else st(base, rand_reg(), imm);
    endfunction

    function void mmio_load();
      ld(rand_reg(), MMIO_REG, 8 * $urandom_range(0, 3));
    endfunction

    function void rand_fp(int div_pct = 5);
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < div_pct)
        fop(CL_FDIV, logic'($urandom_range(0, 1)) ? OP_FSQRT : OP_FDIV, rand_freg(), rand_freg(),
            rand_freg());
      else if (pick < 50) fop(CL_FMA, OP_FMADD, rand_freg(), rand_freg(), rand_freg(), rand_freg());
      else if (pick < 60) fop(CL_FMA, OP_FMSUB, rand_freg(), rand_freg(), rand_freg(), rand_freg());
      else if (pick < 70) fop(CL_FMA, OP_FADD, rand_freg(), rand_freg(), rand_freg());
      else if (pick < 78) fop(CL_FMA, OP_FMUL, rand_freg(), rand_freg(), rand_freg());
      else if (pick < 83) fcvt(OP_FCVT_IF, rand_freg(), rand_reg());
      else if (pick < 88) fcvt(OP_FCVT_FI, rand_reg(), rand_freg());
      else if (pick < 92) fcvt(OP_FMV_FX, rand_freg(), rand_reg());
      else if (pick < 97) fcvt(OP_FMV_XF, rand_reg(), rand_freg());
      else fsflags($urandom_range(0, 31));
    endfunction

    // shapes of gen_mixed that older tests never draw
    int mmio_inst_w;
    int mmio_pos_max = 3;
    int mmio_fault_pct;
    int ordv_br_w;
    int ordv_nockpt_pct;
    int ordv_mmio_w;
    int ordv_plain_pct;
    int ordv_inner_pct;

    // A load from the fault page takes a page fault, which the cluster model raises on a hit
    // report. The LSU model therefore answers every such load with a hit.
    function dec_uop_t fault_load();
      return mk(CL_LOAD, OP_LD, rand_reg(), 0, -1, int'(FAULT_BASE) + 8 * $urandom_range(0, 63));
    endfunction

    // one instruction of two to four micro-ops, one of them an MMIO load
    function void gen_mmio_inst();
      tb_inst_t inst;
      int mmio_at;
      int fault_at;
      int base;
      int imm;
      inst.n = $urandom_range(2, 4);
      inst.hint = HINT_RANDOM;
      inst.uop = '0;
      mmio_at = $urandom_range(0, (mmio_pos_max < inst.n - 1) ? mmio_pos_max : inst.n - 1);
      fault_at = -1;
      if ($urandom_range(0, 99) < mmio_fault_pct) begin
        fault_at = $urandom_range(0, inst.n - 2);
        if (fault_at >= mmio_at) fault_at++;
      end
      for (int k = 0; k < inst.n; k++) begin
        if (k == mmio_at) begin
          inst.uop[k] = mk(CL_LOAD, OP_LD, rand_reg(), MMIO_REG, -1, 8 * $urandom_range(0, 3));
        end else if (k == fault_at) begin
          inst.uop[k] = fault_load();
        end else begin
          case ($urandom_range(0, 3))
            0: begin
              hot_addr(base, imm);
              inst.uop[k] = mk(CL_LOAD, OP_LD, rand_reg(), base, -1, imm);
            end
            1: begin
              hot_addr(base, imm);
              inst.uop[k] = mk(CL_STORE, OP_SD, -1, base, rand_reg(), imm);
            end
            default: begin
              inst.uop[k] = mk(CL_ALU, 4'($urandom_range(0, NUM_ALU_OPS - 1)), rand_reg(),
                               rand_reg(), rand_reg(), $urandom());
            end
          endcase
        end
      end
      p.insts.push_back(inst);
    endfunction

    // a destination other than the listed registers
    function int rand_reg_except(int a, int b);
      int r;
      do r = rand_reg(); while (r == a || r == b);
      return r;
    endfunction

    // The load at the start of the predicted path passes the late store and gets an ordering
    // violation whose kill starts where the branch's does. The branch waits 1 to 6 hops behind
    // the store data, so that it resolves around that kill and its walk.
    function void gen_ordv_branch();
      int late;
      int cond;
      int slot;
      int hops;
      int branch;
      int shape;
      bit pred_taken;
      tb_inst_t inst;
      late = rand_reg();
      cond = rand_reg_except(late, late);
      slot = 512 + 8 * $urandom_range(0, 31);

      // late producer
      case ($urandom_range(0, 2))
        0: div(late, rand_reg(), rand_reg(), logic'($urandom_range(0, 1)) ? OP_REMU : OP_DIVU);
        1: ld(late, 0, 512 + 8 * $urandom_range(0, 31));
        default: begin
          mul(late, rand_reg(), rand_reg());
          mul(late, late, rand_reg());
          mul(late, late, rand_reg());
        end
      endcase

      // branch condition
      hops = $urandom_range(1, 6);
      alu(OP_ADDI, cond, late, -1, 0);
      for (int k = 1; k < hops; k++) alu(OP_ADDI, cond, cond, -1, k);

      // group break, or one branch per checkpoint
      if ($urandom_range(0, 99) < ordv_nockpt_pct)
        for (int k = 0; k < NUM_CKPT; k++) br(OP_BLT, late, late, 1, HINT_NOT_TAKEN);
      else br(OP_BNE, 0, 0, 1, HINT_NOT_TAKEN);

      // The row holds a store, two independent micro-ops and the branch. The front end takes
      // a predicted target from the first micro-op of an instruction, so a branch that shares
      // its instruction is always predicted not taken.
      shape = $urandom_range(0, 3);
      pred_taken = (shape == 0 || shape == 2) && logic'($urandom_range(0, 1));
      inst.hint = pred_taken ? HINT_TAKEN : HINT_NOT_TAKEN;
      inst.uop = '0;
      inst.uop[0] = mk(CL_STORE, OP_SD, -1, 0, late, slot);
      inst.uop[1] = mk(CL_ALU, OP_ADDI, rand_reg_except(late, cond), 0, -1, $urandom());
      inst.uop[2] = mk(CL_ALU, OP_XOR, rand_reg_except(late, cond), rand_reg(), rand_reg(), 0);
      inst.uop[3] = mk(CL_BR, pred_taken ? OP_BNE : OP_BEQ, -1, cond, cond, 0);
      case (shape)
        0: begin
          for (int k = 0; k < 3; k++) add1(inst.uop[k]);
          branch = here();
          add1(inst.uop[3], inst.hint);
        end
        1: begin
          add1(inst.uop[0]);
          add1(inst.uop[1]);
          inst.n = 2;
          inst.uop[0] = inst.uop[2];
          inst.uop[1] = inst.uop[3];
          branch = here();
          p.insts.push_back(inst);
        end
        2: begin
          inst.n = 3;
          p.insts.push_back(inst);
          branch = here();
          add1(inst.uop[3], inst.hint);
        end
        default: begin
          inst.n = 4;
          branch = here();
          p.insts.push_back(inst);
        end
      endcase

      // Predicted taken, the load starts the target and the fall-through reaches it later.
      // Predicted not taken, the load starts the fall-through, which the taken branch skips.
      if (pred_taken) begin
        for (int k = $urandom_range(1, 3); k > 0; k--) rand_alu();
        patch_last_branch(branch);
        ordv_victim(slot);
      end else begin
        ordv_victim(slot);
        patch_last_branch(branch);
      end
    endfunction

    // the branch micro-op of the instruction at idx jumps to the next instruction to be added
    function void patch_last_branch(int idx);
      int n;
      n = p.insts[idx].n;
      p.insts[idx].uop[n-1].imm = IMM_W'((here() - idx) * 4);
    endfunction

    // the violating load, alone or at any micro-op of an instruction, and a few followers
    function void ordv_victim(int slot);
      tb_inst_t inst;
      int at;
      if ($urandom_range(0, 1) == 0) ld(rand_reg(), 0, slot);
      else begin
        inst.n = $urandom_range(2, 4);
        inst.hint = HINT_RANDOM;
        inst.uop = '0;
        at = $urandom_range(0, inst.n - 1);
        for (int k = 0; k < inst.n; k++)
          inst.uop[k] = (k == at) ? mk(CL_LOAD, OP_LD, rand_reg(), 0, -1, slot) :
              mk(CL_ALU, OP_ADD, rand_reg(), rand_reg(), rand_reg(), 0);
        p.insts.push_back(inst);
      end
      for (int k = $urandom_range(1, 3); k > 0; k--) rand_load(1'b0);
    endfunction

    // one instruction of the listed micro-ops
    function void add_uops(dec_uop_t uops[$]);
      tb_inst_t inst;
      inst.n = uops.size();
      inst.hint = HINT_RANDOM;
      inst.uop = '0;
      foreach (uops[k]) inst.uop[k] = uops[k];
      p.insts.push_back(inst);
    endfunction

    // a value that takes a while: a divide, a load that may miss, or three multiplies
    function void slow_value(int rd);
      case ($urandom_range(0, 2))
        0: div(rd, rand_reg(), rand_reg(), logic'($urandom_range(0, 1)) ? OP_REMU : OP_DIVU);
        1: ld(rd, 0, 512 + 8 * $urandom_range(0, 31));
        default: begin
          mul(rd, rand_reg(), rand_reg());
          mul(rd, rd, rand_reg());
          mul(rd, rd, rand_reg());
        end
      endcase
    endfunction

    // A store and a younger load of one doubleword share an instruction, mostly with an MMIO
    // load, and the load passes the late store data.
    //
    // A store and load that are ready together meet again after the refetch, because the
    // store takes a memory port one half at a time. With an older producer the load therefore
    // takes its base from a multiply by zero, which holds it behind the refetched store. A
    // producer inside the instruction repeats the race on every refetch, so the MMIO load
    // comes first there, and its access ends the race in a machine check.
    function void gen_ordv_mmio();
      dec_uop_t mmio;
      dec_uop_t store;
      dec_uop_t load;
      dec_uop_t zero;
      dec_uop_t uops[$];
      int late;
      int base;
      int slot;
      int other;
      late = rand_reg();
      base = rand_reg_except(late, late);
      slot = 512 + 8 * $urandom_range(0, 31);
      mmio = mk(CL_LOAD, OP_LD, rand_reg_except(late, base), MMIO_REG, -1,
                8 * $urandom_range(0, 3));
      store = mk(CL_STORE, OP_SD, -1, 0, late, slot);
      zero = mk(CL_MUL, OP_MUL, base, 0, 0, 0);
      load = mk(CL_LOAD, OP_LD, rand_reg_except(late, base), base, -1, slot);
      if ($urandom_range(0, 99) < ordv_plain_pct) begin
        slow_value(late);
        uops = {store, zero, load};
      end else if ($urandom_range(0, 99) < ordv_inner_pct) begin
        load.src[0].idx = '0;
        case ($urandom_range(0, 2))
          0: begin
            mmio.dst.idx = areg_t'(late);
            uops = {mmio, store, load};
          end
          1: uops = {mmio, mk(CL_DIV, OP_DIVU, late, rand_reg(), rand_reg(), 0), store, load};
          default: begin
            other = 512 + (slot + 8 * $urandom_range(1, 31)) % 256;
            uops = {mmio, mk(CL_LOAD, OP_LD, late, 0, -1, other), store, load};
          end
        endcase
      end else begin
        slow_value(late);
        case ($urandom_range(0, 2))
          0: uops = {store, mmio, zero, load};
          1: uops = {mmio, store, zero, load};
          default: uops = {store, zero, load, mmio};
        endcase
      end
      add_uops(uops);

      // younger loads of the doubleword, which a violation names when the first is late
      for (int k = $urandom_range(0, 2); k > 0; k--) ld(rand_reg(), 0, slot);
    endfunction

    // integer mix of gen_random without loops, interleaved with memory and FP micro-ops
    function void gen_mixed(int n, gen_weights_t w, int ld_w, int st_w, int fence_w, int mmio_w,
                            int fp_w, bit close_loop = 1'b1);
      int start;
      int total;
      int pick;
      int end_idx;
      start = here();
      end_idx = start + n;
      total = w.alu + w.mul + w.div + w.br + w.multi + w.nop + w.csr + w.exc + ld_w + st_w +
          fence_w + mmio_w + fp_w + mmio_inst_w + ordv_br_w + ordv_mmio_w;
      while (here() < end_idx) begin
        pick = $urandom_range(0, total - 1);
        if ((pick -= mmio_inst_w) < 0) gen_mmio_inst();
        else if ((pick -= ordv_br_w) < 0) gen_ordv_branch();
        else if ((pick -= ordv_mmio_w) < 0) gen_ordv_mmio();
        else if ((pick -= ld_w) < 0) rand_load(FP_EN && fp_w > 0);
        else if ((pick -= st_w) < 0) rand_store(FP_EN && fp_w > 0);
        else if ((pick -= fence_w) < 0) fence();
        else if ((pick -= mmio_w) < 0) mmio_load();
        else if ((pick -= fp_w) < 0) rand_fp();
        else if ((pick -= w.alu) < 0) rand_alu();
        else if ((pick -= w.mul) < 0) mul(rand_reg(), rand_reg(), rand_reg());
        else if ((pick -= w.div) < 0) div(rand_reg(), rand_reg(), rand_reg());
        else if ((pick -= w.br) < 0) begin
          int offset;
          offset = $urandom_range(1, 8);
          if (here() + offset > end_idx) offset = end_idx - here();
          if (offset < 1) offset = 1;
          br(4'($urandom_range(0, 3)), rand_reg(), rand_reg(), offset, HINT_RANDOM);
        end else if ((pick -= w.multi) < 0) multi($urandom_range(2, 4));
        else if ((pick -= w.nop) < 0) nop();
        else if ((pick -= w.csr) < 0) csr(rand_reg(), rand_reg(), $urandom());
        else exc_op($urandom_range(4, 7), rand_reg(), $urandom());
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

    // late reports go only on this completion port when it is not negative
    int late_port = -1;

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
      late_port = -1;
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
  localparam int SITE_MASK = 14;
  localparam int SITE_MASK_PAR = 15;
  localparam int SITE_IQ_MEM = 16;
  localparam int SITE_IQ_FP = 17;
  localparam int SITE_ROB_STATUS = 18;
  localparam int SITE_ROB_EXC = 19;
  localparam int SITE_REFILL_PTR = 20;
  localparam int SITE_SHADOW_PTR = 21;
  localparam int SITE_IQ_STATE = 22;
  localparam int SITE_IQ_MEM_STATE = 23;
  localparam int NUM_FLIP_SITES = 24;

  // the checkpoint array sits in a RAM macro except in the reduced build
`ifdef WB_REDUCED
  localparam bit CKPT_IN_MACRO = 1'b0;
`else
  localparam bit CKPT_IN_MACRO = 1'b1;
`endif
  localparam int CKPT_ROW_W = NUM_DOMAINS * ARCH_REGS * (PTAG_W + 1);
  localparam int SHADOW_ENTRY_W = THREAD_W + SEQ_W + ARCH_W + 2 * PREG_W;
  localparam int REFILL_DEPTH = 8;
  localparam int MASK_WORD = 32;
  localparam int IQ_ENTRY_W = $bits(iq_int_payload_t) + $bits(iq_int_sched_t);
  localparam int IQ_MEM_ENTRY_W = $bits(iq_mem_body_t) + 1;

  // status flops of a reorder-buffer entry, in the order flip_rob_field names them
  localparam int ROB_STATUS_W = 8;

  // Free-list pointers and counts in the numbering of the pointer syndrome index. The
  // refill head and count come first, then the shadow pointers, and a site entry is one
  // bit of them.
  localparam int FLIP_FL_PTRS = (NUM_THREADS > 1) ? 7 : 8;

  function automatic int fl_ptr_width(int k);
    case (k)
      0: return $clog2(FREE_QUEUE_DEPTH);
      1: return $clog2(FREE_QUEUE_DEPTH) + 1;
      2, 3, 6: return SHADOW_W;
      5: return 3;
      default: return SHADOW_W + 1;
    endcase
  endfunction

  function automatic int fl_ptr_span(int first, int last);
    int n;
    n = 0;
    for (int k = first; k <= last; k++) n += fl_ptr_width(k);
    return n;
  endfunction

  // valid, ready and state parity of an entry: ready bits first, then valid and parity
  localparam int IQ_STATE_W = INT_SRC_MAX + 2;
  localparam int IQ_MEM_STATE_W = 7;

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
      SITE_ROB_PAR: st = '{"reorder-buffer check bits", ES_ROB, 1, ROB_ENTRIES, ROB_CHK_W};
      SITE_MASK: st = '{"allocation mask", ES_FREE_LIST, NUM_DOMAINS, NUM_THREADS * (NUM_CKPT + 1), INT_PREGS};
      SITE_MASK_PAR: st = '{"allocation mask parity", ES_FREE_LIST, NUM_DOMAINS, NUM_THREADS * (NUM_CKPT + 1), INT_PREGS / MASK_WORD};
      SITE_IQ_MEM: st = '{"memory scheduler entry", ES_IQ_PAYLOAD, 1, IQ_MEM_DEPTH, IQ_MEM_ENTRY_W};
      SITE_IQ_FP: st = '{"FP scheduler entry", ES_IQ_PAYLOAD, 1, FP_EN ? IQ_FP_DEPTH : 0, $bits(iq_fp_entry_t)};
      SITE_ROB_STATUS: st = '{"reorder-buffer status", ES_ROB, 1, ROB_ENTRIES, ROB_STATUS_W};
      SITE_ROB_EXC: st = '{"exception record", ES_ROB, 1, 1, 1 + $bits(cause_t)};
      SITE_REFILL_PTR: st = '{"refill queue pointers", ES_FREE_LIST, NUM_DOMAINS, fl_ptr_span(0, 1), 1};
      SITE_SHADOW_PTR: st = '{"shadow queue pointers", ES_SHADOW, NUM_DOMAINS, fl_ptr_span(2, FLIP_FL_PTRS - 1), 1};
      SITE_IQ_STATE: st = '{"scheduler state", ES_IQ_PAYLOAD, 2, IQ_INT_DEPTH, IQ_STATE_W};
      SITE_IQ_MEM_STATE: st = '{"memory scheduler state", ES_IQ_PAYLOAD, 1, IQ_MEM_DEPTH, IQ_MEM_STATE_W};
      default: st = '{"scheduler entry", ES_IQ_PAYLOAD, 2, IQ_INT_DEPTH, IQ_ENTRY_W};
    endcase
    return st;
  endfunction

  // the FP free vector and masks have fewer registers than the integer ones
  function automatic int flip_site_bits(int s, int d);
    if ((s == SITE_FREE || s == SITE_MASK) && d == DOM_FP) return FP_PREGS;
    if (s == SITE_MASK_PAR && d == DOM_FP) return FP_PREGS / MASK_WORD;
    return flip_site(s).bits;
  endfunction

  typedef class wb_mem_model;

  // per-thread architectural executor of the micro-op stream
  class wb_ref_model;
    typedef struct {
      seq_t seq;
      vaddr_t pc;
      int uidx;
      int areg;
      logic [XLEN-1:0] old_value;
      logic [XLEN-1:0] old_csr;
      // FP register, memory, MMIO and flag state
      int fareg;
      logic [XLEN-1:0] old_fvalue;
      bit store;
      logic [XLEN-1:0] addr;
      bit old_mem_valid;
      logic [XLEN-1:0] old_mem;
      int old_mmio;
      fflags_t old_fflags;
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

    // FP registers, memory and flags
    logic [XLEN-1:0] fregs[32];
    logic [XLEN-1:0] mem[logic [XLEN-1:0]];
    int mmio_count;
    fflags_t fflags;
    fflags_t res_flags[4];
    logic [XLEN-1:0] res_addr[4];
    logic [XLEN-1:0] res_data[4];
    longint loads;
    longint stores;
    longint mmio_loads;
    longint fp_retired;
    wb_mem_model device;

    function new(int tid, wb_program prog);
      this.tid = tid;
      this.prog = prog;
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < 32; i++) regs[i] = init_value(tid, i);
      csr = 64'h100 * longint'(tid + 1);
      for (int i = 0; i < 32; i++) fregs[i] = fp_init_value(tid, i);
      mem.delete();
      mmio_count = 0;
      fflags = '0;
      loads = 0;
      stores = 0;
      mmio_loads = 0;
      fp_retired = 0;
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

    function logic [XLEN-1:0] rd_op(logic [XLEN-1:0] scratch[32], logic [XLEN-1:0] fscratch[32],
                                    aop_t s);
      if (s.valid && s.fp) return fscratch[s.idx];
      return rd_reg(scratch, s);
    endfunction

    function logic [XLEN-1:0] mem_read(logic [XLEN-1:0] addr);
      return mem.exists(addr) ? mem[addr] : mem_init(tid, addr);
    endfunction

    // run the whole instruction on a scratch copy to find its results and first exception
    function void load_inst();
      logic [XLEN-1:0] scratch[32];
      logic [XLEN-1:0] fscratch[32];
      logic [XLEN-1:0] smem[logic [XLEN-1:0]];
      logic [XLEN-1:0] word;
      logic [XLEN-1:0] scsr;
      logic [XLEN-1:0] a;
      logic [XLEN-1:0] b;
      logic [XLEN-1:0] c;
      int mmio_next;
      dec_uop_t u;
      cur = prog.fetch(pc);
      exc_uop = -1;
      inst_next_pc = pc + 39'd4;
      scratch = regs;
      fscratch = fregs;
      scsr = csr;
      mmio_next = mmio_count;
      for (int k = 0; k < cur.n; k++) begin
        u = cur.uop[k];
        res_flags[k] = '0;
        res_addr[k] = '0;
        res_data[k] = '0;
        a = rd_op(scratch, fscratch, u.src[0]);
        b = rd_op(scratch, fscratch, u.src[1]);
        c = rd_op(scratch, fscratch, u.src[2]);
        if (u.exc) begin
          res[k] = '0;
          res[k].exc = 1'b1;
          res[k].cause = u.cause;
          res[k].tval = sext_imm(u.imm);
        end else if (!FP_EN && uop_is_fp(u)) begin
          res[k] = '0;
          res[k].exc = 1'b1;
          res[k].cause = CAUSE_ILLEGAL;
        end else if (class_is_mem(u.cls)) begin
          res[k] = '0;
          res[k].next_pc = pc + 39'd4;
          res_addr[k] = mem_addr(a, u.imm);

          // a load sees the stores of earlier micro-ops of its own instruction
          word = smem.exists(res_addr[k]) ? smem[res_addr[k]] : mem_read(res_addr[k]);
          res_data[k] = merge_bytes(word,
                                    rv_store_data(u.ctrl, b, a + sext_imm(u.imm)),
                                    rv_store_mask(u.ctrl, a + sext_imm(u.imm)));
          if (u.cls inside {CL_LOAD, CL_STORE} && is_fault(res_addr[k])) begin
            res[k].exc = 1'b1;
            res[k].cause = (u.cls == CL_LOAD) ? CAUSE_LOAD_PAGE_FAULT : CAUSE_STORE_ACCESS_FAULT;
            res[k].tval = res_addr[k];
          end else if (u.cls == CL_LOAD) begin
            if (is_mmio(res_addr[k])) res[k].value = mmio_value(tid, mmio_next++);
            else res[k].value = rv_load(u.ctrl, word, a + sext_imm(u.imm));
          end else if (u.cls == CL_STORE) smem[res_addr[k]] = res_data[k];
        end else if (uop_on_fp_port(u.cls)) begin
          res[k] = '0;
          res[k].next_pc = pc + 39'd4;
          res[k].value = exec_fp(u.cls, u.ctrl, a, b, c);
          res_flags[k] = fp_flags(u.cls, u.ctrl, u.imm, res[k].value);
        end else begin
          res[k] = exec_uop(u.cls, u.ctrl, u.imm, pc, a, b, scsr);
        end
        if (res[k].exc) begin
          exc_uop = k;
          break;
        end
        if (uop_has_dst(u) && !u.dst.fp) scratch[u.dst.idx] = res[k].value;
        if (uop_has_dst(u) && u.dst.fp) fscratch[u.dst.idx] = res[k].value;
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
      entry = save_mem_fp(u, entry);
      undo.push_back(entry);
      if (undo.size() > 4 * SHADOW_DEPTH) void'(undo.pop_front());
      if (entry.areg > 0) regs[entry.areg] = res[uidx].value;
      if (u.cls == CL_CSR) csr = res[uidx].csr_new;

      // FP registers, flags and memory
      if (msg == "" && lane.fflags != expected_flags(u))
        msg = $sformatf("seq %0d pc %h fflags %b, expected %b", lane.seq, lane.pc, lane.fflags,
                        expected_flags(u));
      commit_mem_fp(u);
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

    function bit next_is_mmio();
      return cur.uop[uidx].cls == CL_LOAD && exc_uop < 0 && is_mmio(res_addr[uidx]);
    endfunction

    // position of an issued micro-op in the head instruction, -1 when it is not there
    function int head_position(iss_pkt_t pkt);
      if (cur.n == 0) return -1;
      for (int k = uidx; k < cur.n; k++)
        if (cur.uop[k].cls == pkt.cls && cur.uop[k].ctrl == pkt.ctrl && cur.uop[k].imm == pkt.imm)
          return k;
      return -1;
    endfunction

    // MMIO loads of the head instruction older than its excepting micro-op
    function int mmio_before_exc();
      int n;
      n = 0;
      for (int k = 0; k < exc_uop; k++)
        if (cur.uop[k].cls == CL_LOAD && is_mmio(res_addr[k])) n++;
      return n;
    endfunction

    function fflags_t expected_flags(dec_uop_t u);
      return (FP_EN && uop_on_fp_port(u.cls)) ? res_flags[uidx] : '0;
    endfunction

    function undo_t save_mem_fp(dec_uop_t u, undo_t entry);
      entry.fareg = (uop_has_dst(u) && u.dst.fp) ? int'(u.dst.idx) : -1;
      entry.old_fvalue = (entry.fareg >= 0) ? fregs[entry.fareg] : '0;
      entry.store = (u.cls == CL_STORE);
      entry.addr = res_addr[uidx];
      entry.old_mem_valid = mem.exists(res_addr[uidx]);
      entry.old_mem = entry.old_mem_valid ? mem[res_addr[uidx]] : '0;
      entry.old_mmio = mmio_count;
      entry.old_fflags = fflags;
      return entry;
    endfunction

    function void commit_mem_fp(dec_uop_t u);
      if (uop_has_dst(u) && u.dst.fp) fregs[u.dst.idx] = res[uidx].value;
      if (u.cls == CL_STORE) begin
        mem[res_addr[uidx]] = res_data[uidx];
        stores++;
      end
      if (u.cls == CL_LOAD) begin
        loads++;
        if (is_mmio(res_addr[uidx])) begin
          mmio_count++;
          mmio_loads++;
        end
      end
      if (FP_EN && uop_on_fp_port(u.cls)) begin
        fp_retired++;
        if (fp_flags_replace(u.cls, u.ctrl)) fflags = res_flags[uidx];
        else fflags |= res_flags[uidx];
      end
    endfunction

    function void undo_mem_fp(undo_t entry);
      if (entry.fareg >= 0) fregs[entry.fareg] = entry.old_fvalue;
      if (entry.store) begin
        if (entry.old_mem_valid) mem[entry.addr] = entry.old_mem;
        else mem.delete(entry.addr);
      end
      mmio_count = entry.old_mmio;
      fflags = entry.old_fflags;
    endfunction

    function string check_trap(trap_t tr, logic irq_pending, cause_t irq_cause);
      string msg;
      int performed;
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

      // An MMIO access stays done when its instruction traps on a later micro-op, so the
      // device count moves on without a retire. Any other access not yet retired was lost.
      performed = (device == null) ? 0 : device.mmio_ctr[tid] - mmio_count;
      if (msg == "" && (performed < 0 ||
                        performed > ((tr.kind == TK_EXCEPTION) ? mmio_before_exc() : 0)))
        msg = $sformatf("trap kind %0d at pc %h after %0d MMIO accesses that no retire covers",
                        tr.kind, pc, performed);
      if (performed > 0) mmio_count += performed;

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
        undo_mem_fp(entry);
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

  // load-store unit and store buffer state, shared by tb_cluster, tb_lsu and tb_store_check
  typedef struct {
    tid_t tid;
    seq_t seq;
    logic [XLEN-1:0] addr;
    logic [XLEN-1:0] data;
    logic [XLEN-1:0] mask;
    logic [XLEN-1:0] byte_addr;
    logic [XLEN-1:0] raw_data;
    bit sta;
    bit std;
    bit retired;
    longint retire_cycle;
    longint order;
  } st_entry_t;

  typedef struct {
    tid_t tid;
    seq_t seq;
    rob_idx_t rob;
    logic [XLEN-1:0] addr;
    longint cyc;
    int port;
  } ld_entry_t;

  typedef struct {
    longint due;
    longint iss;
    int port;
    lsu_rpt_t rpt;
  } rpt_ev_t;

  typedef struct {
    longint due;
    longint iss;
    int port;
    lsu_fill_t fill;
  } fill_ev_t;

  typedef struct {
    longint due;
    uop_ref_t load;
  } ordv_ev_t;

  // a store half or an MMIO access, applied once its cancel cycle has passed
  typedef struct {
    longint iss;
    int port;
    iss_pkt_t pkt;
    logic [XLEN-1:0] value;
  } half_ev_t;

  class wb_mem_model;
    logic [XLEN-1:0] mem[logic [XLEN:0]];
    st_entry_t stq[$];
    st_entry_t drain_q[$];
    ld_entry_t ldq[$];
    rpt_ev_t rpt_q[$];
    fill_ev_t fill_q[$];
    ordv_ev_t ordv_q[$];
    half_ev_t halves[$];
    int mmio_ctr[NUM_THREADS];
    int mmio_state[logic [SEQ_W:0]];
    int mmio_performs[logic [SEQ_W:0]];
    longint retire_order[NUM_THREADS];
    longint last_drained[NUM_THREADS];

    // knobs
    int miss_pct;
    int bank_pct;
    int mmio_bank_pct;
    int fill_min = 4;
    int fill_max = 40;
    bit ordv_en = 1'b1;

    // Forced outcomes. nth_kind names a load packet by its count from the start of the run
    // (1 for the first), and addr_fill makes the next load of a doubleword ({tid, address})
    // miss with that fill delay, once.
    lsu_kind_e nth_kind[longint];
    longint nth_issue[longint];
    int addr_fill[logic [XLEN:0]];

    // statistics
    longint loads;
    longint hits;
    longint misses;
    longint banks;
    longint mmio_first;
    longint mmio_perform;
    longint ordv_found;
    longint ordv_sent;
    longint store_halves;
    longint forwards;
    longint released;
    longint drained;
    longint store_kills;
    longint fences;
    longint fills_killed;

    function void reset();
      mem.delete();
      stq.delete();
      drain_q.delete();
      ldq.delete();
      rpt_q.delete();
      fill_q.delete();
      ordv_q.delete();
      halves.delete();
      mmio_state.delete();
      mmio_performs.delete();
      for (int t = 0; t < NUM_THREADS; t++) begin
        mmio_ctr[t] = 0;
        retire_order[t] = 0;
        last_drained[t] = -1;
      end
    endfunction

    function logic [SEQ_W:0] key(tid_t tid, seq_t seq);
      return {tid, seq};
    endfunction

    function logic [XLEN-1:0] mem_read(tid_t tid, logic [XLEN-1:0] addr);
      return mem.exists({tid, addr}) ? mem[{tid, addr}] : mem_init(int'(tid), addr);
    endfunction

    // memory, then released stores oldest first, then older stores with both halves done
    // oldest first, each merged under its byte mask
    function logic [XLEN-1:0] load_value(tid_t tid, seq_t seq, logic [XLEN-1:0] addr);
      logic [XLEN-1:0] v;
      int older[$];
      int pick;
      bit hit;
      v = mem_read(tid, addr);
      hit = 1'b0;
      foreach (drain_q[i]) begin
        if (drain_q[i].tid == tid && drain_q[i].addr == addr) begin
          v = merge_bytes(v, drain_q[i].data, drain_q[i].mask);
          hit = 1'b1;
        end
      end
      foreach (stq[i])
        if (stq[i].tid == tid && stq[i].sta && stq[i].std && stq[i].addr == addr &&
            seq_older(stq[i].seq, seq))
          older.push_back(i);
      while (older.size() > 0) begin
        pick = 0;
        foreach (older[j]) if (seq_older(stq[older[j]].seq, stq[older[pick]].seq)) pick = j;
        v = merge_bytes(v, stq[older[pick]].data, stq[older[pick]].mask);
        hit = 1'b1;
        older.delete(pick);
      end
      if (hit) forwards++;
      return v;
    endfunction

    // decide the outcome of a load at its issue
    function void issue_load(int port, iss_pkt_t pkt, logic [XLEN-1:0] addr, longint cyc,
                             output lsu_kind_e kind, output logic mmio, output logic fills,
                             output logic [XLEN-1:0] value, output longint fill_due);
      rpt_ev_t rpt;
      fill_ev_t fill;
      int roll;
      loads++;
      mmio = is_mmio(addr);
      fills = 1'b0;
      fill_due = NEVER;
      value = '0;
      if (mmio) begin
        kind = LSU_MISS;
        if (!mmio_state.exists(key(pkt.tid, pkt.seq))) begin
          // a bank conflict comes before the page is known to be MMIO
          if (mmio_bank_pct > 0 && $urandom_range(0, 99) < mmio_bank_pct) begin
            kind = LSU_BANK;
            mmio = 1'b0;
            banks++;
          end else begin
            mmio_state[key(pkt.tid, pkt.seq)] = 1;
            mmio_first++;
          end
        end else begin
          // performed once the cancel cycle has passed
          fills = 1'b1;
          value = mmio_value(int'(pkt.tid), mmio_ctr[pkt.tid]);
          halves.push_back('{iss: cyc, port: port, pkt: pkt, value: value});
        end
      end else begin
        roll = $urandom_range(0, 99);
        kind = (roll < bank_pct) ? LSU_BANK : (roll < bank_pct + miss_pct) ? LSU_MISS : LSU_HIT;
        if (is_fault(addr)) kind = LSU_HIT;
        if (nth_kind.exists(loads)) begin
          kind = nth_kind[loads];
          nth_issue[loads] = cyc;
        end
        if (addr_fill.exists({pkt.tid, addr})) kind = LSU_MISS;
        if (kind == LSU_BANK) banks++;
        else begin
          value = load_value(pkt.tid, pkt.seq, addr);
          ldq.push_back('{tid: pkt.tid, seq: pkt.seq, rob: pkt.rob, addr: addr, cyc: cyc,
                          port: port});
          if (kind == LSU_HIT) hits++;
          else begin
            misses++;
            fills = 1'b1;
          end
        end
      end

      rpt.due = cyc + LSU_RPT_LAT;
      rpt.iss = cyc;
      rpt.port = port;
      rpt.rpt = '0;
      rpt.rpt.tid = pkt.tid;
      rpt.rpt.rob = pkt.rob;
      rpt.rpt.seq = pkt.seq;
      rpt.rpt.kind = kind;
      rpt.rpt.mmio = mmio;
      rpt_q.push_back(rpt);

      if (fills) begin
        fill_due = cyc + LSU_RPT_LAT + $urandom_range(fill_min, fill_max);
        if (!mmio && addr_fill.exists({pkt.tid, addr})) begin
          fill_due = cyc + LSU_RPT_LAT + addr_fill[{pkt.tid, addr}];
          addr_fill.delete({pkt.tid, addr});
        end
        fill.due = fill_due;
        fill.iss = cyc;
        fill.port = port;
        fill.fill = '0;
        fill.fill.cmpl.tid = pkt.tid;
        fill.fill.cmpl.rob = pkt.rob;
        fill.fill.cmpl.seq = pkt.seq;
        fill.fill.cmpl.part = PART_WHOLE;
        fill.fill.dst_valid = pkt.dst_valid;
        fill.fill.dst = pkt.dst;
        fill_q.push_back(fill);
      end
    endfunction

    function void issue_store_half(int port, iss_pkt_t pkt, logic [XLEN-1:0] value, longint cyc);
      store_halves++;
      halves.push_back('{iss: cyc, port: port, pkt: pkt, value: value});
    endfunction

    // a store that gets both halves is compared with the younger loads that already executed
    function void confirm(longint cyc);
      int idx;
      int victim;
      logic [SEQ_W:0] k;
      foreach (halves[h]) begin
        automatic half_ev_t ev = halves[h];
        k = key(ev.pkt.tid, ev.pkt.seq);
        if (ev.pkt.cls == CL_LOAD) begin
          mmio_ctr[ev.pkt.tid]++;
          mmio_perform++;
          mmio_performs[k] = mmio_performs.exists(k) ? mmio_performs[k] + 1 : 1;
          continue;
        end
        idx = -1;
        foreach (stq[i]) if (stq[i].tid == ev.pkt.tid && stq[i].seq == ev.pkt.seq) idx = i;
        if (idx < 0) begin
          stq.push_back('{tid: ev.pkt.tid, seq: ev.pkt.seq, addr: '0, data: '0, mask: '1,
                          byte_addr: '0, raw_data: '0, sta: 1'b0,
                          std: 1'b0, retired: 1'b0, retire_cycle: 0, order: -1});
          idx = stq.size() - 1;
        end
        // the address half brings the byte address, the data half the unshifted register
        if (ev.pkt.part == PART_STD) begin
          stq[idx].raw_data = ev.value;
          stq[idx].std = 1'b1;
        end else begin
          stq[idx].byte_addr = ev.value;
          stq[idx].addr = ev.value & ~64'h7;
          stq[idx].sta = 1'b1;
        end
        if (!(stq[idx].sta && stq[idx].std)) continue;
        stq[idx].mask = rv_store_mask(ev.pkt.ctrl, stq[idx].byte_addr);
        stq[idx].data = rv_store_data(ev.pkt.ctrl, stq[idx].raw_data, stq[idx].byte_addr);
        victim = -1;
        foreach (ldq[i]) begin
          if (ldq[i].tid == stq[idx].tid && ldq[i].addr == stq[idx].addr &&
              seq_older(stq[idx].seq, ldq[i].seq) &&
              (victim < 0 || seq_older(ldq[i].seq, ldq[victim].seq)))
            victim = i;
        end
        if (victim >= 0) begin
          ordv_found++;
          if (ordv_en)
            ordv_q.push_back('{due: cyc + 2, load: '{tid: ldq[victim].tid, rob: ldq[victim].rob,
                                                    seq: ldq[victim].seq}});
        end
      end
      halves.delete();
    endfunction

    // the cancelled packet of a port, issued in cycle iss
    function void cancel(int port, iss_pkt_t pkt, longint iss);
      logic [SEQ_W:0] k;
      k = key(pkt.tid, pkt.seq);
      for (int i = rpt_q.size() - 1; i >= 0; i--) begin
        if (rpt_q[i].iss == iss && rpt_q[i].port == port) begin
          if (rpt_q[i].rpt.mmio && mmio_state.exists(k) && !mmio_performs.exists(k)) begin
            // a cancelled first MMIO issue was never reported
            if (!fill_pending(pkt.tid, pkt.seq)) mmio_state.delete(k);
          end
          rpt_q.delete(i);
        end
      end
      for (int i = fill_q.size() - 1; i >= 0; i--)
        if (fill_q[i].iss == iss && fill_q[i].port == port) fill_q.delete(i);
      for (int i = ldq.size() - 1; i >= 0; i--)
        if (ldq[i].cyc == iss && ldq[i].port == port) ldq.delete(i);
      for (int i = halves.size() - 1; i >= 0; i--)
        if (halves[i].iss == iss && halves[i].port == port) halves.delete(i);
    endfunction

    function logic fill_pending(tid_t tid, seq_t seq);
      foreach (fill_q[i]) if (fill_q[i].fill.cmpl.tid == tid && fill_q[i].fill.cmpl.seq == seq)
        return 1'b1;
      return 1'b0;
    endfunction

    // loads, reports and pending halves covered by a kill; stores are the store buffer's
    function void kill(tid_t tid, seq_t kseq);
      for (int i = rpt_q.size() - 1; i >= 0; i--)
        if (rpt_q[i].rpt.tid == tid && seq_killed(rpt_q[i].rpt.seq, kseq)) rpt_q.delete(i);
      for (int i = fill_q.size() - 1; i >= 0; i--) begin
        if (fill_q[i].fill.cmpl.tid == tid && seq_killed(fill_q[i].fill.cmpl.seq, kseq)) begin
          fills_killed++;
          fill_q.delete(i);
        end
      end
      for (int i = ordv_q.size() - 1; i >= 0; i--)
        if (ordv_q[i].load.tid == tid && seq_killed(ordv_q[i].load.seq, kseq)) ordv_q.delete(i);
      for (int i = ldq.size() - 1; i >= 0; i--)
        if (ldq[i].tid == tid && seq_killed(ldq[i].seq, kseq)) ldq.delete(i);
      for (int i = halves.size() - 1; i >= 0; i--)
        if (halves[i].pkt.tid == tid && seq_killed(halves[i].pkt.seq, kseq)) halves.delete(i);
      begin
        logic [SEQ_W:0] doomed[$];
        foreach (mmio_state[k])
          if (k[SEQ_W] == tid && seq_killed(k[SEQ_W-1:0], kseq)) doomed.push_back(k);
        foreach (doomed[i]) begin
          mmio_state.delete(doomed[i]);
          if (mmio_performs.exists(doomed[i])) mmio_performs.delete(doomed[i]);
        end
      end
    endfunction

    function void kill_stores(tid_t tid, seq_t kseq);
      for (int i = stq.size() - 1; i >= 0; i--) begin
        if (stq[i].tid == tid && seq_killed(stq[i].seq, kseq)) begin
          if (stq[i].retired) store_kills++;
          stq.delete(i);
        end
      end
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

    // load-store unit, FP and cancel checks
    wb_mem_model mem = new();
    bit cancel_strict = 1'b1;
    longint cancels;
    longint cancels_justified;
    longint ld_use_cycle[$];
    int ld_use_delta[$];
    bit ld_use_record;
    longint fdiv_count;
    longint fp_count;
    longint fflags_lag;
    bit order_kills_ok;
    bit rollback_ok;
    bit fp_record;
    longint fp_iss_cycle[$];
    uop_class_e fp_iss_class[$];
    int fp_iss_tid[$];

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
        refm[t].device = mem;
        fe_enable[t] = 1'b1;
      end
    endfunction

    function void reset_models();
      mem.reset();
      for (int i = 0; i < NUM_PTAGS; i++) regfile[i] = 64'hdead_0000_0000_0000 | longint'(i);
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int i = 0; i < 32; i++) regfile[32 * t + i] = init_value(t, i);
        if (FP_EN)
          for (int i = 0; i < 32; i++) regfile[(1 << PREG_W) + 32 * t + i] = fp_init_value(t, i);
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
