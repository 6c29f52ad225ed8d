Read-port arbiter
=================

The read-port arbiter (``alp_rdarb``, prefix ``ra_``) turns the operand
requests of one register class into bank reads, replays and operand data.
There is one instance per class, ``u_rdarb_int`` with ``IS_FP=0`` and
``u_rdarb_fp`` with ``IS_FP=1``. Each bank has two read ports, and the
requests of one cycle are mapped onto them by a single combinational grant,
so every slot gets its answer in the cycle after issue.

We keep the arbiter in three files:

- ``alp_rdarb.v`` holds the source lookups, the replay decision, the pipeline
  registers, the events and the FP fills.
- ``alp_rdarb_grant.v`` holds the port grant of R0.
- ``alp_rdarb_select.v`` holds the select of R1 between the WB1 lanes and
  the value captured in R0.

Pipeline
--------

A request is presented in R0. The slot's replay is registered at the end of
R0 and shown in R1, and the operand data is registered at the end of R1 and
shown in R2.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - R0
     - Source lookup of every operand, port grant, replay decision. Bank port
       addresses and the values found in WB1, the cache or the queue are
       registered.
   * - R1
     - Bank read and the select of each operand's port in the register
       file (``rf_opnd_data`` is combinational from ``ra_rd_en``,
       ``ra_rd_entry`` and ``ra_opnd_sel``), select of the other sources,
       served report, fills, bank requests, no-value error.
   * - R2
     - ``op_data_valid`` and ``op_data``, event counts. ``op_data`` takes
       the registered bank value or the registered other source, on a
       registered flag.

The value found in WB1, the register cache or the delayed-write queue is
captured in R0. A cache entry replaced or a queue entry drained at the end of
R0 therefore does not change what is delivered.

Source order
------------

Each requested operand (``op_valid`` of its slot and its ``op_opnd_valid``)
takes the first source that applies:

.. list-table::
   :header-rows: 1

   * - Order
     - Source
     - Condition
     - Delivered in R2
   * - 1
     - Execution bypass
     - ``op_hint`` is 2
     - Nothing (``op_data_valid`` low), no lookup, no port
   * - 2
     - Zero register
     - tag is ``ZERO_TAG``
     - Zero
   * - 3
     - Writeback bus
     - ``op_hint`` is 1
     - The result accepted on the bus in R0 (``wb_acc_valid``), read from WB1
       in R1. With no accepted result the slot is replayed.
   * - 4
     - WB1
     - ``wb_wb1_valid`` with the tag
     - The WB1 value of R0
   * - 5
     - Register cache
     - ``rc_hit``
     - The cache value of R0
   * - 6
     - Delayed-write queue
     - ``wb_wq_hit``
     - The queue value of R0
   * - 7
     - Bank
     - a port is granted and ``pm_bank_rd_ok`` is high
     - The bank value read in R1

A hint value of 3 is reserved and is read as no hint. Every operand tag is
driven on ``ra_rc_tag`` and ``ra_wq_tag``. The answer is used only for
operands that reach that step, so a hinted or zero request never depends on
it.

Port grant
----------

Only operands that reach step 7 in a readable bank request a port. Requests
for one tag share a port. The requesters are ordered by these keys, first key
first:

1. Slots with ``op_retry`` high come first.
2. Slots at or after the rotation pointer come before the slots below it.
3. Lower slot index first.
4. Lower operand index first within a slot.

The first requester of a tag in this order leads the tag's group. In every
bank the first leader takes port 0, the second leader takes port 1, and the
other leaders get no port. Every member of a group reads on its leader's
port, or gets nothing with it.

The rotation pointer has ``SLOTS | 1`` positions (7, 3, 3 and 1 for the large
integer, small integer, large FP and small FP arbiters). It is at position 0
in the first cycle after reset and advances by one position every cycle,
wrapping to 0. Slot ``s`` is at or after the pointer when ``s`` is not below
the position. The count of positions is odd so that a micro-op retried every
second cycle in one slot finds the pointer at its own slot within that many
attempts.

A slot is replayed when one of its operands needs a port and gets none, names
a bank with ``pm_bank_rd_ok`` low, or has a bus hint with no accepted result.
A replayed slot delivers no data in R2. Its ports are still read, and they
count as array reads. A bank named by an operand that needs a port while
``pm_bank_rd_ok`` is low is flagged on ``ra_bank_req`` in R1, so that the
power manager starts its wake or its exit from retention.

Split FP slots
--------------

An FP slot is split when its three operands all request ports of one bank
with three different tags. It can never be granted whole, so the values that
its granted operands read in R1 are sent to the FP register cache on the fill
port, and the slot is replayed. The cache keeps them in the two fill entries
of the slot, unless the slot still keeps the fills of another micro-op, and
the retry then finds them and needs one port. The arbiter sends the fill in
either case. Whether the cache keeps it changes nothing here, because a split
slot is replayed anyway.

Each FP slot ``s`` has two fill lanes, ``2s`` and ``2s+1``. The granted
operands of a split slot go to them in operand order. A fill carries the tag,
the value read in R1 and the slot's thread. The arbiter sends the read port
of each lane (``ra_fill_sel``), and the register file sends the value
straight to the cache.

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - A free (``al_free_valid``) names the fill's tag in R0
     - The arbiter drops the fill
   * - A free names the fill's tag in R1
     - The fill is presented, and the cache drops it
   * - The slot keeps the fills of another micro-op, on a retry
     - The cache drops the fill, and the slot is replayed without one
   * - The slot keeps the fills of another micro-op, on a first attempt
     - The cache takes the slot over for the new fill and flags the error
   * - A redirect that acts on the fill's thread, in R1 or the two cycles
       before
     - The cache drops the fill. Such a redirect releases the slot's kept
       fills

Beside the fills, ``ra_fill_first`` marks in R1 each FP slot that held the
first attempt (``op_retry`` low) of a micro-op with all three operands
requested. The cache checks it against the slot's fill entries to find a
broken issue rule. It is registered with the fills, so the net leaves a flop.

A redirect acts unless its kind is reserved (3) or it is a mispredict that
names a checkpoint its thread does not hold. Only redirects that act drop or
release fills, and only they are seen by the bound checker.

The integer arbiter never fills, and its fill outputs and ``ra_fill_first``
are tied low.

Bounded retry
-------------

The top slot in the order above is granted whole, with one exception. A
split FP slot at the top gets its first two operands and fills them. Take a
micro-op that the issue side presents again in the same slot two cycles after
each attempt, with no bus hint, with its banks readable and with no free of
its registers. Its second and later attempts are retries. The pointer moves
by two positions between attempts, and the number of positions is odd, so
within ``SLOTS | 1`` retries it is at the micro-op's slot. That attempt is
the top slot. A split FP slot needs one more such turn after its fill, which
assumes that the fills are kept until the retry. The cache keeps them in the
slot's own fill entries until the retry is served, provided the issue side
follows the rule of the interface specification: no other three-source
micro-op is presented in the slot from the cycle the replay is shown until
the retry. The slot's entries are then free when the micro-op first splits,
because the micro-op before it in the slot was served first.

.. list-table::
   :header-rows: 1

   * - Arbiter
     - Attempts at most
   * - Large integer
     - 8
   * - Small integer
     - 4
   * - Large FP
     - 7
   * - Small FP
     - 3

The integer bound is ``(SLOTS | 1) + 1`` and the FP bound is
``2 (SLOTS | 1) + 1``.

Served report, events and errors
--------------------------------

In R1, ``ra_served_valid`` marks every operand of a slot that was not replayed
whose tag is not ``ZERO_TAG``, execution-hinted operands included, because
the use table counts every source renamed to a register. ``ra_served_cache``
marks those served from the cache. Hits of a replayed slot are not served, so
a slot's fills stay kept until the retry that uses them is granted.

The event outputs are per-cycle counts that appear in R2 for the requests of
R0.

.. list-table::
   :header-rows: 1

   * - Output
     - Counts
   * - ``ra_ev_req``
     - Requested operands, hinted and replayed ones included
   * - ``ra_ev_array``
     - Enabled bank read ports (a shared read counts once)
   * - ``ra_ev_bypass``
     - Delivered operands with an execution hint, a bus hint or a WB1 value
   * - ``ra_ev_cache``
     - Delivered operands from the cache
   * - ``ra_ev_queue``
     - Delivered operands from the queue
   * - ``ra_ev_replay``
     - Replayed slots

Delivered means an operand of a slot that was not replayed. Zero-register
operands count only as requests.

``ra_err_novalue`` pulses in R1 when an operand with no hint names a register
other than ``ZERO_TAG`` that is neither written (``al_written``) nor in WB1.
The slot is not replayed on that account.

Ports
-----

The ports are those of the instances in ``alp_top``. ``SLOTS``, ``OPS`` and
``WB_PORTS`` take the values of the class.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Stage
     - Meaning
   * - ``op_valid``, ``op_tid``, ``op_retry``
     - in
     - R0
     - Issue slots
   * - ``op_opnd_valid``, ``op_tag``, ``op_hint``
     - in
     - R0
     - Operands, index ``s*OPS + k``
   * - ``op_replay``
     - out
     - R1
     - Slot replayed
   * - ``op_data_valid``, ``op_data``
     - out
     - R2
     - Operand data
   * - ``wb_valid``, ``wb_ready``, ``wb_acc_tag``
     - in
     - R0
     - Bus valid bits and tags, and the writeback buffer's ready flop. A
       result is accepted when both are high
   * - ``wb_wb1_valid``, ``wb_wb1_tag``, ``wb_wb1_data``
     - in
     - R0, R1
     - WB1 stage
   * - ``ra_rc_tag``, ``rc_hit``, ``rc_data``
     - out, in, in
     - R0
     - Cache lookup
   * - ``ra_wq_tag``, ``wb_wq_hit``, ``wb_wq_data``
     - out, in, in
     - R0
     - Queue lookup
   * - ``ra_served_valid``, ``ra_served_tag``, ``ra_served_cache``
     - out
     - R1
     - Served operands
   * - ``ra_rd_en``, ``ra_rd_entry``
     - out
     - R1
     - Bank read ports, index ``bank*2 + port``
   * - ``ra_opnd_sel``
     - out
     - R1
     - Read port of each operand, ``bank*2 + port``
   * - ``rf_opnd_data``
     - in
     - R1
     - Bank value of each operand, registered as it is
   * - ``pm_bank_rd_ok``
     - in
     - R0
     - Bank can be read
   * - ``ra_bank_req``
     - out
     - R1
     - Read wanted from a bank that cannot be read
   * - ``ra_fill_valid``, ``ra_fill_tag``, ``ra_fill_tid``
     - out
     - R1
     - FP cache fills
   * - ``ra_fill_sel``
     - out
     - R1
     - Read port of each fill lane, whose value the register file sends
   * - ``ra_fill_first``
     - out
     - R1
     - First attempt of a three-source micro-op, per FP slot
   * - ``redir_valid``, ``redir_kind``, ``redir_ckpt``
     - in
     - any
     - Redirects per thread, read only by the bound checker
   * - ``ck_thread_live``
     - in
     - any
     - Checkpoints held by each thread, from the checkpoint unit's flops, to
       qualify mispredicts for the bound checker
   * - ``al_free_valid``, ``al_free_tag``
     - in
     - R0
     - Frees, which cancel fills
   * - ``al_written``
     - in
     - R0
     - Written registers, for the no-value error
   * - ``ra_ev_*``
     - out
     - R2
     - Event counts, ``EV_W`` bits
   * - ``ra_err_novalue``
     - out
     - R1
     - No-value error pulse

Every control register is reset, so every output that leaves a register is
low during reset and in the first cycle after it. The exceptions are
``op_data`` and the lookup tags ``ra_rc_tag`` and ``ra_wq_tag``, which are
the operand tags passed straight through.

Timing
------

The R0 path runs from the operand tags through the WB1, cache and queue
lookups to the port requests, then through the grant to the slot replay
register. To keep it short we compute the tag and bank match matrices and the
priority matrix from the inputs alone, in parallel with the lookups, so that
the lookups feed only the leader and grant terms. Both are flat AND-OR forms,
and the "two leaders ahead" test is an OR over pairs rather than a count.
Bank port addresses, the replay and the captured values are registered at the
end of R0, and the R1 select sees only registered controls.

The fill cancel compares every free with every FP operand tag beside the
grant, and the grant only picks which of those results a fill lane takes.

In synthesis of the arbiter alone, the worst paths of the large integer
arbiter run from the queue hits (``wb_wq_hit``) through the grant into the
R1 port selects and bypass flags. In the large FP arbiter they are the
operand tags wired through to ``ra_rc_tag``, and next the grant from
``rc_hit`` into the fill registers. The README and the Physical design
document give the figures.

Verification
------------

The unit testbench in ``dv/unit/rdarb`` runs the arbiter under Verilator with
assertions on, for both builds and both classes. It has its own models of the
grant rules, of the cache (with the fill entries of each FP slot), of the
queue, of WB1 and of the
banks, and checks every output of every cycle. Cache and queue entries change
at the end of R0 in some cases, bank entries are rewritten between R0 and R1,
and unused bank ports return random data. ``run.sh BUILD OUTDIR`` prints
``PASS`` or ``FAIL`` per case.

The issue model of the split cases follows the issue rule: a new micro-op in
a slot whose three-source replay is shown in that cycle gets two sources,
and a replayed micro-op is presented again two cycles after its attempt. A
micro-op that the issue side drops is taken as squashed, and the cache model
releases its slot's fills as a redirect would.

- ``split_fill`` and ``bounded_retry`` check the bound with splits mixed in.
- ``split_back_to_back`` presents a three-source micro-op in every FP slot in
  every cycle the rule allows, all of them with their sources in bank 0, and
  checks the bound and that no fill of a micro-op that followed the rule is
  refused by the cache model.
- ``split_cache_off`` does the same over two banks with no use-based hits.
- ``split_squash`` drops three in ten replayed micro-ops instead of retrying
  them.
- ``frees_racing_fills`` frees requested registers in R0 and R1.
- ``slot_takeover`` breaks the issue rule on purpose: in three of ten cycles
  a waiting retry steps aside for a new micro-op and retries later. The cache
  model takes slots over as the cache does, and the case needs more than 20
  take-overs and 50 fills.
- ``redirect_retry`` retries one split micro-op of thread 0 in its slot two
  cycles after each attempt while thread 0 is redirected in every cycle, for
  six times the bound, and then without redirects. The cache model drops the
  fills in the redirect window, so the micro-op is replayed far more often
  than the bound, and it must be served within the bound once the redirects
  stop, with no assertion failure.

Every case also checks ``ra_fill_first`` against the model in every cycle.

The bound checker ``alp_rdarb_sva`` holds these properties:

- at most two tags are read per bank, the two ports of a bank read different
  entries, and every enabled port serves an operand that needed it (so no
  port goes to a hinted, zero or otherwise served request)
- every valid slot is either replayed in R1 or has all its delivered operands
  valid in R2, and a replayed slot has no valid data
- a bus hint with no accepted result and a read of a bank that cannot be read
  both replay the slot
- under the prompt retry assumption above, no micro-op takes more attempts
  than the bound, unless it broke the issue rule (a three-source micro-op
  presented in a slot while another three-source micro-op's replay waits
  there) or its slot was taken over between two of its attempts. An attempt
  in the cycle of a redirect that acts on its thread or the cycle after is
  not checked and starts a new count, and so does the attempt after one
  whose R1 meets such a redirect, because the cache keeps none of their
  fills. A wait with no retry for 32 cycles is taken as squashed
- a fill is never presented for a tag freed in R0, and always comes from a
  port read, and the integer arbiter never fills

Limits
------

- The bound needs no redirect of the micro-op's thread from the cycle before
  its first attempt, because the cache drops fills of a thread redirected in
  their cycle or the two before. The checker restarts its count at such
  attempts, so it does not report them.
- A micro-op that breaks the issue rule takes its slot's fill entries over,
  and the micro-op that held them has no bound on its attempts from then on.
  A retry that finds the slot held by another micro-op is replayed without a
  fill, with no bound either.

We showed that the retry-bound assertion still fires when retried slots lose
their priority. ``dv/sva/selftest.sh`` applies the deliberate test bugs of
``dv/sva/faults.tsv`` to copies of the tree (here retried slots ranked below
first attempts) and passes a row only if ``a_retry_bounded`` fails in the
``bounded_retry`` case of that copy. It runs in ``make formal``, and both
rows, integer and FP, pass there.
