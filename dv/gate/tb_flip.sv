`timescale 1ns / 10ps

// The netlist exposes none of the arrays that the bit-flip tests write, so on it every flip
// task stops the run. The signatures follow dv/tb/tb_flip.sv.
module tb_flip
  import wb_pkg::*;
  import wb_tb_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n
);

  task automatic no_flips();
    $fatal(1, "gate: bit flips need the RTL, the netlist has no flip sites");
  endtask

  task automatic flip(int s, int d, int e, int b);
    no_flips();
  endtask

  task automatic flip_ckpt(int e, int b);
    no_flips();
  endtask

  task automatic flip_row(int s, int d, int e, int b);
    no_flips();
  endtask

  task automatic flip_iq(int d, int e, int b);
    no_flips();
  endtask

  task automatic int_fields(ref string name[$], ref int bit_idx[$]);
    no_flips();
  endtask

  // lookups find nothing, so a test stops at its first flip
  int match_rob = -1;
  int match_entry = -1;

  localparam int IQ_READY = 0;
  localparam int IQ_VALID = 1;
  localparam int IQ_STATE_PAR = 2;

  iq_int_sched_t                                     iq_sched [2][IQ_INT_DEPTH];
  logic          [IQ_INT_DEPTH-1:0]                  iq_valid [2];
  logic          [IQ_INT_DEPTH-1:0][INT_SRC_MAX-1:0] iq_ready [2];

  assign iq_sched = '{default: '{default: '0}};
  assign iq_valid = '{default: '0};
  assign iq_ready = '{default: '0};

  // no memory-scheduler entry waits, so a test that flips one finds none
  logic [IQ_MEM_DEPTH-1:0] mem_waiting;
  assign mem_waiting = '0;

  function automatic bit mem_valid(int e);
    return 1'b0;
  endfunction

  function automatic logic [THREAD_W+SEQ_W-1:0] mem_held_id(int e);
    return '0;
  endfunction

  task automatic flip_iq_state(int q, int e, int kind, int b);
    no_flips();
  endtask

  task automatic flip_iq_age(int q, int a, int b);
    no_flips();
  endtask
  rob_idx_t fp_rob[IQ_FP_DEPTH];

  task automatic flip_int_uop(int t, int seq, int b, output int count, output int queue);
    count = 0;
    queue = -1;
    no_flips();
  endtask

  function automatic int mem_entry(int t, int seq);
    return -1;
  endfunction

  function automatic int fp_entry(int t, int seq);
    return -1;
  endfunction

  task automatic flip_iq_waiting(int s, int b, int max_cycles, output bit flipped);
    flipped = 1'b0;
    no_flips();
  endtask

  task automatic iq_fields(int s, ref string name[$], ref int bit_idx[$]);
    no_flips();
  endtask

  task automatic flip_rob_heads(int max_cycles, output int flipped);
    flipped = 0;
    no_flips();
  endtask

  task automatic flip_head(int t, int s, int b, bit nonretry, int max_cycles, output bit flipped);
    flipped = 1'b0;
    no_flips();
  endtask

  function automatic int rob_field_bit(rob_wr_t mask);
    return 0;
  endfunction

  function automatic int first_head_lane(int t);
    return -1;
  endfunction

  task automatic flip_random(output int s, output int d, output int e, output int b,
                             input int sites = NUM_FLIP_SITES);
    s = 0;
    d = 0;
    e = 0;
    b = 0;
    no_flips();
  endtask

  bit mem_copy;

  task automatic flip_mem_state(int e, int field);
    no_flips();
  endtask

  function automatic bit mem_mmio(int e);
    return 1'b0;
  endfunction

endmodule
