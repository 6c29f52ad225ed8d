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
