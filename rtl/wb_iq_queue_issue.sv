module wb_iq_queue_issue
  import wb_pkg::*;
#(
    parameter  int                 DEPTH   = IQ_INT_DEPTH,
    localparam int                 NUM_SEL = 2,
    parameter  logic [NUM_SEL-1:0] PC_READ = '1,
    parameter  int                 NUM_WR  = RENAME_W,
    localparam int                 IDX_W   = $clog2(DEPTH),
    localparam int                 WR_W    = (NUM_WR > 1) ? $clog2(NUM_WR) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t  [NUM_THREADS-1:0] i_kill,
    input poison_t                   i_poison_kill,
    input poison_t                   i_poison_clear,

    // packet registers load with valid low
    input logic i_iss_hold,

    // entries with the lane and its parity bit, and the payload row of each lane's RAM read
    // in the select cycle
    input iq_int_sched_t   [  DEPTH-1:0]             i_sched,
    input logic            [  DEPTH-1:0][    WR_W:0] i_lane,
    input iq_int_payload_t [NUM_SEL-1:0][NUM_WR-1:0] i_lane_payload,

    // select cycle, fields read through the grant
    input logic       [NUM_SEL-1:0][DEPTH-1:0] i_grant,
    input logic       [NUM_SEL-1:0]            i_sel_live,
    input logic       [NUM_SEL-1:0]            i_sel_hit,
    input logic       [NUM_SEL-1:0]            i_sel_dirty,
    input poison_t    [NUM_SEL-1:0]            i_sel_poison,
    input tid_t       [NUM_SEL-1:0]            i_sel_tid,
    input seq_t       [NUM_SEL-1:0]            i_sel_seq,
    input uop_class_e [NUM_SEL-1:0]            i_sel_cls,
    input rob_idx_t   [NUM_SEL-1:0]            i_sel_rob,
    input ptag_t      [NUM_SEL-1:0]            i_sel_dst,
    input logic       [NUM_SEL-1:0]            i_sel_state,

    // payload read cycle, the pc read in the select cycle, taken only by the PC_READ ports
    /* verilator lint_off UNUSEDSIGNAL */
    input vaddr_t [NUM_SEL-1:0] i_rd_pc,
    /* verilator lint_on UNUSEDSIGNAL */

    // held entries that the payload and packet stages free, release or cancel
    output logic [DEPTH-1:0] o_free,
    output logic [DEPTH-1:0] o_held_end,
    output logic [DEPTH-1:0] o_cancel,

    // payload read cycle
    output logic [NUM_SEL-1:0] o_rd_drop,

    // issue packet cycle
    output logic     [NUM_SEL-1:0] o_iss_valid,
    output iss_pkt_t [NUM_SEL-1:0] o_iss_pkt,
    output poison_t  [NUM_SEL-1:0] o_iss_poison,
    output logic     [NUM_SEL-1:0] o_iss_cancel,
    output logic                   o_iss_err,
    output logic                   o_err,
    output logic     [    IDX_W:0] o_err_index
);

  localparam int LOW_W = SEQ_W - 1;
  localparam int TREE_W = 2 ** $clog2(LOW_W);

  // The same test as kill_hit, written as a compare tree on the low bits with the top bit
  // taken last, because the kill number arrives late and the issue valid leaves the unit.
  function automatic logic kill_covers(ikill_t [NUM_THREADS-1:0] kill, tid_t tid, seq_t seq);
    logic hit;
    hit = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [TREE_W-1:0] above;
      logic [TREE_W-1:0] same;
      logic              covered;
      above = '0;
      same  = '1;
      for (int b = 0; b < LOW_W; b++) begin
        above[b] = seq[b] && !kill[t].seq[b];
        same[b]  = seq[b] == kill[t].seq[b];
      end
      for (int w = TREE_W / 2; w >= 1; w /= 2) begin
        for (int i = 0; i < w; i++) begin
          above[i] = above[2*i+1] || (same[2*i+1] && above[2*i]);
          same[i]  = same[2*i+1] && same[2*i];
        end
      end
      covered = (seq[LOW_W] ^ kill[t].seq[LOW_W]) ? !above[0] : (above[0] || same[0]);
      hit |= (tid == tid_t'(t)) && kill[t].valid && covered;
    end
    return hit;
  endfunction

  // payload read stage
  logic            [NUM_SEL-1:0]             rd_valid_r;
  logic            [NUM_SEL-1:0]             rd_held_r;
  logic            [NUM_SEL-1:0][ DEPTH-1:0] rd_grant_r;
  logic            [NUM_SEL-1:0][    WR_W:0] rd_lane;
  logic            [NUM_SEL-1:0][NUM_WR-1:0] rd_lane_sel;
  logic            [NUM_SEL-1:0][ IDX_W-1:0] rd_index_r;
  poison_t         [NUM_SEL-1:0]             rd_poison_r;
  tid_t            [NUM_SEL-1:0]             rd_tid_r;
  seq_t            [NUM_SEL-1:0]             rd_seq_r;
  uop_class_e      [NUM_SEL-1:0]             rd_cls_r;
  rob_idx_t        [NUM_SEL-1:0]             rd_rob_r;
  ptag_t           [NUM_SEL-1:0]             rd_dst_r;
  logic            [NUM_SEL-1:0]             rd_state_r;
  iq_int_sched_t   [NUM_SEL-1:0]             rd_sched;
  iq_int_payload_t [NUM_SEL-1:0]             rd_payload;
  logic            [NUM_SEL-1:0]             rd_par_err;
  logic            [NUM_SEL-1:0]             rd_killed;
  logic            [NUM_SEL-1:0]             rd_hit;
  logic            [NUM_SEL-1:0]             rd_dirty;

  // packet stage
  logic            [NUM_SEL-1:0]             pkt_valid_r;
  logic            [NUM_SEL-1:0]             pkt_held_r;
  logic            [NUM_SEL-1:0][ DEPTH-1:0] pkt_grant_r;
  iss_pkt_t        [NUM_SEL-1:0]             pkt_r;
  vaddr_t          [NUM_SEL-1:0]             pkt_pc;
  poison_t         [NUM_SEL-1:0]             pkt_poison_r;
  logic            [NUM_SEL-1:0]             pkt_hit;
  logic            [NUM_SEL-1:0]             cancel_r;

  // payload read, the cycle after select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
      rd_held_r  <= '0;
    end else begin
      rd_valid_r <= i_sel_live & ~i_sel_hit;
      rd_held_r  <= i_sel_live & ~i_sel_hit & i_sel_dirty;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEL; p++) begin
      rd_grant_r[p]  <= i_grant[p];
      rd_index_r[p]  <= IDX_W'(onehot_index(ONEHOT_MAX'(i_grant[p])));
      rd_poison_r[p] <= i_sel_poison[p] & ~i_poison_clear;
      rd_tid_r[p]    <= i_sel_tid[p];
      rd_seq_r[p]    <= i_sel_seq[p];
      rd_cls_r[p]    <= i_sel_cls[p];
      rd_rob_r[p]    <= i_sel_rob[p];
      rd_dst_r[p]    <= i_sel_dst[p];
      rd_state_r[p]  <= i_sel_state[p];
    end
  end

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_rd
    iq_int_sched_t entry;
    logic          par_bad;

    // one-hot read through the registered grant
    wb_iq_mux #(
        .DEPTH(DEPTH),
        .WIDTH($bits(iq_int_sched_t))
    ) u_sched_mux (
        .i_sel (rd_grant_r[p]),
        .i_data(i_sched),
        .o_data(entry)
    );

    logic lane_bad;

    wb_iq_mux #(
        .DEPTH(DEPTH),
        .WIDTH(WR_W + 1)
    ) u_lane_mux (
        .i_sel (rd_grant_r[p]),
        .i_data(i_lane),
        .o_data(rd_lane[p])
    );

    assign rd_lane_sel[p] = NUM_WR'(1) << rd_lane[p][WR_W:1];

    wb_iq_mux #(
        .DEPTH(NUM_WR),
        .WIDTH($bits(iq_int_payload_t))
    ) u_payload_mux (
        .i_sel (rd_lane_sel[p]),
        .i_data(i_lane_payload[p]),
        .o_data(rd_payload[p])
    );

    wb_parity_chk #(
        .WIDTH(WR_W)
    ) u_lane_chk (
        .i_data  (rd_lane[p][WR_W:1]),
        .i_parity(rd_lane[p][0]),
        .o_err   (lane_bad)
    );

    // thread, number, class, rob index and destination were read in the select cycle
    always_comb begin
      rd_sched[p] = entry;
      rd_sched[p].tid = rd_tid_r[p];
      rd_sched[p].seq = rd_seq_r[p];
      rd_sched[p].cls = rd_cls_r[p];
      rd_sched[p].rob = rd_rob_r[p];
      rd_sched[p].dst = rd_dst_r[p];
    end

    wb_parity_chk #(
        .WIDTH(IQ_INT_PAR_W)
    ) u_parity_chk (
        .i_data  (iq_int_par_word(rd_sched[p], rd_payload[p])),
        .i_parity(rd_payload[p].parity),
        .o_err   (par_bad)
    );

    // a bad word is reported even when a kill covers it, since its tid and seq are suspect
    assign rd_par_err[p] = rd_valid_r[p] && (par_bad || lane_bad || !rd_state_r[p]);
    assign rd_killed[p]  = kill_hit(i_kill, rd_sched[p].tid, rd_sched[p].seq);
    assign rd_hit[p]     = |(rd_poison_r[p] & i_poison_kill);
    assign rd_dirty[p]   = |(rd_poison_r[p] & ~i_poison_clear);
  end

  // a micro-op read under the hold is dropped, and one still held is released to select again
  assign o_rd_drop = rd_valid_r & (rd_par_err | rd_hit | {NUM_SEL{i_iss_hold}});
  assign o_iss_err = |rd_par_err;

  wb_iq_par_report #(
      .DEPTH  (DEPTH),
      .NUM_SEL(NUM_SEL)
  ) u_par_report (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_err  (rd_par_err),
      .i_index(rd_index_r),
      .o_err  (o_err),
      .o_index(o_err_index)
  );

  // issue packet register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_valid_r <= '0;
      pkt_held_r  <= '0;
      cancel_r    <= '0;
    end else begin
      pkt_valid_r <= i_iss_hold ? '0 : rd_valid_r & ~rd_par_err & ~rd_killed & ~rd_hit;
      pkt_held_r  <= i_iss_hold ? '0 : rd_valid_r & ~rd_par_err & ~rd_killed & ~rd_hit
                                        & rd_held_r & rd_dirty;
      cancel_r <= o_iss_valid & pkt_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEL; p++) begin
      pkt_r[p]        <= iq_int_pkt(rd_sched[p], rd_payload[p]);
      pkt_grant_r[p]  <= rd_grant_r[p];
      pkt_poison_r[p] <= rd_poison_r[p] & ~i_poison_clear;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_SEL; p++) begin
      o_iss_valid[p] = pkt_valid_r[p] && !kill_covers(i_kill, pkt_r[p].tid, pkt_r[p].seq);
      pkt_hit[p] = |(pkt_poison_r[p] & i_poison_kill);
    end
  end

  // pc register only on the ports that read one
  for (genvar p = 0; p < NUM_SEL; p++) begin : g_pc
    if (PC_READ[p]) begin : g_read
      vaddr_t pc_r;

      always_ff @(posedge i_clk) begin
        pc_r <= i_rd_pc[p];
      end

      assign pkt_pc[p] = pc_r;
    end else begin : g_zero
      assign pkt_pc[p] = '0;
    end
  end

  always_comb begin
    o_iss_pkt = pkt_r;
    for (int p = 0; p < NUM_SEL; p++) begin
      o_iss_pkt[p].pc = pkt_pc[p];
    end
  end

  assign o_iss_poison = pkt_poison_r;
  assign o_iss_cancel = cancel_r;

  // held entries, freed when clean, released and counted when cancelled
  always_comb begin
    o_free     = '0;
    o_held_end = '0;
    o_cancel   = '0;
    for (int p = 0; p < NUM_SEL; p++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (rd_grant_r[p][e] && rd_valid_r[p] && rd_held_r[p]) begin
          o_free[e] |= !rd_hit[p] && ((!rd_dirty[p] && !i_iss_hold) || rd_par_err[p]);
          o_held_end[e] |= rd_hit[p] || !rd_dirty[p] || rd_par_err[p] || rd_killed[p] || i_iss_hold;
          o_cancel[e] |= rd_hit[p];
        end
        if (pkt_grant_r[p][e] && pkt_valid_r[p] && pkt_held_r[p]) begin
          o_free[e] |= !pkt_hit[p];
          o_held_end[e] = 1'b1;
          o_cancel[e] |= pkt_hit[p];
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_hold_no_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_iss_hold |=> (pkt_valid_r == '0))
  else $error("packet register loaded valid during an issue hold");

  for (genvar p = 0; p < NUM_SEL; p++) begin : g_iss_chk
    a_no_issue_on_cancelled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_iss_valid[p] && |(o_iss_poison[p] & i_poison_kill)) |=> o_iss_cancel[p])
    else $error("port %0d issued on a cancelled source without a cancel", p);

    a_issue_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_iss_valid[p] && !pkt_hit[p]) |-> ((pkt_poison_r[p] & ~i_poison_clear) == '0))
    else $error("port %0d issued with poison that no report resolves", p);
  end
`endif

endmodule
