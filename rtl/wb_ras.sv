module wb_ras
  import wb_pkg::*;
#(
    parameter int NUM_ERR = 6,
    // inputs that log the machine-check outcome of a report counted before
    parameter logic [NUM_ERR-1:0] OUTCOME_ERR = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb4 slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // controls
    output thread_caps_t [NUM_THREADS-1:0] o_caps,
    output logic         [            7:0] o_starve_limit,
    output logic         [            7:0] o_replay_limit,
    output logic         [            7:0] o_replay_backoff,
    output logic         [     HANG_W-1:0] o_hang_limit,

    // events
    input err_rpt_t [    NUM_ERR-1:0] i_err,
    input logic     [NUM_THREADS-1:0] i_evt_rollback,
    input logic     [NUM_THREADS-1:0] i_evt_retry,
    input logic     [NUM_THREADS-1:0] i_evt_mcheck,
    input logic     [NUM_THREADS-1:0] i_evt_hang,
    input logic                       i_evt_replay
);

  // word addresses of the register map
  localparam int ADDR_LSB = 2;
  localparam int WORD_W = APB_ADDR_W - ADDR_LSB;
  localparam int WR_BYTES = 2;
  localparam logic [WORD_W-1:0] REG_ID = WORD_W'('h000 >> ADDR_LSB);
  localparam logic [WORD_W-1:0] REG_BUILD = WORD_W'('h004 >> ADDR_LSB);
  localparam logic [WORD_W-1:0] REG_CAP = WORD_W'('h010 >> ADDR_LSB);
  localparam logic [WORD_W-1:0] REG_STARVE = WORD_W'('h020 >> ADDR_LSB);
  localparam logic [WORD_W-1:0] REG_REPLAY = WORD_W'('h024 >> ADDR_LSB);
  localparam logic [WORD_W-1:0] REG_HANG = WORD_W'('h028 >> ADDR_LSB);
  localparam logic [WORD_W-1:0] REG_SYND = WORD_W'('h040 >> ADDR_LSB);
  localparam logic [WORD_W-1:0] REG_SYND_CLR = WORD_W'('h044 >> ADDR_LSB);
  localparam logic [WORD_W-1:0] REG_CNT = WORD_W'('h050 >> ADDR_LSB);

  // counters, in address order from REG_CNT
  localparam int NUM_CNT = 5;
  localparam int CNT_CE = 0;
  localparam int CNT_ROLLBACK = 1;
  localparam int CNT_REPLAY = 2;
  localparam int CNT_MCHECK = 3;
  localparam int CNT_RETRY = 4;
  localparam int CNT_W = APB_DATA_W;
  localparam int CNT_LOW_W = 8;
  localparam int MAX_INC = NUM_ERR + NUM_THREADS;
  localparam int INC_W = $clog2(MAX_INC + 1);

  // reset values
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5742_0100;
  localparam int IQ_ENTRIES = 2 * IQ_INT_DEPTH + IQ_MEM_DEPTH + (FP_EN ? IQ_FP_DEPTH : 0);
  localparam logic [7:0] ROB_CAP_RESET = (NUM_THREADS > 1) ? 8'd160 : 8'(ROB_ENTRIES);
  localparam logic [7:0] IQ_CAP_RESET = (NUM_THREADS > 1) ? 8'd96 : 8'(IQ_ENTRIES);
  localparam logic [7:0] STARVE_RESET = 8'h10;
  localparam logic [7:0] REPLAY_LIMIT_RESET = 8'h08;
  localparam logic [7:0] REPLAY_BACKOFF_RESET = 8'h40;
  // well above a divide, a load miss or a non-retryable micro-op waiting for its window
  localparam logic [HANG_W-1:0] HANG_RESET = 16'h4000;

  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    8'd0, 8'(NUM_CKPT), 8'(ROB_ROWS), 5'd0, LOAD_SPEC_EN, FP_EN, NUM_THREADS > 1
  };

  logic                                      access;
  logic                                      aligned;
  logic                                      write;
  logic                                      read;
  logic         [     WORD_W-1:0]            word;
  logic         [   WR_BYTES-1:0]            byte_we;
  logic                                      mapped;
  logic         [ APB_DATA_W-1:0]            rd_data;

  thread_caps_t [NUM_THREADS-1:0]            caps_r;
  thread_caps_t [NUM_THREADS-1:0]            caps_nxt;
  logic         [            7:0]            starve_r;
  logic         [            7:0]            starve_nxt;
  logic         [            7:0]            replay_limit_r;
  logic         [            7:0]            replay_limit_nxt;
  logic         [            7:0]            replay_backoff_r;
  logic         [            7:0]            replay_backoff_nxt;
  logic         [     HANG_W-1:0]            hang_r;
  logic         [     HANG_W-1:0]            hang_nxt;

  err_rpt_t     [    NUM_ERR-1:0]            err_r;
  logic         [    NUM_ERR-1:0]            err_valid_r;
  logic         [NUM_THREADS-1:0]            rollback_r;
  logic         [NUM_THREADS-1:0]            retry_r;
  logic         [NUM_THREADS-1:0]            mcheck_r;
  logic                                      replay_r;
  logic         [NUM_THREADS-1:0]            hang_evt_r;

  err_rpt_t                                  first_err;
  logic                                      first_mcheck;
  logic         [    NUM_ERR-1:0]            err_mcheck;
  logic                                      any_err;
  logic                                      more_err;
  logic                                      synd_clr;
  err_rpt_t                                  synd_r;
  err_rpt_t                                  synd_nxt;
  logic                                      synd_mcheck_r;
  logic                                      synd_mcheck_nxt;
  logic                                      synd_ovf_r;
  logic                                      synd_ovf_nxt;

  logic         [    NUM_CNT-1:0][INC_W-1:0] cnt_inc;
  logic         [    NUM_CNT-1:0][CNT_W-1:0] cnt_r;
  logic         [    NUM_CNT-1:0][CNT_W-1:0] cnt_nxt;

  // apb decode
  assign access = i_rst_n && i_psel && i_penable;
  assign aligned = i_paddr[ADDR_LSB-1:0] == '0;
  assign write = access && i_pwrite;
  assign read = access && !i_pwrite;
  assign word = i_paddr[APB_ADDR_W-1:ADDR_LSB];

  always_comb begin
    for (int b = 0; b < WR_BYTES; b++) begin
      byte_we[b] = write && aligned && i_pstrb[b];
    end
  end

  // PPROT is ignored, and no register has a writable bit above 15.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_apb;
  assign unused_apb = ^{i_pprot, i_pwdata[APB_DATA_W-1:8*WR_BYTES], i_pstrb[APB_DATA_W/8-1:WR_BYTES]};
  // verilator lint_on UNUSEDSIGNAL

  // read mux
  // an offset that is not a multiple of four is unmapped
  always_comb begin
    mapped  = aligned;
    rd_data = '0;
    case (word)
      REG_ID: rd_data = ID_VALUE;
      REG_BUILD: rd_data = BUILD_VALUE;
      REG_STARVE: rd_data[7:0] = starve_r;
      REG_REPLAY: rd_data[15:0] = {replay_backoff_r, replay_limit_r};
      REG_HANG: rd_data[HANG_W-1:0] = hang_r;
      REG_SYND: begin
        rd_data[15:0] = {
          synd_r.tid_known, synd_r.tid, synd_r.index, synd_r.src, synd_ovf_r, synd_r.valid
        };
        rd_data[16] = synd_mcheck_r;
      end
      REG_SYND_CLR: rd_data = '0;
      default: mapped = 1'b0;
    endcase

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (word == REG_CAP + WORD_W'(t)) begin
        mapped = aligned;
        rd_data[15:0] = {caps_r[t].iq_cap, caps_r[t].rob_cap};
      end
    end

    for (int c = 0; c < NUM_CNT; c++) begin
      if (word == REG_CNT + WORD_W'(c)) begin
        mapped  = aligned;
        rd_data = cnt_r[c];
      end
    end
  end

  assign o_pready  = i_rst_n;
  assign o_pslverr = access && !mapped;
  assign o_prdata  = (read && mapped) ? rd_data : '0;

  // control registers
  always_comb begin
    caps_nxt = caps_r;
    starve_nxt = starve_r;
    replay_limit_nxt = replay_limit_r;
    replay_backoff_nxt = replay_backoff_r;
    hang_nxt = hang_r;

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (word == REG_CAP + WORD_W'(t)) begin
        if (byte_we[0]) begin
          caps_nxt[t].rob_cap = i_pwdata[7:0];
        end
        if (byte_we[1]) begin
          caps_nxt[t].iq_cap = i_pwdata[15:8];
        end
      end
    end

    if (word == REG_STARVE && byte_we[0]) begin
      starve_nxt = i_pwdata[7:0];
    end

    if (word == REG_REPLAY) begin
      if (byte_we[0]) begin
        replay_limit_nxt = i_pwdata[7:0];
      end
      if (byte_we[1]) begin
        replay_backoff_nxt = i_pwdata[15:8];
      end
    end

    if (word == REG_HANG) begin
      if (byte_we[0]) begin
        hang_nxt[7:0] = i_pwdata[7:0];
      end
      if (byte_we[1]) begin
        hang_nxt[15:8] = i_pwdata[15:8];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        caps_r[t].rob_cap <= ROB_CAP_RESET;
        caps_r[t].iq_cap  <= IQ_CAP_RESET;
      end
      starve_r <= STARVE_RESET;
      replay_limit_r <= REPLAY_LIMIT_RESET;
      replay_backoff_r <= REPLAY_BACKOFF_RESET;
      hang_r <= HANG_RESET;
    end else begin
      caps_r <= caps_nxt;
      starve_r <= starve_nxt;
      replay_limit_r <= replay_limit_nxt;
      replay_backoff_r <= replay_backoff_nxt;
      hang_r <= hang_nxt;
    end
  end

  assign o_caps = caps_r;
  assign o_starve_limit = starve_r;
  assign o_replay_limit = replay_limit_r;
  assign o_replay_backoff = replay_backoff_r;
  assign o_hang_limit = hang_r;

  // event inputs
  // Reports are registered on entry because they come from the end of long
  // parity trees in the other units. Logging and counting lag by one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= '0;
      rollback_r <= '0;
      retry_r <= '0;
      mcheck_r <= '0;
      replay_r <= 1'b0;
      hang_evt_r <= '0;
    end else begin
      for (int n = 0; n < NUM_ERR; n++) begin
        err_valid_r[n] <= i_err[n].valid;
      end
      rollback_r <= i_evt_rollback;
      retry_r <= i_evt_retry;
      mcheck_r <= i_evt_mcheck;
      replay_r <= i_evt_replay;
      hang_evt_r <= i_evt_hang;
    end
  end

  // the report fields are data, qualified by the valid flags above
  always_ff @(posedge i_clk) begin
    err_r <= i_err;
  end

  // syndrome log
  // A machine-check report is logged ahead of a corrected one, then the
  // lowest-numbered report of the cycle. A later machine check replaces a
  // logged corrected error, so SYND names the cause of a check-stop. Any other
  // report sets overflow. A clear and a report in the same cycle leave the
  // new report logged.
  function automatic logic mcheck_src(err_src_e src);
    return src inside {
      ES_COMMIT_MAP, ES_FREE_LIST, ES_SHADOW, ES_ROLLBACK_NR, ES_UNKNOWN_TAG, ES_HANG, ES_ORDER_NR
    };
  endfunction

  always_comb begin
    first_err = '0;
    first_mcheck = 1'b0;
    any_err = 1'b0;
    more_err = 1'b0;
    for (int n = 0; n < NUM_ERR; n++) begin
      err_mcheck[n] = err_valid_r[n] && (OUTCOME_ERR[n] || mcheck_src(err_r[n].src));
      if (err_valid_r[n]) begin
        if (!any_err || (err_mcheck[n] && !first_mcheck)) begin
          first_err = err_r[n];
          first_err.valid = 1'b1;
          first_mcheck = err_mcheck[n];
        end
        more_err = more_err || any_err;
        any_err  = 1'b1;
      end
    end
  end

  assign synd_clr = word == REG_SYND_CLR && byte_we[0] && i_pwdata[0];

  always_comb begin
    synd_nxt = synd_r;
    synd_ovf_nxt = synd_ovf_r;
    synd_mcheck_nxt = synd_mcheck_r;

    if (synd_clr) begin
      synd_nxt = '0;
      synd_ovf_nxt = 1'b0;
      synd_mcheck_nxt = 1'b0;
    end

    if (any_err) begin
      if (synd_nxt.valid && (synd_mcheck_nxt || !first_mcheck)) begin
        synd_ovf_nxt = 1'b1;
      end else begin
        synd_ovf_nxt = more_err || synd_nxt.valid;
        synd_nxt = first_err;
        synd_mcheck_nxt = first_mcheck;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synd_r <= '0;
      synd_ovf_r <= 1'b0;
      synd_mcheck_r <= 1'b0;
    end else begin
      synd_r <= synd_nxt;
      synd_ovf_r <= synd_ovf_nxt;
      synd_mcheck_r <= synd_mcheck_nxt;
    end
  end

  // event counters
  always_comb begin
    cnt_inc = '0;
    for (int n = 0; n < NUM_ERR; n++) begin
      cnt_inc[CNT_CE] += INC_W'(err_valid_r[n] && !OUTCOME_ERR[n]);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      cnt_inc[CNT_ROLLBACK] += INC_W'(rollback_r[t]);
      cnt_inc[CNT_MCHECK] += INC_W'(mcheck_r[t]);
      cnt_inc[CNT_RETRY] += INC_W'(retry_r[t]);
      cnt_inc[CNT_CE] += INC_W'(hang_evt_r[t]);
    end
    cnt_inc[CNT_REPLAY] = INC_W'(replay_r);
  end

  // The increment is a few bits wide, so only the low byte takes a full add
  // and the upper bits take its carry.
  always_comb begin
    for (int c = 0; c < NUM_CNT; c++) begin
      logic [CNT_LOW_W:0] low;
      logic [CNT_W-CNT_LOW_W:0] high;
      low = {1'b0, cnt_r[c][CNT_LOW_W-1:0]} + (CNT_LOW_W + 1)'(cnt_inc[c]);
      high = {1'b0, cnt_r[c][CNT_W-1:CNT_LOW_W]} + (CNT_W - CNT_LOW_W + 1)'(low[CNT_LOW_W]);
      cnt_nxt[c] = high[CNT_W-CNT_LOW_W] ? '1 : {high[CNT_W-CNT_LOW_W-1:0], low[CNT_LOW_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_nxt;
    end
  end

`ifndef SYNTHESIS
  // apb handshake
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> o_pready);

  a_err_with_ready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready && i_psel && i_penable);

  a_err_data_zero :
  assert property (@(posedge i_clk) o_pslverr |-> o_prdata == '0);

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);

  // registers change only through an access or a report
  a_controls_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write |=> $stable(
      caps_r
  ) && $stable(
      starve_r
  ) && $stable(
      replay_limit_r
  ) && $stable(
      replay_backoff_r
  ) && $stable(
      hang_r
  ));

  a_synd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !synd_clr && !any_err |=> $stable(
      synd_r
  ) && $stable(
      synd_ovf_r
  ));

  a_synd_first_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      synd_r.valid && synd_mcheck_r && !synd_clr |=> $stable(
      synd_r
  ));

  a_synd_replaced_by_mcheck :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) synd_r.valid && !synd_clr |=> $stable(
      synd_r
  ) || (synd_mcheck_r && synd_ovf_r));

  for (genvar c = 0; c < NUM_CNT; c++) begin : g_cnt_check
    a_cnt_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r[c] == '1 |=> cnt_r[c] == '1);
  end
`endif

endmodule
