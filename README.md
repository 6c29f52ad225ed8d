# alabama-prf

alabama-prf is the register renaming and physical register file subsystem of an
eight-wide, two-thread RISC-V core. It renames decoded groups onto 288 integer
and 256 FP 64-bit physical registers held in eight banks per file, and serves
operands to the issue side from banked arrays, a register cache, a bypass and a
delayed-write queue. A bank power manager gates empty banks and holds the banks
of a thread stalled on a long miss in retention. The RTL is Verilog-2005, with
SystemVerilog only in the bound checkers under `rtl/sva/`.

Version 1.5, not a release. The register map has no version field, and the
ID register reads the constant 0x414C5001 (`doc/registers.rst`). The last
`make pnr` call that passed in full ran on commit e176f3c (version 1.4).
Since then the power manager's wake rank, the allocator's registered
shortfall and the timing of the reset in layout have changed, and no
`make pnr` call has run on this RTL, so the layout figures below are those
of e176f3c. The targets it does not meet are listed under known issues.

```
 rename bus --> RENAME (RN1, RN2) ----------------------------> renamed groups
                  |  ^       |  ^
                  |  |       v  |
               SHARE |     CKPT (checkpoints, commit maps, walk) <-- redirect, resolve
                  |  |
                  v  |
               ALLOC int / ALLOC fp (counts, picker) <------------- release bus
                  | frees         | group capacity, shortfall
                  |               v          ^ offered, waking banks
                  |             PWRMGR --------------> switch, isolation, retention
                  |               |  ^  <------------- switch acknowledge
                  v               |  |  bank clock enables, read and write gates
 operand requests --> RDARB int/fp <-- RCACHE int/fp (cache, FP fill entries)
                        |   ^              ^
                        v   |              |
                     REGFILE int/fp <-- WBUF int/fp <------------- writeback bus
                        |
                        v
                  operand data, replay        lm_stall --> PWRMGR    CSR <--> APB4
```

## Features

- Per-thread speculative map tables for 31 integer and 32 FP registers, with
  in-group dependencies and same-destination resolution over two stages (RN1,
  RN2), and a per-thread holding register so that one thread waiting for
  checkpoints never blocks the other.
- 16 branch checkpoints shared by both threads with a one-cycle restore, and a
  commit-map walk of 8 entries per cycle for exceptions and single-thread
  flushes while the other thread renames.
- Reference-counted allocation with 3-bit counts, move elimination within a
  class, zero idioms mapped to a hardwired zero register, and a real copy when
  a count would saturate. RN1 checks each move against the allocators'
  stored counts, corrected by tag compares for rename's own groups that the
  counts do not hold yet, and a chain of moves across back-to-back groups
  adds each group's increments to a fresh sum.
- Up to 8 allocations per cycle and class, packed into the most occupied
  powered banks, at most two per bank per group, with a two-register reserve
  per bank ordered within each step of the bank order. Rename's events leave
  its output register, a candidate is held from the second rename stage until
  its group's events reach the allocator, and the free is registered.
- Banked 2R2W register arrays behind a RAM wrapper, one module for both files,
  with a write register on the file's own clock ahead of the arrays.
- A read-port arbiter for 12 integer and 6 FP operand requests with replay one
  cycle after issue, bus and execution bypass hints, and a bounded retry for
  three-source FP micro-ops through two fill entries per FP read slot. A
  first attempt that finds its slot's entries held takes them over and sets
  the FILL_SLOT error.
- A use-based register cache of 32 integer and 16 FP entries, with stale tags
  invalidated from the registered free before the tag can be renamed again.
- A writeback buffer for 6 integer and 3 FP results per cycle with an 8-entry
  delayed-write queue per file that answers reads, and a writeback ready that
  never lets a result drop.
- Bank power gating with a four-phase switch handshake behind two-flop
  synchronizers, a four-cycle wake, gating and wakes ahead of demand on the
  headroom and the spare capacity after one more full offer against
  programmable gating and wake floors, in a normal pair and a long-miss pair
  per file. A group the offer cannot cover sends its shortfall, and one
  decision brings back as many banks as cover it, a bank still in its gating
  handshake first. Retention of a stalled thread's banks keeps the spare
  capacity at the gating floor, and every bank has its own clock enable.
- An APB4 slave with policy enables, gating thresholds and the four capacity
  floor registers, bank state, 10 sticky error bits and 19 event counters
  (`include/alp_regs.h`).

## Builds

| Build | Threads | Width | Integer registers | FP registers | Operand reads int / FP | Writeback int / FP | Checkpoints | Cache entries int / FP |
|---|---|---|---|---|---|---|---|---|
| large | 2 | 8 | 8 banks x 36 | 8 banks x 32 | 12 / 6 | 6 / 3 | 16 | 32 / 16 |
| small | 1 | 4 | 4 banks x 40 | 4 banks x 32 | 6 / 3 | 3 / 2 | 8 | 16 / 8 |

Each build has its include file (`rtl/large/alp_cfg.vh`, `rtl/small/alp_cfg.vh`)
and file list (`rtl/alp_large.f`, `rtl/alp_small.f`). The bound checkers are
listed in `rtl/alp_sva.f`. Both builds target ASAP7 at 400 MHz. The small build
is placed and routed whole and the large build unit by unit, from one
configuration and one set of constraints (`syn/`).

## Documents

- `doc/interface.rst`: ports, timing, collisions and errors of the top level
- `doc/registers.rst` and `include/alp_regs.h`: the APB4 register map
- `doc/microarchitecture.rst` and `doc/units/`: design notes per unit
- `doc/design_review.rst`: faults found in the plan, their fixes and tests
- `doc/test_plan.rst`: tests and cover points
- `doc/formal.rst`: the formal proofs, their sizes and assumptions
- `doc/coverage.rst`: how line and branch coverage is measured
- `doc/physical.rst`: synthesis, layout, the border rule between units and
  the layout results
- `dv/mutants/README.rst`: the mutant table and how each row is settled
- `tools/README.rst`: which tool runs each step, and their versions

## Running

The test command, which continuous integration (`.ci/run`) also runs:

```
make lint elab test coverage formal mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build |
| `make elab` | synthesis reads the whole design of each build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | the unit testbenches and the top-level tests of both builds on Verilator, and three small-build tests on the team simulator |
| `make coverage` | line and branch coverage of `rtl/core` per build and merged, and the cover points of the test plan (`doc/coverage.rst`) |
| `make formal` | the formal proofs (`doc/formal.rst`) |
| `make mutants` | the mutants of `dv/mutants/table.tsv`, each against its test |

`.ci/run` first installs what the tests need: the RISC-V cross compiler,
the device-tree compiler and ccache from Debian's packages, and the instruction-set
simulator Spike from the Python package `spike` (its binary is under
`riscv/data/bin`). It fails when a package or tool is missing, and closes with
`N passed, N failed` over all six targets. The team's tools are named only
under `tools/`.

Every target keeps the number of busy threads within `nproc`, or within
`JOBS` when that is smaller (`JOBS=2 make test`). Each job of a target states
the threads it uses, and the longest jobs start first: the top-level builds,
then the unit testbenches by the size of their models. A rerun in the same
`OUT` folder orders its jobs by their wall times in the previous run.

`make test` builds every model once, with coverage and with assertions on.
The top-level tests and the unit scripts (through `dv/coverage/unit.sh`)
write their line and branch counts, and each run leaves a digest of its
sources and build options in its folder. `make coverage` takes the counts of
the `make test` run in the same `OUT` folder wherever the digest matches the
present tree, and builds and runs only the rest itself, so `make coverage`
alone in an empty `OUT` runs everything. Counts are taken only from passing
top-level tests and from unit scripts whose every case passed.

Where `ccache` is installed, the model builds of one `OUT` folder share a
compiler cache in `OUT/ccache` (`NO_CCACHE=1` turns it off). The Verilator
runtime is then compiled once per set of options, and a mutant's build takes
the files that its fault leaves unchanged from the cache (a second copy of
the tree at another path built the power manager unit with 18 of its 19
compiles from the cache). Unit models compile the code that runs once
without optimization, and the register cache unit unrolls loops up to eight
passes only.

A test that fails is listed in `dv/known_failures.txt` with its reason, and
then prints `KNOWN-FAIL` and does not fail the run.

Wall times of one `.ci/run` of commit 473bbcc on a clean clone, on an
8-core machine (`build/ci/times.txt`). The run took about 25 minutes.

| Target | Result | Wall time |
|---|---|---|
| `make lint` | 4 passed | 153 s |
| `make elab` | 2 passed | 5 s |
| `make test` | 805 passed, 3 known failures | 641 s |
| `make coverage` | 143 passed | 15 s |
| `make formal` | 14 passed | 174 s |
| `make mutants` | 37 passed | 468 s |
| Whole run, with the package installs | 1005 passed, 0 failed | |

## Measured results

Figures are as measured against the targets of the requirements, each with
the make target that measured it. The top-level figures come from the
top-level tests of `make test` (`dv/run_top.sh`) in the CI run of commit
2a0622b, whose RTL is that of e176f3c.

| Figure | Large | Small | Target | Measured by |
|---|---|---|---|---|
| Rename micro-ops per counted cycle, gating and retention off | 8.00 | 4.00 | 8 / 4 | `make test` (`measure_rename`) |
| The same with the reset power policy | 8.00 | 4.00 | 8 / 4 | `make test` (`measure_rename_gating`) |
| Operand reads served by bypass, cache or queue, one thread | 85.8% | 79.1% | at least 60% | `make test` (`measure_read_1t`) |
| The same, two threads | 78.9% | | at least 60% | `make test` (`measure_read_2t`) |
| Bank-conflict replays per issued micro-op, one thread | 0.11% | 0.13% | under 2% | `make test` (`measure_read_1t`) |
| The same, two threads | 0.17% | | under 2% | `make test` (`measure_read_2t`) |
| Gated or retained integer bank-cycles, one thread in a long-miss stall, reset floors | 49.8% (occupancy 30%, at most 36%) | 48.9% (occupancy 37%) | at least 40% with occupancy under half | `make test` (`measure_long_miss`) |
| Rename of the running thread over that stall | 1.56 micro-ops per cycle, 6.84 per counted cycle | one thread | reported | `make test` (`measure_long_miss`) |
| Longest rename stall on a waking bank, over the top-level tests with acknowledges within the interface's delay | 2 cycles (79 tests, e.g. `dr30_gating_takeback_large`) | 2 cycles (78 tests, e.g. `dr30_gating_takeback_small`) | at most 4 | `make test` (every top-level test) |

The tests with switches slower than the interface's delay (`dr13_reset_slow_switch`,
`reset_under_gating`, `late_ack`, `wake_latency_slow`) print their longest
wake stall without checking it; the longest is 7 cycles, in
`dr13_reset_slow_switch` on both builds.

A cycle counts for the rename figure when a group waits at the input, the
output has credit, a checkpoint is free for each branch, and the free
registers that one group can take under the two-per-bank rule (the sum over
powered banks of each bank's free, unheld registers capped at two) cover the
group's need. A cycle counts as a wake stall only when the group in the
first rename stage waits because the offer of a class cannot cover it while
a bank of that class that is not offered has free registers, and no class
is short with every bank offered (the group in that stage is found from the
cycles in which the groups were accepted and shown), outside the 18 cycles after each reset in
which the banks power up (`doc/test_plan.rst`). Each top-level test fails on
a longer stall.

Synthesis per unit at the slow corner with `syn/alp_unit.sdc`, slacks in
ps, from `make -j2 synth-units SYNTH_THREADS=2` on the RTL of e176f3c. The
estimate is the synthesizer's own figure after an estimate of wires, clock
tree and port buffers, and a run passes on it. The ideal-clock figure is its
timing before layout buffering, printed beside it. The split times of
`syn/alp_unit.sdc` follow the border rule of `doc/physical.rst`.

| Unit | Large: ideal / estimate (cells) | Small: ideal / estimate (cells) |
|---|---|---|
| alp_rename | +22.6 / +3.9 (107,329) | +123.4 / +6.0 (33,740) |
| alp_ckpt | +47.8 / +25.1 (57,596) | +142.5 / +116.7 (21,943) |
| alp_alloc int | +21.8 / +42.3 (60,070) | +141.2 / +67.4 (19,466) |
| alp_alloc fp | +11.7 / +34.4 (53,335) | +193.8 / +120.0 (16,019) |
| alp_regfile int | +188.4 / +97.6 (86,108) | +188.6 / +96.7 (45,522) |
| alp_regfile fp | +188.5 / +98.2 (76,385) | +188.6 / +97.5 (35,842) |
| alp_wbuf int | +80.8 / +1.1 (18,879) | +72.8 / +4.8 (9,308) |
| alp_wbuf fp | +86.3 / +8.3 (13,354) | +62.4 / +0.9 (6,998) |
| alp_rcache int | +31.4 / +29.5 (105,027) | +69.7 / +3.3 (27,263) |
| alp_rcache fp | +62.6 / +37.6 (53,542) | +66.8 / +2.3 (14,598) |
| alp_rdarb int | +64.5 / +24.1 (20,439) | +34.9 / +13.2 (6,793) |
| alp_rdarb fp | +29.8 / +1.4 (8,854) | +54.6 / +23.4 (3,396) |
| alp_pwrmgr | -35.5 / +14.3 (8,770) | +62.2 / +60.8 (3,874) |
| alp_csr | +213.5 / +163.5 (4,021) | +213.5 / +163.5 (3,976) |

Every unit meets the period by the estimate. On ideal clocks the large
power manager misses from the retention idle time through the retention
decision to a bank's write gate. The top level (`make synth SYNTH_THREADS=4`,
`syn/alp_top.sdc`, same RTL) gives -100.7 / +6.2 ps on the large build
(661,394 cells), with its worst path from the writeback bus tags through
the power manager's gating decision to a bank's isolation flop, and
+93.3 / +6.6 ps on the small build (242,380 cells). Both builds meet the
period by the estimate.

Layout (`make pnr PNR_JOBS=3 NUM_CORES=2 EQ_BUDGET_S=900 EQ_JOBS=2`, one
call on commit e176f3c, 37 minutes) passes in full. It runs the border
check of both builds (pass, no failing net), places and routes the small
top level whole with its units and bank arrays kept, and the 14 large units
one by one, three at a time, then proves each routed netlist equal to its
RTL unit by unit. Slacks and skews (setup / hold) are in ps at the slow (WC)
and fast (BC) corners, from the call's table (`syn/pnr_table.py`):

| Run | Cells | Setup WC | Hold WC | Setup BC | Hold BC | Skew WC | Skew BC | DRC | Unrouted | Equivalence | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| alp_top-small | 300,739 | +245.0 | +30.6 | +1,142.8 | +1.1 | 186.7 / 169.8 | 104.5 / 93.9 | 0 | 0 | pass | pass |
| alp_rcache-int-large | 131,994 | +40.7 | +44.3 | +294.6 | +12.9 | 29.0 / -38.3 | 22.8 / -27.3 | 0 | 0 | pass | pass |
| alp_regfile-int-large | 103,936 | +72.7 | +64.9 | +202.3 | +22.6 | 29.2 / -27.4 | 22.3 / -17.3 | 0 | 0 | pass | pass |
| alp_regfile-fp-large | 93,318 | +97.5 | +55.2 | +206.2 | +21.3 | 21.3 / -32.2 | 5.2 / -22.6 | 0 | 0 | pass | pass |
| alp_rename-large | 153,234 | +29.5 | +57.2 | +182.3 | +15.0 | 25.1 / -24.8 | 19.6 / -19.6 | 0 | 0 | pass | pass |
| alp_alloc-int-large | 71,987 | +67.4 | +47.5 | +286.0 | +8.3 | 18.8 / -17.8 | 15.1 / -14.2 | 0 | 0 | pass | pass |
| alp_rcache-fp-large | 65,109 | +66.5 | +55.3 | +191.7 | +14.4 | 21.4 / -22.2 | 16.0 / -16.9 | 0 | 0 | pass | pass |
| alp_alloc-fp-large | 63,414 | +43.5 | +55.3 | +262.2 | +14.9 | 23.6 / -23.1 | 18.2 / -16.0 | 0 | 0 | pass | pass |
| alp_ckpt-large | 77,677 | +117.3 | +59.0 | +215.8 | +18.5 | 19.1 / -20.3 | 13.0 / -12.6 | 0 | 0 | pass | pass |
| alp_rdarb-int-large | 40,535 | +59.2 | +47.2 | +142.0 | +12.5 | 15.7 / -16.6 | 11.8 / -12.0 | 0 | 0 | pass | pass |
| alp_wbuf-int-large | 27,382 | +64.0 | +43.6 | +269.8 | +16.0 | 21.3 / -21.3 | 15.3 / -15.6 | 0 | 0 | pass | pass |
| alp_wbuf-fp-large | 18,191 | +103.0 | +37.1 | +287.9 | +15.0 | 13.5 / -14.8 | 9.1 / -8.4 | 0 | 0 | pass | pass |
| alp_rdarb-fp-large | 15,595 | +15.8 | +33.5 | +112.9 | +9.3 | 16.4 / -16.9 | 10.6 / -10.9 | 0 | 0 | pass | pass |
| alp_pwrmgr-large | 10,966 | +189.6 | +37.7 | +231.2 | +9.4 | 13.1 / -13.4 | 9.5 / -9.4 | 0 | 0 | pass | pass |
| alp_csr-large | 5,244 | +191.0 | +25.5 | +228.6 | +14.3 | 14.1 / -14.4 | 9.3 / -10.1 | 0 | 0 | pass | pass |

Every layout meets setup and hold at both corners, with every net routed
and no router DRC violation, and all 53 equivalence proofs pass (the longest
155 s, the largest 3.8 GB). `make gatesim` on the call's small netlist
passes: every control output and register read known after reset from X,
`rand_init_small` with 8,209 operands checked, and its three planted faults
caught. Details are in `doc/physical.rst`.

That call kept the reset's false path through the whole layout and did not
time its recovery and removal. The layout now times them from clock tree
synthesis on, and a run fails on a negative or missing figure. So far only
three small units have been laid out that way
(`make pnr PNR_RUN="alp_csr-small alp_pwrmgr-small alp_rdarb-int-small"` on
commit 4e00b00, all passing, with at least +674.6 ps recovery and +37.9 ps
removal). With the false path kept, two of them missed removal by up to
75.2 ps (`doc/physical.rst`, Reset recovery and removal).

### Verification

The results of `make formal`, `make mutants` and `make coverage` come from
the same `.ci/run` of commit 2a0622b. The mutant proofs named below were
run apart from it, with `dv/mutants/eqy/run.sh` (outside the make targets).

| Check | Result | Measured by |
|---|---|---|
| Formal proofs | 12 of 12 pass, every proof unbounded: writeback (nothing lost or duplicated), allocator (no count wraps, reads see the pending update, no live register offered, no held candidate offered, with the unused candidates of the output group offered again), checkpoints (a live checkpoint never offered), arbiter (retry bound), rename count (the second stage's checked count is never below the allocator's count and pending increments, on rename alone with the allocator's count rules and the interface's release rules assumed). The two runs of the assertion self-test fire on their deliberate faults. The four-bank allocator proofs run outside CI (`dv/formal/run.sh`) and were not run on this version | `make formal` |
| Mutants | 37 live rows: 7 proved equivalent (M05, M12, M16, M22, M23, M26, M36) and 1 waived (M28) in `settled.tsv`, the other 29 to be killed by their tests. M38 left `settled.tsv` when a full retained bank lost its wake rank: the power manager testbench kills it in 11 of 45 cases of the large build (mutated copy of f3291b4). M22, M23 and M26 were proved again with miters that compare every bit both ways (`dv/mutants/README.rst`). `make mutants` has not yet run on this tree | `make mutants`, `dv/mutants/eqy/run.sh` |
| Line and branch coverage of `rtl/core`, both builds merged | 99.9% of line points and 99.7% of branch points (large 99.9% / 99.5%, small 99.1% / 97.2%). Every cover point of the test plan was hit. The unit case `pwrmgr_small_retclose_s1`, failing on that run, is left out of the counts | `make coverage` |

The mutants are deliberate test bugs, applied only to copies of the tree
(`dv/mutants/README.rst`), and so are the faults of the assertion self-test
(`dv/sva/faults.tsv`), which `make formal` runs to show that the arbiter's
retry-bound assertion still fires when the retry priority is broken.

## Known issues

- Timing on ideal clocks is not closed, although every unit and both top
  levels meet the period by the synthesizer's estimate: the large top level
  at -100.7 ps (writeback tags through the power manager's gating decision
  to a bank's isolation flop, `make synth`) and the large power manager at
  -35.5 ps (retention idle time through the retention decision, `make
  synth-units`).
- The power manager's unit case `pwrmgr_small_retclose_s1` failed on
  version 1.4 (a shortfall that only retained banks with fewer than two
  free registers could cover waited 6 cycles). Those banks now share the
  last wake rank and a full one takes none (design review DR-34), and the
  case passes (`make test`). No top-level test reaches two such banks at
  once (`dv/known_failures.txt`).
- A probe of `measure_rename_small` on seeds 100 to 199, outside the test
  list, finds 14 counted cycles with ready low on 13 seeds. A traced one is
  lost to rename's candidate need, an upper bound by design (DR-9), in the
  group ahead of the waiting one, which stalls in the first stage although
  the registers it really uses are offered. The fixed seed of the test
  measures 4.00.
- The eliminated-move count is an upper bound. A move is checked against the
  stored counts of its first rename stage, which hold the releases presented
  up to four cycles before the group appears on the output, so a move can be
  renamed as a copy although its count would allow the elimination.
- The power checks of the testbench cannot see the current offer, a gating
  bank taken back while closing, a retention entry abandoned before its
  `iso` rises, or the exact cycle in which a bank taken back with its switch
  off was decided, so in those cases they check bounds
  (`dv/known_failures.txt`, `doc/test_plan.rst`).
- M26 is proved only at the small build with 2-bit tags.
- The release of a register whose result waits in the delayed-write queue is
  reached by `stale_write_queue` three times on the small build and once on
  the large build on their seeds, and zero or one time on other seeds. Whether
  the queued entry drains in the cycle of the free or is dropped is not seen
  at the ports, so the tests cannot tell the two apart.
- A thread whose group waits for checkpoints is retried every eighth cycle, so
  the other thread gets seven cycles in eight of the rename stages.
- The picker's per-bank free-entry search keeps its own add of the thermometer
  counts, while the count array and the picker's offer share
  `alp_alloc_therm.v`.
