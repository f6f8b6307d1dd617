`timescale 1ns / 10ps

package wb_rv_pkg;
  import wb_pkg::*;
  import wb_tb_pkg::*;

  typedef struct {
    vaddr_t pc;
    int rd;
    logic [XLEN-1:0] value;
  } rv_commit_t;

  // RV64IM decode model, one micro-op per instruction
  function automatic dec_uop_t rv_uop(uop_class_e cls, logic [3:0] op, int rd, int rs1, int rs2,
                                      logic [IMM_W-1:0] imm, logic [CTRL_W-1:0] flags = '0);
    dec_uop_t u;
    u = wb_prog_gen::mk(cls, op, (rd == 0) ? -1 : rd, rs1, rs2, imm);
    u.ctrl = flags;
    u.ctrl[3:0] = op;
    u.ctrl[CTRL_RV] = 1'b1;
    u.pc_used = (cls == CL_BR) || ((cls == CL_ALU) && (op == RV_AUIPC));
    return u;
  endfunction

  function automatic tb_inst_t rv_decode(logic [31:0] insn);
    tb_inst_t inst;
    int rd;
    int rs1;
    int rs2;
    logic [2:0] funct3;
    logic [6:0] funct7;
    logic [IMM_W-1:0] imm_i;
    logic [IMM_W-1:0] imm_s;
    logic [IMM_W-1:0] imm_b;
    logic [IMM_W-1:0] imm_u;
    logic [IMM_W-1:0] imm_j;
    logic [CTRL_W-1:0] flags;
    logic [3:0] op;
    rd = int'(insn[11:7]);
    rs1 = int'(insn[19:15]);
    rs2 = int'(insn[24:20]);
    funct3 = insn[14:12];
    funct7 = insn[31:25];
    imm_i = {{20{insn[31]}}, insn[31:20]};
    imm_s = {{20{insn[31]}}, insn[31:25], insn[11:7]};
    imm_b = {{19{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
    imm_u = {insn[31:12], 12'd0};
    imm_j = {{11{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
    inst.n = 1;
    inst.hint = HINT_RANDOM;
    inst.uop = '0;
    flags = '0;

    case (insn[6:0])
      7'h37: inst.uop[0] = wb_prog_gen::mk(CL_ALU, OP_LI, (rd == 0) ? -1 : rd, -1, -1, imm_u);
      7'h17: inst.uop[0] = rv_uop(CL_ALU, RV_AUIPC, rd, -1, -1, imm_u);
      7'h6f: begin
        inst.uop[0] = rv_uop(CL_BR, RV_JAL, rd, -1, -1, imm_j);
        inst.hint = HINT_TAKEN;
      end
      // the front end cannot predict a register target, so it falls through and takes the redirect
      7'h67: begin
        inst.uop[0] = rv_uop(CL_BR, RV_JALR, rd, rs1, -1, imm_i);
        inst.hint = HINT_NOT_TAKEN;
      end
      7'h63: begin
        case (funct3)
          3'd0: op = RV_BEQ;
          3'd1: op = RV_BNE;
          3'd4: op = RV_BLT;
          3'd5: op = RV_BGE;
          3'd6: op = RV_BLTU;
          default: op = RV_BGEU;
        endcase
        inst.uop[0] = rv_uop(CL_BR, op, 0, rs1, rs2, imm_b);
      end
      7'h03: begin
        flags[1:0] = funct3[1:0];
        flags[CTRL_RV_UNSIGNED] = funct3[2];
        inst.uop[0] = rv_uop(CL_LOAD, {1'b0, funct3}, rd, rs1, -1, imm_i, flags);
      end
      7'h23: begin
        flags[1:0] = funct3[1:0];
        inst.uop[0] = rv_uop(CL_STORE, {2'b00, funct3[1:0]}, 0, rs1, rs2, imm_s, flags);
      end
      7'h13, 7'h1b: begin
        flags[CTRL_RV_IMM] = 1'b1;
        flags[CTRL_RV_WORD] = insn[3];
        case (funct3)
          3'd0: op = RV_ADD;
          3'd1: op = RV_SLL;
          3'd2: op = RV_SLT;
          3'd3: op = RV_SLTU;
          3'd4: op = RV_XOR;
          3'd5: op = insn[30] ? RV_SRA : RV_SRL;
          3'd6: op = RV_OR;
          default: op = RV_AND;
        endcase
        inst.uop[0] = rv_uop(CL_ALU, op, rd, rs1, -1, imm_i, flags);
      end
      7'h33, 7'h3b: begin
        flags[CTRL_RV_WORD] = insn[3];
        if (funct7 == 7'h01) begin
          if (funct3[2])
            inst.uop[0] = rv_uop(CL_DIV, {2'b00, funct3[1:0]}, rd, rs1, rs2, '0, flags);
          else inst.uop[0] = rv_uop(CL_MUL, {2'b00, funct3[1:0]}, rd, rs1, rs2, '0, flags);
        end else begin
          case (funct3)
            3'd0: op = insn[30] ? RV_SUB : RV_ADD;
            3'd1: op = RV_SLL;
            3'd2: op = RV_SLT;
            3'd3: op = RV_SLTU;
            3'd4: op = RV_XOR;
            3'd5: op = insn[30] ? RV_SRA : RV_SRL;
            3'd6: op = RV_OR;
            default: op = RV_AND;
          endcase
          inst.uop[0] = rv_uop(CL_ALU, op, rd, rs1, rs2, '0, flags);
        end
      end
      7'h0f: begin
        inst.uop[0] = wb_prog_gen::mk(CL_FENCE, OP_FENCE, -1, -1, -1, '0);
        inst.uop[0].nonretry = 1'b1;
      end
      default: begin
        // ecall ends the program, anything else outside RV64IM traps as illegal
        if (insn == 32'h0000_0073) inst.n = 0;
        else begin
          inst.uop[0] = wb_prog_gen::mk(CL_NOP, 4'd0, -1, -1, -1, imm_i);
          inst.uop[0].exc = 1'b1;
          inst.uop[0].cause = CAUSE_ILLEGAL;
        end
      end
    endcase
    return inst;
  endfunction

  // one program, its memory image and its spike commit log
  class wb_rv_prog;
    string name;
    logic [XLEN-1:0] text_start;
    logic [XLEN-1:0] text_end;
    logic [XLEN-1:0] image[logic [XLEN-1:0]];
    rv_commit_t expect_q[$];
    string error;

    function bit load(string dir, string prog);
      int fd;
      logic [XLEN-1:0] addr;
      logic [XLEN-1:0] data;
      int rd;
      logic [XLEN-1:0] pc;
      name = prog;
      fd = $fopen({dir, "/", prog, ".img"}, "r");
      if (fd == 0) begin
        error = $sformatf("cannot open %s/%s.img", dir, prog);
        return 1'b0;
      end
      if ($fscanf(fd, "%h %h", text_start, text_end) != 2) begin
        error = $sformatf("%s.img has no text range", prog);
        $fclose(fd);
        return 1'b0;
      end
      while ($fscanf(fd, "%h %h", addr, data) == 2) image[addr] = data;
      $fclose(fd);

      fd = $fopen({dir, "/", prog, ".trace"}, "r");
      if (fd == 0) begin
        error = $sformatf("cannot open %s/%s.trace", dir, prog);
        return 1'b0;
      end
      while ($fscanf(fd, "%h %h %h", pc, rd, data) == 3)
        expect_q.push_back('{pc: vaddr_t'(pc), rd: rd, value: data});
      $fclose(fd);
      if (expect_q.size() == 0) begin
        error = $sformatf("%s.trace is empty", prog);
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function logic [31:0] word(logic [XLEN-1:0] addr);
      logic [XLEN-1:0] d;
      d = image.exists(addr & ~64'h7) ? image[addr&~64'h7] : '0;
      return addr[2] ? d[63:32] : d[31:0];
    endfunction

    // decode the text into a micro-op program that starts at the text
    function void fill(wb_program p);
      p.base = vaddr_t'(text_start);
      p.insts.delete();
      for (logic [XLEN-1:0] a = text_start; a < text_end; a += 4) p.insts.push_back(rv_decode(word(a)));
    endfunction
  endclass

  // engine retire trace of one thread against the spike log, by instruction
  class wb_rv_check;
    wb_rv_prog prog;
    int tid;
    int next;
    int dst_count;
    logic [XLEN-1:0] dst_value;
    int dst_arch;
    longint matched;
    longint mismatched;

    function new(int tid, wb_rv_prog prog);
      this.tid = tid;
      this.prog = prog;
      reset();
    endfunction

    function void reset();
      next = 0;
      dst_count = 0;
      dst_arch = 0;
      dst_value = '0;
      matched = 0;
      mismatched = 0;
    endfunction

    // returns a message on a mismatch, got is the value read through the committed tag
    function string retire(rt_lane_t lane, logic [XLEN-1:0] got);
      rv_commit_t e;
      string msg;
      if (lane.dst_valid && !lane.dst_fp && lane.dst_arch != '0) begin
        dst_count++;
        dst_arch = int'(lane.dst_arch);
        dst_value = got;
      end
      if (!lane.inst_end) return "";
      msg = "";
      if (next >= prog.expect_q.size())
        msg = $sformatf("thread %0d retired pc %h after the last instruction of the spike log", tid,
                        lane.pc);
      else begin
        e = prog.expect_q[next];
        if (lane.pc != e.pc)
          msg = $sformatf("thread %0d instruction %0d retired pc %h, spike pc %h", tid, next,
                          lane.pc, e.pc);
        else if (dst_count > 1)
          msg = $sformatf("thread %0d pc %h wrote %0d integer registers", tid, lane.pc, dst_count);
        else if (dst_count == 0 && e.rd != 0)
          msg = $sformatf("thread %0d pc %h wrote no register, spike wrote x%0d = %h", tid, lane.pc,
                          e.rd, e.value);
        else if (dst_count == 1 && e.rd == 0)
          msg = $sformatf("thread %0d pc %h wrote x%0d = %h, spike wrote no register", tid,
                          lane.pc, dst_arch, dst_value);
        else if (dst_count == 1 && (dst_arch != e.rd || dst_value !== e.value))
          msg = $sformatf("thread %0d pc %h wrote x%0d = %h, spike wrote x%0d = %h", tid, lane.pc,
                          dst_arch, dst_value, e.rd, e.value);
      end
      next++;
      dst_count = 0;
      if (msg == "") matched++;
      else mismatched++;
      return msg;
    endfunction
  endclass

  // per-thread checkers, set by the test
  wb_rv_check rv_check[NUM_THREADS];
  bit rv_on;

endpackage
