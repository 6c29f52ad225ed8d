Microarchitecture
=================

The block is a set of units joined by ``alp_top``. Rename turns each decoded
group into physical tags with the help of the two allocators and the
checkpoint unit. The operand path serves issue-time reads from the writeback
stage, the register caches, the delayed-write queues and the banked arrays.
The writeback path puts results into the banks or the queues. The control
block holds the policy enables, the error status and the counters.

.. code-block:: text

    rename bus --> RENAME (RN1, RN2) ----------------------------> renamed groups
                     |  ^       |  ^
                     |  |       v  |
                  SHARE |     CKPT (checkpoints, commit maps, walk) <-- redirect, resolve
                     |  |
                     v  |
                  ALLOC int / ALLOC fp (counts, picker) <------------- release bus
                     | frees         | group capacity, shortfall
                     |               v          ^ offered, waking banks
                     |             PWRMGR --------------> switch, isolation, retention
                     |               |  ^  <------------- switch acknowledge
                     v               |  |  bank clock enables, read and write gates
    operand requests --> RDARB int/fp <-- RCACHE int/fp (cache, FP fill entries)
                           |   ^              ^
                           v   |              |
                        REGFILE int/fp <-- WBUF int/fp <------------- writeback bus
                           |
                           v
                     operand data, replay        lm_stall --> PWRMGR    CSR <--> APB4

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Prefix
     - Instances
     - Notes
   * - Rename
     - ``alp_rename``
     - ``rn_``
     - 1
     - ``doc/units/rename.rst``
   * - Sharing
     - ``alp_share``
     - ``sh_``
     - 1, inside rename
     - ``doc/units/rename.rst``
   * - Checkpoints and recovery
     - ``alp_ckpt``
     - ``ck_``
     - 1
     - ``doc/units/ckpt.rst``
   * - Allocator
     - ``alp_alloc``
     - ``al_``
     - int, fp
     - ``doc/units/alloc.rst``
   * - Register arrays
     - ``alp_regfile``
     - ``rf_``
     - int, fp
     - ``doc/units/regfile.rst``
   * - Read-port arbiter
     - ``alp_rdarb``
     - ``ra_``
     - int, fp
     - ``doc/units/rdarb.rst``
   * - Register cache
     - ``alp_rcache``
     - ``rc_``
     - int, fp
     - ``doc/units/rcache.rst``
   * - Writeback buffer
     - ``alp_wbuf``
     - ``wb_``
     - int, fp
     - ``doc/units/wbuf.rst``
   * - Control and counters
     - ``alp_csr``
     - ``cs_``
     - 1
     - ``doc/units/csr.rst``
   * - Bank power manager
     - ``alp_pwrmgr``
     - ``pm_``
     - 1
     - Bank states, switch handshake, gating and wake policy, clock enables (``doc/units/pwrmgr.rst``)

Wrappers hold the flop arrays (``alp_ram_2r2w``), the clock gates
(``alp_clkgate``) and the synchronizers (``alp_sync``). Each unit's include
file supplies the build constants, and a unit with integer and FP instances
takes ``IS_FP`` to choose its sizes.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Path
     - Stages
   * - Rename
     - Input register, RN1 (map read, in-group compares, stored count of each
       move's root, candidate pick, stall), RN2 (base count, classification,
       tag assignment, map and checkpoint write), output register with the
       allocation, share and use events. A group accepted in C leaves in C+3
       at the earliest
   * - Operand read
     - R0 (source choice, port arbitration), R1 (replay shown, bank read,
       select of each operand's port in the register file, the other
       sources in the arbiter), R2 (the bank value or the other source
       chosen by a registered flag, operand data shown)
   * - Writeback
     - W (accept), WB1 (write port or queue, cache insertion), array write
       register in W+2, in the bank from W+3. A queued result is in the write
       register in the cycle after it drains and in the bank a cycle later
   * - Counts
     - Rename's allocations and eliminations leave its output register. They
       and the releases of cycle X are pending in X+1 and stored at its end.
       Readers in the allocator add the pending update, and the stored counts
       go to rename from the count flops. A count that reaches zero in X+1
       is freed from a flop in X+2, and the register is offered from X+2
   * - Candidate hold
     - A taken offer is held while its group is in RN2 and while the group is
       on the output register, so its events are pending before the hold
       ends. A kill in RN2 ends the hold in the kill cycle. RN2 reads the
       tags from the allocator's hold register
   * - Recovery
     - A mispredict, exception, flush or resolution in C is registered in the
       checkpoint unit. The freed checkpoints are released in C+1 and offered
       from C+2, a restore map leaves the restore register in C+1 and is in
       the rename map at its end, and a walk copies the commit map from C+1.
       A bad request shows on ``ck_err`` in C+1
   * - Bank power
     - Gating, retention, wake and exit decided in X from the free sum and the
       allocator's spare capacity of X-1. A gated bank leaves the offer in
       X+1, and a woken bank is offered from X+1

The move count check starts from flops. RN1 selects the allocator's stored
count of each move's root by its map tag and adds the allocations and shares
of the two groups that the stored counts do not hold yet, which rename keeps
from its output register. For a root that the group ahead wrote, or onto
which it eliminated a move, RN2 adds that group's increments on the root to a
stored-count sum of the same root taken in RN1. Both are registered when the
group enters RN2, so the add starts from flops. Chained moves across back-to-back groups therefore build on
every earlier increment and still credit the releases that the stored counts
hold. Releases since the read are not subtracted, so the checked count is
never below the true count. The unit notes give the rules in full.

Timing is worked unit by unit. Paths that missed were split inside their
unit, and the port timing of the interface specification is unchanged, but
for the checkpoint error bit, which is set a cycle later (DR-24), and for
checkpoints freed by a redirect or resolution, which are taken by groups a
cycle later (DR-24a). A group of the redirected thread still renames against
the restored map from the cycle after the redirect. The large rename unit and
the large top level still miss the period on ideal clocks, and the README's
known issues give the figures.

How the plan was changed
------------------------

The review of the plan led to changes that are recorded with their cases in the
Design review. Two of them change the structure given in the
plan:

- A stall in RN1 no longer holds both threads. A group that waits for a
  checkpoint or for its thread's walk is parked in a per-thread holding
  register, and each thread keeps ``CKPT_RESERVE`` checkpoints available to
  itself (RV-6).
- The redirect port is one per thread, so a mispredict of one thread and a
  flush of the other can meet in one cycle. A flush and a mispredict of one
  thread in one cycle cannot be presented, and the reorder buffer presents
  the flush.
