module wb_freelist_masks
  import wb_pkg::*;
#(
    parameter  int PREGS     = 256,
    localparam int WORD_BITS = 32,
    localparam int NUM_WORDS = (PREGS + WORD_BITS - 1) / WORD_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation of this cycle, with the words whose parity it flips
    input tid_t                         i_alloc_tid,
    input logic       [      PREGS-1:0] i_alloc_vec,
    input logic       [  NUM_WORDS-1:0] i_alloc_flip,
    input logic                         i_ckpt_alloc,
    input tid_t                         i_ckpt_alloc_tid,
    input ckpt_id_t                     i_ckpt_alloc_id,
    input ckpt_mask_t [NUM_THREADS-1:0] i_ckpt_live,

    // releases
    input  logic                                      i_ckpt_restore,
    input  tid_t                                      i_ckpt_restore_tid,
    input  ckpt_id_t                                  i_ckpt_restore_id,
    input  logic     [NUM_THREADS-1:0]                i_inflight_release,
    input  logic     [NUM_THREADS-1:0][    PREGS-1:0] i_leave_vec,
    input  logic     [NUM_THREADS-1:0][NUM_WORDS-1:0] i_leave_flip,
    input  logic     [NUM_THREADS-1:0][NUM_WORDS-1:0] i_walk_flip,
    output logic     [      PREGS-1:0]                o_release,

    output logic       o_perr,
    output logic [4:0] o_perr_mask
);

  typedef logic [PREGS-1:0] mask_t;
  typedef logic [NUM_WORDS-1:0] word_par_t;

  function automatic word_par_t word_parity(mask_t vec);
    word_par_t par;
    par = '0;
    for (int i = 0; i < PREGS; i++) begin
      par[i/WORD_BITS] ^= vec[i];
    end
    return par;
  endfunction

  mask_t     [NUM_THREADS-1:0]               inflight_r;
  mask_t     [NUM_THREADS-1:0]               inflight_nxt;
  word_par_t [NUM_THREADS-1:0]               inflight_par_r;
  word_par_t [NUM_THREADS-1:0]               inflight_par_nxt;
  mask_t     [NUM_THREADS-1:0][NUM_CKPT-1:0] ckpt_r;
  mask_t     [NUM_THREADS-1:0][NUM_CKPT-1:0] ckpt_nxt;
  word_par_t [NUM_THREADS-1:0][NUM_CKPT-1:0] ckpt_par_r;
  word_par_t [NUM_THREADS-1:0][NUM_CKPT-1:0] ckpt_par_nxt;
  mask_t     [NUM_THREADS-1:0]               release_vec;
  logic      [NUM_THREADS-1:0]               restore_err;
  logic      [NUM_THREADS-1:0]               inflight_err;

  // one set and one clear vector per thread, shared by all masks of the thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    ckpt_mask_t restore_sel;
    ckpt_mask_t start_sel;
    ckpt_mask_t ckpt_bad;
    mask_t      restore_vec;
    word_par_t  restore_par;
    mask_t      clear_vec;
    mask_t      set_vec;
    word_par_t  set_flip;
    word_par_t  keep_flip;

    for (genvar c = 0; c < NUM_CKPT; c++) begin : g_sel
      assign restore_sel[c] = i_ckpt_restore && (int'(i_ckpt_restore_tid) == t) &&
          (int'(i_ckpt_restore_id) == c);
      assign start_sel[c] = i_ckpt_alloc && (int'(i_ckpt_alloc_tid) == t) &&
          (int'(i_ckpt_alloc_id) == c);
    end

    // restore reads one checkpoint mask of the thread, as an and-or select
    always_comb begin
      restore_vec = '0;
      restore_par = '0;
      for (int c = 0; c < NUM_CKPT; c++) begin
        restore_vec |= restore_sel[c] ? ckpt_r[t][c] : '0;
        restore_par |= restore_sel[c] ? ckpt_par_r[t][c] : '0;
      end
    end

    // checkpoint masks are checked from their flops and the restore only picks
    // a result, which keeps the parity tree off the path from the restore
    // select to the error hold
    for (genvar c = 0; c < NUM_CKPT; c++) begin : g_ckpt_chk
      assign ckpt_bad[c] = word_parity(ckpt_r[t][c]) != ckpt_par_r[t][c];
    end

    // errors count where the words are released
    assign restore_err[t] = (restore_sel & ckpt_bad) != '0;
    assign inflight_err[t] = i_inflight_release[t] && (word_parity(
        inflight_r[t]
    ) != inflight_par_r[t]);

    assign release_vec[t] = restore_vec | (i_inflight_release[t] ? inflight_r[t] : '0);
    assign clear_vec = i_leave_vec[t] | release_vec[t];
    assign set_vec = (int'(i_alloc_tid) == t) ? i_alloc_vec : '0;
    assign set_flip = (int'(i_alloc_tid) == t) ? i_alloc_flip : '0;

    assign inflight_nxt[t] = (inflight_r[t] & ~clear_vec) | set_vec;

    // parity follows the tags that enter and leave. a restored mask lies
    // within the in-flight mask and within every older checkpoint mask, so
    // those words flip by the restored word's own parity. a retiring register
    // is older than every live checkpoint and a walked one younger, so only
    // walk tags flip the checkpoint words
    assign keep_flip = restore_par ^ i_walk_flip[t] ^ set_flip;
    assign inflight_par_nxt[t] = i_inflight_release[t] ? set_flip :
        inflight_par_r[t] ^ restore_par ^ i_leave_flip[t] ^ set_flip;

    // a new checkpoint starts empty, because its branch ends the group
    for (genvar c = 0; c < NUM_CKPT; c++) begin : g_ckpt
      assign ckpt_nxt[t][c] = start_sel[c] ? '0 : (ckpt_r[t][c] & ~clear_vec) | set_vec;

      always_comb begin
        if (start_sel[c]) begin
          ckpt_par_nxt[t][c] = '0;
        end else if (i_inflight_release[t] || restore_sel[c]) begin
          ckpt_par_nxt[t][c] = set_flip;
        end else begin
          ckpt_par_nxt[t][c] = ckpt_par_r[t][c] ^ keep_flip;
        end
      end
    end
  end

  always_comb begin
    o_release = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_release |= release_vec[t];
    end
  end

  // masks are numbered per thread, checkpoints first and the in-flight mask last
  always_comb begin
    o_perr      = 1'b0;
    o_perr_mask = '0;
    for (int t = NUM_THREADS - 1; t >= 0; t--) begin
      if (inflight_err[t]) begin
        o_perr      = 1'b1;
        o_perr_mask = 5'(t * (NUM_CKPT + 1) + NUM_CKPT);
      end
      if (restore_err[t]) begin
        o_perr      = 1'b1;
        o_perr_mask = 5'(t * (NUM_CKPT + 1) + int'(i_ckpt_restore_id));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r     <= '0;
      inflight_par_r <= '0;
    end else begin
      inflight_r     <= inflight_nxt;
      inflight_par_r <= inflight_par_nxt;
    end
  end

  // a mask is written whole when its checkpoint is taken and read only while
  // the checkpoint is live, so a dead mask keeps stale bits and needs no reset
  always_ff @(posedge i_clk) begin
    ckpt_r     <= ckpt_nxt;
    ckpt_par_r <= ckpt_par_nxt;
  end

`ifndef SYNTHESIS
  logic [PREGS-1:0] own_inflight;
  logic             inflight_disjoint;
  logic             ckpt_within;
  logic             flips_match;
  logic             leave_apart;

  always_comb begin
    own_inflight = '0;
    inflight_disjoint = 1'b1;
    ckpt_within = 1'b1;
    leave_apart = 1'b1;
    flips_match = word_parity(i_alloc_vec) == i_alloc_flip;
    for (int t = 0; t < NUM_THREADS; t++) begin
      inflight_disjoint &= (own_inflight & inflight_r[t]) == '0;
      own_inflight |= inflight_r[t];
      flips_match &= word_parity(i_leave_vec[t]) == i_leave_flip[t];
      leave_apart &= (i_leave_vec[t] & release_vec[t]) == '0;
      for (int c = 0; c < NUM_CKPT; c++) begin
        ckpt_within &= !i_ckpt_live[t][c] || ((ckpt_r[t][c] & ~inflight_r[t]) == '0);
      end
    end
  end

  // a checkpoint still live after a restore holds the restored mask whole,
  // which the parity update of older masks relies on. a wrong-path checkpoint
  // saved in the cycle before the kill is swept a cycle after the restore, so
  // the check waits until the cycle after that
  ckpt_mask_t [NUM_THREADS-1:0] superset_r;
  ckpt_mask_t [NUM_THREADS-1:0] superset_late_r;
  logic       [NUM_THREADS-1:0] restored_r;
  logic       [NUM_THREADS-1:0] restored_late_r;
  logic                         after_restore_ok;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      restored_r[t] <= i_ckpt_restore && (int'(i_ckpt_restore_tid) == t) && !i_inflight_release[t];
      restored_late_r[t] <= restored_r[t] && !i_inflight_release[t];
      for (int c = 0; c < NUM_CKPT; c++) begin
        superset_r[t][c] <= ((release_vec[t] & ~ckpt_r[t][c]) == '0) ||
            (int'(i_ckpt_restore_id) == c) ||
            (i_ckpt_alloc && (int'(i_ckpt_alloc_tid) == t) && (int'(i_ckpt_alloc_id) == c));
        superset_late_r[t][c] <= superset_r[t][c] ||
            (i_ckpt_alloc && (int'(i_ckpt_alloc_tid) == t) && (int'(i_ckpt_alloc_id) == c));
      end
    end
  end

  always_comb begin
    after_restore_ok = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      after_restore_ok &= !restored_late_r[t] || ((i_ckpt_live[t] & ~superset_late_r[t]) == '0);
    end
  end

  a_inflight_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_disjoint);

  a_ckpt_within_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ckpt_within);

  a_alloc_not_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc_vec & own_inflight) == '0);

  a_restore_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_ckpt_restore || i_ckpt_live[i_ckpt_restore_tid][i_ckpt_restore_id]);

  a_flips_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flips_match);

  a_leave_not_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave_apart);

  a_live_after_restore_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) after_restore_ok);

  // restore check on the selected mask
  logic [NUM_THREADS-1:0] restore_err_view;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_restore_view
    assign restore_err_view[t] = (g_thread[t].restore_sel != '0) && (word_parity(
        g_thread[t].restore_vec
    ) != g_thread[t].restore_par);
  end

  a_restore_err_of_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restore_err == restore_err_view);
`endif

endmodule
