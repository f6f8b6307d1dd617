# Wabash-SMT

Wabash-SMT is the rename, schedule, retire and replay back end of a
two-thread RV64GC out-of-order core for a RAS-grade server. It renames four
micro-ops a cycle from one of two decode queues onto shared integer and FP
register files, tracks them in a shared 192-entry reorder buffer, issues up
to eight a cycle from 112 scheduler entries, and retires four a cycle. Retire
and hardening are separate commit points, so an error reported up to twelve
cycles after retire can still roll a thread back through the shadow queue.
The RTL is synthesizable SystemVerilog for one 2.6 ns clock on ASAP7.

```
              decode queue T0        decode queue T1
                     \                   /
                  +-------------------------+
                  |  wb_dispatch  D0 D1 D2  |<---- caps ---- wb_ras <-- APB4
                  +-------------------------+                 ^
                    |        |         |    \                 | syndrome,
               wb_rat   wb_freelist  wb_rob  \                | counters
           maps, ckpts  free lists,  48 rows  +--------------------------+
           ready table  committed,   x 4      |           |              |
                        shadow queue,     wb_iq_int    wb_iq_mem     wb_iq_fp
                        walk buffer       2 x 24        32            32
                                          4 ports       2 ports       2 ports
                                            \            |            /
                                   issue packets to the execution cluster
                                            |            ^
              completion, residue errors,   |            | poison, cancel
              branch, LSU reports           v            |
                                          wb_replay (load shadows, backoff)
                                            |
              wb_recover, wb_recover_err (kill, checkpoint copy, walks,
                                          rollback, machine check)
                                            ^
                                            v
              wb_commit (retire, hardening point, window, store release,
                         traps), wb_replay_retry (single-micro-op retry)
```

## Features

| Feature | State |
| --- | --- |
| Four-wide rename with intra-group bypass, two threads, occupancy-count thread select, caps and starvation guard | built |
| Twelve checkpoints per thread, reorder-buffer walk repair when they run out | built |
| Integer scheduler, two 24-entry queues, four ports, back-to-back wakeup, multiply and divide | built |
| Memory scheduler, 32 entries, split store-address and store-data issue, MMIO loads and fences at the head | built |
| FP scheduler, 32 entries, two pipes, 4-cycle FMA, divide and square root on FP1 | built |
| Load-hit speculation with poison vectors, cancel, replay and rate backoff | built |
| Retire, hardening point twelve cycles later, store release at the hardening point, precise exceptions and interrupts | built |
| Post-retire rollback through the shadow queue, both-thread rollback, result-error retry in single-step mode, machine check and check-stop | built |
| Ordering-violation flush per thread | built |
| Parity on maps, checkpoints, free lists, shadow queue, reorder-buffer entries and scheduler payload | built |
| APB4 registers, caps, syndrome log, event counters | built |

## Builds

| File list | Threads | FP | Load-hit speculation | ROB rows | Integer registers | Checkpoints | Integer queues | Memory queue |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `rtl/wb_full.f` | 2 | yes | yes | 48 | 256 | 12 | 2 x 24 | 32 |
| `rtl/wb_one_thread.f` | 1 | yes | yes | 48 | 256 | 12 | 2 x 24 | 32 |
| `rtl/wb_no_fp.f` | 2 | no | yes | 48 | 256 | 12 | 2 x 24 | 32 |
| `rtl/wb_no_load_spec.f` | 2 | yes | no | 48 | 256 | 12 | 2 x 24 | 32 |
| `rtl/wb_reduced.f` | 1 | no | yes | 16 | 96 | 4 | 2 x 8 | 12 |

The full engine exceeds 40,000 cells, so `make pnr` takes the reduced build
(one thread, 64-entry reorder buffer, 96 integer registers, no FP). The
requirements leave the reduced build's scheduler depths and checkpoint count
free. They are set to two integer queues of eight entries, a memory queue of
twelve and four checkpoints. The shadow queue stays 48 entries. The flow fits
about 60,000 cells in the memory of the project machines, and the reduced
build counts about 99,000 cells, so `make pnr` lays it out unit by unit: every
unit instance of `wb_top` alone, four at a time (`PNR_JOBS`), from one config
(`syn/config.mk`) and one SDC (`syn/constraints.sdc`). The SDC gives each port
bit between two units its point of the cycle from `syn/budgets.tcl`, which
`make budgets` derives from the timing of the whole reduced build with its
units kept as modules. The flattened synthesis of the whole build times the
glue of `wb_top` and the joined paths for setup before placement. No layout
of the joined units is made, so hold across unit boundaries and the
distribution of the reset are not timed (see Known issues). Under 60,000
cells it lays the build out whole. Five of the twelve units pass their
layout, three of them against an earlier table of port budgets, and `make
synth` fails on the full build (see Measured results and Known issues), so
the block is not released.

## Use

The test command is `make -j 5 lint; make -j 5 elab; make test-mutants;
make coverage; make -j 6 formal`. `.ci/run` installs its packages, runs
lint and elaboration beside the job queue of `make test-mutants`, then the
coverage report on the data of those runs and the proofs. It prints the time
of each step and the wall and CPU time of the whole run, and fails if any
step failed.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build |
| `make elab` | Yosys reads every build and fails on a latch, a loop, an undriven or a multiply driven net |
| `make test` | unit testbenches of `wb_rat`, `wb_freelist`, `wb_rob`, `wb_ras`, `wb_iq_int`, `wb_iq_mem` and `wb_iq_fp`, the RV64IM programs of `dv/tests/cases` with their Spike logs (`scripts/rv_progs.sh`), and the top-level tests of `dv/tb/tests.txt`; the runs of `dv/tests/known_failures.txt` may fail; every image carries line, branch and cover-point coverage |
| `make mutants` | planted faults of the units whose tests pass, from `dv/mutants/table.tsv` |
| `make test-mutants` | `make test` and `make mutants` from one job queue, each planted fault after the test image it modifies |
| `make formal` | SymbiYosys proofs of `dv/formal`: free-list ownership and refill, checkpoint masks and their word parity, committed-map walk order, whole-domain register ownership (bounded), age-matrix order and reorder-buffer list order |
| `make coverage` | line and branch coverage of the RTL per module and in total against 90%, from the data of the last `make test`, with the exclusions of `dv/tests/coverage_exclusions.txt`, and the count of every cover point of `dv/tb/tb_cover.sv`; fails below 90%, when a cover point has no count or when the report cannot be made |
| `make t4` | the bit-flip campaign on the full build, ten seeds of 200 flips (`T4_FLIPS`), failing on a seed that exits with an error or prints no T4 line and below 99% of all flips (outside CI) |
| `make model` | rumur models of the retire, hardening and rollback protocol (outside CI) |
| `make synth` | Yosys synthesis of the full and reduced builds on ASAP7 and OpenSTA at the slow corner, failing on a failed step, a missing report or a negative worst setup slack once every build has run (outside CI) |
| `make gate` | start from X in Icarus and the `smoke` test in Verilator on the reduced build's synthesis netlist, rewritten in plain logic from the cells' Liberty functions, after `make synth` (outside CI) |
| `make pnr` | the OpenROAD flow on the reduced build, whole under 60,000 cells and unit by unit at or over it, with `syn/pnr_check.tcl` on each routed design and the table of `syn/pnr_report.sh` (outside CI) |
| `make pnr-unit UNIT=<module>` | the same flow, checks and table for one unit of the reduced build, with the port budgets of its instance in `wb_top` (outside CI) |

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla and rumur are needed, and
ccache is used when present. The RV64IM tests also need
`gcc-riscv64-unknown-elf`, `device-tree-compiler`, Python 3.9 to 3.12 and
Spike, which `.ci/run` installs.

The retire trace of the RV64IM programs is checked against Spike with
`--log-commits`, as the requirements ask. No Debian package of Spike is
served here, but the PyPI package `spike` (0.0.5.dev20, Python bindings
that carry the Spike executable) gives the per-instruction commit log of an
RV64IM ELF, so `.ci/run` installs it into `build/spike_venv`. QEMU user
mode, the nearest served substitute, was not needed.

## Measured results

The RTL has not changed in behaviour since commit 586deef: later commits
change one comment in it, the port budgets, the gate-level testbench, the
test runner and documents. Figures measured on any of those commits
therefore hold for the tree.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| T1, two threads, full build | 3.6 retired per cycle | 3.997 at commit 995c169 | `make test` (`t1_two`) |
| T1, one thread, full build | 3.4 retired per cycle | 3.997 at commit 995c169 | `make test` (`t1_one`) |
| T2, mispredict with a checkpoint | 2 cycles | 2 cycles for all 69 mispredicts of `t2_latency` (full build) at commit 995c169 | `make test` (`t2_latency`) |
| T3, error report to refetch, 48-entry shadow queue, other thread retiring | 20 cycles | 16 cycles at commit 995c169, with a window of exactly 48 entries at the report, thread 1 retiring 52 micro-ops meanwhile | `make test` (`err_t3`) |
| T4, single-bit flips under traffic ending correct or in a logged machine check | 99% of 2,000 | 2,000 of 2,000 (100%) at commit 3f246ce: seeds 1 to 10 of 200 flips, each with exit status 0, and 0 source-checker violations in 952,240 packets; the sites include the reorder buffer's entry status and exception record, the refill and shadow queue pointers and the integer and memory scheduler state, and every second memory-entry flip goes to the payload copy | `make t4` |
| Top-level and unit tests | every run passes, except those listed | 331 of 333 runs pass at commit 995c169 (311 top-level runs over five builds and 22 unit-testbench runs); the other two are the runs of `probe_ordv_second_issue` that `dv/tests/known_failures.txt` lists (see Known issues) | `make test-mutants` in `.ci/run` |
| Reduced build cells | under 40,000 | 98,790 flattened at commit 586deef, the RTL of every later commit; 110,974 with every unit kept as a module at the same commit | `make synth SYNTH_BUILDS=reduced`, `make budgets` |
| Full build cells | none (the full engine exceeds 40,000 cells) | 462,944 flattened at commit a65c101, by a `make synth` run outside this project's machines; 498,817 (68,169 um²) with the units kept as modules on an earlier tree. On the project machine the flattened full build was started twice on later trees, and its mapping was stopped by the machine's memory limit both times (8.2 GB and 7.3 GB for ABC beside other jobs) | `make synth` |
| Worst setup slack at 2.6 ns, slow corner, before placement | 0 or more | reduced build +507 ps flattened at commit 586deef, with no failing endpoint, on the path from the APB address `i_paddr` to the read data `o_prdata`; full build -266 ps flattened at commit a65c101 (the run of the full build's cells above; the path was not reported back) | `make synth` |
| Layout of the reduced build, unit by unit | every net routed, no router DRC violation, no negative slack at WC and BC | clean with the port budgets of commit d5c343c on the RTL of 586deef: `wb_freelist` (17,523 cells, WC +36.7 / +66.3 ps, BC +170.1 / +8.0 ps), `wb_ras` (WC +292.0 / +80.0, BC +485.8 / +12.5); clean with an earlier budget table: `wb_replay_retry` (WC +8.3 / +80.0, BC +132.2 / +18.1) and `wb_replay` (WC +125.1 / +66.3, BC +491.6 / +18.5) on commit cd65c4d, `wb_recover_err` (WC +94.0 / +90.8, BC +333.3 / +18.8) on its RTL of 34b4496; failing on 586deef: `wb_recover` setup -35.7 ps at WC (`i_walk_seq` to `o_walk_free`, and `o_ckpt_restore` -24.5 ps), `wb_commit` setup -38.7 ps at WC (`i_rt_pc` to `o_mcheck_pc`) and hold -23.5 ps at BC (`i_shadow_held_ok` to `o_held_by_err`); failing on fdfdd40: `wb_dispatch` hold -1.3 ps at BC; not finished: `wb_rob`, `wb_rat`, `wb_iq_int`, `wb_iq_mem` (see Known issues). Every finished layout routed with no DRC violation | `make pnr-unit UNIT=<unit>`, `syn/pnr_report.sh` |
| Netlist smoke test and start from X (reduced build) | pass | both pass at commit bb897f3 on the 98,790-cell synthesis netlist of commit 586deef: no unknown control output in 36 cycles after a one-cycle reset, and `smoke` with 87,695 checks and none failed; the units' own netlists of `make pnr` were not joined and checked, because not every unit has a layout | `make gate` |
| RTL line and branch coverage over the test list | 90% each | 99.7% of lines (1,366 of 1,370) and 98.3% of branches (977 of 994) over the 333 runs at commit 995c169 | `make coverage` |
| Test-plan cover points | every point reached | 20 of 20 at commit 995c169 | `make coverage` |
| Formal proofs | every proof passes | all nine pass at commit 995c169; `freelist_domain` and `freelist_domain_one` are bounded at depth 5, the others unbounded | `make formal` |
| Planted faults | every row killed, at most two waived | 28 of the 30 rows killed at commit 995c169 and `m35` and `m47` surviving as waived; none timed out, failed to build or was left without a result | `make test-mutants` in `.ci/run` |
| CI time from a clean clone | 30 minutes, CPU time under 200 minutes | 3,137 s of wall time and 19,058 s (318 minutes) of CPU time at commit 995c169 on eight cores, shared for the whole run with the layout of `wb_freelist` (three cores) and the T4 campaign, so both aims are missed (see Known issues) | `.ci/run` |

Per-unit figures are in `doc/physical.rst`.

## Known issues

| Item | Reason |
| --- | --- |
| Reduced build over 40,000 and 60,000 cells | 98,790 cells by `make synth` (flattened) at commit 586deef, after three rounds of area work, the parity of the control state and the checks of non-retryable micro-ops, against 94,318 before the last round of area work. Every unit is over its budget in `doc/physical.rst`. The entry wakeup compares and poison select of the schedulers, the ready table, the map reads, the masks and shadow queue of the free list, the report checks and status parity of the reorder buffer and the window compares of commit are the largest parts. The estimates of the area plan for the ready table and the free list did not follow from their changes (design review row 95). |
| Layout incomplete | `make pnr` lays the reduced build out unit by unit, four units at a time, and fails. Of the twelve units, `wb_freelist`, `wb_ras`, `wb_replay_retry`, `wb_replay` and `wb_recover_err` pass every check, the last three against an earlier table of port budgets. `wb_dispatch` fails hold at BC by 1.3 ps on a path from `i_kill` to `o_d1_valid` whose setup margin is 10.4 ps, so no buffer fits. `wb_recover` and `wb_commit` fail on the paths from an input to an output and the early output points listed under Unit port budgets. Both were laid out twice for the changes of the ordering-violation check, at commits 2c54722 and 586deef; the better figures are WC setup -35.7 ps of `wb_recover` (-161.3 ps before) and WC setup -38.7 ps of `wb_commit` (-90.5 ps before), and BC hold -10.1 ps of `wb_commit` at 2c54722 (-23.5 ps at 586deef), and no further layout was made. `wb_rob`, `wb_rat`, `wb_iq_int` and `wb_iq_mem` have no finished layout: each takes two to four hours on one core, and three runs were stopped by the machine's memory limit beside other jobs. On earlier trees `wb_rat` still failed setup by 247 ps at `o_prev_tag` after clock-tree repair, and `wb_iq_mem` met setup and hold after global routing. The gate-level checks ran on a synthesis netlist, not a routed one. |
| Hold buffers of the unit layouts | A unit laid out alone assumes that its inputs change 40 ps before its clock edge, so hold repair pads nearly every input bit with a chain of buffers (`syn/repair.tcl` lets it use as many buffers as the unit has cells). `wb_dispatch` grows from about 6,700 cells to 10,455 and to 72% utilization, and `wb_ras` takes about 600 hold buffers. |
| Unit port budgets | A unit laid out alone takes the point of the cycle of each port bit from `syn/budgets.tcl`, which `make budgets` derives from the timing of the reduced build with its units kept as modules, with cell delays derated by 15%. The table was made at commit 586deef. It gives a unit in the middle of a joined path exactly its own derated delay, with no share of the path's slack, while layout adds port buffers and clock-tree delay, and a path from an input to an output needs 70 ps at BC for hold. Such paths fail in `wb_recover` (`i_walk_seq` to `o_walk_free`, -35.7 ps at WC), `wb_commit` (`i_rt_pc` to `o_mcheck_pc` through the window's pc of a group pushed in the cycle of the read, -38.7 ps at WC, and `i_shadow_held_ok` to `o_held_by_err`, -25.3 ps at WC and -23.5 ps hold at BC), `wb_rat` (`i_d1_lane` to `o_src_ready`, hold -36.7 ps after global routing on an earlier tree), `wb_rob` and `wb_dispatch`. A flop that drives an output whose point lies less than about 170 ps into the cycle fails as well, because the unit's own clock tree and output buffer take that long (`o_ckpt_restore` of `wb_recover`, point 120 to 140 ps, -24.5 ps at WC). The table also follows synthesis noise of over 150 ps on joined paths. Units of the other builds are timed with half the period on each side of every port between units. |
| Full build timing and cells | The full build misses the 2.6 ns clock: -266 ps flattened at commit a65c101 (462,944 cells), on a path that was not reported, so `make synth` fails. The flattened full build needs more than 8 GB for its mapping and about two hours, and both runs on this machine during the changes of this tree were stopped by its memory limit, so the failing path is not known and was not mended. |
| Joined block not timed after layout | No layout of the joined units is made, so the block is not timed for hold across unit boundaries, nor for the distribution of `i_rst_n` from the port of `wb_top` to the units. The minimum port delays of a unit laid out alone assume that the clock trees of two units differ by at most 70 ps, which no layout has checked. `make synth` times the joined paths for setup only, before placement with an ideal clock and with a false path from the reset. The joined block is therefore a miss against the requirement of no negative setup or hold slack at both corners. |
| Memory-queue payload in macros | The memory queue's payload sits in 16 register-file macros of 32 rows, of which each bank uses three. That saves about 5,000 cells but adds about 550 um² of cell area. |
| One-thread shadow queue | No shadow row pops while the thread walks, and the room in the cycle after a walk counts no pops, because the head rows are read again. Hardening must stay at least one cycle behind retire, because a row read in the cycle after its push is stale, and the ownership proof `freelist_domain_one` assumes it. |
| Retire room hold | Any result error at the head, any bad entry in a head row that holds a non-retryable micro-op, and a pending rollback flush that meets an issued one count as a hold for the room check, so near a full shadow queue a retire that the exact hold would allow can wait a cycle. Two rollbacks close together can hold H back for up to 12 cycles, because the delay line keeps one trim limit. |
| CI time | A clean-clone `.ci/run` at commit 995c169 took 3,137 s of wall time and 19,058 s (318 minutes) of CPU time while the layout of `wb_freelist` and the T4 campaign ran beside it, and was not repeated on a quiet machine. The CPU time is over the 200-minute aim, so a two-core machine needs over two and a half hours, past the 120-minute limit. The five top-level images take 3,722 s to build, the planted faults 4,699 s (`m24` 761 s) and the 311 top-level runs 5,839 s. Planted faults whose line changes the model header that every generated file includes rebuild nearly the whole image. Top-level images build at most one per 6 GB of memory free at the start, because five side by side ran the machine out of memory beside other jobs. |
| Exception record | Each thread keeps one oldest-exception record. A younger exception reported in the cycle in which an older micro-op retires with a report is lost, which needs an exception report on a micro-op that is already done. |
| Walk and retire share a read port | While a thread has reorder-buffer rows marked for a walk, its row RAM serves the walk, and the thread retires nothing until the walk ends. |
| Scheduler free counts | The integer queues write through four banks. A group with two or more micro-ops for one queue can be cut while that queue's free entries sit unevenly in its banks. |
| Speculative-map parity | Every speculative-map entry is still checked in every cycle, not only where it is read as the architecture states, because the rebuild of an idle thread depends on it. |
| Bounded ownership proof | `freelist_domain` and `freelist_domain_one` prove one owner per register to depth 5 only, which does not reach a walk step. The same property runs as `a_one_owner` in every top-level test. |
| Divide lost in the cluster | A lost divide holds the shared ALU/MUL/DIV port until its thread's head-hang flush, so the other thread's multiplies and divides wait behind it. |
| Planted faults | `m35` is waived in `dv/mutants/waivers.txt` by argument, because eqy did not finish, and `m47` is waived there too. Rows whose lines are gone are in `dv/mutants/removed.tsv` (among them `m14`, whose line now appears twice, `m43`, left with the D2 ready-table read, and `m22`, changed by the refill-pointer parity), and later draws added rows in their place (`m51`, `m52`, `m54`). `m53` left when the checkpoint masks came to be checked from their flops. `dv/mutants/open.txt` is empty. |
| Refill-queue entries without a register | Every refill-queue entry is checked, also one that holds no free register, so a flip in such an entry ends in a machine check of both threads rather than being ignored. |
| Free-register refill | Each of the four banks refills one register a cycle. If the free registers gather in fewer than four banks, fewer than four can be allocated in a cycle. |
| Unprotected control state | Parity now covers the reorder buffer's entry status and exception records, the free list's queue pointers and counts, and the valid and ready bits of the integer, memory and FP scheduler entries with the FP queue's issued bits (design review rows 106 to 109). A cleared valid or ready bit leaves its micro-op unissued, and the head-hang flush recovers it. Without parity are still: the scheduler age bits (a flip changes the order, or forms a cycle of three entries that the head-hang flush clears), the shadow queue's row flags and one-thread walk state, the retire-room flag and the live-checkpoint mask of the free list, and the reorder buffer's instruction ends, FP flags, trap values, row pool and row lists. A cleared last live bit of a row that a kill keeping rows then drops is not seen. A flip in these can end in silent corruption or a hang, so the block is not yet released. |
| Non-retryable bit of a deferred MMIO load | The LSU's MMIO report sets the non-retryable bit although the load has not executed, so a payload error that rolls both threads back over it ends in a machine check rather than a retry (design review row 97). |
| Third source without FP | Builds without FP still carry the third source field, map read and ready read that only FMA uses. Removing them needs a separate three-source width for the decode and issue ports, which was not done. |
| Issue hold behind a running rollback | `a_hold_bounded` allows the 17 cycles derived in the verification plan (Error tests), and `err_hold_rollback` measured 5, because the hold ends once the rolled-back thread holds no row. A rebuild or hang flush of the head during a hold waits for a head instruction whose non-retryable micro-op has issued to complete and retire, for an MMIO load as long as the LSU takes. The assertion therefore does not count the cycles from a head flush request to its kill, and only the head-hang limit (`HANG`) bounds that wait. |
| Failing tests | `dv/tests/known_failures.txt` lists `probe_ordv_second_issue` on the full and the reduced build. Every case of the probe passes its outcome checks (one access, the machine check or the ordering kill, as the cycle of the report asks), but its sweep of divide latencies never places the first MMIO report in the cycle of the violation or the cycle after it, so its two cover checks of those offsets fail. |
| Thread select of a thread over its scheduler cap | A thread over its scheduler cap that presents only micro-ops that take no entry (NOPs) is not eligible at thread select, so the starvation guard does not count it and the other thread can win every pick (design review row 119). |
| Machine check before any retire | With nothing retired, the machine-check trap has no last retired micro-op to name, and its PC is not specified (design review row 120). |
| First MMIO issue under a hidden head row | A first MMIO issue at the head with the window empty that leaves while a walk or an ordering-violation lookup holds the head row's read port counts as issued from its first MMIO report on, because the lane's issue cannot be read in that cycle and is kept for the whole lane. A rollback of both threads, or an ordering violation inside the instruction, then ends the thread in a machine check although the access was not performed, and a rebuild, hang flush or interrupt waits for the instruction's retire instead of the four-cycle stop. |
| Ordering violation during a walk | The check of an ordering violation against a non-retryable micro-op that has left reads the head row's non-retryable bits live. While a reorder-buffer walk of the thread holds the row read, the decode part of those bits comes from the walked row, so a violation inside the head instruction can end in a machine check that a refetch would have served. It cannot lose one, because the MMIO mark is a flop of the head row. |
| Interrupt behind a non-retryable micro-op | An interrupt waits for a non-retryable micro-op that has issued to complete and retire with its instruction, for an MMIO load as long as the LSU takes. |
| Glue nets without assertions | The retire valid, retire mask and hardening hold that `wb_rob` and `wb_freelist` receive, and the machine-check part of the trap valid, are formed in the glue of `wb_top`. The assertions of `wb_commit` and `wb_commit_trap` check the unit's own copies, and no assertion compares the glue nets with them or checks that no trap follows a check-stop. |
| A group of no-issue lanes only | It still takes a reorder-buffer row, and a no-issue branch still takes a checkpoint. |
