Physical design
===============

Wabash-SMT is synthesized and laid out with the OpenROAD flow scripts on the
ASAP7 PDK, at one clock of 2,600 ps (about 384 MHz). One flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraints.sdc``) serve
every build. The variable ``WB_BUILD`` picks the file list, and the RTL is the
same for all builds.

Builds
------

.. list-table::
   :header-rows: 1
   :widths: 14 18 18 50

   * - Build
     - File list
     - Make target
     - Taken to
   * - full
     - ``rtl/wb_full.f``
     - ``make synth``
     - Yosys synthesis and OpenSTA at the slow corner
   * - reduced
     - ``rtl/wb_reduced.f``
     - ``make synth``, ``make pnr``
     - synthesis and OpenSTA, then the whole flow to detailed routing and
       the sign-off checks of ``syn/pnr_check.tcl``

``make synth`` writes into ``build/syn/<build>/`` and prints the cell count
and the worst setup slack of each build. The ten worst paths are in
``build/syn/<build>/sta.rpt``. ``make pnr`` copies ``rtl/`` and ``syn/`` into
``build/pnr/src/`` and runs the flow there on four cores, so edits made while
it runs do not reach it. It stops after synthesis when the reduced build has
40,000 cells or more.

The flow reads the sources through the slang front end. Synthesis keeps
every unit above 1,000 gate equivalents as a module, so that timing reports
name the unit a path crosses. ABC maps with the flow's area script, because
the speed script did not finish the reduced build's ready table in 13
minutes.

Area plan
---------

The reduced build counted 265,931 cells with 27,719 flops before the area
rework, against a limit of 40,000. The plan below sets a budget per unit
and estimates each unit from its flops, read and write ports, compares and
parity trees. A flop counts as one cell, a flop written by row behind a
clock gate needs no hold multiplexer, a read port costs about 0.6 cells per
bit and row it selects from, an 8-bit tag compare about ten cells, and a
register-file macro one cell. The reduced build's sizes are one thread, 16
ROB rows, 96 integer registers (8-bit tags), four checkpoints, a 48-entry
shadow queue, eight poison bits and eight integer wakeup slots. The plan
sets the scheduler depths of the reduced build to 2 x 8 integer entries and
12 memory entries, which the requirements leave free. The full build keeps
every size of the requirements.

.. list-table:: Area plan, reduced build (ASAP7 cells by ``make synth``)
   :header-rows: 1
   :widths: 16 9 31 28 8 8

   * - Unit
     - Before
     - Structures after the change
     - Change
     - Estimate
     - Budget
   * - ``wb_dispatch``
     - 4,969
     - D1 and D2 lane registers (about 580 flops), 18 five-bit source
       compares, caps and counts
     - a branch ends its group, a PC break starts one, PC users steered
       to queue 0
     - 3,000
     - 2,500
   * - ``wb_rat`` maps and checkpoints
     - 21,337
     - map of 32 tags with a parity bit each (288 flops), 12 reads of 32
       entries, four-lane bypass, checkpoint rows in ``wb_ram_1r1w``
     - checkpoint rows in the RAM wrapper, parity checked on the entries
       read, copied and restored
     - 3,000
     - 3,000
   * - ``wb_rat_ready``
     - 31,607
     - ready bit and eight poison bits per register (864 flops), eight
       integer source reads of 96 registers, slot decode
     - one poison write per poison-carrying slot, reads only where a
       source can be of the domain, D1 bypass only from slots that can
       wake in D1
     - 7,000
     - 3,500
   * - ``wb_freelist``, integer domain
     - 38,377
     - free vector, in-flight and four checkpoint masks (576 flops) with
       word parity, committed map (288 flops), refill queue, shadow rows
       in ``wb_ram_1r1w``
     - check on read, word parity updated with each change, in-place walk
       from the shadow tail
     - 5,000
     - 5,000
   * - ``wb_rob``
     - 41,738
     - per-entry done, exception, error and non-retryable flops (256),
       one oldest-exception record, completion decode of eight ports,
       head read-ahead registers, row payload and both PC copies in
       register-file macros
     - rows in the RAM wrapper with a registered read, one PC per row with
       lane offsets, late fields in flops
     - 4,000
     - 4,000
   * - ``wb_iq_int``, both queues
     - 52,233
     - 16 entries of about 62 flops, 2 sources x 8 slots of tag compares
       and poison select per entry, two 8 x 8 age matrices, payload of 53
       bits per entry read by four ports, four packet registers, four
       parity trees
     - entry and payload split, slots restricted per source, entry parity,
       depth 2 x 8
     - 9,600
     - 7,000
   * - ``wb_iq_mem``
     - 38,331
     - 12 entries, 3 sources x 8 slots of compares and poison select,
       payload read by two ports, split store issue, at-head match from
       registers
     - the same split, room counted from registers, depth 12
     - 8,500
     - 4,500
   * - ``wb_replay``
     - 2,155
     - load shadows, poison kill, backoff counters
     - none planned beyond synthesis of the smaller ports
     - 1,500
     - 1,200
   * - ``wb_commit``
     - 26,756
     - retire select, 12-stage hardening line (120 flops), window
       sequence numbers in flops (160), window PCs and flags in
       ``wb_ram_1r1w``
     - per retire group one PC with lane offsets, the fflags before it and
       each lane's flags
     - 3,500
     - 3,000
   * - ``wb_recover``, ``wb_recover_err``
     - 6,495
     - kill bundle, walk sequencing, error classifier
     - none planned beyond the changed ports
     - 3,000
     - 2,800
   * - ``wb_ras``
     - 2,239
     - APB registers, syndrome, counters
     - a head-hang limit field
     - 1,500
     - 1,500
   * - ``wb_top`` glue
     - 1,618
     -
     -
     - 1,000
     - 1,000
   * - total
     - 265,931
     -
     -
     - 50,600
     - 39,000

The budgets sum to 39,000, under the limit, but the estimates sum to about
50,600. The difference sits in three places where every feature needs its
compares and reads: the wakeup tag compares and poison selection of the
integer and memory schedulers (about 7,900 cells at the planned depths),
and the eight source reads of the ready table with their poison (about
4,300). Load-hit speculation with exact poison cancel needs the poison of
every woken source, and back-to-back wakeup needs the compares in every
entry, so neither can be dropped. The smallest total the plan can show
with every feature is therefore about 50,600 cells, under the 60,000 cells
at which ``make pnr`` lays the build out. A count between 40,000 and 60,000
is listed as a miss of the budget.

Area after the rework
---------------------

The table gives each unit's ASAP7 cells after the rework, from one run of
the reduced half of the ``make synth`` recipe on the integrated tree before
its last changes to the testbench, the gate check and the free-list mask
assertions (none of which is synthesized). A unit's figure is the sum of
its instances in ``synth_stat.txt``. The reduced build counts 158,940
cells, with 13,467 flops, 106 clock gates and 11 ``fakeregfile_32x46``
macros (the reorder-buffer rows and PC copies and the rollback-window
records). That is 40% below the 265,931 cells before the rework but four
times the limit of 40,000 and over the 60,000 at which ``make pnr`` lays
the build out, so every unit misses its budget and no layout was run.

.. list-table:: ASAP7 cells by unit, reduced build, ``make synth``
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Before
     - After
     - Budget
   * - ``wb_dispatch``
     - 4,969
     - 5,723
     - 2,500
   * - ``wb_rat`` maps and checkpoints
     - 21,337
     - 16,016
     - 3,000
   * - ``wb_rat_ready``
     - 31,607
     - 8,044
     - 3,500
   * - ``wb_freelist``, integer domain
     - 38,377
     - 27,354
     - 5,000
   * - ``wb_rob``
     - 41,738
     - 20,718
     - 4,000
   * - ``wb_iq_int``, both queues
     - 52,233
     - 32,142
     - 7,000
   * - ``wb_iq_mem``
     - 38,331
     - 23,806
     - 4,500
   * - ``wb_replay``
     - 2,155
     - 1,706
     - 1,200
   * - ``wb_commit``
     - 26,756
     - 12,706
     - 3,000
   * - ``wb_recover``, ``wb_recover_err``
     - 6,495
     - 6,980
     - 2,800
   * - ``wb_ras``
     - 2,239
     - 2,139
     - 1,500
   * - ``wb_top`` glue
     - 1,618
     - 1,605
     - 1,000
   * - total
     - 265,931
     - 158,940
     - 39,000

The integer queues were measured again alone after the lane images became
shared (see Integer scheduler area). ``make synth-unit UNIT=wb_iq_int
BUILD=reduced`` counts 27,551 cells for them, against 32,126 for the design
in the table. The whole reduced build was not synthesized again.

The largest remaining parts are the shadow queue of the free list (13,235
cells, its 48 rows in flops behind row clock gates with a pop and a walk
read), the per-entry status of the reorder buffer (``wb_rob_entry``, 11,122
cells), the integer queues' wakeup compares (3,636 cells per queue) and
payload reads, the memory queue's wakeup compares and payload reads (10,610
cells together), the speculative map with its twelve reads, and the
checkpoint rows of ``wb_rat``, which that run kept in flops (4,236
cells). The worst setup slack of that run is -680 ps at the slow
corner, on a path from the kill register of ``wb_recover`` through the
reorder-buffer head, the retire decision of ``wb_commit``, its trap and
recovery request and the shadow-queue room back into the row release of
``wb_rob``.

The full build was synthesized once on the same tree with the full half of
the recipe. It counts 626,932 cells (866,435 before the rework), with
47,876 flops, 249 clock gates, 18 ``fakeregfile_32x46`` and 8
``fakeregfile_64x64`` macros. The integer queues (101,244 cells), the two
free-list domains (95,059 and 81,418), the memory queue (81,635), the FP
scheduler with its domain logic (74,395), the reorder buffer (69,251) and
``wb_rat`` with its ready table (67,930) are the largest units. Its worst
setup slack is -1,400 ps (total -11,256,201 ps) on the same path as in the
reduced build, from the kill register of ``wb_recover`` to the row release
of ``wb_rob``.

Retire path and the commit units
--------------------------------

That path was cut in ``wb_commit`` and ``wb_recover``. The room hold of
retire no longer takes the machine-check request, which passes the kill
compare at the head and ``wb_recover``. It takes the head lanes without the
kill and the registered machine-check sources of ``wb_recover``
(``o_mcheck_early``) instead, and the head hang that stops retire uses the
kill flag rather than the kill compare (see Retire and hardening in the
microarchitecture). The reduced half of the ``make synth`` recipe, run
with only this change to these units, counts 158,816 cells and gives a
worst slack of -478 ps (total -105,925 ps). Its eight worst paths start at
the tail pointer of the integer shadow queue and run through the shadow
row parity check and the free list's error report, the error hold of
``wb_top`` and the room hold of ``wb_commit``, the held room of the shadow
queue, the retire mask and the row release of ``wb_rob``
(``u_rob/u_pool/drop_rows_r`` and ``drop_free_r``). An error report of a
unit holds H in its own cycle, so that path remains while the reports
leave their units unregistered. The next two (-393 ps) ran from the kill
register through the head flush request of ``wb_commit_trap`` and the
event select of ``wb_recover`` back into the pending flush of the trap
unit, which now takes the taken flag a cycle late. That change and the
area changes below were not timed with the whole build, and the full
build was not synthesized after any of them.

The commit, recovery and RAS units were then reduced. In a build without
FP the head flags, the flag restore of the window and the FP ports of the
classifier are not built, the window compares eight sequence-number bits
per group, the delay line is trimmed at one stage, the retire candidates
are not trimmed (a rollback start blocks retire), the last retired PC sits
behind a clock gate, and the report fields of ``wb_ras`` are not reset.
The figures below are from ``make synth-unit UNIT=<module> BUILD=reduced``,
the unit alone with the constraints of the top, so they differ from the
per-unit sums of the whole build above. "Before" is the tree before these
changes.

.. list-table:: ASAP7 cells, ``make synth-unit``, reduced build
   :header-rows: 1
   :widths: 40 20 20 20

   * - Module
     - Before
     - After
     - Budget
   * - ``wb_commit`` (with its window and trap)
     - 12,291
     - 9,832
     - 3,000
   * - ``wb_recover``
     - 3,130
     - 3,181
     - 2,800 (with the classifier)
   * - ``wb_recover_err``
     - 3,586
     - 2,495
     -
   * - ``wb_ras``
     - 1,950
     - 1,828
     - 1,500

The worst path of ``wb_commit`` alone stays the rollback lookup from
``i_rb_seq`` to ``o_rb_inst_seq`` between the port delays of the top
(-422 ps after, -417 ps before). Every unit still misses its budget. The window (5,116 cells of
``wb_commit`` after the change) keeps two compares per group, with H and
with the rollback target, and a rollback lookup over sixteen groups.

The memory scheduler and ``wb_replay`` were later reworked and measured
alone with ``make synth-unit UNIT=<module> BUILD=reduced``, before and after,
on the same tree. The whole build was not synthesized again, so the totals
above do not include these changes.

.. list-table:: ASAP7 cells of one unit, reduced build, ``make synth-unit``
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Before
     - After
     - Budget
   * - ``wb_iq_mem``
     - 23,834
     - 18,896
     - 4,500
   * - ``wb_replay``
     - 1,603
     - 1,639
     - 1,200

In ``wb_iq_mem`` the payload moved into sixteen ``fakeregfile_32x46``
macros, and the entry flops shrank from 1,236 to 384. The macros are larger
than the flops and gates they replace, so the unit's area in the same
report rises from about 3,200 to 3,749 square microns. Of the 18,896 cells,
the wakeup compares of the entries take 5,484 (two sources), those of the
D2 bank images 1,964, lane steering and picks 1,456, the age matrix 1,162,
and the rest of the queue 8,798, which includes the per-entry kill
compares, the poison and ready updates, the bank select of both read ports
and the parity trees. ``wb_replay`` lost 18 flops, but the area mapping
traded them for more small gates, so its count rose. The worst setup slack
of ``wb_iq_mem`` alone is 581 ps after the rework (598 ps before), on the
path from ``i_wr_valid`` to the thread count.

Constraints
-----------

All values are in picoseconds. Every input except ``i_clk`` and every output
carries a separate minimum and maximum delay.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Constraint
     - Value
     - Reason
   * - ``i_clk`` period
     - 2,600
     - the core clock
   * - input delay, maximum
     - 780
     - 30% of the period. Every neighbor launches from a flop and keeps 30%
       of the cycle for its own logic and wire.
   * - input delay, minimum
     - 30
     - a bare clock-to-Q of an ASAP7 flop at the fast corner (about 34)
   * - output delay, maximum
     - 780
     - 30% of the period for the neighbor's logic, wire and setup
   * - output delay, minimum
     - −10
     - the hold time of a neighbor's capture flop at the fast corner, with no
       logic in front of it
   * - input drive, output load
     - BUFx2, 4 fF
     - a small buffer drives each input and each output sees a few gate
       inputs

The reset ``i_rst_n`` is synchronous and is timed as a data input with the
same delays. Its net is not buffered before placement, so the OpenSTA run of
``make synth`` sets a false path from it. ``make pnr`` times it in full.

The combinational path from ``i_dec_valid`` and ``i_dec_uop`` to
``o_dec_ready`` is left with the 1,040 ps between the two 780 ps budgets.

The corners are WC (SS, 0.63 V, 100 °C) and BC (FF, 0.77 V, 25 °C). Both are
checked for setup and hold after routing. Synthesis maps against WC.

Clock gates
-----------

For synthesis ``syn/wb_clk_gate.sv`` replaces the behavioural latch of
``rtl/wb_clk_gate.sv`` with the PDK's integrated clock gate
``ICGx1_ASAP7_75t_R`` (``i_en`` on ``ENA``, ``i_test_en`` on ``SE``). The
platform marks the ICG cells as do-not-use, which only stops the tools from
inserting or resizing them, so the instances are kept and timed with the
cell's own clock-gating checks. Simulation, lint and ``make elab`` still
read the behavioural model, so the elaboration check keeps its single
intended latch.

RAM macros
----------

``wb_ram_1r1w`` sends an array over its ``MACRO_BITS`` threshold (4,096
bits, the flow's limit, unless the instance sets it lower) to
``wb_regfile_macro``. For synthesis ``syn/wb_regfile_macro.sv`` replaces its
simulation model with ASAP7 ``fakeregfile`` macros (1R1W, separate read and
write clocks tied to ``i_clk``, write mask tied high). It picks the
shallower of the 32x46 and 64x64 regfiles that holds every row and places
as many side by side as the width needs. The platform offers no other
regfile but 128x64. A macro counts as one cell in the flow, so the
reorder-buffer arrays set the threshold to 0 (``ROB_MACRO_BITS``) and are
macros in every build. The checkpoint rows of ``wb_rat`` set it to 0 as
well.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Array
     - Full build
     - Reduced build
     - Macros (full, reduced)
   * - ROB rows of thread *t* (``u_rob.g_read[t].u_read.u_ram``), one per
       thread
     - 48 x 148
     - 16 x 140
     - 3 x ``fakeregfile_64x64``, 4 x ``fakeregfile_32x46``
   * - ROB PC array for retire (``u_rob.u_pc.u_ram``)
     - 48 x 45
     - 16 x 45
     - 1 x ``fakeregfile_64x64``, 1 x ``fakeregfile_32x46``
   * - second ROB PC array (``u_rob.u_pc.u_copy_ram``)
     - 48 x 45
     - 16 x 45
     - 1 x ``fakeregfile_64x64``, 1 x ``fakeregfile_32x46``
   * - checkpoint array (``u_rat.u_ckpt_ram``)
     - 24 x 640
     - 4 x 288
     - 14 x ``fakeregfile_32x46``, 7 x ``fakeregfile_32x46``

The checkpoint array of the full build holds 20,608 bits for 15,360 (75%,
4 spare columns) in 1,430 um² of outline. Ten 64x64 macros would hold it
with 37% use and 2,340 um². The macro libraries define no function, so the
old-data read of a row written in the same cycle is the RTL model's
behaviour only. They also have one corner, so the same macro timing is used
at WC and BC.


Measured results
----------------

Every figure below comes from one run of the ``make synth`` recipe, with
the Yosys cell count of ``reports/asap7/wb_top_<build>/base/synth_stat.txt``
and the OpenSTA report ``sta.rpt``. Slack is setup slack at the WC corner
with an ideal clock and no wire load, with the reset false path described
under Constraints. The columns "Reduced" and "Full" are the RTL of this
tree before its last change to ``wb_commit`` (the rebuild behind a
non-retryable head micro-op, which was not synthesized). The column
"Reduced, retire rework" is the reduced build with only the rework of the
retire path described under Worst paths, and "Before" the tree before that
rework, both on the same machine.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Figure
     - Reduced
     - Full
     - Reduced, retire rework
     - Before
   * - cells (Yosys, ASAP7)
     - 265,931
     - 866,435
     - 267,855
     - 272,059 (full 857,924)
   * - flops (``DFFHQx4``)
     - 27,719
     - 65,923
     - 27,621
     - 27,610
   * - clock gates (``ICGx1``)
     - 159
     - 288
     - 159
     - 143
   * - cell area
     - 34,937 um²
     - 110,081 um²
     - 34,939 um²
     - 35,270 um²
   * - worst setup slack, WC
     - −443 ps
     - −1,082 ps
     - −87 ps
     - −755 ps (full −1,488 ps)
   * - total negative slack, WC
     - −6,364 ps
     - −85,551 ps
     - −348 ps
     - −1,188,201 ps (full −19,875,032 ps)

The reduced build is 6.6 times the limit of 40,000 cells. ``make pnr`` was
last run on an earlier tree, where its own synthesis counted 251,021 cells
and ``syn/cells.sh`` stopped the target with "cells: at or over the limit of
40000" before floorplanning, so no layout figure exists. The Yosys check of
the reduced build (``synth_check.txt``) reports no problem, so it found no
combinational loop, undriven or multiply driven net.

In these runs the worst paths of both builds ended in the room, free count
and bank pointers of the memory queue's bank write
(``u_iq_mem/u_write/u_bank_write``). They started at the head row of the
reorder buffer list, passed the head sequence number through ``wb_commit``
(about 850 ps), and then the memory queue's head compare, part requests,
age select and the next-cycle occupancy that the bank write counted. The
queue has since been changed, and its figures are under Memory scheduler
timing and area. In the full build the ready table of ``wb_rat_ready`` (145,724 cells), the
reorder buffer (71,200), the in-flight and checkpoint masks (53,565 and
40,242) and ``wb_rat`` (51,486) are the largest modules.

Reorder buffer and dispatch alone
---------------------------------

``wb_rob`` and ``wb_dispatch`` are synthesized alone with ``make synth-unit
UNIT=<unit> BUILD=reduced``, which runs the ORFS synthesis of the flow on
one unit and keeps its submodules as modules. Each figure counts ASAP7
cells with the submodules, and a ``fakeregfile_32x46`` macro counts as one
cell. "Before" is the tree ahead of the changes below. "After" was
measured on this tree before its last edits, which changed only formatting,
comments and assertions.

.. list-table:: ASAP7 cells, reduced build, ``make synth-unit``
   :header-rows: 1
   :widths: 40 15 15 15

   * - Module
     - Before
     - After
     - Budget
   * - ``wb_rob``
     - 21,484
     - 16,489
     - 4,000
   * - of which ``wb_rob_entry``
     - 11,902
     - 8,386
     -
   * - of which ``wb_rob_exc``
     - 2,397
     - 1,992
     -
   * - of which ``wb_rob_pool``
     - 1,481
     - 918
     -
   * - of which ``wb_rob_pc``
     - 1,256
     - 1,256
     -
   * - of which ``wb_rob`` itself, with ``wb_rob_list`` and ``wb_rob_read``
     - 4,436
     - 3,925
     -
   * - ``wb_dispatch``
     - 5,604
     - 4,601
     - 2,500
   * - of which ``wb_dispatch_group``
     - 2,194
     - 1,735
     -

The worst setup slack of the unit runs, with the ports constrained as in
the top, is 348 ps for ``wb_rob`` (275 ps before) and −76 ps for
``wb_dispatch`` (−102 ps before, from ``i_iq_thread_cnt`` to
``o_dec_ready``). Both budgets are still missed.

The changes were these. Each completion, fill and MMIO report reads the
live bits, owner and count of the row it names through one one-hot row
select and is then decoded once by row and once by lane, and a one-thread
build compares no thread. The instruction ends and the owner and count of
each row are written through a clock gate per row, the busy mask is
replaced by the complement of the free mask, and a one-thread build counts
its rows from the free count. The decode exception is the youngest report
of its cycle and takes no age compare in ``wb_rob_exc``, whose record is
selected by an AND-OR of the one winner. The row count of a decode
exception comes from a register set at allocation instead of a read of
the row counts. In ``wb_dispatch`` the D2 stage carries lane 0's PC and
the steps instead of four PCs, the D1 lane register is the output port
itself, and ``wb_dispatch_group`` sends only what it adds to the decoded
lanes.

The flow inserts a buffer for every bit of a module output that is driven
by a constant, by an input, by another output, or by a signal of another
name that logic inside the module also reads. The constant FP flags of a
build without FP, the report fields that ``wb_rob_entry`` passed on to its
parent and the D1 lanes of ``wb_dispatch`` cost about 2,300 such buffers
before. The fields
that the scheduler write shares with the reorder-buffer write (thread,
row, sequence number and destination) still cost about 250 in
``wb_dispatch``. Most of what remains of ``wb_rob`` is the entry status
with its per-port row select and decode, which these changes did not
halve. The flow (``make synth``) was not run on this tree. The reduced
build's top-level list (``make test`` with ``ONLY='^tb reduced '``) passed
25 of 25 on it, and ``tb_rob`` passed in the one-thread and reduced
builds. The unit testbench of the full and no-FP builds and the top-level
tests of the other builds were not run on it.

Cells by unit
-------------

The table takes the module hierarchy that ``make synth`` keeps
(``SYNTH_HIERARCHICAL``) from the ``synth_stat.txt`` of the runs in the
columns "Reduced, retire rework" and "Before" above. Every figure
counts ASAP7 cells of the unit with all its submodules. Modules under the
flow's keep size are flattened into their parent, so ``wb_rob_list`` is
counted in ``wb_rob``, and ``wb_iq_int``, ``wb_freelist`` and the glue of
``wb_top`` are counted under ``wb_top`` itself.

.. list-table:: ASAP7 cells per unit, reduced build (``make synth``)
   :header-rows: 1
   :widths: 46 18 18 18

   * - Unit (instance)
     - Reduced
     - Before
     - Share
   * - ``wb_rat`` (``u_rat``)
     - 52,944
     - 52,899
     - 19.8%
   * - of which ``wb_rat_ready`` (``u_ready``)
     - 31,607
     - 31,607
     - 11.8%
   * - of which checkpoint array (``u_ckpt_ram``)
     - 4,236
     - 4,236
     - 1.6%
   * - free list, per domain (``g_domain[*].u_domain``)
     - 38,377
     - 36,823
     - 14.3%
   * - of which shadow queue (``u_shadow``)
     - 15,936
     - 13,579
     - 5.9%
   * - of which committed map (``u_cmap``)
     - 11,403
     - 12,206
     - 4.3%
   * - of which masks (``u_masks``) and pool (``u_pool``)
     - 6,027
     - 6,027
     - 2.3%
   * - memory queue ``wb_iq_mem`` (``u_iq_mem``)
     - 38,331
     - 37,177
     - 14.3%
   * - ``wb_rob`` (``u_rob``)
     - 41,738
     - 41,359
     - 15.6%
   * - of which PC array (``u_pc_ram``)
     - 8,281
     - 8,281
     - 3.1%
   * - of which exception record (``u_exc``)
     - 6,635
     - 6,084
     - 2.5%
   * - ``wb_commit`` (``u_commit``)
     - 26,756
     - 33,909
     - 10.0%
   * - of which rollback window (``g_window[*].u_window``)
     - 20,765
     - 28,763
     - 7.8%
   * - integer queue 0 (``u_iq_int.g_queue[0].u_queue``)
     - 26,096
     - 26,087
     - 9.7%
   * - integer queue 1 (``u_iq_int.g_queue[1].u_queue``)
     - 26,137
     - 26,084
     - 9.8%
   * - ``wb_dispatch`` (``u_dispatch``)
     - 4,969
     - 4,969
     - 1.9%
   * - ``wb_recover_err`` (``u_recover_err``)
     - 3,554
     - 3,554
     - 1.3%
   * - ``wb_replay`` (``u_replay``)
     - 2,155
     - 2,155
     - 0.8%
   * - ``wb_ras`` (``u_ras``)
     - 2,239
     - 2,239
     - 0.8%
   * - ``wb_recover`` (``u_recover``)
     - 2,941
     - 2,941
     - 1.1%
   * - ``wb_top`` with the flattened modules
     - 1,618
     - 1,863
     - 0.6%

In the reduced build ``wb_rat`` alone holds more cells than the limit of
40,000, and the free list, the memory queue and the reorder buffer each
hold more than 80% of it. Most cells sit in four structures:

* The ready table of ``wb_rat_ready`` keeps a ready bit and a poison
  vector per physical register, decodes every wakeup slot and allocation
  lane, and reads every source with a same-cycle wakeup bypass.
* Each integer queue holds its payload, ready and poison bits in flops and
  compares every wakeup tag against every source of every entry.
* The rollback window of ``wb_commit_window`` compares the trim sequence
  number and the hardening point with every one of its 16 retire groups.
* The free list keeps the committed map, the shadow queue (1,440 data flops
  with a parity bit per row) and the in-flight and checkpoint masks in
  flops, because none of them reaches the 4,096-bit macro threshold.

The rollback window went from 28,763 to 20,765 cells when its records and
PCs moved behind a row clock gate per group, and then to 6,734 cells (see
Commit and recovery units) when the records moved into ``wb_ram_1r1w``.
The shadow queue grew from 13,579 to 15,936
cells, for the registered room (a second row of each bank read at the head
and eight sequence compares) and the packing ahead of the push mask. Its
rows were already behind row clock gates. Its pop and walk reads are
combinational, so they were left in flops (see Free list).

``syn/unit.sh`` (one unit alone, Yosys generic cells, flops legalized to
plain D flops) was not run for this table. Its counts are a different
measure and do not compare with the ASAP7 counts above.

Free list
---------

The free list checks each array where it is read, keeps word parity on the
allocation masks, and in one-thread builds walks the shadow queue in place.
``syn/unit.sh wb_freelist reduced`` counts the unit alone in Yosys generic
cells, on the tree before the change and after it.

.. list-table:: ``wb_freelist``, reduced build, ``syn/unit.sh``
   :header-rows: 1
   :widths: 60 20 20

   * - Design
     - Cells
     - Flops
   * - Every entry checked in every cycle, walk buffer
     - 40,892
     - 2,929
   * - Check on read, mask word parity, in-place walk
     - 30,403
     - 2,548

The in-place walk removes the 48 sequence comparators of the rollback
start, the held bits and scan pointer, and the restore state of the
committed map (a valid bit and a sequence number per register, compared
by every walk lane). Checking the shadow rows at the head and under the
walk replaces 48 row checkers and their priority tree with eight checkers.
The mask parity adds 15 flops (three words for the in-flight mask and each
of four checkpoint masks) and a word decode per tag. Forming it from the
tags costs less than an exclusive-or over the changed bits of each word,
which needs a gate per bit of every mask. That alternative was not
synthesized.

In one-thread builds the shadow rows now sit in eight ``wb_ram_1r1w``
banks, each mapped to a ``fakeregfile_32x46`` macro, and the pop and the
walk share their registered read. The committed map takes retire and walk
through one set of four write lanes, a pop and a walk step share one tag
decoder per lane, and the tag decoders compare each register index
instead of shifting a one. The table gives ASAP7 cells of
``make synth-unit UNIT=wb_freelist BUILD=reduced``, before the change and
after it. Each figure includes the part's submodules, and each macro counts
as three cells (the macro and two tie cells).

.. list-table:: ``wb_freelist``, reduced build, ``make synth-unit``
   :header-rows: 1
   :widths: 60 20 20

   * - Part
     - Before
     - After
   * - shadow queue
     - 13,715
     - 5,332
   * - committed map
     - 4,412
     - 2,885
   * - domain glue
     - 4,286
     - 3,452
   * - allocation masks
     - 3,120
     - 3,028
   * - free vector and allocation queue
     - 2,589
     - 2,620
   * - ``wb_freelist`` itself
     - 87
     - 87
   * - total
     - 28,209
     - 17,404

The masks and the allocation queue were not changed, so their figures show
the spread of the mapping between runs. The worst setup slack of the unit
alone went from -90 ps to -71 ps, both on the path from the checkpoint
restore inputs through the released mask and the refill to ``o_avail``.
The unit stays well above its budget of 5,000 cells. Most of the shadow
queue's remaining logic moves the four lanes between the banks and the pop
and walk ports (a rotation on each side), checks parity and compares
sequence numbers.

Commit and recovery units
-------------------------

The rollback window keeps in flops only what its lookup compares (first
sequence number, lane valid bits, instruction ends and a non-retryable bit
per group, 367 flops per thread). Each group's four lane PCs, four lane
flags, write-flag bits and the flags before the group (185 bits) go into a
16-row ``wb_ram_1r1w`` per thread. The window instance sets the wrapper's
``MACRO_BITS`` to 2,048, so the 2,960-bit array is mapped to five
``fakeregfile_32x46`` macros in the reduced build as well as the full one.
It is the only array of these units in a macro. The figures below are
ASAP7 cells of one ``make synth`` run of the reduced build on the tree
before the retire-trace registers moved behind a clock gate::

    cd build && TMPDIR=/tmp make -f $FLOW_HOME/Makefile NUM_CORES=2 \
        DESIGN_CONFIG=$PWD/../syn/config.mk WB_BUILD=reduced WORK_HOME=$PWD/syn synth

``syn/cells.sh`` counts 253,978 cells for the whole build in that run. The
"Before" column repeats the table above.

.. list-table:: ASAP7 cells of the commit and recovery units, reduced build
   :header-rows: 1
   :widths: 52 16 16 16

   * - Unit (instance)
     - After
     - Before
     - Budget
   * - ``wb_commit`` (``u_commit``) with its submodules
     - 13,079
     - 26,756
     - 3,000
   * - of which ``wb_commit`` alone
     - 5,151
     - 5,991
     -
   * - of which ``wb_commit_trap`` (``u_trap``)
     - 1,194
     - in ``wb_commit``
     -
   * - of which rollback window (``g_window[0].u_window``), with its 5
       macros and 2 wrapper cells
     - 6,734
     - 20,765
     -
   * - ``wb_recover`` (``u_recover``)
     - 3,008
     - 2,941
     - 2,800 with ``wb_recover_err``
   * - ``wb_recover_err`` (``u_recover_err``)
     - 3,582
     - 3,554
     -
   * - ``wb_ras`` (``u_ras``)
     - 2,130
     - 2,239
     - 1,500

``wb_commit`` and ``wb_commit_trap`` together grew by 354 cells for the
head-hang counter and the taken-flush handshake. ``wb_recover`` grew by 67
cells for the taken-flush output and the registered rollback PC, and
``wb_ras`` shrank by 109 cells with the ``HANG`` register added. None of
the three units meets its budget. Most of the window's remaining cells are
the per-group compares of the trim and hardening points and the 16-to-1
selects of the found and oldest groups.

``syn/unit.sh`` (Yosys generic cells) gives the same direction for the
window alone (``syn/unit.sh wb_commit_window reduced wb_regfile_macro``):
15,495 cells before, 5,029 with the records in the wrapper, and 4,557 after
the trim compare shares its subtraction and the last lane of a group is
formed without a carry into the row number.

Ready table and maps
--------------------

``syn/unit.sh wb_rat_ready <build>`` counts the ready table alone, and
``syn/unit.sh wb_rat <build> wb_rat_ready`` counts the maps and checkpoints
with the ready table kept as a black box. Both count Yosys generic cells.
Each row of the two tables below adds one change to the row above it.

.. list-table:: ``wb_rat_ready``, ``syn/unit.sh``
   :header-rows: 1
   :widths: 64 18 18

   * - Design
     - Reduced
     - Full
   * - Poison vector per register, set from every poison slot through its
       decoder, same-cycle compares on every read
     - 36,416
     - not run
   * - Poisoned wakeups held per slot with their whole poison vector until
       the report, table bit set when they leave, every stage compared, no
       FP slots without FP
     - 13,729
     - not run
   * - Held poison kept by load age, the last stage read through the table
       (the design)
     - 9,311
     - 34,094
   * - The design without load-hit speculation (reduced sizes with
       ``WB_NO_LOAD_SPEC``)
     - 5,328
     - not run

The last row is what the 96 ready bits cost with their ports alone: eight
slot decoders, four allocation decoders and eight 96-to-1 read
multiplexers. The held wakeups and the compares of the eight integer reads
against 14 held stages take the other 4,000 cells, of which the compares
alone take 3,746 (the design with the compares removed counts 5,565). A
per-register poison vector would put eight more bits through each read
multiplexer, which alone costs more than the compares.

.. list-table:: ``wb_rat`` without the ready table, reduced build, ``syn/unit.sh``
   :header-rows: 1
   :widths: 76 24

   * - Design
     - Cells
   * - Separate rename and walk write decoders for every map entry, and a
       checkpoint image formed through one decoder per lane up to the
       branch
     - 21,606
   * - One write port per lane and thread, shared by rename and walk
     - 18,952
   * - A branch ends its group, so the checkpoint takes the next value of
       the map
     - 16,188
   * - The third source reads only the FP map and has no read without FP,
       and no domain bit is stored without FP (the design)
     - 13,770

The twelve map reads (two integer sources and the previous mapping of four
lanes) take 6,542 of these cells, about 2.4 cells per bit and entry of the
seven-bit tags (measured with the reads tied off and the wrapper kept as a
black box, 5,452 cells). The checkpoint array in ``wb_ram_1r1w`` takes
1,776, since the design counts 11,994 with the wrapper kept as a black
box. Its four rows now go to seven 32x46 register-file macros, which the
RAM rules allow below 4,096 bits (see the table below). In the
full build the design counts 37,675 cells with the checkpoint macros kept
as black boxes (``syn/unit.sh wb_rat full wb_rat_ready wb_regfile_macro``).

The parity of every map entry is checked in every cycle. On the tree of
the second row this cost 460 cells (18,492 without the check, measurement
only). Checking only the entries read at rename would carry the parity bit
through the twelve 32-to-1 read multiplexers and add twelve checkers, so it
would cost more. The every-entry check also finds a flip in a thread that
is not renaming. The rebuild of an idle thread in ``wb_recover`` and the
``err_map_idle`` test depend on that report.

The area plan gives the reduced build 3,000 ASAP7 cells for the maps and
checkpoints and 3,500 for the ready table. The first row of
each table is the design that ``make synth`` counted in Cells by unit, at
21,337 ASAP7 cells for the maps and 31,607 for the ready table, so the
generic counts run from about equal to 15% above the ASAP7 counts. By that
measure the maps are four to five times their budget and the ready table
between two and three times. The map reads alone exceed the maps' budget.

``make synth-unit UNIT=wb_rat BUILD=reduced`` counts the maps, the ready
table and the checkpoint array in ASAP7 cells, each on its own line of
``synth_stat.txt``. Each row of the table below adds one change to the row
above it. The unit's ports carry the constraints of the top, and the worst
setup slack of every row is positive (71 ps before the changes and 65 ps
after them).

.. list-table:: ``wb_rat``, reduced build, ``make synth-unit``
   :header-rows: 1
   :widths: 52 12 12 12 12

   * - Design
     - Maps
     - Ready table
     - Checkpoints
     - Total
   * - Checkpoint rows in flops, slot and lane decoders formed by shifts,
       held wakeups not dropped at allocation
     - 11,741
     - 7,912
     - 4,236
     - 23,889
   * - Held wakeups dropped at allocation, two-level decoders, checkpoint
       rows in seven ``fakeregfile_32x46`` macros
     - 11,563
     - 7,835
     - 9
     - 19,407
   * - Map reads through a one-hot match and an OR
     - 10,732
     - 7,796
     - 9
     - 18,537
   * - No kill compare on the bus stage of the held wakeups
     - 10,518
     - 7,729
     - 9
     - 18,256
   * - Map writes through one matching port per entry (the design)
     - 10,280
     - 7,777
     - 9
     - 18,066

The ready table alone (``make synth-unit UNIT=wb_rat_ready BUILD=reduced``)
counts 8,470 cells with the drop at allocation and the shift decoders, and
7,693 with the two-level decoders. The drop compares the four allocated
tags with every held stage. Both parts remain
over their budgets of 3,000 and 3,500 cells. The map reads, the bypass and
the entry writes take most of the maps, and the eight integer reads with
their compares against 14 held stages and the twelve decoders take most of
the ready table. ``make synth`` was not run on this tree.

One domain alone (``wb_freelist_domain``, integer domain of the reduced
build with 96 registers) was measured on the tree with the checkpoint
masks starting empty.

.. list-table:: ``wb_freelist_domain``, reduced build
   :header-rows: 1
   :widths: 40 15 15 30

   * - Command
     - Cells
     - Flops
     - Budget
   * - ``syn/unit.sh wb_freelist_domain reduced``
     - 28,985
     - 2,547
     - 5,000 ASAP7 cells

The 48 latches of the row clock gates are counted apart from the flops.
The count is in Yosys generic cells, so it is not an ASAP7 figure, but at
almost six times the budget the domain cannot meet it in either measure
while the shadow rows, the committed map and the masks are flops.

The retire-trace clock gate was measured with ``syn/unit.sh`` only. Its
generic cells are not ASAP7 cells, so the budget column, which is in ASAP7
cells, is a reference and not a like-for-like comparison. The window's
macros are black boxes in both columns.

.. list-table:: Generic cells of the commit unit, reduced build (``syn/unit.sh <module> reduced wb_regfile_macro``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Module
     - Hold multiplexers
     - Gated trace
     - Budget (ASAP7)
   * - ``wb_commit`` with its submodules
     - 8,900
     - 8,745
     - 3,000
   * - ``wb_commit_window``
     - 4,557
     - 4,557
     -

The retire-trace registers were written under a hold multiplexer on every
bit, and a clock gate on the retire valid removes 155 cells. ``wb_commit``
still misses its budget by either measure.

Memory queue wakeup
-------------------

The memory queue matches its wakeups in ``wb_iq_wake``, one instance per
source for the entries and one per source for the bank images in
``wb_iq_mem_write``. A slot whose poison is killed wakes nothing there
(``KILL_DROP``), so each source needs only the hit and the poison and no
killed flag. ``syn/unit.sh wb_iq_mem reduced`` counts 45,316 cells with
the shared modules and 46,454 on the tree just before them (see Single-unit
counts). An intermediate version that kept the killed flag of the integer
queues counted 48,580.

On an earlier tree ``syn/unit.sh wb_iq_mem reduced`` counted 47,509 cells,
and 34,989 with ``wb_iq_age`` and ``wb_iq_mem_write`` kept as black boxes.
About 16,600 of these were the wakeup of the entries. The tag compares that set the ready
bits take about 8,700, and the selection of each source's poison from the
matching wakeup about 7,800. A variant that decodes every wakeup tag into
one vector per source kind, shared by all entries, and reads each source's
ready bit from that vector by its tag counts 55,965 cells in place of
27,149 for the compares (both with the poison selection removed), because
every source then needs a 256-to-1 multiplexer. The poison would need a
vector per tag on top of that. The per-entry compares were therefore kept.

Memory scheduler timing and area
--------------------------------

The bank write of the memory queue counts an entry freed by an issue, a
report or a kill one cycle late, as the FP queue does, so its room, free
count and bank ranks are formed from registers and the D2 lanes only. The
execute-at-head match is registered per entry, which takes the head
sequence number of ``wb_commit`` off the select. The reduced build has 12
memory-queue entries (``IQ_MEM_DEPTH``).

A synthesis of the reduced build by the flow (the reduced half of
``make synth``) with these three changes, and without the wakeup and
``wb_replay`` changes below, counts 261,766 cells
with a worst slack of −113 ps. That path runs from the rollback window of
``wb_commit`` to ``o_trap``. The worst path through the memory queue has
+600 ps of slack (an integer queue's wakeup into a poison bit of
``u_iq_mem``), and the worst through ``u_replay`` has +525 ps (an LSU
report through the poison kill into the room of an integer queue). These
were found with ``report_checks -through [get_pins u_iq_mem/*]`` and the
same for ``u_replay``, on the netlist and setup of ``syn/sta.tcl``.

Each source of the memory queue now compares only the wakeup slots that
can write its register file. ``src[2]`` names only FP registers, so it is
not stored in a build without the FP domain, and that build drops the FP
port slots from every source. The load records of ``wb_replay`` keep only
their valid bits under reset and sit behind a row clock gate, and the
speculative wakeup takes its kill compare from its record.

.. list-table:: Memory queue and ``wb_replay``, reduced build
   :header-rows: 1
   :widths: 34 16 16 34

   * - Figure
     - Before
     - After
     - Measure
   * - ``wb_iq_mem``, ASAP7 cells
     - 38,331 (16 entries)
     - 32,038 (12 entries)
     - ``make synth``, room, head match and depth only
   * - ``wb_replay``, ASAP7 cells
     - 2,155
     - 2,212
     - ``make synth``, RTL unchanged, so the difference is run to run
   * - ``wb_iq_mem``, generic cells
     - 45,316 (16 entries)
     - 27,270 (12 entries)
     - ``syn/unit.sh wb_iq_mem reduced``, every change
   * - ``wb_replay``, generic cells
     - 1,813
     - 1,314
     - ``syn/unit.sh wb_replay reduced``

The ASAP7 figure of the memory queue is the sum of its modules in
``synth_stat.txt``. Of its 32,038 cells the entry wakeup holds 10,968
(3,553, 3,862 and 3,553 for the three sources), the two payload read
multiplexers 4,820, the bank write with its own wakeup 7,413, the age
matrix 1,146 and the rest of the queue 7,691. The area budget of the
reduced build is 4,500 cells for this queue and 1,200 for ``wb_replay``,
so neither meets it yet. The generic count of the memory queue includes the
kill timing change of the next section (26,988 before it), and the ASAP7
counts do not.

Memory and FP schedulers alone
------------------------------

``make synth-unit UNIT=<module> BUILD=full`` runs the synthesis step of the
flow on one unit of the full build and times its netlist with
``syn/sta.tcl`` at the slow corner. Every port of the unit takes the
constraints of the top, so each input arrives 780 ps into the cycle and
each output must leave 780 ps before its end. The full build as a whole
was not synthesized.

.. list-table:: Full build, one unit through the flow (``make synth-unit``)
   :header-rows: 1
   :widths: 30 14 12 44

   * - Unit and tree
     - ASAP7 cells
     - Worst slack
     - Worst path
   * - ``wb_iq_mem``, before
     - 82,061
     - −58 ps
     - ``i_kill`` through the kill compare of a D2 lane, the entries
       written and the bank counts into the room (``o_room[1]`` of
       ``u_bank_write``)
   * - ``wb_iq_mem``, after
     - 82,106
     - +117 ps
     - ``i_wr_valid`` through the lane ranks into the same room bit
   * - ``wb_iq_fp``, first run
     - 75,215
     - −137 ps
     - ``i_wr_valid`` through the bank steering and the write-cycle
       wakeup of a bank image, the poison of the written entry, the
       entry's free term and the thread count
   * - ``wb_iq_fp``, second run
     - 75,267
     - −17 ps
     - ``i_head_seq`` through the execute-at-head compare, the select,
       the entry's free term and the thread count
   * - ``wb_iq_fp``, third run
     - 74,761
     - +164 ps
     - ``i_poison_kill`` through the select drop and the entry's free
       term into the thread count

Four changes came from these runs. The FP queue registers its
execute-at-head match per entry, as the memory queue does. The bank write of both queues counts
the entry picked by a D2 lane as taken whether or not a kill drops the
lane, so the kill reaches only the entry writes, and such an entry is
counted free again one cycle later, like an entry freed by an issue. The
FP queue decides that an issued entry leaves from the poison of its held
sources, because a written entry is valid whatever that term says, which
takes the write-cycle wakeup off the thread counts. Both queues also drop a
wakeup whose poison is killed in its own cycle (``KILL_DROP``), so the FP
queue no longer carries a killed flag per source. Both ``wb_iq_mem`` runs
were made before the target existed, through a configuration outside the
repository that includes ``syn/config.mk`` and sets only the top module,
and were timed with the same setup.

Integer scheduler area
----------------------

``syn/unit.sh wb_iq_int reduced`` counts both integer queues with their
shared modules in Yosys generic cells. Before the change the wakeup match
held 13,615 of the 31,372 cells of one ``wb_iq_queue`` synthesized alone,
measured by synthesizing it again with every wakeup slot disabled.

.. list-table:: ``wb_iq_int``, reduced build, ``syn/unit.sh``
   :header-rows: 1
   :widths: 60 20

   * - Design
     - Cells
   * - Slot tags compared per source in full, rotating bank pointer
     - 55,852
   * - Slot terms formed once and shared (``wb_iq_wake``), banks ranked by
       free entries, lane numbers encoded once in the age matrix, no FP
       slots without FP
     - 51,248
   * - The same design on the tree before the memory and FP queues moved
       onto the shared modules
     - 51,531
   * - After that move, with ``wb_iq_queue`` unchanged and the
       ``KILL_DROP`` parameter of ``wb_iq_wake`` left clear
     - 51,375

The last two rows differ only through the synthesis of the unchanged
logic of ``wb_iq_wake`` in a new form, so the 156 cells between them are
not a design change.

In the reduced build each integer queue has 8 entries (``IQ_INT_DEPTH``)
in place of 12. The entry keeps its ROB index, the valid bits of its
sources and ``pc_used`` beside the tags, and the payload holds control,
immediate, the destination valid bit and the parity bit. No entry holds a
PC, because the ALU/BR port reads it from the reorder buffer's second PC
array. Each row below is one run of ``syn/unit.sh wb_iq_int reduced`` on
the design it names.

.. list-table:: ``wb_iq_int`` at 2 × 8, reduced build, ``syn/unit.sh``
   :header-rows: 1
   :widths: 60 20

   * - Design
     - Cells
   * - 2 × 12 entries, PC in both queues, as in the last row above
     - 51,375
   * - 2 × 8 entries, PC in both queues
     - 37,937
   * - 2 × 8 entries, PC in queue 0 only
     - 35,763
   * - The same, with the ROB index and source valid bits in the entry
       and the queue in three modules
     - 35,976
   * - That design with the two FP slots compared as well
     - 37,656
   * - That design with ``KILL_DROP`` set in both wakeup matches
     - 33,458
   * - No PC in either queue, the ALU/BR PC read from the reorder buffer
       and ``pc_used`` in the entry
     - 33,838
   * - That design with ``KILL_DROP`` set in both wakeup matches (adopted)
     - 31,247

Without FP the slots ``W_FP0`` and ``W_FP1`` never fire, and leaving them
out of the compares saves 1,680 cells. With ``KILL_DROP`` a slot whose
poison meets ``poison_kill`` is dropped once per slot, so each source keeps
no killed flag and its poison comes from the matching slot alone.

The parts were measured by keeping one module as a black box
(``syn/unit.sh wb_iq_int reduced <module>``) and taking the difference
from the design of 35,976 cells. A black box keeps the ports of the module's
default parameters, so the figures are approximate.

.. list-table:: Parts of ``wb_iq_int`` at 2 × 8, reduced build
   :header-rows: 1
   :widths: 60 20

   * - Module left out
     - Cells
   * - ``wb_iq_wake`` (entry and lane wakeup, both queues)
     - 11,867
   * - ``wb_iq_bank_write`` (lane steering to the banks, entry picks)
     - 6,992
   * - ``wb_iq_queue_issue`` (payload read, parity check, packets)
     - 4,593
   * - ``wb_iq_age`` (age matrix and select)
     - 1,077

The wakeup compares with their poison selection and the steering of the
full write image (entry fields, payload, ready bits and poison) to four
banks hold more than half of the unit, and the 3,041 flops of both queues
alone are close to half of the area plan's 7,000 cells. The payload was
left in flops behind the row clock gates. Moving it into ``wb_ram_1r1w``
needs one array per bank and read port, because every bank is written by
its own lane and both ports read any entry (measured below).

A decoded wakeup vector per slot was synthesized the same way on a block of
24 sources, 10 slots and 96 registers with 8 poison bits. The tag compares
took 8,854 cells, a decoded ready vector with one register-wide
multiplexer per source and per-register poison took 53,249, and the
decoded ready vector with poison still taken from per-slot compares took
13,168.

The rows below are ASAP7 cells of ``make synth-unit UNIT=wb_iq_int
BUILD=reduced``, one run per design, each on the design of the row above
with the change it names. The first row is the design adopted above.

.. list-table:: ``wb_iq_int`` at 2 × 8, reduced build, ``make synth-unit``
   :header-rows: 1
   :widths: 60 20 20

   * - Design
     - Cells
     - Flops
   * - Lane images and lane wakeup in each queue
     - 32,126
     - 2,803
   * - Lane images, lane wakeup, parity and kill check formed once in
       ``wb_iq_int`` and steered by both queues
     - 29,691
     - 2,803
   * - Port classes and the PC ports as parameters of the queue, PC
       register only on the ALU/BR packet, ROB index of the payload cycle
       taken from the select cycle, the rest of the entry read through the
       registered grant (adopted)
     - 27,551
     - 2,710

The read through the registered grant is an and-or over the eight rows. The
same design with the binary multiplexer of the registered index counted
29,409 cells against 28,478, both measured before the port classes became
parameters. Worst setup slack of the unit alone is 298 ps before and 293 ps
after.

The payload was also placed in ``wb_ram_1r1w`` with one array per bank and
read port (16 arrays of 2 rows, mapped to ``fakeregfile_32x46`` macros).
That design counted 27,087 cells, 464 fewer than the adopted one, with a
worst slack of 219 ps, because the read address now comes from the grant
late in the select cycle. It was not adopted, because each macro has 32
rows and holds two, so the 16 macros cost far more layout area than the
cells they save.

Single-unit counts
------------------

The FP scheduler is not part of the reduced build, so it is measured alone
with ``syn/unit.sh``, which counts Yosys generic cells with flops legalized
to plain D flops. The table gives the three queues before and after they
were built on the shared scheduler modules (``wb_iq_bank_write``,
``wb_iq_wake``, ``wb_iq_count`` and ``wb_iq_par_report``), each unit with
every module below it. The FP queue had already used the ranked banks and
the and-or multiplexers of the shared modules, and its logic did not
change. Its first count after the move, before the ``KILL_DROP`` parameter
was added to ``wb_iq_wake``, was 94,011 again, so differences of a few
percent between these counts can come from the synthesis of the same logic
in another form.

.. list-table:: Generic cells of one unit (``syn/unit.sh``)
   :header-rows: 1
   :widths: 20 12 14 14 40

   * - Unit
     - Build
     - Before
     - After
     - Command
   * - ``wb_iq_mem``
     - reduced
     - 46,454
     - 45,316
     - ``syn/unit.sh wb_iq_mem reduced``
   * - ``wb_iq_int``
     - reduced
     - 51,531
     - 51,375
     - ``syn/unit.sh wb_iq_int reduced``
   * - ``wb_iq_fp``
     - full
     - 94,011
     - 90,897
     - ``syn/unit.sh wb_iq_fp full``
   * - ``wb_iq_fp``, after the changes of Memory and FP schedulers alone
     - full
     - 90,897
     - 82,815
     - ``syn/unit.sh wb_iq_fp full``


Worst paths
-----------

Before the rework the ten worst paths of the reduced build all ran from
the kill bundle of ``wb_recover`` (``u_recover/o_kill``) to a parity bit of
the shadow rows (``u_shadow/g_row[*].par_q``), at −755 ps (−891 ps in an
earlier run on another tree). The path crossed the head lanes of
``wb_rob``, which are qualified by the kill, the hardening hold of
``wb_commit``, the room of ``wb_freelist_shadow`` selected by that hold,
the lane limit of ``wb_commit``, and the packing and parity of the shadow
push. The shadow rows, pointers and count, the committed map and the
reorder-buffer head counter failed behind it. The retire path was then
changed as follows, and T1 stays at four retires a cycle (``t1_two``,
``t1_one``).

#. A thread retires nothing in a cycle with its own kill, so the retire
   select reads the head lanes without the kill compare (``o_head_live``,
   ``o_head_bad``). The schedulers' head sequence number is taken the same
   way.
#. The lane limit is the room with no point held, which comes from
   registers set one cycle early (see Retire and hardening in the
   microarchitecture). The hold only decides whether retire goes ahead,
   from a held room formed for every case in advance.
#. The parity report of the shadow rows, which holds H, is picked in a
   balanced tree instead of a chain over 48 rows.
#. The shadow push is packed from the lanes that would push, with parity
   formed per lane, and the pointers and count of the queue and the retire
   point are formed for every outcome ahead of the retire mask. The
   committed-map retire writes come after the walk writes.

In the final run every endpoint of the retire path meets timing. The
nearest are the pool parity of the free list (+159 ps), the reorder-buffer
head counter (+325 ps) and the shadow hole bits (+389 ps). Four endpoints
still fail, all of them the free count of the memory queue
(``u_iq_mem/o_free_cnt[3:0]``, −87 ps). Their path starts at the row
counters of ``wb_rob``, takes the head sequence number from ``wb_commit``
at 920 ps and spends the rest of the cycle in ``wb_iq_mem``: the compare of
every entry with the head, the request, the age select and the free count.
That path was removed in the memory queue afterwards (see Memory scheduler
timing and area).

Gate-level check
----------------

``make gate`` simulates the reduced build's synthesis netlist
(``1_2_yosys.v`` of ``make synth``) before placement, so the netlist holds
no clock tree, buffers or fill cells and the simulation has no delays.
Icarus starts it from X with the ASAP7 behavioural cell models and checks
that one reset edge leaves every control output known, and Verilator runs
the top-level ``smoke`` test on the netlist rewritten from the cells'
Liberty functions. The procedure and the results are in the verification
plan under Gate-level check. Both checks pass on the 158,940-cell netlist,
which holds 11 ``fakeregfile_32x46`` macros.

Not run
-------

Layout of the reduced build was not started, because the build is over the
60,000-cell gate of ``make pnr``. With it the routing, DRC and two-corner
slack checks of ``make pnr`` are missing, the gate-level checks ran on the
synthesis netlist instead of the routed one, and ``syn/pnr_check.tcl`` has
not yet run on a routed database. Hold was not checked at any stage,
because it needs the clock tree. The full build's netlist was not
simulated.
