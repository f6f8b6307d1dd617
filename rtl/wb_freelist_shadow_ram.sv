module wb_freelist_shadow_ram
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // retire lanes of this domain
    input logic        [RETIRE_W-1:0] i_push,
    input logic        [RETIRE_W-1:0] i_push_cand,
    input retire_map_t [RETIRE_W-1:0] i_retire,

    // hardening
    input  seq_t  [NUM_THREADS-1:0] i_harden_cur,
    input  seq_t  [NUM_THREADS-1:0] i_harden_nxt,
    input  seq_t  [NUM_THREADS-1:0] i_harden_ahead,
    input  logic  [NUM_THREADS-1:0] i_harden_hold,
    output logic  [     SHADOW_W:0] o_room,
    output logic  [            1:0] o_held_ok,
    output logic  [   RETIRE_W-1:0] o_free,
    output preg_t [   RETIRE_W-1:0] o_free_tag,

    // rollback
    input  logic  [NUM_THREADS-1:0] i_rb_start,
    input  seq_t  [NUM_THREADS-1:0] i_rb_seq,
    input  logic  [NUM_THREADS-1:0] i_ckstop,
    input  logic  [NUM_THREADS-1:0] i_rb_busy,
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
  localparam int LANES = RETIRE_W;
  localparam int NUM_BANKS = 2 * LANES;
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int BANK_ROWS = DEPTH / NUM_BANKS;
  localparam int RAM_ROWS = (BANK_ROWS > 1) ? BANK_ROWS : 2;
  localparam int RAM_ROW_W = $clog2(RAM_ROWS);

  typedef struct packed {
    tid_t  tid;
    seq_t  seq;
    areg_t arch;
    preg_t prev_tag;
    preg_t new_tag;
  } shadow_data_t;

  localparam int DATA_W = $bits(shadow_data_t);
  localparam seq_t SEQ_HALF = seq_t'(1) << (SEQ_W - 1);

  typedef struct packed {
    logic         par;
    shadow_data_t data;
  } shadow_word_t;

  typedef shadow_ptr_t sptr_t;
  typedef shadow_cnt_t scount_t;
  typedef shadow_vec_t row_vec_t;
  typedef logic [RAM_ROW_W-1:0] brow_t;
  typedef logic [BANK_W-1:0] bank_t;

  // bank b holds rows 8i+b, so the eight rows from any pointer are one row of each bank
  function automatic brow_t bank_row(sptr_t ptr, int bank);
    brow_t row;
    row = brow_t'(ptr >> BANK_W);
    if (bank < int'(ptr[BANK_W-1:0])) begin
      row = (row == brow_t'(BANK_ROWS - 1)) ? '0 : row + 1'b1;
    end
    return row;
  endfunction

  // seq at or before point, as !seq_older(point, seq) but from one subtract
  function automatic logic seq_reached(seq_t point, seq_t seq);
    seq_t gap;
    gap = point - seq;
    return !gap[SEQ_W-1] || (gap == SEQ_HALF);
  endfunction

  // plain multiplexer trees, cheaper than a variable index into a packed array
  function automatic shadow_data_t pick_bank(shadow_data_t [NUM_BANKS-1:0] words, bank_t sel);
    shadow_data_t [NUM_BANKS-1:0] level;
    level = words;
    for (int k = 0; k < BANK_W; k++) begin
      for (int i = 0; i < (NUM_BANKS >> (k + 1)); i++) begin
        level[i] = sel[k] ? level[2*i+1] : level[2*i];
      end
    end
    return level[0];
  endfunction

  function automatic shadow_word_t pick_lane(shadow_word_t [RETIRE_W-1:0] words, logic [1:0] sel);
    shadow_word_t low;
    shadow_word_t high;
    low  = sel[0] ? words[1] : words[0];
    high = sel[0] ? words[3] : words[2];
    return sel[1] ? high : low;
  endfunction

  sptr_t                                    head_r;
  sptr_t                                    head_nxt;
  sptr_t                                    tail_r;
  sptr_t                                    tail_nxt;
  scount_t                                  count_r;
  scount_t                                  count_nxt;
  scount_t                                  holes_r;
  scount_t                                  holes_nxt;
  sptr_t                                    base_r;
  sptr_t                                    base_nxt;
  logic                                     busy_r;
  logic                                     busy_nxt;
  seq_t                                     target_r;
  seq_t                                     target_nxt;
  seq_t                                     young_r;
  seq_t                                     young_nxt;
  logic                                     head_par_r;
  logic                                     tail_par_r;
  logic                                     count_par_r;
  logic                                     step_par_r;
  logic                                     base_par_r;
  logic                                     holes_par_r;
  logic         [          5:0]             ptr_err;
  sptr_t        [          1:0]             head_case;
  scount_t      [          1:0]             count_case;
  scount_t      [          1:0]             holes_case;
  sptr_t        [          1:0]             base_case;
  logic         [          1:0][       5:0] par_case;
  logic         [          5:0]             par_nxt;

  shadow_data_t [ RETIRE_W-1:0]             lane_data;
  logic         [ RETIRE_W-1:0]             lane_par;
  logic         [ RETIRE_W-1:0][BANK_W-1:0] lane_rank;
  shadow_word_t [ RETIRE_W-1:0]             lane_word;
  scount_t                                  push_count;

  logic         [NUM_BANKS-1:0]             bank_we;
  brow_t        [NUM_BANKS-1:0]             bank_waddr;
  shadow_word_t [NUM_BANKS-1:0]             bank_wdata;
  brow_t        [NUM_BANKS-1:0]             bank_raddr;
  shadow_word_t [NUM_BANKS-1:0]             bank_rdata;
  logic         [NUM_BANKS-1:0]             stale_r;
  logic         [NUM_BANKS-1:0]             bank_ahead;

  shadow_data_t [    LANES-1:0]             lane_out;
  logic         [NUM_BANKS-1:0]             bank_err;
  logic         [    LANES-1:0]             lane_stale;
  logic         [    LANES-1:0]             lane_err;
  logic         [    LANES-1:0]             pop_hole;
  logic         [    LANES-1:0]             pop_ok;
  logic         [    LANES-1:0]             hard_cur;
  logic         [    LANES-1:0]             hard_nxt;
  logic         [          1:0][ LANES-1:0] case_pop;
  scount_t      [          1:0]             case_count;
  scount_t      [          1:0]             case_room;
  logic         [    LANES-1:0]             pop;
  scount_t                                  pop_count;

  logic         [NUM_BANKS-1:0]             ahead_ready;
  logic         [NUM_BANKS-1:0]             ahead_ready_r;
  logic         [   BANK_W-1:0]             pop_step_r;
  scount_t                                  freed_early;

  logic         [   WALK_W-1:0]             walk_held;
  logic         [   WALK_W-1:0]             take;
  scount_t                                  retract;
  seq_t                                     walk_left;
  logic                                     start;
  logic                                     found;

  if (RETIRE_W != WALK_W || DEPTH % NUM_BANKS != 0 || NUM_THREADS != 1) begin : g_shape_check
    $error("wb_freelist_shadow_ram: one thread and four lanes over eight banks are assumed");
  end

  // push lanes ranked in lane order, parity formed ahead of the late push mask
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

  for (genvar l = 0; l < RETIRE_W; l++) begin : g_push_par
    wb_parity #(
        .WIDTH(DATA_W)
    ) u_push_par (
        .i_data  (lane_data[l]),
        .o_parity(lane_par[l])
    );
  end

  // bank writes from the tail; the k-th candidate goes to the bank k rows on
  always_comb begin
    logic [RETIRE_W-1:0][1:0] lane_of_rank;
    lane_of_rank = '0;
    for (int l = 0; l < RETIRE_W; l++) begin
      lane_word[l] = '{par: lane_par[l], data: lane_data[l]};
      if (i_push_cand[l]) begin
        lane_of_rank[lane_rank[l][1:0]] = 2'(l);
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_t offset;
      offset        = bank_t'(b) - tail_r[BANK_W-1:0];
      bank_we[b]    = (scount_t'(offset) < push_count);
      bank_waddr[b] = bank_row(tail_r, b);
      bank_wdata[b] = pick_lane(lane_word, lane_of_rank[offset[1:0]]);
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_raddr[b] = bank_row(base_nxt, b);

    wb_ram_1r1w #(
        .DEPTH     (RAM_ROWS),
        .WIDTH     ($bits(shadow_word_t)),
        .MACRO_BITS(0)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (bank_we[b]),
        .i_waddr(bank_waddr[b]),
        .i_wdata(bank_wdata[b]),
        .i_re   (1'b1),
        .i_raddr(bank_raddr[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // a read of a row written on the same edge returns the old row, so the row
  // neither pops nor counts for the room in its first cycle. a pushed row
  // hardens twelve cycles later at the earliest, so this costs nothing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        stale_r[b] <= bank_we[b] && (bank_waddr[b] == bank_raddr[b]);
      end
    end
  end

  // each bank is checked at the macro output, ahead of the lane select, because
  // the error reaches the hold of hardening and the room of retire in this cycle
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_chk
    wb_parity_chk #(
        .WIDTH(DATA_W)
    ) u_chk (
        .i_data  (bank_rdata[b].data),
        .i_parity(bank_rdata[b].par),
        .o_err   (bank_err[b])
    );
  end

  // four lanes from the read pointer, head lanes or walk lanes
  always_comb begin
    shadow_data_t [NUM_BANKS-1:0] bank_out;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_out[b] = bank_rdata[b].data;
    end
    for (int j = 0; j < LANES; j++) begin
      bank_t bank;
      bank          = base_r[BANK_W-1:0] + bank_t'(j);
      lane_out[j]   = pick_bank(bank_out, bank);
      lane_err[j]   = bank_err[bank];
      lane_stale[j] = stale_r[bank];
      pop_hole[j]   = scount_t'(j) < holes_r;
    end
  end

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    assign pop_ok[j]     = !i_rb_busy[0] && !lane_stale[j];
    assign hard_cur[j]   = seq_reached(i_harden_cur[0], lane_out[j].seq);
    assign hard_nxt[j]   = seq_reached(i_harden_nxt[0], lane_out[j].seq);
    assign o_free_tag[j] = lane_out[j].prev_tag;
  end

  // pointer and count parity, checked in every cycle. an update carries a
  // mismatch over, so a flip stays reported until reset. with a bad pointer
  // nothing pops or is walked, and the held room flag stops retire, which
  // would push. the room itself is left alone, because it leaves early
  assign ptr_err[0] = head_par_r ^ (^head_r);
  assign ptr_err[1] = tail_par_r ^ (^tail_r);
  assign ptr_err[2] = count_par_r ^ (^count_r);
  assign ptr_err[3] = step_par_r ^ (^pop_step_r);
  assign ptr_err[4] = base_par_r ^ (^base_r);
  assign ptr_err[5] = holes_par_r ^ (^holes_r);
  assign o_ptr_err  = |ptr_err;

  always_comb begin
    o_ptr_code = '0;
    for (int k = 5; k >= 0; k--) begin
      if (ptr_err[k]) begin
        o_ptr_code = 3'(k);
      end
    end
  end

  // pop run with the point moving and held. rows wait while the thread walks,
  // because the walk takes the read ports of its domain's banks
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic run;
      run           = !o_ptr_err;
      case_count[h] = '0;
      for (int j = 0; j < LANES; j++) begin
        run = run && (scount_t'(j) < count_r) &&
            (pop_hole[j] || (pop_ok[j] && ((h != 0) ? hard_cur[j] : hard_nxt[j])));
        case_pop[h][j] = run;
        case_count[h] = case_count[h] + scount_t'(run);
      end
      case_room[h] = scount_t'(DEPTH) - count_r + case_count[h];
    end
  end

  // the eight rows read now cover every row that can pop in the next cycle,
  // so each is compared with the point H takes next and the room of the next
  // cycle comes from registers
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_ahead[b] = !stale_r[b] && seq_reached(i_harden_ahead[0], bank_rdata[b].data.seq);
    end
    for (int n = 0; n < NUM_BANKS; n++) begin
      bank_t bank;
      bank           = base_r[BANK_W-1:0] + bank_t'(n);
      ahead_ready[n] = !busy_r && (scount_t'(n) < count_r) && bank_ahead[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_ready_r <= '0;
      pop_step_r    <= '0;
      step_par_r    <= 1'b0;
    end else begin
      ahead_ready_r <= ahead_ready;
      pop_step_r    <= BANK_W'(pop_count);
      step_par_r    <= ptr_err[3] ^ par_nxt[3];
    end
  end

  always_comb begin
    logic run;
    run = !i_rb_busy[0];
    freed_early = '0;
    for (int j = 0; j < LANES; j++) begin
      run = run && ahead_ready_r[pop_step_r+BANK_W'(j)];
      freed_early = freed_early + scount_t'(run);
    end
  end

  assign pop       = case_pop[i_harden_hold[0]];
  assign pop_count = case_count[i_harden_hold[0]];
  assign o_free    = pop & ~pop_hole;

  // retire takes the room with no point held, and under a hold only a whole
  // group. the held flag has a bit for each value of the room hold, which
  // wb_commit picks, since the hold reaches it late
  assign o_room    = scount_t'(DEPTH) - count_r + freed_early;
  assign o_held_ok = {!o_ptr_err && (case_room[1] >= scount_t'(RETIRE_W)), !o_ptr_err};

  // in-place walk, youngest row in the last lane; a lane is walked while it
  // and every younger lane are at or after X
  always_comb begin
    logic run;
    run       = busy_r && !i_ckstop[0] && !o_ptr_err;
    retract   = '0;
    walk_left = young_r;
    for (int j = WALK_W - 1; j >= 0; j--) begin
      walk_held[j] = busy_r && (scount_t'(WALK_W - j) <= count_r);
      if (run && !(walk_held[j] && seq_reached(lane_out[j].seq, target_r))) begin
        walk_left = lane_out[j].seq;
      end
      run     = run && walk_held[j] && seq_reached(lane_out[j].seq, target_r);
      take[j] = run;
      retract = retract + scount_t'(run);
    end
  end

  for (genvar j = 0; j < WALK_W; j++) begin : g_walk
    assign o_walk[j]      = take[j];
    assign o_walk_tid[j]  = lane_out[j].tid;
    assign o_walk_seq[j]  = lane_out[j].seq;
    assign o_walk_arch[j] = lane_out[j].arch;
    assign o_walk_prev[j] = lane_out[j].prev_tag;
    assign o_walk_new[j]  = lane_out[j].new_tag;
  end

  // the youngest sequence number is kept in a register, so a start that
  // finds nothing ends at once. it is not kept through a check-stop, which
  // leaves only holes. the walk reads the tail rows a cycle ahead, and an
  // older start while walking moves the target back
  always_comb begin
    young_nxt = busy_r ? walk_left : young_r;
    for (int l = 0; l < RETIRE_W; l++) begin
      if (i_push[l]) begin
        young_nxt = i_retire[l].seq;
      end
    end
  end

  assign start = i_rb_start[0] && !i_ckstop[0];
  assign found = (count_r > holes_r) && seq_reached(young_r, i_rb_seq[0]);
  assign target_nxt = (start && (!busy_r || seq_older(
      i_rb_seq[0], target_r
  ))) ? i_rb_seq[0] : target_r;
  // a bad pointer holds the walk where it is until the check-stop
  assign busy_nxt = !i_ckstop[0] && ((start && (busy_r || found)) || (busy_r && o_ptr_err) ||
      (take[0] && (count_r > scount_t'(WALK_W))));
  assign o_held_nxt = busy_nxt;

  // the push count and the hold are the late inputs, so every outcome is
  // formed first for both hold cases, each with the parity of its pointers.
  // every cycle reads the eight rows from the next head, or during a walk the
  // rows below the next tail. a walk cycle pushes nothing, so the walk rows are
  // taken from the tail before the late push count. holes are always the
  // oldest rows, since a check-stop turns every row of the only thread into one
  always_comb begin
    sptr_t walk_tail;
    sptr_t walk_base;
    logic  tail_par;
    walk_tail = shadow_ptr_add(tail_r, scount_t'(DEPTH) - retract);
    walk_base = shadow_ptr_add(walk_tail, scount_t'(DEPTH - WALK_W));
    tail_nxt  = walk_tail;
    tail_par  = ^walk_tail;
    for (int k = 1; k <= RETIRE_W; k++) begin
      if (push_count == scount_t'(k)) begin
        tail_nxt = shadow_ptr_add(tail_r, scount_t'(k));
        tail_par = ^shadow_ptr_add(tail_r, scount_t'(k));
      end
    end
    for (int h = 0; h < 2; h++) begin
      scount_t popped;
      scount_t holes_left;
      scount_t holes_low;
      logic    count_par;
      popped        = count_r - case_count[h] - retract;
      head_case[h]  = shadow_ptr_add(head_r, case_count[h]);
      holes_left    = (holes_r > case_count[h]) ? holes_r - case_count[h] : '0;
      holes_low     = (holes_left > popped) ? popped : holes_left;
      base_case[h]  = busy_nxt ? walk_base : head_case[h];

      // rows and holes for every push count, which then only selects
      count_case[h] = popped;
      count_par     = ^popped;
      holes_case[h] = i_ckstop[0] ? popped : holes_low;
      for (int k = 1; k <= RETIRE_W; k++) begin
        scount_t rows;
        rows = popped + scount_t'(k);
        if (push_count == scount_t'(k)) begin
          count_case[h] = rows;
          count_par     = ^rows;
          holes_case[h] = (i_ckstop[0] || (holes_left > rows)) ? rows : holes_left;
        end
      end

      // holes never exceed the rows, and a cycle with a push retracts nothing,
      // so the push count only picks between two early parities
      par_case[h] = {
        i_ckstop[0] ? count_par : (push_count == '0) ? ^holes_low : ^holes_left,
        ^base_case[h],
        ^BANK_W'(case_count[h]),
        count_par,
        tail_par,
        ^head_case[h]
      };
    end
  end

  assign head_nxt  = head_case[i_harden_hold[0]];
  assign count_nxt = count_case[i_harden_hold[0]];
  assign holes_nxt = holes_case[i_harden_hold[0]];
  assign base_nxt  = base_case[i_harden_hold[0]];
  assign par_nxt   = par_case[i_harden_hold[0]];

  // rows are checked where they are read, head rows that may pop and walk rows
  always_comb begin
    bank_t lane;
    o_perr      = 1'b0;
    o_perr_walk = 1'b0;
    o_perr_tid  = '0;
    lane        = '0;
    for (int j = LANES - 1; j >= 0; j--) begin
      logic pop_err;
      pop_err = !busy_r && (scount_t'(j) < count_r) && !pop_hole[j] && !lane_stale[j];
      if (lane_err[j] && (pop_err || walk_held[j])) begin
        o_perr      = 1'b1;
        o_perr_walk = busy_r;
        o_perr_tid  = lane_out[j].tid;
        lane        = bank_t'(j);
      end
    end
    o_perr_index = shadow_ptr_add(base_r, scount_t'(lane));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      tail_r      <= '0;
      count_r     <= '0;
      holes_r     <= '0;
      base_r      <= '0;
      busy_r      <= 1'b0;
      target_r    <= '0;
      young_r     <= '0;
      head_par_r  <= 1'b0;
      tail_par_r  <= 1'b0;
      count_par_r <= 1'b0;
      holes_par_r <= 1'b0;
      base_par_r  <= 1'b0;
    end else begin
      head_r      <= head_nxt;
      tail_r      <= tail_nxt;
      count_r     <= count_nxt;
      holes_r     <= holes_nxt;
      base_r      <= base_nxt;
      busy_r      <= busy_nxt;
      target_r    <= target_nxt;
      young_r     <= young_nxt;
      head_par_r  <= ptr_err[0] ^ par_nxt[0];
      tail_par_r  <= ptr_err[1] ^ par_nxt[1];
      count_par_r <= ptr_err[2] ^ par_nxt[2];
      holes_par_r <= ptr_err[5] ^ par_nxt[5];
      base_par_r  <= ptr_err[4] ^ par_nxt[4];
    end
  end

`ifndef SYNTHESIS
  // row state and contents as written, for checks here and one level up
  shadow_data_t [ DEPTH-1:0] data_r;
  row_vec_t                  held_r;
  row_vec_t                  live_r;
  row_vec_t                  hole_r;
  row_vec_t                  row_write;
  row_vec_t                  pop_clear;
  row_vec_t                  walk_clear;
  // the rows under the walk lanes, which the unit testbench flips
  /* verilator lint_off UNUSEDSIGNAL */
  sptr_t        [WALK_W-1:0] walk_row;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    row_vec_t head_hot;
    row_vec_t tail_hot;
    head_hot   = shadow_decode(head_r);
    tail_hot   = shadow_decode(tail_r);
    held_r     = '0;
    row_write  = '0;
    pop_clear  = '0;
    walk_clear = '0;
    for (int j = 0; j < LANES; j++) begin
      if (scount_t'(j) < push_count) begin
        row_write |= shadow_rotate(tail_hot, j);
      end
      if (pop[j]) begin
        pop_clear |= shadow_rotate(head_hot, j);
      end
      if (take[j]) begin
        walk_clear |= shadow_rotate(tail_hot, DEPTH - WALK_W + j);
      end
      walk_row[j] = shadow_ptr_add(base_r, scount_t'(j));
    end
    for (int e = 0; e < DEPTH; e++) begin
      scount_t offset;
      offset    = (sptr_t'(e) >= head_r) ? scount_t'(sptr_t'(e) - head_r) :
          scount_t'(DEPTH) - scount_t'(head_r - sptr_t'(e));
      live_r[e] = offset < count_r;
      hole_r[e] = offset < holes_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (row_write[e]) begin
        data_r[e] <= bank_wdata[e%NUM_BANKS].data;
      end
    end
  end

  logic [RETIRE_W-1:0] push_in_order;
  logic [   LANES-1:0] stale_hardened;
  logic                young_ok;

  always_comb begin
    for (int l = 0; l < RETIRE_W; l++) begin
      push_in_order[l] = i_push[l] == (i_push_cand[l] && (scount_t'(lane_rank[l]) < push_count));
    end
    for (int j = 0; j < LANES; j++) begin
      sptr_t row;
      row = shadow_ptr_add(head_r, scount_t'(j));
      stale_hardened[j] = !busy_r && lane_stale[j] && (scount_t'(j) < count_r) && !hole_r[row] &&
          (!seq_older(i_harden_cur[0], data_r[row].seq) ||
          !seq_older(i_harden_nxt[0], data_r[row].seq));
    end
    young_ok = busy_r || (count_r == holes_r) ||
        (young_r == data_r[shadow_ptr_add(tail_r, scount_t'(DEPTH-1))].seq);
  end

  a_push_first_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_in_order == '1);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_count <= case_room[i_harden_hold[0]]);

  a_room_early_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_room <= case_room[0]);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= scount_t'(DEPTH));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_count + retract <= count_r);

  a_tail_follows_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r == shadow_ptr_add(
      head_r, count_r
  ));

  a_walk_no_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((busy_r || start) && (push_count != '0)));

  // the read rows as the next head or the rows below the next tail
  a_read_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) base_nxt == (busy_nxt ? shadow_ptr_add(
      tail_nxt, scount_t'(DEPTH - WALK_W)
  ) : head_nxt));

  a_walk_within_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(busy_r && !i_rb_busy[0]));

  a_walk_reads_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (walk_held & lane_stale) == '0);

  a_pop_apart_from_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop_clear & walk_clear) == '0);

  a_stale_not_hardened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_hardened == '0);

  logic [LANES-1:0] reached_ok;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      reached_ok[j] = seq_reached(i_harden_cur[0], lane_out[j].seq) ==
          !seq_older(i_harden_cur[0], lane_out[j].seq);
    end
  end

  a_reached_matches_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reached_ok == '1);

  a_youngest_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) young_ok);

  // the parity of the next hole count relies on both
  a_holes_within_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holes_r <= count_r);

  a_push_without_retract :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((push_count != '0) && (retract != '0)));

  // hole count as taken from the next row count
  scount_t holes_left_view;
  scount_t holes_view;

  always_comb begin
    holes_left_view = (holes_r > pop_count) ? holes_r - pop_count : '0;
    holes_view = (i_ckstop[0] || (holes_left_view > count_nxt)) ? count_nxt : holes_left_view;
  end

  a_holes_from_next_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holes_nxt == holes_view);
`endif

endmodule
