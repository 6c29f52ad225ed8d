Physical design
===============

Both builds target ASAP7 in the open reference flow at one core clock of
400 MHz (2,500 ps). The small build is synthesized, placed and routed whole.
The large build is placed and routed unit by unit, from one unit
configuration and one unit constraint file, because its top level is far
past the size that the layout flow takes whole on this machine. The full
large top level is synthesized and timed by ``make synth``.

Flow
----

``make pnr`` runs every layout one after the other: the small top level
first, then the large units from the smallest up. ``PNR_RUN`` selects runs,
for example ``make pnr PNR_RUN=alp_csr-small`` or ``PNR_RUN=alp_top-small``.
A run is named by its top module and build, with ``-int`` or ``-fp`` for the
two instances of a class unit (``alp_alloc-int-large``). Each run has three
steps, which can also be called alone as ``pnr-synth-<run>``,
``pnr-layout-<run>`` and ``pnr-eq-<run>``:

- Synthesis against the run's constraints at the slow corner.
- Floorplan, placement, clock tree, routing and finishing with the stock
  flow scripts, timed at the slow (WC) and fast (BC) corners.
- An equivalence proof of the routed netlist against the RTL.

``syn/pnr_table.py`` reads each run's reports and prints one row per run.
A run passes with no negative setup or hold slack at either corner, no
router DRC violation, no unrouted net and a passing equivalence proof. The
script fails when a report, or a figure in it, is missing or cannot be read,
and ``make pnr`` fails when any run fails. Which tool runs each step is
listed in ``tools/README.rst``.

Configuration
-------------

=======================  ===================================================================
File                     Contents
=======================  ===================================================================
``syn/pnr_top.mk``       Layout settings of a top level
``syn/pnr_unit.mk``      Layout settings of a unit
``syn/alp_top.sdc``      Top-level constraints
``syn/alp_unit.sdc``     Unit constraints and the border split table
``syn/pnr_borders.py``   Check that both sides of every unit border get one split time
``syn/pnr_corners.tcl``  Worst slack per corner and unrouted nets after the flow's last step
=======================  ===================================================================

Both layouts start at 50% core utilization with a placement density of 0.6,
and repair timing on every failing endpoint.

Constraints
-----------

The clock has 100 ps of setup uncertainty and 20 ps of hold uncertainty.
The setup figure covers jitter and the skew of a clock tree that is not yet
built. Hold compares two edges of one clock cycle, so jitter cancels, and
the tree's own skew is timed once it is built. The 20 ps cover on-chip
variation of the tree. This is a modelling choice and not a relaxation of
the 2,500 ps period.

Top-level ports have a fifth of the period outside the subsystem (500 ps
maximum input and output delay). The earliest input change is 50 ps after
the edge, and outputs must hold for 30 ps after it.

A net between two units shares one period between its driver and its
receiver. Each such net has a split time t in ``syn/alp_unit.sdc``. The
driving unit gets an output delay of 2,500 ps less t and the receiving unit
an input delay of t, so the two sides add up to the period on every border
by construction. The default split is 1,250 ps. The exceptions are listed
in a table of the constraint file by unit and port, each with its reason,
and follow three rules:

- A net driven straight from a flop gets a small t (700 to 900 ps), which
  leaves the driver room for its clock tree, clock to output and fan-out.
  Examples are the WB1 outputs of the writeback buffer, the read arbiter's
  bank read entries, the bank states of the power manager, the control
  block's enables and rename's thread choice and RN2 root tags.
- A net that ends in a flop or an array write of the receiver gets a large
  t. The array write ports, the allocator's candidate tags and wake
  requests, rename's checkpoint write maps and the event nets of the
  counters have 2,150 ps. The cache and queue lookup data have 2,000 ps,
  because they pass a four-way select into the read arbiter's R1 data flops,
  and the checkpoint restore maps 1,600 ps, because they end in the rename
  map flops.
- A net on a path that runs through a unit gets the t that the chain needs.
  The operand tags pass straight through the read arbiter to the register
  cache (t = 800 ps) and the write queue (850 ps), whose hit bits answer at
  1,450 ps and 1,400 ps. The bank read data leave the register file at
  1,400 ps and the FP fill data the read arbiter at 1,900 ps. The
  allocator's counts answer rename's root tags at 1,650 ps, and its bank
  pick reaches the power manager's gating choice at 1,700 ps.

``make pnr-borders`` (run first by ``make pnr``) reads the top level's
connections and fails when the two sides of a net get different split
times, when a listed port is no port of an instance, or when a port wired
to a top-level port keeps a border budget. It writes every net with its
driver, receivers and split time to ``$(OUT)/pnr/borders.txt``.

A unit port wired to a top-level port keeps the top-level budget, because
its other side is outside the subsystem. Ports that carry the top-level
name are found by name. Ports wired to a top-level port under another
name, or to the top level's glue logic on such a port (the accepted
writeback valid bits), are listed by unit in the constraint file, for
example the read arbiter's ``op_tag`` (``op_int_tag``) and the writeback
buffer's ``wb_tag`` (``wb_int_tag``).

Minimum delays match across a border in the same way. Each net has a hold
time m. The driving unit holds its output until m after the edge (an output
minimum delay of the 20 ps hold uncertainty less m), and the receiving unit
counts on no change before m (an input minimum delay of m). The default is
50 ps. ``make pnr-borders`` checks the hold times of both sides as it does
the split times.

The write ports of the register arrays (``wb_wr_en``, ``wb_wr_entry``,
``wb_wr_data``) have m = 170 ps. The array flops are clocked behind the bank
clock gate and the bank's own tree, 230 to 310 ps after the edge at the slow
corner and 130 to 180 ps at the fast one, while the writeback buffer's flops
see 90 to 140 ps and 50 to 80 ps. With the default of 50 ps the integer
register file failed hold by 219 ps on some 14,000 array flop inputs, and
hold repair stopped at its buffer limit. With m = 300 ps both register files
passed, but the writeback buffers failed hold by 114 ps (integer) and
153 ps (FP) at the fast corner, because each write output leaves a mux of
11 to 14 legs that would each need their own delay, and one m serves both
corners. At 170 ps, near what the arrays need at the fast corner, the
writeback buffers pass and the register files add the rest at the slow
corner.

The timing exceptions are the asynchronous reset, which is timed once its
tree is built, and the power switch acknowledges, which have no timing
relation to the clock and pass a two-flop synchronizer.

Gate-level simulation
---------------------

The small build's synthesized netlist is simulated with the platform's cell
models:

- ``make gatesim-test`` builds the C++ testbench against the netlist and
  runs ``rand_init_small``, with every delivered operand checked against the
  reference model.
- ``make gatesim-reset`` starts the netlist from unknown state, holds reset
  for 8 cycles and checks for 32 cycles after reset that every control
  output is known (``rn_in_ready``, the rename valid outputs, the replay and
  operand-valid outputs, the writeback ready outputs, the power switch,
  isolation and retention outputs, ``PREADY``, ``PSLVERR`` and ``irq``).

``make gatesim`` runs both.

Results
-------

Figures from the steps of ``make pnr``, run one at a time as
``make pnr-<run>`` with ``NUM_CORES=2`` (1 for the control block, power
manager and checkpoint unit, 4 for the earlier top-level run) and read by
``syn/pnr_table.py``, and from ``make gatesim``. A whole ``make pnr`` over
every run has not been run in one call. Slacks are in ps at the slow (WC)
and fast (BC) corners. Cells are the placed standard cells without fill,
and the area is theirs. The commit of each row is the tree the run was
taken on. Later commits changed no RTL of that unit and no constraint of
its ports other than to give it more time, so each row holds for the
release. The one exception is the small top-level row on 1b4fcba, which is
kept for comparison and was taken before the allocator's RTL change.

=====================  =======  ==========  =====  ========  =======  ========  =======  ===  ========  ===========  =======
Run                    Cells    Area (um2)  Util.  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Unrouted  Equivalence  Commit
=====================  =======  ==========  =====  ========  =======  ========  =======  ===  ========  ===========  =======
alp_top-small          273,169  35,679.0    55.5%  +110.5    +43.5    +1,086.8  +9.2     0    0         pass         05d1c3d
alp_top-small          282,074  36,506.6    56.3%  +108.4    +41.7    +1,080.8  +8.9     0    0         pass         1b4fcba
alp_csr-large          4,951    644.6       57.3%  +195.0    +31.2    +231.3    +14.8    0    0         pass         6733234
alp_pwrmgr-large       8,275    1,010.1     56.6%  +115.1    +41.5    +194.9    +7.7     0    0         pass         6733234
alp_rdarb-fp-large     20,089   2,370.7     65.3%  +120.0    +36.8    +161.4    +10.9    0    0         pass         eb24d69
alp_wbuf-fp-large      21,316   2,455.7     65.8%  +33.3     +27.8    +254.0    +9.5     0    0         pass         23c0f32
alp_wbuf-int-large     30,679   3,578.8     64.4%  +34.4     +25.4    +255.6    +2.5     0    0         pass         23c0f32
alp_rdarb-int-large    41,286   4,758.9     68.1%  +31.3     +44.4    +120.7    +12.0    0    0         pass         eb24d69
alp_ckpt-large         73,318   9,948.4     60.4%  +67.9     +62.3    +198.0    +19.2    0    0         pass         05d1c3d
alp_alloc-fp-large     66,830   7,689.8     58.6%  +56.2     +53.2    +209.6    +13.6    0    0         pass         83c306e
alp_rcache-fp-large    64,514   7,100.3     56.8%  +93.2     +25.3    +225.5    +11.2    0    0         pass         eb24d69
alp_alloc-int-large    77,379   8,886.7     58.6%  +48.8     +52.8    +217.8    +13.3    0    0         pass         83c306e
alp_rename-large       94,392   10,809.8    64.3%  -1,309.8  +50.5    -896.8    +14.1    0    0         pass         05d1c3d
alp_regfile-fp-large   86,276   12,282.8    56.3%  +6.3      +24.1    +143.9    +14.4    0    0         pass         23c0f32
alp_regfile-int-large  96,705   13,895.3    57.0%  +7.8      +21.3    +141.0    +16.9    0    0         pass         23c0f32
alp_rcache-int-large   131,288  14,555.3    58.1%  +31.9     +87.0    +199.5    +31.0    0    0         pass         eb24d69
=====================  =======  ==========  =====  ========  =======  ========  =======  ===  ========  ===========  =======

Every run passes except the large rename unit, which fails setup at both
corners (below). Hold passes everywhere, every net is routed, the router
reports no DRC violation, and every routed netlist is proved equal to its
RTL.

The small top level passes on commit 05d1c3d, which carries the allocator's
RTL change, with ``NUM_CORES=2``. Its worst setup path at WC runs from the
redirect checkpoint input (``redir_ckpt``) to the checkpoint unit's offer
flop (``u_ckpt.ck_offer_id_q``). The row on 1b4fcba is the run before that
change, with ``NUM_CORES=4`` (31.5 minutes of layout and 9.3 minutes of
equivalence), whose worst setup path ran from ``op_int_tag`` to the read
arbiter's cache flop and whose worst hold path is in the power manager's
acknowledge synchronizer.

Large units
~~~~~~~~~~~

The first round of unit layouts failed in the allocators (about -985 ps),
the register caches (-571 ps integer, -363 ps FP) and the integer register
file (-261 ps setup, -219 ps hold). Most of those paths ran from one border
of the unit to another on the default split of 1,250 ps, which leaves such
a path no time. The second round gave those nets split times by what drives
and ends them (Constraints), and the allocator's RTL was changed:

- The count read selects each register's effective count (stored count and
  pending events) by tag, in place of a match of the tag against every
  pending event, and answers about 630 ps after the root tag in place of
  810 ps.
- The bank occupancy (``al_bank_live``, ``al_bank_awaiting``) is counted a
  cycle ahead from the next-state counts, owners and written bits and then
  registered, and only the pending allocations are added after the flops.
- The candidate slot sums are formed for each thread and the rename thread
  choice selects at the end. The offer size is precomputed per half of the
  banks for every pattern of usable banks, so the bank states drive a
  select and one add.

The allocator's release valid bits now settle about 840 ps after the edge at
WC, inside their split of 1,000 ps. In the register caches the lookup tag
arrives 50 ps earlier and the hit 50 ps later than in the first table,
which moves the operand tag chain's slack from the read arbiter to the
cache lookup. A one-hot tag compare for the hit was tried and synthesized
slower than the 9-bit equality, so it was not taken. The register files pass
their bank read with about 45 ps at WC, and their array writes with the
hold times of the Constraints section, at a cost of 5 to 8% more cells in
hold buffers.

The register files meet the array write setup only because the array flops
are clocked late. In an assembled layout whose clock tree balances the
array flops with the writeback buffer's flops, the write chain from the
allocator's release bus through the writeback buffer into the arrays would
miss by about 230 ps (the ideal-clock unit synthesis of the register files
gives -229 ps and -223 ps), so it would need a pipeline stage or new split
and hold times. This is listed in ``dv/known_failures.txt``.

The large rename unit fails setup by 1,309.8 ps at WC and 896.8 ps at BC.
Its worst path at WC runs from ``al_int_cnt`` to ``rn_int_use_valid``. The
failing paths start at the allocator's counts (``al_int_cnt``,
``al_fp_cnt``, split 1,650 ps) and run through the sharing check,
elimination and candidate choice of the second rename stage to rename's
outputs to the allocator, the register cache and the checkpoint unit, and
to its own root tag and map flops. After the count there are about 600 ps
of logic (some 13 gates) and about 250 ps of buffering to the 250 or so
loads of the destination tags, where 300 to 400 ps are left. A rewrite of
the sharing check and candidate choice as late selects on the count was
proved equal to the original by SAT at the small build and for the large
sharing check, passed the rename unit tests, and synthesized slower
(-686 ps in place of -546 ps on ideal clocks), so it was not taken. With
further split rows for rename's outputs that end in flops of the allocator
and the register cache (use, allocation and share events at 2,050 to
2,150 ps, the pick take at 1,900 ps, the written bits at 900 ps), the rename
layout reached -535.9 ps at WC and -115.2 ps at BC on the same RTL. Those
rows give both allocators and both caches later inputs, and those units
pass on the release constraints but were not laid out again with the rows,
so the rows are not in the release constraints. The
count chain needs either an interface change, in which rename sends its
sharing threshold with the count tag and the allocator returns one compare
bit, or one more cycle for the allocator events and the checkpoint write.

Other runs
~~~~~~~~~~

The power manager and the checkpoint unit pass with their own flop
changes of the first round (bank clock enables set a cycle ahead of every
write, checkpoint offers from flops per thread). The writeback buffers pass
with the array write hold time of 170 ps, with their write outputs changing
no earlier than 330 ps after the edge at WC and 173 ps at BC.

Gate-level runs on the small build's synthesized netlist of commit 05d1c3d
(``make gatesim``):

- ``make gatesim-test``: ``rand_init_small`` passes with 8,303 operands
  checked over 3,495 cycles and no error.
- ``make gatesim-reset``: every control output is known in each of the 32
  cycles after reset (640 checks). The target also runs the bench without
  reset and requires that run to fail. It does, with 448 of the 640 checks
  unknown (``irq``, ``rn_in_ready``, the rename valid outputs, the writeback
  ready outputs and the power switch, isolation and retention outputs).

Not run
-------

- A single ``make pnr`` call over every run. Every run of the table was
  taken with its own ``make pnr-<run>`` on the commit given.
- The large top level, which is only synthesized (``make synth``).
- The design rule check of the GDS with a sign-off deck, which the platform
  does not have beyond the router's own check.
