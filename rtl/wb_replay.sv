module wb_replay
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ikill_t [NUM_THREADS-1:0] i_kill,

    // memory issue ports, cancel one cycle after the packet
    input logic     [NUM_MEM_PORTS-1:0] i_iss_valid,
    input iss_pkt_t [NUM_MEM_PORTS-1:0] i_iss_pkt,
    input poison_t  [NUM_MEM_PORTS-1:0] i_iss_poison,
    input logic     [NUM_MEM_PORTS-1:0] i_iss_cancel,

    // load reports
    input logic     [NUM_MEM_PORTS-1:0] i_lsu_rpt_valid,
    input lsu_rpt_t [NUM_MEM_PORTS-1:0] i_lsu_rpt,

    // backoff controls from the REPLAY register
    input logic [7:0] i_replay_limit,
    input logic [7:0] i_replay_backoff,

    output poison_slot_t                     o_poison_slot,
    output wake_t        [NUM_MEM_PORTS-1:0] o_wake,
    output poison_t                          o_poison_kill,
    output poison_t                          o_poison_clear,
    output logic         [NUM_MEM_PORTS-1:0] o_load_gap,
    output logic                             o_spec_en,
    output logic                             o_evt_replay
);

  localparam int INTERVAL_W = $clog2(REPLAY_INTERVAL);
  localparam int UNIT_W = $clog2(REPLAY_BACKOFF_UNIT);
  localparam int OFF_W = 8 + UNIT_W;

  typedef struct packed {
    logic  spec;
    tid_t  tid;
    seq_t  seq;
    logic  dst_valid;
    ptag_t dst;
  } load_rec_t;

  function automatic poison_t own_bit(int port, poison_slot_t slot);
    return POISON_W'(1) << (port * LSU_RPT_LAT + int'(slot));
  endfunction

  poison_slot_t                                      slot_r;
  poison_slot_t                                      slot_prev;
  logic         [NUM_MEM_PORTS-1:0][LSU_RPT_LAT-1:0] rec_valid_r;
  load_rec_t    [NUM_MEM_PORTS-1:0][LSU_RPT_LAT-1:0] rec_r;
  logic         [NUM_MEM_PORTS-1:0][LSU_RPT_LAT-1:0] rec_killed;
  logic         [NUM_MEM_PORTS-1:0]                  load_iss;
  logic                                              spec_en_r;
  wake_t        [NUM_MEM_PORTS-1:0]                  spec_wake;
  wake_t        [NUM_MEM_PORTS-1:0]                  hit_wake;
  poison_t                                           poison_kill;
  poison_t                                           poison_clear;

  // report slot counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + POISON_SLOT_W'(1);
    end
  end

  assign slot_prev = slot_r - POISON_SLOT_W'(1);
  assign o_poison_slot = slot_r;

  always_comb begin
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      load_iss[m] = i_iss_valid[m] && (i_iss_pkt[m].cls == CL_LOAD);
      for (int k = 0; k < LSU_RPT_LAT; k++) begin
        rec_killed[m][k] = rec_valid_r[m][k] && kill_hit(i_kill, rec_r[m][k].tid, rec_r[m][k].seq);
      end
    end
  end

  // loads in flight, one record per port and report slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '0;
    end else begin
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        for (int k = 0; k < LSU_RPT_LAT; k++) begin
          if (rec_killed[m][k] || ((poison_slot_t'(k) == slot_prev) && i_iss_cancel[m])) begin
            rec_valid_r[m][k] <= 1'b0;
          end
        end
        rec_valid_r[m][slot_r] <= load_iss[m];
      end
    end
  end

  // record rows are written only by a load, since nothing reads a row that is not valid
  for (genvar m = 0; m < NUM_MEM_PORTS; m++) begin : g_port
    for (genvar k = 0; k < LSU_RPT_LAT; k++) begin : g_rec
      logic      rec_clk;
      load_rec_t rec_q;

      wb_clk_gate u_gate (
          .i_clk    (i_clk),
          .i_en     (load_iss[m] && (slot_r == poison_slot_t'(k))),
          .i_test_en(1'b0),
          .o_gclk   (rec_clk)
      );

      // a one-thread build keeps no thread, and a build without FP no tag domain bit
      always_ff @(posedge rec_clk) begin
        rec_q.spec <= spec_en_r;
        rec_q.tid <= (NUM_THREADS > 1) ? i_iss_pkt[m].tid : '0;
        rec_q.seq <= i_iss_pkt[m].seq;
        rec_q.dst_valid <= i_iss_pkt[m].dst_valid;
        rec_q.dst <= FP_EN ? i_iss_pkt[m].dst : {1'b0, i_iss_pkt[m].dst[PTAG_W-2:0]};
      end

      assign rec_r[m][k] = rec_q;
    end
  end

  // poison broadcast and hit wakeups from the records
  always_comb begin
    poison_kill  = '0;
    poison_clear = '0;
    hit_wake     = '0;
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      for (int k = 0; k < LSU_RPT_LAT; k++) begin
        poison_t bit_k;
        logic    spec;
        bit_k = own_bit(m, poison_slot_t'(k));
        spec  = rec_r[m][k].spec;
        // every holder of a killed load's bit is younger and killed too
        if (rec_killed[m][k]) begin
          poison_clear |= spec ? bit_k : '0;
        end else if (rec_valid_r[m][k] && (poison_slot_t'(k) == slot_prev) && i_iss_cancel[m]) begin
          poison_kill |= spec ? bit_k : '0;
        end else if (rec_valid_r[m][k] && (poison_slot_t'(k) == slot_r) && i_lsu_rpt_valid[m]) begin
          if (spec) begin
            if (i_lsu_rpt[m].kind == LSU_HIT) begin
              poison_clear |= bit_k;
            end else begin
              poison_kill |= bit_k;
            end
          end else if ((i_lsu_rpt[m].kind == LSU_HIT) && rec_r[m][k].dst_valid) begin
            hit_wake[m].valid = 1'b1;
            hit_wake[m].tag   = rec_r[m][k].dst;
          end
        end
      end
    end
  end

  if (LOAD_SPEC_EN) begin : g_spec
    logic    [NUM_MEM_PORTS-1:0] wake_valid_r;
    ptag_t   [NUM_MEM_PORTS-1:0] wake_tag_r;
    poison_t [NUM_MEM_PORTS-1:0] wake_poison_r;
    logic    [   INTERVAL_W-1:0] interval_r;
    logic    [              7:0] replay_cnt_r;
    logic    [              7:0] replay_cnt_nxt;
    logic    [        OFF_W-1:0] off_cnt_r;
    logic                        trip;
    logic    [NUM_MEM_PORTS-1:0] load_gap_r;

    // speculative wakeup one cycle after the packet, dropped with a cancel or a kill
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wake_valid_r <= '0;
      end else begin
        for (int m = 0; m < NUM_MEM_PORTS; m++) begin
          wake_valid_r[m] <= load_iss[m] && spec_en_r && i_iss_pkt[m].dst_valid;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        wake_tag_r[m] <= FP_EN ? i_iss_pkt[m].dst : {1'b0, i_iss_pkt[m].dst[PTAG_W-2:0]};
        wake_poison_r[m] <= own_bit(m, slot_r) | (i_iss_poison[m] & ~poison_clear);
      end
    end

    // the load of a wakeup is the record of the previous slot, so its kill compare is shared
    always_comb begin
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        spec_wake[m].valid = wake_valid_r[m] && !i_iss_cancel[m] && !rec_killed[m][slot_prev];
        spec_wake[m].tag = wake_tag_r[m];
        spec_wake[m].poison = wake_poison_r[m];
      end
    end

    // replay rate, counted in cycles with a poison kill per fixed interval
    always_comb begin
      replay_cnt_nxt = replay_cnt_r;
      if (o_evt_replay && (replay_cnt_r != '1)) begin
        replay_cnt_nxt = replay_cnt_r + 8'd1;
      end
      // a count that reaches the limit while speculation is off restarts the off time. Held until
      // speculation is back, the trip would turn it off again after a single cycle.
      trip = (i_replay_limit != '0) && (replay_cnt_nxt >= i_replay_limit)
             && (i_replay_backoff != '0);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        interval_r <= '0;
        replay_cnt_r <= '0;
        off_cnt_r <= '0;
        spec_en_r <= 1'b1;
      end else begin
        interval_r <= interval_r + INTERVAL_W'(1);
        if (trip || (interval_r == '1)) begin
          replay_cnt_r <= '0;
        end else begin
          replay_cnt_r <= replay_cnt_nxt;
        end
        if (trip) begin
          off_cnt_r <= {i_replay_backoff, UNIT_W'(0)};
          spec_en_r <= 1'b0;
        end else if (!spec_en_r) begin
          off_cnt_r <= off_cnt_r - OFF_W'(1);
          spec_en_r <= off_cnt_r == OFF_W'(1);
        end
      end
    end

    // The speculative wakeup of a load issued three cycles after a non-speculative load of its
    // port would fall on that load's hit wakeup. Each load issued in the last three cycles of
    // the off time therefore keeps its port from selecting a load in the next cycle.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        load_gap_r <= '0;
      end else begin
        for (int m = 0; m < NUM_MEM_PORTS; m++) begin
          load_gap_r[m] <= load_iss[m] && !spec_en_r && i_iss_pkt[m].dst_valid
                           && (off_cnt_r < OFF_W'(LSU_RPT_LAT));
        end
      end
    end

    assign o_load_gap     = load_gap_r;
    assign o_poison_kill  = poison_kill;
    assign o_poison_clear = poison_clear;
    assign o_evt_replay   = |poison_kill;

`ifndef SYNTHESIS
    for (genvar m = 0; m < NUM_MEM_PORTS; m++) begin : g_wake_chk
      a_one_wake :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(spec_wake[m].valid && hit_wake[m].valid))
      else $error("speculative and hit wakeups meet on memory port %0d", m);

      a_gap_kept :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(load_iss[m] && spec_en_r && i_iss_pkt[m].dst_valid
          && rec_valid_r[m][slot_r+POISON_SLOT_W'(1)]
          && !rec_r[m][slot_r+POISON_SLOT_W'(1)].spec
          && rec_r[m][slot_r+POISON_SLOT_W'(1)].dst_valid))
      else
        $error("speculative load on memory port %0d three cycles after a non-speculative one", m);
    end

    a_kill_clear_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (poison_kill & poison_clear) == '0)
    else $error("one poison bit killed and cleared together");
`endif
  end else begin : g_no_spec
    assign spec_en_r = 1'b0;
    assign o_load_gap = '0;
    assign spec_wake = '0;
    assign o_poison_kill = '0;
    assign o_poison_clear = '0;
    assign o_evt_replay = 1'b0;

    // without speculation the poison and the rate controls have no reader
    // verilator lint_off UNUSEDSIGNAL
    logic unused_spec;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_spec = ^{i_iss_poison, i_replay_limit, i_replay_backoff, poison_kill,
                           poison_clear};
  end

  assign o_spec_en = spec_en_r;

  always_comb begin
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      o_wake[m] = spec_wake[m].valid ? spec_wake[m] : hit_wake[m];
    end
  end

  // only class, tags and destination of a packet or report are read
  // verilator lint_off UNUSEDSIGNAL
  logic unused_pkt;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_pkt = ^{i_iss_pkt, i_lsu_rpt};

`ifndef SYNTHESIS
  for (genvar m = 0; m < NUM_MEM_PORTS; m++) begin : g_rpt_chk
    a_int_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(!FP_EN && load_iss[m] && i_iss_pkt[m].dst_valid && i_iss_pkt[m].dst[PTAG_W-1]))
    else $error("load on memory port %0d names an FP register without the FP domain", m);

    a_report_has_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lsu_rpt_valid[m] |-> (rec_valid_r[m][slot_r]
                              || kill_hit(
        i_kill, i_lsu_rpt[m].tid, i_lsu_rpt[m].seq
    )))
    else $error("report on memory port %0d with no load in flight", m);

    a_report_names_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lsu_rpt_valid[m] && rec_valid_r[m][slot_r])
      |-> ((i_lsu_rpt[m].tid == rec_r[m][slot_r].tid)
           && (i_lsu_rpt[m].seq == rec_r[m][slot_r].seq)))
    else $error("report on memory port %0d names another load", m);
  end
`endif

endmodule
