module wb_rob_pool
  import wb_pkg::*;
#(
    localparam int CNT_W = SEQ_W - LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation, D1
    input logic                              i_alloc,
    input tid_t                              i_alloc_tid,
    input logic [NUM_THREADS-1:0][CNT_W-1:0] i_tail_cnt,

    // rows emptied in this cycle, and the next entry state
    input logic [ROB_ROWS-1:0] i_row_empty,
    input logic [RENAME_W-1:0] i_live_early[ROB_ROWS],
    input logic [RENAME_W-1:0] i_live_nxt[ROB_ROWS],
    input logic [RENAME_W-1:0] i_walk_nxt[ROB_ROWS],
    input logic [NUM_THREADS-1:0] i_walk_drop,

    output rob_row_t                                  o_alloc_row,
    output logic     [  ROB_CNT_W-1:0]                o_free_rows,
    output logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0] o_thread_rows,
    output logic     [   ROB_ROWS-1:0]                o_free,
    output logic     [  ROB_CNT_W-1:0]                o_free_cnt,
    output logic     [   ROB_ROWS-1:0]                o_busy,
    output tid_t                                      o_row_tid      [ROB_ROWS],
    output logic     [      CNT_W-1:0]                o_row_cnt      [ROB_ROWS],
    output logic     [NUM_THREADS-1:0]                o_walk_pend,
    output logic     [NUM_THREADS-1:0]                o_walk_pend_nxt
);

  logic     [   ROB_ROWS-1:0]                free_r;
  logic     [   ROB_ROWS-1:0]                free_nxt;
  logic     [   ROB_ROWS-1:0]                busy_nxt;
  logic     [   ROB_ROWS-1:0]                alloc_hit;
  tid_t                                      row_tid_r       [ROB_ROWS];
  logic     [      CNT_W-1:0]                row_cnt_r       [ROB_ROWS];
  logic     [      CNT_W-1:0]                alloc_cnt;
  rob_row_t                                  alloc_row_r;
  rob_row_t                                  alloc_row_nxt;
  logic     [  ROB_CNT_W-1:0]                free_cnt_r;
  logic     [  ROB_CNT_W-1:0]                free_cnt_nxt;
  logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0] thread_rows_r;
  logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0] thread_rows_nxt;
  logic     [NUM_THREADS-1:0]                walk_pend_r;
  logic     [NUM_THREADS-1:0]                walk_pend_nxt;

  // counts as they stand once a thread's kept rows are dropped
  logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0] drop_free_nxt;
  logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0] drop_free_r;
  logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0] drop_rows_nxt;
  logic     [NUM_THREADS-1:0][ROB_CNT_W-1:0] drop_rows_r;
  logic     [  ROB_CNT_W-1:0]                free_out;

  // balanced count and find-first over the rows, to keep the pool update shallow
  function automatic logic [ROB_CNT_W-1:0] count_rows(input logic [ROB_ROWS-1:0] rows);
    logic [ROB_CNT_W-1:0] part[ROB_ROWS];
    for (int i = 0; i < ROB_ROWS; i++) begin
      part[i] = ROB_CNT_W'(rows[i]);
    end
    for (int step = 1; step < ROB_ROWS; step *= 2) begin
      for (int i = 0; i + step < ROB_ROWS; i += 2 * step) begin
        part[i] = part[i] + part[i+step];
      end
    end
    return part[0];
  endfunction

  function automatic rob_row_t first_row(input logic [ROB_ROWS-1:0] rows);
    logic     found[ROB_ROWS];
    rob_row_t index[ROB_ROWS];
    for (int i = 0; i < ROB_ROWS; i++) begin
      found[i] = rows[i];
      index[i] = rob_row_t'(i);
    end
    for (int step = 1; step < ROB_ROWS; step *= 2) begin
      for (int i = 0; i + step < ROB_ROWS; i += 2 * step) begin
        if (!found[i]) begin
          index[i] = index[i+step];
        end
        found[i] = found[i] || found[i+step];
      end
    end
    return index[0];
  endfunction

  // pool next state
  // a row is busy exactly when it is not free, so only the free mask is kept
  always_comb begin
    for (int r = 0; r < ROB_ROWS; r++) begin
      alloc_hit[r] = i_alloc && (alloc_row_r == rob_row_t'(r));
    end
    free_nxt = (free_r & ~alloc_hit) | i_row_empty;
    busy_nxt = ~free_nxt;
    alloc_row_nxt = first_row(free_nxt);
    free_cnt_nxt = count_rows(free_nxt);

    // a row that holds only walk marks is returned if the thread drops its marks next cycle.
    // the marks are taken before this cycle's retire, which is late. a drop follows the kill
    // cycle of its thread, in which the thread retires nothing, so the counts are exact
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [ROB_ROWS-1:0] owned;
      logic [ROB_ROWS-1:0] marked;
      walk_pend_nxt[t] = 1'b0;
      for (int r = 0; r < ROB_ROWS; r++) begin
        owned[r] = busy_nxt[r];
        if (NUM_THREADS > 1) begin
          owned[r] &= alloc_hit[r] ? (i_alloc_tid == tid_t'(t)) : (row_tid_r[r] == tid_t'(t));
        end
        marked[r] = owned[r] && !alloc_hit[r] && (i_live_early[r] == '0) && (i_walk_nxt[r] != '0);
        walk_pend_nxt[t] |= owned[r] && (i_walk_nxt[r] != '0);
      end
      if (NUM_THREADS > 1) begin
        thread_rows_nxt[t] = count_rows(owned);
      end else begin
        thread_rows_nxt[t] = ROB_CNT_W'(ROB_ROWS) - free_cnt_nxt;
      end
      drop_rows_nxt[t] = count_rows(owned & ~marked);
      drop_free_nxt[t] = count_rows(free_nxt | marked);
    end
  end

  // count of the allocating thread's next row
  always_comb begin
    alloc_cnt = i_tail_cnt[0];
    for (int t = 1; t < NUM_THREADS; t++) begin
      if (i_alloc_tid == tid_t'(t)) begin
        alloc_cnt = i_tail_cnt[t];
      end
    end
  end

  // row state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      alloc_row_r <= '0;
      free_cnt_r <= ROB_CNT_W'(ROB_ROWS);
      thread_rows_r <= '0;
      drop_free_r <= '0;
      drop_rows_r <= '0;
      walk_pend_r <= '0;
    end else begin
      free_r <= free_nxt;
      alloc_row_r <= alloc_row_nxt;
      free_cnt_r <= free_cnt_nxt;
      thread_rows_r <= thread_rows_nxt;
      drop_free_r <= drop_free_nxt;
      drop_rows_r <= drop_rows_nxt;
      walk_pend_r <= walk_pend_nxt;
    end
  end

  // owner and row count, written at allocation through a clock gate per row; a free row's
  // owner is never read, so these carry no reset
  for (genvar r = 0; r < ROB_ROWS; r++) begin : g_row
    logic             row_clk;
    logic [CNT_W-1:0] cnt_r;

    wb_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (alloc_hit[r]),
        .i_test_en(1'b0),
        .o_gclk   (row_clk)
    );

    always_ff @(posedge row_clk) begin
      cnt_r <= alloc_cnt;
    end

    assign row_cnt_r[r] = cnt_r;

    if (NUM_THREADS > 1) begin : g_tid
      tid_t tid_r;

      always_ff @(posedge row_clk) begin
        tid_r <= i_alloc_tid;
      end

      assign row_tid_r[r] = tid_r;
    end else begin : g_one_thread
      assign row_tid_r[r] = '0;
    end
  end

  // outputs; the rows that a drop returns are counted free from the drop cycle, because
  // they can be allocated from the next one, so rename sees them in time for T2
  always_comb begin
    free_out = free_cnt_r;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_walk_drop[t]) begin
        free_out = drop_free_r[t];
      end
    end
  end


  always_comb begin
    o_alloc_row = alloc_row_r;
    o_free_rows = free_out - ROB_CNT_W'(i_alloc);
    o_free = free_r;
    o_free_cnt = free_cnt_r;
    o_busy = ~free_r;
    o_walk_pend = walk_pend_r;
    o_walk_pend_nxt = walk_pend_nxt;
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_thread_rows[t] = i_walk_drop[t] ? drop_rows_r[t] : thread_rows_r[t];
    end
    for (int r = 0; r < ROB_ROWS; r++) begin
      o_row_tid[r] = row_tid_r[r];
      o_row_cnt[r] = row_cnt_r[r];
    end
  end

`ifndef SYNTHESIS
  logic [ROB_CNT_W+THREAD_W-1:0] owned_total;

  always_comb begin
    owned_total = (ROB_CNT_W + THREAD_W)'(free_cnt_r);
    for (int t = 0; t < NUM_THREADS; t++) begin
      owned_total += (ROB_CNT_W + THREAD_W)'(thread_rows_r[t]);
    end
  end

  // counts against the masks
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_cnt_r == ROB_CNT_W'($countones(
      free_r
  )));

  a_rows_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owned_total == (ROB_CNT_W + THREAD_W)'(ROB_ROWS));

  // the next row to allocate is free whenever a row is
  a_alloc_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_r != '0) |-> free_r[alloc_row_r]);

  a_alloc_from_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> free_cnt_r != '0);

  // only a busy row empties, and a free row holds no walk mark
  a_empty_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_row_empty & free_r) == '0);

  for (genvar r = 0; r < ROB_ROWS; r++) begin : g_row_chk
    a_free_unmarked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_nxt[r] |-> (i_live_nxt[r] == '0) && (i_walk_nxt[r] == '0));
  end

  // rows that this cycle's retire leaves with walk marks only, which the drop counts miss
  logic [NUM_THREADS-1:0] marked_late;
  logic [NUM_THREADS-1:0] marked_late_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      marked_late[t] = 1'b0;
      for (int r = 0; r < ROB_ROWS; r++) begin
        marked_late[t] |= busy_nxt[r] && !alloc_hit[r] && (row_tid_r[r] == tid_t'(t)) &&
            (i_live_early[r] != '0) && (i_live_nxt[r] == '0) && (i_walk_nxt[r] != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marked_late_r <= '0;
    end else begin
      marked_late_r <= marked_late;
    end
  end

  a_drop_counts_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_walk_drop & marked_late_r) == '0);
`endif

endmodule
