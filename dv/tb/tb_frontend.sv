`timescale 1ns / 10ps

module tb_frontend
  import wb_pkg::*;
  import wb_tb_pkg::*;
#(
  parameter int TID = 0
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  output logic     [RENAME_W-1:0]       o_valid,
  output dec_uop_t [RENAME_W-1:0]       o_uop,
  input  logic     [RENAME_W-1:0]       i_ready,
  input  kill_t                         i_kill,
  input  logic                          i_redirect_valid,
  input  vaddr_t                        i_redirect_pc
);

  dec_uop_t queue[$];
  vaddr_t fetch_pc;
  logic stalled;
  logic halted;
  logic fresh;

  // fetch along the predicted path until the queue holds two groups
  task automatic refill();
    tb_inst_t inst;
    logic pred;
    while (queue.size() < 2 * RENAME_W && !stalled && !halted) begin
      inst = env.prog[TID].fetch(fetch_pc);
      if (inst.n == 0) begin
        halted = 1'b1;
        break;
      end
      pred = 1'b0;
      for (int k = 0; k < inst.n; k++) begin
        if (inst.uop[k].cls == CL_BR) begin
          case (inst.hint)
            HINT_TAKEN: pred = 1'b1;
            HINT_NOT_TAKEN: pred = 1'b0;
            default:
            pred = (inst.uop[k].ctrl[3:0] == OP_JAL) ? 1'b1 :
                ($urandom_range(0, 99) < env.fe_taken_pct);
          endcase
          inst.uop[k].ctrl[CTRL_PRED] = pred;
        end
        queue.push_back(inst.uop[k]);
      end
      fetch_pc = pred ? fetch_pc + sext_imm(inst.uop[0].imm)
          : fetch_pc + 39'd4;
    end
  endtask

  task automatic restart(vaddr_t pc);
    queue.delete();
    fetch_pc = pc;
    stalled = 1'b0;
    halted = 1'b0;
    fresh = 1'b1;
  endtask

  function automatic logic is_prefix(logic [RENAME_W-1:0] v);
    return ((v + 1'b1) & v) == '0;
  endfunction

  always @(posedge i_clk) begin
    int taken;
    int branches;
    int nonretry;
    int lanes;
    logic [RENAME_W-1:0] take;
    dec_uop_t junk;
    if (!i_rst_n) begin
      restart(env.prog[TID].base);
    end else begin
      take = o_valid & i_ready;
      if (!is_prefix(i_ready))
        env.fail($sformatf("thread %0d o_dec_ready %b is not a prefix", TID, i_ready));
      if (!is_prefix(take))
        env.fail($sformatf("thread %0d taken lanes %b are not a prefix", TID, take));
      taken = $countones(take);
      if (env.verbose && taken > 0)
        env.note($sformatf("fe t%0d took %0d lanes from pc %h", TID, taken, o_uop[0].pc));

      // rename group rules on the taken lanes
      if (taken > 0) begin
        branches = 0;
        nonretry = 0;
        for (int l = 0; l < taken; l++) begin
          branches += (o_uop[l].cls == CL_BR);
          nonretry += o_uop[l].nonretry;
        end
        env.check(branches <= 1, $sformatf("thread %0d group of %0d holds %0d branches", TID,
                                           taken, branches));
        env.check(nonretry == 0 || taken == 1,
                  $sformatf("thread %0d nonretry micro-op renamed in a group of %0d", TID, taken));
        env.check(o_uop[taken-1].inst_end,
                  $sformatf("thread %0d group of %0d splits the instruction at pc %h", TID, taken,
                            o_uop[taken-1].pc));
        env.fe_taken_lanes[TID] += taken;
      end

      if (i_kill.valid) begin
        env.check(taken == 0, $sformatf("thread %0d decode lanes taken in its kill cycle", TID));
        if (i_kill.refetch) restart(i_kill.pc);
        else begin
          queue.delete();
          stalled = 1'b1;
        end
      end else begin
        for (int l = 0; l < taken; l++) void'(queue.pop_front());
        if (taken > 0) fresh = 1'b0;
      end
      if (i_redirect_valid) restart(i_redirect_pc);
    end

    refill();

    // present the next lanes, with a random bubble unless just redirected
    lanes = (queue.size() < RENAME_W) ? queue.size() : RENAME_W;
    if (!env.fe_enable[TID]) lanes = 0;
    else if (!fresh && lanes > 0 && $urandom_range(0, 99) < env.fe_bubble_pct[TID])
      lanes = $urandom_range(0, lanes - 1);
    for (int l = 0; l < RENAME_W; l++) begin
      if (l < lanes) begin
        o_valid[l] <= 1'b1;
        o_uop[l] <= queue[l];
      end else begin
        junk = dec_uop_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
        o_valid[l] <= 1'b0;
        o_uop[l] <= junk;
      end
    end
  end

endmodule
