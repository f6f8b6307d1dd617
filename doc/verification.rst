Verification plan
=================

The engine is verified at its ports against a transaction-level reference
model, with unit testbenches for the units whose state is hardest to reach
from the ports (``wb_rat``, ``wb_freelist``, the three schedulers, with
``wb_replay`` beside the memory scheduler, and ``wb_ras``), rumur models of
the retire, hardening and rollback protocol, SymbiYosys proofs of parts of
the free list, the age matrix and the reorder-buffer list, and planted
faults that measure whether the tests notice a broken line. The reference
model, the neighbor models and the tests are written from
``doc/interface.rst`` alone. Expected values come from the models, never
from the design.

Top-level testbench
-------------------

The testbench in ``dv/tb`` is module-based SystemVerilog. Its micro-op set
(integer ALU operations, multiply, divide, direct branches and jumps with
the prediction in ``ctrl``, a read-modify-write counter as the
non-retryable CSR access, an excepting CSR access, NOPs, multi-micro-op
instructions, doubleword loads and stores with a base register and
immediate, fences, FP multiply-add, add, multiply, conversions and moves
between the files, a flag write, and FP divide and square root) is defined
in ``wb_tb_pkg``, together with the result functions that the cluster model
and the reference model share. FP results are the testbench's own 64-bit
arithmetic rather than IEEE, and each FP result sets each flag with a
probability of about one in eight, so that accrued flags keep changing.
Each neighbor of the engine has a bus-functional model.

Loads and stores of the random mixes use a 1 KiB region, so that loads meet
older stores of their thread. Mixes with memory micro-ops keep ``x28`` as
the MMIO base (the page at 0x4000_0000), ``x29`` as the address mask and
``x30`` as the computed address, and draw the other destinations from
``x1`` to ``x27``. An MMIO load reads a per-thread device counter that
counts up on every perform, so a load performed twice returns a value that
the reference model does not expect.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Behaviour and checks
   * - Front end (one per thread)
     - Holds a micro-op program indexed by PC, fetches along its own random
       branch prediction, presents up to four lanes with random bubbles,
       honours the ready prefix, restarts at the refetch PC from the cycle
       after a kill, and continues at a handler PC after a trap.
   * - Execution cluster
     - Holds the register data of both domains, executes the micro-op set at
       the fixed latencies (ALU 1, multiply 3, FMA and other FP 4) and a
       random divide latency with its wakeup report on ``i_vwake_valid[0]``
       or ``[1]``, reports one completion per surviving packet, never
       before the second cycle after the packet so that its cancel comes
       first, resolves branches on ALU/BR, reports FP flags with ``fflags_wr`` set by the
       flag write only, and drops everything a kill or cancel covers. At
       every issue it records whether each source value is available in
       that cycle (only the address source of a store-address packet and
       the data source of a store-data packet). In the next cycle a packet
       with a missing source must have been cancelled, and a cancelled
       packet must have had one, so every cancel is compared with the true
       dependence. It also checks that ALU/MUL/DIV never writes back twice
       in one cycle, that FP1 holds one FP divide at a time, and that a
       fence and the performed issue of an MMIO load come at the head with
       the window empty. A 1-cycle packet completes in the cycle after its
       issue, which is its cancel cycle, so that completion and its branch
       resolution are gated by ``o_iss_cancel`` of the port in that cycle.
   * - Load-store unit
     - Computes each load address from the cluster's register value and
       decides hit, miss or bank conflict at random with settable rates.
       The report goes out exactly four cycles after the issue, a hit
       completes on its port from then on, a miss completes through
       ``i_lsu_fill`` 4 to 40 cycles after its report, and a bank conflict
       is not performed. A load reads the youngest older store of its
       thread whose halves have both executed, then released stores, then
       memory. When a store's second half executes, the oldest younger load
       of the same address that already executed is named in
       ``i_lsu_ordv`` two cycles later, one cycle before the store half
       completes. The first issue of an MMIO load reports a miss with MMIO
       set and is not performed; a later issue is performed once its cancel
       cycle has passed and completes through ``i_lsu_fill``, and the
       number of performs of every MMIO load is checked at its retire.
       Reports, fills and violations of cancelled or killed micro-ops are
       dropped.
   * - Store buffer
     - Holds every executed store, marks it at retire (checking both halves
       done), latches its released bit in the first cycle that H covers it,
       oldest first, and checks that it retired at least 13 cycles earlier.
       Kills drop unreleased stores in their own cycle and never touch a
       released one. An executed load or store that retire passes without
       retiring it fails, because it was issued after its kill. Released
       stores reach memory in retire order, one every cycle or two, and the memory is compared with the reference model's
       at the end of the memory tests.
   * - Trap unit
     - Raises interrupts, lowers them after the hand-off, and checks every
       trap against the reference model.
   * - Store-release checker
     - Checks that H never moves back, never covers a micro-op earlier than
       twelve cycles after its retire, and does cover it soon after.
   * - Source checker
     - Follows every physical tag from the ports alone. A tag holds a value
       once a packet naming it as destination has issued and has not been
       cancelled, and the initial mappings and the new mapping of a
       hardened micro-op hold one too. A tag loses its value when a kill
       covers its producer, when its producer's packet is cancelled, when a
       rollback undoes its retired producer, and when the hardening of a
       newer mapping of its register frees it. A packet that reads a source
       without a value must be cancelled or killed in the next cycle, or
       the test fails. The checker is independent of the cluster model's
       latency check, which it backs up, and counts its violations so that
       a test can require none in a stretch of cycles.
   * - APB master
     - Reads and writes the registers, checks reset values, byte strobes and
       PSLVERR on unmapped offsets. It shares the reset, so a transfer whose
       setup phase meets a reset edge is dropped, and one whose access
       phase has the reset low must see PREADY and PSLVERR low.

The reference model is a per-thread architectural executor of the micro-op
stream with integer and FP registers, the CSR counter, a sparse memory, the
MMIO counter and the FP flags. At each retire-trace lane it checks program
order, the PC, the value read from the cluster's register file through the
committed tag and the lane's FP flags. At each trap it checks kind, cause,
PC and trap value. Stores write its memory at retire. ``o_fflags`` must
equal its flags in the cycle of the retire trace or in the next one. It
keeps its state, memory included, so that a rollback can rewind it.

Every test runs with assertions on, random initial state (Verilator
``--x-initial unique`` and ``+verilator+rand+reset+2``), random decode
bubbles and a cycle watchdog. A test prints ``PASS`` or ``FAIL`` with its
name and ends with the line ``<name>: N passed, N failed``.

For diagnosis, ``+mem_trace=<thread>`` prints every issue, cancel,
completion, branch resolution, LSU report, fill, ordering violation,
rename row, retire, kill and hardening point of that thread, limited to the
cycles from ``+trace_from=<cycle>`` to ``+trace_to=<cycle>``.

Tests
-----

``dv/tb/tests.txt`` lists every top-level run as file list, test and seed.
The builds are the file lists ``rtl/wb_full.f`` (full), ``wb_one_thread.f``,
``wb_no_fp.f``, ``wb_no_load_spec.f`` and ``wb_reduced.f``. ``make test``
builds each file list once, runs the list and the unit testbenches, and
fails on any failing run whose test and file list are not named in
``dv/tests/known_failures.txt``, which lists every run known to fail with
its reason.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Test
     - Builds
     - Checks
   * - ``smoke``
     - all
     - Random integer traffic on every thread, full reference checking.
   * - ``apb_regs``
     - full, one-thread, no-FP, reduced
     - Register reset values, read and write, strobes, PSLVERR, an access in
       the first cycle after reset.
   * - ``t1_two``, ``t1_one``
     - full, one-thread
     - T1: independent 1-cycle ALU micro-ops for 20,000 cycles, at least 3.6
       retired a cycle with two threads and 3.4 with one.
   * - ``t2_latency``
     - full, one-thread
     - T2: a mispredict with a checkpoint is followed by the first
       correct-path lane two cycles after the report, also after a wrong
       path that used up the free registers and reached the thread's cap.
   * - ``br_ckpt``
     - full
     - Mispredicts repaired from checkpoints, both threads.
   * - ``br_nockpt``
     - full, reduced
     - Checkpoints exhausted behind a long divide, so the mispredict is
       repaired by a walk while the other thread renames.
   * - ``br_nested``
     - full, one-thread, reduced
     - An older branch with a checkpoint and a younger one without it both
       mispredict.
   * - ``b2b_dep``
     - full
     - Dependent chains behind 1-cycle, multiply and divide producers, so a
       lost wakeup hangs the watchdog and an early one fails the cluster's
       operand check.
   * - ``md_collision``
     - full
     - ALU micro-ops around multiplies on ALU/MUL/DIV.
   * - ``irq_loop``
     - full
     - An interrupt during a dense ALU loop is taken within its bound.
   * - ``exc_both``
     - full
     - Exceptions on both threads.
   * - ``csr_nonretry``
     - full
     - Non-retryable micro-ops execute at the head and retire with an empty
       window.
   * - ``rand_mix``
     - all
     - Random mix of all integer classes, branches, exceptions and
       interrupts on several seeds.
   * - ``reset_mid``
     - all
     - Reset in mid-traffic and a decode lane taken in the first cycle after
       reset.
   * - ``reset_walk``
     - all
     - Eight resets 1 to 12 cycles after a rollback starts, while the
       shadow walk runs (with two threads every fourth one a cluster error
       that rolls both back).
   * - ``reset_rob_walk``
     - all
     - Eight resets 2 to 19 cycles after a mispredict whose branch found
       every checkpoint taken, while the reorder-buffer walk runs.
   * - ``reset_storm``
     - all
     - Six resets in a replay storm (60% misses and 10% bank conflicts
       behind load-use pairs), right after a cancel, with speculation kept
       on or backing off. Without load-hit speculation, with misses pending.
   * - ``reset_mcheck``
     - all
     - Eight resets from the cycle of a report naming a hardened micro-op
       to 40 cycles into the check-stop that follows, on each thread.
   * - ``reset_apb``
     - all
     - Resets in the setup and in the access phase of APB reads, writes and
       an unmapped access. After every other one the first access is a
       write read back.
   * - ``reset_one_edge``
     - all
     - The five tests above, three resets each, every reset one edge long.
   * - ``cap_stress``
     - full, one-thread, reduced
     - Caps and the starvation limit rewritten over APB under random
       traffic, each write read back.
   * - ``starve_guard``
     - full
     - One thread holds more scheduler entries behind a long divide and
       would lose thread select. With STARVE at 4 and 8 it must get a lane
       within the limit plus two cycles, and with STARVE at 255 the same
       traffic must show a longer wait.
   * - ``starve_hold``
     - full
     - Thread 0 fills the reorder buffer and the divider behind long divides
       while holding few scheduler entries, and the divide dependents of
       thread 1 fill the integer queues, so thread 1 waits mostly in cycles
       with no shared room. Once thread 1 has waited STARVE plus
       three cycles with a valid lane and room under its own caps, thread 0
       must not rename until thread 1 has, unless thread 0 has itself
       waited as long (within three cycles). STARVE is 8 and 24, and the
       limit must be reached at least three times at each.
   * - ``starve_idle``
     - full
     - Thread 1 leaves its decode queue empty for three times STARVE (16)
       while its divide dependents keep it the fuller thread. When it comes
       back and is taken while holding at least six scheduler entries more
       than thread 0, it must have waited at least STARVE minus four
       cycles, so the guard does not fire early after an idle stretch.
   * - ``starve_capped``
     - full
     - Thread 1 fills its scheduler cap of 24 entries behind two chained
       divides and stays blocked by the cap for about one divide latency.
       The first divide frees about a dozen entries while the dependents of
       the second keep thread 1 the fuller thread. When it is taken while
       holding at least six scheduler entries more than thread 0, it must
       have waited at least STARVE minus four cycles (STARVE is 16), so the
       cycles blocked by its own cap do not count towards the limit. The run
       needs five stretches blocked by the cap for over twice the limit and
       five such takes.
   * - ``starve_tie``
     - full
     - Both threads wait behind a divide at their heads with the reorder
       buffer full and their caps above anything they can hold, so each
       counts every cycle in which it presents a lane. One front end is
       paused while the other thread takes the last rows, then one front end
       at a time is paused for single cycles until the two waits are equal.
       With STARVE at 16 and 40, and each thread in turn renaming last, the
       thread that did not rename last must rename first once rows come
       free, and the other thread must rename next. With STARVE at 24 the
       thread that renamed last is left two cycles ahead and must rename
       first.
   * - ``cap_write_edge``
     - full
     - Thread 1 waits at a scheduler cap of two behind a divide while thread
       0 holds a queue of divide dependents. Its cap is raised over APB
       within 30 cycles of the divide's issue, and thread 1 must not rename
       in the cycle of the write, whose rename decision uses the old cap. It
       must rename within eight cycles after the write. The cap is raised
       and lowered again at least five times.
   * - ``br_steer``
     - full
     - Every group of four holds three independent ALU micro-ops and a
       branch. Between 0.62 and 0.71 of the ALU micro-ops must issue from
       the second integer queue (ports ALU1 and ALU/MD), because the ALU
       lanes of a group with a branch start there and alternate. The retire
       rate over 20,000 cycles must meet the T1 target of the build (3.6
       with two threads).
   * - ``fp_illegal``
     - no-FP
     - An FP micro-op traps as an illegal instruction.
   * - ``mem_cancel``
     - full, one-thread, reduced, no-load-spec
     - Load-use chains, loads feeding addresses, store data and multiplies,
       25% misses and 10% bank conflicts, every cancel compared with the
       true dependence. ``REPLAY`` is written to 0, so speculation stays on
       and at least 200 cancels must occur. Without load-hit speculation no
       cancel may occur.
   * - ``mem_miss_squash``
     - full
     - Two or three loads right behind a branch that waits on one or two
       multiplies, each load with two direct dependents, at 70% misses and
       10% bank conflicts. Completion jitter (30%) also delays the branch
       resolution. ``REPLAY`` is written to 0, so speculation stays on. The
       wrong-path loads miss while the branch mispredicts, so at least five
       cancelled packets must be covered by a kill within three cycles, and
       pending fills are dropped.
   * - ``mem_miss_branch``
     - full
     - Branches compare loaded values. A branch woken by a load that misses
       must be cancelled, and its resolution is never sent.
   * - ``mem_replay_storm``
     - full
     - 60% misses behind dense load-use pairs with ``REPLAY`` backoff 4 and
       12. The first use of each load hit shows whether speculation was on
       (four to six cycles after the load) or off, and a dependent
       cancelled on its load's report counts as a use with speculation on. A stretch without
       speculation must last between 16 times the backoff and 400 cycles
       more, speculation must come back after it, and ``CNT_REPLAY`` must
       count up.
   * - ``mem_mmio_head``
     - full, one-thread, reduced
     - MMIO loads and fences on thread 0 execute and retire at the head with
       the window empty while thread 1 runs loads, stores and integer work.
   * - ``mem_mmio_once``
     - full
     - MMIO loads among mispredicts, divides and interrupts, each performed
       exactly once.
   * - ``mem_ordv``
     - full, one-thread, reduced
     - A store address waits on two multiplies while a younger load of the
       same address executes, so ordering violations flush thread 0. Thread
       1 must not be flushed and must rename within 12 cycles after most of
       them.
   * - ``mem_store_rollback``
     - full
     - Cluster errors, forced by the test with the error monitors armed,
       roll both threads back while stores wait for release. Retired,
       unreleased stores are dropped and released ones reach memory.
   * - ``mem_rand``
     - all
     - Random integer, load, store, fence, MMIO and (with FP) FP mix with
       interrupts and exceptions, memory compared at the end.
   * - ``mem_nospec_wake``
     - no-load-spec
     - The first use of every load hit issues no earlier than seven cycles
       after the load, and nothing is cancelled.
   * - ``fp_fma_chain``
     - full
     - 32 dependent FMAs per thread issue within 31 x 4 + 4 cycles.
   * - ``fp_div_pipe``
     - full
     - FP divides and square roots on both threads with FMAs around them.
   * - ``fp_mixed_groups``
     - full
     - Rename groups of integer, FP and cross-domain micro-ops, and
       instructions whose micro-ops cross between the files.
   * - ``fp_ldst``
     - full
     - FP and integer loads and stores to one region, memory compared at
       the end.
   * - ``fp_mispredict``
     - full
     - Mispredicts on paths of FP micro-ops and FP divides.
   * - ``fp_exhaust``
     - full
     - A long FP divide holds more FP destinations behind it than there are
       free FP registers, while thread 1 runs integer work.
   * - ``fp_rand``
     - full, one-thread
     - Random FP, integer, load and store mix on both threads.
   * - ``walk_after_long_run``
     - full, one-thread
     - Ten reorder-buffer walks on each walking thread, alternately a
       mispredict behind a divide that holds every checkpoint and an
       ordering violation of a load that passes a store whose address waits
       on a divide. Before each walk the thread runs 145 to 280
       instructions of four independent adds with no kill. Rename takes an
       instruction whole, so each takes exactly one row, and most walks
       start 136 to 248 rows after the previous one, more than half the
       range of the 8-bit row count. The wrong path writes every data
       register and the correct path reads them all. Thread 0 walks alone
       while thread 1 runs random work, then every thread walks. At least
       three walks of each kind per thread must fall in that range, and no
       other kill may occur.
   * - ``exc_head``
     - full
     - A load page fault (a load from the page at 0x5000_0000) and an
       excepting CSR access hang off one root, the load one add behind it
       and the CSR access a multiply and zero to three adds behind it, so
       that in some iterations both complete in the same cycle on MEM and
       ALU/BR, and the older one is at the head with its thread's last
       retire one cycle earlier. The reference model
       checks every trap. At least 10 cycles must carry exceptions on two
       ports and 20 exceptions must reach the head that way.
   * - ``pc_b2b``
     - full
     - AUIPC and jump-and-link feed 1-cycle dependents, and two AUIPCs in
       a row feed one dependent. At least 500 dependents must issue in the
       cycle after their producer, and every packet must match the rename
       model, PC included on ALU/BR.
   * - ``br_retire``
     - full
     - Every group ends in a correctly predicted branch, taken or not,
       whose target comes from its PC, so ALU/BR reads the PC while retire
       reads the head row. No mispredict may occur, and at least 4,000
       branches must issue in a cycle with a retire.
   * - ``hang_head``
     - full
     - ``HANG`` is written to 400. Three times the cluster drops the wakeup
       and the completion of a divide of thread 0, which then stays at the
       head with the divide port busy. Each time the thread must be flushed
       at the head and refetched at the divide's PC within 15,000 cycles,
       without a check-stop, and ``CNT_CE`` must count each flush.
   * - ``hang_collide``
     - full
     - ``HANG`` is written to 40. Each of 34 passes of thread 0 holds a
       divide whose wakeup and completion the cluster drops, and a younger
       branch fetched not taken that waits on a chain of 30 to 46 adds, one
       more each pass, so its mispredict moves across the cycle in which the
       hang limit flushes the head. Every lost divide must end in a kill
       with reason rebuild and a refetch at its PC, at least two of them
       within four cycles of a mispredict, the program must finish without
       a check-stop, and ``CNT_CE`` must count each flush.
   * - ``ckpt_ends_walk``
     - reduced
     - A branch on the wrong path of an older branch has no checkpoint and
       resolves behind a chain of 24 adds, so its walk covers a wrong path
       that fills the thread's share of the reorder buffer. The older
       branch holds a checkpoint and waits on a divide whose latency is
       spread over the walk. At least five walks must be ended by the older
       mispredict before the thread renames again.
   * - ``spec_chain``
     - full
     - Each load feeds an integer ALU micro-op, an FP conversion (which an
       FP add then reads), a load on its value and, 8 to 31 micro-ops
       later, one more ALU micro-op, at miss and bank-conflict rates of 20
       and 10 percent with the replay backoff off. The cluster judges every
       cancel against its own readiness record. At least 50 loads and 50
       FP packets must be cancelled, and 10 dependents must be renamed in
       the cycle of their load's miss or bank-conflict report.
   * - ``ordv_first``
     - full, one-thread, reduced
     - A store whose address waits on two multiplies is passed by a load
       inside the next instruction, which a branch makes start at lane 0
       of its row. In one segment each the load is micro-op 1, 2 and 3,
       and in a fourth the instruction starts at lane 1. The first kill
       after each ordering violation must name micro-op 0 of the
       instruction with reason ordering violation and the refetch at its
       PC, nothing of the instruction may retire before it, and the
       refetched instruction must retire.
   * - ``ordv_mispredict``
     - full, one-thread, reduced
     - Four instructions fill a row of thread 0, the last a branch in lane 3
       that is predicted taken and resolves not taken. The predicted path
       starts at lane 0 of the next row with a load of the doubleword of an
       older store whose data waits for a 30-cycle miss, so the LSU reports
       an ordering violation at the branch's kill point. A divide of fixed
       latency feeds the branch and sets its resolution cycle, which is
       swept from three cycles before the violation's kill to one cycle
       after rename resumes, one episode from reset per cycle, with a free
       checkpoint and with every checkpoint held by older branches that wait
       on a miss. The second cycle after the kill cannot be reached, because
       the violation's lookup takes the PC read port of ALU/BR in the cycle
       after the report. In the cycle after each resolution a kill with
       reason mispredict must name the micro-op after the branch with the
       refetch at the fall-through PC. Nothing from the predicted path may
       retire, and the reference model checks the correct path that
       follows.
   * - ``rand_ordv_br``
     - full (seeds 1 and 2), reduced
     - Random mix in which rows end in a branch that mispredicts, followed
       by a load of the doubleword of an older store whose data comes late,
       so that ordering violations meet unresolved branches in the last
       lane, with and without a free checkpoint, for 25,000 cycles. Full
       reference checking. The test counts the mispredicts that resolve at
       the kill point of a running ordering-violation recovery (534 on the
       full build, seed 1).
   * - ``mmio_instr_flush``, ``mmio_instr_irq``
     - full, one-thread, reduced
     - An instruction of an MMIO load and a store of its value, with
       ``i_cluster_err`` (flush) or ``i_irq[0]`` (interrupt) raised 2 to 13
       cycles after the load's issue at the head. Under the interrupt the
       load must retire in one group with its store and exactly once, no
       kill may cover either micro-op, and the interrupt must fall on the
       next instruction. Under the cluster error, each case from its own
       reset, thread 0 must take exactly one kill, with reason machine
       check at H + 1 and the trap at the last retired PC, retire nothing
       of the instruction and log ``ES_ROLLBACK_NR`` with the head's index.
       The device counter must move by one in both.
   * - ``mmio_inst_later``
     - full, one-thread, reduced
     - An MMIO load as micro-op 2 of 2 behind an ALU operation and behind a
       load hit, as micro-op 1 of 2 and as micro-op 4 of 4, each with
       ``HANG`` at 0 and at 200. The access must be performed exactly once, the
       instruction must retire whole with the window empty and later
       instructions must retire, with no hang flush and no machine check.
   * - ``mmio_inst_exc_flush``
     - full, one-thread, reduced
     - An instruction of an MMIO load and a store whose address half
       completes with an exception (cause 7). ``i_cluster_err`` is raised 0,
       1, 3 or 8 cycles after the access, so a head flush is pending, and in
       a fifth case it is not raised. With the error, thread 0 must end in
       a machine check at the PC of the instruction before, with
       ``ES_ROLLBACK_NR`` logged and no kill before the error. Without it,
       the exception trap must be taken at the instruction's PC with the
       store's cause and address, the trap's kill must be the only kill,
       and the thread must go on after the trap. Nothing of the instruction
       may retire, and the device counter must move by one.
   * - ``mmio_rollback``
     - full, one-thread, reduced
     - Thread 0's instruction at 0x100068 holds an MMIO load after an ALU
       operation, after a load hit, before a store or a load, alone, or
       before a store whose address half faults. Each point is placed
       against the cycles of a run without error: ``i_cluster_err`` from
       the first MMIO report to after the retire, and a payload error by a
       flip of the load's own memory entry. With the access performed and
       the window empty, thread 0 must end in a machine check at 0x100064,
       retire nothing of the instruction and log ``ES_ROLLBACK_NR`` with the
       head's index. With the window open it must roll back and run the
       instruction again. From three cycles before the second packet to its
       cycle either outcome is accepted. Every point must perform the access
       at most once, and exactly once where the packet left before the
       error. Thread 1 must roll back and finish.
   * - ``mmio_first_kill``
     - full, one-thread, reduced
     - An MMIO load, alone or behind an ALU operation, makes its first
       issue at the head while the window is not empty and is then killed
       by the rollback of ``i_cluster_err`` (0, 1 or 3 cycles after its MMIO
       report) or by the flush of ``HANG`` at 6. It must run again with its
       access performed exactly once, no machine check and no assertion.
       Controls hold the load with bank conflicts until the window is empty
       and sweep the error and ``HANG``, and accept only the outcomes that
       Kill and refetch allows for a load whose second packet did or did not
       leave before the kill.
   * - ``probe_nr_second_issue``, ``probe_nr_second_issue_irq``,
       ``probe_nr_quiet_wait``, ``probe_nr_exc_race``
     - full, one-thread, reduced (``_irq`` and ``exc_race`` full and
       reduced)
     - ``i_cluster_err`` swept from 8 cycles before to 6 after the second
       packet of an MMIO load (alone, first or last of two), also with an
       interrupt in the same cycle, behind a divide so that the flush waits
       out the four quiet cycles, and across the exception trap of a
       faulting store after the load. A load whose second packet left
       before any kill must end in a machine check at the last retired PC
       with ``ES_ROLLBACK_NR`` and nothing retired, any other must be
       flushed or rolled back and retire once, and the access must be
       performed exactly once.
   * - ``ordv_nr_left``, ``ordv_nr_kill``, ``ordv_nr_sweep``
     - full, one-thread, reduced
     - Thread 0 alone with ``HANG`` at 0 runs ten load hits and then, at
       0x100068, one instruction of an MMIO load into ``x2`` (0x4000_0100),
       a store to 0x40 and a load. In ``ordv_nr_left`` the store takes its
       data from ``x2`` and the LSU model names the load at 0x40 after the
       fill, or the store takes its address from ``x2`` and the same report
       is placed three cycles after the address half. Either must end in a
       machine check three cycles after the report, at 0x100064 with the
       kill at H + 1, with no ordering kill, nothing of the instruction
       retired and ``SYND`` logging ``ES_ORDER_NR`` with the named load's
       index. In ``ordv_nr_kill`` the report comes two cycles after the
       first MMIO report, or names a load of the next instruction after the
       access, and the ordinary ordering kill must follow two cycles after
       the report with the refetch at that load's instruction.
       ``ordv_nr_sweep`` places the report from 8 cycles before to 6 after
       the second MMIO packet of an undisturbed run, each case from its own
       reset. In these two tests the instruction's own load reads 0x48, so
       the refetched instruction retires with the reference model's values.
       A report in cycle *t* must give the machine check when the second
       packet left by *t* + 1 and the ordering kill in *t* + 2 otherwise,
       with no access performed before that kill. Every case must perform
       the access exactly once.
   * - ``probe_ordv_second_issue``
     - full, reduced
     - One instruction of an MMIO load, a divide, a word store of the
       quotient and a word load from the other half of the same
       doubleword, so that the violation comes when the divide ends. The
       divide latency is swept from 1 to 30 cycles, with the MMIO base
       direct or after four multiplies, each case from its own reset. A
       report after which the MMIO load's second packet left by the next
       cycle must end in a machine check with ``ES_ORDER_NR`` and the named
       load's index in ``SYND``, ``CNT_MCHECK`` at 1 and nothing of the
       instruction retired; any other in the ordering kill at the
       instruction two cycles after the report. The access must be
       performed at most once. Cover checks ask for the second packet one
       cycle before, in and after the violation's cycle, for a violation
       before the second packet, and for the first MMIO report in the
       violation's cycle and in the cycle after it.
   * - ``probe_ordv_walk_hidden``
     - full
     - The same instruction behind two divides and a branch, with a
       younger instruction of a store and a load of one doubleword. Two
       violations naming the younger load are forced from two cycles before
       to two after the last retire ahead of the instruction, with divide
       latencies of 12, 15 and 18, so that their kill walk hides the head
       row while the MMIO load leaves. The outcome checks of
       ``probe_ordv_second_issue`` apply to the report of the instruction's
       own load, and a cover check asks for a case in which the MMIO load
       had left before that report.
   * - ``rand_mmio_inst``
     - full (seeds 1 and 2), one-thread, reduced
     - Random mix with instructions of two to four micro-ops that hold an
       MMIO load at any position among ALU operations, loads and stores,
       with residue errors on 3 in 1,000 completions, exceptions and
       interrupts, for 20,000 cycles with a reset as soon as a thread
       check-stops. The reference model checks every retire and trap. A
       monitor checks that every performed MMIO access retires or is taken
       by an exception or machine-check trap, and that every machine check
       follows a result error in an instruction that holds a non-retryable
       micro-op.
   * - ``rand_mmio_err``
     - full (seeds 1 and 2), one-thread, reduced
     - Random mix on both threads with MMIO loads alone and at every
       position of instructions of two to four micro-ops, CSR writes,
       fences, exceptions, interrupts, 15% load misses and 6% bank
       conflicts (20% on a first MMIO issue), ``HANG`` at 6, 10, 32 or 48,
       and ``i_cluster_err`` pulses and payload-error flips aimed at
       performed accesses, first MMIO issues and MMIO reports, with a reset
       at every check-stop. The reference model checks every retire and
       trap. A monitor checks that no access is performed twice and no
       issued non-retryable micro-op is killed except by a trap, that a
       rollback of both threads that finds a performed unretired access
       ends in a machine check with nothing of the instruction retired, and
       that every ``ES_ROLLBACK_NR`` in ``SYND`` follows such a rollback.
       Packets within four cycles of the error, and a first MMIO issue at
       the head with the window empty, may end either way. Full seed 1
       met 21 such rollbacks by cluster error and 7 by payload error.
   * - ``rand_ordv_nr``
     - full (seeds 1 and 2), one-thread, reduced
     - Random mix on every thread with instructions that hold a store and
       a younger load of one doubleword, most of them also an MMIO load
       before, between or after the pair. The store data comes late from
       an older producer, from a divide or load inside the instruction, or
       from the MMIO value. Loads miss at 15% and meet bank conflicts at
       6% (10% on a first MMIO issue), with exceptions, CSR writes and
       fences but no interrupts, for 15,000 cycles with a reset at every
       check-stop. For a violation reported in cycle *t*, the monitor finds
       the named load's instruction from the renamed lanes. When a packet
       of its MMIO load left after the first MMIO report by *t* + 1, the
       thread must take a machine check in *t* + 3 at H + 1, nothing of
       the instruction may retire, and ``SYND`` must log ``ES_ORDER_NR``
       with the load's ROB index. Otherwise the ordering kill must come in
       *t* + 2 at the instruction's first micro-op and PC, unless an older
       kill covers the load first. A packet in the cycle of the MMIO
       report, a cancelled packet and a first issue at the head of an empty
       window may end either way. No machine check or ordering kill may
       come without its violation, no access may be performed twice or
       killed except by a trap, and the reference model checks every
       retire. Full seed 1 met 44 machine checks, 5 of them with the
       packet in *t* or *t* + 1, and 123 ordering kills in instructions
       with an MMIO load.
   * - ``spec_return``
     - full, reduced
     - Thread 0 alone, ``REPLAY`` at 0x0102, both memory ports issuing a
       load in nearly every cycle, and the fifth and ninth load packets
       missing. Dependents of loads issued while speculation is off must
       not issue before the hit report, and at least one dependent of a
       hit issued in the 300 cycles after the off time must issue four
       cycles after its load.
   * - ``cap_noentry``
     - full, reduced
     - After a miss and ten dependent loads, ``CAP_T0`` gets a scheduler
       cap of 2, and the front end presents NOPs (and, in the reduced
       build, FMAs, which trap). At least one such lane must be renamed
       over the cap, with no assertion, and the program must end correct.
   * - ``flip_iq_ordv``
     - full
     - Both windows empty, thread 1 takes an ordering violation whose walk
       covers about 23 rows, and one payload parity bit of a thread 0
       entry is flipped from two cycles before the LSU report to four
       after it, one run per offset. No assertion may fire, the issue hold
       must end by the later flush kill, each thread must get its rollback
       flush and refetch, ``SYND`` must log ``ES_IQ_PAYLOAD`` as a
       corrected error, and both threads must end correct.
   * - ``ckstop_quiet``
     - full, reduced
     - ``HANG`` at 1 with every thread running loads that hit, after each
       thread has retired. After a thread's machine-check kill no kill,
       refetch or trap of that thread may follow, ``o_rt_ckstop`` must
       stay high, and ``SYND`` must log ``ES_HANG``.
   * - ``err_synd_ports``
     - full (ports 0 to 7), reduced (ports 0 to 5)
     - One late ``res_err`` per completion port, each naming a retired,
       unhardened load. Each must roll the thread back to the load and log
       ``ES_RESULT`` with the port as index, and ``SYND_CLR`` clears it
       before the next.
   * - ``rv_sort``, ``rv_checksum``, ``rv_muldiv``, ``rv_branchy``,
       ``rv_calls``, ``rv_straight``
     - full, one-thread
     - One RV64IM program on every thread, each thread with its own copy of
       the program and its data, checked against the spike commit log (see
       below).

T2 cause monitor
----------------

Every top-level test measures, for each mispredict report in cycle *t*, the
cycle of the first correct-path lane taken on that thread, and prints the
histogram. A mispredict whose path is not renamed in *t* + 2 gets one cause,
judged in *t* + 2 in this order: the branch had no checkpoint, another kill
or trap on the thread, the front end presented no lane, and then the
resource that the first presented instruction may lack (the thread's
reorder-buffer or scheduler cap, a reorder-buffer row, a scheduler entry,
free registers). Only when all of these have room can the other thread's
take excuse the miss, and only when that thread was killed in *t* + 1 too
or the starvation guard could force it, because thread select otherwise
prefers the thread killed in the previous cycle. In ``t2_mix`` and
``t2_latency`` any other miss fails the test. The other tests print the
causes only. With ``+t2debug`` an unexplained miss also prints the
dispatch state of that cycle.

The monitor keeps its own rename model for this. Sequence numbers follow
the interface rule (a row of four per group, a kill trims the counter to
the row after its last kept lane), and every issue packet is matched
against it by thread and sequence number, with its class, control and
immediate, and with its PC on ports 0 to 3 (the other ports carry a PC of
zero). The number of packets without a match is printed, and in
``walk_after_long_run``, ``mem_miss_squash`` and ``mem_miss_branch`` each
one fails the test. A packet on ports 0 to 3 frees its scheduler entry in
the model, and a memory or FP micro-op keeps its entry until it retires or
is killed, because it can issue again. A branch holds a checkpoint if
fewer than the per-thread number were live when it was renamed. A checkpoint, lane or register is counted
three cycles beyond the event that frees it, a retired register until
hardening, and a killed lane's row and register for the depth of the
reorder buffer plus eight cycles, so that a walk can reach them. Room is
judged against the caps as written over APB, the rows of the reorder
buffer, one integer queue's depth for all scheduler entries together, and
the integer registers outside the committed maps and the shadow queue,
less eight. Every bound is an upper bound of the design's use, so the
check only errs towards excusing a miss. The scheduler bound holds for
either integer queue, as an ALU micro-op needs an entry in both.

The same model checks that a micro-op with ``pc_used`` set issues on ALU/BR
and nowhere else, in every test.

Reset checks
------------

The ``reset_*`` tests other than ``reset_mid`` reach their moment in a
program of their own, assert ``i_rst_n`` for two or three edges (one in
``reset_one_edge``), load new programs while it is held and run them to
their end under the reference model. Before the moment they write ``STARVE``, ``CAP_T0`` and
``REPLAY`` away from their reset values. A monitor then checks the items
below against the clock and reset section of ``doc/interface.rst``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - When
     - Check
   * - Every cycle with ``i_rst_n`` low, the first included
     - No decode ready, issue, cancel, kill, trap, retire, rollback or
       store release output, and neither PREADY nor PSLVERR.
   * - From the second reset cycle
     - ``o_rt_harden`` 1023, ``o_rt_ckstop`` and ``o_fflags`` 0.
   * - First cycle after reset
     - A decode lane is taken. Store release valid with H at 1023, no
       retire, issue, cancel, kill, trap or rollback. An APB access has its
       setup phase here.
   * - First group after reset
     - Each of its packets carries sequence number 0 to 3 for its lane, its
       class and PC, and every source that no earlier lane of the group
       writes carries the reset mapping ``32*t + i``.
   * - First APB accesses
     - ``CNT_REPLAY``, ``SYND`` and the other counters first, then ``ID``,
       ``BUILD``, the caps, ``STARVE`` and ``REPLAY`` at their reset
       values.
   * - After the reset
     - Every thread finishes its new program under the reference model,
       also one that was in check-stop.

Each test also counts the resets that met their moment (the walk still
running, no lane renamed since the mispredict, fills pending, the machine
check before or after its trap, the APB transfer dropped) and fails when
fewer than half did.

RV64IM programs
---------------

Six small C programs in ``dv/tests/cases`` (an insertion and a bubble
sort, CRC-32, Adler-32 and Fletcher-16 checksums, multiply and divide on
corner values, a data-dependent branchy loop, calls through a function
table with recursion, and a straight-line run) are built with ``gcc-riscv64-unknown-elf`` for
``-march=rv64im -mabi=lp64`` without a C library. The start file
``crt0.S`` clears every integer register, sets the stack pointer, calls
``main``, writes 1 to ``tohost`` and ends with the exit call
(``li a7, 93`` and ``ecall``). The link script places the text at
0x8000_0000, followed by ``tohost``, the data and a 2 KiB stack in the bss.
Each program retires between about 500 and 8,000 instructions.

``straight.c`` runs 400 dependent adds with no branch, so each thread
allocates more than 128 reorder-buffer rows before its first kill. Four
stores then wait on a divide for their data while the younger load of each
doubleword runs ahead, and the first ordering violation starts a walk with
the walk pointer still where reset left it. The row counters are 8 bits,
so that pointer is more than half the counter range behind the new top
row. Whether the program reaches that case depends on the timing of the
violation, so ``walk_after_long_run`` takes it with directed walks.

``scripts/rv_progs.sh`` builds the programs into ``build/rv`` each time
``make test`` runs, and runs each ELF on spike with ``--isa=rv64im -l
--log-commits``. Spike is the PyPI package ``spike`` (version
0.0.5.dev20), installed by ``.ci/run`` into a virtual environment under
``build`` with the first of Python 3.12, 3.11, 3.10 and 3.9 it finds,
because the package has no wheel for a later Python. It needs ``dtc`` (Debian package ``device-tree-compiler``) to
build its device tree. ``scripts/rv_convert.py`` turns the ``objcopy -O
verilog`` dump, with the bss dumped as zeros, into a doubleword image with
the text range, and the commit log into one line per retired instruction
with its PC and the integer register it wrote and the value. The log is cut
at the first ``ecall``, and instructions outside the text (the boot ROM) are
left out. A missing tool or an empty log fails the script, and the
``rv_*`` tests then fail because their files are missing.

The decode model in ``dv/tb/wb_rv_pkg.sv`` turns every word of the text
into one micro-op. RV64IM operations that the original micro-op set lacks
are a separate block of ``wb_tb_pkg`` selected by ``ctrl[8]``.

.. list-table:: RV64IM micro-op block (``ctrl[8]`` set)
   :header-rows: 1
   :widths: 16 24 60

   * - Class
     - ``ctrl`` fields
     - Operations
   * - ``CL_ALU``
     - ``[3:0]`` op, ``[4]`` immediate, ``[5]`` W form
     - add, sub, sll, slt, sltu, xor, srl, sra, or, and, auipc. A W form
       works on the low word and sign-extends the result.
   * - ``CL_MUL``
     - ``[3:0]`` op, ``[5]`` W form
     - mul, mulh, mulhsu, mulhu, mulw.
   * - ``CL_DIV``
     - ``[3:0]`` op, ``[5]`` W form
     - div, divu, rem, remu and their W forms, with the RISC-V results for a
       zero divisor and for overflow.
   * - ``CL_BR``
     - ``[3:0]`` op
     - beq, bne, blt, bge, bltu, bgeu, jal, jalr. The link value is PC + 4.
   * - ``CL_LOAD``, ``CL_STORE``
     - ``[1:0]`` log2 size, ``[2]`` zero extension
     - Byte, half, word and doubleword accesses. A load extracts and extends
       its bytes from the doubleword, and a store carries a byte mask.

``lui`` uses ``OP_LI``, a fence becomes the non-retryable fence micro-op,
``ecall`` ends the program (the front end stops fetching there), and any
other word decodes to an illegal-instruction decode exception. ``jal`` is
fetched as predicted taken. ``jalr`` is fetched as predicted not taken,
because the front-end model follows only PC-relative targets, so each
``jalr`` resolves as a mispredict and redirects fetch. Conditional branches
are predicted taken at random with a probability of one half.

Sub-doubleword stores are merged under their byte mask when they reach the
reference model's memory, when they drain to the LSU model's memory, and
when a load reads released and older executed stores, oldest first. The
ordering-violation check of the LSU model still compares doubleword
addresses, so a load that overlaps only another part of the doubleword can
be flushed without need.

The test loads the image into the reference model's memory and the LSU
model's memory of each thread after reset, runs until every thread reaches
the ``ecall``, drains the store buffer and compares the memories as the
memory tests do. Besides the reference model's checks, every retired
instruction is compared with the next line of the log: the PC, and the
integer register written with the value read through the committed tag,
or no write. A write to ``x0`` counts as no write. At the end each thread
must have retired exactly as many instructions as the log holds. The FP
state, CSRs and the memory addresses and store data of the log are not
compared with spike (memory is compared with the reference model instead),
and no trap, interrupt or compressed instruction is exercised.

Every program passes on the full and one-thread builds. The earlier
failures of ``rv_sort``, ``rv_branchy`` and ``rv_calls`` (retire out of
program order, a stale source value, ``a_retire_after_point``) all came
from the cluster model's completion of a cancelled 1-cycle packet
(design-review row 50).

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Testbench
     - Checks
   * - ``tb_rat``
     - Four-wide rename with every bypass pattern, checkpoint save at each
       branch lane of a group that ends at its branch and restore,
       checkpoint exhaustion with nested restores, committed-map copy, walks
       with two lanes naming one register, the D1-cycle wakeup, poison set,
       cleared and killed in the D1 cycle and while held, a load wakeup read
       in D1 at every age up to and after its report (hit and miss), random
       sequences against a map model with a ready table that keeps a poison
       vector per register. Random wakeups of the integer and FP pipes carry
       load bits of ages 2 to 4, and a bit of age 4 is reported in the
       wakeup's own cycle. The stimulus keeps the wakeup rules of the ready
       table (Microarchitecture, Ready table), names integer registers only
       in the first two sources, and reports every live poison bit before
       the final read of a random run.
   * - ``tb_iq_int``
     - Both integer queues against a reference of what may issue: age
       order, port classes, back-to-back 1-cycle chains, the multiply
       writeback rule, divide busy until its report, execute-at-head, thread
       kills in every stage, poison kills in the queue, payload stage and
       issue cycle with the cancel that follows, hit reports, the two-cancel
       backoff, random traffic with the reorder buffer's PC copy busy in
       some cycles, and a flip in each field of an entry (control,
       immediate, thread, ``seq``, class, ROB index, a source and its valid
       bit, destination and its valid bit, ``fast``, ``at_head``,
       ``pc_used`` in both queues), which must drop the micro-op and report
       its queue and entry. A producer whose payload fails its check wakes
       a 1-cycle dependent, which is selected in the next cycle, and the
       issue hold from the cycle after the check must keep the dependent's
       packet from leaving (``hold``). It runs with a clean dependent, with
       a dependent held by a load's poison, and with the producer's
       destination naming the register of a micro-op that never issues.
       A jump-and-link and an AUIPC (``pc_b2b``) must
       issue on ALU/BR with the PC of their ROB index, one cycle before
       their 1-cycle dependent. The PC copy is modelled as a function of the
       ROB index with a registered read. Each cycle it checks
       the issue packets, cancels, wakeups and thread counts, that the room
       stays within the free entries and that the free entries are exact.
       Its groups fill each queue up to the room and write a single lane
       on a free entry where the room is zero.
   * - ``tb_freelist``
     - Four allocations a cycle in both domains, checkpoint masks with nested
       releases after walk frees, a mask release reaching the refill, the
       shadow queue at four pushes and pops a cycle, in-flight release,
       random traffic with the ownership check. Post-retire rollback: a full
       48-entry window walked while the other thread retires
       (``rollback_full``), a rollback into the middle of a window with both
       domains, extension by an older target, also in the cycle of the last
       walk step (``rollback_extend``), a start that finds nothing, both
       threads walking at once (``rollback_both_threads``), check-stop
       during a walk with the other thread popping and allocating
       (``ckstop_walk``), held and advanced hardening points, and random
       rollbacks with extensions and held points. In one-thread builds the
       model drops walked rows from the tail of its queue, as the in-place
       walk does, pops no row while the thread walks, and takes the room
       of the cycle after a walk as a lower bound only. Parity flips in the free vector, refill queue, committed
       map (also during a walk), shadow queue, in-flight mask and a
       checkpoint mask, each first where nothing reads it, which must stay
       silent, and then where it is read (refill, allocation, copy, head or
       walk, release, restore). A flip of each queue pointer and count, with the
       allocation queue full and shadow rows present (``pointer_parity``),
       must be reported in its cycle and the next with its index and no
       thread. No register may be offered, the held-room flag must be clear,
       and across the clock edge between the two no register may be taken,
       recorded as allocated or popped. The walk pointer must stay silent
       while no row is held. The model keeps one owner per register and compares the free
       and in-flight registers with the design every cycle. Outside a walk
       it also requires the shadow room to equal the room with no point
       held, and the held-room flag to match the room with this cycle's
       held points, and it retires under a hold only when that flag is set.
       A register that a walk frees may be free in the design before the
       walk ends, and the committed map of a walking thread is compared at
       the walk end.
   * - ``tb_iq_mem``
     - ``wb_iq_mem`` and ``wb_replay`` together, with an LSU model that
       reports every load four cycles after its packet, a fill model, a
       model ready table for the D2 writes and external producers on the
       integer wakeup slots. The model knows from which cycle each tag can
       be read and checks every packet's fields, part and order of parts,
       the execute-at-head rule in its select cycle, and that a packet on
       a source that cannot yet be read is cancelled in the next cycle.
       Directed cases: store split (``store_split``), age order
       (``age_order``), poison kill at issue, in payload, in select and in
       the queue (``poison_stages``), backoff after two cancels
       (``backoff``), the replay rate switching speculation off and on
       (``rate_backoff``), speculation coming back under a load in nearly
       every cycle on both ports, where every load from three cycles after
       the off time must be woken speculatively (``spec_back``), the MMIO
       at-head rule (``mmio``), bank-conflict
       self-replay (``bank``), a payload bit flip on MEM0 (``parity``)
       and on MEM1 beside an older load on MEM0 (``parity_port1``), both
       checking the port and entry of the report, a kill in
       D2, select, payload, issue and while a report is awaited
       (``kill_stages``). Flips while a load waits for its report: its
       sequence number (``wait_flip``), its report slot (``ring_flip``),
       its payload before a bank-conflict reissue (``replay_flip``) and
       its sequence number in its packet stage (``pkt_flip``), where the
       load still leaves but must keep no report slot. Flips of the issue
       state: each ``done`` bit of a load waiting for its report
       (``done_wait``), ``done`` of a load that has not issued
       (``done_early``), the data part's ``done`` of a store whose address
       part has issued (``done_store``), and the MMIO mark of a load
       waiting for the head (``mmio_head``) and of a load waiting for its
       first report (``mmio_report``). Each must be reported once with its
       entry and no issue error, and leave the entry free with no report
       slot, the micro-op issued no more often than before the flip. A
       miss (``chain_miss``) and a bank conflict
       (``chain_bank``) must each cancel the load's dependent exactly once
       and nothing outside the chain: not a load beside it, not a
       grandchild still waiting, and not a dependent written in the report
       cycle, which must issue after its load. A load cancelled on a missed
       parent must kill its own bit, and its dependent written in that
       cycle must wait for the reissue without a cancel
       (``cancelled_parent``). Random traffic on two seeds with kills, misses,
       bank conflicts, MMIO loads, fences and stores, drained to an empty
       queue with the room and the free entries back at the depth. The
       random groups are sized as dispatch sizes them, from the counts of
       two cycles before less the lanes written since, so a group of more
       lanes needs the room and a single lane only a free entry. Built for
       the full, one-thread and reduced builds.
   * - ``tb_iq_fp``
     - Compares every issue, cancel, FP wakeup, error report and thread
       count with its own model of the FP scheduler, cycle by cycle. Age
       order two a cycle, a chain of dependents four cycles apart, the
       FDIV hold on FP1 up to two cycles after the report, a kill in each
       stage, a load miss cancelling a dependent in each stage, backoff
       after two cancels, a payload bit flip, execute-at-head gating judged
       in the cycle before select, a
       full queue, a kill in the payload cycle of the first divide after a
       reset that names only the divide read before the reset
       (``div_after_reset``), and random traffic of mixed classes with
       random tags in unused source fields and integer tags only in source
       0. Each cycle it checks that the room is within the free entries
       and the free entries within the model's empty entries. Its random
       groups are sized as in ``tb_iq_mem``, from counts two cycles old.
       Its environment models the ready table, the
       load reports (hit, miss with refill or replay), the divide reports
       and external producers on every slot. ``+FAULT=<name>`` breaks the
       scheduler on purpose (``fdiv_busy``, ``no_cancel``, ``no_wake``,
       ``no_kill_read``, ``no_parity``) to show that the checks catch it.
   * - ``tb_rob``
     - ``wb_rob`` alone against a model of its entries, rows, thread lists
       and walk marks, with a commit stage that retires the clean prefix of
       whole instructions and flushes the head instruction once a lane of
       it shows an exception or a result error behind clean lanes. Each
       cycle it checks every head lane shown (sequence number, done,
       exception and cause of the oldest report, result error,
       non-retryable, mapping), every walk lane, the allocation sequence,
       the rows handed out, and the PCs of the retire read, the ALU/BR read
       and the ordering-violation read. Directed cases: a row retired every
       cycle once the first head row is read (read ahead at the head), a
       walk reading a row every cycle, a committed-map kill in the read
       cycle of the second walk row, an exception report and a result
       error in the cycle before retire and reports naming a lane that
       retires in their own cycle, followed by traffic past the wrap of
       the sequence numbers, and exceptions on both memory ports in one
       cycle. Random traffic on two seeds with kills at instruction starts,
       walks, exceptions, result errors and MMIO reports, drained to empty,
       in which no status check may fail. Status flips in a head row of
       four single-micro-op instructions: each progress field of lane 1
       must stop that lane alone, retire lane 0 and hold lane 1 as a
       retryable bad entry. Each presence field, and live set in a dead
       lane, must hold the head row with every lane bad and non-retryable.
       Each field of the exception record, with and without a held
       exception, must drop the record and stop retire until a kill covers
       the head. A walk mark set behind the head must be dropped, and each
       presence field of a marked row must keep that row out of the walk.
       Each fault must be reported once as ``ES_ROB``.
   * - ``tb_ras``
     - Every register offset, unmapped and unaligned offsets with
       ``PSLVERR``, byte strobes, ``PREADY`` low in reset and an access in
       the first cycle after reset, syndrome logging of one and several
       reports in a cycle with overflow and clear, and counter increments,
       each against its own register model.

The unit testbenches are built for the full, one-thread, no-FP and reduced
builds (``tb_rat``, ``tb_freelist``, ``tb_rob``), the full, one-thread and
reduced builds (``tb_iq_int``, ``tb_iq_mem``) and the full and one-thread
builds (``tb_iq_fp``, ``tb_ras``). The no-FP and reduced builds change only
the build word and the reset caps of ``wb_ras``, and ``apb_regs`` reads both
back on the top-level images of those builds.

Cover points
------------

Each of these must be reached by the tests. Each is a cover statement of
``dv/tb/tb_cover.sv``, which is bound into ``tb_top`` and reads only the
engine's ports and testbench state. Its events are formed at the falling
clock edge, where the ports and the testbench models have settled, and the
cover statements sample them at the next rising edge. The count of each
statement is read from the merged coverage data of ``make coverage``, and
``scripts/coverage.sh`` prints every point with its count and fails when one
is zero. The coverage data merges the instances of a generate loop into one
point, so the per-thread points are written out for thread 0 (``_t0``) and,
in the builds with two threads, for thread 1 (``_t1``). The two-thread
points exist only in those builds. The directed test named beside each
point is the one written to reach it.

.. list-table::
   :header-rows: 1
   :widths: 42 30 28

   * - Cover point
     - Cover statement and event
     - Test
   * - Mispredict with a checkpoint on each thread
     - ``c_mispredict_ckpt_t0``, ``g_two.c_mispredict_ckpt_t1``, a
       mispredict kill whose branch holds a checkpoint in the testbench
       checkpoint model
     - ``br_ckpt``
   * - Mispredict without a checkpoint, walk of several rows
     - ``c_mispredict_walk_t0``, ``g_two.c_mispredict_walk_t1``, a
       mispredict kill without a checkpoint that leaves two or more rows of
       the thread behind it
     - ``br_nockpt``
   * - Checkpoint copy that ends a running walk
     - ``c_ckpt_ends_walk``, a mispredict kill with a checkpoint, older than
       a walking kill of the same thread, before the thread renames again
       and within twice the walk's row count plus four cycles
     - ``ckpt_ends_walk``
   * - Mispredict on a bad checkpoint, walk instead of the copy
     - none, the test checks the walk
     - ``err_ckpt_walk``
   * - Walk, after a mispredict without a checkpoint and after an ordering
       violation, more than half the row range after the previous walk
     - none, the test checks the walk
     - ``walk_after_long_run``
   * - Both threads recovering in one cycle
     - ``g_two.c_both_recover``, a kill on both threads
     - ``rand_mix``
   * - Group cut by a second branch, by a non-retryable micro-op, by an
       instruction boundary
     - ``c_cut_branch``, ``c_cut_nonretry``, ``c_cut_inst_end``, a take
       shorter than the presented lanes whose first untaken lane is the
       second branch, or whose lane 0 or first untaken lane is
       non-retryable, or whose untaken lanes end no instruction
     - ``rand_mix``, ``csr_nonretry``
   * - Retire stopped by a pending interrupt
     - ``c_irq_stops_retire``, an interrupt trap of a thread that retired
       while the request was pending
     - ``irq_loop``
   * - Shadow queue full at four retires a cycle with no stall
     - ``c_shadow_full``, 16 or more cycles in a row of four-lane retire
       traces
     - ``t1_two``
   * - Starvation guard forcing a thread
     - ``g_two.c_starve_forced``, a take on a thread that has waited at
       least ``STARVE`` cycles while the other thread presented a lane
     - ``starve_guard``
   * - Divide port freed by a kill
     - ``c_div_freed_by_kill``, the next ALU/MUL/DIV issue after a kill
       covered a divide that had no ``i_vwake_valid[0]`` yet
     - ``br_nockpt``
   * - Cancel of a packet covered by a kill within three cycles
     - ``c_cancel_then_kill``, an increment of the scoreboard's count of
       such cancels
     - ``mem_miss_squash``
   * - Cancelled branch
     - ``c_cancel_branch``, a cancel on ALU/BR of a branch packet
     - ``mem_miss_branch``
   * - Speculation turned off by the backoff and on again
     - ``c_backoff_on_again``, a speculative first use of a load hit after
       three or more non-speculative ones and 16 or more cycles, from the
       first uses the replay test records
     - ``mem_replay_storm``
   * - First and performed issue of an MMIO load
     - ``c_mmio_first``, ``c_mmio_performed``, the memory model's counts of
       each
     - ``mem_mmio_head``
   * - Ordering-violation flush with the other thread renaming
     - ``g_two.c_order_other_renames``, a take by the other thread within
       12 cycles of an ordering-violation kill
     - ``mem_ordv``
   * - Retired, unreleased store dropped by a rollback
     - ``c_store_dropped``, the store buffer model dropping a retired store
       on a kill
     - ``mem_store_rollback``

Code coverage
-------------

Every simulation image of ``make test`` carries Verilator line and branch
coverage, and the top-level image also carries the cover statements of
``dv/tb/tb_cover.sv``. There is no separate coverage build, so the runs of
the test list also give the coverage report. Every run writes its own data
file into ``build/test/cov``. ``make coverage`` merges the files of the last
``make test`` or ``make test-mutants`` with ``verilator_coverage`` and
prints the line and branch figures of each RTL module and of the whole RTL
with their distance from the target, then every cover point with its count.
The annotated sources are written to ``build/test/annotate``.

A point is one line block or one branch arm of a source file. The instances
and builds of a module share its points, and a point counts as covered when
any of them reached it. The target is 90% of lines and 90% of branches.
``make coverage`` fails when either figure is below the target, when a
cover point has a count of zero, and when the report cannot be made: no
data from a test run, no RTL point in the data, or an exclusion that
matches no line.

Verilator counts procedural blocks and branches only, so continuous
assignments (``assign``) are outside both figures. The runs of
``dv/tests/known_failures.txt`` are counted as far as they ran. A run whose
checks fail still writes its data, because the testbench writes it from an
exit handler. The planted faults run in copies of the repository and add
nothing to the data.

The check behind ``a_group_nonretry_alone`` of ``wb_dispatch`` once read
the previous group's lane 1 in the instrumented images, where the coverage
counters keep its block procedural, and fired in runs that passed in plain
images. It now reads lane 1 of the taken group directly, and the two runs
that failed most often with the old check pass in the instrumented reduced
image with no failed check: ``rand_mix`` seed 6 (453,770 passed checks)
and ``reset_apb`` seed 3 (97,251).

Exclusions are listed in ``dv/tests/coverage_exclusions.txt``, one a line,
as the file, the text of the first and of the last excluded line, and the
reason, separated by tabs.

Errors, rollback and bit flips
------------------------------

The cluster model deposits result errors in three ways. A completion can
carry ``res_err`` at a random rate (never on a branch, a CSR access or a
micro-op that failed in the last 400 cycles) or on the first *n* completions
of a chosen thread and PC, and the bad result is also written into the
register file with one bit inverted, so a micro-op that retires it fails
the reference check. A late report names a retired micro-op by thread and
sequence number on a port that has no completion in that cycle, either a
chosen retire group a set number of cycles after its retire or a random
micro-op still in its window. ``i_cluster_err`` is raised at a chosen cycle
or at a random rate while no window holds a non-retryable micro-op.

A micro-op retired in cycle *r* is reported on the trace in *r* + 1, so a
report presented in cycle *r* + *d* names it *d* cycles after retire. The
last window cycle is *d* = 12.

At ``o_rt_rollback`` the reference model and the cluster's committed-map
mirror are rewound to the start of the named micro-op's instruction, and
every later retire is checked again through its committed tag. A monitor
beside the scoreboard checks each rollback, kill and machine check against
the rules below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Check
   * - Rollback to X
     - X is unhardened. The thread retires nothing until a kill with reason
       rollback covers X. The refetch after the walk names the PC of X's
       instruction.
   * - Report inside its window
     - A rollback covering the named micro-op starts within three cycles.
   * - Hardening point
     - Never past the retire point as rewound by rollbacks, so never past a
       rolled-back micro-op, and never covers a micro-op earlier than
       twelve cycles after its retire.
   * - Retry kill
     - Reason retry, refetch at the PC of the oldest unretired instruction.
   * - Single step after a retry refetch
     - Until the thread's next retire, rename takes nothing after the first
       instruction end, and every packet the thread issues retires in that
       retire group.
   * - Machine check
     - Expected by the test, cause 63, the PC of the oldest micro-op of the
       thread's window as the monitor holds it (H < ``seq`` <= R), or of
       the last retired micro-op when the window is empty,
       ``o_rt_ckstop`` high from the next cycle, no retire of the thread
       afterwards, the other thread finishes its program.
   * - Syndrome and counters
     - ``SYND`` source, thread and thread-known bits and the event counters
       read over APB at the end of each directed test.

Straight-line programs end with an epilogue that reads every architectural
register, so a wrong committed mapping fails the reference check before the
end of the run.

The flip harness (``tb_flip``) inverts one bit of a protected array by
hierarchical reference at a falling clock edge. The site table in
``wb_tb_pkg`` lists each array with its expected syndrome source, domains,
entries and bits. A flip picks a row, then a domain, entry and bit of it,
each uniformly, so every array gets flips although their sizes differ.
The campaign runs one flip per run segment. Each segment resets the engine,
sets ``HANG`` to 400, runs a new straight-line random program on every
thread, flips one bit 20 to 250 cycles after reset and runs until every
thread has finished or check-stopped. The reset limit of ``HANG`` is longer
than a segment, and a cleared valid or ready bit of a scheduler entry is
recovered only by the head-hang flush. A flip is corrected when every check
passes and every thread finishes, machine-checked when a machine check is
taken with the site's syndrome source and every running thread finishes,
and missed otherwise.
Design assertions describe fault-free state and can fire on the way to a
correct machine check, so they are counted and listed per flip but do not
decide the outcome.
The test prints the counts per array and ``MEASURE T4 <percent> of <N>``
and fails below 99%. ``+FLIPS=<n>`` sets the number of flips (20 by
default). The testbench's cycle watchdog limits one run to about 250
segments, so 2,000 flips take several seeds. ``make t4`` runs seeds 1 to
10 of 200 flips each and prints the total. It fails when a seed exits with
an error, prints no T4 line or ran another number of flips, and when fewer
than 99% of all flips end correct or machine-checked.

A random flip seldom meets the head of a thread. ``flip_rob_heads``
therefore inverts the mapping parity bit of the first live head entry of
every thread in one cycle, picking a cycle in which no head entry is
non-retryable. Only one entry error can be reported in a cycle, so the
second must be reported in a later cycle. The test expects both threads to
be flushed and to finish, ``CNT_CE`` to count one report per thread, and
``SYND`` to hold the thread 0 entry with its overflow bit set.

.. list-table:: Flip sites
   :header-rows: 1
   :widths: 34 22 44

   * - Array
     - Expected source
     - Outcome that passes
   * - Speculative map, its parity
     - ``ES_SPEC_MAP``
     - rebuild, correct state
   * - Checkpoint array (RAM macro)
     - ``ES_CKPT``
     - fall back to the walk, correct state
   * - Committed map, its parity
     - ``ES_COMMIT_MAP``
     - machine check
   * - Free vector, refill queue, their parity
     - ``ES_FREE_LIST``
     - machine check of both threads
   * - Shadow queue, its parity
     - ``ES_SHADOW``
     - machine check of both threads
   * - Reorder-buffer entry, its three check bits
     - ``ES_ROB``
     - flush at the head, correct state, or a machine check for a
       non-retryable entry
   * - Scheduler entry and payload (integer queues)
     - ``ES_IQ_PAYLOAD``
     - rollback of both threads, correct state
   * - Memory and FP scheduler entries, every field and the parity bit
     - ``ES_IQ_PAYLOAD``
     - rollback of both threads, correct state
   * - Reorder-buffer status flops and their two parity bits
     - ``ES_ROB``
     - flush at the head, correct state, or a machine check of the thread
       for a presence fault
   * - Exception record of thread 0 (valid bit and cause)
     - ``ES_ROB``
     - flush at the head, correct state
   * - Refill queue head and count
     - ``ES_FREE_LIST``
     - machine check of both threads
   * - Shadow queue head, tail, count, pop step and walk pointer (read
       base and hole count with one thread)
     - ``ES_SHADOW``
     - machine check of both threads
   * - Integer scheduler valid and ready bits, their state parity
     - ``ES_IQ_PAYLOAD``
     - rollback of both threads, or the head-hang flush for a cleared bit,
       correct state
   * - Memory scheduler done, MMIO, valid and ready bits, their state
       parity
     - ``ES_IQ_PAYLOAD``
     - rollback of both threads, or the head-hang flush for a cleared bit,
       correct state

Every row has the same weight. In the full build the status, pointer and
state rows hold 7 bits (exception record), 14 (refill pointers), 56
(shadow pointers), 192 (integer scheduler state), 224 (memory scheduler
state) and 1,536 (reorder-buffer status), against 8 bits of free-vector
parity and 576 reorder-buffer check bits, which is within the range of the
other rows. They are flipped through the hooks of ``flip_rob_status``,
``flip_fl_ptr``, ``flip_iq_ready`` and ``flip_mem_state``. An entry of a
pointer row is one bit of its registers, so a narrow register gets fewer
flips. A walk pointer flipped while no row is held is rebuilt from the head
and changes nothing. The parity bits of the pointers and the sequence
number and parity of the exception record are not flipped by the
campaign.

The walk buffer is made of shadow-queue rows, so the shadow-queue site
covers it. The integer-queue site takes the payload bits of an entry first
and then its own fields (thread, ``seq``, class, ROB index, sources and
their valid bits, destination and the two flags), so every field of the
entry can be flipped.
The straight-line programs of the campaign have no memory or
FP micro-ops, so a random flip in a memory or FP scheduler entry lands in
a free entry and changes nothing, unless it sets the valid bit of a
memory entry. ``flip_iq_fields`` flips every field of
a waiting entry of both queues instead. A micro-op that never wakes after
a flipped source tag is flushed at the head by the head-hang limit, which
``hang_head`` and ``hang_collide`` check with a lost wakeup. The
``flip_iq_*_entry`` tests flip every field of an entry that still waits on
its last source, with its dependents behind it, so that the wakeup of the
dropped micro-op and the recovery kill meet.

.. list-table:: Error tests
   :header-rows: 1
   :widths: 22 18 60

   * - Test
     - Builds
     - Checks
   * - ``err_baseline``
     - full, one-thread, reduced
     - The error monitors on and nothing deposited: no rollback, retry or
       machine check, ``SYND`` and the counters zero.
   * - ``err_retry_pass``
     - full, one-thread, reduced
     - One result error: one retry, the program finishes, ``CNT_RETRY`` and
       ``CNT_CE`` are 1.
   * - ``err_retry_alone``
     - full, one-thread, reduced
     - One result error in a stream of independent micro-ops: one retry,
       checked by the single-step monitor, the program finishes,
       ``CNT_RETRY`` and ``CNT_CE`` are 1.
   * - ``err_retry_twice``
     - full
     - The retry fails again: a rollback to the hardening point,
       ``CNT_CE`` is 2.
   * - ``err_retry_mcheck``
     - full
     - A third failure after the escalation: machine check, source
       ``ES_RESULT``.
   * - ``err_window_last``
     - full, one-thread, reduced
     - A report exactly 12 cycles after retire rolls back to the named
       micro-op (model case C1). The test expects ``o_rt_rollback`` in the
       cycle after the report, one cycle earlier than the interface
       specification gives.
   * - ``err_window_late``
     - full, one-thread
     - The same report one cycle later is a machine check with source
       ``ES_UNKNOWN_TAG``, and thread 1 finishes.
   * - ``err_t3``
     - full
     - T3: thread 0 retires independent 1-cycle micro-ops, each with a
       destination. A report is sent 12 cycles after the retire of lane 0
       of a group that closes eight cycles in a row of four-lane retires,
       so it names the oldest entry of the window. The window at the report
       is counted from the retire trace as every destination retired in
       the 12 cycles from the named one. Every attempt must refetch within
       20 cycles of the report, with thread 1 retiring meanwhile, and one
       of up to eight attempts must count exactly 48 entries. Prints
       ``MEASURE T3`` for that attempt.
   * - ``err_older_walk``
     - full
     - An older report of the same thread during the running rollback
       extends it (model case C2).
   * - ``err_extend_end``
     - full
     - The older report placed 1 to 10 cycles after the first, so one meets
       the last read of the walk (model case C4).
   * - ``err_same_twice``
     - full
     - Two reports naming one micro-op start one rollback (model case C5).
   * - ``err_kill_first``
     - full
     - Eight rollbacks, each kill before the thread retires again (model
       case C6, engine side).
   * - ``err_shared_room``
     - full
     - Thread 1 rolls back and gets an older report while thread 0 fills
       the shadow queue (model case C7).
   * - ``err_cluster_both``
     - full
     - ``i_cluster_err`` rolls both threads back to their hardening
       points, source ``ES_CLUSTER`` with the thread unknown.
   * - ``err_mispredict_other``
     - full
     - A report on thread 0 in the cycle of a thread 1 mispredict, six
       times.
   * - ``err_rollback_nonretry``
     - full
     - A report naming a retired non-retryable CSR access: machine check,
       source ``ES_ROLLBACK_NR``.
   * - ``mmio_inst_err_later``
     - full, one-thread, reduced
     - An instruction of an MMIO load and a later micro-op. Once the access
       is performed and before its fill, an ALU micro-op that reads the
       MMIO value completes with ``res_err`` set, a completed load hit gets
       an error report on MEM1, or a reorder-buffer entry parity bit of that
       load hit is flipped. A fourth case makes the MMIO load micro-op 2
       behind an ALU micro-op and flips the stored instruction end of the
       ALU micro-op. Each must end in one machine check of the thread with
       ``ES_RESULT`` (or ``ES_ROB`` for the flips) in ``SYND``,
       ``CNT_MCHECK`` at 1 and ``CNT_RETRY`` at 0, the access performed once
       and no kill with reason retry, rebuild or rollback over the
       instruction.
   * - ``err_ckpt_flush``
     - full
     - Result errors on a divide with every checkpoint taken behind it, so
       retry flushes meet checkpoint exhaustion. The next error is armed
       once the failed divide has retired.
   * - ``err_map_walk``
     - full
     - A committed-map flip while a rollback walks, in an entry (x30 of
       thread 0) that no walked entry restores, so the copy into the
       speculative map reads it: machine check of that thread and thread 1
       finishes. ``SYND`` first holds the late report
       that started the rollback, with overflow set. After ``SYND_CLR`` it
       must stay empty for 100 cycles, because the map is checked only
       where it is read and a check-stopped thread never reads it again.
   * - ``err_ckpt_walk``
     - full, one-thread
     - One bit of every checkpoint that thread 0 saves is inverted in the
       cycle after the save, for 8,000 cycles of branch-dense random code on
       both threads. At least 20 mispredicts must find their checkpoint bad
       and walk instead, with at least one walked row each, thread 1 must
       retire 3,000 micro-ops meanwhile, ``SYND`` must hold a corrected
       ``ES_CKPT`` of thread 0 and ``CNT_CE`` one count per bad read, with
       no rollback or machine check.
   * - ``err_ckpt_walk_flush``
     - full, one-thread
     - The same inversions while more branches than checkpoints wait on a
       divide whose result fails, so the retry flushes meet exhausted and
       bad checkpoints, and the oldest branch of each pass mispredicts on a
       bad one. At least eight retries and eight walks after a bad
       checkpoint.
   * - ``err_map_idle``
     - full, one-thread
     - A speculative-map flip on the last thread to finish, in the cycle its
       program ends, while the other thread runs 2,500 dense micro-ops
       that need the shared shadow queue. Both threads must finish, the
       map must be good again, ``SYND`` must hold ``ES_SPEC_MAP`` of that
       thread, and ``CNT_CE`` must stop counting.
   * - ``err_map_nonretry``
     - full, one-thread
     - Thread 0 loops over a CSR write whose source counts the passes, and
       thread 1 runs random code. A speculative-map flip of thread 0 (an
       entry no instruction writes) is deposited whenever the CSR write is
       at the head, for 6,000 cycles, at least four times each with the
       window draining and with it empty. After each flip the map must be good again and thread 0 must
       retire 20 micro-ops within 2,000 cycles. A CSR write that ran twice
       returns the wrong old value, which the reference model finds at
       retire. Thread 1 must retire 3,000 micro-ops, ``SYND`` must hold
       ``ES_SPEC_MAP`` of thread 0 and ``CNT_CE`` at least one count per
       flip, with no machine check.
   * - ``err_flush_collide``
     - full
     - Thread 0 loops over a divide and a branch that waits on it and is
       fetched not taken, so every pass renames a wrong path that reads
       ``x5``, which the correct path never reads. A speculative-map flip
       of that entry is placed 8 cycles before to 8 cycles after the
       divide's wakeup, three times at each distance, so that some rebuild
       requests meet the branch's mispredict in one cycle. Every flip that
       raises ``CNT_CE`` must be followed within 150 cycles by a kill of
       thread 0 with reason rebuild, because the older event wins. At
       least half of the 51 flips must be found, both threads must finish,
       and the map must be good at the end with no machine check.
   * - ``br_retired``
     - full, one-thread
     - The cluster model sends the resolution of a retired branch again,
       with its completion, as a mispredict to a wrong target, on 40% of
       the free ALU/BR slots for 10,000 cycles. At least 100 are sent, the
       engine must take none, the reference model checks every retire, and
       nothing is logged.
   * - ``err_ckstop_regs``
     - full
     - Thread 0 check-stops holding over 100 registers in flight, and
       thread 1 must then hold at least 120.
   * - ``err_fflags_group``
     - full
     - Twelve rollbacks, each to a lane after lane 0 of a retire group of
       FP micro-ops whose flags are cleared every five micro-ops by
       ``fsflags``. After each refetch ``o_fflags`` must equal the
       reference model's flags, and at least two of the restored values
       must hold flags of the group's older lanes (model case C3).
   * - ``hang_flush``
     - full, reduced
     - ``HANG`` is set to 400 and the cluster model loses the wakeup and
       completion of a divide of thread 0. Exactly one head flush with
       reason rebuild must follow, both programs must finish with the
       reference model's state, ``CNT_CE`` must read 1 and ``SYND`` and
       ``CNT_MCHECK`` 0.
   * - ``hang_mcheck``
     - full, reduced
     - As ``hang_flush`` with ``HANG`` at 300, and the refetched divide is
       lost again. The second hang must be a machine check of thread 0
       logged as ``ES_HANG``, with ``CNT_CE`` and ``CNT_MCHECK`` at 1, and
       thread 1 must finish.
   * - ``err_rand_mix``
     - full, one-thread, reduced
     - Random result errors, late reports and cluster errors with
       branches, exceptions, interrupts, bubbles and completion jitter, and
       a reset in mid-rollback.
   * - ``flip_campaign``
     - full
     - T4 campaign of 20 flips.
   * - ``flip_rob_heads``
     - full
     - A parity error in the head entry of both threads in one cycle: two
       reports in successive cycles, both threads flushed and finished.
   * - ``flip_rob_ctl``
     - full
     - One segment per field: ``exc``, ``cause`` bit 0, ``inst_end`` and
       ``nonretry`` of the first live head entry of thread 0, then its
       control parity and its ``nonretry`` copy, each in an entry that is
       not non-retryable. Each must be logged as ``ES_ROB`` of thread 0,
       ``CNT_CE`` 1, no machine check, and both threads finish. Last,
       ``nonretry`` cleared in a non-retryable head entry (a CSR access)
       must end in a machine check of thread 0 with ``ES_ROB`` logged.
   * - ``flip_rob_done``
     - full, reduced
     - The missing half of a store entry whose other half is done is
       flipped, so the entry reads done before it executed, once for each
       half. Then each half of a live head entry that is not done. Each
       segment runs a straight mixed program with loads and stores on
       every thread. Each must end with thread 0 flushed through the
       rebuild path, ``ES_ROB`` of thread 0 logged as corrected, ``CNT_CE``
       1, no machine check, and every thread finished with the reference
       model's state.
   * - ``flip_rob_status``
     - full, reduced
     - On the same programs, one segment per field of an entry of thread
       0: the result-error mark and the progress parity of a live head
       entry, as for ``flip_rob_done``. Live cleared in a live head entry,
       live set in a retired lane of the head row, the MMIO bit set and the
       presence parity of a live head entry must each end in a machine
       check of thread 0 logged as ``ES_ROB`` with kind machine check,
       ``CNT_CE`` 1, and the other thread finished. A walk mark set in a
       dead lane of a row at least two rows behind the head, and the valid
       bit of thread 0's empty exception record, must each end as a
       corrected ``ES_ROB`` with a flush of thread 0 and a correct finish.
       The row lists see a walk pending while rename allocates until the
       flipped mark is dropped, so assertions are off for three edges
       after that flip. The other fields of the exception record are
       flipped in ``tb_rob`` only.
   * - ``flip_iq_fields``
     - full, reduced
     - One segment per field of a memory scheduler entry and, in the full
       build, of an FP scheduler entry: the lowest bit of each field and
       the parity bit, flipped in an entry that waits with every source
       ready and has a part left to issue. An issued load keeps its entry
       until its report, so a flip there is not checked at issue, and such
       an entry is not chosen. The thread counts registered before a flip
       of the thread field disagree with the entry for one edge, so
       assertions are off for that edge. The programs have loads, stores
       and FP micro-ops but no branch, so no kill frees the entry first.
       Each segment must log ``ES_IQ_PAYLOAD``, take no machine check,
       and both threads finish with the reference model's state.
   * - ``flip_iq_int_entry``
     - full, one-thread, reduced
     - One segment per field of an integer scheduler entry (every payload
       field and parity bit, then sources, their valid bits, destination,
       thread, ``seq``, class, ROB index and the three flags), the lowest
       bit of the field each time. The target is an ALU micro-op at the
       end of a chain of twenty ALU micro-ops, followed by a 1-cycle
       dependent and a second dependent, and it is flipped three cycles
       after its rename while it waits on the chain. Each field runs three
       times: with thread 0's window empty (an older divide of 60 cycles
       holds retire while the chain runs), with its window full (the chain
       retires up to the target) and, in two-thread builds, with thread 1
       retiring a dense program beside the full window. Each segment must
       log ``ES_IQ_PAYLOAD`` without a thread, kill thread 0, kill a busy
       thread 1, and finish every program with the reference model's
       state, with no machine check. The flipped entry must not issue
       before thread 0's first kill, and the source checker must see no
       violation. The window at the first kill must be empty exactly in the
       empty-window segments, except for ``at_head``, whose micro-op waits
       for an empty window by design. A flip of the waiting source's tag or
       valid bit, or of the class, may instead leave the entry unissued, and
       then the head-hang flush (``HANG`` at 400, ``CNT_CE`` 1, ``SYND``
       empty) is taken too.
   * - ``flip_iq_mem_entry``
     - full, one-thread, reduced
     - As ``flip_iq_int_entry`` for the fields of a memory scheduler entry,
       with a load whose base register ends the chain, followed by a
       1-cycle dependent of the load.
   * - ``flip_iq_fp_entry``
     - full, one-thread
     - As ``flip_iq_int_entry`` for the fields of an FP scheduler entry,
       with an FP add at the end of a chain of seven FP adds.
   * - ``flip_iq_at_head``
     - full, one-thread, reduced
     - ``at_head`` set in the ALU target of ``flip_iq_int_entry`` with the
       window empty, in integer queue 1. The programs add up to eleven
       micro-ops on the chain's result ahead of the target until it is
       steered to queue 1. The entry waits for the head and an empty
       window, fails its check there and must be handled as a payload
       error, with its dependents never issued on its register. In
       two-thread builds it runs again with thread 1 busy.
   * - ``flip_iq_int_dst``
     - full, one-thread, reduced
     - The destination of the ALU target of ``flip_iq_int_entry`` is
       rewritten to the register of an older ALU micro-op that waits on a
       divide of 60 cycles, with the parity left wrong. That producer's one
       consumer waits for nothing else. The target's wakeup must name the
       register, the consumer must be selected in the next cycle and the
       issue hold must start in the cycle after. Neither the consumer nor
       the target may issue before thread 0's first kill, the source
       checker must see no violation, ``ES_IQ_PAYLOAD`` must be logged
       without a machine check, and both threads finish with the reference
       model's state. In two-thread builds it runs again with thread 1
       retiring a dense program.
   * - ``flip_iq_ready``
     - full, reduced
     - In the ALU target of ``flip_iq_int_entry``, while it waits on the
       chain, the ready bit of the waiting source is set, the ready bit of
       its other source is cleared, and the state parity bit is inverted,
       each in the three window cases. A set bit and the parity bit must
       be logged as ``ES_IQ_PAYLOAD`` without a thread, the entry must not
       issue before thread 0's first kill, and a busy thread 1 must be
       killed. A cleared bit must end in the head-hang flush (``HANG`` at
       400, ``CNT_CE`` 1, ``SYND`` empty). Every segment must have no
       source checker violation and no machine check, and every program
       must finish with the reference model's state.
   * - ``flip_iq_valid``
     - full, reduced
     - As ``flip_iq_ready``. The valid bit of the waiting target is
       cleared, which must end in the head-hang flush. The valid bit is set
       in a free entry of either queue whose micro-op has retired or been
       killed and whose sources are both ready, so that it requests at
       once. That must be logged as ``ES_IQ_PAYLOAD``, and the revived
       micro-op must not issue before its thread's first kill.
   * - ``flip_iq_age``
     - full, reduced
     - The program of ``flip_iq_int_entry`` with two to eleven older
       consumers of the chain's result ahead of the target, which wake with
       it. With an even number of them in the target's queue, the age pair
       of the target and the youngest of them is flipped, and the target
       must issue in an earlier cycle than that consumer, with no error
       logged. With at least two, the pair with the oldest of them is
       flipped, which makes a cycle, and the queue's ALU ports must stop
       until the head-hang flush. Design assertions are off while the
       flipped pair orders two valid entries. Every segment must end with
       the reference model's state, no source checker violation and no
       machine check, in each window case. With thread 1 busy, ``STARVE``
       is written to 1 so that the threads take turns at rename, because
       thread 1's independent micro-ops hold fewer scheduler entries than
       thread 0's waiting chain, and thread select would otherwise rename
       thread 0 only when forced, after the chain had resolved. The order
       flip then needs only one such consumer, and the target must not
       issue after it. A segment whose program leaves too few consumers
       beside the target tries the next pad count, and a case in which no
       pad count places the flip fails. On the full build, seeds 1 and 2
       placed the order flip beside the busy thread at two pad consumers,
       where the target and its partner issued in the same cycle, and the
       cycle at five, which ended in a head-hang flush of each thread
       (``CNT_CE`` 2). The reduced build has one thread.
   * - ``flip_mem_state``
     - full, reduced
     - The load of ``flip_iq_mem_entry`` while it waits on the chain, in
       the three window cases: the ready bit of its address source set and
       the ready bit of its unused second source cleared, and the valid bit
       set in a free entry whose micro-op has retired or been killed. Each
       must be logged as ``ES_IQ_PAYLOAD`` without a thread, with no issue
       of the flipped micro-op before its thread's first kill. Clearing the
       load's valid bit must end in the head-hang flush. Every segment must
       have no source checker violation and no machine check, and every
       program must finish with the reference model's state.
   * - ``flip_fp_state``
     - full, one-thread
     - An FP micro-op waiting on a long producer, in an empty window, a
       full one and, on the full build, with both threads busy. Its ready
       or valid bit set must be logged as ``ES_IQ_PAYLOAD`` without a
       thread, with no issue of the flipped entry before its thread's first
       kill. A cleared ready or valid bit, or an issued bit set on a
       waiting entry, must end in the head-hang flush. Every program must
       finish with the reference model's state and no source checker
       violation. A cleared issued bit is flipped in ``tb_iq_fp`` only.
   * - ``flip_campaign_seed2``
     - full
     - The stream of ``make t4`` with seed 2 up to flip 10, which is judged
       alone as in the campaign and must end correct or in a logged
       machine check. It draws from the sites that existed when it was
       written, before the control-state rows, and without their hang limit
       write, so that its stream stays the one it was written for. The flip
       it lands on is printed, because a change to the design or the
       testbench can still move the stream.
   * - ``flip_mem_issued``
     - full, one-thread
     - One segment per field of a memory scheduler entry, flipped in the
       cycle that the load issues, before its LSU report. With a hit report
       the flip must end with ``ES_IQ_PAYLOAD`` or change nothing. With a
       bank-conflict report the load issues again from the entry, and the
       flip must be logged as ``ES_IQ_PAYLOAD`` there. Neither may leave
       the load waiting for the head-hang flush, take a machine check,
       finish with a state other than the reference model's, or let the
       source checker see a violation.
   * - ``flip_mem_done``
     - full, one-thread, reduced
     - ``done`` of the address part and of the data part of the load of
       ``flip_iq_mem_entry``, flipped in the cycle after it issues, with a
       hit and with a bank-conflict report, and ``done`` of the address
       part flipped while the load waits to issue. Each must log
       ``ES_IQ_PAYLOAD``, kill thread 0, take no machine check and end
       with the reference model's state. The load must not issue again
       before its thread's first recovery kill, and the source checker
       must see no violation.
   * - ``flip_mem_mmio``
     - full, one-thread, reduced
     - The MMIO mark of the same load, set in the cycle after it issues,
       and of the same load on the MMIO page, set after its first issue,
       cleared while it waits for the head and cleared after its issue at
       the head. Each must log ``ES_IQ_PAYLOAD`` and end with every thread
       finished or, for the MMIO load, stopped by a machine check. After
       the issue at the head the access is performed, so the payload
       error's rollback must end in a machine check, which ``SYND`` then
       names as ``ES_ROLLBACK_NR`` with the payload error counted in
       ``CNT_CE``. The load
       must not issue again before its thread's first recovery kill, the
       MMIO access must be made at most once, and the source checker must
       see no violation.
   * - ``flip_mem_copy``
     - full, one-thread, reduced
     - As ``flip_iq_mem_entry`` for the copy in the payload row of the
       fields that the entry flops hold too (thread, sequence number,
       class, source valid bits and tags). The entry wakes and issues as
       usual, so every segment must log ``ES_IQ_PAYLOAD`` at payload read,
       never the head-hang flush. ``make t4`` sends every second flip of a
       memory entry's fields to this copy.
   * - ``nrhold``
     - full, reduced
     - A CSR write, a fence and an MMIO load at the head of an empty window
       while an issue-time parity error raises the issue hold. The flip
       goes into another entry or the micro-op's own entry, in the cycle
       before its select or in its select cycle, with the hang limit at
       400 and at 0. When a packet of the target (for the MMIO load, one
       after its MMIO report) leaves before thread 0's first kill, thread 0
       must end in a machine check with ``ES_ROLLBACK_NR`` and nothing of
       the target retired. Otherwise both threads must retire again within
       300 cycles with no machine check and the access performed once. The
       target must not issue twice (an MMIO load at most twice) and must
       never be killed after it has issued.
   * - ``flip_free_mcheck``
     - full
     - Eight segments, each with one free-vector parity flip 100 to 300
       cycles after reset under dense four-wide traffic on both threads.
       Each thread must take exactly one machine check, with the PC that
       the monitor expects, and ``SYND`` must name ``ES_FREE_LIST``.
   * - ``flip_fl_ptr``
     - full, one-thread, reduced
     - One segment per bit of every protected pointer and count of the
       integer domain (see Pointer parity in the microarchitecture), under
       dense four-wide traffic on every thread. The refill pointers are
       flipped in a cycle in which a group allocates and the queue holds
       fewer than eight registers, the walk pointer (read pointer with one
       thread) while a rollback of thread 0 walks, and the others while the
       shadow queue holds at least eight rows. From the flip to the first
       machine-check kill the test follows the registers the pool holds:
       every register recorded as allocated must come from them, none that
       is returned may be among them, and a rename lane handed a register
       outside them must never issue. In two-threaded builds
       ``a_one_owner`` must also hold until that kill after a shadow flip.
       The kill must come within three cycles of the flip, each thread
       must take exactly one machine check, and ``SYND`` must hold a
       machine check of ``ES_FREE_LIST`` or ``ES_SHADOW`` with the
       pointer's index and no thread. Design assertions before the flip
       fail the test, and those after it are listed only, because they
       describe fault-free state.
   * - ``err_mcheck_window``
     - full
     - A report inside its window rolls thread 0 back, and a report naming
       a hardened micro-op raises a machine check, placed so that its kill
       comes in the cycle of the rollback start, one cycle after it (its PC
       read meets the rollback's lookup of the window records) and two
       cycles after it. In two-thread builds the machine check is first on
       thread 1. Thread 0 must then refetch at the PC of the reference
       model with its FP flags restored (its program has FP adds and flag
       clears), and thread 1 retires nothing more. Then, and in one-thread
       builds only, it is on thread 0 itself, which must check-stop with
       the trap PC of its window as the rollback left it and no refetch,
       while thread 1 finishes. When its rollback started first,
       ``o_fflags`` of the stopped thread must then hold the reference
       model's flags as of the rollback target. Both kills must come two cycles after their
       reports, ``SYND`` must hold ``ES_UNKNOWN_TAG`` of the checked thread
       as a machine check, ``CNT_MCHECK`` must be 1 and, with the reports in
       different cycles, ``CNT_CE`` 2.
   * - ``err_hold_rollback``
     - full
     - The longest issue hold (see below). The last thread retires four
       destinations a cycle until its window holds 48 entries, and a
       report names the oldest of them, so its rollback runs from H + 1.
       The payload parity bit of every integer entry of thread 0 is
       inverted in the cycle before the report, or in the first later
       cycle in which thread 0 has such entries, so the first check fails
       (cycle *c*) in the report cycle or soon after, before that rollback
       starts. With two threads, thread 0 starts four to eight cycles before
       the report on micro-ops without a destination, which take no shadow
       entry. The hold is counted on the engine's hold signal, from *c* + 1
       to its last cycle *L*. It must last at most 17 cycles and must not
       end after the refetch kill of the running rollback. With two threads it must not
       end before thread 0's first kill after *c* + 2. No packet may leave
       from *c* + 2 to *L* + 2. Up to six attempts, each with another start
       of thread 0, run until one fails its check in the report cycle with a
       full window, and the test prints ``MEASURE HOLD``.

The longest issue hold is derived from the microarchitecture document
(Errors, retry and rollback, and Walk timing). For a check that fails in
cycle *c* the hold starts in *c* + 1. A rollback of the other thread that
already runs from H + 1 sends no new kill, so the hold waits at most for
that rollback's refetch kill. That rollback starts no later than *c* + 2,
because a start after the classification of the error would be the
error's own rollback, whose kill releases the hold. The payload error's
rollback of the failing thread starts in *c* + 3, two cycles after its
report in *c* + 1, and is the last start. A walk of up to 48 rows ends
within 12 cycles of its last start, ``o_rb_done`` follows in the next cycle
and the refetch kill one cycle later, in *c* + 17 at the latest. A second
failing check in *c* + 1 is classified in *c* + 3 and starts nothing new,
because both threads already run from H + 1. The hold therefore lasts at
most 17 cycles, which is the limit that ``a_hold_bounded`` in
``wb_recover_err`` asserts (``HOLD_MAX``). The release rule also accepts a
thread that holds no reorder-buffer row, which a thread reaches once its
rollback has freed its rows, so the hold usually ends well before the
refetch kill. On the full build ``err_hold_rollback`` measured a hold of 5
cycles with a window of 48 entries, released in the cycle of thread 0's
kill, eleven cycles before the refetch kill.

The derivation does not cover a rebuild or hang flush that waits for a head
instruction with an issued non-retryable micro-op to complete and retire
(see Errors, retry and rollback in the microarchitecture document). Behind
an MMIO load that wait is as long as the LSU takes, and only the head-hang
limit bounds it. The payload error's own rollback flush does not wait, since
it ends in a machine check when it meets such an instruction. Nor does it
cover a head flush that waits for
the walk of a younger kill of its thread, such as an ordering violation,
because the walk takes the thread's reorder-buffer read port from the head.
``a_hold_bounded`` therefore does not count the cycles from a head flush
request of ``wb_recover_err`` to the first kill that leaves that thread
nothing unretired, which is the flush itself or a rollback or machine check
that overtakes it. A younger kill leaves the flush pending.

Protocol models
---------------

``make model`` runs the two rumur models of the retire, hardening and
rollback protocol (``model/README.rst``), which is outside CI. Each
counterexample the models found (cases C1 to C7) is a directed error test
named in the table above and a row of the design review.

Formal proofs
-------------

``make formal`` runs every ``.sby`` file in ``dv/formal`` with SymbiYosys,
side by side, and fails when a proof fails, ends in an error, is left
undecided or runs past fifteen minutes. CI runs it after the test queue,
because under that load two proofs did not finish in five minutes. Each proof reads the RTL of one unit through
``read_slang`` and places the unit in a wrapper (``fv_<unit>``) that drives every
input freely except for the duties of the unit's caller, which are
assumptions. ``read_slang`` defines ``SYNTHESIS`` unless told otherwise, so
the unit's own assertions are left out. The committed-map and domain proofs
undefine it, because their wrappers read the unit's ghost state. The wrapper checks the unit against a reference of its own: a
register or a row that is followed from the cycle in which it is chosen, or
a rank per scheduler entry. Every proof except the two domain proofs is unbounded, by k-induction with
k = 1 and the engine ``smtbmc bitwuzla``. The invariants that the induction
needs are asserted beside the property.

The package sizes are fixed when the package is compiled, so the pool and
reorder-buffer proofs read the package of the reduced build
(``WB_REDUCED``, ``WB_ONE_THREAD``, ``WB_NO_FP``), the smallest that the
project builds. The mask proof reads the package of the full build, so that
two threads meet. Unit parameters are set to the smallest sizes at which
requests meet.

.. list-table::
   :header-rows: 1
   :widths: 14 26 44 16

   * - Proof
     - Unit and size
     - Property
     - Result
   * - ``freelist_pool``
     - ``wb_freelist_pool``, ``PREGS`` = 48 (32 committed at reset, 8 in
       the refill queue, 8 in the free vector, two in each bank), four
       allocation lanes
     - A register chosen at reset, any of the 48, is handed out only while
       the pool holds it and by at most one lane. The pool holds exactly one
       copy of it (its free bit or a live queue entry) whenever the caller
       does not hold it, and none otherwise. The head and count keep good
       parity, which the induction needs because a pointer error stops the
       queue.
     - pass, 4 s
   * - ``freelist_refill``
     - as ``freelist_pool``
     - In the fourth consecutive cycle without allocation in which the pool
       holds at least four registers, ``o_avail`` is 4. The bound is exact,
       because each bank refills one register a cycle. With the bound set
       to three cycles, a bounded run finds a counterexample at step 7.
     - pass, 1 s
   * - ``freelist_masks``
     - ``wb_freelist_masks``, ``PREGS`` = 48, package of the full build
       (two threads, 12 checkpoints each)
     - A register chosen at reset is in flight for at most one thread. It is
       released (checkpoint restore or in-flight release) only while it is
       in flight, and every live checkpoint mask that holds it is cleared in
       the cycle it leaves the in-flight state, so no later release can free
       it a second time.
     - pass, 11 s
   * - ``freelist_masks_parity``
     - ``wb_freelist_masks``, ``PREGS`` = 48, package of the reduced build
       (one thread, four checkpoints)
     - The parity of every word of the in-flight mask and of every live
       checkpoint mask equals the parity of the word, and a release or
       restore never reports an error, so the parity that follows the
       entering and leaving registers is exact.
     - pass, 166 s
   * - ``freelist_cmap``
     - ``wb_freelist_cmap``, package of the full build (two threads, four
       retire and four walk lanes)
     - An architectural register of a thread, both chosen at reset, holds the
       new mapping of its last retire write while the thread is idle. During
       a rollback walk it holds the previous mapping of the oldest entry
       walked so far, whatever the order of the walk cycles.
     - pass, 91 s
   * - ``freelist_domain_one``
     - ``wb_freelist_domain`` with the package of ``WB_FORMAL_SMALL`` and one
       thread: 8 registers (4 committed at reset and 4 in a refill queue of
       depth 4), shadow depth 8, 2 checkpoints, 4 architectural registers,
       6-bit sequence numbers, four lanes of each kind
     - Every register of the domain has exactly one owner in every cycle:
       the pool (free vector or live refill-queue entry), the in-flight mask
       of one thread, one committed-map entry, one live shadow row, or the
       set that a check-stop left. The inputs of each step may allocate,
       retire with a shadow push, pop hardened rows, start, restore or free
       checkpoints, release in-flight registers, walk, start or extend a
       post-retire rollback and walk it in place, and check-stop a thread,
       within the caller duties below.
     - pass, bounded at depth 5 (steps 0 to 4 from reset), 246 s
   * - ``freelist_domain``
     - as ``freelist_domain_one`` with two threads: 12 registers (8
       committed and 4 in the refill queue), the walk buffer
     - As ``freelist_domain_one``. A walk-buffer row owns the mapping that
       its walk will release, its previous mapping until an older row of the
       same register has been restored and its new mapping after that.
     - pass, bounded at depth 5, 579 s
   * - ``iq_age``
     - ``wb_iq_age``, ``DEPTH`` = 6, ``NUM_WR`` = 4, ``NUM_SEL`` = 2, so a
       full group is written while two older entries compete for two ports
     - The grant of each port is exactly the oldest request that the earlier
       ports left. Age is a reference rank per live entry (the number of
       live entries written earlier, lane order within a group). The matrix
       orders every live pair as the ranks do.
     - pass, 62 s
   * - ``rob_list``
     - ``wb_rob_list``, 16 rows, 8-bit row counts
     - Head count, tail count and list valid follow a reference list through
       allocation, retire, kills and the rewind of the counts by a kill
       older than the head. A row chosen at allocation reaches the head after
       every older row, with its row number, and leaves the list once, at
       the head by retire or by a kill that covers it.
     - pass, 4 s

The times are wall-clock times of one ``make formal`` run on a shared
machine beside a Verilator build, 194 s for all six, except for
``freelist_masks_parity``, which was run alone with ``sby`` on a loaded
machine. ``freelist_masks`` passed again in the same way, in 40 s, once the
masks carried parity and started empty. The two domain proofs were timed
with ``make formal-freelist_domain_one`` and ``make formal-freelist_domain``
side by side, on a machine that other builds and proofs kept at a load of
about 35 on eight cores. Under the same load one ``make -j3 formal`` run
passed all nine proofs, the domain proofs in 221 s and 606 s and
``freelist_cmap`` in 224 s.

.. list-table:: Caller duties assumed
   :header-rows: 1
   :widths: 24 76

   * - Proof
     - Assumption
   * - ``freelist_pool``, ``freelist_refill``
     - No more allocation lanes than the ``o_avail`` of the previous cycle.
       The followed register is freed or released only while the caller
       holds it, and never on both inputs in one cycle. Because it can be
       any register, this is the duty for every register.
   * - ``freelist_masks``
     - The followed register is allocated only while no thread has it in
       flight, and leaves by retire or walk only from the thread that has
       it. A checkpoint starts empty, is not started while live, becomes live only after its start and
       stays dead once dead until restarted. Only a live checkpoint is
       restored.
   * - ``freelist_masks_parity``
     - As ``freelist_masks`` for every register at once, and also: a retired
       register is in no live checkpoint mask, a walked register is in every
       live checkpoint mask of its thread, no register both leaves and is
       released in one cycle, and a checkpoint still live after a restore
       held the restored mask whole.
   * - ``freelist_domain_one``, ``freelist_domain``
     - Reset in the first step. Allocation lanes at most the ``o_avail`` of
       the previous cycle, four after reset. Retire lanes belong to one
       thread, the pushes are the first candidates, their number is within
       ``o_shadow_room``, and under a held room they need
       ``o_shadow_held_ok``. A retire lane releases the lowest-numbered
       register in flight for its thread that no earlier lane took, and a
       walk lane the highest, so no tag is a free input. No register leaves
       by retire or walk in the cycle it is released. The previous mapping
       of a retire lane is the committed-map entry, or the new mapping of an
       earlier lane of the group with the same architectural register.
       Retire lanes take consecutive sequence numbers, which start again
       from the target after a rollback. ``i_harden_cur`` is the previous
       effective point and ``i_harden_nxt`` the previous ``i_harden_ahead``,
       which lies between the effective point and the last retire. The room
       hold covers the hardening hold. A rollback comes with the thread's
       in-flight release, and its target lies after the effective hardening
       point and at most one past the last retire, or before the running
       target when it extends a walk. A check-stop comes with the in-flight
       release, once per thread. A thread that is stopped, walking,
       starting a rollback or released neither allocates, retires, walks
       nor starts a checkpoint. Only a dead checkpoint starts and only a
       live one is restored. A restore frees its checkpoint and every
       younger one, and the thread allocates nothing in that cycle.
   * - ``freelist_cmap``
     - No retire write of a thread that is walking, and no walk lane of an
       idle thread. Walked entries of the followed register are distinct
       micro-ops whose sequence numbers lie within a quarter of the range of
       each other, and walk lanes of one cycle come oldest first.
   * - ``iq_age``
     - Write lanes name distinct entries that are not live. Only live
       entries request.
   * - ``rob_list``
     - Allocation only while the thread holds fewer than 16 rows, and never
       in a kill or walk cycle. A walk step only while a walk is pending.
       The first killed micro-op is not after the tail and fewer than 32
       rows before it, which covers the 16 rows of the reorder buffer and
       the rows of the window.

Each property is also a concurrent assertion of the unit, which Verilator
runs in every test that builds the unit. ``a_oldest_first`` compares the
grants with write stamps (cycle count times lanes, plus the lane).
``a_head_in_order`` compares the head row with the row recorded for each
row count at allocation. ``a_walk_restores_oldest`` keeps the oldest walked
entry of every register and skips an entry whose parity fails, which the
parity check reports.

.. list-table:: Assertions in simulation
   :header-rows: 1
   :widths: 18 50 32

   * - Proof
     - Assertions (module)
     - Run in
   * - ``freelist_pool``
     - ``a_no_double_free``, ``a_queue_distinct``, ``a_alloc_within_queue``
       (``wb_freelist_pool``), ``a_one_owner`` (``wb_freelist_domain``)
     - ``tb_freelist``, top-level tests
   * - ``freelist_refill``
     - ``a_refill_bound`` (``wb_freelist_pool``)
     - ``tb_freelist``, top-level tests
   * - ``freelist_masks``
     - ``a_inflight_disjoint``, ``a_ckpt_within_inflight``,
       ``a_alloc_not_inflight`` (``wb_freelist_masks``),
       ``a_no_double_free`` (``wb_freelist_pool``)
     - ``tb_freelist``, top-level tests
   * - ``freelist_masks_parity``
     - ``a_flips_match``, ``a_leave_not_released``,
       ``a_live_after_restore_older`` (``wb_freelist_masks``)
     - ``tb_freelist``, top-level tests
   * - ``freelist_cmap``
     - ``a_walk_restores_oldest``, ``a_no_retire_while_walking``
       (``wb_freelist_cmap``)
     - ``tb_freelist``, top-level tests
   * - ``freelist_domain_one``, ``freelist_domain``
     - ``a_one_owner``, ``a_undo_frees_walk_buffer``,
       ``a_walk_frees_inflight``, ``a_leave_from_own_inflight``
       (``wb_freelist_domain``)
     - ``tb_freelist``, top-level tests
   * - ``iq_age``
     - ``a_oldest_first``, ``a_grant_onehot``, ``a_grant_requested``
       (``wb_iq_age``)
     - ``tb_iq_int``, ``tb_iq_mem``, ``tb_iq_fp``, top-level tests
   * - ``rob_list``
     - ``a_head_in_order``, ``a_list_bound`` (``wb_rob_list``)
     - top-level tests

The ownership, mask, map, order and list proofs were also run once against a
one-line fault in a copy of their unit: the release bypass dropped from the refill, the clear dropped from
the checkpoint masks, the youngest walk lane written last in the committed
map, two write lanes swapped in the age matrix, and the head row read from
the current ring slot instead of the next. A bounded run found a
counterexample for each, at steps 2, 3, 2, 2 and 4. ``freelist_domain_one``
found one at step 3 in a copy whose pool no longer received the released
registers (``i_release`` of ``u_pool`` tied to zero).

The shadow queue and walk buffer (``wb_freelist_shadow``) write their rows
through row clock gates, which a single-clock proof does not model. With
``WB_FORMAL_SMALL`` defined the rows are plain flops with the gate's enable
as their write enable. The one-thread queue (``wb_freelist_shadow_ram``)
keeps its rows in eight ``wb_ram_1r1w`` banks, which the proof reads through
the simulation model of the macro, and its harness keeps the hardening
point at least a cycle behind the retire point, because a row read in the
cycle after its push is stale (the delay line of the product keeps it 12
cycles behind). The shared write lanes of the one-thread committed map are
covered by this proof and by ``tb_freelist``, not by ``freelist_cmap``,
which uses the two-thread package. That define also shrinks the package and sets the
depth of the refill queue, and no file list of the product sets it. The
domain proofs are bounded (``abc bmc3``), because k-induction would need
the relation between the shadow rows and the committed map as an invariant.
Each step of the unrolled problem took several times longer than the one
before, and at depth 6 the one-thread proof had not finished its last step
after seven minutes. At depth 5 the shortest rollback reaches its first walk
step in the last step (reset, allocate, retire, start, walk), so the owners
after a walk step are not checked. The one-thread proof also proves the
assertions of the domain and its submodules within the bound, among them
``a_undo_frees_walk_buffer``, which requires that a register the walk
releases has no other owner in that cycle. The two-thread proof removes
them with ``chformal``, because with them its last step did not
finish in five minutes. ``a_one_owner`` states the same ownership property for simulation,
where a committed-map entry with a parity error may leave one register
without an owner. The 12-cycle bound of the walk is checked only in simulation
(``a_held_after_scan`` with a walk buffer, ``a_walk_no_push`` in place,
``tb_freelist`` and ``err_t3``). The walk's effect on the committed map is proved
on its own (``freelist_cmap``) for the walk buffer, whose walk runs oldest
first, with the unit's ``a_walk_restores_oldest`` removed, because the
wrapper's reference of one followed register states it. The in-place walk writes the committed map youngest first with no
restore state, which that proof does not cover.

Planted faults
--------------

``dv/mutants/table.tsv`` holds 30 one-line RTL faults drawn by
``scripts/mutants.sh`` over ``wb_dispatch`` (12), ``wb_rob`` (4),
``wb_rat`` (3), the integer queues (3), ``wb_freelist`` (2), ``wb_commit``
(2), and one each in ``wb_ras``, ``wb_iq_mem``, ``wb_iq_fp`` and
``wb_replay``, each with the test expected to catch it. Half are in control
logic. These are deliberate test bugs, applied to a copy of the repository
and never to the product.

``make mutants`` applies each to a copy and runs its test. A mutant is
caught only when its test fails. A build error or a time-out fails the run.
A mutant is built with the flags of the test image it modifies, so
``make test-mutants``, which runs the tests and the planted faults from one
job queue, starts each mutant after that image and takes every unchanged
object from the compiler cache. For an ``rv_*`` test the copy's RV64IM
programs are built first with the Spike of ``build/spike_venv``.
``dv/mutants/enabled.txt`` lists the units whose rows run, ``open.txt`` the
survivors without a catching test, ``waivers.txt`` the two waived survivors
with their reasons, and ``removed.tsv`` the rows whose line is gone, each
with its reason. The procedure is described in ``dv/mutants/README.rst``.

Gate-level check
----------------

``make gate`` checks the reduced build's synthesized netlist, the file
``build/syn/reduced/results/asap7/wb_top_reduced/base/1_2_yosys.v`` that
``make synth`` writes, and runs the reduced half of ``make synth`` first when
that file is missing. It takes the netlist as it finds it, so ``make synth``
must run again after an RTL change, and every file of ``rtl/`` or ``syn/``
newer than the netlist is named in a warning. The start from X reads the
ASAP7 behavioural cell models of the platform (``platforms/asap7/verilog/stdcell``,
the four combinational files and the sequential one) unchanged. The smoke
test reads the netlist rewritten in plain logic from the cells' Liberty
functions (see below). Both use the functional register-file models of
``dv/gate/asap7_regfile.v`` when the netlist instantiates a macro. The
target fails when a check fails or cannot run.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Check
     - Procedure
   * - Start from X
     - ``dv/gate/tb_gate_reset.v`` is plain Verilog, run in Icarus. Every
       flop and latch of the netlist starts at X. Every input is held at its
       idle value (valid bits, ``i_psel``, ``i_penable`` and ``i_irq`` low,
       data zero), and ``i_rst_n`` is low for exactly one rising edge, which
       the interface specification gives as a complete reset. In the first
       cycle with ``i_rst_n`` high and the 31 cycles after it, every bit of
       the control outputs must be 0 or 1, and each unknown bit is printed
       with its port name. The control outputs are ``o_dec_ready``,
       ``o_iss_valid``, ``o_iss_cancel``, ``o_st_rel_valid``, the ``valid``
       and ``refetch`` bits of ``o_kill``, ``o_trap_valid``, ``o_rt_valid``,
       ``o_rt_rollback``, ``o_rt_ckstop``, ``o_pready`` and ``o_pslverr``.
       In the same cycles the idle engine must show the reset values of the
       specification: no issue, cancel, kill, trap, retire or rollback, no
       check-stop, store release valid, H and ``o_rt_harden`` at 1023 and
       ``o_fflags`` at 0. ``ID`` and ``CAP_T0`` are then read over APB and
       must return 0x5742_0100 and 0x1C40 with PREADY and without PSLVERR.
       Control outputs that are unknown before the reset edge are printed
       but do not fail the check. Port widths of the testbench that differ
       from the netlist's fail the build.
   * - Smoke test
     - Yosys reads the netlist with the Liberty files of the cells it uses
       (typical corner, RVT), the clock-gate model ``dv/gate/asap7_icg.v``
       and the register-file models, flattens it and writes it back as
       plain gates and flops. The top-level testbench of ``dv/tb`` is built
       by Verilator with ``dv/gate/wb_top.sv`` in place of the RTL top and
       runs ``smoke`` with seed 1 to its end, with the reference model
       checking every retire. The wrapper is a module ``wb_top`` with the
       RTL's ports. It renames the netlist's top to ``wb_top_netlist`` and
       connects the testbench's packed structures to the netlist's flat
       vectors by name, because their widths are equal. The image is
       compiled at ``-O0`` to shorten the build of the netlist's code.

The smoke test does not run the PDK's flop models. They take their data
through the delayed nets of their timing checks, and Verilator, which has no
delays here, then lets a flop behind a clock-gate cell capture the data that
its own clock edge writes. A four-flop example with one clock gate shows it
(expected 5, seen 6), and the same example rewritten from the Liberty
functions simulates correctly. The clock-gate cell is given in its Liberty
file as a state table, which yosys does not read, so its latch is modelled
in ``dv/gate/asap7_icg.v``. The netlist has no assertions, so the smoke test
on it checks only what the testbench sees at the ports.

The testbench names some engine signals by hierarchical path: the T2 cause
monitor, the memory and program traces and the bit-flip sites. The wrapper
holds a placeholder at each of these paths, set to zero. A test that reads
one gets zero, and a test that writes one (a bit flip) stops with an error,
so only tests that use the ports alone give a result on the netlist. A new
hierarchical reference in ``dv/tb`` needs a placeholder in the wrapper, or
the gate build fails. The bit-flip module is replaced by the stub
``dv/gate/tb_flip.sv`` in the same way. Its flip tasks stop the run and its
lookups find no entry, and every task, function or variable of
``dv/tb/tb_flip.sv`` that a test names must also be declared in the stub.

.. list-table:: Results of ``make gate`` on the reduced build (87,165 cells)
   :header-rows: 1
   :widths: 22 30 48

   * - Check
     - Result
     - Time
   * - Start from X
     - pass, no unknown control bit and no wrong value in 36 cycles
     - 221 s
   * - Smoke test, seed 1
     - not run to its end, the image build had not finished
     - not measured

Both checks pass on the 89,195-cell netlist of the tree before the load gap
of the memory ports (``make gate``, not run on this tree), whose
image leaves out the tests that reach into engine state (``WB_GATE``).
An earlier smoke run on the PDK flop models failed from the first issue
(packets on the integer ports with sequence number 0 and class 0). It was
traced to the simulation race of those models described above, not to the
netlist. A small example reproduced it, and ``wb_iq_mux`` alone, the unit
the trace pointed to, was shown equal between its RTL and its synthesized
netlist by a Yosys miter proof.

In the cycle before the reset edge, ``o_kill[0].refetch`` and
``o_rt_ckstop[0]`` are unknown, because they come straight from flops. The
interface specification lets ``o_rt_ckstop`` take its value at the first
edge, and ``refetch`` means nothing without ``valid``. Only seed 1 of
``smoke`` is run on the netlist. The full build has no netlist check, and no
other test runs on the reduced netlist, because the bit-flip tests and the
monitors that name engine signals need the RTL hierarchy.

Continuous integration
----------------------

CI runs ``.ci/run`` on a clean clone. It installs its packages, starts
``make lint`` and ``make elab`` at low priority beside the job queue of
``make test-mutants``, then runs ``make coverage`` on the data of those runs
and ``make formal``. It prints the log and the time of each step, then the
CPU time and the wall time of the whole run, and fails when any step failed.
A missing tool, image, program or report fails the step that needs it.

``scripts/run_tests.sh`` keeps one queue of image builds, runs and planted
faults. Each file list has one top-level image, built once and used by all
of its runs, and each unit testbench has one image per file list it runs
on. A run
waits only for its own image, and a planted fault waits for the image that
it modifies. ``JOBS`` sets how many jobs run at once (all cores by default)
and ``TOP_BUILDS`` how many of them may build a top-level image. Its default
allows one such build for every 6 GB of memory available at the start, at
least one and at most ``JOBS``, because the compiler takes up to 6 GB for one
file of a top-level image. The wall
and CPU time of every job go to ``build/test/times.txt``, and the script
ends with their sums for top-level builds, unit builds, runs and planted
faults.

A run may use 600 s of CPU time and one hour of wall time. The limit is
set in CPU time because a passing run can take several times longer on a
loaded machine. A run that stops making progress is ended earlier by the
testbench's cycle watchdog. A run that reaches either limit fails, and a
planted fault whose run reaches it is a time-out, which fails the run like
a fault that does not build.

Each file list has one top-level image, and each unit testbench one image
per file list that it runs on. Verilator's output is compiled through
ccache, one file at a time, with precompiled headers that go through the
cache as well. Verilator's runtime files are compiled without the image's
headers, so every image after the first takes them from the cache. A
planted fault is built in a copy with the same flags, so the cache holds
every object but the few that its line changes (two of 73 files for
``m10`` of ``wb_dispatch``), and its cost is mostly Verilator's own run.
Verilator cannot build the units apart (``--hierarchical``), because the
testbench reaches into seven units by hierarchical reference.

The top-level image is compiled at ``-O1``, because its tests run about
eight times slower at ``-O0``, except for the file that holds the body of
the tests. That file is one coroutine of about 190,000 lines, which gcc
compiles in about a minute at ``-O0`` and in more than four at ``-O1``, and
it waits on clock edges for most of a run. The unit images are compiled at
``-O0``, because their runs last seconds.

Verilator inlines every task call and unrolls the loops inside it. The
top-level image keeps loops of more than 16 passes as loops and the unit
images loops of more than four. Files are split at 100,000 statements and
functions at 20,000. The unit images are verilated without the gate pass
(``-fno-gate``), which took 330 of Verilator's 359 s on ``tb_iq_fp``. The
figures below were measured image by image with ``/usr/bin/time``, each
pair side by side on the shared machine, whose load moved the same build by
up to 15%.

.. list-table:: Build options, CPU time
   :header-rows: 1
   :widths: 46 18 18 18

   * - Image
     - Before
     - After
     - Change
   * - Full top-level image from an empty cache (Verilator and gcc)
     - 1,020 s
     - 399 s
     - loops over 16 passes kept, larger files, precompiled headers
   * - Reduced top-level image from an empty cache
     - 443 s
     - 250 s
     - the same
   * - ``rand_mix`` and ``t1_two`` on the full image, loops over 4 and
       over 16 passes kept
     - 43.2 s and 27.5 s
     - 41.6 s and 25.9 s
     - loops over 16 passes kept
   * - ``rand_mix`` and ``mem_rand`` on the reduced image, every loop
       unrolled and loops over 16 passes kept
     - 10.5 s and 11.0 s
     - 10.0 s and 10.1 s
     - loops over 16 passes kept
   * - Planted fault ``m10``, Verilator and gcc from the filled cache
     - 101 s
     - 61 s
     - larger files, precompiled headers
   * - ``tb_iq_fp``, full build, empty cache
     - 324 s
     - 175 s
     - no gate pass
   * - ``tb_iq_mem``, full build, empty cache
     - 243 s
     - 213 s
     - no gate pass

Every image ran the same checks with the same results and reached the same
coverage points before and after. Planted faults run against the smallest
build and the shortest listed test that kills them (``dv/mutants``), which
cut their measured CPU time from 4,777 s to 2,972 s.

A clean-clone run of ``.ci/run`` of the tree before the load gap of the memory ports, on six cores (``taskset -c
2-7``, beside a run of the same tree on the other two cores) passed in 1,639 s
of wall time and 9,463 s of CPU time. Its jobs took 1,783 s for the five
top-level images (the full one 404 s), 1,352 s for the 22 unit images,
2,322 s for the 30 planted faults, 2,630 s for the 236 top-level runs and
887 s for the 22 unit runs. Lint and elaboration took 110 s and 129 s beside
the queue, the coverage report 6 s and the proofs 70 s. A clean-clone run of
an earlier tree had taken 11,978 s of CPU time on eight cores.
The run of the same tree restricted to two cores (``taskset -c 0,1``)
passed in 4,835 s (80 minutes) of wall time and 9,610 s of CPU time.

Every run of ``dv/tb/tests.txt`` and every unit testbench runs in CI, and no
two of them are the same run of one image.

Not verified
------------

The runs listed in ``dv/tests/known_failures.txt`` are known to fail, and
what they check is not verified. No test rolls back through a retired MMIO
load or holds a released store across a sequence-number wrap. Of the control
state that still has no parity (README, Known issues), only the scheduler
age bits and cleared valid and ready bits are flipped by a test.
Of the synthesized netlists only the reduced build's is simulated, with the checks
under Gate-level check. The formal proofs cover only the units named under
Formal proofs.
