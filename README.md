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
build counts about 89,000 cells, so `make pnr` lays it out unit by unit: every
unit instance of `wb_top` alone, four at a time (`PNR_JOBS`), from one config
(`syn/config.mk`) and one SDC (`syn/constraints.sdc`). The SDC gives each port
bit between two units its point of the cycle from `syn/budgets.tcl`, which
`make budgets` derives from the timing of the whole reduced build with its
units kept as modules. The flattened synthesis of the whole build times the
glue of `wb_top` and the joined paths for setup before placement. No layout
of the joined units is made, so hold across unit boundaries and the
distribution of the reset are not timed (see Known issues). Under 60,000
cells it lays the build out whole. Four of the twelve units of this tree pass
their layout, and `make synth` fails on the full build (see Measured results
and Known issues), so the block is not released.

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

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| T1, two threads, full build | 3.6 retired per cycle | 3.997 at commit 1e403b1 | `make test` (`t1_two`) |
| T1, one thread, full build | 3.4 retired per cycle | 3.997 at commit 1e403b1 | `make test` (`t1_one`) |
| T2, mispredict with a checkpoint | 2 cycles | 2 cycles for all 69 mispredicts of `t2_latency` (full build) at commit 1e403b1 | `make test` (`t2_latency`) |
| T3, error report to refetch, 48-entry shadow queue, other thread retiring | 20 cycles | 16 cycles at commit 1e403b1, with a window of exactly 48 entries at the report, thread 1 retiring 52 micro-ops meanwhile | `make test` (`err_t3`) |
| T4, single-bit flips under traffic ending correct or in a logged machine check | 99% of 2,000 | not run on this tree or the two before it. On the tree before the issue point of execute-at-head micro-ops inside longer instructions 800 of 800 (100%), seeds 1 to 4 of `make t4` with exit status 0 and 0 source-checker violations in 383,725 packets; seeds 5 to 10 were stopped unfinished there. On the tree before the load gap and the whole-instruction retire 2,000 of 2,000 (100%), seeds 1 to 10, 0 violations in 952,240 packets, by the earlier target that did not check exit status; the sites include the reorder buffer's entry status and exception record, the refill and shadow queue pointers and the integer and memory scheduler state, and every second memory-entry flip goes to the payload copy | `make t4` |
| Top-level and unit tests | every run passes, except those listed | 315 of 315 runs pass (293 top-level runs over five builds and 22 unit-testbench runs) at commit 1e403b1 (later commits: documents, a behaviour-neutral rewrite of two commit-trap expressions and two testbench helpers merged with their twins, checked by 46 targeted runs), and `dv/tests/known_failures.txt` lists none | `make test-mutants` in `.ci/run` |
| Reduced build cells | under 40,000 | 90,676 on this tree, at commit bc0a0be (the later RTL commits rewrite two expressions without a change of behaviour and were not synthesized) (90,177 on the tree before, measured before the last three fixes of its commit trap, 89,638 before the issue point of execute-at-head micro-ops inside longer instructions, 89,195 before the load gap of the memory ports and the whole-instruction retire under a pending flush, 87,540 before the parity of the reorder buffer's status, the free-list pointers and the scheduler state, 94,318 before the last structural changes, 265,931 before the first area rework); 109,752 with every unit kept as a module | `make synth`, `make synth WB_HIER=1` |
| Full build cells | none (the full engine exceeds 40,000 cells) | 462,944 flattened at commit a65c101, by a `make synth` run outside this project's machines; 498,817 (68,169 um²) with the units kept as modules on an earlier tree. On the project machine the flattened full build was started twice on later trees, and its mapping was stopped by the machine's memory limit both times (8.2 GB and 7.3 GB for ABC beside other jobs) | `make synth` |
| Worst setup slack at 2.6 ns, slow corner, before placement | 0 or more | full build -266 ps flattened at commit a65c101 (same run as the cells above; the path was not reported back); reduced build +165 ps flattened at a65c101 in that run and +300 ps at bc0a0be; with every unit kept as a module +16 ps on the tree with the reset gating in the top glue and the ready merge out of `wb_dispatch` (`make budgets`), after -156 ps on the tree before it and +35 ps on a65c101, so the figure moves by over 150 ps with mapping changes far from its path | `make synth`, `make budgets` |
| Layout of the reduced build, unit by unit | every net routed, no router DRC violation, no negative slack at WC and BC | clean: `wb_replay_retry` (WC +8.3 / +80.0 ps, BC +132.2 / +18.1 ps), `wb_ras` (WC +143.7 / +80.8, BC +227.6 / +16.4), `wb_replay` (WC +125.1 / +66.3, BC +491.6 / +18.5), all three on commit cd65c4d with its port budgets, and `wb_recover_err` (WC +94.0 / +90.8, BC +333.3 / +18.8) with its own changes on that table; failing: `wb_dispatch` hold -1.3 ps at BC (`i_kill` to `o_d1_valid`, setup +10.4 ps at WC on the same path) on commit fdfdd40 with a table made on it, `wb_recover` setup -303.6 ps at WC (`o_ckpt_restore`); not finished: `wb_rob` (global routing clean at 40% utilization, detailed routing stopped), `wb_rat`, `wb_iq_int`, `wb_iq_mem`, `wb_commit`, `wb_freelist` (see Known issues) | `make pnr-unit UNIT=<unit>`, `syn/pnr_report.sh` |
| Netlist smoke test and start from X (reduced build) | pass | both pass on the 89,195-cell synthesis netlist of the tree before the load gap and the whole-instruction retire (not run on this tree): no unknown control output in 36 cycles after a one-cycle reset, and `smoke` with 87,695 checks and none failed; the units' own netlists of `make pnr` were not joined and checked, because no unit of this tree was laid out | `make gate` |
| RTL line and branch coverage over the test list | 90% each | 99.7% of lines (1,325 of 1,329) and 98.3% of branches (955 of 972) over the 315 runs at commit 1e403b1 | `make coverage` |
| Test-plan cover points | every point reached | 20 of 20 at commit 1e403b1 | `make coverage` |
| Formal proofs | every proof passes | all nine pass at commit 1e403b1; `freelist_domain` and `freelist_domain_one` are bounded at depth 5, the others unbounded | `make formal` |
| Planted faults | every row killed, at most two waived | 28 of the 30 rows killed at commit 1e403b1 and `m35` and `m47` surviving as waived; none timed out, failed to build or was left without a result | `make test-mutants` in `.ci/run` |
| CI time from a clean clone | 30 minutes, CPU time under 200 minutes | 3,007 s of wall time and 20,545 s (342 minutes) of CPU time at commit 4a40407, on eight cores shared for the whole run with unit layouts and test builds, so both aims are missed on that run (see Known issues); 1,792 s and 13,740 s on eight cores at commit 1e403b1, 1,498 s and 11,405 s on idle cores on the tree before it | `.ci/run` |

Per-unit figures are in `doc/physical.rst`.

## Known issues

| Item | Reason |
| --- | --- |
| Reduced build over 40,000 and 60,000 cells | 90,676 cells by `make synth` (flattened) after three rounds of area work and the parity of the control state, against 94,318 before the last round of area work. Every unit is over its budget in `doc/physical.rst`. The entry wakeup compares and poison select of the schedulers, the ready table, the map reads, the masks and shadow queue of the free list, the report checks and status parity of the reorder buffer and the window compares of commit are the largest parts. The estimates of the area plan for the ready table and the free list did not follow from their changes (design review row 95). |
| Layout incomplete | `make pnr` lays the reduced build out unit by unit, four units at a time, and fails. Of the twelve units, `wb_replay_retry`, `wb_ras`, `wb_replay` and `wb_recover_err` pass every check; `wb_dispatch` fails hold at BC by 1.3 ps on a path from `i_kill` to `o_d1_valid` whose setup margin is 10.4 ps, so no buffer fits; `wb_recover` fails setup at WC by 303.6 ps at `o_ckpt_restore`, whose budget point lies before any flop's clock-to-Q because a joined path from it through `wb_freelist` and `wb_commit` had negative slack when the table was made, and by up to 110 ps on paths from an input to an output. `wb_rob`, `wb_rat`, `wb_iq_int`, `wb_iq_mem`, `wb_commit` and `wb_freelist` did not finish their layout on this tree: each takes two to four hours on one core, and three runs were stopped by the machine's memory limit beside other jobs. After clock-tree repair `wb_rat` still failed setup by 247 ps at `o_prev_tag`, and after global routing `wb_iq_mem` met setup and hold. The gate-level checks ran on a synthesis netlist, not a routed one. |
| Hold buffers of the unit layouts | A unit laid out alone assumes that its inputs change 40 ps before its clock edge, so hold repair pads nearly every input bit with a chain of buffers (`syn/repair.tcl` lets it use as many buffers as the unit has cells). `wb_dispatch` grows from about 6,700 cells to 10,455 and to 72% utilization, and `wb_ras` takes about 600 hold buffers. |
| Unit port budgets | A unit laid out alone takes the point of the cycle of each port bit from `syn/budgets.tcl`, which `make budgets` derives from the timing of the reduced build with its units kept as modules, with cell delays derated by 15%. The table was made again on this tree. It gives a unit in the middle of a joined path exactly its own derated delay, with no share of the path's slack, while layout adds port buffers and a path from an input to an output needs 70 ps at BC for hold. Such paths fail in `wb_recover` (`i_err_act` to `o_mcheck_early`, -109.8 ps), `wb_rat` (`i_d1_lane` to `o_src_ready`, hold -36.7 ps after global routing), `wb_rob` and `wb_dispatch`. The table also follows synthesis noise of over 150 ps on joined paths. Units of the other builds are timed with half the period on each side of every port between units. |
| Full build timing and cells | The full build misses the 2.6 ns clock: -266 ps flattened at commit a65c101 (462,944 cells), on a path that was not reported, so `make synth` fails. The flattened full build needs more than 8 GB for its mapping and about two hours, and both runs on this machine during the changes of this tree were stopped by its memory limit, so the failing path is not known and was not mended. |
| Joined block not timed after layout | No layout of the joined units is made, so the block is not timed for hold across unit boundaries, nor for the distribution of `i_rst_n` from the port of `wb_top` to the units. The minimum port delays of a unit laid out alone assume that the clock trees of two units differ by at most 70 ps, which no layout has checked. `make synth` times the joined paths for setup only, before placement with an ideal clock and with a false path from the reset. The joined block is therefore a miss against the requirement of no negative setup or hold slack at both corners. |
| Memory-queue payload in macros | The memory queue's payload sits in 16 register-file macros of 32 rows, of which each bank uses three. That saves about 5,000 cells but adds about 550 um² of cell area. |
| One-thread shadow queue | No shadow row pops while the thread walks, and the room in the cycle after a walk counts no pops, because the head rows are read again. Hardening must stay at least one cycle behind retire, because a row read in the cycle after its push is stale, and the ownership proof `freelist_domain_one` assumes it. |
| Retire room hold | Any result error at the head, any bad entry in a head row that holds a non-retryable micro-op, and a pending rollback flush that meets an issued one count as a hold for the room check, so near a full shadow queue a retire that the exact hold would allow can wait a cycle. Two rollbacks close together can hold H back for up to 12 cycles, because the delay line keeps one trim limit. |
| CI time | A clean-clone `.ci/run` at commit 4a40407 took 3,007 s of wall time and 20,545 s of CPU time while unit layouts and test builds ran beside it, and was not repeated on a quiet machine. One at commit 1e403b1 took 13,740 s (229 minutes) of CPU time, over the 200-minute aim, so a two-core machine needs nearly two hours, close to the 120-minute limit. Against the tree before (11,405 s) the 20 new runs take 251 s; the rest of the growth is in the five top-level images, which compile every test (2,926 s), and in the planted faults (3,821 s, `m24` 518 s and `m29` 415 s). Planted faults whose line changes the model header that every generated file includes rebuild nearly the whole image (`m15`, `m24` and `m41` take 350 to 410 s each), and the 258 runs of the tree before this one took 3,517 s. |
| Exception record | Each thread keeps one oldest-exception record. A younger exception reported in the cycle in which an older micro-op retires with a report is lost, which needs an exception report on a micro-op that is already done. |
| Walk and retire share a read port | While a thread has reorder-buffer rows marked for a walk, its row RAM serves the walk, and the thread retires nothing until the walk ends. |
| Scheduler free counts | The integer queues write through four banks. A group with two or more micro-ops for one queue can be cut while that queue's free entries sit unevenly in its banks. |
| Speculative-map parity | Every speculative-map entry is still checked in every cycle, not only where it is read as the architecture states, because the rebuild of an idle thread depends on it. |
| Bounded ownership proof | `freelist_domain` and `freelist_domain_one` prove one owner per register to depth 5 only, which does not reach a walk step. The same property runs as `a_one_owner` in every top-level test. |
| Divide lost in the cluster | A lost divide holds the shared ALU/MUL/DIV port until its thread's head-hang flush, so the other thread's multiplies and divides wait behind it. |
| Planted faults | `m35` is waived in `dv/mutants/waivers.txt` by argument, because eqy did not finish, and `m47` is waived there too. Rows whose lines are gone are in `dv/mutants/removed.tsv` (among them `m14`, whose line now appears twice, `m43`, left with the D2 ready-table read, and `m22`, changed by the refill-pointer parity), and later draws added rows in their place (`m51`, `m52`, `m53`). `dv/mutants/open.txt` is empty. |
| Refill-queue entries without a register | Every refill-queue entry is checked, also one that holds no free register, so a flip in such an entry ends in a machine check of both threads rather than being ignored. |
| Free-register refill | Each of the four banks refills one register a cycle. If the free registers gather in fewer than four banks, fewer than four can be allocated in a cycle. |
| Unprotected control state | Parity now covers the reorder buffer's entry status and exception records, the free list's queue pointers and counts, and the valid and ready bits of the integer, memory and FP scheduler entries with the FP queue's issued bits (design review rows 106 to 109). A cleared valid or ready bit leaves its micro-op unissued, and the head-hang flush recovers it. Without parity are still: the scheduler age bits (a flip changes the order, or forms a cycle of three entries that the head-hang flush clears), the shadow queue's row flags and one-thread walk state, the retire-room flag and the live-checkpoint mask of the free list, and the reorder buffer's instruction ends, FP flags, trap values, row pool and row lists. A cleared last live bit of a row that a kill keeping rows then drops is not seen. A flip in these can end in silent corruption or a hang, so the block is not yet released. |
| Non-retryable bit of a deferred MMIO load | The LSU's MMIO report sets the non-retryable bit although the load has not executed, so a payload error that rolls both threads back over it ends in a machine check rather than a retry (design review row 97). |
| Third source without FP | Builds without FP still carry the third source field, map read and ready read that only FMA uses. Removing them needs a separate three-source width for the decode and issue ports, which was not done. |
| Issue hold behind a running rollback | `a_hold_bounded` allows the 17 cycles derived in the verification plan (Error tests), and `err_hold_rollback` measured 5, because the hold ends once the rolled-back thread holds no row. A rebuild or hang flush of the head during a hold waits for a head instruction whose non-retryable micro-op has issued to complete and retire, for an MMIO load as long as the LSU takes. The assertion therefore does not count the cycles from a head flush request to its kill, and only the head-hang limit (`HANG`) bounds that wait. |
| Failing tests | `dv/tests/known_failures.txt` lists no run at present. |
| Thread select of a thread over its scheduler cap | A thread over its scheduler cap that presents only micro-ops that take no entry (NOPs) is not eligible at thread select, so the starvation guard does not count it and the other thread can win every pick (design review row 119). |
| Machine check before any retire | With nothing retired, the machine-check trap has no last retired micro-op to name, and its PC is not specified (design review row 120). |
| First MMIO issue under a hidden head row | A first MMIO issue at the head with the window empty that leaves while a walk or an ordering-violation lookup holds the head row's read port counts as issued, because the lane's mark cannot be read in that cycle. A rollback of both threads, or an ordering violation inside the instruction, then ends the thread in a machine check although the access was not performed, and a rebuild, hang flush or interrupt waits for the instruction's retire instead of the four-cycle stop. |
| Ordering violation during a walk | The check of an ordering violation against a non-retryable micro-op that has left reads the head row's non-retryable bits live. While a reorder-buffer walk of the thread holds the row read, the decode part of those bits comes from the walked row, so a violation inside the head instruction can end in a machine check that a refetch would have served. It cannot lose one, because the MMIO mark is a flop of the head row. |
| Interrupt behind a non-retryable micro-op | An interrupt waits for a non-retryable micro-op that has issued to complete and retire with its instruction, for an MMIO load as long as the LSU takes. |
| A group of no-issue lanes only | It still takes a reorder-buffer row, and a no-issue branch still takes a checkpoint. |
