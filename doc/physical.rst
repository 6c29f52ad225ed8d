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

``make pnr`` runs the border check and then every layout in one call: the
small top level first, then the large units from the largest down.
``PNR_JOBS`` sets how many runs go at once (one by default), and each run's
output goes to ``$(OUT)/pnr/log/<run>.log``. ``PNR_RUN`` selects runs, for example
``make pnr PNR_RUN=alp_csr-small`` or ``PNR_RUN=alp_top-small``. A run is
named by its top module and build, with ``-int`` or ``-fp`` for the two
instances of a class unit (``alp_alloc-int-large``). Each run has three
steps, which can also be called alone as ``pnr-synth-<run>``,
``pnr-layout-<run>`` and ``pnr-eq-<run>``:

- Synthesis against the run's constraints at the slow corner. A top-level
  run keeps every unit as a module with its own ports, and a register file
  run keeps its bank arrays (``alp_ram_2r2w``) in the same way. Each kept
  module is built where it stands, with the times of the whole design, and
  no logic crosses its ports.
- Floorplan, placement, clock tree, routing and finishing with the stock
  flow scripts, timed at the slow (WC) and fast (BC) corners. A netlist with
  kept modules is laid out with its hierarchy, and buffers, clock trees and
  new logic stay on one side of every kept port, so the routed netlist has
  the same modules and ports.
- Equivalence proofs of the routed netlist against the RTL, one per kept
  module and one for the rest (Equivalence). Each claims that the netlist
  acts as the RTL after a reset held for ``EQ_RESET_CYCLES`` cycles (8 by
  default), as the gate-level tests start (``EQ_RESET``, ``rst_n: 0`` by
  default). A module without the reset (the RAM wrapper) is claimed from
  every power-up, and ``EQ_RESET=`` claims every module from every power-up.

A failing border check or run does not stop the call. ``syn/pnr_table.py``
then writes ``$(OUT)/pnr/table.txt``: the commit of the tree (marked when it
has local changes), the border check result of each build, and one row per
run, followed by one line per equivalence proof with its result, wall time
and peak memory. A run passes with no negative setup, hold, recovery or
removal slack at either corner, no router DRC violation, no unrouted net and
every one of its equivalence proofs passing. The script fails when the
border report, a run's report, or a figure in one of them is missing or
cannot be read, so a run that stopped early shows as ``NOREPORT``, and
``make pnr`` fails when any row fails. Each run's folder is removed when its
synthesis starts, so no row can come from an earlier call. Which tool runs each step is listed in ``tools/README.rst``.

Configuration
-------------

=======================  ===================================================================
File                     Contents
=======================  ===================================================================
``syn/pnr_top.mk``       Layout settings of a top level
``syn/pnr_unit.mk``      Layout settings of a unit
``syn/alp_top.sdc``      Top-level constraints
``syn/alp_unit.sdc``     Unit constraints, port classes and split rows of the borders
``syn/pnr_borders.tcl``  Timing report of every unit port of a top level with the units kept
``syn/pnr_borders.py``   Border rule, split and hold times of every net between units
``syn/pnr_reset.tcl``    Layout step before clock tree synthesis that times the reset
``syn/pnr_corners.tcl``  Slack, clock skew, and the reset's recovery and removal slack per
                         corner, and unrouted nets of the final layout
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

Unit borders
~~~~~~~~~~~~

Every net between two units leaves a flop of its driver or ends in flops of
its receivers, so that no path runs logic in two units. There are two named
exceptions, whose ports are listed in ``syn/alp_unit.sdc`` (``operand_chain``
and ``offer_take``):

- The R0 operand chain, in which the operand tag from the issue side passes
  straight through the read arbiter to the register cache and the write
  queue, and their hit bits and data come back into the arbiter's grant and
  R1 data flops in the same cycle.
- The RN1 offer and take handshake. The allocators' candidate valid bits
  (``al_int_cand_valid``, ``al_fp_cand_valid``) steer rename's stall in
  RN1, and rename's pick valid, need and take (``rn_pick_valid``,
  ``rn_pick_int_need``, ``rn_pick_fp_need``, ``rn_pick_take``) and the
  checkpoint reserve (``rn_ck_reserve``) end in the allocators' hold flops
  and the checkpoint unit's live flops in the same cycle. Full-rate rename
  needs the whole loop in one cycle, because a registered take would offer
  a candidate twice or withhold every offer for a cycle.

The allocators' written bits (``al_int_written``, ``al_fp_written``) leave
the written flops, into which the allocation's clear goes straight from
rename's events, and they are listed with the nets that leave a flop. They
are no exception. The shortfall (``al_int_short``, ``al_fp_short``) is
registered in the allocator as well, and the power manager reads it
straight from the port.

A net between two units shares one period between its driver and its
receivers. It has a split time t: the driving unit gets an output delay of
2,500 ps less t and each receiving unit an input delay of t, so the two
sides add up to the period on every border by construction. The split is
set by rule from what drives and loads the net:

==================================  ======  ===========  =============
Net                                 t (ps)  Driver (ps)  Receiver (ps)
==================================  ======  ===========  =============
Leaves a flop of the driver         700     600          1,700
Ends in flops of every receiver     2,150   2,050        250
Both                                1,250   1,150        1,150
Operand chain                       by row
==================================  ======  ===========  =============

The driver and receiver columns give the time left on each side after the
100 ps of setup uncertainty. A flop-driven net needs only the clock to
output delay and port buffers in its driver, and a flop-ending net only port
buffers, an enable or reset select and the setup time in its receiver.
``syn/alp_unit.sdc`` lists the ports of each class by unit (``from_flop``
and ``to_flop``). Only the ports of the two exceptions have rows of their
own, each with its reason. The operand chain:

==============================================  =======  =================================================
Ports                                           t (ps)   Reason
==============================================  =======  =================================================
``ra_rc_tag`` (read arbiter to register cache)  800      operand tag wired through from the top-level port
``ra_wq_tag`` (read arbiter to write queue)     850      operand tag wired through from the top-level port
``wb_wq_hit``                                   1,400    queue lookup, then the grant
``rc_hit``                                      1,450    cache lookup, the longest step, then the grant
``rc_data``, ``wb_wq_data``                     2,000    lookup data into the R1 data flops after a
                                                         four-way select
==============================================  =======  =================================================

The offer and take handshake:

================================================  =======  ====================================================
Ports                                             t (ps)   Reason
================================================  =======  ====================================================
``rn_pick_valid`` (rename to allocators)          800      RN1 valid after rename's flops through a few gates,
                                                           then the offer valid
``al_cand_valid`` (allocator to rename)           1,350    offer valid from the bank states through the
                                                           picker's bank order, then rename's stall
``rn_pick_int_need``, ``rn_pick_fp_need``         1,350    RN1 candidate need after rename's flops, then the
                                                           allocator's shortfall flops
``rn_pick_take`` (rename to allocators)           1,750    RN1 stall from the offer valid bits, into the hold
                                                           flops through a select
``rn_ck_reserve`` (rename to checkpoint unit)     1,800    RN1 stall, into the live and age flops after the
                                                           reservation decode
================================================  =======  ====================================================

A unit port wired to a top-level port keeps the top-level budget, because
its other side is outside the subsystem. Ports that carry the top-level
name are found by name. Ports wired to a top-level port under another
name are listed by unit in the constraint file (``top_level_aliases``),
for example the read arbiter's ``op_tag`` (``op_int_tag``) and the
writeback buffer's ``wb_tag`` (``wb_int_tag``). The top level has no logic
between two units, so every receiver forms its own accepted writeback
valid bits from the top-level valid bits and the writeback buffer's ready.

A net between units that is also a top-level output keeps its border split
on both sides. The driving unit gets the tighter of the two output delays,
which is the split's for every net that leaves a flop, and each receiving
unit gets the split as its input delay, in place of the 500 ps of a
top-level input. These nets all leave a flop of the driver:

==================  ================  =========================================  ======  ===========  =============
Top-level port      Driver port       Receiver ports                             t (ps)  Driver (ps)  Receiver (ps)
==================  ================  =========================================  ======  ===========  =============
``wb_int_ready``,   ``alp_wbuf``      ``wb_ready`` (both allocators, both read   700     600          1,700
``wb_fp_ready``     ``wb_ready``      arbiters), ``wb_int_ready`` and
                                      ``wb_fp_ready`` (rename, power manager)
``pw_int_iso``,     ``alp_pwrmgr``    ``pm_iso`` (register file)                 700     600          1,700
``pw_fp_iso``       ``pw_int_iso``,
                    ``pw_fp_iso``
==================  ================  =========================================  ======  ===========  =============

The driver and receiver columns give the time left on each side after the
setup uncertainty, as in the table above. The 600 ps of the driver is less
than the 1,900 ps that the top-level output delay alone would leave.

Minimum delays match across a border in the same way. Each net has a hold
time m. The driving unit holds its output until m after the edge (an output
minimum delay of the 20 ps hold uncertainty less m), and the receiving unit
counts on no change before m (an input minimum delay of m). Every border
takes the default of 50 ps. The register file writes its banks from its own
write register on the ungated clock, so the late clock of the bank-gated
array flops is met inside the unit and not at the writeback buffer's
border.

The timing exceptions are the reset and the power switch acknowledges.
The acknowledges have no timing relation to the clock and pass a two-flop
synchronizer. The reset is asserted asynchronously and released on the
core clock, so its release must meet recovery and removal at every flop.
Its false path holds only for synthesis and placement:

- Synthesis (``make synth``, ``make synth-units`` and the synthesis step of
  ``make pnr``) does not time the reset at all.
- The layout keeps the false path through placement, where the reset's
  buffer tree is built and the clocks are still ideal. ``syn/pnr_reset.tcl``
  takes it back before clock tree synthesis, so the repairs after clock tree synthesis and
  after global routing meet recovery and removal on the built clock tree.
- ``syn/pnr_corners.tcl`` writes the worst recovery and removal slack of the
  paths from ``rst_n`` at each corner. A corner with no such path writes
  nothing, and the run then fails in the table.

The reset takes the input delays of the other ports, at the top level and
in a unit.

Border check
~~~~~~~~~~~~

``make pnr-borders`` (run first by ``make pnr``) judges the nets from the
synthesizer's netlist and the timing tool's own reports. Each build's top
level is synthesized with the units kept as modules against
``syn/alp_top.sdc`` (``$(OUT)/borders/<build>/``), and the timing tool
links that netlist with its hierarchy and writes ``ports.rpt`` with
``syn/pnr_borders.tcl``: a line for every unit pin with the kind of its
top-level net, and for every unit input that another unit drives, the cell
that drives it and the worst path through the pin. A buffer or inverter
that synthesis put at the top level between two units is followed back to
the driving unit and counts for neither side. ``syn/pnr_borders.py`` then
reads the report:

- The driver leaves a flop when the path starts at a flop of the driving
  unit and passes only buffers and inverters of that unit up to the pin.
- The receiver takes the net into its flops when the path ends at a flop or
  clock gate of the receiving unit, after at most one gate other than
  buffers and inverters (an enable or reset select), without leaving the
  unit. Two gates are allowed when the one that drives the flop is fed by
  that flop's own output within two levels, that is, when synthesis split
  the flop's enable (hold) mux into two cells: for each judged path the
  report lists the cells that its endpoint flop feeds (``HOLD_GATES``).
  On commit 110e1af this decided one net of the large build,
  ``u_alloc_fp/al_cand_tag > u_rename/al_fp_cand_tag``, whose bit 53
  reached the enabled RN2 candidate flop through an AND2 and an AOI21 that
  held the flop's value. On the present tree it decides no net that does
  not already leave a flop.
- A net breaks the rule when, for some receiver, neither holds. It fails
  the check unless its driver and receiver ports are both listed as ports
  of an exception. An input with no timed path through it (a constant or an
  unread bit) keeps the rule.
- A port listed under ``from_flop`` or ``to_flop`` must be of that class,
  a net that is of one class only must be listed, and both sides of every
  net must take the same split and hold times.
- A unit input that another unit drives is judged as above even when its
  net also reaches a top-level output, through top-level buffers or not. It
  must then take a split from the tables on both sides, and it must not be
  listed in ``top_level_aliases``.
- A unit port on a net with a top-level port, or driven by top-level logic,
  must carry a top-level name or be listed in ``top_level_aliases``. For a
  unit input driven by top-level logic, the report lists the unit outputs
  that feed that logic (``GLUE_SOURCES``), searched back through top-level
  cells, and the check fails on any of them, because such logic belongs to
  neither side of a border.
- A port listed in a table that no unit of either build has, a missing
  report and a line of a report that is not parsed fail the check.

The check prints one line per failing net and one per exception net (driver
port and receiver port), the path of each net that breaks the rule, and a
``PASS`` or ``FAIL`` line per build. It judges each receiver on the worst
path through the pin, so a second path from the same pin with more gates
and less delay is not seen. Before layout, synthesis places few buffers,
which keeps the gate count of each path close to the logic of the RTL.

Equivalence
-----------

A routed netlist is proved against the RTL by ``tools/eq_proofs.py``, one
proof for every kept module and one for the rest. The run's top is proved
with its kept modules as black boxes, so the proof covers the logic and
wiring between them. Each kept module of the netlist is proved against its
RTL module with the parameters of its instance (``IS_FP`` for the class
units, the bank size for the bank arrays). A unit run without kept modules
has one proof. Each proof is in ``eq/<module>`` of the run folder with its
job, log, ``result.txt`` and ``measure.txt`` (wall time and peak memory),
and has the wall budget ``EQ_BUDGET_S`` (7,200 s). Only exit 0 passes, and
a proof with no answer fails its run. ``EQ_JOBS`` proofs of a run go at once. The stage files of the run's synthesis guide only the proof of the run's top, which they describe; the proofs of kept modules run without them, because with them the routed bank arrays found no register relation. Where the RTL of a module leaves a
value open (an x, such as a read past the last entry of a 36- or 40-entry
bank array), the proof lets the netlist take any value there
(the RTL's x is taken as a don't-care), and its pass line says so. Elsewhere the netlist
must agree whatever value an x takes.

The claim is from reset because synthesis removes or merges registers that
are constant, or equal to one another, from reset on (59 and 25 of them in
the small build's rename unit), and a claim from every power-up cannot pair
those. Every proof line of the table says whether it is from reset or from
power-up. The calls below on 98663f2, c2c0726 and earlier were made with
the claim from every power-up, as their text says.

The layout leaves some unit ports open where the logic behind them was
removed. A kept module whose netlist never reads an input bit (the integer
register cache's fill inputs, the low tag bits that the power manager does
not decode) can have that bit's net left without a driver in the parent, and
an output bit that no logic needs (the low bits of ``al_group_cap``, which
the power manager drops) can lose its driver inside the module. The proofs
would then compare a net with no source. We cut such bits, and only where
the other proofs make the cut sound:

- An input bit that no netlist instance of a box reads is taken off the box
  in the parent's proof, on both sides. The module's own proof keeps the bit
  as a free input, so it shows that the RTL module's outputs do not depend
  on it either.
- An output bit that the module's netlist never drives is taken off the
  module's proof only where the parent's netlist reads its net nowhere but
  at cut input bits. The parent's proof then shows that no compared point of
  either design depends on the bit.

Each proof folder lists its cut bits with their reason in ``cut.txt``, and
the table of ``make pnr`` gives their number per proof. A cut holds only
together with the passing of every proof of the run. A fault that removes
the reading of an input cannot hide behind a cut, because the module's own
proof then fails on the RTL's dependence on it.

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
  It then reads every register from 0x000 to 0x03C and the 19 event
  counters, and checks that ``PRDATA``, ``PREADY`` and ``PSLVERR`` are known
  in each access phase. Each read counts as one more output check. The same
  bench then runs with ``+no_reset`` and must report unknown outputs.
- ``make gatesim-faults`` shows that both checks can fail. Each row of
  ``dv/gate/faults.tsv`` is a deliberate test bug, which
  ``dv/gate/plant_fault.py`` applies to its own copy of the netlist, and
  the row's check must fail on that copy for the row's reason: unknown
  outputs after reset, or an operand whose data differ from the reference
  model's. The netlist itself is never changed.

``make gatesim`` runs all three. The register reads were added because a
register that keeps an unknown value through reset, such as a capacity
floor or a policy enable, steers no output within the 32 cycles. With the
reset of a bit of ``FLOOR_INT`` or of ``CTRL``'s gating enable tied off on a
copy of the netlist, the output checks alone passed.

The test that ``make gatesim-test`` runs (``GATE_TEST``) is the list's
``rand_init_small`` (seed 15, 3,000 cycles of traffic, one thread, an
output credit of 15), run with the list's options for random initial
values (``+verilator+rand+reset+2``). The harness checks
every operand it is delivered against the reference model, and no option
turns that check off. The test is built without the bound checkers, which
name RTL signals.

The figures below come from one call of ``make gatesim`` on the netlist of
commit a0fcd27, the small top level with its units kept, as synthesized by
``SYNTH_THREADS=2 make pnr-synth-alp_top-small`` (72 s) alone, without a
layout. It has 256,533 cells and 38,532 registers. Every target passes.
The call took 84 s of wall time, with the testbench builds at two threads
beside other jobs on the machine (a load of about 13).

=====================================  ==================  =============================================
Run                                    Result              Figures
=====================================  ==================  =============================================
``make gatesim-reset``                 pass                675 of 675 output checks known after reset
                                                           (640 over 32 cycles, 35 register reads)
``make gatesim-reset``, ``+no_reset``  fails, as required  481 of 675 output checks unknown
``make gatesim-test``                  pass                ``rand_init_small``: 8,209 operands checked
                                                           over 3,514 cycles, no error
``make gatesim-faults``                pass                G1, G2 and G3 caught (below)
=====================================  ==================  =============================================

On the netlist of the layout call on commit 37fc9a8 (241,559 cells and
37,695 registers), before the register reads and the planted faults, both
targets passed with 640 of 640 output checks known after reset, 448 unknown
without reset, and 8,325 operands checked over 3,523 cycles.

Run alone, ``make gatesim-reset`` took 6 s for both runs, ``make gatesim-test``
33 s, most of it the testbench build, and ``make gatesim-faults`` 28 s for
G1 and G2. The 3,514 cycles are the reset, the 3,000 cycles of traffic and
the drain.

==  ======  ==============================================  ==================================================
Id  Check   Fault on the copy                               Result
==  ======  ==============================================  ==================================================
G1  reset   power manager, integer bank 2, state bit 3      96 of 675 checks unknown: ``pw_int_switch_en`` and
            (``state_q[3]``) with its set pin tied          ``pw_int_iso`` in 31 cycles, ``pw_int_ret`` in 30,
            inactive                                        reads of ``BANK_STATE_INT`` and three counters
G2  test    integer read arbiter, the cell that drives      first error in cycle 29, integer operand 0 with
            ``op_data[5]`` turned into its dual (OAI22x1    bit 5 wrong
            into AOI22x1)
G3  reset   control block, bit 1 of ``FLOOR_INT``           4 of 675 checks unknown, all reads: ``FLOOR_INT``
            (``cs_floor_q[1]``) with its set pin tied       and the counters of gated and retained integer
            inactive                                        bank-cycles and of wakes
==  ======  ==============================================  ==================================================

The checks judge the outputs and the register reads, not each flop. A flop
whose reset is lost but whose next value in reset comes from reset state is
known when reset ends, so neither run sees it. With the reset pin of
integer bank 2's switch enable tied inactive on a copy, ``make
gatesim-reset`` passed (``dv/known_failures.txt``).

Synthesis per unit and of the top level
---------------------------------------

``make synth`` and ``make synth-units`` pass a run when its slack by the
synthesizer's estimate of the layout is not negative. The slack with ideal
clocks is printed beside it, and the table lists every negative one again
with its path. ``make synth SYNTH_THREADS=4`` and ``make -j2 synth-units
SYNTH_THREADS=2``, both on the RTL of commit e176f3c, pass every run:

=====  =======  =============  =================  =====================================================
Build  Cells    Estimate (ps)  Ideal clocks (ps)  Worst path with ideal clocks
=====  =======  =============  =================  =====================================================
large  661,394  +6.2           -100.7             ``wb_int_tag`` through the power manager's gating
                                                  decision to a bank's ``pm_iso`` flop
small  242,380  +6.6           +93.3              the FP allocator's count flops to the integer
                                                  allocator's awaiting flops
=====  =======  =============  =================  =====================================================

Every unit of both builds meets the period by the estimate, the lowest
being the large write buffer (+1.1 ps) and the large FP read arbiter
(+1.4 ps). One unit run is negative with ideal clocks: the large power
manager, -35.5 ps (``cs_ret_idle`` through the retention decision to a
bank's write gate flop). The small power manager gives +62.2 / +60.8 ps
and the large rename unit +22.6 / +3.9 ps. On the RTL of 8f01b8b, before a
shortfall wake could take back a bank closing for retention, the large top
level gave -178.6 / +7.2 ps with its worst path inside the second rename
stage, and the power manager -35.1 / +5.5 ps large and -5.1 / +2.8 ps small.
The unit table is in README.md.

Border check of every net between units
---------------------------------------

``make pnr-borders`` passes both builds with no failing net, last in the
call on e39dea1. The operand chain and the offer and take handshake of the
first rename stage are the only nets between units that run logic on both
sides, each with its rows in ``syn/alp_unit.sdc``. The check now judges
these nets, which it only had to find listed before:

- ``wb_ready`` of each writeback buffer into ``wb_ready`` of its allocator
  and read arbiter and into ``wb_int_ready`` or ``wb_fp_ready`` of rename
  and the power manager (four receivers per class, both builds)
- ``pw_int_iso`` and ``pw_fp_iso`` of the power manager into ``pm_iso`` of
  each register file (8 bits per file in the large build, 4 in the small)

The new ``ck_thread_live`` of the checkpoint unit (32 bits in the large
build, 8 in the small) is judged as well, into rename, both allocators,
both register caches and both read arbiters, and so is the further offer
``ck_avail_more`` into rename. Every one of these leaves a flop.

The earlier check passed both builds on commit 7700036, while the present
check fails that RTL with 12 failing lines per build. The accepted writeback
valid bits of the top level were top-level logic fed by ``wb_ready`` into
rename, both allocators, both read arbiters and the power manager, and
``pm_iso`` was driven by the power manager but kept the top-level budget
as an alias.

The units whose inputs take the writeback ready at 700 ps, and the power
manager, whose isolation outputs now have an output delay of 1,800 ps, were
laid out alone on commit 9f2fcdd, each with ``make pnr-alp_rdarb-fp-large``,
``make pnr-alp_rdarb-int-large`` and ``make pnr-alp_pwrmgr-large`` at
``NUM_CORES=2``, and read by ``syn/pnr_table.py``. Slacks are in ps.

=====================  ======  ==========  ========  =======  ========  =======  ===  ========  ===========
Run                    Cells   Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Unrouted  Equivalence
=====================  ======  ==========  ========  =======  ========  =======  ===  ========  ===========
alp_rdarb-fp-large     16,210  1,856.4     +13.3     +32.2    +110.1    +9.8     0    0         pass
alp_rdarb-int-large    39,028  4,395.0     +38.4     +44.3    +125.5    +12.3    0    0         pass
alp_pwrmgr-large       10,908  1,290.1     +192.6    +36.3    +232.7    +5.9     0    0         pass
=====================  ======  ==========  ========  =======  ========  =======  ===  ========  ===========

The worst setup path of both read arbiters at WC is the operand tag wired
through to the cache (``op_tag`` to ``ra_rc_tag``). The paths from
``wb_ready`` keep 1,259.2 ps (FP) and 1,109.7 ps (integer) at WC, and the
power manager's ``pw_int_iso`` and ``pw_fp_iso`` keep at least 331.7 ps of their
600 ps. The other units were not laid out on this commit.

Reset recovery and removal
--------------------------

The reset has been timed in the layout since commit 8340d32. The call
``make pnr PNR_RUN="alp_csr-small alp_pwrmgr-small alp_rdarb-int-small"
NUM_CORES=2 SYNTH_THREADS=2 EQ_BUDGET_S=900`` on commit 4e00b00 passes on all
three runs, with the border check passing on both builds. The same three
runs were then laid out again with the false path kept through the whole
layout (``make pnr-<run> PRE_CTS_TCL=``, with ``OUT`` in a separate folder),
which is how every layout before 8340d32 was made, and read with the same
corner script. Slacks are in ps (false path kept / reset timed):

===================  ==================  ===============  ===================  ===============
Run                  Recovery WC         Removal WC       Recovery BC          Removal BC
===================  ==================  ===============  ===================  ===============
alp_csr-small        +828.7 / +674.6     -12.9 / +73.3    +1,012.2 / +935.1    -2.9 / +37.9
alp_pwrmgr-small     +909.3 / +828.0     +21.1 / +84.5    +1,040.9 / +999.6    +14.5 / +47.6
alp_rdarb-int-small  +1,079.9 / +894.1   -75.2 / +89.9    +1,126.0 / +1,037.3  -36.0 / +42.7
===================  ==================  ===============  ===================  ===============

Recovery keeps at least 674 ps at WC, so removal is the tight check. The
release can reach a flop 50 ps after the edge plus the delay of the reset
buffers, while the flop's clock comes through the clock tree, and the check
adds the 20 ps of hold uncertainty and the flop's removal time (49 and
57 ps at WC on the two worst paths). In the read arbiter with the false
path kept, one input buffer (45 ps at WC) drove the worst flop, whose clock
arrived after about 104 ps, so removal missed by 75.2 ps. The hold repair
had put 244 to 2,906 buffers into the data paths of these runs, whose
inputs have the same 50 ps minimum delay, but with the false path kept it
never saw the reset. With the reset timed, it put buffers into the reset
tree as well (three at the head of the control block's), the hold buffers
of the runs went up by 1 to 34, and setup and hold slack stayed within 1 ps
of the runs with the false path kept.

The calls on 98663f2 and c2c0726 below are the first to time the reset in every run.
The call on e176f3c kept the false path through the whole layout and did
not report recovery or removal, so its rows do not show that the reset
meets them.

Results of the calls on 41ebcae, 6094da4 and e39dea1
-----------------------------------------------------

The layouts of this RTL come from three calls. ``make pnr PNR_JOBS=3
NUM_CORES=2 EQ_BUDGET_S=1800 EQ_JOBS=2`` on commit 41ebcae took 42 minutes
of wall time, beside a ``make test`` run. The border check passed on both
builds with no failing net, and 14 of the 15 runs passed. The large rename
unit missed setup at WC by 1.8 ps, from the allocator's candidate valid
bits (``al_fp_cand_valid``) through the take into the output credit adders
(``credit_q``), with about 580 ps of the hold repair's buffers on the
path. Slacks are in ps at the slow (WC)
and fast (BC) corners, from the call's table (``syn/pnr_table.py``):

=====================  =======  ==========  =====  ========  =======  ========  =======  =====================  ===  ========  ===========  ======
Run                    Cells    Area (um2)  Util.  Setup WC  Hold WC  Setup BC  Hold BC  Recovery / removal WC  DRC  Unrouted  Equivalence  Result
=====================  =======  ==========  =====  ========  =======  ========  =======  =====================  ===  ========  ===========  ======
alp_top-small          318,222  41,828.9    55.4   +238.5    +46.8    +1,107.0  +11.2    +749.7 / +284.9        0    0         pass         pass
alp_rcache-int-large   166,555  19,236.7    58.9   +40.8     +67.9    +299.6    +29.3    +252.7 / +144.5        0    0         pass         pass
alp_regfile-int-large  104,202  14,909.8    57.6   +109.1    +49.2    +209.4    +21.9    +550.0 / +208.4        0    0         pass         pass
alp_regfile-fp-large   92,925   13,273.0    57.7   +109.1    +43.9    +208.2    +22.2    +380.2 / +197.4        0    0         pass         pass
alp_rename-large       152,338  17,089.1    62.8   -1.8      +57.5    +181.2    +15.2    +318.9 / +125.9        0    0         pass         fail
alp_alloc-int-large    75,269   8,623.4     55.9   +37.8     +42.6    +251.4    +6.3     +266.0 / +134.6        0    0         pass         pass
alp_rcache-fp-large    87,184   10,159.9    56.3   +48.1     +44.5    +202.8    +11.2    +511.2 / +128.6        0    0         pass         pass
alp_alloc-fp-large     65,761   7,531.2     55.8   +53.3     +42.1    +250.8    +7.4     +360.3 / +179.4        0    0         pass         pass
alp_ckpt-large         77,328   10,501.8    59.6   +105.2    +61.6    +215.9    +20.3    +468.8 / +86.5         0    0         pass         pass
alp_rdarb-int-large    39,247   4,443.9     76.0   +49.1     +36.4    +131.1    +5.9     +565.0 / +54.0         0    0         pass         pass
alp_wbuf-int-large     26,964   3,272.4     62.3   +92.6     +40.6    +282.2    +16.0    +1,034.6 / +81.7       0    0         pass         pass
alp_wbuf-fp-large      18,189   2,172.0     60.9   +108.3    +37.8    +289.9    +13.8    +1,000.5 / +48.1       0    0         pass         pass
alp_rdarb-fp-large     15,336   1,800.2     70.5   +57.0     +30.8    +132.3    +9.8     +988.1 / +72.3         0    0         pass         pass
alp_pwrmgr-large       11,448   1,354.4     56.6   +184.7    +34.3    +229.0    +8.5     +698.5 / +37.4         0    0         pass         pass
alp_csr-large          5,253    687.9       57.2   +191.0    +25.3    +228.6    +14.3    +581.4 / +71.2         0    0         pass         pass
=====================  =======  ==========  =====  ========  =======  ========  =======  =====================  ===  ========  ===========  ======

Commit 6094da4 forms the credit count with and without a take and lets the
take select at the end. ``make pnr PNR_RUN="alp_rename-large alp_top-small"
PNR_JOBS=2 NUM_CORES=3 EQ_BUDGET_S=1800 EQ_JOBS=2`` on it laid out again the
two runs that hold the rename unit, and both pass with every proof:

================  =======  ==========  =====  ========  =======  ========  =======  =====================  ===  ========  ===========  ======
Run               Cells    Area (um2)  Util.  Setup WC  Hold WC  Setup BC  Hold BC  Recovery / removal WC  DRC  Unrouted  Equivalence  Result
================  =======  ==========  =====  ========  =======  ========  =======  =====================  ===  ========  ===========  ======
alp_rename-large  149,347  16,731.0    61.6   +62.1     +56.9    +187.9    +14.7    +287.5 / +120.8        0    0         pass         pass
alp_top-small     318,910  42,030.7    55.6   +287.3    +44.7    +1,067.4  +9.4     +761.0 / +196.6        0    0         pass         pass
================  =======  ==========  =====  ========  =======  ========  =======  =====================  ===  ========  ===========  ======

``make gatesim`` on that call's small netlist failed its reset run, with 5
of 675 checks unknown, all reads of counters 14 to 18 (gated, retained and
waking bank-cycles). With four banks the allocator forms its spare figures
for every need and the need selects one, and after reset the select read
rename's need flops, which have no reset, while no group was valid. Commit
e39dea1 takes the figure of need zero when no group is valid, which every
figure equals then, so the result is unchanged, and the change lies in the
four-bank branch only. ``make pnr PNR_RUN="alp_top-small" NUM_CORES=6
EQ_BUDGET_S=1800 EQ_JOBS=3`` on e39dea1 laid out the small top level again:

=============  =======  ==========  =====  ========  =======  ========  =======  =====================  ===  ========  ===========  ======
Run            Cells    Area (um2)  Util.  Setup WC  Hold WC  Setup BC  Hold BC  Recovery / removal WC  DRC  Unrouted  Equivalence  Result
=============  =======  ==========  =====  ========  =======  ========  =======  =====================  ===  ========  ===========  ======
alp_top-small  317,062  41,828.7    55.3   +138.3    +37.4    +1,083.1  +11.5    +698.6 / +239.3        0    0         pass         pass
=============  =======  ==========  =====  ========  =======  ========  =======  =====================  ===  ========  ===========  ======

All 23 proofs of this call pass.

``make gatesim`` on the small netlist of the call on e39dea1 passes: the
reset run from X with 675 of 675 checks known (640 output checks over 32
cycles and 35 register reads), the run without reset with 481 of 675
unknown, ``rand_init_small`` with its operands checked against the
reference model, and the three planted faults of ``dv/gate/faults.tsv`` each
caught. A full call on e39dea1 was started as well and failed when the
disk filled with the results of earlier calls (the router could not write
the netlist of the large integer register file), so no single call covers
the whole tree.

The RTL of the other 13 large units is the same in 41ebcae and e39dea1,
except for the allocator's four-bank branch, which the large build does not
elaborate (its large integer class synthesizes to the same 63,018 cells
and area on both commits), so their rows of the first call stand for this
RTL. The border check passed in all three calls. All 53 proofs of the first
call pass, 37 from reset and the 16 bank arrays from every power-up, the
longest being the large integer cache (202 s) and the largest in memory the
large rename unit (3.9 GB).

Results of the call on 182eaa4
------------------------------

``make pnr PNR_JOBS=3 NUM_CORES=2 EQ_BUDGET_S=1800 EQ_JOBS=2`` on commit
182eaa4 took 37 minutes of wall time and passed in full, the first call to
do so since e176f3c. The border check passed on both builds, with no
failing net. Every run routed every net with no router DRC violation and
met setup, hold, recovery and removal at both corners. The tightest setup
slacks at WC are the large rename unit (+24.6 ps) and the integer register
cache (+37.8 ps), and the tightest hold slack is the small top level at BC
(+8.9 ps). The rename unit changed on this commit (the turn on contested
checkpoints, checked against the offer depth of the checkpoint unit), and
the register cache and the allocators on f084dfc (shared function files),
whose netlists come out as before. The full table is in README.md.

All 53 proofs pass. 37 claim equality from reset, the default of
``EQ_RESET``, and the 16 bank arrays behind the RAM wrapper, which has no
reset, from every power-up. The small top level's rename unit, which had
found no register relation from every power-up in the calls on 98663f2 and
c2c0726, passes from reset in 218 s (the longest proof), and the largest
proof takes 4.1 GB (the large rename unit, 123 s).

``make gatesim GATE_NETLIST=<the call's small netlist>`` passes every check
on the synthesized netlist of this call: 675 output checks known over 32
cycles and 35 register reads after reset from X, unknown outputs reported
without reset, ``rand_init_small`` with its operands checked, and the three
planted faults G1 to G3 caught.

``make synth SYNTH_THREADS=4`` on the same RTL passes both builds on the
estimate:

=====  =======  =============  =================  =====================================================
Build  Cells    Estimate (ps)  Ideal clocks (ps)  Worst path with ideal clocks
=====  =======  =============  =================  =====================================================
large  677,916  +23.2          -202.1             the integer allocator's held flags through the offer
                                                  and take handshake to the checkpoint unit's
                                                  per-thread live flops
small  247,653  +2.4           +119.9             ``op_int_tag`` to the integer read arbiter's bypass
                                                  flops
=====  =======  =============  =================  =====================================================

The large worst path on ideal clocks runs through the offer and take
handshake, one of the two chains that the border rule lets cross units.

Results of the calls on 98663f2 and c2c0726
-------------------------------------------

``make pnr PNR_JOBS=3 NUM_CORES=2 EQ_BUDGET_S=900 EQ_JOBS=2`` on commit
98663f2 took 32 minutes of wall time. The border check passed on both
builds. Every run routed every net with no router DRC violation, met hold
at both corners and met recovery and removal (at least +222.6 / +48.1 ps at
WC). The large rename unit missed setup at WC by 16.8 ps. Its path started
at ``al_fp_cand_tag[35]``, an input that ends in the second rename stage's
candidate flop with a split of 2,150 ps, and ran through the flop's enable
mux (51 ps) and eleven hold buffers (386 ps at WC). The hold repair needs
them at BC because the input's minimum delay is 50 ps while the flop's
clock arrives through the tree.

The candidate flops now load in every cycle with no select ahead of them,
because the group in RN2 reads them only in the cycle after its take.
``make pnr PNR_RUN="alp_rename-large alp_top-small" PNR_JOBS=2 NUM_CORES=3
EQ_BUDGET_S=900 EQ_JOBS=2`` on commit c2c0726 laid out again the two runs
that hold the rename unit. The large rename unit meets setup by +38.5 ps
at WC, and the small top level by +173.1 ps. The RTL of the other large
units is the same on both commits. The table of every run is in the README.

In both calls the small top level's proof of ``alp_rename`` found no
relation between the registers within its 900 s budget (exit 2). Run again
alone on the same routed netlist with ``EQ_ONLY=alp_rename
EQ_BUDGET_S=2400 EQ_RESET='rst_n: 0'``, it passed in 90 s on 98663f2 and in
76 s on c2c0726. That proof holds from reset, as the gate-level tests
start, and not from every power-up. The other 22 proofs of the small top
level and all 30 of the large units pass as called.

``make gatesim`` on the small netlist of the call on c2c0726 passes. Its
fault G2 now swaps an ``AO32x1`` cell, whose kit has no dual of the same
pins, for ``AOI32xp33``.

Results of the call on e176f3c
------------------------------

``make pnr PNR_JOBS=3 NUM_CORES=2 EQ_BUDGET_S=900 EQ_JOBS=2`` on commit
e176f3c passes in full. It took 37 minutes of wall time, beside a run of the
CI checks: the border check of both builds (no failing net), then the small
top level whole with its units and bank arrays kept, and the 14 large units
one by one, three at a time. Slacks and skews (setup / hold) are in ps at
the slow (WC) and fast (BC) corners, from the call's table
(``syn/pnr_table.py``):

=====================  =======  ==========  =====  ========  =======  ========  =======  =============  ============  ===  ========  ===========  ======
Run                    Cells    Area (um2)  Util.  Setup WC  Hold WC  Setup BC  Hold BC  Skew WC        Skew BC       DRC  Unrouted  Equivalence  Result
=====================  =======  ==========  =====  ========  =======  ========  =======  =============  ============  ===  ========  ===========  ======
alp_top-small          300,739  39,526.6    55.6   +245.0    +30.6    +1,142.8  +1.1     186.7 / 169.8  104.5 / 93.9  0    0         pass         pass
alp_rcache-int-large   131,994  14,892.1    58.4   +40.7     +44.3    +294.6    +12.9    29.0 / -38.3   22.8 / -27.3  0    0         pass         pass
alp_regfile-int-large  103,936  14,910.4    57.5   +72.7     +64.9    +202.3    +22.6    29.2 / -27.4   22.3 / -17.3  0    0         pass         pass
alp_regfile-fp-large   93,318   13,372.8    58.2   +97.5     +55.2    +206.2    +21.3    21.3 / -32.2   5.2 / -22.6   0    0         pass         pass
alp_rename-large       153,234  16,976.8    62.5   +29.5     +57.2    +182.3    +15.0    25.1 / -24.8   19.6 / -19.6  0    0         pass         pass
alp_alloc-int-large    71,987   8,258.2     56.1   +67.4     +47.5    +286.0    +8.3     18.8 / -17.8   15.1 / -14.2  0    0         pass         pass
alp_rcache-fp-large    65,109   7,133.1     57.0   +66.5     +55.3    +191.7    +14.4    21.4 / -22.2   16.0 / -16.9  0    0         pass         pass
alp_alloc-fp-large     63,414   7,233.3     55.6   +43.5     +55.3    +262.2    +14.9    23.6 / -23.1   18.2 / -16.0  0    0         pass         pass
alp_ckpt-large         77,677   10,444.8    59.4   +117.3    +59.0    +215.8    +18.5    19.1 / -20.3   13.0 / -12.6  0    0         pass         pass
alp_rdarb-int-large    40,535   4,551.1     77.7   +59.2     +47.2    +142.0    +12.5    15.7 / -16.6   11.8 / -12.0  0    0         pass         pass
alp_wbuf-int-large     27,382   3,288.9     62.6   +64.0     +43.6    +269.8    +16.0    21.3 / -21.3   15.3 / -15.6  0    0         pass         pass
alp_wbuf-fp-large      18,191   2,169.8     60.8   +103.0    +37.1    +287.9    +15.0    13.5 / -14.8   9.1 / -8.4    0    0         pass         pass
alp_rdarb-fp-large     15,595   1,809.2     70.8   +15.8     +33.5    +112.9    +9.3     16.4 / -16.9   10.6 / -10.9  0    0         pass         pass
alp_pwrmgr-large       10,966   1,288.4     56.9   +189.6    +37.7    +231.2    +9.4     13.1 / -13.4   9.5 / -9.4    0    0         pass         pass
alp_csr-large          5,244    687.5       57.2   +191.0    +25.5    +228.6    +14.3    14.1 / -14.4   9.3 / -10.1   0    0         pass         pass
=====================  =======  ==========  =====  ========  =======  ========  =======  =============  ============  ===  ========  ===========  ======

Every layout meets setup and hold at both corners, with every net routed
and no router DRC violation. All 53 equivalence proofs pass within their
budget of 900 s, the longest being the small top level's rename unit (155 s,
1.3 GB) and the largest in memory the large rename unit (93 s, 3.8 GB). The
bank arrays prove in 3 to 12 s each. 16 proofs let the netlist take any
value where the RTL leaves an x: the integer bank arrays of both builds
(reads past the last of 36 or 40 entries), the rename units and the FP read
arbiters (an index past an array's last entry). Cut port bits:

- The small top level's proof with its units as boxes cut 338 input bits
  that no unit's netlist reads.
- The register files' proofs cut 1 to 3 bank array inputs (a read address
  bit past a 32-entry bank's index, and ``pwr_ack``, which the arrays read
  only in simulation).
- Both allocators of the small top level lost the drivers of
  ``al_group_cap[1:0]`` in layout, which the power manager does not read,
  so their proofs cut those two output bits.

``make gatesim`` on the call's small netlist (255,697 cells and 38,533
registers after synthesis) passes: the reset run from X with 675 of 675
checks known (640 output checks over 32 cycles and 35 register reads), the
run without reset with 481 of 675 unknown, ``rand_init_small`` with 8,209
operands checked against the reference model over 3,514 cycles, and the
three planted faults of ``dv/gate/faults.tsv`` each caught. It took 163 s
beside the layout call.

The call before it, on 8f01b8b (the power manager before a shortfall wake
could take back a bank closing for retention), also passed in full in 33
minutes, with the same figures for every large unit but the power manager
(+188.5 / +38.2 ps WC) and +270.3 / +41.6 ps WC for the small top level.

How the flow got there
~~~~~~~~~~~~~~~~~~~~~~

A trial layout of the small top level on the RTL of a0a60d3 met timing but
passed only 20 of its 23 proofs. Both allocators' proofs were refused for
the undriven ``al_group_cap[1:0]`` outputs, and the top level's for an
unread unit input on an undriven net, which the cut of unread inputs and
undriven outputs (Equivalence) now handles. The large integer register
file's bank arrays gave no answer after 200 to 540 s. The stage files of
the run's synthesis, given to every proof as hints, are of the run's top,
and with them the search for a register relation of a bank found none,
while the same job without hints passes in about 9 s. The hints now go only
to the proof of the module that they describe. A defined value for reads
past a bank's last entry was also tried. It was not kept, because it cost
about 52 ps of the register file's estimated slack.

Results of the call on 37fc9a8
------------------------------

The call below used the earlier flow: the border check read the design
with its own netlist reader, and each run had one equivalence proof of the
whole routed netlist.

The figures below come from one call of
``make pnr PNR_JOBS=3 NUM_CORES=2 SYNTH_THREADS=2`` on commit 37fc9a8, the
commit that the table names, which ran three layouts at a time and took
2 hours 15 minutes. Slacks and skews are in ps at the slow (WC) and fast (BC)
corners. Cells are the placed standard cells without fill, and the area is
theirs.

The border check fails on both builds. Besides the 12 nets of the operand
chain, 9 nets of the large build and 8 of the small build break the rule:

====================================  =================================================================
Driver to receivers                   Nets
====================================  =================================================================
Allocators to rename                  ``al_cand_valid``, the candidate offer valid bits
Allocators to rename and the read     ``al_written``, whose pending allocations are added after the
arbiter                               flops
Rename to allocators                  ``rn_pick_take``, ``rn_pick_int_need``, ``rn_pick_fp_need``, and
                                      on the large build ``rn_pick_valid``
Rename to checkpoint unit             ``rn_ck_reserve``
====================================  =================================================================

The first four rows are the offer and take handshake of the first rename
stage. Each keeps the split row of ``syn/alp_unit.sdc`` that names the logic
on both sides, and ``al_written`` takes the default split of 1,250 ps.

=====================  =======  ==========  =====  ========  =======  ========  =======  =============  =============  ===  ========  ===========  ======
Run                    Cells    Area (um2)  Util.  Setup WC  Hold WC  Setup BC  Hold BC  Skew WC        Skew BC        DRC  Unrouted  Equivalence  Result
=====================  =======  ==========  =====  ========  =======  ========  =======  =============  =============  ===  ========  ===========  ======
alp_top-small          291,809  37,976.6    55.8%  +275.7    +42.4    +1,154.9  +8.8     227.2 / 209.0  126.6 / 116.0  0    0         no answer    fail
alp_rcache-int-large   136,568  15,336.3    60.1%  +16.1     +88.7    +287.1    +31.8    25.8 / -30.4   21.7 / -23.4   0    0         pass         pass
alp_regfile-int-large  108,592  15,241.2    57.7%  +99.4     +46.5    +210.6    +21.2    25.5 / -26.7   11.1 / -21.3   0    0         no answer    fail
alp_regfile-fp-large   96,658   13,565.3    57.8%  +121.7    +40.8    +218.0    +20.0    20.8 / -26.8   12.6 / -18.3   0    0         pass         pass
alp_rename-large       149,847  16,731.5    61.6%  +45.0     +55.3    +186.9    +15.9    19.5 / -19.9   19.1 / -19.4   0    0         pass         pass
alp_alloc-int-large    69,384   8,057.7     56.3%  +42.0     +41.1    +289.4    +4.8     21.5 / -21.3   15.8 / -14.4   0    0         pass         pass
alp_rcache-fp-large    65,119   7,115.7     56.9%  +76.6     +53.2    +193.7    +13.8    17.8 / -17.7   12.8 / -12.6   0    0         pass         pass
alp_alloc-fp-large     61,039   7,067.4     55.9%  +48.1     +41.4    +294.9    +6.1     16.8 / -15.9   12.2 / -11.2   0    0         pass         pass
alp_ckpt-large         77,677   10,444.8    59.4%  +117.3    +59.0    +215.8    +18.5    19.1 / -20.3   13.0 / -12.6   0    0         pass         pass
alp_rdarb-int-large    37,583   4,273.1     72.9%  +76.3     +20.4    +142.7    +9.9     18.4 / -18.9   12.0 / -12.4   0    0         pass         pass
alp_wbuf-int-large     27,382   3,288.9     62.6%  +64.0     +43.6    +269.8    +16.0    21.3 / -21.3   15.3 / -15.6   0    0         pass         pass
alp_wbuf-fp-large      18,191   2,169.8     60.8%  +103.0    +37.1    +287.9    +15.0    13.5 / -14.8   9.1 / -8.4     0    0         pass         pass
alp_rdarb-fp-large     16,886   1,894.3     74.1%  +46.5     +29.5    +128.5    +11.0    14.3 / -14.3   9.5 / -9.7     0    0         pass         pass
alp_pwrmgr-large       8,536    1,043.0     57.1%  +183.7    +42.1    +227.3    +9.4     15.1 / -14.2   9.5 / -8.6     0    0         pass         pass
alp_csr-large          4,974    648.5       57.4%  +191.7    +33.5    +228.8    +18.3    12.1 / -12.3   8.0 / -8.8     0    0         pass         pass
=====================  =======  ==========  =====  ========  =======  ========  =======  =============  =============  ===  ========  ===========  ======


Every large unit meets setup and hold at both corners, with every net
routed and no router DRC violation. Thirteen of the 14 have a passing
equivalence proof. The large rename unit, which missed by 1,309.8 ps at WC
before the border rule, now meets by 45.0 ps. Its worst path runs from the
slot valid input ``rn_in_slot_valid`` into the first stage's group
register. The tightest unit is the large integer register cache
(+16.1 ps at WC, from the free tag ``al_free_tag`` to the hit output
``rc_hit``, a path of the operand chain).

The equivalence proof of the large integer register file gave no answer.
It grew to about 25 GB beside the small top level's proof (about 10 GB), and
the machine ran out of memory and swap. The proof was suspended for about
40 minutes to let the small top level's proof go on, and then stopped by
hand after 3,481 s of its 7,200 s budget, so the call's row shows no answer.
Its layout meets timing (+99.4 ps at WC, from the write data input
``wb_wr_data`` to the file's write register).

The small top level meets setup and hold at both corners, with every net
routed and no DRC violation. Its worst setup path at WC runs from the
operand tag input ``op_int_tag`` to the read arbiter's bypass flop
(``u_rdarb_int.ra_bypass_r1_q``) with 275.7 ps of slack, and its worst hold
path at BC from rename's output register (``u_rename.u_rn2.rn_fp_use_valid``)
to the FP register cache's use flops with 8.8 ps. The equivalence proof gave
no answer after 4,400 s on two threads: it found no relation between the
registers of the two designs, with 1,774 registers of the RTL left without
partner, and suggested naming the reset. The proof claims that every
power-up of the routed netlist acts as one of the RTL, which the earlier
layouts of the small top level passed (Layouts before the border rule).

A second proof of the same routed netlist, from a reset held for eight
cycles (``make pnr-eq-alp_top-small EQ_RESET='rst_n: 0' NUM_CORES=4``, run
alone after the call on its layout), claims less: the netlist acts as the
RTL after a reset, not from every power-up. It was stopped for time after
4,440 s of its 7,200 s budget with no answer, beside a ``.ci/run``, at up to
18 GB.

No tree is a release yet. No ``make pnr`` call has been made on a tree
whose border check passes, and the small top level and the large integer
register file have no passing equivalence proof of their layouts.

The skew columns give setup and hold skew (setup / hold) at each corner,
from ``syn/pnr_corners.tcl`` on the final layout with its extracted
parasitics. Setup skew is the late launch against the early capture
latency, and hold skew the early launch against the late capture latency,
of the worst pair joined by a path, less the clock reconvergence
pessimism. The timer's skew report adds the clock uncertainty, which the
script takes off. The flow's final report (``6_finish.rpt``) gives only the
worst over both corners, with the uncertainty included (327.2 ps at setup
for the small top level, the WC figure plus 100 ps). In the small top level
the worst setup pair is the FP register file's write enable register,
which drives the enable of a bank clock gate, and that gate. The gates sit
near the root of the tree, so their clock pin is about 235 ps ahead of the
flops at WC. That check is the gate's enable setup, and it is met. A negative hold skew is a
pair whose capture clock is later than its launch clock, which takes from
the hold slack.

An earlier call on commit ed5e487, before the checkpoint unit registered its
error and outputs, the writeback buffer registered its write ports, the
register file took the arbiter's port selects, the register caches, control
block, power manager and allocators moved their border nets to flops, ran
the layouts one at a time and was stopped after about 2 hours 40 minutes,
when the machine's disk filled, with five large units not started. Its small
top level met timing (+214.4 ps setup at WC) with an equivalence proof that
gave no answer in 30 minutes, and its large checkpoint unit missed setup on
the error output (-167.1 ps at WC). The border check listed 28 nets on the
large build and 27 on the small build. No row of the table above comes
from that call.

Layouts before the border rule
------------------------------

The layouts below were taken before the timing change, on the RTL in which
rename read the allocator's counts in its second stage, the free was
broadcast without a register and the writeback buffer wrote the arrays
directly, and with the per-net split and hold table that the border rule
replaced. They do not hold for the current tree and are kept as the record
that motivated the change. Each was taken with its own ``make pnr-<run>``
with ``NUM_CORES=2`` (1 for the control block, power manager and checkpoint
unit, 4 for the earlier top-level run) on the commit given, and read by
``syn/pnr_table.py``. Slacks are in ps at the slow (WC) and fast (BC)
corners. Cells are the placed standard cells without fill, and the area is
theirs.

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
passed as those of 37fc9a8 do (Gate-level simulation), with 8,303 operands
checked over 3,495 cycles.

Not run
-------

- The large top level, which is only synthesized (``make synth``).
- The design rule check of the GDS with a sign-off deck, which the platform
  does not have beyond the router's own check.
