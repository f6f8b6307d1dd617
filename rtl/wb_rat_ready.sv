module wb_rat_ready
  import wb_pkg::*;
#(
    parameter int NUM_RD = RENAME_W * NUM_SRC
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation in D1 clears the bit
    input logic  [RENAME_W-1:0] i_alloc,
    input ptag_t [RENAME_W-1:0] i_alloc_tag,

    // wakeups and poison broadcasts
    input wake_t   [NUM_WAKE-1:0] i_wake,
    input poison_t                i_poison_kill,
    input poison_t                i_poison_clear,

    // D1 source reads, read r holds source r mod NUM_SRC of its lane
    input  ptag_t   [NUM_RD-1:0] i_rd_tag,
    output logic    [NUM_RD-1:0] o_rd_ready,
    output poison_t [NUM_RD-1:0] o_rd_poison
);

  localparam int TABLE_REGS = 1 << PREG_W;

  logic    [NUM_DOMAINS-1:0][NUM_RD-1:0] dom_ready;
  poison_t [NUM_DOMAINS-1:0][NUM_RD-1:0] dom_poison;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    localparam int REGS = (d == DOM_INT) ? INT_PREGS : FP_PREGS;
    localparam logic [NUM_WAKE-1:0] SLOTS = (d == DOM_INT) ? WAKE_INT_EN : WAKE_FP_EN;

    logic    [  NUM_WAKE-1:0][REGS-1:0] wake_dec;
    logic    [      REGS-1:0]           wake_set;
    logic    [      REGS-1:0]           alloc_clr;
    logic    [      REGS-1:0]           ready_r;
    logic    [      REGS-1:0]           ready_nxt;
    logic    [      REGS-1:0]           poison_hit;
    poison_t [      REGS-1:0]           poison_cur;
    logic    [TABLE_REGS-1:0]           ready_view;
    poison_t [TABLE_REGS-1:0]           poison_view;

    // one decoder per wakeup slot and per allocation lane
    always_comb begin
      wake_set = '0;
      for (int k = 0; k < NUM_WAKE; k++) begin
        wake_dec[k] = '0;
        if (SLOTS[k] && i_wake[k].valid && (i_wake[k].tag[PREG_W] == 1'(d))) begin
          wake_dec[k] = REGS'(1) << i_wake[k].tag[PREG_W-1:0];
        end
        wake_set |= wake_dec[k];
      end

      alloc_clr = '0;
      for (int l = 0; l < RENAME_W; l++) begin
        if (i_alloc[l] && (i_alloc_tag[l][PREG_W] == 1'(d))) begin
          alloc_clr |= REGS'(1) << i_alloc_tag[l][PREG_W-1:0];
        end
      end
    end

    // a new allocation wins over a stale wakeup of the same register
    always_comb begin
      for (int p = 0; p < REGS; p++) begin
        ready_nxt[p] = !alloc_clr[p] && !poison_hit[p] && (wake_set[p] || ready_r[p]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ready_r <= '1;
      end else begin
        ready_r <= ready_nxt;
      end
    end

    if (LOAD_SPEC_EN) begin : g_poison
      poison_t [REGS-1:0] poison_r;
      poison_t [REGS-1:0] poison_in;
      poison_t [REGS-1:0] poison_nxt;

      // a wakeup replaces the held vector, only slots that can carry poison are merged
      always_comb begin
        for (int p = 0; p < REGS; p++) begin
          poison_in[p] = '0;
          for (int k = 0; k < NUM_WAKE; k++) begin
            if (WAKE_POISON_EN[k] && wake_dec[k][p]) begin
              poison_in[p] |= i_wake[k].poison;
            end
          end
          if (!wake_set[p]) begin
            poison_in[p] = poison_r[p];
          end
          poison_hit[p] = |(poison_in[p] & i_poison_kill);
          poison_nxt[p] = (alloc_clr[p] || poison_hit[p]) ? '0 : poison_in[p] & ~i_poison_clear;
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          poison_r <= '0;
        end else begin
          poison_r <= poison_nxt;
        end
      end

      assign poison_cur = poison_r;
    end else begin : g_no_poison
      assign poison_hit = '0;
      assign poison_cur = '0;
    end

    assign ready_view  = TABLE_REGS'(ready_r);
    assign poison_view = (TABLE_REGS * POISON_W)'(poison_cur);

    // read ports only for the source positions that can hold a tag of this domain
    for (genvar r = 0; r < NUM_RD; r++) begin : g_rd
      localparam bit RD_EN = (d != DOM_INT) || ((r % NUM_SRC) < INT_SRC_MAX);

      if (RD_EN) begin : g_port
        assign dom_ready[d][r]  = ready_view[i_rd_tag[r][PREG_W-1:0]];
        assign dom_poison[d][r] = poison_view[i_rd_tag[r][PREG_W-1:0]];
      end else begin : g_none
        assign dom_ready[d][r]  = 1'b1;
        assign dom_poison[d][r] = '0;
      end
    end
  end

  // table read with same-cycle wakeup bypass
  always_comb begin
    for (int r = 0; r < NUM_RD; r++) begin
      logic    domain;
      logic    woken;
      poison_t woken_poison;
      logic    table_ready;
      poison_t table_poison;

      domain       = FP_EN && i_rd_tag[r][PREG_W];
      table_ready  = dom_ready[domain][r];
      table_poison = dom_poison[domain][r];

      woken        = 1'b0;
      woken_poison = '0;
      for (int k = 0; k < NUM_WAKE; k++) begin
        if (i_wake[k].valid && (i_wake[k].tag == i_rd_tag[r])) begin
          woken = 1'b1;
          if (WAKE_POISON_EN[k]) begin
            woken_poison |= i_wake[k].poison;
          end
        end
      end

      if (!woken) begin
        woken_poison = table_poison;
      end
      if (!LOAD_SPEC_EN) begin
        woken_poison = '0;
      end

      o_rd_ready[r]  = (woken || table_ready) && !(|(woken_poison & i_poison_kill));
      o_rd_poison[r] = (|(woken_poison & i_poison_kill)) ? '0 : woken_poison & ~i_poison_clear;
    end
  end

`ifndef SYNTHESIS
  for (genvar l = 0; l < RENAME_W; l++) begin : g_assert_alloc
    for (genvar m = l + 1; m < RENAME_W; m++) begin : g_assert_pair
      a_alloc_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_alloc[l] && i_alloc[m] |-> (i_alloc_tag[l] != i_alloc_tag[m]));
    end
  end

  for (genvar k = 0; k < NUM_WAKE; k++) begin : g_assert_wake
    // a divide without a destination still reports, with a tag that means nothing
    if (k != W_DIV) begin : g_domain
      a_wake_domain :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_wake[k].valid |-> (i_wake[k].tag[PREG_W] ? WAKE_FP_EN[k] : WAKE_INT_EN[k]))
      else $error("wakeup slot %0d names a register of a domain it never writes", k);
    end

    if (!WAKE_POISON_EN[k]) begin : g_clean
      a_wake_clean :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_wake[k].valid |-> (i_wake[k].poison == '0))
      else $error("wakeup slot %0d carries poison", k);
    end
  end
`endif

endmodule
