Control and counters
====================

The control unit (``alp_csr``, prefix ``cs_``) is the APB4 slave of the block.
It holds the policy enables, the gating and retention thresholds, the four
capacity floor pairs of the power manager, the sticky error status with its
interrupt, and one 32-bit counter per event. The
register map and every collision rule are in the Register map, and the C
header is ``include/alp_regs.h``.

Transfers
---------

The slave answers with zero wait states. The address is decoded in the setup
phase, and the read value, the error flag and a write select per writable
register are registered at the end of it. The access phase then only drives
these flops out and, for a write, merges ``PWDATA`` under ``PSTRB`` into the
selected register. ``PADDR`` therefore never reaches ``PRDATA`` in one cycle,
and a read returns the value of the setup phase.

``PREADY`` is a flop that is cleared by reset and set by the first clock edge
after it. A transfer whose setup phase falls in the first cycle after reset
completes in the second cycle with no wait state. ``PRDATA`` and ``PSLVERR``
are held at zero outside an access phase.

The decode takes the whole word address (``PADDR[11:2]``). A counter is
selected when the word less 0x040, in the same ten bits, equals its index,
so only words 0x040 to 0x052 (offsets 0x100 to 0x148) name counters, and a
word below 0x040 wraps to an index far above 18. Every other word outside
the table of the Register map falls to the default of the decode, which
clears the mapped flag, so the access gets ``PSLVERR``, reads zero and
selects no write.

Writes to reserved bits are dropped. No writable field reaches above bit 15,
so byte lanes 2 and 3 only matter for read-only registers, where any write is
an error.

Capacity floors
---------------

FLOOR_INT, FLOOR_FP, FLOOR_INT_LM and FLOOR_FP_LM sit at words 0x00C to 0x00F,
so the low two bits of the word select the register. Each holds a GATE and a
WAKE field of ``FLOOR_W`` (5) bits and resets to the build constants
``FLOOR_GATE_RESET`` and ``FLOOR_WAKE_RESET`` (normal pairs) or
``FLOOR_LM_GATE_RESET`` and ``FLOOR_LM_WAKE_RESET`` (long-miss pairs) of
``alp_cfg.vh``. The outputs ``cs_int_floor``, ``cs_fp_floor``,
``cs_int_floor_lm`` and ``cs_fp_floor_lm`` carry ``{WAKE, GATE}`` straight
from the flops. Choosing the pair in force is left to the power manager.

Unlike the other registers, a floor write is merged in the setup phase. The
addressed pair is read out with the decode, ``PWDATA`` is merged into it under
lanes 0 and 1, and the merged pair is compared against the two-register gap.
A pair whose GATE is below WAKE + 2 sets the error flop, so ``PSLVERR`` still
leaves a flop and the write select is blocked as for any refused access.
The merged pair is registered with the write select and loaded at the end of
the access phase. Only APB writes change the floors, so the pair cannot move
between the setup phase and the access phase.

Counters
--------

Each event input (``cs_ev_count``, ``EV_W`` bits per event) is registered once
and then added to its counter, because the counts arrive late in the cycle
from the arbiters and the power manager. A count reported in cycle X is
therefore added at the end of X+1. ``FREEZE`` stops the add in every cycle in
which the bit is set. Writing 1 to ``CLEAR`` zeroes every counter at the edge
of the write, and the count that would have been added at that edge is lost.
The staged counts are kept, so the events of the clear cycle itself still
count. In synthesis of the unit alone the worst path runs from the event
inputs into these staging flops.

Errors and interrupt
--------------------

``ERR_STATUS`` takes its set inputs at every edge. A write of ones clears
bits at the edge of the write, but a bit set in the same cycle stays set.
``irq`` is registered from ``ERR_STATUS`` and ``ERR_ENABLE`` and follows them
by one cycle. The register is ``NUM_ERRS`` (10) bits wide in both builds.

Bits 0 to 8 come on ``cs_err_set``. Bit 9, ``FILL_SLOT``, has an input per
register cache (``rc_int_err_fill``, ``rc_fp_err_fill``), and the two are ORed
inside the block. Each cache drives its input from a flop, so both nets end
in the status flops with no logic between the units. The FP cache raises it
when a first attempt takes over an FP read slot's fill entries. The integer
cache's input is always low.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``PSEL``, ``PENABLE``, ``PWRITE``, ``PADDR``, ``PWDATA``, ``PSTRB``,
       ``PPROT``
     - in
     - APB4 requests, the ports of ``alp_top``
   * - ``PRDATA``, ``PREADY``, ``PSLVERR``
     - out
     - APB4 responses, the ports of ``alp_top``
   * - ``cs_move_en``, ``cs_zero_en``, ``cs_rc_int_en``, ``cs_rc_fp_en``,
       ``cs_gate_en``, ``cs_ret_en``
     - out
     - CTRL enables, from flops
   * - ``cs_gate_headroom``, ``cs_gate_delay``, ``cs_ret_idle``
     - out
     - GATE_HEADROOM (``TAG_W`` + 1 bits), GATE_DELAY and RET_IDLE, from flops
   * - ``cs_int_floor``, ``cs_fp_floor``, ``cs_int_floor_lm``,
       ``cs_fp_floor_lm``
     - out
     - ``{WAKE, GATE}`` of FLOOR_INT, FLOOR_FP, FLOOR_INT_LM and FLOOR_FP_LM,
       2 x ``FLOOR_W`` bits each, from flops
   * - ``pm_int_bank_state``, ``pm_fp_bank_state``
     - in
     - Bank state codes, three bits per bank, read as BANK_STATE_INT and
       BANK_STATE_FP
   * - ``ck_free_count``
     - in
     - Free checkpoints, read as CKPT_FREE
   * - ``cs_ev_count``
     - in
     - Per-cycle count of every event, ``EV_W`` bits each, in counter order
   * - ``cs_err_set``
     - in
     - Error pulses of status bits 0 to 8
   * - ``rc_int_err_fill``, ``rc_fp_err_fill``
     - in
     - Slot take-over pulses of the two caches, for ``FILL_SLOT``
   * - ``irq``
     - out
     - Interrupt, the port of ``alp_top``, from a flop

Checks
------

The bound checker ``alp_csr_sva`` holds the APB4 rules for the master (an
access phase follows a setup phase, ``PENABLE`` only with ``PSEL``, address,
direction, protection, and for writes data and strobes stable through the
transfer, ``PENABLE`` drops after a completed access) and for the slave
(``PREADY`` low in reset, no wait state after reset, ``PSLVERR`` only in an
access phase, ``PRDATA`` zero outside a read access). It also checks that a
set from the block is never lost to a clear in the same cycle.

For the floors it works out the pair that each floor write would leave from
the present outputs, ``PWDATA`` and ``PSTRB``, and checks that:

- a write that leaves GATE below WAKE + 2 gets ``PSLVERR``,
- the floor outputs do not change in the cycle after any access with
  ``PSLVERR``, a refused floor write included,
- they change only after a completed floor write,
- every pair keeps GATE at or above WAKE + 2.

Testbench
---------

``dv/unit/csr/run.sh BUILD OUTDIR`` builds the unit with its checker in
Verilator and runs each case below with seeds 1, 2 and 3. An APB4 master
drives the port, and a C++ model written from the register map predicts
``PREADY``, ``PRDATA``, ``PSLVERR``, the enables, the thresholds, the four
floor outputs and ``irq`` in every cycle. Several cases also compare reads with
values worked out in the case itself. The model takes the floor reset values
from the register header, which names them per build, while the RTL takes
them from ``alp_cfg.vh``, so a reset read also checks that the two agree.

.. list-table::
   :header-rows: 1

   * - Case
     - What it covers
   * - reset_values
     - Every register after reset, the normal floor pairs against the rename
       width plus two and the rename width
   * - read_write
     - Full writes of the writable registers, read back against their fields
   * - strobes
     - All 16 strobe patterns on every writable register
   * - read_only
     - Writes to read-only registers and counters give ``PSLVERR`` and change
       nothing
   * - unmapped
     - Reads and writes of unmapped addresses
   * - status
     - Bank states and free checkpoints read through
   * - errors
     - Sticky bits, write-one-to-clear, a set and a clear of every bit in one
       cycle, interrupt, random error pulses under traffic
   * - fill_slot
     - ``FILL_SLOT`` at bit 9 as the register header has it, set from
       either cache's input and from both, sticky, cleared only by a one in
       byte lane 1, interrupt once enabled, a set in the access cycle of its
       clear, and no ``ERR_ENABLE`` bit above it
   * - floors
     - Offsets and fields of the register header, reset values of the four
       floors, masks, refused pairs one apart, equal and reversed with the
       value kept, pairs exactly two apart (WAKE 0, 29 and random), a lane
       alone refused and taken against the other field, upper lanes and no
       lane, a refused write directly followed by a read and a legal write,
       offsets 0x040 and 0x0FC unmapped, and the reset pairs after a second
       reset
   * - floor_strobes
     - All 16 strobe patterns on every floor, with random data over a random
       legal pair, refused or taken as the merged pair gives
   * - counters
     - Random event counts and counter reads
   * - freeze
     - Counters held while frozen, the freeze write's own cycle counted
   * - clear
     - Clear against a count due in the same cycle, freeze and clear together,
       a clear without lane 0
   * - wrap
     - Counters loaded near 2^32 through the simulator and run past it
   * - reset_traffic
     - Reset in the middle of random traffic with events and errors, then an
       access in the first cycle after reset
   * - back_to_back
     - Transfers with no idle cycle between them
   * - random
     - Random reads and writes of every address with events and errors

The random, back_to_back and reset_traffic cases also write the floors with
random data and strobes.

The wrap case loads the counters through the simulator because counting to
2^32 at 31 per cycle takes about 1.4 x 10^8 cycles, over four minutes per
build. All 51 runs pass in each build (``dv/unit/csr/run.sh large`` and
``small``).
