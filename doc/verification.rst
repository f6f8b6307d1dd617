Verification plan
=================

The engine is verified at its ports against a transaction-level reference
model, with unit testbenches for the two units whose state is hardest to
reach from the ports (``wb_rat`` and ``wb_freelist``), rumur models of the
retire, hardening and rollback protocol, and planted faults that measure
whether the tests notice a broken line. The reference model, the neighbor
models and the tests are written from ``doc/interface.rst`` alone. Expected
values come from the models, never from the design.

Top-level testbench
-------------------

The testbench in ``dv/tb`` is module-based SystemVerilog. Its micro-op set
(integer ALU operations, multiply, divide, direct branches and jumps with
the prediction in ``ctrl``, a read-modify-write counter as the
non-retryable CSR access, an excepting CSR access, NOPs and multi-micro-op
instructions) is defined in ``wb_tb_pkg``, together with the result
function that the cluster model and the reference model share. Each neighbor of
the engine has a bus-functional model.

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
       the fixed latencies (ALU 1, multiply 3) and a random divide latency
       with its wakeup report, reports one completion per surviving packet,
       resolves branches on ALU/BR and drops everything a kill covers. At
       every issue it checks that each source value is available in that
       cycle, so a lost or early wakeup is caught at the packet, and that
       ALU/MUL/DIV never writes back twice in one cycle.
   * - Trap unit
     - Raises interrupts, lowers them after the hand-off, and checks every
       trap against the reference model.
   * - Store-release checker
     - Checks that H never moves back, never covers a micro-op earlier than
       twelve cycles after its retire, and does cover it soon after.
   * - APB master
     - Reads and writes the registers, checks reset values, byte strobes and
       PSLVERR on unmapped offsets.

The reference model is a per-thread architectural executor of the micro-op
stream. At each retire-trace lane it checks program order, the PC and the
value read from the cluster's register file through the committed tag. At
each trap it checks kind, cause, PC and trap value. It keeps its state so
that a rollback can rewind it.

Every test runs with assertions on, random initial state (Verilator
``--x-initial unique`` and ``+verilator+rand+reset+2``), random decode
bubbles and a cycle watchdog. A test prints ``PASS`` or ``FAIL`` with its
name and ends with the line ``<name>: N passed, N failed``.

Tests
-----

``dv/tb/tests.txt`` lists every run as file list, test and seed.
``make test`` builds each file list once and runs the list.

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
     - full, one-thread, reduced
     - Reset in mid-traffic and a decode lane taken in the first cycle after
       reset.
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

T2 cause monitor
----------------

Every top-level test measures, for each mispredict report in cycle *t*, the
cycle of the first correct-path lane taken on that thread, and prints the
histogram. A mispredict whose path is not renamed in *t* + 2 gets one cause,
judged in *t* + 2 in this order: the branch had no checkpoint, another kill
or trap on the thread, the other thread's turn (it was killed in *t* + 1
too, or the starvation guard could force it), the front end presented no
lane, or the testbench shows no room for the first lane. In ``rand_mix``
and ``t2_latency`` any other miss fails the test, including a miss lost to
the other thread when neither of those applies. The other tests print the
causes only.

The monitor keeps its own rename model for this. Sequence numbers follow
the interface rule (a row of four per group, a kill trims the counter to
the row after its last kept lane), and every issue packet is matched
against it. A branch holds a checkpoint if fewer than the per-thread number
were live when it was renamed. A checkpoint, lane or register is counted
three cycles beyond the event that frees it, a retired register until
hardening, and a killed lane's row and register for the depth of the
reorder buffer plus eight cycles, so that a walk can reach them. Room is
judged against the caps as written over APB, the rows of the reorder
buffer, one integer queue's depth for all scheduler entries together, and
the integer registers outside the committed maps and the shadow queue,
less eight. Every bound is an upper bound of the design's use, so the
check only errs towards excusing a miss.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Testbench
     - Checks
   * - ``tb_rat``
     - Four-wide rename with every bypass pattern, checkpoint save at each
       branch lane and restore, checkpoint exhaustion with nested restores,
       committed-map copy, walks with two lanes naming one register, the
       D1-cycle wakeup, random sequences against a map model.
   * - ``tb_freelist``
     - Four allocations a cycle in both domains, checkpoint masks with nested
       releases after walk frees, a mask release reaching the refill, the
       shadow queue at four pushes and pops a cycle, in-flight release,
       random traffic with the ownership check.

Cover points
------------

Each of these must be reached by the tests. Coverage collection is not yet
part of ``make test``, so they are checked today by the directed test named
beside each.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Test
   * - Mispredict with a checkpoint on each thread
     - ``br_ckpt``
   * - Mispredict without a checkpoint, walk of several rows
     - ``br_nockpt``
   * - Checkpoint copy that ends a running walk
     - ``br_nested``
   * - Both threads recovering in one cycle
     - ``rand_mix``
   * - Group cut by a second branch, by a non-retryable micro-op, by an
       instruction boundary
     - ``rand_mix``, ``csr_nonretry``
   * - Retire stopped by a pending interrupt
     - ``irq_loop``
   * - Shadow queue full at four retires a cycle with no stall
     - ``t1_two``
   * - Starvation guard forcing a thread
     - ``starve_guard``
   * - Divide port freed by a kill
     - ``br_nockpt``

Not yet verified
----------------

The memory and FP schedulers, load-hit speculation and replay, post-retire
rollback, result-error retry, machine checks and the bit-flip campaign
(T3, T4) are not built, so their tests are not written. Their rules are in
``doc/microarchitecture.rst`` and their cases in ``doc/design_review.rst``.
The RV64IM programs checked against an instruction-set simulator's commit
log, coverage collection, formal proofs and the gate-level check are also
not done yet.
