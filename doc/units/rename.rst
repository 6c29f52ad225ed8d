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
                    check, credit, RN2 and output registers
alp_rename_map      Map tables with the RN1 read ports and the RN2, walk
                    and restore writes
alp_rename_dep      RN1 compares within the group and against RN2, move
                    chain roots
alp_rename_ext      RN2 values from the map read or the group ahead, and
                    source ready bits
alp_share           Count check and elimination decision
alp_rename_assign   Candidate assignment, final tags, source and previous
                    mapping resolution, allocator and use updates
alp_rename_ckmap    Thread map after a set of slots, used for the map
                    write and for each checkpoint
=================== =====================================================

Pipeline
--------

A group is accepted in cycle C when ``rn_in_valid`` is high and the
registered ``rn_in_ready`` of its thread is high, unless a redirect of that
thread arrives in the same cycle. The group is decoded on the way in. Slots
with an integer x0 destination lose their destination, moves are marked
eligible when source 0 is of the destination's class, and branches past the
second get no checkpoint.

The policy enables (``cs_move_en``, ``cs_zero_en``) are applied in the cycle
a group leaves RN1, and the candidate need is counted in that cycle from the
same values. A change therefore reaches the first group that enters RN2 after
it, and the need always matches the classification made in RN2.

In RN1 (C+1 at the earliest) the picked thread's group reads its map for
every source and destination, compares each source and destination with the
earlier slots of the group, and compares both with the destinations of the
group in RN2 when that group is of the same thread. It also follows move
chains to their root (a register from outside the group, an allocating slot
or the zero register) as if every move were eliminated. When the group
advances, the candidates on offer, the reserved checkpoint ids and one credit
are captured with it.

In RN2 the root tags are read on the count ports, the sharing logic decides
each move, allocating slots take the held candidates in slot order, and the
sources and previous mappings are resolved to the newest earlier slot or the
outside value. The map table is written at the end of RN2 with the last
writer of each entry, each branch slot writes its checkpoint with the map as
it stands after that slot, and the allocation, share and use updates are
valid during RN2. The renamed group is on ``rn_out_*`` in C+3.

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
``rn_pick_tid``, which come from registered state only. With both threads
holding a group we alternate. A thread whose group was refused for lack of
checkpoints is passed over while the other thread holds a group, and retried
every eighth cycle. The considered group advances when all of these hold:

- each class has at least as many candidates as its need, the slots with a
  destination of that class that are not zero idioms
- the checkpoint unit offers the thread as many ids as the group has branches
  (the offer of each thread comes from flops, and rename selects it by the
  picked thread)
- a credit is free
- its thread has no redirect in this cycle and is not walking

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

Count check
-----------

A move is eliminated when move elimination was enabled as it left RN1, its
source 0 is of the destination's class and the count check passes. A move
whose source is ZERO_TAG maps to ZERO_TAG with no count. Otherwise the move
adds one reference to its root tag, and the elimination must leave the count
at COUNT_MAX or below. The count is the stored count plus the net pending
update as read on ``al_*_cnt`` in the RN2 cycle, plus the earlier
eliminations of the same group onto the same tag. The pending update holds
every increment of the group ahead, so nothing needs adding for it. A register
allocated in the group starts at one.

Because a failed move adds nothing, the first COUNT_MAX minus count
eliminations onto a root succeed and every later one fails. A failed move
takes a new register, and moves chained behind it are eliminated onto that
register. The root tag is settled in RN1 and registered, a root written by
the group ahead taking that group's final tag on its way in, so the count
read starts from a flop.

Source ready bits
-----------------

A source is ready when its tag is ZERO_TAG, when ``al_*_written`` has the
tag, or when the tag is accepted on the writeback bus in the RN2 cycle. A
source produced by an allocating slot of the same group is not ready, and a
source produced by an eliminated move of the group carries the ready bit of
the move's source.

Redirects and walks
-------------------

A redirect of thread t kills its groups in RN1, in the skid register and in
RN2, and the group of t on the input is not accepted. A killed RN2 group sends
no allocation, share, use increment or checkpoint write, and returns its
credit. A mispredict loads ``ck_restore_map`` at the end of the cycle. During
a walk each ``ck_walk_valid`` cycle writes WALK_RATE entries of the thread's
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
   * - Mispredict of t, and an RN2 group of the other thread
     - The group proceeds
   * - Group in RN1 reads a register that the RN2 group of the same thread writes
     - RN2 takes the tag that group assigned
   * - Two groups back to back want the last checkpoints or the last credit
     - The first reserves them on entering RN2 and the second waits in RN1
   * - Thread waits for checkpoints while the other thread has groups
     - The other thread is picked in seven of eight cycles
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
its own thread maps, applies the count rule above to the counts of its own
allocator model, stores its own checkpoint maps and commit maps, and is
checked against every output field and every allocator and use update. The
harness also models the allocators at their ports, execution latency, the
reorder buffer with commits, squashes and branch resolution, and the issue
credits. The bound checker alp_rename_sva holds the candidate, checkpoint,
credit, kill and walk properties.

We ran every case of run.sh on both builds, the random case on seeds 1 to 4,
and all passed. Rename throughput with registers and credit
available was measured as follows:

============== =================== ==================
Build          One thread          Two threads
============== =================== ==================
Large          8.000 per cycle     8.000 per cycle
Small          4.000 per cycle     not applicable
============== =================== ==================

With one thread holding its checkpoints through a long miss, the other
thread renamed 6.99 micro-ops per cycle in the large build, and during a
walk the other thread was taken in every cycle in which it held a group.

Synthesis of alp_rename alone at the large build, slow corner, 2,500 ps
with the unit port budget of syn/alp_unit.sdc, met timing with 139 ps of
slack. The worst path runs from the thread pick state through the RN1 group
select, the compares and the root select into the registered move root tag.
The path from the count input through the elimination decision and the
candidate assignment to the checkpoint map output has 178 ps.
