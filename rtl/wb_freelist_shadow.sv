module wb_freelist_shadow
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // retire lanes of this domain
    input logic        [RETIRE_W-1:0] i_push,
    input logic        [RETIRE_W-1:0] i_push_cand,
    input retire_map_t [RETIRE_W-1:0] i_retire,

    // hardening
    input  seq_t  [     NUM_THREADS-1:0] i_harden_cur,
    input  seq_t  [     NUM_THREADS-1:0] i_harden_nxt,
    input  seq_t  [     NUM_THREADS-1:0] i_harden_ahead,
    input  logic  [     NUM_THREADS-1:0] i_harden_hold,
    output logic  [          SHADOW_W:0] o_room,
    output logic  [(1<<NUM_THREADS)-1:0] o_held_ok,
    output logic  [        RETIRE_W-1:0] o_free,
    output preg_t [        RETIRE_W-1:0] o_free_tag,

    // rollback
    input  logic  [NUM_THREADS-1:0] i_rb_start,
    input  seq_t  [NUM_THREADS-1:0] i_rb_seq,
    input  logic  [NUM_THREADS-1:0] i_ckstop,
    output logic  [     WALK_W-1:0] o_walk,
    output tid_t  [     WALK_W-1:0] o_walk_tid,
    output seq_t  [     WALK_W-1:0] o_walk_seq,
    output areg_t [     WALK_W-1:0] o_walk_arch,
    output preg_t [     WALK_W-1:0] o_walk_prev,
    output preg_t [     WALK_W-1:0] o_walk_new,
    output logic  [NUM_THREADS-1:0] o_held_nxt,

    output logic                o_perr,
    output logic                o_perr_walk,
    output tid_t                o_perr_tid,
    output logic [SHADOW_W-1:0] o_perr_index,
    output logic                o_ptr_err,
    output logic [         2:0] o_ptr_code
);

  localparam int DEPTH = SHADOW_DEPTH;
  localparam int POP_W = RETIRE_W;
  localparam int NUM_CASES = 1 << NUM_THREADS;
  localparam int NUM_BANKS = 4;
  localparam int BANK_W = 2;
  localparam int BANK_ROWS = DEPTH / NUM_BANKS;
  localparam int BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int AHEAD = 2 * POP_W;
  localparam int AHEAD_W = $clog2(AHEAD);

  typedef struct packed {
    tid_t  tid;
    seq_t  seq;
    areg_t arch;
    preg_t prev_tag;
    preg_t new_tag;
  } shadow_data_t;

  typedef shadow_ptr_t sptr_t;
  typedef shadow_cnt_t scount_t;
  typedef shadow_vec_t row_vec_t;
  typedef logic [BANK_ROW_W-1:0] brow_t;

  function automatic scount_t ptr_sub(sptr_t a, sptr_t b);
    return (a >= b) ? scount_t'(a - b) : scount_t'(DEPTH) - scount_t'(b - a);
  endfunction

  // rows are interleaved over four banks (bank b holds row 4*i+b), so four
  // consecutive rows are one row of each bank
  function automatic brow_t bank_row(sptr_t ptr, int bank);
    brow_t row;
    row = brow_t'(ptr >> BANK_W);
    if (bank < int'(ptr[BANK_W-1:0])) begin
      row = (row == brow_t'(BANK_ROWS - 1)) ? '0 : row + 1'b1;
    end
    return row;
  endfunction

  shadow_data_t [    DEPTH-1:0]             data_r;
  logic         [    DEPTH-1:0]             par_r;
  row_vec_t                                 live_r;
  row_vec_t                                 live_nxt;
  row_vec_t                                 hole_r;
  row_vec_t                                 hole_nxt;
  row_vec_t                                 held_r;
  sptr_t                                    head_r;
  sptr_t                                    head_nxt;
  sptr_t                                    tail_r;
  sptr_t                                    tail_nxt;
  scount_t                                  count_r;
  scount_t                                  count_nxt;
  logic                                     head_par_r;
  logic                                     tail_par_r;
  logic                                     count_par_r;
  logic                                     step_par_r;
  logic         [          4:0]             ptr_err;
  sptr_t        [NUM_CASES-1:0]             head_case;
  logic         [NUM_CASES-1:0][       3:0] par_case;
  logic         [          3:0]             par_nxt;

  row_vec_t                                 head_hot;
  row_vec_t                                 tail_hot;
  row_vec_t     [    POP_W-1:0]             pop_hot;
  row_vec_t     [ RETIRE_W-1:0]             push_hot;

  shadow_data_t [ RETIRE_W-1:0]             lane_data;
  logic         [ RETIRE_W-1:0]             lane_par;
  logic         [ RETIRE_W-1:0][BANK_W-1:0] lane_rank;
  shadow_data_t [ RETIRE_W-1:0]             push_data;
  logic         [ RETIRE_W-1:0]             push_par;
  logic         [ RETIRE_W-1:0]             push_hole;
  scount_t                                  push_count;
  row_vec_t                                 row_write;
  shadow_data_t [NUM_BANKS-1:0]             bank_data;
  logic         [NUM_BANKS-1:0]             bank_par;
  logic         [NUM_BANKS-1:0]             bank_hole;
  logic         [    DEPTH-1:0]             row_hole;

  shadow_data_t [    POP_W-1:0]             pop_data;
  logic         [    POP_W-1:0]             pop_hole;
  logic         [    POP_W-1:0]             pop_held;
  logic         [    POP_W-1:0]             hard_cur;
  logic         [    POP_W-1:0]             hard_nxt;
  logic         [NUM_CASES-1:0][ POP_W-1:0] case_pop;
  scount_t      [NUM_CASES-1:0]             case_count;
  scount_t      [NUM_CASES-1:0]             case_freed;
  scount_t      [NUM_CASES-1:0]             case_room;
  logic         [NUM_CASES-1:0]             case_fits;
  logic         [    POP_W-1:0]             pop;
  scount_t                                  pop_count;
  row_vec_t                                 pop_clear;

  logic         [    AHEAD-1:0]             ahead_ready;
  logic         [    AHEAD-1:0]             ahead_ready_r;
  logic         [  AHEAD_W-1:0]             pop_step_r;
  logic         [    POP_W-1:0]             next_ready;
  scount_t                                  freed_early;

  scount_t                                  lag;
  shadow_data_t [   WALK_W-1:0]             walk_data;
  logic         [   WALK_W-1:0]             walk_held;
  sptr_t        [   WALK_W-1:0]             walk_row;
  row_vec_t                                 walk_clear;
  scount_t                                  retract;

  row_vec_t                                 extract;
  row_vec_t                                 stop_row;
  logic         [    POP_W-1:0]             pop_par;
  logic         [    POP_W-1:0]             pop_err;
  logic         [   WALK_W-1:0]             walk_par;
  logic         [   WALK_W-1:0]             walk_err;

  if (RETIRE_W != NUM_BANKS || WALK_W != NUM_BANKS || DEPTH % NUM_BANKS != 0) begin : g_bank_check
    $error("wb_freelist_shadow: four lanes over four banks are assumed");
  end

  assign head_hot = shadow_decode(head_r);
  assign tail_hot = shadow_decode(tail_r);

  for (genvar j = 0; j < POP_W; j++) begin : g_pop_hot
    assign pop_hot[j] = shadow_rotate(head_hot, j);
  end

  for (genvar j = 0; j < RETIRE_W; j++) begin : g_push_hot
    assign push_hot[j] = shadow_rotate(tail_hot, j);
  end

  // lanes that push if retired are packed to the front in lane order; the
  // pushes are the first of them, so only the count waits for the push mask
  always_comb begin
    logic [BANK_W-1:0] rank;
    push_count = '0;
    rank = '0;
    for (int l = 0; l < RETIRE_W; l++) begin
      lane_rank[l] = rank;
      rank = rank + BANK_W'(i_push_cand[l]);
      lane_data[l] = '{
          tid: i_retire[l].tid,
          seq: i_retire[l].seq,
          arch: i_retire[l].arch,
          prev_tag: i_retire[l].prev_tag[PREG_W-1:0],
          new_tag: i_retire[l].new_tag[PREG_W-1:0]
      };
      push_count = push_count + scount_t'(i_push[l]);
    end
  end

  // parity is formed per lane ahead of the late push mask
  for (genvar l = 0; l < RETIRE_W; l++) begin : g_push_par
    wb_parity #(
        .WIDTH($bits(shadow_data_t))
    ) u_push_par (
        .i_data  (lane_data[l]),
        .o_parity(lane_par[l])
    );
  end

  always_comb begin
    push_data = '0;
    push_par  = '0;
    push_hole = '0;
    for (int k = 0; k < RETIRE_W; k++) begin
      for (int l = 0; l < RETIRE_W; l++) begin
        if (i_push_cand[l] && (int'(lane_rank[l]) == k)) begin
          push_data[k] = lane_data[l];
          push_par[k]  = lane_par[l];
          push_hole[k] = i_ckstop[lane_data[l].tid];
        end
      end
    end
  end

  // packed lanes turned to their banks, one enable per row from the tail
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [BANK_W-1:0] lane;
      lane = BANK_W'(b) - tail_r[BANK_W-1:0];
      bank_data[b] = push_data[lane];
      bank_par[b] = push_par[lane];
      bank_hole[b] = push_hole[lane];
    end
  end

  always_comb begin
    row_write = '0;
    for (int k = 0; k < RETIRE_W; k++) begin
      if (scount_t'(k) < push_count) begin
        row_write |= push_hot[k];
      end
    end
    for (int e = 0; e < DEPTH; e++) begin
      row_hole[e] = bank_hole[e%NUM_BANKS];
    end
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_row
    shadow_data_t data_q;
    logic         par_q;

`ifdef WB_FORMAL_SMALL
    // the domain proof has one clock, so the gate becomes a flop enable there
    always_ff @(posedge i_clk) begin
      if (row_write[e]) begin
        data_q <= bank_data[e%NUM_BANKS];
        par_q  <= bank_par[e%NUM_BANKS];
      end
    end
`else
    logic row_clk;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (row_write[e]),
        .i_test_en(1'b0),
        .o_gclk   (row_clk)
    );

    // entries are data and need no reset
    always_ff @(posedge row_clk) begin
      data_q <= bank_data[e%NUM_BANKS];
      par_q  <= bank_par[e%NUM_BANKS];
    end
`endif

    assign data_r[e] = data_q;
    assign par_r[e]  = par_q;
  end

  // head lanes, one row of each bank
  always_comb begin
    shadow_data_t [NUM_BANKS-1:0] bank_out;
    logic [NUM_BANKS-1:0] bank_out_par;
    logic [NUM_BANKS-1:0] bank_out_hole;
    logic [NUM_BANKS-1:0] bank_out_held;
    for (int b = 0; b < NUM_BANKS; b++) begin
      sptr_t row;
      row              = sptr_t'({bank_row(head_r, b), BANK_W'(b)});
      bank_out[b]      = data_r[row];
      bank_out_par[b]  = par_r[row];
      bank_out_hole[b] = hole_r[row];
      bank_out_held[b] = held_r[row];
    end
    for (int j = 0; j < POP_W; j++) begin
      logic [BANK_W-1:0] bank;
      bank        = head_r[BANK_W-1:0] + BANK_W'(j);
      pop_data[j] = bank_out[bank];
      pop_par[j]  = bank_out_par[bank];
      pop_hole[j] = bank_out_hole[bank];
      pop_held[j] = bank_out_held[bank];
    end
  end

  for (genvar j = 0; j < POP_W; j++) begin : g_hard
    tid_t tid;

    assign tid = (NUM_THREADS > 1) ? pop_data[j].tid : '0;
    assign hard_cur[j] = !seq_older(i_harden_cur[tid], pop_data[j].seq);
    assign hard_nxt[j] = !seq_older(i_harden_nxt[tid], pop_data[j].seq);
    assign o_free_tag[j] = pop_data[j].prev_tag;
  end

  // pop run and room for every combination of held hardening points
  always_comb begin
    for (int h = 0; h < NUM_CASES; h++) begin
      logic run;
      logic free_run;
      run           = !o_ptr_err;
      free_run      = (lag == '0);
      case_freed[h] = '0;
      case_count[h] = '0;
      for (int j = 0; j < POP_W; j++) begin
        logic [NUM_THREADS-1:0] held_points;
        tid_t tid;
        held_points = NUM_THREADS'(h);
        tid = (NUM_THREADS > 1) ? pop_data[j].tid : '0;
        run = run && (scount_t'(j) < count_r) && (pop_hole[j] || (held_points[tid] ? hard_cur[j] : hard_nxt[j]));
        free_run = free_run && run && !pop_held[j];
        case_pop[h][j] = run;
        case_count[h] = case_count[h] + scount_t'(run);
        case_freed[h] = case_freed[h] + scount_t'(free_run);
      end
      case_room[h] = scount_t'(DEPTH) - count_r - lag + case_freed[h];
      case_fits[h] = case_room[h] >= scount_t'(RETIRE_W);
    end
  end

  // the rows that can pop in the next cycle lie in the eight from the head,
  // depending on this cycle's pop count; each is compared now with the point
  // that H will take next, so the next cycle's room comes from registers.
  // rows past the count are skipped, because a push may write them now
  always_comb begin
    logic [AHEAD/NUM_BANKS-1:0][NUM_BANKS-1:0] bank_ready;
    for (int b = 0; b < NUM_BANKS; b++) begin
      brow_t brow;
      brow = bank_row(head_r, b);
      for (int n = 0; n < AHEAD / NUM_BANKS; n++) begin
        sptr_t row;
        tid_t  tid;
        row = sptr_t'({brow, BANK_W'(b)});
        tid = (NUM_THREADS > 1) ? data_r[row].tid : '0;
        bank_ready[n][b] = hole_r[row] || extract[row] || stop_row[row] ||
            !seq_older(i_harden_ahead[tid], data_r[row].seq);
        brow = (brow == brow_t'(BANK_ROWS - 1)) ? '0 : brow + 1'b1;
      end
    end
    for (int j = 0; j < AHEAD; j++) begin
      logic [BANK_W-1:0] bank;
      bank = head_r[BANK_W-1:0] + BANK_W'(j);
      ahead_ready[j] = (scount_t'(j) < count_r) && bank_ready[j/NUM_BANKS][bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_ready_r <= '0;
      pop_step_r    <= '0;
      step_par_r    <= 1'b0;
    end else begin
      ahead_ready_r <= ahead_ready;
      pop_step_r    <= AHEAD_W'(pop_count);
      step_par_r    <= ptr_err[3] ^ par_nxt[3];
    end
  end

  // the leading rows that free a slot with no point held
  always_comb begin
    logic run;
    for (int j = 0; j < POP_W; j++) begin
      next_ready[j] = ahead_ready_r[pop_step_r+AHEAD_W'(j)];
    end
    run = (lag == '0);
    freed_early = '0;
    for (int j = 0; j < POP_W; j++) begin
      run = run && next_ready[j] && !pop_held[j];
      freed_early = freed_early + scount_t'(run);
    end
  end

  // the late hold only selects
  assign pop       = case_pop[i_harden_hold];
  assign pop_count = case_count[i_harden_hold];
  assign o_free    = pop & ~pop_hole;

  // retire limits its lanes by the room with no point held, and under a hold
  // retires only if the held room still takes a whole group, so the hold
  // stays off the lane limit. the held flag has a bit for each value of the
  // room hold, which wb_commit picks, since the hold reaches it late
  assign o_room    = scount_t'(DEPTH) - count_r - lag + freed_early;

  always_comb begin
    for (int h = 0; h < NUM_CASES; h++) begin
      o_held_ok[h] = !o_ptr_err && ((h == 0) || case_fits[h]);
    end
  end

  always_comb begin
    pop_clear = '0;
    for (int j = 0; j < POP_W; j++) begin
      pop_clear |= pop[j] ? pop_hot[j] : '0;
    end
  end

  // walk buffer
  if (NUM_THREADS > 1) begin : g_buffer
    logic                     any_held;
    logic                     walk_behind;
    logic                     start_any;
    row_vec_t                 in_front;
    logic                     restart;
    scount_t                  scan_len;
    row_vec_t                 scan_clear;
    row_vec_t                 held_nxt;
    sptr_t                    walk_r;
    sptr_t                    walk_nxt;
    logic                     walk_par_r;
    logic     [NUM_CASES-1:0] walk_par_case;
    row_vec_t                 walk_hot;
    row_vec_t [   WALK_W-1:0] scan_hot;
    scount_t                  freed;

    assign walk_hot = shadow_decode(walk_r);

    for (genvar j = 0; j < WALK_W; j++) begin : g_scan_hot
      assign scan_hot[j] = shadow_rotate(walk_hot, j);
      assign walk_row[j] = shadow_ptr_add(walk_r, scount_t'(j));
    end

    // walk-buffer rows behind the head still hold their slots
    assign any_held    = |held_r;
    assign walk_behind = any_held && (ptr_sub(walk_r, head_r) >= count_r);
    assign lag         = walk_behind ? ptr_sub(head_r, walk_r) : '0;
    assign freed       = case_freed[i_harden_hold];
    assign walk_clear  = '0;
    assign retract     = '0;

    // the scan pointer is rebuilt from the head while no row is held, so it
    // is checked, and a mismatch kept, only while the walk uses it
    assign ptr_err[4]  = any_held && (walk_par_r ^ (^walk_r));

    // rollback extraction, one compare per row against its thread's target
    for (genvar e = 0; e < DEPTH; e++) begin : g_extract
      tid_t tid;

      assign tid = (NUM_THREADS > 1) ? data_r[e].tid : '0;
      assign extract[e] = live_r[e] && !hole_r[e] && i_rb_start[tid] && !i_ckstop[tid] && !seq_older(
          data_r[e].seq, i_rb_seq[tid]
      );
    end

    // walk scan, four rows a cycle in age order from the oldest held row
    assign start_any = |(i_rb_start & ~i_ckstop);

    // rows from the head up to the scan pointer, when the pointer is ahead
    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        logic after_head;
        logic before_walk;
        after_head = sptr_t'(e) >= head_r;
        before_walk = sptr_t'(e) < walk_r;
        in_front[e] = (head_r <= walk_r) ? (after_head && before_walk) : (after_head || before_walk);
      end
    end

    assign restart = !any_held || (start_any && !walk_behind && ((extract & in_front) != '0));

    // an extraction cycle never scans a row at or after the head, so a row
    // extracted in this cycle cannot be passed over
    always_comb begin
      if (!any_held || o_ptr_err) begin
        scan_len = '0;
      end else if (!start_any) begin
        scan_len = scount_t'(WALK_W);
      end else if (walk_behind) begin
        scan_len = (lag < scount_t'(WALK_W)) ? lag : scount_t'(WALK_W);
      end else begin
        scan_len = '0;
      end
    end

    // ahead of the head, the pointer moves past the rows that a push of this
    // cycle may reuse, which hold no walk-buffer entry
    always_comb begin
      scount_t ahead;
      scount_t past_free;
      ahead     = ptr_sub(walk_r, head_r) + scan_len;
      past_free = (ahead > freed) ? ahead : freed;
      if (restart) begin
        walk_nxt = head_nxt;
      end else if (walk_behind) begin
        walk_nxt = shadow_ptr_add(walk_r, scan_len);
      end else begin
        walk_nxt = shadow_ptr_add(head_r, past_free);
      end
    end

    // the same choice for every hold case, for the parity of the next pointer
    always_comb begin
      scount_t ahead;
      ahead = ptr_sub(walk_r, head_r) + scan_len;
      for (int h = 0; h < NUM_CASES; h++) begin
        sptr_t walk_case;
        if (restart) begin
          walk_case = head_case[h];
        end else if (walk_behind) begin
          walk_case = shadow_ptr_add(walk_r, scan_len);
        end else begin
          walk_case = shadow_ptr_add(head_r, (ahead > case_freed[h]) ? ahead : case_freed[h]);
        end
        walk_par_case[h] = ^walk_case;
      end
    end

    always_comb begin
      shadow_data_t [NUM_BANKS-1:0] bank_out;
      logic [NUM_BANKS-1:0] bank_out_par;
      logic [NUM_BANKS-1:0] bank_out_held;
      for (int b = 0; b < NUM_BANKS; b++) begin
        sptr_t row;
        row              = sptr_t'({bank_row(walk_r, b), BANK_W'(b)});
        bank_out[b]      = data_r[row];
        bank_out_par[b]  = par_r[row];
        bank_out_held[b] = held_r[row];
      end
      scan_clear = '0;
      for (int j = 0; j < WALK_W; j++) begin
        logic [BANK_W-1:0] bank;
        bank         = walk_r[BANK_W-1:0] + BANK_W'(j);
        walk_data[j] = bank_out[bank];
        walk_par[j]  = bank_out_par[bank];
        walk_held[j] = bank_out_held[bank];
        if (scount_t'(j) < scan_len) begin
          scan_clear |= scan_hot[j];
        end
      end
    end

    for (genvar j = 0; j < WALK_W; j++) begin : g_walk
      tid_t tid;

      assign tid = (NUM_THREADS > 1) ? walk_data[j].tid : '0;
      assign o_walk[j] = (scount_t'(j) < scan_len) && walk_held[j] && !i_ckstop[tid];
      assign o_walk_tid[j] = walk_data[j].tid;
      assign o_walk_seq[j] = walk_data[j].seq;
      assign o_walk_arch[j] = walk_data[j].arch;
      assign o_walk_prev[j] = walk_data[j].prev_tag;
      assign o_walk_new[j] = walk_data[j].new_tag;
    end

    assign held_nxt = (held_r & ~scan_clear & ~stop_row) | extract;

    always_comb begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        o_held_nxt[t] = 1'b0;
        for (int e = 0; e < DEPTH; e++) begin
          o_held_nxt[t] |= held_nxt[e] && (int'(data_r[e].tid) == t);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r     <= '0;
        walk_r     <= '0;
        walk_par_r <= 1'b0;
      end else begin
        held_r     <= held_nxt;
        walk_r     <= walk_nxt;
        walk_par_r <= ptr_err[4] ^ walk_par_case[i_harden_hold];
      end
    end

`ifndef SYNTHESIS
    scount_t             walk_span;
    logic    [DEPTH-1:0] held_outside;

    // held rows lie between the scan pointer and the tail
    always_comb begin
      walk_span = walk_behind ? count_r + lag : count_r - ptr_sub(walk_r, head_r);
      for (int e = 0; e < DEPTH; e++) begin
        held_outside[e] = held_r[e] && (ptr_sub(sptr_t'(e), walk_r) >= walk_span);
      end
    end

    a_held_after_scan :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_outside == '0);
`endif
  end else begin : g_one_thread
    $error("wb_freelist_shadow: one-thread builds use wb_freelist_shadow_ram");
  end

  // pointer and count parity, checked in every cycle. an update carries a
  // mismatch over, so a flip stays reported until reset. with a bad pointer
  // nothing pops or is walked, and the held room flag stops retire, which
  // would push. the room itself is left alone, because it leaves early
  assign ptr_err[0] = head_par_r ^ (^head_r);
  assign ptr_err[1] = tail_par_r ^ (^tail_r);
  assign ptr_err[2] = count_par_r ^ (^count_r);
  assign ptr_err[3] = step_par_r ^ (^pop_step_r);
  assign o_ptr_err  = |ptr_err;

  always_comb begin
    o_ptr_code = '0;
    for (int k = 4; k >= 0; k--) begin
      if (ptr_err[k]) begin
        o_ptr_code = 3'(k);
      end
    end
  end

  // row state
  assign live_nxt = (live_r & ~pop_clear & ~walk_clear) | row_write;
  assign hole_nxt = (row_write & row_hole) | (~row_write & (hole_r | extract | (live_r & stop_row)));

  for (genvar e = 0; e < DEPTH; e++) begin : g_stop
    tid_t tid;

    assign tid = (NUM_THREADS > 1) ? data_r[e].tid : '0;
    assign stop_row[e] = i_ckstop[tid];
  end

  // the push count is the late input, so every outcome is formed first
  always_comb begin
    scount_t popped;
    popped    = count_r - pop_count - retract;
    tail_nxt  = shadow_ptr_add(tail_r, scount_t'(DEPTH) - retract);
    count_nxt = popped;
    for (int k = 1; k <= RETIRE_W; k++) begin
      if (push_count == scount_t'(k)) begin
        tail_nxt  = shadow_ptr_add(tail_r, scount_t'(k));
        count_nxt = popped + scount_t'(k);
      end
    end
  end

  // next-pointer parity for every hold case and push count, so the late
  // inputs only select
  always_comb begin
    logic tail_par;
    tail_par = ^tail_r;
    for (int k = 1; k <= RETIRE_W; k++) begin
      if (push_count == scount_t'(k)) begin
        tail_par = ^shadow_ptr_add(tail_r, scount_t'(k));
      end
    end
    for (int h = 0; h < NUM_CASES; h++) begin
      logic count_par;
      count_par = ^(count_r - case_count[h]);
      for (int k = 1; k <= RETIRE_W; k++) begin
        if (push_count == scount_t'(k)) begin
          count_par = ^(count_r - case_count[h] + scount_t'(k));
        end
      end
      head_case[h] = shadow_ptr_add(head_r, case_count[h]);
      par_case[h]  = {^AHEAD_W'(case_count[h]), count_par, tail_par, ^head_case[h]};
    end
  end

  assign head_nxt = head_case[i_harden_hold];
  assign par_nxt  = par_case[i_harden_hold];

  // rows are checked where they are read, the head rows that may pop and
  // the rows under the walk, and only from registered state
  for (genvar j = 0; j < POP_W; j++) begin : g_pop_chk
    logic par_err;

    wb_parity_chk #(
        .WIDTH($bits(shadow_data_t))
    ) u_pop_chk (
        .i_data  (pop_data[j]),
        .i_parity(pop_par[j]),
        .o_err   (par_err)
    );

    assign pop_err[j] = (scount_t'(j) < count_r) && !pop_hole[j] && par_err;
  end

  for (genvar j = 0; j < WALK_W; j++) begin : g_walk_chk
    logic par_err;

    wb_parity_chk #(
        .WIDTH($bits(shadow_data_t))
    ) u_walk_chk (
        .i_data  (walk_data[j]),
        .i_parity(walk_par[j]),
        .o_err   (par_err)
    );

    assign walk_err[j] = walk_held[j] && par_err;
  end

  // head rows ahead of walk rows, lowest lane first
  always_comb begin
    o_perr       = 1'b0;
    o_perr_walk  = 1'b0;
    o_perr_tid   = '0;
    o_perr_index = '0;
    for (int j = WALK_W - 1; j >= 0; j--) begin
      if (walk_err[j]) begin
        o_perr       = 1'b1;
        o_perr_walk  = 1'b1;
        o_perr_tid   = walk_data[j].tid;
        o_perr_index = walk_row[j];
      end
    end
    for (int j = POP_W - 1; j >= 0; j--) begin
      if (pop_err[j]) begin
        o_perr       = 1'b1;
        o_perr_walk  = 1'b0;
        o_perr_tid   = pop_data[j].tid;
        o_perr_index = shadow_ptr_add(head_r, scount_t'(j));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= '0;
      hole_r      <= '0;
      head_r      <= '0;
      tail_r      <= '0;
      count_r     <= '0;
      head_par_r  <= 1'b0;
      tail_par_r  <= 1'b0;
      count_par_r <= 1'b0;
    end else begin
      live_r      <= live_nxt;
      hole_r      <= hole_nxt;
      head_r      <= head_nxt;
      tail_r      <= tail_nxt;
      count_r     <= count_nxt;
      head_par_r  <= ptr_err[0] ^ par_nxt[0];
      tail_par_r  <= ptr_err[1] ^ par_nxt[1];
      count_par_r <= ptr_err[2] ^ par_nxt[2];
    end
  end

`ifndef SYNTHESIS
  logic [RETIRE_W-1:0] push_in_order;

  always_comb begin
    for (int l = 0; l < RETIRE_W; l++) begin
      push_in_order[l] = i_push[l] == (i_push_cand[l] && (scount_t'(lane_rank[l]) < push_count));
    end
  end

  // the pushes are the first candidates in lane order
  a_push_first_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_in_order == '1);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_count <= case_room[i_harden_hold]);

  // the room from registers may fall short of the exact one, never exceed it
  a_room_early_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_room <= case_room[0]);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r + lag <= scount_t'(DEPTH));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_count <= count_r);

  a_tail_follows_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r == shadow_ptr_add(
      head_r, count_r
  ));

  a_live_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(live_r) == int'(count_r));

  a_no_write_over_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (row_write & held_r) == '0);

  a_no_pop_of_extracted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop_clear & extract) == '0);
`endif

endmodule
