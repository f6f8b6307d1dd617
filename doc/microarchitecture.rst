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
       lists (``wb_rob_list``), completion status, the row RAM and its read
       port per thread (``wb_rob_read``), the PC arrays (``wb_rob_pc``) and
       the oldest-exception record (``wb_rob_exc``).
   * - ``wb_iq_int``
     - Two age-ordered integer queues and their four issue ports. The queue
       (``wb_iq_queue``) holds the entries, their wakeup, the bank writes
       and the select. The lane images, formed once for both queues, are
       in ``wb_iq_queue_write`` and the payload read, parity check and
       packet register in ``wb_iq_queue_issue``. It is built from the
       scheduler modules that every queue can share: ``wb_iq_bank_write``
       (lane steering, entry picks and counts), ``wb_iq_wake`` (wakeup
       match), ``wb_iq_age`` (age matrix and select), ``wb_iq_count``
       (thread counts) and ``wb_iq_par_report`` (payload parity report).
       The memory and FP queues use the same modules.
   * - ``wb_iq_mem``
     - Memory scheduler, two ports, split store-address and store-data
       issue, load report tracking, execute-at-head gating of fences and
       MMIO loads. Its bank images are formed in ``wb_iq_mem_write``, and
       its payload sits in ``wb_ram_1r1w`` instances. The registered
       execute-at-head match is ``wb_iq_head``, which the FP queue shares.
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
  resources. The group ends after a branch and before a lane whose PC does
  not follow the previous lane (Interface specification, Decode queues),
  so a row has consecutive PCs. Micro-ops with ``pc_used`` go to integer
  queue 0, whose ALU/BR port is the only one that receives a PC. ``o_dec_ready`` is a prefix of the lanes taken. The group is
  registered into D1.

D1
  ``wb_dispatch`` drives ``o_d1_*``. ``o_d1_valid`` is already masked by
  the kill of the group's thread, and the lane valids of ``o_d1_lane`` are
  not, so they count only with ``o_d1_valid``. In the same cycle
  ``wb_rob`` hands out the row at ``o_alloc_row`` with sequence base
  ``o_alloc_seq[tid]`` (``i_alloc``), ``wb_freelist`` hands out one new
  tag per requesting lane
  (``o_new_tag``), and ``wb_rat`` reads sources and previous mappings,
  applies the intra-group bypass, writes the last writer of each
  architectural register, and saves a checkpoint when the group holds a
  branch and a checkpoint is free. The renamed group is registered into D2.

D2
  ``wb_rat`` reads the ready table for the source tags of the group.
  ``wb_dispatch`` writes the row into ``wb_rob`` and each issuing lane into
  its scheduler. A lane with ``no_issue`` set (class ``CL_NOP``, a decode
  exception, or an FP micro-op in a build without FP) is written into the
  reorder buffer as done and goes to no scheduler.

Resource checks in D0 count what D1 and D2 already hold. ``wb_freelist``
``o_avail`` and ``wb_rob`` ``o_free_rows`` already subtract the allocation of
the current D1 group, so D0 compares its needs against them directly. The
scheduler free counts are the registered counts of the current cycle, so D0
subtracts the lanes of its thread's groups in D1 and D2 for each queue.

The ready table is read in the cycle of the scheduler write, so no wakeup
can fall between the read and the write. The read includes the wakeups, hit
reports and poison broadcasts of the D2 cycle, and one set of tag compares
serves every scheduler. A scheduler takes the ready bit and poison of each
source as read and compares nothing in its write path. In D1 ``wb_rat``
marks only the sources that are ready without the table (no source, or
``x0``). A source bypassed from an earlier lane of its group reads the
register that the D1 allocation has just cleared. The ready table keeps a
wakeup with poison aside until its poison is reported (see Ready table).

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

Arrays written a row at a time sit behind ``wb_ram_1r1w``. Below its
``MACRO_BITS`` threshold (4,096 bits unless the instance sets it) the
wrapper keeps them in flops, with a write decoder, one clock gate per row
(``wb_clk_gate``) and one read mux with its output register, because ASAP7
has no enable flop and a hold mux per bit would double the array. Larger
arrays go to the PDK's regfile macros. The checkpoint array and the
reorder-buffer rows and PC arrays use the wrapper. The reorder-buffer
instances set the threshold to ``ROB_MACRO_BITS`` of ``wb_pkg``, which is 0
in every build, so all of them are macros. The checkpoint array sets it to
0 too, so its four rows in the reduced build are macros rather than flops.

Per-entry status that several ports update (completion, parity and result
errors, FP flags) is written through one decoder per completion port,
shared by all entries. Each report reads the owner and the low
``ROB_ROW_W`` bits of the row count of the row it names once, through a
one-hot row select, and is then decoded into its row and its lane, so no
entry compares a report itself. A row with a live lane holds a count less
than ``2**ROB_ROW_W`` rows past its thread's head, so those bits and the
report's distance from the head match the whole count. Only the ports that
can report an exception (ALU/BR, both memory ports and the fill) also read
the row's live bits. Status set on a lane that is not live is never read,
because the row write that makes the lane live rewrites it. FP flags
are kept only in builds with FP. The instruction ends of the reorder buffer
and the owner and count of each row change only at the row write or the
allocation and are written through a clock gate per row. A row is busy
exactly when it is not free, so the pool keeps only the free mask. The
speculative maps are written through one port per lane and thread, with a
decoder each. The rename or the walk of the thread takes the port, since
the two never meet on one thread. Rename writes only the last writer of
each register, and a walk lane gives way to an older walk lane of the same
register, so at most one port writes an entry and the entry takes the OR of
the ports that match it. Each map read likewise matches every entry once
and takes the OR of the matching tag, which all bits of the tag share. A
branch ends its group, so a checkpoint saves the next
value of the map and needs no write port of its own. The third source of a
lane reads only the FP map, and a build without FP has no read for it.
Without FP the domain bit of every stored tag is zero, so synthesis drops
it.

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
one in which its sequence number was its thread's issue point (see Errors,
retry and rollback) and the thread's window was empty. Each entry registers
this match, so the issue point never reaches the select. The registered
match cannot go stale, because the issue point does not move past a
micro-op that has not issued, and a kill of the head removes the entry in
the same cycle.

Ready table
-----------

The ready table in ``wb_rat_ready`` holds one ready bit per physical
register. The bit is cleared at the end of the D1 cycle that allocates the
register and set at the end of the cycle in which a wakeup of the register
reaches the table. An allocation wins over a wakeup of the same register.
Each wakeup slot and each allocation lane drives one decoder that all
registers share. The integer half decodes only the slots in
``WAKE_INT_EN`` and the FP half only those in ``WAKE_FP_EN`` (``wb_pkg``).
The FP slots are not built in a build without FP, and the top level ties
them off.

A wakeup on a slot without poison (the divide reports and the fill, and
every slot without load-hit speculation) reaches the table in its own
cycle. A wakeup on a slot of ``WAKE_POISON_EN`` is first held in a short
shift register of its slot and reaches the table in the cycle in which its
last poison bit is reported. Its poison drops the bits of
``poison_clear`` in every stage. When the poison meets ``poison_kill`` the
held wakeup is dropped, so the register of a cancelled producer stays not
ready and no register keeps a poison vector of its own.

A held wakeup keeps its poison by load age instead of by poison bit, and
each stage stores only the ages that can still be live. ``i_poison_slot``
(the report slot counter of ``wb_replay``) converts between the two. Age
*a* of port *m* is the load that left on port *m* *a* cycles ago, and its
report comes at age ``LSU_RPT_LAT`` (4).

.. list-table:: Held wakeups
   :header-rows: 1
   :widths: 30 16 54

   * - Slots
     - Stages
     - Load ages stored in stage *s* (stage 0 is the bus)
   * - ``W_MEM0``, ``W_MEM1``
     - 3
     - *s* + 1, own port only
   * - other slots of ``WAKE_POISON_EN``
     - 2
     - *s* + 2 and *s* + 3, both ports, up to age 4

A D2 read takes the table bit of its tag together with the wakeups that
reach the table in the same cycle, and compares its tag with the bus and
with every held stage except the last. A match makes the source ready with
the poison of the matching stage. The read applies the cycle's
``poison_clear`` and ``poison_kill`` to what it returns, so the entry that
the scheduler writes in D2 holds the wakeups, hit reports and poison
broadcasts of that cycle. A source whose poison is killed in the write
cycle is written not ready. The path from the D2 tag flops through the read
and the bus compares to the entry flops is one cycle.
Integer registers have read ports only for the first ``INT_SRC_MAX`` (2)
sources of each lane, because no micro-op names an integer register as its
third source. FP registers are read for all three.

The scheme relies on three rules of the neighbors, each checked by an
assertion in ``wb_rat_ready``:

#. A load's poison bit is cleared or killed no later than ``LSU_RPT_LAT``
   cycles after its issue packet.
#. A load's speculative wakeup carries its own bit one cycle after the
   packet. Any other slot carries only bits of ages 2 and 3, because a
   dependent is selected no earlier than the cycle after its source was
   woken. Bits of other ages must be reported in the wakeup's own cycle.
   The stored ages leave such bits out, so the wakeup on the bus is
   compared with ``poison_kill`` over its whole vector, and a wakeup killed
   in its own cycle is never held.
#. A register is woken again only after the poison of its last wakeup was
   killed or the register was allocated again, and by one slot at a time.

The third rule holds in every run without a fault. An integer entry with a
flipped destination broadcasts the wrong register in its select cycle *s*,
and its check fails only in *s* + 1. That register may have a held wakeup
of its own producer, or its producer may wake it while the bad wakeup is
held. The assertion therefore accepts a second wakeup of a held register
only when one of the two was sent on ``W_ALU0``, ``W_ALUBR``, ``W_ALU1`` or
``W_ALUMD`` in the cycle before the integer scheduler raised ``o_iss_err``
(``i_iss_err`` of ``wb_rat_ready``). Such a wakeup can
mark a register ready whose producer has not issued or whose poison is
later killed, but only for micro-ops that the issue hold keeps from issuing
and the payload error's recovery kills (see Errors, retry and rollback).

A flush kills a producer without reporting its poison, and its register can
be released and allocated again while a wakeup of that producer is still
held. The allocation therefore drops every held stage whose tag matches one
of its lanes, in the same cycle that it clears the table bit. Without this,
the stale wakeup would reach the table later and make the register ready
for its new producer, and a consumer would issue on a source with no live
producer.

Integer queues
--------------

Each integer queue has ``IQ_INT_DEPTH`` entries in ``IQ_INT_BANKS`` (4)
banks of equal size, and every entry has one write port, driven by its bank.
Banks are ranked by free entries, most first and the lower index on a tie.
In D2 the *n*-th valid lane of a group goes to the bank of rank *n*, and the
bank writes its lowest free entry through the entry's row clock gate. The
ranks and the two counts below are registered from the entries held after
the cycle's writes and frees (``wb_iq_bank_write``).

Both queues see the same four lanes, and a lane is valid for at most one of
them, so the lane images are formed once in ``wb_iq_int``
(``wb_iq_queue_write``). A lane image holds the entry fields, the payload
with its parity bit, and the ready and poison bits of each source after the
wakeups of the write cycle. Each queue steers the entry fields and the
source state through its own banks. A lane that a kill of the write cycle
covers is not written.

The payload is not steered. Each queue has one ``wb_ram_1r1w`` of
``IQ_INT_DEPTH`` rows per write lane and port, eight in all, and lane *l*
writes its payload into row *e* of its own RAMs when it writes entry *e*.
The entry keeps the number of that lane with a parity bit of its own. Both
ports read row *e* of all four lanes' RAMs in the select cycle, with the
row address formed from the grant (``onehot_index`` of ``wb_pkg``), and in
*s* + 1 pick the RAM of the entry's lane, read through the registered
grant. A granted entry is valid, so its row is never written in the cycle
it is read.

Every payload RAM maps to one ``fakeregfile_32x46`` macro in every build,
since the payload (``iq_int_payload_t``) is exactly 46 bits wide. In the
reduced build the sixteen macros of the two queues replace 736 payload
flops with their row gates, the payload bits of the bank steering and two
read multiplexers of eight entries per queue. That saves about 2,600
cells but adds about 880 um² of cell area, because a macro takes about
82 um² whatever it holds. The cell count decides whether the reduced
build can be laid out, so the macros are used.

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
   * - ``tid``, ``seq``, ``cls``, ``rob``, ``src_valid[2]``, ``src[2]``,
       ``dst``, ``fast``, ``at_head``, ``pc_used``
     - D2
     - Kill compare, port request, wakeup compare and the select-cycle
       wakeup (``iq_int_sched_t``). Kept with the entry because the select
       cycle or every cycle's wakeup reads them.
   * - ``ctrl``, ``imm``, ``dst_valid``, ``parity``
     - D2
     - Payload (``iq_int_payload_t``), held in the payload RAMs of the
       writing lane and read in the select cycle only.
   * - ``lane``, lane parity
     - D2
     - Write lane whose payload RAMs hold the payload.
   * - ``ready[2]``, ``poison[2]``
     - every cycle
     - Source state, set by wakeups and by the write, poison cleared by
       ``poison_clear``, both cleared by ``poison_kill``.
   * - ``state_par``
     - every cycle
     - Parity of ``valid`` and ``ready[2]``, checked at payload read.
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
tags and issue ``src_valid[2]`` as zero. One parity bit, written with the
payload, covers the entry's own fields and the payload: the issue packet
without its PC and the flags ``fast``, ``at_head`` and ``pc_used``. It is
checked in the cycle after select on the word the packet is built from,
which joins the thread, ``seq``, class, ROB index and destination read
through the grant in the select cycle, the payload read from the RAMs, and
the rest of the entry read through the registered grant. The lane number
is checked with its own parity bit in the same cycle, because a flipped
lane would read another micro-op's payload with that payload's own
parity. A bad word is not issued, and the report (``ES_IQ_PAYLOAD``)
rolls both threads back, because the thread field is suspect. Before its check a flipped field can still act.
A flipped destination is broadcast once in the select cycle, and the
rollback then kills every micro-op that the wakeup reached. A flipped
``seq`` can let a kill miss the entry, which is then caught when it issues,
or can remove the entry with a kill meant for younger work. A flipped
source tag that is never woken again leaves the entry waiting. Parity does
not see the last two, because the entry never issues.

The valid and ready bits change after the write, so the entry parity cannot
cover them. A valid bit set in a free entry would issue a micro-op that has
already left, and a ready bit set early would issue a micro-op before its
source is written. Both would corrupt state silently, so each entry keeps a
state parity bit over its valid and ready bits. The write sets it from the
ready bits of the bank's image with the valid bit set, and in every later
cycle it is inverted once for each of the three bits that changes. A flipped
bit therefore keeps its mismatch until the entry is written again, also while
the entry is free. Reset sets the bit to the parity of the ready bits with
the valid bit clear, because the ready flops have no reset. A granted entry
is valid and has both sources ready, so its state parity must be 1. The bit
is read through the grant with the thread and ``seq`` in the select cycle and
checked in *s* + 1 beside the payload parity, and a failure is handled as a
payload error. In the reduced build the bit adds 20 flops, and
``make synth-unit UNIT=wb_iq_int BUILD=reduced`` counted 20,203 cells
(3,982 um²) against 19,894 (3,946 um²) without it. The worst path, +100 ps,
then ends at the state parity, so the write is multiplexed in after the
parity of the held bits.

A valid or ready bit cleared by a flip leaves a micro-op that never issues,
and the head-hang flush recovers its thread (see Errors, retry and
rollback). A revived free entry whose sources are not both ready, or whose
class no port takes, does not request. It holds the entry and counts in its
thread's occupancy until a wakeup of one of its old tags makes it request
and its check fails, or until a kill of its thread covers its sequence
number. In the cycle of the flip, a lane that the registered counts let in
can find its bank without a free entry, and its micro-op is then lost to the
head-hang flush in the same way.

The age matrix (``wb_iq_age``) keeps one flop per pair of entries, and the
two directions of a pair are that flop and its inverse. Of two requests one
is always older, so a port grants at most one entry whatever pairs are
flipped, and the second port masks the first port's grant. A flipped pair
changes only the order of ready entries, which never decides a result. When
it reverses entries *a* and *c* that have a third entry *b* between them in
age, the three form a cycle with no oldest member. While all three request,
the port grants neither them nor any entry younger than one of them, and
their threads are recovered by the head-hang flush. The pair is rewritten
with the next write of either entry. The age bits carry no parity.

A failed check raises ``o_iss_err`` of ``wb_iq_int`` in the cycle of the
check, *s* + 1, one cycle after select. By then the bad micro-op may have
broadcast its destination in *s*, and a 1-cycle dependent selected in
*s* + 1 would load its packet at the end of *s* + 2 on a register that is
never written. ``wb_recover_err`` therefore returns ``i_iss_hold`` from
*s* + 2 until the kills of the resulting recovery have been sent. While the
hold is high, neither queue selects, so no entry moves and no select-cycle
wakeup is sent, and every packet register that would load at the end of
the cycle loads with its valid bit low. A micro-op in the payload stage is
dropped (``o_rd_drop``), which also frees the divide port. If it left its
entry at select, the coming kill covers it. If it was held with poison,
its entry is released and selects again after the hold. A packet loaded
before the hold still issues.

Entries hold no PC. In its select cycle the ALU/BR port sends the ROB index
of the selected entry to the second PC array of the reorder buffer
(``o_alubr_pc_rd_valid``, ``o_alubr_pc_rd_idx``), beside its own payload
read, and the PC that returns in the next cycle (``i_alubr_pc``) is
written into the packet register with the payload. So a jump-and-link or
an AUIPC issues with its PC in the cycle before its 1-cycle dependent. The
other three ports issue a PC of zero.

The entry keeps the lane's ``pc_used`` bit, and only ALU/BR requests for an
entry that has it (parameter ``PC_EN`` of ``wb_iq_queue``). Branches and CSR
micro-ops are held to ALU/BR by their class already, but an AUIPC is an ALU
micro-op that ALU0 could otherwise take without its PC. Queue 1 never
receives a micro-op with ``pc_used``. While the PC array reports
``i_alubr_pc_busy`` (an ordering-violation read), the ALU/BR port selects
nothing and ALU0 still selects.

A source compares its tag with every slot of ``WAKE_INT_EN``, including
``W_FP0`` and ``W_FP1``, which carry the integer results of FP compares,
moves and conversions. Builds without FP leave those two slots out, because
they never fire there. A source whose ``src_valid`` is 0 stays ready and
holds no poison.

``wb_iq_wake`` forms what depends on a slot alone once per slot and shares
it with every source of the queue: the slot's valid bit qualified by the
integer domain, its poison less ``poison_clear``, and whether its poison
meets ``poison_kill``. A slot whose poison meets ``poison_kill`` wakes
nothing (``KILL_DROP``), so a source that waited for it keeps waiting and
needs no killed flag of its own. Each source then keeps only the compare
of its register index with each slot, and its poison is an and-or of the
poisons of the slot it matches. A decoded vector per slot, one bit per physical register and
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
entry issues at most one packet per cycle. A port whose ``load_gap`` is
set passes over loads (see Load-hit speculation). The issue pipeline is
the same as in the integer queues: select in *s*, payload read and parity
check in *s* + 1, packet register in *s* + 2. The execute-at-head match is
registered per entry in ``wb_iq_head``, and an entry marked MMIO by its
report uses the same match.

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

An entry is stored twice. The fields that wakeup, select, kill and the
head match read (thread, sequence number, class, source valid bits and
tags, and ``at_head``) are kept in flops behind a clock gate per entry.
The packet fields, which are the same fields without ``at_head`` plus the
ROB index, control, immediate and destination, go to a payload RAM. Each
bank has one ``wb_ram_1r1w`` per port, and entry *e* is row *e* / 4 of
bank *e* mod 4, so the four banks take the four writes of a cycle and the
two ports read on their own. Every payload RAM maps to
``fakeregfile_32x46`` macros in every build (two per RAM in the reduced
build, three in the full build), because a macro counts as one cell and
replaces both the flops and the read multiplexers. The row address is
formed from the grant in the select cycle, and the RAM returns the row in
*s* + 1, where each port picks the bank of its grant. A granted entry is
never written in the same cycle, because a write takes only an entry that
is neither valid nor in flight.

Each source compares its tag only with the wakeup slots that can write its
register file. The address source ``src[0]`` skips ``W_FDIV``, because the
FP divider writes only FP registers. The store data source ``src[1]`` takes
every slot. ``src[2]`` names only FP registers, so it skips the integer
ports, and without the FP domain it is never valid and is not stored. A
build without the FP domain also drops ``W_FP0``, ``W_FP1`` and ``W_FDIV``
from every source, and since every tag is then an integer tag, the entry
keeps and compares only the index bits of its tags (``wb_iq_wake`` with
``INT_ONLY`` set). A one-thread build writes thread 0 into every entry,
and synthesis removes the constant flops. A slot whose poison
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

Each copy of an entry has its own parity bit, the flop word over its
fields and ``at_head``, the payload word over every field it holds. Both
bits are formed in D2 from one shared term over the fields held twice.
Both words are checked at the payload read of each part. The payload word
is checked after the bank select. The flop word is checked in every entry,
and the result of the granted entry is taken in *s* + 1, because the parity
trees of all entries cost less than one port's read multiplexer. A
failing word is not issued, its entry is freed, and ``ES_IQ_PAYLOAD`` is
reported in the cycle the packet would have left, with index
``{2'd2, port, entry}``.

An issued load is not read again before its report, but its entry flops
still feed the kill compare, and the report reaches the entry through the
ring. The flop word of an entry is therefore also checked in every cycle
from its packet stage until its report, and each ring slot carries a parity
bit over its valid bit and entry index. A slot dropped by a kill inverts
its parity bit along with the valid bit.

The issue state of an entry (``done`` of each part and the MMIO mark), its
ready bits and its valid bit change after the write, so they have a parity
bit of their own. The bit is set at the write and toggles with every state
bit that changes, also after the entry is freed, so a flipped state bit
keeps failing until the entry is written again. Reset sets it to the parity
of the state bits with the valid bit clear, because they have no reset.
Select reads the issue state of every entry in every cycle, and a ``done``
bit set by a flip would hide the entry from select and from the check at
payload read. The state word is therefore checked in every valid entry in
every cycle, and at payload read beside the flop word. A valid bit set in a
free entry and a ready bit flipped either way in a valid entry thus fail in
the first cycle that holds the flipped bit. A cleared valid bit is not seen,
because a free entry is not checked, and the head-hang flush recovers the
lost micro-op. The queue uses the age matrix of the integer queues, which
carries no parity (see Integer queues). In the reduced build the ready and valid bits raised the
``make synth-unit UNIT=wb_iq_mem BUILD=reduced`` count from 16,486 to 17,227
cells (3,327 to 3,388 um²), and the worst path, +33 ps, ends at the state
parity.

A flop word that fails in the wait window, or a state word that fails in a
valid entry, frees the entry in that cycle, as a kill does. A select of the
entry in that cycle is dropped, and its ring slots are dropped, including
the slot that its packet would write in that cycle. A packet already in
the packet register still leaves. The load's LSU report, if it comes before
the recovery kill, matches no slot and changes nothing, and if the kill
comes first the LSU sends none. A slot that fails when its report cycle
reads it matches no entry, so its load stays until the recovery kill. Each
of these failures is reported as ``ES_IQ_PAYLOAD`` in the next cycle, after
any failure found at payload read in the same cycle. Such a failure has no
port, so the index carries port 0 and the entry named by the failing slot
(MEM0 ahead of MEM1), or else the lowest failing entry. A load replayed by
its report is selected again and passes the same checks at payload read as
at its first issue.

A parity failure at payload read also drives ``o_iss_err`` in that cycle,
*s* + 1, before the report is registered. ``wb_recover_err`` answers with
``i_iss_hold`` from *s* + 2 until the recovery kill has been sent, because
a dependent woken by the failing micro-op may already be selected. While
``i_iss_hold`` is high the queue selects nothing, and every packet register
that loads in that cycle loads an invalid packet. A micro-op dropped from
its payload stage this way keeps its entry and is covered by the recovery
kill.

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

The execute-at-head match is registered per entry by ``wb_iq_head``, the
module the memory queue uses, so an execute-at-head micro-op is selected
one cycle after its thread's issue point and empty window first name it.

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

A set valid bit would issue a micro-op that has already left, a set ready
bit one whose source is not written, and a cleared issued bit one that has
already issued, each with good entry parity. Each FP entry therefore keeps a
state parity bit over its valid bit, its three ready bits and its issued
bit, as the integer queues do. The write sets it to the parity of the
bank's ready bits, and in every later cycle it is inverted once for each
covered bit that changes, so a flipped bit keeps its mismatch until the
entry is written again. Because the ready flops have no reset, reset sets
the bit from their parity with the valid and issued bits clear.
A granted entry is valid, not issued and has all three sources ready, so
its state parity must be 1. The bit is read through the grant in the select
cycle and checked at payload read beside the entry parity. A failure is
handled as a payload error, so the word is not issued, its entry is freed
and ``ES_IQ_PAYLOAD`` is reported with the entry's index. With
``LOAD_SPEC_EN`` = 0 there are no issued bits and the parity covers the
valid and ready bits.

A cleared valid or ready bit leaves a micro-op that never issues. An issued
bit set in a waiting entry frees the entry in the next cycle as if it had
issued clean. Both are left to the head-hang flush. A revived free entry
whose sources are not all ready holds the entry until a wakeup of one of
its old tags makes it request, or until a kill of its thread covers it. The
age matrix carries no parity. As in the integer queues, a flipped pair only
reorders ready entries or forms a cycle that the head-hang flush recovers.

The state parity adds 34 flops to the full build, one per entry and one
per port for the registered check. The Yosys report of
``make synth-unit UNIT=wb_iq_fp BUILD=full`` counted 58,181 cells
(7,410 um²) against 57,227 (7,316 um²) without it. That run stops after the
report, because ``syn/budgets.tcl`` holds no port budgets for
``wb_iq_fp``, so the timing of the new paths has not been measured.

The issue hold works as in the memory queue. ``o_iss_err`` is high in the
cycle of a failing check at payload read, and while ``i_iss_hold`` is high
nothing is selected and the payload stage loads no packet. An entry freed
at select stays freed, and a divide dropped this way ends its hold on FP1
in that cycle.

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
is on is speculative, and a load issued while it is off is
non-speculative. A non-speculative load owns no poison bit and wakes its
dependents on its hit report, so a dependent issues in *c* + 7.

The hit wakeup of a non-speculative load issued on port *m* in *c* goes out
on ``wake[W_MEM0+m]`` in *c* + 4, where a speculative load issued on the
same port in *c* + 3 would broadcast. A load with a destination issued in
one of the last three cycles of the off time therefore sets
``load_gap[m]`` in *c* + 1, the select cycle of *c* + 3, and port *m*
selects no load in that cycle, while the other port can still take one.
Each such load leaves one cycle without a load on its port, so a port
loses at most three load cycles when speculation comes back on. When speculation goes off the two wakeups cannot meet,
because the last speculative load broadcasts in the first cycle of the off
time and the first non-speculative hit report comes four cycles later.

In the build without load-hit speculation (``LOAD_SPEC_EN`` = 0) every load
is non-speculative, and the poison registers, cancel counts, cancels and
rate counter of both units are not generated. The poison signals stay at
their full width and are 0.


Retire and hardening
--------------------

``wb_commit`` retires from one thread a cycle, alternating when both can
retire, up to four lanes from the head row of that thread. It retires whole
instructions only and stops at a lane that is not done, has an exception, a
result error or an entry parity error. It also stops when a shadow queue
lacks room after the same cycle's pops. An instruction that holds a
non-retryable micro-op retires only as the head instruction with the window
empty. A thread with a pending interrupt or head flush retires nothing,
unless its head instruction holds a non-retryable micro-op, which may have
issued. That instruction retires whole, once all its lanes are done. A
thread retires nothing in a cycle in which it has a kill, whether or not the
kill covers the head. The retire select then takes the head lanes without
the kill compare (``o_head_live`` and ``o_head_bad`` of ``wb_rob``), which
keeps that compare off the retire path. The issue point that the schedulers
compare for execute-at-head is taken from the same lanes, because a
scheduler drops a killed entry in the kill cycle anyway.

Each thread keeps a retire point R and a hardening point H. R is the
sequence number of the youngest retired micro-op. A 12-stage delay line
carries R, and H takes its last stage, so a micro-op retired in cycle *r*
hardens at the end of *r* + 12. An error report holds H (see Errors, retry
and rollback), so a report in the last cycle of the window still finds the
micro-op unhardened. The window of a thread is every micro-op with H < seq <= R, and
it is empty when H equals R.

A rollback trims the delay line only where a stage enters the last one,
so stage 11 stays a plain register. Its start cycle flags the stages then
present and keeps one limit, X - 1, and a flagged stage enters stage 11 as
the older of its value and the limit. When a second rollback starts while stages of the first are
still flagged, the limit becomes the older of the two, so H can lag the
exact value for up to twelve cycles. That only delays hardening. A
simulation model of the line trimmed at every stage checks that H never
passes it.

The shadow queue of each domain pops from its head while the head entry is
a hole or has hardened, and each pop frees the entry's previous mapping.
At four retires a cycle the queue holds exactly 48 entries, and the pop of
a cycle makes room for the push of the same cycle. Whether H holds in a
cycle is known late, so the pop run is formed from registers for every
combination of held and advanced hardening points, and the hold only
selects one of them.

Retire limits its lanes by the room with no point held, which comes from
registers. In every cycle the eight rows from the head are compared with the
value that H takes in the next cycle (``o_harden_ahead``, the trimmed stage
11 of the delay line), and the next cycle takes the four results that follow
its own head from a registered pop count. Rows at or past the count are
never taken, because a push of the same cycle may write them. This room
never exceeds the exact one, and it is exact unless a row pushed in the
previous cycle is already a hole. In a cycle with a hold, retire goes ahead
only if the room with the held points still takes four entries. The hold of
that check, the room hold, is a superset of the real one that is formed
without the kill compare and without the machine-check request of
``wb_commit_trap``. Because the error hold reaches the check late in the
cycle, retire picks its thread and lanes without it, and the check only
gates the result. The shadow queues give the check's outcome for every
value of the room hold (``shadow_held_ok``), and ``wb_commit`` picks one
with the room hold, so the hold does not enter the free list. The flag is
picked ahead for each value of the error hold, which arrives last and only
selects. The room hold counts any result error at the head, which covers an
escalation and a retry that ends in a machine check, any entry parity error
in a head row that holds a non-retryable micro-op, a second head
hang whose count has expired, and the machine checks that ``wb_recover``
takes from the classifier or from a rollback that reached a non-retryable
micro-op (``i_mcheck_early``). These come from registers and from the head
lanes without the kill, so neither the kill nor the request through
``wb_recover`` reaches the retire decision. The hang that stops retire is
formed in the same way, from any live head lane and the kill flag.

Each thread also keeps its window in ``wb_commit_window``, a ring of 16
retire groups written from the retire trace. A group leaves when its last
micro-op hardens. Retire of a thread stops while its ring has fewer than
two free groups, which happens only when errors hold H for a long time.

What the rollback lookup compares stays in flops: the first sequence number
of each group, its lane valid bits, the instruction ends of lanes 0 to 2 and
a non-retryable bit per lane. The compares of every group with H and with X
take the low eight bits of the sequence numbers. Sixteen groups span at most
sixteen rows, and H jumps by at most that span, so a live group lies within
72 of both, and assertions check the margin. The groups that X cuts follow
the kept and hardened ones in ring order, so the oldest of them is the cut
group whose predecessor is not cut, or the ring head when every group is
cut. Its fields are taken through that one-hot select, with no rotation of
the compare results. An instruction that holds a non-retryable micro-op
retires only with the window empty, so its lanes lie within the first
instruction of its group. The lookup reports a rollback that cuts a lane
with the non-retryable bit set (``o_found_nonretry``). The lane valid bits
sit in plain flops because a trim rewrites them in every group, and the rest
of these flops sit behind one row clock gate per group. The group's record
is written at the push into two ``wb_ram_1r1w`` arrays of 16 rows, each with
its own read port, and read a cycle after the lookup. The PC array holds the
PC of the first lane and the step in halfwords from each lane to the next
(45 bits), as the reorder buffer's PC array does, and the PC of the lane
read is the first PC plus the steps up to it. The steps are exact because
the lanes of a row have the same PC or one 2 or 4 bytes further on, and an
assertion checks that at every push. The flag array holds each lane's FP
flags and write-flag bit and the thread's FP flags before the group (29
bits). A build without FP has no flag array and restores no flags. Both
arrays are mapped to a register-file macro.

A rollback start reads the group found at the cut from both arrays, and the
refetch PC and the FP flags to restore follow in the next cycle. In the
cycle before a machine-check kill (``i_mcheck_next``) the
PC array reads the oldest unhardened group instead, and H of the thread
holds in that cycle, so the group is still the oldest when the trap names
its PC. A group pushed in that cycle is not yet in the array, and its PC is
taken from a bypass register instead. The flag array is read by a rollback
start alone. A rollback that starts in the cycle before a machine-check
kill of its own thread therefore still restores the flags as of its target,
and the check-stopped thread keeps them. Its refetch PC is then the PC of
the oldest group, which is never used, because the machine check ends the
rollback.

An exception or interrupt is taken at the head once the thread's window is
empty. ``wb_commit_trap`` requests the flush, and the trap goes out together
with the kill. A pending head flush (rebuild or head hang) is cleared only
in the cycle after ``wb_recover`` takes the request (``o_flush_taken``),
which keeps the request loop through ``wb_recover`` out of the flag, or by
a rollback start or check-stop. The flush hold of that cycle keeps the flag
from making a second request, and a head flush that arrives in it is
kept. A request that loses to another recovery of the
same thread is made again. Retired FP micro-ops accrue their flags into the
committed FP flags of the thread.

Recovery
--------

``wb_recover`` holds one recovery per thread. Its kill bundle is
registered, so a branch resolution in cycle *t* kills in *t* + 1. Error
reports and ordering violations are registered once more on the way in and
kill in *t* + 2.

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
holds on a wrong path that filled the buffer or the thread's cap. The
count takes the live bits before the retire of *t* + 1, which keeps the
late retire mask out of it. This is exact, because the thread has its kill
in *t* + 1 and retires nothing in that cycle.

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

Events of a thread are compared by their first killed micro-op. The older of
two events wins, and an event older than the running recovery replaces it. A
mispredict also wins at an equal point, over an event of the same cycle or
the running recovery, because the branch is older than every micro-op from
its kill point on and its refetch differs. A branch in lane 3 of its row
meets this while an ordering violation whose kill starts at lane 0 of the
next row is being killed or walked. A good checkpoint copy or a
committed-map copy ends a walk, because the copy repairs the whole map and
releases every register that the unwalked rows hold. An older walk, or a bad
checkpoint, continues from where the running walk is. A mispredict without a
checkpoint at the point of a running walk leaves the walk as it is and sends
its own kill with the refetch at the branch target. Any other event at or
after the current kill point is dropped, because its micro-op is already
killed.

A branch resolution is taken only in a cycle in which the reorder buffer
takes the completion on ALU/BR, which comes with it and names the same
micro-op. The completion is taken only for a live entry of that thread,
row count and lane, and not for a packet cancelled in the same cycle, so a
resolution of a cancelled, killed or retired branch is dropped with it and
nothing is logged or counted.

An ordering violation reported in cycle *t* is registered in the reorder
buffer and in ``wb_recover`` and handled in *t* + 1. In that cycle the
reorder buffer gives the ``inst_end`` flags of the load's row, from which
``wb_recover`` finds the first micro-op of the load's instruction. A lane
ahead of the load that is no longer live has retired and is read as an
instruction end, so that a flipped ``inst_end`` in a retired entry cannot
move the refetch into retired code. The kill leaves in *t* + 2. The load
and the store it passed can both be done by *t* + 1, so the reorder buffer
does not show the thread's head in that cycle and nothing of the thread
retires before the kill.

The kill would also take a non-retryable micro-op of the load's instruction
that has left on an issue port, and only the head instruction can hold one.
The head row can be hidden from before the access until the check (by a
walk, or by earlier violations of the thread), so the check does not use
the head instruction's lanes. The glue of ``wb_top`` gives ``wb_recover``
the lanes of the head row that are non-retryable and have left, from the
lanes that ``wb_commit_trap`` keeps and the packets of *t* + 1, with the
non-retryable bits read while the row is hidden. ``wb_recover`` takes the lanes of the load's instruction from
the ``inst_end`` flags of the lookup. When the load's row is the head row
and one of those lanes has left, it drops the violation and registers a
machine check request (``ES_ORDER_NR``). The request blocks retire in
*t* + 2, where the head is shown again, and the machine check kills in
*t* + 3. The MMIO mark at the head is a flop, which is valid while the row is
hidden, so no access is missed. While a walk holds the row read, the decode
part of the non-retryable bit comes from the walked row and can add a machine
check.

The kept lanes are cleared when the head moves to another row, as well as
at retire and at a kill of the head, because a kill that empties the head
row while it is hidden is not seen as a kill of the head.

The retire port of the PC array is busy in every cycle, so the reorder
buffer keeps a second copy of the PC array, written with the first. The
ALU/BR port reads it in its select cycle and the ordering-violation lookup
reads it in *t* + 1, with priority. The read data gives the refetch PC in
the kill cycle.

.. list-table:: Read port of the second PC copy
   :header-rows: 1
   :widths: 28 10 62

   * - Port of ``wb_rob``
     - Dir
     - Meaning
   * - ``i_alubr_pc_rd_valid``, ``i_alubr_pc_rd_idx``
     - in
     - The ALU/BR port selects the micro-op at this ROB index in this cycle.
   * - ``o_alubr_pc``
     - out
     - The PC of that micro-op, one cycle after the index.
   * - ``o_alubr_pc_busy``
     - out
     - From a flop. The ordering-violation lookup holds the read port in
       this cycle, so the ALU/BR port must not select.

Errors, retry and rollback
--------------------------

Error reports are registered in ``wb_recover_err`` and classified in the
next cycle against the registered H and R and the thread's next allocation
sequence number. The oldest late report of a thread is found by its
distance from H in a balanced tree of compares over the eight ports, three
levels deep. A build without FP ignores the two FP ports, which no pipe of
that build drives. The classifier asks ``wb_recover`` for a rollback, a flush
at the head or a machine check per thread. ``wb_recover`` registers the
command, so the kill and ``i_rb_start`` of the free list come two cycles
after the report. No thread retires in the classification cycle, so a
report for a micro-op that retires in the report cycle finds it in the
window. A report that names a micro-op at or after the running rollback's
target, or one that is not retired, starts no rollback.

A result error (``res_err``) or ``i_cluster_err`` holds H of both threads
in its report cycle and in the next, while it is classified, and so does a
scheduler payload error in the cycle after its report. Any other unit error
holds H of the thread it names, or of both threads when it names none. The
rollback start then trims the delay line, so a report in the last cycle of
a window still catches its micro-op. A unit error never holds H of a thread
in check-stop, because such a thread has no store left to release and its
shadow entries are holes, so an error that persists after its thread
stopped does not hold the other thread's hardening.

A result error in the head instruction is handled by ``wb_replay_retry``,
whose registered state the commit trap reads to choose the action.
The first failure flushes the instruction at the head and refetches it, and
the thread then runs in single-step mode. From the refetch on, rename
offers only the lanes up to the first instruction end of the thread's
decode queue. Once that instruction has been taken, the thread is blocked
at rename until its next retire or a kill, so the retried instruction is
issued alone. The retry state ends at the thread's next retire, because the
retried instruction is the oldest. A second failure before that retire, also
after a kill that ended the rename block, rolls the thread back to H + 1, and the state then lasts until the failing instruction's PC
retires again, since the rolled-back window retires first. Any result error
at the head of that thread before then is a machine check.

A speculative-map or reorder-buffer entry parity error sets a rebuild
request. The thread retires nothing more, and the next micro-op at the
head is flushed with reason rebuild and refetched, which copies the
committed map into the speculative map and releases the in-flight mask.
A progress-parity error of a live head entry and a lost exception record
take the same path, and a presence-parity error at the head is a machine
check of the thread (see Status parity).

A fence, a ``nonretry`` micro-op and an MMIO-marked load execute at the
head. ``wb_commit`` broadcasts the issue point of each thread
(``o_head_seq``), the first micro-op of the head instruction that is not
done without an exception or a result error, or the first live head lane
when every lane of the instruction is. The head instruction runs from the
first live head lane to the first instruction end, taken without the kill.
An execute-at-head micro-op issues only at the issue point with the window
empty, so the older micro-ops of its instruction are done when it leaves,
and nothing enters the window while its instruction is at the head. The
schedulers register the match, so a late result report that marks an older
micro-op of the instruction can still let the micro-op leave in the next
cycle. That instruction then ends in a machine check like any other result
error in it.

``wb_commit_trap`` keeps, per thread, the lanes of the head row that a
packet on ALU/BR, MEM0 or MEM1 (the only ports that carry a CSR write, a
fence or a load) has named since the thread last retired or had its head
killed, and that may perform an access. Only a packet that leaves with the
window empty can, and only for a lane that is already non-retryable, since
the first issue of an MMIO load is never performed. The ROB shows the MMIO
mark at the head from the cycle after the first report, and the second
packet leaves at least three cycles after that report. The head instruction
counts as issued when one of the kept lanes is a non-retryable lane of it.
The lanes are kept, rather than matched once, because the head row is not
shown while a walk or an ordering-violation lookup holds its read port, and
a packet selected before can leave in such a cycle. Such a packet is kept
for every lane it names, so a first MMIO issue at the head that leaves then
counts once its report marks the load. That only makes a pending rebuild,
hang flush or interrupt wait for the instruction's retire, or turns a
rollback of both threads into a machine check.

A pending head flush (rebuild, payload error, rollback of an empty window
or hang) or a pending interrupt clears the window-empty bit that the
schedulers' head match reads, so the head can no longer be selected. A
packet selected before that leaves at most two cycles later. An unissued
non-retryable micro-op of the head instruction is therefore flushed or
interrupted like any other micro-op once the stop has been up for four
cycles and the flag is still clear. An interrupt thus never waits for a
non-retryable micro-op that has not issued, which a run of MMIO
instructions would otherwise delay without bound. The request is checked
again in the cycle it is taken, and its kill follows one cycle later, so no
packet of the head can leave between the decision and the kill. A head
instruction whose flag is set retires whole despite the pending flush, in a
later cycle if its other micro-ops are not yet done, and the flush falls on
the first micro-op of the next instruction.

A head flush with reason rollback, which a cluster error or a payload error
makes on a thread with an empty window, does not let the instruction
retire. The error may lie in any unretired result of the thread, including
those of the head instruction, and nothing can repeat its access. A pending
rollback flush that meets a set flag is therefore a machine check
(``ES_ROLLBACK_NR``), which stops the instruction's retire in the same cycle
and also goes ahead of its exception trap. The rollback stays marked when a
rebuild or hang flush arrives while it is pending, and the retire room hold
includes the case, since the machine check holds H.

When a head instruction that holds a non-retryable micro-op raises an
exception on any of its micro-ops, the exception trap is taken at the
instruction, with its PC and the cause of its oldest excepting micro-op.
The trap does not wait for a pending head flush, which would otherwise wait
for an instruction that can never retire, unless the flush is a rollback
that meets a set flag. Its kill and committed-map copy
leave the thread nothing for the flush to repair, so the flush is cleared
through the taken request (``o_flush_taken``) and sends no kill of its own.
A performed MMIO access is not repeated, because the trap unit redirects
fetch.

A result error on any micro-op of a head instruction that holds a
non-retryable micro-op is a machine check (``ES_RESULT``), and no retry or
rollback covers the instruction, because its access may already be
performed. A reorder-buffer entry parity error in a head row that holds a
non-retryable micro-op is a machine check too (``ES_ROB``). The row is
taken rather than the instruction, because a bad entry can carry a wrong
instruction end, while the non-retryable bit has a checked copy. A checkpoint
parity error needs no rebuild, because the walk replaces the checkpoint (see
Recovery).

A flipped source tag in a scheduler entry, a cleared valid or ready bit, a
cycle in an age matrix, or a neighbor that loses a wakeup or a completion,
can leave the head micro-op of a thread waiting forever, and no parity check
sees it because the entry never issues.
``wb_commit_trap`` therefore counts the cycles in which a thread holds a
head micro-op and retires nothing. Cycles with a kill of the thread, a
rollback, a blocked retire or check-stop restart the count. When the count
reaches ``HANG``, retire of the thread stops for that cycle, the thread's
head is flushed through the rebuild path (reason rebuild) and refetched,
and ``CNT_CE`` counts the hang. The hang is decided from the count alone
and not from that cycle's retire. A second hang raises a machine check,
whose hold of H reaches the shadow room check of retire, so a hang that
waited for the retire decision would close a combinational loop. The count
uses retire rather than issue because ``wb_commit`` sees the head's done
bit and not its issue, and a head that has issued but never completes
needs the same flush. A head waits legitimately for a divide, a load miss,
a replay backoff or, as a non-retryable micro-op, for its window to empty.
The reset value of 16,384 cycles is well above each of these. If the thread
hangs again before it retires anything, the refetched head is the same
micro-op, and the second hang is a machine check logged as ``ES_HANG``.
``HANG`` at 0 turns the check off.

A thread with no reorder-buffer row has no head to flush, and its
speculative map then equals its committed map. When a rebuild request
finds the thread so, ``wb_recover`` holds the thread's rename for two
cycles, the time a group in D0 or D1 needs to reach the row count, and if
the thread still has no row, copies the committed map into the speculative
map without a kill. The requests of the next two cycles, which the
classifier made from the map before the copy, are ignored. The pending
flush at the head stays, so the thread's next head micro-op is flushed
with reason rebuild.

The committed map of a thread is checked when it is copied into the
speculative map. The free vector banks are checked when the refill reads
them, and the allocation queue entries while they are among the next four
to be handed out. The in-flight mask is checked word by word when it is
released, and a checkpoint mask when it is restored. The check of every
checkpoint mask is formed from its registers in each cycle, and a restore
only selects the result of its mask, which keeps the parity tree out of the
path from the restore to the error hold. Shadow rows are
checked at the head and in the walk (see Shadow queue and walk buffer).
The queue pointers and counts are checked in every cycle (see Pointer
parity).

The masks keep even parity per 32-bit word, and the free vector per bank.
Parity follows the registers that enter and leave rather than the stored
word, so a flipped bit stays visible until its word is read. Each
allocated, retired or walked register flips the parity of its word. A
restore flips the in-flight words and those of every older checkpoint by
the restored word's own parity, because the restored mask lies within
them. A retired register is older than every live checkpoint and a walked
one younger, so only walked registers change the checkpoint words. A
checkpoint younger than a restored one must be freed in the restore cycle,
because its parity no longer matches.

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
point and the delay line to X - 1, so H advances no further than
X - 1 while the walk runs, and ``wb_freelist`` starts the walk of the
thread's shadow entries at and after X (see Shadow queue and walk
buffer). In the same cycle the window ring looks X up for the
non-retryable check and drops the lanes at and after X, and the refetch PC
and the FP flags to restore follow from its record arrays in the next
cycle. A retired non-retryable micro-op at or after X
turns the rollback into a machine check (``ES_ROLLBACK_NR``). When
``o_rb_done`` arrives, ``wb_recover`` copies the committed map into the
speculative map and sends the refetch kill in the next cycle. A shared
error on a thread with an empty window rolls back nothing retired, so it
becomes a flush at the head with reason rollback (a machine check when the
head instruction's non-retryable micro-op has issued).

A scheduler entry whose payload or entry parity fails in its payload read
cycle *s* + 1 is not issued, but it broadcast its destination as a wakeup
in its select cycle *s*, so a one-cycle dependent may already have been
selected in *s* + 1. Each scheduler therefore raises ``o_iss_err`` in the
cycle of the failed check, and ``wb_recover_err`` asserts ``o_iss_hold``
from *s* + 2. While the hold is asserted no scheduler selects or wakes, and
every issue packet that would load at the end of the cycle loads invalid.
The dependent's packet is dropped that way, and the micro-op stays
unretired until the kill of the payload error's recovery, which rolls back
both threads or flushes the head of a thread with an empty window. When a
flipped destination names the register of another producer that has not
issued, the consumers of that register selected in *s* + 1 are dropped in
the same way, so none issues on the unwritten register. The
hold is released at the end of the first cycle in which every thread has
had a kill at or before R + 1, is in check-stop or holds no reorder-buffer
row. Only kills after the classification of the hold's last failure count,
because an earlier kill need not cover the recovery it starts. Checks that
fail in *s* + 2 come from the select of *s* + 1 and extend the hold, and no
later check can fail before the release, because nothing is selected. With
both threads rolled back the hold lasts three cycles. A head flush takes
the path through ``wb_commit`` and lasts about four cycles more, and a
rollback of a thread that already runs from H + 1 starts no new kill. That
thread holds no reorder-buffer row once the rollback has freed its rows,
so the hold ends then, and at the latest with the rollback's refetch kill.

A non-retryable micro-op of the head instruction of a thread with an empty
window whose packet was dropped by the hold, or whose own entry failed its
check, has not issued. The head flush of its thread kills it after the four
cycles of the stop, and that kill releases the hold. If its packet left
before the hold, the instruction retires whole and the flush falls on the
next instruction, or the instruction takes its exception trap and the
flush ends with it.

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

Pointer parity
~~~~~~~~~~~~~~

Each queue pointer and count of the free list carries one even parity bit.
The bit is written with every update as the parity of the next value XORed
with the present mismatch, so a flipped pointer or parity bit stays
reported until reset while the pointer goes on moving. The check is made in
every cycle from the registers alone, because every pointer is read in
every cycle. The scan pointer of the walk buffer is the exception. It is
rebuilt from the head while no row is held, so it is checked, and a
mismatch kept, only while a row is held.

.. list-table:: Protected pointers and counts
   :header-rows: 1
   :widths: 22 28 18 32

   * - Register
     - Unit
     - Builds
     - ``index`` of the report
   * - ``head_r``, ``count_r``
     - ``wb_freelist_pool`` (refill queue)
     - all
     - ``ES_FREE_LIST``, ``{fp, 2'b11, 5'd0}`` and ``{fp, 2'b11, 5'd1}``
   * - ``head_r``, ``tail_r``, ``count_r``
     - ``wb_freelist_shadow``, ``wb_freelist_shadow_ram``
     - all
     - ``ES_SHADOW``, ``{fp, 1'b0, 6'd48}`` to ``6'd50``
   * - ``pop_step_r`` (registered pop count of the room)
     - both shadow queues
     - all
     - ``ES_SHADOW``, entry 51
   * - ``walk_r`` (scan pointer)
     - ``wb_freelist_shadow``
     - two threads
     - ``ES_SHADOW``, entry 52
   * - ``base_r`` (read pointer of the banks)
     - ``wb_freelist_shadow_ram``
     - one thread
     - ``ES_SHADOW``, entry 52
   * - ``holes_r``
     - ``wb_freelist_shadow_ram``
     - one thread
     - ``ES_SHADOW``, entry 53

A pointer report names no thread, and like every free-list and
shadow-queue error it is a machine check of both threads. Entries 48 to 53
lie past the last shadow row, and the refill pointers past the queue
entries, so the index tells a pointer from a row. A pointer report comes
after every other report of its domain, which keeps it off the late report
paths. It stays until reset, so it is logged in a later cycle if another
report wins, and every report that can win it is a machine check of both
threads except a committed-map error.

A flipped pointer is read in the cycle of the flip, so the free list acts
on its own check in that cycle, and the sticky mismatch holds it there
until the check-stop:

* The refill queue offers no register (``o_avail`` is 0), takes nothing
  from the free vector and keeps its head and count. The tags that the D1
  group of the flip cycle receives are not written into the in-flight mask,
  because a flipped head can read an entry whose register already has an
  owner. That group is younger than the hardening point, which the report
  holds from the same cycle, and the machine check kills it two cycles
  after the report, before it can issue.
* The shadow queue pops nothing, walks nothing and clears every bit of
  ``o_shadow_held_ok``, which stops retire and with it every push.
  ``o_shadow_room`` is not gated, because it must leave the unit early.
  A running walk stops where it is and keeps ``o_rb_busy`` set until the
  check-stop.

The next-value parity of a pointer that depends on a held hardening point
or on the push count is formed for every case and picked by those late
inputs, as the pointer itself is, so those inputs only select among
parities formed beside the pointer values. For the parity of the hole count
this uses the fact that holes never outnumber the rows and that a cycle with
a push retracts nothing, which assertions check. The hole count itself is
formed for every push count and selected in the same way.

The row flags of the shadow queue (``live_r``, ``hole_r``, ``held_r``,
``stale_r``), the registered room flags (``ahead_ready_r``), the walk
state of the in-place walk (``busy_r``, ``target_r``, ``young_r``), the
live-checkpoint mask and the walk flags of ``wb_freelist`` carry no parity.


Shadow queue and walk buffer
----------------------------

The shadow queue of each domain is a circular buffer of 48 rows with a
head, a tail and a count. In two-thread builds the rows are kept in flops,
and the walk buffer is a set of rows of the same array marked by a held
bit per row, so a row moves into the walk buffer without being copied, and
the shared capacity of the two is the number of rows. One-thread builds
have no walk buffer. Their rows sit in RAM banks, and the walk reads the
queue in place from its tail.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Register
     - Meaning
   * - row data, parity
     - Thread, sequence number, architectural register, previous and new
       mapping, and even parity over them. Written only by a push and not
       reset. In two-thread builds each row is written through its own
       clock gate, whose enable is decoded once from the tail pointer. The
       rows are interleaved over four banks by index, so the four rows that
       a push, the pop lanes or the walk lanes touch are one row of each
       bank, and each bank has one 12-to-1 read multiplexer per port. In
       one-thread builds the rows are spread over eight ``wb_ram_1r1w``
       banks (see Banks of the one-thread queue).
   * - ``live_r``
     - Two-thread builds. The row is in the shadow queue (between head and
       tail).
   * - ``hole_r``
     - Two-thread builds. The row pops without freeing its previous
       mapping.
   * - ``holes_r``
     - One-thread builds. The number of holes, which are always the oldest
       rows, because a check-stop turns every row of the only thread into
       one.
   * - ``head_r``, ``tail_r``, ``count_r``
     - Shadow queue pointers and its number of rows, holes included. Each
       has a parity bit (see Pointer parity), as do ``walk_r``,
       ``holes_r``, the read pointer of the one-thread banks and the
       registered pop count of the room.
   * - ``held_r``
     - Two-thread builds. The row is in the walk buffer and has not been
       walked.
   * - ``walk_r``
     - Two-thread builds. Scan pointer of the walk. No held row lies
       between it and the oldest row of the queue in age order.
   * - ``busy_r``, ``target_r``, ``young_r``
     - One-thread builds. The walk is running, its target X, and the
       sequence number of the youngest row.

Rows are checked for parity where they are read. The head lanes are read
in every cycle, and each of them that lies in the queue and is not a hole
is checked. The four rows under the walk are checked while the walk reads
them. A row is never checked anywhere else, so a flip in a row that pops
as a hole, or that a push overwrites, has no effect. The report is formed
from registered state only, because it holds H and so reaches the retire
select in the same cycle.

Walk buffer
~~~~~~~~~~~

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

This walk runs oldest first. Each thread keeps, per architectural register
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

In-place walk
~~~~~~~~~~~~~

With one thread, the rows at and after X are the youngest in the queue,
and H stays below X while the walk runs, so none of them pops. The walk
therefore reads the four rows below the tail in each cycle, youngest in the
last lane, and takes every lane that is at or after X together with all
younger lanes. Each taken row restores its previous mapping into the
committed map, frees its new mapping and leaves the queue, so the tail and
the count go back by the number of rows taken. Because every later lane
and every later cycle holds an older row, a plain write leaves the oldest
previous mapping, and the committed map keeps no restore state. The
thread never retires while it walks, so its committed map has one set of
four write lanes, taken by retire or, while ``o_rb_busy`` is set, by the
walk lanes in reverse order, and the last lane wins in both cases. Each
entry is written through its own clock gate, enabled by any lane that
names it. For the
same reason a lane of the queue frees either a popped previous mapping or
a walked new mapping, never both, and the two share one tag decoder.

A start compares only the youngest row with X, whose sequence number is
kept in ``young_r``. If it is older than X, or the queue holds no row
other than holes, nothing is held and ``o_rb_done`` follows in the next
cycle. Otherwise ``o_rb_busy`` is set from the next cycle until a cycle in
which fewer than four rows are taken or no row is left below them. A start
while the walk runs keeps the older of the two targets, which extends the
walk by an older error, and always reads the tail rows again. A check-stop
pulse ends the walk and turns every row into a hole.

Banks of the one-thread queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 48 rows of a one-thread queue are interleaved over eight banks (bank
*b* holds rows 8\ *i* + *b*), each a ``wb_ram_1r1w`` of six rows mapped to
a ``fakeregfile_32x46`` macro. Any eight consecutive rows are one row of
each bank, so a push of four rows writes four banks, and one read of every
bank returns the eight rows from a pointer. The read is registered, so the
address is formed from the next pointers: the eight rows from the next
head, or during a walk the rows below the next tail. A walk cycle pushes
nothing, so the rows below the tail are addressed without the push count,
which comes late from the retire decision. Each bank's word is
checked for parity at the macro output, ahead of the lane select, because
a failure holds H in the same cycle. The four lanes from
the pointer serve as pop lanes or as walk lanes, and the eight rows from
the head give the room of the next cycle (the rows that can pop then lie
among them, so each is compared with the point that H takes next, and the
result is registered).

Because the walk takes the read ports, no row of the thread pops in a cycle
in which ``o_rb_busy`` is set, in either domain. Rows older than X that
harden during the walk pop after it, four a cycle. In the cycle after a
walk the head rows have just been read again, so the room given to retire
counts no pops in that cycle. Retire is stopped until the map copy, so
neither costs throughput.

A read of a row that a push writes on the same edge returns the old row.
Such a row is marked stale for its first cycle, in which it neither pops
nor counts for the room, and its parity is not checked. A pushed row
hardens 12 cycles after its retire at the earliest, so no pop waits for
it.

Walk timing
~~~~~~~~~~~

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
     - ``i_rb_start[t]``. With a walk buffer, rows at and after X become
       holes and held at the end of the cycle. In place, X is registered
       and the banks read the rows below the tail.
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
mapping parity, because it reads no control field.

Reorder-buffer rows
-------------------

A row holds in RAM only what rename writes: per lane the ``rob_wr_t``
fields (instruction end, ``nonretry``, decode exception and cause, and the
mapping) and the three check bits. Each thread has its own
``wb_ram_1r1w`` of all rows, written in D2 for the rows of that thread, and
its read port serves both the head and the walk of the thread. In every
cycle the port reads the row that the thread names in the next cycle: the
next head row, which follows the retire of this cycle, or the next walk row
while the thread holds rows marked for a walk. Retire therefore finds the
next head row read when it empties the current one, and a walk reads one
row (four entries) a cycle.

A read of a row that is written at the same edge returns the old row. The
port marks such a read stale, and the head or the walk does not use it, so
no row is retired or walked from a read that missed a write. The row is
read again in the next cycle. A row that becomes the head in the cycle of
its write is therefore shown two cycles after the write. While a thread
holds marked rows its port serves the walk, its head is not shown and it
retires nothing, until the walk has read every marked row or the marks are
dropped.

Everything written after D2 stays in flops beside the RAM: live, the walk
mark, the two completion halves (done is both), the result-error mark, the
MMIO non-retryable bit, FP flags in builds with FP, and each lane's
instruction end for the ordering-violation lookup. Reported exceptions do
not enter the entries. Each thread keeps the oldest one (sequence number,
cause and trap value) in ``wb_rob_exc``, and the head shows the exception
of the lane it names. A completion in the cycle before retire is therefore
seen by the head in the next cycle, and two exceptions reported on two
ports in one cycle are resolved by age in the record. A decode exception
enters the record at its row write. That row is younger than every micro-op
of the thread that can report in the same cycle, so it is recorded without
an age compare, and only when the thread holds no exception and has no
other report in that cycle. A report that names a
lane retiring in its own cycle leaves the record holding a retired
micro-op, which is dropped once the head has passed it. A younger exception
reported in that same cycle loses to it and is not recorded. This needs an
exception report for a micro-op that is already done, which the completion
protocol does not produce.

An error report that names a micro-op retiring in its own cycle is decided
in ``wb_recover_err``. It classifies the report in the next cycle against
the registered retire point, which then includes that micro-op, so the
report is taken as an error on a retired micro-op and rolls the thread
back. The error mark set in the reorder buffer in that cycle leaves with
the entry.

The PC arrays keep one PC per row, that of lane 0, and a 2-bit halfword
step from each lane to the next, 45 bits a row, because the lanes of a row
have consecutive PCs. A lane PC is lane 0's PC plus the sum of the steps
before it. ``wb_dispatch`` forms the steps from the D1 lanes and carries
only lane 0's PC and the steps into D2 (``o_rob_wr_pc``,
``o_rob_wr_pc_step``). The schedulers take PCs from the second copy, so the
``pc`` field of ``o_iq_wr_uop`` is driven to zero. ``wb_commit`` reads the first copy a cycle ahead of the trap,
refetch and retire trace that need it. The second copy serves the ALU/BR
port and the ordering-violation lookup.

Status parity
~~~~~~~~~~~~~

Each entry keeps two parity bits beside its status flops. The presence
parity covers live, the walk mark and the MMIO bit, and the progress parity
covers the two completion halves and the result-error mark. Every update
(row write, completion, MMIO report, kill, walk step, drop and retire)
flips a parity bit by the number of covered bits that it changes, taken
from the flops themselves, so a flipped bit stays visible through later
updates until the next row write replaces the entry. The row write sets the
presence parity to live XOR walk mark of the new entry and the progress
parity to zero, because both halves start alike. Retire arrives late in the
cycle, so its share is added last. The exception record of each thread
(valid bit, sequence number and cause) keeps one parity bit, computed from
the next record in every cycle. A record that fails its check is dropped
in that cycle, so no fault is carried into the new parity.

The bits are checked where they are read, not in every entry in every
cycle.

.. list-table:: Status checks
   :header-rows: 1
   :widths: 34 16 50

   * - Check
     - Where
     - Reaction
   * - Presence parity of the four head entries, and the head row being
       busy and owned by the thread at the low bits of its head count
     - head, each cycle the thread holds a row
     - The head row is held, and from the next cycle every lane is shown
       valid, bad and non-retryable, which ``wb_commit`` takes as a
       machine check of the thread.
   * - Progress parity of a live head entry
     - head
     - The entry is shown bad. Retire stops in front of it, and its
       instruction is flushed with reason rebuild and refetched, or taken
       as a machine check when it holds a non-retryable micro-op.
   * - Presence parity of the row read by the walk, and the row being busy
       and owned by the thread at the walk count
     - walk step
     - No lane of the row is walked, and the row is reported, so the
       rebuild copies the committed map and releases the in-flight mask.
   * - Parity of the exception record
     - every cycle, per thread
     - The record is dropped, and the head entries are shown bad until a
       kill covers every live lane of the head row, so the head is flushed
       and refetched and the exception is raised again.
   * - Walk marks that appear without a kill that keeps rows
     - next cycle, per thread
     - The marks are dropped and reported. A kill that keeps rows in that
       cycle starts a walk, which reads the row and checks it instead.

A presence fault cannot be repaired. A live bit that reads 1 below the
first live lane of the head row may belong to a retired micro-op, and a
refetch from it would execute that micro-op twice, while one that reads 0
may hide an unretired micro-op. A cleared MMIO bit may hide a load that has
already read its device. A progress fault leaves the presence of the entry
known, and every micro-op from the head on is unretired, so the flush of
the head repairs it. The result-error path is not used for it, because
that path counts against the micro-op's retry and escalates a second
failure to a rollback. A walk mark appearing without a kept kill would
otherwise hide the head for good, because no walk is requested for it.
Each fault is reported once as ``ES_ROB``, a lane's own check on its lane
and a fault of the whole row on the first lane shown.

Not covered by these checks are the instruction ends of the
ordering-violation lookup, the FP flags and their write bits, the trap
value of the exception record, the free mask and counts of the row pool,
the row lists, the registered state of the read ports and the error
report. A flip that clears the last live bit of a row behind the head
returns the row to the pool at once. The head or the walk finds such a row
free or owned at another count when it reaches it. A kill that keeps rows
and ends its walk before that row, however, leaves the lane unwalked, and
no check sees it.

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
       4\ *j* + *b*), and each bank offers its lowest free index.
       Released masks reach the refill in their own cycle.
       A shadow pop or walk free is allocatable two cycles later. The
       post-retire walk runs oldest first from the walk buffer and
       youngest first in place (see Shadow queue and walk buffer). A
       checkpoint mask that is not live keeps stale bits and parity.
   * - ``wb_rob``
     - A row emptied by retire returns to the pool one cycle later. The
       head of a thread is not shown in a cycle whose row read is stale or
       serves the walk (see Reorder-buffer rows), nor in the cycle after an
       ordering-violation report of the thread.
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
       interrupt waits while the head instruction holds a non-retryable
       micro-op that has issued.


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
   * - ``mcheck_early[t]``
     - recover, commit
     - A machine check of thread *t* that does not come from its head is
       taken in this cycle (from the classifier, or a rollback that reached
       a non-retryable micro-op). The room check of retire counts it as a
       hold.
   * - ``ckpt_alloc``
     - rat, freelist
     - In D1, checkpoint ``id`` of thread ``tid`` is saved for the branch
       in ``lane``. Its allocation mask starts empty, because the branch
       ends its group. ``wb_freelist`` asserts that no lane after it
       allocates.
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
     - recover, rat and freelist
     - Copy the committed maps ``cmap[t]`` into the speculative maps. The
       free list checks the parity of the entries read by the copy.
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
   * - ``shadow_held_ok[d][h]``
     - freelist, commit
     - Set when the pointers of the shadow queue of domain *d* pass their
       parity check and, for *h* other than 0, the queue takes a whole
       group of four with the hardening points of the threads in *h* held.
       Retire in a cycle with room hold *h* needs bit *h* of both domains.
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
       running one. The shadow entries at and after X are walked, and the
       delay line is trimmed to X - 1.
   * - ``ckstop[t]``
     - recover, freelist
     - Thread *t* enters check-stop in this cycle, a one-cycle pulse with
       its kill.
   * - ``rb_busy[t]``, ``rb_done[t]``
     - freelist, recover
     - Thread *t* has entries left to walk, and its walk ended (one
       cycle, the committed map is final).
   * - ``head_seq[t]``, ``window_empty[t]``
     - commit, schedulers
     - Execute-at-head gating: the issue point of the thread (see Errors,
       retry and rollback) and H equal to R.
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
   * - ``iss_err_int``, ``iss_err_mem``, ``iss_err_fp``
     - schedulers, recover_err and (``iss_err_int`` only) rat
     - A scheduler's issue-time check failed this cycle, the cycle after
       the select. The ready table reads ``iss_err_int`` in its assertions
       only.
   * - ``iss_hold``
     - recover_err, schedulers
     - No select and no packet load, from two cycles after a select whose
       check failed until the recovery kill.
   * - ``poison_kill``, ``poison_clear`` (``poison_t``)
     - replay, schedulers and rat
     - Poison bits cancelled or resolved as hits in this cycle (see
       Load-hit speculation).
   * - ``poison_slot`` (``poison_slot_t``)
     - replay, iq_mem
     - The report slot of this cycle, *c* mod 4.
   * - ``load_gap[m]``
     - replay, iq_mem
     - Memory port *m* selects no load in this cycle (see Load-hit
       speculation).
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
   * - ``retry_state[t]``
     - replay_retry, commit
     - The registered retry state of thread *t*, from which the commit trap
       forms the retry, escalation or machine check of a result error at the
       head.
   * - ``head_err_taken[t]``, ``head_err_nonretry[t]``
     - commit, replay_retry
     - A result error at the head taken this cycle, and whether its
       instruction is non-retryable, which move the retry state.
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
