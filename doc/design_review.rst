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
       report sets the entry's non-retryable bit. The memory scheduler
       issues an MMIO load a second time only at its thread's head with
       the window empty, and the LSU performs only that issue.
     - scheduler part: ``tb_iq_mem`` ``mmio`` (no second issue while the
       window is not empty) and the execute-at-head check on every packet
       of its random runs; the events against an issued MMIO load are not
       yet covered, rollback is not built
       report sets the entry's non-retryable bit.
     - ``mem_mmio_once`` (interrupts and mispredicts around MMIO loads,
       performs counted per load), written and failing until the memory
       scheduler is in the build; the rollback part is not yet covered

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
       part of the memory scheduler's D2 write: ``tb_iq_mem`` random runs,
       whose writes take their ready bits and poison from a model ready
       table, with the check that every packet on a source that is not
       available is cancelled; the ready table's own poison is not yet
       covered
       part: ``mem_cancel``, whose cluster model fails any packet issued on
       an unavailable source without a cancel, written and failing until
       load-hit speculation is in the build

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
     - cancel timing on the memory ports: ``tb_iq_mem`` random runs and
       ``poison_stages``, and assertion ``a_cancel_follows``; a branch on
       a cancelled load at the top level is not yet covered
     - ``mem_miss_branch``, written and failing until load-hit speculation
       is in the build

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

Findings of the memory scheduler design
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 27
     - A 1-cycle micro-op that inherited a load's poison bit is selected in
       the cycle of that load's miss report. It is dropped, but its
       wakeup goes out in the same cycle with the killed bit. A holder
       that lets the wakeup win over the kill keeps a ready source with a
       bit that no later broadcast names, and its consumer issues on the
       cancelled result.
     - high
     - A wakeup whose poison meets the same cycle's ``poison_kill`` wakes
       nothing. ``wb_iq_mem`` applies this in its entries and its D2 write.
       The integer and FP queues and the ready table must apply the same
       rule.
     - memory scheduler: code only, its testbench has no poisoned
       wakeup from a non-load producer; not yet covered in the other
       holders
   * - 28
     - A load whose own packet is cancelled would send its speculative
       wakeup in the cancel cycle, the same cycle as the kill of its bit,
       so the wakeup and the kill meet as in row 27.
     - medium
     - ``wb_replay`` does not send the wakeup of a cancelled load and kills
       its bit in the cancel cycle.
     - ``tb_iq_mem`` random runs (load-to-load chains with misses)
   * - 29
     - When speculation comes back on, the hit wakeup of a load issued
       while it was off and the speculative wakeup of a load issued three
       cycles later on the same port fall in one cycle on one wakeup slot.
     - medium
     - A load issued three cycles after a non-speculative load of its port
       is non-speculative too.
     - ``tb_iq_mem`` ``rate_backoff`` and random runs; assertion
       ``a_one_wake``
   * - 30
     - An entry is freed by a payload parity error while the other part
       of its store is in the packet stage. A new micro-op written into
       the entry would be marked issued by the old packet.
     - medium
     - An entry that is selected, in payload or in the packet stage is
       not written.
     - assertion ``a_write_free``; ``tb_iq_mem`` ``parity``
   * - 31
     - With four single-port write banks, a full bank stops writes that
       the raw free count allows, and the group overfills the bank.
     - high
     - The free count given to D0 is the room of the bank fill order,
       not the number of free entries.
     - assertion ``a_write_room``; ``tb_iq_mem`` random runs, which
       write up to the free count every cycle
   * - 32
     - An FP compare or a move from an FP register writes an integer
       register from the FP scheduler, and its wakeup goes out on
       ``W_FP0`` or ``W_FP1``. The integer queues compare only the integer
       slots, so an integer micro-op that reads that register is never
       woken unless the ready table already shows it ready at rename.
     - high
     - Open. The integer queues must also compare ``W_FP0`` and ``W_FP1``.
       The FP scheduler compares all eleven slots for the same reason in
       the other direction (a conversion from an integer register).
     - Not yet. A top-level test with an integer consumer of an FP compare
       two cycles behind it is needed.
   * - 33
     - A load issues before an older store of its thread to the same
       doubleword has both halves done (the loop counter that
       ``rv_muldiv`` keeps at ``0(sp)``). The LSU model reports the
       ordering violation on ``i_lsu_ordv``, but the engine takes no
       ``KR_ORDER`` kill (26 reports and no kill on thread 0 in the full
       build, 21 reports and no kill in the one-thread build), so the
       stale load value retires.
     - high
     - Open. The named load and everything after it must be executed
       again, as ``doc/interface.rst`` requires.
     - ``mem_ordv``, ``rv_muldiv``, ``rv_sort`` (full and one-thread
       builds), listed as known failures

