Test plan
=========

The block is verified at two levels. The hardest units have testbenches of
their own, each with a C++ reference model of the unit written from the
specification. The top level runs a C++ harness with a transaction-level
model of the whole block, which tracks each thread's architectural values and
the state and count of every physical register, and checks every operand the
block delivers. Every testbench runs with the bound checkers of ``rtl/sva/``
on, from a random initial state of the flops, on fixed seeds, for both builds.
``make test`` runs them all and prints one line per case.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Runner
     - Cases
   * - Allocator, int and FP
     - ``dv/unit/alloc/run.sh``
     - random, fullrate, collide (several releases and an elimination on one
       tag), saturate, underflow, wfree (result for a free register), held
       (offer held by RN2), banks (bank states changing), reset, fill
   * - Rename with checkpoints
     - ``dv/unit/rename/run.sh``
     - dr1_back_to_back, dr2_ckpt_credit, dr5_move_saturate,
       dr5_move_saturate_mispredict, walk_other_thread, long_miss_ckpt_hold,
       credit_backpressure, reset_mid_traffic, throughput_one_thread,
       throughput_two_threads, moves_both_classes, random seeds
   * - Checkpoints
     - ``dv/unit/ckpt/run.sh``
     - dr2_race, reserve_rule, mispredict_other_reserves,
       resolve_mispredict_same, two_resolutions, errors, walk_commits,
       flush_during_walk, reset_mid, reserved_kind, both_redirect (large),
       random
   * - Read-port arbiter, int and FP
     - ``dv/unit/rdarb/run.sh``
     - first_cycle_after_reset, reset_mid_traffic, source_order,
       replaced_in_r0, random_mix, heavy_conflicts, same_tag_sharing,
       bus_hints, blocked_banks, novalue, bounded_retry, split_fill (FP),
       frees_racing_fills (FP)
   * - Register cache, int and FP
     - ``dv/unit/rcache/run.sh``
     - free_realloc, insert_by_use, victim_order, enable_toggle,
       alloc_invalidate, reset_mid, random (base, heavy, churn), FP fills held
       and released by redirect
   * - Writeback buffer with the arrays, int and FP
     - ``dv/unit/wbuf/run.sh``
     - random_mix, one_bank_flood, closed_bank_then_open, waking_bank,
       free_queued, reset_mid_traffic, first_cycle_after_reset
   * - Control block
     - ``dv/unit/csr/run.sh``
     - reset_values, read_write, strobes, read_only, unmapped, status, errors,
       counters, freeze, clear, reset_traffic, back_to_back, random, wrap

Top-level tests
---------------

The list is ``dv/tests/top/tests.list``, one line per test with its build,
seed and options, and ``dv/run_top.sh`` runs it on Verilator or the team
simulator. The harness models decode, wrong paths after branches with
mispredict redirects, exceptions and flushes, issue with wakeup, hints and
retries, execution with random latencies, the reorder buffer, writeback
backpressure, output credit, the power switches and an APB4 master.
Micro-op streams come from the harness's own generator or from Spike commit
logs of the programs in ``dv/tests/cases/programs``.

.. list-table::
   :header-rows: 1

   * - Group
     - Tests
   * - Random mixes with backpressure
     - ``rand_mix``, ``rand_backpressure``, ``rand_fp_heavy``, ``rand_holes``,
       ``rand_init``
   * - Errors and reset
     - ``err_release_free``, ``err_write_free``, ``reset_traffic`` (reset in
       mid-traffic, an APB4 access and a group in the first cycle after it)
   * - Design review
     - ``dr1_boundary``, ``dr2_ckpt_credit``, ``dr3_one_bank``,
       ``dr4_bus_hints``, ``dr5_move_loop``, ``dr5_move_loop_mispredict``,
       ``dr6_fp3_cache_on``, ``dr6_fp3_cache_off``
   * - Requirement corner cases
     - ``corner_mispredict_saturation``, ``corner_stale_cache``,
       ``corner_walk_other`` (large), ``corner_walk`` (small)
   * - Targets
     - ``measure_rename``, ``measure_read_1t``, ``measure_read_2t`` (large)
   * - Instruction streams
     - Spike streams of the test programs

Checks and cover points
-----------------------

Every top-level test checks each delivered operand against the model, the
three invariants of the requirements (every register free, mapped or awaiting
release exactly once, no reallocation at a nonzero count, no live value in a
gated bank), a cycle watchdog, and the port timing of the interface
specification. A directed test also fails when its cover points are not hit.
The cover points are a replay, a move count saturation, a mispredict, a
mispredict next to a saturated move, a read of a freed and reallocated tag, a
full group of one thread during the other's walk, and an exception or flush.

Planned for the bank power manager
----------------------------------

These tests wait for the power manager and are not in the suite yet.

- An allocation forced into a gated bank while all powered banks are full.
- A thread entering retention as its last producer writes back.
- A result for a retained bank, and a read of a retained bank (DR-7).
- A read granted in R0 in the cycle the bank's retention starts (RV-1).
- Six results accepted for a bank while its retention entry is decided
  (RV-2).
- Wake timing with acknowledge delays of zero to four cycles through the
  synchronizers (RV-5).
- The long-miss target: with one thread in a long-miss stall and occupancy
  under half, at least 40% of integer bank-cycles gated or retained, and no
  wake stalling rename for more than four cycles.
