module fv_rob_list
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t   i_kill,
    input logic     i_alloc,
    input rob_row_t i_alloc_row,
    input logic     i_head_drained,
    input logic     i_walk_step,
    input logic     i_walk_pending,
    input logic     i_walk_drop,
    input logic     i_watch
);

  localparam int CNT_W = SEQ_W - LANE_W;

  typedef logic [CNT_W-1:0] cnt_t;

  cnt_t     head_cnt;
  cnt_t     tail_cnt;
  logic     list_valid;
  rob_row_t head_row;
  logic     head_move;
  cnt_t     walk_top;
  rob_row_t walk_row;

  wb_rob_list u_list (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_kill        (i_kill),
      .i_alloc       (i_alloc),
      .i_alloc_row   (i_alloc_row),
      .i_head_drained(i_head_drained),
      .o_head_cnt    (head_cnt),
      .o_tail_cnt    (tail_cnt),
      .o_list_valid  (list_valid),
      .o_head_row    (head_row),
      .o_head_row_nxt(),
      .o_head_move   (head_move),
      .i_walk_step   (i_walk_step),
      .i_walk_pending(i_walk_pending),
      .i_walk_drop   (i_walk_drop),
      .o_walk_top    (walk_top),
      .o_walk_row    (walk_row),
      .o_walk_row_nxt()
  );

  function automatic logic cnt_before(cnt_t a, cnt_t b);
    cnt_t diff;
    diff = b - a;
    return (diff != '0) && !diff[CNT_W-1];
  endfunction

  // reference list, row counts from head to tail in allocation order
  logic     started_r = 1'b0;
  cnt_t     head_r;
  cnt_t     tail_r;
  cnt_t     kill_cnt;
  cnt_t     kill_tail;
  logic     kill_cuts;
  logic     retire;
  cnt_t     head_next;

  // one allocated row followed from allocation to retire or kill
  logic     watching_r;
  cnt_t     watch_cnt_r;
  rob_row_t watch_row_r;
  logic     watch_retired;
  logic     watch_killed;

  always_comb begin
    kill_cnt  = i_kill.seq[SEQ_W-1:LANE_W];
    kill_tail = kill_cnt + cnt_t'(i_kill.seq[LANE_W-1:0] != '0);
    kill_cuts = i_kill.valid && cnt_before(kill_tail, tail_r);
    retire    = (head_r != tail_r) && i_head_drained;
    head_next = head_r + cnt_t'(retire);
    watch_retired = watching_r && retire && (head_r == watch_cnt_r);
    watch_killed  = watching_r && kill_cuts && !cnt_before(watch_cnt_r, kill_tail);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= 1'b1;
      head_r     <= '0;
      tail_r     <= '0;
      watching_r <= 1'b0;
    end else begin
      if (i_alloc) begin
        tail_r <= tail_r + cnt_t'(1);
      end else if (kill_cuts) begin
        tail_r <= kill_tail;
      end
      head_r <= (kill_cuts && !cnt_before(head_next, kill_tail)) ? kill_tail : head_next;

      if (watch_retired || watch_killed) begin
        watching_r <= 1'b0;
      end else if (i_alloc && i_watch && !watching_r) begin
        watching_r  <= 1'b1;
        watch_cnt_r <= tail_r;
        watch_row_r <= i_alloc_row;
      end
    end
  end

  // caller duties: rows come from a pool of ROB_ROWS, no allocation in a kill
  // or walk cycle, a kill names a micro-op fewer than 32 rows back
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (!i_alloc || (cnt_t'(tail_r - head_r) < cnt_t'(ROB_ROWS)));
      assume (!i_alloc || (!i_kill.valid && !i_walk_pending));
      assume (!i_walk_step || i_walk_pending);
      assume (!i_kill.valid || !cnt_before(tail_r, kill_cnt));
      assume (!i_kill.valid || cnt_t'(tail_r - kill_cnt) < cnt_t'(2 * ROB_ROWS));
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      p_list_bounds :
      assert (head_cnt == head_r && tail_cnt == tail_r && list_valid == (head_r != tail_r));
      p_head_in_order : assert (!(watching_r && head_r == watch_cnt_r) || head_row == watch_row_r);
      p_list_size : assert (cnt_t'(tail_r - head_r) <= cnt_t'(ROB_ROWS));
      p_ring_holds :
      assert (!watching_r || head_r == watch_cnt_r ||
                             u_list.ring_r[watch_cnt_r[ROB_ROW_W-1:0]] == watch_row_r);
      p_watch_live :
      assert (!watching_r || (cnt_t'(watch_cnt_r - head_r) < cnt_t'(tail_r - head_r)));
    end
  end

endmodule
