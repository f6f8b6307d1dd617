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

.. list-table::
   :header-rows: 1
   :widths: 36 20 20 24

   * - Figure
     - Reduced
     - Full
     - Make target
   * - cells (Yosys)
     - 223,696
     - 658,978
     - ``make synth``
   * - worst setup slack, WC, ideal clock
     - −556 ps
     - −1,057 ps
     - ``make synth``
   * - total negative slack, WC
     - −909,439 ps
     - −13,874,937 ps
     - ``make synth``

The full build contains the 17 regfile macros of the table above and 96
clock gates. The reduced build is more than five times over the limit of
40,000 cells, so ``make pnr`` stops after synthesis and no layout figure
exists.

.. list-table:: Largest units (cells, with their submodules)
   :header-rows: 1
   :widths: 52 24 24

   * - Unit
     - Reduced
     - Full
   * - register ready table (``wb_rat_ready``)
     - 46,869
     - 188,402
   * - ``wb_rob`` with its PC array, exception and list modules
     - 37,975
     - 80,354
   * - each integer queue with its age matrix and payload reads
     - about 34,000
     - about 65,000
   * - in-flight and checkpoint masks (``wb_freelist_masks``), per domain
     - 3,903
     - 56,853 and 42,665
   * - ``wb_rat`` with its checkpoint array
     - 24,643
     - 50,457
   * - shadow queue (``wb_freelist_shadow``), per domain
     - 20,524
     - 21,546 and 22,574

Ready table and integer queues
------------------------------

The ready table and the integer scheduler were rebuilt with shared
decoders, banked queue writes and a payload read by index (see the
Microarchitecture, sections Ready table and Integer queues). Each was
synthesized alone with Yosys on the RTL before and after the change, with
the build's defines, the synthesis bodies of ``syn/`` and the ICG as a black
box (``read_slang``, ``synth -top <unit> -flatten``, ``stat``, with
``TMPDIR=/tmp``). The figures are Yosys generic cells, before technology
mapping, so they are higher than the ASAP7 counts of ``make synth`` above.

.. list-table:: Unit cells (Yosys generic)
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Unit
     - Reduced before
     - Reduced after
     - Full before
     - Full after
   * - ``wb_rat_ready``
     - 52,955
     - 35,552
     - 227,898
     - 167,375
   * - ``wb_iq_int`` (both queues)
     - 90,080
     - 52,720
     - 190,592
     - 105,842

The second chain below no longer passes through the execute-at-head compare,
because each entry registers its head match one cycle ahead. The chain has
not been timed again.
Unit figures
------------

``syn/unit.sh <module> <build> [black box]`` synthesizes one unit alone
with Yosys's generic gates (``read_slang`` with the file list's defines,
``synth -flatten``, then ``dfflegalize`` to plain D flops, ``stat``). Enable
and reset flops are legalized first because ASAP7 has neither, so a hold
mux costs what it costs in the flow. Latches stand for the PDK clock gates.
The file lists bring the simulation model of the regfile macro, so in the
full build the PC and checkpoint arrays are counted as flops with hold and
read muxes in both columns. The figures are generic cells, not ASAP7
cells, and compare only with each other. ``wb_rat`` is counted
without its ready table (``wb_rat_ready``).

.. list-table:: Generic cells before and after the array rework
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Reduced, before
     - Reduced, after
     - Full, before
     - Full, after
   * - ``wb_rob``
     - 33,515
     - 31,218
     - 146,665
     - 146,806
   * - ``wb_rat`` without ``wb_rat_ready``
     - 22,929
     - 20,457
     - 110,891
     - 106,280
   * - ``wb_dispatch``
     - 3,264
     - 3,280
     - 5,428
     - 5,550

In the reduced build the PC array (16 x 156) and the checkpoint array
(4 x 288) stay in flops, and their row clock gates remove the hold muxes
(2,496 and 1,152 bits). In the full build both arrays go to the regfile
macro, so the reorder buffer does not change, and the map write decoders
take about 4,600 cells off ``wb_rat``. Most of what is left in both units is read
muxes: the head and walk reads of the reorder-buffer payload, and the
twelve source and four previous-mapping reads of the speculative maps,
each a mux over every thread, domain and register.


Worst paths
-----------

Two chains hold every failing path of both builds. The first starts at the
shadow queue head pointer and ends at every register that retire writes.

#. ``wb_freelist_shadow``: ``head_r`` sets the per-entry offsets and live
   bits, which qualify the parity check of all 48 entries (``o_perr``).
#. ``wb_freelist_domain`` and ``wb_top``: the parity error is an error
   report (``err``) and freezes this cycle's hardening (``err_freeze``).
#. ``wb_commit``: the frozen or advanced hardening point (``harden_nxt``)
   goes back to the shadow queues as ``i_harden_seq``.
#. ``wb_freelist_shadow``: the head entries are compared with it, the pop
   run is counted and the room (``o_room``) is formed.
#. ``wb_commit``: the room check limits the retire count (``retire_mask``,
   ``retire_valid``, ``retire_tid``).
#. the retire writes: shadow push (``entry_r``, ``count_r``), committed map
   (``wb_freelist_cmap``), in-flight and checkpoint masks
   (``wb_freelist_masks``) and the reorder-buffer head (``wb_rob_list``,
   ``seen_r``, ``live_r``).

The second starts at the reorder-buffer head (``o_head_cnt`` in the reduced
build, the kill bundle ``o_kill_ext`` of ``wb_recover`` in the full build)
and ends in the schedulers and the rename stage.

#. ``wb_rob``: the head row is read and qualified by the kill.
#. ``wb_commit``: the first live lane gives the head sequence number
   (``o_head_seq``).
#. ``wb_iq_queue``: an execute-at-head entry compares it with its own
   sequence number to form its request.
#. ``wb_iq_age``: the age matrix grants the oldest request.
#. ``wb_iq_int`` and ``wb_top``: the grant selects the wakeup tag
   (``sel_wake``, ``int_wake``).
#. the wakeup compares: ``ready_r`` and ``poison_r`` of both integer queues,
   the ready table of ``wb_rat_ready``, its same-cycle bypass and the D1/D2
   register of ``wb_dispatch`` (``o_iq_wr_uop``), and the free counts of the
   queues.

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 28

   * - Endpoint
     - Reduced (ps)
     - Full (ps)
     - Chain
   * - shadow entries ``entry_r``, ``entry_par_r``
     - −556
     - −1,057
     - first
   * - reorder-buffer head count ``o_head_cnt``
     - −484
     - −936
     - first
   * - reorder-buffer ``seen_r``, ``head_row``, ``live_r``
     - −307
     - −841
     - first
   * - checkpoint and in-flight masks
     - −245
     - −701
     - first
   * - committed map ``o_map``, ``par_r``
     - −282
     - −677
     - first
   * - shadow count ``count_r``
     - −305
     - −667
     - first
   * - integer queue ``poison_r``, ``ready_r``
     - −100
     - −688
     - second
   * - ready table ``ready_r``, ``poison_r``
     - met
     - −468
     - second
   * - queue free and thread counts
     - met
     - −455
     - second
   * - D1/D2 register ``o_iq_wr_uop``
     - met
     - −419
     - second

The ten worst paths that ``make synth`` lists are all shadow entry bits of
the first chain. The table above takes the worst path into each register
group from a longer OpenSTA report on the same netlists.

Not run
-------

The figures under Measured results predate the array rework, and
``make synth`` was not run again after it. The ready table, the integer
queues and the free list, which hold most of the reduced build's cells, had
not shrunk in the same tree, so the run would still have been far over the
limit. Layout of the reduced build was not run, because the reduced build is over
the cell limit. With it the routing, DRC and two-corner slack checks of
``make pnr``, the gate-level test and the start from X are missing, and
``syn/pnr_check.tcl`` has not yet run on a routed database. Hold was not
checked at any stage, because it needs the clock tree.
