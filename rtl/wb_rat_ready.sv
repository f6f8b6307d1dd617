module wb_rat_ready
  import wb_pkg::*;
#(
    parameter int NUM_RD = RENAME_W * NUM_SRC
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation in D1 clears the bit before the group reads it in D2
    input logic  [RENAME_W-1:0] i_alloc,
    input ptag_t [RENAME_W-1:0] i_alloc_tag,

    // wakeups and poison broadcasts
    input wake_t        [NUM_WAKE-1:0] i_wake,
    input poison_t                     i_poison_kill,
    input poison_t                     i_poison_clear,
    input poison_slot_t                i_poison_slot,

    // D2 source reads, read r holds source r mod NUM_SRC of its lane
    input  ptag_t   [NUM_RD-1:0] i_rd_tag,
    output logic    [NUM_RD-1:0] o_rd_ready,
    output poison_t [NUM_RD-1:0] o_rd_poison,

    // issue-time check of the integer scheduler failed, read by the assertions only
    input logic i_iss_err
);

  localparam int TABLE_REGS = 1 << PREG_W;
  localparam int AGES = LSU_RPT_LAT;
  localparam logic [NUM_WAKE-1:0] FP_SLOTS = (NUM_WAKE'(1) << W_FP0) | (NUM_WAKE'(1) << W_FP1)
                                             | (NUM_WAKE'(1) << W_FDIV);
  localparam logic [NUM_WAKE-1:0] BUILT = FP_EN ? '1 : ~FP_SLOTS;
  localparam logic [NUM_WAKE-1:0] HELD = LOAD_SPEC_EN ? (WAKE_POISON_EN & BUILT) : '0;

  // Held wakeups keep their poison by load age (port m, age a at bit m * AGES + a - 1), so that
  // each stage stores only the ages that can still be live. A load's speculative wakeup carries
  // its own bit at age 1, any other slot bits of ages 2 and 3, and a bit is reported at age AGES.
  function automatic bit is_mem(int slot);
    return (slot == W_MEM0) || (slot == W_MEM1);
  endfunction

  function automatic int first_age(int slot);
    return is_mem(slot) ? 1 : 2;
  endfunction

  function automatic int hold_cycles(int slot);
    return HELD[slot] ? AGES - first_age(slot) : 0;
  endfunction

  function automatic poison_t live_ages(int slot, int stage);
    poison_t mask;
    int      last;
    mask = '0;
    last = is_mem(slot) ? 1 : 3;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      for (int a = 1; a <= AGES; a++) begin
        if (HELD[slot] && (a >= first_age(
                slot
            ) + stage) && (a <= last + stage) && (!is_mem(
                slot
            ) || (m == slot - W_MEM0))) begin
          mask[m*AGES+a-1] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  function automatic poison_t by_age(poison_t poison, poison_slot_t slot);
    poison_t      aged;
    poison_slot_t issued;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      for (int a = 1; a <= AGES; a++) begin
        issued = slot - poison_slot_t'(a);
        aged[m*AGES+a-1] = poison[m*AGES+int'(issued)];
      end
    end
    return aged;
  endfunction

  function automatic poison_t by_slot(poison_t aged, poison_slot_t slot);
    poison_t      poison;
    poison_slot_t age_index;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      for (int k = 0; k < AGES; k++) begin
        age_index = slot - poison_slot_t'(k) - poison_slot_t'(1);
        poison[m*AGES+k] = aged[m*AGES+int'(age_index)];
      end
    end
    return poison;
  endfunction

  function automatic poison_t reported_now();
    poison_t mask;
    mask = '0;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      mask[m*AGES+AGES-1] = 1'b1;
    end
    return mask;
  endfunction

  function automatic poison_t older(poison_t aged);
    poison_t next;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      next[m*AGES] = 1'b0;
      for (int a = 2; a <= AGES; a++) begin
        next[m*AGES+a-1] = aged[m*AGES+a-2];
      end
    end
    return next;
  endfunction

  // two-level decoder, eight registers per group
  function automatic logic [TABLE_REGS-1:0] decode(logic enable, preg_t index);
    logic [TABLE_REGS/8-1:0] group;
    logic [             7:0] member;
    logic [  TABLE_REGS-1:0] one_hot;
    for (int g = 0; g < TABLE_REGS / 8; g++) begin
      group[g] = enable && (index[PREG_W-1:3] == (PREG_W - 3)'(g));
    end
    for (int m = 0; m < 8; m++) begin
      member[m] = index[2:0] == 3'(m);
    end
    for (int p = 0; p < TABLE_REGS; p++) begin
      one_hot[p] = group[p/8] && member[p%8];
    end
    return one_hot;
  endfunction

  function automatic bit same_reg(ptag_t a, ptag_t b);
    return FP_EN ? (a == b) : (a[PREG_W-1:0] == b[PREG_W-1:0]);
  endfunction

  function automatic logic [NUM_WAKE-1:0] slots_of(int domain);
    return BUILT & ((domain == DOM_INT) ? WAKE_INT_EN : WAKE_FP_EN);
  endfunction

  poison_t kill_aged;
  poison_t clear_aged;

  assign kill_aged  = by_age(i_poison_kill, i_poison_slot);
  assign clear_aged = by_age(i_poison_clear, i_poison_slot);

  // stage 0 is the bus, stage s a wakeup of s cycles ago that has not reached the table
  logic    [NUM_WAKE-1:0][AGES-1:0] stage_valid;
  ptag_t   [NUM_WAKE-1:0][AGES-1:0] stage_tag;
  poison_t [NUM_WAKE-1:0][AGES-1:0] stage_poison;
  logic    [NUM_WAKE-1:0][AGES-1:0] stage_killed;
  logic    [NUM_WAKE-1:0]           bus_killed;
  logic    [NUM_WAKE-1:0]           leave;
  ptag_t   [NUM_WAKE-1:0]           leave_tag;

  for (genvar k = 0; k < NUM_WAKE; k++) begin : g_slot
    localparam int DEPTH = hold_cycles(k);

    poison_t bus_aged;

    // A bus wakeup whose poison is killed in its own cycle is dropped here, over its whole
    // vector, because the age mask leaves out the bits reported in that cycle.
    assign bus_aged           = by_age(i_wake[k].poison, i_poison_slot);
    assign bus_killed[k]      = |(bus_aged & kill_aged);

    assign stage_valid[k][0]  = BUILT[k] && i_wake[k].valid && !bus_killed[k];
    assign stage_tag[k][0]    = i_wake[k].tag;
    assign stage_poison[k][0] = bus_aged & live_ages(k, 0);

    for (genvar s = 0; s < AGES; s++) begin : g_stage
      if (s == 0) begin : g_bus
        assign stage_killed[k][s] = 1'b0;
      end else begin : g_kill
        assign stage_killed[k][s] = |(stage_poison[k][s] & kill_aged);
      end

      if ((s > 0) && (s <= DEPTH)) begin : g_held
        logic    valid_r;
        ptag_t   tag_r;
        poison_t poison_r;
        logic    realloc;

        // A flush kills a producer without a report, and its register can be allocated again
        // while the wakeup is held. The allocation drops the wakeup, as it clears the bit.
        always_comb begin
          realloc = 1'b0;
          for (int l = 0; l < RENAME_W; l++) begin
            realloc |= i_alloc[l] && same_reg(i_alloc_tag[l], stage_tag[k][s-1]);
          end
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            valid_r <= 1'b0;
          end else begin
            valid_r <= stage_valid[k][s-1] && !stage_killed[k][s-1] && !realloc;
          end
        end

        always_ff @(posedge i_clk) begin
          tag_r    <= stage_tag[k][s-1];
          poison_r <= older(stage_poison[k][s-1] & ~clear_aged) & live_ages(k, s);
        end

        assign stage_valid[k][s]  = valid_r;
        assign stage_tag[k][s]    = tag_r;
        assign stage_poison[k][s] = poison_r;
      end else if (s > 0) begin : g_none
        assign stage_valid[k][s]  = 1'b0;
        assign stage_tag[k][s]    = '0;
        assign stage_poison[k][s] = '0;
      end
    end

    // a held wakeup reaches the table in the cycle its last poison bit is reported
    assign leave[k]     = stage_valid[k][DEPTH] && !stage_killed[k][DEPTH];
    assign leave_tag[k] = stage_tag[k][DEPTH];
  end

  logic [NUM_DOMAINS-1:0][NUM_RD-1:0] table_ready;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    localparam int REGS = (d == DOM_INT) ? INT_PREGS : FP_PREGS;
    localparam logic [NUM_WAKE-1:0] SLOTS = slots_of(d);

    logic [      REGS-1:0] set_any;
    logic [      REGS-1:0] alloc_clr;
    logic [      REGS-1:0] ready_r;
    logic [TABLE_REGS-1:0] ready_view;

    // one decoder per slot and per allocation lane
    always_comb begin
      set_any = '0;
      for (int k = 0; k < NUM_WAKE; k++) begin
        set_any |= REGS'(decode(SLOTS[k] && leave[k] && (leave_tag[k][PREG_W] == 1'(d)),
                                leave_tag[k][PREG_W-1:0]));
      end

      alloc_clr = '0;
      for (int l = 0; l < RENAME_W; l++) begin
        alloc_clr |= REGS
            '(decode(i_alloc[l] && (i_alloc_tag[l][PREG_W] == 1'(d)), i_alloc_tag[l][PREG_W-1:0]));
      end
    end

    // a new allocation wins over a stale wakeup of the same register
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ready_r <= '1;
      end else begin
        ready_r <= ~alloc_clr & (set_any | ready_r);
      end
    end

    // the read sees the registers that reach the table in its own cycle
    assign ready_view = TABLE_REGS'(ready_r | set_any);

    for (genvar r = 0; r < NUM_RD; r++) begin : g_rd
      localparam bit RD_EN = (d != DOM_INT) || ((r % NUM_SRC) < INT_SRC_MAX);

      if (RD_EN) begin : g_port
        assign table_ready[d][r] = ready_view[i_rd_tag[r][PREG_W-1:0]];
      end else begin : g_none
        assign table_ready[d][r] = 1'b0;
      end
    end
  end

  // held wakeups are matched by tag, before their last stage
  for (genvar r = 0; r < NUM_RD; r++) begin : g_rd
    localparam bit INT_RD = (r % NUM_SRC) < INT_SRC_MAX;
    localparam logic [NUM_WAKE-1:0] SLOTS = (INT_RD ? slots_of(
        DOM_INT
    ) : '0) | (FP_EN ? slots_of(
        NUM_DOMAINS - 1
    ) : '0);

    if (INT_RD || FP_EN) begin : g_read
      always_comb begin
        logic    held;
        poison_t aged;

        held = 1'b0;
        aged = '0;
        for (int k = 0; k < NUM_WAKE; k++) begin
          for (int s = 0; s < hold_cycles(k); s++) begin
            if (SLOTS[k] && stage_valid[k][s] && same_reg(stage_tag[k][s], i_rd_tag[r])) begin
              held = 1'b1;
              aged |= stage_poison[k][s];
            end
          end
        end

        o_rd_ready[r]  = (held || table_ready[FP_EN && i_rd_tag[r][PREG_W]][r])
                         && !(|(aged & kill_aged));
        o_rd_poison[r] = (|(aged & kill_aged)) ? '0 : by_slot(aged & ~clear_aged, i_poison_slot);
      end
    end else begin : g_none
      assign o_rd_ready[r]  = 1'b1;
      assign o_rd_poison[r] = '0;
    end
  end

  // FP slots and third-source reads have no reader in a build without FP
  // verilator lint_off UNUSEDSIGNAL
  logic unused_input;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_input = ^{i_wake, i_rd_tag};

`ifndef SYNTHESIS
  for (genvar l = 0; l < RENAME_W; l++) begin : g_assert_alloc
    for (genvar m = l + 1; m < RENAME_W; m++) begin : g_assert_pair
      a_alloc_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_alloc[l] && i_alloc[m] |-> (i_alloc_tag[l] != i_alloc_tag[m]));
    end

    // an allocated register holds no wakeup of its previous producer
    for (genvar k = 0; k < NUM_WAKE; k++) begin : g_slot
      for (genvar s = 1; s <= hold_cycles(k); s++) begin : g_stage
        a_alloc_drops_held :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            i_alloc[l] ##1 stage_valid[k][s] |-> !same_reg(
            $past(i_alloc_tag[l]), stage_tag[k][s]
        ))
        else $error("lane %0d allocated a register that slot %0d still holds", l, k);
      end
    end
  end

  // slots of the integer select-cycle wakeups, and the integer check failures of the last
  // cycles, bit a from a cycles ago
  localparam logic [NUM_WAKE-1:0] SEL_SLOTS = (NUM_WAKE'(1) << W_ALU0) | (NUM_WAKE'(1) << W_ALUBR)
                                              | (NUM_WAKE'(1) << W_ALU1) | (NUM_WAKE'(1) << W_ALUMD);

  // a build without load-hit speculation holds no wakeup and reads none of it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AGES-2:0] iss_err_age;
  /* verilator lint_on UNUSEDSIGNAL */

  assign iss_err_age[0] = i_iss_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_err_age[AGES-2:1] <= '0;
    end else begin
      iss_err_age[AGES-2:1] <= iss_err_age[AGES-3:0];
    end
  end

  for (genvar k = 0; k < NUM_WAKE; k++) begin : g_assert_wake
    // a divide without a destination still reports, with a tag that means nothing
    if ((k != W_DIV) && BUILT[k]) begin : g_domain
      a_wake_domain :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_wake[k].valid |-> (i_wake[k].tag[PREG_W] ? WAKE_FP_EN[k] : WAKE_INT_EN[k]))
      else $error("wakeup slot %0d names a register of a domain it never writes", k);
    end

    if (!BUILT[k]) begin : g_tied
      a_wake_tied :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wake[k].valid)
      else $error("wakeup slot %0d is not built", k);
    end

    if (!HELD[k]) begin : g_clean
      a_wake_clean :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_wake[k].valid |-> (i_wake[k].poison == '0))
      else $error("wakeup slot %0d carries poison", k);
    end else begin : g_aged
      // bits outside the stored ages must be reported in the wakeup's own cycle
      a_wake_ages :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wake[k].valid |-> ((by_age(
          i_wake[k].poison, i_poison_slot
      ) & ~live_ages(
          k, 0
      ) & ~clear_aged & ~kill_aged) == '0))
      else $error("wakeup slot %0d carries poison of an age it cannot hold", k);

      for (genvar s = 0; s <= hold_cycles(k); s++) begin : g_stage
        a_last_age_reported :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            stage_valid[k][s] && !stage_killed[k][s]
            |-> ((stage_poison[k][s] & older(
            older(older('1))
        ) & ~clear_aged) == '0))
        else $error("wakeup slot %0d holds poison past its report", k);
      end
    end

    // A register is woken again only after its poison was killed, except by an integer select
    // whose issue-time check fails in the next cycle. Its wakeup may name any register, and
    // other slots may wake that register while the bad wakeup is held.
    if ((k != W_DIV) && BUILT[k]) begin : g_rewake
      for (genvar j = 0; j < NUM_WAKE; j++) begin : g_other
        for (genvar s = 1; s <= hold_cycles(j); s++) begin : g_stage
          logic rewake;

          assign rewake = i_wake[k].valid && stage_valid[j][s] && !stage_killed[j][s] && same_reg(
              i_wake[k].tag, stage_tag[j][s]
          ) && !(SEL_SLOTS[j] && iss_err_age[s-1]);

          if (SEL_SLOTS[k]) begin : g_select
            a_rewake_after_kill :
            assert property (@(posedge i_clk) disable iff (!i_rst_n) rewake |=> i_iss_err)
            else $error("slot %0d wakes a register that slot %0d still holds", k, j);
          end else begin : g_report
            a_rewake_after_kill :
            assert property (@(posedge i_clk) disable iff (!i_rst_n) !rewake)
            else $error("slot %0d wakes a register that slot %0d still holds", k, j);
          end
        end
      end
    end
  end
`endif

endmodule
