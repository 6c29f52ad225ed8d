Register allocator
==================

The allocator (``alp_alloc``, prefix ``al_``) keeps a 3-bit reference count,
an owner thread and a written bit for every physical register of one class,
and offers free registers to rename. There is one instance per class, chosen
by ``IS_FP``. The unit is split into the count array (``alp_alloc_count``),
the occupancy counts (``alp_alloc_occ``) and the candidate picker
(``alp_alloc_pick``).

=========================  ==========  ==========  =======================
Parameter                  Large       Small       Notes
=========================  ==========  ==========  =======================
Registers (int / FP)       288 / 256   160 / 128   8 or 4 banks
Candidates per pick        8           4           at most 2 per bank
Allocations per cycle      8           4           from RN2
Shares per cycle           8           4           eliminated moves
Releases per cycle         8           4           release bus slots
Count width                3           3           saturates at 7
=========================  ==========  ==========  =======================

Counts
------

Allocations and shares from RN2, and the releases of this class on the
release bus, arrive in cycle X. They are registered as the pending update and
applied at the end of X+1. A commit slot drops its previous tag, a squash slot
drops its own tag, and releases of the zero tag or of the other class are
ignored. Every reader in X+1 sees the stored count plus the pending update:
the count read port ``al_cnt``, the free test of the picker, the written-free
check and the free broadcast.

The pending update is the net of all events of the cycle, so several
releases of one tag, a release and a share of one tag, and an allocation
beside releases of other tags all combine. An allocation counts as one
increment. The result is clamped to 0 to 7.

* A register is freed in X+1 when its stored count is nonzero and the count
  with the pending update is zero. Its tag goes out on ``al_free_valid`` and
  ``al_free_tag`` in that cycle, in the slot of the lowest release that named
  it, so a tag is sent once.
* A release that would take a count below zero leaves it at zero and pulses
  ``al_err_underflow`` in X+2. A release of a tag that is not a register is
  treated the same way.
* A result accepted on the writeback bus for a tag whose count (stored plus
  pending) is zero pulses ``al_err_wfree`` in the next cycle. Results for the
  zero tag are ignored.
* A count above 7 is a protocol error of rename (its saturation check must
  prevent it). The count holds 7 and the bound checker fires.

The owner thread and the written bit are stored from the pending update, at
the end of X+1 like the count. In X+1 a pending allocation already overrides
both, so every reader sees the new owner and a clear written bit from X+1 on,
as if they had changed at the end of the RN2 cycle. A result accepted in X+1
sets the written bit over the pending allocation. A result accepted in X, which
can only be for a free register, is cleared by the allocation. A result sets
the bit at the end of the cycle in which it is accepted.

Occupancy
---------

A register is live while its stored count is nonzero or an increment for it
is pending. ``al_bank_live`` counts the live registers of each bank by owner
thread, and ``al_bank_awaiting`` counts the live registers of each bank whose
written bit is clear. Both are built from registered state in the same cycle.
A bank is owned by a thread while only that thread has live registers in it,
mixed while both do, and empty otherwise.

The picker ranks banks by the ownership and occupancy of the cycle before,
which keeps the population counts off its path. Ties in occupancy go to the
lower bank index. After reset the order is the bank index.

Candidate picker
----------------

For a pick in cycle Y (``rn_pick_valid``, thread ``rn_pick_tid``) the picker
offers up to eight candidates, at most two per bank, thermometer coded from
bit 0 in preference order. Banks are taken in this order, most occupied first
within each step:

1. Banks with ``pm_bank_on`` that the thread owns, or that are mixed.
2. Banks with ``pm_bank_on`` that are empty.
3. Banks with ``pm_bank_waking`` (and ``pm_bank_on`` low).
4. Banks with ``pm_bank_on`` owned by the other thread.

A bank with neither signal is never offered. A register is offered only if
its stored count is zero, no increment for it is pending, and it was not
held in either of the two cycles before, unless the group that held it was
killed in RN2 (see below). A taken offer is held for one cycle,
but only its first ``rn_pick_need`` candidates, because RN2 takes candidates
in order and never more than the need.
The offer therefore never holds the zero tag, a live register, a register
freed in cycle Y, or a register held by RN2.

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
next cycle, leaving out the candidates RN2 holds at that time, and counts
these entries up to six. The held registers of each bank are counted from the
offer at the same time. In the pick cycle a bank's offerable count is the kept
count less its held registers, which is exact up to four because RN2 holds at
most two per bank. The first two kept entries that RN2 does not hold are
offered. Counts and slot numbers are thermometer coded in the picker, so each
sum is a balanced tree of AND-OR levels.

This relies on rename sharing only a register with a nonzero count or one
allocated by the same group. A register free by its count then has no
pending share, and the picker does not test for one.

We exclude a held candidate for two cycles, not one, because the kept entries
are computed before RN2 says which candidates it used. A held candidate that
RN2 did not allocate is offered again in the third cycle after the take.
The exception is a group killed in RN2. A redirect (``redir_valid``) of the
thread that took the offer, in the cycle after the take, kills the group, and
rename then allocates none of its candidates. The kill is known early from
the redirect port, so the held candidates return to the free set in the kill
cycle and are offered again in the next one. They are still left out of the
offer in the kill cycle itself, which keeps the redirect off the slot select. A
candidate past the need is not held and stays on offer in the next cycle. A
freed register is offered from the cycle after its free.

``al_offer_bank`` marks the banks of this cycle's offer and the banks of the
candidates RN2 holds, so the power manager sees a bank as in use from the
offer until the allocation makes it live. ``al_wake_req`` is raised while a
pick is valid and the offer is smaller than ``rn_pick_need``.

Group capacity
--------------

``al_group_cap`` is the largest group the picker can cover. It is the sum,
over the banks with ``pm_bank_on`` or ``pm_bank_waking``, of each bank's
offerable registers capped at two, which is the offer size before the limit
of eight. It does not depend on ``rn_pick_valid``. In the cycle of a kill in
RN2 the held candidates of the killed group count as free, as the interface
defines the capacity, so the capacity is summed apart from the offer size
with the held registers of every bank set to zero on a kill. The capacity is
registered, so the value seen in cycle Y was computed from the state and the
bank signals of cycle Y-1. This keeps the picker's sums off the power
manager's decision paths. It reads zero in the first cycle after reset.

Candidates held for a move that RN2 eliminates are not allocated either, but
the allocator learns this only from RN2's allocation valid bits late in the
RN2 cycle. Those candidates therefore still count as taken in the capacity
computed in the RN2 cycle and in the cycle after, and the capacity can be
low by up to two per bank for those two cycles. The error only makes a wake
early, never late.

Reset
-----

Counts, pending valid bits, written bits, the held offer, the bank order and
the kept entries are reset. After reset every register is free with a count
of zero, and a pick in the first cycle after reset gets a full offer from the
powered banks. Owner bits and the tags of pending events and held candidates
are data and are not reset.

Checks
------

The bound checker ``alp_alloc_sva`` keeps its own copy of the pending update
from the ports and asserts that:

* no count passes 7 and every count follows the net update,
* an underflow pulses the error and nothing else does, and likewise for a
  result to a free register,
* every offered candidate is a register with zero stored count, no pending
  increment, in a bank that is on or waking, and not held,
* the offer is thermometer coded, has no tag twice and at most two per bank,
* no candidate has a nonzero effective count (stored plus pending),
* ``al_group_cap`` equals the capacity computed from the checker's own copy
  of the held candidates, registered like the output, with the candidates of
  a group killed in RN2 counted free from the kill cycle,
* a group killed in RN2 allocates nothing,
* every share names a register with a nonzero effective count or one
  allocated in the same cycle,
* every allocated tag was free and held,
* every free broadcast names a tag whose count went to zero, once, and every
  such tag is broadcast.

Testbench
---------

``dv/unit/alloc/run.sh BUILD OUTDIR`` builds the unit for both classes with
assertions on and runs every case on three seeds. The C++ harness holds a
reference model of counts, pending update, frees, owner, written bits,
occupancy, the pick rules and the capacity, and checks every output in every
cycle. The offer is checked for legality and for the exact bank sequence that
the rules give, reserve order included. The data flops start from random values.

============  ============================================================
Case          Stimulus
============  ============================================================
random        Mixed traffic with occasional bank state changes
fullrate      A pick and take every cycle, all release slots busy
collide       Releases and shares focused on three tags per cycle
saturate      Shares drive one tag to 7, reads of it while pending
underflow     Releases of free registers among legal traffic
wfree         Results for free registers among legal traffic
held          Back-to-back picks with take and a nearly full file
banks         Frequent changes of on, waking and off banks
reset         Resets in mid-traffic and a pick right after each
fill          Allocation without release until the file is full, then drain
reserve       Fill and drain by one thread, full groups: the own banks'
              reserve ahead of an empty bank, and full groups while every
              bank keeps two
capacity      Fill and drain with frequent bank changes, capacity checked
              against waking banks and short files
kill          Fill and drain with full groups and held groups killed by a
              redirect of their thread, capacity checked in the kill cycle
============  ============================================================

Each case also checks that its events happened often enough, and fails
otherwise.

Timing
------

The paths that set the clock are the count update through the kept-entry
search into the kept registers, the pick from registered state and the bank
signals through the slot numbers to the candidate outputs, and the count read
port. We keep them inside the cycle as follows:

* The pending event tags are also stored as three one-hot fields, so the
  per-register match of the count update is an AND of three flops. The owner
  and written bits take the allocation from the same matches, so no tag of
  RN2 is decoded against every register in the RN2 cycle.
* The free broadcast compares the pending increments of a released tag with
  the room left below its release total, both thermometer coded, so no sum of
  increments lies ahead of the units that drop a freed register.
* The occupancy and awaiting counts of a bank are carry-save trees of full
  adders with one carry add at the end, because the write buffer and the
  power manager use them in the same cycle.
* The kept-entry search and every sum of the picker are thermometer coded
  balanced trees.
* The held registers of each bank are counted from the offer a cycle ahead,
  so the pick cycle starts from flops and the port inputs.
* A kill in RN2 is the redirect bit of the held group's thread, selected by
  a flop. It masks the held set ahead of the free set and selects each bank's
  capacity term, and it takes no part in the offer.
* The bank class is one-hot, so the class compare of two banks is an AND-OR.

Figures are from ``make synth-unit UNIT=alp_alloc BUILD=<build>
PARAMS=IS_FP=<0|1>`` with the unit constraints (2,500 ps, ports at 500 ps),
ASAP7 slow corner. The ideal-clock figure is the worst setup slack of the
synthesizer's timing report, and the layout estimate is its estimate of the
placed path.

=========  =====  ================  ================  ==================
Build      Class  Ideal clock (ps)  Layout estimate   Worst estimated
                                    (ps)              path
=========  =====  ================  ================  ==================
Large      int    +131.7            +2.7              count read port
Large      FP     -1059.9           -842.8            count read port
Small      int    +415.4            +268.1            count read port
Small      FP     +480.9            +331.9            count read port
=========  =====  ================  ================  ==================

The group capacity output is registered and takes no part in these paths.
The layout estimate of the large integer class is small. Its worst path is
the count read port (``rn_cnt_tag`` to ``al_cnt``), which adds the pending
events of the read tag to its stored count within the cycle. The port works
out the result for each of the eight stored values while the stored count
passes the read multiplexer, and the stored count then selects one. The integer
and small figures above were taken before that change, before the occupancy
counts became carry-save trees and before the unit constraints split each
border between the units, and were not run again. The large FP row was run
with the current constraints, which give ports inside the subsystem an
input delay of half the period (1,250 ps) unless the constraints name
another split. Its worst ideal-clock path runs from ``rn_pick_tid`` to
``al_cand_tag`` and its worst estimated path from ``rn_cnt_tag`` to
``al_cnt``, and neither meets the period. The capacity sum added for
kills in RN2 left both figures within noise (-1097.3 ps and -844.3 ps
before it).
