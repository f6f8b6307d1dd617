module fv_freelist_pool
  import wb_pkg::*;
#(
    parameter int PREGS = 48
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [RENAME_W-1:0] i_alloc,
    input logic  [   PREGS-1:0] i_free,
    input logic  [   PREGS-1:0] i_release,
    input preg_t                i_watch
);

  localparam int QUEUE_DEPTH = 8;
  localparam int COMMITTED = ARCH_REGS * NUM_THREADS;
  localparam int REFILL_BOUND = 4;

  typedef logic [3:0] count_t;

  preg_t [RENAME_W-1:0] tag;
  logic  [         2:0] avail;
  logic                 perr;
  logic  [         5:0] perr_index;
  logic                 perr_queue;
  logic                 ptr_err;

  wb_freelist_pool #(
      .PREGS(PREGS)
  ) u_pool (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_alloc     (i_alloc),
      .o_tag       (tag),
      .o_avail     (avail),
      .i_free      (i_free),
      .i_release   (i_release),
      .o_perr      (perr),
      .o_perr_index(perr_index),
      .o_perr_queue(perr_queue),
      .o_ptr_err   (ptr_err)
  );

  // one register is followed, chosen freely at reset
  logic started_r = 1'b0;
  preg_t watch_r;
  logic outside_r;
  logic outside_nxt;
  logic [2:0] avail_r;
  logic returned;
  count_t alloc_count;
  count_t alloc_hits;
  count_t pool_hits;
  logic pool_ready;
  count_t ready_r;
  logic [QUEUE_DEPTH-1:0] queue_live;

  always_comb begin
    alloc_count = '0;
    alloc_hits  = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      alloc_count += count_t'(i_alloc[l]);
      alloc_hits += count_t'(i_alloc[l] && tag[l] == watch_r);
    end
    returned    = i_free[watch_r] || i_release[watch_r];
    outside_nxt = (outside_r && !returned) || (alloc_hits != '0);
  end

  // copies of the register held by the pool
  always_comb begin
    pool_hits = count_t'(u_pool.free_r[watch_r]);
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      queue_live[e] = {1'b0, 3'(e) - u_pool.head_r} < u_pool.count_r;
      pool_hits += count_t'(queue_live[e] && u_pool.queue_r[e] == watch_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b1;
      watch_r   <= i_watch;
      outside_r <= int'(i_watch) < COMMITTED;
      avail_r   <= 3'(RENAME_W);
      ready_r   <= '0;
    end else begin
      outside_r <= outside_nxt;
      avail_r   <= avail;
      if (!pool_ready) begin
        ready_r <= '0;
      end else if (ready_r < count_t'(REFILL_BOUND - 1)) begin
        ready_r <= ready_r + 4'd1;
      end
    end
  end

  // cycles without allocation while the pool holds a full group
  assign pool_ready = alloc_count == '0 && $countones(
      u_pool.free_r
  ) + int'(u_pool.count_r) >= RENAME_W;

  // caller duties
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (int'(watch_r) < PREGS);
      assume (alloc_count <= count_t'(avail_r));
      assume (!returned || outside_r);
      assume (!(i_free[watch_r] && i_release[watch_r]));
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      p_alloc_owned : assert (alloc_hits == '0 || (!outside_r && alloc_hits == 4'd1));
      p_one_owner : assert (pool_hits == count_t'(!outside_r));
      p_count_bound : assert (u_pool.count_r <= 4'(QUEUE_DEPTH));
      p_ptr_parity : assert (!ptr_err);
      p_refill_bound :
      assert (!(pool_ready && ready_r == count_t'(REFILL_BOUND - 1)) || avail == 3'(RENAME_W));
      p_refill_step : assert (u_pool.count_r >= ready_r);
      p_avail :
      assert (int'(avail_r) == ((int'(u_pool.count_r) > RENAME_W) ? RENAME_W : int'(u_pool.count_r)));
    end
  end

endmodule
