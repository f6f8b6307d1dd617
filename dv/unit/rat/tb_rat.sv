module tb_rat;
  import wb_pkg::*;

  localparam int FIRST_FREE = ARCH_REGS * NUM_THREADS;
  localparam int MAX_ERRORS = 20;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus
  ikill_t       [NUM_THREADS-1:0]                                 kill;
  logic                                                           d1_valid;
  tid_t                                                           d1_tid;
  seq_t                                                           d1_seq;
  d1_lane_t     [   RENAME_W-1:0]                                 d1_lane;
  ptag_t        [   RENAME_W-1:0]                                 new_tag;
  logic                                                           ckpt_read;
  tid_t                                                           ckpt_read_tid;
  ckpt_id_t                                                       ckpt_read_id;
  logic                                                           ckpt_restore;
  tid_t                                                           ckpt_restore_tid;
  ckpt_id_t                                                       ckpt_restore_id;
  ckpt_mask_t   [NUM_THREADS-1:0]                                 ckpt_free;
  logic         [NUM_THREADS-1:0]                                 copy_commit;
  ptag_t        [NUM_THREADS-1:0][NUM_DOMAINS-1:0][ARCH_REGS-1:0] cmap;
  logic                                                           walk_valid;
  tid_t                                                           walk_tid;
  walk_lane_t   [     WALK_W-1:0]                                 walk_lane;
  wake_t        [   NUM_WAKE-1:0]                                 wake;
  poison_t                                                        poison_kill;
  poison_t                                                        poison_clear;
  poison_slot_t                                                   poison_slot;

  // responses
  ptag_t        [   RENAME_W-1:0][    NUM_SRC-1:0]                src_tag;
  logic         [   RENAME_W-1:0][    NUM_SRC-1:0]                src_ready;
  ptag_t        [   RENAME_W-1:0][    NUM_SRC-1:0]                d2_src_tag;
  logic         [   RENAME_W-1:0][    NUM_SRC-1:0]                d2_check;
  logic         [   RENAME_W-1:0][    NUM_SRC-1:0]                d2_src_ready;
  poison_t      [   RENAME_W-1:0][    NUM_SRC-1:0]                d2_src_poison;
  ptag_t        [   RENAME_W-1:0]                                 prev_tag;
  logic                                                           ckpt_alloc;
  tid_t                                                           ckpt_alloc_tid;
  ckpt_id_t                                                       ckpt_alloc_id;
  logic         [     LANE_W-1:0]                                 ckpt_alloc_lane;
  ckpt_mask_t   [NUM_THREADS-1:0]                                 ckpt_valid;
  seq_t         [NUM_THREADS-1:0][   NUM_CKPT-1:0]                ckpt_seq;
  logic                                                           ckpt_bad;
  err_rpt_t                                                       err;

  wb_rat dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_kill            (kill),
      .i_d1_valid        (d1_valid),
      .i_d1_tid          (d1_tid),
      .i_d1_seq          (d1_seq),
      .i_d1_lane         (d1_lane),
      .i_new_tag         (new_tag),
      .o_src_tag         (src_tag),
      .o_src_ready       (src_ready),
      .o_prev_tag        (prev_tag),
      .i_d2_src_tag      (d2_src_tag),
      .o_d2_src_ready    (d2_src_ready),
      .o_d2_src_poison   (d2_src_poison),
      .o_ckpt_alloc      (ckpt_alloc),
      .o_ckpt_alloc_tid  (ckpt_alloc_tid),
      .o_ckpt_alloc_id   (ckpt_alloc_id),
      .o_ckpt_alloc_lane (ckpt_alloc_lane),
      .o_ckpt_valid      (ckpt_valid),
      .o_ckpt_seq        (ckpt_seq),
      .i_ckpt_read       (ckpt_read),
      .i_ckpt_read_tid   (ckpt_read_tid),
      .i_ckpt_read_id    (ckpt_read_id),
      .i_ckpt_restore    (ckpt_restore),
      .i_ckpt_restore_tid(ckpt_restore_tid),
      .i_ckpt_restore_id (ckpt_restore_id),
      .o_ckpt_bad        (ckpt_bad),
      .i_ckpt_free       (ckpt_free),
      .i_copy_commit     (copy_commit),
      .i_cmap            (cmap),
      .i_walk_valid      (walk_valid),
      .i_walk_tid        (walk_tid),
      .i_walk_lane       (walk_lane),
      .i_wake            (wake),
      .i_poison_kill     (poison_kill),
      .i_poison_clear    (poison_clear),
      .i_poison_slot     (poison_slot),
      .i_iss_err         (1'b0),
      .o_err             (err)
  );

  // reference model
  ptag_t    model_map         [NUM_THREADS] [NUM_DOMAINS] [  ARCH_REGS];
  ptag_t    model_ckpt        [NUM_THREADS] [   NUM_CKPT] [NUM_DOMAINS] [ARCH_REGS];
  bit       model_live        [NUM_THREADS] [   NUM_CKPT];
  seq_t     model_ckpt_seq    [NUM_THREADS] [   NUM_CKPT];
  int       model_age         [NUM_THREADS] [   NUM_CKPT];
  bit       model_ready       [NUM_DOMAINS] [  MAX_PREGS];
  poison_t  model_poison      [NUM_DOMAINS] [  MAX_PREGS];
  bit       model_pending;
  tid_t     model_pending_tid;
  ckpt_id_t model_pending_id;
  bit       restore_bad;
  seq_t     model_seq         [NUM_THREADS];
  int       age_count;

  // wakeup bus rules: last wakeup of each register, poison bits of loads not yet reported
  int       last_wake         [NUM_DOMAINS] [  MAX_PREGS];
  bit       live              [   POISON_W];

  // rename is held off for a thread until this cycle
  int       rename_hold       [NUM_THREADS];
  int       cycle;

  bit       checking;
  bit       expect_err;
  err_rpt_t expected_err;

  int       errors;
  int       test_errors;
  int       passed;
  int       failed;

  function automatic int pregs(int domain);
    return (domain == DOM_INT) ? INT_PREGS : FP_PREGS;
  endfunction

  function automatic ptag_t make_tag(int domain, int index);
    return {1'(domain), PREG_W'(index)};
  endfunction

  function automatic int tag_domain(ptag_t tag);
    return int'(tag[PREG_W]);
  endfunction

  function automatic int tag_index(ptag_t tag);
    return int'(tag[PREG_W-1:0]);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic ptag_t random_new_tag(int domain);
    return make_tag(domain, rand_range(FIRST_FREE, pregs(domain) - 1));
  endfunction

  function automatic bit slot_built(int slot);
    return FP_EN || !((slot == W_FP0) || (slot == W_FP1) || (slot == W_FDIV));
  endfunction

  // poison bit of the load issued on a port the given number of cycles ago, reported at age
  // LSU_RPT_LAT
  function automatic int load_index(int port, int age);
    return port * LSU_RPT_LAT + ((cycle - age) % LSU_RPT_LAT);
  endfunction

  function automatic poison_t load_bit(int port, int age);
    return poison_t'(1) << load_index(port, age);
  endfunction

  task automatic fail(string what);
    errors++;
    test_errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // stimulus helpers
  task automatic clear_inputs();
    kill             = '0;
    d1_valid         = 1'b0;
    d1_tid           = '0;
    d1_seq           = '0;
    d1_lane          = '0;
    new_tag          = '0;
    ckpt_read        = 1'b0;
    ckpt_read_tid    = '0;
    ckpt_read_id     = '0;
    ckpt_restore     = 1'b0;
    ckpt_restore_tid = '0;
    ckpt_restore_id  = '0;
    ckpt_free        = '0;
    copy_commit      = '0;
    walk_valid       = 1'b0;
    walk_tid         = '0;
    walk_lane        = '0;
    wake             = '0;
    poison_kill      = '0;
    poison_clear     = '0;
    poison_slot      = poison_slot_t'(cycle);
  endtask

  task automatic set_src(int lane, int src, int fp, int arch);
    d1_lane[lane].uop.src[src].valid = 1'b1;
    d1_lane[lane].uop.src[src].fp    = 1'(fp);
    d1_lane[lane].uop.src[src].idx   = areg_t'(arch);
  endtask

  task automatic set_dst(int lane, int fp, int arch);
    d1_lane[lane].uop.dst.valid = 1'b1;
    d1_lane[lane].uop.dst.fp    = 1'(fp);
    d1_lane[lane].uop.dst.idx   = areg_t'(arch);
  endtask

  task automatic set_lane(int lane, uop_class_e cls);
    d1_lane[lane].valid   = 1'b1;
    d1_lane[lane].uop.cls = cls;
  endtask

  // dispatch side of the group: bypass flags, last writers, new tags, seq
  task automatic finish_group(int thread);
    d1_valid = 1'b1;
    d1_tid   = tid_t'(thread);
    d1_seq   = model_seq[thread];
    for (int l = 0; l < RENAME_W; l++) begin
      aop_t dst;
      dst = d1_lane[l].uop.dst;
      if (d1_lane[l].valid && dst.valid) begin
        ptag_t tag;
        bit    unique_tag;
        do begin
          tag = random_new_tag(int'(dst.fp));
          unique_tag = ($urandom_range(3) == 0) ||
              (cycle > last_wake[tag_domain(tag)][tag_index(tag)] + LSU_RPT_LAT - 1);
          for (int j = 0; j < l; j++) begin
            if (d1_lane[j].valid && d1_lane[j].uop.dst.valid && (new_tag[j] == tag)) begin
              unique_tag = 1'b0;
            end
          end
        end while (!unique_tag);
        new_tag[l] = tag;
      end else begin
        new_tag[l] = ptag_t'($urandom);
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        d1_lane[l].src_hit[s]  = 1'b0;
        d1_lane[l].src_lane[s] = '0;
        for (int j = 0; j < l; j++) begin
          if (d1_lane[j].valid && d1_lane[j].uop.dst.valid && d1_lane[l].uop.src[s].valid
              && (d1_lane[j].uop.dst.fp == d1_lane[l].uop.src[s].fp)
              && (d1_lane[j].uop.dst.idx == d1_lane[l].uop.src[s].idx)) begin
            d1_lane[l].src_hit[s]  = 1'b1;
            d1_lane[l].src_lane[s] = LANE_W'(j);
          end
        end
      end
      d1_lane[l].prev_hit  = 1'b0;
      d1_lane[l].prev_lane = '0;
      d1_lane[l].map_we    = d1_lane[l].valid && dst.valid;
      for (int j = 0; j < RENAME_W; j++) begin
        if (d1_lane[j].valid && d1_lane[j].uop.dst.valid && dst.valid
            && (d1_lane[j].uop.dst.fp == dst.fp) && (d1_lane[j].uop.dst.idx == dst.idx)) begin
          if (j < l) begin
            d1_lane[l].prev_hit  = 1'b1;
            d1_lane[l].prev_lane = LANE_W'(j);
          end else if (j > l) begin
            d1_lane[l].map_we = 1'b0;
          end
        end
      end
    end
  endtask

  // model reads
  function automatic ptag_t model_read(int thread, aop_t src);
    if (!src.fp && (src.idx == '0)) begin
      return make_tag(DOM_INT, ARCH_REGS * thread);
    end
    return model_map[thread][int'(src.fp)][int'(src.idx)];
  endfunction

  task automatic model_ready_of(input ptag_t tag, output bit ready, output poison_t poison);
    bit      woken;
    poison_t woken_poison;
    woken        = 1'b0;
    woken_poison = '0;
    for (int k = 0; k < NUM_WAKE; k++) begin
      if (wake[k].valid && (wake[k].tag == tag)) begin
        woken        = 1'b1;
        woken_poison = woken_poison | (WAKE_POISON_EN[k] ? wake[k].poison : '0);
      end
    end
    if (!LOAD_SPEC_EN) begin
      woken_poison = '0;
    end
    if (woken) begin
      ready  = ((woken_poison & poison_kill) == '0);
      poison = ready ? woken_poison & ~poison_clear : '0;
    end else begin
      ready = model_ready[tag_domain(tag)][tag_index(tag)] &&
          ((model_poison[tag_domain(tag)][tag_index(tag)] & poison_kill) == '0);
      poison = ((model_poison[tag_domain(tag)][tag_index(tag)] & poison_kill) == '0) ?
          model_poison[tag_domain(tag)][tag_index(tag)] & ~poison_clear : '0;
    end
  endtask

  function automatic int group_branch();
    int lane;
    lane = -1;
    if (d1_valid) begin
      for (int l = 0; l < RENAME_W; l++) begin
        if (d1_lane[l].valid && (d1_lane[l].uop.cls == CL_BR)) begin
          lane = l;
        end
      end
    end
    return lane;
  endfunction

  function automatic int lowest_free(int thread);
    for (int c = 0; c < NUM_CKPT; c++) begin
      if (!model_live[thread][c]) begin
        return c;
      end
    end
    return -1;
  endfunction

  // compare every response against the model
  task automatic check_outputs();
    int thread;
    int branch;
    int free;
    thread = int'(d1_tid);
    if (d1_valid) begin
      for (int l = 0; l < RENAME_W; l++) begin
        if (!d1_lane[l].valid) begin
          continue;
        end
        for (int s = 0; s < NUM_SRC; s++) begin
          aop_t  src;
          ptag_t tag;
          bit    ready;
          src = d1_lane[l].uop.src[s];
          if (!src.valid) begin
            continue;
          end
          if (d1_lane[l].src_hit[s]) begin
            tag   = new_tag[d1_lane[l].src_lane[s]];
            ready = 1'b0;
          end else begin
            tag   = model_read(thread, src);
            ready = !src.fp && (src.idx == '0);
          end
          if (src_tag[l][s] !== tag) begin
            fail($sformatf("lane %0d src %0d tag %h, expected %h", l, s, src_tag[l][s], tag));
          end
          if (src_ready[l][s] !== ready) begin
            fail($sformatf("lane %0d src %0d ready %b, expected %b", l, s, src_ready[l][s], ready));
          end
        end
        if (d1_lane[l].uop.dst.valid) begin
          ptag_t tag;
          if (d1_lane[l].prev_hit) begin
            tag = new_tag[d1_lane[l].prev_lane];
          end else begin
            tag = model_map[thread][int'(d1_lane[l].uop.dst.fp)][int'(d1_lane[l].uop.dst.idx)];
          end
          if (prev_tag[l] !== tag) begin
            fail($sformatf("lane %0d prev %h, expected %h", l, prev_tag[l], tag));
          end
        end
      end
    end

    // ready table read of the previous group, with this cycle's wakeups
    for (int l = 0; l < RENAME_W; l++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        bit      ready;
        poison_t poison;
        if (!d2_check[l][s]) begin
          continue;
        end
        model_ready_of(d2_src_tag[l][s], ready, poison);
        if (d2_src_ready[l][s] !== ready) begin
          fail($sformatf(
               "D2 lane %0d src %0d tag %h ready %b, expected %b",
               l,
               s,
               d2_src_tag[l][s],
               d2_src_ready[l][s],
               ready
               ));
        end
        if (d2_src_poison[l][s] !== poison) begin
          fail($sformatf(
               "D2 lane %0d src %0d tag %h poison %h, expected %h",
               l,
               s,
               d2_src_tag[l][s],
               d2_src_poison[l][s],
               poison
               ));
        end
      end
    end

    branch = group_branch();
    free   = (branch >= 0) ? lowest_free(thread) : -1;
    if (ckpt_alloc !== ((branch >= 0) && (free >= 0))) begin
      fail($sformatf("ckpt_alloc %b, branch lane %0d, free %0d", ckpt_alloc, branch, free));
    end else if (ckpt_alloc) begin
      if ((ckpt_alloc_tid !== d1_tid) || (int'(ckpt_alloc_id) != free)
          || (int'(ckpt_alloc_lane) != branch)) begin
        fail($sformatf(
             "ckpt_alloc tid %0d id %0d lane %0d, expected %0d %0d %0d",
             ckpt_alloc_tid,
             ckpt_alloc_id,
             ckpt_alloc_lane,
             thread,
             free,
             branch
             ));
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int c = 0; c < NUM_CKPT; c++) begin
        if (ckpt_valid[t][c] !== model_live[t][c]) begin
          fail($sformatf("ckpt_valid[%0d][%0d] %b", t, c, ckpt_valid[t][c]));
        end else if (model_live[t][c] && (ckpt_seq[t][c] !== model_ckpt_seq[t][c])) begin
          fail($sformatf(
               "ckpt_seq[%0d][%0d] %h, expected %h", t, c, ckpt_seq[t][c], model_ckpt_seq[t][c]));
        end
      end
    end

    if (ckpt_bad !== (ckpt_restore && restore_bad)) begin
      fail($sformatf("ckpt_bad %b", ckpt_bad));
    end

    if (!expect_err) begin
      if (err.valid !== 1'b0) begin
        fail($sformatf("unexpected error report src %0d index %0d", err.src, err.index));
      end
    end else if (err !== expected_err) begin
      fail($sformatf("error report %p, expected %p", err, expected_err));
    end
  endtask

  // model state update at the clock edge
  task automatic update_model();
    bit    allocated[NUM_DOMAINS][  MAX_PREGS];
    ptag_t next_map [NUM_THREADS][NUM_DOMAINS] [ARCH_REGS];
    int    branch;
    int    free;
    int    thread;

    thread = int'(d1_tid);
    branch = group_branch();
    free   = (branch >= 0) ? lowest_free(thread) : -1;

    // wakeup bus rules
    for (int k = 0; k < NUM_WAKE; k++) begin
      if (wake[k].valid) begin
        last_wake[tag_domain(wake[k].tag)][tag_index(wake[k].tag)] = cycle;
        for (int b = 0; b < POISON_W; b++) begin
          live[b] |= wake[k].poison[b];
        end
      end
    end
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      if (live[load_index(
              m, LSU_RPT_LAT
          )] && !poison_clear[load_index(
              m, LSU_RPT_LAT
          )] && !poison_kill[load_index(
              m, LSU_RPT_LAT
          )]) begin
        fail($sformatf("stimulus leaves poison bit %0d unreported", load_index(m, LSU_RPT_LAT)));
      end
    end
    for (int b = 0; b < POISON_W; b++) begin
      if (poison_clear[b] || poison_kill[b]) begin
        live[b] = 1'b0;
      end
    end

    // ready table
    foreach (allocated[d, p]) allocated[d][p] = 1'b0;
    if (d1_valid) begin
      for (int l = 0; l < RENAME_W; l++) begin
        if (d1_lane[l].valid && d1_lane[l].uop.dst.valid) begin
          allocated[tag_domain(new_tag[l])][tag_index(new_tag[l])] = 1'b1;
        end
      end
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int p = 0; p < pregs(d); p++) begin
        bit      ready;
        poison_t poison;
        model_ready_of(make_tag(d, p), ready, poison);
        if (allocated[d][p]) begin
          ready  = 1'b0;
          poison = '0;
        end
        model_ready[d][p]  = ready;
        model_poison[d][p] = LOAD_SPEC_EN ? poison : '0;
      end
    end

    // maps: rename, walk, restore, copy
    next_map = model_map;
    if (d1_valid) begin
      if (free >= 0) begin
        ptag_t saved[NUM_DOMAINS][ARCH_REGS];
        saved = model_map[thread];
        for (int l = 0; l <= branch; l++) begin
          if (d1_lane[l].valid && d1_lane[l].uop.dst.valid) begin
            saved[int'(d1_lane[l].uop.dst.fp)][int'(d1_lane[l].uop.dst.idx)] = new_tag[l];
          end
        end
        model_ckpt[thread][free] = saved;
      end
      for (int l = 0; l < RENAME_W; l++) begin
        if (d1_lane[l].valid && d1_lane[l].uop.dst.valid) begin
          next_map[thread][int'(d1_lane[l].uop.dst.fp)][int'(d1_lane[l].uop.dst.idx)] = new_tag[l];
        end
      end
    end
    if (walk_valid) begin
      for (int l = WALK_W - 1; l >= 0; l--) begin
        if (walk_lane[l].valid) begin
          next_map[int'(walk_tid)][int'(walk_lane[l].fp)][int'(walk_lane[l].arch)] =
              walk_lane[l].prev_tag;
        end
      end
    end
    if (ckpt_restore && !restore_bad) begin
      next_map[int'(ckpt_restore_tid)] = model_ckpt[int'(ckpt_restore_tid)][int'(ckpt_restore_id)];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (copy_commit[t]) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          for (int a = 0; a < ARCH_REGS; a++) begin
            next_map[t][d][a] = cmap[t][d][a];
          end
        end
      end
    end
    model_map = next_map;

    // checkpoint bookkeeping
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int c = 0; c < NUM_CKPT; c++) begin
        if (ckpt_free[t][c]) begin
          model_live[t][c] = 1'b0;
        end
      end
    end
    if (free >= 0) begin
      model_live[thread][free]     = 1'b1;
      model_ckpt_seq[thread][free] = d1_seq + seq_t'(branch);
      model_age[thread][free]      = age_count++;
    end

    if (ckpt_restore) begin
      restore_bad = 1'b0;
    end

    if (d1_valid) begin
      model_seq[thread] = model_seq[thread] + seq_t'(RENAME_W);
    end
  endtask

  // D2 stage of dispatch: the group's tags come back for the ready table read, which is
  // checked for every source that is not ready without it
  always @(posedge clk) begin
    d2_src_tag <= src_tag;
    for (int l = 0; l < RENAME_W; l++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        d2_check[l][s] <= rst_n && checking && d1_valid && d1_lane[l].valid
            && d1_lane[l].uop.src[s].valid && !src_ready[l][s];
      end
    end
  end

  // responses are checked mid-cycle and the model follows each clock edge
  always @(negedge clk) begin
    if (rst_n && checking) begin
      if ($test$plusargs("trace")) begin
        $display(
            "%0t c%0d d1 %b tid %0d restore %b %0d/%0d copy %b walk %b %0d free %h pend %b hold %0d %0d",
            $time, cycle, d1_valid, d1_tid, ckpt_restore, ckpt_restore_tid, ckpt_restore_id,
            copy_commit, walk_valid, walk_tid, ckpt_free, model_pending, rename_hold[0],
            rename_hold[NUM_THREADS-1]);
      end
      check_outputs();
    end
  end

  always @(posedge clk) begin
    if (rst_n && checking) begin
      update_model();
      cycle++;
    end
  end

  // a restore lands in the cycle after its read, with its kill and the release of younger
  // checkpoints
  task automatic step();
    @(posedge clk);
    #1;
    clear_inputs();
    if (model_pending) begin
      kill[model_pending_tid].valid = 1'b1;
      kill[model_pending_tid].seq = model_ckpt_seq[model_pending_tid][model_pending_id] + 1'b1;
      ckpt_restore = 1'b1;
      ckpt_restore_tid = model_pending_tid;
      ckpt_restore_id = model_pending_id;
      for (int c = 0; c < NUM_CKPT; c++) begin
        if (model_live[model_pending_tid][c] &&
            (model_age[model_pending_tid][c] >= model_age[model_pending_tid][model_pending_id])) begin
          ckpt_free[model_pending_tid][c] = 1'b1;
        end
      end
      model_pending = 1'b0;
    end
  endtask

  task automatic model_reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        for (int a = 0; a < ARCH_REGS; a++) begin
          model_map[t][d][a] = make_tag(d, ARCH_REGS * t + a);
        end
      end
      for (int c = 0; c < NUM_CKPT; c++) begin
        model_live[t][c] = 1'b0;
      end
      model_seq[t]   = seq_t'(t * 64);
      rename_hold[t] = 0;
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int p = 0; p < MAX_PREGS; p++) begin
        model_ready[d][p]  = 1'b1;
        model_poison[d][p] = '0;
        last_wake[d][p]    = -LSU_RPT_LAT;
      end
    end
    for (int b = 0; b < POISON_W; b++) begin
      live[b] = 1'b0;
    end
    model_pending = 1'b0;
    restore_bad   = 1'b0;
    age_count     = 0;
    expect_err    = 1'b0;
  endtask

  task automatic do_reset();
    clear_inputs();
    checking = 1'b0;
    rst_n    = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    checking = 1'b1;
  endtask

  // read every map entry of a thread through the rename read port
  task automatic probe_map(int thread);
    int slot;
    slot = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        int lane;
        // integer registers are read through the first two sources only
        while ((d == DOM_INT) && ((slot % NUM_SRC) >= INT_SRC_MAX)) begin
          slot++;
          if ((slot % (RENAME_W * NUM_SRC)) == 0) begin
            finish_group(thread);
            step();
          end
        end
        lane = (slot / NUM_SRC) % RENAME_W;
        set_lane(lane, CL_ALU);
        set_src(lane, slot % NUM_SRC, d, a);
        slot++;
        if ((slot % (RENAME_W * NUM_SRC)) == 0) begin
          finish_group(thread);
          step();
        end
      end
    end
    if ((slot % (RENAME_W * NUM_SRC)) != 0) begin
      finish_group(thread);
      step();
    end
  endtask

  task automatic probe_all();
    for (int t = 0; t < NUM_THREADS; t++) begin
      probe_map(t);
    end
  endtask

  task automatic start_test();
    test_errors = 0;
  endtask

  task automatic end_test(string name);
    if ($test$plusargs("verbose")) begin
      $display("%s done at cycle %0d, time %0t", name, cycle, $time);
    end
    if (test_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %0d mismatches", name, test_errors);
    end
  endtask

  // read in the report cycle, restore in the next one
  task automatic request_restore(int thread, int id);
    ckpt_read           = 1'b1;
    ckpt_read_tid       = tid_t'(thread);
    ckpt_read_id        = ckpt_id_t'(id);
    model_pending       = 1'b1;
    model_pending_tid   = tid_t'(thread);
    model_pending_id    = ckpt_id_t'(id);
    rename_hold[thread] = cycle + 3;
  endtask

  // the branch ends its group
  task automatic branch_group(int thread, int branch_lane, int fp);
    for (int l = 0; l <= branch_lane; l++) begin
      set_lane(l, (l == branch_lane) ? CL_BR : CL_ALU);
      set_src(l, 0, fp, 1 + l);
      set_dst(l, fp, 1 + (l % 2));
    end
    set_dst(branch_lane, fp, 3 + branch_lane);
    finish_group(thread);
  endtask

  // random operand with collisions forced through a small register pool
  function automatic aop_t random_operand(bit narrow);
    aop_t op;
    op.valid = 1'b1;
    op.fp    = FP_EN ? 1'($urandom_range(3) == 0) : 1'b0;
    if (narrow) begin
      op.idx = areg_t'(rand_range(op.fp ? 0 : 1, 4));
    end else begin
      op.idx = areg_t'(rand_range(op.fp ? 0 : 1, ARCH_REGS - 1));
    end
    return op;
  endfunction

  task automatic random_group(int thread);
    int lanes;
    int branch;
    bit narrow;
    lanes  = rand_range(1, RENAME_W);
    branch = ($urandom_range(3) == 0) ? lanes - 1 : -1;
    narrow = 1'($urandom_range(1));
    for (int l = 0; l < lanes; l++) begin
      set_lane(l, (l == branch) ? CL_BR : CL_ALU);
      for (int s = 0; s < NUM_SRC; s++) begin
        if ($urandom_range(3) != 0) begin
          d1_lane[l].uop.src[s] = random_operand(narrow);
          if ((s >= INT_SRC_MAX) && !d1_lane[l].uop.src[s].fp) begin
            d1_lane[l].uop.src[s].valid = 1'b0;
          end
          if ((s < INT_SRC_MAX) && ($urandom_range(15) == 0)) begin
            d1_lane[l].uop.src[s].fp  = 1'b0;
            d1_lane[l].uop.src[s].idx = '0;
          end
        end
      end
      if ($urandom_range(4) != 0) begin
        d1_lane[l].uop.dst = random_operand(narrow);
      end
    end
    finish_group(thread);
  endtask

  // Wakeups go only to registers that are not ready and are not allocated this cycle, one slot
  // each, as a producer issues again only after its poison was killed. Every poison bit is
  // reported within its slot's life.
  // reports at the fixed age
  task automatic report_poison();
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      if (live[load_index(m, LSU_RPT_LAT)]) begin
        if ($urandom_range(2) == 0) begin
          poison_kill |= load_bit(m, LSU_RPT_LAT);
        end else begin
          poison_clear |= load_bit(m, LSU_RPT_LAT);
        end
      end
    end
  endtask

  task automatic random_wakes();
    ptag_t woken[$];
    for (int k = 0; k < NUM_WAKE; k++) begin
      if (slot_built(k) && ($urandom_range(4) == 0)) begin
        ptag_t tag;
        bit    clash;
        int    thread;
        int domain;
        thread = rand_range(0, NUM_THREADS - 1);
        domain = rand_range(0, NUM_DOMAINS - 1);
        if (!WAKE_INT_EN[k]) begin
          domain = DOM_FP;
        end else if (!WAKE_FP_EN[k]) begin
          domain = DOM_INT;
        end
        if ((domain == DOM_FP) && !FP_EN) begin
          continue;
        end
        if ($urandom_range(1) == 0) begin
          tag = model_map[thread][domain][rand_range(1, ARCH_REGS-1)];
        end else begin
          tag = random_new_tag(domain);
        end
        clash = model_ready[tag_domain(tag)][tag_index(tag)];
        for (int l = 0; l < RENAME_W; l++) begin
          if (d1_valid && d1_lane[l].valid && d1_lane[l].uop.dst.valid && (new_tag[l] == tag)) begin
            clash = 1'b1;
          end
        end
        foreach (woken[i]) begin
          if (woken[i] == tag) begin
            clash = 1'b1;
          end
        end
        if (!clash) begin
          woken.push_back(tag);
          wake[k].valid = 1'b1;
          wake[k].tag   = tag;
          if ((k == W_MEM0) || (k == W_MEM1)) begin
            if (LOAD_SPEC_EN && ($urandom_range(1) == 0)) begin
              wake[k].poison = load_bit(k - W_MEM0, 1);
            end
          end else if (LOAD_SPEC_EN && WAKE_POISON_EN[k] && ($urandom_range(1) == 0)) begin
            // age 4 is reported in this cycle, like a multiply that leaves in its load's report cycle
            for (int m = 0; m < NUM_MEM_PORTS; m++) begin
              for (int age = 2; age <= LSU_RPT_LAT; age++) begin
                if (live[load_index(m, age)] && ($urandom_range(1) == 0)) begin
                  wake[k].poison |= load_bit(m, age);
                end
              end
            end
          end
        end
      end
    end

    // now and then a cancel or an early report
    report_poison();
    if (LOAD_SPEC_EN && ($urandom_range(15) == 0)) begin
      poison_kill |= poison_t'(1 << $urandom_range(POISON_W - 1));
    end
    if (LOAD_SPEC_EN && ($urandom_range(15) == 0)) begin
      poison_clear |= poison_t'(1 << $urandom_range(POISON_W - 1));
    end
  endtask

  // tests

  task automatic test_reset_state();
    start_test();
    probe_all();
    end_test("reset_state");
  endtask

  task automatic test_bypass_patterns();
    start_test();
    for (int t = 0; t < NUM_THREADS; t++) begin
      // one register written by every lane, each lane reading the one before
      for (int l = 0; l < RENAME_W; l++) begin
        set_lane(l, CL_ALU);
        set_src(l, 0, 0, 5);
        set_src(l, 1, 0, 6);
        set_dst(l, 0, 5);
      end
      finish_group(t);
      step();

      // chains across two registers and the same index in both domains
      set_lane(0, CL_ALU);
      set_dst(0, 0, 1);
      set_src(0, 0, 0, 1);
      set_lane(1, CL_ALU);
      set_src(1, 0, 0, 1);
      set_dst(1, 0, 2);
      set_lane(2, CL_ALU);
      set_src(2, 0, 0, 1);
      set_src(2, 1, 0, 2);
      if (FP_EN) begin
        set_src(2, 2, 1, 1);
      end
      set_dst(2, 0, 1);
      set_lane(3, CL_ALU);
      set_src(3, 0, 0, 1);
      set_src(3, 1, 0, 2);
      if (FP_EN) begin
        set_src(3, 2, 1, 3);
      end
      set_dst(3, int'(FP_EN), 1);
      finish_group(t);
      step();

      // x0 in every source
      for (int l = 0; l < RENAME_W; l++) begin
        set_lane(l, CL_ALU);
        for (int s = 0; s < INT_SRC_MAX; s++) begin
          set_src(l, s, 0, 0);
        end
        set_dst(l, 0, 7 + l);
      end
      finish_group(t);
      step();

      // every pairing of writer lane and reader lane
      for (int w = 0; w < RENAME_W - 1; w++) begin
        for (int r = w + 1; r < RENAME_W; r++) begin
          for (int l = 0; l < RENAME_W; l++) begin
            set_lane(l, CL_ALU);
            set_src(l, 0, 0, 10);
            set_src(l, 1, 0, 11 + l);
          end
          set_dst(w, 0, 10);
          set_dst(r, 0, 10);
          finish_group(t);
          step();
        end
      end
    end
    probe_all();
    end_test("bypass_patterns");
  endtask

  task automatic test_ckpt_each_lane();
    start_test();
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int b = 0; b < RENAME_W; b++) begin
        int id;
        branch_group(t, b, 0);
        id = lowest_free(t);
        step();

        // wrong path after the branch
        for (int l = 0; l < RENAME_W; l++) begin
          set_lane(l, CL_ALU);
          set_dst(l, 0, 1 + l);
        end
        finish_group(t);
        step();
        if (FP_EN) begin
          for (int l = 0; l < RENAME_W; l++) begin
            set_lane(l, CL_ALU);
            set_dst(l, 1, 1 + l);
          end
          finish_group(t);
          step();
        end

        request_restore(t, id);
        step();

        // the other thread renames while the checkpoint is read
        if (NUM_THREADS > 1) begin
          random_group(1 - t);
        end
        step();
        probe_map(t);
      end
    end
    end_test("ckpt_each_lane");
  endtask

  task automatic test_ckpt_exhaustion();
    int ids[$];
    start_test();
    for (int t = 0; t < NUM_THREADS; t++) begin
      ids.delete();
      for (int n = 0; n < NUM_CKPT + 2; n++) begin
        if (lowest_free(t) >= 0) begin
          ids.push_back(lowest_free(t));
        end
        branch_group(t, n % RENAME_W, n % NUM_DOMAINS);
        step();
      end

      // release a middle branch as resolved
      ckpt_free[t][ids[1]] = 1'b1;
      step();

      // nested restores, youngest first then an older one
      request_restore(t, ids[ids.size()-1]);
      step();
      step();
      probe_map(t);
      branch_group(t, 2, 0);
      step();
      random_group(t);
      step();
      request_restore(t, ids[2]);
      step();
      step();
      probe_map(t);
      request_restore(t, ids[0]);
      step();
      step();
      probe_map(t);
    end
    end_test("ckpt_exhaustion");
  endtask

  task automatic random_cmap(int thread);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        cmap[thread][d][a] = (d == DOM_INT && a == 0) ? make_tag(DOM_INT, ARCH_REGS * thread) :
            random_new_tag(d);
      end
    end
  endtask

  task automatic test_copy_commit();
    int id;
    start_test();
    for (int t = 0; t < NUM_THREADS; t++) begin
      random_group(t);
      step();
      random_cmap(t);
      copy_commit[t] = 1'b1;
      kill[t].valid  = 1'b1;
      step();
      probe_map(t);
    end

    // both threads at once
    for (int t = 0; t < NUM_THREADS; t++) begin
      random_cmap(t);
      copy_commit[t] = 1'b1;
      kill[t].valid  = 1'b1;
    end
    step();
    probe_all();

    // a copy in the cycle after a restore replaces the restored map
    branch_group(0, 1, 0);
    id = lowest_free(0);
    step();
    random_group(0);
    step();
    request_restore(0, id);
    step();
    step();
    random_cmap(0);
    copy_commit[0] = 1'b1;
    step();
    step();
    probe_map(0);
    end_test("copy_commit");
  endtask

  task automatic test_walk();
    start_test();
    for (int t = 0; t < NUM_THREADS; t++) begin
      // two lanes of one row name the same register
      walk_valid = 1'b1;
      walk_tid   = tid_t'(t);
      for (int l = 0; l < WALK_W; l++) begin
        walk_lane[l].valid    = 1'b1;
        walk_lane[l].fp       = 1'b0;
        walk_lane[l].arch     = areg_t'(((l % 2) != 0) ? 9 : 8);
        walk_lane[l].prev_tag = random_new_tag(DOM_INT);
        walk_lane[l].new_tag  = random_new_tag(DOM_INT);
      end
      step();
      probe_map(t);

      // rows on consecutive cycles, youngest first, overlapping registers
      for (int row = 0; row < 4; row++) begin
        walk_valid = 1'b1;
        walk_tid   = tid_t'(t);
        for (int l = 0; l < WALK_W; l++) begin
          walk_lane[l].valid    = ($urandom_range(3) != 0);
          walk_lane[l].fp       = FP_EN ? 1'($urandom_range(1)) : 1'b0;
          walk_lane[l].arch     = areg_t'(rand_range(1, 4));
          walk_lane[l].prev_tag = random_new_tag(int'(walk_lane[l].fp));
          walk_lane[l].new_tag  = random_new_tag(int'(walk_lane[l].fp));
        end
        // the other thread keeps renaming
        if (NUM_THREADS > 1) begin
          random_group(1 - t);
        end
        step();
      end
      probe_map(t);
    end
    end_test("walk");
  endtask

  task automatic test_wakeup();
    ptag_t   tag;
    poison_t poison;
    start_test();

    // allocate x12, then read it without and with a same-cycle wakeup
    set_lane(0, CL_ALU);
    set_dst(0, 0, 12);
    finish_group(0);
    tag = new_tag[0];
    step();
    set_lane(0, CL_ALU);
    set_src(0, 0, 0, 12);
    finish_group(0);
    step();
    set_lane(0, CL_ALU);
    set_src(0, 0, 0, 12);
    set_lane(1, CL_ALU);
    set_src(1, 1, 0, 12);
    finish_group(0);
    wake[W_MEM1].valid = 1'b1;
    wake[W_MEM1].tag   = tag;
    step();
    set_lane(3, CL_ALU);
    set_src(3, 1, 0, 12);
    finish_group(0);
    step();

    // a bypassed source stays not ready
    set_lane(0, CL_ALU);
    set_dst(0, 0, 13);
    set_lane(1, CL_ALU);
    set_src(1, 0, 0, 13);
    finish_group(0);
    step();

    // every wakeup slot, with a register of a domain it writes
    for (int k = 0; k < NUM_WAKE; k++) begin
      int domain;
      domain = WAKE_FP_EN[k] ? NUM_DOMAINS - 1 : DOM_INT;
      if (!slot_built(k)) begin
        continue;
      end
      set_lane(0, CL_ALU);
      set_dst(0, domain, 14);
      finish_group(0);
      tag = new_tag[0];
      step();
      set_lane(k % RENAME_W, CL_ALU);
      set_src(k % RENAME_W, k % ((domain != DOM_INT) ? NUM_SRC : INT_SRC_MAX), domain, 14);
      finish_group(0);
      wake[k].valid = 1'b1;
      wake[k].tag   = tag;
      step();
    end

    // poison inherited from two loads, one reported clean and the other killed
    if (LOAD_SPEC_EN) begin
      poison_t older_load;
      poison_t younger_load;
      poison_t other_port;
      set_lane(0, CL_ALU);
      set_dst(0, 0, 15);
      set_lane(1, CL_ALU);
      set_dst(1, 0, 16);
      finish_group(0);
      step();
      older_load          = load_bit(0, 3);
      younger_load        = load_bit(0, 2);
      other_port          = load_bit(1, 2);
      wake[W_ALU0].valid  = 1'b1;
      wake[W_ALU0].tag    = model_map[0][0][15];
      wake[W_ALU0].poison = older_load | younger_load;
      wake[W_ALU1].valid  = 1'b1;
      wake[W_ALU1].tag    = model_map[0][0][16];
      wake[W_ALU1].poison = other_port;
      set_lane(0, CL_ALU);
      set_src(0, 0, 0, 15);
      set_src(0, 1, 0, 16);
      finish_group(0);
      step();
      poison_clear = older_load;
      set_lane(0, CL_ALU);
      set_src(0, 0, 0, 15);
      set_src(0, 1, 0, 16);
      finish_group(0);
      step();
      poison_kill  = younger_load;
      poison_clear = other_port;
      set_lane(0, CL_ALU);
      set_src(0, 0, 0, 15);
      set_src(0, 1, 0, 16);
      finish_group(0);
      step();
      set_lane(0, CL_ALU);
      set_src(0, 0, 0, 15);
      set_src(0, 1, 0, 16);
      finish_group(0);
      step();
    end
    end_test("wakeup");
  endtask

  // wakeup, hit report and poison broadcast in the D1 and D2 cycles of the reader
  task automatic test_poison_d1();
    ptag_t tag[3];
    poison_t load;
    poison_t cancelled;
    poison_t other_port;
    start_test();
    if (LOAD_SPEC_EN) begin
      for (int l = 0; l < 3; l++) begin
        set_lane(l, CL_ALU);
        set_dst(l, 0, 20 + l);
      end
      finish_group(0);
      for (int l = 0; l < 3; l++) begin
        tag[l] = new_tag[l];
      end
      step();

      // a load wakeup, a dependent cancelled in its own cycle and one of ages 2 and 3
      load       = load_bit(0, 1);
      cancelled  = load_bit(1, 2);
      other_port = load_bit(1, 3);
      set_lane(0, CL_ALU);
      set_src(0, 0, 0, 20);
      set_src(0, 1, 0, 21);
      set_lane(1, CL_ALU);
      set_src(1, 0, 0, 22);
      finish_group(0);
      wake[W_MEM0].valid  = 1'b1;
      wake[W_MEM0].tag    = tag[0];
      wake[W_MEM0].poison = load;
      wake[W_ALU1].valid  = 1'b1;
      wake[W_ALU1].tag    = tag[1];
      wake[W_ALU1].poison = cancelled;
      wake[W_ALU0].valid  = 1'b1;
      wake[W_ALU0].tag    = tag[2];
      wake[W_ALU0].poison = other_port | load_bit(0, 3);
      poison_clear        = load_bit(0, 3);
      poison_kill         = cancelled;
      step();

      // the load killed and the other bit reported clean, then the killed tag woken again
      for (int c = 0; c < 3; c++) begin
        set_lane(0, CL_ALU);
        set_src(0, 0, 0, 20);
        set_src(0, 1, 0, 22);
        set_lane(2, CL_ALU);
        set_src(2, 1, 0, 21);
        finish_group(0);
        if (c == 0) begin
          poison_kill  = load;
          poison_clear = other_port;
        end else if (c == 1) begin
          wake[W_MEM1].valid = 1'b1;
          wake[W_MEM1].tag   = tag[1];
        end
        step();
      end

      // a wakeup of a killed tag without poison, and an allocation over a wakeup
      set_lane(0, CL_ALU);
      set_src(0, 0, 0, 20);
      finish_group(0);
      wake[W_FILL].valid = 1'b1;
      wake[W_FILL].tag   = tag[0];
      step();
      set_lane(0, CL_ALU);
      set_src(0, 0, 0, 20);
      finish_group(0);
      step();
    end
    end_test("poison_d1");
  endtask

  // a load wakeup held until its report in each stage of the reader, reported clean in the
  // first run and killed in the second, with a dependent woken in between
  task automatic test_load_report();
    ptag_t   load_tag;
    ptag_t   use_tag;
    poison_t load;
    start_test();
    if (LOAD_SPEC_EN) begin
      for (int run = 0; run < 2; run++) begin
        set_lane(0, CL_LOAD);
        set_dst(0, 0, 24);
        set_lane(1, CL_ALU);
        set_dst(1, 0, 25);
        finish_group(0);
        load_tag = new_tag[0];
        use_tag  = new_tag[1];
        step();
        load = load_bit(1, 1);
        for (int age = 1; age <= LSU_RPT_LAT + 1; age++) begin
          set_lane(0, CL_ALU);
          set_src(0, 0, 0, 24);
          set_src(0, 1, 0, 25);
          set_lane(3, CL_ALU);
          set_src(3, 1, 0, 24);
          finish_group(0);
          if (age == 1) begin
            wake[W_MEM1].valid  = 1'b1;
            wake[W_MEM1].tag    = load_tag;
            wake[W_MEM1].poison = load;
          end else if (age == 2 + run) begin
            wake[W_ALUBR].valid  = 1'b1;
            wake[W_ALUBR].tag    = use_tag;
            wake[W_ALUBR].poison = load;
          end
          if (age == LSU_RPT_LAT) begin
            if (run == 0) begin
              poison_clear = load;
            end else begin
              poison_kill = load;
            end
          end
          step();
        end
      end
    end
    end_test("load_report");
  endtask

  // A flushed producer's register is allocated again while its wakeup is held, in each stage
  // of the hold, for a load and for a dependent of a load. The new mapping stays not ready
  // after the old wakeup's report.
  task automatic test_realloc_held();
    ptag_t   old_tag;
    poison_t load;
    int      slot;
    int      first;
    start_test();
    if (LOAD_SPEC_EN) begin
      for (int run = 0; run < 2; run++) begin
        slot  = (run == 0) ? W_MEM0 : W_ALU1;
        first = (run == 0) ? 1 : 2;
        for (int delay = 0; delay <= LSU_RPT_LAT - first; delay++) begin
          set_lane(0, CL_LOAD);
          set_dst(0, 0, 26);
          finish_group(0);
          old_tag = new_tag[0];
          step();
          load = load_bit(0, first);
          for (int age = first; age <= LSU_RPT_LAT + 2; age++) begin
            if (age == first) begin
              wake[slot].valid  = 1'b1;
              wake[slot].tag    = old_tag;
              wake[slot].poison = load;
            end
            if (age == first + delay) begin
              set_lane(0, CL_ALU);
              set_dst(0, 0, 27);
              finish_group(0);
              new_tag[0] = old_tag;
            end else if (age > first + delay) begin
              set_lane(1, CL_ALU);
              set_src(1, 0, 0, 27);
              finish_group(0);
            end
            if (age == LSU_RPT_LAT) begin
              poison_clear = load;
            end
            step();
          end
        end
      end
    end
    end_test("realloc_held");
  endtask

  task automatic test_parity();
    int thread;
    int arch;
    int bit_index;
    int id;
    start_test();
    thread                                    = NUM_THREADS - 1;
    arch                                      = 17;
    bit_index                                 = 2;

    // flip a map bit, which is reported every cycle until repaired
    dut.map_tag_r[thread][0][arch][bit_index] = ~dut.map_tag_r[thread][0][arch][bit_index];
    model_map[thread][0][arch][bit_index]     = ~model_map[thread][0][arch][bit_index];
    expect_err                                = 1'b1;
    expected_err                              = '0;
    expected_err.valid                        = 1'b1;
    expected_err.src                          = ES_SPEC_MAP;
    expected_err.index                        = 8'(arch);
    expected_err.tid_known                    = 1'b1;
    expected_err.tid                          = tid_t'(thread);
    step();

    // the bad entry is saved in a checkpoint, then the map is repaired
    set_lane(0, CL_BR);
    set_src(0, 0, 0, arch);
    finish_group(thread);
    id = lowest_free(thread);
    step();
    random_cmap(thread);
    copy_commit[thread] = 1'b1;
    kill[thread].valid  = 1'b1;
    step();
    expect_err = 1'b0;
    step();

    // restoring the checkpoint reports its row and leaves the map alone
    request_restore(thread, id);
    step();
    restore_bad        = 1'b1;
    expect_err         = 1'b1;
    expected_err.src   = ES_CKPT;
    expected_err.index = 8'(id);
    step();
    expect_err = 1'b0;
    step();
    probe_map(thread);
    end_test("parity");
  endtask

  // random traffic on one seed
  task automatic test_random(int seed, int cycles);
    start_test();
    void'($urandom(seed));
    for (int n = 0; n < cycles; n++) begin
      int thread;
      int walk_thread;
      bit restore_busy[NUM_THREADS];
      for (int t = 0; t < NUM_THREADS; t++) begin
        restore_busy[t] = (rename_hold[t] > cycle) || (model_pending && (int'(model_pending_tid) == t));
      end

      // recovery commands
      walk_thread = -1;
      case ($urandom_range(
          19
      ))
        0: begin
          thread = rand_range(0, NUM_THREADS - 1);
          if (!restore_busy[thread]) begin
            int live[$];
            for (int c = 0; c < NUM_CKPT; c++) begin
              if (model_live[thread][c]) begin
                live.push_back(c);
              end
            end
            if (live.size() > 0) begin
              request_restore(thread, live[$urandom_range(live.size()-1)]);
            end
          end
        end
        1: begin
          thread = rand_range(0, NUM_THREADS - 1);
          if (!restore_busy[thread]) begin
            random_cmap(thread);
            copy_commit[thread] = 1'b1;
            kill[thread].valid  = 1'b1;
            rename_hold[thread] = cycle + 1;
          end
        end
        2, 3: begin
          thread = rand_range(0, NUM_THREADS - 1);
          if (!restore_busy[thread]) begin
            walk_valid  = 1'b1;
            walk_tid    = tid_t'(thread);
            walk_thread = thread;
            for (int l = 0; l < WALK_W; l++) begin
              walk_lane[l]          = '0;
              walk_lane[l].valid    = ($urandom_range(3) != 0);
              walk_lane[l].fp       = FP_EN ? 1'($urandom_range(1)) : 1'b0;
              walk_lane[l].arch     = areg_t'(rand_range(walk_lane[l].fp ? 0 : 1, 6));
              walk_lane[l].prev_tag = random_new_tag(int'(walk_lane[l].fp));
              walk_lane[l].new_tag  = random_new_tag(int'(walk_lane[l].fp));
            end
          end
        end
        4, 5: begin
          thread = rand_range(0, NUM_THREADS - 1);
          for (int c = 0; c < NUM_CKPT; c++) begin
            if (model_live[thread][c] && ($urandom_range(3) == 0)) begin
              ckpt_free[thread][c] = 1'b1;
            end
          end
        end
        default: ;
      endcase

      // rename from a thread that may rename this cycle
      thread = rand_range(0, NUM_THREADS - 1);
      if ((rename_hold[thread] <= cycle) && !kill[thread].valid && (walk_thread != thread)
          && !(model_pending && (int'(model_pending_tid) == thread))
          && ($urandom_range(
              7
          ) != 0)) begin
        random_group(thread);
      end
      random_wakes();
      step();
    end

    // let a restore in flight land and every live poison bit be reported before the final read
    for (int n = 0; n < LSU_RPT_LAT; n++) begin
      report_poison();
      step();
    end
    probe_all();
    end_test($sformatf("random seed %0d", seed));
  endtask

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    cycle  = 0;
    do_reset();

    test_reset_state();
    test_bypass_patterns();
    test_ckpt_each_lane();
    do_reset();
    test_ckpt_exhaustion();
    do_reset();
    test_copy_commit();
    test_walk();
    test_wakeup();
    test_poison_d1();
    test_load_report();
    test_realloc_held();
    test_parity();
    do_reset();
    test_random(1, 3000);
    test_random(7, 3000);
    do_reset();
    test_random(12345, 3000);

    $display("tb_rat: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
