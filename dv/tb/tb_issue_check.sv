`timescale 1ns / 10ps

module tb_issue_check
  import wb_pkg::*;
  import wb_tb_pkg::*;
(
  input logic                       i_clk,
  input logic                       i_rst_n,

  input logic     [NUM_PORTS-1:0]   i_iss_valid,
  input iss_pkt_t [NUM_PORTS-1:0]   i_iss_pkt,
  input logic     [NUM_PORTS-1:0]   i_iss_cancel,
  input kill_t    [NUM_THREADS-1:0] i_kill,

  input logic     [RETIRE_W-1:0]    i_rt_valid,
  input tid_t                       i_rt_tid,
  input rt_lane_t [RETIRE_W-1:0]    i_rt_lane,
  input seq_t     [NUM_THREADS-1:0] i_rt_harden,
  input logic     [NUM_THREADS-1:0] i_rt_rollback,
  input seq_t     [NUM_THREADS-1:0] i_rt_rollback_seq
);

  // A tag holds a value once an uncancelled packet of its producer has issued, or when it is
  // an initial mapping or the new mapping of a hardened micro-op. It loses the value when it
  // is freed: its producer killed or cancelled, rolled back after retire, or its mapping
  // replaced by a hardened one.
  typedef enum logic [1:0] {
    TAG_DEAD,
    TAG_SPEC,
    TAG_FIXED
  } tag_state_e;

  typedef struct {
    tag_state_e state;
    tid_t tid;
    seq_t seq;
    int port;
    longint cycle;
  } tag_t;

  typedef struct {
    seq_t seq;
    logic fp;
    areg_t arch;
    ptag_t tag;
    ptag_t prev;
  } retired_t;

  tag_t tags[NUM_PTAGS];
  ptag_t cmap[NUM_THREADS][2][32];
  retired_t window[NUM_THREADS][$];

  // packets of the last cycle, judged once their cancel is known
  logic [NUM_PORTS-1:0] last_valid;
  iss_pkt_t last_pkt[NUM_PORTS];
  string last_bad[NUM_PORTS];

  longint cyc = 0;
  longint checked = 0;
  longint dropped = 0;
  int violations = 0;
  bit enable = 1'b1;

  function automatic string pkt_str(int port, iss_pkt_t pkt);
    return $sformatf("port %0d t%0d seq %0d rob %0d cls %0d", port, pkt.tid, pkt.seq, pkt.rob,
                     pkt.cls);
  endfunction

  function automatic logic covered(tid_t tid, seq_t seq);
    return i_kill[tid].valid && seq_killed(seq, i_kill[tid].seq);
  endfunction

  function automatic void free_tag(ptag_t tag);
    tags[tag].state = TAG_DEAD;
  endfunction

  function automatic void reset_state();
    for (int i = 0; i < NUM_PTAGS; i++) tags[i] = '{TAG_DEAD, '0, '0, -1, -1};
    for (int t = 0; t < NUM_THREADS; t++) begin
      window[t].delete();
      for (int i = 0; i < 32; i++) begin
        cmap[t][0][i] = ptag_t'(32 * t + i);
        cmap[t][1][i] = ptag_t'((1 << PREG_W) + 32 * t + i);
        tags[cmap[t][0][i]].state = TAG_FIXED;
        if (FP_EN) tags[cmap[t][1][i]].state = TAG_FIXED;
      end
    end
    last_valid = '0;
  endfunction

  // the first source without a value, as a message
  function automatic string dead_source(int port, iss_pkt_t pkt);
    for (int s = 0; s < NUM_SRC; s++) begin
      if (pkt.src_valid[s] && tags[pkt.src[s]].state == TAG_DEAD)
        return $sformatf("cycle %0d %s reads source %0d tag %h, whose producer has no valid uncancelled issue since the tag was allocated (last issue of the tag t%0d seq %0d port %0d cycle %0d)",
                         cyc, pkt_str(port, pkt), s, pkt.src[s], tags[pkt.src[s]].tid,
                         tags[pkt.src[s]].seq, tags[pkt.src[s]].port, tags[pkt.src[s]].cycle);
    end
    return "";
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_state();
    end else begin
      // retire: committed map mirror and the window
      for (int l = 0; l < RETIRE_W; l++) begin
        if (i_rt_valid[l] && int'(i_rt_tid) < NUM_THREADS && i_rt_lane[l].dst_valid) begin
          automatic int t = int'(i_rt_tid);
          automatic rt_lane_t lane = i_rt_lane[l];
          window[t].push_back('{seq: lane.seq, fp: lane.dst_fp, arch: lane.dst_arch,
                                tag: lane.dst_tag, prev: cmap[t][lane.dst_fp][lane.dst_arch]});
          cmap[t][lane.dst_fp][lane.dst_arch] = lane.dst_tag;
        end
      end

      // rollback frees the new mappings at and after X
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_rt_rollback[t]) begin
          while (window[t].size() > 0 && !seq_older(window[t][$].seq, i_rt_rollback_seq[t])) begin
            automatic retired_t r = window[t].pop_back();
            free_tag(r.tag);
            cmap[t][r.fp][r.arch] = r.prev;
          end
        end
      end

      // hardening frees the previous mapping and fixes the new one
      for (int t = 0; t < NUM_THREADS; t++) begin
        while (window[t].size() > 0 && !seq_older(i_rt_harden[t], window[t][0].seq)) begin
          automatic retired_t r = window[t].pop_front();
          free_tag(r.prev);
          if (tags[r.tag].state == TAG_SPEC && tags[r.tag].tid == tid_t'(t) &&
              tags[r.tag].seq == r.seq)
            tags[r.tag].state = TAG_FIXED;
        end
      end

      // kills free the tags of issued producers they cover
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_kill[t].valid) begin
          for (int i = 0; i < NUM_PTAGS; i++)
            if (tags[i].state == TAG_SPEC && tags[i].tid == tid_t'(t) &&
                seq_killed(tags[i].seq, i_kill[t].seq))
              tags[i].state = TAG_DEAD;
        end
      end

      // cancels of last cycle's packets, then the verdict on them
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!last_valid[p]) continue;
        if (i_iss_cancel[p] && last_pkt[p].dst_valid &&
            tags[last_pkt[p].dst].state == TAG_SPEC && tags[last_pkt[p].dst].tid == last_pkt[p].tid &&
            tags[last_pkt[p].dst].seq == last_pkt[p].seq && tags[last_pkt[p].dst].cycle == cyc - 1)
          tags[last_pkt[p].dst].state = TAG_DEAD;
        if (last_bad[p] == "") continue;
        if (i_iss_cancel[p] || covered(last_pkt[p].tid, last_pkt[p].seq)) begin
          dropped++;
          continue;
        end
        violations++;
        if (enable) env.fail({"issue on a source with no live producer: ", last_bad[p]});
      end

      // this cycle's packets: sources first, then their destinations
      for (int p = 0; p < NUM_PORTS; p++) begin
        last_valid[p] = 1'b0;
        last_bad[p] = "";
        if (i_iss_valid[p] && int'(i_iss_pkt[p].tid) < NUM_THREADS &&
            !covered(i_iss_pkt[p].tid, i_iss_pkt[p].seq)) begin
          last_valid[p] = 1'b1;
          last_pkt[p] = i_iss_pkt[p];
          last_bad[p] = dead_source(p, i_iss_pkt[p]);
          checked++;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (last_valid[p] && last_pkt[p].dst_valid)
          tags[last_pkt[p].dst] = '{TAG_SPEC, last_pkt[p].tid, last_pkt[p].seq, p, cyc};
      end
    end
    cyc++;
  end

endmodule
