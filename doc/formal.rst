Formal proofs
=============

We prove with SymbiYosys the properties that simulation misses most easily:
nothing lost or duplicated in the writeback buffer, exclusive ownership of
checkpoints, reference counts that never wrap, a lower bound on the count
that rename checks before it eliminates a move, and a bound on retries in the
read arbiter. Each proof runs one unit inside a wrapper in ``dv/formal``. The
wrapper drives every input freely, holds reset in the first cycle only, and
constrains the inputs by the contract that the unit notes and the interface
specification give. Data flops start from any value. A symbolic tracker picks
one tag, checkpoint or slot as an arbitrary constant, so a proof about it
holds for all of them.

Every proved property is also a concurrent assertion in the bound checker of
its unit (``rtl/sva``). The checkers run with assertions on in every unit
test and in the top-level runs of both simulators, the small-build run of the
team simulator included.

Running the proofs
------------------

``make formal`` calls ``dv/formal/run.sh OUTDIR``, which runs the proofs
below with a time limit each and prints one ``PASS name`` or ``FAIL name``
line per proof, with the engine, depth and time, then a closing
``N passed, N failed`` line. It exits non-zero on any failure. An undecided
proof, a time-out, a crash, a missing log, or a cover statement that is not
reached is a failure. Proof names given after ``OUTDIR`` run only those.

``FORMAL_JOBS`` sets how many proofs run at a time, ``JOBS`` where it is not
set, and the number of cores where neither is. It is capped at 4.
``make formal`` sets it to half its thread budget, because a k-induction
proof runs its base case and its step side by side, and runs the assertion
self-test (``dv/sva/selftest.sh``) as a job of its own beside the proofs.
The limits are set so that with four at a time the run ends within about
ten minutes even if every proof runs to its limit (630 s with the kill
margin, 460 s before the rename count proof was added). Proofs that need
longer, the four-bank allocator proofs and the mutant equivalence proofs,
run only when named or through ``dv/mutants/eqy/run.sh``, and so does the
bounded rename count check from reset (``count_small_bmc``).

With the whole machine, ``make formal`` runs four proofs at a time, and the
CI run of commit e85eee2 took 89 s for the ten proofs and the self-test. The
times below come from ``make formal JOBS=2``, which runs one proof at a
time.

Sizes
-----

===============  ===================================================  ==========
Build            Constants                                            Used by
===============  ===================================================  ==========
Formal build     Small build with 3 registers in each of 4 banks,     wbuf, rdarb
                 so tags are 4 bits wide. Every other constant is
                 the small build's own.
Allocator build  2 banks of 3 integer or 2 FP registers (stride 16),  alloc
                 5-bit tags, 2 rename slots, 2 release slots, 2
                 integer and 1 FP writeback ports, one thread,
                 3-bit counts with COUNT_MAX = 7
Rename build     Small build with 2-bit tags (``TAG_W = 2``,          count
                 ``TAG_SPACE = 4``), as in the rename proofs of the
                 mutant flow
Small build      As shipped                                           ckpt_small
Large build      As shipped (two threads, 16 checkpoints, reserve 2)  ckpt_large
===============  ===================================================  ==========

The run script derives the formal build and the rename build from the small
build and changes only the tag and register constants. The allocator build is
a header of its own (``dv/formal/alloc/alp_cfg.vh``). Its zero tag falls on a
hole of the second bank, as it does in both shipped builds. Checkpoint maps
play no part in ownership and fall out of the checkpoint proof. The writeback
proof checks a four-bit slice of the result value, because the data path is a
set of identical bit slices.

The allocator build keeps four entry bits at two banks. The count update
splits the entry number of its predecoded event tags to suit short
entries, so the allocator proofs also build at the four-bank formal build
(``alloc_int_banks4``, ``alloc_fp_banks4``). They run only when named
(``dv/formal/run.sh OUT alloc_int_banks4 alloc_fp_banks4``), because they
would add minutes to the formal run of CI, and are not part of ``make
formal``. Both pass by k-induction at depth 4 on the allocator RTL of this
version (48 s each, commit e39dea1, run outside the make targets).

Results
-------

The table gives a run of ``make formal JOBS=2`` on the rtl of commit
ed5e487, one proof at a time on a machine shared with other jobs (load
average from 20 to 26 on 8 cores). The proofs took 237 s in all and the
self-test 119 s after them. An earlier run with two proofs at a time took
85 s (``make formal JOBS=2`` on the tree of commit 2282e68), and one under
heavy load 247 s, with 211 s for ckpt_large (``make formal JOBS=2`` on the
tree of commit 841fbc6). Times are wall-clock times of each proof and vary
with the load, which is why the limits leave a wide margin.

The RTL of every unit proved in that run has changed since ed5e487 (the
writeback buffer in b63cc88, the arbiter in 00698b7 and 2ec0f7e, the
checkpoint unit in bef850b, fee2701 and 2ec0f7e, and the allocator in six
commits up to d5456bc), so the times and results of the table are those of
the older tree. The ``make formal`` of the CI run of commit 473bbcc passed
all twelve proofs, every one unbounded or reached (README, Measured
results), and the time of each proof in that run is not recorded.

=================  ========================================  =========  ====================  ==========  ======
Proof              Property                                  Build      Engine                Result      Time
=================  ========================================  =========  ====================  ==========  ======
wbuf_int           Nothing lost or duplicated, no overflow   Formal     k-induction, depth 8  unbounded   64 s
wbuf_fp            Same, FP class                            Formal     k-induction, depth 8  unbounded   24 s
alloc_int          Count never wraps, reads see the pending  Allocator  k-induction, depth 4  unbounded   9 s
                   update, never offered while live, every
                   free sent once
alloc_fp           Same, FP class                            Allocator  k-induction, depth 4  unbounded   11 s
alloc_int_cover    The contract leaves offer, allocation,    Allocator  cover, depth 16       reached     15 s
                   sharing to COUNT_MAX and frees reachable
alloc_fp_cover     Same, FP class                            Allocator  cover, depth 16       reached     15 s
ckpt_small         A live checkpoint is never offered        Small      abc pdr               unbounded   16 s
ckpt_large         Same, two threads                         Large      abc pdr               unbounded   75 s
rdarb_int          Retry bound of 4 attempts                 Formal     abc pdr               unbounded   3 s
rdarb_fp           Retry bound of 3 attempts                 Formal     abc pdr               unbounded   5 s
count_small        Rename's checked count of a move's root   Rename     k-induction, depth 4  unbounded   176 s
                   is never below the stored count plus the
                   pending and output increments
count_small_cover  The contract leaves checks of the         Rename     cover, depth 12       reached     14 s
                   tracked register reachable
=================  ========================================  =========  ====================  ==========  ======

The two count rows are not from that run. They come from a run of
``dv/formal/run.sh``, run outside the make targets with one proof at a time,
on the tree that added the proof (commit 308881f), beside other jobs (load
average from 7 to 13 on 8 cores), in which all twelve proofs passed in
378 s. Rename has changed since: in a813ffa it takes the candidate tags from
the allocators' hold registers, and 5c7d925 gave the wrapper those registers.
The ``make formal`` of the ``.ci/run`` of commits 6793046 and 3cfd596 passed
both count rows on that RTL; their times in that run are not recorded.

The retry bounds are tight for the small integer arbiter (the proof fails
with a bound of 3). The small FP arbiter, with one slot, meets a bound of 2,
below the interface figure of 3. We checked both on a copy of commit 88bb454
with the wrapper's ``ATTEMPT_BOUND`` lowered by one, by
``FORMAL_JOBS=1 dv/formal/run.sh OUT rdarb_int rdarb_fp`` run outside the
make targets: ``rdarb_int`` failed ``a_retry_bounded`` and ``rdarb_fp``
proved the bound of 2 in 2 s.

Properties
----------

Writeback buffer. A result accepted on the bus sits in WB1 in the next
cycle. From then on it is seen by a queue lookup with its value until exactly
one write port takes it to its bank, unless its tag is freed first. A write
in the cycle of the free still takes place, and from the next cycle on the
result is neither written nor queued. After its write no port names the
register again. The queue never receives more results than it has empty
entries.

Allocator. A reference model of the tracked register's count, kept from the
ports with no clamp, never passes COUNT_MAX. Every count read returns the
model's stored count plus pending update. The register is never offered or
allocated while its count or a pending increment is nonzero, and never
offered while RN2 holds it. It is broadcast as freed in exactly the cycle its
count goes to zero, in one slot.

Checkpoints. From its reservation until a resolution, a flush or exception of
its thread, or a mispredict on it, the tracked checkpoint is never offered.
Two offer slots never carry one id.

Read arbiter. A micro-op presented again in its slot two cycles after each
replay is not replayed on the attempt at the interface bound.

Strengthening invariants
------------------------

The allocator proof holds these relations between the wrapper's model and
the unit's flops, which make the properties inductive at depth 4:

* the stored count of the tracked register equals the model count
  (``a_model_stored``)
* the pending increments and decrements that the unit holds for the tracked
  register equal the model's (``a_model_pending``)
* the model count plus pending increments is at most COUNT_MAX
  (``a_model_bounded``)
* in every release slot that holds the tracked register, the stored count,
  the number of releases and the first-slot bit taken a cycle early agree
  with the model (``a_release_slots``)
* the unit's held candidates equal those kept by the wrapper
  (``a_held_copy``), and a held tracked register has a zero count and no
  pending increment (``a_held_free``)

The proof script connects the wrapper's probe wires to the unit's flops
after flattening. A flop that is renamed or optimized away makes the script
fail rather than leave a probe free. The writeback proof has the same kind of
invariants between its tracker and the queue (``a_track_outstanding``,
``a_track_queue_unique``, ``a_track_gone_when_idle``,
``a_track_gone_when_done``, ``a_track_not_in_wb1_when_held``).

Checks of the allocator proof
-----------------------------

To see that the allocator proof can fail, we applied these deliberate test
bugs, one at a time, to copies of the RTL and ran ``alloc_int`` on each by
hand, on the RTL before the predecoded count update and with the earlier
three-bit tags of the allocator build. They are not part of the run and not
mutants of the mutation table.

=======================  ==============================================  =====================
File                     Deliberate test bug                             First failing check
=======================  ==============================================  =====================
``alp_alloc.v``          Held candidates left in the pick free set       ``a_offer_not_held``
``alp_alloc_count.v``    Every release slot counted as the first one     ``a_release_slots``
                         for its tag (``j < s`` made ``j < 0``)
``alp_alloc_count.v``    Count read ignores pending decrements           ``a_count_read``
``alp_alloc.v``          Registers allocated by the output stage's       ``a_offer_not_live``
                         events left in the pick free set                (induction step)
=======================  ==============================================  =====================

The last row was run on the RTL that offers unused candidates of the output
stage again while their group's events are pending, with the present
allocator build.

Removing the first-slot test altogether leaves the first-slot flop unused,
so it is optimized away and the proof script stops on the missing probe,
which the run counts as a failure.

Property and assertion pairs
----------------------------

Each property of a proof, named by its label in the wrapper, and the
concurrent assertions in the bound checker that state it. Labels of the
checkers sit inside generate loops where the property holds per slot, lane,
entry or operand. The alloc rows hold for alloc_int and alloc_fp, the ckpt
rows for ckpt_small and ckpt_large, and so on.

=====  =========================  ================  ============================================
Proof  Property                   Checker           Assertion
=====  =========================  ================  ============================================
alloc  a_count_no_wrap            alp_alloc_sva.sv  a_count_no_wrap
alloc  a_count_export             alp_alloc_sva.sv  a_count_update
alloc  a_offer_not_live           alp_alloc_sva.sv  a_cand_free
alloc  a_offer_not_held           alp_alloc_sva.sv  a_cand_once
alloc  a_alloc_was_free           alp_alloc_sva.sv  a_alloc_was_free
alloc  a_free_once                alp_alloc_sva.sv  a_free_once
alloc  a_free_when_zero           alp_alloc_sva.sv  a_free_only_at_zero, a_free_every_zero
alloc  a_model_stored             alp_alloc_sva.sv  a_count_update
alloc  a_held_free                alp_alloc_sva.sv  a_held_free
ckpt   a_live_not_offered         alp_ckpt_sva.sv   a_offer_free
ckpt   a_offer_distinct           alp_ckpt_sva.sv   a_avail_distinct
rdarb  a_retry_bounded            alp_rdarb_sva.sv  a_retry_bounded
wbuf   a_track_in_wb1             alp_wbuf_sva.sv   a_accept_reaches_wb1
wbuf   a_track_in_queue           alp_wbuf_sva.sv   a_wb1_in_bank_or_queue, a_queue_entry_kept,
                                                    a_lookup_hit, a_lookup_data
wbuf   a_track_written_once       alp_wbuf_sva.sv   a_written_not_queued, a_drained_entry_leaves
wbuf   a_track_write_data         alp_wbuf_sva.sv   a_wb1_in_bank_or_queue,
                                                    a_written_not_queued, a_queue_entry_kept
wbuf   a_track_no_second_write    alp_wbuf_sva.sv   a_written_not_queued, a_drained_entry_leaves
wbuf   a_track_freed_not_written  alp_wbuf_sva.sv   a_freed_wb1_not_queued, a_queue_entry_freed
wbuf   a_track_freed_not_queued   alp_wbuf_sva.sv   a_freed_wb1_not_queued, a_lookup_freed_miss
wbuf   a_queue_no_overflow        alp_wbuf_sva.sv   a_queue_no_overflow
wbuf   a_track_queue_unique       alp_wbuf_sva.sv   a_queue_tag_unique
=====  =========================  ================  ============================================

The rename count proof has no row, because its wrapper instantiates the
checker itself (``alp_rename_count_sva.sv``) and proves its assertion
``a_count_covered``.

A checker states a property of the whole unit where the proof follows one
tracked tag or checkpoint. Some proof invariants have no concurrent twin:

* ``a_model_pending``, ``a_release_slots`` and ``a_held_copy`` compare flops
  inside the allocator's count pipeline with the wrapper's copies. Their
  effect at the ports is what ``a_count_update``, the free checks and
  ``a_cand_once`` state.
* ``a_model_bounded`` (stored count plus pending increments at most
  COUNT_MAX) rests on the count check of the interface, which credits no
  release of the share's own cycle. The allocator unit testbench also
  credits those releases, which the unit handles correctly, so a checker
  form of it fires there. The checker keeps ``a_count_no_wrap``, which holds
  under both.
* The writeback tracker invariants describe the wrapper's tracker.

The writeback lookup checks (``a_lookup_hit``, ``a_lookup_data``,
``a_lookup_freed_miss``) and the allocator check ``a_held_free`` were added
for this pairing. Verilator lint and slang of both builds
(``make lint-small``, ``make lint-large``) passed with them. After the group
capacity output of the allocator was merged, Verilator lint stopped only on
its unconnected pin at the top level. The checks did not fire in the
small-build unit tests of their units (``dv/unit/wbuf/run.sh small``, 32
cases, and ``dv/unit/alloc/run.sh small``, 72 cases, all passing). These
runs and the lint were made on the tree of commit 841fbc6, and the
allocator unit tests ran before the predecoded count update was merged.

Assumptions
-----------

* Writeback buffer: ``pm_bank_closing`` is high in the two cycles before
  ``pm_bank_wr_ok`` falls, and the results accepted for a bank never exceed
  its ``al_bank_awaiting`` count of the cycle before (writeback buffer note,
  ready rule). A batch never repeats a tag, a register gets no second
  result before its tag is freed (interface, one result per allocation), and
  no free meets its register's result on the bus (interface, writeback bus).
* Allocator: RN2 allocates only distinct candidates of the offer taken in the
  cycle before, within the need. A share reads its root on the count port of
  its slot, names a live root or one allocated in the same group, and leaves
  the count with the group's earlier events at COUNT_MAX or below (rename
  note, count check). The count read credits no release of the same cycle,
  as the interface's count check requires. Releases are unconstrained.
* Checkpoints: rename reserves only offered ids, for a thread of the build.
* Read arbiter: the first attempt has no bus hint, every retry is the same
  micro-op in the same slot with its banks readable and none of its
  registers freed in its R0 or R1, and the FP cache keeps the fills of the
  attempt before (interface, bounded retry).

The allocator cover tasks (``alloc_int_cover``, ``alloc_fp_cover``) show
that these assumptions leave the interesting cases reachable: the tracked
register is offered, allocated, read while live, shared up to COUNT_MAX, and
freed, also by two releases in one cycle.

Rename count proof
------------------

``count_small`` proves the bound assertion of rename's count path
(``alp_rename_count_sva``, design review DR-15): for the outside root of
every move in RN2, the count that RN2 checks is never below the allocator's
stored count of the root plus its pending increments and the increments on
rename's output register, capped at COUNT_MAX. The wrapper
(``dv/formal/count/alp_count_formal.sv``) holds rename alone, with every
rename file, at the small build with 2-bit tags, and instantiates the
checker of the top level unchanged. The checker is shown only the RN2
slots whose root is the tracked register, so the proof about it holds for
every root. The tracked tag (any tag but ``ZERO_TAG``) and its class are
constants of the run.

We proved it by assume-guarantee rather than on a wrapper with both
allocators. The allocators' stored counts and candidates are free inputs of
the wrapper, and the pending register that the checker reads is kept in the
wrapper from rename's events. They are constrained by the allocator contract
below, which the allocator proofs (``alloc_int``, ``alloc_fp``) prove on the
allocator except where the table says otherwise. The release bus is outside
both units, and with free releases the assertion does not hold: a mapped
register can be released to a count of zero, offered and allocated by the
group in RN2 while RN1 still reads it from the map, and then the allocation
is missing from the checked count. With the map read rule below left out,
``count_small_bmc`` finds such a trace, in which the map gets the register
through the restore and walk inputs from the checkpoint unit. So the wrapper
also assumes the release rules of the interface (release bus), in the form
that rename relies on. No proof covers that half.

===================================================  ===========================================
Assumption                                           Where it is proved
===================================================  ===========================================
The stored count of the tracked register rises       ``alloc_int``, ``alloc_fp``
only by the pending increments of the cycle before.  (``a_count_export``, ``a_model_stored``)
Releases may lower it at any time.
The pending register holds rename's allocations      ``alloc_int``, ``alloc_fp``
and shares of the cycle before.                      (``a_model_pending``)
The register is offered only with a zero stored      ``alloc_int``, ``alloc_fp``
count and no pending increment.                      (``a_offer_not_live``)
It is not offered while the offer taken by the       ``alloc_int``, ``alloc_fp``
group in RN2 or on the output register holds it.     (``a_offer_not_held``)
It is offered in one slot at most.                   Checker ``a_cand_once`` in simulation only
The tags that RN2 reads (``al_int_held_tag``,        ``alloc_int``, ``alloc_fp`` (``a_held_copy``,
``al_fp_held_tag``) are those offered in the cycle   on the hold register, for the valid slots).
before. The wrapper keeps them in its own            The output is a plain connection of that
registers, loaded from the free candidate inputs.    register, read in alp_alloc.v, not proved
It is not offered while the output register has      Follows from the two rows above and the
an increment on it.                                  share rule below, not proved on its own
A map read used by a group that leaves RN1 returns   Release rules of the interface, not proved
the register only while its stored count, pending
increments and output increments hold a
reference.
A share on the register reaches the allocator only   Release rules. The allocator proofs assume
while its stored count and pending increments hold   the same rule of rename.
a reference, or the same group allocates it.
===================================================  ===========================================

The allocator proofs run at the allocator build (two banks, 5-bit tags, two
rename slots), not at the build of this proof, and they assume rename's
count check in turn. Each guarantee that one side uses in a cycle rests only
on what the other side did in earlier cycles, which is what makes the
circular argument sound. That was argued by hand and not checked by a tool.

The proof is by k-induction at depth 4 with bitwuzla, in 176 s and 194 s in
two runs of the run script and 225 s in an earlier run, each by
``dv/formal/run.sh`` run outside the make targets on the tree of commit
308881f. Two strengthening invariants of the
wrapper make it inductive: a group held in RN1 or in the skid register keeps
the fields that the input decode gives it (``a_rn1_group``,
``a_skid_group``: a move has a destination and a valid source 0 of the same
class, a destination or source belongs to a valid slot, a zero idiom has a
destination and no integer destination is ``x0``). Without them the
induction finds a held move whose source and destination classes differ. The
proof script maps the two one-word group memories to flops and connects the
probes to them, and to the RN2 and map read nets, after flattening, so a
missing name stops the script.

``count_small_cover`` runs the same wrapper in cover mode and shows that
the contract leaves the check reachable: a check of the tracked register
(``c_checked``) and one with at least two references (``c_checked_shared``)
are reached from reset in cycle 5. ``count_small_bmc``, run only when
named, checks the assertion from reset with ``abc bmc3`` to depth 9, so
that a fault shows up with a trace from reset. It passed in 256 s
(``dv/formal/run.sh OUT count_small_bmc``, run outside the make targets on
the tree of commit 308881f), a bounded result that covers the checks of
cycles 5 to 8.

To see that the proof can fail, we applied two deliberate test bugs, one at
a time, to copies of the RTL of commit 308881f and ran ``count_small`` and
``count_small_bmc`` on each with ``dv/formal/run.sh``, run outside the make
targets. They are not part of the run and not mutants of the mutation
table. The run script counts the
failed induction step as a failure, and the bounded task gives the trace
from reset.

=======================  ==============================================  ============================
File                     Deliberate test bug                             Result
=======================  ==============================================  ============================
``alp_rename_rn1.v``     The head count leaves out the increments of     ``count_small`` fails by an
                         the group on the output register (the kept      induction counterexample
                         loop starts at ``W``)                           (47 s), ``count_small_bmc``
                                                                         in cycle 7 (32 s)
``alp_rename_rn1.v``     The head count leaves out the increments of     ``count_small`` fails by an
                         the group before it (the kept loop ends at      induction counterexample
                         ``W``)                                          (38 s), ``count_small_bmc``
                                                                         in cycle 8 (92 s)
=======================  ==============================================  ============================

Other engines were tried on the same wrapper before the proof closed.
``abc pdr`` was undecided after 13 minutes, and the induction step at
depth 4 was undecided with yices after 500 s and with boolector after
390 s, when they were stopped. The bounded check from reset slows down
quickly past cycle 6. ``abc bmc3`` took 61 s for cycle 7, and yices had not
finished cycle 6 after 90 s. These tries were run by hand, outside the make
targets, and their commands and commits are not recorded.

Mutant equivalence proofs
-------------------------

A mutant that survives its unit testbench is settled by a proof that the
mutated unit equals the design at its ports (``dv/mutants/README.rst``).
Most of them are eqy runs. Three did not finish as eqy partitions (M22,
M23, M26), so each has a miter of its own instead: the design and the mutant
read side by side, their inputs tied together, and one assertion that every
output is equal. ``dv/mutants/eqy/run.sh OUTDIR ID`` runs them
like the eqy scripts. A register can be cut, which turns it into an input
for its present value and an output for its next value in both copies, so
the proof covers every value that the copies share in every cycle. How the
kept registers start is given per proof below.

Each proof is checked against a variant, a fault with a reachable
difference that the unit testbench kills (``eqy/variants.tsv``). The same
script must find the variant unequal, or fail an assertion.

=====  ===========================  ================================  ==========================  =========  ========
Row    Build                        Registers                         Method                      Result     Time
=====  ===========================  ================================  ==========================  =========  ========
M22    Small                        All cut, with and without reset   SAT on the combinational    proved     508 s
                                                                      miter (yosys ``sat``)
M23    Small, with 2-bit tags       Without reset cut, with reset     ``abc pdr``, unbounded      proved     124 s
                                    from their reset values
M26    Small, with 2-bit tags       Seven RN2 registers kept, free    relation by ``smtbmc``      proved     42 s
                                    and equal at the start, the rest  induction of depth 2,
                                    cut                               outputs by ``abc bmc3``
M12    Small                        Eqy partitions, root selects at   ``abc pdr`` per partition,  proved     311 s
                                    zero, and a start check from      unbounded
                                    reset
M05    Large                        Eqy partitions, submodules black  ``smtbmc`` induction per    proved     77 s
                                    boxes, without reset cut          partition
M16    Large                        Eqy partitions, no register       ``smtbmc`` per partition    proved     212 s
=====  ===========================  ================================  ==========================  =========  ========

The times of the table come from ``dv/mutants/eqy/run.sh``, run outside the
make targets, since ``make mutants`` takes the settled rows from
``settled.tsv`` and runs no proof. M05, M12, M22, M23 and M26 were run on
commit 3e617b6, whose RTL is that of a66ef3d, in two streams of one proof at
a time, the eqy runs with one job (load average from 2 to 10). M16 was run on
commit 563e5bf and not again. The only later change to the share logic is a
formatting run (e356cf7), and that was not checked further.

After the further checkpoint offer and the turn on contested checkpoints,
M05, M12, M22, M23 and M26 were run again with the same script on commit
1b69d12, and M05, M12 and M26 once more on 182eaa4, after the turn also
passed on a group that does not advance (the checkpoint unit is the same on
both). Every run passed and every variant was found unequal or failed its
start check as before (M05 in 21 s, M12 in 61 s, M22 in 383 s). The table
keeps the times of 3e617b6. M05, M12, M16 and M26 were run again on
2586ce6 (share logic) and on 5c7d925 (rename reads the allocators' hold
registers), and every run passed with every variant found unequal
(``dv/mutants/settled.tsv``). M22 and M23 were not run on those trees, whose
checkpoint unit is that of ed785f7 (2586ce6) or differs from it only in a
comment (5c7d925).

M38 (``found_exit`` of the power manager starting at one) was proved
equivalent at both builds on the RTL before a full retained or closing bank
lost its wake rank. Since that change the fault brings such a bank back on
a shortfall, and the power manager testbench kills it (11 of 45 cases of
the large build, ``mutate.py apply`` on a copy of commit f3291b4), so its
proofs and their variants were removed.

The miters of M22 and M23 are built without ``-ignore_gold_x``. With
the option, ``sat`` and ``setundef -zero`` read the undefined constant of
each ignore term as zero, so the assertion checks only the output bits that
are one in the design. The earlier M22 proofs (7b3f1dd, 62be2a6 and
37fc9a8) and M23 proofs (f4f4c03 and 450b42b) were built that way. The M22
and M23 scripts, run on a unit with ``y = a`` and ``q <= a`` against one
with ``y = a | b`` and ``q <= a | b``, passed with the option and failed
without it. The M26 miters are built without the option as well (see
below).

The variants were found unequal by the same scripts: V22 (the second
checkpoint of a group stores the map of the first slot) by the SAT call, V23
(a new checkpoint marked older than free ones and those of other threads) by
``abc pdr`` with a counterexample at step 3 in 23 s on 48d6a1a (258 s on
f4f4c03 with the earlier miter), V26 (the bus match of
M03) by the output check of M26 in one bounded step, and V26L (a source that
never forwards from the group ahead) by the base case of the M26 relation.
V12 (the fault of M15) was found unequal by ``eqy/M12.eqy`` in partition
``u_rn2.rn2_src_ready``, and V12S (a root outside the group without a select
bit) failed the M12 start check. On the tree before rename was split into
its two stage modules, the rename unit testbench failed all 18 of its cases
on V12S and on V26L. It was not run on them again.

M10 (the reset value of the read arbiter's R1 port selects) had an eqy
proof over the arbiter. Its fault now reaches the arbiter output
``ra_opnd_sel``, which the unit notes hold low during reset, and the arbiter
testbench kills it on commit d695f0e, so the proof was removed.

M22 needs no reset argument, because every register is cut and the faulty
line lies outside every reset branch. M23 rests on the reset, because the
age bits differ between the copies until each checkpoint is reserved. Its
miter therefore starts from reset: the checkpoint store and the write
register ahead of it, which have no reset, are cut, and every register with
reset takes its reset value from one simulated reset cycle of the miter
(``sim -w``). The script stops if a register is left without a start value.
The tag width plays no part in the age logic, since tags only pass through
the commit maps and the checkpoint store, so the M23 proof runs with 2-bit
tags to keep the maps small. The M22 SAT call on 3e617b6 has 955,541
variables and 2,740,868 clauses (954,890 and 2,739,158 on 48d6a1a).

The rename proofs read the two stage modules (``alp_rename_rn1.v`` and
``alp_rename_rn2.v``) with the other rename files. M05 keeps them as black
boxes like the other submodules. M12, M26 and M28 flatten them, so the RN2
registers are named below ``u_rn2``. The proof copies declare every
function automatic (``dv/mutants/README.rst``), because the reader gives the
static ``count_ones`` of RN1 a driver in each of the two blocks that call
it.

The M12 partitions start the RN2 root registers ``rn2_root_ext_q`` and
``u_rn2.rn2_root_sel_q`` at zero, though they have no reset. Their power-up value
never reaches a port, because ``rn2_valid_q`` resets low, every take that
sets it also loads both registers from RN1, and the output register loads
only while the RN2 group is live. The loaded values, like the zero start,
have a select bit for every root outside the group, and M12 changes only the
ready of a root without one. ``eqy/M12_start.sby`` checks these facts on the
mutated unit from reset (reset low in the first cycle, every register
without reset free, every input free) and proved them with ``abc pdr``.
The script maps the RN1 group store to registers, which then start free, and
maps the arithmetic to gates before the checks. The adder mapping leaves a
few undefined bits, which the AIGER writer rejects, so they are made free
inputs. This only adds runs to those checked.

M26 changes only the forward selects of sources that have a producer in
their own group. The own producer overrides the tag and ready of such a
source in RN2, and a root outside the group reads its ready from a first
source that has none. For each slot that can head a chain, RN2 also
registers on the way in whether the head is forwarded from the group ahead,
the start count of a forwarded head and the increments of the group ahead on
it, and these three are kept as well. The forward flag has a reset, so the
scripts find its register through the reset mux in front of its name.
``eqy/M26_lemmas.sby`` proves by induction of depth 2 that the kept
registers of the two copies keep that relation (``eqy/M26_lemmas.sv``): the
producer and root selects are equal, the source forward selects are equal or
differ exactly as M26 makes them, the three head registers of a slot are
equal unless its first source has a producer in its own group, and an
outside root never takes its base count from a slot whose head registers
differ. The kept registers start free and equal in both copies, and every
other register is cut. ``eqy/M26.sby`` then checks that every output and
every cut register's next value are equal in any state with the relation.
Its first state is free apart from the relation and the check holds within
one cycle, so one bounded step covers every such state. ``abc bmc3`` proved
that step unsatisfiable in 73 s, and the relation took 278 s of induction
under a load average near 21 (71 s and 269 s in an earlier run, and 53 s for
the relation in a first run of the same files at a lower load). The earlier
run was on 71f90b4, and the commit of the first run is not recorded. The
times before the RN2 base count change were 65 s and 15 s, before the
chained count 40 s and 7 s, and before the split 174 s and 8 s. The commits
of those runs are not recorded here. ``smtbmc`` with yices had not finished
the same step after 15 minutes and was stopped. The gate mapping ahead of
the output check leaves a few undefined bits, which are made free inputs as
in the M12 start check.

The M26 miters are built without ``-ignore_gold_x``, so every output bit is
compared both ways. On commit 66e7e74 (the RTL of f43da1a) ``abc bmc3``
proved the output step in 9 s and the relation took 29 s. The scripts
before that had the option, and their ignore terms did not narrow the
check. Their ``setundef -undriven -anyseq`` runs ahead of the gate mapping
and turns the undefined constant of each ignore term into a free input
(3,635 of them in the output check), so the solver could clear every mask.
A small miter of ``y = a`` against ``y = a | b``, and of a cut register
``q <= a`` against ``q <= a | b``, taken through the same commands and
``abc bmc3``, failed with ``a = 0`` and ``b = 1`` through the old steps and
the new ones, and passed only with ``setundef -zero`` right after the
miter. The old scripts proved the row again on f43da1a in 13 s and 23 s,
and the old output check found V26 unequal at a bit that is 0 in the
design and 1 in the variant. These runs were made with
``dv/mutants/eqy/run.sh``, and the small miters by hand, outside the make
targets. Earlier attempts kept the same registers with no
relation stated and were left undecided: ``abc pdr`` did not get past its
first frame in about three minutes, ABC's ``dprove`` gave up after 97 s, and
``pdr`` after signal correspondence was undecided at its 600 s limit. The
commits of these attempts, and of the ``smtbmc`` try above, are not
recorded.

The rename proofs (M05, M12, M16 and M26) and their variants were run again
on the rename with chained move roots (rtl of commit ed5e487), two proofs at
a time with one eqy job each unless stated, beside other jobs (load average
from 4 to 43 on 8 cores). M16 took 531 s with one eqy job on ed5e487 and
394 s with two on 8f17e9f. A run of it with one job under a load average
near 25, on 3a5b91b, was stopped at its 600 s limit with 339 of its 359
partitions proved, so its time depends mostly on the load. M22 and M23 were
first measured with two to four proofs at a time (load average from 16 to
33), on 7b3f1dd and f4f4c03, and M22 again on commit 37fc9a8 in about
1,400 s beside a layout call (load average near 15), all with the one-sided
miters above.

The four rename proofs were run again after RN2 took over the base count
terms from RN1, first on the rtl of commit 3aed736 and then on that of
70417c5, whose rename files differ only in one function declared automatic.
The table gives the times of the second run, with two eqy jobs for M05, M12
and M16 and the M26 files beside them (load average near 21). The M12
partitions rose from 435 to 443 and those of M05 from 106 to 112. The
variants V05, V12, V12S, V16, V26 and V26L were found unequal on the first
of the two trees and not run on the second.

Rename and the checkpoint unit then changed again. A redirect is qualified
in ``alp_redir_act.v``, which both units instantiate, the per-thread live
vector of the checkpoint unit comes from a flop, and rename chooses its
thread differently. The five proofs of these units (M05, M12, M22, M23 and
M26) were run again on commit 3e617b6, with the RTL of a66ef3d, and all five
passed, with the times of the table. Their scripts needed one change, to
read ``alp_redir_act.v`` as well. M05 keeps it as a black box like the other
submodules, so the redirect qualifier is a free input of its partitions,
and the other four flatten it. The M05 partitions rose from 112 to 129 and
those of M12 from 443 to 456. ``M12_start.sby`` took 10 s, and the M26
relation 29 s with 13 s for the output step. V05 was found unequal in
partition ``pick_group`` (76 s), V12 in ``u_rn2.rn2_src_ready`` (207 s),
V22 by the SAT call (20 s), V23 at step 3 (21 s), V26 by the output step
(18 s), and V12S and V26L failed the start check and the base case of the
relation (7 s each), all on the same commit.

M26 at the large build, with full tags, was tried on the same commit with
copies of its two files that read the large build. The output step under
the relation passed ``abc bmc3`` in 1,096 s. The relation was left
undecided, since ``smtbmc`` induction was stopped at its 1,200 s limit in
step 1 and ``abc pdr`` (with the gate mapping of the output step) at its
1,200 s limit in frame 1. M26 therefore stays proved at the small build
only, and these copies are not part of the project.

What is not proved
------------------

* Progress of the writeback buffer. A result can wait in the queue while its
  bank stays unwritable.
* Retries that are not two cycles apart, or that meet a bus hint or a closed
  bank, have no bound.
* The allocator's bank order, packing, shortfall and capacity figures. Only
  the safety of the counts, offers and frees is proved.
* The checkpoint unit's further offer (``ck_avail_more``) and rename's turn
  on contested checkpoints. The checkpoint proofs leave the further offer
  unread, and the count proof takes it as a free input.
* Rename has a formal proof of its count check only, and that proof assumes
  the release rules of the interface (Rename count proof). The register
  cache, the register arrays and the control unit have no formal proof.
