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
   :widths: 14 18 22 46

   * - Build
     - File list
     - Make target
     - Taken to
   * - full
     - ``rtl/wb_full.f``
     - ``make synth``, ``make synth-unit BUILD=full``
     - Yosys synthesis and OpenSTA at the slow corner, whole or one unit
   * - reduced
     - ``rtl/wb_reduced.f``
     - ``make synth``, ``make pnr``
     - synthesis and OpenSTA, then the whole flow to detailed routing and
       the sign-off checks of ``syn/pnr_check.tcl``
   * - one unit of the reduced build
     - ``rtl/wb_reduced.f``
     - ``make synth-unit``, ``make pnr-unit``
     - the same steps for one module, with the port budgets of its
       instance in ``wb_top``

``make synth`` writes into ``build/syn/<build>/`` and prints the cell count
and the worst setup slack of each build (``SYNTH_BUILDS`` picks the builds).
The ten worst paths are in ``build/syn/<build>/sta.rpt``. Every build is
synthesized and timed even after another has failed, and the target fails
if a build's synthesis or timing fails, its report or worst slack is
missing, or its worst setup slack is negative. ``make synth-unit`` applies
the same checks to one unit. ``make pnr`` copies ``rtl/`` and ``syn/`` into
``build/pnr/src/`` and runs the flow there, so edits made while it runs do
not reach it. At 60,000 cells or more, the
most that the flow fits in the memory of the project machines, it lays the
reduced build out unit by unit (see Layout).

The flow reads the sources through the slang front end. The design is
flattened before mapping, so that constant ports and outputs that no unit
reads are removed across unit boundaries. Flop and net names keep their
instance path, so timing reports still name the units a path crosses.
``WB_HIER=1`` keeps every unit as a module instead, which gives the count
per unit used below and costs about a quarter more cells. ABC maps with the
flow's area script, because the speed script did not finish the reduced
build's ready table in 13 minutes.

Area plan
---------

Each unit has a budget, and the reduced build must count under 40,000 cells
by ``make synth``. The plan estimates each unit from its flops, read ports,
compares and parity trees. A flop counts as one cell, a flop written by row
behind a clock gate needs no hold multiplexer, a read port costs about 0.6
cells per bit and row it selects from, an 8-bit tag compare about ten
cells, and a register-file macro one cell. The reduced build's sizes are
one thread, 16 ROB rows, 96 integer registers (8-bit tags), four
checkpoints, a 48-entry shadow queue, two integer queues of eight entries,
a memory queue of twelve, eight poison bits and eight integer wakeup slots.
The full build keeps every size of the requirements.

The units kept as modules (``make synth WB_HIER=1``) counted 122,266 cells
and the flattened build 94,318 before the changes below. Most of the
remaining cells sit where a tag is compared or read in many places, so
the changes remove repeated compares and reads rather than features.

.. list-table:: Changes of structure, reduced build
   :header-rows: 1
   :widths: 18 10 44 10 8

   * - Unit
     - Before
     - Change
     - Estimate
     - Budget
   * - ``wb_rat`` with the ready table
     - 18,196
     - The ready table is read in D2 beside the scheduler write and
       applies the bus of that cycle once per source, so the D1 bypass of
       the bus and its held stages goes. A build without FP reads two
       sources per lane, not three. The map read is measured in one-hot
       and binary form, and the group bypass selects by the lane index
       from the dependency check of ``wb_dispatch``.
     - 8,000
     - 6,500
   * - ``wb_dispatch``
     - 4,616
     - The lane counts are formed once, as thermometers, for the room
       checks and the queue counts. The dependency check drives the map
       bypass, so no second set of source compares is needed.
     - 3,000
     - 2,500
   * - ``wb_iq_int``, both queues
     - 27,208
     - The write images take ready and poison from the table read in D2
       and no longer compare against the bus. The payload goes into the
       RAM wrapper where that is smaller, and the entry keeps what wakeup
       and select read.
     - 14,000
     - 7,000
   * - ``wb_iq_mem``
     - 19,125
     - The same write path as the integer queues, no third source without
       FP, and wakeup slots restricted per source field.
     - 9,000
     - 4,500
   * - ``wb_rob``
     - 15,530
     - A report selects its row through a registered decode or its late
       status is grouped by port, whichever is smaller, with the rule that
       no row retires from a read that missed a write of the same edge.
     - 8,000
     - 4,000
   * - ``wb_freelist``, integer domain
     - 16,684
     - Shadow pushes go by lane into fixed banks, so no lane rotation sits
       in front of the banks, and the pop compares against H once a row.
     - 9,000
     - 5,000
   * - ``wb_commit``
     - 9,906
     - The rollback lookup takes the oldest cut group as the cut group
       whose predecessor is not cut, with no rotate. A ring indexed by
       retire row was dropped, because a row can retire over two cycles
       (design review row 92).
     - 5,000
     - 3,000
   * - ``wb_recover``, ``wb_recover_err``
     - 5,656
     - measured per structure, and cut where a structure repeats
     - 4,000
     - 2,800
   * - ``wb_replay``, ``wb_ras``, ``wb_top`` glue
     - 5,345
     - measured per structure
     - 4,500
     - 3,700
   * - total, units kept as modules
     - 122,266
     -
     - 64,500
     - 39,000

Flattening removed about 23% of the cells of the modular count, so the
estimates correspond to about 50,000 flattened cells. The estimates for
the ready table and the free list were not supported by their changes
(design review row 95), and the measured counts after the changes are in
the next section: 114,341 with the units kept as modules and 86,273
flattened.

Area
----

On commit 586deef the reduced build counts 98,790 cells by ``make synth
SYNTH_BUILDS=reduced`` (flattened), with 8,207 flops, 118 clock gates,
54 ``fakeregfile_32x46`` macros and 16,703 um² of cell area. That is over
the specification's limit of 40,000 and over the 60,000 at which ``make
pnr`` lays the build out whole, so the build is laid out unit by unit (see
Layout). On earlier trees the same target counted 94,318 cells before the
structural changes of the area plan and 86,273 after them, with 7,940
flops, 55 macros and 15,483 um².

The table gives each unit's cells with the units kept as modules
(``WB_HIER=1``) on earlier trees before and after the structural changes of
the area plan, and by ``make budgets`` on commit 586deef, which synthesizes
the reduced build with ``WB_HIER=1``. A unit's figure is the sum of its
instances in ``synth_stat.txt``, and the ``wb_top`` glue is the rest of the
total. In the first two columns the platform's size threshold flattened
``wb_replay_retry`` and the module bodies of ``wb_iq_int`` and
``wb_freelist`` into ``wb_top``, so the glue includes them. On commit
586deef ``syn/config.mk`` keeps every unit instance as a module, so the
glue row holds ``wb_replay_retry`` (586) and the 2,362 cells of ``wb_top``
itself. These grew when several input-to-output paths of ``wb_recover``
and ``wb_commit`` were moved into the glue (see Layout). The figures of
``make synth-unit`` differ by a few percent, because the unit's ports are
then constrained alone. The largest parts were measured after the
structural changes and not again.

.. list-table:: ASAP7 cells by unit, reduced build, ``make synth WB_HIER=1``
   :header-rows: 1
   :widths: 26 11 11 11 11 30

   * - Unit
     - Before
     - After
     - Commit 586deef
     - Budget
     - Largest parts after the changes
   * - ``wb_dispatch``
     - 4,616
     - 5,070
     - 4,775
     - 2,500
     - D1 and D2 lane registers, lane counts, the D2 merge of the D1
       ready bit with the table read
   * - ``wb_rat`` with the ready table and checkpoints
     - 18,196
     - 17,929
     - 17,589
     - 6,500
     - ready table (8,068) with its held stages and D2 reads, twelve map
       reads with the group bypass
   * - ``wb_freelist``, integer domain
     - 16,684
     - 16,380
     - 16,007
     - 5,000
     - one-thread shadow queue (5,549), masks (2,931), pool, committed
       map
   * - ``wb_rob``
     - 15,530
     - 14,528
     - 14,954
     - 4,000
     - entry status and report checks (6,931), exception record, PC
       arrays
   * - ``wb_iq_int``, both queues
     - 27,208
     - 22,865
     - 20,473
     - 7,000
     - entry wakeup compares and poison select (3,601 per queue), issue
       stages, bank steering
   * - ``wb_iq_mem``
     - 19,125
     - 17,322
     - 16,195
     - 4,500
     - entry wakeup compares (2 x 2,693), parity of entries and report
       slots, age matrix, bank write
   * - ``wb_replay``
     - 1,734
     - 1,749
     - 1,620
     - 1,200
     - load records and their kill compares
   * - ``wb_commit``
     - 9,906
     - 9,058
     - 7,516
     - 3,000
     - window records and their compares with H and the rollback target
       (4,385)
   * - ``wb_recover``, ``wb_recover_err``
     - 5,656
     - 5,572
     - 6,776 (3,084 and 3,692)
     - 2,800
     - kill bundle, walk sequencing, classifier, issue hold
   * - ``wb_ras``
     - 2,023
     - 2,011
     - 2,121
     - 1,500
     - APB registers and counters
   * - ``wb_top`` glue
     - 1,588
     - 1,857
     - 2,948
     - 1,000
     -
   * - total
     - 122,266
     - 114,341
     - 110,974
     - 39,000
     -

The structural changes removed about 7,900 cells of the modular count and
8,045 of the flattened one. The wakeup bus is now applied once per source,
in the ready table's D2 read, so the write images of the integer and
memory queues lost their compares (about 1,800 and 1,900 cells). The
integer payload moved into one register-file macro per write lane and
port, which left the bank steering (about 1,000 cells in both queues) but
adds 16 macros and about 880 um². The reorder buffer's report check reads
only the ring bits of its row and the live bits on the exception ports
(about 1,300 cells), and the window finds its oldest cut group without a
rotate (about 960). The free list decodes tags in two halves and gates the
committed-map entries by entry (about 600), and the recovery event is
picked with its compares made ahead of the branch valid (about 300). The
issue hold and the checked wait of issued loads added about 500 cells.

Every unit still misses its budget. The largest parts are the compares
that every feature needs in every entry (the schedulers' entry wakeup and
poison select), the ready table, the free list's masks and shadow queue,
the reorder buffer's status, and the window compares of commit. The
estimates of the area plan for the ready table and the free list did not
follow from the changes listed for them (design review row 95). The third
source of builds without FP was not removed.

Timing
------

The glue of ``wb_top`` and every path that crosses a unit boundary are
checked for setup by the flattened synthesis of the whole reduced build,
timed with ``syn/sta.tcl`` at the slow corner before placement, with an
ideal clock. On the 98,790-cell netlist of ``make synth
SYNTH_BUILDS=reduced`` on commit 586deef the worst setup slack is +507 ps,
with no failing endpoint, on the path from the APB address ``i_paddr`` to
the read data ``o_prdata`` with its 780 ps input and output budgets. The
ten worst endpoints in ``sta.rpt`` are all bits of ``o_prdata`` reached
from ``i_paddr``, so every path that ends at a flop or at another output
has at least +508 ps. The recovery event of ``wb_recover`` is picked ahead
of the branch valid, because the path from a completion report into its
walk state failed by 31 ps on an earlier tree without it.

The path that writes a source's ready and poison into a scheduler entry in
D2 crosses from the schedulers' select through the wakeup bus into the
ready table's read in ``wb_rat`` and back through the glue of ``wb_top``
into the scheduler write ports. It is not timed apart and is covered by
the worst slack above.

The path from ``i_dec_uop`` to ``o_dec_ready`` meets timing with the
decode queue's own port budgets (see Constraints). With 780 ps on both
ports it failed by about 350 ps on an earlier tree.

With the units kept as modules nothing is optimized across the unit
boundaries, and the retire of one cycle reaches across five units. The
following rules keep that chain short and change no cycle of behaviour:

- each shadow bank is checked for parity at its macro output, ahead of
  the lane select
- a walk addresses the rows below the tail without the push count, since
  a walk cycle pushes nothing
- retire picks its thread and lanes without the held room, which only
  gates the result
- the room hold of retire takes the head lanes without the kill, and the
  early machine-check flag that it reads is formed in the glue from
  registered machine checks of ``wb_recover`` (see Layout)
- the pending head flush of ``wb_commit_trap`` clears a cycle after it is
  taken
- the row pool counts walk-marked rows from the live bits before the
  cycle's retire, which is exact because a drop follows the kill cycle of
  its thread
- ``wb_recover`` forms its rollback request with and without the
  escalation request, which only selects

The shadow queue's read address is not formed for both outcomes of the
hold. On an earlier tree the two copies widened the fanout of the
hardening hold, which then failed on its way through the shadow queue's
pop into the free vector's parity in ``wb_freelist_pool``.

``make budgets`` on commit 586deef synthesizes the reduced build with every
unit instance kept as a module (the 110,974 cells of the table under Area)
and wrote the present ``syn/budgets.tcl`` (4,723 budget lines), which the
unit layouts of that commit use. No make target reports the slack of this
synthesis.

The full build was synthesized with its units kept as modules (``make
synth SYNTH_BUILDS=full WB_HIER=1``) on an earlier tree, before the
retire-chain rules above. It counted 498,817 cells and 68,169 um², and its
worst setup slack was -1,145 ps at the slow corner before placement, from
the walk state of the FP shadow queue's walk buffer through the retire
decision to the drop counts of the row pool, the chain that those rules
cut in the reduced build. That misses the clock, and ``make synth`` failed
on it. The flattened full build counted 462,944 cells with a worst setup
slack of -266 ps by ``make synth`` at commit a65c101, run outside the
project machine. The runs on the project machine on later trees were
stopped by its memory limit, so no later commit has a figure of it.

.. list-table:: Full build by unit, units kept as modules (``make synth SYNTH_BUILDS=full WB_HIER=1``)
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Cells
     - Area, um²
   * - ``wb_freelist``
     - 165,007
     - 20,923
   * - ``wb_rat``
     - 64,135
     - 8,389
   * - ``wb_iq_int``
     - 61,516
     - 9,171
   * - ``wb_iq_fp``
     - 58,606
     - 7,448
   * - ``wb_iq_mem``
     - 52,982
     - 8,462
   * - ``wb_rob``
     - 50,697
     - 7,903
   * - ``wb_commit``
     - 15,832
     - 2,228
   * - ``wb_dispatch``
     - 9,128
     - 1,184
   * - ``wb_recover``
     - 7,659
     - 867
   * - ``wb_recover_err``
     - 6,958
     - 744
   * - ``wb_replay``
     - 2,419
     - 303
   * - ``wb_ras``
     - 2,182
     - 322
   * - ``wb_replay_retry``
     - 1,138
     - 143
   * - glue of ``wb_top``
     - 558
     - 82
   * - total
     - 498,817
     - 68,169

The free list is a third of the full build. Its committed maps, shadow
queues and walk buffers are built per thread and per domain, and the
full build has two threads and two domains against one of each in the
reduced build.

The largest units of the full build were also synthesized alone on an
earlier tree, each with ``make synth-unit UNIT=<unit> BUILD=full`` and so
flattened within the unit. Every port between units then has half the
period on each side (see Constraints), which leaves a path that enters and
leaves the unit in the same cycle no time at all, so the worst slack is
given apart for the paths that start or end at the unit's own flops.

.. list-table:: Full-build units alone (``make synth-unit BUILD=full``, an earlier tree)
   :header-rows: 1
   :widths: 16 11 11 11 11 11 29

   * - Unit
     - Cells
     - Worst slack, ps
     - Total, ps
     - Flop to flop
     - Flop to port
     - Worst path
   * - ``wb_freelist``
     - 165,647
     - −1,511
     - −58,703
     - +872
     - −310
     - ``i_ckpt_restore_id`` to the error report ``o_err``
   * - ``wb_iq_int``
     - 63,643
     - −1,229
     - −83,091
     - +471
     - +149
     - ``i_kill`` to the wakeup bus ``o_wake``
   * - ``wb_iq_fp``
     - 57,227
     - −885
     - −6,077
     - +890
     - +370
     - ``i_kill`` to the wakeup bus ``o_wake``
   * - ``wb_iq_mem``
     - 56,241
     - −270
     - −16,020
     - +739
     - +355
     - ``i_wr_valid`` to the room count of its bank write (``o_room``)

Only the path from the free list's own flops to its error report ``o_err``
fails without an input budget in it, by 310 ps. The other failures start
at a port, so they depend on the even split of the cycle. No budget table
of the full build was made.

Constraints
-----------

``syn/constraints.sdc`` serves the whole build and every unit laid out
alone. All values are in picoseconds, and every input except ``i_clk`` and
every output carries a separate minimum and maximum delay.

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
   * - output delay, maximum
     - 780
     - 30% of the period for the neighbor's logic, wire and setup
   * - ``i_dec_valid``, ``i_dec_uop``, maximum
     - 150
     - the decode queue drives its lanes from flops (slow-corner
       clock-to-Q about 96, then a short wire)
   * - ``o_dec_ready``, maximum
     - 350
     - the decode queue's update of its head pointer and lanes (see the
       interface specification, Port timing)
   * - input delay, minimum
     - 30
     - a bare clock-to-Q of an ASAP7 flop at the fast corner (about 34)
   * - output delay, minimum
     - −10
     - the hold time of a neighbor's capture flop at the fast corner, with no
       logic in front of it
   * - skew between two units (``unit_skew``)
     - 70
     - the fast-corner insertion delay of the clock tree of ``wb_ras``,
       taken as the most by which the trees of two units built alone
       differ
   * - input delay, minimum, unit laid out alone
     - −40
     - the driving unit's 30 less the skew between the two units
   * - output delay, minimum, unit laid out alone
     - −30
     - the unit holds its output for a bare clock-to-Q, which covers the
       receiving unit's −40 by the skew
   * - input drive, output load
     - BUFx2, 4 fF
     - a small buffer drives each input and each output sees a few gate
       inputs

Port delays are taken from the clock at the first flop on the ``i_clk`` net
(``-reference_pin``), not from the bare clock port. The neighbor then sits
on the same clock tree, launching and capturing when the design's own flops
do. Timed from the port, every capture flop would see the tree's insertion
delay (about 70 ps at BC and 140 ps at WC in ``wb_ras``) that a port does
not, and hold repair would fill the inputs with buffers. Before clock-tree
synthesis the reference pin sees the ideal clock, so the figures above
hold as given.

A unit laid out alone takes its port budgets from its instance in
``rtl/wb_top.sv``, which the constraint file reads. The rule, for each port
of the unit:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - The port
     - Maximum delay
   * - connects to an input of ``wb_top``
     - that input's delay
   * - drives an output of ``wb_top``
     - that output's delay
   * - reads an output of ``wb_top`` (for example ``i_iss_valid`` of
       ``wb_replay``)
     - input delay of the period less that output's delay, so the unit is
       budgeted like the outside neighbor
   * - joins another unit, directly or through the glue of ``wb_top``
     - the point of the cycle that ``syn/budgets.tcl`` gives the bit, as
       input delay at the input side and as the rest of the period at the
       output side
   * - none of these (a bit without a timed path)
     - half the period, 1,300, on each side

The table ``syn/budgets.tcl`` is generated by ``make budgets`` with
``syn/budget.tcl``, from the reduced build synthesized with its units kept
as modules (``WB_HIER=1``, where ``syn/config.mk`` keeps every unit instance
also below the platform's size threshold) and timed at the slow corner with
cell delays derated by 15% for placement. Each bit of a port between units
must be valid halfway between its arrival and its required time at its
driver, so the two sides share its slack and add up to the period. Arrival
and required time both grow by at least the delay along any path, so a
path that enters a unit and leaves it in the same cycle is given at least
its derated delay in the whole build, and a path whose slack is negative in
the whole build fails in the units it crosses. A bit that is constant in
the whole build is valid from the start of the cycle at an input and needed
only at the end of the cycle at an output. Where a unit port also connects
to a port of ``wb_top`` and another unit is at the other end, the table
wins over the rule above, because its point lies inside the top's budget
and agrees with the other side. The table must be made again after a change
of timing, and a unit laid out with an older table is named as such.

The table holds the instances of the reduced build only. Another build
has other port widths, and the full build has a unit of its own
(``wb_iq_fp``). A unit synthesized alone in another build (``make synth-unit
BUILD=full``) therefore gives every port between units half the period on
each side, as for a bit without a timed path, and keeps the rule above for
the ports that connect to ports of ``wb_top``. The constraint file prints a
line that says so, and ``make synth-unit`` repeats it. The slack of such a
unit checks its own logic against an even split of the cycle, not against
the timing of its neighbors. A unit of the reduced build still takes its
budgets from the table.

A unit laid out alone takes the minimum delays of the last two rows of the
constraint table on every port, also on one tied to a port of ``wb_top``,
where they are stricter than the top's own. The receiving unit's hold repair
then covers the skew between the two trees, and the driving unit's output
needs no more than a flop's own clock-to-Q.

The glue logic of ``wb_top`` is not in any unit's layout. It and the joined
paths are timed for setup by the synthesis of ``make synth``, before
placement and with an ideal clock (see Timing). No layout of the joined
units is made, so the joined block is not timed after routing. Hold across
unit boundaries, including the skew margin above, is not signed off.

A unit synthesized alone takes the parameters that ``wb_top`` gives its
instance. Only ``wb_ras`` has instance values that differ from its
defaults, and ``syn/config.mk`` passes them (``NUM_ERR``, ``OUTCOME_ERR``).

The reset ``i_rst_n`` is synchronous and is timed as a data input with the
same delays. Its net is not buffered before placement, so the OpenSTA run of
``make synth`` sets a false path from it. A build laid out whole has its
reset timed at both corners by ``syn/pnr_check.tcl``. Laid out unit by
unit, each unit times the reset from its own port with the top's input
budget, and the distribution of the reset from the port of ``wb_top`` to
the units is not timed. Because the reset arrives late in the cycle, no
unit passes it combinationally to another. The ports that must be low
through reset (``o_dec_ready``, ``o_iss_valid``, ``o_iss_cancel``,
``o_trap_valid``, ``o_rt_valid``, ``o_rt_rollback`` and the valid bit of
``o_kill``) are driven by their units from registers and gated with
``i_rst_n`` in the glue of ``wb_top``, so the units read the ungated values.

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
regfile but 128x64. A macro counts as one cell in the flow but takes about
82 um² (6.08 x 16.8 um outline) whatever the rows it holds, so a macro
holding a few short rows is larger than the flops it replaces.

.. list-table:: Register-file macros of the reduced build (``make synth SYNTH_BUILDS=reduced``, commit 586deef)
   :header-rows: 1
   :widths: 46 18 36

   * - Array
     - Rows x bits
     - Macros
   * - ROB rows (``u_rob.g_read[0].u_read.u_ram``)
     - 16 x 140
     - 4 x ``fakeregfile_32x46``
   * - ROB PC array for retire and its copy for the ALU/BR port
       (``u_rob.u_pc``)
     - 16 x 45, twice
     - 2 x ``fakeregfile_32x46``
   * - checkpoint rows (``u_rat.u_ckpt_ram``)
     - 4 x 288
     - 7 x ``fakeregfile_32x46``
   * - pc records of the rollback window
       (``u_commit.g_window[0].u_window.u_pc_ram``)
     - 16 rows
     - 1 x ``fakeregfile_32x46``
   * - shadow queue, eight banks of six rows
       (``u_freelist.g_domain[0].u_domain.g_tail.u_shadow``)
     - 8 x (6 x 46 or less)
     - 8 x ``fakeregfile_32x46``
   * - memory-queue payload, four banks, one copy per issue port
       (``u_iq_mem.g_payload``)
     - 8 x (3 rows)
     - 16 x ``fakeregfile_32x46``
   * - integer-queue payload, one copy per write lane and issue port in
       each queue (``u_iq_int.g_queue[*].u_queue.g_payload``)
     - 16 x 8 rows
     - 16 x ``fakeregfile_32x46``
   * - total
     -
     - 54

The macro libraries define no function, so the old-data read of a row
written in the same cycle is the RTL model's behaviour only. They also have
one corner, so the same macro timing is used at WC and BC. The memory-queue
payload macros save about 5,000 cells against flops, but the unit's cell
area rises by about 550 um², and each bank uses three of the 32 rows.

Layout
------

The reduced build counts over the 60,000 cells that the flow fits in the
memory of the project machines, so ``make pnr`` lays it out unit by unit,
as the requirements allow for a design past 40,000 cells. It first
synthesizes the whole reduced build to count it, and below 60,000 cells
it lays out the whole build instead. Every unit instance of ``wb_top`` is
laid out alone from ``syn/config.mk`` and ``syn/constraints.sdc`` with
``WB_TOP`` naming the unit, ``PNR_JOBS`` units at a time (four unless set)
and largest first: ``wb_iq_int``, ``wb_iq_mem``, ``wb_rat``,
``wb_freelist``, ``wb_rob``, ``wb_commit``, ``wb_recover``, ``wb_dispatch``,
``wb_recover_err``, ``wb_replay``, ``wb_replay_retry`` and ``wb_ras``. The
glue of ``wb_top`` is in no unit, and it is timed for setup by the
flattened synthesis (see Timing). ``make pnr-unit UNIT=<unit>`` runs one
unit the same way.

Each unit runs the flow to detailed routing in ``build/pnr/<unit>/`` on
``CORES`` cores (four unless set), and then ``syn/pnr_check.tcl`` on the
routed design. The check fails when a net is unrouted, when the router's
own violation count after its last iteration is not zero, when the DRC
report is missing or lists a different number of markers, when the routing
log or a report cannot be read, and on negative or missing setup or hold
slack at WC or BC, with the wires extracted. A corner passes at 0 ps, and
the checks carry no clock uncertainty, derate or hold margin. The log lists
every failing endpoint with its start point for both checks at both
corners, and the worst full path of WC setup and BC hold.
``syn/pnr_report.sh`` then prints one line per unit (cells and area without
fill and tap cells, routed, DRC count, and the setup and hold slack of both
corners) from each ``pnr_check.log``, and fails if any unit failed, left no
result or was not run.

The flow settings that differ from the platform's defaults are:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Setting
     - Reason
   * - ``SETUP_SLACK_MARGIN`` and ``HOLD_SLACK_MARGIN`` of 20 ps
     - Repair ended at zero after global routing, and detailed routing and
       extraction then left hold slack of a few picoseconds below zero.
   * - ``syn/repair.tcl`` before clock-tree synthesis and global routing
     - Hold repair may insert as many buffers as the unit has cells. The
       inputs of a unit laid out alone may change 40 ps before its clock
       edge, so nearly every input bit needs a chain of buffers, and the
       default limit of a fifth of the instances stopped ``wb_ras`` at
       clock-tree synthesis.
   * - pins of ``wb_dispatch`` on M4 and M6, M5 and M7
     - Its port bits outnumber the pin positions of one layer along the
       edge of its die.
   * - ``CORE_UTILIZATION`` of 40% for ``wb_rob``
     - Global routing ended with an overflow on M5 at 45%.

A path from an input of a unit to one of its outputs must take at least
70 ps at BC to meet both minimum delays, and the port budgets give a unit in
the middle of a joined path only its own derated delay from synthesis (see
Constraints). Such a path has room for hold buffers only where the joined
path has slack to spare. The following paths between units were removed
from the RTL:

* The retry action of ``wb_replay_retry`` is formed in the commit trap from
  the registered retry state.
* The reset gating of the transfer ports and of the kill valid sits in the
  glue of ``wb_top``.
* The D2 ready table read joins the scheduler writes in the glue beside the
  scheduler write ports instead of passing through ``wb_dispatch``.
* The refetch PC of an ordering-violation kill is selected from the reorder
  buffer's PC read in the glue of ``wb_top``. ``wb_recover`` registers the
  select and the lane (``o_ordv_pc_select``, ``o_ordv_lane``).
* The error pending flag of ``wb_recover_err`` is ORed into the retire block
  of ``wb_recover`` in the glue.
* The early machine-check flag and the machine-check accept
  (``mcheck_early``, ``mcheck_next``) are formed in the glue from the
  registered machine checks of ``wb_recover`` (``o_mcheck_nonretry``), the
  machine-check bit of the classifier and the request of ``wb_commit``. The
  check-stop flag gates each of them.
* The retire pick of ``wb_commit`` leaves ungated, with the held room for
  every value of the error hold (``o_held_by_err``), and the glue gates the
  retire valid, mask and map writes with the flag that the error hold
  selects. The hardening hold of the free list is formed in the glue from
  the error, rollback, escalation and machine-check holds.
* The machine-check trap, the PC of every trap, the refetch PC of a head
  flush and the PCs of the retire trace are added in the glue from the
  machine-check kill and the reorder buffer's PC read. ``wb_commit`` exports
  its own trap, the trap lane, the machine-check PC and the first lane of the
  retire trace, and takes the PCs of the retire trace back into the flops of
  its last retired PC and its window of retired groups only.
* The lanes of the head row whose non-retryable micro-op has left, which the
  ordering-violation check of ``wb_recover`` reads, are formed in the glue
  from the lanes that the commit trap keeps, the packets of the head ports
  and the non-retryable bits of the head row.

Four such paths remain in ``wb_recover``: the flush accept
(``o_flush_taken``), the checkpoint lookup of a resolution (``o_ckpt_read``
with its thread and id), the released check of a walked lane
(``o_walk_free``) and the walk request (``o_walk_req``, ``o_walk_tid``).
The flush accept is the arbitration among the events of the cycle, and
``wb_commit_trap`` registers it directly, so it can move behind a flop only
together with that register. In ``wb_commit`` the paths from the PCs of the
retire trace to the machine-check PC (``i_rt_pc`` to ``o_mcheck_pc``, for a
group pushed in the cycle of the oldest read), from the held room of the
shadow queues to the held room for every value of the error hold
(``i_shadow_held_ok`` to ``o_held_by_err``) and from the head lanes to the
head error flag (``i_head_valid`` to ``o_head_err_nonretry``) remain.

.. list-table:: Layout of the reduced build by unit (``make pnr-unit``, ``syn/pnr_report.sh``)
   :header-rows: 1
   :widths: 15 8 8 9 6 5 8 8 8 8 17

   * - Unit
     - Commit
     - Cells
     - Area um²
     - Routed
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Result
   * - ``wb_replay_retry``
     - cd65c4d
     - 1,000
     - 100.2
     - yes
     - 0
     - +8.3
     - +80.0
     - +132.2
     - +18.1
     - clean
   * - ``wb_replay``
     - cd65c4d
     - 2,091
     - 254.8
     - yes
     - 0
     - +125.1
     - +66.3
     - +491.6
     - +18.5
     - clean
   * - ``wb_recover_err``
     - 34b4496
     - 4,379
     - 447.4
     - yes
     - 0
     - +94.0
     - +90.8
     - +333.3
     - +18.8
     - clean
   * - ``wb_dispatch``
     - fdfdd40
     - 10,455
     - 1,182.6
     - yes
     - 0
     - +10.4
     - +57.1
     - +84.9
     - −1.3
     - hold fails
   * - ``wb_ras``
     - 586deef
     - 3,115
     - 390.1
     - yes
     - 0
     - +292.0
     - +80.0
     - +485.8
     - +12.5
     - clean
   * - ``wb_recover``
     - 586deef
     - 4,102
     - 433.3
     - yes
     - 0
     - −35.7
     - +80.4
     - +53.2
     - +17.1
     - setup fails
   * - ``wb_commit``
     - 586deef
     - 9,804
     - 1,235.3
     - yes
     - 0
     - −38.7
     - +20.8
     - +29.7
     - −23.5
     - setup and hold fail
   * - ``wb_freelist``
     - 586deef
     - 17,523
     - 2,872.0
     - yes
     - 0
     - +36.7
     - +66.3
     - +170.1
     - +8.0
     - clean

Slack is in picoseconds, and cells and area leave out fill and tap cells.
The RTL of every unit is that of the commit named, and none has changed
since, but the units above ``wb_ras`` took the port budgets of an earlier
table. ``wb_replay_retry`` and ``wb_replay`` were laid out with the table of
commit cd65c4d, ``wb_recover_err`` with its present RTL against that same
table, and ``wb_dispatch`` against a table made on its own commit. The last
five units were laid out with the table of commit d5c343c, which
``make budgets`` made from the RTL of 586deef.

``wb_dispatch`` fails on one endpoint, the path from ``i_kill`` to
``o_d1_valid``, whose setup margin of 10.4 ps leaves no room for the hold
buffer it needs. ``wb_recover`` fails setup at WC on six endpoints. Two are
paths from an input to an output (``i_walk_seq`` to ``o_walk_free``, down
to -35.7 ps), and four are its registered checkpoint restore
(``o_ckpt_restore`` with its thread and id, down to -24.5 ps), whose points
of 120 to 140 ps leave less than the unit's clock-tree delay of about
120 ps at WC, the clock-to-Q delay and the output buffer. ``wb_commit``
fails setup at WC on ten endpoints and hold at BC on three, all on the
paths from an input to an output named above (-38.7 ps setup from
``i_rt_pc`` to ``o_mcheck_pc``, -25.3 ps setup and -23.5 ps hold from
``i_shadow_held_ok`` to ``o_held_by_err``, -7.9 ps setup from
``i_head_valid`` to ``o_head_err_nonretry``).

``wb_ras``, ``wb_recover`` and ``wb_commit`` were laid out before at
commit 2c54722, with the budget table of that time. ``wb_ras`` was clean (3,116 cells, WC +287.9 and
+81.1 ps, BC +406.0 and +15.9 ps). ``wb_recover`` (4,505 cells) failed
setup at WC by 161.3 ps at ``o_ckpt_restore`` and both checks at BC
(-85.2 ps setup, -19.2 ps hold). ``wb_commit`` (11,181 cells) failed setup
at WC by 90.5 ps and hold at BC by 10.1 ps, with +58.3 ps hold at WC and
+31.6 ps setup at BC. All three routed with no DRC violation.

``wb_rob``, ``wb_rat``, ``wb_iq_int`` and ``wb_iq_mem`` have not finished
a layout. Each takes two to four hours on one core, and three runs were
stopped by the machine's memory limit while test builds ran beside them.
On earlier trees ``wb_rob`` routed globally without overflow at 40%
utilization, ``wb_rat`` still failed setup by 247 ps at ``o_prev_tag`` and
hold by 37 ps at ``o_src_ready`` after clock-tree repair (a path from
``i_d1_lane`` that its budgets leave 40 to 150 ps), and ``wb_iq_mem`` met
setup and hold after global routing, before its detailed routing was
stopped.

Gate-level check
----------------

``make gate`` simulates the netlist that ``make pnr`` laid out. Laid out
whole, that is the reduced build's synthesis netlist. Laid out unit by
unit, it is the synthesis netlists of the units (``1_2_yosys.v`` of each
unit's run in ``build/pnr``) joined by the glue of ``wb_top``, which Yosys
synthesizes for this with the units as black boxes. The glue's unit
instances drop their parameters, because each unit was synthesized with
them. Without a ``make pnr`` it takes the reduced build's netlist of
``make synth``. Every one of these netlists is taken before placement, so
it holds no clock tree, buffers or fill cells, and the simulation has no
delays.
Icarus starts it from X with the ASAP7 behavioural cell models and checks
that one reset edge leaves every control output known, and Verilator runs
the top-level ``smoke`` test on the netlist rewritten from the cells'
Liberty functions. The procedure is in the verification plan under
Gate-level check.

On the 98,790-cell netlist of ``make synth SYNTH_BUILDS=reduced`` of
commit 586deef, ``make gate`` at commit bb897f3 passes both checks, with the
tests that reach into engine state left out of the image. The start from X
shows no unknown control output and no wrong value in 36 cycles after a
one-cycle reset, and ``smoke`` runs 87,695 checks with none failed.

Not run
-------

``make pnr`` has not been run as a whole, and the units without a finished
layout are listed under Layout. No layout of the joined units exists, so
hold across unit boundaries and the distribution of the reset to the units
are not timed. The gate-level checks have not run on a routed netlist or
on the joined netlist of the laid-out units. The full build's netlist was
not simulated, and the flattened full build has no figure later than
commit a65c101 (see Timing).
