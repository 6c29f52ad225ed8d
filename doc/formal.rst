Formal proofs
=============

We prove with SymbiYosys the properties that simulation misses most easily:
nothing lost or duplicated in the writeback buffer, exclusive ownership of
checkpoints, reference counts that never wrap, and a bound on retries in the
read arbiter. Each proof runs one unit inside a wrapper in ``dv/formal``. The
wrapper drives every input freely, holds reset in the first cycle only, and
constrains the inputs by the contract that the unit notes and the interface
specification give. Data flops start from any value. A symbolic tracker picks
one tag, checkpoint or slot as an arbitrary constant, so a proof about it
holds for all of them.

``dv/formal/run.sh OUTDIR`` runs every proof with a limit of five minutes
each and prints one ``PASS`` or ``FAIL`` line per proof. An undecided or
timed-out proof is a failure.

Sizes
-----

The writeback buffer, allocator and arbiter proofs use the small build with
three registers in each of its four banks, so tags are four bits wide. The
script derives this header from the small build and changes only the tag and
register constants. Queue depth, bus lanes, write and read ports, slots and
operands keep their small-build values. The checkpoint proof runs on the
small build and on the large build (two threads, 16 checkpoints, a reserve
of 2). Checkpoint maps play no part in ownership and fall out of that proof.
The writeback proof checks a four-bit slice of the result value, because the
data path is a set of identical bit slices.

Results
-------

===========  ========================================  ============  ===========  ======
Proof        Property                                  Engine        Result       Time
===========  ========================================  ============  ===========  ======
wbuf_int     Nothing lost or duplicated, no overflow   k-induction   unbounded    107 s
wbuf_fp      Same, FP class                            k-induction   unbounded    85 s
alloc_int    Count never wraps, never offered while    abc pdr       undecided    \-
             live, every free sent once
alloc_fp     Same, FP class                            abc pdr       not run      \-
ckpt_small   A live checkpoint is never offered        abc pdr       unbounded    50 s
ckpt_large   Same, two threads                         abc pdr       unbounded    131 s
rdarb_int    Retry bound of 4 attempts                 abc pdr       unbounded    8 s
rdarb_fp     Retry bound of 3 attempts                 abc pdr       unbounded    12 s
===========  ========================================  ============  ===========  ======

Times are wall-clock times on a shared, heavily loaded machine. The retry
bounds are tight for the small integer arbiter (the proof fails with a bound
of 3). The small FP arbiter, with one slot, meets a bound of 2, below the
interface figure of 3.

The k-induction proofs use depth 8. The allocator proof did not finish under
abc pdr within ten minutes, and it fails in the run script until a bounded
or strengthened proof replaces it.

Properties
----------

Writeback buffer. A result accepted on the bus sits in WB1 in the next
cycle. From then on it is seen by a queue lookup with its value until exactly
one write port takes it to its bank, unless its tag is freed first. After a
free it is neither written nor queued. After its write no port names the
register again. The queue never receives more results than it has empty
entries.

Allocator. A reference model of the tracked register's count, kept from the
ports with no clamp, never passes COUNT_MAX. Every count read returns the
model's stored count plus pending update. The register is never offered or
allocated while its count or a pending increment is nonzero, and never
offered while RN2 holds it. It is broadcast as freed in exactly the cycle its
count goes to zero, in one slot.

Checkpoints. From its reservation until a resolution, a flush or exception of
its thread, or a mispredict on it, the tracked checkpoint is never offered.
Two offer slots never carry one id.

Read arbiter. A micro-op presented again in its slot two cycles after each
replay is not replayed on the attempt at the interface bound.

Assumptions
-----------

* Writeback buffer: ``pm_bank_closing`` is high in the two cycles before
  ``pm_bank_wr_ok`` falls, and the results accepted for a bank never exceed
  its ``al_bank_awaiting`` count of the cycle before (writeback buffer note,
  ready rule). A batch never repeats a tag, and a register gets no second
  result before its tag is freed (interface, one result per allocation).
* Allocator: RN2 allocates only distinct candidates of the offer taken in the
  cycle before, within the need. A share reads its root on the count port of
  its slot, names a live root or one allocated in the same group, and leaves
  the count with the group's earlier events at COUNT_MAX or below (rename
  note, count check). Releases are unconstrained.
* Checkpoints: rename reserves only offered ids, for a thread of the build.
* Read arbiter: the first attempt has no bus hint, every retry is the same
  micro-op in the same slot with its banks readable and none of its
  registers freed in its R0 or R1, and the FP cache keeps the fills of the
  attempt before (interface, bounded retry).

What is not proved
------------------

* The allocator properties, which rest on the simulation checks until a proof
  finishes.
* Progress of the writeback buffer. A result can wait in the queue while its
  bank stays unwritable.
* Retries that are not two cycles apart, or that meet a bus hint or a closed
  bank, have no bound.
* Rename, the register cache, the register arrays and the control unit have
  no formal proof.

The same properties are concurrent assertions in the bound checkers of each
unit, which run in every unit and top-level test, the simulator's small-build
top-level run included.
