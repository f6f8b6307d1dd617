Interface specification
=======================

This document specifies what is seen at the ports and registers of
``wb_top``. It is the reference for the testbench models, and where the RTL
and this document disagree, this document decides.

Types and widths are those of ``rtl/wb_pkg.sv``. Figures are given for the
full build (two threads, 48 reorder-buffer rows, 256 integer and 192 FP
registers). A port indexed by thread has one element per thread of the
build.

Clock and reset
---------------

The block has one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``, which is also the APB ``PRESETn``. There is one clock domain,
so a reset of that domain resets the whole block, the APB slave included.
Every register is reset at the first rising edge of ``i_clk`` with
``i_rst_n`` low, so one such edge is a complete reset.

While ``i_rst_n`` is low, from the first cycle on, every output that starts
a transfer is low and no input is accepted: no decode lane is taken, and
reports, resolutions and APB transfers are ignored. Registered outputs take
their reset values at the first edge. In the first cycle with ``i_rst_n``
high, every port accepts a transfer: decode lanes can be taken, an APB
access completes without a wait state, and reports are accepted.

Reset leaves each thread with an empty pipeline and no recovery, walk,
retry or check-stop in progress. Its committed and speculative maps hold
architectural register *i* of each domain at index ``32*t + i``, its
sequence counter is 0, so the first group taken gets sequence numbers
from 0, and its hardening point and retire point are 1023 (the sequence number
before 0). Every other physical register is free, the shadow queues and walk buffers
are empty, every checkpoint is free, the committed FP flags are 0,
load-hit speculation is on and the replay interval starts again.

Anything in progress when reset is asserted is abandoned without a kill:
a rollback or reorder-buffer walk, a replay, a machine check that has not
reached the trap port, and an APB transfer. The neighbors share
``i_rst_n``. A neighbor that is reset by another signal must still drop,
at the first edge with ``i_rst_n`` low, every operation that the block
issued before it, and must not report one afterwards. This applies to
issued packets, loads, fills, ordering violations and unreleased stores.

.. list-table:: Ports in and after reset
   :header-rows: 1
   :widths: 26 37 37

   * - Port group
     - While ``i_rst_n`` is low
     - First cycle with ``i_rst_n`` high
   * - Decode queues
     - ``o_dec_ready`` low. ``i_dec_valid`` and ``i_dec_uop`` are ignored.
     - Lanes can be taken. The first group of each thread reads the reset
       maps and gets sequence numbers from 0.
   * - Issue
     - ``o_iss_valid`` and ``o_iss_cancel`` low. ``o_iss_pkt`` is
       undefined.
     - ``o_iss_valid`` and ``o_iss_cancel`` low, because nothing has been
       renamed.
   * - Completion, wakeup, cluster error, branch resolution
     - Ignored.
     - Accepted. Reports for micro-ops issued before the reset must not
       be sent.
   * - Load-store unit
     - Ignored.
     - Accepted, with the same rule.
   * - Store release
     - ``o_st_rel_valid`` low. ``o_st_rel_seq`` is undefined.
     - ``o_st_rel_valid`` high, ``o_st_rel_seq`` 1023. The store buffer
       has dropped every unreleased store.
   * - Kill and refetch
     - ``o_kill[t].valid`` low.
     - ``o_kill[t].valid`` low.
   * - Trap unit
     - ``o_trap_valid`` low. ``i_irq`` is ignored. ``o_fflags`` is 0 from
       the first edge.
     - ``o_trap_valid`` low, ``o_fflags`` 0. ``i_irq`` is sampled.
   * - Retire trace
     - ``o_rt_valid`` and ``o_rt_rollback`` low. ``o_rt_harden`` is 1023
       and ``o_rt_ckstop`` low from the first edge. The lanes,
       ``o_rt_tid`` and ``o_rt_rollback_seq`` are undefined.
     - ``o_rt_valid`` and ``o_rt_rollback`` low, ``o_rt_harden`` 1023,
       ``o_rt_ckstop`` low.
   * - APB4 slave
     - ``o_pready`` and ``o_pslverr`` low, also in an access phase.
       ``PSEL`` and ``PENABLE`` are ignored. ``o_prdata`` is undefined.
     - A setup phase is accepted, and the access completes in the next
       cycle.

An APB transfer that meets the reset is dropped. A write whose access
phase has ``i_rst_n`` low does not take effect, and a master reset with the
block returns to its idle state at that edge. The earliest access after
reset therefore has its setup phase in the first cycle with ``i_rst_n``
high and completes in the second.

.. list-table:: Registers after reset
   :header-rows: 1
   :widths: 22 78

   * - Register
     - After reset
   * - ``ID``, ``BUILD``
     - Constant, 0x5742_0100 and the build word.
   * - ``CAP_T0``, ``CAP_T1``
     - 0x60A0 in a two-thread build, 0x70C0 in the one-thread build and
       0x1C40 in the reduced build. A value written before the reset is
       lost.
   * - ``STARVE``
     - 0x10.
   * - ``REPLAY``
     - 0x4008. Speculation is on and the 256-cycle interval count starts
       from 0.
   * - ``HANG``
     - 0x4000.
   * - ``SYND``
     - 0, valid and overflow clear. An error report in the last cycle
       before the reset is not logged.
   * - ``SYND_CLR``
     - Write-only, no state.
   * - ``CNT_CE``, ``CNT_ROLLBACK``, ``CNT_REPLAY``, ``CNT_MCHECK``,
       ``CNT_RETRY``
     - 0. An event in the last cycle before the reset is not counted.

Port timing
-----------

Every port is synchronous to the rising edge of ``i_clk`` (period 2,600 ps).
The neighbors launch from flops and capture into flops on the same clock
tree. The table gives, in picoseconds, the latest arrival of an input and
the latest time an output is valid, both measured from the clock edge at the
flops. ``make synth`` checks the block against these figures for setup
before placement, and ``make pnr`` checks each unit laid out alone after
routing. The joined block is not timed after layout.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Ports
     - Budget
     - Neighbor
   * - ``i_dec_valid``, ``i_dec_uop``
     - arrive by 150
     - driven from the decode queue's lane flops (a slow-corner
       clock-to-Q of about 96) over a short wire
   * - ``o_dec_ready``
     - valid by 2,250
     - leaves the decode queue 350 to take ready into its next head
       pointer and next lanes
   * - every other input
     - arrive by 780
     - launches from a flop and keeps 30% of the cycle for its own logic
       and wire
   * - every other output
     - valid by 1,820
     - keeps 30% of the cycle for its logic, wire and setup

The decode queue of each thread presents its lanes from flops and must take
``o_dec_ready`` into its next state within 350 ps. A queue that holds a
precomputed next head pointer and next lanes for each count of taken lanes
(zero to four) needs a five-way select behind a buffer tree that reaches
about 400 lane flops, which takes about 175 ps for the tree, 80 ps for the
select, 50 ps of wire and 30 ps of setup at the slow corner. The combinational
path from ``i_dec_valid`` and ``i_dec_uop`` to ``o_dec_ready`` is given the
remaining 2,100 ps.

An input must not change until 30 ps after the edge, a bare fast-corner
clock-to-Q, and an output holds its value for at least 10 ps after the edge
for the hold time of the neighbor's flop.

Identifiers
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Width
     - Meaning
   * - ``tid``
     - 1
     - Thread. Always 0 in a one-thread build.
   * - ``seq``
     - 10
     - Per-thread sequence number, row counter times four plus lane. Older
       is a wrapped compare: *a* is older than *b* when ``(b - a) mod 1024``
       is between 1 and 511. Sequence numbers of one thread increase in
       program order but can skip values.
   * - ``rob``
     - 8
     - Reorder-buffer index, ``{row, lane}``.
   * - ``ptag``
     - 9
     - Physical tag, ``{fp, index}``. Index ``32*t`` of the integer domain is
       thread *t*'s ``x0`` and is never written.

Every issue packet carries ``tid``, ``rob`` and ``seq``, and every report
names its micro-op with the same three fields.

Decode queues
-------------

Each thread has a decode queue of four lanes. Lane 0 is the oldest micro-op.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``i_dec_valid[t][l]``
     - in
     - Lane *l* holds a micro-op. Valid lanes are a prefix.
   * - ``i_dec_uop[t][l]``
     - in
     - The micro-op (``dec_uop_t``).
   * - ``o_dec_ready[t][l]``
     - out
     - Lane *l* is taken in this cycle when it is also valid. Ready lanes
       are a prefix, and at most one thread has any ready lane in a cycle.

``o_dec_ready`` depends combinationally on ``i_dec_valid`` and
``i_dec_uop`` of both threads, so the decode queue must drive them from
flops (see Port timing). After taking *k* lanes the queue presents the next micro-op in lane 0
of the following cycle. A lane's contents need not be held from cycle to
cycle, because the engine decides on what is presented in each cycle.

.. list-table:: Micro-op fields (``dec_uop_t``)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Width
     - Meaning
   * - ``pc``
     - 39
     - PC of the micro-op's instruction, an Sv39 address without its sign
       extension.
   * - ``inst_end``
     - 1
     - Last micro-op of its instruction. An instruction has at most four
       micro-ops.
   * - ``cls``
     - 4
     - Class, see below.
   * - ``ctrl``
     - 12
     - Operation detail for the cluster, passed through unchanged.
   * - ``imm``
     - 32
     - Immediate, passed through unchanged. For a decode exception it is the
       trap value, sign-extended.
   * - ``src[3]``
     - 3 x 7
     - Sources, each ``{valid, fp, idx}``. An integer register may be named
       only in ``src[0]`` and ``src[1]``. ``src[2]`` is an FP source or
       invalid.
   * - ``dst``
     - 7
     - Destination ``{valid, fp, idx}``. An integer destination of ``x0`` is
       treated as no destination.
   * - ``nonretry``
     - 1
     - The micro-op has side effects outside the core (a CSR write with side
       effects, a fence). It is renamed alone, executes at the head, and
       retires only with its thread's window empty. Only a micro-op that
       issues on ALU/BR, MEM0 or MEM1 may set it.
   * - ``pc_used``
     - 1
     - The micro-op reads its own PC (a branch, a jump, AUIPC). It is steered
       to integer queue 0 and issued on ALU/BR, the only port whose packet
       carries the PC. Every ``CL_BR`` micro-op must set it, and it may be
       set only on an integer class.
   * - ``exc``, ``cause``
     - 1, 6
     - Decode exception and its cause. The micro-op is not issued and traps
       when it reaches the head.

.. list-table:: Classes
   :header-rows: 1
   :widths: 14 22 14 50

   * - Class
     - Ports
     - Latency
     - Notes
   * - ``CL_NOP``
     - none
     - none
     - Completes at rename.
   * - ``CL_ALU``
     - ALU0, ALU/BR, ALU1, ALU/MUL/DIV
     - 1
     -
   * - ``CL_BR``
     - ALU/BR
     - 1
     - Branch or jump. Reports a resolution. Ends its rename group.
   * - ``CL_CSR``
     - ALU/BR
     - 1
     - Executes at the head when ``nonretry`` is set.
   * - ``CL_MUL``
     - ALU/MUL/DIV
     - 3
     -
   * - ``CL_DIV``
     - ALU/MUL/DIV
     - variable
     - Wakes its dependents with ``i_vwake_valid[0]``.
   * - ``CL_LOAD``
     - MEM0, MEM1
     - 4 on a hit
     - Reports hit, miss or bank conflict.
   * - ``CL_STORE``
     - MEM0, MEM1
     - none
     - Issues twice, address and data, each with its own completion.
   * - ``CL_FENCE``
     - MEM0, MEM1
     - none
     - Executes at the head.
   * - ``CL_FMA``, ``CL_FMISC``
     - FP0, FP1
     - 4
     - FP micro-ops. An FP micro-op is also any micro-op with an FP operand.
   * - ``CL_FDIV``
     - FP1
     - variable
     - Wakes its dependents with ``i_vwake_valid[1]``. FP1 issues no other
       FP divide or square root until two cycles after its wakeup report.

A micro-op of an integer class with an FP operand (an FP compare, a move
or conversion between the register files) is issued on FP0 or FP1 and has
the FMA latency of 4 cycles there. Each source names its own domain by the
domain bit of its tag. In a micro-op issued on FP0 or FP1 only source 0 can
name an integer register, as in RV64GC, where the integer operand of a
conversion or move is ``rs1``. Sources 1 and 2 of such a micro-op must be FP
registers when they are valid.

In a build without FP, an FP micro-op is not issued and traps at the head
with cause 2 (illegal instruction) and a trap value of 0.

A rename group holds up to four micro-ops of one thread and whole
instructions only. It is formed from the head lanes of the decode queue and
ends before the first lane that breaks one of these rules:

* A ``CL_BR`` micro-op is the last lane of its group.
* A lane must follow the previous lane. It follows when it has the same PC
  and the previous lane does not end its instruction, or when the previous
  lane ends its instruction and the lane's PC is the previous PC plus 2 or
  plus 4.
* A ``nonretry`` micro-op is renamed alone.

The lanes of a group therefore have consecutive PCs. Decode must give every
micro-op of an instruction the instruction's PC and make a ``CL_BR``
micro-op the last micro-op of its instruction. An instruction with a
``nonretry`` micro-op must be a single micro-op. An instruction that breaks
these rules can never be renamed. An MMIO load can be any micro-op of its
instruction, because it becomes non-retryable only when the LSU reports it
as MMIO (see Load-store unit).

Issue ports
-----------

Ports are numbered ALU0 (0), ALU/BR (1), ALU1 (2), ALU/MUL/DIV (3), MEM0
(4), MEM1 (5), FP0 (6) and FP1 (7).

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``o_iss_valid[p]``
     - out
     - Port *p* issues ``o_iss_pkt[p]`` in this cycle, its first execute
       cycle.
   * - ``o_iss_pkt[p]``
     - out
     - ``iss_pkt_t``: thread, ROB index, sequence number, class, part
       (whole, store address or store data), control, immediate, PC (port
       ALU/BR only, undefined elsewhere), three sources with valid bits and
       the destination with its valid bit.
   * - ``o_iss_cancel[p]``
     - out
     - The packet that port *p* issued in the previous cycle is cancelled.

Latencies are counted from the packet of the producer to the packet of its
first dependent. A 1-cycle producer issued in cycle *c* can feed a
dependent issued in *c* + 1, a multiply one in *c* + 3, a load hit and an
FMA one in *c* + 4. The cluster must bypass accordingly. While load-hit
speculation is off, and in the build without it, the first dependent of a
load hit issues in *c* + 7.

Memory ports MEM0 and MEM1 carry loads, fences and the two parts of each
store. A store issues once as ``PART_STA`` (address, every valid source
except ``src[1]``) and once as ``PART_STD`` (data, ``src[1]``), in either
order and on either port, and ``src_valid`` of each packet names only that
part's sources. The address sources of a memory micro-op must be integer
registers, and only ``src[1]`` may be an FP register (the data of an FP
store). Loads and fences are ``PART_WHOLE``. ``dst_valid`` is set
only for a load. A load can issue again after a bank
conflict or a first MMIO report (see Load-store unit).

A fence, a ``nonretry`` micro-op and an MMIO load after its first MMIO
report execute at the head. Such a micro-op issues only when every older
micro-op of its thread has retired or belongs to its own instruction and is
done without an exception or a result error, and the thread's window is
empty (H equals R). A late result report that marks an older micro-op of
its instruction in the cycle before its issue does not hold it back, and
that instruction then ends in a machine check.

Such a micro-op has left on an issue port, in the sense of the sections
below, once a packet of it has left after it became non-retryable, which
for an MMIO load is an issue after its first MMIO report. The first issue
of an MMIO load that leaves at the head with the window empty in a cycle in
which the head row is not read for retire, as while a reorder-buffer walk or
an ordering-violation lookup of its thread holds the row's read port, counts
as well once its first MMIO report has come.

A packet on any port is cancelled in the cycle after its issue when, in its
issue cycle, a load that it depends on, directly or through speculatively
woken micro-ops, reports a miss or a bank conflict or has its own packet
cancelled. Only packets issued in the report cycle can be cancelled, so a
cancel never comes more than one cycle after its packet. A cancelled load
gets no LSU report.

Port ALU/MUL/DIV never issues an ALU micro-op into the cycle in which a
multiply issued two cycles earlier writes back. After a divide it issues
nothing until two cycles after the divide's wakeup report.

Ports FP0 and FP1 are two FP pipes. Both take every class steered to the FP
scheduler, except that divides and square roots (``CL_FDIV``) issue on FP1
only. Every class other than ``CL_FDIV`` is fixed at 4 cycles on these
ports, and a dependent of such a micro-op issued in cycle *c* may issue in
*c* + 4 on any port. The FDIV rule on FP1 is as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event for an FDIV issued on FP1 in cycle *c*
     - First cycle in which FP1 issues again
   * - ``i_vwake_valid[1]`` report in cycle *r*, also in the cycle of
       the kill that covers the divide
     - *r* + 2
   * - Kill covering the divide in cycle *k* (``o_kill``, *k* > *c*)
     - *k* + 3
   * - Poison broadcast that cancels it (``o_iss_cancel[7]`` in *c* + 1)
     - *c* + 3

FP0 keeps issuing while FP1 is held. The cluster therefore never receives
an FP1 packet while an FP divide is in flight.

The cluster drops a cancelled packet completely: it reports no completion,
branch resolution, LSU report or wakeup for it. Its register write does no
harm, because the micro-op is issued again and writes the same register.
A 1-cycle pipe may report in the cycle of its packet's cancel, because the
cancel arrives only then. The engine drops a completion or branch resolution
on port *p* that names the packet cancelled on *p* in the same cycle (same
thread, ``seq`` and part).

Completion and wakeup reports
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``i_cmpl_valid[p]``, ``i_cmpl[p]``
     - in
     - Completion of a micro-op issued on port *p* (``cmpl_t``): tags, part,
       exception with cause and trap value, FP flags and whether they replace
       rather than accrue (``fflags_wr``), and a residue or parity error on
       the result (``res_err``).
   * - ``i_vwake_valid[0]``, ``i_vwake_tag[0]``
     - in
     - The integer divide whose destination is this tag can feed a
       dependent issued three cycles later. The report is sent for every
       divide that is not killed, also one without a destination, because
       it frees the ALU/MUL/DIV port.
   * - ``i_vwake_valid[1]``, ``i_vwake_tag[1]``
     - in
     - The same for an FP divide or square root. The report is sent for
       every FDIV that is neither killed nor cancelled, because it frees
       FP1.
   * - ``i_cluster_err``
     - in
     - The cluster found an error whose micro-op it cannot name.

After decode, only branches, jumps, CSR accesses and memory accesses can
raise an exception in RV64GC, so exceptions are reported only on ALU/BR,
MEM0, MEM1 and ``i_lsu_fill``. FP flags are reported only on FP0 and FP1,
and store halves only on MEM0 and MEM1. A report that breaks these rules
is a protocol error of the cluster.

The cluster reports exactly one completion for every issued micro-op that
is neither cancelled nor killed, and one for each half of a store. A
completion may come in any cycle after the packet, and the register must be
written no later than the cycle of its completion. A completion makes the
micro-op retirable from the next cycle on. A load that misses completes
through ``i_lsu_fill`` instead of its port.

A report with ``res_err`` set is an error report. For a micro-op that has not
completed yet it is also its completion: the result is bad, and the micro-op
is marked and retried at the head. A report with ``res_err`` set for a
micro-op that has already completed is an error report only, for a residue
found after write-back. The engine finds an unretired micro-op by ``rob`` and
``seq`` and a retired one by ``tid`` and ``seq``, which is in the thread's
window when H < ``seq`` <= R. A late report naming a retired, unhardened
micro-op X rolls the thread back to X. One naming a hardened micro-op, or a
``seq`` that is neither in flight nor in the window, is a machine check
(``ES_UNKNOWN_TAG``). A late report may come on any completion port, at most
one per port per cycle. ``i_cluster_err`` is the untagged error, and it rolls
both threads back to their hardening points.

.. list-table:: Outcome of an error on a result
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - First failure of the head instruction
     - Kill with reason retry at the instruction, then a refetch at its PC.
       The thread then renames that instruction alone, and once it has
       been taken nothing more until the thread's next retire or kill
       (single step).
   * - Second failure, before the thread's next retire (also after a
       kill that ended the single step)
     - Rollback to H + 1, the oldest micro-op of the window, which
       ``o_rt_rollback_seq`` names (a flush at the head with reason rollback
       when the window is empty).
   * - A failure after that escalation, before the failing instruction
       retires again
     - Machine check.
   * - Any failure of a micro-op of an instruction that holds a
       non-retryable micro-op
     - Machine check. No retry or rollback covers the instruction, so an
       MMIO access is performed at most once.
   * - A report naming a retired, unhardened micro-op X
     - Rollback to X.
   * - A report naming a hardened or unknown micro-op
     - Machine check.

Branch resolution
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``i_br_valid``, ``i_br``
     - in
     - Resolution of a branch issued on ALU/BR: tags, mispredict, and the
       correct next PC.

The resolution comes in the same cycle as the branch's completion on port
1 and names the same micro-op. The cluster sends none for a branch that is
cancelled, killed or retired. The engine takes a resolution only together
with that completion, so it drops one whose completion it drops (a
cancelled packet, a micro-op killed in that cycle or before, or one that
has retired), and such a resolution is neither logged nor counted.

On a mispredict reported in cycle *t*, the kill and redirect go out in
*t* + 1, and when the branch holds a checkpoint, a correct-path micro-op
that the front end presents in *t* + 2 is taken in *t* + 2 if resources
allow. Without a checkpoint, the redirect also goes out in *t* + 1, and
the thread's decode queue is not taken until the reorder-buffer walk ends.
A checkpoint that fails its parity check when it is read is handled as no
checkpoint, from *t* + 2 on, and is logged as a corrected error
(``ES_CKPT``, index the checkpoint id).

Resources allow a micro-op when its thread's caps admit it, a
reorder-buffer row and the registers it needs are free, and its scheduler
has an entry that no micro-op renamed before it has taken. An ALU micro-op
can be placed in either integer scheduler, so for it both must have such
an entry. Every scheduler takes the first micro-op of a group that goes to
it whenever it has such an entry. A group that puts two or more micro-ops
into one scheduler can be cut after the first of them while that
scheduler's free entries are spread unevenly over its four write banks.

Load-store unit
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``i_lsu_rpt_valid[m]``, ``i_lsu_rpt[m]``
     - in
     - Hit, miss or bank conflict of the load issued on memory port *m*
       exactly ``LSU_RPT_LAT`` (4) cycles earlier, and whether it is MMIO.
   * - ``i_lsu_ordv_valid``, ``i_lsu_ordv``
     - in
     - Ordering violation: the named load and everything after it must be
       executed again.
   * - ``i_lsu_fill_valid``, ``i_lsu_fill``
     - in
     - A missed load completes: its completion report and its destination,
       which wakes its dependents.

A load's hit report arrives no later than the cycle in which the first
micro-op woken speculatively by it executes. A dependent issued in the
report cycle is cancelled with ``o_iss_cancel`` in the next cycle. A
micro-op cancelled twice issues again only once the loads it depends on
have reported a hit, so it is never cancelled a third time.
Because the cluster drops a cancelled packet's completion and branch
resolution, no branch resolves on a cancelled source.

Every load packet that is neither cancelled nor killed gets exactly one
report, in the fourth cycle after the packet, on the port it was issued
on. Stores and fences get no report. The engine reacts as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Report
     - Outcome
   * - ``LSU_HIT``
     - The load is done at the scheduler. Its completion comes on its port.
   * - ``LSU_MISS``
     - The load completes through ``i_lsu_fill``, whose destination wakes
       its dependents.
   * - ``LSU_BANK``
     - The load issues again later. Its speculative dependents are
       cancelled.
   * - ``LSU_MISS`` with ``mmio``, first issue
     - The LSU must not perform this issue. The load now executes at the
       head and issues again under the rule of Issue ports.
   * - ``LSU_MISS`` with ``mmio``, second issue
     - The LSU performs the access, and the load completes through
       ``i_lsu_fill``.

The MMIO report of the first issue marks the load non-retryable. Its
second issue is reported again as a miss with ``mmio`` set, in the usual
cycle. A load that misses must not be reported complete on its port. A
fence completes on its port.

The engine ignores the report of a load whose scheduler entry fails its
parity check between its issue and its report. It logs ``ES_IQ_PAYLOAD``
for that entry, which rolls both threads back. The LSU sends the report as
for any other load, so it is missing only when the recovery kill covers the
load first.

The LSU reports an ordering violation when the later half of a store
executes and a younger load of the same thread and doubleword has already
executed. The report names the oldest such load and comes no later than the
completion of that store half, so the load has not retired. The engine
kills the thread from the first micro-op of the load's instruction with
reason ordering violation and refetches at that instruction's PC, while the
other thread keeps renaming. A violation reported in cycle *t* kills in
*t* + 2.

Only the head instruction can hold a non-retryable micro-op that has left
on an issue port (see Issue ports). When the load belongs to such an
instruction and the micro-op has left by *t* + 1, that kill would repeat
the access, so the thread ends in a machine check instead. No kill with
reason ordering violation is sent and nothing of the instruction retires.
The machine check kills in *t* + 3, and ``SYND`` logs ``ES_ORDER_NR`` with
the ROB index of the named load. ``CNT_MCHECK`` counts it, and ``CNT_CE``
does not, because no error was reported. While a reorder-buffer walk of the
thread holds the head row's read port in *t* + 1, the decode part of the
non-retryable bits that this check reads comes from the walked row, so a
violation inside the head instruction can then end in the machine check
where the kill would have served.

Store release
-------------

``o_st_rel_seq[t]`` is thread *t*'s hardening point H, and
``o_st_rel_valid[t]`` is high in every cycle after reset. The store buffer
may write to memory every store of thread *t* that is at or older than H.
It must compare every unreleased store with H in every cycle and latch a
released bit in the first cycle that H covers the store. A released store
ignores every later kill and every later sequence compare, because its
sequence number can be reused once the thread's numbers wrap.

The store buffer applies a kill in the kill cycle itself, because a
refetched store can reuse a killed sequence number once it retires.

H never moves backwards. A store is released no earlier than twelve cycles
after its retire.

Kill and refetch
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Field of ``o_kill[t]``
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A kill of thread *t* in this cycle.
   * - ``seq``
     - 10
     - First killed sequence number. Every operation of the thread that is
       not older than it is killed.
   * - ``reason``
     - 3
     - ``KR_MISPREDICT`` (0), ``KR_ORDER`` (1), ``KR_EXCEPTION`` (2),
       ``KR_INTERRUPT`` (3), ``KR_RETRY`` (4), ``KR_REBUILD`` (5),
       ``KR_ROLLBACK`` (6) or ``KR_MCHECK`` (7).
   * - ``refetch``, ``pc``
     - 1, 39
     - Fetch restarts at ``pc``. Clear for a trap, where the trap unit
       redirects fetch.

Neighbors drop every covered operation in the cycle of the kill and send no
report for one afterwards. Reports that arrive in the cycle of the kill for
covered micro-ops are dropped by the engine. The decode queue of the thread
is not taken in the kill cycle. The front end may present the new path from
the cycle after the kill.

A kill can cover retired micro-ops only when its reason is rollback or
machine check, and then only unhardened ones, so the store buffer drops
unreleased stores that it covers and keeps released ones.

Some recoveries send two kills of the same ``seq``. The first has
``refetch`` clear and the second, a later cycle, carries the refetch.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Recovery
     - Kills
   * - Retry or rebuild at the head
     - Reason retry or rebuild at the head instruction, then one cycle
       later the same ``seq`` with the refetch at the head PC. A rebuild
       of a thread with no micro-op in flight sends no kill until its next
       micro-op reaches the head. When the head instruction holds a
       non-retryable micro-op at any position and that micro-op has left
       on an issue port, the instruction retires first, whole, and the
       kills fall on the next instruction. If that instruction raises an
       exception, its exception trap is taken instead (see Trap unit), and
       the pending flush ends with it. When the flush is a rollback of an
       empty window, the thread instead ends in a machine check
       (``ES_ROLLBACK_NR``), also if the instruction raises an exception,
       and nothing of the instruction retires. A non-retryable micro-op that has
       not issued is held from issue for four cycles and is then killed
       with the rest. A reorder-buffer entry parity error in a head row
       that holds a non-retryable micro-op is a machine check, not a
       rebuild.
   * - Rollback to X
     - Reason rollback at X, with ``o_rt_rollback[t]``, two cycles after
       the report. An older X within the walk sends another such kill.
       When the walk has ended, reason rollback at X with the refetch at
       X's PC. For a rollback of retired micro-ops at most 20 cycles pass
       from the report to the refetch, also with a full shadow queue.
   * - Rollback of an empty window (a second result failure, a cluster
       error or a scheduler payload error on a thread whose window is
       empty)
     - A flush at the head with the two kills of a rebuild and reason
       rollback. No ``o_rt_rollback``, and ``CNT_ROLLBACK`` does not count
       it. The flush waits for a running reorder-buffer walk of its
       thread.
   * - Machine check
     - Reason machine check at H + 1, together with the trap. No refetch.

Trap unit
---------

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``o_trap_valid[t]``, ``o_trap[t]``
     - out
     - A trap of thread *t*: kind (exception, interrupt, machine check),
       cause, PC and trap value. It goes out in the same cycle as the
       thread's kill.
   * - ``i_irq[t]``, ``i_irq_cause[t]``
     - in
     - An interrupt is pending for thread *t*, with its cause. Level.
   * - ``o_fflags[t]``
     - out
     - Thread *t*'s committed FP flags.

Exceptions and interrupts are taken at the head once the thread's window is
empty, so no trap can later be undone by a rollback. An exception trap names
the excepting micro-op's PC and the trap value from its report. A pending
interrupt stops retire at the next instruction boundary and is taken before
the instruction at the head, whose PC it names. It waits for a micro-op to
reach the head. The trap unit lowers ``i_irq[t]`` no later
than the cycle after the interrupt's trap.

A pending interrupt lets a head instruction whose non-retryable micro-op
has left on an issue port retire whole first, in a later cycle if its other
micro-ops are not yet done, and is then taken at the next instruction. A
non-retryable micro-op that has not issued is held from issue for four
cycles, and the interrupt is then taken before its instruction. When an
instruction that holds a non-retryable micro-op raises an exception on any
of its micro-ops, the exception trap is taken at the instruction, unless
that interrupt goes first. The trap names the instruction's PC and the
cause and trap value of its oldest excepting micro-op, and nothing of the
instruction retires. An MMIO access that the instruction has already
performed is not repeated by the engine, because the trap unit redirects
fetch. The trap is taken in the same way while a head flush is pending (a
rebuild, a rollback of an empty window or a hang flush), except for a
rollback whose instruction's non-retryable micro-op has left (see Kill and
refetch). The pending flush then ends with the trap, and no kill or refetch
follows for it, because the trap's kill and committed-map copy leave nothing
for the flush to repair.

A machine check trap has kind machine check, cause 63 and trap value 0. Its
PC is that of the oldest micro-op in the thread's window, or of the last
retired micro-op when the window is empty. After a rollback that leaves
the window empty, that is the last micro-op that retired before the
rollback. The thread then stays in
check-stop until reset (``o_rt_ckstop[t]``): it takes no decode lane,
retires nothing and sends no further kill or trap. The other thread is not
affected unless the error was in a shared structure (free list, shadow
queue). The syndrome register logs the first error report, and the
machine-check counter counts the entries into check-stop.

``o_fflags`` follows the retire point. A retired FP micro-op accrues its
flags into it or replaces them, and a rollback to X restores the flags as
of X, the value left by the micro-ops older than X, because the retires from
X on are undone. The restored value is on ``o_fflags`` from the second cycle
after the rollback start. A machine check does not change the flags. A
thread that is check-stopped after its own rollback has started therefore
shows the flags as of the rollback target until reset, even when its
machine-check kill comes in the cycle after the start.

Retire trace
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``o_rt_valid[l]``, ``o_rt_lane[l]``
     - out
     - Micro-ops of thread ``o_rt_tid`` retired in the previous cycle, in
       program order from lane 0: tags, PC, instruction end, destination
       with its committed tag, FP flags.
   * - ``o_rt_harden[t]``
     - out
     - The hardening point H.
   * - ``o_rt_rollback[t]``, ``o_rt_rollback_seq[t]``
     - out
     - A rollback of thread *t* to the named micro-op starts in this cycle,
       or an older one extends the running rollback.
   * - ``o_rt_ckstop[t]``
     - out
     - Thread *t* is in check-stop.

A micro-op retired in cycle *r* is reported in *r* + 1 and hardens at the
end of *r* + 12. Its value can be read through ``dst_tag`` from *r* + 1 on.

APB4 slave
----------

A 32-bit APB4 slave with a 12-bit byte address. Every access completes with
no wait state. ``PSTRB`` selects the bytes written, ``PPROT`` is ignored,
and an access to an unmapped offset, or to an offset that is not a multiple
of four, returns zero and ``PSLVERR``. No register has a writable bit above
bit 15. A write
takes effect at the end of its access cycle, so the rename stage uses a new
cap from the following cycle.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 16 8 16 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5742_0100
     - Block identifier and version.
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [0] two threads, [1] FP, [2] load-hit speculation, [15:8] ROB rows,
       [23:16] checkpoints per thread.
   * - 0x010, 0x014
     - ``CAP_T0``, ``CAP_T1``
     - RW
     - see text
     - [7:0] reorder-buffer entries, [15:8] scheduler entries the thread
       may hold. ``CAP_T1`` is unmapped in a one-thread build.
   * - 0x020
     - ``STARVE``
     - RW
     - 0x10
     - [7:0] cycles in which a thread has a valid lane and room under its
       own caps but is not picked, before it is forced.
   * - 0x024
     - ``REPLAY``
     - RW
     - 0x4008
     - [7:0] replays within one 256-cycle interval that turn load-hit
       speculation off, [15:8] how long it stays off, in units of 16
       cycles. Either field at 0 keeps speculation on.
   * - 0x028
     - ``HANG``
     - RW
     - 0x4000
     - [15:0] cycles in which a thread may hold a head micro-op and retire
       nothing before its head is flushed and refetched. A second hang
       before the thread retires again is a machine check. 0 turns the
       check off.
   * - 0x040
     - ``SYND``
     - RO
     - 0
     - Logged error: [0] valid, [1] overflow, [5:2] source, [13:6]
       index, [14] thread, [15] thread known, [16] kind (0 corrected,
       1 machine check).
   * - 0x044
     - ``SYND_CLR``
     - WO
     - none
     - Writing 1 to [0] clears ``SYND``.
   * - 0x050
     - ``CNT_CE``
     - RO
     - 0
     - Error reports, at most one for each unit and cycle whatever their
       outcome, so two result errors in one cycle count once, and head
       hangs. A hang is counted when it is decided, also when a machine
       check overtakes its flush. A report that ends in a machine check is
       counted here once and in ``CNT_MCHECK``.
   * - 0x054
     - ``CNT_ROLLBACK``
     - RO
     - 0
     - Post-retire rollbacks, one for each thread whose rollback starts.
       An extension is not counted, and a cluster error that rolls back
       both threads counts two.
   * - 0x058
     - ``CNT_REPLAY``
     - RO
     - 0
     - Replays, see below.
   * - 0x05C
     - ``CNT_MCHECK``
     - RO
     - 0
     - Machine checks.
   * - 0x060
     - ``CNT_RETRY``
     - RO
     - 0
     - Single-micro-op retries.

The cap reset values let each thread use most but not all of each shared
structure: a reorder-buffer cap of 160 entries and a scheduler cap of 96
entries in a two-thread build, and the whole structure in a one-thread
build. A cap is compared in rows of four, so a thread may hold a new row
only while its rows times four plus four stay within its cap. The reset
values are 0x60A0 in a two-thread build, 0x70C0 in the one-thread build and
0x1C40 in the reduced build. A reorder-buffer cap below 4, or a scheduler
cap below the entries of the thread's next instruction, stops the thread's
rename until it is raised, and the hang check does not see it. The
counters are 32 bits wide and saturate at
all ones. Reports and events are registered on entry to ``wb_ras``, so
``SYND`` and the counters are written one cycle after they reach it.

``SYND`` logs the first error report after reset or a clear, and every
later report sets overflow, with one exception. Reports in the cycle of the
logged one do not set overflow. A report whose outcome is a
machine check replaces a logged corrected error, so that after a check-stop
``SYND`` names its cause. Of several reports in one cycle a machine check is
logged ahead of a corrected error, and then the lowest-numbered unit. Every
result error is logged, whether it is retried, rolled back or machine
checked. The kind is machine check for the sources ``ES_COMMIT_MAP``,
``ES_FREE_LIST``, ``ES_SHADOW``, ``ES_ROLLBACK_NR``, ``ES_UNKNOWN_TAG``,
``ES_HANG`` and ``ES_ORDER_NR``, and for a result or entry error that a machine check ends at
the head (a third result failure, a result error in an instruction that
holds a non-retryable micro-op, or an entry parity error in a head row that
holds one). Such a head
outcome is logged again with kind machine check, but it is the same
report, so ``CNT_CE`` does not count it twice. A head hang that flushes
its thread is counted in ``CNT_CE`` but is not a report and is not logged.
Only the second hang at the same micro-op is logged, as ``ES_HANG``.

The index field of ``SYND`` names the failing entry as follows.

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
     - ``{fp, queue, bank or queue entry}``, or for a refill pointer
       ``{fp, 2'b11, 5'd0}`` (head) or ``{fp, 2'b11, 5'd1}`` (count), thread
       unknown
   * - In-flight or checkpoint mask
     - ``ES_FREE_LIST``
     - ``{fp, 2'b01, mask}``, where mask is 13 *t* + *c* for checkpoint
       *c* of thread *t* and 13 *t* + 12 for its in-flight mask (5 *t* +
       *c* and 5 *t* + 4 in the reduced build)
   * - Committed map
     - ``ES_COMMIT_MAP``
     - ``{fp, 2'b00, arch}``, thread known
   * - Shadow queue or walk buffer
     - ``ES_SHADOW``
     - ``{fp, walk, entry}``, thread known (the thread named by the
       entry). ``walk`` is set for a row read by the walk. A pointer or
       count is named by entries 48 to 53 with ``walk`` clear and the
       thread unknown.
   * - Reorder-buffer entry, entry status or exception record
     - ``ES_ROB``
     - ``{row, lane}``, thread known. A fault of a whole head row or of
       the exception record names the first lane shown, a walk row
       lane 0, and dropped walk marks the head row and lane 0.
   * - Scheduler payload
     - ``ES_IQ_PAYLOAD``
     - ``{queue, port, entry}``, thread unknown. A memory-queue failure
       found outside payload read carries port 0.
   * - Result error, in flight or late
     - ``ES_RESULT``
     - completion port, thread known. Of several result errors in one
       cycle the lowest port is logged, a hardened or unknown tag first.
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
   * - Rollback of an empty window meeting a non-retryable micro-op
       that has left on an issue port
     - ``ES_ROLLBACK_NR``, logged by ``wb_commit``
     - ``{row, lane}`` of the head, thread known
   * - Second hang at the same head micro-op
     - ``ES_HANG``, logged by ``wb_commit``
     - ``{row, lane}`` of the head, thread known
   * - Ordering violation in an instruction whose non-retryable micro-op
       has left on an issue port
     - ``ES_ORDER_NR``
     - ROB index ``{row, lane}`` of the load that the report names,
       thread known

A replay is a cycle in which a speculative load reports a miss or a bank
conflict or has its own packet cancelled, however many micro-ops it
cancels. Replays are counted in fixed intervals of 256 cycles from reset.
When the count of an interval reaches ``REPLAY[7:0]``, load-hit
speculation is turned off from the next cycle for ``REPLAY[15:8]`` x 16
cycles, and the count restarts. Replays of speculative loads that report
after speculation is off are counted too. A count that reaches the limit
while speculation is off starts the off time again. Loads issued while it
is off wake their dependents on the hit report. When speculation is back
on, a memory port issues no load three cycles after a load with a
destination that it issued in one of the last three cycles of the off
time. A load killed in the cycle of its own cancel makes no replay. A write
of ``REPLAY`` applies to the count's compare from the next cycle. An off
time already running keeps its length, also after a write of 0.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Two completions for one micro-op in one cycle
     - Only the address and data halves of a store may do this. Both are
       recorded.
   * - A completion and the kill that covers its micro-op, same cycle
     - The completion is dropped.
   * - A completion or branch resolution and the cancel of its packet,
       same cycle
     - The completion or resolution is dropped.
   * - A completion or branch resolution naming a micro-op that has
       retired or was killed
     - Both are dropped. A completion with ``res_err`` set is still an
       error report (see Completion and wakeup reports).
   * - A completion and the retire of an older micro-op in its row
     - Both take effect. The completed micro-op can retire from the next
       cycle.
   * - Mispredicts or flushes on both threads in one cycle
     - Both proceed. A checkpoint copy on one thread proceeds while the
       other walks. The single reorder-buffer walk alternates between
       threads by row.
   * - A mispredict and a flush of the same thread in one cycle
     - The event on the older micro-op wins. The other is dropped.
   * - A second event on a thread while a recovery is in progress
     - Events are compared by their first killed micro-op. An older event
       replaces the current one, and so does a mispredict at the same
       point, because the branch is older than every micro-op from that
       point on. A checkpoint copy ends a walk, and an older walk, or one
       at the same point, continues from where the current one is. Any
       other event at the same point, and a younger event, is dropped.
   * - An interrupt and an exception at the head
     - The interrupt is taken, unless the head instruction holds a
       non-retryable micro-op that has left on an issue port. Then the
       exception trap is taken, and the interrupt at the next instruction.
   * - An error report in the cycle a micro-op would harden
     - H does not move in that cycle, so the report can still roll the
       micro-op back.
   * - An error report in the cycle its micro-op retires
     - The micro-op is treated as retired, and the thread rolls back to it.
   * - An older error of a thread during its rollback
     - The rollback extends to the older micro-op. A younger one, or one at
       the same micro-op, is dropped.
   * - Errors of both threads in one cycle
     - Each thread rolls back on its own, and both walks run at once.
   * - An error and a mispredict of the other thread in one cycle
     - Both proceed.
   * - A rollback that covers a retired non-retryable micro-op
     - Machine check (``ES_ROLLBACK_NR``).
   * - An error report for a thread in check-stop
     - Ignored.
   * - An APB write to a cap and a rename decision in one cycle
     - The rename decision uses the old value.
   * - An LSU report and a kill that covers its load, same cycle
     - The report is dropped.
   * - A miss report of a load and the issue of its dependent, same cycle
     - The dependent's packet is cancelled in the next cycle.
   * - The two parts of one store
     - They issue in either order, each on either port, never both in one
       cycle.
   * - Two memory micro-ops ready in one cycle
     - The older one goes on MEM0, the younger on MEM1. A port that cannot
       issue a load in that cycle (see APB4 slave) passes over loads.
