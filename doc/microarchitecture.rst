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
     - Two age-ordered integer queues and their four issue ports. The queue
       (``wb_iq_queue``) is built from the scheduler modules that every
       queue can share: ``wb_iq_bank_write`` (lane steering, entry picks
       and counts), ``wb_iq_wake`` (wakeup match), ``wb_iq_age`` (age
       matrix and select), ``wb_iq_count`` (thread counts) and
       ``wb_iq_par_report`` (payload parity report). The memory and FP
       queues use the same modules.
   * - ``wb_iq_mem``
     - Memory scheduler, two ports, split store-address and store-data
       issue, load report tracking, execute-at-head gating of fences and
       MMIO loads. Its bank images are formed in ``wb_iq_mem_write``.
   * - ``wb_iq_fp``
     - FP scheduler of 32 entries in four write banks, pipes FP0 and FP1,
       divide tracking on FP1. Its bank images are formed in
       ``wb_iq_fp_write``.
   * - ``wb_replay``
     - Load shadows, speculative and hit wakeups of loads, poison broadcast,
       replay rate backoff. The single-micro-op retry state is in
       ``wb_replay_retry``.
   * - ``wb_recover``
     - Sequencing of branch repair, flushes, exceptions, interrupts and
       rollback, the kill bundles and the walk arbitration. Error reports
       are classified in ``wb_recover_err``.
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

A micro-op flagged execute-at-head may be selected only in the cycle after
one in which its sequence number was its thread's head sequence number and
the thread's window was empty. Each entry registers this match, so the head
sequence number never reaches the select. The registered match cannot go
stale, because the head does not move past a micro-op that has not issued,
and a kill of the head removes the entry in the same cycle.

Ready table
-----------

The ready table in ``wb_rat`` holds one ready bit per physical register and,
in builds with load-hit speculation, one poison vector per register. Each
wakeup slot and each allocation lane drives one decoder that all registers
share. The wakeup decoders form a set vector and the allocation decoders a
clear vector, and each register takes its next state from its own bits of
the two vectors. An allocation wins over a wakeup of the same register.
The integer half decodes only the slots in ``WAKE_INT_EN`` and the FP half
only those in ``WAKE_FP_EN`` (``wb_pkg``), because the integer pipes and the
integer divide write only integer registers and the FP divide only FP
registers.

A wakeup replaces the register's poison with the poison of its slot. Only
the slots in ``WAKE_POISON_EN`` (``wb_pkg``) carry poison. These are the
integer, memory and FP pipes. The divide reports and the fill carry none. In
every cycle each register drops the bits of ``poison_clear``. When its held
or incoming poison meets ``poison_kill`` it loses its ready bit and its
poison.

Integer registers have read ports only for the first ``INT_SRC_MAX`` (2)
sources of each lane, because no micro-op names an integer register as its
third source. FP registers are read for all three. Each read compares its
tag with the wakeup slots of the same cycle and applies that cycle's
``poison_clear`` and ``poison_kill`` to the value it returns, so a micro-op
in D1 sees the wakeups, hit reports and poison broadcasts of its cycle.
Without load-hit speculation the poison vectors are not built and every
returned poison is zero.

Integer queues
--------------

Each integer queue has ``IQ_INT_DEPTH`` entries in ``IQ_INT_BANKS`` (4)
banks of equal size, and every entry has one write port, driven by its bank.
Banks are ranked by free entries, most first and the lower index on a tie.
In D2 the *n*-th valid lane of a group goes to the bank of rank *n*, and the
bank writes its lowest free entry through the entry's row clock gate. The
ranks and the two counts below are registered from the entries held after
the cycle's writes and frees (``wb_iq_bank_write``).

The queue gives D0 two counts. ``o_free_entries`` is the number of free
entries. ``o_free_cnt`` is the room of the bank fill order, the sum over the
banks of min(*f*\ (*b*), *m* + 1), where *f*\ (*b*) is the number of free
entries of bank *b* and *m* the smallest of them. Because lanes always go
to the banks with the most free entries, any sequence of groups whose lanes
add up to no more than the room can be written, and the room equals the
free entries while no two banks differ by more than one.

D0 lets a group put one lane into a queue when the free entries exceed the
lanes that D1 and D2 hold for that queue. The lane goes to the bank with
the most free entries, which has one while any entry is free, and a single
write lowers the room by at most one, so the groups behind it still fit.
Two or more lanes for one queue need the room. A queue with a free entry
that no earlier group has claimed therefore always takes the first lane of
a group.

.. list-table:: Integer queue entry
   :header-rows: 1
   :widths: 24 18 58

   * - Field
     - Written
     - Use
   * - ``valid``
     - every cycle
     - Entry holds a micro-op.
   * - ``tid``, ``seq``, ``cls``, ``src[2]``, ``dst``, ``fast``,
       ``at_head``
     - D2
     - Kill compare, port request, wakeup compare and the select-cycle
       wakeup. Kept with the entry because the select cycle reads them.
   * - ``rob``, ``ctrl``, ``imm``, ``pc``, valid bits, ``parity``
     - D2
     - Payload, read through the grant of the previous cycle only.
   * - ``ready[2]``, ``poison[2]``
     - every cycle
     - Source state, set by wakeups and by the write, poison cleared by
       ``poison_clear``, both cleared by ``poison_kill``.
   * - ``head_hit``
     - every cycle
     - Registered execute-at-head match.
   * - ``held``
     - every cycle
     - Selected with poison, not yet issued clean or cancelled.
   * - ``cancels``
     - every cycle
     - Cancels of this micro-op, saturating at 2.

Integer micro-ops read at most two registers, so the queues hold two source
tags and issue ``src_valid[2]`` as zero. Parity covers the issue packet and
the two flags, and is checked on the word read in the cycle after select.
A source compares its tag with every slot of ``WAKE_INT_EN``, including
``W_FP0`` and ``W_FP1``, which carry the integer results of FP compares,
moves and conversions. Builds without FP leave those two slots out, because
they never fire there. A source whose ``src_valid`` is 0 stays ready and
holds no poison.

``wb_iq_wake`` forms what depends on a slot alone once per slot and shares
it with every source of the queue: the slot's valid bit qualified by the
integer domain, its poison less ``poison_clear``, and whether its poison
meets ``poison_kill``. Each source then keeps only the compare of its
register index with each slot and an and-or of the values of the slot it
matches. A decoded vector per slot, one bit per physical register and
shared by all entries, is not used. Reading a source's bit out of it takes
a multiplexer as wide as the register file for every source, and the
poison would need a vector per register as well, so it is larger than the
compares (see Integer scheduler area in the physical design document).

A selected micro-op broadcasts the union of its source poisons. A multiply
broadcasts that union as it stood at select, less the bits cleared since.
A micro-op whose poison is clean after the cycle's ``poison_clear`` frees its
entry at select. One selected with poison is held. The entry stays valid and
does not request while the micro-op moves through the payload and packet
stages. When a bit of its poison meets ``poison_kill`` in the select or
payload cycle, the micro-op stops there. In the issue cycle it still
issues, and ``o_iss_cancel`` follows in the next cycle. In each case the
source with the killed bit loses its ready bit and the entry waits for a new
wakeup. A held micro-op frees its entry in the cycle its poison clears, or
in its issue cycle when no kill meets it there.

Each entry counts its cancels up to two. An entry cancelled twice does not
request while any source poison is set, so it issues only after the load
reports have cleared the poison. A divide that is cancelled in any stage
frees the ALU/MUL/DIV port, because the cluster never reports it.

A 1-cycle pipe reports its packet in the cycle of that packet's cancel.
``wb_top`` keeps the thread, ``seq`` and part of each port's last packet and
drops a completion or branch resolution that names the packet cancelled in
that cycle, before the reorder buffer, the error classifier and
``wb_recover`` see it. Without this, the cancelled copy marked the entry
done, it retired ahead of its reissue, and the reissue's resolution then
killed already retired micro-ops.

Memory scheduler
----------------

``wb_iq_mem`` holds ``IQ_MEM_DEPTH`` entries (32, or 12 in the reduced
build) and feeds ports MEM0 and MEM1. Both ports take every memory class.
MEM0 selects the oldest ready entry and MEM1 the oldest of the rest, so an
entry issues at most one packet per cycle. The issue pipeline is the same as
in the integer queues: select in *s*, payload read and parity check in
*s* + 1, packet register in *s* + 2. The execute-at-head match is
registered per entry as in the integer queues, and an entry marked MMIO by
its report uses the same match.

A store is written once and issues as two parts. The address part reads
every valid source except ``src[1]``, and the data part reads ``src[1]``
only. Each part becomes ready on its own sources, and when both are ready
the address part goes first. The packet carries the part in ``part`` and
only that part's sources in ``src_valid``. The entry is freed in the cycle
its second part issues without a cancel.

A load stays in its entry after issue until its LSU report, four cycles
later. A per-port ring of four slots, indexed by the poison slot counter of
``wb_replay``, records which entry issued a load in each cycle, so the
report finds its entry without a search. The report acts on the entry as
follows.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Report
     - Entry
   * - ``LSU_HIT``
     - Freed.
   * - ``LSU_MISS``, ``mmio`` clear
     - Freed. The load completes through ``i_lsu_fill``.
   * - ``LSU_BANK``
     - Ready again with its sources still ready, so the load replays itself.
   * - ``LSU_MISS``, ``mmio`` set, first time
     - Kept and marked MMIO, which makes it execute-at-head.
   * - ``LSU_MISS``, ``mmio`` set, entry already marked MMIO
     - Freed. The load completes through ``i_lsu_fill``.

A fence is execute-at-head from dispatch, as is any micro-op with
``nonretry`` set, and its entry is freed when it issues without a cancel.

Writes do not pass through a four-way lane multiplexer per entry. The
entries are interleaved over four banks (entry *e* is in bank *e* mod 4),
and the banks are steered and counted by ``wb_iq_bank_write`` as in the
integer queues. The *n*-th valid lane goes to the bank of rank *n*, and
each bank writes its lowest free entry. An entry is held while it is
valid or its micro-op is in the payload or packet stage. As in the FP
queue, the pick, the ranks and the counts read the held entries and writes
of the previous cycle, so an entry freed by an issue, a report or a kill is
counted one cycle late and written again two cycles after it leaves at the
earliest. This keeps the select and the LSU report out of the room flops.
The entry picked by a D2 lane that a kill drops is also counted as taken
for that one cycle, which keeps the kill compare out of them too.
The queue reports ``o_free_entries`` and the room ``o_free_cnt`` to D0,
which uses them as it uses the integer queues' counts, so a single memory
micro-op needs only a free entry.

Each source compares its tag only with the wakeup slots that can write its
register file. The address source ``src[0]`` skips ``W_FDIV``, because the
FP divider writes only FP registers. The store data source ``src[1]`` takes
every slot. ``src[2]`` names only FP registers, so it skips the integer
ports, and without the FP domain it is never valid and is not stored. A
build without the FP domain also drops ``W_FP0``, ``W_FP1`` and ``W_FDIV``
from every source. A slot whose poison
meets ``poison_kill`` in its own cycle wakes nothing, and poison is taken
only from the slots of ``WAKE_POISON_EN`` (``wb_iq_wake`` with
``KILL_DROP`` set). The D2 write applies the cycle's wakeups, poison kills
and clears to the sources it writes, as the entry update does for entries
already held, so no wakeup or kill is lost between the ready table read
and the write.

Every stage applies the kills of its cycle: a killed entry is freed, a
killed select or payload stage is dropped, and a killed packet is not
issued. An entry that is selected, in its payload stage or in its packet
stage is not written by a new micro-op, even if a parity drop freed it.

One parity bit covers every field of an entry, the payload together with
the fields that wakeup and select read (sources, destination, thread,
sequence number, class, ROB index and ``at_head``). It is checked at the
payload read of each part. A failing word is not issued, its entry is
freed, and ``ES_IQ_PAYLOAD`` is reported in the cycle the packet would
have left, with index ``{2'd2, port, entry}``.

FP scheduler
------------

``wb_iq_fp`` holds 32 entries in four banks of eight (bank *b* holds
entries 8\ *b* to 8\ *b* + 7). Each bank has one write bus, so an entry
is written from one source and no entry carries a multiplexer over the
four rename lanes. Steering, picks and counts come from
``wb_iq_bank_write`` as in the integer queues. The entries it treats as
held are registered from the previous cycle's valid entries and writes,
and that cycle's frees are left out to keep the select path away from
them, as is the kill of a D2 lane, whose picked entry counts as taken for
one cycle. The counts can therefore read low for one cycle, and an entry is
written again two cycles after it leaves at the earliest. The queue
reports ``o_free_entries`` and the room ``o_free_cnt`` to D0, so a single
FP micro-op needs only a free entry.

FP0 selects the oldest ready micro-op of any class but ``CL_FDIV``, then
FP1 the oldest of the rest, so the oldest ready micro-op always issues. The
payload is read and checked one cycle after select, and the packet leaves
from a register in the next. A micro-op of fixed latency broadcasts its
destination on ``W_FP0`` or ``W_FP1`` one cycle after its packet, three
after its select, so a dependent issues four cycles after it. The broadcast
carries the OR of the entry's source poison, and it is dropped when the
packet is cancelled or a kill covers the micro-op. Source 0 can name
either register file, so it is compared with every wakeup slot. Sources 1
and 2 are always FP registers and are compared only with the slots in
``WAKE_FP_EN``, which leaves out the integer ALU, multiply and divide
slots. Poison is taken only from the slots in ``WAKE_POISON_EN``,
because the divide reports and the fill carry none. As in the memory
queue, a slot whose poison meets ``poison_kill`` in its own cycle wakes
nothing (``KILL_DROP``), so a source takes its ready bit and poison from
the matching slot alone. Unused source fields take no wakeup and no
poison, since they may hold any tag.

The execute-at-head match is registered per entry, as in the memory
queue, so an execute-at-head micro-op is selected one cycle after its
thread's head and empty window first name it.

A divide holds FP1 from its select. The hold ends in the cycle of its
``W_FDIV`` report, so FP1 can select in that cycle, and it ends early when
the divide is dropped at payload read, when its packet is cancelled, or
when a kill covers it.

A selected entry stays in the queue until the poison of all its sources is
clear. A poison broadcast that meets it at select or payload read drops it
there, and one that meets its packet cancels the packet in the next cycle.
Each such drop or cancel re-arms the entry and counts in its 2-bit cancel
count. From a count of two, a source counts as ready only once its poison
is clear, so the micro-op waits for the load's hit report or its refill.
With ``LOAD_SPEC_EN`` = 0 the poison flops, cancel counts and issued bits
are generated out and an entry is freed at select.

One parity bit covers the whole entry: the payload, and the fields that
wakeup and select read (sources, destination, thread, sequence number,
class, ROB index and ``at_head``). A word that fails its parity check at
payload read is not issued and its entry is freed. ``ES_IQ_PAYLOAD`` is
reported in the cycle the packet would have left, with index
``{2'd3, port, entry}``.

Load-hit speculation
--------------------

``wb_replay`` runs a free-running 2-bit slot counter. A load issued on
memory port *m* in cycle *c* owns poison bit ``4*m + (c mod 4)`` until its
report in *c* + 4, which concerns the same bit. While speculation is on, the
load's destination is broadcast on ``wake[W_MEM0+m]`` in *c* + 1, with its
own bit ORed with the poison its sources still had at issue. A dependent
selected in *c* + 2 issues in *c* + 4, the load-to-use latency, which is the
report cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event in cycle *t*
     - Broadcast in *t*
   * - Report ``LSU_HIT`` of a speculative load
     - ``poison_clear`` of its bit. Holders keep their ready bits.
   * - Report ``LSU_MISS`` or ``LSU_BANK`` of a speculative load
     - ``poison_kill`` of its bit.
   * - Cancel of a speculative load's own packet
     - ``poison_kill`` of its bit. Its wakeup, due in the same cycle, is
       not sent.
   * - Kill of a speculative load before its report
     - ``poison_clear`` of its bit, since every holder is younger and
       killed too.
   * - Report ``LSU_HIT`` of a non-speculative load
     - ``wake[W_MEM0+m]`` with poison 0.

Every holder of a bit reacts to ``poison_kill`` in the same cycle. A
scheduler entry clears the source's ready bit and poison and waits for a
new wakeup. A micro-op in its select or payload stage is dropped and stays
in its entry. A packet issued in the kill cycle is cancelled with
``o_iss_cancel`` in the next cycle and its entry stays. A wakeup whose
poison meets the same cycle's ``poison_kill`` wakes nothing. A store part
or fence entry is freed at issue, because every poison bit a packet can
carry is resolved in its issue cycle (assertion ``a_poison_resolved``).

Each entry counts its cancels, that is drops in select or payload and
cancelled packets, in two bits. After two cancels the entry is not selected
while the sources of the part carry any poison, so it waits for the hit
report's clear or for the fill.

A cycle with a non-zero ``poison_kill`` is a replay. ``wb_replay`` counts
replays in fixed 256-cycle intervals, and when the count of an interval
reaches ``REPLAY.limit`` it turns speculation off for ``REPLAY.backoff``
x 16 cycles and restarts the count. The loads in flight keep counting, and
a count that reaches the limit while speculation is off reloads the off
counter. The trip is not held until speculation is back, because it would
then turn speculation off again after one cycle. A limit or backoff of 0 leaves
speculation on. Each replay is also reported to ``wb_ras`` for
``CNT_REPLAY``.

The records of loads in flight keep a reset valid bit per port and slot.
The rest of a record is written only by a load issue, behind a row clock
gate, and is read only while the record is valid. The speculative wakeup of
a load is dropped by a kill through the kill compare of its own record,
which is the record of the previous slot, so the wakeup keeps no copy of the
thread and sequence number.

Speculation is decided per load at issue. A load issued while speculation
is off, or three cycles after a non-speculative load of the same port,
is non-speculative. It owns no poison bit and wakes its dependents on its
hit report, so a dependent issues in *c* + 7. The second rule keeps a
non-speculative hit wakeup and a speculative wakeup from meeting on one
slot when speculation comes back on.

In the build without load-hit speculation (``LOAD_SPEC_EN`` = 0) every load
is non-speculative, and the poison registers, cancel counts, cancels and
rate counter of both units are not generated. The poison signals stay at
their full width and are 0.


Retire and hardening
--------------------

``wb_commit`` retires from one thread a cycle, alternating when both can
retire, up to four lanes from the head row of that thread. It retires whole
instructions only and stops at a lane that is not done, has an exception,
a result error or an entry parity error. It also stops when a shadow queue
lacks room after the same cycle's pops, and retires nothing of a thread with
a pending interrupt. A thread retires nothing in a cycle in which it has a
kill, whether or not the kill covers the head. The retire select then takes
the head lanes without the kill compare (``o_head_live`` and ``o_head_bad``
of ``wb_rob``), which keeps that compare off the retire path. The head
sequence number that the schedulers compare for execute-at-head is taken
from the same lanes, because a scheduler drops a killed entry in the kill
cycle anyway.

Each thread keeps a retire point R and a hardening point H. R is the
sequence number of the youngest retired micro-op. A 12-stage delay line
carries R, and H takes its last stage, so a micro-op retired in cycle *r*
hardens at the end of *r* + 12. An error report holds H (see Errors, retry
and rollback), so a report in the last cycle of the window still finds the
micro-op unhardened. The window of a thread is every micro-op with H < seq <= R, and
it is empty when H equals R.

The shadow queue of each domain pops from its head while the head entry is
a hole or has hardened, and each pop frees the entry's previous mapping.
At four retires a cycle the queue holds exactly 48 entries, and the pop of
a cycle makes room for the push of the same cycle. Whether H holds in a
cycle is known late, so the pop run is formed from registers for every
combination of held and advanced hardening points, and the hold only
selects one of them.

Retire limits its lanes by the room with no point held, which comes from
registers. In every cycle the eight rows from the head are compared with
the value that H takes in the next cycle (``o_harden_ahead``, the trimmed
stage 11 of the delay line), and the next cycle takes the four results
that follow its own head from a registered pop count. Rows at or past the
count are never taken, because a push of the same cycle may write them.
This room never exceeds the exact one, and it is exact unless a row
pushed in the previous cycle is already a hole. In a cycle with a hold,
retire goes ahead only if the room with the held points still takes four
entries. The hold of that check (``o_room_hold``) is a superset of the
real one that needs no kill compare: it counts any result error at the
head of a thread whose window is not empty, which covers an escalation.

Each thread also keeps its window in ``wb_commit_window``, a ring of 16
retire groups written from the retire trace. A group holds the first
sequence number, the lanes, each lane's PC, FP flags and non-retryable bit,
and the thread's FP flags before the group. A group leaves when its last
micro-op hardens. Retire of a thread stops while its ring has fewer than
two free groups, which happens only when errors hold H for a long time.
Only a push writes a group's record and PCs, so each group sits behind its
own row clock gate. The lane valid bits are kept apart in plain flops,
because a trim rewrites them in every group. The flags that a rollback
restores are formed once, for the group found at the cut.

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
   * - Retry, rebuild
     - head
     - committed-map copy, refetch at the head PC
     - in-flight mask
   * - Rollback to X
     - X, retired ones included
     - shadow walk in ``wb_freelist``, then committed-map copy
     - in-flight mask, then each walked new mapping
   * - Machine check
     - H + 1
     - none, check-stop
     - in-flight mask
   * - Ordering violation
     - first micro-op of the load's instruction
     - reverse reorder-buffer walk, refetch at the load's PC
     - each walked new mapping

A checkpoint copy reads the checkpoint array in the report cycle *t*,
checks its parity in the kill cycle and writes the maps at the end of that
cycle, so the thread's next D1 group, which cannot come before *t* + 3,
reads the repaired map. The released mask reaches the free register queue
in *t* + 1, so D0 sees the registers in *t* + 2.

The kill of a checkpoint copy keeps the killed rows with the thread, marked
for a walk, because the checkpoint is known good only in the kill cycle. A
good checkpoint drops the marks in *t* + 2 (``i_walk_drop`` of
``wb_rob``), and the rows return to the pool at its end. The reorder
buffer counts the rows that hold marks only in *t* + 1, so the free-row and
thread-row counts that D0 reads in *t* + 2 already exclude them, and T2
holds on a wrong path that filled the buffer or the thread's cap.

A checkpoint that fails its parity check is not written into the maps. It
is logged as a corrected error (``ES_CKPT``), and the thread walks the kept
rows from *t* + 2 as after a mispredict without a checkpoint. The kill
cycle has already released the checkpoint's allocation mask, so the walk
writes the previous mappings into the speculative map but frees only the
new mappings of lanes older than that kill, which an older walk event can
add. No flush and no refetch follow.

A group that reaches D2 in a kill cycle still writes its row, because its
map writes in D1 are already done. Under a kill that keeps rows its lanes
are marked for the walk, and the walk starts at that row.

A walk keeps the killed rows with the thread. The single walk engine reads
one row a cycle, youngest first, alternating between threads that have rows
to walk. The thread does not rename until its walk is finished.

Per thread, the older of two events wins, and an event older than the
running recovery replaces it. A good checkpoint copy or a committed-map
copy ends a walk, because the copy repairs the whole map and releases every
register that the unwalked rows hold. An older walk, or a bad checkpoint,
continues from where the running walk is. A younger event is dropped, because its micro-op is already
killed.

A branch resolution is taken only in a cycle in which the reorder buffer
takes the completion on ALU/BR, which comes with it and names the same
micro-op. The completion is taken only for a live entry of that thread,
row count and lane, and not for a packet cancelled in the same cycle, so a
resolution of a cancelled, killed or retired branch is dropped with it and
nothing is logged or counted.

An ordering violation finds the first micro-op of the load's instruction
from the ``inst_end`` flags of the load's row, which the reorder buffer reads
in the report cycle. A lane ahead of the load that is no longer live has
retired and is read as an instruction end, so that a flipped ``inst_end``
in a retired entry cannot move the refetch into retired code. The retire port of the PC array is busy in every cycle,
so the reorder buffer keeps a second copy of the PC array for this lookup,
and its read data gives the refetch PC in the kill cycle.

Errors, retry and rollback
--------------------------

Error reports are registered in ``wb_recover_err`` and classified in the
next cycle against the registered H and R and the thread's next allocation
sequence number. The oldest late report of a thread is found by its
distance from H in a balanced tree of compares over the eight ports, three
levels deep. The classifier asks ``wb_recover`` for a rollback, a flush
at the head or a machine check per thread. ``wb_recover`` registers the
command, so the kill and ``i_rb_start`` of the free list come two cycles
after the report. No thread retires in the classification cycle, so a
report for a micro-op that retires in the report cycle finds it in the
window. A report that names a micro-op at or after the running rollback's
target, or one that is not retired, starts no rollback.

A report holds the hardening point of the threads it names from the report
cycle until the rollback start has trimmed the delay line, so a report in
the last cycle of a window still catches its micro-op. H of a thread in
check-stop is never held, because such a thread has no store left to
release and its shadow entries are holes. An error that persists after its
thread stopped therefore does not hold the other thread's hardening.

A result error in the head instruction is handled by ``wb_replay_retry``.
The first failure flushes the instruction at the head and refetches it, and
the thread then runs in single-step mode. From the refetch on, rename
offers only the lanes up to the first instruction end of the thread's
decode queue. Once that instruction has been taken, the thread is blocked
at rename until its next retire or a kill, so the retried instruction is
issued alone. The retry state ends at the thread's next retire, because the
retried instruction is the oldest. A second failure before that rolls the thread
back to H + 1, and the state then lasts until the failing instruction's PC
retires again, since the rolled-back window retires first. Any result error
at the head of that thread before then is a machine check. A result error on
a non-retryable micro-op is a machine check.

A speculative-map or reorder-buffer entry parity error sets a rebuild
request. The thread retires nothing more, and the next micro-op at the
head is flushed with reason rebuild and refetched, which copies the
committed map into the speculative map and releases the in-flight mask.

A non-retryable micro-op issues only at the head of its thread with the
window empty, and nothing enters the window while it stays at the head.
With a non-empty window it has not issued, so the rebuild flushes it like
any other micro-op. With an empty window it may have issued, so it retires
alone despite the pending rebuild, and the flush falls on the next head
micro-op. One that raised an exception had no side effect and is flushed.
An entry parity error on a non-retryable micro-op is a machine check. A checkpoint parity error needs no rebuild, because the walk
replaces the checkpoint (see Recovery).

A thread with no reorder-buffer row has no head to flush, and its
speculative map then equals its committed map. When a rebuild request
finds the thread so, ``wb_recover`` holds the thread's rename for two
cycles, the time a group in D0 or D1 needs to reach the row count, and if
the thread still has no row, copies the committed map into the speculative
map without a kill. The requests of the next two cycles, which the
classifier made from the map before the copy, are ignored. The pending
flush at the head stays, so the thread's next head micro-op is flushed
with reason rebuild.

A committed-map error is a machine check of its thread, and a free-list or
shadow-queue error one of both threads. The kill of a machine check starts
at H + 1, so the store buffer drops the thread's unreleased stores, and
``i_ckstop`` goes to the free list in the same cycle. On entry to
check-stop the thread's in-flight registers return to the free list, an
unfinished walk is abandoned and the thread's shadow entries become holes.
Only its committed and shadow registers stay allocated until reset, so the
other thread never runs out of registers. A register freed by a walk step
in the cycle before the check-stop is also kept as a stopped register,
which the design review lists as open.

A rollback to micro-op X stops the thread's rename and retire and kills its
in-flight micro-ops. In the start cycle ``wb_commit`` trims the retire
point and every delay-line stage to X - 1, so H advances no further than
X - 1 while the walk runs, and ``wb_freelist`` marks the thread's shadow
entries at and after X as held and turns them into holes (see Shadow queue
and walk buffer). In the same cycle the window ring looks X up for the
refetch PC, the FP flags to restore and the non-retryable check, and drops
the lanes at and after X. A retired non-retryable micro-op at or after X
turns the rollback into a machine check (``ES_ROLLBACK_NR``). When
``o_rb_done`` arrives, ``wb_recover`` copies the committed map into the
speculative map and sends the refetch kill in the next cycle. A shared
error on a thread with an empty window rolls back nothing retired, so it
becomes a flush at the head with reason rollback.

A late report can name a micro-op inside a multi-micro-op instruction, but
fetch restarts only at an instruction's PC. The window therefore also names
the first micro-op of the instruction at the cut, which is in the same
retire group because retire never splits an instruction. When it is older
than X, ``wb_recover`` extends the rollback to it in the next cycle as an
older rollback, and holds H in that cycle as well, because the start cycle
trimmed the delay line to X - 1.

An older rollback of a thread whose walk is still running extends that
walk. Its start cycle trims the delay line again, the entries not yet
walked stay held, the older entries join them, and ``o_rt_rollback`` rises
again with the older micro-op. A walk ends only when no held entry is left
and no extension came in that cycle, and the refetch waits for that end.

The window keeps each retired micro-op's own FP flags beside the flags
saved before its retire group. A rollback into the middle of a group
restores the saved value ORed with the flags of the group's older,
surviving micro-ops.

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
   * - Shadow queue or walk buffer
     - ``ES_SHADOW``
     - ``{fp, walk, entry}``, thread known (the thread named by the
       entry). ``walk`` is set for an entry held by the walk buffer.
   * - Reorder-buffer entry
     - ``ES_ROB``
     - ``{row, lane}``, thread known
   * - Scheduler payload
     - ``ES_IQ_PAYLOAD``
     - ``{queue, port, entry}``, thread unknown
   * - Result error, in flight or late
     - ``ES_RESULT``
     - completion port, thread known
   * - Result error that ends in a machine check at the head
     - ``ES_RESULT``, logged by ``wb_commit``
     - ``{row, lane}`` of the head, thread known
   * - Report naming a hardened or unknown micro-op
     - ``ES_UNKNOWN_TAG``
     - completion port, thread known
   * - ``i_cluster_err``
     - ``ES_CLUSTER``
     - 0, thread unknown
   * - Rollback reaching a retired non-retryable micro-op
     - ``ES_ROLLBACK_NR``
     - low eight bits of the rollback target, thread known


Shadow queue and walk buffer
----------------------------

Each domain keeps one array of 48 rows in flops. The shadow queue is a
circular buffer over it with a head, a tail and a count, and the walk
buffer is a set of rows of the same array marked by a held bit per row. A
row therefore moves into the walk buffer without being copied, and the
shared capacity of the two is the number of rows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Register
     - Meaning
   * - row data, parity
     - Thread, sequence number, architectural register, previous and new
       mapping, and even parity over them. Written only by a push, through
       a clock gate per row whose enable is decoded once from the tail
       pointer. Not reset. The rows are interleaved over four banks by
       index, so the four rows that a push, the pop lanes or the walk
       lanes touch are one row of each bank. Each bank has one 12-to-1
       read multiplexer per port and no write multiplexer.
   * - ``live_r``
     - The row is in the shadow queue (between head and tail).
   * - ``hole_r``
     - The row pops without freeing its previous mapping.
   * - ``held_r``
     - The row is in the walk buffer and has not been walked.
   * - ``head_r``, ``tail_r``, ``count_r``
     - Shadow queue pointers and its number of rows, holes included.
   * - ``walk_r``
     - Scan pointer of the walk. No held row lies between it and the
       oldest row of the queue in age order.

A rollback start of thread *t* compares the sequence number of every live
row of the thread that is not a hole with the target X, one comparator per
row against the one broadcast value. Every matching row gets its hole and
held bits set at the end of the cycle. The holes pop at the head like any
other hole, so the other thread keeps popping and retiring, but a row that
has popped keeps its contents until it is walked, because the tail never
passes a held row. The room given to ``wb_commit`` is

   48 − count − lag + popped rows ahead of the first held row,

where lag is the number of rows from the scan pointer to the head when the
pointer is behind the head. A held row is thus counted as used until it is
walked, whether or not its hole has popped.

The walk reads four rows a cycle from the scan pointer onward, in age
order, and restores every held row among them. Rows that are not held are
passed over, so a walk of up to 48 rows ends within 12 cycles of its last
start. A row of either thread may be walked in the same cycle, so both
threads walk at once. In a cycle with a start the scan stops at the head,
so a row extracted in that cycle is never passed over, and the pointer
moves back to the head when a newly extracted row lies before it.

The walk runs oldest first. Each thread keeps, per architectural register
of each domain, the sequence number of the oldest entry restored so far. A
walked entry writes its previous mapping into the committed map only if it
is older than that entry, so the oldest entry's previous mapping is left,
as after a reverse walk, and the extension of a walk by an older X needs no
reordering. Every walked entry frees its new mapping, allocatable two
cycles later. The per-register state is cleared in every cycle in which the
thread has no held row.

``o_rb_busy[t]`` is registered and set while thread *t* has a held row.
``o_rb_done[t]`` is set for one cycle after the cycle in which the last
held row of *t* was walked, or after a start that held nothing, provided
that no start of *t* came in that cycle. A check-stop pulse clears the held
bits of the thread, turns its live rows into holes and masks its walk
lanes of that cycle, so the registers of the dropped rows stay allocated.
The same pulse turns a retire push of the thread in that cycle into a hole.

A start of thread *t* must not come in a cycle in which thread *t* retires,
and thread *t* must not retire while ``o_rb_busy[t]`` is set. Assertions in
``wb_freelist`` check both. The timing of a walk is given in the following
table for a rollback that starts in cycle *s*.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Event
   * - *s*
     - ``i_rb_start[t]``, rows at and after X become holes and held at the
       end of the cycle
   * - *s* + 1 to *s* + 12
     - walk, four rows a cycle per domain, ``o_rb_busy[t]`` set
   * - at most *s* + 13
     - ``o_rb_done[t]``, the committed map is final

Every start of another thread during the walk can add one cycle, and a
start with the scan pointer moved back to the head can add up to 12. For
T3, a report in cycle *r* starts the rollback in *r* + 2 (see Errors, retry
and rollback), so the walk of a full window ends by *r* + 15 and leaves
five cycles for the map copy and the refetch.

Every reorder-buffer entry carries three check bits from rename, stored in
its row beside the payload.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check bit
     - Content
   * - mapping parity
     - Even parity over ``dst_valid``, ``dst_fp``, ``dst_arch``,
       ``new_tag`` and ``prev_tag``. Checked at the head and in walks.
   * - control parity
     - Even parity over ``inst_end``, ``nonretry``, ``exc`` and ``cause``.
       Checked at the head.
   * - nonretry copy
     - A second copy of ``nonretry``. A mismatch is an entry error.

An entry that fails any of them at the head does not retire, and the thread
is flushed at its head and its committed map copied, so a flipped mapping
never reaches the committed map and a flipped control bit never raises a
trap or splits an instruction. When the control parity fails, the copy gives
``nonretry``, because a single flip leaves it intact, so an entry that may
have issued at the head is still machine-checked. A walk checks only the
mapping parity, because it reads no control field. The payload also holds
``valid``, ``done`` and ``cls``, which nothing reads (the status flops hold
valid and done), so synthesis removes them and they need no check.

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
       A shadow pop or walk free is allocatable two cycles later. The
       post-retire walk runs oldest first (see Shadow queue and walk
       buffer). A checkpoint mask that is not live keeps stale bits.
   * - ``wb_rob``
     - Each thread keeps its oldest reported exception (sequence number,
       cause, trap value) in one register rather than in the entries. Rows
       are written through a per-row clock gate. A row emptied by retire
       returns to the pool one cycle later.
   * - ``wb_iq_mem``
     - A parity error in the payload read drops the micro-op and frees its
       entry, and the report is sent in the cycle the packet would have
       issued. A store entry offers its address part before its data part.
   * - ``wb_iq_int``
     - In each queue the ALU-only port selects first and the shared port
       takes the oldest of the rest, so the oldest ready micro-op always
       issues. A payload parity error is reported in the cycle the packet
       would have issued, even when a kill covers the entry.
   * - ``wb_iq_fp``
     - A kill is applied in every stage: entry, select, payload read,
       packet and the wakeup one cycle after it. The cancel count
       saturates at two and is cleared when the entry is written. A payload
       parity error is reported in the cycle the packet would have issued,
       even when a kill covers the entry. The payload stage takes the
       selected word from the entry, which is not rewritten before then
       because a freed entry is written one cycle later at the earliest.
   * - ``wb_commit``
     - A trap is requested one cycle after its thread is ready, because the
       request first takes the PC read port. Kill and trap leave two cycles
       after the thread became ready. An exception is taken from any micro-op
       of the head instruction once the micro-ops before it are clean. An
       interrupt waits while a non-retryable micro-op is at the head.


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
       read them or ``walk_drop`` clears them. It is set for a walk and for
       a checkpoint copy.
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
   * - ``ckpt_read``
     - recover, rat
     - Read checkpoint ``id`` of ``tid``, in the cycle of a mispredict
       report, for a restore in the next cycle.
   * - ``ckpt_restore``
     - recover, rat and freelist
     - Copy checkpoint ``id``, read in the cycle before, into the
       speculative maps of ``tid`` and free its allocation mask. The
       checkpoint itself is freed by ``ckpt_free`` in the same cycle.
   * - ``ckpt_bad``
     - rat, recover
     - The restore of this cycle failed its parity check, so the maps were
       not written.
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
   * - ``walk_valid``, ``walk_seq``, ``walk_lane[4]``
     - rob, rat and freelist
     - One walked row, lane 0 oldest, and the sequence number of its lane
       0. The map takes ``prev_tag`` for each valid lane, youngest lane last
       written first, so the oldest lane's previous mapping wins. The free
       list frees each ``new_tag`` that ``walk_free`` allows.
   * - ``walk_free[4]``
     - recover, freelist
     - The walked lane's new mapping is still allocated. It is clear for a
       lane at or after the kill of a bad checkpoint, whose mask has
       released it.
   * - ``walk_pending[t]``
     - rob, recover
     - Thread *t* still has killed rows to walk.
   * - ``walk_drop[t]``
     - recover, rob
     - Clear every walk mark of thread *t*, after a good checkpoint copy.
       The free-row and thread-row counts of ``wb_rob`` in this cycle already
       exclude the rows that hold marks only.
   * - ``alubr_live``
     - rob, top
     - The completion on ALU/BR names a live entry and is not cancelled or
       killed in this cycle. A branch resolution is taken only with it.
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
   * - ``harden_cur[t]``, ``harden_nxt[t]``, ``harden_hold[t]``
     - commit, freelist
     - The hardening point as registered, the value it takes at the end
       of this cycle if not held, and the hold of this cycle. Both values
       are flops, and the hold only selects between them. The shadow
       queues pop the entries that the point at the end of the cycle
       covers, so a previous mapping is allocatable from the cycle after
       its micro-op hardens.
   * - ``rb_start[t]``, ``rb_seq[t]``
     - recover, commit and freelist
     - Start a rollback of thread *t* to X (``rb_seq``), or extend the
       running one. The shadow entries at and after X join the walk
       buffer, and the delay line is trimmed to X - 1.
   * - ``ckstop[t]``
     - recover, freelist
     - Thread *t* enters check-stop in this cycle, a one-cycle pulse with
       its kill.
   * - ``rb_busy[t]``, ``rb_done[t]``
     - freelist, recover
     - Thread *t* has walk-buffer entries left, and its walk ended (one
       cycle, the committed map is final).
   * - ``head_seq[t]``, ``window_empty[t]``
     - commit, schedulers
     - Execute-at-head gating: the oldest unretired sequence number of the
       thread and H equal to R.
   * - ``flush_req[t]``
     - commit, recover
     - Flush thread *t* from ``flush_seq`` for an exception or interrupt.
   * - ``wake[11]`` (``wake_t``)
     - schedulers and cluster, rat and schedulers
     - A wakeup in cycle *w* lets a dependent be selected in *w* + 1 and so
       execute in *w* + 3. Slots are named ``W_*`` in ``wb_pkg``.
   * - ``err[n]`` (``err_rpt_t``)
     - units, ras and recover
     - Parity error found in an array this cycle.
   * - ``poison_kill``, ``poison_clear`` (``poison_t``)
     - replay, schedulers and rat
     - Poison bits cancelled or resolved as hits in this cycle (see
       Load-hit speculation).
   * - ``poison_slot`` (``poison_slot_t``)
     - replay, iq_mem
     - The report slot of this cycle, *c* mod 4.
   * - ``mem_iss_poison[m]``
     - iq_mem, replay
     - Poison of the sources of the packet on memory port *m*.
   * - ``evt_replay``
     - replay, ras
     - A replay in this cycle, counted in ``CNT_REPLAY``.
   * - ``err_act[t]`` (``err_act_t``)
     - recover_err, recover and commit
     - Classified error of thread *t*: rollback to ``seq``, flush at the
       head with ``reason``, or machine check.
   * - ``head_err[t]``, ``retry[t]``, ``escalate[t]``
     - commit, replay_retry
     - A result error in the head instruction, and the action of the retry
       state for it.
   * - ``refetch[t]``, ``refetch_pc``
     - commit, recover
     - The head PC of a retry or rebuild flush, one cycle after its kill.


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
