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

     - rollback through a retired non-retryable CSR access:
       ``err_rollback_nonretry`` (fails until rollback is built); MMIO
       loads not yet covered, the memory scheduler is not built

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

       part: ``tb_rat`` ``poison_d1`` case and random sequences,
       ``tb_iq_int`` ``poison_cancel``, ``poison_backoff`` and
       ``random_traffic`` (D2 writes under hit reports and poison
       broadcasts); the top-level poison path waits for the memory
       scheduler and replay unit

   * - 6
     - A wakeup broadcast while its consumer is written into the scheduler
       in D2 is lost, and the consumer never issues.
     - high
     - D2 applies the cycle's wakeups to the entries it writes.
     - ``b2b_dep`` with 1-cycle, multiply and divide producers and the
       cycle watchdog; ``tb_iq_int``, whose reference checks every D2 write
       against the wakeups of its cycle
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
     - ``tb_freelist`` ``rollback_full`` (the other thread retires during
       the walk); top level not yet covered, rollback control is not built
     - ``err_t3``, which counts the other thread's retires during the walk
       (fails until rollback is built)

   * - 9
     - A machine check during a rollback walk leaves the thread's entries in
       the shared shadow queue, and the healthy thread stops retiring.
     - high
     - On check-stop the thread's unhardened stores are killed, the walk is
       abandoned and its shadow entries become holes.
     - ``tb_freelist`` ``ckstop_walk`` for the shadow queue; stores and
       the top level not yet covered, check-stop control is not built
     - ``err_map_walk`` (fails until rollback and check-stop are built)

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
       store-release check in every top-level test; the error part by
       ``err_window_last`` and ``err_window_late`` (fail until rollback is
       built)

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
     - protocol model ``wb_commit_pipe``; ``tb_freelist``
       ``rollback_extend`` and the random rollback runs
     - protocol model ``wb_commit_pipe``; ``err_older_walk`` (fails until
       rollback is built)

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
     - ``err_ckstop_regs`` (fails until check-stop is built)
   * - 17
     - A bit flip in a register mapping held in the reorder buffer is
       written into the committed map and shadow queue with fresh parity.
     - high
     - Each entry's destination fields carry parity from rename. It is
       checked at the head and in walks, and a bad entry does not retire.
     - detection only; the recovery flush is not built. The reorder-buffer
       sites of ``flip_campaign`` flip entry and parity bits
   * - 18
     - A rollback into the middle of a retire group restores the flags saved
       before the group and loses the flags of the group's surviving older
       micro-ops.
     - medium
     - The window keeps each retired micro-op's own flags, and a rollback
       ORs the flags of the surviving older micro-ops of the group into the
       restored value.
     - protocol model ``wb_commit_pipe``; ``err_fflags_group`` fails until
       the testbench has FP micro-ops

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
     - model case C1; ``err_window_last`` (fails until rollback is built)
   * - 20
     - An older report extends a rollback in the cycle the walk reads its
       last entry, and the thread refetched before the extension was walked.
     - high
     - A walk ends only with no walk-buffer entry left and no extension in
       that cycle, and the refetch waits for the walk end that names the
       current target.
     - model case C4; ``tb_freelist`` ``rollback_extend`` (extension in
       the cycle of the last walk step)
     - model case C4; ``err_extend_end`` (fails until rollback is built)

   * - 21
     - A second report naming an already rolled-back micro-op started a new
       rollback to a micro-op that was no longer retired.
     - medium
     - A report at or after the running rollback's target, or naming a
       micro-op that is not retired, never starts a rollback.
     - model case C5; ``err_same_twice`` (fails until rollback is built)
   * - 22
     - A rollback kill reached the store buffer after the refetched copy of
       a store, with the same sequence number, had been released.
     - high
     - The store buffer applies a kill in the kill cycle, before the thread
       can retire again. Stated in the interface specification.
     - model case C6; ``err_kill_first`` checks the engine side (fails until
       rollback is built); the store-buffer side waits for stores in the
       testbench
   * - 23
     - Holes popped at once let the other thread refill the shadow queue,
       and a second rollback then overflowed the walk buffer.
     - high
     - The shadow queue and the walk buffer share one capacity. Holes leave
       through the pop lanes, at most four a cycle, and the walk reads at
       least as many.
     - model case C7; ``tb_freelist`` ``rollback_full`` and the ownership
       assertion
     - model case C7; ``err_shared_room`` (fails until rollback is built)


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
Findings of the error testbench
-------------------------------

Writing the error tests from the interface specification left these points
open. Each row gives the rule the testbench checks until the specification
states one.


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
     - A walk buffer separate from the shadow queue must take up to 48
       entries of one thread, scattered among the other thread's entries, in
       one cycle, which is a 48-way compaction. Indexing it by shadow row
       instead, with a youngest-first walk, leaves the oldest rows, which
       the tail reaches first, held until the end of the walk, so the other
       thread cannot retire into a full queue for up to 12 cycles.
     - medium
     - The walk buffer is the shadow rows themselves, marked by a held bit,
       and the walk runs oldest first in row order. A walked entry restores
       its previous mapping only if no older entry of the same register was
       restored, which leaves the committed map of a reverse walk at the
       walk end. This departs from the youngest-first order of the rollback
       port description, and only the map during the walk differs.
     - ``tb_freelist`` ``rollback_full``, ``rollback_extend``,
       ``rollback_both_threads``, random rollback runs; ownership assertion

     - A machine-check trap reports a PC, but the interface does not say
       which one, so the trap unit cannot tell where the thread stopped.
     - medium
     - The testbench expects the PC of the thread's oldest unretired
       instruction, which is where its architectural state ends.
     - ``err_window_late``, ``err_retry_mcheck``, ``err_rollback_nonretry``,
       ``err_map_walk``
   * - 28
     - An older report extends a running rollback, but the retire trace
       does not say whether ``o_rt_rollback`` rises again, so a trace
       observer cannot rewind to the older micro-op.
     - medium
     - The testbench expects a second ``o_rt_rollback`` naming the older
       micro-op.
     - ``err_older_walk``, ``err_extend_end``, ``err_shared_room``
   * - 29
     - The register map does not say which errors ``SYND`` logs and which
       ``CNT_CE`` counts, nor the source of a third result failure after an
       escalation.
     - low
     - The testbench expects every deposited error to be logged (the first
       one in ``SYND``), a result error recovered by a retry or a rollback
       to count once in ``CNT_CE``, and a third failure to log
       ``ES_RESULT`` with its thread.
     - ``err_retry_pass``, ``err_retry_mcheck``, ``err_window_last``
   * - 30
     - A second result failure rolls the thread back to its hardening
       point, but the interface does not say which sequence number
       ``o_rt_rollback_seq`` names when that rollback starts.
     - low
     - The testbench requires that no retired, unhardened micro-op older
       than the named one is left.
     - ``err_retry_twice``, ``err_cluster_both``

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
     - A shadow row of the stopped thread that hardens in the entry cycle
       pops and frees its previous mapping in that cycle, as it must. The
       ownership model in ``wb_freelist_domain`` also put that register in
       the stopped set. The model now skips rows that pop in the entry
       cycle. The free list itself was right.
     - ``rb_mcheck_walk``, ``err_window_late``, ``err_ckstop_regs``
   * - 31
     - A machine check named lane 0 of the oldest window group, which is
       already hardened when H lies inside that group.
     - medium
     - ``wb_commit_window`` names the lane after H, and the next group when
       the head group hardens in that cycle.
     - ``err_rollback_nonretry``, ``flip_campaign``
   * - 32
     - The error testbench required a refetch on every retry kill, the PC
       of the oldest unretired instruction in a machine check and a
       rollback one cycle after a late report. The interface specification
       gives two kills for a retry and the window's oldest micro-op for the
       machine-check PC, and the microarchitecture starts a rollback two
       cycles after the report.
     - low
     - The testbench follows the specification. After a rollback to X it
       also takes X - 1 as the retire point, because the numbers between
       the youngest retired micro-op and X can be unused row slots that H
       may pass.
     - ``err_retry_mcheck``, ``err_window_last``, ``err_rand_mix``

   * - 27
     - A micro-op cancelled twice was to ignore speculative wakeups and wait
       for a non-speculative one. A load that hits sends only its
       speculative wakeup, so such a consumer would never wake.
     - high
     - A micro-op cancelled twice takes the speculative wakeup but does not
       request while any of its source poisons is set. The hit reports clear
       the poison, and it issues with no speculation left.
     - ``tb_iq_int`` ``poison_backoff``
   * - 28
     - A scheduler source woken in the cycle in which the wakeup's own
       poison was killed was set ready, so the consumer could issue on a
       cancelled load.
     - high
     - A wakeup whose poison meets the cycle's ``poison_kill`` leaves the
       source not ready, both in the entries and in the D2 write, as the
       ready table already did.
     - ``tb_iq_int`` ``poison_cancel``; ``tb_rat`` ``poison_d1``

   * - 27
     - The starvation count ran only in cycles in which the thread could
       go. A thread held back by a full reorder buffer or full schedulers
       counted only the cycles in which room appeared, and the other thread,
       which held fewer scheduler entries, took that room first. The wait
       had no bound set by ``STARVE``.
     - medium
     - The count runs in every cycle in which the thread has a valid lane
       and room under its own caps. Past the limit the other thread is held
       back from rename, and with it from every shared resource, until the
       starved thread has renamed. Of two threads past the limit the one
       that has waited longer goes first.
     - ``starve_hold``, ``starve_idle``, ``starve_guard``
   * - 28
     - A thread whose correct path arrived in the cycle after its kill could
       lose that cycle to the other thread on the occupancy compare, so T2
       took 3 cycles or more in mixed traffic.
     - medium
     - The thread killed in the previous cycle wins thread select unless the
       other thread is forced by the starvation guard or was killed in the
       same cycle, in which case the occupancy compare decides.
     - T2 cause monitor (enforced in ``rand_mix`` and ``t2_latency``).
       ``rand_mix`` seeds 1 to 3 each keep one miss with a full second
       integer queue that the monitor cannot explain, listed as known
       failures.

