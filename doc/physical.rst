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
small top level first, then the large units in a fixed order, roughly from
the largest down.
``PNR_JOBS`` sets how many runs go at once (one by default), and each run's
output goes to ``$(OUT)/pnr/log/<run>.log``. ``PNR_RUN`` selects runs, for
example ``make pnr PNR_RUN=alp_csr-small`` or ``PNR_RUN=alp_top-small``. A run is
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
has local changes, and when ``PNR_RUN`` leaves out runs of the full list),
the border check result of each build, and one row per run, followed by one
line per equivalence proof with its result, wall time, peak memory and
claim. A run passes with no negative setup, hold, recovery or removal slack
at either corner (a slack printed as -0.0 is negative), no router DRC
violation, counted or not, no antenna violation, no unrouted net, no slew,
capacitance or fanout violation of the final layout, and every one of its
equivalence proofs passing. A border check fails a build on its own failing
nets and every build on an error of the check itself. The script fails when
the border report, a run's report, or a figure in one of them is missing or
cannot be read, so a run that stopped early shows as ``NOREPORT``, and
``make pnr`` fails when any row fails. A call that lays out the small top
level then runs ``make gatesim`` on that run's synthesized netlist
(Gate-level simulation),
and fails when it fails. The border reports and the listed runs' folders
are removed when the call starts, so nothing can come from an earlier call.
Which tool runs each step is listed in ``tools/README.rst``.

Configuration
-------------

============================  ===================================================================
File                          Contents
============================  ===================================================================
``syn/pnr_top.mk``            Layout settings of a top level
``syn/pnr_unit.mk``           Layout settings of a unit
``syn/alp_top.sdc``           Top-level constraints
``syn/alp_unit.sdc``          Unit constraints, port classes and split rows of the borders
``syn/pnr_borders.tcl``       Timing report of every unit port of a top level with the units kept
``syn/pnr_borders.py``        Border rule, split and hold times of every net between units
``syn/pnr_port_drivers.tcl``  Layout step after global placement of a run with kept modules that
                              buffers the outputs that a register drives straight
``syn/pnr_reset.tcl``         Layout step before clock tree synthesis that times the reset
``syn/pnr_corners.tcl``       Slack, clock skew, and the reset's recovery and removal slack per
                              corner, and unrouted nets of the final layout
``syn/pnr_table.py``          Table of a call's border checks, runs and proofs
============================  ===================================================================

Both layouts start at 50% core utilization with a placement density of 0.6,
and repair timing on every failing endpoint.

Outputs driven by a register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the small top level every output is driven by a kept unit's output
port. The layout's port buffering (``buffer_ports``) puts a buffer on 716
of them and leaves 136 without one, the eight bank isolation outputs
(``pw_int_iso``, ``pw_fp_iso``) and rename's source and destination tags
(``tools/README.rst``). The repairs did not buffer the isolation nets
either, and resized only their drivers. Each isolation output also reaches
the register file's ``pm_iso``. A bank's ``pm_iso`` and ``pm_bank_on`` are
complements from reset on, so synthesis builds them as one flop, whose
inverted output drives the port. That flop has an asynchronous reset and
set, which the platform has in one size only. In the small top level the
flops sit near the banks, 100 to 230 um from their ports on the die edge,
and without a buffer the layout finished with 24 pins over the library's
320 ps slew limit (694 ps at worst), all on these eight nets (the small top
level of the layout call on a813ffa, which had no such step).

``syn/pnr_port_drivers.tcl`` therefore runs after global placement of every
run with kept modules, the top level and the register files. It puts a
buffer after every register pin that drives an output port straight, inside
the register's module, in the middle of the port and the other pins of the
net. The repairs then size the buffer and buffer the wire from the register
to it, which lies inside the module. In the small top level this buffers
the eight isolation outputs and nothing else, and in the register file
runs it finds none (``Buffered`` line of the placement log). Rename's tag outputs are
driven by inverters after their flops, which the repairs can size, and the
final report of the small top level lists no slew, load or fanout
violation. The step
runs after global placement because the placer leaves a buffer put in before
it beside its flop, far from the port.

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

Port delays count from the clock edge at the block's clock pin. Synthesis
takes every flop at that edge (an ideal latency of zero). From clock tree
synthesis on, the layout times every flop at its latency in the built tree
while the port delays keep the edge at the pin. An input path therefore
gains the latency of its capture flop and an output path loses that of its
launch flop, and the block's insertion delay is for the integration to
balance. On a border between two units the driver loses its launch latency
and the receiver gains its capture latency, so the two sides still add up
to the period when both units see the clock at their pins at the same
time. If the neighbouring blocks' flops were clocked with this block's own
flops instead, its input paths would lose that gain (known issues in the
README).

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
a proof with no answer fails its run. ``EQ_JOBS`` proofs of a run go at
once. The stage files of the run's synthesis guide only the proof of the
run's top, which they describe. The proofs of kept modules run without
them, because with them the routed bank arrays found no register relation.
Where the RTL of a module leaves a
value open (an x, such as a read past the last entry of a 36- or 40-entry
bank array), the proof lets the netlist take any value there (the RTL's x
is taken as a don't-care), and the proof's job in its folder says so.
Elsewhere the netlist must agree whatever value an x takes.

The claim is from reset because synthesis removes or merges registers that
are constant, or equal to one another, from reset on (59 and 25 of them in
the small build's rename unit), and a claim from every power-up cannot pair
those. Every proof line of the table says whether it is from reset or from
power-up.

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
  at cut input bits, and never where the net reaches a port of the parent,
  since the parent's proof compares such a bit only between its boxes. The
  parent's proof then shows that no compared point of either design depends
  on the bit.

The proofs stop with an error when one netlist module serves kept instances
of different settings (parameters), since it would be proved for the first
of them only.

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

The figures below come from the ``make gatesim`` that the layout call on
commit cfdcded ran on its small netlist (Results of the layout call), the
small top level with its units kept, 270,522 cells after synthesis. Every
target passes.

=====================================  ==================  =============================================
Run                                    Result              Figures
=====================================  ==================  =============================================
``make gatesim-reset``                 pass                675 of 675 output checks known after reset
                                                           (640 over 32 cycles, 35 register reads)
``make gatesim-reset``, ``+no_reset``  fails, as required  481 of 675 output checks unknown
``make gatesim-test``                  pass                ``rand_init_small``: 8,267 operands checked
                                                           over 3,500 cycles, no error
``make gatesim-faults``                pass                G1, G2 and G3 caught (below)
=====================================  ==================  =============================================

==  ======  ==============================================  ==================================================
Id  Check   Fault on the copy                               Result
==  ======  ==============================================  ==================================================
G1  reset   power manager, integer bank 2, state bit 3      99 of 675 checks unknown: ``pw_int_switch_en`` and
            (``state_q[3]``) with its set pin tied          ``pw_int_iso`` in 32 cycles, ``pw_int_ret`` in 31,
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
with its path. ``make synth`` on commit cfdcded, the commit of the layout
call, passes both builds in about 2.5 minutes:

=====  =======  =============  =================  =====================================================
Build  Cells    Estimate (ps)  Ideal clocks (ps)  Worst path with ideal clocks
=====  =======  =============  =================  =====================================================
large  698,525  +4.9           -161.8             the cache use table's registered use events
                                                  (``rc_use_tag_q``) to its count read flops
                                                  (``rc_rd_count_q``)
small  257,934  +24.6          +89.0              the integer allocator's count flops to its kept
                                                  candidate flops
=====  =======  =============  =================  =====================================================

Synthesis merges the equal use event registers of the two large caches, so
the large path starts in the integer cache and ends in the FP cache's count
flops. The synthesis step of each run of the layout call synthesizes the
unit against ``syn/alp_unit.sdc`` (the small top level against
``syn/alp_top.sdc``), and the README's unit table gives its figures. Every
unit meets the period by the estimate, the lowest being the large integer
write buffer (+1.1 ps) and the large FP register file (+2.2 ps), and no
unit is negative with ideal clocks. The misses of ideal-clock figures are
listed under known issues in the README.

Results of the layout call
--------------------------

The layout of this RTL comes from one call, ``make pnr PNR_JOBS=3`` on
commit cfdcded, whose RTL and layout settings are those of this version
(later commits change comments and documents only). It exited 0 in about 55
minutes. The plain ``make synth`` and then ``make pnr``, with the defaults
of one run at a time, on a clean clone of the same commit also exited 0,
the layout in about 1 hour 45 minutes on 8 cores, and its table gave the
same figures in every row. The border check passed on both builds with
no failing net. The operand chain and the offer and take handshake of the
first rename stage are the only nets between units that run logic on both
sides, each with its rows in ``syn/alp_unit.sdc``. The check also judges the
nets that leave a unit and reach a top-level output or a second unit, and
every one of them leaves a flop:

- ``wb_ready`` of each writeback buffer into ``wb_ready`` of its allocator
  and read arbiter and into ``wb_int_ready`` or ``wb_fp_ready`` of rename
  and the power manager (four receivers per class, both builds)
- ``pw_int_iso`` and ``pw_fp_iso`` of the power manager into ``pm_iso`` of
  each register file (8 bits per file in the large build, 4 in the small)
- ``ck_thread_live`` of the checkpoint unit (32 bits in the large build, 8
  in the small) into rename, both allocators, both register caches and both
  read arbiters, and the further offer ``ck_avail_more`` into rename

All 15 runs pass. Cells are the placed standard cells without fill, and
the area is theirs. Slacks are in ps at the slow (WC) and fast (BC)
corners, from the call's table (``syn/pnr_table.py``). The slew, load and
fanout column counts the violations of the final layout:

=====================  =======  ==========  =====  ========  =======  ========  =======  ===  =======  ========  ===============  ======  ======
Run                    Cells    Area (um2)  Util.  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Antenna  Unrouted  Slew/cap/fanout  Proofs  Result
=====================  =======  ==========  =====  ========  =======  ========  =======  ===  =======  ========  ===============  ======  ======
alp_top-small          321,751  41,896.3    55.5   +87.3     +47.3    +1,076.1  +11.1    0    0        0         0 / 0 / 0        23      pass
alp_rcache-int-large   166,555  19,236.7    58.9   +40.8     +67.9    +299.6    +29.3    0    0        0         0 / 0 / 0        1       pass
alp_regfile-int-large  104,202  14,909.8    57.6   +109.1    +49.2    +209.4    +21.9    0    0        0         0 / 0 / 0        9       pass
alp_regfile-fp-large   92,925   13,273.0    57.7   +109.1    +43.9    +208.2    +22.2    0    0        0         0 / 0 / 0        9       pass
alp_rename-large       153,930  16,881.9    61.6   +61.3     +34.4    +185.2    +15.3    0    0        0         0 / 0 / 0        1       pass
alp_alloc-int-large    74,798   8,587.7     55.8   +52.9     +60.5    +254.7    +17.1    0    0        0         0 / 0 / 0        1       pass
alp_rcache-fp-large    87,184   10,159.9    56.3   +48.1     +44.5    +202.8    +11.2    0    0        0         0 / 0 / 0        1       pass
alp_alloc-fp-large     65,138   7,502.4     55.6   +50.6     +44.3    +252.2    +7.5     0    0        0         0 / 0 / 0        1       pass
alp_ckpt-large         77,328   10,501.8    59.6   +105.2    +61.6    +215.9    +20.3    0    0        0         0 / 0 / 0        1       pass
alp_rdarb-int-large    39,247   4,443.9     76.0   +49.1     +36.4    +131.1    +5.9     0    0        0         0 / 0 / 0        1       pass
alp_wbuf-int-large     26,964   3,272.4     62.3   +92.6     +40.6    +282.2    +16.0    0    0        0         0 / 0 / 0        1       pass
alp_wbuf-fp-large      18,189   2,172.0     60.9   +108.3    +37.8    +289.9    +13.8    0    0        0         0 / 0 / 0        1       pass
alp_rdarb-fp-large     15,336   1,800.2     70.5   +57.0     +30.8    +132.3    +9.8     0    0        0         0 / 0 / 0        1       pass
alp_pwrmgr-large       11,448   1,354.4     56.6   +184.7    +34.3    +229.0    +8.5     0    0        0         0 / 0 / 0        1       pass
alp_csr-large          5,253    687.9       57.2   +191.0    +25.3    +228.6    +14.3    0    0        0         0 / 0 / 0        1       pass
=====================  =======  ==========  =====  ========  =======  ========  =======  ===  =======  ========  ===============  ======  ======

The large rename unit, which reads the candidate tags from the allocators'
hold registers (DR-48), passes at +61.3 ps WC, its worst path running from an offer valid input (``al_int_cand_valid``) to the
checkpoint reserve (``rn_ck_reserve``) of the RN1 handshake. The tightest
setup slack at WC is the large integer cache (+40.8 ps), and the tightest
hold slack the large integer read arbiter at BC (+5.9 ps). The reset meets
recovery and removal in every run. The skews are setup and hold skew
(setup / hold) of ``syn/pnr_corners.tcl`` on the final layout with its
extracted parasitics:

=====================  =============  ============  =====================  =====================
Run                    Skew WC        Skew BC       Recovery / removal WC  Recovery / removal BC
=====================  =============  ============  =====================  =====================
alp_top-small          202.6 / 182.2  107.1 / 96.5  +413.1 / +297.0        +1,211.8 / +128.6
alp_rcache-int-large   30.8 / -30.4   23.6 / -23.7  +252.7 / +144.5        +732.4 / +67.8
alp_regfile-int-large  22.8 / -32.1   7.2 / -25.8   +550.0 / +208.4        +864.8 / +105.2
alp_regfile-fp-large   18.5 / -28.4   13.6 / -23.4  +380.2 / +197.4        +777.3 / +99.6
alp_rename-large       23.5 / -23.0   20.2 / -20.2  +255.4 / +111.9        +741.8 / +50.1
alp_alloc-int-large    24.7 / -22.8   16.8 / -15.8  +451.4 / +114.7        +821.4 / +50.4
alp_rcache-fp-large    21.2 / -21.1   19.8 / -17.2  +511.2 / +128.6        +859.3 / +53.4
alp_alloc-fp-large     24.1 / -20.6   21.1 / -19.7  +423.5 / +110.4        +811.8 / +49.6
alp_ckpt-large         19.8 / -19.8   12.9 / -14.0  +468.8 / +86.5         +842.0 / +34.7
alp_rdarb-int-large    14.2 / -14.4   8.2 / -13.7   +565.0 / +54.0         +879.7 / +27.2
alp_wbuf-int-large     16.3 / -17.1   13.4 / -12.8  +1,034.6 / +81.7       +1,106.5 / +39.1
alp_wbuf-fp-large      12.4 / -12.6   8.5 / -9.0    +1,000.5 / +48.1       +1,089.3 / +28.0
alp_rdarb-fp-large     15.0 / -16.0   8.6 / -9.9    +988.1 / +72.3         +1,082.2 / +36.5
alp_pwrmgr-large       13.4 / -13.4   9.3 / -9.3    +698.5 / +37.4         +946.1 / +24.7
alp_csr-large          14.2 / -14.5   9.3 / -10.1   +581.4 / +71.2         +895.9 / +38.7
=====================  =============  ============  =====================  =====================

Setup skew is the late launch against the early capture latency, and hold
skew the early launch against the late capture latency, of the worst pair
joined by a path, less the clock reconvergence pessimism. The timer's skew
report adds the clock uncertainty, which the script takes off. In the small
top level the worst setup pair is a write enable flop of the power
manager's FP bank file (``wr_en_q``) and the FP register file's bank clock
gate whose enable it drives. The gates sit near the root of the tree, so
the gate's clock pin is at 192.8 ps of latency at WC against 409.0 ps at
the flop. That check is the gate's enable setup, and it is met. A negative
hold skew is a pair whose capture clock is later than its launch clock,
which takes from the hold slack.

All 53 proofs pass: 29 from reset and the 24 bank arrays behind the RAM
wrapper, which has no reset, from every power-up. The longest is the large
integer cache (244 s) and the largest in memory the large rename unit
(3.9 GB). 16 proofs let the netlist take any value where the RTL leaves an
x: the integer bank arrays of both builds (reads past the last of 36 or 40
entries), the rename units and the FP read arbiters (an index past an
array's last entry). Cut port bits:

- The small top level's proof with its units as boxes cuts 363 input bits
  that no unit's netlist reads (the integer cache's fill inputs, the low tag
  bits that the power manager does not decode, and others).
- The register files' proofs cut 1 to 3 bank array inputs (a read address
  bit past a 32-entry bank's index, and ``pwr_ack``, which the arrays read
  only in simulation).

``make gatesim`` on the call's small netlist passes (Gate-level
simulation).

Not run
-------

- The large top level, which is only synthesized (``make synth``).
- The design rule check of the GDS with a sign-off deck, which the platform
  does not have beyond the router's own check.
