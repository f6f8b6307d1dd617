module wb_rat
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // rename group, D1
    input  logic                                 i_d1_valid,
    input  tid_t                                 i_d1_tid,
    input  seq_t                                 i_d1_seq,
    input  d1_lane_t [RENAME_W-1:0]              i_d1_lane,
    input  ptag_t    [RENAME_W-1:0]              i_new_tag,
    output ptag_t    [RENAME_W-1:0][NUM_SRC-1:0] o_src_tag,
    output logic     [RENAME_W-1:0][NUM_SRC-1:0] o_src_ready,
    output ptag_t    [RENAME_W-1:0]              o_prev_tag,

    // ready table read of the D2 group, beside the scheduler write
    input  ptag_t   [RENAME_W-1:0][NUM_SRC-1:0] i_d2_src_tag,
    output logic    [RENAME_W-1:0][NUM_SRC-1:0] o_d2_src_ready,
    output poison_t [RENAME_W-1:0][NUM_SRC-1:0] o_d2_src_poison,

    // checkpoints
    output logic                                       o_ckpt_alloc,
    output tid_t                                       o_ckpt_alloc_tid,
    output ckpt_id_t                                   o_ckpt_alloc_id,
    output logic       [     LANE_W-1:0]               o_ckpt_alloc_lane,
    output ckpt_mask_t [NUM_THREADS-1:0]               o_ckpt_valid,
    output seq_t       [NUM_THREADS-1:0][NUM_CKPT-1:0] o_ckpt_seq,
    input  logic                                       i_ckpt_read,
    input  tid_t                                       i_ckpt_read_tid,
    input  ckpt_id_t                                   i_ckpt_read_id,
    input  logic                                       i_ckpt_restore,
    input  tid_t                                       i_ckpt_restore_tid,
    input  ckpt_id_t                                   i_ckpt_restore_id,
    output logic                                       o_ckpt_bad,
    input  ckpt_mask_t [NUM_THREADS-1:0]               i_ckpt_free,

    // committed map copy
    input logic  [NUM_THREADS-1:0]                                 i_copy_commit,
    input ptag_t [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] i_cmap,

    // reverse walk, lane 0 oldest
    input logic                    i_walk_valid,
    input tid_t                    i_walk_tid,
    input walk_lane_t [WALK_W-1:0] i_walk_lane,

    // ready table
    input wake_t        [NUM_WAKE-1:0] i_wake,
    input poison_t                     i_poison_kill,
    input poison_t                     i_poison_clear,
    input poison_slot_t                i_poison_slot,
    input logic                        i_iss_err,

    output err_rpt_t o_err
);

  localparam int ROW_W = NUM_DOMAINS * ARCH_REGS * (PTAG_W + 1);
  localparam int CKPT_ROWS = NUM_THREADS * NUM_CKPT;
  localparam int CKPT_ROW_W = $clog2(CKPT_ROWS);
  localparam int NUM_RD = RENAME_W * NUM_SRC;

  function automatic ptag_t home_tag(int thread, logic domain, int arch);
    return {domain, PREG_W'(ARCH_REGS * thread + arch)};
  endfunction

  // the FP domain bit is dropped in a build without FP
  function automatic logic domain_of(logic fp);
    return FP_EN && fp;
  endfunction

  // without FP the domain bit of a stored tag is a constant zero
  function automatic ptag_t kept(ptag_t tag);
    return {FP_EN && tag[PREG_W], tag[PREG_W-1:0]};
  endfunction

  function automatic logic [CKPT_ROW_W-1:0] ckpt_row(tid_t tid, ckpt_id_t id);
    if (NUM_THREADS > 1) begin
      return CKPT_ROW_W'(int'(tid) * NUM_CKPT + int'(id));
    end
    return CKPT_ROW_W'(id);
  endfunction

  // Map reads select with a one-hot match per entry and an AND-OR, because the match is shared
  // by every bit of the tag and costs far less than a multiplexer tree per bit.
  function automatic ptag_t map_read(ptag_t [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] map,
                                     tid_t tid, logic domain, areg_t arch);
    ptag_t tag;
    tag = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        for (int a = 0; a < ARCH_REGS; a++) begin
          if (((NUM_THREADS == 1) || (tid == tid_t'(t))) && ((NUM_DOMAINS == 1) || (domain == 1'(d)))
              && (arch == areg_t'(a))) begin
            tag |= map[t][d][a];
          end
        end
      end
    end
    return tag;
  endfunction

  // binary search for the lowest set bit, the result is unused for an empty vector
  function automatic logic [4:0] lowest_set(logic [ARCH_REGS-1:0] vector);
    logic [15:0] half;
    logic [ 7:0] quarter;
    logic [ 3:0] eighth;
    logic [ 1:0] pair;
    logic [ 4:0] index;
    index[4] = ~|vector[15:0];
    half     = index[4] ? vector[31:16] : vector[15:0];
    index[3] = ~|half[7:0];
    quarter  = index[3] ? half[15:8] : half[7:0];
    index[2] = ~|quarter[3:0];
    eighth   = index[2] ? quarter[7:4] : quarter[3:0];
    index[1] = ~|eighth[1:0];
    pair     = index[1] ? eighth[3:2] : eighth[1:0];
    index[0] = pair[1] & ~pair[0];
    return index;
  endfunction

  // speculative maps
  ptag_t      [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] map_tag_r;
  ptag_t      [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] map_tag_nxt;
  logic       [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] map_par_r;
  logic       [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] map_par_nxt;
  logic       [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] map_err;

  // checkpoints
  ckpt_mask_t [NUM_THREADS-1:0]                                 ckpt_valid_r;
  ckpt_mask_t [NUM_THREADS-1:0]                                 ckpt_valid_nxt;
  seq_t       [NUM_THREADS-1:0][   NUM_CKPT-1:0]                ckpt_seq_r;
  seq_t       [NUM_THREADS-1:0][   NUM_CKPT-1:0]                ckpt_seq_nxt;
  tid_t                                                         restore_tid;
  logic                                                         restore_bad;
  logic                                                         restore_go;
  ptag_t      [NUM_DOMAINS-1:0][  ARCH_REGS-1:0]                save_tag;
  logic       [NUM_DOMAINS-1:0][  ARCH_REGS-1:0]                save_par;
  ptag_t      [NUM_DOMAINS-1:0][  ARCH_REGS-1:0]                restore_tag;
  logic       [NUM_DOMAINS-1:0][  ARCH_REGS-1:0]                restore_par;
  logic       [NUM_DOMAINS-1:0][  ARCH_REGS-1:0]                restore_err;

  // rename group decode
  tid_t                                                         d1_tid;
  logic       [   RENAME_W-1:0]                                 lane_dst;
  logic       [   RENAME_W-1:0]                                 lane_we;
  logic       [   RENAME_W-1:0]                                 lane_domain;
  areg_t      [   RENAME_W-1:0]                                 lane_arch;
  logic       [   RENAME_W-1:0]                                 lane_branch;
  logic       [   RENAME_W-1:0]                                 new_par;
  logic       [     LANE_W-1:0]                                 branch_lane;
  ckpt_mask_t                                                   ckpt_free_now;
  ckpt_id_t                                                     free_id;

  // walk decode
  tid_t                                                         walk_tid;
  logic       [     WALK_W-1:0]                                 walk_we;
  logic       [     WALK_W-1:0]                                 walk_domain;
  logic       [     WALK_W-1:0]                                 walk_par;

  // committed map parity
  logic       [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] cmap_par;

  // ready table reads
  ptag_t      [     NUM_RD-1:0]                                 rd_tag;
  logic       [     NUM_RD-1:0]                                 rd_ready;
  poison_t    [     NUM_RD-1:0]                                 rd_poison;

  assign d1_tid   = (NUM_THREADS > 1) ? i_d1_tid : '0;
  assign walk_tid = (NUM_THREADS > 1) ? i_walk_tid : '0;

  // lane decode
  always_comb begin
    for (int l = 0; l < RENAME_W; l++) begin
      lane_domain[l] = domain_of(i_d1_lane[l].uop.dst.fp);
      lane_arch[l] = i_d1_lane[l].uop.dst.idx;
      lane_dst[l]    = i_d1_valid && i_d1_lane[l].valid && i_d1_lane[l].uop.dst.valid
                       && (FP_EN || !i_d1_lane[l].uop.dst.fp);
      lane_we[l] = lane_dst[l] && i_d1_lane[l].map_we;
      lane_branch[l] = i_d1_valid && i_d1_lane[l].valid && (i_d1_lane[l].uop.cls == CL_BR);
    end
  end

  for (genvar l = 0; l < RENAME_W; l++) begin : g_new_par
    wb_parity #(
        .WIDTH(PTAG_W)
    ) u_par (
        .i_data  (kept(i_new_tag[l])),
        .o_parity(new_par[l])
    );
  end

  for (genvar l = 0; l < WALK_W; l++) begin : g_walk_par
    wb_parity #(
        .WIDTH(PTAG_W)
    ) u_par (
        .i_data  (kept(i_walk_lane[l].prev_tag)),
        .o_parity(walk_par[l])
    );
  end

  always_comb begin
    for (int l = 0; l < WALK_W; l++) begin
      walk_we[l]     = i_walk_valid && i_walk_lane[l].valid && (FP_EN || !i_walk_lane[l].fp);
      walk_domain[l] = domain_of(i_walk_lane[l].fp);
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_cmap_thread
    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_cmap_domain
      for (genvar a = 0; a < ARCH_REGS; a++) begin : g_cmap_arch
        wb_parity #(
            .WIDTH(PTAG_W)
        ) u_par (
            .i_data  (kept(i_cmap[t][d][a])),
            .o_parity(cmap_par[t][d][a])
        );
      end
    end
  end

  // source and previous mapping read
  for (genvar l = 0; l < RENAME_W; l++) begin : g_read_lane
    for (genvar s = 0; s < NUM_SRC; s++) begin : g_read_src
      aop_t  src;
      logic  is_x0;
      ptag_t map_tag;

      assign src   = i_d1_lane[l].uop.src[s];
      assign is_x0 = !src.fp && (src.idx == '0);

      // sources past INT_SRC_MAX are FP only
      if (s < INT_SRC_MAX) begin : g_any
        assign map_tag = map_read(map_tag_r, d1_tid, domain_of(src.fp), src.idx);
      end else if (FP_EN) begin : g_fp
        assign map_tag = map_read(map_tag_r, d1_tid, 1'(DOM_FP), src.idx);
      end else begin : g_none
        assign map_tag = '0;
      end

      // A bypassed source reads its producer's register in D2, which the allocation has
      // cleared. Only x0 and absent sources are ready without the table.
      always_comb begin
        o_src_tag[l][s]   = map_tag;
        o_src_ready[l][s] = !src.valid;
        if (i_d1_lane[l].src_hit[s]) begin
          o_src_tag[l][s] = i_new_tag[i_d1_lane[l].src_lane[s]];
        end else if (is_x0) begin
          o_src_tag[l][s]   = home_tag(int'(d1_tid), 1'b0, 0);
          o_src_ready[l][s] = 1'b1;
        end
      end

      assign rd_tag[l*NUM_SRC+s]   = i_d2_src_tag[l][s];
      assign o_d2_src_ready[l][s]  = rd_ready[l*NUM_SRC+s];
      assign o_d2_src_poison[l][s] = rd_poison[l*NUM_SRC+s];
    end

    assign o_prev_tag[l] = i_d1_lane[l].prev_hit ? i_new_tag[i_d1_lane[l].prev_lane] : map_read(
        map_tag_r, d1_tid, lane_domain[l], lane_arch[l]
    );
  end

  wb_rat_ready #(
      .NUM_RD(NUM_RD)
  ) u_ready (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (lane_dst),
      .i_alloc_tag   (i_new_tag),
      .i_wake        (i_wake),
      .i_poison_kill (i_poison_kill),
      .i_poison_clear(i_poison_clear),
      .i_poison_slot (i_poison_slot),
      .i_rd_tag      (rd_tag),
      .o_rd_ready    (rd_ready),
      .o_rd_poison   (rd_poison),
      .i_iss_err     (i_iss_err)
  );

  // checkpoint allocation
  always_comb begin
    branch_lane = '0;
    for (int l = 0; l < RENAME_W; l++) begin
      if (lane_branch[l]) begin
        branch_lane = LANE_W'(l);
      end
    end

    ckpt_free_now = ~ckpt_valid_r[d1_tid];
    free_id       = '0;
    for (int c = NUM_CKPT - 1; c >= 0; c--) begin
      if (ckpt_free_now[c]) begin
        free_id = ckpt_id_t'(c);
      end
    end
  end

  assign o_ckpt_alloc      = (|lane_branch) && (|ckpt_free_now);
  assign o_ckpt_alloc_tid  = d1_tid;
  assign o_ckpt_alloc_id   = free_id;
  assign o_ckpt_alloc_lane = branch_lane;
  assign o_ckpt_valid      = ckpt_valid_r;
  assign o_ckpt_seq        = ckpt_seq_r;

  // the branch ends its group, so the checkpoint takes the map after the group
  assign save_tag          = map_tag_nxt[d1_tid];
  assign save_par          = map_par_nxt[d1_tid];

  // Every build keeps the checkpoint rows in the macro, because the four rows of the reduced
  // build cost about 4,200 cells in flops.
  wb_ram_1r1w #(
      .DEPTH     (CKPT_ROWS),
      .WIDTH     (ROW_W),
      .MACRO_BITS(0)
  ) u_ckpt_ram (
      .i_clk  (i_clk),
      .i_we   (o_ckpt_alloc),
      .i_waddr(ckpt_row(d1_tid, free_id)),
      .i_wdata({save_par, save_tag}),
      .i_re   (i_ckpt_read),
      .i_raddr(ckpt_row(i_ckpt_read_tid, i_ckpt_read_id)),
      .o_rdata({restore_par, restore_tag})
  );

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ckpt_valid_nxt[t] = ckpt_valid_r[t] & ~i_ckpt_free[t];
    end
    ckpt_seq_nxt = ckpt_seq_r;
    if (o_ckpt_alloc) begin
      ckpt_valid_nxt[d1_tid][free_id] = 1'b1;
      ckpt_seq_nxt[d1_tid][free_id]   = i_d1_seq + seq_t'(branch_lane);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ckpt_valid_r <= '0;
      ckpt_seq_r   <= '0;
    end else begin
      ckpt_valid_r <= ckpt_valid_nxt;
      ckpt_seq_r   <= ckpt_seq_nxt;
    end
  end

  // The array is read in the resolution cycle, so the restore in the kill cycle finds a bad
  // checkpoint before the maps are written. The maps are then left alone for the walk.
  assign restore_tid = (NUM_THREADS > 1) ? i_ckpt_restore_tid : '0;
  assign restore_bad = |restore_err;
  assign restore_go  = i_ckpt_restore && !restore_bad;
  assign o_ckpt_bad  = i_ckpt_restore && restore_bad;

  // One write port per lane and thread, taken by the walk or by the rename of that thread, which
  // never meet. Rename writes only the last writer of each register, and a walk lane gives way
  // to an older lane of the same register, so at most one port writes an entry.
  logic  [NUM_THREADS-1:0][RENAME_W-1:0][ARCH_REGS-1:0] port_dec;
  logic  [NUM_THREADS-1:0][RENAME_W-1:0]                port_domain;
  ptag_t [NUM_THREADS-1:0][RENAME_W-1:0]                port_tag;
  logic  [NUM_THREADS-1:0][RENAME_W-1:0]                port_par;

  if (WALK_W != RENAME_W) begin : g_port_check
    $error("the map write ports are shared by rename and walk lanes");
  end

  logic [WALK_W-1:0] walk_first;

  always_comb begin
    for (int l = 0; l < WALK_W; l++) begin
      walk_first[l] = walk_we[l];
      for (int j = 0; j < l; j++) begin
        if (walk_we[j] && (walk_domain[j] == walk_domain[l])
            && (i_walk_lane[j].arch == i_walk_lane[l].arch)) begin
          walk_first[l] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int l = 0; l < RENAME_W; l++) begin
        if (i_walk_valid && (walk_tid == tid_t'(t))) begin
          for (int a = 0; a < ARCH_REGS; a++) begin
            port_dec[t][l][a] = walk_first[l] && (i_walk_lane[l].arch == areg_t'(a));
          end
          port_domain[t][l] = walk_domain[l];
          port_tag[t][l] = kept(i_walk_lane[l].prev_tag);
          port_par[t][l] = walk_par[l];
        end else begin
          for (int a = 0; a < ARCH_REGS; a++) begin
            port_dec[t][l][a] = lane_we[l] && (d1_tid == tid_t'(t)) && (lane_arch[l] == areg_t'(a));
          end
          port_domain[t][l] = lane_domain[l];
          port_tag[t][l] = kept(i_new_tag[l]);
          port_par[t][l] = new_par[l];
        end
      end
    end
  end

  // map update, later steps win: rename or walk, restore, copy
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        for (int a = 0; a < ARCH_REGS; a++) begin
          logic written;
          written = 1'b0;
          map_tag_nxt[t][d][a] = '0;
          map_par_nxt[t][d][a] = 1'b0;
          for (int l = 0; l < RENAME_W; l++) begin
            if (port_dec[t][l][a] && (port_domain[t][l] == 1'(d))) begin
              written = 1'b1;
              map_tag_nxt[t][d][a] |= port_tag[t][l];
              map_par_nxt[t][d][a] |= port_par[t][l];
            end
          end
          if (!written) begin
            map_tag_nxt[t][d][a] = map_tag_r[t][d][a];
            map_par_nxt[t][d][a] = map_par_r[t][d][a];
          end

          if (restore_go && (restore_tid == tid_t'(t))) begin
            map_tag_nxt[t][d][a] = restore_tag[d][a];
            map_par_nxt[t][d][a] = restore_par[d][a];
          end

          if (i_copy_commit[t]) begin
            map_tag_nxt[t][d][a] = kept(i_cmap[t][d][a]);
            map_par_nxt[t][d][a] = cmap_par[t][d][a];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          for (int a = 0; a < ARCH_REGS; a++) begin
            map_tag_r[t][d][a] <= home_tag(t, 1'(d), a);
            map_par_r[t][d][a] <= ^home_tag(t, 1'(d), a);
          end
        end
      end
    end else begin
      map_tag_r <= map_tag_nxt;
      map_par_r <= map_par_nxt;
    end
  end

  // parity checks
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_chk_thread
    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_chk_domain
      for (genvar a = 0; a < ARCH_REGS; a++) begin : g_chk_arch
        wb_parity_chk #(
            .WIDTH(PTAG_W)
        ) u_chk (
            .i_data  (map_tag_r[t][d][a]),
            .i_parity(map_par_r[t][d][a]),
            .o_err   (map_err[t][d][a])
        );
      end
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_restore_chk_domain
    for (genvar a = 0; a < ARCH_REGS; a++) begin : g_restore_chk_arch
      wb_parity_chk #(
          .WIDTH(PTAG_W)
      ) u_chk (
          .i_data  (restore_tag[d][a]),
          .i_parity(restore_par[d][a]),
          .o_err   (restore_err[d][a])
      );
    end
  end

  // error report, a checkpoint read error first because it lasts one cycle
  always_comb begin
    tid_t err_tid;
    logic err_domain;
    logic map_bad;

    err_tid    = '0;
    err_domain = 1'b0;
    map_bad    = 1'b0;
    for (int t = NUM_THREADS - 1; t >= 0; t--) begin
      for (int d = NUM_DOMAINS - 1; d >= 0; d--) begin
        if (|map_err[t][d]) begin
          err_tid    = tid_t'(t);
          err_domain = 1'(d);
          map_bad    = 1'b1;
        end
      end
    end

    o_err = '0;
    if (o_ckpt_bad) begin
      o_err.valid     = 1'b1;
      o_err.src       = ES_CKPT;
      o_err.index     = 8'(i_ckpt_restore_id);
      o_err.tid_known = 1'b1;
      o_err.tid       = restore_tid;
    end else if (map_bad) begin
      o_err.valid     = 1'b1;
      o_err.src       = ES_SPEC_MAP;
      o_err.index     = {2'b00, err_domain, lowest_set(map_err[err_tid][domain_of(err_domain)])};
      o_err.tid_known = 1'b1;
      o_err.tid       = err_tid;
    end
  end

  // the payload of a lane passes through dispatch, not here
  // verilator lint_off UNUSEDSIGNAL
  logic unused_lane;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_lane = ^{i_d1_lane, i_kill};

`ifndef SYNTHESIS
  for (genvar l = 0; l < RENAME_W; l++) begin : g_assert_lane
    for (genvar s = 0; s < NUM_SRC; s++) begin : g_assert_src
      a_src_bypass_older :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_d1_valid && i_d1_lane[l].valid && i_d1_lane[l].src_hit[s]
          |-> (int'(i_d1_lane[l].src_lane[s]) < l));
    end

    a_prev_bypass_older :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_d1_valid && i_d1_lane[l].valid && i_d1_lane[l].prev_hit
        |-> (int'(i_d1_lane[l].prev_lane) < l));

    a_map_we_has_dst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_d1_valid && i_d1_lane[l].valid && i_d1_lane[l].map_we
        |-> i_d1_lane[l].uop.dst.valid);

    a_no_x0_rename :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_dst[l] |-> (lane_domain[l] || (lane_arch[l] != '0)));
  end

  for (genvar l = 0; l < RENAME_W; l++) begin : g_assert_fp_src
    for (genvar s = INT_SRC_MAX; s < NUM_SRC; s++) begin : g_src
      a_late_source_fp :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_d1_valid && i_d1_lane[l].valid && i_d1_lane[l].uop.src[s].valid
          |-> i_d1_lane[l].uop.src[s].fp);
    end
  end

  for (genvar l = 0; l < WALK_W; l++) begin : g_assert_walk
    a_no_x0_walk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_we[l] |-> (domain_of(
        i_walk_lane[l].fp
    ) || (i_walk_lane[l].arch != '0)));
  end

  for (genvar l = 0; l < RENAME_W; l++) begin : g_assert_writer
    for (genvar m = l + 1; m < RENAME_W; m++) begin : g_pair
      a_one_writer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          lane_we[l] && lane_we[m] && (lane_domain[l] == lane_domain[m])
          |-> (lane_arch[l] != lane_arch[m]));
    end
  end

  // the entry takes the OR of the ports that write it
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert_port_thread
    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
      for (genvar a = 0; a < ARCH_REGS; a++) begin : g_arch
        logic [RENAME_W-1:0] writers;

        for (genvar l = 0; l < RENAME_W; l++) begin : g_lane
          assign writers[l] = port_dec[t][l][a] && (port_domain[t][l] == 1'(d));
        end

        a_one_port_per_entry :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(writers));
      end
    end
  end

  a_one_branch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_branch));

  for (genvar l = 0; l < RENAME_W; l++) begin : g_assert_group_end
    for (genvar m = l + 1; m < RENAME_W; m++) begin : g_later
      a_branch_ends_group :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          lane_branch[l] |-> !i_d1_lane[m].valid);
    end
  end

  a_alloc_free_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ckpt_alloc |-> !ckpt_valid_r[d1_tid][free_id]);

  a_restore_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ckpt_restore |-> ckpt_valid_r[i_ckpt_restore_tid][i_ckpt_restore_id]);

  a_restore_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ckpt_restore |-> i_ckpt_free[i_ckpt_restore_tid][i_ckpt_restore_id]);

  a_restore_with_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ckpt_restore |-> i_kill[i_ckpt_restore_tid].valid);

  a_no_rename_during_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ckpt_restore |-> !(i_d1_valid && (d1_tid == restore_tid)));

  // the restore uses the row that was read in the cycle before
  a_restore_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ckpt_restore |-> $past(
      i_ckpt_read
  ) && ($past(
      i_ckpt_read_tid
  ) == i_ckpt_restore_tid) && ($past(
      i_ckpt_read_id
  ) == i_ckpt_restore_id));

  a_no_copy_during_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ckpt_restore |-> !i_copy_commit[restore_tid]);

  a_no_rename_during_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_valid |-> !(i_d1_valid && (d1_tid == walk_tid)));

  a_no_rename_during_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_d1_valid |-> !i_copy_commit[d1_tid]);

  a_ckpt_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ckpt_restore |-> (int'(i_ckpt_restore_id) < NUM_CKPT));
`endif

endmodule
