`timescale 1ns / 10ps

module tb_flip
  import wb_pkg::*;
  import wb_tb_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n
);

  // invert one bit, at the falling edge so no flop samples a half-written value
  task automatic flip(int s, int d, int e, int b);
    int t;
    int a;
    int dom;
    @(negedge i_clk);
    t = e / ((s == SITE_SPEC_MAP || s == SITE_SPEC_PAR) ? NUM_DOMAINS * ARCH_REGS : ARCH_REGS);
    a = e % ARCH_REGS;
    dom = (e / ARCH_REGS) % NUM_DOMAINS;
    case (s)
      SITE_SPEC_MAP:
      tb_top.u_dut.u_rat.map_tag_r[t][dom][a][b] = ~tb_top.u_dut.u_rat.map_tag_r[t][dom][a][b];
      SITE_SPEC_PAR:
      tb_top.u_dut.u_rat.map_par_r[t][dom][a] = ~tb_top.u_dut.u_rat.map_par_r[t][dom][a];
      SITE_CKPT: flip_ckpt(e, b);
      SITE_IQ: begin
        if (d == 0)
          tb_top.u_dut.u_iq_int.g_queue[0].u_queue.entry_r[e][b] =
              ~tb_top.u_dut.u_iq_int.g_queue[0].u_queue.entry_r[e][b];
        else
          tb_top.u_dut.u_iq_int.g_queue[1].u_queue.entry_r[e][b] =
              ~tb_top.u_dut.u_iq_int.g_queue[1].u_queue.entry_r[e][b];
      end
      SITE_ROB:
      tb_top.u_dut.u_rob.pay_r[e/RENAME_W][e%RENAME_W][b] =
          ~tb_top.u_dut.u_rob.pay_r[e/RENAME_W][e%RENAME_W][b];
      SITE_ROB_PAR:
      tb_top.u_dut.u_rob.par_r[e/RENAME_W][e%RENAME_W] =
          ~tb_top.u_dut.u_rob.par_r[e/RENAME_W][e%RENAME_W];
      default: begin
        if (d == DOM_INT) flip_domain_int(s, e, b);
        else flip_domain_fp(s, e, b);
      end
    endcase
  endtask

  task automatic flip_ckpt(int e, int b);
`ifndef WB_REDUCED
    tb_top.u_dut.u_rat.u_ckpt_ram.g_macro.u_macro.mem_r[e][b] =
        ~tb_top.u_dut.u_rat.u_ckpt_ram.g_macro.u_macro.mem_r[e][b];
`else
    env.fail($sformatf("no checkpoint macro in this build, entry %0d bit %0d", e, b));
`endif
  endtask

  task automatic flip_domain_int(int s, int e, int b);
    int t;
    int a;
    t = e / ARCH_REGS;
    a = e % ARCH_REGS;
    case (s)
      SITE_CMAP:
      tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_cmap.map_r[t][a][b] =
          ~tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_cmap.map_r[t][a][b];
      SITE_CMAP_PAR:
      tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_cmap.par_r[t][a] =
          ~tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_cmap.par_r[t][a];
      SITE_FREE:
      tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.free_r[b] =
          ~tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.free_r[b];
      SITE_FREE_PAR:
      tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.free_par_r[b] =
          ~tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.free_par_r[b];
      SITE_REFILL:
      tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.queue_r[e][b] =
          ~tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.queue_r[e][b];
      SITE_REFILL_PAR:
      tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.queue_par_r[e] =
          ~tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_pool.queue_par_r[e];
      SITE_SHADOW:
      tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_shadow.entry_r[e][b] =
          ~tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_shadow.entry_r[e][b];
      default:
      tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_shadow.entry_par_r[e] =
          ~tb_top.u_dut.u_freelist.g_domain[0].u_domain.u_shadow.entry_par_r[e];
    endcase
  endtask

  task automatic flip_domain_fp(int s, int e, int b);
`ifndef WB_NO_FP
    int t;
    int a;
    t = e / ARCH_REGS;
    a = e % ARCH_REGS;
    case (s)
      SITE_CMAP:
      tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_cmap.map_r[t][a][b] =
          ~tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_cmap.map_r[t][a][b];
      SITE_CMAP_PAR:
      tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_cmap.par_r[t][a] =
          ~tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_cmap.par_r[t][a];
      SITE_FREE:
      tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_pool.free_r[b] =
          ~tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_pool.free_r[b];
      SITE_FREE_PAR:
      tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_pool.free_par_r[b] =
          ~tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_pool.free_par_r[b];
      SITE_REFILL:
      tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_pool.queue_r[e][b] =
          ~tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_pool.queue_r[e][b];
      SITE_REFILL_PAR:
      tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_pool.queue_par_r[e] =
          ~tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_pool.queue_par_r[e];
      SITE_SHADOW:
      tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_shadow.entry_r[e][b] =
          ~tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_shadow.entry_r[e][b];
      default:
      tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_shadow.entry_par_r[e] =
          ~tb_top.u_dut.u_freelist.g_domain[1].u_domain.u_shadow.entry_par_r[e];
    endcase
`else
    env.fail($sformatf("no FP domain in this build, site %0d entry %0d bit %0d", s, e, b));
`endif
  endtask

  // a site row, then a domain, entry and bit of it, each uniformly
  task automatic flip_random(output int s, output int d, output int e, output int b);
    do s = $urandom_range(0, NUM_FLIP_SITES - 1); while (flip_site(s).entries == 0);
    d = $urandom_range(0, flip_site(s).domains - 1);
    e = $urandom_range(0, flip_site(s).entries - 1);
    b = $urandom_range(0, flip_site_bits(s, d) - 1);
    flip(s, d, e, b);
  endtask

endmodule
