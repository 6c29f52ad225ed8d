Register allocator
==================

The allocator (``alp_alloc``, prefix ``al_``) keeps a 3-bit reference count,
an owner thread and a written bit for every physical register of one class,
and offers free registers to rename. There is one instance per class, chosen
by ``IS_FP``. The unit is split into the count array (``alp_alloc_count``),
the occupancy counts (``alp_alloc_occ``) and the candidate picker
(``alp_alloc_pick``). Both the count array and the picker sum thermometer
codes through one balanced tree module (``alp_alloc_therm``). The picker's
free-entry search calls the same add (``therm_add`` in
``rtl/include/alp_therm_add.vh``) at every node of its tree.

=========================  ==========  ==========  =======================
Parameter                  Large       Small       Notes
=========================  ==========  ==========  =======================
Registers (int / FP)       288 / 256   160 / 128   8 or 4 banks
Candidates per pick        8           4           at most 2 per bank
Allocations per cycle      8           4           from rename's output
Shares per cycle           8           4           eliminated moves
Releases per cycle         8           4           release bus slots
Count width                3           3           saturates at 7
=========================  ==========  ==========  =======================

Counts
------

Allocations and shares leave rename's output register, a cycle after their
group's RN2 cycle. They and the releases of this class on the release bus
arrive in cycle X, are registered as the pending update and are applied at
the end of X+1. A commit slot drops its previous tag, a squash slot drops its
own tag, and releases of the zero tag or of the other class are ignored.
Every reader inside the unit in X+1 sees the stored count plus the pending
update: the free test of the picker, the written-free check and the free
broadcast.

The stored counts leave the unit on ``al_count`` straight from the count
flops, three bits per tag, with the entries of tags that are not registers
tied to zero. Rename adds the increments that the stored counts do not hold
yet itself.

The pending update is the net of all events of the cycle, so several
releases of one tag, a release and a share of one tag, and an allocation
beside releases of other tags all combine. An allocation counts as one
increment. The result is clamped to 0 to 7.

* A register is freed in X+1 when its stored count is nonzero and the count
  with the pending update is zero. The free test is registered, and the tag
  goes out on ``al_free_valid`` and ``al_free_tag`` in X+2 from flops, in the
  slot of the lowest release that named it, so a tag is sent once.
* A release that would take a count below zero leaves it at zero and pulses
  ``al_err_underflow`` in X+2. A release of a tag that is not a register is
  treated the same way.
* A result accepted on the writeback bus for a tag whose count (stored plus
  pending) is zero pulses ``al_err_wfree`` in the next cycle. A result for a
  tag that is not a register pulses it as well. Results for the zero tag are
  ignored.
* A count above 7 is a protocol error of rename (its saturation check must
  prevent it). The count holds 7 and the bound checker fires.

The owner thread is stored from the pending update, at the end of X+1 like
the count, and in X+1 a pending allocation already overrides it. The written
bit takes the allocation straight from the event inputs: it is cleared at the
end of X, so ``al_written`` is the flop itself and reads low from X+1 on. Each
event tag is split into one-hot bank, high and low entry fields in X, and every
register ANDs three of them, as the count update does a cycle later.

A result sets the bit at the end of the cycle in which it is accepted, and the
bit reads high from the next cycle. The cases that meet on one register are:

* A result in X+1 or later sets the bit over the cleared value, so the new
  incarnation reads written from the cycle after its result.
* A result in X is for a register that is still free, which is an error of
  the issue side (``al_err_wfree`` pulses). The allocation wins, and the bit
  reads low from X+1.
* A register whose stored count is zero drops its bit in every cycle without
  a result. A freed register therefore reads low from two cycles after its
  count reaches zero, which is before it can reach RN2 again, so a source
  forwarded from the allocating group's eliminated move never sees the old
  incarnation's bit.
* A group killed in RN2, or one whose slots all share or map to zero, sends
  no allocations, so the bits of its candidates stay as they were (low, as
  the registers are free).

Occupancy
---------

A register is live while its stored count is nonzero or an increment for it
is pending. ``al_bank_live`` counts the live registers of each bank by owner
thread, and ``al_bank_awaiting`` counts the live registers of each bank whose
written bit is clear. Both leave flops. They are counted a cycle ahead over
the registers whose count will be nonzero after the edge, with the
allocations that will then be pending added as extra terms of the same
trees, so each port shows the live set of its own cycle.
A bank is owned by a thread while only that thread has live registers in it,
mixed while both do, and empty otherwise.

The picker ranks banks by the ownership and occupancy of the cycle before,
which keeps the population counts off its path. Ties in occupancy go to the
lower bank index. After reset the order is the bank index.

Candidate picker
----------------

For a pick in cycle Y (``rn_pick_valid``, thread ``rn_pick_tid``) the picker
offers up to eight candidates, at most two per bank, thermometer coded from
bit 0 in preference order. Without ``rn_pick_valid`` the offer is empty.
Banks are taken in this order, most occupied first within each step:

1. Banks with ``pm_bank_on`` that the thread owns, or that are mixed.
2. Banks with ``pm_bank_on`` that are empty.
3. Banks with ``pm_bank_waking`` (and ``pm_bank_on`` low).
4. Banks with ``pm_bank_on`` owned by the other thread.

A bank with neither signal is never offered. A register is offered only if
its stored count is zero, no increment for it is pending, and it is not a
held candidate (see below). The offer therefore never holds the zero tag, a
live register, a register whose count reaches zero in cycle Y, or a held
register.

The last two offerable registers of a bank are its reserve. Within each step
of the order above, the picker first offers the registers beyond the reserve
of every bank of the step, most occupied bank first, and then the reserve
registers of the same banks, most occupied first. Only then does it move to
the next step. A bank gives at most two in all:

=================  ===============  ============
Offerable          Beyond reserve   From reserve
=================  ===============  ============
4 or more          2                0
3                  1                1
2                  0                2
1                  0                1
=================  ===============  ============

The thread's own banks therefore give up their reserve before an empty bank
is opened, and a full group is covered while every powered bank keeps two
offerable registers. The offer is maximal under these rules: it stops only at
eight candidates or when no bank has more to give.

The search for free entries is pipelined. At the end of each cycle the picker
keeps the first four entries of every bank whose count will be zero in the
next cycle, leaving out the candidates RN2 holds at that time and the
registers that the events on the inputs allocate, and counts these entries up
to six. The held registers of each bank are counted from the
offer at the same time. In the pick cycle a bank's offerable count is the kept
count less its held registers, which is exact up to four because RN2 holds at
most two per bank. The first two kept entries that RN2 does not hold are
offered. Counts and slot numbers are thermometer coded in the picker, so each
sum is a balanced tree of AND-OR levels.

This relies on rename sharing only a register with a nonzero count or one
allocated by the same group. A register free by its count then has no
pending share, and the picker does not test for one.

Held candidates
---------------

A taken offer (``rn_pick_valid`` and ``rn_pick_take`` in cycle Y) is held in
two stages, but only its first ``rn_pick_need`` candidates, because RN2 takes
candidates in order and never more than the need.

=====  ==================================  ====================================
Cycle  Group                               Hold
=====  ==================================  ====================================
Y      In RN1, offer taken                 None, the offer is made again in
                                           every cycle
Y+1    In RN2                              RN2 stage, ends in this cycle on a
                                           redirect of the group's thread
                                           that acts
Y+2    On rename's output register, its    Output stage
       events on the allocator's inputs
Y+3    Events in the pending register      Ended, the counts cover the
                                           allocated registers, and unused
                                           candidates are free
=====  ==================================  ====================================

The offer of every cycle leaves out the candidates of both stages. The kept
entries of Y+3 are found in Y+2 from a free set that leaves out the registers
allocated by the events of Y+2, decoded from the event tags in the cycle they
arrive. A candidate that the group left unused (an eliminated move or a zero
idiom) is therefore offered again from Y+3, the first cycle in which it is
not held, and the capacity figures of Y+3 count it as free as well. A
candidate past the need is not held and stays on offer in Y+1.

A redirect that acts (see ``ck_thread_live`` under Ports) of the thread that
took the offer, in Y+1, kills the group in RN2, and rename never sends its
events. The candidates of the RN2 stage return to the free set in the kill
cycle, count as free in the capacity of that cycle, and are offered again
from Y+2. They are still left out of the offer in the kill cycle itself,
which keeps the redirect off the slot select.

The kill arrives late, because whether a mispredict acts depends on the
checkpoint unit's live flops. We therefore run the search for kept entries
twice, on the free set with and without the RN2 stage, and the kill only
selects the result per bank before the flops. It reaches the spare count and
the hold stages through per-bank terms, each also gated by a held register of
its bank, so the kill net itself drives a few gates. A redirect in
Y+2 does not touch the output stage, because its group has left rename.

A register freed in cycle X+1 (its free on the outputs in X+2) is offered
from X+2. It can reach RN2 in X+3 and rename's output in X+4, two cycles
after the registered free, so the register cache and the write queue drop
the old tag before the new one can be used.

``al_held_bank`` marks the banks holding a candidate of either stage, from
a flop, in the cycle the stage holds it. In the cycle of a kill in RN2 it
still marks the banks of the killed group, because the flop was loaded from
the take of the cycle before, and from the next cycle it does not.
``al_offer_bank`` marks the banks of the offer of the cycle before, also
from a flop. A bank that the power manager gates on these can still give a
candidate to the current offer, and if the group takes it, ``al_held_bank``
shows the bank in the next cycle, in time for the abandon check.

``al_short`` is the shortfall of the pick of the cycle before: for a valid
pick, ``rn_pick_need`` less the number of valid candidates when the need is
larger, and zero otherwise or without a valid pick. It comes from a flop
that reset clears. The power manager brings back enough banks to cover it
at two registers each.

Group and spare capacity
------------------------

All capacity figures sum over the banks with ``pm_bank_on`` or
``pm_bank_waking``, with f the bank's free registers (zero count, no pending
increment) less its held candidates (the output stage, and the RN2 stage
unless its group is killed in this cycle), and t the candidates of this bank
among the first ``rn_pick_need`` of the current offer (none without a valid
pick):

=================  =========================================================
Output             Per bank
=================  =========================================================
``al_group_cap``   ``min(f - t, 2)``
``al_bank_spare``  ``min(max(f - t - 2, 0), 2)``, what is left after the
                   current offer and one more full offer of two from every
                   bank, two bits per bank
``al_gate_cap``    The sum of ``al_bank_spare`` over the banks
=================  =========================================================

``al_group_cap`` is the largest group the picker can cover in the next
cycle if the RN1 group moves on. None of the figures waits for
``rn_pick_take``, so they are low by the group's candidates in a cycle in
which the group stalls. A bank that is neither on nor waking shows a spare of
zero. The value of each figure seen in cycle Y was computed from the state and
the bank signals of cycle Y-1, and all read zero in the first cycle after
reset.

``al_bank_spare`` and ``al_gate_cap`` leave flops written in the same cycle,
so the power manager always sees a total that equals the sum of the bank
figures. ``al_group_cap`` is registered in two parts: the capped sum before
the take, and one bit for each reserve register that the take removes from
a bank. A register taken from beyond the reserve leaves ``min(f - t, 2)`` as
it was, so only reserve registers lower the figure. The reserve bits are
counted and subtracted after the flops, because the take comes late from the
slot select and the count does not fit ahead of them. The power manager reads
``al_gate_cap``, ``al_bank_spare`` and ``al_held_bank``, and not the group
capacity.

The output stage holds every candidate up to the need, including those of
moves and zero idioms that the group eliminated, because the allocator learns
which were used only from the group's allocation events. They count as held
in Y+1 and Y+2 and as free from Y+3, in the offer and in both figures.

The spare figures do not use the free set of the picker. They count f as the
bank size less the bank's live registers (``al_bank_live``, both threads) and
its held candidates of both stages, from the held counts per bank. Unused
candidates of the group whose events are pending are neither live nor held,
and the picker's kept entries hold them too, so the two figures agree on f.
The picker's kept counts are exact only up to four free registers, which is
too few for a bank that gives two to the current offer. The take then only
selects one of three precomputed values per bank.

Ports
-----

The names are those of the module. In ``alp_top`` the outputs, the need,
the events and the results carry the class (``al_int_cand_valid``,
``rn_pick_fp_need``, ``rn_fp_share_tag``, ``wb_int_tag``), the bank inputs
are the power manager's ``pm_F_bank_offer`` and ``pm_F_bank_waking``, and
the pick, the release bus and the redirects are shared by both instances.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``rn_pick_valid``, ``rn_pick_tid``, ``rn_pick_need``
     - in
     - A group in RN1, its thread and the upper bound of its allocations of
       this class
   * - ``rn_pick_take``
     - in
     - The group moves into RN2 and takes the offer
   * - ``al_cand_valid``, ``al_cand_tag``
     - out
     - Offer of the cycle, thermometer coded from slot 0, combinational.
       The top level takes only the valid bits, and ``al_cand_tag`` is
       left open there
   * - ``al_held_tag``
     - out
     - Tags of the offer of the cycle before, from the hold register, which
       loads every offer. Rename's RN2 reads them
   * - ``rn_alloc_tid``, ``rn_alloc_valid``, ``rn_alloc_tag``
     - in
     - Allocations of the group on rename's output register
   * - ``rn_share_valid``, ``rn_share_tag``
     - in
     - Eliminated moves of that group, one increment each
   * - ``redir_valid``, ``redir_kind``, ``redir_ckpt``
     - in
     - Redirects per thread. One that acts ends the RN2 hold of that thread's group
   * - ``ck_thread_live``
     - in
     - Checkpoints held by each thread, from the checkpoint unit's flops. A
       mispredict acts only on a checkpoint held by its thread, and any other
       redirect but kind 3 acts
   * - ``rl_valid``, ``rl_commit``, ``rl_fp``, ``rl_tag``, ``rl_prev_tag``
     - in
     - Release bus, the slots of this class
   * - ``wb_valid``, ``wb_ready``, ``wb_acc_tag``
     - in
     - Writeback bus valid bits and tags, and the writeback buffer's ready
       flop. A result is accepted when both are high, for the written bits
       and the write-to-free error
   * - ``pm_bank_on``, ``pm_bank_waking``
     - in
     - Banks that may be offered
   * - ``al_count``
     - out
     - Stored count of every tag, from flops
   * - ``al_free_valid``, ``al_free_tag``
     - out
     - Registered free, one slot per release slot
   * - ``al_written``
     - out
     - Written bit of every tag, from flops
   * - ``al_short``
     - out
     - Need less the offer of a valid pick when positive, else zero, from a
       flop a cycle after the pick
   * - ``al_bank_live``, ``al_bank_awaiting``
     - out
     - Live registers per bank and thread, and live registers without a
       result per bank, from flops
   * - ``al_offer_bank``, ``al_held_bank``
     - out
     - Banks of the offer of the cycle before, and banks holding a candidate
       of either hold stage, from flops
   * - ``al_group_cap``, ``al_gate_cap``, ``al_bank_spare``
     - out
     - Group capacity, spare capacity and spare capacity per bank, as above
   * - ``al_err_underflow``, ``al_err_wfree``
     - out
     - Error pulses, from flops

Reset
-----

Counts, pending valid bits, written bits, both hold stages, the registered
free, the capacity, spare and bank outputs, the bank order and the kept
entries are reset. After reset every register is free with a count
of zero, and a pick in the first cycle after reset gets a full offer from the
powered banks. Owner bits and the tags of pending events and held candidates
are data and are not reset.

Checks
------

The bound checker ``alp_alloc_sva`` keeps its own copy of the pending update
and of both hold stages from the ports and asserts that:

* no count passes 7 and ``al_count`` follows the net update of the cycle
  before,
* an underflow pulses the error and nothing else does, and likewise for a
  result to a free register,
* every offered candidate is a register with zero stored count, no pending
  increment, in a bank that is on or waking, and held by neither stage,
* the offer is thermometer coded, has no tag twice and at most two per bank,
* no candidate has a nonzero count with the pending update, which is what
  the picker reads,
* ``al_group_cap`` and ``al_bank_spare`` equal the figures computed from the
  checker's own copy, registered like the outputs, ``al_gate_cap`` equals the
  sum of ``al_bank_spare``, and ``al_held_bank`` marks exactly the banks of
  both stages,
* ``al_short`` is the need of the valid pick of the cycle before less its
  valid candidates, when positive, and zero after reset,
* a tag allocated in one cycle reads not written in the next, and a tag with
  a result accepted in one cycle and not allocated in it reads written in the
  next,
* the events of the cycle after a kill in RN2 allocate nothing,
* every share names a register with a nonzero count or one allocated in the
  same cycle,
* every allocated tag was free and is a candidate of the output stage,
* every registered free names a tag whose count went to zero in the cycle
  before, once, and every such tag is sent.

Testbench
---------

``dv/unit/alloc/run.sh BUILD OUTDIR`` builds the unit for both classes with
assertions on and runs every case on three seeds. The C++ harness holds a
reference model of counts, pending update, frees, owner, written bits,
occupancy, the pick rules, both hold stages, the registered free, the
shortfall and the capacity figures (the spare one per bank), and checks every
output in every cycle. Its allocation
events come from the group on the output register, two cycles after the
take, and use all, some or none of the candidates of the output stage. The offer is checked for legality and for the exact bank sequence that
the rules give, reserve order included. The data flops start from random values.
The harness does not read the hold register's output (``al_held_tag``). The
allocator proofs check the register behind it (``a_held_copy``, doc/formal.rst),
the output is a plain connection of it, and the top-level tests rename with it.

============  ============================================================
Case          Stimulus
============  ============================================================
random        Mixed traffic with occasional bank state changes
fullrate      A pick and take every cycle, all release slots busy, and freed
              tags offered in the cycle their free is sent
collide       Releases and shares focused on three tags per cycle
saturate      Shares drive one tag to 7 and hold it there
underflow     Releases of free registers among legal traffic
wfree         Results for free registers among legal traffic
held          Back-to-back picks with take and a nearly full file, held
              candidates left unused by the output register's group and
              offered again while its events are pending, and banks held
              by the output stage alone
banks         Frequent changes of on, waking and off banks
reset         Resets in mid-traffic and a pick right after each
fill          Allocation without release until the file is full, then drain
reserve       Fill and drain by one thread, full groups: the own banks'
              reserve ahead of an empty bank, and full groups while every
              bank keeps two
capacity      Fill and drain with frequent bank changes, both capacity
              figures checked against waking banks, short files and offers
              that lower the capacity
kill          Fill and drain with full groups and held groups killed by a
              redirect of their thread, capacity checked in the kill cycle
              and killed candidates offered in the next one
short         Fill and drain with needs of one to the width and frequent
              bank changes: shortfalls of part of the need, of all of it,
              and of two or more
spare         Fill and drain with takes, stalls, kills and dropped output
              groups: every bank spare value, waking banks, and spare
              capacity lowered by the offer, raised by a kill in RN2 and
              raised by candidates the pending group left unused
written       Results aimed at registers allocated in the same cycle (an
              error), one and two cycles before, reallocation of registers
              written before their free, squash releases of written
              registers, and held groups killed or dropped
============  ============================================================

Each case also checks that its events happened often enough, and fails
otherwise.

Timing
------

The stored counts, the free, the written bits, the shortfall, both spare
capacity outputs, both bank masks and the occupancy counts leave flops. The
offer's tags reach rename from the hold register (``al_held_tag``) in the
cycle after the offer, so that net leaves a flop. The offer valid
bits (``al_cand_valid``) run into rename's stall check. They belong to the
RN1 offer and take handshake, with rename's pick valid, need and take, which
the border rule names as its exception (``make pnr-borders``). The written
bits run no logic after their flops, so rename's ready bits and the
arbiter's no-value check are the only logic on that net. In the large build
the paths that set the clock run from the bank signals (``pm_bank_on``) and
the pick valid through the offer size to the offer valid bits, and from the
bank signals to the spare total. We keep these and the count update inside
the cycle as follows:

* The pending event tags are also stored as three one-hot fields, so the
  per-register match of the count update is an AND of three flops. The owner
  bits take the allocation from the same matches. The written bits and the
  picker's free set decode the event tags into the same fields in the cycle
  they arrive, because the events leave rename's output register and have
  most of the cycle.
* The free test compares the pending increments of a released tag with the
  room left below its release total, both thermometer coded, and its result
  is registered before it leaves the unit.
* The occupancy and awaiting counts of a bank are carry-save trees of full
  adders with one carry add at the end, ahead of their flops. The bank bits
  of the incoming allocations join the trees past the bank's registers.
* The kept-entry search and every sum of the picker are thermometer coded
  balanced trees.
* The held registers of each bank are counted from the offer a cycle ahead,
  so the pick cycle starts from flops and the port inputs. The output stage
  of the hold is kept as one bit per register.
* A kill in RN2 is the act bit of the held group's thread, selected by a
  flop. It masks the held set ahead of the free set and selects each bank's
  capacity term, and it takes no part in the offer.
* The free registers of the spare figures come from flops (live counts and
  held counts per bank). The take selects one of three values per bank, and
  the bank figures are summed in thermometer code and then counted in
  binary. With four banks the need settles last, so the figures are formed
  for the take of every need and the need selects one after the sum. Without
  a valid group the figure of need zero is selected, because the need flops
  have no reset.
* The take of a bank compares the thermometer start of its first and second
  slot with the need, one AND-OR each, instead of collecting the per-slot
  decode of the slot select.
* The bank class is one-hot, so the class compare of two banks is an AND-OR.

Synthesis and layout figures of both large classes are given in the README
(Measured results).
