module wb_rob_list
  import wb_pkg::*;
#(
    localparam int CNT_W = SEQ_W - LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t i_kill,

    // allocation, D1
    input logic     i_alloc,
    input rob_row_t i_alloc_row,

    // head row
    input  logic                 i_head_drained,
    output logic     [CNT_W-1:0] o_head_cnt,
    output logic     [CNT_W-1:0] o_tail_cnt,
    output logic                 o_list_valid,
    output rob_row_t             o_head_row,
    output rob_row_t             o_head_row_nxt,
    output logic                 o_head_move,

    // reverse walk
    input  logic                 i_walk_step,
    input  logic                 i_walk_pending,
    input  logic                 i_walk_drop,
    output logic     [CNT_W-1:0] o_walk_top,
    output rob_row_t             o_walk_row,
    output rob_row_t             o_walk_row_nxt
);

  // the ring is indexed by the low bits of the row counter
  localparam int RING_W = ROB_ROW_W;
  localparam int RING_ROWS = 2 ** RING_W;

  rob_row_t             ring_r       [RING_ROWS];
  logic     [CNT_W-1:0] head_cnt_r;
  logic     [CNT_W-1:0] head_cnt_nxt;
  logic     [CNT_W-1:0] tail_cnt_r;
  logic     [CNT_W-1:0] tail_cnt_nxt;
  logic     [CNT_W-1:0] walk_top_r;
  logic     [CNT_W-1:0] walk_top_nxt;
  rob_row_t             head_row_r;
  rob_row_t             head_row_nxt;
  rob_row_t             walk_row_r;
  rob_row_t             walk_row_nxt;

  logic     [CNT_W-1:0] kill_cnt;
  logic     [CNT_W-1:0] kill_tail;
  logic                 kill_trim;
  logic                 list_valid_r;
  logic     [      1:0] valid_after;
  logic                 advance;
  logic                 collapse;
  logic                 alloc_first;
  logic     [CNT_W-1:0] head_step;
  logic     [CNT_W-1:0] head_cand;
  logic     [CNT_W-1:0] keep_top;
  logic     [CNT_W-1:0] top_step;

  // a is strictly before b in the wrapped row order
  function automatic logic cnt_before(input logic [CNT_W-1:0] a, input logic [CNT_W-1:0] b);
    logic [CNT_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[CNT_W-1];
  endfunction

  // kill trims the tail
  always_comb begin
    kill_cnt  = i_kill.seq[SEQ_W-1:LANE_W];
    kill_tail = kill_cnt + CNT_W'(i_kill.seq[LANE_W-1:0] != '0);
    kill_trim = i_kill.valid && cnt_before(kill_tail, tail_cnt_r);
  end

  // head and tail
  always_comb begin
    advance = list_valid_r && i_head_drained;
    head_step = head_cnt_r + CNT_W'(1);
    head_cand = advance ? head_step : head_cnt_r;
    collapse = kill_trim && !cnt_before(head_cand, kill_tail);
    head_cnt_nxt = collapse ? kill_tail : head_cand;

    if (i_alloc) begin
      tail_cnt_nxt = tail_cnt_r + CNT_W'(1);
    end else if (kill_trim) begin
      tail_cnt_nxt = kill_tail;
    end else begin
      tail_cnt_nxt = tail_cnt_r;
    end

    // the retire decision arrives late, so both head candidates are read from flops
    alloc_first = i_alloc && (advance ? (tail_cnt_r == head_step) : !list_valid_r);
    if (alloc_first) begin
      head_row_nxt = i_alloc_row;
    end else if (advance) begin
      head_row_nxt = ring_r[head_step[RING_W-1:0]];
    end else begin
      head_row_nxt = head_row_r;
    end
  end

  // The valid flag of the list is a register, because it gates the head lanes that retire
  // reads early. Its next value is formed with and without a head step, so that the late
  // drain decision only selects.
  always_comb begin
    for (int step = 0; step < 2; step++) begin
      logic [CNT_W-1:0] head;
      head = (step != 0) ? head_step : head_cnt_r;
      if (kill_trim && !cnt_before(head, kill_tail)) begin
        head = kill_tail;
      end
      valid_after[step] = head != tail_cnt_nxt;
    end
  end

  // walk pointer
  always_comb begin
    keep_top = tail_cnt_r - CNT_W'(1);
    top_step = i_walk_step ? walk_top_r - CNT_W'(1) : walk_top_r;

    // a kept kill during a walk only adds rows below the pointer, but its boundary row
    // can be the row walked in this cycle, so the pointer is then kept on that row; rows
    // dropped in this cycle are not walked, so their pointer is stale
    if (i_kill.valid && i_kill.keep_rows) begin
      if (!i_walk_pending || i_walk_drop || cnt_before(top_step, keep_top)) begin
        walk_top_nxt = keep_top;
      end else begin
        walk_top_nxt = top_step;
      end
    end else if (i_kill.valid && cnt_before(kill_tail - CNT_W'(1), top_step)) begin
      walk_top_nxt = kill_tail - CNT_W'(1);
    end else begin
      walk_top_nxt = top_step;
    end

    walk_row_nxt = ring_r[walk_top_nxt[RING_W-1:0]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_cnt_r   <= '0;
      tail_cnt_r   <= '0;
      list_valid_r <= 1'b0;
      walk_top_r   <= '0;
      head_row_r   <= '0;
      walk_row_r   <= '0;
    end else begin
      head_cnt_r   <= head_cnt_nxt;
      tail_cnt_r   <= tail_cnt_nxt;
      list_valid_r <= advance ? valid_after[1] : valid_after[0];
      walk_top_r   <= walk_top_nxt;
      head_row_r   <= head_row_nxt;
      walk_row_r   <= walk_row_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < RING_ROWS; i++) begin
        ring_r[i] <= '0;
      end
    end else if (i_alloc) begin
      ring_r[tail_cnt_r[RING_W-1:0]] <= i_alloc_row;
    end
  end

  assign o_head_cnt     = head_cnt_r;
  assign o_tail_cnt     = tail_cnt_r;
  assign o_list_valid   = list_valid_r;
  assign o_head_row     = head_row_r;
  assign o_head_row_nxt = head_row_nxt;
  assign o_head_move    = advance || alloc_first;
  assign o_walk_top     = walk_top_r;
  assign o_walk_row     = walk_row_r;
  assign o_walk_row_nxt = walk_row_nxt;

`ifndef SYNTHESIS
  // a thread never holds more rows than the ring can name
  a_list_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tail_cnt_r - head_cnt_r) <= CNT_W'(ROB_ROWS));

  a_list_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_valid_r == (head_cnt_r != tail_cnt_r));

  a_alloc_no_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> !i_kill.valid && !i_walk_pending);

  a_walk_step_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_step |-> i_walk_pending);

  // row of every allocation by its full row count, against the ring and head register
  rob_row_t alloc_rows_r[2**CNT_W];

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_alloc) begin
      alloc_rows_r[tail_cnt_r] <= i_alloc_row;
    end
  end

  a_head_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_valid_r |-> head_row_r == alloc_rows_r[head_cnt_r]);
`endif

endmodule
