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
From W+2 on the value is in the bank or in the queue.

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
arbiter keeps the value it took there.

``wb_bank_req[b]`` is high while at least one queue entry holds a result for
bank ``b``. It comes from queue state only, so it is known early in the
cycle. The power manager uses it to bring a retained or waking bank on and to
defer retention of a bank that still has a queued write.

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
overflows and no accepted result is dropped.

The rule relies on the power manager keeping ``pm_bank_closing`` high for at
least the two cycles before ``pm_bank_wr_ok`` falls, so that a bank counted
as safe stays writable until both batches have passed WB1. The checker holds
this as an assumption. It also relies on a result only arriving for a
register that was counted in ``al_bank_awaiting`` in the cycle before.

Special cases
-------------

* A result whose tag is freed (``al_free_valid/tag``) in the cycle it sits in
  WB1 is neither written nor queued. A result accepted in the cycle its tag
  is freed is dropped at the bus, so it never reaches WB1. The ready rule
  still counts it.
* A queue entry whose tag is freed is dropped in that cycle and never
  written.
* A result for a tag that the queue already holds replaces the queued entry.
  This only follows a protocol error, but the queue then still holds one
  entry per tag.
* A result for the zero register is taken off the bus and dropped.
* During reset ``wb_ready`` is low. It is also low in the first cycle after
  reset, because the ready register is loaded at the first clock edge, and a
  result presented in that cycle is not accepted.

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
al_free_valid/tag      in      Tags freed in this cycle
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
WB1 and then a bank or the queue unless its tag was freed, that a queued
entry is kept until it is written or dropped, that freed results are never
written or queued, and that nothing is accepted while ready is low.

The unit testbench in ``dv/unit/wbuf`` runs the buffer with the register
arrays of the same class against a C++ model written from this note. The
model predicts ``wb_ready`` every cycle, checks the WB1 stage, the number of
queued results per bank and ``wb_bank_req``, and looks up every tag in the
queue and every written result in its bank each cycle. It plays the
allocator and the power manager, with retention, gating and slow wakes, and
runs every case on fixed seeds from random initial flop and array contents.
``run.sh BUILD OUTDIR`` builds both classes of one build and prints one
PASS or FAIL line per case and seed.
