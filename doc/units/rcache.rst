Register cache
==============

The register cache (``alp_rcache``, prefix ``rc_``) keeps recent results of
one register class in a small fully associative store keyed by tag, so that
operand reads can skip the banks. There is one instance per class,
``u_rcache_int`` with ``IS_FP=0`` and ``u_rcache_fp`` with ``IS_FP=1``.
Entries are flops. Every lookup compares its tag with every entry, which is a
CAM of a few dozen entries and not a RAM search.

.. list-table::
   :header-rows: 1

   * - Build
     - Integer entries
     - FP entries
     - FP fill entries
   * - Large
     - 32
     - 16
     - 4 (2 slots x 2)
   * - Small
     - 16
     - 8
     - 2 (1 slot x 2)

We keep the cache in six files, one module each:

.. list-table::
   :header-rows: 1

   * - File
     - Instance
     - Contents
   * - ``alp_rcache.v``
     - (unit top)
     - Entries, free and allocation kills, served hits, entry update
   * - ``alp_rcache_lookup.v``
     - ``u_lookup``
     - R0 tag compares, ``rc_hit`` and the value select of ``rc_data``
   * - ``alp_rcache_fill.v``
     - ``u_fill``
     - Fill entries, redirect window, slot rule, fill release and take
   * - ``alp_rcache_insert.v``
     - ``u_insert``
     - WB1 insert decision: stale and repeated requests, in-place compare,
       victim reservation and the entry each request writes
   * - ``alp_rcache_use.v``
     - ``u_use``
     - Use table
   * - ``alp_rcache_victim.v``
     - ``u_victim``
     - Age order and the victim list

The entry flops stay in ``alp_rcache``, and the lookup and the insert
decision read them from there. The insert decision returns a write enable
and a one-hot target entry per request, and ``alp_rcache`` merges the
request's tag, value and use count into the target. The entries written in a
cycle go back to ``u_insert`` for its registered in-place compare and to
``u_victim`` as touches. The fill entries keep their own flops in
``u_fill``, which also compares the free tags with the fill tags for the
lookup. Synthesis takes the unit as one design, so the module borders are
not timing borders.

An entry holds a valid bit, the tag, the tag's decoded lines in the FP
cache (see Lookup), the 64-bit value and a count of remaining uses,
``USE_W`` (4) bits wide in both builds. The FP cache also has ``RC_FILL_SLOT`` (2) fill entries per FP
read slot, each with a valid bit, the tag and the value, and one thread field
per slot.

Lookup
------

Every operand request of R0 (``ra_rc_tag``) is looked up combinationally, and
``rc_hit`` and ``rc_data`` answer in the same cycle. A request hits when the
cache is enabled and a valid entry holds its tag, or when a valid fill entry
of any slot holds it, enabled or not. A request whose tag is freed in the
same cycle (``al_free_valid``, ``al_free_tag``) misses. ``rc_data`` holds the
value of a hit and is read only with ``rc_hit``.

The lookup is built in three parts, so that the hit, which steers the
arbiter's grant, has as few levels and loads as we can give it:

- Each FP entry keeps its tag a second time as four one-hot lines per
  two-bit field (20 lines in the large build, 16 in the small), written with
  the tag. The request tags are decoded the same way, and an entry matches
  when the request shares a line with it in every field. A request bit then
  drives a few decode gates, where an equality compare loads it in both
  polarities at every entry. The integer cache compares the tags, the entry
  field and the bank field apart, and joins the two per entry. Fill entries
  compare the tags.
- The hit ORs the matches of the valid entries and ANDs the enable after the
  tree. The free is checked on the stored tags in both caches. An entry
  whose tag is freed now counts as invalid for the lookup, which is the same
  rule, because a request only matches an entry of its own tag. The stored
  tags come from flops, and the free compares add no load to the request
  tags.
- Each request picks the valid entry that holds its tag. At most one valid
  entry holds a tag, so the values of the picked entries are ORed. The FP
  cache picks with a compare of its own, so that the match bits of the hit
  drive only the hit tree. Each FP entry also keeps eight one-hot lines per
  three-bit field, the request tags are decoded the same way, and an entry
  is picked when the request shares a line with it in every field. The
  integer cache encodes the matching valid entry as its index plus one (zero
  for none) and picks by that code, so the match bits load the hit tree and
  a few code gates. We chose each form by the synthesized hit path of its
  class.
- Two fills can hold one tag, so the fill value is chosen by a code, the
  index plus one of the first matching valid fill (zero for none). A fill
  entry and an entry of one tag hold the same value, so the two values are
  ORed.

Use table
---------

The use table keeps a count per register of the sources renamed to it and
not yet served, ``USE_W`` bits wide, so it saturates at ``USE_MAX`` (15). It
has one counter per tag of the class. Tags whose entry field is at or above
the bank size, ``ZERO_TAG`` among them, have no counter and read as zero.
The use table and the entries count with the same functions (``sat_add``,
``sat_sub`` and ``sat_count`` in ``rtl/include/alp_sat_count.vh``).

.. list-table::
   :header-rows: 1

   * - Event
     - Port
     - Effect
   * - Source renamed to the register (rename output register)
     - ``rn_use_valid``, ``rn_use_tag``
     - +1 each
   * - Request served, from any source (R1)
     - ``ra_served_valid``, ``ra_served_tag``
     - -1 each
   * - Register allocated (rename output register)
     - ``rn_alloc_valid``, ``rn_alloc_tag``
     - Clear

The events of a cycle are registered and applied at the end of the next
cycle, so a count read in cycle N holds the events of cycles up to N-2. The
count only steers insertion, which allows the delay, and it gives the decode
of up to 44 events into 288 counters (large integer table) a cycle of its
own. Several events on one tag in one cycle combine as follows:

- Without an allocation the increments are added first, saturating at
  ``USE_MAX``, and the decrements are then taken off, stopping at 0.
- A count that is at ``USE_MAX`` after the increments stays there. It means
  "``USE_MAX`` or more, number unknown", so served requests no longer lower
  it, those of the same cycle included. Only the next allocation of the
  register clears it.
- With an allocation the count becomes the number of increments of that
  cycle, saturating at ``USE_MAX``, and the decrements of that cycle are
  dropped.

The saturation rule keeps a register with more unserved readers than the
count can hold from looking spent while readers remain. Such a register
(a loop invariant read by every iteration, for example) keeps a nonzero
count for the rest of its life, and its entry is replaced by age alone.

The allocation rule is right because a source renamed in the allocation cycle can
only name the new register (an earlier slot of the same group produces it).
A served request in that cycle can only belong to the register's previous
life. Rename sends these events from its output register, a cycle after the
group left its second stage, and a result of the group's producers reaches
WB1 no earlier than four cycles after that, so the count is in place in time
for the insert.

The counts of the insert requests are read a cycle early. In the cycle
before WB1 the cache selects, by the writeback bus tags (``wb_tag``), the
counts that the table will hold at the next edge, and registers them. This
is the count the table holds in WB1, so the rules above are unchanged and the
read leaves a flop. Both caches read this way.

Insertion
---------

Insert requests come from the WB1 stage (``wb_wb1_valid``, up to
``WB_PORTS``), in port order. Replay fills never take an entry of the cache
(see "Fill entries"). A request is dropped when:

- an earlier request of the same cycle names the same tag,
- its tag is freed in the same cycle, or was allocated in the cycle before
  (see "Invalidation and enable"),
- its tag is ``ZERO_TAG``.

A WB1 result is then inserted when the cache is enabled (``cs_rc_en``) and the
use count of its tag is above zero. The entry's remaining uses start at that
count. The count read by the bus tags holds the events up to the cycle
before the bus cycle, and the entry counts events from WB1 on, so the
events of the bus cycle itself are matched against the bus tags as they
arrive, registered, and applied to the read in WB1 by the rules of the use
table. Every event of the register is then counted once, in the table and
in the entry.

A request whose tag is already in a valid entry updates that entry in place,
so one tag never has two entries. This compare is made a cycle early, in
both caches. In the cycle before WB1 the cache compares the bus tags with the
entry tags and with the WB1 tags of that cycle, and registers both results with the
request of every entry written in that cycle. In WB1 an entry not written in
the cycle before takes the registered compare with its tag. An entry that was
written takes the registered compare with the WB1 tag that wrote it. A WB1
tag is the bus tag of its port in the cycle before whenever the port is
valid, because the writeback buffer registers accepted results into WB1, so
the result is the compare of WB1 and the entry tags.

A request that updates no entry in place takes the victim it reserved (see
"Replacement"), and without one it is dropped. The entry written becomes the
most recently used.

Replacement
-----------

Recency is kept in an age matrix, one bit per pair of entries. A touched entry
(written, or hit by a served cache read) becomes younger than every untouched
entry, and entries touched in the same cycle keep their order among
themselves. After reset the order is by index, entry 0 oldest.

Every entry can be a victim, whatever its count. The entries are ranked in
three classes, and by age, oldest first, within each class:

1. Invalid entries.
2. Valid entries with no remaining uses.
3. Valid entries with remaining uses.

When every entry has remaining uses, held counts included, the ranking is by
age alone, and a new value with uses replaces the least recently used entry.
A held count therefore never locks an entry into the cache. Only WB1
results are inserted, so a register written once whose entry is replaced is
not inserted again, and its later reads go to the banks.

Each cycle the first ``2 x WB_PORTS`` entries of this ranking
are registered as the victim list, so the insert of cycle N uses the ranking
of the state at the start of cycle N-1. This keeps the rank counts out of the
insert path. In cycle N the entries written in cycle N-1 are skipped, and the
remaining list entries are reserved in list order by the requests, in request
order, by every valid request. The list has twice the entries
one cycle can reserve, so the skipped entries never leave a reserving request
without a victim, as long as enough replaceable entries exist.

The reservation waits neither for the use count nor for the tag compares, so
the use-table read stays off the victim choice. A request that then updates
an entry in place, or is dropped (a zero use count or a disabled cache are the
common cases), wastes
its reservation, and a later request of the same cycle gets a younger victim.
Invalid and spent entries rank first, so this costs little while the cache has
a few of them. A request is also dropped when its
victim holds the tag of any insert request of the cycle, because that entry
may be updated in place in the same cycle. The reset value of the list is the
ranking of the reset state (entries in index order), so an insert in the
first cycle after reset finds victims.

Served reads and remaining uses
-------------------------------

In R1, every request with ``ra_served_valid`` and ``ra_served_cache`` whose
tag is in a valid entry makes that entry the most recently used. Served reads
also release fill entries, as described next.

An entry's remaining uses follow the same events as the use table and change
a cycle after the events arrive. At the end of each cycle an entry that is not
written takes

- plus the sources renamed to its tag (``rn_use_valid``),
- minus the served requests of its tag (``ra_served_valid``), whatever
  source served them,

by the rules of the use table, the hold at ``USE_MAX`` included. A held
count lasts until the entry is written with a new register. Sources renamed
after the result was inserted therefore keep the entry live, and a register
read by every micro-op but written once stays in the cache while its readers
keep coming. A request served by a bypass or the
write stage spends the entry as a hit does, so a result whose only reader
took it from the bus does not sit among the live entries until it is the
least recently used.

A written entry starts from the count read for its insert, which holds every
event of its tag up to and including the bus cycle. It takes the events of its
write cycle, counted against its new tag, at the end of the next cycle.

The events are compared and counted in the cycle they arrive, per entry
against the entry tags and per request against the WB1 tags, and the counts
are registered. In the next cycle an entry that was not written takes its own
counts, and an entry that was written takes those of the request that wrote
it, which are the counts of its new tag. The cycle behaviour is that of
counting the registered events against the entry tags, with the compares and
adder trees off the path into the count flops.

Fill entries
------------

A three-source FP micro-op whose sources need three ports of one bank is
granted two of them and replayed. The read-port arbiter sends the values it
read on the fill lanes of its slot (lanes ``2s`` and ``2s+1`` for FP slot
``s``) in R1, with the micro-op's thread. The cache keeps them in the two fill
entries of that slot, and the retry then finds them and needs one port.

The fill entries sit beside the use-based entries. They are looked up like
them, but use-based insertion never writes them, so no amount of insert
traffic and no number of replayed micro-ops can take them away or fill the
cache with them.

A redirect acts unless its kind is reserved (3) or it is a mispredict that
names a checkpoint its thread does not hold (``ck_thread_live``). A redirect
that does not act drops and releases no fill, and in this note a redirect
means one that acts.

A fill lane is taken when all of these hold:

- the slot keeps no fill entry at the start of the cycle, or its micro-op
  takes the slot over (below),
- its tag is not freed in the same cycle and was not allocated in the cycle
  before,
- no redirect of its thread came in this cycle or one of the two before,
- its tag is not ``ZERO_TAG``.

Both lanes of one split come in the same cycle, so a slot keeps the fills of
one micro-op at a time. A retried split micro-op that finds its slot still
kept is replayed as it would be anyway, and its fill is dropped. It never
gets a wrong value, only another attempt.

The arbiter also reports in R1, per FP slot, whether the slot held the first
attempt of a three-source micro-op (``ra_fill_first``). Such a micro-op in a
slot that keeps fills at the start of its R1 cycle breaks the issue rule of
the interface specification. The cache then takes the slot over for it: the
kept fills are released at the end of the cycle, the lanes of the new
micro-op are taken under the other conditions above, and ``rc_err_fill``
pulses in the next cycle. The control block keeps it as ``FILL_SLOT``. A
slot is therefore held for at most one violation, and an owner retried in
another slot blocks its first slot only until the next three-source
micro-op is presented there, not until a redirect.

A slot's fill entries are released at the end of a cycle in which:

- all three operands of the slot are served (``ra_served_valid`` in R1) and
  every kept fill tag is among their tags, which under the issue rule is the
  retry of the micro-op that filled them,
- a redirect of the slot's thread comes,
- the slot is taken over, or
- for one entry alone, its tag is freed, or was allocated in the cycle
  before.

The served reads of another slot, or of two operands of the same slot, do
not release them. The issue rule in the interface specification (a replayed
three-source micro-op is retried in its slot before another three-source
micro-op is presented there) makes the next three-source micro-op in the slot
the retry, so a slot's fills are released by the retry that uses them.

The redirect window drops the fills of micro-ops that the issue side
presented in the cycle of a redirect or the cycle after, because those
micro-ops may be squashed and never retry. A kept fill of a squashed
micro-op would otherwise keep its slot from filling until the next redirect
of that thread. The cost of the window is one more split for a live
micro-op presented in those cycles.

Disabling the cache leaves the fill entries alone. The FP cache then holds
replay fills only, and they still work.

Invalidation and enable
-----------------------

A free (``al_free_valid``, up to ``RL_SLOTS`` per cycle) invalidates the entry
of its tag at the end of the cycle. Together with the lookup rule and the
insert rule above, a stale tag never hits: not in the free cycle, not after
it, and not after the tag is allocated again, until a new value is inserted.

The allocator sends the free from a flop, a cycle after the count reaches
zero. A result of the register in WB1 in the cycle the count reaches zero is
then inserted and removed again by the free in the next cycle, and a lookup
in that next cycle misses. A fill read in R0 of the cycle the count reaches
zero arrives with the free and is dropped, and one read a cycle earlier is
kept for a cycle and dropped by the free. The register is offered again from
the cycle after the free and reaches the rename output no earlier than two
cycles later, so the entry is gone before the tag is renamed again. The cache
is also correct for a free in the cycle the count reaches zero, which is how
it is tested as well.

An allocation (``rn_alloc_valid``) also invalidates the entry of its tag, one
cycle late, at the end of the cycle after the allocation, and an insert of the
tag in that cycle is dropped. In normal operation the free has already
removed the entry. The allocation only finds one when a result was written for
a free register, a protocol error that the allocator flags, and the use count
of the register's previous life let it in. Without this rule a new value with
no uses would not be inserted and the old one would keep hitting. The new
value is read no earlier than three cycles after the allocation, so the cycle
of delay is safe, and the allocation is taken from the registered event stage
of the use table rather than from the RN2 logic.

While ``cs_rc_en`` is low, no use-based entry hits, no WB1 result is
inserted, and every use-based entry is invalidated at the end of each cycle.
The fill entries are not affected.

Where events meet
-----------------

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - Lookup and free of one tag
     - Miss
   * - Insert or fill and free of one tag
     - Request dropped. The entry or fill entry of the tag, if any, is
       invalidated
   * - Insert into a victim and a lookup hit on that victim
     - The hit is delivered with the old value, then the entry is replaced
   * - Insert into a victim and a served read or renamed use of the
       victim's old tag
     - The insert wins, the event changes nothing
   * - Two insert requests with one tag
     - The first in request order is taken, the other dropped
   * - Victim of one request holds the tag of another request
     - The request that reserved the victim is dropped
   * - Insert of a tag already cached
     - Update in place, value and remaining uses replaced
   * - Fill into a slot that keeps fills, and the slot's release
     - Fill dropped. The release clears the slot at the end of the cycle
   * - First attempt of a three-source micro-op in a slot that keeps fills
     - Kept fills released, the new lanes taken, ``rc_err_fill`` in the next
       cycle
   * - Take-over and a redirect of the owner's thread
     - As a take-over. The new lanes are dropped only for a redirect of their
       own thread in the window
   * - Fill and redirect of its thread, in that cycle or one of the two
       before
     - Fill dropped
   * - Fill of a tag that a use-based entry holds
     - Both are kept, with one value
   * - Insert or fill of a tag allocated in the cycle before
     - Request dropped. The entry of the tag, if any, is invalidated
   * - Allocation and uses of one tag
     - Count set to the uses of that cycle
   * - Allocation and served requests of one tag
     - Served requests dropped
   * - Disable and kept fills
     - Use-based entries invalidated, fill entries kept

Ports
-----

The ports are those of the instances in ``alp_top``. ``OPNDS``, ``WB_PORTS``
and the entry count take the values of the class. The fill ports are present
in both classes, and the integer cache ignores them.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Stage
     - Meaning
   * - ``cs_rc_en``
     - in
     - any
     - Use-based insertion enabled
   * - ``ra_rc_tag``
     - in
     - R0
     - Lookup tags, ``OPNDS``
   * - ``rc_hit``, ``rc_data``
     - out
     - R0
     - Lookup result, combinational
   * - ``ra_served_valid``, ``ra_served_tag``, ``ra_served_cache``
     - in
     - R1
     - Served requests, from the cache or elsewhere
   * - ``wb_tag``
     - in
     - W
     - Writeback bus tags, a cycle ahead of WB1, for the use-count read and
       the in-place compare
   * - ``wb_wb1_valid``, ``wb_wb1_tag``, ``wb_wb1_data``
     - in
     - WB1
     - Results to insert
   * - ``rn_use_valid``, ``rn_use_tag``
     - in
     - rename output
     - Use increments, ``RN_WIDTH x NUM_SRCS``
   * - ``rn_alloc_valid``, ``rn_alloc_tag``
     - in
     - rename output
     - Allocations
   * - ``al_free_valid``, ``al_free_tag``
     - in
     - any
     - Frees, registered in the allocator
   * - ``ra_fill_valid``, ``ra_fill_tag``, ``ra_fill_data``, ``ra_fill_tid``
     - in
     - R1
     - Replay fills (FP only)
   * - ``ra_fill_first``
     - in
     - R1
     - First attempt of a three-source micro-op per FP slot (FP only)
   * - ``redir_valid``, ``redir_kind``, ``redir_ckpt``
     - in
     - any
     - Redirects per thread. One that acts releases fills (FP only)
   * - ``ck_thread_live``
     - in
     - any
     - Checkpoints held by each thread, from the checkpoint unit's flops, to
       qualify mispredicts
   * - ``rc_err_fill``
     - out
     - R1+1
     - A slot was taken over, from a flop (always low in the integer cache)

Reset clears every valid bit of entries and fill entries, the slot threads,
the remaining-use counts, the use table, the event stage, the redirect
history and the age order. Tags and values have no reset,
because they are read only under a valid bit. In the first cycle after reset
every lookup misses, and inserts work.

Assertions
----------

The bound checker ``alp_rcache_sva`` holds these properties. It is bound
into ``alp_rcache`` and reads the fill take, the fill tags to be written and
the slot take-over from ``u_fill``.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_unique_tag``
     - No two valid entries hold one tag
   * - ``a_no_stale_hit``
     - No hit on a tag freed in this cycle, or freed earlier and not written
       into an entry since
   * - ``a_no_freed_insert``
     - No entry is written with a tag freed in the same cycle
   * - ``a_alloc_kill``
     - A valid entry whose tag was allocated in the cycle before is gone at
       the end of the cycle, unless written in it
   * - ``a_rem_no_wrap``
     - Without a write, remaining uses move only by the renamed and served
       uses of the entry's tag, so they never wrap
   * - ``a_rem_held``
     - Without a write, remaining uses at ``USE_MAX`` stay at ``USE_MAX``
   * - ``a_fill_not_replaced``
     - A valid fill entry is never written again outside a take-over, so
       insertion never takes it
   * - ``a_fill_slot_free``
     - A fill is taken only into a slot that keeps no fill or is taken over
   * - ``a_fill_takeover_clears``
     - A taken-over slot keeps no old fill past the cycle
   * - ``a_takeover_when_held``
     - A take-over happens exactly for a first attempt in a slot that keeps
       fills
   * - ``a_fill_error``, ``a_fill_error_cause``
     - ``rc_err_fill`` follows every take-over and nothing else
   * - ``a_fill_not_freed``
     - A valid fill entry never holds a tag freed since it was written
   * - ``a_fill_freed_dropped``
     - A fill entry whose tag is freed is gone at the end of that cycle
   * - ``a_fill_same_value``
     - A fill entry and an entry of one tag hold the same value
   * - ``a_fill_fp_only``
     - The integer cache keeps no fill
   * - ``a_bus_tag``
     - A valid WB1 tag equals the bus tag of its port in the cycle before

Timing
------

The lookup path runs from ``ra_rc_tag`` through a tag compare per entry and
the OR of the valid matches to ``rc_hit``, which ends in the arbiter's grant
(the operand chain rows of ``syn/alp_unit.sdc``). The match bits load only
that tree, and the enable and the free join at the end of the tree or per
entry, as described under Lookup. ``rc_data`` has until the arbiter's R1
data flops and takes the pick (the line compare in the FP cache, the code
and its decode in the integer cache) and the 64-bit select.

The victim choice needs only the request valid bits and registered state.
The use-table read and the tag compares (in place, duplicate, stale) run
beside it and join at the entry write enables. The rank of each usable list
slot is counted from flops, as a one-hot shift over the list. The in-place
compare and the use-table read come from flops, as described under Insertion
and Use table, and so do the event counts of the remaining uses. The bus
tags are wired to the top-level port and take its budget
(``top_level_aliases`` in ``syn/alp_unit.sdc``).

The fill entries add a tag compare per fill entry to every lookup, beside
the entry compares, and a small R1 decision per slot (release, take) that
reads only flops, the served report and the fill lanes.

In synthesis of each instance alone, the worst path of the large integer
cache runs from a lookup tag through the pick to ``rc_data``, on ideal
clocks and on the layout estimate. In the large FP cache it runs from a
lookup tag (ideal clocks) or a free tag (layout estimate) to ``rc_hit``. The
README and the Physical design document give the figures.

Verification
------------

The unit testbench is in ``dv/unit/rcache`` and runs with
``dv/unit/rcache/run.sh BUILD OUTDIR`` under Verilator with assertions on. It
builds both classes of the build and compares every lookup of every cycle
with a transaction-level model written from this note (``rc_model.h``). The
model keeps the age order as a list and ranks the victims by sorting, so it
shares no structure with the RTL. The testbench applies the clock edge that
ends a cycle once the next cycle's inputs are set, so that the bus tags at
the edge are the WB1 tags of the next cycle, as the writeback buffer gives
them. The directed cases add expectations of
their own. Random traffic gives a register one value from a free to its next
free, so results and fills of a tag agree as the banks would make them, and
serves the kept fills of a slot as a retry now and then.

.. list-table::
   :header-rows: 1

   * - Case
     - Covers
   * - ``free_realloc``
     - Lookup in the free cycle and after, insert and fill of a tag freed in
       that cycle, reallocation with and without uses
   * - ``insert_by_use``
     - Insertion by count, saturation, uses served before writeback, clear at
       allocation, insert while disabled, one tag on two ports
   * - ``victim_order``
     - Spent entries before live ones, age order, invalid entries first, hit
       on the victim in the insert cycle, back-to-back inserts
   * - ``uses_after_insert``
     - An entry spent by its last hit and given uses renamed after the
       insert is kept over an older live entry, and an entry spent by a
       bypass read is replaced before an older live one
   * - ``bus_cycle_uses``
     - Sources renamed in the cycle a result's tag is on the bus, counted
       once for its entry beside those renamed before
   * - ``long_lived_reader``
     - A register with eight readers keeps its entry over older live entries
       after three are served, and its entry goes first once the last is
       served
   * - ``saturated_use``
     - Use counts one below ``USE_MAX`` (exact), at ``USE_MAX`` and past it
       (held through more served reads than renamed sources), and the clear
       at the next allocation
   * - ``saturated_entry``
     - An entry whose remaining uses reach ``USE_MAX`` after the insert stays
       live through more served hits than it counts, and a new register in
       the entry counts from its own uses
   * - ``enable_toggle``
     - Disable and enable, fills while disabled and their release by the
       retry, random traffic with toggling
   * - ``alloc_invalidate``
     - Entry left by a result written for a free register, invalidated by the
       allocation, with an insert dropped in the cycle after the allocation
   * - ``fill_redirect_window``
     - FP only. Fills zero, one, two and three cycles after a redirect
   * - ``fill_hold``
     - FP only. Fills kept per slot, a second split into a kept slot dropped,
       fills kept under insert pressure, no release by reads of another slot
       or of two operands, release by the retry and by a redirect (with a
       fill in the redirect cycle), another thread's slot kept, fills of
       squashed micro-ops in every slot
   * - ``fill_slots_full``
     - FP only. Five back-to-back split micro-ops per slot on every slot,
       sources of each in one bank, retried oldest first, with every
       use-based entry live. The younger split of each pair is dropped, the
       retry releases the slot, and no use-based entry is lost
   * - ``fill_free_race``
     - FP only. A free in the fill cycle, a free of a kept fill with a lookup
       in the free cycle, the slot free again after the frees, an allocation
       of a kept tag, random traffic with many frees
   * - ``fill_takeover``
     - FP only. A first attempt into a free slot (no error), a retry into a
       held slot (not kept, no error), a take-over with fills and without,
       the old owner retrying after it, a first attempt in the cycle after
       the owner's served retry (no error), a take-over in the cycle of the
       owner's redirect with a lane freed in that cycle, take-overs in some
       slots beside kept slots, random traffic with first attempts
   * - ``free_registered``
     - A result in WB1 in the cycle the count reaches zero with the free a
       cycle later, a result in the free cycle, fills read before the free
       and in flight at it, reallocation from the rename output register
       four cycles after the free with the uses of its own group and of the
       next, and random traffic with many frees
   * - ``reset_mid``
     - Reset under random traffic, lookups in the first cycle after reset
   * - ``random_base``, ``random_heavy``, ``random_churn``
     - Random traffic on fixed seeds, 5,000 cycles each
   * - ``random_slot_rule``
     - FP only. Random traffic with first attempts in held slots, 5,000
       cycles

The model also predicts ``rc_err_fill`` in every cycle. ``make test`` runs
the script for both builds, with line and branch coverage that ``make
coverage`` takes. All 36 cases (15 integer and 21 FP) pass with no
assertion failure in each build (``dv/unit/rcache/run.sh small OUT`` and
``dv/unit/rcache/run.sh large OUT``). The team simulator (see tools/) has
not run this testbench.
