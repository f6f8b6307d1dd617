`timescale 1ns / 10ps

module tb_store_check
  import wb_pkg::*;
  import wb_tb_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic     [NUM_THREADS-1:0]        i_st_rel_valid,
  input  seq_t     [NUM_THREADS-1:0]        i_st_rel_seq,
  input  seq_t     [NUM_THREADS-1:0]        i_rt_harden,
  input  logic     [RETIRE_W-1:0]           i_rt_valid,
  input  tid_t                              i_rt_tid,
  input  rt_lane_t [RETIRE_W-1:0]           i_rt_lane,
  input  logic     [NUM_THREADS-1:0]        i_rt_rollback
);

  typedef struct {
    seq_t seq;
    longint retire_cycle;
  } retired_t;

  retired_t window[NUM_THREADS][$];
  seq_t hard_prev[NUM_THREADS];
  seq_t last_retired[NUM_THREADS];
  logic first_cycle;
  longint cyc = 0;
  int errors;

  function automatic logic covers(seq_t h, seq_t s);
    return !seq_older(h, s);
  endfunction

  always @(posedge i_clk) begin
    seq_t h;
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        window[t].delete();
        hard_prev[t] = '1;
        last_retired[t] = '1;
      end
      first_cycle = 1'b1;
    end else begin
      // the trace reports what retired in the previous cycle
      for (int l = 0; l < RETIRE_W; l++) begin
        if (i_rt_valid[l]) begin
          window[i_rt_tid].push_back('{seq: i_rt_lane[l].seq, retire_cycle: cyc - 1});
          last_retired[i_rt_tid] = i_rt_lane[l].seq;
        end
      end

      for (int t = 0; t < NUM_THREADS; t++) begin
        h = i_st_rel_seq[t];
        env.check(i_st_rel_valid[t], $sformatf("thread %0d o_st_rel_valid low after reset", t));
        env.check(i_rt_harden[t] == h, $sformatf("thread %0d o_rt_harden %0d differs from o_st_rel_seq %0d",
                                                 t, i_rt_harden[t], h));
        if (first_cycle)
          env.check(h == '1, $sformatf("thread %0d hardening point %0d after reset, expected 1023",
                                       t, h));
        env.check(!seq_older(h, hard_prev[t]),
                  $sformatf("thread %0d hardening point moved back from %0d to %0d", t,
                            hard_prev[t], h));
        env.check(h == last_retired[t] || seq_older(h, last_retired[t]),
                  $sformatf("thread %0d hardening point %0d is past the retire point %0d", t, h,
                            last_retired[t]));

        // a micro-op retired in cycle r is covered from cycle r+13 on, later when an
        // error report has held the hardening point
        while (window[t].size() > 0) begin
          if (covers(h, window[t][0].seq)) begin
            env.check(cyc >= window[t][0].retire_cycle + HARDEN_DELAY + 1,
                      $sformatf("thread %0d seq %0d retired in cycle %0d released in cycle %0d",
                                t, window[t][0].seq, window[t][0].retire_cycle, cyc));
            void'(window[t].pop_front());
          end else if (cyc >= window[t][0].retire_cycle + HARDEN_DELAY + 1 && !i_rt_rollback[t] &&
                     !errs.active) begin
            env.fail($sformatf("thread %0d seq %0d retired in cycle %0d not released by cycle %0d (H %0d)",
                               t, window[t][0].seq, window[t][0].retire_cycle, cyc, h));
            void'(window[t].pop_front());
          end else break;
        end
        hard_prev[t] = h;
      end
      first_cycle = 1'b0;
    end
    cyc++;
  end

endmodule
