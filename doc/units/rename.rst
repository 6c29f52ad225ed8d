Rename unit
===========

The rename unit (alp_rename, prefix ``rn_``) turns each group from the
rename bus into physical tags in two stages, RN1 and RN2, and registers the
renamed group at the end of RN2. The sharing logic (alp_share, prefix ``sh_``)
sits inside it and decides move elimination in RN2. We keep one speculative
map table per thread, 64 entries indexed by ``{fp, lreg}``. Entry 0 (integer
x0) is the constant ZERO_TAG and has no storage.

The unit is split into these modules:

=================== =====================================================
Module              Contents
=================== =====================================================
alp_rename          Input decode, holding registers, thread pick, stall
                    check, credit, map tables, RN2 valid and thread
alp_rename_rn1      RN1 map read index, root tags, count of each chain
                    head and of each RN2 root, branch order
alp_rename_rn2      RN2 registers, base count select, output register
                    with the events and the increments of the group
alp_rename_map      Map tables with the RN1 read ports and the RN2, walk
                    and restore writes
alp_rename_dep      RN1 compares within the group and against RN2, move
                    chain roots
alp_rename_ext      RN2 values from the map read or the group ahead, and
                    source ready bits
alp_share           Count check, elimination decision and the increments
                    of the group on each root
alp_rename_assign   Candidate assignment, final tags, source and previous
                    mapping resolution, allocator and use updates
alp_rename_ckmap    Thread map after a set of slots, used for the map
                    write and for each checkpoint
=================== =====================================================

Pipeline
--------

A group is accepted in cycle C when ``rn_in_valid`` is high and the
registered ``rn_in_ready`` of its thread is high, unless a redirect of that
thread acts in the same cycle (see ``ck_thread_live`` under Ports). The
group is decoded on the way in. Slots with an integer x0 destination lose
their destination, moves are marked eligible when source 0 is of the
destination's class, and branches past the second get no checkpoint.

The policy enables (``cs_move_en``, ``cs_zero_en``) are applied in the cycle
a group leaves RN1, and the candidate need is counted in that cycle from the
same values. The need is counted with and without the zero idioms from each
thread's group flops, and ``pick_tid`` and ``cs_zero_en`` select at the end,
which keeps the choice flop off the counts. A change therefore
reaches the first group that enters RN2 after it, and the need always matches
the classification made in RN2.

In RN1 (C+1 at the earliest) the picked thread's group reads its map for
every source and destination, compares each source and destination with the
earlier slots of the group, and compares both with the destinations of the
group in RN2 when that group is of the same thread. It also follows move
chains to their root (a register from outside the group, an allocating slot
or the zero register) as if every move were eliminated, and selects the
stored count of each slot's source 0 from ``al_int_count`` or
``al_fp_count`` (see Count path below). When the group advances, the
reserved checkpoint ids and one credit are captured with it. The offer's
valid bits serve only the RN1 stall test (a group waits while it needs more
registers than the offer holds), and neither they nor the offered tags are
copied. The allocators load every offer into their hold registers, and RN2
reads the tags from there (``al_int_held_tag``, ``al_fp_held_tag``) in the
cycle after the take.

In RN2 the base count of each move's root is selected, the sharing logic
decides each move, allocating slots take the held candidates in slot order,
and the sources and previous mappings are resolved to the newest earlier slot
or the outside value. The map table is written at the end of RN2 with the
last writer of each entry, and each branch slot writes its checkpoint with
the map as it stands after that slot. The renamed group is on ``rn_out_*`` in
C+3, and its allocation, share and use events are valid in the same cycle.

For a slot without a destination, ``rn_out_dst_tag`` and
``rn_out_prev_tag`` are ZERO_TAG. An invalid source is ZERO_TAG with its ready
bit set.

Stall rules and holding registers
---------------------------------

Each thread has an RN1 register and one skid register. The ready of a thread
for the next cycle is high when its skid register will be empty and it is not
walking, so a thread that advances every cycle is accepted every cycle. A
group in RN1 that waits for its own checkpoints stays in its own thread's
register, and the other thread keeps using RN1 and RN2.

One group is considered per cycle, named by ``rn_pick_valid`` and
``rn_pick_tid``. The thread choice is made a cycle ahead and registered, so
``rn_pick_tid`` leaves a flop and the group select and map read start from
it. The choice is formed twice, once for a take in this cycle and once for
none, and the take selects between the two at the end. Each form looks at the
groups that RN1 will hold in the next cycle (the present group, or the skid
or input group behind the one that leaves) and at the checkpoint offer that
the next cycle will bring.

That offer is worked out in rename from the checkpoint unit's thread-live
flops (``ck_thread_live``), which hold every checkpoint a thread owns after
the releases of the cycle before. The checkpoint unit registers its offer
from the same owned vector and the reservation of this cycle, so rename adds
the considered group's branches to its thread's count for the take form and
applies the unit's rule: a thread may take a checkpoint while the free count
after it still covers the reserve owed to the other thread. A checkpoint
resolved in the cycle before is still held in this cycle's offer but is free
in the next, and only the thread-live flops show it.

The choice then takes, in this order:

- the group of the thread that holds the turn, when both threads will have a
  group with branches and the offer to the holder covers its group but not
  both groups together (a contest)
- a group that its offer will cover, alternating when both are covered
- any group, alternating, when no offer covers one

A group that waits for its own checkpoints therefore never takes RN1 from a
group that can advance, and no rename cycle is lost to a contest. The turn
flop names the thread that goes first in a contest. It passes on with every
reservation, so two threads that contend for the last checkpoints take them
in turn. It also passes when the group of the thread that holds it is
considered and does not advance, for lack of registers or credit say, so the
other thread waits at most once for it. In a long stall the turn, and with it
the choice, alternates between the threads, and the group considered when
the stall ends is taken in that cycle. Thread 0 holds the turn after reset.

``ck_avail_more`` of the checkpoint unit is read only by the bound checker,
which compares the choice with the unit's own offer (``a_covered_considered``
and ``a_contest_turn``).

The considered group advances when all of these hold:

- each class has at least as many candidates as its need, the slots with a
  destination of that class that are not zero idioms
- the checkpoint unit offers the thread as many ids as the group has branches
  (the offer of each thread comes from flops, and rename selects it by the
  picked thread)
- a credit is free
- its thread has no redirect that acts in this cycle and is not walking

The need is an upper bound, so the check needs no map or count read. The
offer and the checkpoint ids on entry to RN2 already exclude what RN2 holds,
and the credit counter is decremented on that edge, so two groups back to
back never share the last checkpoint or credit. The credit counter starts at
zero after reset, counts ``rn_out_credit`` pulses, and takes back the credit
of a group killed in RN2. A count past RN_CREDIT_MAX saturates and pulses
``rn_err_credit``.

Forwarding from the group ahead
-------------------------------

The group ahead writes the map only at the end of its RN2, which is the edge
at which the next group enters RN2. A source or previous mapping that matched
a destination of that group in RN1 takes the group's final tag from the
output register instead of the stale map value. A forwarded tag that the group
ahead allocated is not ready. The checkpoint maps are built from the live map
table in RN2, which already holds the group ahead.

Count path
----------

A move is eliminated when move elimination was enabled as it left RN1, its
source 0 is of the destination's class and the count check passes. A move
whose root is ZERO_TAG maps to ZERO_TAG with no count. Otherwise the move
adds one reference to its root, and the elimination must leave the count at
COUNT_MAX or below.

The allocators export their stored counts from flops. They register
rename's events and the release bus for one cycle (the pending update) and
apply them at the end of the next, so in any cycle the stored counts lack the
events of the group on the output register and of the group before it, and
rename keeps the destination tags and the increment bits of both. The count
that a move is checked against, its base, is taken as follows:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Root of the move
     - Base
   * - Read from the map in RN1
     - Stored count selected by the map tag, plus one for each allocation or
       share of the root in the two kept groups, capped at COUNT_MAX. RN1
       selects the stored count and counts the kept increments for the
       source 0 of every slot, and both are registered and added in RN2.
   * - Read from the map, and also the outside root of a move in the group
       ahead
     - The RN1 sum above, plus that group's eliminations onto the root
   * - Written by the group ahead, which eliminated a move onto an older root
     - The RN1 sum of that older root, plus that group's eliminations onto
       it. RN1 forms the sum for the root tag of every RN2 slot, because the
       forwarded tag itself is known only late in the cycle.
   * - Written by the group ahead as a new register
     - That group's increments on the register (its allocation and the
       eliminations onto it)
   * - Allocated in the group
     - One

The group ahead is in RN2 while this group is in RN1, and the two move on at
the same edge. Its increments on each head (the eliminations onto a root it
shares with the head, or the increments on the register it wrote) are
therefore selected from its share outputs on the way into RN2 and
registered with this group, beside the RN1 counts. In RN2 each head's base is
one add of registered counts, which runs beside the same-root compare.

RN2 maps each move to the base of the head of its chain and adds the earlier
eliminations of the same group onto the same root. The count selects in RN1
use the map tag and the RN2 root tags only, never a forwarded tag, so they
start at the map read or at flops. RN1 reads the RN2 root tags from a
register of their own (``rn2_read_tag``, the zero tag on slots without an
outside root), so the root tag flops that start the same-root compare in RN2
drive neither the count select trees nor the same-root compares of RN1.
Every sum is capped at COUNT_MAX.

The increments of a group are computed per slot in RN2. For a move on an
outside root they are the successful eliminations of the group onto that
root, and the RN1 sum of that root is used when the slot's destination is
that root. For a new register they are one plus the moves eliminated onto
it, capped at COUNT_MAX. The group behind adds them to a base that is read
in its own RN1 cycle, so along a chain of moves across back-to-back groups
every link credits the releases that the stored counts hold at that cycle, as
the interface rule requires. A group in RN2 that is killed kills the same
thread's group in RN1 as well, so a base taken from it is never used.

Releases are never subtracted, so the base is never below the true count,
and an error can only turn an elimination into a real copy. Because a failed
move adds nothing, the first COUNT_MAX minus base eliminations onto a root
succeed and every later one fails. A failed move takes a new register with
a count of one, and moves chained behind it are eliminated onto that
register while its count stays at COUNT_MAX or below. A later one is a
failed move of its own and takes its slot's new register.

The share unit counts the failed move's register from the ancestor bits
alone: every earlier descendant of the failed move in the group is
eliminated onto it, so the count is one plus those descendants, and the
same-root count check stays off this term. That holds only while a group
cannot cut a chain twice, that is while RN_WIDTH is at most COUNT_MAX + 1.
In the large build only slot 7 can be cut, behind a failed move in slot 0,
and nothing can chain behind it. The bound checker asserts the width
condition at time zero (``a_share_chain_width``). The candidate need of
RN1 counts every destination that is not a zero idiom, so the offer always
covers such a slot.

Source ready bits
-----------------

A source is ready when its tag is ZERO_TAG, when ``al_*_written`` has the
tag, or when the tag is accepted on the writeback bus in the RN2 cycle. A
source produced by an allocating slot of the same group is not ready, and a
source produced by an eliminated move of the group carries the ready bit of
the move's source.

Ports
-----

The rename bus, the renamed-group bus, ``rn_out_credit`` and the redirect
inputs are the ports of ``alp_top``. ``F`` is ``int`` or ``fp``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``rn_in_*``
     - in
     - Rename bus
   * - ``rn_in_ready``
     - out
     - Registered ready per thread
   * - ``rn_out_*``
     - out
     - Renamed group, from the output register
   * - ``rn_out_credit``
     - in
     - Returns one output credit
   * - ``cs_move_en``, ``cs_zero_en``
     - in
     - Move elimination and zero idiom enables
   * - ``rn_pick_valid``, ``rn_pick_tid``
     - out
     - Group considered in RN1 and its thread (``rn_pick_tid`` from a flop)
   * - ``rn_pick_int_need``, ``rn_pick_fp_need``
     - out
     - Upper bound of the group's allocations per class
   * - ``rn_pick_take``
     - out
     - The group moves into RN2 and takes the offers
   * - ``al_F_cand_valid``
     - in
     - Valid bits of the allocators' offer, in the RN1 cycle
   * - ``al_F_held_tag``
     - in
     - Tags of the offer of the cycle before, from the allocators' hold
       registers, for the group in RN2
   * - ``al_F_count``
     - in
     - Stored counts, for the count check
   * - ``al_F_written``
     - in
     - Written bits, for the source ready bits
   * - ``wb_F_valid``, ``wb_F_ready``, ``wb_F_acc_tag``
     - in
     - Writeback bus valid bits and tags, and the writeback buffer's ready
       flop. A result is accepted when both are high, for the source ready bits
   * - ``rn_alloc_tid``, ``rn_F_alloc_valid``, ``rn_F_alloc_tag``,
       ``rn_F_share_valid``, ``rn_F_share_tag``, ``rn_F_use_valid``,
       ``rn_F_use_tag``
     - out
     - Events of the group on the output register, as below
   * - ``ck_avail_valid``, ``ck_avail_id``
     - in
     - Checkpoint offer of the checkpoint unit
   * - ``ck_avail_more``
     - in
     - Checkpoints each thread could take beyond one group's worth, read
       by the bound checker only
   * - ``rn_ck_reserve``
     - out
     - Takes the offered ids as the group enters RN2
   * - ``rn_ck_write``, ``rn_ck_write_id``, ``rn_ck_write_tid``,
       ``rn_ck_write_map``
     - out
     - Checkpoint writes of the RN2 group. The valid, id and thread leave
       flops, and the maps end in the checkpoint unit's write register
   * - ``ck_restore_valid``, ``ck_restore_map``
     - in
     - Map restore after a mispredict
   * - ``ck_walk_busy``, ``ck_walk_valid``, ``ck_walk_step``, ``ck_walk_tag``
     - in
     - Commit-map walk
   * - ``redir_valid``, ``redir_kind``, ``redir_ckpt``
     - in
     - Redirects per thread, from the top-level ports
   * - ``ck_thread_live``
     - in
     - Checkpoints held by each thread, from the checkpoint unit's flops. A
       mispredict acts only on a checkpoint held by its thread, and any other
       redirect but kind 3 acts
   * - ``rn_ev_uops``, ``rn_ev_stall``
     - out
     - Renamed micro-ops and rename stall cycles, for the counters
   * - ``rn_err_credit``, ``rn_err_proto``
     - out
     - Credit and rename protocol error pulses, from flops

Events
------

The events leave from the output register and are valid in the cycle the
group is on ``rn_out_*``. Their tags are the group's own output tags.

=============================================== ===============================
Port                                            Meaning
=============================================== ===============================
``rn_alloc_tid``                                Thread of the group, equal to
                                                ``rn_out_tid``
``rn_int_alloc_valid``, ``rn_fp_alloc_valid``   Slot allocated a register of
                                                the class, tag on
                                                ``rn_*_alloc_tag``
                                                (``rn_out_dst_tag``)
``rn_int_share_valid``, ``rn_fp_share_valid``   Move of the slot eliminated
                                                onto ``rn_*_share_tag``
                                                (``rn_out_dst_tag``)
``rn_int_use_valid``, ``rn_fp_use_valid``       Source reads a register of the
                                                class other than ZERO_TAG,
                                                tag on ``rn_*_use_tag``
                                                (``rn_out_src_tag``)
=============================================== ===============================

Redirects and walks
-------------------

A redirect of thread t that acts kills its groups in RN1, in the skid
register and in RN2, and the group of t on the input is not accepted. A
redirect that does not act changes nothing in the unit. A killed RN2 group
never reaches the output register, so it sends no allocation, share or use
event, and returns its credit. Its checkpoint write leaves rename's flops in
the kill cycle anyway, and the checkpoint unit drops it. The checkpoint unit
registers the restore, so a mispredict in cycle C loads ``ck_restore_map``
at the end of C+1, before any group of the thread can read the map. During a
walk each ``ck_walk_valid`` cycle writes WALK_RATE entries of the thread's
map through the same write ports. The ready of a walking thread is low from
the cycle after the redirect through the cycle of the last walk step. An
exception or flush in the first cycle after reset starts no walk, so it does
not hold the ready low in the second cycle.

Where events meet
-----------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Events in one cycle
     - Outcome in the unit
   * - Mispredict of t, and the RN2 group of t eliminates a move that saturates a count
     - The group is killed, none of its increments reach the allocators, and its credit returns
   * - Chain of moves onto one root across back-to-back groups
     - Each group adds the increments of the group ahead to its own RN1 sum, so the count never passes COUNT_MAX and releases are credited along the chain
   * - Group in RN1 reads a root from the map while the RN2 group eliminates a move onto it
     - RN2 adds the RN2 group's eliminations onto that root to the RN1 sum
   * - Mispredict of t, and an RN2 group of the other thread
     - The group proceeds
   * - Group in RN1 reads a register that the RN2 group of the same thread writes
     - RN2 takes the tag that group assigned
   * - Two groups back to back want the last checkpoints or the last credit
     - The first reserves them on entering RN2 and the second waits in RN1
   * - Thread waits for checkpoints while the other thread has groups
     - The other thread is chosen every cycle, and the waiting group once its offer covers it
   * - The considered group would take checkpoints offered to the other thread's waiting group
     - The thread that reserved last waits one cycle and the other thread's group goes first
   * - Flush of t, and a group of t on the input
     - The group is not accepted, and the ready of t stays low until the walk ends
   * - Walk of t while the other thread renames
     - The other thread is picked every cycle

Protocol errors pulse ``rn_err_proto`` one cycle after the group is accepted:
an integer x0 destination, or more than CKPT_PER_GROUP branches.

Verification
------------

The unit testbench in dv/unit/rename runs alp_rename with alp_ckpt under
Verilator with assertions on. Its C++ reference model renames slot by slot on
its own thread maps, stores its own checkpoint maps and commit maps, and is
checked against every output field and every event. Its allocator model
stores each cycle's events a cycle after they are pending, drives the stored
counts on ``al_int_count`` and ``al_fp_count``, and holds each offer from the
cycle its group enters RN2 until the group's events are pending. In place of
the allocators' hold registers the harness keeps its own copy, loaded from
each cycle's offered tags at the rising edge, and drives it on
``al_int_held_tag`` and ``al_fp_held_tag``. The model's
count rule is the one of the interface. When a group leaves RN1 the model
takes the stored counts of that cycle plus every increment of its own that
is not stored yet, the group ahead's included, for every root. The harness
also models execution latency, the reorder buffer with commits, squashes and
branch resolution, and the issue credits. The allocator model checks at every
edge that no count passes COUNT_MAX.

The cases dr15_move_chain and dr15_move_chain_mispredict run move chains
across back-to-back groups onto one root, every length from 3 to 6 groups at
every starting count from 3 to 6. From the second link on, each group also
moves the chain's first source, which it reads from the map while the group
ahead eliminates a move onto the same register. The second case mispredicts
in every cycle in which the RN2 group saturates a count. Both cases fail
unless some count check takes its base from the group ahead in a group that
saturates.

The case dr15_move_chain_release runs 200 back-to-back groups on one root
with commits enabled. Each group moves the root into a register that an
earlier group also took from it, so each commit releases a reference to the
root, and moves the destination that the group ahead eliminated onto the
root. The case fails unless some move is eliminated onto a root whose count
after the group ahead was COUNT_MAX, which happens only when releases are
credited along the chain.

The case dr47_chain_on_failed_move holds commits while it brings root x9 to
COUNT_MAX (its allocation and six moves) and root x17 to one below. One
group then moves x9 into x1 and x1 into every later slot, a second does the
same as a chain (``mv x2,x1``, ``mv x3,x2`` and so on), and a third moves
x17 into x23, which takes the last reference, and the copy x24 into every
later slot. A group right behind the first moves x2 and the first group's
last destination again, so its bases come from the counts the first group
leaves. In the large build slot 7 of the first two groups must be a copy
with a new register, and in the third every move behind the copy is
eliminated. The case fails unless some move is eliminated onto a failed
move's register and, in the large build, some such move copies. The
testbench also checks on every group at the output that no register
allocated in the group gets more than COUNT_MAX references from the
allocation and share events.

The case stray_redirect_rn2 drives, in about half the cycles in which a
group of thread 0 is in RN2, a redirect of thread 0 that does not act:
kind 3, or a mispredict naming a checkpoint that thread 0 does not hold and
that was not freed in the last two cycles. The group must reach the output
in the next cycle, and the checkpoint error must follow each such
mispredict one cycle later and at no other time. The case fails with fewer
than 20 redirects of each kind.

The case ckpt_wait_other_thread (large build) lets thread 0 take 14
checkpoints in groups of two branches, none resolved, and then present a group
with one branch, which waits. From two cycles after that group is accepted,
thread 1 presents a full group in every cycle in which its ready is high, 48
groups with a branch in one of every twelve. The case fails if thread 1's
ready is low in any of those cycles, if any of its groups is shown other than
three cycles after it was accepted, if thread 0's waiting group leaves before
thread 1 is done, or if that group is not shown once thread 0's commits are
let go. The expected cycles come from the interface rules, not from the
design.

The case ckpt_turn_credit (large build) builds a contest at a credit stall.
Thread 0 holds eleven checkpoints and thread 1 two, thread 1 reserving last,
so three are free and thread 0 has the turn. Groups of thread 0 without
branches use up the output credits. Thread 0 then presents a group of two
branches in cycle A and thread 1 one in A+1, and from cycle R = A+1+d a
credit is returned in every cycle, for d from 0 to 7. Because rename
sustains one group per cycle whenever credit, registers and checkpoints
allow, the case fails unless a group enters RN2 in R+1 for every d.

``ckpt_cover_freed`` (large) has a freed checkpoint meet a credit stall.
Thread 1 holds three checkpoints, the youngest K, and thread 0 eleven,
thread 0 reserving last, so two are free and thread 1 has the turn. Groups of
thread 0 without branches use up the credits. Thread 0 presents a group of
two branches in cycle A, and thread 1 one of two branches in A+1 and one of
one branch in A+2. In R = A+2+d a credit is returned, and then one in every
cycle, and K is resolved in R, for d from 0 to 7. The groups have no
destinations. The testbench keeps its own account of the checkpoints each
thread may take, counting one resolved in this cycle or the one before as
still held, and fails a cycle after R in which a waiting group is covered,
a credit is free and no group enters RN2. It also needs a group in R+1 and,
when thread 1's group of two branches took R+1, its group of one branch in
R+2.

The bound checker alp_rename_sva holds the candidate, checkpoint, credit,
kill, event and walk properties. It also checks, against the checkpoint
unit's offer of the cycle, that the considered group is covered whenever a
group in RN1 of a thread without a redirect is covered and the considered
thread has none (``a_covered_considered``), that in a contest the thread
that holds the turn is considered (``a_contest_turn``), that the considered
thread holds a group, and that no walking thread holds a group in RN1. The
kill property (``a_killed_no_output``) and the cover helpers take the
redirects that act. At the top level, alp_rename_count_sva
checks in every cycle that the base of every move in RN2 is at least the
allocator's stored count of its root plus the allocator's pending increments
and those of the output register, capped at COUNT_MAX.

``make test`` runs ``dv/unit/rename/run.sh`` for both builds: 27 runs on the
large build and 21 on the small build, with the random case on seeds 1 to 4.
Every run passes.

Rename throughput with registers and credit available, from the cases
``throughput_one_thread`` and ``throughput_two_threads`` (``make test``):

============== =================== ==================
Build          One thread          Two threads
============== =================== ==================
Large          8.000 per cycle     8.000 per cycle
Small          4.000 per cycle     not applicable
============== =================== ==================

With one thread holding its checkpoints through a long miss
(``long_miss_ckpt_hold``, ``make test``), the other thread renamed 7.899
micro-ops per cycle in the large build. During a walk
(``walk_other_thread``, 83 walk cycles on the large build) the other thread
was taken in every cycle in which it held a group.

Synthesis and layout figures of the unit are given in the README (Measured
results). The worst large path with ideal clocks runs from the RN2 root tag
flops (``rn2_root_tag``) to the checkpoint write maps (``rn_ck_write_map``),
which end in the checkpoint unit's write register.
