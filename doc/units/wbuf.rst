Writeback buffer
================

The writeback buffer (``alp_wbuf``, prefix ``wb_``) takes the results of one
register class off the writeback bus, registers them in the WB1 stage and
writes them into the register arrays. Results that find no free bank write
port, or whose bank cannot be written, wait in an 8-entry delayed-write queue.
The queue also answers operand reads. There is one instance per class, chosen
by ``IS_FP``. The queue sits in its own module (``alp_wbuf_queue``).

=====================  =========  =========  ==========================
Parameter              Integer    FP         Notes
=====================  =========  =========  ==========================
Bus lanes (WB_PORTS)   6 / 3      3 / 2      large / small build
Queue entries          8          8          per class
Bank write ports       2          2          per bank
Queue lookups          12 / 6     6 / 3      one per operand request
=====================  =========  =========  ==========================

Normal operation
----------------

A result is accepted in cycle W when its lane is valid and ``wb_ready`` is
high. Ready is a register, so it is known at the start of the cycle. In W+1
the result is in WB1 and shows on ``wb_wb1_valid/tag/data``, which the read
arbiter and the register cache use as a bypass source.

In WB1 each result is handed to a write port of its bank. The results of one
bank take its two ports in lane order. A result that gets no port, or whose
bank has ``pm_bank_wr_ok`` low, is written into the queue at the end of WB1.

The register arrays register the write ports (Register arrays, section Writes
and reads), so a result written from WB1 is in the arrays' write register in
W+2 and in the bank from W+3. The write register answers no lookup, and none
is needed. A request in R0 of W+1 finds the result in WB1. A request in R0 of
W+2 reads the bank in R1 of W+3, after the write. A queued result is found by
the queue lookup up to the cycle D in which it drains, and a request in R0 of
D+1 reads the bank in R1 of D+2, after the write of D+1.

We give new results priority over queue drains. A queued entry drains into
its bank when ``pm_bank_wr_ok`` is high and a port is left over after the new
results of that cycle. Up to two entries of one bank drain per cycle, and
which entries of a bank drain first is not specified. Because new results
never wait for drains, the overflow of a batch into the queue depends only on
the batch and on which banks are writable, which keeps the ready rule exact.
A queued write and a new write never name the same register, so their order
in the bank is free.

The queue lookup is combinational. ``ra_wq_tag`` is compared with every valid
entry in R0, and ``wb_wq_hit/wb_wq_data`` return in the same cycle. An entry
that drains at the end of R0 is still seen by the lookup in R0, and the
arbiter keeps the value it took there. A free removes the entry of its tag
only at the end of the cycle, so a lookup of a tag freed in that cycle still
hits, and from the next cycle the lookup misses. The interface specification makes
such a request a protocol error of the issue side.

``wb_bank_req[b]`` is high while at least one queue entry holds a result for
bank ``b``. It comes from queue state only, so it is known early in the
cycle. The power manager uses it to bring a retained or waking bank on and to
defer retention of a bank that still has a queued write. It keeps its own
registered copy of ``wb_wr_en`` for the bank clock enables and for the write
register's part in the retention rule.

Ready rule
----------

Two batches are in flight when ready is decided at the end of cycle t: the
batch accepted in t and a full batch that may be accepted in t+1. Ready for
t+1 is high exactly when::

    queue occupancy after t + exact overflow of the batch of t
    + worst overflow of a full batch <= 8.

* A bank counts as safe in cycle t when ``pm_bank_wr_ok`` is high and
  ``pm_bank_closing`` is low.
* The exact overflow counts, per bank, the accepted results beyond its two
  ports and every accepted result for a bank that is not safe.
* The worst overflow of a full batch is ``WB_PORTS - 2``, or the number of
  registers awaiting results (``al_bank_awaiting``) in banks that are not
  safe when that is larger, capped at ``WB_PORTS``.
* Occupancy after t counts the entries left after this cycle's drains and
  drops plus the entries written in this cycle.

New results are only written into entries that were empty at the start of
the cycle, and the rule above leaves enough of them, so the queue never
overflows and no accepted result is dropped while the execution side keeps
the writeback rules. A result for a free register, or a second result for
one allocation, is not counted in the worst overflow. When it names a bank
that is not safe, it can take the queue place of another accepted result,
whose value is then lost.

The rule relies on the power manager keeping ``pm_bank_closing`` high for at
least the two cycles before ``pm_bank_wr_ok`` falls, so that a bank counted
as safe stays writable until both batches have passed WB1. The checker holds
this as an assumption. It also relies on a result only arriving for a
register that was counted in ``al_bank_awaiting`` in the cycle before.

Frees do not enter the rule. They only remove entries, and the occupancy it
uses is taken after them.

Special cases
-------------

* A free never cancels a write. A result whose tag is freed
  (``al_free_valid/tag``) in the cycle it sits in WB1 still takes its write
  port, but it is not queued if it has none. A queue entry whose tag is freed
  may still drain in that cycle, and it is dropped at the end of the cycle
  either way. A stale value written this way lands in a free register: the
  tag reaches its next producer no earlier than two cycles after the free,
  and that producer's result reaches the bank later still. Dropping the
  entries keeps a stale value from draining over the new one.
* The free is kept out of the write port assignment and the drain choice, so
  the write ports depend on the WB1 and queue flops and the bank state only.
  It is used only for the valid bits of the queue, and it works the same
  whether it comes in the cycle the count reaches zero or from a register a
  cycle later.
* A result presented after its register was released is a protocol error
  (see the interface specification, Writeback bus). It is written or queued
  like any other result, and no free drops it.
* A result for a tag that the queue already holds replaces the queued entry.
  The old entry does not drain in the cycle the new result is in WB1, and it
  is dropped at the end of that cycle. This only follows a protocol error.
  After two results for one tag in the same cycle, reads of that register
  are undefined until it is freed.
* A result for the zero register is taken off the bus and dropped.
* During reset ``wb_ready`` is low. It is also low in the first cycle after
  reset, because the ready register is loaded at the first clock edge, and a
  result presented in that cycle is not accepted.

Timing
------

These choices keep the logic in front of the write ports, the queue valid
bits and the ready flop short:

- The write port of each result is decided on the bus, from the same ranks
  that the ready rule counts, and registered with WB1 as a one-hot port per
  lane, with the ports used per bank beside it. In WB1 the port choice then
  only meets ``pm_bank_wr_ok``, and the bank compares of the WB1 tags are
  off the path into the queue count and the ready flop. The entry and data
  of a write port follow the registered port alone, because only its
  enable depends on the bank state.
- The free only clears valid bits of the queue. It takes no part in the
  port assignment or the drain choice.
- A queue entry's port is matched against the prefix of ports used by new
  results, so the drain choice has no adder after the port assignment.
- The ready rule is evaluated for each step of the worst overflow of a full
  batch, and the sum of awaiting registers only picks the steps that apply.
  The queue occupancy after the cycle is counted from the enqueued results,
  so the pairing of results with entries is not in front of the ready flop.
- A result is paired with its entry through two one-hot ranks, that of the
  result among the enqueued results and that of the entry among the empty
  entries, so no adder follows the valid flops.

In synthesis of the unit alone the worst path, on ideal clocks and on the
layout estimate, is the queue lookup of the R0 operand chain, from
``ra_wq_tag`` to ``wb_wq_hit``. No path into the ready flop or the queue
valid bits is among the worst. The README and the Physical design document
give the figures.

Ports
-----

=====================  ======  =============================================
Port                   Dir     Meaning
=====================  ======  =============================================
wb_valid/tag/data      in      Writeback bus lanes
wb_ready               out     Registered ready of the bus
wb_wb1_valid/tag/data  out     WB1 stage, one lane per bus lane
wb_wr_en/entry/data    out     Two write ports per bank, to the arrays
ra_wq_tag              in      Queue lookups in R0
wb_wq_hit/data         out     Lookup results, same cycle
al_free_valid/tag      in      Freed tags
al_bank_awaiting       in      Registers per bank awaiting a result
pm_bank_wr_ok          in      Bank can be written this cycle
pm_bank_closing        in      Bank will stop taking writes
wb_bank_req            out     A queued result waits for this bank
=====================  ======  =============================================

Verification
------------

The bound checker ``alp_wbuf_sva`` asserts that the queue never overflows,
that it never holds two entries for one tag, that no bank gets more than two
writes and no port pair names one entry, that every accepted result reaches
WB1 and then a write port or the queue unless its tag was freed, that a
result for the zero register never reaches WB1, and that a result written
from WB1 is not also queued. It asserts that a queued entry is kept until it
is written or dropped, that a drained entry leaves the queue, that a freed
result is never queued and a freed entry leaves the queue in the next cycle,
and that nothing is accepted while ready is low. It also checks that the
occupancy the ready rule uses equals the entries held in the next cycle, and
that a queue lookup hits exactly when the queue holds the tag, returns that
entry's value and misses a tag freed in the cycle before.

The proof in ``dv/formal/wbuf`` tracks one accepted result at the formal size
(small build, four banks of three registers) and shows by induction that it
is in WB1 in the next cycle, then in the queue until exactly one write port
takes it, that no write of it follows its free, and that the queue never
overflows. Its input contract is that of the interface specification: one
result per allocation, a result only for a register awaiting one, no free
of a register in the cycle its result is on the bus, and closing two cycles
before the write enable of a bank falls.

The unit testbench in ``dv/unit/wbuf`` runs the buffer with the register
arrays of the same class against a C++ model written from this note. The
model predicts ``wb_ready`` from the queue occupancy it sees, checks the WB1
stage, the range of queued results per bank and ``wb_bank_req``, and looks up
every tag in the queue each cycle. Every written result is read from its bank
from the third cycle after the bus, and a drained result from the second
cycle after it left the queue. Its power model closes a bank with a last
cycle in which the arrays still take the writes of the cycle before. It plays the
allocator and the power manager, with retention, gating and slow wakes, and
runs every case on fixed seeds from random initial flop and array contents.
``run.sh BUILD OUTDIR`` builds both classes of one build and prints one
PASS or FAIL line per case and seed.
