Microarchitecture
=================

Wabash-SMT renames up to four micro-ops a cycle from one of two decode
queues onto shared physical register files, holds them in a shared reorder
buffer and four schedulers, and issues up to eight a cycle to the execution
cluster. Register data lives in the cluster. The engine moves tags, sequence
numbers and status only.

Retirement has two commit points per thread. Retire writes the committed map
and pushes the previous mapping into a shadow queue. The hardening point,
twelve cycles later, frees the previous mapping and releases the stores. An
error reported inside those twelve cycles rolls the thread back by walking
the shadow queue in reverse.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Contents
   * - ``wb_dispatch``
     - Thread select, group formation, intra-group dependency check, caps,
       starvation guard, queue steering, the D0/D1 and D1/D2 pipeline
       registers and the D2 writes into the reorder buffer and schedulers.
   * - ``wb_rat``
     - Speculative integer and FP maps per thread, 4-wide read with
       intra-group bypass, checkpoints and their allocation, the register
       ready table with its poison vectors.
   * - ``wb_freelist``
     - Free-register vectors and the pre-selected allocation queue, in-flight
       and checkpoint allocation masks, committed maps, one shadow queue per
       domain.
   * - ``wb_rob``
     - Reorder buffer of 48 rows of four, free-row pool, per-thread row
       lists, completion status, head-row read, the PC array and the walk
       read port.
   * - ``wb_iq_int``
     - Two age-ordered integer queues and their four issue ports.
   * - ``wb_iq_mem``
     - Memory scheduler, two ports, split store-address and store-data
       issue.
   * - ``wb_iq_fp``
     - FP scheduler, two pipes.
   * - ``wb_replay``
     - Load shadows, poison broadcast, replay backoff, single-micro-op retry.
   * - ``wb_recover``
     - Sequencing of branch repair, flushes, exceptions, interrupts and
       rollback, the kill bundles and the walk arbitration.
   * - ``wb_commit``
     - Retire, hardening point, execute-at-head state, trap hand-off, store
       release, retire trace, committed FP flags.
   * - ``wb_ras``
     - APB4 registers, caps, syndrome log and event counters.

Build options and sizes are package constants in ``wb_pkg``, selected by
macros in the file lists (``rtl/wb_full.f`` and its siblings).

Identifiers
-----------

A physical tag is ``{fp, index}``. Integer and FP registers are numbered
separately. Thread *t*'s committed map starts with architectural register
*i* mapped to index ``32*t + i`` in each domain, so the free pool starts at
index ``32 * NUM_THREADS``. Integer ``x0`` is never renamed, and its register
is never allocated or written.

A micro-op is named by its thread, its ROB index (``{row, lane}``) and its
sequence number. The sequence number is 10 bits per thread and equals the
thread's row counter times four plus the lane. Age is a wrapped compare
(``seq_older`` in ``wb_pkg``). A kill names the first killed sequence number
and covers every micro-op of the thread that is not older than it
(``seq_killed``).

Rename pipeline
---------------

Rename has three stages. A group is up to four micro-ops of one thread.

D0
  ``wb_dispatch`` picks a thread, forms the group from the head lanes of
  that thread's decode queue, compares each source and destination with the
  destinations of earlier lanes, steers each lane to a scheduler and checks
  resources. ``o_dec_ready`` is a prefix of the lanes taken. The group is
  registered into D1.

D1
  ``wb_dispatch`` drives ``o_d1_*``, already masked by the kill of the
  group's thread. In the same cycle ``wb_rob`` hands out the row at
  ``o_alloc_row`` with sequence base ``o_alloc_seq[tid]`` (``i_alloc``),
  ``wb_freelist`` hands out one new tag per requesting lane
  (``o_new_tag``), and ``wb_rat`` reads sources and previous mappings,
  applies the intra-group bypass, writes the last writer of each
  architectural register, and saves a checkpoint when the group holds a
  branch and a checkpoint is free. The renamed group is registered into D2.

D2
  ``wb_dispatch`` writes the row into ``wb_rob`` and each issuing lane into
  its scheduler. A lane with ``no_issue`` set (class ``CL_NOP``, a decode
  exception, or an FP micro-op in a build without FP) is written into the
  reorder buffer as done and goes to no scheduler.

Resource checks in D0 count what D1 and D2 already hold. ``wb_freelist``
``o_avail`` and ``wb_rob`` ``o_free_rows`` already subtract the allocation of
the current D1 group, so D0 compares its needs against them directly. The
scheduler free counts are the registered counts of the current cycle, so D0
subtracts the lanes of its thread's groups in D1 and D2 for each queue.

Wakeups reach D1 and D2 so that no wakeup is lost between the table read
and the scheduler write. ``wb_rat`` returns ready bits that include the
wakeups of the D1 cycle. A scheduler compares the sources of every lane it
writes in D2 with the wakeups of the D2 cycle. The ready table records a
wakeup at the end of its cycle and clears a tag's ready bit at the end of
the D1 cycle that allocates it.

Thread select
-------------

A thread can go in D0 when its first lane fits every resource check and the
thread is neither killed nor blocked by recovery. Of two threads that can
go, D0 picks in this order:

#. the thread forced by the starvation guard;
#. the thread killed in the previous cycle, whose correct path the front end
   presents first in this cycle (two threads killed in the same cycle go on
   to the next rule);
#. the thread with fewer scheduler entries (the sum of its counts over all
   queues);
#. the thread not picked last.

The starvation guard counts, per thread, the cycles since its last rename
in which it has a valid lane and room under its own caps, whether or not
the shared structures have room. The count holds while the thread has
nothing to rename and restarts when the thread is picked. A thread whose
count reaches ``STARVE`` is forced. Its wait is then bounded by the limit
plus the time for its own first lane to find room, because the other thread
is held out of rename until the forced thread has renamed. Nothing the other
thread gives back in that time (scheduler entries, rows, registers) is taken
again before the forced thread. Both threads count while the shared
structures are full, and a held thread keeps counting, so both can be
forced. The one with the higher count (on a tie, the one not picked last)
then goes first and holds the other, which goes next.

Storage arrays
--------------

Arrays written a row at a time sit behind ``wb_ram_1r1w``. Below 4,096 bits
the wrapper keeps them in flops, with a write decoder, one clock gate per
row (``wb_clk_gate``) and one read mux with its output register, because
ASAP7 has no enable flop and a hold mux per bit would double the array.
Larger arrays go to the PDK's regfile macros. The reorder-buffer PC array
and the checkpoint array use the wrapper. The reorder-buffer payload, which
is written only at D2, has its own row clock gates.

Per-entry status that several ports update (completion, parity and result
errors, FP flags) is written through one decoder per completion port,
shared by all entries. FP flags are kept only in builds with FP. The
speculative maps are written through one decoder per rename lane and per
walk lane, qualified once per thread and domain, and the checkpoint image
is formed through one decoder per lane.

Issue
-----

Each scheduler selects, per port, the oldest ready micro-op of the port's
classes with an age matrix. The second port of a queue selects after the
first port's choice is masked out. Payload is read and checked for parity
in the cycle after select, and the issue packet leaves from a register one
cycle later, so a micro-op selected in cycle *c* executes in *c* + 2.

A selected 1-cycle micro-op broadcasts its destination in its select cycle,
so a dependent is selected in the next cycle. A multiply broadcasts two
cycles after its select. A divide broadcasts nothing, and the cluster's
wakeup report wakes its dependents. While a divide is in flight its port
selects nothing, and the port is freed early when a kill covers the divide,
because the cluster never reports killed work.

A micro-op flagged execute-at-head is ready only while its sequence number
is its thread's head sequence number and the thread's window is empty.

Retire and hardening
--------------------

``wb_commit`` retires from one thread a cycle, alternating when both can
retire, up to four lanes from the head row of that thread. It retires whole
instructions only and stops at a lane that is not done, has an exception,
a result error or an entry parity error, or is covered by a kill of the
same cycle. It also stops when a shadow queue lacks room after the same
cycle's pops, and retires nothing of a thread with a pending interrupt.

Each thread keeps a retire point R and a hardening point H. R is the
sequence number of the youngest retired micro-op. A 12-stage delay line
carries R, and H takes its last stage, so a micro-op retired in cycle *r*
hardens at the end of *r* + 12. H holds in any cycle with an error report,
so a report in the last cycle of the window still finds the micro-op
unhardened. The window of a thread is every micro-op with H < seq <= R, and
it is empty when H equals R.

The shadow queue of each domain pops from its head while the head entry is
a hole or has hardened, and each pop frees the entry's previous mapping.
At four retires a cycle the queue holds exactly 48 entries, and the pop of
a cycle makes room for the push of the same cycle.

An exception or interrupt is taken at the head once the thread's window is
empty. ``wb_commit`` requests the flush, and the trap goes out together with
the kill. Retired FP micro-ops accrue their flags into the committed FP
flags of the thread.

Recovery
--------

``wb_recover`` holds one recovery per thread. Its kill bundle is
registered, so a report in cycle *t* kills in *t* + 1.

.. list-table::
   :header-rows: 1
   :widths: 22 18 30 30

   * - Event
     - First killed
     - Map repair
     - Registers released
   * - Mispredict, checkpoint
     - after the branch
     - checkpoint copy
     - the checkpoint's mask
   * - Mispredict, no checkpoint
     - after the branch
     - reverse reorder-buffer walk
     - each walked new mapping
   * - Exception, interrupt
     - head
     - committed-map copy
     - in-flight mask

A checkpoint copy reads the checkpoint array in the cycle of the kill and
writes the maps at its end, so the thread's next D1 group, which cannot come
before *t* + 3, reads the repaired map. The released mask reaches the free
register queue in *t* + 1, so D0 sees the registers in *t* + 2.

A walk keeps the killed rows with the thread. The single walk engine reads
one row a cycle, youngest first, alternating between threads that have rows
to walk. The thread does not rename until its walk is finished.

Per thread, the older of two events wins, and an event older than the
running recovery replaces it. A checkpoint copy or committed-map copy ends a
walk, because the copy repairs the whole map and releases every register
that the unwalked rows hold. An older walk continues from where the running
walk is. A younger event is dropped, because its micro-op is already
killed.

Unit details
------------

These choices are visible in timing or in error reports, though not at the
ports' function.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Detail
   * - ``wb_dispatch``
     - ALU lanes of a group alternate between the integer queues, starting
       on the emptier one, and go all to one queue when the other has fewer
       than two free entries. The D1 and D2 lane counts used by D0 read high
       in a kill cycle, when the killed thread cannot be picked anyway. The
       D2 row write goes ahead in the kill cycle (see Recovery).
   * - ``wb_rat``
     - Within a cycle the map writes apply in the order rename, walk,
       checkpoint landing, committed-map copy, so the later one wins. A
       copy requested in the same cycle as a restore request cancels the
       restore. An allocation wins over a wakeup of the same register.
   * - ``wb_freelist``
     - The four refill banks are interleaved by index (bank *b* holds index
       4\ *j* + *b*). Released masks reach the refill in their own cycle.
       A shadow pop or walk free is allocatable two cycles later.
   * - ``wb_rob``
     - Each thread keeps its oldest reported exception (sequence number,
       cause, trap value) in one register rather than in the entries. Rows
       are written through a per-row clock gate. A row emptied by retire
       returns to the pool one cycle later.
   * - ``wb_iq_int``
     - In each queue the ALU-only port selects first and the shared port
       takes the oldest of the rest, so the oldest ready micro-op always
       issues. A payload parity error is reported in the cycle the packet
       would have issued, even when a kill covers the entry.
   * - ``wb_commit``
     - A trap is requested one cycle after its thread is ready, because the
       request first takes the PC read port. Kill and trap leave two cycles
       after the thread became ready. An exception is taken from any micro-op
       of the head instruction once the micro-ops before it are clean. An
       interrupt waits while a non-retryable micro-op is at the head.

.. list-table:: Error report index
   :header-rows: 1
   :widths: 22 20 58

   * - Source
     - ``err_src_e``
     - ``index``
   * - Speculative map
     - ``ES_SPEC_MAP``
     - ``{2'b00, fp, arch}``, thread known
   * - Checkpoint
     - ``ES_CKPT``
     - checkpoint id, thread known
   * - Free vector or refill queue
     - ``ES_FREE_LIST``
     - ``{fp, queue, bank or queue entry}``
   * - Committed map
     - ``ES_COMMIT_MAP``
     - ``{fp, 2'b00, arch}``, thread known
   * - Shadow queue
     - ``ES_SHADOW``
     - ``{fp, 0, entry}``
   * - Reorder-buffer entry
     - ``ES_ROB``
     - ``{row, lane}``, thread known
   * - Scheduler payload
     - ``ES_IQ_PAYLOAD``
     - ``{queue, port, entry}``, thread unknown

Rules for post-retire rollback
------------------------------

Post-retire rollback, result-error retry, check-stop and load-hit
speculation are specified here and are not built yet.

A rollback to micro-op X stops the thread's rename and retire, kills its
in-flight micro-ops, holds its hardening point below X, copies its shadow
entries at and after X into a walk buffer in one cycle and turns them into
holes, and then walks the buffer in reverse, four entries a cycle per
domain, restoring each previous mapping into the committed map and freeing
each new mapping. The walk also trims the hardening delay line to X - 1,
restores the FP flags, and ends with a committed-map copy into the
speculative map.

A report is registered, so a rollback takes effect in the cycle after the
report. Hardening of every thread holds from the report cycle until the
rollback has trimmed the delay line, so a report in the last cycle of a
window still catches its micro-op. A report that names a micro-op at or
after the running rollback's target, or one that is not retired, starts no
rollback. A walk ends only when no walk-buffer entry is left and no
extension arrived in that cycle, and the refetch waits for that end.

The shadow queue and the walk buffer share one capacity. Holes leave
through the pop lanes, at most four a cycle, and the walk reads at least as
many entries a cycle.

An older rollback of a thread whose walk is still running extends that
walk. The entries not yet walked stay in the walk buffer, the older shadow
entries are placed behind them, and the walk continues in reverse order, so
no retired mapping younger than the new X is left unrestored.

The window keeps each retired micro-op's own FP flags beside the flags
saved before its retire group. A rollback into the middle of a group
restores the saved value ORed with the flags of the group's older,
surviving micro-ops.

On entry to check-stop, a thread's in-flight registers return to the free
list, its unreleased stores are killed, an unfinished walk is abandoned and
its shadow entries become holes. Only its committed and shadow registers
stay allocated until reset, so the other thread never runs out of
registers.

A mapping held in the reorder buffer carries parity from rename. An entry
whose parity fails at the head does not retire, and the thread is flushed at
its head and its committed map copied, so a flipped mapping never reaches
the committed map.

Internal interfaces
-------------------

Every internal signal is valid in the cycle it is driven unless a latency is
given. Commands from ``wb_recover`` are registered and take effect at the end
of the cycle in which they are seen.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Signal
     - From, to
     - Meaning
   * - ``kill[t]`` (``ikill_t``)
     - recover, all
     - Kill every micro-op of thread *t* not older than ``seq`` in this
       cycle, in every stage, including D0 to D2 (which hold only younger
       micro-ops). Reports of this cycle for killed micro-ops are dropped.
       ``keep_rows`` keeps the killed rows with the thread until a walk has
       read them.
   * - ``rename_block[t]``
     - recover, dispatch
     - Thread *t* may not be picked in D0.
   * - ``retire_block[t]``
     - recover, commit
     - Thread *t* may not retire.
   * - ``ckpt_alloc``
     - rat, freelist
     - In D1, checkpoint ``id`` of thread ``tid`` is saved for the branch
       in ``lane``. Its allocation mask starts with the new tags of the
       lanes after the branch.
   * - ``ckpt_valid``, ``ckpt_seq``
     - rat, recover
     - Live checkpoints and the sequence number of each one's branch.
   * - ``ckpt_restore``
     - recover, rat and freelist
     - Copy checkpoint ``id`` into the speculative maps of ``tid`` and free
       its allocation mask. The checkpoint itself is freed by ``ckpt_free``
       in the same cycle.
   * - ``ckpt_free[t]``
     - recover, rat and freelist
     - Deallocate these checkpoints without freeing registers.
   * - ``copy_commit[t]``
     - recover, rat
     - Copy the committed maps ``cmap[t]`` into the speculative maps.
   * - ``inflight_release[t]``
     - recover, freelist
     - Free every register in thread *t*'s in-flight mask and clear all its
       checkpoint masks.
   * - ``walk_req``, ``walk_req_tid``
     - recover, rob
     - Read one row of the thread's killed-but-kept rows, youngest first.
   * - ``walk_valid``, ``walk_lane[4]``
     - rob, rat and freelist
     - One walked row, lane 0 oldest. The map takes ``prev_tag`` for each
       valid lane, youngest lane last written first, so the oldest lane's
       previous mapping wins. The free list frees each ``new_tag``.
   * - ``walk_pending[t]``
     - rob, recover
     - Thread *t* still has killed rows to walk.
   * - ``head[t]``, ``head_row[t]``
     - rob, commit
     - The oldest row of each thread, only its live, unretired lanes valid.
   * - ``retire_*``
     - commit, rob
     - Lanes of the head row of ``retire_tid`` retired this cycle. A row is
       freed when its last live lane retires.
   * - ``pc_rd_row``, ``pc_rd``
     - commit, rob
     - The PCs of a row, one cycle after the address.
   * - ``retire_map[4]``
     - commit, freelist
     - One lane per retired micro-op with a destination: committed map
       write and shadow push.
   * - ``shadow_room[d]``
     - freelist, commit
     - Free shadow entries in domain *d* after this cycle's pops.
   * - ``harden_seq[t]``
     - commit, freelist
     - The hardening point as it will be at the end of this cycle. The
       shadow queues pop the entries it covers in this cycle, so a
       previous mapping is allocatable from the cycle after its
       micro-op hardens.
   * - ``head_seq[t]``, ``window_empty[t]``
     - commit, schedulers
     - Execute-at-head gating: the oldest unretired sequence number of the
       thread and H equal to R.
   * - ``flush_req[t]``
     - commit, recover
     - Flush thread *t* from ``flush_seq`` for an exception or interrupt.
   * - ``wake[11]`` (``wake_t``)
     - schedulers and cluster, rat and schedulers
     - A wakeup in cycle *w* lets a dependent be selected in *w*+1 and so
       execute in *w*+3. Slots are named ``W_*`` in ``wb_pkg``.
   * - ``err[n]`` (``err_rpt_t``)
     - units, ras and recover
     - Parity error found in an array this cycle.

Relation to the reference documents
-----------------------------------

The rollback model follows *Compiler-Assisted Multiple Instruction Rollback
Recovery Using a Read Buffer* (section 3.2, Error Model and Hazard
Classification): errors are detected within a bounded latency, here twelve
cycles, register state, PC and status are restored, and memory writes are
held until the window closes. Register state is restored by a history
buffer of mappings, the shadow queue, walked in reverse (section 2.3.8,
History buffer), and memory by a delayed write buffer, the store buffer
holding stores until the hardening point and dropping them in one cycle on
a kill (section 2.3.7, Delayed write buffer). The split into on-path and
branch hazards (section 3.3) is reused for repair: branch hazards are
covered by map checkpoints and on-path repair by the same reverse walk over
the reorder buffer.

The rule that an operation with effects outside the core ends retry comes
from *TERPS: The Embedded Reliable Processing System* (sections 3.1,
Checkpointing, and 4.2, Re-execution of instructions). It is enforced by
execute-at-head and by the machine check on a rollback that reaches such an
operation.
