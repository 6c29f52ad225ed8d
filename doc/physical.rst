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
``make pnr-<run>`` with ``NUM_CORES=2`` (``NUM_CORES=1`` for the power
manager) and read by ``syn/pnr_table.py``,
and from ``make gatesim``. A whole ``make pnr`` over every run has not been
run. Slacks are in ps at the slow (WC) and fast (BC) corners.
Cells are the placed standard cells without fill, and the area is theirs.
The commit under each row is the one the run was taken on.

=====================  =======  ==========  =====  ========  =======  ========  =======  ===  ========  ===========  =======
Run                    Cells    Area (um2)  Util.  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Unrouted  Equivalence  Commit
=====================  =======  ==========  =====  ========  =======  ========  =======  ===  ========  ===========  =======
alp_top-small          278,257  36,291.0    55.7%  +162.1    +37.1    +1,081.5  +9.0     0    0         pass         ee8d760
alp_top-small          275,884  36,003.2    56.4%  +44.4     +39.0    +1,053.5  +9.6     0    0         pass         ce75711
alp_csr-large          5,046    648.6       57.6%  +884.9    +26.1    +1,017.8  +15.8    0    0         pass         5fc6b9f
alp_pwrmgr-large       8,306    1,010.2     56.7%  +57.0     +30.3    +167.8    +8.7     0    0         pass         04122ad
alp_wbuf-fp-large      18,920   2,281.8     61.0%  +28.7     +35.8    +223.0    +12.3    0    0         pass         04122ad
alp_wbuf-int-large     29,525   3,504.7     61.7%  +14.3     +44.1    +210.3    +13.1    0    0         pass         04122ad
alp_rdarb-fp-large     20,128   2,341.3     64.9%  +103.7    +30.9    +181.1    +11.1    0    0         pass         04122ad
alp_rdarb-int-large    42,460   4,811.7     69.0%  +46.6     +57.0    +164.8    +16.4    0    0         pass         04122ad
alp_ckpt-large         73,438   9,947.7     60.4%  +221.5    +64.5    +445.5    +18.7    0    0         pass         bb3a4b1
alp_regfile-int-large  132,953  17,548.9    68.6%  -261.2    -218.8   -35.0     -121.5   0    0         pass         b72a211
alp_rcache-int-large   133,516  15,550.9    60.8%  -571.3    +96.5    -301.5    +24.7    0    0         pass         b72a211
alp_alloc-int-large    81,513   9,601.1     62.4%  -983.7    +56.4    -536.1    +15.2    0    0         pass         ee8d760
alp_alloc-fp-large     69,658   8,293.0     61.5%  -989.6    +55.9    -561.4    +14.8    0    0         pass         ee8d760
alp_rcache-fp-large    67,078   7,477.0     58.9%  -362.5    +55.2    -162.8    +14.5    0    0         pass         ee8d760
=====================  =======  ==========  =====  ========  =======  ========  =======  ===  ========  ===========  =======

The small top level passes again on commit ee8d760, with the allocator,
checkpoint and power manager timing changes. Its worst setup path at WC
runs from the operand valid input ``op_int_valid`` to the read arbiter's
queue flop ``u_rdarb_int.ra_queue_r1_q``, and its worst hold path is in
the power manager's acknowledge synchronizer. The row on ce75711 is the
earlier run, with its worst setup path from ``op_int_tag`` to the read
arbiter's cache flop ``u_rdarb_int.ra_cache_r1_q``.

The large unit rows are taken with the split times of the border table.
With one fixed split of 1,250 ps on every unit port, the writeback buffers
failed setup by 1,152 ps (FP) and 1,201 ps (integer) from the allocator's
release bus to the array write ports, the FP read arbiter by 277 ps from the
bank read data to the cache fill data, and the integer read arbiter by
163 ps on the operand tags that it passes to the write queue (commit
cb31f1b). These paths run through the unit from one border to another.
With the split table each of them fits, and the units pass at both corners.

The power manager failed by 196 ps from the write enables to the bank clock
enables. The clock enables now come from flops that are set a cycle ahead
of every write, and the unit passes.

The checkpoint unit failed by 216 ps from the rename thread to the
checkpoint-available output, a path from rename back to rename. The offers
now come from flops, one set per thread, and the restore maps, which end in
the rename map flops, have a split of 1,600 ps. The unit passes.

The integer writeback buffer missed the ideal-clock figure of unit
synthesis from the release valid bits to its ready flop (-18.9 ps with the
split table, ``make synth-unit UNIT=alp_wbuf BUILD=large PARAMS=IS_FP=0``).
The ready rule now takes both batches off the queue size before it meets
the queue count, so the count passes one comparator, and the figure is
+40.7 ps (estimate +0.8 ps).

Two chains are tight:

- The operand tag passes from the top-level port through the read arbiter
  to the register cache and the write queue, whose answers return to the
  arbiter's grant in the same cycle. Each of the three steps meets its
  split with a few picoseconds of estimate slack, and the chain has no
  room for a wider build.
- The allocator's release valid bits (``al_free_valid``) have a split time
  of 1,000 ps. The allocator's synthesis estimate on commit 04122ad gives
  them about 1,350 ps after its flops, and the writeback buffer needs them
  by 1,000 ps to meet the array write split. The chain from the allocator
  through the writeback buffer into the register file does not fit one
  period until the allocator registers these bits, and it is listed in
  ``dv/known_failures.txt``.


The integer register file fails setup by 261 ps at WC (35 ps at BC) on the
bank read, from the read entry (``ra_rd_entry``, split 900 ps) to the read
data (``rf_rd_data``, split 1,200 ps). The read mux is combinational, so the
path runs through the unit from the read arbiter back to it. The splits
leave it 200 ps after the uncertainty, and it takes about 460 ps at WC.

The same run fails hold by 219 ps at WC (122 ps at BC) from the write data
(``wb_wr_data``) to the array flops, on 14,463 endpoints at WC. The input may
change 50 ps after the ideal edge, while the array flops are clocked about
300 ps late, behind the bank clock gate and its tree. Hold repair stopped at
its buffer limit after 15,892 buffers at clock tree synthesis and 21,750
after global routing, which is why the routed unit has 71% more cells than
its netlist (77,628). In the assembled subsystem these nets start at flops
on the same clock tree, so the minimum input delay of such ports has to
count the clock latency on the driving side.

The integer register cache fails setup by 571 ps at WC (302 ps at BC) from
the cache enable (``cs_rc_en``) to the lookup data (``rc_data``, split
1,400 ps). The enable comes straight from a control register flop but has
the default split of 1,250 ps, which leaves the lookup 50 ps where it takes
about 620 ps. From the lookup tag (``ra_rc_tag``, split 850 ps) the same
outputs miss by 490 ps at WC (20 ps at BC), with about 940 ps of compare and
select against 450 ps. Both run through the unit from one border to
another. Inside the unit, the writeback tag (``wb_wb1_tag``) misses the
victim list flops (``u_victim.rc_list_good``) by 27 ps at WC. Hold passes.

The FP register cache fails setup by 363 ps at WC (163 ps at BC) from
``cs_rc_en`` to ``rc_data``, and by 219 ps at WC from ``ra_rc_tag`` to
``rc_data`` (105 ps to spare at BC). Paths that end inside the unit pass.

The integer allocator, taken on the tree with its timing changes, fails
setup by 984 ps at WC (536 ps at BC) from the count lookup tags
(``rn_cnt_tag``) to the counts (``al_cnt``), and by 977 ps at WC from the
rename pick thread (``rn_pick_tid``) to the candidate tags
(``al_cand_tag``). Both run through the unit from rename back to rename on
the default split, which leaves them no time, and take about 880 ps at WC.
Inside the unit, the count flops (``u_count.al_inc_lo_q``) miss the bank
live output (``al_bank_live``) by 583 ps at WC. Flop-to-flop paths pass
(+21 ps at WC), and so does hold.

The FP allocator fails on the same paths: by 990 ps at WC (561 ps at BC)
from ``rn_cnt_tag`` to ``al_cnt``, by 987 ps at WC from ``rn_pick_tid`` to
``al_cand_tag``, and by 639 ps at WC from the count flops
(``u_count.al_inc_bank_q``) to ``al_bank_live``.

Inside the whole small top level the same chains of units meet timing,
because there they share one period with no fixed split.

Gate-level runs on the small build's synthesized netlist, on commits
ce75711 and cb31f1b:

- ``make gatesim-test``: ``rand_init_small`` passes with 8,393 operands
  checked and no error on ce75711, and with 8,303 on cb31f1b.
- ``make gatesim-reset``: every control output is known in each of the 32
  cycles after reset. Without reset the same bench reports unknown outputs
  (``irq``, ready, valid and power outputs), so the check can fail.

Not run
-------

- The large units ``alp_rename`` and ``alp_regfile-fp``, and the large top
  level, which is only synthesized (``make synth``).
- ``make gatesim`` on the netlist of commit ee8d760.
- The FP read arbiter's first layout stopped at pin placement, because its
  3,753 ports did not fit the die edge at every second track. Unit layouts
  now place pins on every track, and every large row above was taken with
  that setting.
- A second round on the units that fail. ``make synth-units`` with the
  split table shows the same paths in unit synthesis (README, table of unit
  synthesis), so the split table needs entries for the chains that run
  through the allocator, the register file and the register cache, or
  those units need registers on them.
- The design rule check of the GDS with a sign-off deck, which the platform
  does not have beyond the router's own check.
