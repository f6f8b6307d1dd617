Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and had only the requirements and the plan. Each row below is a fault that
was shown with a concrete case, the fix taken into the plan, and the test or
run that covers it. A row whose cover does not exist yet says so, and the
README's known-issues list carries it.

Findings against the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - T1 runs on 1-cycle integer micro-ops, but only three ports executed
       ALU micro-ops, so retire could not pass 3.0 a cycle.
     - critical
     - All four integer ports execute ALU micro-ops. ALU/MUL/DIV never takes
       an ALU micro-op into a writeback cycle that a multiply holds.
     - ``t1_two``, ``t1_one`` (full and one-thread builds); ``md_collision``
   * - 2
     - An issued MMIO load is killed by an interrupt, a retry, a rebuild or
       a both-thread rollback before it retires and is executed twice. A
       rollback also missed MMIO loads known only from the LSU report.
     - high
     - Nothing kills a non-retryable micro-op between issue and retire.
       Interrupts, rebuilds and retries wait for its retire. An error on it
       or a both-thread rollback covering it is a machine check. The MMIO
       report sets the entry's non-retryable bit.
     - not yet covered: the memory scheduler and rollback are not built
   * - 3
     - A row killed ahead of a walk is reused by the other thread before the
       walk reads it, so the walk writes the other thread's tags into this
       thread's map and frees its registers.
     - high
     - Rows killed ahead of a reorder-buffer walk stay with their thread
       until the walk has read them.
     - ``br_nockpt``, which walks while the other thread renames;
       ownership assertion in ``wb_freelist``
   * - 4
     - A register freed by a walk stays in an older checkpoint's mask, is
       reallocated, and is freed again when the older branch mispredicts. A
       new checkpoint's mask also took lanes before its branch.
     - high
     - Every register leaving the in-flight state is cleared from the
       thread's in-flight mask and every checkpoint mask in the same cycle.
       A new mask starts with the lanes after its branch.
     - ``br_nested``; ``tb_freelist`` nested-release cases;
       ownership assertion
   * - 5
     - The ready table held no poison. A micro-op in D1 or D2 issued on a
       cancelled load result or missed its only wakeup.
     - high
     - Poison vector beside each ready bit. Wakeups, hit reports and poison
       broadcasts of the D1 and D2 cycles reach the micro-ops in those
       stages.
     - wakeup part: ``b2b_dep`` and ``tb_rat`` D1 bypass case; poison
       part not yet covered, load-hit speculation is not built
   * - 6
     - A wakeup broadcast while its consumer is written into the scheduler
       in D2 is lost, and the consumer never issues.
     - high
     - D2 applies the cycle's wakeups to the entries it writes.
     - ``b2b_dep`` with 1-cycle, multiply and divide producers and the
       cycle watchdog
   * - 7
     - A thread that keeps retiring never empties its window, so a pending
       interrupt is never taken.
     - medium
     - A pending interrupt stops retire at the next instruction boundary.
     - ``irq_loop``
   * - 8
     - During a rollback the oldest suspect entry blocks the shadow-queue
       head until the walk reaches it, so the other thread stops retiring.
     - high
     - The rollback copies the thread's entries at and after X into a walk
       buffer in its first cycle and marks them as holes.
     - not yet covered: rollback is not built
   * - 9
     - A machine check during a rollback walk leaves the thread's entries in
       the shared shadow queue, and the healthy thread stops retiring.
     - high
     - On check-stop the thread's unhardened stores are killed, the walk is
       abandoned and its shadow entries become holes.
     - not yet covered: rollback and check-stop are not built
   * - 10
     - A branch that depends on a speculatively woken load resolves before
       the cancel reaches the cluster, and fetch stays on a wrong path.
     - medium
     - The LSU report arrives no later than the first dependent executes,
       and the cluster drops a cancelled slot's resolution. Stated in the
       interface specification as a port rule.
     - not yet covered: load-hit speculation is not built
   * - 11
     - The reduced layout build kept full scheduler depths and twelve
       checkpoints and came to about 55,000 cells.
     - high
     - The reduced build also shrinks scheduler depths and checkpoints and
       must count under 40,000 cells.
     - ``make synth`` counts the reduced build at 223,696 cells, so the
       limit is missed and listed in the README's known issues
   * - 12
     - After a long wrong path the free-register queue and the thread's
       occupancy count lag the checkpoint copy, so T2 takes 3 cycles.
     - medium
     - The released mask is bypassed into the refill and the killed-entry
       counts are exact in the cycle after the kill.
     - ``t2_latency`` (wrong path that used up registers and reached the cap);
       ``tb_freelist`` refill case
   * - 13
     - The hardening delay was off by one, so the 48-entry queue stalled one
       cycle in 13 at the peak rate, or an error 12 cycles after retire
       found the micro-op hardened.
     - medium
     - A micro-op retired in cycle r hardens at the end of r+12, and any
       error report freezes that cycle's hardening.
     - no-stall part: ``t1_two`` and ``tb_freelist`` full-rate case; the
       store-release check in every top-level test; the error part is not
       yet covered, rollback is not built

Findings of the second review
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - An older error arrives while a rollback walk is half done. The older
       rollback replaced the current one and copied only the entries still
       in the shadow queue, so the unwalked part of the first walk was lost
       and the committed map kept a mapping from the discarded future.
     - high
     - An older rollback of the same thread extends the running walk. The
       unwalked walk-buffer entries are kept, the older shadow entries are
       placed behind them, and the walk finishes in reverse order.
     - protocol model ``wb_commit_pipe``; simulation test not yet written,
       rollback is not built
   * - 15
     - A hardened store waits in the store buffer while the thread's
       sequence numbers wrap, and a later kill or release compare treats it
       as young, so a hardened store is dropped.
     - high
     - The store buffer latches a released bit in the first cycle that H
       covers a store, and a released store ignores every later kill and
       compare. Stated in the interface specification (Store release).
     - not yet covered: the store-buffer model comes with the memory
       scheduler
   * - 16
     - A check-stopped thread keeps every register it had in flight, so the
       healthy thread can find no free register and hangs.
     - high
     - On entry to check-stop the thread's in-flight registers return to the
       free list. Only its committed and shadow registers stay allocated.
     - not yet covered: check-stop is not built
   * - 17
     - A bit flip in a register mapping held in the reorder buffer is
       written into the committed map and shadow queue with fresh parity.
     - high
     - Each entry's destination fields carry parity from rename. It is
       checked at the head and in walks, and a bad entry does not retire.
     - detection only; the recovery flush and the bit-flip test are not
       built yet
   * - 18
     - A rollback into the middle of a retire group restores the flags saved
       before the group and loses the flags of the group's surviving older
       micro-ops.
     - medium
     - The window keeps each retired micro-op's own flags, and a rollback
       ORs the flags of the surviving older micro-ops of the group into the
       restored value.
     - protocol model ``wb_commit_pipe``; simulation test not yet written,
       rollback is not built

Findings of the protocol models
-------------------------------

The rumur models of the retire, hardening and rollback protocol
(``model/README.rst``) found these faults in addition to rows 14 and 18,
which they also reproduce.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - An error on a micro-op retired in cycle r arrives in r+12. The
       rollback takes effect in r+13, but the freeze held H only in r+12, so
       the micro-op hardened and its store could be released first.
     - high
     - Hardening of every thread holds from the report cycle until the
       rollback has trimmed the delay line.
     - model case C1; simulation test not yet written, rollback is not built
   * - 20
     - An older report extends a rollback in the cycle the walk reads its
       last entry, and the thread refetched before the extension was walked.
     - high
     - A walk ends only with no walk-buffer entry left and no extension in
       that cycle, and the refetch waits for the walk end that names the
       current target.
     - model case C4; simulation test not yet written
   * - 21
     - A second report naming an already rolled-back micro-op started a new
       rollback to a micro-op that was no longer retired.
     - medium
     - A report at or after the running rollback's target, or naming a
       micro-op that is not retired, never starts a rollback.
     - model case C5; simulation test not yet written
   * - 22
     - A rollback kill reached the store buffer after the refetched copy of
       a store, with the same sequence number, had been released.
     - high
     - The store buffer applies a kill in the kill cycle, before the thread
       can retire again. Stated in the interface specification.
     - model case C6; simulation test not yet written
   * - 23
     - Holes popped at once let the other thread refill the shadow queue,
       and a second rollback then overflowed the walk buffer.
     - high
     - The shadow queue and the walk buffer share one capacity. Holes leave
       through the pop lanes, at most four a cycle, and the walk reads at
       least as many.
     - model case C7; simulation test not yet written

Findings during integration
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 24
     - The shadow queues popped an entry one cycle after its micro-op
       hardened, so at four retires a cycle they needed 52 entries. Retire
       stalled, rows came out partly filled, registers ran out and T1 fell
       to 3.16.
     - high
     - The pop uses the hardening point as it will be at the end of the
       cycle, so the previous mapping is freed in the hardening cycle and
       the 48 entries suffice.
     - ``t1_two``, ``t1_one``
   * - 25
     - A group renamed in the cycle of a mispredict report reached D2 in the
       kill cycle and was dropped before its row was written. Its map writes
       were already done, so the walk never undid them and its registers
       leaked (ownership assertion, register with no owner).
     - high
     - The D2 row write goes ahead in the kill cycle. Under a kill that
       keeps rows its lanes are marked for the walk, and the walk starts at
       that row.
     - ``br_nockpt`` in the reduced build; ownership assertion
   * - 26
     - The trap value of a decode exception travelled only in the
       immediate and never reached the trap port.
     - medium
     - The row write carries the trap value of the oldest decode exception
       in the row into the reorder buffer's exception register.
     - ``rand_mix`` (reduced build, seed 6)
   * - 27
     - A residue report that arrives in the cycle its micro-op retires marks
       a reorder-buffer entry that is being freed, and the error is lost.
     - high
     - Reports are registered and classified one cycle later against the
       registered retire point, and no thread retires in that cycle, so the
       micro-op is found in the window and rolled back.
     - ``rb_single``, ``rb_older``
   * - 28
     - Holding H for the whole walk delays the release of every older
       micro-op of the thread by the walk's length, and a hold that waits
       for the end of the walk to trim the delay line lets H pass X in the
       cycle of an extension.
     - medium
     - The start cycle of a rollback or of an extension trims the retire
       point and every delay-line stage to X - 1 and holds H in that cycle
       only. H then advances no further than X - 1.
     - ``rb_older``
   * - 29
     - A committed-map parity error persists after its thread check-stops.
       If every error report held hardening on both threads, the other
       thread's shadow entries would never pop and it would stop retiring.
     - high
     - A unit error report holds H only on the threads it names that are
       not in check-stop, and H of a check-stopped thread is not held.
     - ``rb_mcheck_walk``
   * - 30
     - Check-stop entered while the free list walks: a register freed by a
       walk step just before the check-stop is also kept as a stopped
       register, so it has two owners (ownership assertion in the free
       list, seen with the free list's walk buffer).
     - high
     - Open. In the cycle after check-stop the register is both in the
       free vector and in the free list's set of stopped registers.
     - ``rb_mcheck_walk``
