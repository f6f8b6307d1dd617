`timescale 1ns / 10ps

module tb_apb
  import wb_pkg::*;
  import wb_tb_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  output logic                          o_psel,
  output logic                          o_penable,
  output logic                          o_pwrite,
  output logic [APB_ADDR_W-1:0]         o_paddr,
  output logic [APB_DATA_W-1:0]         o_pwdata,
  output logic [APB_DATA_W/8-1:0]       o_pstrb,
  output logic [2:0]                    o_pprot,
  input  logic [APB_DATA_W-1:0]         i_prdata,
  input  logic                          i_pready,
  input  logic                          i_pslverr
);

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // set when the last transfer met a reset and was dropped
  bit aborted;

  // drive at the falling edge so a call made in the same time step as a
  // rising edge never races that edge; setup in one cycle, access in the next
  task automatic access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                        input logic [APB_DATA_W-1:0] wdata, input logic [APB_DATA_W/8-1:0] strb,
                        output logic [APB_DATA_W-1:0] rdata, output logic err);
    aborted = 1'b0;
    rdata = '0;
    err = 1'b0;
    @(negedge i_clk);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = addr;
    o_pwdata = write ? wdata : APB_DATA_W'($urandom());
    o_pstrb = write ? strb : '0;
    o_pprot = 3'($urandom());

    // the master shares the reset, so a reset at the end of setup returns it to idle
    @(posedge i_clk);
    if (!i_rst_n) begin
      aborted = 1'b1;
      #1;
      o_psel = 1'b0;
      return;
    end
    @(negedge i_clk);
    o_penable = 1'b1;
    #1;
    if (!i_rst_n) begin
      aborted = 1'b1;
      env.check(!i_pready && !i_pslverr,
                $sformatf("APB access to %h in reset: PREADY %0d PSLVERR %0d", addr, i_pready,
                          i_pslverr));
    end else begin
      env.check(i_pready, $sformatf("APB access to %h has a wait state", addr));
      rdata = i_prdata;
      err = i_pslverr;
    end
    @(posedge i_clk);
    #1;
    o_psel = 1'b0;
    o_penable = 1'b0;
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] rdata,
                      output logic err);
    access(1'b0, addr, '0, '0, rdata, err);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                       input logic [APB_DATA_W/8-1:0] strb, output logic err);
    logic [APB_DATA_W-1:0] unused;
    access(1'b1, addr, wdata, strb, unused, err);
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr,
                             input logic [APB_DATA_W-1:0] expected, input logic expect_err,
                             input string name);
    logic [APB_DATA_W-1:0] rdata;
    logic err;
    read(addr, rdata, err);
    env.check(rdata === expected && err === expect_err,
              $sformatf("APB read %s (%h): data %h err %0d, expected %h err %0d", name, addr, rdata,
                        err, expected, expect_err));
  endtask

  // register map reset values
  function automatic logic [31:0] build_word();
    logic [31:0] w;
    w = '0;
    w[0] = (NUM_THREADS == 2);
    w[1] = FP_EN;
    w[2] = LOAD_SPEC_EN;
    w[15:8] = 8'(ROB_ROWS);
    w[23:16] = 8'(NUM_CKPT);
    return w;
  endfunction

  function automatic logic [31:0] cap_reset();
    int iq_total;
    iq_total = 2 * IQ_INT_DEPTH + IQ_MEM_DEPTH + (FP_EN ? IQ_FP_DEPTH : 0);
    if (NUM_THREADS == 2) return {16'd0, 8'd96, 8'd160};
    return {16'd0, 8'(iq_total), 8'(ROB_ENTRIES)};
  endfunction

  // the log and counters go first, before new traffic can move them
  task automatic check_reset_values();
    expect_read(12'h058, 32'h0, 1'b0, "CNT_REPLAY");
    expect_read(12'h040, 32'h0, 1'b0, "SYND");
    expect_read(12'h050, 32'h0, 1'b0, "CNT_CE");
    expect_read(12'h054, 32'h0, 1'b0, "CNT_ROLLBACK");
    expect_read(12'h05C, 32'h0, 1'b0, "CNT_MCHECK");
    expect_read(12'h060, 32'h0, 1'b0, "CNT_RETRY");
    expect_read(12'h000, 32'h5742_0100, 1'b0, "ID");
    expect_read(12'h004, build_word(), 1'b0, "BUILD");
    expect_read(12'h010, cap_reset(), 1'b0, "CAP_T0");
    if (NUM_THREADS == 2) expect_read(12'h014, cap_reset(), 1'b0, "CAP_T1");
    expect_read(12'h020, 32'h10, 1'b0, "STARVE");
    expect_read(12'h024, 32'h4008, 1'b0, "REPLAY");
  endtask

  always @(posedge i_clk) begin
    if (i_rst_n && o_psel && o_penable)
      env.check(i_pready, "APB access phase without PREADY");
  end

endmodule
