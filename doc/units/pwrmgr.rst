Bank power manager
==================

The bank power manager (``alp_pwrmgr``, prefix ``pm_``) runs one state
machine per register bank of both files. It drives the power switch enable,
the isolation enable and the retention enable of every bank at the ports of
``alp_top``, and tells the allocator, the read arbiter, the writeback buffer
and the arrays which banks they may offer, read and write. There is one
instance. The unit is split into three files:

- ``alp_pwrmgr.v`` registers ``lm_stall``, instantiates one policy block per
  file and adds the wake events of both files.
- ``alp_pwrmgr_file.v`` holds the acknowledge synchronizers, the free count,
  the gating, retention, wake and exit decisions of one file, and the event
  counts.
- ``alp_pwrmgr_bank.v`` holds the state machine, the output flops and the
  empty and idle counters of one bank.

The cycle sequences, the decision rules and the counters seen at the ports are
specified in the bank power section of ``doc/interface.rst``. This note covers
how they are built.

States
------

The bank machine has twelve states. Six of them are the codes software reads,
and the other six split the entry sequences into single cycles.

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
   * - ``S_GATE_CLOSE1``, ``S_GATE_CLOSE2``
     - 1
     - next closing state or ``S_GATE_ISO``, or ``S_ON``
     - Always, or ``S_ON`` when the gating is abandoned
   * - ``S_GATE_ISO``
     - 1
     - ``S_GATE_OFF``
     - Always
   * - ``S_GATE_OFF``
     - 1
     - ``S_GATED``
     - Synchronized acknowledge low
   * - ``S_GATED``
     - 2
     - ``S_WAKING``
     - Wake decision
   * - ``S_WAKING``
     - 3
     - ``S_ON``
     - Synchronized acknowledge high and four waking cycles done
   * - ``S_RET_CLOSE1``, ``S_RET_CLOSE2``, ``S_RET_ISO``
     - 4
     - next state, then ``S_RETAINED``
     - Always
   * - ``S_RETAINED``
     - 4
     - ``S_EXITING``
     - Exit decision
   * - ``S_EXITING``
     - 5
     - ``S_ON``
     - Synchronized acknowledge high

Every output of the bank (``pw_switch_en``, ``pw_iso``, ``pw_ret``,
``pm_bank_on``, ``pm_bank_offer``, ``pm_bank_waking``, ``pm_bank_rd_ok``,
``pm_bank_wr_ok``, ``pm_bank_closing`` and the state code) is a flop loaded
from the next state. The switch controls therefore never glitch, and the read
arbiter and the allocator see flops on their critical paths.

``pm_bank_rd_ok`` and ``pm_bank_wr_ok`` also need the synchronized
acknowledge of the cycle before. In normal operation this changes nothing,
because the machine only reaches on with the acknowledge high. After a reset
it keeps the arrays idle until a switch that was off when the reset came has
acknowledged again. The synchronizers reset to zero, so reads and writes start
in the third cycle after reset when the acknowledge is high throughout. The
writeback ready is not lowered by this, because no register awaits a result
after reset.

A wake lasts at least four cycles. A two-bit count holds the bank isolated
until its fourth waking cycle, so a switch that acknowledges at once gives the
same four cycles as one that acknowledges a cycle later.

Policy
------

The policy block of a file decides, in every cycle, which banks start gating,
retention, a wake or an exit. The rules are those of the interface
specification. Its inputs are taken as they are in the cycle, except these,
which are registered:

- ``lm_stall``, in the top of the unit,
- ``al_wake_req``, which comes late from the picker,
- the sum of free registers over the banks that are offered or waking,
- the flag that a decision was taken in the cycle before.

The free sum adds one subtraction and a tree of ``NUM_BANKS`` additions to the
population counts of the allocator, so it gets a cycle of its own. A decision
changes the set of counted banks only from the next cycle, and the sum
catches up a cycle after that. The flag holds off gating and headroom wakes
for that one cycle, so two banks are never gated on one stale sum. Wakes for a
waiting group are not held off, so a short offer wakes one bank per cycle. The
last of them can be one bank more than needed, and that bank is gated again
after the delay if it stays empty.

The empty and idle counters are 16 bits per bank and saturate. They count only
cycles in the on state, so a bank that was just woken is not gated again before
the programmed delay. The thresholds are compared with the counters, which are
flops.

At most one bank per file starts gating in a cycle, the lowest-numbered one
that qualifies. Retention entries, wakes and exits for requests and for a
disabled policy can start for several banks at once.

A read that was replayed because its bank could not be read raises
``ra_bank_req`` in R1, once. The policy block keeps it in ``read_req_q`` until
the bank is on, because the bank may still be closing when the request comes,
and the issue side is not bound to retry the read.

Timing
------

The unit is built for the 2,500 ps clock. The longest paths start at the
allocator's live counts, which are population counts of registered state:

- live counts, zero test, gate candidate, lowest-bank select, next state,
  output flops,
- live counts, free registers per bank, adder tree, free-sum flop.

The wake request, the stall input and the free sum are flops, so the picker
path of the allocator does not continue into this unit. The decisions use the
writeback bus tags of the current cycle, which are module inputs at the top.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Unit synthesis, large build, ASAP7 slow corner, 2,500 ps, ports at
       500 ps
     - Worst setup slack +471 ps, from ``cs_gate_headroom`` through the
       headroom wake to the wake event flop of FP bank 7. 5,655 cells, 874 of
       them flops
   * - Unit synthesis, small build, same settings
     - Worst setup slack +911 ps

The live counts reach the unit later than the 500 ps of the unit
constraints, because they are population counts inside the allocator. The
margin above covers part of that, and the full design's timing will tell the
rest.

Checks
------

The bound checker ``alp_pwrmgr_sva`` is bound to each policy block. It holds,
for every bank:

- the reset values,
- ``pw_iso`` high while the switch is off and raised a cycle before it goes
  off, and released only with the synchronized and raw acknowledge high,
- ``pw_ret`` high only inside ``pw_iso`` and ``pw_switch_en``, rising after
  ``pw_iso`` and falling before it,
- no live register while the switch is off,
- ``pm_bank_closing`` high in the two cycles before ``pm_bank_wr_ok`` falls and
  before isolation, ``pm_bank_rd_ok`` low in the cycle before isolation, and a
  bank read in R1 is on and not isolated,
- ``pm_bank_offer`` only in the on state and never with closing, and a waking
  bank powered, isolated and not offered,
- an entry starts only in a cycle with ``al_offer_bank`` low,
- each step of a sequence follows in the cycle stated: switch off after
  isolation, retention after isolation, gated after the acknowledge falls, on
  after the fourth waking cycle with the acknowledge high, on after one
  exiting cycle,
- a gated bank wakes in the next cycle when gating is disabled or a request
  names it, and a retained bank exits in the next cycle when retention is
  disabled, its owner is no longer stalled or a request names it,
- a waiting group wakes a gated bank in the next cycle, or when no bank is
  gated, brings a retained bank out.

Together these bound every wake and exit by the switch delays. The bound
cannot be written as one property, because the acknowledge delay is outside
the block.

Testbench
---------

``dv/unit/pwrmgr/run.sh BUILD OUTDIR`` builds the unit for one build with
assertions on and runs every case on three seeds. The C++ harness plays the
allocator (offers in preference order, held candidates, live and awaiting
counts two cycles after an offer is taken), the writeback buffer (WB1, writes
only while ``pm_bank_wr_ok`` is high, a queue per bank and its requests), the
read arbiter (reads only while ``pm_bank_rd_ok`` is high, otherwise a replay
and a bank request in R1), and the power switches, whose acknowledge follows
the enable after 0 to 6 cycles at random. A reference model of the bank states
and decisions, written from the interface specification, is compared with
every output in every cycle. Apart from the model, the harness measures every
wake and exit at the ports and checks its length (``max(4, D+3)`` cycles for
an acknowledge D cycles late, one exiting cycle), and checks that no bank is
switched off while the harness holds a live or pending register in it.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - random
     - Mixed traffic, stalls, policy and threshold changes, short offers
   * - gate
     - Light traffic with a short delay, gating and wakes on demand and on
       headroom
   * - wake
     - Very light traffic and zero delay, so nearly every group wakes a bank
   * - retain
     - Long-miss stalls with short idle time, late results and reads of
       retained banks, results for idle banks of a stalled thread
   * - abandon
     - Short offers and policy changes while banks close for gating
   * - policy
     - Frequent changes of the enables and thresholds
   * - errors
     - Reads and queued results naming banks that hold nothing
   * - reset
     - Resets of one to three cycles in mid-traffic with random inputs in
       reset, and a pick, a result and a read in the first cycle after each

Every case checks that its events happened often enough, and fails otherwise.
