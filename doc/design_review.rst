Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and had only the requirements and the plan. Later changes to the
architecture were reviewed the same way. Each row is a fault shown with a
concrete case, its severity, the fix or the reason for none, and the test or
run that covers it. Test names refer to ``dv/tb/tests.txt`` or to the unit
testbenches in ``dv/unit``. A test marked ** is listed in
``dv/tests/known_failures.txt`` with its reason, so the row is not covered
by a passing run.

Plan review
-----------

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
     - ``t1_two``, ``t1_one`` (full and one-thread builds), ``md_collision``
   * - 2
     - An issued MMIO load is killed by an interrupt, a retry, a rebuild or
       a both-thread rollback before it retires and is executed twice. A
       rollback also missed MMIO loads known only from the LSU report.
     - high
     - Nothing kills a non-retryable micro-op between issue and retire.
       Interrupts, rebuilds and retries wait for its retire. An error on it,
       or a both-thread rollback covering it, is a machine check. The MMIO
       report sets the entry's non-retryable bit. The memory scheduler
       issues an MMIO load a second time only at its thread's head with the
       window empty, and the LSU performs only that issue.
     - ``tb_iq_mem`` ``mmio`` and the execute-at-head check of its random
       runs; ``mem_mmio_once``, ``mem_mmio_head`` and, for a retired
       non-retryable CSR access, ``err_rollback_nonretry`` (all known
       failures). No test rolls back through a retired MMIO load.
   * - 3
     - A row killed ahead of a walk is reused by the other thread before the
       walk reads it, so the walk writes the other thread's tags into this
       thread's map and frees its registers.
     - high
     - Rows killed ahead of a reorder-buffer walk stay with their thread
       until the walk has read them.
     - ``br_nockpt``, which walks while the other thread renames; ownership
       assertion in ``wb_freelist``; ``mem_ordv``
   * - 4
     - A register freed by a walk stays in an older checkpoint's mask, is
       reallocated, and is freed again when the older branch mispredicts. A
       new checkpoint's mask also took lanes before its branch.
     - high
     - Every register leaving the in-flight state is cleared from the
       thread's in-flight mask and every checkpoint mask in the same cycle.
       A new mask starts with the lanes after its branch.
     - ``br_nested``; ``tb_freelist`` nested-release cases; ownership
       assertion
   * - 5
     - The ready table held no poison. A micro-op in D1 or D2 issued on a
       cancelled load result or missed its only wakeup.
     - high
     - The ready table holds each poisoned wakeup, with its poison, until
       the poison is reported, and a D1 read takes the poison of a held
       wakeup of its tag. Wakeups, hit reports and poison broadcasts of the
       D1 and D2 cycles reach the micro-ops in those stages.
     - ``b2b_dep``; ``tb_rat`` ``poison_d1``, ``load_report`` and random
       sequences;
       ``tb_iq_int`` ``poison_cancel`` and ``random_traffic``; ``tb_iq_mem``
       random runs; ``mem_cancel`` (``mem_cancel`` is a known failure)
   * - 6
     - A wakeup broadcast while its consumer is written into the scheduler
       in D2 is lost, and the consumer never issues.
     - high
     - D2 applies the cycle's wakeups to the entries it writes.
     - ``b2b_dep`` with 1-cycle, multiply and divide producers and the
       cycle watchdog; ``tb_iq_int``, which checks every D2 write against
       the wakeups of its cycle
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
     - The rollback marks the thread's entries at and after X as held
       walk-buffer entries and holes in its first cycle (see row 27).
     - ``tb_freelist`` ``rollback_full``; ``err_t3`` (T3 of 16 cycles in the full build)
   * - 9
     - A machine check during a rollback walk leaves the thread's entries in
       the shared shadow queue, and the healthy thread stops retiring.
     - high
     - On check-stop the thread's unhardened stores are killed, the walk is
       abandoned and its shadow entries become holes.
     - ``tb_freelist`` ``ckstop_walk``; ``err_map_walk`` (known failure)
   * - 10
     - A branch that depends on a speculatively woken load resolves before
       the cancel reaches the cluster, and fetch stays on a wrong path.
     - medium
     - The LSU report arrives no later than the first dependent executes,
       and the cluster drops a cancelled slot's resolution. This is a port
       rule of the interface specification.
     - ``tb_iq_mem`` ``poison_stages`` and random runs, assertion
       ``a_cancel_follows``; ``mem_miss_branch`` (known failure)
   * - 11
     - The reduced layout build kept full scheduler depths and twelve
       checkpoints and came to about 55,000 cells.
     - high
     - The reduced build also shrinks scheduler depths and checkpoints and
       must count under 40,000 cells.
     - ``make synth`` counted the reduced build at 267,855 cells, so the
       limit is missed. The README lists it as a known issue.
   * - 12
     - After a long wrong path the free-register queue and the thread's
       occupancy count lag the checkpoint copy, so T2 takes 3 cycles.
     - medium
     - The released mask is bypassed into the refill, and the killed-entry
       counts are exact in the cycle after the kill.
     - ``t2_latency`` (a wrong path that used up registers and reached the
       cap); ``tb_freelist`` refill case
   * - 13
     - The hardening delay was off by one, so the 48-entry queue stalled one
       cycle in 13 at the peak rate, or an error 12 cycles after retire
       found the micro-op hardened.
     - medium
     - A micro-op retired in cycle *r* hardens at the end of *r* + 12, and
       an error report holds that cycle's hardening (see row 19).
     - ``t1_two`` and the ``tb_freelist`` full-rate case for the stall; the
       store-release checker of every top-level test; ``err_window_last``
       and ``err_window_late``

Second review
-------------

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
       rollback replaced the current one and took only the entries still in
       the shadow queue, so the unwalked part of the first walk was lost and
       the committed map kept a mapping from the discarded future.
     - high
     - An older rollback of the same thread extends the running walk. The
       entries not yet walked are kept and the older entries join them.
     - protocol model ``wb_commit_pipe``; ``tb_freelist``
       ``rollback_extend`` and random rollback runs; ``err_older_walk``
   * - 15
     - A hardened store waits in the store buffer while the thread's
       sequence numbers wrap, and a later kill or release compare treats it
       as young, so a hardened store is dropped.
     - high
     - The store buffer latches a released bit in the first cycle that H
       covers a store, and a released store ignores every later kill and
       compare. This is a port rule of the interface specification.
     - The store-buffer model of the memory tests applies the rule
       (``mem_rand``, ``mem_store_rollback``, known failures). No directed
       test holds a released store across a wrap.
   * - 16
     - A check-stopped thread keeps every register it had in flight, so the
       healthy thread can find no free register and hangs.
     - high
     - On entry to check-stop the thread's in-flight registers return to the
       free list. Only its committed and shadow registers stay allocated.
     - ``err_ckstop_regs``
   * - 17
     - A bit flip in a register mapping held in the reorder buffer is
       written into the committed map and shadow queue with fresh parity.
     - high
     - Each entry's destination fields carry parity from rename. It is
       checked at the head and in walks, and a bad entry does not retire.
       The thread is flushed at its head and rebuilt.
     - reorder-buffer sites of ``flip_campaign`` (known failure)
   * - 18
     - A rollback into the middle of a retire group restores the flags saved
       before the group and loses the flags of the group's surviving older
       micro-ops.
     - medium
     - The window keeps each retired micro-op's own flags, and a rollback
       ORs the flags of the surviving older micro-ops of the group into the
       restored value.
     - protocol model ``wb_commit_pipe``; ``err_fflags_group``

Findings during design and integration
--------------------------------------

Rows 19 to 23 were found by the rumur models of the retire, hardening and
rollback protocol (``model/README.rst``), which also reproduce rows 14 and
18. Rows 41 to 44 were found when the error tests were written from the
interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - An error on a micro-op retired in cycle *r* arrives in *r* + 12. The
       rollback takes effect later, but the hold kept H only in *r* + 12, so
       the micro-op hardened and its store could be released first.
     - high
     - Hardening holds from the report cycle until the rollback start has
       trimmed the delay line (see row 29).
     - model case C1; ``err_window_last``
   * - 20
     - An older report extends a rollback in the cycle the walk reads its
       last entry, and the thread refetched before the extension was walked.
     - high
     - A walk ends only with no walk-buffer entry left and no extension in
       that cycle, and the refetch waits for that end.
     - model case C4; ``tb_freelist`` ``rollback_extend`` (extension in the
       cycle of the last walk step); ``err_extend_end``
   * - 21
     - A second report naming an already rolled-back micro-op started a new
       rollback to a micro-op that was no longer retired.
     - medium
     - A report at or after the running rollback's target, or naming a
       micro-op that is not retired, never starts a rollback.
     - model case C5; ``err_same_twice``
   * - 22
     - A rollback kill reached the store buffer after the refetched copy of
       a store, with the same sequence number, had been released.
     - high
     - The store buffer applies a kill in the kill cycle, before the thread
       can retire again. This is a port rule of the interface
       specification.
     - model case C6; ``err_kill_first`` for the engine side,
       ``mem_store_rollback`` for the store buffer (``mem_store_rollback`` is a known failure)
   * - 23
     - Holes popped at once let the other thread refill the shadow queue,
       and a second rollback then overflowed the walk buffer.
     - high
     - The shadow queue and the walk buffer share one capacity. Holes leave
       through the pop lanes, at most four a cycle, and the walk reads at
       least as many.
     - model case C7; ``tb_freelist`` ``rollback_full`` and the ownership
       assertion; ``err_shared_room``
   * - 24
     - The shadow queues popped an entry one cycle after its micro-op
       hardened, so at four retires a cycle they needed 52 entries. Retire
       stalled, rows came out partly filled, registers ran out and T1 fell
       to 3.16.
     - high
     - The pop uses the hardening point as it will be at the end of the
       cycle, so the previous mapping is freed in the hardening cycle and
       48 entries suffice.
     - ``t1_two``, ``t1_one``
   * - 25
     - A group renamed in the cycle of a mispredict report reached D2 in the
       kill cycle and was dropped before its row was written. Its map
       writes were already done, so the walk never undid them and its
       registers leaked.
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
     - A walk buffer separate from the shadow queue must take up to 48
       entries of one thread, scattered among the other thread's entries,
       in one cycle, which is a 48-way compaction. Indexing it by shadow
       row with a youngest-first walk keeps the oldest rows, which the tail
       reaches first, until the end of the walk, so the other thread cannot
       retire into a full queue for up to 12 cycles.
     - medium
     - The walk buffer is the shadow rows themselves, marked by a held bit,
       and the walk runs oldest first in row order. A walked entry restores
       its previous mapping only if no older entry of the same register was
       restored, which leaves the committed map of a reverse walk at the
       walk end. Only the map during the walk differs from the reverse
       walk of the plan.
     - ``tb_freelist`` ``rollback_full``, ``rollback_extend``,
       ``rollback_both_threads`` and random rollback runs; ownership
       assertion
   * - 28
     - A residue report that arrives in the cycle its micro-op retires marks
       a reorder-buffer entry that is being freed, and the error is lost.
     - high
     - Reports are registered and classified one cycle later against the
       registered retire point, and no thread retires in that cycle, so the
       micro-op is found in the window and rolled back.
     - ``err_rand_mix`` with random late reports (seed 2 is a known failure). No
       directed test places a report in the retire cycle.
   * - 29
     - Holding H for the whole walk delays the release of every older
       micro-op of the thread by the walk's length, and a hold that waits
       for the end of the walk to trim the delay line lets H pass X in the
       cycle of an extension.
     - medium
     - The start cycle of a rollback or of an extension trims the retire
       point and every delay-line stage to X - 1 and holds H in that cycle
       only. H then advances no further than X - 1.
     - ``err_older_walk``, ``err_extend_end``
   * - 30
     - A committed-map parity error persists after its thread check-stops.
       If every error report held hardening on both threads, the other
       thread's shadow entries would never pop and it would stop retiring.
     - high
     - A unit error report holds H only on the threads it names that are
       not in check-stop, and H of a check-stopped thread is not held.
     - ``err_map_walk`` (known failure)
   * - 31
     - Check-stop is entered while the free list walks. A register freed by
       a walk step just before the check-stop is also kept as a stopped
       register, so it has two owners. The ownership assertion of the free
       list fired in a rollback test with a committed-map flip during the
       walk.
     - high
     - A shadow row of the stopped thread that hardens in the entry cycle
       pops and frees its previous mapping in that cycle, as it must. The
       ownership model in ``wb_freelist_domain`` also put that register in
       the stopped set. The model now skips rows that pop in the entry
       cycle, and the free list itself was right. The assertion still
       counts a flipped committed-map entry as an owner of the register it
       now names (``err_map_walk``, known failure).
     - ``err_window_late``, ``err_ckstop_regs``
   * - 32
     - A 1-cycle micro-op that inherited a load's poison is selected in the
       cycle of that load's miss report. It is dropped, but its wakeup goes
       out in the same cycle with the killed bit. A holder that lets the
       wakeup win over the kill keeps a ready source with a bit that no
       later broadcast names, and its consumer issues on the cancelled
       result.
     - high
     - A wakeup whose poison meets the same cycle's ``poison_kill`` wakes
       nothing. The ready table, the integer, memory and FP queues apply
       this in their entries and in the D2 write.
     - ``tb_rat`` ``poison_d1``; ``tb_iq_int`` ``poison_cancel``;
       ``tb_iq_fp`` ``poison_cancel``
   * - 33
     - A load whose own packet is cancelled would send its speculative
       wakeup in the cancel cycle, the same cycle as the kill of its bit,
       so the wakeup and the kill meet as in row 32.
     - medium
     - ``wb_replay`` does not send the wakeup of a cancelled load and kills
       its bit in the cancel cycle.
     - ``tb_iq_mem`` random runs (load-to-load chains with misses)
   * - 34
     - When speculation comes back on, the hit wakeup of a load issued
       while it was off and the speculative wakeup of a load issued three
       cycles later on the same port fall in one cycle on one wakeup slot.
     - medium
     - A port selects no load in the cycle after a load that it issued in
       one of the last three cycles of the off time (``load_gap``).
     - ``tb_iq_mem`` ``rate_backoff``, ``spec_back`` and random runs;
       assertions ``a_one_wake`` and ``a_gap_kept``
   * - 35
     - An entry is freed by a payload parity error while the other part of
       its store is in the packet stage. A new micro-op written into the
       entry would be marked issued by the old packet.
     - medium
     - An entry that is selected, in its payload stage or in its packet
       stage is not written.
     - assertion ``a_write_free``; ``tb_iq_mem`` ``parity``
   * - 36
     - With four single-port write banks, a full bank stops writes that the
       raw free count allows, and the group overfills the bank.
     - high
     - The free count given to D0 is the room of the bank fill order, not
       the number of free entries. This applies to the integer, memory and
       FP queues.
     - assertion ``a_write_room`` of ``wb_iq_bank_write``;
       ``tb_iq_mem`` random runs, which write up to the free count every
       cycle; the full-queue case of ``tb_iq_fp``
   * - 37
     - An FP compare, move or conversion returns an integer result on
       ``W_FP0`` or ``W_FP1``. The integer queues and the address sources of
       the memory scheduler did not compare those slots, so a consumer that
       was written after the ready-table read never woke and its thread
       hung.
     - high
     - Integer sources compare every slot of ``WAKE_INT_EN``, which is
       every slot but ``W_FDIV``.
     - ``fp_cross_wake``, ``fp_mixed_groups``, ``fp_mispredict``
   * - 38
     - A micro-op cancelled twice was to ignore speculative wakeups and wait
       for a non-speculative one. A load that hits sends only its
       speculative wakeup, so such a consumer would never wake.
     - high
     - A micro-op cancelled twice takes the speculative wakeup but does not
       request while any of its source poisons is set. The hit report
       clears the poison, and it issues with no speculation left.
     - ``tb_iq_int`` ``poison_backoff``; the backoff cases of ``tb_iq_mem``
       and ``tb_iq_fp``
   * - 39
     - The starvation count ran only in cycles in which the thread could
       go. A thread held back by a full reorder buffer or full schedulers
       counted only the cycles in which room appeared, and the other thread
       took that room first, so the wait had no bound set by ``STARVE``.
     - medium
     - The count runs in every cycle in which the thread has a valid lane
       and room under its own caps. Past the limit the other thread is held
       out of rename until the starved thread has renamed. Of two threads
       past the limit the one with the higher count goes first.
     - ``starve_guard``, ``starve_hold``, ``starve_idle``, ``starve_tie``
   * - 40
     - A thread whose correct path arrived in the cycle after its kill could
       lose that cycle to the other thread on the occupancy compare, so T2
       took 3 cycles or more in mixed traffic.
     - medium
     - The thread killed in the previous cycle wins thread select unless the
       other thread is forced by the starvation guard or was killed in the
       same cycle, in which case the occupancy compare decides.
     - T2 cause monitor of ``t2_latency``, ``rand_mix`` and ``t2_mix``
       (row 50 for the misses left in ``t2_mix``).
   * - 41
     - A machine-check trap reports a PC, but the interface did not say
       which one, so the trap unit cannot tell where the thread stopped.
     - medium
     - The interface specification names the oldest unhardened micro-op in
       the window, or the last retired one when the window is empty, which
       is what ``wb_commit`` sends (row 48). The error tests follow it
       (row 49).
     - ``err_window_late``, ``err_retry_mcheck``,
       ``err_rollback_nonretry``, ``err_map_walk``
   * - 42
     - An older report extends a running rollback, but the retire trace did
       not say whether ``o_rt_rollback`` rises again, so a trace observer
       cannot rewind to the older micro-op.
     - medium
     - ``o_rt_rollback`` rises again and names the older micro-op.
     - ``err_older_walk``, ``err_extend_end``, ``err_shared_room`` (known
       failures)
   * - 43
     - The register map did not say which errors ``SYND`` logs and which
       ``CNT_CE`` counts, nor the source of a third result failure after an
       escalation.
     - low
     - ``SYND`` logs the first report of every unit, and ``CNT_CE`` counts
       every report, as the register map states. A third failure logs
       ``ES_RESULT`` with its thread.
     - ``err_retry_pass``, ``err_retry_mcheck``, ``err_window_last`` (known
       failures)
   * - 44
     - A second result failure rolls the thread back to its hardening
       point, but the interface did not say which micro-op
       ``o_rt_rollback_seq`` names when that rollback starts.
     - low
     - It names the micro-op after the hardening point, so no retired,
       unhardened micro-op is left.
     - ``err_retry_twice``, ``err_cluster_both`` (``err_retry_twice`` is a known failure)
   * - 45
     - The interface did not give the cycle in which a rollback starts after
       its report. ``err_window_last`` expects ``o_rt_rollback`` in the
       cycle after the report, and the engine, which registers the report
       and classifies it a cycle later (row 28), raises it two cycles after
       the report.
     - low
     - The interface specification gives two cycles, as built, and the
       test expects two (row 49).
     - ``err_window_last``
   * - 46
     - A load issues before an older store of its thread to the same
       doubleword has both halves done (the loop counter that
       ``rv_muldiv`` keeps at ``0(sp)``). The LSU model reports the
       ordering violation on ``i_lsu_ordv``, but the engine took no
       ``KR_ORDER`` kill, so the stale load value retired.
     - high
     - ``wb_recover`` handles the report as a reorder-buffer walk event of
       its thread. It kills from the first micro-op of the load's
       instruction and refetches at that instruction's PC, which a second
       copy of the PC array gives because the retire port of the first is
       busy in every cycle.
     - ``mem_ordv`` (673 ordering-violation kills in the full build and
       636 in the reduced build, with no mismatch); the ``rv_*`` runs
   * - 47
     - An integer queue entry with an unused source still compared that
       field with the wakeup bus. A poisoned wakeup matching the stale tag
       and killed in its cycle cleared the ready bit, and the entry never
       issued. A matching clean wakeup could also leave a stale poison bit.
     - medium
     - A source whose ``src_valid`` is 0 stays ready with no poison.
     - top-level ``mem_*`` and ``fp_*`` runs; no directed unit case
   * - 48
     - A machine check named lane 0 of the oldest window group, which is
       already hardened when H lies inside that group.
     - medium
     - ``wb_commit_window`` names the lane after H, and the next group when
       the head group hardens in that cycle.
     - ``err_rollback_nonretry`` (known failure for its syndrome),
       ``flip_campaign``
   * - 49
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
   * - 50
     - A 1-cycle pipe can report its packet in the cycle in which the engine
       cancels it, because the cancel leaves only then. The cluster model
       did so, and the reorder buffer marked the cancelled copy done. It
       retired ahead of its reissue with a value computed from a cancelled
       load (``rv_branchy``, ``fp_rand`` seed 2), or the reissue's branch
       resolution killed micro-ops that had already retired, so retire left
       program order, H passed R and a store was released before it retired
       (``rv_calls``, ``rv_sort``, ``mem_rand`` seed 2, ``fp_rand`` seed 1).
     - critical
     - ``wb_top`` keeps each port's last packet and drops a completion or
       branch resolution that names the packet cancelled in the same cycle.
       The interface specification allows the report. The cluster model
       withdraws half of such reports and sends the other half, so the
       engine's drop is exercised, and the testbench expects no kill for a
       dropped resolution.
     - ``rv_calls``, ``rv_sort``, ``rv_branchy``, ``mem_rand``,
       ``mem_miss_branch``, ``mem_mmio_head``, ``mem_mmio_once``,
       ``fp_rand``
   * - 51
     - A cancel of one half of a store also dropped the pending completion
       of the other half in the cluster model, although that half was not
       cancelled and never issues again. The store never completed and its
       thread stopped retiring.
     - medium
     - The cluster model drops only the completion of the cancelled
       packet's own part.
     - ``mem_cancel``, ``fp_rand``
   * - 52
     - The interface specification named the outputs that are low in
       reset, but not what reset does to each register and input, whether
       one edge is enough, or what happens to an APB transfer that meets
       it.
     - low
     - The clock and reset section gives a table per port group and per
       register, one edge as the only length needed, and the APB master as
       reset by ``i_rst_n``, so a transfer that meets the reset is dropped.
     - the ``reset_*`` tests
   * - 53
     - ``o_iss_cancel`` was high in the first cycle with ``i_rst_n`` low
       when a packet had been cancelled just before the reset, against the
       rule that every valid output is low while ``i_rst_n`` is low.
     - low
     - The integer and FP queues gate their cancel register with
       ``i_rst_n``, as the memory queue already did.
     - ``reset_storm``, ``reset_one_edge``
   * - 54
     - After a reset of one edge in mid-traffic, the assertions
       ``a_harden_forward`` of ``wb_commit`` and ``a_alloc_written`` of
       ``wb_rob`` fired in the first cycle with ``i_rst_n`` high, because
       they compared with the sampled values of the reset cycle.
     - low
     - Both assertions skip the cycle after a reset edge. The design was
       right.
     - ``reset_one_edge``
   * - 55
     - The integer queues wrote the *n*-th lane to bank (pointer + *n*) mod
       4 and reported the room of that order, which is zero whenever the
       bank at the pointer is full. After a mispredict the first
       correct-path micro-op then waited although its queue had free
       entries, and T2 took 3 cycles or more in mixed traffic.
     - medium
     - Lanes go to the banks with the most free entries, and the queue
       reports its free entries beside the room of the fill order (the sum
       over banks of min(free, *m* + 1)). One lane for a queue needs only a
       free entry, more lanes need the room. The rule is stated in the
       interface specification, and the T2 cause monitor judges the room of
       the whole first instruction.
     - ``t2_mix``, ``tb_iq_int`` (free entries checked each cycle),
       assertions ``a_write_room`` and ``a_queue_room``
   * - 56
     - The ownership assertion of the free list counted a committed-map
       entry struck by a bit flip as the owner of the register it then
       named, and fired from the cycle after the flip, before the machine
       check could be taken.
     - low
     - An entry whose parity is bad names no owner. While such entries
       exist, as many registers as there are bad entries may be without an
       owner, and every other register must still have exactly one.
     - ``err_map_walk``
   * - 57
     - A result error on a micro-op not yet retired was neither logged in
       ``SYND`` nor counted in ``CNT_CE``, against the register map.
     - medium
     - The error classifier logs every result report it accepts, and the
       test expects one count per deposited error.
     - ``err_retry_pass``, ``err_retry_twice``
   * - 58
     - A late report that started a rollback onto a retired non-retryable
       micro-op was logged first, so ``SYND`` did not name the cause of the
       check-stop (``ES_ROLLBACK_NR``).
     - medium
     - ``SYND`` has a kind bit. A machine-check report replaces a logged
       corrected error and sets overflow. The outcome logs of ``wb_commit``
       and ``wb_recover`` are not counted again in ``CNT_CE``.
     - ``err_rollback_nonretry``, ``unit_ras``
   * - 59
     - A result error at the head refetched the failing instruction with its
       younger micro-ops, so it was not reissued alone as the requirements
       state.
     - medium
     - Single-step mode. After the retry refetch, rename offers only the
       thread's first instruction and then blocks the thread until that
       instruction retires or a kill comes.
     - ``err_retry_alone``, and the single-step monitor in every error
       test with a retry
   * - 60
     - ``err_ckpt_flush`` armed a new error every 500 cycles. When the
       divider held a retried divide back for longer, the new error hit the
       retry, and a third failure ended in a machine check that the
       specification requires but the test did not expect.
     - low
     - The test arms the next error only after the failed divide has
       retired.
     - ``err_ckpt_flush``
   * - 61
     - A late report may name any micro-op of a retired instruction. The
       rollback killed and walked from that micro-op, but the refetch starts
       at the instruction's PC, so the instruction's older micro-ops ran
       twice on their own committed results (``err_rand_mix`` seed 1).
     - high
     - The window names the first micro-op of the instruction at the cut,
       which lies in the same retire group, and ``wb_recover`` extends the
       rollback to it in the cycle after the start, holding H in that cycle
       too because the start trimmed the delay line to X - 1.
     - ``err_rand_mix``
   * - 62
     - The FP scheduler compared every source of its 32 entries with all
       eleven wakeup slots and took poison from each (108,427 generic cells
       by ``syn/unit.sh``). One decoded tag vector per wakeup slot, shared by
       all entries, was proposed in its place, but each source would then
       need a 512-to-1 multiplexer per vector (511 cells) where a 9-bit
       compare takes about 18, and would still need the matching slot for
       its poison.
     - low
     - The shared decode is not built. Only source 0 of an FP-port
       micro-op can name an integer register, which the interface states,
       so sources 1 and 2 compare only the FP slots, and poison is taken
       only from the slots that carry it (87,957 cells).
     - assertion ``a_int_source_first``, ``tb_iq_fp``, the ``fp_*`` runs
   * - 63
     - In a replay storm the loads still in flight after a backoff started
       went on counting replays. When that count reached ``REPLAY[7:0]``,
       the trip was held until speculation came back, so speculation was on
       for one cycle and then off for a second backoff
       (``mem_replay_storm`` seed 1, backoff 4, on only in cycle 86).
     - low
     - A count that reaches the limit while speculation is off starts the
       off time again and restarts the count. The test also records a
       dependent cancelled on its load's report as a speculative first use,
       because a short on-time in which every speculative load misses had
       no hit to show it.
     - ``mem_replay_storm``
   * - 64
     - A mispredict whose checkpoint had a parity error found it only when
       the map was written, two cycles after the report. By then the kill
       had returned the killed rows, so a walk had nothing to read, and the
       thread was rebuilt from the committed map with a head flush instead
       of the walk that the specification asks for.
     - medium
     - The checkpoint is read in the report cycle and checked in the kill
       cycle, before the maps are written. The kill of every checkpoint copy
       keeps its rows. A good checkpoint drops them in the next cycle, and
       the row counts that rename sees in that cycle already exclude them,
       so T2 holds. A bad one is logged (``ES_CKPT``, corrected) and the
       rows are walked. The kill cycle has released the checkpoint's
       registers, so the walk restores the maps and frees only the lanes
       older than that kill.
     - ``err_ckpt_walk``, ``err_ckpt_walk_flush``, ``t2_latency``,
       ``t2_mix``, assertion ``a_drop_rows_freed``
   * - 65
     - A speculative-map error on a thread with nothing in flight, such as
       one whose program has ended, requested a flush at a head that never
       came. The report stayed on and held the thread's hardening point, so
       its shadow entries never popped, and the other thread could stop
       retiring when the shared shadow queue had no room. This was found by
       reading the rebuild path after two such flips of the T4 campaign
       stopped all retire for 3,000 cycles on an earlier tree. Those two
       flips (seed 7 flip 195, seed 10 flip 23) do not recur on this tree,
       with or without the fix.
     - high
     - Rename of such a thread is held for two cycles, and if it still has
       no reorder-buffer row, the committed map is copied into its
       speculative map without a kill. The thread's next head micro-op is
       still flushed with reason rebuild.
     - ``err_map_idle``, ``flip_campaign``
   * - 66
     - A branch resolution for a branch that had retired, which the
       interface forbids, was taken as a mispredict and killed micro-ops
       that had already retired.
     - medium
     - A resolution is taken only with its completion on ALU/BR, which the
       reorder buffer takes only for a live entry. This also drops the
       resolution of a packet cancelled in its own cycle, so that compare
       is made once.
     - ``br_retired``, assertions ``a_br_with_cmpl`` and
       ``a_mispredict_unretired``
   * - 67
     - The retire lane limit took the shadow room after the hardening hold
       had selected it, and the hold waited for the kill compare at the
       reorder-buffer head and for the parity report of every shadow row,
       picked in a chain of 48. The path from the kill bundle through the
       head, the hold, the room and the retire select into the packed
       shadow push and its parity missed the 2,600 ps clock by 755 ps in
       the reduced build (``make synth``).
     - high
     - A thread retires nothing in a cycle with its own kill, and the
       retire select reads the head lanes without the kill compare. The
       lane limit is the room with no point held, taken from registers
       that compare the rows at the head with the next value of H one
       cycle early. A hold only decides whether retire goes ahead, from a
       held room formed for every case in advance, under a hold that counts
       any result error at the head instead of the escalation. The shadow
       parity report is picked in a tree, the push is packed and its parity
       formed before the retire mask arrives, and every late count only
       selects among outcomes formed ahead of it.
     - ``make synth`` (no retire-path endpoint below 0 ps); ``t1_two``,
       ``t1_one``; ``tb_freelist`` (room and held-room checks every cycle);
       assertions ``a_room_early_bound``, ``a_push_first_cand``,
       ``a_retire_not_killed`` and ``a_room_hold_covers``
   * - 68
     - The group check of ``wb_dispatch`` (``a_group_nonretry_alone``) fired
       in images built with coverage counters and not in plain images
       (``reset_apb`` seed 3 and ``rand_mix`` seed 6 on the reduced build).
       The block that forms ``taken_nonretry_alone`` reads ``taken[1]`` in
       its lane 0 step, before the lane 1 step assigns it, so a lone
       non-retryable micro-op in lane 0 that follows a group of two or more
       lanes is judged with the last group's lane 1. The plain image
       rewrites the block as dataflow and reads the new value, while the
       coverage counters keep the block procedural. The rename logic
       itself never takes a second lane behind a non-retryable micro-op.
     - low
     - The check reads ``pick_valid && d1_lane_nxt[1].valid`` in place of
       ``taken[1]``, so it no longer depends on the last evaluation.
     - ``reset_apb`` seed 3 and ``rand_mix`` seed 6, reduced build, with
       ``COVERAGE=1``
   * - 69
     - Started from X in Icarus, the reduced build's netlist drives
       ``o_rt_rollback[0]`` unknown in the cycle before the first reset
       edge, because the output comes straight from ``rb_start_r`` of
       ``wb_recover``. The reset section of the interface specification
       lists ``o_rt_rollback`` as low in every cycle with ``i_rst_n`` low,
       while it lets ``o_rt_harden`` and ``o_rt_ckstop`` take their values
       at the first edge. ``o_kill[0].refetch`` and ``o_rt_ckstop[0]`` are
       also unknown then, which the specification allows.
     - low
     - ``o_rt_rollback`` is gated with ``i_rst_n`` in ``wb_top``. From the
       first cycle after the reset edge every control output is known.
     - ``make gate`` (start from X), which prints the unknown outputs before
       the edge without failing. It was run on the netlist before the gate
       and not again after it
   * - 70
     - The memory queue wrote through a rotating bank pointer and the FP
       queue through its own copy of the ranked banks, and neither reported
       its free entries. Dispatch therefore held back even a single memory
       or FP micro-op while the free entries of its queue sat unevenly in
       the banks.
     - medium
     - Both queues steer, pick and count through ``wb_iq_bank_write`` and
       report ``o_free_entries`` beside the room, so one lane needs only a
       free entry, as in the integer queues. The memory queue counts an
       entry as taken while its micro-op is still in the payload or packet
       stage. The FP queue leaves the frees of the current cycle out of its
       counts, as before. Wakeups are matched in ``wb_iq_wake``, so the
       memory queue now takes poison only from the slots of
       ``WAKE_POISON_EN``, the only slots that carry any.
     - ``tb_iq_mem`` and ``tb_iq_fp`` random runs, which size their groups
       from counts two cycles old as dispatch does; assertions ``a_write_room``,
       ``a_bank_room`` and ``a_queue_room``; ``mem_rand``, ``fp_rand``,
       ``cap_stress``
   * - 71
     - The entry parity of the reorder buffer covered only the mapping
       fields. A flip of ``exc`` in a live entry (entry 131 bit 31 in the
       T4 campaign) made thread 1 take an exception with cause 0 and
       logged nothing, and a flip of ``inst_end``, ``nonretry`` or
       ``cause`` could split an instruction at retire, drop the wait for an
       empty window or change a trap cause. A flipped ``inst_end`` in a
       retired lane could also move an ordering-violation refetch into
       retired code.
     - high
     - A second parity bit covers ``inst_end``, ``nonretry``, ``exc`` and
       ``cause`` and is checked at the head with the same reaction as the
       mapping parity. A copy of ``nonretry`` gives the bit when the
       control parity fails, so a non-retryable entry is still
       machine-checked. The ordering-violation lookup reads a lane that is
       no longer live as an instruction end.
     - ``flip_rob_ctl``, ``flip_rob_heads``, ``flip_campaign``
   * - 72
     - A machine check named a PC one micro-op older than the oldest
       micro-op of the window, after free-vector, refill-queue and
       committed-map flips (seven of 2,000 T4 flips). The window takes a
       retire group one cycle after its retire, and a machine check in that
       cycle kills the group, which is retired and unhardened, but the
       window counted as empty and the trap named the last micro-op before
       the group. Reading the window also showed that after a hold of the
       hardening point several groups can harden in one cycle, while the
       window skipped only the first of them when it picked the oldest
       group. No run was seen to hit that case.
     - medium
     - The group pushed in the cycle of the machine check is the oldest
       when every older group hardens, and the window picks the group after
       all groups that harden in the cycle.
     - ``make t4``, ``flip_free_mcheck``
   * - 73
     - A speculative-map or entry parity error with a non-retryable
       micro-op at the head stopped the thread. The rebuild waited for the
       micro-op to retire, retire waited for the rebuild, and the micro-op
       could not issue, because the error report holds the hardening point
       and the window never emptied. A non-retryable head that raised an
       exception could neither trap nor retire under a pending rebuild.
     - high
     - The rebuild waits only while the window is empty and the micro-op
       has no exception, because only then can it have issued. In that case
       it retires with the rest of its instruction under the pending
       rebuild, as under a pending interrupt, and the flush falls on the
       next instruction. Otherwise it is flushed.
     - ``err_map_nonretry``

Review of the area revision
---------------------------

The area revision (rows in the reorder buffer, the window and the
checkpoints moved into registered-read RAMs, scheduler entries split from
their payload, smaller reduced-build sizes) was reviewed twice by reviewers
who had no part in it. Rows 74 to 78 come from the review of the revised
architecture, and rows 79 to 87 from the review of the area plan in the
physical design notes.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 74
     - The head load reports a page fault in cycle c. Its exception is
       written into the registered-read ROB RAM at the edge that samples the
       head row for c + 1, so retire sees it done without the exception and
       retires it. Two exceptions on two ports in one cycle would need two
       writes to a 1R1W array.
     - critical
     - The RAM rows hold only fields written at allocation. Done,
       exception, error mark, non-retryable bit and fflags stay in flops,
       with cause and tval in one oldest-exception record per thread. No row
       retires from a read that missed a write of the same edge, and a
       report naming a micro-op retiring in that cycle is an error on a
       retired micro-op.
     - ``tb_rob`` ``late_reports`` and ``two_exceptions``; ``exc_head``
   * - 75
     - An AUIPC is selected on ALU/BR in cycle s and its 1-cycle dependent
       on ALU0 in s + 1. The ROB index is known only after the payload
       read, so the PC read from a registered RAM ends in s + 2 and the
       dependent reads the old register. A 1R1W PC array also collides with
       retire's read.
     - critical
     - The entry keeps its ROB row, and the ALU/BR port starts the PC read
       in the select cycle beside the payload read, from a second copy of
       the PC array written with the first. The ordering-violation PC comes
       from the same copy.
     - ``pc_b2b``, ``br_retire``; ``tb_iq_int`` PC cases
   * - 76
     - A retire group holds an FP divide by zero in lane 0 and an add in
       lane 1. A late error on the add rolls back to it, and restoring the
       flags saved before the group loses DZ.
     - high
     - The window keeps each lane's flags beside the value before the group
       and restores the value before X's lane.
     - ``err_fflags_group``
   * - 77
     - A flip in a scheduler entry's destination tag, which left the
       checked payload, makes the micro-op write another thread's committed
       register. A flipped source tag makes it issue on the wrong register or
       never wake.
     - high
     - The entry's own fields carry parity with the payload, checked at
       issue with the payload error's reaction. A head micro-op that has not
       issued for the programmed number of cycles flushes its thread at the
       head as a corrected error, and a second hang at the same micro-op is
       a machine check.
     - ``flip_iq_fields``; integer-queue sites of ``flip_campaign``;
       ``hang_flush``, ``hang_mcheck``, ``hang_head``
   * - 78
     - A bit of a thread's in-flight mask flips to 1 for a register that is
       free or owned elsewhere. The next flush releases it, so it has two
       owners.
     - high
     - Free vectors and allocation masks carry parity per word, updated with
       every change and checked where a word is read. An error is a machine
       check.
     - mask sites of ``flip_campaign`` and ``make t4``; ``tb_freelist``
       parity cases; ``a_one_owner``
   * - 79
     - The area plan ends at about 50,600 cells and says that ``make pnr``
       lays the build out under 60,000, but ``make pnr`` stopped at 40,000
       cells right after synthesis, so a build that meets the plan was
       never laid out.
     - high
     - The layout gate of ``make pnr`` is 60,000 cells, the architecture's
       layout limit. A count between 40,000 and 60,000 is listed as a miss
       of the budget.
     - ``make synth`` count of the reduced build; ``make pnr``
   * - 80
     - The plan's estimates counted changes that the measured tree already
       had (ready-table poison slots, entry and payload split, checkpoint
       rows in the RAM wrapper), and several unchanged submodules were
       already larger than their whole unit's estimate.
     - high
     - The physical design notes give each unit's measured count after the
       rework beside its budget, from ``make synth`` and ``syn/unit.sh``,
       and the estimates are not used as results.
     - ``make synth`` per-unit counts (``synth_stat.txt``)
   * - 81
     - The plan's cost model priced reads but not writes. Every bit of the
       ready table has next-state logic from eight wakeup slots, four
       allocation lanes and the poison kill and clear, which the model left
       out, so it predicted about 6,200 cells for a structure measured at
       31,607.
     - high
     - Same as 80. Figures come from synthesis, not from the model.
     - ``make synth`` per-unit counts
   * - 82
     - The plan counted arrays under 4,096 bits as one-cell macros, but the
       RAM wrapper mapped only larger arrays to a macro, so the reorder
       buffer rows, PC copies and window records stayed in flops in the
       reduced build.
     - high
     - ``wb_ram_1r1w`` takes a ``MACRO_BITS`` threshold per instance. The
       reorder-buffer rows and PC copies and the window records go to
       ``fakeregfile_32x46`` macros in every build, listed in
       ``syn/config.mk``, with functional models for the gate check. The
       checkpoints and shadow rows stay in flops in the reduced build.
     - ``make synth`` macro count; ``make gate``; ``tb_rob``
   * - 83
     - With the reorder-buffer rows in one 1R1W macro, a walk, the retire
       read-ahead and the ordering-violation lookup all need the read port
       in one cycle.
     - high
     - Each thread has its own row RAM and read port. While a thread has
       rows marked for a walk, its port serves the walk and the thread
       retires nothing until the walk ends. Instruction ends and live bits
       stay in flops, so the ordering lookup does not read the RAM.
     - ``tb_rob`` ``walk`` cases; ``br_nockpt``, ``mem_ordv``
   * - 84
     - The ordering-violation PC and the ALU/BR port share the read port of
       the second PC copy, so a violation in the select cycle of a JAL or
       AUIPC makes either the link value or the refetch PC wrong.
     - high
     - The ordering-violation report is registered and reads the copy
       with priority in the next cycle. The copy signals busy, and the
       ALU/BR port does not select a micro-op that reads its PC in that
       cycle.
     - ``tb_iq_int`` busy cases; ``mem_ordv`` (no directed test places the
       violation in the select cycle of a JAL)
   * - 85
     - An AUIPC could issue on ALU0 without its PC, because port select was
       by class only, and the cluster model filled in the PC from the
       renamed lane, so no test failed.
     - critical
     - The scheduler entry keeps ``pc_used``, and only ALU/BR selects such
       an entry. The cluster model fails a micro-op that reads its PC off
       ALU/BR.
     - ``pc_b2b``, ``rv_*`` programs; ``tb_iq_int`` PC cases
   * - 86
     - A one-thread shadow queue in a 1R1W RAM needs three reads a cycle
       during a rollback (pops at the head, the registered room, the walk
       at the tail).
     - high
     - The shadow rows stay in flops behind row clock gates in every
       build, so the case does not arise. The unit stays over its budget,
       which is listed.
     - ``err_t3``, ``tb_freelist`` rollback cases
   * - 87
     - The window PCs in one 1R1W RAM need two reads, the rollback target
       and the oldest unhardened micro-op for a machine-check trap. A
       machine check in the cycle after a rollback start reads a stale PC.
     - medium
     - The window has one read port, and the machine-check read has
       priority over the rollback lookup in the same cycle. On the other
       thread the rollback completes with the right PC and flags. On the
       same thread one cycle after the start, the check-stopped thread's
       ``o_fflags`` takes the machine check's record, which is listed as a
       known issue.
     - ``err_mcheck_window`` (known failure on the same-thread case)
   * - 88
     - A flush kills a speculatively woken load's producer without a poison
       report, its register is freed and allocated again, and the ready
       table still holds the load's wakeup. When that wakeup reaches the
       table, it marks the new register ready and its consumer reads a
       wrong value (``mem_miss_branch``, ``rv_branchy``).
     - critical
     - An allocation drops every held wakeup of the register it hands
       out, as it clears the ready bit. The assertion
       ``a_alloc_drops_held`` checks that no held stage keeps the tag.
     - ``tb_rat`` ``realloc_held``; ``mem_miss_branch``, ``mem_rand``,
       ``rv_checksum``, ``rv_branchy``
   * - 89
     - Row 86 revisited. In a one-thread build hardening of the only
       thread is held below X during a rollback, so pops and the walk never
       read in the same cycle, and one read port per bank serves both.
     - medium
     - The one-thread shadow queue sits in eight register-file banks with
       one registered read shared by pop and walk. No row pops while the
       thread walks, and the room of the cycle after a walk counts no
       pops. Two-thread builds keep the rows in flops with the walk buffer.
     - ``tb_freelist`` rollback cases, ``err_t3``, ``freelist_domain_one``
   * - 90
     - A payload parity error on a thread whose window is empty turns into
       a head flush, whose kill comes about six cycles after select, while
       dependents woken in the select cycle issue three cycles after it on
       a register that was never written (T4 seed 2, flip 10, a flipped
       ``at_head`` bit).
     - high
     - Each scheduler raises its issue-time error in the cycle of the
       failed check (s + 1), and ``wb_recover_err`` holds issue from s + 2
       until every thread has had a kill that covers its unretired
       micro-ops, or is in check-stop, or holds no reorder-buffer row.
       While the hold is asserted no scheduler selects or wakes, and every
       issue-packet register loads invalid. The testbench's source checker
       fails any packet that reads a tag whose producer never issued.
     - ``flip_iq_int_entry``, ``flip_iq_mem_entry``, ``flip_iq_fp_entry``,
       ``flip_iq_at_head``, ``flip_campaign_seed2``, ``tb_iq_int``
       ``iss_hold``, ``tb_iq_mem`` ``iss_hold``, ``tb_iq_fp`` ``iss_hold``;
       ``make t4``

Review of the structural area changes
-------------------------------------

The structural changes of the area plan in the physical design notes (the
ready table read in D2 beside the scheduler write, integer payload rows in
register-file macros, the issue hold, the checked wait of issued loads, the
reorder-buffer report check and the rollback-window lookup) were reviewed
by a reviewer who had no part in them and had the requirements, the
architecture and the plan.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 91
     - A thread's head is an execute-at-head non-retryable micro-op that
       has not issued, and its window is empty. An issue-time parity
       failure raises the issue hold, and the payload error's recovery for
       that thread is a head flush. The flush waits for the non-retryable
       head to retire, because it may have issued, but the hold keeps it
       from issuing, so the thread never gets its kill and the hold never
       falls. Both threads stop until the head-hang machine check, or for
       ever with the hang limit at 0. A parity failure in that micro-op's
       own entry ends the same way.
     - high
     - ``wb_commit_trap`` keeps a flag per thread, set by a packet on
       ALU/BR, MEM0 or MEM1 that names the non-retryable head and cleared
       at retire or by a covering kill. A pending head flush withholds the
       window-empty bit from the schedulers' head match, and after four
       such cycles with the flag clear the head is flushed like any other
       micro-op. A head that has issued still retires first. Assertions
       check that an issued non-retryable micro-op is killed only by a
       machine check or after its own exception, and that no head packet
       leaves once the stop has drained.
     - ``nrhold`` (full build, seeds 1 and 2, and reduced build), with the
       hang limit at 400 and at 0; ``a_hold_bounded`` in
       ``wb_recover_err``
   * - 92
     - The plan indexed the rollback window by retire row. A row can retire
       over two cycles, so its second push would overwrite the record of
       its first lanes, and a late error on lane 1 would refetch from lane
       2's PC with lane 1's flags kept.
     - high
     - The window keeps one record per retire group, and the lookup picks
       the oldest group cut by the rollback target with a one-hot select
       over the ring. The plan no longer indexes by row.
     - ``err_fflags_group``, ``err_flush_collide``, ``tb_rob``;
       ``a_one_pick`` in ``wb_commit_window``
   * - 93
     - With shadow pushes in fixed banks by lane, a retire group in which a
       lane has no destination leaves that bank's slot holding an entry of
       48 slots earlier with good parity. It pops at hardening and frees
       that old mapping a second time, so the register has two owners.
     - high
     - Not built. Pushes stay packed, so a slot is written only by a lane
       with a mapping. A later change to fixed banks must write every
       slot of a block with a no-mapping flag under the row parity.
     - ``tb_freelist``, ``a_one_owner`` in every top-level test
   * - 94
     - A registered report decode in the reorder buffer would find the
       completion of a mispredicted branch live only a cycle after its
       report, so the checkpoint copy and the kill move a cycle later and
       T2 takes three cycles.
     - medium
     - Not built. The report decode stays in the report cycle for every
       port, and only the exception ports read the live bits.
     - ``t2_latency`` (2 cycles, full and one-thread builds)
   * - 95
     - The plan's estimates for ``wb_rat`` (8,000) and ``wb_freelist``
       (9,000) do not follow from the listed changes. The ready table read
       in D2 moves the bus compares from D1 to D2 at the same count, and
       the shadow rotation and H compares are under 1,000 cells. The
       flattened total then stays over 60,000.
     - high
     - The plan's estimates are replaced by the measured counts of each
       change. The reduced build is laid out unit by unit until a
       flattened count under 60,000 is measured.
     - ``make synth`` and ``make synth WB_HIER=1`` counts in the physical
       design notes
   * - 96
     - The D2 path was timed from the D2 tag flops, but the bus that the
       table read bypasses carries the select-cycle wakeups of the integer
       ports, so the binding path runs from the scheduler's ready flops
       through select, the destination multiplexer, the bus compare in the
       ready table, steering and the entry write.
     - medium
     - The path is timed from the scheduler flops in ``make synth``. On
       the flattened reduced build the worst path into the integer
       schedulers' entry ready flops starts at an LSU report and passes the
       table bypass with +621 ps at the slow corner, and the worst from the
       schedulers' own ready flops has +1,070 ps, both before placement.
       No change was needed.
     - ``make synth`` (``sta.rpt``); ``b2b_dep``, ``t1_two``
   * - 97
     - A load with an earlier MMIO report has its non-retryable bit set by
       that report, although the LSU deferred it and it has not executed.
       A payload error that rolls both threads back over it is then a
       machine check instead of a retry.
     - low
     - none. The machine check is a logged outcome, not a silent one, and
       the case is listed in the known issues. The bit could be set when
       the load issues at the head instead.
     - listed in the known issues
   * - 98
     - With the units kept as modules, one cycle's retire chain crossed five
       units: the shadow queue's parity report held H, the held room gated
       retire, and the retire mask reached the row pool's drop counts
       (-265 ps at the slow corner before placement), so no unit on the
       chain could be laid out alone.
     - high
     - Bank parity checked at the macro output, walk rows addressed without
       the push count, the retire select made without the held room, drop
       counts taken from the live bits before the retire, and the rollback
       request formed on both sides of the escalation. +103 ps.
     - ``make synth SYNTH_BUILDS=reduced WB_HIER=1``; ``tb_rob``,
       ``tb_freelist``; ``a_read_base``, ``a_drop_counts_exact``
   * - 99
     - An integer entry with a flipped destination wakes the wrong register
       in its select cycle *s*, and its check fails only in *s* + 1. If that
       register belongs to a producer that has not issued, its consumer is
       selected in *s* + 1, and ``a_rewake_after_kill`` fired when a wakeup
       of the register was still held.
     - low
     - No RTL change. The consumer's packet loads invalid under the issue
       hold from *s* + 2 and the recovery kill removes it. The ready table
       sees the integer scheduler's ``o_iss_err`` (assertions only), and the
       assertion accepts a second wakeup of a held register only when one
       of the two came from an integer select slot in the cycle before that
       error.
     - ``flip_iq_int_dst``, ``flip_iq_int_entry``, ``tb_iq_int`` named hold
       case
   * - 100
     - A flip of a memory entry's done or MMIO bits was not covered. A
       cleared done bit issued a waiting load twice, a set one left an
       unissued load to the head-hang flush or freed a store without its
       data part, and a flipped MMIO bit freed a deferred MMIO load or
       issued it away from the head.
     - high
     - Per-entry parity over these bits, set at write and toggled on each
       change, checked in every valid entry each cycle (select reads them
       every cycle) and at payload read. A failure frees the entry and its
       report slots and takes the payload error's recovery.
     - ``tb_iq_mem`` done and MMIO cases, ``flip_mem_done``,
       ``flip_mem_mmio``
   * - 101
     - A load whose entry failed the wait check in its packet stage still
       wrote its report slot, so either ``a_report_expected`` fired when the
       kill came first, or the report acted on a freed, possibly reused
       entry.
     - high
     - No report slot for a load released in its issue cycle, the select of
       a released entry is dropped, and its report is ignored as the
       interface specification states.
     - ``tb_iq_mem`` packet-stage case, ``flip_mem_issued``
   * - 102
     - The copy of a memory entry's scheduling fields in its payload row was
       checked but never flipped, and a fault found outside the payload read
       reported port 0 with no stated rule.
     - low
     - The flip hook sends every second memory-entry flip of the campaign
       to the payload copy. The error-index rule is stated in the
       microarchitecture.
     - ``flip_mem_copy``, ``make t4``
   * - 103
     - The microarchitecture said that the issue hold behind a rollback
       already running from H + 1 waits for that rollback's refetch kill,
       while its release rule also ends the hold when a thread holds no
       reorder-buffer row, which the rolled-back thread reaches first.
     - low
     - The release rule is kept, because a thread with no row has nothing
       to issue, and the sentence now says the hold ends when the thread
       holds no row and at the latest with the refetch kill. The longest
       hold is derived as 17 cycles in the verification plan.
     - ``err_hold_rollback``
   * - 104
     - Row 87 revisited. A machine check whose kill came one cycle after
       the start of its own thread's rollback took the one read port of
       the window records in the start cycle, so the rollback restored the
       flags before the oldest unhardened group, and the stopped thread's
       ``o_fflags`` showed them instead of the flags as of the rollback
       target. The interface specification did not say which flags a
       thread shows once it is check-stopped during its own rollback.
     - medium
     - The interface specification now states that ``o_fflags`` follows
       the retire point, so a thread stopped after its rollback has
       started keeps the flags as of the rollback target. The window
       records sit in a PC array (PC and halfword steps, 45 bits) and a
       flag array (29 bits), each with its own read port, so the
       machine-check PC read leaves the flag array to the rollback. Each
       array fits one 32x46 macro, so the FP builds keep two macros per
       thread and the builds without FP have one.
     - ``err_mcheck_window``
   * - 105
     - ``a_hold_bounded`` allowed holds of 255 cycles. Bounded at the 17
       cycles of the verification plan, it fired in ``nrhold`` on holds of
       31 to 45 cycles behind an MMIO load that issued at the head of an
       empty window before the hold, because the head flush of its thread
       waits for the load to complete and retire, which the derivation left
       out. After the change to the release rule, ``err_hold_rollback``
       checked only that the hold ended by the refetch kill, so a release
       before the failing thread's kill would have passed.
     - low
     - No change to the hold logic. The assertion counts only cycles of the
       hold outside a pending head flush and allows ``HOLD_MAX`` (17)
       cycles, and the verification plan names the head-flush wait.
       ``err_hold_rollback`` also checks that the hold lasts until thread
       0's kill and that no packet leaves under it.
     - ``err_hold_rollback``, ``nrhold``, the ``err_`` and ``flip_`` runs
       of the full and one-thread builds
   * - 106
     - The reorder buffer's status flops carried no parity. A flipped half
       of a store whose other half was done made the entry done before it
       executed, and it retired. A cleared live bit dropped an unretired
       micro-op from retire. A cleared result-error mark or a flipped
       exception record retired a faulting micro-op. A walk mark set
       without a kept kill hid the thread's head for good.
     - critical
     - Two parity bits per entry, presence (live, walk mark, MMIO bit) and
       progress (halves, result-error mark), flipped by every update by
       the bits it changes, and one over each exception record. They are
       checked at the head, at the walk and, for the record, every cycle.
       A progress fault or a lost record flushes the head through the
       rebuild path, a presence fault at the head is a machine check, a
       faulty walk row is not walked and starts a rebuild, and walk marks
       without a kept kill are dropped. Each fault is logged once as
       ``ES_ROB``. The gaps left are listed in the microarchitecture
       (Status parity).
     - ``tb_rob`` status flips, ``flip_rob_done``, ``flip_rob_status``
   * - 107
     - The free list's queue pointers and counts carried no parity. A flip
       in the refill head or count hands out a register that already has
       an owner or loses one, and a flip in a shadow-queue pointer, count
       or walk pointer pops a stale row, which frees a register a second
       time, or pops an unhardened row, all without a report.
     - high
     - Even parity per pointer and count register (refill head and count,
       shadow head, tail, count and registered pop count, walk pointer,
       and with one thread the read pointer and hole count), kept across
       updates so a mismatch stays until reset, checked in every cycle.
       The report is ``ES_FREE_LIST`` or ``ES_SHADOW`` with an index past
       the entries and no thread, a machine check of both threads. In the
       flip cycle the free list already offers, refills, pops and walks
       nothing, stops retire, and does not record the tags of that cycle's
       group, which the machine check kills before it issues.
     - ``tb_freelist`` ``pointer_parity``, ``flip_fl_ptr`` (full,
       one-thread, reduced), ``freelist_pool``
   * - 108
     - The valid, ready and age bits of the scheduler entries had no
       parity. A valid bit set in a free entry issued a micro-op that had
       already left, and a ready bit set while its producer ran issued the
       micro-op before its source was written, both with good entry parity.
       A reversed age pair can form a cycle of three ready entries, which
       stops the port while all three request.
     - high
     - Each integer entry has a state parity bit over its valid and ready
       bits, inverted with every change of them and checked at payload
       read, where a granted entry must read 1. The memory queue adds its
       valid and ready bits to the parity of its issue state, which is
       checked in every valid entry in every cycle. A failure takes the
       payload error's reaction. A cleared valid bit, a cleared integer
       ready bit and an age cycle leave the entry unissued and are left to
       the head-hang flush. The age bits stay without parity, because one
       flop per pair keeps every port's grant one-hot. The FP queue
       follows in row 109.
     - ``flip_iq_ready``, ``flip_iq_valid``, ``flip_iq_age``,
       ``flip_mem_state``, ``tb_iq_int`` state cases, ``tb_iq_mem`` ready
       and valid cases
   * - 109
     - The valid, ready and issued bits of the FP queue had no parity. A
       valid bit set in a free entry issued a micro-op that had already
       left, a ready bit set while its producer ran issued the micro-op
       before its source was written, and an issued bit cleared while the
       entry waited for its poison issued the micro-op a second time, all
       with good entry parity.
     - high
     - Each FP entry has a state parity bit over its valid, ready and
       issued bits, inverted with every change of them and checked at
       payload read, where a granted entry must read 1. A failure takes the
       payload error's reaction. A cleared valid or ready bit and an issued
       bit set in a waiting entry leave the micro-op unissued and are left
       to the head-hang flush. The age bits stay without parity, as in the
       integer queues.
     - ``tb_iq_fp`` state cases, ``flip_fp_state`` (full, one-thread)

Faults found at the ports
-------------------------

These faults were found by directed cases worked at the ports against the
specification, each given as stimulus, cycle, expected and seen outcome.
Rows 117 to 120 were found while the others were mended, and rows 123
to 125 while rows 117, 118, 121 and 122 were. Rows 126 and 127 were found
by cases that met performed or first-issued MMIO loads with cluster errors
and hang flushes.
Rows 119 and 120 are open.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run that covers it
   * - 110
     - An ordering violation names micro-op 1, 2 or 3 of an instruction
       that starts at lane 0 of its row. The kill starts at the load, the
       older micro-ops of the instruction stay live without their
       instruction end, and the thread retires nothing more until a head
       hang flush, or never with ``HANG`` at 0.
     - high
     - The first micro-op of the load's instruction starts at lane 0 and
       moves past every instruction end ahead of the load, since an
       instruction never spans rows. The refetch PC follows the same lane.
     - ``ordv_first`` (full, one-thread, reduced), ``mem_ordv``
   * - 111
     - An issued MMIO load starts an instruction of two micro-ops, and a
       head flush or an interrupt is pending. The load retires alone, the
       flush or the trap falls on the store, and the refetch or the
       handler's return performs the access a second time.
     - high
     - Under a pending flush or interrupt, a head instruction whose first
       micro-op is non-retryable retires whole, in a later cycle if its
       other micro-ops are not done, and the flush or the interrupt falls
       on the next instruction.
     - ``mmio_instr_flush``, ``mmio_instr_irq`` (full, one-thread,
       reduced)
   * - 112
     - After a replay backoff, a load stayed non-speculative when the load
       issued three cycles earlier on its port was, so a port that issues
       a load every third cycle kept speculation off for as long as the
       stream lasted. No dependent issued at the load-to-use latency again.
     - high
     - Every load issued while speculation is on is speculative. A load
       with a destination issued in the last three cycles of the off time
       keeps its port from selecting a load in the next cycle, so its hit
       wakeup never meets a speculative wakeup.
     - ``spec_return`` (full, reduced), ``tb_iq_mem`` ``spec_back``,
       ``a_gap_kept``, ``a_one_wake``
   * - 113
     - A thread over a newly written scheduler cap renames a NOP (or an FP
       micro-op of a build without FP), which takes no entry, and
       ``a_iq_cap`` fires on the legal rename.
     - low
     - The cap assertion applies only to groups that take a scheduler
       entry.
     - ``cap_noentry`` (full, reduced), ``cap_stress``
   * - 114
     - A payload error gives both threads with empty windows a head flush,
       and thread 1's ordering-violation kill, younger than the pending
       flush, ended the flush's exemption from ``a_hold_bounded`` while the
       flush waited for the walk. The assertion fired at 17 cycles.
     - medium
     - The exemption ends only at a kill that leaves the thread nothing
       unretired, at check-stop, or when the thread holds no row. The
       bound stays at 17 cycles.
     - ``flip_iq_ordv``, ``err_hold_rollback``
   * - 115
     - With ``HANG`` at 1, a hang flush and the machine check of the
       second hang name the same micro-op. One cycle after the
       machine-check kill the check-stopped thread got a second kill, with
       a refetch at its head PC.
     - medium
     - The pending head flush no longer matches a machine-check kill, and
       ``wb_recover`` takes no refetch of a check-stopped thread.
       Assertions ``a_ckstop_quiet``, ``a_ckstop_no_refetch`` and
       ``a_ckstop_no_trap``.
     - ``ckstop_quiet`` (full, reduced), ``hang_mcheck``
   * - 116
     - A late result error on completion ports 4 to 7 logged index 252 to
       255 in ``SYND``, because the narrowed loop index kept its sign.
     - low
     - The index is the port number cast from the loop index directly.
       Every other narrowing of a signed value in the RTL was checked for
       a later widening, and none had one.
     - ``err_synd_ports`` (full, reduced)
   * - 117
     - An MMIO load is performed, and a later micro-op of its instruction
       raises an exception. Without a pending flush the exception trap
       kills the performed load. With a pending head flush the flush
       waits for the instruction, which can never retire, until the hang
       check ends it in a machine check (never with ``HANG`` at 0).
     - high
     - The interface specification names the outcome. The exception trap
       is taken at the instruction, with its PC and the cause and trap
       value of its oldest excepting micro-op, and nothing of it retires.
       The engine does not perform the access again. The trap also goes
       ahead of a pending head flush, which ends with it, because the
       trap's kill and committed-map copy leave the flush nothing to
       repair. A pending interrupt waits for it too once the non-retryable
       micro-op has issued.
     - ``mmio_inst_exc_flush`` (full, one-thread, reduced),
       ``rand_mmio_inst``
   * - 118
     - A result error or an entry parity error on a later micro-op of an
       instruction whose MMIO load was performed starts a retry or a
       rebuild that kills the performed load, because the non-retryable
       checks look only at the failing lane.
     - high
     - A result error on any micro-op of a head instruction that holds a
       non-retryable micro-op is a machine check (``ES_RESULT``), and so is
       an entry parity error in a head row that holds one (``ES_ROB``). The
       room hold of retire counts that parity error.
     - ``mmio_inst_err_later`` (full, one-thread, reduced),
       ``rand_mmio_inst``
   * - 119
     - A thread over its scheduler cap that presents only NOPs is not
       eligible at thread select, because eligibility asks lane 0 to fit
       the scheduler cap. The starvation guard does not count it, and it
       can lose every pick to the other thread.
     - low
     - Open. Eligibility should test the scheduler cap only when lane 0
       takes an entry.
     - none
   * - 120
     - A machine check before any micro-op of the thread has retired has
       no last retired micro-op to name, and the trap PC is then not
       defined by the specification. The testbench's expected PC is not
       defined either.
     - low
     - Open. The tests of check-stop let every thread retire first.
     - ``ckstop_quiet``
   * - 121
     - An instruction of two micro-ops, an ALU operation or a load followed
       by a load, or of four micro-ops ending in a load. The last load gets
       an MMIO report on its first issue and never issues again, because
       the head match names only the first micro-op of the head
       instruction, which retire cannot pass. The thread retires nothing
       more. With ``HANG`` set, the hang flush refetches the instruction,
       the load gets a first MMIO report again, and the second hang is a
       machine check (``ES_HANG``) of a thread in which nothing failed.
     - high
     - The schedulers match the issue point, the first micro-op of the
       head instruction that is not done without an exception or a result
       error. An execute-at-head micro-op therefore issues once every older
       micro-op of its thread has retired or belongs to its instruction and
       is done clean, with the window empty. Retire, the issued flag, the
       flush and interrupt gating and the window's non-retryable record
       take every lane of the head instruction.
     - ``mmio_inst_later`` (full, one-thread, reduced),
       ``rand_mmio_inst``
   * - 122
     - Four instructions fill a row of thread 0, and lane 3 is a branch
       predicted taken that resolves not taken. The next row starts with a
       load that passes an older store, and the LSU reports an ordering
       violation. Its kill names lane 0 of that row with the refetch at the
       load's PC, and in the same cycle, or while the walk runs, the branch
       resolves with ``mispredict`` set. The branch's first killed
       micro-op equals the current kill point, so the resolution is
       dropped, no kill with reason mispredict follows, and the thread
       retires the predicted path.
     - critical
     - A mispredict whose first killed micro-op is at or older than the
       current kill point replaces the recovery, because the branch is
       older than every micro-op from that point on. Its kill with reason
       mispredict and the refetch at the branch target follow in the cycle
       after the resolution. Other events at the current kill point are
       still dropped.
     - ``ordv_mispredict`` (full, one-thread, reduced), ``rand_ordv_br``
   * - 123
     - A thread runs MMIO loads inside longer instructions back to back,
       and an interrupt is raised. Each MMIO load is marked non-retryable
       by its first report before its instruction reaches the head, and
       the interrupt waited for every head instruction that held one, so
       a long enough run of them delays the interrupt without bound.
     - medium
     - A pending interrupt withholds the head match like a pending head
       flush. An unissued non-retryable micro-op is interrupted once the
       stop has been up for four cycles, and only one that has issued
       retires first.
     - ``rand_mmio_inst`` (full, one-thread, reduced), ``mmio_instr_irq``
   * - 124
     - An MMIO load is micro-op 2 of an instruction behind an ALU micro-op
       and has been performed. A flip of the stored instruction end of
       the ALU micro-op ends the head instruction before the load, so the
       entry parity error no longer saw a non-retryable micro-op in it. A
       rebuild killed the performed load, and the refetch performed the
       access a second time.
     - high
     - An entry parity error in a head row that holds a non-retryable
       micro-op is a machine check, since the non-retryable bit has a
       checked copy and the instruction ends do not.
     - ``mmio_inst_err_later`` (full, one-thread, reduced)
   * - 125
     - An MMIO load inside an instruction at the head is selected, and a
       mispredict without a checkpoint starts a walk, which takes the head
       row's read port. The packet leaves two cycles after the select, in
       a cycle in which the head lanes are not shown, so the issued flag
       stayed clear. A later interrupt then killed the performed load and
       the return from the handler performed the access again.
     - high
     - The lanes of the head row that packets name are kept until the
       head moves, and the instruction counts as issued when one of them
       is a non-retryable lane of it once the head is shown again.
     - ``rand_mmio_inst`` (full, one-thread, reduced), ``mem_mmio_once``
   * - 126
     - Thread 0's head instruction is an ALU micro-op and an MMIO load,
       whose access has been performed with the window empty, and
       ``i_cluster_err`` arrives before the fill. The rollback of thread 0
       becomes a head flush, which waited for the instruction, so the
       instruction retired whole with the ALU result that the unnamed error
       may cover. A scheduler payload error takes the same path.
     - critical
     - A head flush that is a rollback of both threads and meets an issued
       non-retryable micro-op is a machine check (``ES_ROLLBACK_NR``), also
       when the instruction raises an exception. Nothing of the instruction
       retires, and the retire room hold covers the case.
     - ``mmio_rollback`` (full, one-thread, reduced), ``rand_mmio_err``,
       ``mmio_instr_flush``, ``mmio_inst_exc_flush``, ``nrhold``
   * - 127
     - An MMIO load becomes the head of a thread whose window is not empty
       and makes its first issue, which its report marks as MMIO. The
       issued flag counted that issue, although none can perform the access
       with the window not empty, so a rollback kill or a hang flush of the
       load fired the assertions that guard a performed access.
     - low
     - A packet counts for the issued flag only with the window empty, and
       only for a lane that is already non-retryable, or for any lane it
       names while the head row is not read for retire.
     - ``mmio_first_kill`` (full, one-thread, reduced), ``rand_mmio_err``
   * - 128
     - ``wb_replay_retry`` formed the action for a result error at the head
       from the head error of ``wb_commit`` and returned it to
       ``wb_commit`` in the same cycle. Laid out alone, the unit had about
       50 ps for the path between its input and output budgets, less than
       the wire across it and the 70 ps of minimum delay that a path from
       an input to an output needs, so it failed setup and hold.
     - medium
     - ``wb_replay_retry`` exports its registered retry state, and the
       commit trap forms retry, escalation and machine check from it.
     - ``err_retry_pass``, ``err_retry_twice``, ``err_retry_mcheck``,
       ``err_retry_alone``, layout of ``wb_replay_retry``
       (``make pnr-unit``)
   * - 129
     - The ports that must be low through reset were gated with
       ``i_rst_n`` inside the units, and the gated values also fed other
       units. The reset input arrives at the top's input budget (780 ps),
       so in a unit laid out alone it missed the point that the port
       budgets give such an output (``o_iss_cancel`` of ``wb_iq_int`` by
       about 400 ps), and in the whole build, with the reset timed, the
       path through the issue valid into ``wb_commit`` and ``wb_freelist``
       failed by 82 ps. The OpenSTA run of ``make synth`` and the port
       budgets set a false path from the reset, which hid both.
     - medium
     - The units drive the transfer ports from their registers, and the
       glue of ``wb_top`` gates the top ports with ``i_rst_n``, so every
       port is still low from the first cycle of reset.
     - ``reset_mid``, ``reset_walk``, ``reset_storm``, ``reset_mcheck``,
       ``reset_apb``, layouts of ``wb_iq_int`` and ``wb_iq_mem``
   * - 130
     - ``wb_dispatch`` merged the D2 ready table read of ``wb_rat`` with
       its own registered ready bits and passed the result to the
       schedulers. The table read is the latest signal of rename, and the
       unit had about 50 ps between its input and output budgets for it,
       so its layout failed setup by 56 ps on ``o_iq_wr_uop`` and could
       not add the minimum delay.
     - medium
     - ``wb_dispatch`` hands the schedulers its registered bits, and the
       glue beside the scheduler write ports adds the table read.
     - ``smoke``, ``spec_return``, ``rand_mix`` (full, reduced),
       ``t1_two``, layout of ``wb_dispatch``
   * - 131
     - An MMIO load at the head of an instruction that also holds a store
       and a younger load of the same doubleword is performed at its second
       issue. The store's data half then executes after the younger load,
       and the ordering violation killed the thread from the first
       micro-op of the instruction and refetched it, so the access was
       performed a second time. The check of the violation against the
       kept head instruction also missed the access when the head row had
       been hidden, by a walk or by earlier violations, since the
       instruction reached the head.
     - critical
     - A violation whose instruction holds a non-retryable micro-op that
       has left by the cycle after the report is a machine check
       (``ES_ORDER_NR``) a cycle later, with retire held in between. The
       check uses the kept lanes of the head row and the MMIO marks, which
       are flops of the head row and valid while the row is hidden. While a
       walk holds the row's read port the decode part of the bits comes
       from the walked row, which can add a machine check but never lose
       one. Every other kill was checked
       against such a micro-op: a mispredict kills after its branch, which
       ends its instruction, head flushes and interrupts wait for or stop
       at such an instruction, and rollbacks need a window that is not
       empty.
     - ``ordv_nr_left`` (full, one-thread, reduced, no-FP,
       no-load-speculation), ``ordv_nr_kill`` and ``ordv_nr_sweep`` (full,
       one-thread, reduced), ``rand_ordv_nr`` (full seeds 1 and 2,
       one-thread, reduced), ``probe_ordv_walk_hidden`` (full),
       ``probe_ordv_second_issue`` (full, reduced), layouts of
       ``wb_recover``, ``wb_commit``, ``wb_freelist`` and ``wb_ras``
