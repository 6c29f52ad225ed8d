Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it cycle by
cycle and reported the faults they could show. A second reading of the plan
against the requirements found six more cases (RV-1 to RV-6). A later change
added the allocation reserve and the group capacity and reworked the bank
power rules, and it was reviewed the same way before design work (DR-10 to
DR-14). A third change took the count read out of the second rename stage,
sent rename's events from its output register, registered the free and the
array write, and computed the group capacity with the offer. It was reviewed
the same way (DR-15 to DR-19), and four more faults were found while it was
built and are kept here with their fixes (DR-20 to DR-23). Timing work on
the checkpoint unit changed port timing that the plan had fixed, and each
change is kept as a row of its own (DR-24 to DR-24b). The capacity figures
were corrected to the hold rule (DR-25), the operand select of the bank read
moved into the register file (DR-27), and the integer cache's insert compare
moved a cycle ahead of WB1 (DR-28). Number 26 is not used. A fourth change
made the capacity floors programmable in two pairs, added shortfall wakes,
the take-back of a gating bank and a capacity test for retention, and was
reviewed the same way (DR-29 to DR-32). A shortfall on a bank closing for
retention was found later against the stall limit of the requirements
(DR-33), and so was a chain of shortfall wakes through retained banks with
few free registers (DR-34). The fix of DR-34 was reviewed the same way,
which found DR-35. A check of the unit borders against the border rule
(Physical design, section Unit borders) found the allocators' shortfall
crossing into the power manager before its flop (DR-36). A one-thread read
mix missed the operand-share target because spent cache entries were evicted
first (DR-37), a mispredict that named a checkpoint not live for its thread
killed groups in every unit but the checkpoint unit (DR-38), and a thread
waiting for checkpoints held the other back (DR-39). A test of the fix of
DR-39 found a thread starved by the other's reservations and a covered group
held back (DR-40). A read mix with a deep issue window found remaining-use
counts too narrow (DR-41), a credit stall found a rename cycle lost to the
turn of DR-40 (DR-42), and the timing work that followed the repairs of
DR-38 to DR-40 moved the power manager's use of RET_IDLE by a cycle (DR-43).
A freed checkpoint at a credit stall found the choice a cycle ahead blind to
the next offer (DR-44), and a probe of the small build's cache found the
events of a result's bus cycle left out of its count (DR-45). The gate-level
reset run of the next layout found the allocator reading rename's need flops
after reset (DR-46). A check of the rename documents against the RTL found
moves behind a failed move eliminated past the count (DR-47), and the layout
of the large rename unit found the candidate tags crossing into rename with
too little of the cycle left for its hold buffers (DR-48). The table
keeps each fault, its severity, the fix taken and the test or run that
covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Back-to-back groups of one thread. The second group reads the map in
       the first stage before the first group writes it at the end of the
       second, so ``addi x5,x5,1`` followed by ``add x6,x5,x7`` in the next
       group reads the old ``x5``. The old tag is then released twice and
       the new one never.
     - High
     - The first stage also compares the group's registers with the
       destinations of the same-thread group in the second stage, which then
       takes that group's final tags in place of the map values.
     - Top level ``dr1_boundary``, rename unit ``dr1_back_to_back``, with the model's release-exactly-once check on
   * - DR-2
     - With two free checkpoints, group A in the second stage takes both
       while group B in the first stage still counts two, enters the second
       stage without one and overwrites a live checkpoint. The output credit
       had the same race.
     - High
     - Checkpoint ids and the credit are reserved when a group moves into the
       second stage, excluding what that stage holds, and returned when the
       group is killed there.
     - Top level ``dr2_ckpt_credit``, rename unit ``dr2_ckpt_credit``, checkpoint unit ``dr2_race``
   * - DR-3
     - Writeback ready was decided from the queue alone, but two batches are
       in flight when it is registered. Six results for one bank in two
       cycles, or results for a waking bank after a late acknowledge,
       overflow the eight-entry queue and a result is lost.
     - High
     - Ready for the next cycle counts the exact overflow of the batch
       accepted in this cycle plus the worst overflow of a full next batch.
       Results come no earlier than three cycles after rename, so waking banks
       normally see none.
     - Top level ``dr3_one_bank``, writeback unit ``one_bank_flood`` and ``waking_bank``, queue overflow assertion in ``alp_wbuf_sva``, formal proofs ``wbuf_int`` and ``wbuf_fp`` (no accepted result dropped or written twice, unbounded at reduced size)
   * - DR-4
     - A hint that the producer will be on the bus in R1 cannot be kept,
       because writeback may be held back in that cycle, and a wrong value
       was delivered without a replay.
     - High
     - The bus hint names R0 only. It is matched against the results accepted
       in R0, and the slot is replayed when nothing matches.
     - Top level ``dr4_bus_hints``, arbiter unit ``bus_hints``
   * - DR-5
     - With the count update one cycle late, a count of 5 with two
       eliminations pending lets the next group eliminate two more, the
       three-bit count wraps and a mapped register is freed. A same-cycle
       update was estimated at about 3.0 ns.
     - High
     - Count updates are one cycle late by design, and every reader sees the
       stored count plus the pending update.
     - Top level ``dr5_move_loop``, ``dr5_move_loop_mispredict`` and ``corner_mispredict_saturation``, rename unit ``dr5_move_saturate`` and ``dr5_move_saturate_mispredict``, allocator unit ``saturate``, the count assertions of ``alp_alloc_sva``. The formal proofs ``alloc_int`` and ``alloc_fp`` prove the counts at a two-bank size
   * - DR-6
     - An ``fmadd.d`` whose three sources sit in one FP bank needs three read
       ports where the bank has two, so it is replayed for ever.
     - High
     - The slot gets two ports and the retry needs one. The values read are
       held for the retry in fill entries of the slot beside the FP cache
       (DR-11).
     - Top level ``dr6_fp3_cache_on`` and ``dr6_fp3_cache_off``, arbiter unit ``split_fill`` and ``bounded_retry``, the bounded retry assertion of ``alp_rdarb_sva``, formal proofs ``rdarb_int`` and ``rdarb_fp``
   * - DR-7
     - Retention required that no register of the bank await a result, but
       the missing load and its dependents await results for the whole
       stall, so only 25 to 37.5% of integer bank-cycles could be saved.
     - High
     - Retention is allowed while registers await results, after an idle
       time. A result for a retained bank is queued and starts the exit, and
       the writeback ready rule counts such registers.
     - Power manager unit tests, and the top-level tests
       ``measure_long_miss`` (the gated or retained share of integer
       bank-cycles) and ``retention_last_writeback`` on both builds
   * - DR-8
     - Packing puts each group's destinations two at a time into the same
       four banks, so one running thread's reads concentrate there. An
       estimate gave 3.6% replays at 60% of reads served without a bank.
     - Medium
     - Packing is kept, because the gating target needs it. Same-tag reads
       share a port, retries win, and the cache carries reads of recent
       values. The replay figure is measured single-thread and two-thread.
     - Top level ``measure_read_2t_large`` (two threads),
       ``measure_read_1t_small`` and ``measure_read_three_back`` on both
       builds (one thread), each checking the required mix.
       ``measure_read_1t_mix_large``, the random one-thread mix of the large
       build, is a known failure: it stays under the mix's issue rate because
       its traffic fills the integer register file, while its share and
       replays meet their targets
   * - DR-9
     - Deciding the first-stage stall from the exact allocate-or-share
       classification needs a map read, a count read over every register and
       the saturation sum ahead of the stall fan-out, about 2.95 ns.
     - High
     - The first stage stalls on an upper bound, the slots with a
       destination of the class that are not zero idioms. The exact
       classification is made in the second stage.
     - Synthesis and timing of ``alp_rename`` alone at the large build (``make synth-unit``)
   * - RV-1
     - A bank can be isolated for retention in the cycle after a read was
       granted to it in R0, so R1 reads the clamp value and delivers it as a
       good operand.
     - High
     - The power manager closes a bank to new reads one cycle before
       isolation (``pm_bank_rd_ok`` falls first), so R0 replays new reads
       while granted ones finish in R1.
     - The read-closing assertion of ``alp_pwrmgr_sva``, the power manager
       unit tests and the top-level test ``retention_read_race`` on both
       builds
   * - RV-2
     - Retention entry after writeback ready was given. Six results for a
       bank are accepted while it is still on, the bank enters retention
       before they reach WB1, and two of them find no room in the queue.
     - High
     - Entry is deferred while a result for the bank is accepted on the bus,
       and the ready rule counts a bank about to enter retention as not
       powered (``pm_bank_closing``).
     - Writeback unit ``closed_bank_then_open`` and ``waking_bank``, power
       manager unit case ``retain`` (at least ten deferred entries, checked
       against the model), the closing assertions
       ``a_closing_before_write_stop`` and ``a_closing_before_iso`` of
       ``alp_pwrmgr_sva``, formal proofs ``wbuf_int`` and ``wbuf_fp`` (no
       accepted result dropped), top level ``retention_results_race`` on both
       builds and ``retention_results_race_fp_large``. No assertion checks
       the deferral
   * - RV-3
     - Squashed three-source FP micro-ops leave their fills held in the FP
       cache. Enough squashes hold every entry, a later three-source
       micro-op finds no victim for its fills, and it is replayed for ever.
     - High
     - A redirect of a thread releases the fills that its slots keep, and
       fills of that thread that arrive in the redirect cycle or the two
       cycles after it are dropped. Fills are kept in entries of their own
       beside the cache (DR-11), so they never take cache entries.
     - Register cache unit ``fill_hold`` and ``fill_redirect_window``, the
       fill entry assertions of ``alp_rcache_sva`` (``a_fill_slot_free``,
       ``a_fill_takeover_clears``, ``a_takeover_when_held``)
   * - RV-4
     - A fill read from a bank in R1 can enter the FP cache after its
       register was freed in R0, and later hit as a stale value once the
       register is allocated again.
     - High
     - Every free broadcast is compared with the fills in flight from the R0
       grant until the cache write, and matching fills are dropped.
     - Arbiter unit ``frees_racing_fills``, register cache unit ``free_realloc``
   * - RV-5
     - The power-switch acknowledges are asynchronous to the core clock but
       entered the bank state machines unsynchronized, so one flop can see a
       rising acknowledge and another not.
     - Medium
     - Each acknowledge goes through a two-flop synchronizer wrapper
       (``alp_sync``), and the interface specification asks the switch to
       acknowledge within one cycle so the wake still takes four.
     - Power manager unit tests with random acknowledge delays of zero to
       six cycles, and the top-level tests ``wake_latency``,
       ``wake_latency_slow``, ``late_ack`` and ``dr13_reset_slow_switch`` on
       both builds
   * - RV-6
     - A thread stalled on a long miss can hold every checkpoint. Its next
       group with a branch stalls in the first rename stage, which held both
       threads, so the other thread renamed nothing for the whole miss.
     - High
     - A group that waits for a reason of its own thread is parked in a
       per-thread holding register, so the other thread keeps renaming, and
       each thread keeps ``CKPT_RESERVE`` checkpoints available to itself.
     - Rename unit ``long_miss_ckpt_hold`` and ``walk_other_thread``, checkpoint unit ``reserve_rule``
   * - DR-10
     - The reserve of two registers per bank was first applied across the
       whole bank order, so registers beyond the reserve of an empty bank or
       of the other thread's banks were offered before the reserve of the
       thread's own banks. A powered empty bank was then written in every
       cycle and never gated (3 of 8 banks gated or retained where the plain
       packing order gave 4), and a stalled thread's banks became mixed and
       could not be retained.
     - High
     - The reserve orders registers within each step of the bank order only,
       so a thread's own banks give up their reserve before an empty bank is
       opened.
     - Top level ``measure_long_miss`` on both builds, and ``measure_rename``
       with gating and retention disabled and with the reset policy, and
       allocator unit cases of the reserve order
   * - DR-11
     - Replay fills were held in the shared FP cache. Four three-source
       micro-ops replayed in a row hold all eight FP entries of the small
       build, and an older fifth one, retried first by an oldest-first issue
       side, finds no victim and is replayed for ever.
     - High
     - Each FP read slot owns two fill entries beside the cache, kept until
       its micro-op is served on the retry or its thread is redirected. The
       issue side retries a replayed three-source micro-op in its slot before
       it issues another three-source micro-op there.
     - Top level ``dr11_fp3_fills``, ``dr11_fp3_fills_every_cycle`` and
       ``dr11_fp3_fills_cache_off`` on both builds, register cache unit
       ``fill_slots_full`` and ``fill_free_race``, arbiter unit
       ``split_back_to_back``, ``split_cache_off`` and ``split_squash``, the
       bounded retry assertion of ``alp_rdarb_sva``
   * - DR-12
     - A group parked for checkpoints survived a mispredict of its thread,
       renamed against the restored map once checkpoints were freed, and
       reached the issue side as correct-path work.
     - High
     - A redirect of a thread empties its holding register in the same cycle
       as the two rename stages.
     - Top level ``dr12_parked_redirect`` on both builds (a mispredict, an
       exception and a flush of a parked thread while the other thread
       renames), with every operand and release checked
   * - DR-13
     - Reset in mid-traffic with a switch that acknowledges eight cycles after
       its enable. The stale high acknowledge passes the synchronizer after
       reset, the bank is taken as on, a result is written while the switch
       then turns the supply off, and a later read returns a scrambled value.
     - High
     - Four-phase switch handshake. An enable rises only after the
       acknowledge reads low, and a bank is on only after the acknowledge has
       risen since.
     - Top level ``dr13_reset_slow_switch`` and ``reset_under_gating`` on both
       builds with every operand checked, the handshake order assertions of
       ``alp_pwrmgr_sva`` and ``alp_top_sva``, power manager unit cases with a
       stale acknowledge after reset
   * - DR-14
     - The headroom test counted powered banks only, so the registers of a
       waking bank were missed and two or three more banks were woken for
       one shortfall.
     - Medium
     - Headroom counts the free registers of powered and waking banks, as the
       group capacity does, and one shortfall wakes only as many gated banks
       as restore both.
     - Top level ``dr14_one_shortfall`` on both builds, which checks every
       wake and gate decision against the model's figures, and
       ``measure_long_miss``
   * - DR-15
     - A chain of moves across back-to-back groups (``mv x11,x10``, then
       ``mv x12,x11``, then ``mv x13,x12``) with the root at a count of 5.
       Each forwarded root took the count read by the group ahead, and the
       two groups missing from that read were never added back, so the third
       elimination checked 4 where the true count was 8. The count wrapped
       and a mapped register was freed.
     - High
     - A root forwarded from the group ahead, or read from the map while the
       group ahead moves onto it, takes its base from that group, which
       carries the count of each root after it. The first stage adds the
       events of the two groups that the stored counts do not hold yet.
     - Top level ``dr15_move_chains`` on both builds (chains of three to six
       groups from counts 3 to 6, with chains that read the same source again
       and a mispredict beside a saturation), rename unit ``dr15_move_chain``
       and ``dr15_move_chain_mispredict``, the bound assertion
       ``alp_rename_count_sva`` (the checked count is never below the stored
       count plus the pending and output-register increments) in every
       top-level test. The assertion is proved by k-induction on rename
       alone at the small build with 2-bit tags (``count_small`` in
       ``make formal``), under the allocator contract that the allocator
       proofs prove and the release rules of the interface, which no proof
       covers (Formal proofs, section Rename count proof).
   * - DR-16
     - Candidates were held until their group's events were applied, but a
       group killed in the second rename stage never reaches the output
       register and sends no events, so its candidates were held for ever.
       About 28 mispredicts emptied the large integer pool and rename hung.
     - High
     - A hold starts when the group enters the second stage and ends when
       its events reach the allocator's pending register or the group is
       killed. Offers to the first stage hold nothing.
     - Top level ``dr16_rn2_kills`` on both builds (eight phases of redirects
       and flushes with commits held, the free count checked against its value
       before each phase, a leak probe that every free register is offered),
       allocator unit cases for killed and unused held candidates, the
       allocator proofs ``alloc_int`` and ``alloc_fp`` in ``make formal``.
       The four-bank proofs ``alloc_int_banks4`` and ``alloc_fp_banks4`` run
       only when named (``dv/formal/run.sh OUT alloc_int_banks4
       alloc_fp_banks4``), not in ``make formal``, and were last proved on
       this allocator RTL (commit e39dea1)
   * - DR-17
     - A bank picked for a group in the first stage and used in the second
       still looked empty when its empty delay ended, because the event now
       shows a cycle later, and it was gated while it held a register just
       allocated.
     - High
     - Gating and the abandon check also exclude every bank that holds a held
       candidate. The allocator sends those banks from flops.
     - Top level ``dr17_empty_bank_gating`` on both builds (delay 2, headroom
       0, at least 20 groups whose last new tag lands in a bank empty for the
       whole delay) with the gated-bank-holds-no-live-value invariant, power
       manager unit cases with held banks and the assertion that no gate
       decision is taken on an offered or held bank
   * - DR-18
     - The rule that every net between units leaves a flop or ends in one was
       broken by the count read (map read in rename, count select in the
       allocator) and by the free broadcast into the cache's invalidate
       compare.
     - Medium
     - The allocator exports its stored counts from flops and rename selects
       and corrects them itself. The free is registered before the cache, the
       queue and the arbiter.
     - ``make pnr-borders`` on both builds, unit synthesis of rename and the
       allocators on ideal clocks, ``make synth``
   * - DR-19
     - The gating test checked the capacity of the group already offered, not
       of the first group that the gated bank would miss. With four free
       registers in each of four banks a fifth empty bank was gated, the next
       group waited while that bank held 36 free registers, and the wake then
       had to wait for the gating handshake.
     - Medium
     - The gating test uses the capacity left after one more full offer, each
       bank's free registers less its held candidates less two, capped
       between zero and two.
     - Top level ``measure_rename_gating`` on both builds, the wake stall
       limit in every top-level test, ``measure_long_miss``, power manager
       unit cases on the spare capacity
   * - DR-20
     - With rename's events a cycle later, a register freed and allocated
       again still had its written bit from its earlier life in the cycle
       after the allocating group. A source forwarded from an eliminated
       move of that group onto the new register was marked ready, and the
       issue side read a register with no value (``dr1_boundary``,
       ``rand_mix``).
     - High
     - A register with a stored count of zero clears its written bit, so a
       register has no written bit by the time it is offered again.
     - Top level ``dr1_boundary``, ``rand_mix`` and ``stale_write_realloc``
       on both builds, with the model's ready-without-a-value check
   * - DR-21
     - With the array write registered, a result given a write port in the
       second closing cycle of a gating or retention entry reached the array
       in the cycle the bank's isolation rose, and was lost.
     - High
     - An entry closes for three cycles. Isolation rises in X+4 and the
       switch falls or retention rises in X+5, and writes stop in the third
       closing cycle, in which the array takes the write of the cycle before.
     - Power manager unit cases, whose model checks every bank's write
       enable in every cycle, and ``a_write_powered`` of ``alp_regfile_sva``
       (an array write needs the bank on, acknowledged and not isolated) in
       every top-level test. With writes let through the third closing cycle
       on a copy of the design, every power manager unit case failed and the
       top-level retention tests passed, so no top-level test is known to
       reach this case (known issues)
   * - DR-22
     - Waking ahead of demand on the group capacity, a woken bank is offered
       a cycle after the decision, so four banks with two free registers each
       met the floor, the group took all eight and the next group waited
       (small build, 3.99 micro-ops per counted cycle with the reset policy).
     - Medium
     - Wakes ahead of demand use the capacity left after one more full offer,
       as the gating test does, so the bank is on before the group that needs
       it.
     - Top level ``measure_rename_gating`` on both builds,
       ``dr14_one_shortfall`` and ``long_miss_checks`` with the testbench's
       wake check on the same rule, and ``measure_long_miss`` on both builds
   * - DR-23
     - The power manager sees the banks of an offer a cycle late, so a bank
       offered in the cycle of its retention decision could still get a
       held candidate of the other thread, and was retained with live
       registers of two threads (``retention_results_race_fp``, large).
     - Medium
     - A retention entry is abandoned, as a gating entry is, when the bank
       holds a held candidate in the three closing cycles.
     - Top level ``retention_results_race_fp_large`` and the other retention
       tests of both builds, power manager unit cases with held banks
   * - DR-24
     - The checkpoint error was logic from the resolution and redirect ports,
       and the control block sets its sticky bit from it through logic of its
       own, so the path ran through two units and the checkpoint unit missed
       the period on its own (``make synth-unit UNIT=alp_ckpt``, 205 ps large
       and 92 ps small on ideal clocks).
     - Medium
     - The error is registered in the checkpoint unit. The ``CKPT`` status
       bit is set at the end of the cycle after the bad request, a cycle
       later than the other bits would for a request of the same cycle.
     - Checkpoint unit ``errors``, ``reset_mid`` and the random case against
       the model's delayed error, top level ``err_stray_resolve`` and
       ``err_stray_mispredict`` on both builds
   * - DR-24a
     - The plan frees a mispredicted checkpoint and its younger ones at the
       end of the redirect cycle and offers them from the next. The path
       from the redirect's checkpoint id through the age row, the free mask,
       the next live vector, the free-id search and the reserve arithmetic
       into the offer flops missed the period at the top level by 282 ps on
       the large build (``make synth``). The restore map also went from the
       redirect port through the checkpoint read into rename's map flops, so
       the path ran logic in two units.
     - High
     - A redirect or resolution is registered. Its checkpoints are no longer
       live for requests from the next cycle and are free, and offered, from
       the cycle after that. The restore valid and map are registered and
       rename loads them a cycle after the redirect. Every group of that
       thread was killed in the redirect cycle and a new one reaches the map
       read two cycles after it, so the redirected thread renames against
       the restored map from the cycle after the redirect as before. The
       other thread takes the freed checkpoints a cycle later than the plan
       said.
     - Checkpoint unit ``dr2_race``, ``mispredict_other_reserves``,
       ``errors`` (a resolution of a checkpoint being released),
       ``both_redirect`` and the random case against the model, rename unit
       cases, top level ``dr2_ckpt_credit``, ``dr12_parked_redirect``,
       ``dr16_rn2_kills``, ``rand_holes`` and ``corner_mispredict_saturation``
       on both builds
   * - DR-24b
     - The walk outputs and the walk tags were logic after the checkpoint
       unit's flops (the redirect port on busy and valid, the step select on
       the tags) and ended in rename's stall and map flops through more
       logic. Rename's checkpoint write was killed by the redirect port in
       rename and checked against the owners in the checkpoint unit.
     - Medium
     - Walk busy and valid come from the walk flop, so in the cycle of a
       flush they do not rise, and a walk that is restarted goes on for that
       cycle at its old step (the restarted walk writes every entry again).
       Rename holds the thread from its own redirect input in that cycle.
       The walk tags of the next step are read from the commit map with the
       commits of the cycle and registered. Rename sends its checkpoint write
       from flops, and the checkpoint unit drops the write of a thread that
       is redirected in the cycle.
     - Checkpoint unit ``walk_commits``, ``flush_during_walk`` and
       ``reset_mid``, rename unit ``walk_other_thread``, top level
       ``corner_walk_other_large``, ``corner_walk_small`` and ``rand_mix`` on
       both builds, ``make pnr-borders``
   * - DR-25
     - The capacity figures took the candidates of a group as held for a
       cycle after its events reached the allocator, because the picker's
       free set is built a cycle ahead and leaves out the whole output
       stage. A bank with three or four free registers lost one from its
       spare capacity for each candidate the group left unused (eliminated
       moves and zero idioms), and gated banks woke at the floor
       (``dr14_one_shortfall``, ``long_miss_checks``).
     - Medium
     - The allocator counts, per bank, the output stage's candidates that
       its events did not allocate, registers them, and adds them back in
       both capacity figures. The offer still leaves them out for that
       cycle, so no register is offered twice.
     - Allocator unit testbench on both builds with the model on the hold
       rule and the bound checker's capacity assertions, top level
       ``dr14_one_shortfall`` and ``long_miss_checks`` with the testbench's
       wake check, ``measure_rename_gating``, ``measure_long_miss``
   * - DR-27
     - The border rule was broken by the bank read data, which ran through
       the read mux of the register file and then through the arbiter's
       operand select of R1 into its operand registers. The plan had the
       arbiter select and register the data of every request in R1.
     - Medium
     - The arbiter registers the read port of every operand and fill lane
       with its grant, and the register file selects them in R1. The
       arbiter registers each operand's bank value apart from its other
       sources and chooses between the two registers in R2 on a registered
       flag, and the fill values go from the file straight into the cache.
       Operands and fills keep their cycles at every port of the block.
     - ``make pnr-borders`` on both builds, unit synthesis of the register
       file and the arbiter, arbiter and writeback unit testbenches, top
       level ``read_after_wb``, ``dr4_bus_hints``, ``dr6_fp3_cache_on``,
       ``dr11_fp3_fills``, the ``rand_*`` tests and ``measure_read_*`` on
       both builds
   * - DR-28
     - The large integer register cache missed the clock by 158 ps on ideal
       clocks on its insert path, from the WB1 tags through the in-place
       compare of six requests with 32 entry tags and the use-table read to
       the entry write enables. The plan had both in WB1.
     - Medium
     - The integer cache also takes the writeback bus tags. A cycle before
       WB1 it compares them with the entry tags and the WB1 tags, and reads
       the use counts that the table will hold in WB1, and registers the
       results. The FP cache does the same since DR-43. The insert keeps its
       cycle and its rules at every port.
     - Register cache unit testbench on both builds with ``a_bus_tag``,
       ``make synth-unit`` of the four cache instances
   * - DR-29
     - Low floors on the large build, one powered bank able to give two
       registers and four empty banks gated. A group with eight integer
       destinations was short by six, each request woke one bank, and the
       group waited six cycles for three wakes in a row.
     - High
     - The allocator sends the group's shortfall, the need less the offer,
       and the power manager brings back in one decision as many banks as
       cover it at two registers each: banks in their gating handshake
       first, then gated banks, then retained banks.
     - Top level ``dr29_shortfall`` (short by six, by eight and by the whole
       powered capacity at the lowest floors) and ``floors_lowest`` on both
       builds with the wake-stall limit, the power manager's bound assertion
       that a shortfall wake covers the shortfall in one decision, power
       manager unit cases
   * - DR-30
     - Reset floors, one thread renaming eight wide while its commits pause.
       A fifth empty bank was gated on a spare capacity of ten, the next two
       groups took the other banks down to two registers, and the third group
       waited about five cycles while the gating bank held 36 free registers
       and could not be woken. The spare capacity also left out the current
       offer.
     - High
     - A wake can take back a bank at any point of its gating handshake. The
       bank is offered from the decision and its switch enable rises only
       once its acknowledge reads low. The spare capacity takes out the
       candidates of the current offer as well.
     - Top level ``dr30_gating_takeback_large`` and
       ``dr30_gating_takeback_b_small`` (a short group in each cycle of a
       gating handshake, slowest switch model, every operand checked), the
       handshake-order assertions and the take-back assertion of the power
       manager's checker, allocator and power manager unit cases.
       ``dr30_gating_takeback_small`` is a known failure: the traffic of its
       seed meets no short group in two of the phases, while every check
       passes
   * - DR-31
     - With the floors programmable only by software, a long miss of a few
       hundred cycles comes and goes before software can lower them. At the
       reset floors at most three of eight banks could be gated or retained
       on the large build, and floors kept low cost both threads rename
       cycles all the time.
     - Medium
     - Two floor pairs per file, the normal pair and a long-miss pair in force
       while any thread's long-miss stall input is high, each with reset
       values.
     - Top level ``measure_long_miss`` and ``long_miss_checks`` at reset
       values on both builds, with the running thread's rename rate,
       ``measure_rename`` and ``measure_rename_gating``, ``floors_rewrite``
       (pair switches in mid-traffic), ``csr_traffic`` (floor registers)
   * - DR-32
     - Retention had no capacity test. A stalled thread's four banks were
       retained with 40 free registers, the running thread's banks were
       drained in two groups, and the third group waited for a retention
       exit. The bank then became mixed and could not be retained again.
     - Medium
     - A bank enters retention only while the spare capacity without it stays
       at or above the gating floor in force.
     - Top level ``dr32_spare_held`` on both builds with the wake-stall
       limit, the power manager's bound assertion that no bank enters
       retention against the capacity test, power manager unit cases
   * - DR-33
     - One thread in a long-miss stall, retention of its idle integer bank
       decided in X, no other bank gating, gated or retained. The other
       thread's group in the first rename stage in X+1 was short by two
       registers that only the closing bank could give. A closing bank was
       in no kind of the wake order, so the shortfall was served only in
       X+5, the first retained cycle, and the group waited five cycles.
     - Medium
     - For a shortfall wake a bank closing for retention ranks as a
       retained bank. A wake that brings it back abandons the entry, so the
       bank is on and offered from the cycle after the decision and ``ret``
       never rises. Wakes ahead of demand still take only gating and gated
       banks.
     - Top level ``ret_close_shortfall_large`` and
       ``ret_close_shortfall_small``, power manager unit case ``retclose``
       (a shortfall served in each closing step of an entry, both files,
       both builds), the take-back and abandon assertions of the power
       manager's checker
   * - DR-34
     - Small build, integer banks 0 to 2 closing for retention with 1, 0
       and 1 free registers, bank 3 on and giving its two. A group short by
       two brought back bank 0 alone (one register), its next shortfall of
       one bank 1 (none), and the next bank 2, so it waited six cycles. The
       retained banks with fewer than two free registers were ranked in
       plain bank order, and each pick that covered less cost two cycles.
       Retained banks alone can form the same chain.
     - Medium
     - The retained and closing banks with one free register share one
       rank, after every other bank, so a shortfall that reaches them brings
       all of them back in one decision. A full retained or closing bank
       takes no rank and is never brought back by a shortfall, because it
       gives nothing and would lose its retained cycles. Once the shared rank
       is reached, every gating and gated bank and every retained bank with a
       free register is on or waking, and a group still short waits for
       released registers, not for a wake. The rank mask of such a bank
       leaves out its own kind, so the decision path gets no longer.
     - Power manager unit cases ``retclose`` (``pwrmgr_small_retclose_s1``)
       and ``retchain`` (retained banks alone), top-level ``ret_chain``
       on both builds (closing and retained banks, one bank in the shared
       rank beside full banks that must stay), shortfall order and full-bank
       checks of the power checks, wake stall limit of every top-level test,
       the last-rank assertion of the power manager's checker
   * - DR-35
     - Large build, banks 0 to 2 on with 10, 10 and 36 free registers, bank 2
       empty past GATE_DELAY and not offered in X-1, banks 3 and 4 gated,
       retained banks 5 to 7. Gating of bank 2 is decided in X, while a group
       of eight in the first rename stage is offered two registers in each of
       banks 0 to 2 and is short by two. The wake of X+1 takes bank 2 back,
       which restores only what the shortfall counted on, and bank 2 is out
       of the offer in X+1, so the shortfall of X+2 (two, with bank 2
       offered again) wakes bank 3 in X+3. The group waits four cycles, where
       a shortfall wake otherwise costs two.
     - Low
     - No design change, because four cycles is within the limit of the
       requirements. The interface specification (section Wakes) gives the
       four-cycle bound for a bank whose gating was decided in the cycle that
       measured the shortfall. The bound was worked for this case, not proved
       for every variant
     - None. No test or cover point is known to reach this case (known
       issues). The four-cycle wake stall limit of the top-level tests and
       the power manager unit cases would fail a longer wait
   * - DR-36
     - The allocator's shortfall, rename's need less the offer, left the
       allocator from logic and ended in the power manager's shortfall flop,
       so the path ran logic in two units. The border check passed only
       because the net was listed with the RN1 offer and take handshake,
       whose named nets do not include it.
     - Low
     - The flop moves to the allocator, so ``al_short`` leaves a flop and is
       the shortfall of the pick of the cycle before. The power manager
       reads it where it read its own flop, so every decision keeps its
       cycle. The shortfall is no longer a border exception
     - ``make pnr-borders`` on both builds, allocator and power manager unit
       cases, the shortfall and wake checks of the top-level tests
   * - DR-37
     - One thread at six issues per cycle, each micro-op reading the result
       of the micro-op three groups before it and one of x25 to x31, which
       are written once. A cache entry's remaining uses only fell, so x25 to
       x31 were spent after their first hits and evicted first, while
       results whose one reader took the bus stayed live. Only 49% of
       operand reads came from bypass, cache or queue (large and small), and
       with one rewrite of x25 to x31 in 48 micro-ops the large build
       replayed 16.65% of its micro-ops on bank conflicts.
     - Medium
     - A cached register's remaining uses follow the use table's events a
       cycle late. Sources renamed to its tag add, and every served request
       of its tag subtracts, whatever source served it. Insertion in
       WB1, the victim order and the stale-tag rules are unchanged (Register
       cache, section Served reads and remaining uses)
     - Unit case ``uses_after_insert``, ``measure_read_three_back``,
       ``measure_read_three_back_rewrite16`` and
       ``measure_read_three_back_rewrite48`` on both builds
   * - DR-38
     - Large build, thread 0 with one group accepted in C, and in C+1 a
       mispredict of thread 0 naming checkpoint 0 while it is free or held
       by thread 1. The redirect that every unit saw was formed from the
       valid and kind alone, so rename killed the group in RN1 while the
       checkpoint unit only set its error bit. The group never appeared and
       its micro-ops were lost after an error of the issue side.
     - High
     - The checkpoint unit drives each thread's live checkpoints from a
       flop, and every unit qualifies the redirect itself, so a mispredict
       acts only when it names a live checkpoint of its thread. A group
       presented with a mispredict that does not act is taken and renamed.
       The top level keeps no logic between units
     - Checkpoint unit case ``mispredict_not_live``, the per-cycle check of
       the live vector against the unit's own ownership, top-level tests
       ``stray_ckpt_same``, ``stray_ckpt_next``, ``stray_ckpt_second`` and
       ``stray_ckpt_traffic`` on both builds, ``stray_ckpt_held_*_large``
   * - DR-39
     - Large build, thread 0 holding 14 checkpoints presents a group with a
       branch that waits for a checkpoint, and thread 1 presents a full group
       in every cycle. The waiting thread was tried again every eighth cycle
       whatever its checkpoint offer, took the first rename stage for that
       cycle, and held thread 1 back (ready low in 3 of 30 groups, 8 groups
       late).
     - Medium
     - The every-eighth-cycle retry is gone, and a group with branches is
       chosen on the checkpoint offer of its thread. The choice in force is
       that of DR-44
     - Rename unit case ``ckpt_wait_other_thread``, checker assertion
       ``a_covered_considered``, top-level test ``ckpt_wait_other_large``
   * - DR-40
     - Large build, thread 0 keeps one checkpoint free and presents a group
       with two branches, while thread 1 presents a one-branch group in every
       cycle and a checkpoint is freed every fourth cycle. Whenever two
       checkpoints were open to thread 0, thread 1's considered group took
       one in that cycle, so thread 0's group was chosen on an offer of one
       and waited 141 cycles. In other cycles, with neither group sure of
       its checkpoints, the choice fell to the group its offer did not cover
       while the other thread's group was covered, and nothing left the first
       stage (19 cycles).
     - Medium
     - A turn settles a contest for the last checkpoints. It passes with
       every reservation and when the considered group of the thread that
       holds it does not advance. The choice that uses the turn is that of
       DR-44
     - Top-level test ``ckpt_passed_meet_large``, checker assertions
       ``a_contest_turn``, rename unit testbench
   * - DR-41
     - One thread at six issues per cycle (three in the small build) with up
       to 160 micro-ops in flight, issued in random order among the ready
       ones. Each micro-op reads the result of the micro-op three groups
       before it and one of x25 to x31, which are written once. Each of x25
       to x31 had more unserved readers than the two-bit remaining-use count
       could hold, so its count stayed at 3, reached 0 after three served
       reads while readers remained, and the entry was evicted for good.
       48% (large) and 50% (small) of operand reads came from bypass, cache
       or queue.
     - Medium
     - The use table and the entries' remaining uses count in four bits
       (``USE_W``) in both builds. A count that reaches ``USE_MAX`` means
       "at least ``USE_MAX``" and is no longer lowered by served requests,
       until the register is allocated again or the entry takes a new
       register. Every entry can still be a victim, those with uses after
       those without, oldest first within each group, so held counts cannot
       lock the cache
     - Register cache unit cases ``long_lived_reader``, ``saturated_use``
       and ``saturated_entry`` on both classes and builds, checker assertion
       ``a_rem_held``, top-level tests
       ``measure_read_three_back_deep_rewrite16`` on both builds and
       ``measure_read_three_back_deep_rewrite48_large``.
       ``measure_read_three_back_deep`` on both builds and
       ``measure_read_three_back_deep_rewrite48_small`` are known failures:
       random issue order holds some first sources past three cycles, so
       fewer than half of the operands are produced within three cycles,
       while the share and replays meet their targets
   * - DR-42
     - Large build, thread 0 holding 11 checkpoints and thread 1 holding 2,
       three free, and a two-branch group of each thread waiting for credit
       in the first rename stage. With the turn of DR-40 the considered
       thread was chosen a cycle ahead without it, so when credit returned
       after a stall of one parity the considered group yielded to the turn
       holder's and no group left the first stage in that cycle.
     - Medium
     - The thread choice, made a cycle ahead, works out from flops who will
       hold the turn in the next cycle, for a take and for none, and the take
       selects between the two cases at the end. The choice in force is that
       of DR-44
     - Rename unit case ``ckpt_turn_credit`` (eight stall lengths), top-level
       tests ``ckpt_turn_credit_d0_large`` to ``ckpt_turn_credit_d7_large``,
       ``ckpt_passed_meet_large``
   * - DR-43
     - The repairs of DR-38 to DR-40 left the large power manager 87 ps short
       of the clock on ideal clocks, from the RET_IDLE field through the idle
       compare and a chain of eight capacity adders to a bank's write gate.
       The checkpoint unit, the caches and the integer allocator also lost
       slack on the same repairs.
     - Low
     - The power manager registers RET_IDLE once more, so a new value is used
       from the second cycle after the write (Interface specification,
       section Retention, and Register map), and sums the retention
       capacity as thermometer codes. The checkpoint unit forms each
       per-thread live bit from flops as kept and as taken and lets the
       reserve select at the end, and writes the ages of every offered
       checkpoint, whose old ages are never read. The FP cache compares and
       reads the use table a cycle before WB1 as the integer cache does, and
       the allocator decodes the bank states in pairs. The FP cache then
       compares on one-hot lines of each two-bit tag field and checks a free
       of the same cycle on the stored tags, and the four-bank allocators
       form the gate capacity for every need and let the need select at the
       end. Rename forms its output credit count with and without a take and
       lets the take select at the end. The other changes keep every cycle
     - Power manager unit testbench with the model of the new rule and
       ``alp_ret_idle_sva``, ``make synth-unit`` of every changed unit,
       ``make synth``, the unit testbenches and top-level tests of each
       changed unit
   * - DR-44
     - Large build, thread 1 holding three checkpoints (the youngest K) and
       thread 0 eleven, two free, thread 1 with the turn, and no credit.
       Thread 0 waits with a group of two branches and thread 1 with one of
       two and one of one behind it. Credit returns and K is resolved in
       cycle R. Thread 1's group of two took R+1, and in R+2 only K was
       offered, but the choice, made in R+1 from that cycle's offer, took
       thread 0's group, which K does not cover, and nothing entered the
       second stage. On two-thread traffic with scarce checkpoints
       (``ckpt_contest_traffic_large``) 125 of 2,072 covered first-stage
       cycles were lost this way, or to a yield after a freed checkpoint
       started a contest.
     - Medium
     - Rename works out the offer of the next cycle from the checkpoint
       unit's thread-live flops, for its own reservation and for none, with
       the unit's reserve rule. The choice, made for a take and for none and
       for each thread that could be considered, takes the turn holder's
       group in a contest, then a group that the next offer covers. The
       yield of DR-40 and the passed-over rule are removed
     - Rename unit case ``ckpt_cover_freed`` (eight stall lengths, fails on
       the choice of DR-42), checker assertions ``a_covered_considered`` and
       ``a_contest_turn``, the rename unit testbenches of both builds,
       top-level tests ``ckpt_turn_resolve_d0_large`` to
       ``ckpt_turn_resolve_d7_large``, ``ckpt_contest_traffic_large`` and
       ``ckpt_contest_traffic_b_large`` (each fails on any lost first-stage
       cycle), and ``ckpt_passed_meet_large``, which now fails on any
       contended cycle in which nothing leaves the first stage
   * - DR-45
     - The small build's deep-window read mix of DR-41 still gave 57.3% of
       operand reads from bypass, cache or queue. Three of x25 to x31 reached
       a zero count in their first cycles while readers waited, and were
       evicted as spent entries. The count read
       for an insertion held the use-table events up to the cycle before the
       bus cycle, and the entry counted events from WB1 on, so sources
       renamed and requests served in the bus cycle were never counted.
       The unit's reference model had the same gap.
     - Medium
     - The use table matches the events of the bus cycle against the bus
       tags as they arrive, registers the sums, and applies them to the
       count read in WB1 by the table's rules, so every event is counted
       once. The lookup is unchanged
     - Register cache unit case ``bus_cycle_uses`` on both classes and
       builds (with the bus cycle's events left out of the count on a copy of
       the design, both classes of the small build fail it), and the read
       tests of both builds that are not known failures.
       ``measure_read_three_back_deep_small`` is a known failure on its mix,
       for the reason given in DR-41
   * - DR-46
     - Small build, gate-level run from unknown state with reset. With four
       banks the allocator forms its spare figures for every need and the
       need selects one. After reset no group was valid, but the select read
       rename's need flops, which have no reset, so the spare capacity and
       the power manager's decisions were unknown, and 5 of 675 checks (the
       power counters) read unknown.
     - Low
     - Without a valid group the select takes the figure of need zero,
       which every figure equals then, so the result is unchanged and
       nothing after reset depends on the need flops
     - ``make gatesim`` on the small netlist of the layout call
   * - DR-47
     - Large build with move elimination on. A root holds 7 references (its
       allocation and six eliminated moves, commits held). One group has
       ``mv x1,<root>`` in slot 0, which fails the count check and takes a
       new register R with a count of one, and ``mv xk,x1`` for k = 2 to 8
       in slots 1 to 7, side by side or as a chain. Every move behind slot
       0 was eliminated onto R with no count, so R got 8 references in a
       3-bit count, the allocator held 7, and R was freed one release early
       while a mapping still named it.
     - High
     - A move chained onto a failed move's new register is eliminated only
       while that register's count (its allocation and the eliminations onto
       it in slot order) stays at or below COUNT_MAX. Otherwise it is a
       failed move of its own and takes its slot's new register. The share
       unit counts the register from the ancestor bits, which is exact while
       RN_WIDTH is at most COUNT_MAX + 1, and the rename checker asserts
       that at time zero
     - Rename unit case ``dr47_chain_on_failed_move`` on both builds (fails
       on the old share logic in the large build) and its check that no
       register allocated in a group takes more than COUNT_MAX references,
       the rename unit testbenches of both builds, and the top-level tests
       ``move_limit_fan_large`` and ``move_limit_chain_large`` (both fail on
       the old share logic), ``move_limit_fan_seven_large`` and the small
       build's ``move_limit_fan`` and ``move_limit_chain``
   * - DR-48
     - Large rename unit in layout at 400 MHz. The candidate tags crossed
       from the allocator's pick logic into rename's RN2 candidate flops,
       so the border rule gave them a 2,150 ps input delay, which left
       rename 350 ps of the 2,500 ps cycle, 250 ps after the setup
       uncertainty. The 50 ps minimum delay of every border input needs
       hold buffers in front of those flops at the fast corner, and at the
       slow corner the same buffers took the rest of the 250 ps. Two
       layout calls of the same RTL missed setup at WC on these inputs,
       by 18.2 ps (the ``make pnr`` call on abbae69) and then by 2.9 ps with the
       repair aiming for 30 ps in hand (on 3c52c42).
     - Medium
     - The allocator already loads every offer into its hold register,
       with no enable, so it held the same tags as rename's candidate
       flops. Rename now reads the tags from that register
       (``al_held_tag``) in RN2 and has no copy of its own, so the net
       leaves a flop and takes the 700 ps input delay of that class,
       which leaves 1,700 ps after the setup uncertainty. The offer valid bits
       keep their place in the RN1 handshake, and what rename shows on its
       outputs is unchanged
     - The rename unit testbenches of both builds, whose harness drives
       the held tags from its own register of each cycle's offer; the
       allocator proofs (``a_held_copy`` on the hold register); the
       top-level tests of both builds, in which rename reads the
       allocators' output; the formal rename count proof, whose wrapper
       holds the offer in registers of its own; ``make pnr-borders`` (the
       tag nets leave a flop); and the large rename unit's layout in
       ``make pnr``, which passes at +61.3 ps WC setup in the call on
       cfdcded
