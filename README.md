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
| Memory and FP schedulers | not built |
| Load-hit speculation, replay | not built |
| Post-retire rollback, retry, check-stop, machine check | not built |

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

The test command is `make lint elab test mutants`, which `.ci/run` calls.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build |
| `make elab` | Yosys reads every build and fails on a latch, a loop, an undriven or a multiply driven net |
| `make test` | unit testbenches of `wb_rat` and `wb_freelist`, and the top-level tests of `dv/tb/tests.txt` |
| `make mutants` | planted faults of the units whose tests pass, from `dv/mutants/table.tsv` |
| `make model` | rumur models of the retire, hardening and rollback protocol (outside CI) |

Verilator 5.052, slang, Yosys with `read_slang` and rumur are needed.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| T1, two threads | 3.6 retired per cycle | | `make test` (`t1_two`) |
| T1, one thread | 3.4 retired per cycle | | `make test` (`t1_one`) |
| T2 | 2 cycles | | `make test` (`t2_ckpt`) |

## Known issues

| Item | Reason |
| --- | --- |
