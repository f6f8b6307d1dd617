module wb_freelist_cmap
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // retire lanes of this domain, later lanes win
    input logic        [RETIRE_W-1:0] i_write,
    input retire_map_t [RETIRE_W-1:0] i_retire,

    // rollback walk lanes, oldest lane first
    input logic  [     WALK_W-1:0] i_walk,
    input tid_t  [     WALK_W-1:0] i_walk_tid,
    input seq_t  [     WALK_W-1:0] i_walk_seq,
    input areg_t [     WALK_W-1:0] i_walk_arch,
    input preg_t [     WALK_W-1:0] i_walk_prev,
    input logic  [NUM_THREADS-1:0] i_walk_idle,

    // the copy into the speculative map reads the whole thread
    input  logic  [NUM_THREADS-1:0]                i_copy,
    output preg_t [NUM_THREADS-1:0][ARCH_REGS-1:0] o_map,

    output logic  o_perr,
    output tid_t  o_perr_tid,
    output areg_t o_perr_arch
);

  preg_t [NUM_THREADS-1:0][ARCH_REGS-1:0] map_r;
  logic  [NUM_THREADS-1:0][ARCH_REGS-1:0] par_r;
  logic  [NUM_THREADS-1:0][ARCH_REGS-1:0] entry_err;
  logic  [     WALK_W-1:0]                walk_wins;

`ifndef SYNTHESIS
  // restore state for the ownership check one level up
  logic [NUM_THREADS-1:0][ARCH_REGS-1:0] restored_view;
  seq_t [NUM_THREADS-1:0][ARCH_REGS-1:0] restored_seq_view;
`endif

  // the walk buffer is scanned oldest first, so a lane restores only if no
  // older entry did; the in-place walk of one-thread builds reads from the
  // tail, where every later lane and cycle is older and simply overwrites
  if (NUM_THREADS > 1) begin : g_order
    logic [NUM_THREADS-1:0][ARCH_REGS-1:0] restored_r;
    logic [NUM_THREADS-1:0][ARCH_REGS-1:0] restored_nxt;
    seq_t [NUM_THREADS-1:0][ARCH_REGS-1:0] restored_seq_r;
    seq_t [NUM_THREADS-1:0][ARCH_REGS-1:0] restored_seq_nxt;

    for (genvar j = 0; j < WALK_W; j++) begin : g_wins
      assign walk_wins[j] = i_walk[j] && (!restored_r[i_walk_tid[j]][i_walk_arch[j]] || seq_older(
          i_walk_seq[j], restored_seq_r[i_walk_tid[j]][i_walk_arch[j]]
      ));
    end

    always_comb begin
      restored_nxt     = restored_r;
      restored_seq_nxt = restored_seq_r;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_walk_idle[t]) begin
          restored_nxt[t] = '0;
        end
      end
      for (int j = WALK_W - 1; j >= 0; j--) begin
        if (walk_wins[j]) begin
          restored_nxt[i_walk_tid[j]][i_walk_arch[j]]     = 1'b1;
          restored_seq_nxt[i_walk_tid[j]][i_walk_arch[j]] = i_walk_seq[j];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        restored_r <= '0;
      end else begin
        restored_r <= restored_nxt;
      end
    end

    // a restored sequence number is read only behind its valid bit
    always_ff @(posedge i_clk) begin
      restored_seq_r <= restored_seq_nxt;
    end

`ifndef SYNTHESIS
    assign restored_view     = restored_r;
    assign restored_seq_view = restored_seq_r;
`endif
  end else begin : g_order
    assign walk_wins = i_walk;

`ifndef SYNTHESIS
    assign restored_view     = '0;
    assign restored_seq_view = '0;
`endif
  end

  // two threads may walk and retire in the same cycle, each on its own map
  if (NUM_THREADS > 1) begin : g_write
    preg_t [NUM_THREADS-1:0][ARCH_REGS-1:0] map_nxt;
    logic  [NUM_THREADS-1:0][ARCH_REGS-1:0] par_nxt;
    logic  [   RETIRE_W-1:0]                write_par;
    logic  [     WALK_W-1:0]                walk_par;

    for (genvar l = 0; l < RETIRE_W; l++) begin : g_lane
      wb_parity #(
          .WIDTH(PREG_W)
      ) u_write_par (
          .i_data  (i_retire[l].new_tag[PREG_W-1:0]),
          .o_parity(write_par[l])
      );
    end

    for (genvar j = 0; j < WALK_W; j++) begin : g_walk
      wb_parity #(
          .WIDTH(PREG_W)
      ) u_walk_par (
          .i_data  (i_walk_prev[j]),
          .o_parity(walk_par[j])
      );
    end

    always_comb begin
      map_nxt = map_r;
      par_nxt = par_r;
      // younger lanes first, so the oldest winning lane is written last
      for (int j = WALK_W - 1; j >= 0; j--) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (walk_wins[j] && (int'(i_walk_tid[j]) == t || NUM_THREADS == 1)) begin
            map_nxt[t][i_walk_arch[j]] = i_walk_prev[j];
            par_nxt[t][i_walk_arch[j]] = walk_par[j];
          end
        end
      end

      // retire writes come last because their enables are late; a thread never
      // retires while it walks, so the order never changes a value
      for (int l = 0; l < RETIRE_W; l++) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (i_write[l] && (int'(i_retire[l].tid) == t)) begin
            map_nxt[t][i_retire[l].arch] = i_retire[l].new_tag[PREG_W-1:0];
            par_nxt[t][i_retire[l].arch] = write_par[l];
          end
        end
      end
    end

    // identity at reset, arch i of thread t at index 32*t+i
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          for (int a = 0; a < ARCH_REGS; a++) begin
            map_r[t][a] <= preg_t'(ARCH_REGS * t + a);
            par_r[t][a] <= ^(PREG_W'(ARCH_REGS * t + a));
          end
        end
      end else begin
        map_r <= map_nxt;
        par_r <= par_nxt;
      end
    end
  end else begin : g_write
    logic  [RETIRE_W-1:0] lane_en;
    areg_t [RETIRE_W-1:0] lane_arch;
    preg_t [RETIRE_W-1:0] lane_tag;
    logic  [RETIRE_W-1:0] lane_par;

    // the only thread never retires while it walks, so walk and retire share
    // four lanes; walk lanes go in reverse so that the last lane wins in both
    always_comb begin
      for (int l = 0; l < RETIRE_W; l++) begin
        if (!i_walk_idle[0]) begin
          lane_en[l]   = walk_wins[WALK_W-1-l];
          lane_arch[l] = i_walk_arch[WALK_W-1-l];
          lane_tag[l]  = i_walk_prev[WALK_W-1-l];
        end else begin
          lane_en[l]   = i_write[l];
          lane_arch[l] = i_retire[l].arch;
          lane_tag[l]  = i_retire[l].new_tag[PREG_W-1:0];
        end
      end
    end

    for (genvar l = 0; l < RETIRE_W; l++) begin : g_lane
      wb_parity #(
          .WIDTH(PREG_W)
      ) u_lane_par (
          .i_data  (lane_tag[l]),
          .o_parity(lane_par[l])
      );
    end

    // an entry takes the last lane that writes it through its own clock gate,
    // so no entry needs a hold multiplexer
    for (genvar a = 0; a < ARCH_REGS; a++) begin : g_entry
      logic  [RETIRE_W-1:0] hit;
      logic  [RETIRE_W-1:0] last;
      preg_t                tag;
      logic                 par;
      logic                 entry_en;
      preg_t                map_q;
      logic                 par_q;

      always_comb begin
        tag = '0;
        par = 1'b0;
        for (int l = 0; l < RETIRE_W; l++) begin
          hit[l] = lane_en[l] && (lane_arch[l] == areg_t'(a));
        end
        for (int l = 0; l < RETIRE_W; l++) begin
          last[l] = hit[l] && ((hit >> (l + 1)) == '0);
          tag |= last[l] ? lane_tag[l] : '0;
          par |= last[l] && lane_par[l];
        end
      end

      assign entry_en = !i_rst_n || (hit != '0);

`ifdef WB_FORMAL_SMALL
      // the domain proof has one clock, so the gate becomes a flop enable there
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          map_q <= preg_t'(a);
          par_q <= ^(PREG_W'(a));
        end else if (entry_en) begin
          map_q <= tag;
          par_q <= par;
        end
      end
`else
      logic entry_clk;

      wb_clk_gate u_gate (
          .i_clk    (i_clk),
          .i_en     (entry_en),
          .i_test_en(1'b0),
          .o_gclk   (entry_clk)
      );

      // identity at reset, which the gate lets through
      always_ff @(posedge entry_clk) begin
        if (!i_rst_n) begin
          map_q <= preg_t'(a);
          par_q <= ^(PREG_W'(a));
        end else begin
          map_q <= tag;
          par_q <= par;
        end
      end
`endif

      assign map_r[0][a] = map_q;
      assign par_r[0][a] = par_q;
    end

    logic unused_lanes;
    assign unused_lanes = ^{i_walk_tid, i_walk_seq, i_retire[0].tid};
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar a = 0; a < ARCH_REGS; a++) begin : g_arch
      wb_parity_chk #(
          .WIDTH(PREG_W)
      ) u_entry_chk (
          .i_data  (map_r[t][a]),
          .i_parity(par_r[t][a]),
          .o_err   (entry_err[t][a])
      );
    end
  end

  always_comb begin
    o_perr      = 1'b0;
    o_perr_tid  = '0;
    o_perr_arch = '0;
    for (int t = NUM_THREADS - 1; t >= 0; t--) begin
      for (int a = ARCH_REGS - 1; a >= 0; a--) begin
        if (i_copy[t] && entry_err[t][a]) begin
          o_perr      = 1'b1;
          o_perr_tid  = tid_t'(t);
          o_perr_arch = areg_t'(a);
        end
      end
    end
  end

  assign o_map = map_r;

`ifndef SYNTHESIS
  logic walk_retire_clash;

  always_comb begin
    walk_retire_clash = 1'b0;
    for (int l = 0; l < RETIRE_W; l++) begin
      for (int j = 0; j < WALK_W; j++) begin
        walk_retire_clash |= i_write[l] && i_walk[j] && (i_retire[l].tid == i_walk_tid[j]);
      end
    end
  end

  a_no_retire_while_walking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_retire_clash);

  // reference restore, the oldest entry walked since the thread left idle
  logic  [NUM_THREADS-1:0][ARCH_REGS-1:0] ref_valid_r;
  logic  [NUM_THREADS-1:0][ARCH_REGS-1:0] ref_valid_nxt;
  seq_t  [NUM_THREADS-1:0][ARCH_REGS-1:0] ref_seq_r;
  seq_t  [NUM_THREADS-1:0][ARCH_REGS-1:0] ref_seq_nxt;
  preg_t [NUM_THREADS-1:0][ARCH_REGS-1:0] ref_prev_r;
  preg_t [NUM_THREADS-1:0][ARCH_REGS-1:0] ref_prev_nxt;
  logic                                   restore_ok;

  always_comb begin
    ref_valid_nxt = ref_valid_r;
    ref_seq_nxt   = ref_seq_r;
    ref_prev_nxt  = ref_prev_r;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_walk_idle[t]) begin
        ref_valid_nxt[t] = '0;
      end
    end
    for (int j = 0; j < WALK_W; j++) begin
      tid_t  tid;
      areg_t arch;
      tid  = (NUM_THREADS > 1) ? i_walk_tid[j] : '0;
      arch = i_walk_arch[j];
      if (i_walk[j] && (!ref_valid_nxt[tid][arch] || seq_older(
              i_walk_seq[j], ref_seq_nxt[tid][arch]
          ))) begin
        ref_valid_nxt[tid][arch] = 1'b1;
        ref_seq_nxt[tid][arch]   = i_walk_seq[j];
        ref_prev_nxt[tid][arch]  = i_walk_prev[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_valid_r <= '0;
    end else begin
      ref_valid_r <= ref_valid_nxt;
    end
    ref_seq_r  <= ref_seq_nxt;
    ref_prev_r <= ref_prev_nxt;
  end

  // a flipped entry is left to the parity check
  always_comb begin
    restore_ok = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        restore_ok &= !ref_valid_r[t][a] || entry_err[t][a] || (map_r[t][a] == ref_prev_r[t][a]);
      end
    end
  end

  a_walk_restores_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restore_ok);
`endif

endmodule
