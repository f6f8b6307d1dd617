// directed tests of post-retire rollback, result retry and check-stop

bit rb_expect;
longint rb_cyc;
longint rb_report_cycle[NUM_THREADS];
longint rb_refetch_cycle[NUM_THREADS];
vaddr_t rb_refetch_pc[NUM_THREADS];
int rb_starts[NUM_THREADS];
seq_t rb_last_target[NUM_THREADS];
int rb_refetches[NUM_THREADS];
int rb_retry_kills[NUM_THREADS];
int rb_mcheck_traps[NUM_THREADS];
longint rb_retired_at_report[NUM_THREADS];
vaddr_t rb_pc_of[NUM_THREADS][1024];
typedef struct {
  int   tid;
  seq_t seq;
} rb_entry_t;
rb_entry_t rb_shadow[$];

// the models follow the engine: a rollback rewinds the reference model and the
// cluster's map mirror, a frozen cycle moves the store check's deadline of the
// group due in it, and a check-stopped thread's window is dropped
always @(negedge i_clk) begin
  #0.2;
  if (!i_rst_n) begin
    rb_shadow.delete();
    for (int t = 0; t < NUM_THREADS; t++) begin
      rb_report_cycle[t] = -1;
      rb_refetch_cycle[t] = -1;
      rb_starts[t] = 0;
      rb_refetches[t] = 0;
      rb_retry_kills[t] = 0;
      rb_mcheck_traps[t] = 0;
    end
  end else begin
    for (int l = 0; l < RETIRE_W; l++) begin
      if (o_rt_valid[l]) rb_pc_of[o_rt_tid][o_rt_lane[l].seq] = o_rt_lane[l].pc;
      if (o_rt_valid[l] && o_rt_lane[l].dst_valid)
        rb_shadow.push_back('{tid: int'(o_rt_tid), seq: o_rt_lane[l].seq});
    end
    for (int i = rb_shadow.size() - 1; i >= 0; i--)
      if (!seq_older(o_rt_harden[rb_shadow[i].tid], rb_shadow[i].seq) ||
          (o_rt_rollback[rb_shadow[i].tid] &&
           !seq_older(rb_shadow[i].seq, o_rt_rollback_seq[rb_shadow[i].tid])))
        rb_shadow.delete(i);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (o_rt_rollback[t]) begin
        rb_starts[t]++;
        rb_last_target[t] = o_rt_rollback_seq[t];
        if (!env.lost_sync[t]) env.refm[t].rewind(o_rt_rollback_seq[t]);
        u_cluster.dep_rewind(t, o_rt_rollback_seq[t]);
        for (int i = u_store.window[t].size() - 1; i >= 0; i--)
          if (!seq_older(u_store.window[t][i].seq, o_rt_rollback_seq[t]))
            u_store.window[t].delete(i);
      end
      if (o_rt_ckstop[t]) u_store.window[t].delete();
      if (o_kill[t].valid && o_kill[t].refetch && o_kill[t].reason == KR_ROLLBACK) begin
        rb_refetches[t]++;
        rb_refetch_cycle[t] = rb_cyc;
        rb_refetch_pc[t] = o_kill[t].pc;
      end
      if (o_kill[t].valid && o_kill[t].reason == KR_RETRY && o_kill[t].refetch)
        rb_retry_kills[t]++;
      if (o_trap_valid[t] && o_trap[t].kind == TK_MCHECK) rb_mcheck_traps[t]++;
    end
  end
end

always @(posedge i_clk) rb_cyc++;

// late in the cycle, after a test has raised its reports
always @(negedge i_clk) begin
  #1.0;
  if (i_rst_n) begin
    for (int t = 0; t < NUM_THREADS; t++)
      for (int i = 0; i < u_store.window[t].size(); i++)
        if (u_dut.u_commit.o_harden_hold[t] &&
            u_store.window[t][i].retire_cycle + HARDEN_DELAY == u_store.cyc)
          u_store.window[t][i].retire_cycle++;
  end
end

// eight accumulating chains, so a rollback that leaves the committed map
// unrestored is seen in the values read at the next retires
task automatic rb_chain_program(int t, int n);
  wb_prog_gen gen;
  gen = new(env.prog[t]);
  for (int i = 0; i < n; i++) gen.alu(OP_ADDI, 1 + i % 8, 1 + i % 8, -1, i + 1);
  gen.jump_to(0);
endtask

// late error report in this cycle, called after a negative edge
task automatic rb_report_late(int t, seq_t seq);
  u_cluster.dep_late_tid = tid_t'(t);
  u_cluster.dep_late_seq = seq;
  u_cluster.dep_late_req = 1'b1;
  rb_report_cycle[t] = rb_cyc;
  rb_retired_at_report[NUM_THREADS-1] = env.retired[NUM_THREADS-1];
  @(posedge i_clk);
endtask

// the shadow queue as the retire trace fills it, every chain micro-op writes
function automatic int rb_shadow_count();
  return rb_shadow.size();
endfunction

function automatic logic rb_shadow_head_of(int t, output seq_t seq);
  if (rb_shadow.size() == 0) return 1'b0;
  seq = rb_shadow[0].seq;
  return rb_shadow[0].tid == t;
endfunction

// stop fetch, drain, and check that every register has exactly one owner
task automatic rb_quiesce_check();
  for (int t = 0; t < NUM_THREADS; t++) env.fe_enable[t] = 1'b0;
  run(400);
  env.check(u_dut.u_freelist.g_domain[0].u_domain.own_ok,
            "integer register ownership broken after the test");
`ifndef WB_NO_FP
  env.check(u_dut.u_freelist.g_domain[1].u_domain.own_ok,
            "FP register ownership broken after the test");
`endif
endtask

// T3: one thread rolls back to the oldest shadow entry of a full queue
task automatic test_rb_single();
  seq_t x;
  int t3;
  int tries;
  rb_expect = 1'b1;
  for (int t = 0; t < NUM_THREADS; t++) rb_chain_program(t, 256);
  reset_dut(8);
  run(600);
  @(negedge i_clk);
  #0.5;
  tries = 0;
  while (!(rb_shadow_count() == SHADOW_DEPTH && rb_shadow_head_of(0, x) &&
           seq_older(o_rt_harden[0], x)) && tries < 2000) begin
    @(negedge i_clk);
    #0.5;
    tries++;
  end
  env.check(tries < 2000, "shadow queue never full with a thread 0 entry at its head");
  rb_report_late(0, x);
  run(60);
  t3 = int'(rb_refetch_cycle[0] - rb_report_cycle[0]);
  $display("MEASURE T3 %0d cycles from the error report to the refetch request (target 20), other thread retired %0d during it",
           t3, env.retired[NUM_THREADS-1] - rb_retired_at_report[NUM_THREADS-1]);
  env.check(rb_starts[0] == 1 && rb_last_target[0] == x,
            $sformatf("thread 0 rollback starts %0d, last target %0d, expected one to %0d",
                      rb_starts[0], rb_last_target[0], x));
  env.check(rb_refetches[0] == 1 && rb_refetch_pc[0] == rb_pc_of[0][x],
            $sformatf("thread 0 refetches %0d at pc %h, expected one at %h", rb_refetches[0],
                      rb_refetch_pc[0], rb_pc_of[0][x]));
  env.check(rb_refetch_cycle[0] >= 0 && t3 <= 20, $sformatf("T3 %0d cycles above 20", t3));
  if (NUM_THREADS > 1)
    env.check(env.retired[1] > rb_retired_at_report[1],
              "thread 1 retired nothing during the rollback of thread 0");
  run(3000);
  for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 2000);
  rb_quiesce_check();
endtask

// an older error of the same thread extends the walk, a younger one is dropped
task automatic test_rb_older();
  seq_t young;
  seq_t old;
  rb_expect = 1'b1;
  for (int t = 0; t < NUM_THREADS; t++) rb_chain_program(t, 256);
  reset_dut(8);
  run(800);
  @(negedge i_clk);
  young = env.refm[0].last_seq - 2;
  rb_report_late(0, young);
  repeat (3) @(negedge i_clk);
  old = o_rt_harden[0] + 3;
  rb_report_late(0, old);
  @(negedge i_clk);
  rb_report_late(0, young);
  run(60);
  env.check(rb_starts[0] == 2 && rb_last_target[0] == old,
            $sformatf("thread 0 rollback starts %0d, last target %0d, expected two ending at %0d",
                      rb_starts[0], rb_last_target[0], old));
  env.check(rb_refetches[0] == 1 && rb_refetch_pc[0] == rb_pc_of[0][old],
            $sformatf("thread 0 refetches %0d at pc %h, expected one at %h", rb_refetches[0],
                      rb_refetch_pc[0], rb_pc_of[0][old]));
  run(3000);
  for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 2000);
  rb_quiesce_check();
endtask

// a result error is retried once; two failures escalate to a rollback
task automatic test_rb_retry();
  rb_expect = 1'b1;
  for (int t = 0; t < NUM_THREADS; t++) rb_chain_program(t, 64);
  reset_dut(8);
  run(500);
  u_cluster.dep_tid = 0;
  u_cluster.dep_pc = env.prog[0].base + 39'(4 * 17);
  u_cluster.dep_count = 1;
  run(400);
  env.check(u_cluster.dep_count == 0 && rb_retry_kills[0] == 1 && rb_starts[0] == 0,
            $sformatf("one failure: %0d deposits left, %0d retry flushes, %0d rollbacks",
                      u_cluster.dep_count, rb_retry_kills[0], rb_starts[0]));
  u_cluster.dep_pc = env.prog[0].base + 39'(4 * 41);
  u_cluster.dep_count = 2;
  run(600);
  env.check(u_cluster.dep_count == 0 && rb_retry_kills[0] == 2 && rb_refetches[0] == 1,
            $sformatf("two failures: %0d deposits left, %0d retry flushes, %0d rollback refetches",
                      u_cluster.dep_count, rb_retry_kills[0], rb_refetches[0]));
  env.check(o_rt_ckstop == '0, "check-stop after a retried and an escalated failure");
  run(2000);
  for (int t = 0; t < NUM_THREADS; t++) expect_retired(t, 1500);
  rb_quiesce_check();
endtask

// a committed-map flip during a rollback walk is a machine check of that
// thread, and the other thread keeps retiring
task automatic test_rb_mcheck_walk();
  logic [31:0] data;
  logic err;
  longint other;
  rb_expect = 1'b1;
  for (int t = 0; t < NUM_THREADS; t++) rb_chain_program(t, 256);
  reset_dut(8);
  run(800);
  @(negedge i_clk);
  rb_report_late(0, o_rt_harden[0] + 5);
  while (!o_rt_rollback[0]) @(negedge i_clk);
  env.lost_sync[0] = 1'b1;
  u_dut.u_freelist.g_domain[0].u_domain.u_cmap.par_r[0][9] =
      !u_dut.u_freelist.g_domain[0].u_domain.u_cmap.par_r[0][9];
  run(40);
  env.check(rb_mcheck_traps[0] == 1 && o_rt_ckstop[0],
            $sformatf("thread 0 machine-check traps %0d, check-stop %0d", rb_mcheck_traps[0],
                      o_rt_ckstop[0]));
  other = env.retired[NUM_THREADS-1];
  run(3000);
  if (NUM_THREADS > 1) begin
    env.check(!o_rt_ckstop[1], "thread 1 check-stopped by a thread 0 committed-map error");
    env.check(env.retired[1] - other >= 2000,
              $sformatf("thread 1 retired %0d after the machine check", env.retired[1] - other));
  end
  u_apb.read(12'h040, data, err);
  env.check(data[0], $sformatf("syndrome %h not valid after a machine check", data));
  u_apb.read(12'h05C, data, err);
  env.check(data == 32'd1, $sformatf("machine-check counter %0d, expected 1", data));
  rb_quiesce_check();
endtask
