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
| `rtl/wb_reduced.f` | 1 | no | yes | 16 | 96 | 4 | 2 x 12 | 16 |

The full engine exceeds 40,000 cells, so `make pnr` takes the reduced build
(one thread, 64-entry reorder buffer, 96 integer registers, no FP) through
layout whole. The requirements leave the reduced build's scheduler depths
and checkpoint count free. They are halved and cut to four, which the
reduced build's tests need. The shadow queue stays 48 entries.

## Use

The test command is `make -j 5 lint; make -j 5 elab; make test-mutants;
make -j 6 formal`. `.ci/run` installs its packages, runs lint and
elaboration beside the job queue of `make test-mutants`, then the proofs,
prints the time of each and fails if any of them failed. `make coverage`
runs outside CI (see the known issues).

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build |
| `make elab` | Yosys reads every build and fails on a latch, a loop, an undriven or a multiply driven net |
| `make test` | unit testbenches of `wb_rat`, `wb_freelist`, `wb_ras`, `wb_iq_int`, `wb_iq_mem` and `wb_iq_fp`, the RV64IM programs of `dv/tests/cases` with their Spike logs (`scripts/rv_progs.sh`), and the top-level tests of `dv/tb/tests.txt`; the runs of `dv/tests/known_failures.txt` may fail |
| `make mutants` | planted faults of the units whose tests pass, from `dv/mutants/table.tsv` |
| `make test-mutants` | `make test` and `make mutants` from one job queue, each planted fault after the test image it modifies |
| `make formal` | SymbiYosys proofs of `dv/formal`: free-list ownership and refill, checkpoint masks, committed-map walk order, age-matrix order and reorder-buffer list order |
| `make coverage` | the test list again with coverage images, whose top-level images also carry the cover statements of `dv/tb/tb_cover.sv`, then line and branch coverage of the RTL per module and in total against 90%, with the exclusions of `dv/tests/coverage_exclusions.txt`, and the count of every cover point; fails when a cover point has no count or the report cannot be made (outside CI) |
| `make t4` | the bit-flip campaign on the full build, 200 flips per seed (outside CI) |
| `make model` | rumur models of the retire, hardening and rollback protocol (outside CI) |
| `make synth` | Yosys synthesis of the full and reduced builds on ASAP7 and OpenSTA at the slow corner (outside CI) |
| `make gate` | start from X in Icarus and the `smoke` test in Verilator on the reduced build's synthesis netlist, after `make synth` (outside CI) |
| `make pnr` | the OpenROAD flow on the reduced build, which stops after synthesis while the build is over 40,000 cells (outside CI) |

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
| T1, two threads, full build | 3.6 retired per cycle | 4.000 (on the last trees of the rollback and the RV64IM work, before the final merge) | `make test` (`t1_two`) |
| T1, one thread, full build | 3.4 retired per cycle | 4.000 (on the last trees of the rollback and the RV64IM work, before the final merge) | `make test` (`t1_one`) |
| T1, one-thread build | 3.4 retired per cycle | 4.000 (on the last trees of the rollback and the RV64IM work, before the final merge) | `make test` (`t1_one`, one-thread build) |
| T2, mispredict with a checkpoint | 2 cycles | 2 cycles for all 69 mispredicts (on the last trees of the rollback and the RV64IM work, before the final merge) | `make test` (`t2_latency`) |
| T3, error report to refetch, 48-entry shadow queue, other thread retiring | 20 cycles | 16 cycles (on the last trees of the rollback and the RV64IM work, before the final merge) | `make test` (`err_t3`) |
| T4, single-bit flips under traffic ending correct or in a logged machine check | 99% of 2,000 | 1,988 of 2,000 (99.4%), seeds 1 to 10 of 200 flips each, with the misses listed below; measured on the tree before the last merges of the session and not repeated | `make t4` |
| Reduced build cells | under 40,000 | 267,855 (272,059 on the tree before the retire-path rework) | `make synth` |
| Worst setup slack at 2.6 ns, slow corner, before placement | 0 or more | -87 ps (reduced), on four free-count bits of the memory queue; every retire-path endpoint meets timing. The full build was not synthesized | `make synth` |
| RTL line and branch coverage over the test list | 90% each | not measured over the test list on this tree. On the tree before the last merges, `smoke` alone gave 94.0% of lines and 80.5% of branches, and `smoke` with the ten T4 seeds 97.8% and 88.9% (full build only) | `make coverage` |
| T4, single-bit flips under traffic ending correct or in a logged machine check | 99% of 2,000 | 1,995 of 2,000 (99.75%), seeds 1 to 10 of 200 flips each, on the final tree of this branch, run two and three seeds at a time on an image built as `make t4` builds it. Every miss is a speculative-map hang (below). The 140 reorder-buffer entry flips and 142 check-bit flips were all corrected | `make t4` |
| Reduced build cells | under 40,000 | 272,398, on the RTL before the integer and FP queue rework merged | `make synth` |
| Worst setup slack at 2.6 ns, slow corner, before placement | 0 or more | -891 ps (reduced), on the same RTL; the full build's synthesis did not finish | `make synth` |
| RTL line and branch coverage over the test list | 90% each | 99.9% of lines (980 of 981) and 97.4% of branches (670 of 688) over the 80 full-build and 22 reduced-build runs of the test list, in images with coverage counters. The one-thread, no-FP and no-load-speculation runs and the unit testbenches were not part of this run | `make coverage` |
| Test-plan cover points | every point reached | 16 of 18 in the same runs. `c_ckpt_ends_walk` and `c_irq_stops_retire` had no count. The interrupt statement then required the trap within two cycles of a retire, which the twelve-cycle window drain rules out, and it has been corrected but not run again | `make coverage` |
| Formal proofs | every proof passes | all six pass, each unbounded (k-induction with bitwuzla), in 4 to 91 s each on a lightly loaded machine; under the load of the test queue two of them took past five minutes, so CI runs them after it | `make formal` |
| CI time from a clean clone | 30 minutes once every unit runs at the top level | not measured on this tree. The last complete clean-clone run, on the tree before, took 4,011 s. Since then builds, tests and planted faults share one job queue and unchanged objects come from the compiler cache, but two clean-clone runs of this tree on the shared machine did not finish, and the time of neither is a figure | `.ci/run` |

Synthesis figures per unit are in `doc/physical.rst`.

## Known issues

| Item | Reason |
| --- | --- |
| Failing tests | The 15 runs of `dv/tests/known_failures.txt` may fail, each with its reason there: `t2_mix` seeds 1 to 3, the `reset_storm` and `reset_one_edge` runs, whose engine faults (the cancel in reset and two assertions across a one-edge reset) are fixed but were not run before landing, two `reset_rob_walk` runs whose testbench change was not run, and `mem_rand` on the no-FP build. The final tree was not run in full before landing. Two clean-clone runs on the shared machine did not finish, and the first of them stopped on a compile fault of the testbench images without the precompiled header, which is fixed. The other runs of the list passed on the trees of their own fixes, with images built without coverage, whose random start state differs. |
| Strict T2 check in random mixes | `t2_mix` failed on one miss per seed that the T2 cause monitor could not explain, where the second integer queue had no free entry and the monitor judged room for lane 0 alone. The monitor now judges the room of the whole first instruction, including the entries that a bank fill order can leave unusable, but this was not run before landing. |
| T4 misses | Twelve of 2,000 flips missed (`make t4`, seed and flip in parentheses). Nine end in a machine check whose PC is older than the oldest micro-op of the window: refill queue entry 0 bit 7 (1, 36), entry 4 bit 0 (4, 12), entry 5 bit 4 (4, 87) and entry 6 bit 1 (6, 27), refill queue parity of entry 5 (1, 21 and 7, 17) and entry 0 (1, 93), committed map FP entry 15 bit 0 (6, 102) and free vector parity bit 0 (7, 121). Two speculative-map flips are logged as `ES_SPEC_MAP`, but the thread then retires nothing for 3,000 cycles: entry 126 bit 4 (7, 195) and entry 80 bit 6 (10, 23). A reorder-buffer entry flip (entry 131 bit 31, seed 3, flip 57) gives thread 1 an unexpected exception with cause 0 and no logged error, so that bit is outside the entry parity. |
| T4 misses | Five of 2,000 flips missed in the ten runs of `make t4` on this branch (seed and flip in parentheses). Each is a speculative-map flip logged as `ES_SPEC_MAP`, after which the thread retires nothing for 3,000 cycles, a fault fixed on another branch: map entry 11 bit 8 (5, 111), entry 9 bit 5 (9, 124) and entry 70 bit 0 (10, 41), and the parity of entries 51 (2, 191) and 33 (8, 15). The tree before this branch showed the same hang at entry 126 bit 4 (7, 195) and entry 80 bit 6 (10, 23). The machine-check PC misses and the reorder-buffer exception flip of that tree are fixed (design review rows 64 and 65). |
| Unchecked reorder-buffer payload bits | The payload copies of `valid`, `done` and `cls` carry no check. Nothing reads them (the status flops hold valid and done, and retire does not use the class), so a flip changes no state, and synthesis removes them. |
| Refill-queue entries without a register | Every refill-queue entry is checked, also one that holds no free register, so a flip in such an entry ends in a machine check of both threads rather than being ignored. |
| Checkpoint fallback | A bad checkpoint is rebuilt from the committed map instead of falling back to the reorder-buffer walk. The checkpoint is found bad only when it is read, after the kill has returned the killed rows, so the walk would have nothing to read. Checking the checkpoints continuously, or keeping the rows one more cycle, is needed. |
| Reduced build over 40,000 cells | 272,398 cells by `make synth`, in the third synthesis attempt. The ready table (31,607), the free list (36,906), the memory queue (38,382), the reorder buffer (42,033), the rollback window of `wb_commit` (28,643) and each integer queue (about 25,500) are each near or over the limit alone. Layout (`make pnr`) therefore stops after synthesis, and no routing, DRC, two-corner, gate-level or start-from-X figure exists. |
| Setup timing | Worst slack -891 ps in the reduced build, on the retire-room chain from the kill bundle through the reorder-buffer head, retire select and shadow-queue room into the shadow rows. The pick of the oldest late report in `wb_recover_err`, the worst path before, is a tree now (+59 ps). The full build's synthesis did not finish. |
| Checkpoint fallback | A bad checkpoint is rebuilt from the committed map instead of falling back to the reorder-buffer walk. The checkpoint is found bad only when it is read, after the kill has returned the killed rows, so the walk would have nothing to read. Checking the checkpoints continuously, or keeping the rows one more cycle, is needed. |
| Reduced build over 40,000 cells | 267,855 cells by `make synth`. The ready table (31,607), the free list (38,377), the memory queue (38,331), the reorder buffer (41,738), the rollback window of `wb_commit` (20,765, down from 28,763 with row clock gates) and each integer queue (about 26,100) are each near or over the limit alone. Layout (`make pnr`) therefore stops after synthesis, and no routing, DRC, two-corner, gate-level or start-from-X figure exists. |
| Setup timing | Worst slack -87 ps in the reduced build, on the four low bits of the memory queue's free count (`u_iq_mem/o_free_cnt`). The path takes the head sequence number from `wb_commit` at 920 ps and spends the rest of the cycle in the memory queue's head compare, request, age select and free count. The retire path, -755 ps before, now meets timing at every endpoint (nearest +159 ps, `doc/physical.rst`). The full build was not synthesized, and its two-thread retire select still packs the shadow push after the thread choice. |
| Scheduler area | Decoded wakeup vectors shared by all entries were measured for the integer, memory and FP queues and came out larger than the per-entry tag compares (a 256- or 512-to-1 multiplexer per source), so the compares were kept and only the terms of each wakeup slot are formed once (`doc/physical.rst`). `wb_iq_fp` is 87,957 generic cells alone. The three queues share the age matrix and, in the integer queues, new bank-write, wakeup, count and parity-report modules, which the memory and FP queues do not use yet. |
| Scheduler free counts | The queues write through four banks. A group with two or more micro-ops for one queue can be cut while that queue's free entries sit unevenly in its banks. The memory and FP queues can also hold back a single micro-op this way, because only the integer queues report their free entries to dispatch. |
| Planted faults | `m09` and `m35` are waived in `dv/mutants/waivers.txt`, `m35` by argument, because eqy did not finish. No survivor is open. `m06`, `m02` and `m34` left the table because their lines are gone, and `m42`, `m43` and `m44` were drawn in their place. `m43` and `m44` have not been run. |
| Scheduler area | Decoded wakeup vectors shared by all entries were measured for the integer, memory and FP queues and came out larger than the per-entry tag compares (a 256- or 512-to-1 multiplexer per source), so the compares were kept and only the terms of each wakeup slot are formed once (`doc/physical.rst`). `wb_iq_fp` is 90,897 generic cells alone (`syn/unit.sh wb_iq_fp full`). The three queues share the age matrix and the bank-write, wakeup, count and parity-report modules. |
| Scheduler free counts | The queues write through four banks. A group with two or more micro-ops for one queue can be cut while that queue's free entries sit unevenly in its banks. A single micro-op needs only a free entry in every queue. The counts of the FP queue see a freed entry one cycle later than those of the other queues, to keep the select path out of them. |
| Planted faults | `m09` and `m35` are waived in `dv/mutants/waivers.txt`, `m35` by argument, because eqy did not finish. No survivor is open. `m06` left the table because its line is gone, and `m42` was drawn in its place. |
| Coverage | Images built with Verilator's coverage counters make the design assertion `a_group_nonretry_alone` of `wb_dispatch` fire in reduced and no-FP runs that pass without them (`reset_apb`, reduced build, seed 3: from cycle 6 with coverage, 0 failed without), which points at the simulator rather than the design but is not settled. CI therefore builds its images without coverage and does not run `make coverage`. No run of `make coverage` over the whole test list has finished, so the 90% figures are not shown, and `smoke` with the T4 campaign reaches 88.9% of branches, with `wb_ras` (62.5%), `wb_iq_fp_write` (64.3%) and `wb_replay_retry` (75.0%) lowest. The cover points of the verification plan have no cover statements and are checked by their directed tests only. Continuous assignments are outside Verilator's figures. |
| Planted faults | `m09` and `m35` are waived in `dv/mutants/waivers.txt`, `m35` by argument, because eqy did not finish. No survivor is open. `m06` left the table because its line is gone, and `m42` was drawn in its place. |
| Coverage | Images built with Verilator's coverage counters fail runs that pass without them, every time with the assertion `a_group_nonretry_alone` of `wb_dispatch` and with no other check: 11 of the 22 reduced-build runs (for example `reset_apb` seed 3 from cycle 6) and 14 of the 80 full-build runs. The check reads `taken[1]` in its lane 0 step before the lane 1 step assigns it. Plain images rewrite the block as dataflow and read the new value, and the coverage counters keep it procedural, so it judges a lone non-retryable micro-op in lane 0 with the previous group's lane 1. Every one of the 674 failures of `rand_mix` seed 6 and the 133 of `reset_apb` seed 3 (reduced build) is such a take, and the ports never break the rule. The fix is one RTL line (Design review, findings during design and integration), so until it lands CI builds its images without coverage and does not run `make coverage`. `err_map_walk` seed 1 on the full build also failed in its coverage image (cycle 1135, `SYND` 0x000181db where the rollback's result error with overflow was expected) and was not run on a plain image here. The checkpoint copy that ends a running walk was not reached, and the cover statements of thread 1 were merged with those of thread 0 in the run, which the written-out statements now avoid. Continuous assignments are outside Verilator's figures. |
| Formal scope | The shadow queue and walk buffer have no proof, because their rows are clocked through the clock-gate wrapper. Their walk bound and whole-domain ownership are checked in simulation only. |
| Gate-level check | `make gate` checks the reduced build's synthesis netlist, because layout stops at the cell limit and no routed netlist exists. Started from X in Icarus, one reset edge leaves every control output known and at its reset value (pass, 272,059 cells). The `smoke` test on the netlist in Verilator fails (listed in `dv/tests/known_failures.txt`): from the first issue the integer-port packets carry sequence number 0 and class 0, and almost nothing is renamed. The cause, a simulator race at the clock-gate cells or a netlist mismatch, was not found. The image takes about an hour to build. Before the reset edge `o_rt_rollback` is unknown, which the interface specification does not allow (design review). |
| Free-register refill | Each of the four banks refills one register a cycle. If the free registers gather in fewer than four banks, fewer than four can be allocated in a cycle. |
| Unprotected control state | Free-list masks and pointers, scheduler ready, valid and age bits, and reorder-buffer status bits carry no parity. |
| Interrupt behind a non-retryable micro-op | The interrupt waits for that micro-op to issue and retire, about two window drains. |
| A group of no-issue lanes only | It still takes a reorder-buffer row, and a no-issue branch still takes a checkpoint. |
