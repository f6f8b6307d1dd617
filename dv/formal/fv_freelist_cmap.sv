module fv_freelist_cmap
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        [   RETIRE_W-1:0] i_write,
    input retire_map_t [   RETIRE_W-1:0] i_retire,
    input logic        [     WALK_W-1:0] i_walk,
    input tid_t        [     WALK_W-1:0] i_walk_tid,
    input seq_t        [     WALK_W-1:0] i_walk_seq,
    input areg_t       [     WALK_W-1:0] i_walk_arch,
    input preg_t       [     WALK_W-1:0] i_walk_prev,
    input logic        [NUM_THREADS-1:0] i_walk_idle,
    input logic        [NUM_THREADS-1:0] i_copy,
    input tid_t                          i_watch_tid,
    input areg_t                         i_watch_arch
);

  preg_t [NUM_THREADS-1:0][ARCH_REGS-1:0] map;
  logic                                   perr;
  tid_t                                   perr_tid;
  areg_t                                  perr_arch;

  wb_freelist_cmap u_cmap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_write    (i_write),
      .i_retire   (i_retire),
      .i_walk     (i_walk),
      .i_walk_tid (i_walk_tid),
      .i_walk_seq (i_walk_seq),
      .i_walk_arch(i_walk_arch),
      .i_walk_prev(i_walk_prev),
      .i_walk_idle(i_walk_idle),
      .i_copy     (i_copy),
      .o_map      (map),
      .o_perr     (perr),
      .o_perr_tid (perr_tid),
      .o_perr_arch(perr_arch)
  );

  // seq distance below a quarter of the range, so wrapped order is total
  function automatic logic near(seq_t a, seq_t b);
    seq_t ab;
    seq_t ba;
    ab = a - b;
    ba = b - a;
    return ab[SEQ_W-1:SEQ_W-2] == '0 || ba[SEQ_W-1:SEQ_W-2] == '0;
  endfunction

  // one architectural register of one thread is followed, chosen at reset
  logic               started_r = 1'b0;
  tid_t               tid_r;
  areg_t              arch_r;
  preg_t              value_r;
  preg_t              value_nxt;
  logic               oldest_valid_r;
  logic               oldest_valid_nxt;
  seq_t               oldest_seq_r;
  seq_t               oldest_seq_nxt;
  logic               idle;
  logic  [WALK_W-1:0] hit;
  logic               lanes_ok;

  assign idle = i_walk_idle[tid_r];

  always_comb begin
    for (int j = 0; j < WALK_W; j++) begin
      hit[j] = i_walk[j] && i_walk_tid[j] == tid_r && i_walk_arch[j] == arch_r;
    end
  end

  // reference: retire writes in lane order, then the oldest walked entry
  always_comb begin
    value_nxt        = value_r;
    oldest_valid_nxt = oldest_valid_r && !idle;
    oldest_seq_nxt   = oldest_seq_r;
    for (int l = 0; l < RETIRE_W; l++) begin
      if (i_write[l] && i_retire[l].tid == tid_r && i_retire[l].arch == arch_r) begin
        value_nxt = i_retire[l].new_tag[PREG_W-1:0];
      end
    end
    for (int j = 0; j < WALK_W; j++) begin
      if (hit[j] && (!oldest_valid_nxt || seq_older(i_walk_seq[j], oldest_seq_nxt))) begin
        value_nxt        = i_walk_prev[j];
        oldest_valid_nxt = 1'b1;
        oldest_seq_nxt   = i_walk_seq[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r      <= 1'b1;
      tid_r          <= i_watch_tid;
      arch_r         <= i_watch_arch;
      value_r        <= preg_t'(ARCH_REGS * int'(i_watch_tid) + int'(i_watch_arch));
      oldest_valid_r <= 1'b0;
    end else begin
      value_r        <= value_nxt;
      oldest_valid_r <= oldest_valid_nxt;
      oldest_seq_r   <= oldest_seq_nxt;
    end
  end

  // walked entries of the register are distinct micro-ops near each other,
  // and lanes of one cycle come oldest first
  always_comb begin
    lanes_ok = 1'b1;
    for (int j = 0; j < WALK_W; j++) begin
      if (hit[j]) begin
        lanes_ok &= !oldest_valid_r || (near(
            i_walk_seq[j], oldest_seq_r
        ) && i_walk_seq[j] != oldest_seq_r);
        for (int k = j + 1; k < WALK_W; k++) begin
          lanes_ok &= !hit[k] ||
              (near(i_walk_seq[j], i_walk_seq[k]) && seq_older(i_walk_seq[j], i_walk_seq[k]));
        end
      end
    end
  end

  // caller duties: no retire of a walking thread, no walk of an idle one
  always_comb begin
    assume (started_r || !i_rst_n);
    if (started_r && i_rst_n) begin
      assume (int'(tid_r) < NUM_THREADS);
      assume (lanes_ok);
      for (int l = 0; l < RETIRE_W; l++) begin
        assume (!(i_write[l] && !i_walk_idle[i_retire[l].tid]));
      end
      for (int j = 0; j < WALK_W; j++) begin
        assume (!(i_walk[j] && i_walk_idle[i_walk_tid[j]]));
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      p_map_matches : assert (map[tid_r][arch_r] == value_r);
      p_oldest_tracked :
      assert (
          u_cmap.restored_view[tid_r][arch_r] == oldest_valid_r &&
          (!oldest_valid_r || u_cmap.restored_seq_view[tid_r][arch_r] == oldest_seq_r));
    end
  end

endmodule
