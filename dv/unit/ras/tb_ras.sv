module tb_ras;
  import wb_pkg::*;

  localparam int NUM_ERR = 6;
  logic clk = 0;
  logic rst_n = 0;
  logic psel = 0, penable = 0, pwrite = 0;
  logic [APB_ADDR_W-1:0] paddr = 0;
  logic [31:0] pwdata = 0;
  logic [3:0] pstrb = 0;
  logic [2:0] pprot = 0;
  logic [31:0] prdata;
  logic pready, pslverr;
  thread_caps_t [NUM_THREADS-1:0] caps;
  logic [7:0] starve, rlimit, rbackoff;
  logic [HANG_W-1:0] hang_limit;
  err_rpt_t [NUM_ERR-1:0] err = '0;
  logic [NUM_THREADS-1:0] evt_rb = 0, evt_retry = 0, evt_mc = 0, evt_hang = 0;
  logic evt_replay = 0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;

  wb_ras #(
      .NUM_ERR(NUM_ERR)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_caps(caps),
      .o_starve_limit(starve),
      .o_replay_limit(rlimit),
      .o_replay_backoff(rbackoff),
      .o_hang_limit(hang_limit),
      .i_err(err),
      .i_evt_rollback(evt_rb),
      .i_evt_retry(evt_retry),
      .i_evt_mcheck(evt_mc),
      .i_evt_hang(evt_hang),
      .i_evt_replay(evt_replay)
  );

  // reference model, written from the register map
  localparam int IQ_TOTAL = 2 * IQ_INT_DEPTH + IQ_MEM_DEPTH + (FP_EN ? IQ_FP_DEPTH : 0);
  logic [31:0] m_cap[2];
  logic [31:0] m_starve, m_replay, m_hang, m_synd;
  logic [31:0] m_cnt[5];

  function automatic bit m_mapped(logic [11:0] a);
    logic [11:0] w = {a[11:2], 2'b00};
    if (a[1:0] != 0) return 0;
    if (w == 12'h014) return NUM_THREADS == 2;
    return w inside {12'h000, 12'h004, 12'h010, 12'h020, 12'h024, 12'h028, 12'h040, 12'h044,
                     12'h050, 12'h054, 12'h058, 12'h05C, 12'h060};
  endfunction

  function automatic logic [31:0] m_read(logic [11:0] a);
    logic [11:0] w = {a[11:2], 2'b00};
    if (a[1:0] != 0) return 0;
    case (w)
      12'h000: return 32'h5742_0100;
      12'h004:
      return {8'd0, 8'(NUM_CKPT), 8'(ROB_ROWS), 5'd0, LOAD_SPEC_EN, FP_EN, NUM_THREADS == 2};
      12'h010: return m_cap[0];
      12'h014: return NUM_THREADS == 2 ? m_cap[1] : 0;
      12'h020: return m_starve;
      12'h024: return m_replay;
      12'h028: return m_hang;
      12'h040: return m_synd;
      12'h050: return m_cnt[0];
      12'h054: return m_cnt[1];
      12'h058: return m_cnt[2];
      12'h05C: return m_cnt[3];
      12'h060: return m_cnt[4];
      default: return 0;
    endcase
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] d, logic [3:0] s,
                                        logic [31:0] mask);
    logic [31:0] r = old;
    for (int b = 0; b < 4; b++) if (s[b]) r[8*b+:8] = d[8*b+:8];
    return (r & mask) | (old & ~mask);
  endfunction

  task automatic m_write(logic [11:0] a, logic [31:0] d, logic [3:0] s);
    logic [11:0] w = {a[11:2], 2'b00};
    if (a[1:0] != 0) return;
    case (w)
      12'h010: m_cap[0] = merge(m_cap[0], d, s, 32'hFFFF);
      12'h014: if (NUM_THREADS == 2) m_cap[1] = merge(m_cap[1], d, s, 32'hFFFF);
      12'h020: m_starve = merge(m_starve, d, s, 32'hFF);
      12'h024: m_replay = merge(m_replay, d, s, 32'hFFFF);
      12'h028: m_hang = merge(m_hang, d, s, 32'hFFFF);
      12'h044: if (s[0] && d[0]) m_synd = 0;
      default: ;
    endcase
  endtask

  task automatic m_reset();
    m_cap[0] = NUM_THREADS == 2 ? {16'd0, 8'd96, 8'd160} : {16'd0, 8'(IQ_TOTAL), 8'(ROB_ENTRIES)};
    m_cap[1] = m_cap[0];
    m_starve = 32'h10;
    m_replay = 32'h4008;
    m_hang = 32'h4000;
    m_synd   = 0;
    for (int i = 0; i < 5; i++) m_cnt[i] = 0;
  endtask

  task automatic check(bit cond, string msg);
    checks++;
    if (!cond) begin
      errors++;
      $display("FAIL %0t: %s", $time, msg);
    end
  endtask

  // one apb transfer, setup then access, driven after the falling edge and
  // sampled before the rising edge
  task automatic apb(bit wr, logic [11:0] a, logic [31:0] d, logic [3:0] s, output logic [31:0] rd,
                     output bit err);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = wr;
    paddr = a;
    pwdata = d;
    pstrb = wr ? s : 0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1;
    #4;
    check(pready === 1'b1, $sformatf("pready low in access to %h", a));
    rd  = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic rd_check(logic [11:0] a);
    logic [31:0] rd;
    bit err;
    apb(0, a, 0, 0, rd, err);
    check(err == !m_mapped(a), $sformatf("pslverr %0d on read %h", err, a));
    check(rd == m_read(a), $sformatf("read %h got %h expected %h", a, rd, m_read(a)));
  endtask

  task automatic wr_check(logic [11:0] a, logic [31:0] d, logic [3:0] s);
    logic [31:0] rd;
    bit err;
    apb(1, a, d, s, rd, err);
    check(err == !m_mapped(a), $sformatf("pslverr %0d on write %h", err, a));
    check(rd == 0, "read data on a write");
    m_write(a, d, s);
  endtask

  task automatic check_outputs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(caps[t].rob_cap == m_cap[t][7:0] && caps[t].iq_cap == m_cap[t][15:8], $sformatf(
            "o_caps[%0d]", t));
    end
    check(starve == m_starve[7:0], "o_starve_limit");
    check(rlimit == m_replay[7:0] && rbackoff == m_replay[15:8], "o_replay");
    check(hang_limit == m_hang[HANG_W-1:0], "o_hang_limit");
  endtask

  task automatic check_all();
    foreach (addrs[i]) rd_check(addrs[i]);
    check_outputs();
  endtask

  logic [11:0] addrs[] = '{
      12'h000,
      12'h004,
      12'h010,
      12'h014,
      12'h020,
      12'h024,
      12'h028,
      12'h040,
      12'h044,
      12'h050,
      12'h054,
      12'h058,
      12'h05C,
      12'h060,
      12'h008,
      12'h018,
      12'h03C,
      12'h064,
      12'h100,
      12'hFFC,
      12'h802,
      12'h011,
      12'h046
  };

  // one-cycle error reports: index list and tags
  task automatic report(int n[$], int src, int idx, bit tk, bit tid);
    @(negedge clk);
    foreach (n[i]) begin
      err[n[i]].valid = 1;
      err[n[i]].src = err_src_e'(src + i);
      err[n[i]].index = 8'(idx + i);
      err[n[i]].tid_known = tk;
      err[n[i]].tid = tid_t'(tid);
    end
    @(negedge clk);
    err = '0;
    // model: a machine check ahead of a corrected error, then the lowest index;
    // a machine check replaces a logged corrected error, the rest overflow
    begin
      int pick = -1;
      bit pick_mc = 0;
      foreach (n[i]) begin
        bit mc = (src + i) inside {6, 7, 8, 10, 11, 12};
        if (pick < 0 || (mc && !pick_mc) || (mc == pick_mc && n[i] < n[pick])) begin
          pick = i;
          pick_mc = mc;
        end
      end
      if (!m_synd[0] || (pick_mc && !m_synd[16]))
        m_synd = {15'd0, pick_mc, tk, tid, 8'(idx + pick), 4'(src + pick),
                  n.size() > 1 || m_synd[0], 1'b1};
      else m_synd[1] = 1;
    end
    for (int i = 0; i < n.size(); i++) if (m_cnt[0] != 32'hFFFF_FFFF) m_cnt[0]++;
    @(negedge clk);
  endtask

  logic [31:0] rd;
  bit serr;

  initial begin
    m_reset();

    // ready low in reset
    repeat (3) begin
      @(negedge clk);
      check(pready === 1'b0, "pready high in reset");
    end

    // access in the first cycle after reset: setup phase while reset is
    // still low, access phase in the first cycle with reset high
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = 12'h000;
    @(negedge clk);
    rst_n   = 1;
    penable = 1;
    #4;
    check(pready === 1'b1 && prdata == 32'h5742_0100 && !pslverr, "first access after reset");
    @(negedge clk);
    psel = 0;
    penable = 0;

    // reset values and unmapped offsets
    check_all();

    // byte strobes
    wr_check(12'h010, 32'hAABB_CC11, 4'b0001);
    wr_check(12'h010, 32'hAABB_2233, 4'b0010);
    wr_check(12'h010, 32'hFFFF_FFFF, 4'b1100);
    wr_check(12'h014, 32'h0000_4455, 4'b0011);
    wr_check(12'h020, 32'h0000_0107, 4'b0011);
    wr_check(12'h024, 32'h0000_7F03, 4'b0010);
    wr_check(12'h028, 32'h0000_0310, 4'b0001);
    wr_check(12'h028, 32'h0000_0200, 4'b0010);
    wr_check(12'h000, 32'h1234_5678, 4'b1111);
    wr_check(12'h050, 32'h1234_5678, 4'b1111);
    wr_check(12'h008, 32'h1234_5678, 4'b1111);
    wr_check(12'h3F0, 32'h1234_5678, 4'b1111);
    wr_check(12'h012, 32'h0000_FFFF, 4'b1111);
    wr_check(12'h021, 32'h0000_FFFF, 4'b1111);
    check_all();

    // syndrome: first error, overflow, clear, same-cycle reports
    report('{2}, 3, 8'h21, 1, 1);
    check_all();
    report('{0}, 6, 8'h05, 0, 0);
    check_all();
    wr_check(12'h044, 32'h0, 4'b0001);
    rd_check(12'h040);
    wr_check(12'h044, 32'h1, 4'b0000);
    rd_check(12'h040);
    wr_check(12'h044, 32'h1, 4'b0001);
    rd_check(12'h040);
    report('{4, 1, 5}, 8, 8'h70, 1, 0);
    rd_check(12'h040);
    wr_check(12'h044, 32'h1, 4'b0001);

    // clear in the cycle that logs a report: the report is kept
    report('{1}, 2, 8'h11, 0, 0);
    check(m_synd[0], "syndrome valid before the clear");
    fork
      report('{3}, 9, 8'h33, 1, 1);
      begin
        @(negedge clk);
        psel = 1;
        penable = 0;
        pwrite = 1;
        paddr = 12'h044;
        pwdata = 1;
        pstrb = 1;
        m_synd = 0;
        @(negedge clk);
        penable = 1;
        @(negedge clk);
        psel = 0;
        penable = 0;
      end
    join
    rd_check(12'h040);
    check(m_synd[1:0] == 2'b01 && m_synd[5:2] == 9, "clear and report in one cycle");

    // counters
    m_synd = 0;
    wr_check(12'h044, 32'h1, 4'b0001);
    @(negedge clk);
    evt_rb = '1;
    evt_mc = 1;
    evt_retry = '1;
    evt_replay = 1;
    evt_hang = '1;
    @(negedge clk);
    evt_rb = 0;
    evt_mc = 0;
    evt_retry = 0;
    evt_replay = 0;
    evt_hang = 0;
    m_cnt[0] += NUM_THREADS;
    m_cnt[1] += NUM_THREADS;
    m_cnt[3] += 1;
    m_cnt[4] += NUM_THREADS;
    m_cnt[2] += 1;
    @(negedge clk);
    check_all();

    // saturation
    force dut.cnt_r[0] = 32'hFFFF_FFFD;
    @(negedge clk);
    release dut.cnt_r[0];
    m_cnt[0] = 32'hFFFF_FFFD;
    report('{0, 1, 2, 3, 4, 5}, 1, 0, 0, 0);
    rd_check(12'h050);
    report('{0}, 1, 0, 0, 0);
    rd_check(12'h050);

    // random traffic against the model
    void'($urandom(32'd7));
    for (int i = 0; i < 2000; i++) begin
      logic [11:0] a;
      a = ($urandom % 4 == 0) ? 12'($urandom) : addrs[$urandom%addrs.size()];
      if ($urandom % 2) wr_check(a, $urandom, 4'($urandom));
      else rd_check(a);
      if ($urandom % 3 == 0) check_outputs();
    end

    // reset in mid-traffic, then an access in the first cycle after it
    wr_check(12'h010, 32'h0000_0101, 4'b0011);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = 12'h020;
    pwdata = 32'h55;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1;
    rst_n   = 0;
    #4;
    check(pready === 1'b0 && !pslverr, "ready low during reset");
    @(negedge clk);
    m_reset();
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = 12'h010;
    @(negedge clk);
    rst_n   = 1;
    penable = 1;
    #4;
    check(pready === 1'b1 && prdata == m_cap[0], "first access after mid-traffic reset");
    @(negedge clk);
    psel = 0;
    penable = 0;
    check_all();

    $display("tb_ras: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_ras failed");
    $finish;
  end
endmodule
