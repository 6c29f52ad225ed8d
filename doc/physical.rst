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

=====================  ==================================================
File                   Contents
=====================  ==================================================
``syn/pnr_top.mk``     Layout settings of a top level
``syn/pnr_unit.mk``    Layout settings of a unit
``syn/alp_top.sdc``    Top-level constraints
``syn/alp_unit.sdc``   Unit constraints
``syn/pnr_corners.tcl`` Worst slack per corner and unrouted nets after
                       the flow's last step
=====================  ==================================================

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

A unit port that connects to another unit shares one period with the unit
on the other side. With 1,250 ps of maximum delay on both sides, each unit
has 1,150 ps after the uncertainty, and the two halves leave 100 ps for the
wire at the top level. A path that passes through a unit from one unit
border to another has no budget in this scheme and fails, so it has to be
registered. A unit port that carries the name of a top-level port keeps
the top-level budget, because the other side is outside the subsystem.
Minimum delays match across a border: a unit holds its outputs for 30 ps
plus the hold uncertainty, and the receiving unit counts on no change
before 50 ps.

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
``make pnr-<run>`` with ``NUM_CORES=2`` and read by ``syn/pnr_table.py``,
and from ``make gatesim``. A whole ``make pnr`` over every run has not been
run. Slacks are in ps at the slow (WC) and fast (BC) corners.
Cells are the placed standard cells without fill, and the area is theirs.
The commit under each row is the one the run was taken on.

=====================  =======  ==========  =====  ========  =======  ========  =======  ===  ========  ===========  =======
Run                    Cells    Area (um2)  Util.  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Unrouted  Equivalence  Commit
=====================  =======  ==========  =====  ========  =======  ========  =======  ===  ========  ===========  =======
alp_top-small          275,884  36,003.2    56.4%  +44.4     +39.0    +1,053.5  +9.6     0    0         pass         ce75711
alp_csr-large          5,024    649.5       57.7%  +882.9    +31.2    +1,016.6  +17.6    0    0         pass         cb31f1b
alp_pwrmgr-large       7,904    971.8       56.6%  -196.0    +42.2    -144.9    +8.4     0    0         pass         cb31f1b
alp_wbuf-fp-large      20,612   2,423.2     61.6%  -1,152.0  +40.7    -624.8    +11.8    0    0         pass         cb31f1b
alp_wbuf-int-large     29,972   3,664.3     63.9%  -1,200.9  +26.1    -637.5    +8.5     0    0         pass         cb31f1b
alp_rdarb-fp-large     22,023   2,647.9     67.4%  -277.0    +25.6    -187.6    +8.8     0    0         pass         cb31f1b
alp_rdarb-int-large    40,491   4,763.9     66.6%  -162.9    +20.6    -130.2    +13.5    0    0         pass         cb31f1b
alp_ckpt-large         71,496   9,463.6     61.2%  -215.5    +41.6    -156.0    +15.2    0    0         pass         cb31f1b
alp_regfile-int-large  132,953  17,548.9    68.6%  -261.2    -218.8   -35.0     -121.5   0    0         pass         b72a211
alp_rcache-int-large   133,516  15,550.9    60.8%  -571.3    +96.5    -301.5    +24.7    0    0         pass         b72a211
alp_alloc-int-large    81,513   9,601.1     62.4%  -983.7    +56.4    -536.1    +15.2    0    0         pass         ee8d760
alp_alloc-fp-large     69,658   8,293.0     61.5%  -989.6    +55.9    -561.4    +14.8    0    0         pass         ee8d760
alp_rcache-fp-large    67,078   7,477.0     58.9%  -362.5    +55.2    -162.8    +14.5    0    0         pass         ee8d760
alp_top-small          278,257  36,291.0    55.7%  +162.1    +37.1    +1,081.5  +9.0     0    0         pass         ee8d760
=====================  =======  ==========  =====  ========  =======  ========  =======  ===  ========  ===========  =======

The small top level passes at both corners. Its worst setup path runs from
the operand tag input ``op_int_tag`` to the read arbiter's cache flop
``u_rdarb_int.ra_cache_r1_q``, and its worst hold path is in the power
manager's acknowledge synchronizer.

The small top level passes again on commit ee8d760, with the allocator,
checkpoint and power manager timing changes. Its worst setup path at WC
runs from the operand valid input ``op_int_valid`` to the read arbiter's
queue flop ``u_rdarb_int.ra_queue_r1_q``, and its worst hold path is again
in the power manager's acknowledge synchronizer.

The power manager fails setup by 196 ps on a path that runs through the unit
from one border to another, from the writeback buffer's write enables
(``wb_fp_wr_en``) to the bank clock enables of the register file
(``pm_fp_bank_clk_en``). The unit budget has no room for such a path, so
the clock enable must be registered in the unit, or taken from a register
that the writeback buffer already has.

The writeback buffers fail setup by 1,152 ps (FP) and 1,201 ps (integer) on
paths of the same kind, from the allocator's free tags (``al_free_tag``) to
the array write data (``wb_wr_data``).

The FP read arbiter fails setup by 277 ps from the array read data
(``rf_rd_data``) to the register cache fill data (``ra_fill_data``), a path
through the unit from the register file to the register cache.

The integer read arbiter fails setup by 163 ps from the operand tags
(``op_tag``) to the write queue lookup tags (``ra_wq_tag``). Note that the
arbiter's ``op_tag`` is wired to the top-level port ``op_int_tag`` under
another name, so the unit constraints give it the unit border budget and
not the top-level one. Matching ports by name misses such ports, and the
constraint has to list them by unit.

The checkpoint unit fails setup by 216 ps from the rename thread
(``rn_ck_tid``) to the checkpoint-available output (``ck_avail_valid``), a
path through the unit from rename back to rename.

Rows on commit b72a211 and later are timed with the per-net border split
times of the unit constraints. The rows above them used one split of
1,250 ps on every border.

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

Synthesis of the other large units against the unit constraints already
shows paths of the same kind, which will fail in layout until they are
registered (worst path by the layout estimate, from ``pnr-synth-<run>`` on
commit ce75711, whose units other than the allocator and register cache are
unchanged in cb31f1b):

===================  ========  ===================  ==================  ==================
Unit                 Cells     Estimate slack (ps)  From                To
===================  ========  ===================  ==================  ==================
alp_rcache-fp        53,731    -394                 ``ra_rc_tag``       ``rc_data``
alp_rcache-int       105,091   -511                 ``ra_rc_tag``       ``rc_data``
===================  ========  ===================  ==================  ==================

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
- The FP read arbiter's first layout stopped at pin placement, because its
  3,753 ports did not fit the die edge at every second track. The unit
  layout now places pins on every track, and the row above is from the
  second run. The rows of ``alp_csr``, ``alp_pwrmgr`` and the FP
  ``alp_wbuf`` were taken before that setting.
- The design rule check of the GDS with a sign-off deck, which the platform
  does not have beyond the router's own check.
