module wb_freelist_pool
  import wb_pkg::*;
#(
    parameter int PREGS = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation, lanes of this domain only
    input  logic  [RENAME_W-1:0] i_alloc,
    output preg_t [RENAME_W-1:0] o_tag,
    output logic  [         2:0] o_avail,

    // registers returned this cycle
    input logic [PREGS-1:0] i_free,
    input logic [PREGS-1:0] i_release,

    output logic       o_perr,
    output logic [5:0] o_perr_index,
    output logic       o_perr_queue,
    output logic       o_ptr_err
);

  localparam int NUM_BANKS = 4;
  localparam int BANK_BITS = PREGS / NUM_BANKS;
  localparam int BANK_IDX_W = $clog2(BANK_BITS);
  localparam int LEAVES = 1 << BANK_IDX_W;
  localparam int QUEUE_DEPTH = FREE_QUEUE_DEPTH;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = QUEUE_W + 1;
  localparam int FREE_BASE = ARCH_REGS * NUM_THREADS;

  typedef logic [QUEUE_W-1:0] qptr_t;
  typedef logic [COUNT_W-1:0] qcount_t;

  // reset contents, the queue holds the first free registers
  function automatic logic [PREGS-1:0] free_reset();
    logic [PREGS-1:0] vec;
    for (int i = 0; i < PREGS; i++) begin
      vec[i] = (i >= FREE_BASE + QUEUE_DEPTH);
    end
    return vec;
  endfunction

  function automatic logic [NUM_BANKS-1:0] bank_parity(logic [PREGS-1:0] vec);
    logic [NUM_BANKS-1:0] par;
    par = '0;
    for (int j = 0; j < BANK_BITS; j++) begin
      par ^= vec[j*NUM_BANKS+:NUM_BANKS];
    end
    return par;
  endfunction

  localparam logic [PREGS-1:0] FREE_RESET = free_reset();
  localparam logic [NUM_BANKS-1:0] FREE_PAR_RESET = bank_parity(FREE_RESET);

  logic    [      PREGS-1:0]      free_r;
  logic    [      PREGS-1:0]      free_nxt;
  logic    [  NUM_BANKS-1:0]      free_par_r;
  logic    [  NUM_BANKS-1:0]      free_par_nxt;
  preg_t   [QUEUE_DEPTH-1:0]      queue_r;
  preg_t   [QUEUE_DEPTH-1:0]      queue_nxt;
  logic    [QUEUE_DEPTH-1:0]      queue_par_r;
  logic    [QUEUE_DEPTH-1:0]      queue_par_nxt;
  qptr_t                          head_r;
  qptr_t                          head_nxt;
  logic                           head_par_r;
  qcount_t                        count_r;
  qcount_t                        count_nxt;
  logic                           count_par_r;
  logic                           head_err;
  logic                           count_err;

  logic    [      PREGS-1:0]      source;
  logic    [      PREGS-1:0]      picked;
  logic    [      PREGS-1:0]      first;
  logic    [  NUM_BANKS-1:0]      cand_valid;
  preg_t   [  NUM_BANKS-1:0]      cand_tag;
  logic    [  NUM_BANKS-1:0]      cand_par;
  logic    [  NUM_BANKS-1:0][2:0] cand_rank;
  logic    [  NUM_BANKS-1:0]      accept;
  qcount_t                        room;
  qcount_t                        push_count;
  qcount_t                        alloc_count;
  qcount_t                        alloc_taken;
  qcount_t                        next_count;
  logic    [   RENAME_W-1:0][2:0] lane_rank;
  logic    [  NUM_BANKS-1:0]      free_par_now;
  logic    [  NUM_BANKS-1:0]      bank_err;
  logic    [QUEUE_DEPTH-1:0]      entry_err;

  // lane offsets into the queue
  always_comb begin
    alloc_count = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      lane_rank[l] = alloc_count[2:0];
      alloc_count  = alloc_count + qcount_t'(i_alloc[l]);
    end
  end

  for (genvar l = 0; l < RENAME_W; l++) begin : g_tag
    assign o_tag[l] = queue_r[head_r+qptr_t'(lane_rank[l])];
  end

  // one find-first-set per bank, banks interleaved by index
  assign source = free_r | i_release;

  // a priority tree per bank gives the lowest set index, which is decoded back
  // into the bit it picks; cheaper than a prefix or across the whole vector
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [BANK_IDX_W-1:0] first_idx;

    // heap order over a power-of-two leaf count, node n joins nodes 2n-LEAVES
    // and the next, so the lower index always wins
    always_comb begin
      logic [2*LEAVES-1:0]                 node_valid;
      logic [2*LEAVES-1:0][BANK_IDX_W-1:0] node_idx;
      node_valid = '0;
      node_idx   = '0;
      for (int j = 0; j < BANK_BITS; j++) begin
        node_valid[j] = source[j*NUM_BANKS+b];
        node_idx[j]   = BANK_IDX_W'(j);
      end
      for (int n = LEAVES; n < 2 * LEAVES - 1; n++) begin
        node_valid[n] = node_valid[2*(n-LEAVES)] || node_valid[2*(n-LEAVES)+1];
        node_idx[n] = node_valid[2*(n-LEAVES)] ? node_idx[2*(n-LEAVES)] : node_idx[2*(n-LEAVES)+1];
      end
      cand_valid[b] = node_valid[2*LEAVES-2];
      first_idx     = node_idx[2*LEAVES-2];
    end

    for (genvar j = 0; j < BANK_BITS; j++) begin : g_pick
      assign first[j*NUM_BANKS+b] = cand_valid[b] && (first_idx == BANK_IDX_W'(j));
    end

    assign cand_tag[b] = preg_t'({first_idx, 2'(b)});

    wb_parity #(
        .WIDTH(PREG_W)
    ) u_cand_par (
        .i_data  (cand_tag[b]),
        .o_parity(cand_par[b])
    );
  end

  // refill up to the room left before this cycle's pops
  assign room = qcount_t'(QUEUE_DEPTH) - count_r;

  always_comb begin
    push_count = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      cand_rank[b] = push_count[2:0];
      accept[b]    = cand_valid[b] && (push_count < room) && !o_ptr_err;
      push_count   = push_count + qcount_t'(accept[b]);
    end
  end

  assign picked   = first & {BANK_BITS{accept}};

  assign free_nxt = (source & ~picked) | i_free;

  // queue write behind the live entries
  always_comb begin
    queue_nxt     = queue_r;
    queue_par_nxt = queue_par_r;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (accept[b]) begin
        queue_nxt[head_r+qptr_t'(count_r)+qptr_t'(cand_rank[b])]     = cand_tag[b];
        queue_par_nxt[head_r+qptr_t'(count_r)+qptr_t'(cand_rank[b])] = cand_par[b];
      end
    end
  end

  // pointer parity, checked in every cycle. an update carries a mismatch
  // over, so a flipped pointer stays reported until reset
  assign head_err = head_par_r ^ (^head_r);
  assign count_err = count_par_r ^ (^count_r);
  assign o_ptr_err = head_err || count_err;

  // with a bad pointer nothing more is taken in or handed out, and the tags
  // of this cycle's group are not recorded as allocated
  assign alloc_taken = o_ptr_err ? '0 : alloc_count;
  assign head_nxt = head_r + qptr_t'(alloc_taken);
  assign next_count = count_r - alloc_taken + push_count;
  assign count_nxt = next_count;
  assign o_avail      = o_ptr_err ? '0 :
      (next_count > qcount_t'(RENAME_W)) ? 3'(RENAME_W) : next_count[2:0];

  // bank parity follows the bits that change, through the tree that also checks the banks
  assign free_par_now = bank_parity(free_r);
  assign free_par_nxt = free_par_r ^ free_par_now ^ bank_parity(free_nxt);

  // banks are checked when the refill reads them, and queue entries when
  // they are among the next ones handed out
  assign bank_err = (count_r != qcount_t'(QUEUE_DEPTH)) ? free_par_now ^ free_par_r : '0;

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry_chk
    logic offered;
    logic par_err;

    assign offered = (qcount_t'(qptr_t'(e - int'(head_r))) < count_r) &&
        (qptr_t'(e - int'(head_r)) < qptr_t'(RENAME_W));

    wb_parity_chk #(
        .WIDTH(PREG_W)
    ) u_entry_chk (
        .i_data  (queue_r[e]),
        .i_parity(queue_par_r[e]),
        .o_err   (par_err)
    );

    assign entry_err[e] = offered && par_err;
  end

  // first failing word, free vector banks ahead of queue entries ahead of
  // the pointers, which are named past the queue entries
  always_comb begin
    o_perr       = o_ptr_err;
    o_perr_index = !o_ptr_err ? '0 : head_err ? 6'h20 : 6'h21;
    o_perr_queue = o_ptr_err;
    for (int e = QUEUE_DEPTH - 1; e >= 0; e--) begin
      if (entry_err[e]) begin
        o_perr       = 1'b1;
        o_perr_index = 6'(e);
        o_perr_queue = 1'b1;
      end
    end
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (bank_err[b]) begin
        o_perr       = 1'b1;
        o_perr_index = 6'(b);
        o_perr_queue = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r      <= FREE_RESET;
      free_par_r  <= FREE_PAR_RESET;
      head_r      <= '0;
      head_par_r  <= 1'b0;
      count_r     <= qcount_t'(QUEUE_DEPTH);
      count_par_r <= ^qcount_t'(QUEUE_DEPTH);
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        queue_r[e]     <= preg_t'(FREE_BASE + e);
        queue_par_r[e] <= ^(PREG_W'(FREE_BASE + e));
      end
    end else begin
      free_r      <= free_nxt;
      free_par_r  <= free_par_nxt;
      head_r      <= head_nxt;
      head_par_r  <= head_err ^ (^head_nxt);
      count_r     <= count_nxt;
      count_par_r <= count_err ^ (^count_nxt);
      queue_r     <= queue_nxt;
      queue_par_r <= queue_par_nxt;
    end
  end

`ifndef SYNTHESIS
  // registers held as free, for the ownership check one level up
  logic [PREGS-1:0] own_free;

  always_comb begin
    own_free = free_r;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (qcount_t'(qptr_t'(e - int'(head_r))) < count_r) begin
        own_free[queue_r[e]] = 1'b1;
      end
    end
  end

  a_alloc_within_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_count <= count_r);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= qcount_t'(QUEUE_DEPTH));

  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((i_free | i_release) & own_free) == '0);

  a_queue_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      own_free
  ) == $countones(
      free_r
  ) + int'(count_r));

  // full-width refill within four cycles without allocation
  logic       quiet;
  logic [1:0] quiet_r;

  assign quiet = (alloc_count == '0) && ($countones(free_r) + int'(count_r) >= RENAME_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !quiet) begin
      quiet_r <= '0;
    end else if (quiet_r != 2'd3) begin
      quiet_r <= quiet_r + 2'd1;
    end
  end

  a_refill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(quiet && quiet_r == 2'd3) || (o_avail == 3'(RENAME_W)));
`endif

endmodule
