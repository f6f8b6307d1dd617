module wb_freelist_shadow
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // retire lanes of this domain
    input logic        [RETIRE_W-1:0] i_push,
    input retire_map_t [RETIRE_W-1:0] i_retire,

    // hardening
    input  seq_t  [NUM_THREADS-1:0] i_harden_seq,
    output logic  [     SHADOW_W:0] o_room,
    output logic  [   RETIRE_W-1:0] o_free,
    output preg_t [   RETIRE_W-1:0] o_free_tag,

    output logic                o_perr,
    output logic [SHADOW_W-1:0] o_perr_index
);

  localparam int POP_W = RETIRE_W;

  // the hole bit is set by a rollback copy, a hole pops without freeing
  typedef struct packed {
    logic  hole;
    tid_t  tid;
    seq_t  seq;
    areg_t arch;
    preg_t prev_tag;
    preg_t new_tag;
  } shadow_entry_t;

  typedef logic [SHADOW_W-1:0] sptr_t;
  typedef logic [SHADOW_W:0] scount_t;

  function automatic sptr_t ptr_add(sptr_t ptr, scount_t offset);
    logic [SHADOW_W+1:0] sum;
    sum = (SHADOW_W + 2)'(ptr) + (SHADOW_W + 2)'(offset);
    if (sum >= (SHADOW_W + 2)'(SHADOW_DEPTH)) begin
      sum = sum - (SHADOW_W + 2)'(SHADOW_DEPTH);
    end
    return sptr_t'(sum);
  endfunction

  shadow_entry_t [SHADOW_DEPTH-1:0] entry_r;
  shadow_entry_t [SHADOW_DEPTH-1:0] entry_nxt;
  logic          [SHADOW_DEPTH-1:0] entry_par_r;
  logic          [SHADOW_DEPTH-1:0] entry_par_nxt;
  sptr_t                            head_r;
  sptr_t                            head_nxt;
  scount_t                          count_r;
  scount_t                          count_nxt;

  shadow_entry_t [    RETIRE_W-1:0] push_entry;
  logic          [    RETIRE_W-1:0] push_par;
  sptr_t         [    RETIRE_W-1:0] push_ptr;
  scount_t                          push_count;
  shadow_entry_t [       POP_W-1:0] pop_entry;
  logic          [       POP_W-1:0] pop_ok;
  logic          [       POP_W-1:0] pop;
  logic                             pop_run;
  scount_t                          pop_count;
  sptr_t                            tail;
  logic          [SHADOW_DEPTH-1:0] entry_live;
  logic          [SHADOW_DEPTH-1:0] entry_err;

  // pop from the head while the entry has hardened
  for (genvar j = 0; j < POP_W; j++) begin : g_pop
    tid_t harden_tid;
    logic hardened;

    assign pop_entry[j] = entry_r[ptr_add(head_r, scount_t'(j))];
    assign harden_tid = (NUM_THREADS > 1) ? pop_entry[j].tid : '0;
    assign hardened = !seq_older(i_harden_seq[harden_tid], pop_entry[j].seq);
    assign pop_ok[j] = (scount_t'(j) < count_r) && (pop_entry[j].hole || hardened);
    assign o_free[j] = pop[j] && !pop_entry[j].hole;
    assign o_free_tag[j] = pop_entry[j].prev_tag;
  end

  always_comb begin
    pop_run   = 1'b1;
    pop_count = '0;
    for (int j = 0; j < POP_W; j++) begin
      pop_run   = pop_run && pop_ok[j];
      pop[j]    = pop_run;
      pop_count = pop_count + scount_t'(pop_run);
    end
  end

  assign o_room = scount_t'(SHADOW_DEPTH) - count_r + pop_count;

  // push in lane order behind the live entries
  assign tail   = ptr_add(head_r, count_r);

  always_comb begin
    push_count = '0;
    for (int l = 0; l < RETIRE_W; l++) begin
      push_ptr[l] = ptr_add(tail, push_count);
      push_count  = push_count + scount_t'(i_push[l]);
    end
  end

  for (genvar l = 0; l < RETIRE_W; l++) begin : g_push
    assign push_entry[l] = '{
            hole: 1'b0,
            tid: i_retire[l].tid,
            seq: i_retire[l].seq,
            arch: i_retire[l].arch,
            prev_tag: i_retire[l].prev_tag[PREG_W-1:0],
            new_tag: i_retire[l].new_tag[PREG_W-1:0]
        };

    wb_parity #(
        .WIDTH($bits(shadow_entry_t))
    ) u_push_par (
        .i_data  (push_entry[l]),
        .o_parity(push_par[l])
    );
  end

  always_comb begin
    entry_nxt     = entry_r;
    entry_par_nxt = entry_par_r;
    for (int l = 0; l < RETIRE_W; l++) begin
      if (i_push[l]) begin
        entry_nxt[push_ptr[l]]     = push_entry[l];
        entry_par_nxt[push_ptr[l]] = push_par[l];
      end
    end
  end

  assign head_nxt  = ptr_add(head_r, pop_count);
  assign count_nxt = count_r - pop_count + push_count;

  // parity of live entries
  for (genvar e = 0; e < SHADOW_DEPTH; e++) begin : g_entry
    sptr_t offset;

    assign offset = (sptr_t'(e) >= head_r) ? sptr_t'(e) - head_r :
        sptr_t'(e + SHADOW_DEPTH - int'(head_r));
    assign entry_live[e] = scount_t'(offset) < count_r;

    wb_parity_chk #(
        .WIDTH($bits(shadow_entry_t))
    ) u_entry_chk (
        .i_data  (entry_r[e]),
        .i_parity(entry_par_r[e]),
        .o_err   (entry_err[e])
    );
  end

  always_comb begin
    o_perr       = 1'b0;
    o_perr_index = '0;
    for (int e = SHADOW_DEPTH - 1; e >= 0; e--) begin
      if (entry_live[e] && entry_err[e]) begin
        o_perr       = 1'b1;
        o_perr_index = sptr_t'(e);
      end
    end
  end

  // entries are data and need no reset
  always_ff @(posedge i_clk) begin
    entry_r     <= entry_nxt;
    entry_par_r <= entry_par_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      count_r <= count_nxt;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_count <= o_room);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= scount_t'(SHADOW_DEPTH));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_count <= count_r);
`endif

endmodule
