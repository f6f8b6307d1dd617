rtl/wb_pkg.sv
rtl/wb_parity.sv
rtl/wb_parity_chk.sv
rtl/wb_ram_1r1w.sv
rtl/wb_regfile_macro.sv
rtl/wb_clk_gate.sv
rtl/wb_dispatch_group.sv
rtl/wb_dispatch.sv
rtl/wb_rat_ready.sv
rtl/wb_rat.sv
rtl/wb_freelist_pool.sv
rtl/wb_freelist_masks.sv
rtl/wb_freelist_shadow.sv
rtl/wb_freelist_shadow_ram.sv
rtl/wb_freelist_cmap.sv
rtl/wb_freelist_domain.sv
rtl/wb_freelist.sv
rtl/wb_rob_list.sv
rtl/wb_rob_exc.sv
rtl/wb_rob_read.sv
rtl/wb_rob_pc.sv
rtl/wb_rob_entry.sv
rtl/wb_rob_pool.sv
rtl/wb_rob.sv
rtl/wb_iq_mux.sv
rtl/wb_iq_age.sv
rtl/wb_iq_bank_write.sv
rtl/wb_iq_wake.sv
rtl/wb_iq_count.sv
rtl/wb_iq_head.sv
rtl/wb_iq_par_report.sv
rtl/wb_iq_queue_write.sv
rtl/wb_iq_queue_issue.sv
rtl/wb_iq_queue.sv
rtl/wb_iq_int.sv
rtl/wb_iq_mem_write.sv
rtl/wb_iq_mem.sv
rtl/wb_replay.sv
rtl/wb_iq_fp_write.sv
rtl/wb_iq_fp.sv
rtl/wb_commit_window.sv
rtl/wb_commit_trap.sv
rtl/wb_commit.sv
rtl/wb_recover_err.sv
rtl/wb_recover.sv
rtl/wb_replay_retry.sv
rtl/wb_ras.sv
rtl/wb_top.sv
