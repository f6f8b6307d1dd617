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
  input  logic     [NUM_THREADS-1:0]        i_rt_rollback,
  input  kill_t    [NUM_THREADS-1:0]        i_kill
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
  int drain_gap;

  function automatic logic covers(seq_t h, seq_t s);
    return !seq_older(h, s);
  endfunction

  // a retired micro-op leaves the executed loads, and a store is marked for release
  function automatic void store_retire(tid_t tid, seq_t seq);
    logic [SEQ_W:0] k;
    for (int i = env.mem.ldq.size() - 1; i >= 0; i--)
      if (env.mem.ldq[i].tid == tid && env.mem.ldq[i].seq == seq) env.mem.ldq.delete(i);
    foreach (env.mem.stq[i]) begin
      if (env.mem.stq[i].tid == tid && env.mem.stq[i].seq == seq) begin
        env.check(env.mem.stq[i].sta && env.mem.stq[i].std,
                  $sformatf("thread %0d store seq %0d retired with address %0d and data %0d done",
                            tid, seq, env.mem.stq[i].sta, env.mem.stq[i].std));
        env.mem.stq[i].retired = 1'b1;
        env.mem.stq[i].retire_cycle = cyc - 1;
        env.mem.stq[i].order = env.mem.retire_order[tid]++;
      end
    end
    // an executed store that retire has passed was issued after its kill
    for (int i = env.mem.stq.size() - 1; i >= 0; i--) begin
      if (env.mem.stq[i].tid == tid && !env.mem.stq[i].retired &&
          seq_older(env.mem.stq[i].seq, seq)) begin
        env.fail($sformatf("thread %0d store seq %0d executed but retire passed it at seq %0d",
                           tid, env.mem.stq[i].seq, seq));
        env.mem.stq.delete(i);
      end
    end
    for (int i = env.mem.ldq.size() - 1; i >= 0; i--) begin
      if (env.mem.ldq[i].tid == tid && seq_older(env.mem.ldq[i].seq, seq)) begin
        env.fail($sformatf("thread %0d load seq %0d executed but retire passed it at seq %0d", tid,
                           env.mem.ldq[i].seq, seq));
        env.mem.ldq.delete(i);
      end
    end

    k = {tid, seq};
    if (env.mem.mmio_state.exists(k)) begin
      env.check(env.mem.mmio_performs.exists(k) && env.mem.mmio_performs[k] == 1,
                $sformatf("thread %0d MMIO load seq %0d retired after %0d performs", tid, seq,
                          env.mem.mmio_performs.exists(k) ? env.mem.mmio_performs[k] : 0));
      env.mem.mmio_state.delete(k);
      if (env.mem.mmio_performs.exists(k)) env.mem.mmio_performs.delete(k);
    end
  endfunction

  // latch the released bit in the first cycle that H covers the store, oldest first
  function automatic void store_release(tid_t tid, seq_t h);
    int pick;
    forever begin
      pick = -1;
      foreach (env.mem.stq[i]) begin
        if (env.mem.stq[i].tid == tid && covers(h, env.mem.stq[i].seq) &&
            (pick < 0 || seq_older(env.mem.stq[i].seq, env.mem.stq[pick].seq)))
          pick = i;
      end
      if (pick < 0) break;
      if (!env.mem.stq[pick].retired)
        env.fail($sformatf("thread %0d store seq %0d released by H %0d before it retired", tid,
                           env.mem.stq[pick].seq, h));
      else
        env.check(cyc >= env.mem.stq[pick].retire_cycle + HARDEN_DELAY + 1,
                  $sformatf("thread %0d store seq %0d retired in cycle %0d released in cycle %0d",
                            tid, env.mem.stq[pick].seq, env.mem.stq[pick].retire_cycle, cyc));
      env.mem.released++;
      env.mem.drain_q.push_back(env.mem.stq[pick]);
      env.mem.stq.delete(pick);
    end
  endfunction

  // released stores reach memory in order, one every cycle or two
  function automatic void store_drain();
    st_entry_t e;
    if (env.mem.drain_q.size() == 0) return;
    if (drain_gap > 0) begin
      drain_gap--;
      return;
    end
    drain_gap = $urandom_range(0, 1);
    e = env.mem.drain_q.pop_front();
    env.check(e.order > env.mem.last_drained[e.tid],
              $sformatf("thread %0d store seq %0d, retired as store %0d, reached memory after store %0d",
                        e.tid, e.seq, e.order, env.mem.last_drained[e.tid]));
    env.mem.last_drained[e.tid] = e.order;
    env.mem.mem[{e.tid, e.addr}] = merge_bytes(env.mem.mem_read(e.tid, e.addr), e.data, e.mask);
    env.mem.drained++;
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
      drain_gap = 0;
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

      // store buffer
      for (int l = 0; l < RETIRE_W; l++)
        if (i_rt_valid[l] && int'(i_rt_tid) < NUM_THREADS) store_retire(i_rt_tid, i_rt_lane[l].seq);
      for (int t = 0; t < NUM_THREADS; t++) store_release(tid_t'(t), i_st_rel_seq[t]);
      for (int t = 0; t < NUM_THREADS; t++)
        if (i_kill[t].valid) env.mem.kill_stores(tid_t'(t), i_kill[t].seq);
      store_drain();
      first_cycle = 1'b0;
    end
    cyc++;
  end

endmodule
