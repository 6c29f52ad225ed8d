Bank power manager
==================

The bank power manager (``alp_pwrmgr``, prefix ``pm_``) runs one state
machine per register bank of both files. It drives the power switch enable,
the isolation enable and the retention enable of every bank at the ports of
``alp_top``, drives the clock enable of every bank array, and tells the
allocator, the read arbiter and the writeback buffer which banks they may
offer, read and write. There is one instance. The unit is split into three
files:

- ``alp_pwrmgr.v`` registers ``lm_stall`` and RET_IDLE, forms the accepted
  writeback valid bits from the bus valid bits and ``wb_F_ready``,
  instantiates one policy block per file and adds the wake events of both
  files.
- ``alp_pwrmgr_file.v`` holds the acknowledge synchronizers, the free count,
  the gating, retention, wake and exit decisions of one file, the clock
  enables and the event counts.
- ``alp_pwrmgr_bank.v`` holds the state machine, the output flops and the
  empty and idle counters of one bank.

The cycle sequences, the decision rules and the counters seen at the ports are
specified in the Interface specification, section Bank power. This note covers
how they are built.

Ports
-----

The switch, isolation and retention ports and ``lm_stall`` are those of
``alp_top``. The rest connect to the other units.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``pw_F_switch_en``, ``pw_F_iso``, ``pw_F_ret``
     - out
     - Switch, isolation and retention enables per bank, from flops
   * - ``pw_F_switch_ack``
     - in
     - Switch acknowledge per bank, asynchronous, synchronized here
   * - ``lm_stall``
     - in
     - Long-miss stall per thread, registered here
   * - ``cs_gate_en``, ``cs_ret_en``
     - in
     - Gating and retention enables (CTRL)
   * - ``cs_gate_headroom``, ``cs_gate_delay``, ``cs_ret_idle``
     - in
     - Thresholds (GATE_HEADROOM, GATE_DELAY, RET_IDLE)
   * - ``cs_F_floor``, ``cs_F_floor_lm``
     - in
     - Normal and long-miss floor pairs, ``{wake, gate}`` (FLOOR_INT,
       FLOOR_FP, FLOOR_INT_LM, FLOOR_FP_LM), from flops of the control block
   * - ``al_F_bank_live``, ``al_F_bank_awaiting``
     - in
     - Live registers per bank and thread, and registers awaiting a result
   * - ``al_F_offer_bank``
     - in
     - Banks of the candidates offered to RN1 in the cycle before, from a
       flop of the allocator
   * - ``al_F_held_bank``
     - in
     - Banks holding a candidate of a group in RN2 or on rename's output
       register, from a flop of the allocator
   * - ``al_F_short``
     - in
     - Shortfall of the group that was in RN1 in the cycle before, its need
       less the offered candidates, from a flop of the allocator
   * - ``al_F_gate_cap``
     - in
     - Spare capacity, what is left of the group capacity after the current
       offer and a full offer of two registers from every bank, from a flop
       of the allocator
   * - ``al_F_bank_spare``
     - in
     - Each bank's share of the spare capacity, 0 to 2, from flops of the
       allocator
   * - ``rn_F_alloc_valid``, ``rn_F_alloc_tag``
     - in
     - Allocations of the group on rename's output register, from its flops
   * - ``al_F_group_cap``
     - in
     - Group capacity, read only by the bound checker
   * - ``wb_F_*``, ``ra_F_*``
     - in
     - Results on the bus and in WB1, queued results per bank, array writes
       and reads, replayed reads per bank
   * - ``pm_F_bank_offer``, ``pm_F_bank_waking``
     - out
     - Banks the allocator may offer (on, or waking and exiting)
   * - ``pm_F_bank_rd_ok``, ``pm_F_bank_wr_ok``
     - out
     - Banks the read arbiter may grant and the writeback buffer may write
   * - ``pm_F_bank_closing``
     - out
     - Banks in the three closing cycles of an entry, unwritable for the
       ready rule
   * - ``pm_F_bank_clk_en``
     - out
     - Clock enable of each bank array, in the cycles its write register
       writes it
   * - ``pm_F_bank_on``, ``pm_F_bank_state``
     - out
     - Powered and not isolated, and the state code read by software
   * - ``pm_ev_gated_int``, ``pm_ev_gated_fp``, ``pm_ev_ret_int``,
       ``pm_ev_ret_fp``, ``pm_ev_wake``
     - out
     - Event counts of gated and retained bank-cycles per file and of wakes,
       ``EV_W`` bits

States
------

The bank machine has sixteen states. Six codes are seen by software, and the
other states split the entry sequences into single cycles or wait for the
switch.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Leaves to
     - When
   * - ``S_ON``
     - 0
     - ``S_GATE_CLOSE1``, ``S_RET_CLOSE1``
     - Gate or retention decision of the policy block
   * - ``S_GATE_CLOSE1``, ``S_GATE_CLOSE2``, ``S_GATE_CLOSE3``
     - 1
     - next closing state or ``S_GATE_ISO``, or ``S_ON``
     - Always, or ``S_ON`` when the gating is abandoned or taken back
   * - ``S_GATE_ISO``
     - 1
     - ``S_GATE_OFF``, or ``S_WAKING``
     - Always, or ``S_WAKING`` with the enable kept high when taken back
   * - ``S_GATE_OFF``
     - 1
     - ``S_GATED``, or ``S_WAKING`` or ``S_WAKE_BACK``
     - Synchronized acknowledge low, or taken back: to ``S_WAKE_BACK`` while
       the synchronized acknowledge is still high
   * - ``S_WAKE_BACK``
     - 3
     - ``S_WAKING``
     - Synchronized acknowledge low. The bank is offered as waking with its
       enable low
   * - ``S_GATED``
     - 2
     - ``S_WAKING``, or ``S_WAKE_WAIT``
     - Wake decision, to ``S_WAKE_WAIT`` if the synchronized acknowledge is
       high
   * - ``S_WAKE_WAIT``
     - 2
     - ``S_WAKING``
     - Synchronized acknowledge low for 16 cycles in a row. This is the reset
       state.
   * - ``S_WAKING``
     - 3
     - ``S_ON``
     - Synchronized acknowledge high and four waking cycles done
   * - ``S_RET_CLOSE1``, ``S_RET_CLOSE2``, ``S_RET_CLOSE3``, ``S_RET_ISO``
     - 4
     - next state, then ``S_RETAINED``, or ``S_ON``
     - Always, or ``S_ON`` when a held candidate (closing states only) or a
       shortfall wake (``ret_back``) abandons the entry
   * - ``S_RETAINED``
     - 4
     - ``S_EXITING``
     - Exit decision
   * - ``S_EXITING``
     - 5
     - ``S_ON``
     - Synchronized acknowledge high

A wake of a bank in ``S_GATE_ISO`` keeps its enable high, because the
switch never turned off, so the bank is on four cycles later. A wake of a
bank whose enable fell raises it only after the synchronized acknowledge reads
low, in ``S_WAKE_BACK`` if need be. Registers can become live in a bank in
``S_WAKE_BACK``, and the bank takes no write until it is on.

Every output of the bank (``pw_switch_en``, ``pw_iso``, ``pw_ret``,
``pm_bank_on``, ``pm_bank_offer``, ``pm_bank_waking``, ``pm_bank_rd_ok``,
``pm_bank_wr_ok``, ``pm_bank_closing`` and the state code) is a flop loaded
from the next state. The switch controls therefore never glitch, and the read
arbiter and the allocator see flops on their critical paths.

``pm_bank_wr_ok`` is high in the first two closing states and low in the
third, in which the bank is still on and not isolated. The register file
writes its arrays a cycle after the write ports are used, so a result given a
port in the second closing cycle reaches the array in the third, before
isolation rises. Reads stop a cycle earlier still, after the first closing
cycle.

Switch handshake
----------------

The switch handshake has four phases. The enable rises only in the cycle after
the synchronized acknowledge was seen low, and the bank leaves isolation only
once the synchronized acknowledge is high again. Gating mirrors this: the
enable falls after isolation, and the bank counts as gated only once the
synchronized acknowledge is low.

Reset puts every bank in ``S_WAKE_WAIT`` with the enable low and isolation on,
and the synchronizer flops reset high. A bank therefore never takes an
acknowledge that is still high from before the reset as the answer to its new
enable. A reset can also drop an enable whose rise the switch has not yet
acknowledged, and a slow switch may still raise the acknowledge for it after
the reset. The bank therefore waits until the synchronized acknowledge has
read low for 16 cycles in a row (a 4-bit count, ``settle_q``), which covers
any switch that follows its enable within 15 cycles, and then starts the
ordinary wake. With the acknowledge already low, the enable rises in cycle 18
(counting the first cycle after reset as cycle 0) and the bank is on in cycle
22.

``pm_bank_rd_ok`` and ``pm_bank_wr_ok`` also need the synchronized acknowledge
of the cycle before. With the four-phase handshake this changes nothing, since
the machine only reaches on with the acknowledge high, but it keeps the arrays
idle should a switch drop its acknowledge while the enable is high.

A wake lasts at least four cycles. A two-bit count holds the bank isolated
until its fourth waking cycle, so a switch that acknowledges at once gives the
same four cycles as one that acknowledges a cycle later.

Clock enables
-------------

The register file writes a bank from its write register in the cycle after
the writeback buffer used the bank's write ports. The policy block keeps its
own copy of those enables, one flop per write port (``wr_en_q``), and
``bank_write_q`` is their OR for each bank. ``pm_bank_clk_en`` is
``bank_write_q`` and ``pm_bank_on``. The bank is therefore clocked exactly in
the cycles in which its array is written, and the enable is a few gates after
flops, so no path runs from the writeback buffer through this unit into the
clock gates. The last
write of an entry reaches the array in the third closing cycle, in which the
bank is still on.

The same flop counts as an array access for the idle run and holds off a
retention entry, so a bank never enters retention while its write register
holds a write for it.

Policy
------

The policy block of a file decides, in every cycle, which banks start gating,
retention, a wake or an exit. The rules are those of the interface
specification. Its inputs are taken as they are in the cycle, except these,
which are registered:

- ``lm_stall``, in the top of the unit,
- ``al_short``, registered in the allocator, so it is the shortfall of the
  pick of the cycle before,
- the sum of free registers over the banks that are offered or waking, less
  the allocations on rename's output register,
- the spare capacity, its share per bank and the banks holding a held
  candidate, all registered in the allocator,
- GATE_HEADROOM, taken a cycle after the register, and the floor pair in
  force (``floor_gate_q``, ``floor_wake_q``), chosen by the registered stall,
  so that the floors are compared with flops only,
- the flag that a decision was taken in the cycle before (``hold_q``),
- the flag that a shortfall was served in the cycle before
  (``short_served_q``),
- the write enables of the writeback buffer, one flop per port (``wr_en_q``),
- the queue's bank requests (``queue_req_q``) and the banks of the results in
  WB1 (``wb1_bank_q``), whose OR stands for the queue of this cycle.

The queue takes results only from WB1, so the requests and the WB1 banks of
the cycle before hold every bank with a queued result in this cycle. A bank
that takes no writes cannot drain its queued results, so for a gated or
retained bank the OR is exact and the wakes and exits on a queued result keep
their cycle. An on bank may be held off an entry for one more cycle after its
last queued result was dropped. Its drain is an array write of the next cycle,
which holds off the entry in any case.

The free sum adds one subtraction and a tree of ``NUM_BANKS`` additions to the
population counts of the allocator, so it gets a cycle of its own. The
allocator counts a group's registers live only from the cycle after the group
is on rename's output register, while the interface counts them from that
cycle, so the sum takes off the allocations on that register whose bank is
counted (``alloc_new``). The spare
capacity is registered for the same reason. A decision changes the set of
counted banks only from the next cycle, and both sums catch up a cycle after
that. ``hold_q`` holds off gating and the wakes ahead of demand for that one
cycle, so a bank is never gated or woken on a stale sum.

Gating takes one bank per cycle, the lowest-numbered one that qualifies, and
only while the free sum less a whole bank is at least GATE_HEADROOM and the
spare capacity less the bank's own share (``al_bank_spare``) is at least the
gating floor in force. An empty bank counts all of its registers as free, so
these are the sums that would be left. The comparison adds the share to the
floor, both flops, rather than subtracting it from the spare capacity, so
inputs that disagree never wrap.

Retention takes the same capacity test. The banks due for retention in a
cycle are taken in bank order, and each adds its share to the floor before
the next is compared, so banks that enter together keep the floor together.
The shares of the candidates up to each bank (``share_upto``) are summed as
thermometer codes by a prefix tree, and each sum is tested against the one-hot
spare capacity above the gating floor (``margin_at``). The enable, the
shortfall and ``hold_q`` are applied after the sum, because without them no
bank is a candidate at all. Retention also waits out ``hold_q``, because the spare
capacity shows a decision only two cycles later. A bank due for retention
holds off gating in its cycle, so the two never take the same spare
capacity. Such a bank holds off gating even where its own capacity test
fails, and gating would fail there too, because an empty bank's share is two
and no bank's share is more.

We take the spare capacity rather than the group capacity because both a gate
and a wake change the offer one cycle after the decision, and the group in RN1
may take two registers from every bank in between. With the group capacity,
four powered banks with two free registers each meet the floor, the group in
RN1 takes all eight, and the next group waits for a wake.

A bank is neither gated nor retained while ``al_offer_bank`` or
``al_held_bank`` names it, and a bank closing for gating abandons the entry
when ``al_held_bank`` names it. A candidate shows in the live counts only once
its group's allocation events have reached the allocator, and
``al_held_bank`` covers the cycles from RN2 until then, so an empty bank that
has just been allocated from is never gated.

Wakes take banks in one order: banks in their gating handshake, gated banks,
retained banks with two free registers or more, and last the retained banks
with one free register. The first three groups are each taken in bank order,
and the banks of the last group share one rank. A full retained bank
(``some_free_q`` low) is in no group, because it has nothing to give, and no
shortfall brings it back. A bank closing for retention (``S_RET_CLOSE1``
to ``S_RET_ISO``, ``pm_ret_closing``) belongs to the retained kinds. The rank
of a bank is the number of banks ahead of it, that is the banks of the earlier
groups and, outside the last group, the banks below it in its own group. Each
bank forms that mask (``kind_upto`` below it, ``kind_before`` above it) from
the state flops and turns it into a thermometer (bit k-1 set for k banks or
more) by a tree of pairwise merges.
The need is a thermometer too, so the bank comes back when some k is needed
and not reached, with no adder between the bank states and the decision.

Wakes ahead of demand restore both floors in one decision. ``room_ok[k]``
tells whether the free sum plus k whole banks meets GATE_HEADROOM and the
spare capacity plus 2k meets the wake floor in force. These are constant
multiples, one comparator pair per k. ``room_ok`` only rises with k, so its
false entries are already the thermometer of the banks needed. A gating or
gated bank of rank r comes back when ``room_ok[r]`` is false, which brings
back exactly the smallest sufficient number of banks, or all of them.
Retained banks are not counted here.

A shortfall s brings back the banks of rank below ``ceil(s/2)``
(``short_banks``), retained banks included, in the cycle it shows on
``al_short``, one cycle after the pick, whether or not ``hold_q`` is set.
The shortfall of the following cycle was measured before those banks were
offered, so ``short_served_q`` keeps it from bringing back more. In a cycle
that serves a shortfall the wakes ahead of demand are not held off by
``hold_q`` either.

A shortfall that picks a bank closing for retention raises ``ret_back``,
which sends the bank to ``S_ON`` in the next cycle from any closing step,
``S_RET_ISO`` included. The switch enable never fell, so the bank needs no
wake. It is offered, read and written as any on bank from the next cycle, and
``pw_ret`` never rises. A group first short in the cycle after the entry
decision therefore waits two cycles, as for any other bank. The pick counts
as a served shortfall (``found_exit``) and as a decision for ``hold_q``. A
held candidate abandons a retention entry only in its closing states. An
abandoned entry adds no retained bank-cycle to ``pm_ev_ret_F`` and
no wake to ``pm_ev_wake``.

A retained bank with fewer than two free registers is ranked after the
others because it cannot give its two. These banks share one rank, so a
shortfall that reaches them brings all of them back in one decision (Design
review, row DR-34). Ranked in bank order, banks that each give one register
would come back one per decision, and a group short by two would wait two
cycles for each of them.

A shortfall that reaches the last rank brings back every gating and gated
bank of the file and every retained or closing one with a free register in
one decision, so a group that is still short waits for released registers
and not for another wake. A full retained bank stays retained, so it keeps
its retained cycles while it could give nothing. The
mask of a bank in the last rank leaves out its own kind (``kind_upto`` is
``upto_roomy`` for it, as ``kind_before`` is), which adds no logic to the
decision.

The empty and idle counters are 16 bits per bank and saturate. They count only
cycles in the on state, so a bank that was just woken is not gated again before
the programmed delay. The thresholds are compared with the counters, which are
flops. RET_IDLE is taken into a flop (``ret_idle_q``) first, so a bank is
tested against the value the register held in the cycle before the decision.
No bank is on in the first cycles after reset, so the reset value of the
copy is never used.

Retention entries, shortfall and ahead-of-demand wakes, and the wakes and
exits for requests and for a disabled policy, can start for several banks at
once.

A read that was replayed because its bank could not be read raises
``ra_bank_req`` in R1, once. The policy block keeps it in ``read_req_q`` until
the bank is on, because the bank may still be closing when the request comes,
and the issue side is not bound to retry the read.

Timing
------

The unit is built for the 2,500 ps clock. The shortfall, the stall input,
the free sum, the spare capacity, the held banks and the headroom are flops,
the shortfall and the allocator's figures on the allocator's side of the
border, so the picker path of the allocator does not continue into this
unit. GATE_DELAY and the enables are taken at the port. The write enables
and the queue requests of the writeback buffer end in flops (``wr_en_q``,
``queue_req_q``), so no path runs through the unit from the writeback buffer
to the register file. The decisions use the results on the writeback bus and
in WB1 of the current cycle, which are module inputs at the top.

In synthesis of the unit alone the worst path on ideal clocks runs from the
writeback buffer's ready flop (``wb_int_ready``), which forms the accepted bus
results, through the test of results in flight and the gating and retention
decisions to a bank's state flops. On the layout estimate it runs from the
spare capacity (``al_fp_gate_cap``) through the capacity test to a bank's
state flops. The README and the Physical design document give the figures.

Checks
------

The bound checker ``alp_pwrmgr_sva`` is bound to each policy block. It holds,
for every bank:

- the reset values, every enable low and every bank isolated,
- the handshake order: the enable rises only after the synchronized
  acknowledge was low, isolation falls only after the synchronized
  acknowledge was seen low and then high since the enable rose, and a bank
  becomes gated only after the acknowledge fell with the enable low,
- ``pw_iso`` high while the switch is off and raised a cycle before it goes
  off, and released only with the synchronized and raw acknowledge high,
- ``pw_ret`` high only inside ``pw_iso`` and ``pw_switch_en``, rising after
  ``pw_iso`` and falling before it,
- no live register while the switch is off, except in a bank taken back and
  waiting for its acknowledge to fall,
- a taken-back bank with its enable low raises it only in the cycle after the
  synchronized acknowledge reads low, and then does so at once,
- ``pm_bank_closing`` high in the two cycles before ``pm_bank_wr_ok`` falls and
  before isolation, ``pm_bank_rd_ok`` low in the cycle before isolation, and a
  bank read in R1 is on and not isolated,
- ``pm_bank_offer`` only in the on state and never with closing, and a waking
  bank powered, isolated and not offered,
- an entry starts only in a cycle with ``al_offer_bank`` low,
- a gate decision never names a bank that is offered or holds a held
  candidate, and is taken only while the spare capacity less the bank's share
  stays at the gating floor in force,
- the retention entries of a cycle leave the spare capacity less their shares
  at the gating floor in force, and never share a cycle with a gate decision,
- a bank closing for gating that holds a held candidate is on again in the
  next cycle,
- a bank closing for retention that a shortfall takes back (``ret_back``) is
  on and offered in the next cycle with ``pw_iso`` and ``pw_ret`` low, and an
  entry that returns to on never raises ``pw_ret``, which rises only from the
  isolated last step of an entry,
- the spare capacity never exceeds the group capacity,
- each step of a sequence follows in the cycle stated,
- a gated bank wakes in the next cycle when gating is disabled or a request
  names it, and a retained bank exits in the next cycle when retention is
  disabled, its owner is no longer stalled or a request names it,
- a served shortfall s leaves, in the next cycle, at least ``ceil(s/2)`` of
  the gating, gated (acknowledge low), retained and closing-for-retention
  banks offered or waking,
  or all of them, also in a settling cycle,
- a served shortfall that needs more banks than the gating, gated and
  retained or closing banks with two free registers (``roomy_q``) leaves
  every other retained or closing bank offered or waking in the next cycle,
- outside a settling cycle a capacity or headroom shortfall brings back at
  least as many gating and gated banks as restore both floors, and no gated
  bank wakes, and no gating bank is taken back, without a shortfall, a
  request or a disabled policy,
- a bank is clocked in the cycle after its write ports are used and only
  then, and a clocked bank is on and not isolated.

The top-level checker ``alp_top_sva`` repeats the handshake order on the raw
ports, where the synchronizer makes the acknowledge three cycles old, checks in
every cycle, reset included, that no bank whose switch is off holds a live
register, and checks that every written bank is clocked in the cycle after
and that a clocked bank is on and not isolated.

The top-level checker ``alp_ret_idle_sva`` holds the retention idle rule on
the real array enables of each bank of both files: the read arbiter's read
enables in R1 and the write register of the register file. When ``pw_ret``
of a bank rises, the entry was decided five cycles earlier, and the checker
asserts that the bank had no array access in that cycle and in the RET_IDLE
cycles before it, RET_IDLE being the value of the cycle before the
decision. Its count of access-free cycles starts at zero after reset and
does not look at the bank state, so it is never stricter than the rule. It
is bound in every top-level test.

Testbench
---------

``dv/unit/pwrmgr/run.sh BUILD OUTDIR`` builds the unit for one build with
assertions on and runs every case on three seeds. The C++ harness plays the
allocator (offers in preference order, the group and spare capacities over
offered and waking banks, held banks in the two cycles after an offer is
taken, live and awaiting counts from the third), the writeback buffer (WB1,
writes only while ``pm_bank_wr_ok`` is high, a queue per bank and its
requests), the read
arbiter (reads only while ``pm_bank_rd_ok`` is high, otherwise a replay and a
bank request in R1), and the power switches, whose acknowledge follows the
enable after 0 to 6 cycles at random and is still high after a reset when the
switch was on. A reference model of the bank states and decisions, written
from the interface specification, is compared with every output in every
cycle. The clock enables are compared with the model's copy of the write
ports of the cycle before, and every array write must find its bank on. A queued result injected as a protocol error is
shown in the queue a cycle before it can drain, as a real one would be. Apart from the model, the harness measures every wake and
exit at the ports and checks its length (``max(4, D+3)`` cycles for an
acknowledge D cycles late, one exiting cycle), and checks that no bank is
switched off while the harness holds a live or pending register in it.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - random
     - Mixed traffic, stalls, policy and threshold changes, short offers
   * - gate
     - Light traffic with a short delay, gating and wakes on demand and on
       headroom, with the capacity a cycle late, and offers that end in an
       empty bank so that a held candidate holds off its gating
   * - wake
     - Very light traffic, zero delay and zero headroom, so wakes come from the
       capacity and from waiting groups, several banks in one cycle
   * - retain
     - Long-miss stalls with short idle time, late results and reads of
       retained banks, results for idle banks of a stalled thread
   * - abandon
     - Short offers, cleared GATE_EN and held candidates (against the
       allocator's rules) while banks close for gating
   * - policy
     - Frequent changes of the enables and thresholds
   * - errors
     - Reads and queued results naming banks that hold nothing
   * - reset
     - Resets of one to three cycles in mid-traffic with random inputs in
       reset, acknowledges still high after it, rises that the switch
       finishes after it, and a pick, a result and a read in the first cycle
       after each
   * - floors
     - Legal floor pairs rewritten at random and stalls that switch the pair
       in force, with groups held in RN1 until they are covered
   * - shortfall
     - The lowest legal floors (gating 2, wake 0), bursts of full groups and
       offers cut short, so that one shortfall brings back several banks,
       retained ones among them
   * - takeback
     - Switches that acknowledge 1 to 8 cycles late and full groups while
       banks are in every step of their gating handshake
   * - retcap
     - Long-miss stalls under a high long-miss gating floor, so that the
       capacity test turns retention entries away
   * - retclose
     - Long-miss stalls with short idle time and full groups cut short,
       aimed from the entry decision on so that the shortfall is served in
       each step of a retention entry (the three closing cycles and the
       isolated cycle before ``ret`` rises) and is large enough to reach the
       bank in the wake order
   * - retchain
     - Episodes built to a plan in each file: two or more banks filled by
       thread 0 to 0 or 1 free registers, one powered bank, and the rest
       empty or left with two free. Thread 0 stalls, the filled banks are
       retained and the empty ones gate. One group of the running thread is
       then short by more than the banks ranked ahead of the retained banks
       with one free register give, and by no more than the banks that can
       be brought back give, so the shortfall reaches the shared rank while
       full retained banks are present
   * - idle
     - Both enables cleared and both thresholds at 65,535, then 66,000
       cycles without traffic, with thread 0 stalled and only empty banks and
       banks owned by thread 0 left, so the empty and idle runs saturate.
       Gating and then retention are enabled, and the banks must be gated and
       retained on the saturated runs before random traffic resumes

Every case checks that its events happened often enough, and fails otherwise:
among them capacity wakes, cycles that wake several banks, shortfall wakes in
a settling cycle, banks taken back in each step of the gating handshake,
retention entries refused by the capacity, retention entries taken back in
each closing step in each file, stale acknowledges at reset, and slow wakes.
In every case the harness also follows each retention entry at the ports
(code 4 with ``pw_ret`` low, at most four cycles). An entry that returns to
code 0 must be on and offered with ``pw_iso`` and ``pw_ret`` low in that
cycle, and any other end of an entry must be ``pw_ret`` high.

The harness plays the allocator's shortfall, its per-bank spare capacity
(free registers less the candidates of the current offer, less two, capped
to 0..2) and the allocations on rename's output register (the cycle before
its registers show in the live counts). It drives the shortfall a cycle
after the offer it measures, as the allocator's flop does. In the cases that hold groups, a
group short of registers stays in RN1 until its offer covers it. The harness
then checks at the ports that it waited no more than four cycles, whenever the
banks in their gating handshake, gated, retained or closing for retention at
the start of the wait
could give at least its shortfall at two registers each, and outside the
power-up after a reset. A taken-back bank whose switch is still off must be
neither read, written nor offered as on.

When a shortfall reaches the shared rank of the retained and closing banks
with one free register, every one of them must show the result of that one
decision in the next cycle: a retained bank exiting (code 5) and a closing
bank on (code 0). A full retained or closing bank must stay at code 4
through such a decision, unless it leaves for a reason of its own (a cleared
RET_EN, a lost owner, a request or a held candidate). ``retclose`` and
``retchain`` count the shortfall wakes that take two or more of the one-free
banks, the chains of retained banks alone in which bank order would have
taken fewer of them and left the group short, and the shortfall wakes past
the shared rank with a full bank present. ``retchain`` fails if either file
reaches no chain or no such wake with a full bank.
