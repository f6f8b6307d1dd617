module wb_freelist_cmap
  import wb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // retire lanes of this domain, later lanes win
    input  logic        [   RETIRE_W-1:0]                i_write,
    input  retire_map_t [   RETIRE_W-1:0]                i_retire,
    output preg_t       [NUM_THREADS-1:0][ARCH_REGS-1:0] o_map,

    output logic  o_perr,
    output tid_t  o_perr_tid,
    output areg_t o_perr_arch
);

  preg_t [NUM_THREADS-1:0][ARCH_REGS-1:0] map_r;
  preg_t [NUM_THREADS-1:0][ARCH_REGS-1:0] map_nxt;
  logic  [NUM_THREADS-1:0][ARCH_REGS-1:0] par_r;
  logic  [NUM_THREADS-1:0][ARCH_REGS-1:0] par_nxt;
  logic  [NUM_THREADS-1:0][ARCH_REGS-1:0] entry_err;
  logic  [   RETIRE_W-1:0]                write_par;

  for (genvar l = 0; l < RETIRE_W; l++) begin : g_lane
    wb_parity #(
        .WIDTH(PREG_W)
    ) u_write_par (
        .i_data  (i_retire[l].new_tag[PREG_W-1:0]),
        .o_parity(write_par[l])
    );
  end

  always_comb begin
    map_nxt = map_r;
    par_nxt = par_r;
    for (int l = 0; l < RETIRE_W; l++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_write[l] && (int'(i_retire[l].tid) == t)) begin
          map_nxt[t][i_retire[l].arch] = i_retire[l].new_tag[PREG_W-1:0];
          par_nxt[t][i_retire[l].arch] = write_par[l];
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar a = 0; a < ARCH_REGS; a++) begin : g_arch
      wb_parity_chk #(
          .WIDTH(PREG_W)
      ) u_entry_chk (
          .i_data  (map_r[t][a]),
          .i_parity(par_r[t][a]),
          .o_err   (entry_err[t][a])
      );
    end
  end

  always_comb begin
    o_perr      = 1'b0;
    o_perr_tid  = '0;
    o_perr_arch = '0;
    for (int t = NUM_THREADS - 1; t >= 0; t--) begin
      for (int a = ARCH_REGS - 1; a >= 0; a--) begin
        if (entry_err[t][a]) begin
          o_perr      = 1'b1;
          o_perr_tid  = tid_t'(t);
          o_perr_arch = areg_t'(a);
        end
      end
    end
  end

  assign o_map = map_r;

  // identity at reset, arch i of thread t at index 32*t+i
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int a = 0; a < ARCH_REGS; a++) begin
          map_r[t][a] <= preg_t'(ARCH_REGS * t + a);
          par_r[t][a] <= ^(PREG_W'(ARCH_REGS * t + a));
        end
      end
    end else begin
      map_r <= map_nxt;
      par_r <= par_nxt;
    end
  end

endmodule
