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

``wb_ram_1r1w`` sends an array over 4,096 bits to ``wb_regfile_macro``. For
synthesis ``syn/wb_regfile_macro.sv`` replaces its simulation model with
ASAP7 ``fakeregfile`` macros (1R1W, separate read and write clocks tied to
``i_clk``, write mask tied high). It picks the shallower of the 32x46 and
64x64 regfiles that holds every row and places as many side by side as the
width needs. The platform offers no other regfile but 128x64, and none
matches either array, so both use several macros side by side.

.. list-table::
   :header-rows: 1
   :widths: 22 16 22 40

   * - Array (full build)
     - Size
     - Macros
     - Cost
   * - ROB PC array (``u_rob.u_pc_ram``)
     - 48 x 156
     - 3 x ``fakeregfile_64x64``
     - 12,288 bits for 7,488 (61%). 702 um² of macro outline against about
       2,200 um² of flops for the same bits before the read mux. Eight 32x46
       macros in two banks would need a read mux and take 817 um².
   * - checkpoint array (``u_rat.u_ckpt_ram``)
     - 24 x 640
     - 14 x ``fakeregfile_32x46``
     - 20,608 bits for 15,360 (75%, 4 spare columns). 1,430 um² of outline.
       Ten 64x64 macros would hold it with 37% use and 2,340 um².

The reduced build has no array over the limit (the PC array is 16 x 156 and
the checkpoint array 4 x 288), so it contains no macro. The macro libraries
define no function, so the old-data read of a row written in the same cycle
is the RTL model's behaviour only. They also have one corner, so the same
macro timing is used at WC and BC.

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
* The rollback window of ``wb_commit_window`` holds the PCs and flag records
  of 16 retire groups in flops and compares the trim sequence number and
  the hardening point with every group.
* The free list keeps the committed map, the shadow queue (1,440 data flops
  with a parity bit per row) and the in-flight and checkpoint masks in
  flops, because none of them reaches the 4,096-bit macro threshold.

The rollback window went from 28,763 to 20,765 cells. Its records
and PCs are written only by a push, one group a cycle, so each group now
sits behind a row clock gate (``wb_clk_gate``) instead of a hold
multiplexer per bit, and the flags that a rollback restores are formed for
the found group only. The two PC reads (rollback target and oldest
unhardened micro-op) are read combinationally in the cycle of the request,
so the array was not moved into ``wb_ram_1r1w``, whose read data comes a
cycle after the address. The shadow queue grew from 13,579 to 15,936
cells, for the registered room (a second row of each bank read at the head
and eight sequence compares) and the packing ahead of the push mask. Its
rows were already behind row clock gates. Its pop, walk and parity reads
cover every row in every cycle, so they were left in flops.

``syn/unit.sh`` (one unit alone, Yosys generic cells, flops legalized to
plain D flops) was not run for this table. Its counts are a different
measure and do not compare with the ASAP7 counts above.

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

A decoded wakeup vector per slot was synthesized the same way on a block of
24 sources, 10 slots and 96 registers with 8 poison bits. The tag compares
took 8,854 cells, a decoded ready vector with one register-wide
multiplexer per source and per-register poison took 53,249, and the
decoded ready vector with poison still taken from per-slot compares took
13,168.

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
(``1_2_yosys.v`` of ``make synth``) with the ASAP7 behavioural cell models,
before placement, so the netlist holds no clock tree, buffers or fill cells
and the simulation has no delays. Icarus starts it from X and checks that
one reset edge leaves every control output known, and Verilator runs the
top-level ``smoke`` test on it. The procedure is in the verification plan
under Gate-level check.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Check
     - Result
     - Time
   * - Start from X, Icarus
     - pass, no unknown control bit and no wrong value in 36 cycles
     - 165 to 198 s in three runs on the shared machine
   * - ``smoke`` seed 1, Verilator
     - fail, the issued packets lose their sequence number and class (see
       the verification plan)
     - about 58 minutes to build, 191 s to run

The checked netlist holds 272,059 cells, 27,610 of them flops and 143 clock
gates, and no macro.

Not run
-------

The full build was not synthesized for this revision, so its cell count
and its failing paths are not known. Its memory and FP queues were
synthesized alone (see Memory and FP schedulers alone), which does not
time the paths between units. The two-thread retire select picks
its thread from the retire masks, so in that build the shadow packing and
lane parity still follow the thread choice. Layout of the reduced build was not started, because the
build is over the cell limit. With it the routing, DRC and two-corner slack
checks of ``make pnr`` are missing, the gate-level checks ran on the
synthesis netlist instead of the routed one, and ``syn/pnr_check.tcl`` has
not yet run on a routed database.
Hold was not checked at any stage, because it needs the clock tree.