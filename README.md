# alabama-prf

alabama-prf is the register renaming and physical register file subsystem of an
eight-wide, two-thread RISC-V core. It renames decoded groups onto 288 integer
and 256 FP 64-bit physical registers held in eight banks per file, and serves
operands to the issue side from banked arrays, a register cache, a bypass and a
delayed-write queue. A bank power manager gates empty banks and holds the banks
of a thread stalled on a long miss in retention. The RTL is Verilog-2005, with
SystemVerilog only in the bound checkers under `rtl/sva/`.

Version 1.8, not a release. The register map has no version field, and the ID
register reads the constant 0x414C5001 (`doc/registers.rst`). This version
widens the register cache's remaining-use counts, takes contested
checkpoints in turn without a lost rename cycle, and shortens the paths that
the repairs of version 1.7 lengthened. The `make pnr` call of version 1.7 (on
182eaa4) does not describe this RTL, and a `make pnr` call on commit ea6b3b5,
whose RTL is that of this version, had not ended when this version was
written, so no layout, equivalence or gate-level result is claimed for it.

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
  checkpoints never blocks the other. Two threads that contend for the last
  checkpoints take them in turn.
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
and file list (`rtl/alp_large.f`, `rtl/alp_small.f`). Functions that more
than one module uses (`alp_sat_count.vh`, `alp_therm_add.vh`) are kept once
in `rtl/include`, which both file lists put on the include path. The bound
checkers are listed in `rtl/alp_sva.f`. Both builds target ASAP7 at 400 MHz.
The small build is placed and routed whole and the large build unit by unit,
from one configuration and one set of constraints (`syn/`).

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
| `make coverage` | line and branch coverage of `rtl/core` and `rtl/include` per build and merged, and the cover points of the test plan (`doc/coverage.rst`) |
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
top-level tests and from unit scripts whose every case passed. A test job's
models are removed when the job ends, because nothing after it reads them,
and `KEEP_MODELS=1` keeps them.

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
top-level tests of one `make test` run (`dv/run_top.sh`) on commit d017a81,
whose RTL is that of this version. The instruction-set streams of that run
could not be built, and its `spike_*` tests ran again apart with the same
models once the cross compiler was installed (all 12 pass).

| Figure | Large | Small | Target | Measured by |
|---|---|---|---|---|
| Rename micro-ops per counted cycle, gating and retention off | 8.00 | 4.00 | 8 / 4 | `make test` (`measure_rename`) |
| The same with the reset power policy | 8.00 | 4.00 | 8 / 4 | `make test` (`measure_rename_gating`) |
| Operand reads served by bypass, cache or queue, one thread, three-groups-back mix, up to 160 micro-ops in flight issued in random order (older operands written once) | 78.2% | 57.3% | at least 60% | `make test` (`measure_read_three_back_deep`) |
| The same, older operands rewritten by one micro-op in 16 | 97.3% | 81.1% | at least 60% | `make test` (`measure_read_three_back_deep_rewrite16`) |
| The same, older operands rewritten by one micro-op in 48 | 95.3% | 75.5% | at least 60% | `make test` (`measure_read_three_back_deep_rewrite48`) |
| The same three mixes issued oldest first, with no bound on the micro-ops in flight but the registers | 100.0%, 99.9%, 99.9% | 71.5%, 83.1%, 77.7% | at least 60% | `make test` (`measure_read_three_back`, `_rewrite16`, `_rewrite48`) |
| The same, two threads (large) and the random one-thread mix (small) | 85.7% | 84.0% | at least 60% | `make test` (`measure_read_2t_large`, `measure_read_1t_small`) |
| Bank-conflict replays per issued micro-op, one thread, the three deep rows above | 0.08%, 0.00%, 0.00% | 1.45%, 0.05%, 0.21% | under 2% | `make test` (`measure_read_three_back_deep*`) |
| The same, issued oldest first | 0.00%, 0.00%, 0.00% | 0.00%, 0.03%, 0.24% | under 2% | `make test` (`measure_read_three_back`, `_rewrite16`, `_rewrite48`) |
| The same, two threads (large) and the random one-thread mix (small) | 0.06% | 0.05% | under 2% | `make test` (`measure_read_2t_large`, `measure_read_1t_small`) |
| Gated or retained integer bank-cycles, one thread in a long-miss stall, reset floors | 50.3% (occupancy 30%, at most 36%) | 48.9% (occupancy 37%) | at least 40% with occupancy under half | `make test` (`measure_long_miss`) |
| Rename of the running thread over that stall | 1.59 micro-ops per cycle, 6.79 per counted cycle | one thread | reported | `make test` (`measure_long_miss`) |
| Longest rename stall on a waking bank, over the top-level tests with acknowledges within the interface's delay | 2 cycles (100 tests, e.g. `corner_forced_gated_lowest_large`) | 3 cycles (90 tests, `dr30_gating_takeback_small`) | at most 4 | `make test` (every top-level test) |

The operand share counts operands read: one for each requested operand of
a slot that was not replayed, with `ZERO_TAG` operands left out and
execution-hinted operands counted, as the integer bypass counter counts
them. Deliveries from bypass, the register cache and the write queue come
from the block's event counters and are checked against the testbench's own
counts. A read test holds its traffic to the required mix and fails when
the traffic cycles average under 98% of the integer issue slots (5.88 large,
2.94 small) or fewer than half of the operands were produced within three
cycles (`doc/test_plan.rst`). The one-thread rows run the mix of the test
plan in which each micro-op reads the result of the micro-op three groups
before it and one of x25 to x31. The deep rows hold up to 160 micro-ops
between acceptance and commit (the small build's registers allow 137),
issue six (three) a cycle from the ready ones in random order, and clear the
counters after 300 traffic cycles and freeze them 3,000 cycles later (5.91
to 5.99 and 2.96 to 3.00 issues per cycle). Random order holds some first
sources past three cycles, so only 45.2% (large) and 44.1% (small) of the
operands of the written-once mix, and 47.5% of the small build's
one-in-48 mix, are produced within three cycles, and those three tests fail
their mix check (known issues). The oldest-first rows issue 6.00 and 3.00
a cycle with 50% to 64% of operands produced within three cycles. The random one-thread mix of the
large build (`measure_read_1t_mix_large`) reaches only 5.24 issues per
cycle and fails its mix check (known issues). `measure_read_1t_large` runs
the same random mix at about 3.9 issues per cycle and is a further figure
(92.6%, 0.01%), not the required mix.

The tests with switches slower than the interface's delay (`dr13_reset_slow_switch`,
`reset_under_gating`, `late_ack`, `wake_latency_slow`) print their longest
wake stall without checking it; the longest is 7 cycles, in
`dr13_reset_slow_switch_large`.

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
ps, on the RTL of commit ea6b3b5 (`make synth-unit`, and the synthesis steps
of the `make pnr` call on that commit where they had ended). The estimate is
the synthesizer's own figure after an estimate of wires, clock tree and port
buffers, and a run passes on it. The ideal-clock figure is its timing before
layout buffering, printed beside it.

| Unit (large) | Ideal / estimate | Unit (large) | Ideal / estimate |
|---|---|---|---|
| alp_rename | +70.8 / +3.9 | alp_rcache int | -22.9 / +17.0 |
| alp_ckpt | +99.5 / +83.1 | alp_rcache fp | +15.2 / +13.1 |
| alp_alloc int | +62.8 / +33.5 | alp_rdarb int | +50.6 / +4.9 |
| alp_alloc fp | +23.1 / +31.3 | alp_rdarb fp | +42.7 / +6.9 |
| alp_regfile int | +188.4 / +3.3 | alp_wbuf int | +80.8 / +1.1 |
| alp_regfile fp | +188.5 / +2.2 | alp_wbuf fp | +86.3 / +7.9 |
| alp_pwrmgr | +66.0 / +95.0 | alp_csr | +213.5 / +163.5 |

The rename unit of commit 089a96d, whose thread choice works out the next
checkpoint offer, gives +27.9 / +13.9 ps (`make synth-unit UNIT=alp_rename
BUILD=large`). The small top level's synthesis step gives +73.0 / +3.9 ps. Every run meets
the period by the estimate. `make synth` of the whole top level on the same
RTL gives -154.8 ps on ideal clocks and +9.5 ps on the estimate for the
large build (691,742 cells), and +47.0 / +8.4 ps for the small build
(255,889 cells). The ideal-clock misses are listed under known issues. The
arbiter, register file, writeback buffer and control block RTL is that of
version 1.7, and their figures are those of its call.

Layout (`make pnr PNR_JOBS=3 NUM_CORES=2 EQ_BUDGET_S=1800 EQ_JOBS=2`) was
called on commit ea6b3b5 and had not ended when this version was written.
Its border check passed on both builds with no failing net. No layout,
equivalence proof or gate-level result of this RTL is claimed here, and
`doc/physical.rst` keeps the results of version 1.7's call on 182eaa4.

### Verification

The results below come from the `.ci/run` of commit 2a0622b unless a row
says otherwise. `make formal`, `make coverage` and `make mutants` run again
in the `.ci/run` of this version. The mutant proofs named below were run
apart from it, with `dv/mutants/eqy/run.sh` (outside the make targets).

| Check | Result | Measured by |
|---|---|---|
| Formal proofs | 12 of 12 pass, every proof unbounded: writeback (nothing lost or duplicated), allocator (no count wraps, reads see the pending update, no live register offered, no held candidate offered, with the unused candidates of the output group offered again), checkpoints (a live checkpoint never offered), arbiter (retry bound), rename count (the second stage's checked count is never below the allocator's count and pending increments, on rename alone with the allocator's count rules and the interface's release rules assumed). The two runs of the assertion self-test fire on their deliberate faults. `make formal` passed 14 of 14 (the 12 proofs and the two self-test runs) on commit 1b69d12, after the turn on contested checkpoints, and runs again in the `.ci/run` of this version. The redirects of the proofs always act, so a mispredict that does not act is covered by simulation only. The further checkpoint offer and the turn are not proved | `make formal`, `dv/formal/run.sh` |
| Mutants | 37 live rows: 7 proved equivalent (M05, M12, M16, M22, M23, M26, M36) and 1 waived (M28) in `settled.tsv`, the other 29 to be killed by their tests. M40 left the table with its line and M47 replaces it (killed by the register cache testbench). The proofs of M05, M12 and M26 (rename) and their variants were run again on ea6b3b5 and pass. Those of M22 and M23 (checkpoint unit) were last run on 1b69d12 and not on this RTL (known issues) | `make mutants`, `dv/mutants/eqy/run.sh` |
| Line and branch coverage of `rtl/core`, both builds merged | 99.9% of line points and 99.7% of branch points (large 99.9% / 99.5%, small 99.1% / 97.2%) on 2a0622b. Every cover point of the test plan was hit | `make coverage` |

The mutants are deliberate test bugs, applied only to copies of the tree
(`dv/mutants/README.rst`), and so are the faults of the assertion self-test
(`dv/sva/faults.tsv`) and of the gate-level checks (`dv/gate/faults.tsv`).

## Known issues

- The layout of this RTL is not claimed: the `make pnr` call on ea6b3b5 had
  not ended when this version was written, so this version is not a
  release, and `make gatesim` was not run on its netlist.
- Timing on ideal clocks is not closed, although every unit and both top
  levels meet the period by the synthesizer's estimate, and several figures
  are still worse than on e176f3c, before the repairs of version 1.7. The
  large integer and FP register caches give -22.9 and +15.2 ps (+31.4 and
  +62.6 ps on e176f3c), each worst path from a request or free tag to the
  hit, where each tag bit drives about 40 loads. The large integer arbiter
  gives +50.6 ps (+64.5), and the small FP allocator +165.0 ps (+193.8).
  `make synth` gives -154.8 ps on the large build (-100.7 ps on e176f3c),
  through the R0 operand chain from an integer cache tag to the arbiter's
  R1 entry flops, and +47.0 ps on the small build (+93.3). The checkpoint
  unit (+99.5 ps), the power manager (+66.0 ps) and the large integer
  allocator (+62.8 ps) now meet their figures of e176f3c.
- The deep-window read tests with random issue order fail their mix check:
  45.2% (large, written once), 44.1% (small, written once) and 47.5%
  (small, one rewrite in 48) of operands are produced within three cycles,
  against the mix's 50%, because random order holds some first sources past
  three cycles. The small build's written-once test also misses the share,
  57.3% against 60% (replays 1.45%). Nearly every first source is served by
  bypass or the cache, but six of x25 to x31 lose their entries while their
  sources still wait, and they are never cached again because they are
  written once.
  The large build's figures meet both targets on that traffic (78.2%,
  0.08%).
- A group that needs two checkpoints can wait as long as the other thread
  takes every checkpoint as it is freed one at a time, because a covered
  group always enters the second rename stage and no contest arises while
  only one checkpoint is free. Rounds 4 and 5 of `ckpt_passed_meet_large`
  show waits of 134 and 133 cycles. The interface gives no bound for such a
  wait.
- The mutant proofs of M22 and M23 (checkpoint unit) were not run again on
  this RTL, whose checkpoint unit writes the ages of every offered
  checkpoint. Those of M05, M12 and M26 (rename) and their variants were run
  again on ea6b3b5 and pass.
- The random one-thread read mix of the large build
  (`measure_read_1t_mix_large`) reaches 5.24 issues per cycle, under the
  mix floor of 5.88. Its traffic fills the integer register file, and
  rename's ready is low in 1,236 of 4,785 cycles. A trace of rename's take
  conditions puts 903 of them on registers that are not free, 172 on the
  two-per-bank rule with the free registers in too few banks, and 161 on
  the checkpoint ceiling of one thread or the reuse delay of a resolved
  checkpoint. About 175 renamed micro-ops wait at issue, nearly all for
  operands, so the random dependences of the mix bound the issue rate within
  the window that the register file allows. Its share and replay figures
  meet the targets, and the one-thread target figures come from the
  three-groups-back mix.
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
  (`dv/known_failures.txt`, `doc/test_plan.rst`). The order of a shortfall
  wake is checked only when the state of every bank is sure at the ports.
- Some meetings happen inside the block and are not counted by a top-level
  test, although every operand is checked: a cache insertion and a hit on
  its victim, a read of a queued result in the cycle it drains, and a gating
  abandoned for a waiting group. A free of a register held in FP fill
  entries is not reached at the top level. FP reads of a retained bank and
  reads in a bank's second or third closing cycle are not checked for a
  replay, and whether the new owner's fills are kept after a take-over that
  meets a redirect of the old owner's thread is not seen at the ports.
- `stray_ckpt_traffic` names a free checkpoint in a mispredict only when no
  group with a branch is inside rename and no redirect came in the two
  cycles before, so a mispredict naming a checkpoint that a group in the
  second rename stage is taking is not driven.
- `ckpt_wait_other_large` asks that the waiting group be shown within 16
  cycles of the earliest cycle its first resolution allows. The interface
  gives no bound, so the 16 cycles are the test's own.
- `measure_long_miss_small` takes its occupancy from the in-flight state at
  the stall start, because the stalled thread already holds more micro-ops
  than the stall's in-flight limit (40) and takes no group in the stall.
  Its gated or retained share follows the number of banks that hold the
  stalled thread's registers rather than the occupancy, and the target holds.
- `make gatesim-reset` judges the outputs and the register reads after
  reset, not each flop, so a flop whose reset is lost is not seen when its
  next value in reset comes from reset state.
- M26 is proved only at the small build with 2-bit tags. A try at the large
  build left the relation undecided at a limit of 1,200 s per engine.
- The release of a register whose result waits in the delayed-write queue is
  reached by `stale_write_queue` three times on the small build and once on
  the large build on their seeds, and zero or one time on other seeds. Whether
  the queued entry drains in the cycle of the free or is dropped is not seen
  at the ports, so the tests cannot tell the two apart.
