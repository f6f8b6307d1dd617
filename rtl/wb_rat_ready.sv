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

    // D1 source reads
    input  ptag_t   [NUM_RD-1:0] i_rd_tag,
    output logic    [NUM_RD-1:0] o_rd_ready,
    output poison_t [NUM_RD-1:0] o_rd_poison
);

  localparam int TABLE_REGS = 1 << PREG_W;

  logic    [NUM_DOMAINS-1:0][TABLE_REGS-1:0] ready_view;
  poison_t [NUM_DOMAINS-1:0][TABLE_REGS-1:0] poison_view;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    localparam int REGS = (d == DOM_INT) ? INT_PREGS : FP_PREGS;

    logic [REGS-1:0] ready_r;
    logic [REGS-1:0] ready_nxt;
    poison_t [REGS-1:0] poison_cur;
    poison_t [REGS-1:0] poison_nxt;

    for (genvar p = 0; p < REGS; p++) begin : g_reg
      localparam ptag_t TAG = {1'(d), preg_t'(p)};

      logic    alloc_hit;
      logic    wake_hit;
      poison_t wake_poison;

      // decode allocations and wakeups
      always_comb begin
        alloc_hit   = 1'b0;
        wake_hit    = 1'b0;
        wake_poison = '0;
        for (int l = 0; l < RENAME_W; l++) begin
          if (i_alloc[l] && (i_alloc_tag[l] == TAG)) begin
            alloc_hit = 1'b1;
          end
        end
        for (int k = 0; k < NUM_WAKE; k++) begin
          if (i_wake[k].valid && (i_wake[k].tag == TAG)) begin
            wake_hit    = 1'b1;
            wake_poison = wake_poison | i_wake[k].poison;
          end
        end
      end

      // a new allocation wins over a stale wakeup of the same register
      always_comb begin
        if (alloc_hit) begin
          ready_nxt[p]  = 1'b0;
          poison_nxt[p] = '0;
        end else if (wake_hit) begin
          ready_nxt[p]  = ~|(wake_poison & i_poison_kill);
          poison_nxt[p] = wake_poison & ~i_poison_clear;
        end else begin
          ready_nxt[p]  = ready_r[p] & ~|(poison_cur[p] & i_poison_kill);
          poison_nxt[p] = poison_cur[p] & ~i_poison_clear;
        end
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

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          poison_r <= '0;
        end else begin
          poison_r <= poison_nxt;
        end
      end

      assign poison_cur = poison_r;
    end else begin : g_no_poison
      // without load-hit speculation no wakeup carries poison
      assign poison_cur = '0;

      // verilator lint_off UNUSEDSIGNAL
      logic unused_poison;
      // verilator lint_on UNUSEDSIGNAL
      assign unused_poison = ^poison_nxt;
    end

    assign ready_view[d]  = TABLE_REGS'(ready_r);
    assign poison_view[d] = (TABLE_REGS * POISON_W)'(poison_cur);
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
      table_ready  = ready_view[domain][i_rd_tag[r][PREG_W-1:0]];
      table_poison = poison_view[domain][i_rd_tag[r][PREG_W-1:0]];

      woken        = 1'b0;
      woken_poison = '0;
      for (int k = 0; k < NUM_WAKE; k++) begin
        if (i_wake[k].valid && (i_wake[k].tag == i_rd_tag[r])) begin
          woken        = 1'b1;
          woken_poison = woken_poison | i_wake[k].poison;
        end
      end
      if (!LOAD_SPEC_EN) begin
        woken_poison = '0;
      end

      if (woken) begin
        o_rd_ready[r]  = ~|(woken_poison & i_poison_kill);
        o_rd_poison[r] = woken_poison & ~i_poison_clear;
      end else begin
        o_rd_ready[r]  = table_ready & ~|(table_poison & i_poison_kill);
        o_rd_poison[r] = table_poison & ~i_poison_clear;
      end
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
`endif

endmodule
