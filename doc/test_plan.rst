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
       (offer held by RN2), banks (bank states changing), reset, fill,
       reserve, capacity, kill, short, spare, written
   * - Rename with checkpoints
     - ``dv/unit/rename/run.sh``
     - dr1_back_to_back (two seeds), dr2_ckpt_credit, dr5_move_saturate,
       dr5_move_saturate_mispredict, dr15_move_chain,
       dr15_move_chain_mispredict, dr15_move_chain_release,
       walk_other_thread, long_miss_ckpt_hold, credit_backpressure,
       reset_mid_traffic, throughput_one_thread, throughput_two_threads,
       moves_both_classes, pick_alternate (large, two seeds),
       ckpt_wait_other_thread (large, two seeds), ckpt_turn_credit (large),
       ckpt_cover_freed (large), dr47_chain_on_failed_move,
       stray_redirect_rn2, random (four seeds)
   * - Checkpoints
     - ``dv/unit/ckpt/run.sh``
     - dr2_race, reserve_rule, mispredict_other_reserves,
       resolve_mispredict_same, two_resolutions, errors, walk_commits,
       flush_during_walk, reset_mid, reserved_kind, mispredict_not_live,
       both_redirect (large), random
   * - Read-port arbiter, int and FP
     - ``dv/unit/rdarb/run.sh``
     - first_cycle_after_reset, reset_mid_traffic, source_order,
       replaced_in_r0, random_mix, heavy_conflicts, same_tag_sharing,
       bus_hints, blocked_banks, novalue, bounded_retry, split_fill (FP),
       frees_racing_fills (FP), split_back_to_back (FP), split_cache_off
       (FP), split_squash (FP), slot_takeover (FP), redirect_retry (FP)
   * - Register cache, int and FP
     - ``dv/unit/rcache/run.sh``
     - free_realloc, insert_by_use, uses_after_insert, bus_cycle_uses,
       long_lived_reader, saturated_use, saturated_entry, victim_order,
       enable_toggle, alloc_invalidate, free_registered, reset_mid, random
       (base, heavy, churn), fill_hold (FP), fill_redirect_window (FP),
       fill_slots_full (FP), fill_free_race (FP), fill_takeover (FP),
       random_slot_rule (FP)
   * - Writeback buffer with the arrays, int and FP
     - ``dv/unit/wbuf/run.sh``
     - random_mix, one_bank_flood, closed_bank_then_open, waking_bank,
       free_queued, reset_mid_traffic, first_cycle_after_reset,
       write_unpowered
   * - Bank power manager, int and FP files
     - ``dv/unit/pwrmgr/run.sh``
     - random, gate, wake, retain, abandon (gating abandoned while closing),
       policy, errors, reset, idle (empty and idle runs saturated with both
       policies off), floors, shortfall, takeback (banks taken back in every
       step of the gating handshake), retcap (retention refused by the
       capacity), retclose (retention entries taken back while closing),
       retchain (retained banks with fewer than two free registers)
   * - Control block
     - ``dv/unit/csr/run.sh``
     - reset_values, read_write, strobes, read_only, unmapped, status, errors,
       fill_slot, floors, floor_strobes, counters, freeze, clear,
       reset_traffic, back_to_back, random, wrap

Top-level tests
---------------

The list is ``dv/tests/top/tests.list``, one line per test with its build,
seed and options, and ``dv/run_top.sh`` runs it on Verilator or the team
simulator. ``make test`` runs it on Verilator, and also runs the three
small-build tests of ``dv/tests/top/team_sim.list`` on the team simulator.
Those keep the names of their Verilator counterparts (``rand_mix_small``,
``dr1_boundary_small`` and ``reset_traffic_small``) with shorter runs and
resets at other cycles. The harness models decode, wrong paths after
branches with mispredict redirects, exceptions and flushes, issue with
wakeup, hints and retries, execution with random latencies, the reorder
buffer, writeback backpressure, output credit, the power switches and an
APB4 master. Micro-op streams come from the harness's own generator or from
Spike commit logs of the programs in ``dv/tests/cases/programs``.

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
   * - Protocol errors
     - ``err_x0_dst``, ``err_third_branch``, ``err_stray_resolve``,
       ``err_stray_mispredict``, ``err_credit_over``, each with the error
       bit it must set
   * - Redirects that do not act and checkpoint waits
     - ``stray_ckpt_same``, ``stray_ckpt_next``, ``stray_ckpt_second``,
       ``stray_ckpt_held_same``, ``stray_ckpt_held_next``,
       ``stray_ckpt_held_second``, ``stray_ckpt_traffic``,
       ``ckpt_wait_other``, ``ckpt_passed_meet``,
       ``ckpt_turn_credit_d0`` to ``ckpt_turn_credit_d7``,
       ``ckpt_turn_resolve_d0`` to ``ckpt_turn_resolve_d7``,
       ``ckpt_contest_traffic`` (see the section of that name)
   * - Move count limit
     - ``move_limit_fan``, ``move_limit_chain``, ``move_limit_fan_seven``
       (large), see the section of that name
   * - Repeated resets and policy
     - ``reset_sweep`` (six resets in traffic), ``policy_off`` (move
       elimination, zero idioms and both caches disabled)
   * - Retry bound
     - ``retry_bound``, ``retry_bound_fp3`` (replays retried in their slot
       two cycles later, against the interface's bound)
   * - Design review
     - ``dr1_boundary``, ``dr2_ckpt_credit``, ``dr3_one_bank``,
       ``dr4_bus_hints``, ``dr5_move_loop``, ``dr5_move_loop_mispredict``,
       ``dr6_fp3_cache_on``, ``dr6_fp3_cache_off``, ``dr11_fp3_fills``,
       ``dr11_fp3_fills_every_cycle``, ``dr11_fp3_fills_cache_off``,
       ``dr12_parked_redirect``
   * - Pipeline timing
     - ``dr15_move_chains``, ``dr16_rn2_kills``, ``dr17_empty_bank_gating``,
       ``read_after_wb``, ``stale_write_realloc``, ``stale_write_queue``,
       ``err_fill_slot``
   * - Requests that meet
     - the ``collide_`` tests and ``dr4_bus_hints_held_large`` (see the
       section of that name)
   * - Requirement corner cases
     - ``corner_mispredict_saturation``, ``corner_stale_cache``,
       ``corner_walk_other`` (large), ``corner_walk`` (small), and in the
       power sections ``forced_alloc_gated_bank``,
       ``corner_forced_gated_lowest`` and ``retention_last_writeback``
   * - Targets
     - ``measure_rename`` (gating and retention cleared over APB),
       ``measure_rename_gating`` (reset policy), ``measure_read_1t``,
       ``measure_read_1t_mix`` and ``measure_read_2t`` (large),
       ``measure_read_three_back``, ``measure_read_three_back_rewrite16``,
       ``measure_read_three_back_rewrite48``,
       ``measure_read_three_back_deep``,
       ``measure_read_three_back_deep_rewrite16``,
       ``measure_read_three_back_deep_rewrite48``
   * - Control block
     - ``csr_traffic`` (every register over the top's APB4 port beside
       rename and writeback traffic, see the control block section)
   * - Bank power
     - the tests of the bank power section below, with ``blame_cases``,
       ``ret_close_shortfall`` and ``ret_chain``
   * - Capacity floors
     - ``floors_rewrite``, ``floors_lowest``, ``dr29_shortfall``,
       ``dr30_gating_takeback``, ``dr32_spare_held`` and
       ``corner_forced_gated_lowest`` (see the section of that name)
   * - Instruction streams
     - Spike streams of the test programs: ``spike_int_fp``,
       ``spike_chase_calls``, ``spike_moves_branches``, ``spike_zero_chase``
       and ``spike_branches_fp`` (large), ``spike_moves_zero``,
       ``spike_int_alu``, ``spike_fp_fma``, ``spike_move_saturate``,
       ``spike_pointer_chase``, ``spike_calls`` and ``spike_branches``
       (small)

``dr3_one_bank`` and ``dr4_bus_hints`` fill the write ports of one bank and
the delayed-write queue until writeback ready falls. On the large build the
harness sends results for one focus bank at a time, rotating over the banks
every 16 cycles, and holds the others back for up to 40 cycles. On the small
build the allocation reserve spreads each group's destinations over more
banks, so results for one bank never come due fast enough for that. There the
harness bunches the results of one integer bank (``--wb-bunch 20``). It holds
them back until 20 are ready, or until the oldest has waited 48 cycles, and
then presents them ahead of every other result on all three integer ports
until none is left. Three results a cycle for a bank with two write ports
fill the queue by one entry a cycle. While no result of the chosen bank is
ready, the choice moves to the bank with the most registers awaiting results.
The small tests use integer destinations only and take few sources from
recent results, so that fewer micro-ops wait behind the held results. The
policy registers keep their reset values, so gating stays on.

``dr4_bus_hints`` also gives a bus hint to a source whose producer is presented
in R0 while writeback ready is low (``--held-bus-hint``), which is the case of
the design review. The slot must be replayed, and both the small test and
``dr4_bus_hints_held_large`` need such a replay as a cover point
(``--need-hint-held``). Writeback ready is low for only a few cycles of a run,
so with this option the harness makes the most of them:

- Every due result is presented while ready is low, without the random hold
  or the focus bank.
- The held bus hint is chosen ahead of the hint for a producer that is due in
  that cycle.
- Micro-ops with a source whose producer is held go first in the issue order
  of that cycle.

Checks and cover points
-----------------------

Every top-level test checks each delivered operand against the model, the
three invariants of the requirements (every register free, mapped or awaiting
release exactly once, no reallocation at a nonzero count, no live value in a
gated bank), a cycle watchdog, the port timing of the interface
specification, and, where the switches follow their enables within one
cycle, the four-cycle limit on wake stalls (see the wake stall section). A
directed test also fails when its cover points are not hit.
The cover points are a replay, a move count saturation, a mispredict, a
mispredict next to a saturated move, a read of a freed and reallocated tag, a
full group of one thread during the other's walk, and an exception or flush.
``make coverage`` sums them, with the counters of the meetings and floors
below, over the passing tests of both builds and fails on any that no test
hit (Coverage, Cover points).

Requests that meet
------------------

The interface specification lists the events that meet in one cycle on one
register, tag, bank port, checkpoint or queue entry, with their outcomes
(Interface specification, Where requests meet). The table below names, for
each row, the top-level test that makes the meeting happen, the cover point
that counts it and what checks the outcome. A test fails when a cover point
that it names with a ``--need-`` option is not hit, and "both" means a line
for each build. The meetings are counted from the ports and the model, never
from the design, and the counts are printed on the ``COVER`` lines of each
test.

The tests made for this table are the ``collide_`` lines of
``dv/tests/top/tests.list`` and ``dr4_bus_hints_held_large``. The harness has
these stimuli and checks for them:

- Checkpoint reuse, in every test. An id freed by a resolution, mispredict,
  exception or flush in cycle C is offered to the first rename stage from
  C+2, so it is shown on the rename output again no earlier than C+4. An
  earlier reuse fails the test.
- Read ports (``--check-ports``). A slot is replayed only when an operand finds
  no port, needs a bank read of a bank closed to reads, or has an unmatched
  bus hint.
  Reads of one tag share a port and retried slots go first, so a slot whose
  banks see at most two tags among the unhinted requests of the cycle, or a
  retried slot whose banks see at most two tags among the retried requests,
  must not be replayed. The check leaves out slots with a bus hint and banks
  that are isolated, retained or switched off in R0. Only an empty bank starts
  gating, so it also leaves out banks without a live register in the model in
  each of the last five cycles, since a gating that is abandoned shows nothing
  at the ports. A retention entry cannot be ruled out in the same way, so the
  option fails a test that has long-miss stalls. Reads served by the cache,
  the writeback stage or the queue need no port, which can only make a
  replay less likely.
- Resolutions (``--resolve-mispredicted P``, ``--resolve-twice P``). With
  chance P a mispredict's own checkpoint is also resolved in the redirect
  cycle, and a single resolution is presented on both resolution slots. The
  error status read at the end must hold no ``CKPT`` bit, and ``CKPT_FREE``
  must count every checkpoint after the drain.
- Retained reads (``--check-retained-reads``, with ``--cache-int 0``). A result
  accepted up to the cycle after a retention decision is written into the bank,
  and the entry waits for the bank's queued results, so a value accepted four
  or more cycles before ``ret`` rose is held in the retained array. An unhinted
  integer read of it needs a port in that bank while ``ret`` is high, and its
  slot must be replayed. FP reads are left out, because fill entries can
  serve them with the FP cache disabled.
  The stalled thread issues at random, and on many seeds none of its
  micro-ops that read a held value is left by the time a bank enters
  retention. With ``--ret-read-aim 1`` the issue model keeps back, for each
  integer bank, one micro-op of the stalled thread that won its issue chance
  with every source written and an integer source in that bank while the bank
  is not retained. It is issued ``--ret-read-delay`` cycles (3 by default)
  after ``ret`` of the bank rose, if its source was written four or more
  cycles before that, and every kept micro-op is let go when the stall ends.
  A micro-op that lost its chance is also issued when it reads such a value.
  Each retention entry gets one aimed read at most, and their count is
  printed (``ret_read_aims``).
- Last checkpoints (``--steer-last-ckpt``). After 200 cycles of plain
  traffic, thread 0 enters a steered phase. Its new branches are predicted
  correctly and its resolutions are held, except while fewer checkpoints
  are free than the phase leaves. Decode lets a group take only as many
  branches as keep one or two checkpoints free, in turn from one phase to
  the next. Once every group has been shown, exactly that many are free and
  the stream's next micro-op is a branch, decode presents two groups back to
  back. The first has branches for the free checkpoints at most, and the
  second has branches of its own, and the cover point counts the pairs in
  which the second finds too few. Resolutions are let go once the second
  group is accepted, and plain traffic resumes. A phase that does not end
  within 600 cycles is given up and printed.
- Commit with the result (``--commit-on-result P``). The reorder buffer model
  may commit a micro-op in the cycle its result is accepted, with chance P, so
  a younger writer of the same logical register that commits with it releases
  the register while its result enters the writeback stage.

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Test
     - Cover point
     - Outcome checked by
   * - Several releases, eliminations and an allocation name one tag
     - ``collide_counts`` (both)
     - ``--need-release-elim``, ``--need-multi-release``,
       ``--need-multi-release-free``
     - The model's counts: a new tag whose model count is not zero, or shown
       less than four cycles after its last release, fails, as does a move
       eliminated past seven or left a copy while its count fits, and the leak
       check finds a register that is never freed. An allocation cannot meet a
       release of its tag without an underflow, which ``err_release_free``
       tests apart
   * - A count reaches zero and a result for that tag is in the writeback stage
     - ``collide_free_in_wb`` (both)
     - ``--need-free-in-wb`` (the free, the next allocation and a read)
     - The read of the new value, and no ``WFREE`` bit in the error status
   * - A register is freed and an operand request names it
     - None
     - None
     - Not driven. The request breaks the issue side's protocol and its data
       is undefined at the ports. A hit on the freed tag after a new
       allocation is the row of a freed and reallocated register below
   * - A count reaches zero and a cache lookup names the register in that cycle
       or the next
     - None
     - None
     - Not seen at the ports. Every reader of a register is served before its
       last release, so a request that follows the protocol never makes this
       lookup. Later lookups are covered by the row of a reallocated register
   * - A register is freed, allocated again and read through the cache
     - ``corner_stale_cache`` (both), ``collide_free_in_wb`` (both)
     - ``--need-stale``, ``--need-free-in-wb``
     - Every operand against the model. Which source served the read is not
       at the ports, so a hit in the cache is likely but not counted
   * - Mispredict of thread t and a move elimination of t in the second rename
       stage
     - ``corner_mispredict_saturation`` (both), ``collide_counts`` (both)
     - ``--need-mispredict-sat``, ``--need-rn2-kill-moves`` (a group with a
       move killed two or more cycles after acceptance, so it may be in the
       second stage)
     - The model takes none of the killed increments, so a kept increment
       fails the leak check or a later move's count check
   * - Mispredict of thread t in cycle C and rename activity of the other thread
     - ``collide_ckpt_large``
     - ``--need-ckpt-other`` (an id freed by the mispredict shown for the other
       thread within five cycles), ``--need-ckpt-earliest``
     - The checkpoint reuse check, and the other thread's groups against the
       model. The small build has one thread
   * - Two groups back to back want the last free checkpoints or the last
       credit
     - ``collide_ckpt`` (both), ``collide_ckpt_scarce`` (both)
     - ``--need-last-credit`` (two groups in rename, accepted back to back,
       with one unused credit), ``--need-last-ckpt`` (free checkpoints for the
       older group only)
     - A group shown without a credit fails, and so does a checkpoint given
       while live or reused early
   * - Flush or exception of thread t and commits of t
     - ``collide_redirects`` (both)
     - ``--need-exception-commits``
     - The model applies the commits before the copy, and the sources and
       previous mappings of t's later groups are checked against it
   * - Two redirects of different threads
     - ``collide_redirects_large``, ``collide_ckpt_large``
     - ``--need-both-redirects``
     - Each thread's later groups against its own restored map
   * - Resolution and mispredict free the same checkpoint
     - ``collide_ckpt`` (both), ``collide_ckpt_scarce`` (both)
     - ``--need-resolve-mispredicted``
     - No ``CKPT`` bit in the error status, ``CKPT_FREE`` after the drain,
       checkpoint reuse
   * - Two resolutions name the same checkpoint
     - ``collide_ckpt`` (both), ``collide_ckpt_scarce`` (both)
     - ``--need-resolve-twice``
     - As the row above. A double free would also show as an id given twice
   * - Several commits of one cycle write one commit map entry
     - ``collide_redirects`` (both)
     - ``--need-multi-commit-walk`` (such an entry copied by a walk before it
       is written again)
     - The model keeps the youngest, and the groups after the walk are checked
       against it
   * - Results of one cycle for one bank beyond its two write ports
     - ``dr3_one_bank`` (both), ``collide_wb_ports`` (both)
     - ``--need-wb-backpressure``, ``--need-wb-over-ports``
     - Every operand against the model. A dropped result shows as a wrong
       operand or stops progress
   * - A queued result and a new result for one bank
     - None
     - None
     - Nothing to check. They never name the same register, and their order
       is free
   * - A register is freed while its result is in the writeback stage or the
       queue
     - ``collide_free_in_wb`` (both), ``stale_write_queue`` (both),
       ``stale_write_realloc`` (both, the result in the array write register)
     - ``--need-free-in-wb``, ``--need-stale-queue``, ``--need-stale-write``
     - The new value read after the next allocation, no ``WFREE`` bit.
       Whether a queued entry drained or was dropped is not at the ports
       (``reasoning/stale-write-queue``)
   * - Read requests for one tag in one cycle
     - ``collide_ports`` (both), ``collide_ports_fp3`` (both)
     - ``--need-shared-tag`` (slots in a bank with more unhinted reads than
       ports and two tags at most)
     - The read port check
   * - More reads for one bank than its two ports
     - ``collide_ports`` (both), ``retry_bound`` (both)
     - ``--need-retry-priority``, ``--need-timed-retry``
     - The read port check for retried slots, and the retry bound. The
       rotating order among first attempts is not seen at the ports
   * - Bus hint and a result held back by writeback ready
     - ``dr4_bus_hints_small``, ``dr4_bus_hints_held_large``
     - ``--need-hint-held``
     - A slot with an unmatched bus hint that is not replayed fails
   * - Cache insertion and a hit on the victim entry
     - None
     - None
     - Not seen at the ports, because the victim is chosen inside the cache.
       Every operand is checked, so a wrong value would fail any test
   * - Retry of a three-source FP split in a slot that keeps the fills of
       another micro-op
     - ``err_fill_slot`` (both)
     - ``--need-fp3-breach`` (on the small build the old owner then retries
       in the slot that the new owner holds), ``--need-fp3-breach-pair``
       (large)
     - The harness expects no fill for such a retry, and every operand
   * - First attempt of a three-source FP micro-op in a slot whose fill entries
       are held
     - ``err_fill_slot`` (both)
     - ``--need-fp3-breach``
     - ``FILL_SLOT`` in the error status, every operand
   * - Take-over of a slot and a redirect of the owner's thread in the same
       cycle
     - ``collide_takeover_redirect`` (both)
     - ``--need-takeover-redirect`` (a sure breach presented in b with the old
       owner's thread redirected in b+1, when the entries are taken over)
     - ``FILL_SLOT`` in the error status and every operand. The bit is sticky
       and the test's other breaches set it too, so a bit missed on this
       meeting alone would not show. On the small build, and in some cases on
       the large build, the new owner's thread is redirected in the same
       cycle, and whether its fills are kept is not seen at the ports
   * - Redirect of thread t and kept FP fills of t's micro-op
     - ``collide_fills_redirect`` (both)
     - ``--need-redirect-fills``
     - Every operand, the retry limit and the watchdog. The stream has no
       branches, so every owner is squashed, and a surviving owner's refill
       is not reached
   * - Free of a register and a kept FP fill of it, or a fill of it in flight
     - None
     - None (``fill_frees`` is printed)
     - Not reached. A source of a kept fill is freed only after its reader,
       the owner, is served or squashed, and a redirect releases the fills
       before any squash release
   * - FP cache disabled with kept fills
     - ``collide_fills_toggle`` (both)
     - ``--need-toggle-fills`` (the enable cleared over APB every five cycles)
     - Every operand, the retry limit and the watchdog
   * - Queue drain and a read of the draining entry
     - None
     - None
     - Not seen at the ports, because the drain cycle of a queued result is
       inside the block. Every operand is checked
   * - A bank meets the gating rules and is offered for allocation
     - ``dr17_empty_bank_gating`` (both)
     - ``--need-empty-bank-last``
     - The gated-bank invariant
   * - A bank meets the retention rules and a result for it is accepted, in the
       writeback stage or queued
     - ``retention_last_writeback`` (both), ``retention_results_race`` (both)
     - ``--need-entry-result``, ``--need-burst-result``
     - Every operand and the power port rules
   * - Read of a bank in its second or third closing cycle, or of a bank that
       is retained, gated, waking or exiting
     - ``retention_read_race`` (both), ``collide_retained_read`` (both)
     - ``--need-entry-read``, ``--need-retained-reads``
     - The retained read check for integer reads of a retained bank. A read
       served from a gated or waking bank returns scrambled data and fails the
       operand check, and a read that never brings its bank out reaches the
       attempt limit. FP reads of a retained bank and reads in the closing
       cycles are not checked for a replay
   * - Result for a bank that is closing
     - ``retention_results_race`` (both)
     - ``--need-burst-result``
     - Every operand, and the writeback ready rule (no result dropped)
   * - Result for a bank that is retained, gated, waking or exiting
     - ``retention_last_writeback`` (both), ``late_ack`` (both)
     - ``--need-ret-result``, ``--need-wake-result``
     - Every operand and the power port rules
   * - A group waits for registers while a bank of its file is closing for
       gating
     - None
     - None
     - Not seen at the ports. An abandoned gating never raises ``iso``, so
       the closing cycles do not show. ``dr14_one_shortfall`` and
       ``long_miss_checks`` check the wakes that answer a waiting group
   * - An exit cause while a bank is closing for retention
     - ``retention_read_race`` (both), ``retention_last_writeback`` (both)
     - ``--need-entry-read``, ``--need-entry-result``
     - The power port rules and every operand. That the exit starts in the
       first retained cycle is not checked
   * - Gating or retention disabled while banks are gated or retained
     - ``policy_toggle`` (both)
     - ``--need-toggle-gated``, ``--need-toggle-retained``
     - Every bank woken or out of retention after each clear
   * - APB write and a hardware update of one register
     - ``csr_traffic`` (W1C of CKPT against the error, CLEAR and FREEZE
       with a count due), ``measure_long_miss_small`` (CLEAR), the tests with
       ``--power-counters`` (FREEZE), ``policy_toggle`` (both, CTRL)
     - ``--need-csr``
     - Every transfer against the register model of ``csr_traffic``
       (Control block at the top level), the power counters exact, and the
       power rules from the cycle after each CTRL write

Parked groups and FP replay fills
---------------------------------

Two directed tests follow cases of the design review, each on both builds.

``dr12_parked_redirect`` drives one thread into checkpoint stalls so that its
group is parked, and then redirects it. The harness holds every branch
resolution of that thread, so its checkpoints are used up while the other
thread runs a random mix with few branches at full width. When the parked
state has been seen for three cycles the thread gets a mispredict, an
exception or a flush, in turn, one per phase. Resolutions are then let go for
200 cycles before the next phase. A mispredict phase makes the first
correct-path branch of the phase mispredict and names its checkpoint, so the
wrong path behind it also takes checkpoints. The redirect must kill the parked
group with the groups in the rename stages. A group that survives shows up on
the rename output where the model expects none or another group, and every
operand and release is checked as usual. The small build has one thread and
no checkpoint reserve, so there the test is the same without the other
thread. Its stream has 10% branches in place of the branch-heavy one, because
with every resolution held a single thread otherwise runs out of checkpoints
before its mispredicted branch leaves rename, or out of registers before
checkpoints. A phase that sees no parked state within 800 cycles ends without
a redirect and is printed.

The parked state is taken from the ports and the model, never from the
design. The thread's ready is low, its oldest accepted group is at least four
cycles old and has a branch, the checkpoints the model counts live leave it
fewer than its branches (after the other thread's live checkpoints or its
reserve of two, whichever is more), and output credit and registers are
ample. Checkpoints held by a group of the other thread in the second rename
stage are not counted, so the check can miss a parked cycle but never reports
a false one.

``dr11_fp3_fills`` runs full groups of three-source FP micro-ops. Each reads
the registers written by a pair of slots of the group before and one slot of
that pair two groups before. The allocator places a pair of slots in one bank,
and mostly in the same bank from one group to the next, so most micro-ops find
their three sources in one bank. Far more three-source micro-ops wait for
issue than the FP cache has entries, the cache is on, and exceptions now and
then release kept fills. Retries go first, oldest first. The issue model
follows the slot rule of the interface specification:

- A three-source micro-op whose replay is shown in R1 owns the fill entries of
  its FP slot and is retried in that slot.
- No other three-source micro-op is issued in that slot, from the R1 cycle on,
  until the owner is served, or until the cycle after a redirect of its
  thread squashes it. Micro-ops with fewer sources may use the slot meanwhile.

The rule is on in every test but ``err_fill_slot`` (``--fp3-slot-rule 0``
turns it off), because it binds the issue side. Without it, a replayed
three-source micro-op that moves to the other FP slot leaves the first
slot's fill entries held, and the next one-bank three-source micro-op there
is replayed until the retry-bound assertion stops the run.

``dr11_fp3_fills`` retries each replayed micro-op in its slot two cycles after
the issue, and checks the bound of the interface specification: a three-source
micro-op with only FP sources, no bus hint, no closed bank and no redirect of
its thread from the cycle before its first attempt is served within 7
attempts on the large build and 3 on the small build, its first included
(``--fp3-bound``). ``dr11_fp3_fills_every_cycle`` retries in the cycle the
replay is shown, which is the oldest-first issue of the failing case. The
interface gives no bound for such retries, so there the harness limit of 12
attempts applies and the longest series is printed.
``dr11_fp3_fills_cache_off`` is ``dr11_fp3_fills`` with the FP cache
disabled, so the fill entries are the only entries left. On the small build
the enabled cache supplies at least one source of nearly every micro-op, so
few micro-ops need three ports. The small ``dr11_fp3_fills_every_cycle``
therefore clears and sets the FP cache enable over APB every 250 cycles
(``--cache-fp-toggle``) and reads CTRL back after each write. While the cache
is disabled, every micro-op with its three sources in one bank needs three
ports. The small ``dr11_fp3_fills`` keeps the cache enabled and does not
require the back-to-back cover.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Option
     - Test
   * - Full group of the other thread accepted while one thread is parked
       (large), a parked cycle (small)
     - ``--need-parked``
     - ``dr12_parked_redirect``
   * - Mispredict, exception and flush of a thread with its group parked
     - ``--need-parked-mispredict``, ``--need-parked-exception``,
       ``--need-parked-flush``
     - ``dr12_parked_redirect``
   * - First attempt with three different tags in one bank, on every FP slot
     - ``--need-fp3-one-bank``
     - every ``dr11_fp3_fills`` test
   * - Such a micro-op in the cycle its slot's previous owner was served, or
       the next, on every FP slot
     - ``--need-fp3-back-to-back``
     - ``dr11_fp3_fills_cache_off``, ``dr11_fp3_fills_every_cycle``, and on
       the large build ``dr11_fp3_fills``
   * - Such a micro-op replayed and served on a retry
     - ``--need-fp3-fill``
     - every ``dr11_fp3_fills`` test
   * - Owner served after a series of retries two cycles apart in its slot
     - ``--need-fp3-timed``
     - ``dr11_fp3_fills``, ``dr11_fp3_fills_cache_off``
   * - More live three-source micro-ops than FP cache entries
     - ``--need-fp3-full``
     - every ``dr11_fp3_fills`` test

Redirects that do not act and checkpoint waits
----------------------------------------------

A group presented in a cycle is taken and discarded only when a redirect of
the same thread acts in that cycle: an exception, a flush, or a mispredict
that names a checkpoint live for the thread. A mispredict that names a free
checkpoint, or one held by the other thread, only sets ``CKPT``. The model
decides which redirects act (``redirect_acts``), and the harness keeps every
group of a thread beside a mispredict that does not act, the group accepted
in that cycle included. A mispredict of the harness's own branches that the
model finds not live fails the test as a harness fault.

The directed cases present their own groups through the harness
(``--directed``), so that the model checks every renamed group and the issue
side checks every operand of them. Gating and retention are cleared over APB
and the output credit is granted in full before the case starts.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - ``stray_ckpt_same``, ``stray_ckpt_next``, ``stray_ckpt_second`` (both)
     - Cycle C: a thread 0 group with one slot writing x4, ready high. Cycle
       C, C+1 or C+2: a mispredict of thread 0 naming checkpoint 0, which is
       free
     - The group shown in C+3, ``irq`` low before and high from three cycles
       after the mispredict, ``rn_in_ready[0]`` high from C+1 to C+6,
       ``CKPT_FREE`` unchanged, ``ERR_STATUS`` exactly ``CKPT`` after the
       drain. In C+4 a group reads x4 and writes it again, and in C+8 a group
       reads the registers it wrote, each shown three cycles later with the
       tags of the model
   * - ``stray_ckpt_held_same``, ``stray_ckpt_held_next``,
       ``stray_ckpt_held_second`` (large)
     - As above, with the checkpoint held by a thread 1 branch whose
       resolution is held until the case ends
     - As above, with ``CKPT_FREE`` one below ``NUM_CKPTS``
   * - ``stray_ckpt_traffic`` (both)
     - A random mix with mispredicts, exceptions and flushes, and in each
       cycle a 2% chance per thread of a mispredict naming a checkpoint that
       is surely free (none live in the model, no group with a branch inside
       rename, no redirect in the two cycles before) or, on the large build,
       one live for the other thread and not resolved in that cycle
     - Every group and operand as the model gives it, ``ERR_STATUS`` exactly
       ``CKPT``
   * - ``ckpt_wait_other`` (large)
     - Thread 0 renames groups of two branches, resolutions held, until it
       holds ``NUM_CKPTS - CKPT_RESERVE`` (14) checkpoints, then presents a
       group with one branch. From two cycles after its acceptance thread 1
       presents a full group in every cycle in which ``rn_in_ready[1]`` is
       high, 30 groups with a branch in groups 5 and 17. Thread 0's
       resolutions are then let go
     - ``rn_in_ready[1]`` high in every cycle of the 30 groups, each shown
       three cycles after its acceptance, thread 0's group not shown before
       its first resolution R, and shown from R+3 on and within 16 cycles of
       that (a bound of the test, the specification gives none)
   * - ``ckpt_passed_meet`` (large)
     - Eight rounds of 160 cycles. Thread 0 keeps one or two checkpoints and
       presents a group with two branches every 10 cycles, each followed by a
       branch-free group. Thread 1 presents a group with one branch in every
       cycle it is ready, in some rounds with a branch-free group every
       second to fourth. The testbench resolves thread 1's oldest checkpoint
       whenever fewer than 1 to 4 are free in the model, and thread 0's 12
       cycles after they are shown
     - Every group shown once and in its thread's order. No output cycle
       empty while one thread's oldest group has its checkpoints, a credit
       and 16 free integer registers in the model, and the other thread's
       oldest group is short of checkpoints. A group
       with branches leaves the first stage after at most 4 other cycles in
       which its checkpoints were open to it (a bound of the test, the
       specification gives none). No lost first-stage cycle (below), and
       in particular no empty output cycle in which both oldest groups are
       covered by their own offers, one's branches would leave the other
       short, and a credit is held. The meeting is counted on the ports: a
       group shown with checkpoints, then an empty output cycle, while the
       other thread's oldest group was covered in the first of the two
       stage cycles and short in the second. Meetings, turn waits and
       contests (first-stage cycles in which the takeable checkpoints cover
       either oldest group alone but not both) together must be reached at
       least once (36 contests and no meeting or turn wait on the seed of
       the list)
   * - ``ckpt_turn_credit_d0`` to ``ckpt_turn_credit_d7`` (large), one test
       per d
     - Credit returns held from the start. Thread 0 renames five groups of
       two branches and one of one branch (11 checkpoints), then thread 1
       one group of two branches (2), so 3 are free and thread 0 holds the
       turn. ``CKPT_FREE`` is read. Branch-free groups of thread 0 take the
       credits left until none is held and the block is empty. Thread 0
       presents a group of two branches in cycle A and thread 1 one in A+1.
       Both wait in the first rename stage from A+2. A credit is returned in
       R = A+2+d and in every cycle after it. Twelve
       cycles after the first of the two groups is shown, the testbench
       resolves one of thread 0's first checkpoints in cycle C
     - ``CKPT_FREE`` reads 3. The first of the two groups, of either
       thread, shown in R+3 with both branch slots holding checkpoints, and
       15 checkpoints then live in the model. The other group not shown
       before C, and shown in C+4 with both checkpoints. Every group and
       operand as the model gives it, and the leak check
   * - ``ckpt_turn_resolve_d0`` to ``ckpt_turn_resolve_d7`` (large), one
       test per d
     - Credit returns held from the start. Thread 1 renames a group of two
       branches and one of one branch (checkpoint K), then thread 0 five
       groups of two branches and one of one (11), so 2 are free and thread
       1 holds the turn. ``CKPT_FREE`` is read. Branch-free groups of
       thread 0 take the credits left. Thread 0 presents a group of two
       branches in cycle A, and thread 1 one in A+1 and a group of one
       branch in A+2. In R = A+3+d K is resolved and a credit is returned,
       and a credit in every cycle after it. From R+10 every checkpoint
       goes back
     - ``CKPT_FREE`` reads 2. A group of two branches, of either thread,
       shown in R+3. When it is thread 1's, thread 1's group of one branch
       shown in R+4, because K covers it in R+2 and does not cover thread
       0's group. No lost first-stage cycle
   * - ``ckpt_contest_traffic`` (large, two seeds)
     - 4,000 cycles in which both threads present groups of 1 to 8 slots
       with up to two branches and no destinations whenever they are ready,
       in turn when both are. A credit is returned whenever fewer than 15
       are outstanding, and one live checkpoint is resolved in 45% of the
       cycles
     - No lost first-stage cycle. At least 100 first-stage cycles with a
       group of each thread whose takeable checkpoints cover either group
       alone but not both, counted on the ``COVER directed`` line with the
       cycles judged and the covered ones

``ckpt_passed_meet`` keeps its own account of the checkpoints from the
ports. A checkpoint shown with a group in cycle S was reserved when the group
left the first stage in S-2 and is taken from S-1, and one resolved in C can
be taken again from C+2. A group of a thread can take k of them when the free
count less k still covers the reserve owed to the other thread,
``CKPT_RESERVE`` less what that thread holds.

The same account judges every first-stage cycle of ``ckpt_passed_meet``,
``ckpt_turn_resolve`` and ``ckpt_contest_traffic``. A thread's oldest group
that is not yet shown and was accepted before the cycle is waiting in it. The
cycle is lost when a waiting group is covered by the checkpoints its thread
can take, a credit is held at the start of the cycle, the model has 16 free
registers of each class for a group with destinations, and no group is shown
two cycles later. Covering one of two contending groups is enough, because
rename sustains one group per cycle. Each test prints its first lost cycles on
``LOST`` lines. The turn is checked where the ports decide it: in a contest
in which both groups have credit and registers, and a group of thread u
reserved checkpoints in the cycle before, the group that enters must be the
other thread's (``turn_checks`` and ``turn_wrong`` on the ``COVER directed``
line).

``ckpt_turn_credit`` takes its cycles from the Rename bus and Renamed groups
sections of the interface. A group accepted in cycle C is shown in C+3 at the
earliest, and it takes its credit when it enters the second rename stage, so
an unstalled group enters that stage in C+1 and a group that enters it in X
is shown in X+2. A credit returned in R can be taken from R+1, so with both
groups waiting only for credit one of them enters the second stage in R+1
and is shown in R+3. The turn decides which one. Only the group of the
thread that does not hold the turn waits a cycle, so one group enters in R+1
in either case. A resolution in C frees its checkpoint for groups from
C+2, and with credit held the group left waiting enters the second stage in
C+2 and is shown in C+4.

The random test needs, with ``--need-strays 10``, ten mispredicts of each
kind on the ``COVER stray_mispredicts`` line: a free checkpoint, one held by
the other thread (large), one beside a group of the thread accepted in the
same cycle, and one with groups of the thread inside rename.

Move count limit behind a copy
------------------------------

A move whose source 0 maps to a register allocated earlier in the same group
checks the count of that register, which is its allocation plus the
eliminations onto it so far in the group. The directed case
``--directed move-limit`` fills a root register to the count limit and then
presents one full group led by a move from the root, with the rest of the
group moving that move's destination on. Thread 0 runs alone, gating and
retention are cleared over APB, and there are no mispredicts or exceptions.
The case judges each slot from the rule on its own, beside the model, and
prints its stimulus, expectation and result on ``CASE`` lines.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - ``move_limit_fan`` (both)
     - Commits held. ``add x9,x3,x4``, then ``mv x10,x9`` to ``mv x15,x9``
       (one group on the large build, two on the small). Then one full
       group: ``mv x1,x9`` in slot 0 and ``mv xk,x1`` in slot k-1 for k = 2
       to ``RN_WIDTH``
     - The root's moves eliminated onto its tag (count 7). Slot 0 a copy
       with a new register. On the large build slots 1 to 6 are eliminated
       onto that register (count 7) and slot 7 is a copy with a new
       register. On the small build slots 1 to 3 are eliminated
   * - ``move_limit_chain`` (both)
     - As above, with slot k reading the destination of slot k-1
       (``mv x2,x1``, ``mv x3,x2`` and so on)
     - As above
   * - ``move_limit_fan_seven`` (large)
     - As ``move_limit_fan``, with a group of seven slots
       (``--limit-slots 7``)
     - Slot 0 a copy, slots 1 to 6 eliminated onto its register, which
       reaches the limit with no slot past it
   * - Both, after the group
     - Commits let go. Three phases of 24 full groups of new writes to x16
       to x23, with readers of every register of the case after every fourth
       group. The second phase starts by overwriting half of the case's
       registers and the third the rest, x9 last
     - Every operand as the model gives it, no new tag with a nonzero
       count, and the leak and count checks of the drain

Bank power
----------

The harness models the power switches and the long-miss stalls, and checks
the power ports against the interface specification in every cycle. The
expected states come from the harness's own record of the ports and from the
model's owner and count of every register, never from the design.

Switch model. Each acknowledge follows its enable with a delay drawn again for
every change, 0 or 1 cycle by default and up to 6 cycles in the slow mode
(``--ack-slow``). It changes while the clock is low, half a cycle away from
either edge, and stays high while the enable is high. When the enable changes
back before the acknowledge has followed, the pending change is dropped.
The transport mode (``--ack-transport N``) models a slow switch that finishes
every change it was given: the acknowledge is the enable delayed by N cycles,
so an enable that falls and rises again within N cycles still turns the
supply off and on, and the arrays are scrambled while the acknowledge is low.

Long-miss stall. A test names a thread, a start, a length and a count of
stalls. During a stall ``lm_stall`` of the thread is high, the reorder buffer
model commits nothing of the thread, and the oldest micro-op of the thread
still waiting for its result is the missing load, whose result is held until
the stall ends (or a set number of cycles earlier). Decode stops for the
thread once it holds a set number of micro-ops, so its later micro-ops keep
their registers, execute and write back while the load waits. Options slow
the thread's issue or send its results in bursts. Tests write GATE_DELAY,
RET_IDLE and GATE_HEADROOM over APB before traffic where they need other
values than the reset ones, and can clear and set GATE_EN and RET_EN under
traffic.

Capacity floors. The harness keeps its own copy of the four floor registers
(FLOOR_INT, FLOOR_FP, FLOOR_INT_LM, FLOOR_FP_LM). They start from the reset
values of the register map after every reset, and every APB write that
completes, from any part of the testbench, updates the copy from the cycle
after its access phase, byte lanes as the strobes give them. A write that
leaves the gating floor less than two above the wake floor must be answered
with ``PSLVERR`` and keeps the old value, and a test fails when the block
answers otherwise. Floors are written before traffic with ``--floor-int``,
``--floor-fp``, ``--floor-int-lm`` and ``--floor-fp-lm`` (gate and wake
floor), or ``--floors-lowest`` for the lowest legal pair (2 and 0) in all
four, and rewritten under traffic with ``--floor-toggle N``, which writes one
register every N cycles, one write in four a refused pair, and reads it back.
The harness also compares its reset values with the floor constants of the
build and fails when they differ, so a retuned long-miss pair cannot leave the
checks on old values.

The floors of a decision in cycle X are those of the pair in force, the
long-miss pair when any ``lm_stall`` bit was high in X-2 and the normal pair
otherwise, with the register values that the units saw in X-1, so a write
whose access phase is in A counts from the decisions of A+2, as the interface
gives them.

Checks in every cycle, each bank of each file:

- In reset and in the first cycle after it, ``switch_en`` and ``ret`` are low
  and ``iso`` is high, because reset drops every enable and each bank powers
  up through a wake.
- ``switch_en`` rises only when the acknowledge was low three cycles before,
  after a reset too (four-phase handshake). With the transport switch, a bank
  is never out of isolation while its acknowledge is low.
- ``iso`` is high in the cycle before ``switch_en`` falls and in every cycle
  with ``switch_en`` low. ``switch_en`` rises only with ``iso`` high.
- ``ret`` is high only with ``iso`` and ``switch_en`` high, rises only after a
  cycle with ``iso`` high, and is low in the cycle before ``iso`` falls.
- When ``iso`` falls, the acknowledge and the enable were high in each of the
  three cycles before (two synchronizer flops and the output flop).
- A wake lasts ``max(4, D+3)`` cycles from the rise of ``switch_en`` to the
  first cycle with ``iso`` low, where D is the acknowledge delay, and an exit
  lasts one cycle from the fall of ``ret``. A wake or exit is never followed
  by a new entry before it completes.
- A bank with ``switch_en`` low holds no register that the model counts live,
  and a new destination tag is never in a bank that is switched off or
  retained, except a bank taken back before its acknowledge fell, until its
  ``switch_en`` rises in the third cycle after the acknowledge falls.
- A bank enters retention with live registers of at most one thread, which
  had ``lm_stall`` high in one of the eight cycles before ``ret`` rose, and
  ``ret`` falls within three cycles of the bank losing its stalled owner.
- From 16 cycles plus the largest acknowledge delay after GATE_EN is cleared,
  every ``switch_en`` is high, after RET_EN is cleared every ``ret`` is low, and
  with both cleared every ``iso`` is low.
- BANK_STATE_INT and BANK_STATE_FP, read at random times, hold codes that fit
  the ports of the setup cycle as the state table gives them. A bank taken
  back with ``switch_en`` low may read waking until its ``switch_en`` rises,
  in the third cycle after its acknowledge falls. A test with
  state reads makes the integer read the first access after every reset, with
  its setup phase in the first cycle after reset, and expects every bank
  gated. The harness recognizes that cycle by the cycles counted since the
  reset, never by the start of traffic, which comes later when a test writes
  registers first.
- The gated, retained and wake counters read over APB equal the counts taken
  at the ports over the cycles from the CLEAR access phase (or the first cycle
  after reset) to the cycle before the FREEZE access phase, leaving out frozen
  cycles. Every power test freezes and reads them at the end of the test, and
  the long-miss test also over its first stall.
- With ``--check-wakes``, wakes, gate decisions, retention entries and the
  answer to a group short of registers are checked against the two figures
  of the interface (free registers and spare capacity) and the floors in
  force, rebuilt for each file from the model in the base cycle. The rules and
  the quantities that the ports do not show are given below.

The figures of a base cycle v are counted over the banks on or waking in v.
A bank whose ``iso`` rises in v+1 to v+3 was decided for gating or retention
by v and is left out as closing. A bank leaving retention is offered, so it is
counted only where that can make a check fail less often. The quantities are
taken as follows:

- A bank's free registers are its registers whose model count is zero in v,
  with the new tags of the group shown in v counted live. A register
  released in X keeps its count until the end of X+1, so it is still live
  in X+1 and free from X+2.
- Held candidates are not on the ports. In v they are the candidates of the
  group in the second rename stage (shown in v+1) and of the group shown in v,
  whose events reach the allocator in v+1. The new tags of the group shown in
  v+1 are held candidates of known banks and are taken off f. The new tags of
  the group shown in v are live already and are not taken off twice.
- A destination of either group that took no new tag (an eliminated move or
  a zero idiom), and the destinations of the oldest group of a thread that a
  redirect in v kills two or more cycles after it was accepted, may be held
  candidates of unknown bank. Each can lower the spare capacity by at most
  one.
- The spare capacity also takes out the candidates of the offer made in v,
  which are not on the ports. The group shown in v+2 was in the first rename
  stage in v and took its new tags from that offer, so they are taken off
  their banks in every figure. The rest of the offer is unknown. The low
  figures place the rest of a full offer (the rename width, at most two per
  bank, only in offered banks) where it lowers the spare capacity most, and
  the high figures assume no more was offered. Whether the block takes out an
  offer in a cycle with no group in the first rename stage is not stated, and
  the low figures assume it may.
- A gating bank that a wake takes back is offered from the decision, but the
  ports show it only when its ``switch_en`` rises or, if it never fell, when
  its ``iso`` falls. A bank that is isolated by a gating entry in v, is not
  yet gated for the manager (``switch_en`` low and the acknowledge low in
  v-4 to v-2), and shows such a rise or fall within 12 cycles without
  entering retention may have been taken back in v. The high figures count
  it as offered and the low figures do not. A ``switch_en`` rise of a bank
  that was not yet gated in the cycle before is counted as a take-back, and
  its wake may have been decided in any cycle from its gating entry on.

Every such doubt is resolved so that the check can only fail when the
interface's rule is broken. The wake checks use the low figures (each
candidate of unknown bank held and taking one from the spare capacity, banks
leaving retention left out), and the gate check uses the high figures (none
of them held, banks leaving retention counted). A gate decision that is
abandoned does not show at the ports, so the high figures count such a bank
as on, and the low figures leave out every bank whose gating the rule
allowed in one of the three cycles before the base. The
rules, for a gated bank whose ``switch_en`` rises in C (wake decided in
Y = C-1, base cycle C-2):

- The wake must answer a shortfall or a waiting group. A shortfall is free
  registers below GATE_HEADROOM or spare capacity below the wake floor in
  force in C-2, with no gate, retention, wake or exit decision of the file in
  C-2 (an ``iso`` rise in C+2, a ``switch_en`` rise or a ``ret`` fall in
  C-1). A waiting group is a group accepted before C-2 that is neither shown
  in C-1 or C nor killed before C-2. Whether it waited for registers, credit
  or checkpoints is not on the ports, so any such group counts. A bank taken
  back from its gating handshake passes when any base cycle from five cycles
  before its gating ``iso`` rise (at most 12 before C-2) to C-2 has a
  shortfall or a waiting group.
- The banks of the file whose ``switch_en`` rises in C, take-backs left out,
  are at most k, the smallest number for which the free registers plus k bank
  sizes reach GATE_HEADROOM and the spare capacity plus 2k reaches the wake
  floor in force (all banks with ``switch_en`` low in C-1 if no k does). With
  a decision in C-2 and no waiting group none may start. With a waiting group
  as many may start as cover, at two registers each, the largest shortfall it
  can have (its need less the low group capacity), and at least one. A group
  killed in C-2 was still in the first rename stage then, so its need counts
  as well. That they are the lowest-numbered gated banks is not checked,
  because a bank still closing its switch cannot be told from a gated one at
  the ports.
- Shortfall wake. When the youngest group accepted before C-2 is the only one
  in the first rename stage in C-2 (not shown in C), credit, checkpoints, a
  walk or a redirect cannot hold it, and its register need in a class exceeds
  the high group capacity of C-2 (offered banks, the sum of each bank's free
  registers less its held candidates capped at two), the group is short by
  at least the difference. Unless the file had a decision in C-2, the
  decision of C-1 must bring back banks that cover that shortfall at two
  registers each, or every bank not offered that has free registers: a
  ``switch_en`` rise or ``ret`` fall in C, or a gating bank whose
  ``switch_en`` rises or ``iso`` falls in C to C+8. A bank with no free
  register in C-2 is not counted among those. When the decision brings back
  no more banks than the shortfall needs, it must not wake a gated bank
  while a bank in its gating handshake is left (``iso`` raised by a gating
  entry in C to C+2, or isolated with ``switch_en`` high or the acknowledge
  still high in C-3), nor bring a retained or closing bank back while a
  gating or gated bank is left, nor one with one free register in C-2 while
  one with two or more is left. The retained and closing banks with exactly
  one free register in C-2 share one rank, so when the decision brings back
  one of them, it must bring back every other that is surely retained or
  closing. A surely retained or closing bank with no free register in C-2
  takes no rank, and the decision must not bring it back at all. A bank
  may leave retention for a cause of its own, and is then not taken as
  brought back by the shortfall: a read or a result for it in the 12 cycles
  before the decision (a replay), its stalled owner gone (the owner's
  ``lm_stall`` bit low in C-4 to C, or its live registers no longer owned by
  one thread when the check is made), or retention disabled or its policy
  written less than 24 cycles before the decision. These checks are made in
  C+10, so that take-backs show. Each decision with a full bank checked
  counts in ``full_checks``, and those that also brought back every bank
  with a rank in ``full_checks_reached``, on the ``COVER ret_checks`` line.
- A bank closing for retention in C-1 ranks with the retained banks. It shows
  as such when its ``ret`` rises in C to C+3. An entry that raised ``iso``
  with ``switch_en`` high and lowered it again without ``ret`` was a gating
  when the bank was empty in the cycle before its decision, and a retention
  entry abandoned in its last closing cycle otherwise. A retention entry
  abandoned before ``iso`` rises does not show at the ports. A bank that is on
  in C-1 may be such an entry when retention is enabled, a ``lm_stall`` bit
  was high in C-5 to C-3, the bank held live registers in C-2 and no thread
  that was not stalled owns it when the check is made. Each such bank lowers
  the banks wanted by one, as a closing gating does, and is left out of the
  order.
- Both checks are made in C+2, so that an entry decided in C-2 shows. A wake
  followed by a reset within those two cycles is not judged, and these are
  counted apart. Wakes within 12 cycles of a read or a result for the bank
  are left to the replay checks.

A bank whose ``switch_en`` falls in E was decided for gating in X = E-5. The
free registers of X-1 less one bank size must reach GATE_HEADROOM, and the
spare capacity of X-1 less two must reach the gating floor in force. A bank
whose ``ret`` rises in R was decided for retention in X = R-5, and the spare
capacity of X-1 over the other banks must reach the gating floor in force.
Both use the high figures.

A retention entry that raises ``iso`` for one cycle and lowers it again
without ``ret`` or a change of ``switch_en`` was abandoned at its isolation
step. A gating bank taken back with ``switch_en`` high keeps ``iso`` high
through its wake, so it never shows a one-cycle pulse, and the test tells
the two apart by the pulse length alone, whatever registers the bank holds.
The rules allow that only for a shortfall wake, so a group
must have waited in the first rename stage in one of the cycles X to X+3,
or for a held candidate, so a new tag in the bank must show in X+1 to X+6.
Otherwise the test fails. Every test makes this check, and counts such
entries apart (``POWER ... abandoned after iso``). An abandoned entry has no
cycle with ``ret`` high, so it adds no retained bank-cycle to the figures or
to the counter comparison, and it is not a bank wake (interface, Counters),
while a gating bank taken back with ``switch_en`` high is.

Every operand is still checked against the model, so a value lost in a gated,
retained or waking bank, or a result dropped by the queue, fails the test.

Measurements. A group is covered in a cycle when its thread is not held by
a walk, a redirect in the four cycles before or the stall model, the output
credit exceeds the groups in rename by one, the free checkpoints (less the
reserve of the other thread) cover its branches, and the model's free
registers of each class, in every bank whatever its power state and less the
destinations of the groups in rename, cover its destinations that are not
zero idioms. A register freed in the last three cycles is not counted,
because the block offers it from the second cycle after its release and its
ready is registered. Tests that measure form a thread's next group before it
is presented, so its need is known.

A cycle counts for the rename figure when a group waits at the input, the
output has credit, a checkpoint is free for each branch, and the free
registers that one group can take under the two-per-bank rule cover the
group's need. That is the sum, over the banks offered in the cycle after
(when the group is in the first rename stage), of each bank's free registers
less the new tags of the groups ahead of it in rename, capped at two. The
banks of those new tags show on the output a cycle or two later, so the
cycle is counted then. A bank whose ``iso`` rises up to three cycles after
that cycle was decided for an entry and is not counted. A group ahead that a
redirect kills holds nothing, and a destination ahead that took no new tag is
taken off no bank, so the figure counts a cycle whenever the block could have
covered the group. Covered cycles that this rule leaves out are printed
(``rename_short_by_two_per_bank``).

- Rename rate. The cycles after the warm-up in which a covered group waits
  are counted, except cycles in which decode sat idle with a ready covered
  thread. The figure is the micro-ops accepted in those cycles over the
  counted cycles, against the rename width (8 large, 4 small), and the
  counted cycles with the ready of every covered thread low are printed with
  it. It is measured with GATE_EN and RET_EN cleared over APB
  (``measure_rename``) and with the reset policy (``measure_rename_gating``).
  The test fails when the target is missed or no cycle was counted.
- Operand share and replays. The share counts operands read. An operand is
  read for each requested operand of a slot that was not replayed, other than
  ``ZERO_TAG``, with execution-hinted operands included, as the integer bypass
  counter counts them. The bypass, cache and queue deliveries come from the
  block's counters over APB, and the operands read are the requested operands
  of the counters less the ``ZERO_TAG`` requests and the operands of replayed
  slots, which the harness counts. The share is judged against at least 60%.
  Replays are the replayed slots of the counters less those with an unmatched
  bus hint, per micro-op issued for the first time, against under 2%. The
  harness counts the requests, bypass deliveries and replayed slots itself,
  and the test fails when they differ from the counters. Requests stop at the
  end of the traffic until FREEZE is written, so both counts cover the same
  requests. The share of array port reads plus deliveries, where reads of one
  tag share a port, is printed beside it
  (``bypass_cache_queue_share_of_port_reads``) and is not judged.
- Read mix. The tests print the issues per cycle and the share of operands
  produced within three cycles, over the traffic cycles after the warm-up
  (50 cycles from reset by default), without the drain. Every issue attempt
  counts as an issue, the retries of replayed micro-ops included, and a
  micro-op with nothing to read takes no slot and is not counted. The tests
  that judge the mix issue integer micro-ops only. An operand is near when
  its producer's result was accepted three cycles or less before R0, and a
  bus-hinted operand is always near. Execution-hinted and ``ZERO_TAG``
  operands are left out of both counts. We take the requirements' mix (6
  issues per cycle) as met when those cycles average at least 98% of the
  integer issue slots (5.88 large, 2.94 small) and at least half of the
  operands are near. A full-rate stream still loses slots to the pipeline
  fill at the window edges, so it never averages every slot. A test with
  ``--need-read-mix`` fails when its traffic falls short. The random
  one-thread mix of the large build does not fill six slots, so
  ``measure_read_1t_large`` is a further figure, and
  ``measure_read_1t_mix`` runs it with full groups and short latencies
  against the mix.
- ``measure_read_1t_small`` runs with execution latencies of 0 to 3 cycles
  (``--lat-min 0``), so that its traffic reaches the mix.
- Three-groups-back reads (``--gen three-back``). One thread runs integer
  micro-ops only, with the reset policy, full groups, credit returned a cycle
  after each group (``--credit-delay 1``), no writeback hold, no commit stall
  and execution latencies of 0 or 1 cycle. Of the operands whose producer is
  on the bus, 70% carry the bus hint and 5% the execution hint
  (``--bus-exec-hint``), and the rest wait a cycle. Seven micro-ops first
  write x25 to x31. Then micro-op i writes x(1 + i mod 24), reads the result
  of the micro-op three groups before it and reads x(25 + i mod 7). In
  ``measure_read_three_back_rewrite16`` and
  ``measure_read_three_back_rewrite48`` one micro-op in 16 or 48 writes the
  next of x25 to x31 instead (``--old-rewrite``). The large build issues in
  six slots and the small build in three, over 4,000 cycles.
- Deep issue window. The ``measure_read_three_back_deep`` tests run the same
  stream with at most 160 micro-ops of the thread between acceptance and
  commit (``--inflight-max``). Decode presents a group only when all of it
  fits under that limit. The issue model picks among the micro-ops whose
  operands are ready in random order (``--issue-order random``) rather than
  oldest first. The counters are cleared 300 cycles into the traffic
  (``--count-from``) and frozen 3,000 cycles after the clear
  (``--count-cycles``). Requests stop while the counts settle and the clear
  is written, and the harness tallies, the read mix and the in-flight figures
  start again in the cycle that requests resume. The tests print the mean
  and largest number of micro-ops in flight over those cycles
  (``uops_in_flight_mean``, ``uops_in_flight_max``), and so do the other
  tests that measure reads, where only the free registers bound the window.
  The small build has 160 integer registers, so its free registers keep it
  under the limit.
- Long-miss figure. The share of integer bank-cycles with ``switch_en`` low or
  ``ret`` high over the first stall of the test, with the mean and largest
  integer occupancy of the model over the same cycles. It is only taken as a
  target result while the occupancy stays under half, and the large build
  caps the running thread at 64 micro-ops in flight for it
  (``--run-inflight``). The test fails when the target is missed. The floors
  keep their reset values, so the long-miss pair is in force over the stall.
  Beside it the large build prints the running thread's rename over the
  stall, as micro-ops per cycle of the window and per counted cycle in it.
  The small build has one thread and prints that figure as not applicable.
- Wake stall. See the wake stall section below. The longest run is printed by every test
  (``POWER wake stall longest``), and the tests that measure power also print
  it as a figure against the four-cycle target.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked beyond the rules above
   * - ``measure_read_three_back_deep``
     - Three-groups-back stream, x25 to x31 written once, at most 160
       micro-ops in flight, random issue order, counters cleared at 300
       cycles and frozen 3,000 cycles later
     - Share of at least 60%, replays under 2% and the read mix, over the
       cycles between the clear and the freeze
   * - ``measure_read_three_back_deep_rewrite16``,
       ``measure_read_three_back_deep_rewrite48``
     - The same with one micro-op in 16 or 48 rewriting the next of x25 to
       x31 (``--old-rewrite``)
     - As ``measure_read_three_back_deep``
   * - ``measure_long_miss``
     - Large: thread 1 stalls for 6,000 cycles while thread 0 runs with at
       most 64 micro-ops in flight. Small: thread 0 stalls with nothing else
       running. Reset thresholds
     - At least 40% of integer bank-cycles gated or retained with the
       occupancy under half throughout, longest wake stall, counters against
       the ports over the stall and at the end. ``long_miss_checks`` runs the
       same stimulus with the wake and gate checks (``--check-wakes``)
   * - ``wake_latency``, ``wake_latency_slow``
     - Commit holds that fill and empty the banks, GATE_DELAY 16, acknowledge
       within one cycle or up to six
     - Wake length, longest wake stall. The four-cycle target applies to
       ``wake_latency`` only, and ``wake_latency_slow`` prints its wake stall
       as a separate figure
   * - ``forced_alloc_gated_bank``
     - GATE_HEADROOM 0 and GATE_DELAY 4 with commit holds, so a group needs a
       gated bank while the powered banks are short
     - Allocation into a bank woken while the powered banks had less than a
       group's worth of free registers
   * - ``retention_last_writeback``
     - RET_IDLE 2, long and varied latencies, the missing result arrives
       before the stall ends
     - Result accepted in the six cycles before ``ret`` rises, result for a
       retained bank
   * - ``retention_read_race``
     - RET_IDLE 3, the stalled thread issues rarely, register caches off
     - Read issued in the six cycles before ``ret`` rises
   * - ``retention_results_race``
     - RET_IDLE 6, the stalled thread's results sent in bursts every nine
       cycles. On the large build the running thread writes one register
       class only (``--mix-fp0``, ``--mix-fp1``), so every live bank of the
       other class belongs to the stalled thread alone. The small build runs
       the stalled thread alone. The testbench predicts from the retention
       rules the cycle in which such a bank's retention is decided and holds
       decode for a few cycles before it so that no group waits on the bank
       (``--lm-burst-aim``). The prediction counts every read without an
       execution hint as an array read, because the ports do not show which
       reads the register cache served, so it can be late by several cycles.
       It can also be early when a rule it does not follow holds the bank
       back. The prediction therefore releases nothing itself. From the
       predicted cycle the testbench reads the file's BANK_STATE register,
       one read at a time, and releases the bank's held results together in
       the second cycle after the setup cycle of a read that shows the bank
       closing (code 4 while the ports show it on), which is three or four
       cycles after the decision. When no read shows the entry, they go out
       in the cycle ``iso`` rises. Results are not aimed at the first or
       second cycle after the decision. The prediction includes the
       capacity test, with the spare capacity of the other offered banks
       less the lower-numbered banks of the stalled thread due by the same
       cycle. Every array write is
       counted in the cycle the write register writes the bank. A retained
       bank with held results gets one of them, which brings it out so that
       its next entry can be aimed. The large integer variant writes integer
       results on the stalled thread only, and ``retention_results_race_fp``
       does the same for FP.
     - Results bunched on one bank around a retention entry
   * - ``late_ack``
     - Acknowledge up to six cycles late, forced allocations as above.
       Micro-ops that write a waking bank issue first and take the shortest
       latency (``--wake-result-aim``), so their results can come three
       cycles after their group, before a late acknowledge ends the wake.
       A wake decided in Y offers the bank from Y+1 and its first new tag
       shows in Y+3, so both builds need acknowledges at least three cycles
       late (``--ack-rise-min 3``) and full integer groups with ready sources
       and short latency to reach the cover points. The small build runs at
       the lowest floors (``--floors 2,0``), because under the normal pair
       most wakes come ahead of demand and take few allocations
     - Allocation into a bank whose acknowledge is low, result for a waking
       bank, slow wake length
   * - ``policy_toggle``
     - GATE_EN and RET_EN cleared and set every 230 cycles under traffic and
       stalls
     - Every bank woken or out of retention after each clear
   * - ``reset_under_gating``
     - Resets taken in turn while a bank is gated, waking or retained, slow
       acknowledge, an APB read and traffic in the first cycle after each
     - Every bank gated in and just after reset, then woken, bank state read
       in the first cycle after each reset
   * - ``dr13_reset_slow_switch``
     - Transport switch with 8 cycles on both edges, GATE_DELAY 8, commit
       holds, six resets in traffic taken in turn while a switch is turning
       off (enable low, acknowledge high) and turning on (enable high,
       acknowledge low), a state read and traffic in the first cycle after
       each
     - Enable rises only after the acknowledge read low, no bank out of
       isolation with its acknowledge low, every operand checked. Cover
       points: a reset with a switch turning off, an enable rising after a
       reset
   * - ``dr14_one_shortfall``
     - GATE_DELAY 8 and commit holds, so banks are gated while commits run
       and a hold creates a shortfall of headroom and capacity
     - Every wake of a gated bank answers a shortfall of free registers or
       spare capacity, or a waiting group, and every gate decision leaves
       both figures at their floors. The most banks of one file that start
       waking within one wake time is printed

Wake stalls
~~~~~~~~~~~

A cycle counts as a wake stall when all of these hold, each taken from the
ports and the model:

- Rename takes no group in the cycle, and a thread has a group at the input
  with its ``rn_in_ready`` low. The thread is not in a walk and had no
  redirect in the four cycles before. A cycle in which the other thread's
  group is accepted is not a stall.
- The group in the first rename stage is found from the cycles in which the
  groups in rename were accepted and shown (see below). Output credit left
  after the groups ahead of it covers it, and so do the free checkpoints less
  the branches of the groups ahead and the reserve of the other thread.
- The model's free registers of each class it writes, in all banks and less
  the new tags of the groups ahead of it, cover its destinations that are
  not zero idioms, so a wait for registers is never taken for a wake stall.
- In a class it writes, the offer falls short. The offered banks are those
  with ``switch_en`` high and ``ret`` low whose ``iso`` is low or which are
  waking or leaving retention, less the banks whose ``iso`` rises in the
  three cycles after, which were closing for gating or retention. Each
  offered bank gives its free registers less the new tags that the groups
  ahead took from it, capped at two, and the sum is fewer than the group's
  destinations.
- In that class a bank that is not offered (gated, closing, or retained) has
  free registers left after the groups ahead, so a wake or an exit would
  cover the group.
- No class it writes falls short with every bank that has free registers
  offered. Such a class holds the group whatever the power manager does,
  because nothing can be woken for it.

Groups pass the first rename stage one at a time, in the order they were
accepted, and the second stage never stalls, so a group shown in C left the
first stage in C-2. In a cycle X the groups shown in X+1 are in the second
stage and are the groups ahead. The oldest group accepted before X that is
not shown by X+1 is in the first stage, and the groups accepted after it wait
behind it and take nothing from the offer. The verdict of a cycle is
therefore given once every group in rename in it has shown or been killed
(or 64 cycles later, when a group still in rename counts as shown after
that), in cycle order, as for the rename figure. Where the ports leave it
open, every group that may have been in the first stage is judged, and the
cycle is a wake stall only if it is one for each of them:

- A group killed in X at least two cycles after it was accepted may have
  been in the second stage, with the next group in the first, or in the
  first stage itself, when no group shows in X+1. A group lost to a reset
  is taken as killed in X.
- A group accepted later that shows before the first-stage group leaves
  overtook it while it was parked for checkpoints, so it may have held the
  first stage too.

A group ahead that never shows may have held a candidate in an offered bank
for each of its destinations, or none, because an eliminated move takes no
tag. Such a cycle is a wake stall only if the rule above holds whatever that
group held. A register freed in the last three cycles is not counted, as above.
A wake can take back a bank that is closing for gating or retention, so a
closing bank counts as not offered from the cycle after its decision, and a
verdict waits three cycles for the entries that were closing in its cycle to
raise ``iso``. An entry abandoned before its ``iso`` rises does not show, and
its closing cycles can hide a stall but never make one. Wait cycles that fail
any other condition are printed as another rename wait.

The rule itself is checked on fixed bank states before a short run
(``blame_cases``, both builds). An integer class short with every bank on
beside an FP class short with a gated bank free is not a stall. The same FP
shortfall with the integer class covered, or an integer class short with a
gated bank free, is a stall. An FP shortfall of a younger group behind an
older one in the first stage, as in ``corner_forced_gated_lowest``, is not a
stall when the older group waits for registers or is covered by the offer,
and is one when the older group is short with a gated bank free. A group
killed in the cycle that may have held the first stage must be a stall too
before the cycle counts, and a group killed later behind the first-stage
group does not change the verdict. A group without an output credit left is
not a stall.

After the fixed cases, ``blame_cases`` runs 3,000 cycles at the lowest
floors with GATE_HEADROOM at zero, commit holds and a full group after the
integer offer is drained (``--short-aim``), so that groups wait on shortfall
wakes. That the rule still catches a real wake stall is shown on deliberate
test bugs, each applied to a copy of the tree and never to the design
(``dv/tests/top/faults.tsv``, run by ``dv/run_top_faults.sh``). The fault
ties the power manager's integer shortfall input to zero, so a short group
waits until releases cover it, and ``blame_cases`` of each build must then
fail on a wake stall of more than four cycles. The script builds its own
top-level model per row and is not part of ``make test``.

A run of more than four consecutive wake stall cycles fails the test. The
limit holds in every top-level test whose acknowledges follow their enables
within one cycle on both edges, which is the longest switch delay for the
four-cycle wake, and the transport switch of one cycle
(``--ack-transport 1``) is such a switch. Tests whose switches may take
longer on either edge (``--ack-slow``, or ``--ack-transport`` above 1) print
the figure and do not check it. The first wakes after each reset are not
counted. The window is the number of cycles, counting the first cycle after
reset as cycle 0, before ``switch_en`` of the first banks rises and rename
can take a group (``--reset-window``, 18 by default, from the reset section
of the interface specification). Stall cycles inside the window are printed
apart.

Shortfall on a bank closing for retention
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A shortfall wake takes back a bank closing for retention, as a retained
bank, and offers it from the cycle after the decision. A group first short
in X+1 after a retention decision in X, with only that bank able to cover
it, therefore waits two cycles. ``ret_close_shortfall`` (both builds) aims
at that case and judges it with a rule of its own
(``dv/tb/alp_retclose.cpp``):

- An entry decided in X is found at the ports in three ways: ``ret`` rising
  with the enable high in X+5, ``iso`` rising in X+4 and falling again with
  no ``ret`` on a bank that held live registers in X-1, and a BANK_STATE_INT
  read whose setup phase falls in X+1 to X+3 and gives the retained code for
  a bank that the ports still show on. The read is issued by the aim with its
  setup phase in X+1, and X is the latest cycle that the read and the stall
  input allow (the cycle after the stall input rose, for the aim). Its bank
  counts as not offered from X+1 to X+4.
- The group in the first rename stage is found from the cycles in which each
  group was accepted and shown. A group accepted in A and shown in S waits in
  that stage from A+1 to S-3.
- A wait cycle is judged as in the rule above, with credit covering the
  groups in rename, the new tags of the groups ahead taken out of the free
  registers, and the closing bank not offered. A run of judged cycles that
  holds a cycle of a closing bank with free registers is a hit of the cover
  point. A run longer than four cycles fails the test. A run longer than two
  cycles fails it too when one shortfall decision covers the group. That is
  the case when the free registers of the banks not offered, counted at most
  two a bank, cover the shortfall, because the banks with two or more rank
  first and those with one come back together after them. A full bank adds
  nothing to that sum, since it takes no rank.

The stimulus holds the renaming thread's commits (large: commits of both
threads held for 250 of every 500 cycles while thread 1 is stalled, small:
the thread's own stall), with GATE_EN off, so that every other integer bank
is on, the lowest floors, RET_IDLE 2 and full integer groups. The stalled
thread issues nothing, so its banks are idle. The harness keeps the stall
input low and drains the integer file one group at a time with rename empty
in between (``--ret-close-aim``). When the banks that would enter retention
hold free registers and the other banks can no longer cover a full group,
it raises the stall input with rename empty and lets one full group in one
cycle later (two cycles later in one attempt of four), so that the group is
first short in X+1. Decode stays held during the wait, so the rule of every
test does not judge these cycles. An aimed run fails unless it has a hit and
a group first short in X+1. This requirement comes with ``--ret-close-aim``
rather than a ``--need-`` option, and its covers are not in the cover point
list of ``make coverage``. They are on the ``COVER ret_closing`` line,
with the entries found each way and the hits whose bank was not retained
(``short_on_closing_bank_taken_back``).

Shortfall reaching banks with few free registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The retained and closing banks with one free register share the last wake
rank, so a shortfall that reaches them brings them all back in one decision,
and a full retained or closing bank takes no rank and stays (DR-34).
``ret_chain`` (both builds, one thread) aims at that case with
``--ret-chain-aim``, which runs the aim above with these changes:

- The drain renames groups of two integer destinations, and one group in
  three of one, so the banks fill one at a time. The banks that would fill
  last stay empty, and a bank with no owner is left out of the retention
  rules.
- The aim fires only when two or more banks would enter retention and each
  holds fewer than two free registers. The full group that follows is cut to
  what the banks left on and the entering banks hold together (three
  registers for banks with 0, 0 and 1 free beside an empty bank in the small
  build), so one decision covers it.
- Every other firing lets the group in eight cycles after the stall input
  rises, when the banks are retained, so that the wake shows at the ports as
  ``ret`` falling on every bank brought back.

Because the allocator fills the most occupied bank first, at most one bank
of the drained thread is partly filled while its commits are held. The
entering banks therefore hold one bank with one free register at most, and
the others are full. The shared rank is reached with a single bank in it,
beside one or more full banks, which must stay in retention.

The closing cases are judged by the rule above. The retained cases are
judged by the shortfall check of the power checks (``--check-wakes``) and the
wake stall rule of every test. The test fails unless the aimed rule sees a
shortfall that reaches a bank with one free register, both closing and
retained, and such a shortfall beside a full bank (``short_on_chain``,
``short_on_chain_closing``, ``short_on_chain_retained`` and
``short_on_chain_with_full`` on the ``COVER ret_closing`` line), and the
power checks see a decision that brings back the last rank
(``chain_checks``, ``--need-chain-wakes``) and one that reaches the last
rank and leaves a full bank in retention (``full_checks_reached``,
``--need-full-stays``). Two or more banks with one free register in the
shared rank (``chain_checks_multi``) are not reached at the top level. The
power manager unit case ``retchain`` is built to reach them, and fails when
it does not.

Pipeline timing cases
---------------------

These directed tests follow the design review rows on the pipeline timing.
Each runs on both builds, checks every operand and the rules above, and
fails when a cover point it names is missed.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked beyond the rules above
   * - ``dr15_move_chains``
     - Move chains (``--gen move-chain``). A block writes x5 and moves it into
       S-1 holding registers, so the root's count is S, then runs L groups
       back to back with one link each. A link reads the link before
       (``mv x12,x11``) or, in every other block, re-reads the root
       (``mv x12,x5``), and every third block adds a second move onto the
       link in the same group. S and L run over 3 to 6. Each chain group ends
       with a branch, 15% mispredicted, whose wrong path piles moves onto x5.
       The large build runs a branch-heavy second thread and tries thread 0
       first 85% of the time (``--prefer0``), so chains stay back to back
     - The model's count check of every move (eliminated only while the count
       stays at or below 7, a real copy above). Chains of 3, 4, 5 and 6
       groups, chains from root counts of 3, 4, 5 and 6, a re-reading chain, a
       link not eliminated on a full count, a mispredict next to a saturated
       move, and a mispredict that kills or sits beside a move filling the
       count of a running chain
   * - ``dr16_rn2_kills``
     - Eight phases (``--kill-phases``). Each starts with nothing in flight,
       runs 250 cycles of a branch-heavy stream with half of the branches
       mispredicted, resolutions within four cycles and exceptions, with
       commits held, and ends with a flush of every thread
     - The model's free registers equal their count before the phase, and a
       free register probe (the leak check, run in the middle of the test)
       finds every one of them offered by the block. At least 60 groups killed
       two or more cycles after acceptance, eight probes
   * - ``dr17_empty_bank_gating``
     - GATE_DELAY 2 and GATE_HEADROOM 0, four logical registers per class
       and no commit stalls, so few registers are live and banks empty and
       gate often
     - The gated-bank invariant (no live register in a bank with
       ``switch_en`` low, and no new tag in a bank switched off or
       retained). At least 20 groups whose last new tag is in a bank that
       held no live register from the gating delay before the second rename
       stage on
   * - ``read_after_wb``
     - Both register caches disabled, no hints, sources mostly from the last
       three destinations. Each first attempt waits one, two or three cycles
       after its last producer is accepted (``--read-age-aim``)
     - At least 200 delivered reads without a hint at each of one, two and
       three cycles after the producer's result was accepted, so the
       writeback stage, the array write and the bank read are all crossed
   * - ``stale_write_realloc``
     - Two logical registers per class and latencies of 1 to 12 cycles, so a
       micro-op often finishes before an older one that writes the same
       register, and both commit in the cycle after the older result
     - At least five registers freed one or two cycles after their result
       was accepted, five of them allocated again and five read with the new
       value
   * - ``stale_write_queue``
     - Three logical registers per class, acknowledges 8 to 12 cycles late
       and short gating holds, so results are accepted for isolated banks
       and wait in the delayed-write queue
     - A register released while its result surely waits in the queue (its
       bank isolated since the result was accepted), then allocated again
       and read with the new value (three times on the small build and once
       on the large build on their seeds)

The model eliminates a move exactly when the interface specification's count
allows it, and a move left as a real copy is an error while that count fits.
The count leaves out the releases of the three cycles before the output, and
``--count-lag N`` sets that window (3 by default, from the interface
specification). An elimination that takes the count past seven by the model's
count with only the releases of the cycle before the output left out is an
error whatever the window.

Broken FP slot rule
~~~~~~~~~~~~~~~~~~~

``err_fill_slot`` runs full groups of three-source FP micro-ops
(``--gen fp3-bank``) with the FP cache disabled, and the issue model breaks
the slot rule on purpose (``--fp3-breach 0.5``). At each chance an owner of
fill entries is retried in another FP slot (large build), and a first-attempt
three-source micro-op is issued in a slot whose entries another micro-op
holds. An owner served in another slot still holds its first slot's entries
until a redirect. First attempts wait four cycles after their last producer
(``--issue-delay``).

The micro-op that takes a slot's entries over becomes their owner for the
harness, is retried in that slot, and ends the hold when it is served there.
A retry in a slot that another micro-op holds gets no fill.

The harness counts a breach only where the fill is sure. The owner's replayed
attempt read three different tags of one bank without hints, each accepted
at least four cycles before, from a bank that was on, with no tag that fill
entries may hold and no other FP slot reading that bank. The breaching
micro-op is a first attempt with three FP operands that need a lookup, in a
later cycle, and the owner's thread had no redirect since the fill. The
first such breach sets FILL_SLOT in the expected error status, and the test
reads ERR_STATUS over APB at the end and expects exactly that. Every operand
is still checked, the watchdog checks that the thread keeps making progress,
and a micro-op may take up to 64 attempts.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Option
     - Test
   * - Chains of 3 to 6 back-to-back groups, from root counts 3 to 6, a
       re-reading chain, a saturated link
     - ``--need-chains``
     - ``dr15_move_chains``
   * - Groups killed two or more cycles after acceptance, and probes
     - ``--need-rn2-kills``, ``--need-free-probes``
     - ``dr16_rn2_kills``
   * - Last new tag of a group in a bank empty for the gating delay
     - ``--need-empty-bank-last``
     - ``dr17_empty_bank_gating``
   * - Reads one, two and three cycles after the result
     - ``--need-read-ages``
     - ``read_after_wb``
   * - Free one or two cycles after the result, reallocation, read of the new
       value
     - ``--need-stale-write``
     - ``stale_write_realloc``
   * - Release of a register whose result waits in the delayed-write queue,
       its reallocation and read
     - ``--need-stale-queue``
     - ``stale_write_queue``
   * - Mispredict that kills or sits beside a move filling a chain's count
     - ``--need-chain-mispredict``
     - ``dr15_move_chains``
   * - Sure breach of the slot rule, and (large) one in the cycle its owner is
       retried in another slot
     - ``--need-fp3-breach``, ``--need-fp3-breach-pair``
     - ``err_fill_slot``

Control block at the top level
------------------------------

``csr_traffic`` runs on both builds with long-miss stalls, exceptions and a
reset in mid-traffic (``--csr-check``). A monitor watches the APB4 port in
every cycle and keeps its own model of the register map, written from the
register map document, so every transfer of the test is checked, whichever
part of the harness drives it. The register traffic reads every register,
writes the read-write ones with random data, strobes and address bits 1:0,
writes the read-only ones, uses unmapped addresses, and runs back to back or
after idle gaps of up to 40 cycles. CTRL keeps its move, zero idiom and cache
bits, because the streams and the model assume them, and flips GATE_EN and
RET_EN, which the power checks follow from the next cycle.

Checked in every cycle:

- ``PREADY`` is low in the first cycle after reset and high from the second.
- ``PRDATA`` is zero outside the access phase of a read.
- ``irq`` equals the AND of ERR_STATUS and ERR_ENABLE of the cycle before.

Checked on every transfer:

- ``PSLVERR`` is high exactly for an unmapped address, a write to a
  read-only register whatever the strobes, or a write to a capacity floor
  register that would leave its GATE field below its WAKE field plus two.
  The model merges the write's byte lanes into the present value before it
  checks the gap, as the register map says.
- A read returns the model's value of its setup phase. ID, CONFIG, CTRL, the
  thresholds, ERR_STATUS, ERR_ENABLE, CNT_CTRL and the four floor registers
  are exact, with the build's masks and reserved bits as zero. The normal
  floor pair resets to the rename width plus two and the rename width, and
  the long-miss pair to the value of the register header, which the register
  map gives no rule for. The harness also checks the header's normal reset
  value against the rule. A bank state must fit the power ports of
  the setup cycle. CKPT_FREE is exact until the first group after reset and
  otherwise at most the number of checkpoints.
- The power counters (14 to 18) are exact. The model adds the count of cycle
  X, taken from ``switch_en`` and ``ret`` at the ports, at the end of X+1,
  zeroes every counter at a CLEAR edge and adds nothing while FREEZE stands.
  The other counters are zero after a CLEAR, never fall, and read the same
  while frozen. Their per-cycle counts are not taken from the ports.

The harness arms 12 resolutions of a free checkpoint, one at a time, at a
random phase of a stream of W1C writes to ERR_STATUS. CKPT is set at the end
of the cycle after the request, so the clears fall in that cycle, one cycle
before it and one cycle after it. The last request gets no clear after it,
so the status holds CKPT for the check at the end of the test.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Option
     - Test
   * - Back-to-back transfers, idle gaps, misaligned addresses, unmapped
       reads and writes, read-only writes with and without strobes, writes
       with no strobes and with some, a read and a write of every register
     - ``--need-csr``
     - ``csr_traffic``
   * - Each floor register read at its reset value, written with every bit
       set, with no strobes, with bits outside its fields, exactly two apart,
       at the lowest legal pair, and refused: one apart, equal, all ones and
       by one byte lane against the other field's present value
     - ``--need-csr``
     - ``csr_traffic``
   * - A W1C of CKPT in the cycle of the error, one cycle before and one
       cycle after, a W1C with its byte lane off, a status read across the
       setting edge, an ERR_ENABLE write with a status bit set, irq rise and
       fall
     - ``--need-csr``
     - ``csr_traffic``
   * - CLEAR and FREEZE written with a count due, counts due while frozen, a
       counter read across the edge that adds to it, a refused write to a
       power counter with a count due, each power counter read nonzero, a
       GATE_EN or RET_EN change, a setup phase in the first cycle after
       reset, a reset during a transfer
     - ``--need-csr``
     - ``csr_traffic``

Capacity floors
---------------

The floor tests write the four floor registers over the top's APB4 port and
read each write back against the harness's own model of the registers. A
write whose merged value breaks the two-register gap must be answered with
``PSLVERR`` and leave the value. Every test also checks every operand, the
port rules of the bank power section, and the four-cycle wake stall limit,
with switches that acknowledge within the interface's delay.

The harness takes its covers from the ports and the model only:

- A group is short of registers when rename takes no group, a thread waits
  with its ready low and nothing of its own holding it, and the group in the
  first rename stage has credit, checkpoints and enough free registers of its
  class in the model's file, less the destinations of the groups ahead. The
  offer is not looked at, so a wait next to a closing bank counts too.
- The gating handshake of a bank decided in X shows at the ports from the
  first isolated cycle X+4 (taken a cycle later, once ``ret`` stayed low),
  then X+5 with the enable low and the acknowledge high, then X+6 to X+8 with
  the acknowledge low but not yet through the synchronizer, with the switch
  that follows its enable after one cycle (``--ack-transport 1``). The
  closing cycles X+1 to X+3 show only in BANK_STATE, so the DR-30 test reads
  both state registers every five cycles and counts a bank at code 1 with
  ``iso`` low in the setup cycle.
- At the lowest floors with GATE_HEADROOM at zero no wake is ahead of demand,
  so the banks whose ``switch_en`` rises or whose ``ret`` falls in one cycle,
  right after a group was short, are the banks of one shortfall decision. Three
  banks (one on the small build) cover a shortfall of the rename width less
  two, four banks (two) the whole width.
- A four-bank decision on the large build needs a shortfall of seven or eight.
  A group with at least seven integer destinations that are not zero idioms
  must meet an offer of at most one register while at least four integer banks
  are gating, gated or retained. The offered banks then have at most one free
  register between them that is not held, so four offered banks hold at least
  143 live or held registers (4 x 36 less one). They must have been filled by
  groups that the offer covered, because a short group brings banks back
  first. With full groups between the pauses of ``dr29_shortfall_large``, each
  group takes registers from four banks or more, at most two from each, and
  the thread's registers spread over five banks or more. The test therefore
  renames groups of at most two micro-ops between the pauses, and on the
  seed of the list three decisions bring back four banks
  (``shortfall_wake_banks_width`` on the ``COVER floors`` line). The small
  build renames groups of one micro-op between the pauses, and eight
  decisions bring back two banks on its seed.
- A stalled thread holds the file's spare capacity when the integer banks on
  that it owns alone carry spare capacity, and the other banks on carry less
  than the gating floor of the long-miss pair without them and reach it with
  them.

.. list-table::
   :header-rows: 1

   * - Test (both builds)
     - Stimulus
     - Cover points named
   * - ``floors_rewrite``
     - A floor register written every 60 to 180 cycles in traffic, 60% of the
       writes held until a bank of its file gates or wakes. Values are the
       lowest legal pair, a refused pair (whole or by one byte lane), or a
       legal pair around the rename width. The stall input of every thread
       follows the cycle count (``--lm-stall``), so the pairs switch. Commits
       pause for 100 of every 300 cycles, and GATE_DELAY is 8
     - ``--need-floor-writes``, ``--need-floor-refused``,
       ``--need-floor-gating``, ``--need-floor-waking``,
       ``--need-pair-switches``
   * - ``floors_lowest``
     - Both pairs of both files at GATE 2, WAKE 0, random traffic with
       mispredicts and exceptions, stall input switching, commits paused for
       120 of every 400 cycles
     - ``--need-short-cycles``, ``--need-gated``, ``--need-wake``
   * - ``dr29_shortfall``
     - Lowest floors, GATE_HEADROOM 0, GATE_DELAY 4, integer groups with no
       idle decode, commits paused for 160 of every 400 cycles. In each
       pause, groups of one micro-op take the integer registers that the
       powered banks can offer down to two, or to none in every other pause,
       and a full group follows (``--short-aim``). No wake comes ahead of
       demand at these floors, so the powered banks stay full and one
       decision must cover the rest of the width. Between the pauses the
       groups take a quarter of the rename width (``--group-max``), so that
       the thread's registers fit in few banks and the others are gated when
       a pause begins. Every wake is checked (``--check-wakes``). The large
       build runs one thread, because two threads keep a register in every
       integer bank and none is gated
     - ``--need-shortfall-wakes`` (a shortfall of the width less two, of the
       whole width, and one that brings back every gated and retained bank)
   * - ``dr30_gating_takeback``
     - Lowest floors, GATE_HEADROOM 0, GATE_DELAY 2, the slowest switch in
       the interface's delay on both edges, commits paused for 60 of every
       200 cycles, both bank state registers read every five cycles, 30,000
       cycles, because a short group meets a given handshake cycle only a
       few times in a run (1 to 9 times per phase in the passing runs of the
       list). In a pause, decode also stops for 0 to 4 cycles
       from an integer bank's first isolated cycle (``--floor-phase-aim``),
       so the first short group falls in the later cycles of the handshake
     - ``--need-gating-phases`` (a short group in the closing cycles, X+4,
       X+5, X+6, X+7 and X+8). The small build runs two seeds
       (``dr30_gating_takeback_small`` and ``dr30_gating_takeback_b_small``),
       because whether every phase is met depends on the traffic
   * - ``dr32_spare_held``
     - Large: thread 1 stalls four times for 1,500 cycles holding at most 24
       micro-ops, while thread 0 renames full groups. Small: the one thread
       stalls holding up to 120 micro-ops. RET_IDLE 16, reset floors
     - ``--need-spare-held``, ``--need-retained``, ``--need-exit``
   * - ``corner_forced_gated_lowest``
     - The stimulus of ``forced_alloc_gated_bank`` at the lowest floors
     - ``--need-forced-alloc``, ``--need-wake``

The covers are printed on the ``COVER floors`` line of each test.
``--floor-trace-from N`` (with ``--floor-trace-to``) prints the ports, the
floors of the harness's model and the model's free registers per bank in
every cycle of a window, for tracing a failing case.

In ``csr_traffic`` the floor writes keep the long-miss pair at GATE 4 or less
in four writes of five, because higher long-miss floors hold back retention
by its capacity test and the test reads the retained counters nonzero.
