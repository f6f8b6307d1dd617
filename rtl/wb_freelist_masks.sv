module wb_freelist_masks
  import wb_pkg::*;
#(
    parameter int PREGS = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation of this cycle
    input tid_t                         i_alloc_tid,
    input logic       [      PREGS-1:0] i_alloc_vec,
    input logic                         i_ckpt_alloc,
    input tid_t                         i_ckpt_alloc_tid,
    input ckpt_id_t                     i_ckpt_alloc_id,
    input logic       [      PREGS-1:0] i_ckpt_start_vec,
    input ckpt_mask_t [NUM_THREADS-1:0] i_ckpt_live,

    // releases
    input  logic                                  i_ckpt_restore,
    input  tid_t                                  i_ckpt_restore_tid,
    input  ckpt_id_t                              i_ckpt_restore_id,
    input  logic     [NUM_THREADS-1:0]            i_inflight_release,
    input  logic     [NUM_THREADS-1:0][PREGS-1:0] i_leave_vec,
    output logic     [      PREGS-1:0]            o_release
);

  typedef logic [PREGS-1:0] mask_t;

  mask_t [NUM_THREADS-1:0]               inflight_r;
  mask_t [NUM_THREADS-1:0]               inflight_nxt;
  mask_t [NUM_THREADS-1:0][NUM_CKPT-1:0] ckpt_r;
  mask_t [NUM_THREADS-1:0][NUM_CKPT-1:0] ckpt_nxt;
  mask_t [NUM_THREADS-1:0]               release_vec;

  // one set and one clear vector per thread, shared by all masks of the thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    ckpt_mask_t restore_sel;
    ckpt_mask_t start_sel;
    mask_t      restore_vec;
    mask_t      clear_vec;
    mask_t      set_vec;

    for (genvar c = 0; c < NUM_CKPT; c++) begin : g_sel
      assign restore_sel[c] = i_ckpt_restore && (int'(i_ckpt_restore_tid) == t) &&
          (int'(i_ckpt_restore_id) == c);
      assign start_sel[c] = i_ckpt_alloc && (int'(i_ckpt_alloc_tid) == t) &&
          (int'(i_ckpt_alloc_id) == c);
    end

    // restore reads one checkpoint mask of the thread, as an and-or select
    always_comb begin
      restore_vec = '0;
      for (int c = 0; c < NUM_CKPT; c++) begin
        restore_vec |= restore_sel[c] ? ckpt_r[t][c] : '0;
      end
    end

    assign release_vec[t]  = restore_vec | (i_inflight_release[t] ? inflight_r[t] : '0);
    assign clear_vec       = i_leave_vec[t] | release_vec[t];
    assign set_vec         = (int'(i_alloc_tid) == t) ? i_alloc_vec : '0;

    assign inflight_nxt[t] = (inflight_r[t] & ~clear_vec) | set_vec;

    // a new checkpoint starts with the lanes after its branch
    for (genvar c = 0; c < NUM_CKPT; c++) begin : g_ckpt
      assign ckpt_nxt[t][c] = start_sel[c] ? i_ckpt_start_vec : (ckpt_r[t][c] & ~clear_vec) | set_vec;
    end
  end

  always_comb begin
    o_release = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_release |= release_vec[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_nxt;
    end
  end

  // a mask is written whole when its checkpoint is taken and read only while
  // the checkpoint is live, so a dead mask keeps stale bits and needs no reset
  always_ff @(posedge i_clk) begin
    ckpt_r <= ckpt_nxt;
  end

`ifndef SYNTHESIS
  logic [PREGS-1:0] own_inflight;
  logic             inflight_disjoint;
  logic             ckpt_within;

  always_comb begin
    own_inflight      = '0;
    inflight_disjoint = 1'b1;
    ckpt_within       = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      inflight_disjoint &= (own_inflight & inflight_r[t]) == '0;
      own_inflight |= inflight_r[t];
      for (int c = 0; c < NUM_CKPT; c++) begin
        ckpt_within &= !i_ckpt_live[t][c] || ((ckpt_r[t][c] & ~inflight_r[t]) == '0);
      end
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
    i_ckpt_restore |-> i_ckpt_live[i_ckpt_restore_tid][i_ckpt_restore_id]);
`endif

endmodule
