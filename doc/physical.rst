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

Every figure below comes from one run of the ``make synth`` recipe on the
tree of this commit, with the Yosys cell count of
``reports/asap7/wb_top_<build>/base/synth_stat.txt`` and the OpenSTA report
``sta.rpt`` of each build. Slack is setup slack at the WC corner with an
ideal clock and no wire load, with the reset false path described under
Constraints.

.. list-table::
   :header-rows: 1
   :widths: 40 18 18 24

   * - Figure
     - Reduced
     - Full
     - Make target
   * - cells (Yosys, ASAP7)
     - 251,021
     - not measured
     - ``make synth``
   * - flops (``DFFHQx4``)
     - 24,789
     - not measured
     - ``make synth``
   * - clock gates (``ICGx1``)
     - 126
     - not measured
     - ``make synth``
   * - cell area
     - 32,046 um²
     - not measured
     - ``make synth``
   * - worst setup slack, WC
     - −1,564 ps
     - not measured
     - ``make synth``
   * - total negative slack, WC
     - −1,454,061 ps
     - not measured
     - ``make synth``

The reduced build is 6.3 times the limit of 40,000 cells. ``make pnr`` was
run on the same tree. Its own synthesis counted the same 251,021 cells, and
``syn/cells.sh`` stopped the target with "cells: at or over the limit of
40000" before floorplanning, so no layout figure exists. The Yosys check of
the reduced build (``synth_check.txt``) reports no problem, so it found no
combinational loop, undriven or multiply driven net.

Cells by unit
-------------

The table takes the module hierarchy that ``make synth`` keeps
(``SYNTH_HIERARCHICAL``) from the same ``synth_stat.txt``. Every figure
counts ASAP7 cells of the unit with all its submodules. Modules under the
flow's keep size are flattened into their parent, so ``wb_rob_list`` is
counted in ``wb_rob``, and ``wb_iq_int``, ``wb_freelist`` and the glue of
``wb_top`` are counted under ``wb_top`` itself.

.. list-table:: ASAP7 cells per unit (``make synth``)
   :header-rows: 1
   :widths: 46 18 18 18

   * - Unit (instance)
     - Reduced
     - Full
     - Reduced share
   * - ``wb_rat`` (``u_rat``)
     - 52,494
     - not measured
     - 20.9%
   * - of which ``wb_rat_ready`` (``u_ready``)
     - 31,328
     - not measured
     - 12.5%
   * - of which checkpoint array (``u_ckpt_ram``)
     - 4,236
     - not measured
     - 1.7%
   * - free list, per domain (``g_domain[*].u_domain``)
     - 36,232
     - not measured
     - 14.4%
   * - of which shadow queue (``u_shadow``)
     - 13,706
     - not measured
     - 5.5%
   * - of which committed map (``u_cmap``)
     - 11,514
     - not measured
     - 4.6%
   * - of which masks (``u_masks``) and pool (``u_pool``)
     - 6,016
     - not measured
     - 2.4%
   * - memory queue ``wb_iq_mem`` (``u_iq_mem``)
     - 34,860
     - not measured
     - 13.9%
   * - ``wb_rob`` (``u_rob``)
     - 33,113
     - not measured
     - 13.2%
   * - of which PC array (``u_pc_ram``)
     - 8,281
     - not measured
     - 3.3%
   * - of which exception record (``u_exc``)
     - 6,419
     - not measured
     - 2.6%
   * - ``wb_commit`` (``u_commit``)
     - 29,092
     - not measured
     - 11.6%
   * - of which rollback window (``g_window[*].u_window``)
     - 23,854
     - not measured
     - 9.5%
   * - integer queue 0 (``u_iq_int.g_queue[0].u_queue``)
     - 24,724
     - not measured
     - 9.8%
   * - integer queue 1 (``u_iq_int.g_queue[1].u_queue``)
     - 24,472
     - not measured
     - 9.7%
   * - ``wb_dispatch`` (``u_dispatch``)
     - 4,934
     - not measured
     - 2.0%
   * - ``wb_recover_err`` (``u_recover_err``)
     - 3,491
     - not measured
     - 1.4%
   * - ``wb_replay`` (``u_replay``)
     - 2,179
     - not measured
     - 0.9%
   * - ``wb_ras`` (``u_ras``)
     - 2,039
     - not measured
     - 0.8%
   * - ``wb_recover`` (``u_recover``)
     - 1,900
     - not measured
     - 0.8%
   * - ``wb_top`` with the flattened modules
     - 1,491
     - not measured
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

``syn/unit.sh`` (one unit alone, Yosys generic cells, flops legalized to
plain D flops) was not run for this table. Its counts are a different
measure and do not compare with the ASAP7 counts above.

Single-unit counts
------------------

The FP scheduler is not part of the reduced build, so it is measured alone
with ``syn/unit.sh``, which counts Yosys generic cells with flops legalized
to plain D flops.

.. list-table:: Generic cells of one unit (``syn/unit.sh``)
   :header-rows: 1
   :widths: 30 14 18 38

   * - Unit
     - Build
     - Cells
     - Command
   * - ``wb_iq_fp`` with ``wb_iq_fp_write`` and ``wb_iq_age``
     - full
     - 87,957
     - ``syn/unit.sh wb_iq_fp full``

Worst paths
-----------

In the reduced build 2,717 of the first 4,000 endpoints that OpenSTA
reports fail setup (a longer ``report_checks -format end`` run on the
``make synth`` netlist). They fall into two chains.

The first chain holds the 14 worst register groups, between −1,564 and
−1,406 ps. It starts at the hardening point of ``wb_commit``
(``o_harden_cur``) and ends in the rollback walk of ``wb_recover``.

#. ``wb_recover_err``: every report of the last cycle is placed in or out of
   the hardening window by ``seq_older`` against ``i_harden``,
   ``i_retire_seq`` and ``i_alloc_seq``.
#. ``wb_recover_err``: the oldest late report is chosen by a serial chain of
   ``seq_older`` compares and muxes over the completion ports, one link per
   port (``late_any``, ``late_seq``), and gives ``o_act.seq``.
#. ``wb_recover``: the action forms the kill bundle (``o_kill_ext``, ``o_kill``), the walk start
   (``walk_seq_r``, ``o_rb_seq``), the checkpoint free and restore, and the
   walk and rollback state (``walk_act_r``, ``rb_act_r``, ``rb_fin_r``).

The worst path has 127 cell stages, 99 of them in ``wb_recover_err`` and 28
in ``wb_recover``. The port chain has eight links (``NUM_PORTS``), each a
10-bit subtract for ``seq_older`` and a 10-bit mux. The ten worst paths of
``sta.rpt`` are all of this chain, from ``u_commit/o_harden_cur[3]`` to
``u_recover/o_kill_ext[28]`` through ``o_kill_ext[37]``, each with −1,564
ps.

The second chain holds the free-list and retire endpoints, from −791 ps
down to about −130 ps. It starts at the kill bundle of
``wb_recover`` (``o_kill``) and ends in the registers that retire writes.
The worst path into a shadow row parity bit crosses the units in this order.

#. ``wb_rob``: the head rows are qualified by the kill.
#. ``wb_commit``: the retire candidates and the next hardening point
   (``o_harden_nxt``, ``o_harden_hold``) are formed.
#. ``wb_freelist_shadow``: the head entries are compared with the hardening
   point and the room (``o_room``) is formed.
#. ``wb_commit``: the room limits the retire group.
#. ``wb_top`` and ``wb_freelist_shadow``: the retire group is pushed into the
   shadow rows (``data_r``, ``par_q``, the row clock gate enables), and the
   committed map, the masks, the reorder-buffer head and ``delay_r`` of
   ``wb_commit`` are written.

One endpoint of eight groups in the table below (``par_q``,
``o_head_cnt``, ``count_r``, ``o_map``, ``delay_r``, ``ckpt_r``,
``o_free_cnt``, ``o_rt_lane``) was timed with its own ``report_checks -to``,
and every one of those worst paths starts at ``u_recover/o_kill[3]``. The
other groups are put in a chain by their unit only.

.. list-table:: Worst slack per register group, reduced build (``make synth``)
   :header-rows: 1
   :widths: 52 12 12 24

   * - Endpoint
     - Bits
     - Slack (ps)
     - Chain
   * - ``u_recover/o_kill_ext``
     - 43
     - −1,564
     - first
   * - ``u_recover/walk_seq_r``
     - 10
     - −1,546
     - first
   * - ``u_recover/o_ckpt_free``
     - 4
     - −1,544
     - first
   * - ``u_recover/o_kill``
     - 11
     - −1,526
     - first
   * - ``u_recover/o_rb_seq``
     - 10
     - −1,521
     - first
   * - ``u_recover`` walk and rollback state
     - 6
     - −1,524 to −1,406
     - first
   * - shadow row parity ``u_shadow/g_row[*].par_q``
     - 48
     - −791
     - second
   * - reorder-buffer head count ``o_head_cnt``
     - 8
     - −725
     - second
   * - shadow ``count_r``, ``hole_r``, ``tail_r``, ``live_r``
     - 109
     - −713 to −620
     - second
   * - committed map ``u_cmap/par_r``, ``o_map``
     - 256
     - −647 and −605
     - second
   * - shadow row clock gates (``u_gate.u_icg/ENA``)
     - 48
     - −626
     - second
   * - shadow ``data_r``
     - 1,440
     - −578
     - second
   * - reorder-buffer ``seen_r``, ``o_head_row``, ``live_r``
     - 72
     - −582 to −310
     - second
   * - ``u_commit/delay_r``
     - 10
     - −471
     - second
   * - in-flight and checkpoint masks
     - 480
     - −464 and −462
     - second
   * - ``u_iq_mem/o_free_cnt``
     - 5
     - −364
     - second
   * - ``u_commit`` retire lane and group registers
     - 151
     - −225 to −133
     - second

The integer queues, the ready table, the memory queue's ready and poison
bits and ``o_dec_ready`` meet timing in the reduced build (at least +29 ps).

Not run
-------

The full build's ``make synth`` run was still in technology mapping when
this document was written, so its columns are empty and its failing paths
are not listed. Layout of the reduced build was not started, because the
build is over the cell limit. With it the routing, DRC and two-corner slack
checks of ``make pnr``, the gate-level test and the start from X are
missing, and ``syn/pnr_check.tcl`` has not yet run on a routed database.
Hold was not checked at any stage, because it needs the clock tree.