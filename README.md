# Wabash-SMT

Wabash-SMT is the rename, schedule, retire and replay back end of a
two-thread RV64GC out-of-order core for a RAS-grade server. It renames four
micro-ops a cycle from one of two decode queues onto shared integer and FP
register files, tracks them in a shared 192-entry reorder buffer, issues up
to eight a cycle from 112 scheduler entries, and retires four a cycle. Retire
and hardening are separate commit points, so an error reported up to twelve
cycles after retire can still roll a thread back. The RTL is synthesizable
SystemVerilog for one 2.6 ns clock on ASAP7.

```
              decode queue T0        decode queue T1
                     \                   /
                  +-------------------------+
                  |  wb_dispatch  D0 D1 D2  |<---- caps ---- wb_ras <-- APB4
                  +-------------------------+
                    |        |         |    \
               wb_rat   wb_freelist  wb_rob  \------------------+
           maps, ckpts  free lists,  192 rows |                 |
           ready table  committed,   x 4      v                 v
                        shadow queue     wb_iq_int (2 x 24)  wb_iq_mem, wb_iq_fp
                                            |  4 ports          |  4 ports
                                            v                   v
                                     issue packets to the execution cluster
                                            |
              completion, branch, LSU reports, errors
                                            v
              wb_recover (kill, checkpoint copy, walks) <-> wb_commit
                                                (retire, hardening point,
                                                 store release, traps)
```

## Features

| Feature | State |
| --- | --- |
| Four-wide rename, intra-group bypass, two threads | built |
| Checkpoints (12 per thread) and reorder-buffer walk repair | built |
| Integer scheduler, back-to-back wakeup, multiply and divide | built |
| Retire, hardening point, store release, exceptions, interrupts | built |
| APB4 registers, caps, syndrome log | built |
| FP scheduler, two pipes, 4-cycle FMA, divide on FP1 | built, unit testbench only |
| Memory scheduler | not built |
| Load-hit speculation, replay | not built |
| Post-retire rollback, retry, check-stop, machine check | built, without single-step retry; the walk needs the free list's walk buffer |

## Builds

| File list | Threads | FP | Load-hit speculation | ROB rows | Integer registers | Checkpoints | Integer queues | Memory queue |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `rtl/wb_full.f` | 2 | yes | yes | 48 | 256 | 12 | 2 x 24 | 32 |
| `rtl/wb_one_thread.f` | 1 | yes | yes | 48 | 256 | 12 | 2 x 24 | 32 |
| `rtl/wb_no_fp.f` | 2 | no | yes | 48 | 256 | 12 | 2 x 24 | 32 |
| `rtl/wb_no_load_spec.f` | 2 | yes | no | 48 | 256 | 12 | 2 x 24 | 32 |
| `rtl/wb_reduced.f` | 1 | no | yes | 16 | 96 | 4 | 2 x 12 | 16 |

The full engine exceeds 40,000 cells, so `make pnr` takes the reduced build
through layout whole.

## Use

The test command is `make lint && make -j 5 elab && make mutants && make test`, which `.ci/run` calls after it installs its packages.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build |
| `make elab` | Yosys reads every build and fails on a latch, a loop, an undriven or a multiply driven net |
| `make test` | unit testbenches of `wb_rat`, `wb_freelist` and `wb_ras`, the RV64IM programs of `dv/tests/cases` with their spike logs (`scripts/rv_progs.sh`), and the top-level tests of `dv/tb/tests.txt` |
| `make mutants` | planted faults of the units whose tests pass, from `dv/mutants/table.tsv` |
| `make model` | rumur models of the retire, hardening and rollback protocol (outside CI) |
| `make synth` | Yosys synthesis of the full and reduced builds on ASAP7 and OpenSTA at the slow corner (outside CI) |
| `make pnr` | the OpenROAD flow on the reduced build, which stops after synthesis while the build is over 40,000 cells (outside CI) |

Verilator 5.052, slang, Yosys with `read_slang` and rumur are needed. The
RV64IM tests also need `gcc-riscv64-unknown-elf`, `device-tree-compiler`,
Python 3 and spike, which `.ci/run` installs.

The retire trace of the RV64IM programs is checked against Spike with
`--log-commits`, as the requirements ask. No package registry here serves
Spike as a Debian package, but the PyPI package `spike` (0.0.5.dev20, Python
bindings that carry the Spike executable) gives the per-instruction commit
log of an RV64IM ELF, so `.ci/run` installs it into `build/spike_venv`.
QEMU user mode, the planned substitute, was therefore not needed.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| T1, two threads, full build | 3.6 retired per cycle | 4.000 | `make test` (`t1_two`) |
| T1, one thread, full build | 3.4 retired per cycle | 4.000 | `make test` (`t1_one`) |
| T1, one-thread build | 3.4 retired per cycle | 4.000 | `make test` (`t1_one`, one-thread build) |
| T2, mispredict with a checkpoint | 2 cycles | 2 cycles for all 70 mispredicts, including after a wrong path at the cap and one that used up the free registers | `make test` (`t2_latency`) |
| Interrupt latency in a dense ALU loop | bounded | at most 14 cycles | `make test` (`irq_loop`) |
| T3 | 20 cycles | 15 cycles, the other thread retiring 148 micro-ops meanwhile, measured with the free list's walk buffer of the rollback branch; 4 cycles without it, where no walk runs | `make test` (`rb_single`) |
| T4 | see the requirements | not measured, the bit-flip campaign is not built | none |

Synthesis figures are in `doc/physical.rst`.

## Known issues

| Item | Reason |
| --- | --- |
| Memory scheduler and replay (`wb_iq_mem`, `wb_replay`) | Not built. Issue ports 4 and 5 drive idle values, the LSU reports and the ordering-violation report are not used, and a micro-op bound for the memory scheduler is never taken. |
| FP micro-ops at the top level | `wb_iq_fp` issues on ports 6 and 7 and has its unit testbench, but no top-level test issues an FP micro-op yet. The cluster model accepts only FP classes on those ports and sends no `i_vwake_valid[1]` report for an FP divide, so FP1 would stay held after the first one. |
| Integer consumer of an FP-scheduler result | The integer queues do not compare the `W_FP0` and `W_FP1` wakeup slots, so an integer micro-op reading the integer result of an FP compare or move can wait forever (design-review row 27). |
| Load-hit speculation | Not built. The poison vectors exist in the ready table and the integer queues but are never set. |
| Post-retire rollback with this free list | The free list here has no walk buffer, so a rollback restores no committed-map entry and its done pulse follows the start (a marked block in `wb_top`). `rb_single`, `rb_older` and `rb_mcheck_walk` fail for that reason and are listed in `dv/tests/known_failures.txt`. |
| Check-stop during a walk | With the free list's walk buffer, `rb_mcheck_walk` trips the free list's ownership assertion (design review row 30). |
| Retry without single-step, ordering violations | A retried micro-op is refetched but not issued alone, `i_lsu_ordv` is not handled, and a checkpoint parity error rebuilds from the committed map instead of falling back to the walk. |
| T4 | Not measured, because the bit-flip campaign is not built. |
| Design-review rows 2, 5 (poison part), 8 to 11, 13 (error part) and 14 to 23 | Their rules are in the specification, but the units or tests that cover them are not built yet. |
| Reduced build over 40,000 cells | 223,696 cells against the limit of 40,000 (`make synth`). The ready table's poison vectors, the 4-lane write and payload muxes of the integer queues, the reorder buffer's flop PC array and the shadow queues are too large. Layout (`make pnr`) therefore stops after synthesis. |
| Setup timing | Worst slack at the slow corner before placement is -556 ps in the reduced build and -1,057 ps in the full build (`make synth`). The failing chains are the retire room loop through the shadow-queue pop and the execute-at-head select, see `doc/physical.rst`. |
| Planted faults that survive | `m05`, `m15`, `m26` and `m34` of `dv/mutants/table.tsv` survive, with the reasons in `dv/mutants/open.txt`. `m09` is waived in `dv/mutants/waivers.txt`. |
| CI time | `.ci/run` takes about half an hour, over the ten minutes aimed at, because every top-level build and every planted fault is a separate Verilator build. |
| Coverage, formal proofs, gate-level check | Not yet part of the flow. |
| RV64IM programs against spike | The `rv_*` tests run five programs on the full and one-thread builds, and 7 of the 10 runs fail because of the engine. No ordering-violation report leads to a kill, so a load that ran ahead of an older store retires stale data (design-review row 33), and in other runs the commit assertions `a_retire_after_point` and `a_harden_behind_retire` fire, as in `mem_rand`. They are listed in `dv/tests/known_failures.txt`. |
| Free-register refill | Each of the four banks refills one register a cycle. If the free registers gather in fewer than four banks, fewer than four can be allocated in a cycle. |
| Unprotected control state | Free-list masks and pointers, scheduler ready, valid and age bits, and reorder-buffer status bits carry no parity. |
| Walk lane with a parity error | The lane is dropped and reported, so its register leaks until error recovery is built. |
| Starvation guard | It counts only cycles in which the thread could go, so a thread held back by full shared queues can wait longer than the limit. |
| Interrupt behind a non-retryable micro-op | The interrupt waits for that micro-op to issue and retire, about two window drains. |
| A group of no-issue lanes only | It still takes a reorder-buffer row, and a no-issue branch still takes a checkpoint. |
