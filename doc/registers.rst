Register map
============

The block has one APB4 slave on the core clock (``PCLK`` is ``clk``,
``PRESETn`` is ``rst_n``). It takes 32-bit accesses with zero wait states.
The C header ``include/alp_regs.h`` carries the offsets and fields below as
macros, with the ID value and the reset values of the writable registers.

Access rules
------------

- ``PREADY`` is low while ``rst_n`` is low and in the first cycle after reset.
  It is high in every later cycle, so a transfer whose setup phase falls in
  the first cycle after reset completes without a wait state.
- Address bits 1:0 are ignored. ``PPROT`` is ignored.
- A read returns the register as it stands in the setup phase. ``PRDATA`` is
  zero outside the access phase of a read.
- A write takes effect at the clock edge that ends the access phase. Byte
  lanes whose ``PSTRB`` bit is low keep their old value. Reserved bits read as
  zero and ignore writes.
- An unmapped address, or a write to a read-only register whatever its
  strobes, completes with ``PSLVERR`` high and has no effect. A read of an
  unmapped address returns zero. Every offset that the table below does not
  list is unmapped, among them 0x040 to 0x0FC and 0x14C to 0xFFC. The 12
  address bits are decoded in full, so no offset aliases a register or a
  counter.
- A write to a capacity floor register that would leave its GATE field below
  its WAKE field plus two also completes with ``PSLVERR`` high and has no
  effect (Capacity floors below).
- Control outputs (enables and thresholds) change at the edge of the write and
  are seen by the units from the next cycle. The power manager registers
  GATE_HEADROOM, RET_IDLE and the floor pair in force once more, so its
  decisions use them from the second cycle after the access phase.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x414C5001
     - 31:0 constant identifier
   * - 0x004
     - CONFIG
     - RO
     - build
     - 3:0 THREADS, 7:4 WIDTH (micro-ops per group), 11:8 BANKS (per file),
       21:12 INT_REGS, 31:22 FP_REGS. Large build 0x40120882, small build
       0x200A0441.
   * - 0x008
     - CTRL
     - RW
     - 0x3F
     - 0 MOVE_EN, 1 ZERO_EN, 2 RC_INT_EN, 3 RC_FP_EN, 4 GATE_EN, 5 RET_EN
       (side effects below)
   * - 0x00C
     - GATE_HEADROOM
     - RW
     - 16
     - 9:0 HEADROOM, free registers in powered and waking banks below which
       gated banks are woken, and which a bank may be gated only if the rest
       keep (bits 8:0 in the small build)
   * - 0x010
     - GATE_DELAY
     - RW
     - 64
     - 15:0 DELAY, cycles a bank stays empty before it is gated
   * - 0x014
     - RET_IDLE
     - RW
     - 256
     - 15:0 IDLE, cycles without a read or write before a bank is retained
   * - 0x018
     - ERR_STATUS
     - W1C
     - 0
     - Sticky error bits, see the table below
   * - 0x01C
     - ERR_ENABLE
     - RW
     - 0
     - Interrupt enable, one bit per ERR_STATUS bit
   * - 0x020
     - BANK_STATE_INT
     - RO
     - 0x492492 (0x492)
     - 3 bits per integer bank, bank b at 3b+2:3b
   * - 0x024
     - BANK_STATE_FP
     - RO
     - 0x492492 (0x492)
     - 3 bits per FP bank, bank b at 3b+2:3b
   * - 0x028
     - CKPT_FREE
     - RO
     - 16 (8)
     - 4:0 free checkpoints (3:0 in the small build)
   * - 0x02C
     - CNT_CTRL
     - RW
     - 0
     - 0 FREEZE (the counters hold while it is set, and the counts due in
       those cycles are dropped), 1 CLEAR (write 1 to clear every counter,
       reads as 0)
   * - 0x030
     - FLOOR_INT
     - RW
     - 0x080A (0x0406)
     - Normal floor pair of the integer file, 4:0 GATE, 12:8 WAKE
   * - 0x034
     - FLOOR_FP
     - RW
     - 0x080A (0x0406)
     - Normal floor pair of the FP file, 4:0 GATE, 12:8 WAKE
   * - 0x038
     - FLOOR_INT_LM
     - RW
     - 0x0204
     - Long-miss floor pair of the integer file, 4:0 GATE, 12:8 WAKE
   * - 0x03C
     - FLOOR_FP_LM
     - RW
     - 0x0204
     - Long-miss floor pair of the FP file, 4:0 GATE, 12:8 WAKE
   * - 0x100 + 4n
     - COUNTER n
     - RO
     - 0
     - 31:0 count of event n, n from 0 to 18

Clearing a CTRL enable has these effects:

- MOVE_EN and ZERO_EN act from the first group that enters the second rename
  stage after the write. Moves are then renamed as copies, and zero idioms as
  ordinary micro-ops.
- While RC_INT_EN (RC_FP_EN) is low, no result is inserted into that cache,
  no use-based entry hits, and every use-based entry is invalidated. The FP
  fill entries keep working.
- Clearing GATE_EN wakes every gated bank and abandons a gating that is still
  closing. A bank past its closing cycles completes its gating and then
  wakes. Clearing RET_EN brings every retained bank out, a bank still closing
  for retention once it is retained.

Bank states read as 0 on, 1 gating, 2 gated, 3 waking, 4 retained and
5 exiting retention. Bits above the last bank read as zero. Every bank reads
as gated in reset and until its power-up wake starts, hence the reset values
(the small build's in parentheses).

Capacity floors
---------------

The power manager gates and wakes the banks of a file against two floors on
its spare capacity, the registers that would be left after one more full
offer (Interface specification, section Bank power). Each file has two pairs
of floors. The long-miss pair is in force while the long-miss stall of any
thread was high two cycles before, and the normal pair otherwise. A bank may
be gated only if the spare capacity left without it stays at or above GATE,
and a bank enters retention only under the same test. When the spare capacity
falls below WAKE, the manager brings back as many gating or gated banks as
restore it to WAKE, and the free registers to GATE_HEADROOM, in one decision.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 4:0
     - GATE
     - Gating floor, in registers
   * - 12:8
     - WAKE
     - Wake floor, in registers

The other bits read as zero and ignore writes. The reset values depend on the
build:

.. list-table::
   :header-rows: 1

   * - Register
     - Large build
     - Small build
   * - FLOOR_INT, FLOOR_FP
     - 0x080A (GATE 10, WAKE 8)
     - 0x0406 (GATE 6, WAKE 4)
   * - FLOOR_INT_LM, FLOOR_FP_LM
     - 0x0204 (GATE 4, WAKE 2)
     - 0x0204 (GATE 4, WAKE 2)

The normal pair resets to the rename width plus two and the rename width. The
long-miss pair resets lower, because a long miss is over before software could
lower the floors, and lower floors trade rename cycles of the running thread
for gated bank-cycles.

GATE must stay at least two above WAKE. Gating one bank takes two registers
off the spare capacity, so a smaller gap would let a gate decision by itself
bring the spare capacity under the wake floor. A write is therefore refused
with ``PSLVERR`` and no effect when the register as the write would leave it
has GATE less than WAKE + 2. The check takes the strobes into account. A write
of byte lane 0 alone is checked against the present WAKE, and a write of lane
1 alone against the present GATE. A write that touches neither lane changes
nothing and is accepted. Software that writes the two lanes in separate
accesses must order them so that each access leaves a legal pair, or it can
write both lanes in one access.

The outputs of the registers come from flops. A write steers the power
manager's decisions from the cycle given under Access rules. No bank changes
state for a write or a pair switch alone.

Error status
------------

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - UNDERFLOW_INT
     - An integer release that would take a count below zero
   * - 1
     - UNDERFLOW_FP
     - An FP release that would take a count below zero
   * - 2
     - WFREE_INT
     - An integer result for a free register
   * - 3
     - WFREE_FP
     - An FP result for a free register
   * - 4
     - NOVALUE_INT
     - An integer operand request for a register with no value
   * - 5
     - NOVALUE_FP
     - An FP operand request for a register with no value
   * - 6
     - CKPT
     - A resolution or mispredict naming a checkpoint that is not live
   * - 7
     - CREDIT
     - An output credit above the maximum
   * - 8
     - RENAME
     - A rename protocol error (x0 destination, too many branches)
   * - 9
     - FILL_SLOT
     - A first attempt of a three-source FP micro-op in an FP read slot whose
       fill entries are still held (the slot rule of the operand request
       port)

A bit is set at the end of any cycle in which its unit reports the error. It
stays set until software writes a one to it. ``irq`` is high in the cycle after
a cycle in which ERR_STATUS and ERR_ENABLE have a common bit set.

Event counters
--------------

Each counter adds the per-cycle count its unit reports, wraps at 2^32, and can
only be cleared, never written. The count of cycle X is added at the end of
cycle X+1.

Counter 0 counts the valid slots of a group in the cycle it is on the
renamed-group bus. Counter 1 counts the cycles in which the first rename stage
holds a group and none enters the second rename stage. Counters 2 to 13 count
the requests of R0 in R2. Counters 2 and 3 count every requested operand,
hinted and replayed ones included, and counters 12 and 13 count replayed
slots.

Counters 6 to 11 count delivered operands, those of slots that are not
replayed, by the source that served them (Interface specification, section
Operand requests). Counters 6 and 7 count operands with an execution or bus
hint and unhinted ones taken from the writeback stage. Counters 8 and 9 count
operands taken from the register cache, fill entries included, and counters 10
and 11 those taken from the delayed-write queue. Operands of ``ZERO_TAG``
count only in counters 2 and 3. Counters 4 and 5 count the bank read ports
used, those of replayed slots included, with a read shared by several
requests of one tag counted once.

.. list-table::
   :header-rows: 1

   * - n
     - Counter
     - n
     - Counter
   * - 0
     - Renamed micro-ops
     - 10
     - Integer queue deliveries
   * - 1
     - Rename stall cycles
     - 11
     - FP queue deliveries
   * - 2
     - Integer operand requests
     - 12
     - Integer replays (slots)
   * - 3
     - FP operand requests
     - 13
     - FP replays (slots)
   * - 4
     - Integer array reads
     - 14
     - Gated integer bank-cycles
   * - 5
     - FP array reads
     - 15
     - Gated FP bank-cycles
   * - 6
     - Integer bypass deliveries
     - 16
     - Retained integer bank-cycles
   * - 7
     - FP bypass deliveries
     - 17
     - Retained FP bank-cycles
   * - 8
     - Integer cache deliveries
     - 18
     - Bank wakes
   * - 9
     - FP cache deliveries
     -
     -

Collisions
----------

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - W1C write of an ERR_STATUS bit and a new error of that bit
     - The bit stays set
   * - CLEAR written and an event count due to be added
     - The counter is zero after the edge and that count is lost
   * - FREEZE written and an event count due to be added
     - The count is added, because FREEZE acts from the next cycle on
   * - Read of a counter, status or bank state while it changes
     - The value of the setup phase is returned
   * - Write of CTRL or a threshold while a unit uses it
     - The unit sees the new value from the next cycle, and the power
       manager's decisions see GATE_HEADROOM, RET_IDLE and the floors a cycle
       later (Access rules)
   * - Floor write that leaves GATE below WAKE + 2
     - ``PSLVERR``, and every floor keeps its value
   * - Write of ERR_ENABLE while a status bit is set
     - ``irq`` follows one cycle later

Reset in the middle of a transfer ends it. Every register returns to its
reset value and counters, events in flight and error bits are cleared.
