Interface specification
=======================

alabama-prf renames the registers of a RISC-V core with up to two hardware
threads and holds its integer and floating-point physical register files.
Decode hands it groups of micro-ops on the rename bus, and it returns them with
physical tags on the renamed-group bus. The issue queues ask it for operands at
issue time. The execution units hand it results on the writeback bus, and the
reorder buffer releases registers on the release bus and restores state on the
redirect bus. An APB4 port holds the policy enables, thresholds, status and
counters.

This document is the contract at the ports of ``alp_top``. It gives every port
of both builds, the timing of every transfer, and the outcome wherever two
requests meet on one register, tag, bank port, checkpoint or queue entry. The
register map of the APB4 port is in the Register map.

Builds
------

One RTL serves both builds. The widths below are the localparams of the build's
include file (``rtl/large/alp_cfg.vh`` or ``rtl/small/alp_cfg.vh``).

.. list-table::
   :header-rows: 1

   * - Name
     - Meaning
     - Large
     - Small
   * - ``NUM_THREADS``
     - Hardware threads
     - 2
     - 1
   * - ``THREAD_W``
     - Width of a thread field
     - 1
     - 1
   * - ``RN_WIDTH``
     - Slots per rename group
     - 8
     - 4
   * - ``NUM_SRCS``
     - Sources per slot
     - 3
     - 3
   * - ``LREG_W``
     - Logical register number
     - 5
     - 5
   * - ``TAG_W``
     - Physical tag
     - 9
     - 8
   * - ``BANK_W``, ``ENTRY_W``
     - Bank and entry fields of a tag
     - 3, 6
     - 2, 6
   * - ``NUM_BANKS``
     - Banks per file
     - 8
     - 4
   * - Integer registers
     - Banks x registers per bank
     - 8 x 36 = 288
     - 4 x 40 = 160
   * - FP registers
     - Banks x registers per bank
     - 8 x 32 = 256
     - 4 x 32 = 128
   * - ``INT_RD_SLOTS`` x ``INT_RD_OPS``
     - Integer operand requests
     - 6 x 2
     - 3 x 2
   * - ``FP_RD_SLOTS`` x ``FP_RD_OPS``
     - FP operand requests
     - 2 x 3
     - 1 x 3
   * - ``INT_WB_PORTS``, ``FP_WB_PORTS``
     - Writeback ports
     - 6, 3
     - 3, 2
   * - ``RL_SLOTS``
     - Release bus slots
     - 8
     - 4
   * - ``NUM_CKPTS``, ``CKPT_W``
     - Branch checkpoints, id width
     - 16, 4
     - 8, 3
   * - ``CKPT_RESERVE``
     - Checkpoints kept available to each thread
     - 2
     - 0
   * - ``WALK_RATE``
     - Map entries restored per cycle in a walk
     - 8
     - 4
   * - ``BR_RESOLVE``
     - Branch resolutions per cycle
     - 2
     - 2
   * - ``RN_CREDIT_MAX``
     - Largest output credit count held
     - 15
     - 15
   * - ``DATA_W``
     - Register width
     - 64
     - 64

Vectors carry one field per slot, source, operand or port. Element ``i`` of a
field of width ``W`` sits at bits ``[i*W +: W]``. A per-source field of slot
``s`` and source ``k`` has index ``s*NUM_SRCS + k``, and a per-operand field of
issue slot ``s`` and operand ``k`` has index ``s*OPS + k``, where ``OPS`` is 2
for integer and 3 for FP. Slot 0 is the oldest micro-op of a group.

Clock and reset
---------------

There is one clock, ``clk``, and one active-low asynchronous reset, ``rst_n``.
The APB4 port runs on the core clock, so ``PCLK`` is ``clk`` and ``PRESETn`` is
``rst_n``. The block has no other reset and no other clock domain.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock, every flop on its rising edge
   * - ``rst_n``
     - in
     - 1
     - Reset, asserted low asynchronously, released synchronously to ``clk``
       (the block has no reset synchronizer)

While ``rst_n`` is low the ready outputs (``rn_in_ready``, ``wb_int_ready``,
``wb_fp_ready`` and ``PREADY``) are low and no port accepts a transfer. Inputs
are ignored. Release, redirect, resolution and operand request inputs
presented during reset have no effect.

After reset every logical register of every thread maps to the zero register of
its class, every physical register is free with a count of zero, both commit
maps equal the speculative maps, every checkpoint is free, the register caches
and the delayed-write queues are empty, the output credit count is zero and the
error status is clear. Architectural values are therefore zero after reset.

In the first cycle after ``rst_n`` rises (the cycle that ends with the first
rising clock edge with ``rst_n`` high) the registered ready outputs are still
low. ``rn_in_ready`` and ``wb_*_ready`` are high from the second cycle on.
Operand requests, release slots, redirects, resolutions and credits are taken
from the first cycle after reset. The APB4 port takes a setup phase in the
first cycle after reset. ``PREADY`` is low in reset and in that first cycle,
and high in every access phase after it. An exception or flush presented in
the first cycle after reset starts no walk, because the speculative maps then
equal the commit maps, so ``rn_in_ready`` is high from the second cycle
whatever the redirects of the first.

Tags
----

A physical tag is ``{bank, entry}``, with the bank in the upper ``BANK_W`` bits
and the entry in the lower ``ENTRY_W`` bits. The entry is below the number of
registers per bank. The all-ones tag (``ZERO_TAG``) is the hardwired zero
register of each class. It reads as zero, has no reference count, lives in no
bank, and is never allocated, released or written. A result for ``ZERO_TAG``
is taken off the writeback bus like any other, dropped, and sets no error.
Tags with an entry at or above the registers per bank, other than
``ZERO_TAG``, are never produced by the block and must never be presented to
it.

Integer ``x0`` reads as ``ZERO_TAG`` and is never a destination. FP ``f0`` is an
ordinary register.

Rename bus
----------

Decode presents one group per cycle. A group belongs to one thread and carries
up to ``RN_WIDTH`` slots in program order.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rn_in_valid``
     - in
     - 1
     - A group is presented
   * - ``rn_in_tid``
     - in
     - ``THREAD_W``
     - Thread of the group (0 in the small build)
   * - ``rn_in_slot_valid``
     - in
     - ``RN_WIDTH``
     - Slot holds a micro-op
   * - ``rn_in_dst_valid``
     - in
     - ``RN_WIDTH``
     - Slot writes a destination register
   * - ``rn_in_dst_fp``
     - in
     - ``RN_WIDTH``
     - Destination is an FP register
   * - ``rn_in_dst_lreg``
     - in
     - ``RN_WIDTH*LREG_W``
     - Destination logical register
   * - ``rn_in_src_valid``
     - in
     - ``RN_WIDTH*NUM_SRCS``
     - Source is used
   * - ``rn_in_src_fp``
     - in
     - ``RN_WIDTH*NUM_SRCS``
     - Source is an FP register
   * - ``rn_in_src_lreg``
     - in
     - ``RN_WIDTH*NUM_SRCS*LREG_W``
     - Source logical register
   * - ``rn_in_move``
     - in
     - ``RN_WIDTH``
     - Move candidate, the slot copies source 0 to its destination
   * - ``rn_in_zero``
     - in
     - ``RN_WIDTH``
     - Zero idiom, the slot writes zero whatever its sources
   * - ``rn_in_branch``
     - in
     - ``RN_WIDTH``
     - Branch that needs a checkpoint
   * - ``rn_in_ready``
     - out
     - ``NUM_THREADS``
     - Registered ready, one per thread

A group is accepted in a cycle in which ``rn_in_valid`` is high and
``rn_in_ready[rn_in_tid]`` is high, unless a redirect of the same thread acts
in that cycle (an exception, a flush, or a mispredict naming a live checkpoint
of the thread), in which case the group is taken and discarded. A
group that is not accepted must be presented again, unchanged or replaced by
another group, because the block keeps no copy of it. ``rn_in_ready`` is the
output of a register and does not depend on the inputs of the same cycle.

The rules for a group are:

- A group has at least one valid slot.
- A group has at most ``CKPT_PER_GROUP`` (2) branch slots. A further branch
  sets the rename error bit and gets no checkpoint.
- ``rn_in_dst_valid`` with an integer destination of ``x0`` is not allowed. It
  sets the rename error bit and the slot is renamed without a destination.
- Fields of slots without ``rn_in_slot_valid`` are ignored. Sources without
  ``rn_in_src_valid`` are ignored.
- A move candidate that is eliminated maps its destination to the tag of
  source 0. It is eliminated when move elimination is enabled, the
  destination and source 0 have the same class, and the reference count of
  source 0's tag stays at or below 7 after the elimination. The count checked
  is the count after the eliminations of every earlier group and the releases
  presented up to four cycles before the group appears on the output, plus the
  earlier eliminations onto the same tag in the same group. Releases presented
  in the three cycles before the output are not credited, so such a move can be
  renamed as a copy although its count would allow the elimination. A move whose source 0 maps
  to ``ZERO_TAG`` (``x0``, or a register last written by an eliminated zero
  idiom) is eliminated onto ``ZERO_TAG`` and takes no reference. Otherwise the
  move is renamed as an ordinary micro-op.
- A zero idiom maps its destination to ``ZERO_TAG`` when zero idioms are
  enabled. Otherwise it is an ordinary micro-op.
- A change of a policy enable applies from the first group that enters the
  second rename stage after the register write.

A thread's ready falls when its rename stages are full, and stays low for the
whole commit-map walk of an exception or flush of that thread. A group of one
thread that waits for a checkpoint or for its walk never holds back the other
thread. The block keeps ``CKPT_RESERVE`` checkpoints available to each thread,
so a thread that holds all the checkpoints it may take cannot take the last
ones from the other. In every cycle in which a waiting group's branches are
covered by the checkpoints its thread may take, and registers and output
credit allow, a group enters the second rename stage. A thread may take
checkpoints while the free ones left after them still cover the reserve
owed to the other thread, and a checkpoint freed in cycle C counts from C+2
(Redirect and branch resolution). Where both threads have a waiting group
and the checkpoints cover either group's branches but not both, the group
that enters is that of the thread that holds the turn. The turn passes to the
other thread whenever a group reserves checkpoints, and whenever the group of
the thread that holds it is considered and does not advance. Thread 0 holds
it after reset. So two threads that contend for the last checkpoints take
them in turn.

Rename sustains one group per cycle. A single thread reaches ``RN_WIDTH``
micro-ops per cycle while physical registers, checkpoints and output credit
allow.

Renamed groups
--------------

A group accepted in cycle C appears on the output in cycle C+3 at the earliest
and stays there for one cycle. Groups leave in the order they were accepted
within a thread. Groups of the two threads can leave in any interleaving.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rn_out_valid``
     - out
     - 1
     - A renamed group is shown in this cycle
   * - ``rn_out_tid``
     - out
     - ``THREAD_W``
     - Thread of the group
   * - ``rn_out_slot_valid``
     - out
     - ``RN_WIDTH``
     - Slot holds a micro-op, as presented
   * - ``rn_out_src_tag``
     - out
     - ``RN_WIDTH*NUM_SRCS*TAG_W``
     - Physical tag of each source (``ZERO_TAG`` for an unused source)
   * - ``rn_out_src_ready``
     - out
     - ``RN_WIDTH*NUM_SRCS``
     - Source value is available (1 for an unused source)
   * - ``rn_out_dst_valid``
     - out
     - ``RN_WIDTH``
     - Slot has a destination
   * - ``rn_out_dst_tag``
     - out
     - ``RN_WIDTH*TAG_W``
     - Destination tag
   * - ``rn_out_prev_tag``
     - out
     - ``RN_WIDTH*TAG_W``
     - Mapping of the destination before this slot
   * - ``rn_out_elim``
     - out
     - ``RN_WIDTH``
     - Eliminated move or zero idiom, needs no execution
   * - ``rn_out_ckpt_valid``
     - out
     - ``RN_WIDTH``
     - Branch slot holds a checkpoint
   * - ``rn_out_ckpt_id``
     - out
     - ``RN_WIDTH*CKPT_W``
     - Checkpoint id of the branch
   * - ``rn_out_credit``
     - in
     - 1
     - Returns one output credit

The destination tag is a newly allocated register for an ordinary micro-op,
the tag of source 0 for an eliminated move, and ``ZERO_TAG`` for an eliminated
zero idiom. A slot without a destination shows ``ZERO_TAG`` as its
destination and previous tags. A source that names a logical register written
by an earlier slot of the same group gets that slot's destination tag. The previous mapping of a
destination is resolved the same way, so two slots of one group that write the
same register release each other's tags in order.

A newly allocated register holds one reference. An eliminated move adds one
reference to its tag. An eliminated zero idiom holds none. The reorder buffer
drops each reference once, on the release bus.

A source is ready when the result of its register was accepted on the
writeback bus in any cycle up to and including the cycle before the group
appears on the output. A result accepted in the output cycle itself is seen by
the issue side on the bus, so no wakeup is lost. A source mapped to
``ZERO_TAG`` is ready. A source produced by an earlier ordinary slot of the
same group is not ready, and one produced by an earlier eliminated move of
the group has the ready bit of that move's source 0.

Output flow control is a credit per group. The credit count is zero after
reset. Each cycle with ``rn_out_credit`` high adds one credit, and the issue
side grants its capacity after reset this way. A group takes a credit when it
enters the second rename stage, so a group never appears on the output without
one. A credit returned in cycle C can be taken from C+1. A group killed in the
second rename stage gives its credit back. The count is checked after the
credits taken and given back in the same cycle, and a credit that would take
it beyond ``RN_CREDIT_MAX`` is dropped and sets the credit error bit.

Operand requests
----------------

Each file has its own operand request port. The integer port has
``INT_RD_SLOTS`` issue slots of two operands, the FP port ``FP_RD_SLOTS``
slots of three. ``F`` below is ``int`` or ``fp``. There is no ready on this
port. A request that cannot be served is replayed.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``op_F_valid``
     - in
     - slots
     - Issue slot holds a micro-op (cycle R0)
   * - ``op_F_tid``
     - in
     - slots x ``THREAD_W``
     - Thread of the micro-op
   * - ``op_F_retry``
     - in
     - slots
     - The micro-op was replayed before
   * - ``op_F_opnd_valid``
     - in
     - slots x OPS
     - Operand is requested
   * - ``op_F_tag``
     - in
     - slots x OPS x ``TAG_W``
     - Tag of the operand
   * - ``op_F_hint``
     - in
     - slots x OPS x 2
     - Bypass hint, 0 none, 1 bus, 2 execution (3 is reserved and read as
       none)
   * - ``op_F_replay``
     - out
     - slots
     - The slot is replayed (cycle R1)
   * - ``op_F_data_valid``
     - out
     - slots x OPS
     - Operand data is delivered (cycle R2)
   * - ``op_F_data``
     - out
     - slots x OPS x ``DATA_W``
     - Operand data (cycle R2)

A micro-op issued in cycle R0 gets its replay decision in R0+1 (R1) and its
operand data in R0+2 (R2). A slot is either replayed in R1 or has every
requested operand other than execution-hinted ones delivered in R2, with
``op_F_data_valid`` high for each of them. A replayed slot delivers nothing in
R2. The issue side presents a replayed micro-op again in a later cycle with
``op_F_retry`` high.

A redirect cancels no operand request. A slot of a redirected thread is
delivered or replayed as usual. ``op_int_tid`` is not used, and ``op_fp_tid``
only decides which FP fill entries a redirect releases.

The hints mean:

- None. The producer's result was accepted on the writeback bus in the cycle
  before R0 or earlier. The block takes the value from the first of these that
  holds it: the writeback stage, the register cache (fill entries included),
  the delayed-write queue, and last a bank read in R1.
- Bus. The producer's result is presented on the writeback bus in R0. If it is
  accepted in R0 the value is delivered in R2. If it is not accepted (writeback
  ready low, or not presented) the slot is replayed, so backpressure never
  delivers a wrong value.
- Execution. The execution units bypass the value. The block delivers nothing
  for the operand (``op_F_data_valid`` low) and makes no lookup.

An operand with tag ``ZERO_TAG`` is delivered as zero whatever its hint other
than execution. A request without a hint sets the no-value error bit of the
file when no result for its register has been accepted on the writeback bus
in the window below. For a register allocated by the group shown on the
rename output in cycle O, the check runs from a request in O on.

.. list-table::
   :header-rows: 1

   * - Request in R0
     - Results that give the register a value
     - No-value bit
   * - O (the output cycle itself)
     - None
     - Always set
   * - O+1 or later
     - A result accepted in O+1 to R0-1
     - Set when there is none

Because a result may not be presented before O+3, an unhinted request in O to
O+3 for a new register always sets the bit. A result accepted in O breaks that
rule (``WFREE_INT`` or ``WFREE_FP``) and counts only for a request in O+1,
which finds it in the writeback stage. The data delivered for a request that
sets the bit is undefined, and the slot is neither replayed on that account
nor stalled.

Which values the use-based entries of the register cache hold is not
specified at the ports. A hit only takes an operand off the bank ports, so it
can spare a replay but never cause one, and it shows in the event counters
alone (Register map).

A slot is replayed when an operand finds no read port in its bank, when an
operand that needs a bank read names a bank closed to reads, or when a bus
hint does not match. Only unhinted operands other than ``ZERO_TAG`` that
find their value in none of the other sources request a port. Requests for
one tag in one cycle share a port, and each bank gives its two ports to the
first two tags in priority order. Retried slots come before first attempts.
The order among retried slots, and among first attempts, is not specified
beyond the retry bound below. A replayed slot still uses the ports it was
given. So in a bank open to reads whose requests name at most two tags every
request gets a port, and where the retried requests name at most two tags
every retried request does.

An FP slot whose three sources sit in one bank and need three ports gets two
of them and is replayed. The values read are kept in the FP register cache,
in ``RC_FILL_SLOT`` (2) fill entries that belong to that FP issue slot, and
the retry finds them there and needs one port. A slot's fill entries are kept
until the micro-op that filled them is served on its retry in that slot, or
until its thread is redirected. A free of one of their registers drops that
entry. Fill entries are looked up by every FP request like the other cache
entries, and they work while the FP cache is disabled.

The issue side must follow this rule for three-source FP micro-ops. Once the
replay of a three-source micro-op in FP slot ``s`` is shown (``op_fp_replay``
in R1), the issue side presents that micro-op again in slot ``s`` before it
presents any other three-source micro-op there, that cycle included. One- and
two-source micro-ops may use the slot meanwhile.

In cycles, a micro-op whose split attempt in R0 cycle a leaves fills holds
the slot's fill entries from a+2. They are released at the end of the R1 cycle of its
served retry in the slot, at the end of a cycle in which its thread is
redirected, or by a take-over. A first attempt (``op_fp_retry`` low) of a
three-source micro-op presented in slot ``s`` in R0 cycle b breaks the rule
when the slot's entries are still held in b+1. This includes b = a+1, the
cycle in which the replay is shown. A first attempt in the cycle after the
owner's retry does not break it when that retry is served, because the
entries are released at the end of the retry's R1.

A micro-op that breaks the rule sets ``FILL_SLOT`` in the error status at
the end of cycle b+2 and takes the slot over. The held entries are dropped at the end of b+1, and if
the new micro-op is split itself its own fills are kept in their place, owned
by it. It never receives a wrong value, and no slot stays blocked for longer
than one such violation. The micro-op that lost its fills retries as usual.
A retry that finds its slot holding the fills of another micro-op (for example
an owner retried in another slot) is replayed without a fill and sets no
error.

A micro-op that the issue side presents again in the same slot two cycles
after each replay, with no bus hint, no bank closed to reads and no free of
its registers, and that follows the rule above, is granted within a bounded
number of attempts, the first included: 8 for the large integer port, 4 for
the small integer port, 7 for the large FP port and 3 for the small FP port.
The FP figures also need no redirect of the micro-op's thread from the cycle
before its first attempt on, because the fills of micro-ops presented in the
cycle of a redirect or the cycle after are not kept, and no take-over of its
slot between its attempts. Retries at other times have no fixed bound, but
retried slots keep their priority over first attempts.

The value chosen in R0 is the value delivered, even if the cache entry or
queue entry that held it is replaced or drained at the end of R0.

Writeback bus
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``wb_F_valid``
     - in
     - ports
     - A result is presented on the port
   * - ``wb_F_tag``
     - in
     - ports x ``TAG_W``
     - Destination tag of the result
   * - ``wb_F_data``
     - in
     - ports x ``DATA_W``
     - Result value
   * - ``wb_F_ready``
     - out
     - 1
     - Registered ready for every port of the file

``F`` is ``int`` or ``fp``, and ports is ``INT_WB_PORTS`` or ``FP_WB_PORTS``
(``WB_PORTS`` below).

A result is accepted in a cycle in which its ``wb_F_valid`` bit and
``wb_F_ready`` are high. A result that is not accepted stays with the
producer and must be presented again, on any port.

Each allocated register is written exactly once per allocation. A result must
not be presented earlier than three cycles after its group appears on the
rename output, and not after the cycle in which the register's last reference
is released. The execution side drops the results of squashed micro-ops
before the reorder buffer releases their registers. For a register whose last
reference is released in cycle X, a result accepted in X sets no error. A
result accepted from X+1 on, until the register is allocated again, sets the
write-to-free error bit of the file and has no effect on any operand delivered
for a later allocation of the register. A second result for one allocation is
not detected, and the operands read from that register are then undefined
until it is freed.

``wb_F_ready`` is decided at the end of each cycle t for t+1. It is high when
Q + A + B is at most 8, the size of the file's delayed-write queue, where Q
is the number of results in that queue after t, A the overflow of the results
accepted in t, and B the largest overflow that a full set of results can have
in t+1. A result
overflows when its bank is not on (state code other than 0, Bank power) or
when results on two lower-numbered ports of the same cycle name its bank.
Results for ``ZERO_TAG`` are left out. B is ``WB_PORTS - 2``, or the number of
registers that await a result in banks that are not on if that is larger, and
at most ``WB_PORTS``.

While the execution side keeps the rules above, every accepted result is kept
and none is ever dropped, whatever banks the results of a cycle address. The
ready rule does not budget a result for a free register or a second result
for one allocation. When such a result names a bank that is not on, it can
take the queue place of another accepted result, whose value is then lost.

A result accepted in cycle W is in the writeback stage in W+1, where it is
given a bank write port or placed in the delayed-write queue. The register
file registers its write ports, so a result with a port is in the array
write register in W+2 and in the bank from W+3. A queued result drains into
its bank when the bank is on and has a port left over after the new results
of that cycle, and it is in the bank from the second cycle after it drains.
Operand requests without a hint find the result as follows, with every
request served from the writeback stage, the queue or a bank read in R1:

.. list-table::
   :header-rows: 1

   * - Request in R0
     - Source of the value
   * - W+1
     - Writeback stage
   * - W+2 or later, result written from the writeback stage
     - Bank, read in R1 (W+3 or later)
   * - Up to the cycle D in which a queued result drains
     - Delayed-write queue
   * - D+1 or later
     - Bank, read in R1 (D+2 or later)

The writeback stage and the register cache are taken ahead of the queue and
the bank, as given under Operand requests.

A free never cancels a write. When a register is freed while its result is
in the writeback stage or in the queue, a write of that result in the cycle
of the free still takes place, the result is not queued, and a queued entry
of it is dropped at the end of that cycle. The register reaches its next
producer no earlier than two cycles after the free, so the stale write lands
in a free register and is overwritten by the next result. This holds with
the free in the cycle the count reaches zero and with the free a cycle later.
A queued result and a new result never name the same register, so their
order in a bank is free.

Release bus
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rl_valid``
     - in
     - ``RL_SLOTS``
     - The slot releases a micro-op's register
   * - ``rl_commit``
     - in
     - ``RL_SLOTS``
     - 1 commit, 0 squash
   * - ``rl_tid``
     - in
     - ``RL_SLOTS*THREAD_W``
     - Thread of the micro-op
   * - ``rl_fp``
     - in
     - ``RL_SLOTS``
     - Class of the destination
   * - ``rl_lreg``
     - in
     - ``RL_SLOTS*LREG_W``
     - Logical destination register (commit)
   * - ``rl_tag``
     - in
     - ``RL_SLOTS*TAG_W``
     - Destination tag of the micro-op
   * - ``rl_prev_tag``
     - in
     - ``RL_SLOTS*TAG_W``
     - Previous mapping of the destination (commit)

Only micro-ops with a destination are released. A commit slot writes
``rl_tag`` into the thread's commit map at ``{rl_fp, rl_lreg}`` and drops one
reference on ``rl_prev_tag``. A squash slot drops one reference on ``rl_tag``.
Releases of ``ZERO_TAG`` are ignored. Slots are in program order, slot 0 the
oldest. Commits of one thread are presented in program order across cycles,
and a squashed micro-op is released once, after the redirect that squashed it.

The reference count of a register moves by the net of every allocation,
elimination and release of one cycle, one cycle later. A register whose last
reference is released in cycle X reaches a count of zero at the end of X+1.
The free is registered, so the register cache, the write queue and the
arbiter drop the tag in X+2. The register can be offered to the first rename
stage from X+2 and appears as a new destination on the rename output no
earlier than X+4. A release that would take a count below zero leaves it
at zero and sets the underflow error bit of the file.

Redirect and branch resolution
------------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``redir_valid``
     - in
     - ``NUM_THREADS``
     - Redirect of the thread
   * - ``redir_kind``
     - in
     - ``NUM_THREADS*2``
     - 0 mispredict, 1 exception, 2 flush (3 is reserved and ignored)
   * - ``redir_ckpt``
     - in
     - ``NUM_THREADS*CKPT_W``
     - Checkpoint of the mispredicted branch
   * - ``br_valid``
     - in
     - ``BR_RESOLVE``
     - A correctly predicted branch is resolved
   * - ``br_ckpt``
     - in
     - ``BR_RESOLVE*CKPT_W``
     - Its checkpoint, which is freed
   * - ``lm_stall``
     - in
     - ``NUM_THREADS``
     - The thread is stalled on a long miss (level)

A checkpoint is live for its thread from the first cycle in which the group
that took it is in the second rename stage, up to and including the cycle in
which a resolution, mispredict, exception or flush frees it.

A mispredict of thread t in cycle C that names a live checkpoint of t kills
t's groups inside the block and a group of t presented at the input in C. The
block restores t's speculative map from the checkpoint, and every group of t
presented from C+1 on is renamed against the restored map. The checkpoint and
every younger checkpoint of t are freed. From C+1 on they are no longer live
for a resolution or mispredict, and groups of either thread can take them from
C+2. Thread t can present a group from C+1 on, subject to its ready. A group
already shown on the rename output, in C or earlier, is not killed, and the
reorder buffer squashes it.

An exception or a flush of thread t kills t's groups as above, frees all of
t's checkpoints, and copies t's commit map into its speculative map over the
following cycles, ``WALK_RATE`` entries per cycle (8 cycles large, 16 small).
Commits of C are applied to the commit map before the copy. ``rn_in_ready[t]``
is low from C+1 until the copy is complete. The other thread renames at full
width meanwhile. A second exception or flush during the copy restarts it.
The reorder buffer sends no commit of t while the copy runs, except in the
cycle of such a second exception or flush. Thread t holds no live checkpoint
during the copy, so a mispredict of t then sets the checkpoint error bit and
has no other effect.

The reorder buffer sends squash releases for every micro-op of t that left the
rename output and did not commit.

A resolution in cycle C names a live checkpoint and frees it with the same
timing as a mispredict, so it is not live from C+1 and groups take it from
C+2. The free count behind ``CKPT_FREE`` counts it from C+2. An exception or
flush frees the thread's checkpoints in the same way. A resolution or mispredict
naming a checkpoint that is not live (for the mispredict, not live for that
thread) sets the checkpoint error bit and has no other effect. The error is
registered in the checkpoint unit first, so for a bad request in cycle C the
``CKPT`` bit of the error status is set at the end of C+1 and, with its
enable set, ``irq`` is high from C+3.

``lm_stall`` marks a thread stalled on a long-latency miss. It steers bank
retention and selects the pair of capacity floors in force (Headroom and group
capacity).

Bank power
----------

Each bank of each file has a power switch outside the block. The block drives
its enable, an isolation enable and a retention enable, and takes back an
asynchronous acknowledge. The power manager (``alp_pwrmgr``) gates empty
banks, holds the banks of a stalled thread in retention, wakes banks ahead of
demand and on a group's shortfall, and drives the clock enable of every bank array.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``pw_F_switch_en``
     - out
     - ``NUM_BANKS``
     - Power switch on
   * - ``pw_F_switch_ack``
     - in
     - ``NUM_BANKS``
     - Power switch acknowledge, asynchronous
   * - ``pw_F_iso``
     - out
     - ``NUM_BANKS``
     - Isolate the bank's outputs
   * - ``pw_F_ret``
     - out
     - ``NUM_BANKS``
     - Retention mode

The three outputs come straight from flops. The acknowledge goes through a
two-flop synchronizer, so the block sees it two cycles late. The simulation
model of the arrays scrambles a bank's contents while its acknowledge is low,
and the isolation clamps its read data to zero.

Switch handshake
~~~~~~~~~~~~~~~~

The handshake has four phases:

1. The block raises ``switch_en`` only after it has seen the acknowledge low.
2. The switch raises the acknowledge once the supply is up, and holds it high
   while ``switch_en`` is high.
3. The block lowers ``switch_en`` only with the bank isolated.
4. The switch lowers the acknowledge once the supply is off, and holds it low
   while ``switch_en`` is low.

A bank counts as on only after the acknowledge has risen since its
``switch_en`` rose, and as gated only after the acknowledge has fallen since
``switch_en`` fell. "Seen" means through the synchronizer: the acknowledge
value of cycle t decides in cycle t+2, and the flop it steers changes in
t+3. An acknowledge that changes at a clock edge is taken in that cycle or
the next, which delays the bank by a cycle and never changes the order of the
phases.

Bank states
~~~~~~~~~~~

A bank is in one of six states, which software reads in BANK_STATE_INT and
BANK_STATE_FP. The ports show them as follows.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - ``switch_en``
     - ``iso``
     - ``ret``
     - Reads, writes and allocation
   * - On
     - 0
     - 1
     - 0
     - 0
     - Read, written and offered for allocation
   * - Gating
     - 1
     - 1, then 0
     - 0, then 1
     - 0
     - Closing as below, then neither read, written nor offered
   * - Gated
     - 2
     - 0
     - 1
     - 0
     - Neither read, written nor offered
   * - Waking
     - 3
     - 1, or 0 until a taken-back bank's acknowledge falls
     - 1
     - 0
     - Offered, but neither read nor written
   * - Retained
     - 4
     - 1
     - 0, then 1
     - 0, then 1
     - Closing as below, then neither read, written nor offered
   * - Exiting retention
     - 5
     - 1
     - 1
     - 0
     - Offered, but neither read nor written

A bank array is written only while on or in the first three cycles of an
entry (see below). Its clock runs exactly in the cycles in which the register
file writes it from its write register, a cycle after a write port was used,
and never while the bank is isolated, gated, retained or waking.

Reset
~~~~~

Reset drops every enable. While ``rst_n`` is low, and in the first cycle after
it, every bank has ``switch_en`` low, ``iso`` high and ``ret`` low, and reads
as gated (code 2). Every bank then powers up through the normal wake, which
starts only once its synchronized acknowledge has read low in 16 cycles in a
row. A reset can drop an enable while the switch is still carrying out an
earlier change, so the acknowledge may rise once more after the reset before
it falls. The 16 cycles cover every switch that follows its enable within 15
cycles. Counting the first cycle after reset as cycle 0, and with the
acknowledge low from cycle 0 on, ``switch_en`` rises in cycle 18 and the bank
is on from cycle 22 when the acknowledge rises within one cycle. An
acknowledge still high after the reset delays the wake of that bank until it
has been low for those 16 cycles, and a late acknowledge lengthens the wake as
below.

No bank is offered for allocation before its ``switch_en`` rises, so rename
is held while the banks power up. With every acknowledge low from cycle 0 on
(a switch that follows its enable within one cycle, and a reset of at least
one cycle), the banks are waking and offered from cycle 18. The first group
taken after reset waits in the first rename stage until cycle 18 and is on the
renamed-group bus in cycle 20. An acknowledge that reads low only from cycle
k on delays all of this by k cycles. A group that waits in cycles 0
to 18 after a reset waits for the power-up, and these cycles are not a wake
stall. Operand requests that need a bank port are
replayed until the bank is on, and results wait in the delayed-write queue.
Nothing is lost, because every register is free after reset and no result can
name a bank that is not yet offered.

Entry sequences
~~~~~~~~~~~~~~~

Gating and retention are decided in a cycle X in which the bank is on, and
both begin with the same three closing cycles.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Gating
     - Retention
   * - X+1
     - No longer offered for allocation. Read and written
     - Same
   * - X+2
     - Reads presented in this cycle are replayed. Written
     - Same
   * - X+3
     - Neither read nor given new writes. The arrays take the writes of X+2
     - Same
   * - X+4
     - ``iso`` rises
     - Same
   * - X+5
     - ``switch_en`` falls
     - ``ret`` rises
   * - X+5+S+3
     - Gated, where the acknowledge falls S cycles after ``switch_en``
     - (retained since X+1)

A read granted in X+1 is therefore read in X+2 from a bank that is powered and
not isolated, and a result accepted up to X+1 is written into the bank, the
last of them by the array write register in X+3. The state code is 1
(gating) or 4 (retained) from X+1 on. From X+1 the writeback ready rule counts
the bank as not on, so results accepted from X+2 on, which reach the
writeback stage when the bank takes no new writes, fit in the queue.

Gating started in X is abandoned when, in X+1, X+2 or X+3, the bank holds a live
register or a held candidate, gating is disabled, a wake takes the bank back
(see Wakes), or a read or queued result names the bank. The bank is then on
again from the next cycle, with ``iso`` never raised. A retention entry started
in X is abandoned when the bank holds a held candidate in X+1, X+2 or X+3,
because the offer of X is known to the power manager only a cycle later, or
when a shortfall wake brings it back in X+1 to X+4 (see Wakes). The bank is
then on from the next cycle and ``ret`` never rises. Otherwise the entry is
completed, and any other cause for its exit that arrives meanwhile is served
once it is retained.

Exit sequences
~~~~~~~~~~~~~~

A wake or exit is decided in a cycle Y.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Wake of a gated bank
     - Exit from retention
   * - Y+1
     - ``switch_en`` rises. Waking, offered for allocation
     - ``ret`` falls. Exiting, offered for allocation
   * - Y+2
     - Waking
     - ``iso`` falls. On
   * - Y+5
     - ``iso`` falls. On
     -

The wake takes four cycles (Y+1 to Y+4) when the acknowledge rises no later
than one cycle after ``switch_en`` rises. This is the longest switch delay for
the four-cycle wake. An acknowledge that rises D cycles after ``switch_en``
(D = 0 when it is high in Y+1) makes the wake last ``max(4, D+3)`` cycles,
because ``iso`` falls only once the synchronized acknowledge is high. A later
acknowledge lengthens only that bank's wake. A bank is read and written from
its first on cycle. Registers may be allocated in a waking or exiting bank,
and results for them wait in the delayed-write queue until the bank is on.
With the issue side's three cycles between a group and its first result, an
acknowledge within two cycles keeps the queue free of such results.

A gated bank whose acknowledge still reads high when its wake is decided
(only possible with a switch that breaks the handshake) keeps ``switch_en``
low and is not offered until the acknowledge has read low for 16 cycles in a
row, as after a reset, and its wake then runs from the cycle after as above.

Taking back a gating bank
~~~~~~~~~~~~~~~~~~~~~~~~~

A wake decided in cycle Y can take back a bank at any point of its gating
handshake. The bank is offered from Y+1 in every case, and the four-phase
order holds.

.. list-table::
   :header-rows: 1

   * - Gating step in Y
     - From Y+1
   * - Closing (X+1 to X+3)
     - On, as for an abandoned gating. ``iso`` never rises
   * - ``iso`` high, ``switch_en`` still high (X+4)
     - Waking with ``switch_en`` kept high. ``iso`` falls in Y+5, because the
       acknowledge is already high
   * - ``switch_en`` low, acknowledge seen low in Y
     - Waking. ``switch_en`` rises in Y+1 and the wake runs as for a gated
       bank
   * - ``switch_en`` low, acknowledge still seen high in Y
     - Waking (code 3) with ``switch_en`` low. ``switch_en`` rises in the cycle
       after the synchronized acknowledge first reads low, and the wake then
       runs as for a gated bank

In the last case registers may be allocated in the bank, and become live,
before its switch is on again. Their results wait in the delayed-write queue,
because the bank is not written until it is on, and the writeback ready rule
counts it as not on. The bank holds no value while its switch is off.

Headroom and group capacity
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two figures of each file steer gating and wakes. Both count the banks that are
offered for allocation, which are those that are on, waking or exiting
retention, and both are taken from the cycle before, as are the value of
GATE_HEADROOM and the floors that they are compared with:

- The free registers, the registers of those banks less their live registers.
  The registers allocated by the group on rename's output register count as
  live from that cycle. The floor is GATE_HEADROOM.
- The spare capacity, the sum over those banks of
  ``min(max(f - c - 2, 0), 2)``, where f is the bank's free registers less its
  held candidates and c the candidates of the current offer in the bank. This
  is what would be left of the group capacity after the current offer and one
  more full offer of two registers from every bank. It is compared with the
  gating floor and the wake floor in force.

Each file has two floor pairs in the register map (FLOOR_INT, FLOOR_FP and
FLOOR_INT_LM, FLOOR_FP_LM), each with a gating floor and a wake floor. The
long-miss pair is in force while ``lm_stall`` of any thread was high two cycles
before, and the normal pair otherwise. A pair switch or a floor write counts
from the decisions of the cycle after the power manager takes it, which is the
second cycle after the stall input changes or the write's access phase. A
bank in an entry, a wake or an exit carries on, and no bank changes state for
the switch or the write alone. The decisions that follow apply the new
floors, and may gate or wake banks by the rules below.

The group capacity, the sum over the same banks of ``min(f, 2)`` less the
candidates that the group in the first rename stage takes, is the largest
group that the allocator can cover in the next cycle. A bank gated in cycle X
leaves the offer in X+1, and a bank that starts waking in cycle Y is offered
from Y+1, in both cases to a group after the one offered to in X or Y. The
policy therefore steers the spare capacity, not the group capacity.

A held candidate is a register offered to a group that has entered the
second rename stage, from that cycle until the group's allocation events have
reached the allocator, or until the group is killed in the second rename
stage. The events reach the allocator in the cycle the group is shown on
rename's output, so a candidate that the group did not use (an eliminated
move or zero idiom) counts as free again from the cycle after.

An empty bank adds its whole size (36 integer or 32 FP registers large, 40 or
32 small) to the free registers and two to the spare capacity.

Gating
~~~~~~

A bank is gated in cycle X when all of these hold:

- Gating is enabled (CTRL.GATE_EN).
- The bank is on, holds no live register of any thread in X, and has held
  none in each of the GATE_DELAY cycles before X. Only cycles in the on state
  count, so the delay starts again after every wake.
- The bank was not among the banks of the candidates offered to the first
  rename stage in X-1 (the allocator registers the offer's banks), and holds
  no held candidate in X. A bank first offered in X can therefore be decided
  in X. It returns to on from X+2 if the group takes one of its candidates
  (Entry sequences), and otherwise its gating runs on.
- No result for the bank is accepted on the writeback bus in X, sits in the
  writeback stage or waits in the queue (as seen below).
- Without the bank, the free registers stay at or above GATE_HEADROOM and the
  spare capacity at or above the gating floor in force. That is, the free
  registers of X-1 less one bank size are at least GATE_HEADROOM, and the
  spare capacity of X-1 less the bank's own share of it is at least the
  gating floor.
- No group of the file waits for registers (registered, so as seen in X-1), no
  bank of the file had a gating, retention, wake or exit decision in X-1, and
  no bank of the file meets the retention rules in X other than the capacity
  test (see Retention), so gating and retention never share a cycle.
- It is the lowest-numbered bank of its file that meets the rest. At most one
  bank per file starts gating in a cycle.

A register is live from the end of the second rename stage that allocates it
until its count has dropped to zero. A gated bank therefore never holds a live
register. With the reset values (GATE_DELAY 64, GATE_HEADROOM 16, the normal
floor pair), no rename traffic and switches that acknowledge within one
cycle, gating is decided for one bank every two cycles, until the gating floor
stops it with 5 banks per file on (3 in the small build). The first decision
is in cycle 86, 64 cycles after the banks are on.

The power manager sees the queue through its bank requests and the banks of
the results in the writeback stage, both of the cycle before. The queue takes
results only from the writeback stage, so these cover every result queued in
the cycle. For a bank that takes no writes, as every gated or retained bank,
they are exactly its queued results, so the wakes and exits on a queued result
keep their cycle. A bank whose last queued result drained or was dropped in
the cycle before still counts as holding one in this cycle.

Wakes
~~~~~

Wakes bring banks back in a fixed order: banks in their gating handshake
first, then gated banks, then retained banks, each group in bank order. Banks
closing for retention rank as retained banks (see below). The retained banks
with at least two free registers in Y-1 come before the other retained banks,
and those others share one rank, the next after the rest, so they come back
together. A retained bank with no free register in Y-1 has nothing to give and
takes no rank, so a shortfall never brings it back. A bank's rank is its place
in this order, and equals the number of banks ranked ahead of it. A wake of a bank in its gating
handshake takes it back as above, a retained bank brought back starts its
exit, and a bank closing for retention brought back abandons its entry.

A gated bank starts waking in cycle Y when any of these holds:

- Gating is disabled. Every gated bank wakes.
- An operand that needs a bank read named the bank and was replayed (flagged
  in R1, and kept until the bank is on), or a result for the bank waits in the
  queue. These only follow a protocol error, because a gated bank holds no
  live register.

A gating or gated bank is brought back in Y when any of these holds:

- Ahead of demand: the free registers of Y-1 are below GATE_HEADROOM or the
  spare capacity of Y-1 is below the wake floor in force. The banks of rank
  below k are brought back, where k is the smallest number for which the free
  registers plus k bank sizes reach GATE_HEADROOM and the spare capacity plus
  2k reaches the wake floor, or every gating and gated bank if no k does. This
  rule waits while a bank of the file had a decision in Y-1, unless a
  shortfall is served in Y.
- Shortfall: the allocator's shortfall of Y-1, the need of the group in the
  first rename stage less the candidates offered to it, is s > 0, and no
  shortfall was served in Y-1. The banks of rank below ``ceil(s/2)`` are
  brought back, retained banks included, so that each covers two registers. A
  decision in Y-1 does not delay this wake.

A shortfall is served in Y when it brought back at least one bank. The
shortfall of Y was measured before those banks were offered, so it is not
served again in Y+1.

A bank brought back is offered from Y+1, so a group that waits for registers
is renamed no later than Y+1 and sees at most two stall cycles from the wake,
as long as the banks that can be brought back cover its shortfall. Every bank
of rank below ``ceil(s/2)`` covers two registers, except the retained banks
with one free register, and those all come back in one cycle. When a
shortfall reaches them, every gating and gated bank and every retained bank
with a free register is brought back in Y, so a group still short in Y+1
waits for released registers, not for a wake.

A bank whose gating was decided in the cycle that measured the shortfall, while
it was offered to the group, is the one exception. The shortfall counted on
its candidates, so taking it back restores only those, and the group's next
shortfall is measured after it is offered again and served two cycles later.
Such a group waits at most four cycles.

A bank closing for retention (decided in X, in X+1 to X+4, before ``ret``
rises) ranks as a retained bank for a shortfall wake. It keeps its place in
bank order among the retained banks, and counts among those with two free
registers or more by its free registers in Y-1, so one with a single free
register shares the rank of the other retained banks, and a full one takes no
rank. A shortfall wake that brings
it back in Y abandons the entry:

- The bank is on and offered from Y+1, as every bank brought back by a
  shortfall.
- ``ret`` never rises. ``iso`` never rises either when Y is X+1 to X+3, and
  falls in X+5 when Y is X+4. ``switch_en`` stays high throughout, so the
  bank keeps its contents.
- Reads are granted again from Y+1 if the acknowledge reads high. Reads
  replayed during the entry are retried as for any closed bank, and results
  that reached the queue meanwhile are written once the bank is on.

Wakes ahead of demand still take only gating and gated banks. The entry is
decided only while no group waits for registers and the bank holds no
candidate offered in X-1 or held in X. A group that takes one of the bank's
candidates in X abandons the entry, so the first group that can miss the bank
is the one in the first rename stage in X+1. For a group first short in
cycle T:

.. list-table::
   :header-rows: 1

   * - Banks that can cover the shortfall
     - Offered from
     - Stall cycles
   * - Gating, gated, retained or closing for retention
     - T+2
     - 2

Retention
~~~~~~~~~

A thread owns a bank while it has live registers in it and no other thread
has any. A bank owned by thread t enters retention in cycle X when all of these
hold:

- Retention is enabled (CTRL.RET_EN).
- ``lm_stall[t]`` was high in X-1. The input is registered.
- The bank is on and had no array read or write in X nor in each of the
  RET_IDLE cycles before X, counting only cycles in the on state, where
  RET_IDLE is the value the register held in X-1. An array
  read is a read port used in R1. An array write is the write of the bank
  from the register file's write register, in the cycle after a result was
  given a write port in the writeback stage or drained from the queue.
- The bank was not among the banks of the candidates offered to the first
  rename stage in X-1, and holds no held candidate in X, as for gating. A bank
  first offered in X can enter in X, and the entry is abandoned if the group
  takes one of its candidates (Entry sequences).
- No result for the bank is accepted on the writeback bus in X, sits in the
  writeback stage, in the array write register or waits in the queue. Entry
  waits while they do.
- No group of the file waits for registers (as seen in X-1), and no bank of
  the file had a gating, retention, wake or exit decision in X-1.
- Capacity: the spare capacity of X-1 less the bank's share of it stays at or
  above the gating floor in force. Banks that meet every other rule are taken
  in bank order, and each one's share is taken off before the next bank is
  tested, so the banks that enter together keep the floor together.

Registers of the bank may still await their results. Several banks may enter
retention in one cycle. Retention is not held back by the headroom.

A retained bank starts its exit in cycle Y when any of these holds:

- Retention is disabled. Every retained bank exits.
- The bank is no longer owned by a thread whose ``lm_stall`` was high in Y-1
  (the stall ended, or the bank's last live register was released).
- An operand that needs a bank read named the bank and was replayed (flagged
  in R1, and kept until the bank is on), or a result for the bank waits in the
  queue. The read is replayed, and the result is written once the bank is
  on.
- A shortfall brings it back (see Wakes).

A bank that exits for a replayed read can close for retention again before the
read is retried. A retry presented ``max(RET_IDLE, 1) + 5`` or more cycles
after the attempt that was replayed can therefore be replayed again, and this
can repeat until the stall ends.

Events on one bank
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - Gate decision in X for a bank first offered in X
     - The decision stands and the bank leaves the offer from X+1. If the
       group of X takes one of its candidates, the gating is abandoned and the
       bank is on and offered again from X+2. A bank that becomes live while
       closing abandons the gating
   * - Read presented in X+1 of an entry decided in X
     - Granted and read in X+2, before ``iso`` rises in X+4
   * - Result accepted in X+1 for a bank whose entry was decided in X
     - Written from the writeback stage in X+2, into the array in X+3
   * - Read presented in X+2 of an entry
     - Replayed. For a retention entry, the bank exits once retained
   * - Result accepted for an idle bank whose retention is due
     - Entry waits until the result is written. The ready rule counts the bank
       as not on from X+1, so the queue never takes more than it allowed
   * - Result accepted for a retained bank
     - Queued, and the bank starts its exit
   * - Waiting group in a cycle after another decision
     - The wake is decided at once
   * - Waiting group and no gating or gated bank
     - Retained banks exit and banks closing for retention return to on,
       those with two free registers first, one for every two registers of
       the shortfall. When ``ceil(s/2)`` exceeds the gating, gated and such
       retained banks, every retained or closing bank with one free register
       comes back in the same cycle, and a full one stays
   * - Shortfall wake and a bank in its gating handshake
     - The bank is taken back first and offered from the next cycle. A closing
       bank is on again, an isolated one wakes with ``switch_en`` kept high,
       and one whose ``switch_en`` is low raises it only after its
       acknowledge reads low
   * - Floor write or pair switch while a bank is gating, waking or exiting
     - The gating, wake or exit carries on. A gating bank is abandoned or
       taken back only by the rules above. Decisions use the new floors from
       the cycle given under Headroom and group capacity
   * - Retention due for a bank whose share would take the spare capacity
       under the gating floor
     - No entry. The bank stays on and is tested again in every cycle, and
       gating waits while it is due
   * - GATE_EN cleared while a bank closes for gating
     - Gating is abandoned
   * - Reset while an acknowledge is high, still falling or still rising
     - Every enable drops, and the bank's wake waits for the acknowledge to
       read low for 16 cycles in a row
   * - Acknowledge changing at a clock edge
     - Taken in that cycle or the next. The bank is on or gated a cycle later
       at most

Rules at the ports
~~~~~~~~~~~~~~~~~~

Every bank keeps these rules in every cycle, reset included, with one
exception. The assertion of reset drops ``switch_en`` and raises ``iso``
together.

- ``switch_en`` rises only when the acknowledge was low three cycles before,
  and ``iso`` falls only when the acknowledge was high, with ``switch_en``
  high, three cycles before.
- ``iso`` rises at least one cycle before ``switch_en`` falls and stays high
  while ``switch_en`` is low.
- ``ret`` is high only while ``iso`` and ``switch_en`` are high. It rises at
  least one cycle after ``iso`` and falls at least one cycle before ``iso``.
- ``switch_en`` is low only while the bank holds no live register, or while
  it is waking (code 3) after it was taken back. It then takes no write.
- No operand is read from a bank in a cycle in which its ``iso`` is high, and
  no result is written into it then.
- A wake or exit, once decided, completes. A wake ahead of demand or for a
  shortfall takes a bank in its gating handshake back at once, and a shortfall
  also takes back a bank closing for retention. Any other cause that arrives
  while a bank enters gating or retention either abandons the entry in its
  closing cycles (Entry sequences) or is served once the bank is gated or
  retained.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Counter
     - Adds per cycle
   * - Gated integer (FP) bank-cycles
     - The integer (FP) banks with ``switch_en`` low
   * - Retained integer (FP) bank-cycles
     - The integer (FP) banks with ``ret`` high. An abandoned retention entry
       adds nothing
   * - Bank wakes
     - The banks of both files whose wake or exit begins in the cycle, which
       is the cycle ``switch_en`` rises or ``ret`` falls for it, or the first
       waking cycle of a gating bank taken back with ``switch_en`` still
       high. A retention entry abandoned by a shortfall wake is not a wake

Banks count as gated while ``switch_en`` is low after reset, until their
power-up wake starts.

APB4 port
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``PSEL``
     - in
     - 1
     - Select
   * - ``PENABLE``
     - in
     - 1
     - Access phase
   * - ``PWRITE``
     - in
     - 1
     - Write
   * - ``PADDR``
     - in
     - 12
     - Byte address, bits 1:0 ignored
   * - ``PWDATA``
     - in
     - 32
     - Write data
   * - ``PSTRB``
     - in
     - 4
     - Write byte strobes
   * - ``PPROT``
     - in
     - 3
     - Protection, ignored
   * - ``PRDATA``
     - out
     - 32
     - Read data, valid with ``PREADY`` in the access phase
   * - ``PREADY``
     - out
     - 1
     - Ready, high in every access phase after reset (zero wait states)
   * - ``PSLVERR``
     - out
     - 1
     - Error: unmapped address, write to a read-only register, or a write
       of a capacity floor pair whose gating floor would be less than two
       above its wake floor
   * - ``irq``
     - out
     - 1
     - Level interrupt, an enabled error status bit is set

An access with ``PSLVERR`` has no effect. The register map is in the
Register map.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - Several releases, eliminations and an allocation name one tag
     - The count moves by the net amount one cycle later. The register is
       freed only if the count ends at zero
   * - A count reaches zero and a result for that tag is in the writeback
       stage
     - The register is freed, and no cache or queue entry for it remains
   * - A register is freed and an operand request names it
     - Protocol error of the issue side. A register cache lookup never hits a
       freed tag
   * - A count reaches zero and a cache lookup names the register in that
       cycle or the next
     - The free reaches the cache from a flop a cycle after the count reaches
       zero. A lookup in the cycle of the free and later misses. A lookup in
       the cycle the count reaches zero can still hit the last value, which
       no request that follows the protocol asks for
   * - A register is freed, allocated again and read through the cache
     - The new value or a replay, never the old value
   * - Mispredict of thread t and a move elimination of t in the second rename
       stage
     - The group is killed with every count increment it would have made
   * - Eliminated moves onto one tag in back-to-back groups of one thread
     - Each group checks the count after the eliminations of every earlier
       group, so the count never passes 7
   * - Redirect of thread t in cycle C while t's group in the second rename
       stage holds candidates
     - The group is killed and sends no allocation events. Its candidates
       count as free in the capacity figures of C, which the power manager
       uses from C+1, and can be offered again from C+1, so they can be on
       the rename output from C+3. They still count as held in the gating
       and retention tests of C, which take the held banks from a flop, and
       no longer from C+1
   * - Redirect of thread t while a group of t waits for checkpoints
     - The waiting group is killed with t's groups in the rename stages, and
       the other thread is not held back
   * - Mispredict of thread t in cycle C and rename activity of the other
       thread
     - The other thread proceeds. Checkpoints freed by the mispredict are
       taken by groups from C+2
   * - Two groups back to back want the last free checkpoints or the last
       credit
     - The first takes them on entering the second rename stage, and the
       second waits
   * - Groups of both threads want the last checkpoints, and one group's
       branches would leave the other thread's waiting group short
     - They take them in turn, as given under Rename bus
   * - A credit is returned while a group waits for the last credit
     - The group takes only a credit held at the start of the cycle, so it
       can enter the second rename stage from the next cycle
   * - Flush or exception of thread t and commits of t
     - Commits are applied first, then the walk copies the commit map
   * - Two redirects of different threads
     - Each acts on its own thread
   * - A resolution names a checkpoint that a mispredict, exception or flush
       of the same cycle frees (the mispredict's own checkpoint or a younger
       one)
     - The checkpoint is freed, with no error
   * - Two resolutions name the same checkpoint
     - It is freed once, with no error
   * - Several commits of one cycle write one commit map entry
     - The highest slot (youngest) wins
   * - Results of one cycle for one bank beyond its two write ports
     - The rest wait in the delayed-write queue. None is dropped
   * - A queued result and a new result for one bank
     - They never name the same register, so their order is free
   * - A register is freed while its result is in the writeback stage or the
       queue
     - A write of the result in that cycle still takes place. The result is
       not queued, and its queue entry is dropped at the end of the cycle
   * - The last reference of a register is released in X and a result for it
       is accepted in X or later
     - No error in X, the write-to-free bit from X+1 (Writeback bus)
   * - Two results for one allocation of a register
     - Not detected. Its operands are undefined until it is freed, and
       another result can be lost (Writeback bus)
   * - Read requests for one tag in one cycle
     - They share one bank port
   * - More reads for one bank than its two ports
     - The first two tags in priority order are read, retried slots first.
       The order among retried slots, and among first attempts, is free. The
       rest are replayed
   * - Bus hint and a result held back by writeback ready
     - No match, so the slot is replayed
   * - Cache insertion and a hit on the victim entry
     - The hit is delivered, then the entry is replaced
   * - Retry of a three-source FP split in a slot that keeps the fills of
       another micro-op
     - Replayed without a fill, never a wrong value
   * - First attempt of a three-source FP micro-op in a slot whose fill
       entries are held
     - ``FILL_SLOT`` is set, the held fills are dropped and the new
       micro-op's own fills are kept
   * - Take-over of a slot and a redirect of the owner's thread in the same
       cycle
     - The error is set and the new micro-op's fills are kept, unless its own
       thread was redirected in that cycle or the two before
   * - Redirect of thread t and kept FP fills of t's micro-op
     - The fills are released. A surviving micro-op fills again on its retry
   * - Free of a register and a kept FP fill of it, or a fill of it in
       flight
     - The fill is dropped, so the cache never holds a freed register's value
   * - FP cache disabled with kept fills
     - The use-based entries are invalidated, and the fills stay
   * - Queue drain and a read of the draining entry
     - The value read in R0 is delivered
   * - A gate decision in X for a bank whose candidates are offered to the
       group of X
     - The decision stands when the bank was not offered in X-1 and holds no
       held candidate. If the group takes one of the candidates, the gating is
       abandoned and the bank is offered again from X+2 (Gating)
   * - A bank meets the retention rules and a result for it is accepted, in
       the writeback stage or queued
     - Retention entry waits until the result is in the bank
   * - An operand that needs a bank read names a bank in its second or third
       closing cycle, or one that is retained, gated, waking or exiting
     - The slot is replayed. A retained or gated bank starts its exit or wake
   * - Result for a bank that is closing
     - Written into the bank if accepted up to the first closing cycle,
       otherwise queued
   * - Result for a bank that is retained, gated, waking or exiting
     - The result waits in the queue. A retained or gated bank starts its exit
       or wake
   * - A group short of registers while a bank of its file is in its gating
       handshake
     - The shortfall takes the bank back first, in the next cycle, and it is
       offered from the cycle after (Taking back a gating bank). A closing
       bank is on again, and a bank whose ``switch_en`` fell raises it only
       once its acknowledge reads low
   * - A floor write or a pair switch while a bank is gating or waking
     - The gating or wake carries on. The new floors apply from the decisions
       of the second cycle after the write's access phase or the change of
       ``lm_stall`` (Headroom and group capacity)
   * - A bank meets the retention rules but its share of the spare capacity
       would take it under the gating floor in force
     - The bank stays on, and gating of the file waits in that cycle
   * - An exit cause while a bank is closing for retention
     - A shortfall wake abandons the entry, and the bank is on from the next
       cycle. Any other cause is served in the first retained cycle
   * - Gating or retention disabled while banks are gated or retained
     - Every such bank wakes or exits. Banks closing for gating return to on
   * - APB write and a hardware update of one register
     - As the Register map gives for each register

Errors
------

Errors of the parties around the block set a sticky bit in the error status
register and raise ``irq`` if enabled. The block then carries on as stated.
Each bit is set at the end of the cycle S given below, and ``irq`` is high
from S+2 while the bit and its enable are set.

.. list-table::
   :header-rows: 1

   * - Error
     - Status bit
     - Set at the end of
     - Outcome
   * - Release of an integer register with a count of zero
     - ``UNDERFLOW_INT``
     - X+2, for a release in X
     - Count stays zero
   * - Release of an FP register with a count of zero
     - ``UNDERFLOW_FP``
     - X+2, for a release in X
     - Count stays zero
   * - Result for a free integer register
     - ``WFREE_INT``
     - W+1, for a result accepted in W
     - No effect on any operand of a later allocation of the register
   * - Result for a free FP register
     - ``WFREE_FP``
     - W+1, for a result accepted in W
     - No effect on any operand of a later allocation of the register
   * - Unhinted integer read of a register with no value
     - ``NOVALUE_INT``
     - R1, for a request in R0
     - Data undefined
   * - Unhinted FP read of a register with no value
     - ``NOVALUE_FP``
     - R1, for a request in R0
     - Data undefined
   * - Resolution or mispredict of a checkpoint that is not live
     - ``CKPT``
     - C+1, for a request in C
     - Ignored
   * - Credit beyond ``RN_CREDIT_MAX``
     - ``CREDIT``
     - C+1, for a credit in C
     - Credit dropped
   * - More than two branches in a group, or integer ``x0`` as a destination
     - ``RENAME``
     - C+1, for a group accepted in C
     - As given under the rename bus
   * - First attempt of a three-source FP micro-op in an FP read slot whose
       fill entries are held
     - ``FILL_SLOT``
     - b+2, for a first attempt in R0 cycle b
     - The micro-op takes the slot's fill entries over

A group presented while its thread's ready is low, or a result presented while
writeback ready is low, is not an error. It is simply not accepted.
