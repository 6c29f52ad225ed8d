Coverage
========

We measure line and branch coverage of the design in ``rtl/core`` and of
the shared function files in ``rtl/include`` with
Verilator's line coverage, which also records both arms of every ``if`` and
``?:``. The unit testbenches and the top-level tests of both builds run on
coverage builds, their counts are merged with ``verilator_coverage``, and
each build and the merged counts must reach 90% of lines and 90% of
branches. The bound checkers, the coverage writer and the testbench are not
counted. The same run checks that every cover point of the test plan was
hit.

How it is measured
------------------

``make coverage`` runs ``dv/coverage/run.sh`` on the counts of the latest
``make test`` in the same ``OUT`` folder:

- ``make test`` builds the top-level model of each build once, with
  coverage and with assertions on, and every top-level test writes its
  counts next to its log. ``dv/run_top.sh`` leaves a digest of the sources,
  test list and build options in each run folder. The coverage run takes
  those counts when the digest matches the present tree. Otherwise it builds
  both models and runs the top-level tests itself, with the streams of the
  instruction-set simulator made once for both builds.
- ``make test`` runs every unit script in ``dv/unit`` for both builds
  through ``dv/coverage/unit.sh``, which adds the coverage flags to
  ``UNIT_VFLAGS`` and leaves the counts, the exit status and a digest of the
  unit's sources and options in the run folder. The coverage run takes those
  counts when the digest matches and runs the script itself otherwise. The
  module in ``dv/coverage/alp_cov_dump.sv`` is bound into the unit testbench
  top and writes the counts through DPI when the model's ``final()`` is
  called. The register block and rename testbenches never call
  ``final()``, so their counts are written every 50 clocks instead, and up
  to 49 clocks at the end of each of their runs are not counted.
- Counts are only taken from top-level tests that pass and from unit scripts
  whose every case passes. A test listed as a known failure adds no counts.
- ``dv/coverage/select.py`` keeps the points of ``rtl/core`` and
  ``rtl/include``, drops the
  instance and the parameter variant from each point, and leaves out the
  points on excluded lines. Every instance and parameter set of a module
  therefore counts against one set of points, and a point is covered when
  any test reaches it in any of them. ``verilator_coverage`` then merges
  equal points and gives the figures of each build and of both together.
- ``dv/coverage/alp_cov.vlt`` turns coverage off in ``rtl/sva`` and
  ``dv/coverage``, so the checkers add no points.

A line point is one of Verilator's statement blocks, so the line figure
counts blocks, not source lines. A branch point is one arm of an ``if``,
``else`` or ``?:``. Case items are line points. Toggle and expression
coverage are not measured.

The coverage model compiles the code that runs every cycle with ``-O1`` and
the code that runs once (initial and settle) without optimization, in 64
groups of C++. A model compiled wholly without optimization built faster but
ran ``rand_mix_small`` in 40 s against 2.6 s, which lost far more than the
build saved. With ``-O1`` on the hot code the coverage model took less
compiler time than the plain model had in two large groups (8.6 against 9.8
CPU minutes for the small build, both with two build jobs), so ``make test``
uses it and no second top-level model is built.

Cover points
------------

The cover points of the test plan are counted by the harness and printed on
its ``STATS`` and ``COVER`` lines. The run sums them over the passing
top-level tests of each build and fails on a point that no passing test
hit. ``dv/coverage/cover_points.txt`` names the counter of each:

================================  ==============================
Counter                           Cover point
================================  ==============================
``replays``                       replay
``saturated``                     move count saturation
``mispredicts``                   mispredict
``mispredict_with_saturation``    mispredict next to a saturated move
``stale_tag_reads``               read of a freed and reallocated tag
``walk_other_full_groups``        full group of one thread during the
                                  other's walk
``exceptions``                    exception or flush
================================  ==============================

A test that names a cover point with a ``--need-`` option fails when the
point is not hit, so every such option must also be hit by at least one
passing test. The bank power points (``--need-gated``, ``--need-retained``
and the rest) are only named by the power tests.

The run prints one ``PASS`` or ``FAIL`` line for line and branch coverage of
each build and of both, one per cover point, and the figures of each file.
The annotated sources are written to ``OUTDIR/annotate``, with ``%00`` on
lines whose points were never reached.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion per line, as
``FILE:FIRST-LAST reason``, ``FILE:/PATTERN/ reason`` or
``FILE:function NAME reason``. A pattern is matched against the source line
of each point, and a function exclusion covers the lines of that function in
the present source, so it follows the function when lines move. Only code
that cannot be reached is excluded, never code that the tests miss. The run
lists every excluded point in ``OUTDIR/merge/excluded-all.txt`` and warns
about an exclusion that matches no point.

.. list-table::
   :header-rows: 1

   * - Exclusion
     - Reason
   * - ``alp_alloc_occ.v``, function ``index_order``
     - A constant function that sets the localparam ``INDEX_ORDER`` at
       elaboration. It is never called while the model runs, so its three
       statement blocks always read zero.
   * - ``alp_rcache_victim.v``, the line ``if (s < RC_ENTRIES)`` of the reset
       list
     - The condition is constant true. The list holds twice the fills plus
       writeback ports, which is 12 of 32 entries (large integer), 14 of 16
       (large FP), 6 of 16 (small integer) and 8 of 8 (small FP), so the
       ``else`` arm cannot be taken in any build.

Figures
-------

Measured by ``make coverage`` in one ``.ci/run`` of commit adc32b3 on an
8-core machine, on the counts of that run's ``make test`` (both builds, every
unit testbench and every top-level test) with the exclusions above. It takes
the counts that ``make test`` left and built nothing itself, in 17 s.

.. list-table::
   :header-rows: 1

   * - Counts
     - Line points
     - Branch points
   * - Large build
     - 100.0% (733/733)
     - 99.5% (607/610)
   * - Small build
     - 99.2% (727/733)
     - 96.9% (591/610)
   * - Both builds
     - 100.0% (733/733)
     - 99.7% (608/610)

Every cover point of the test plan and every ``--need-`` option of the
top-level tests was hit by a passing test in the same run.

Points not reached
------------------

In the small build, with one thread, the points that choose between threads
cannot be reached: the thread pick and retry count of ``alp_rename.v``, the
per-thread map reads of ``alp_rename_map.v``, the reserve owed to another
thread in ``alp_ckpt.v``, the banks owned by another thread in
``alp_alloc_pick.v`` and the other thread's live registers in
``alp_pwrmgr_file.v``. The large build reaches them all, the last one in the
power manager unit testbench.

The list above was drawn up before the allocator's last change (count read
by effective count, occupancy a cycle ahead, slot sums per thread). On the
final tree the small build misses one line point and two branch points more
than before, and they have not been looked up one by one.

The saturated arms of the empty-run and idle-run counters of
``alp_pwrmgr_bank.v`` (``empty_run_q`` and ``idle_run_q`` held at
``RUN_MAX``) need 65,535 cycles of an empty, powered bank with gating off, or
of an idle one with retention off. The ``idle`` case of the power manager
testbench runs 66,000 such cycles and then requires banks to be gated and
retained on the saturated runs, which a counter that wrapped would miss. A
coverage run of that case alone (``dv/coverage/unit.sh pwrmgr large``, seed
1) reached both arms. Copies of the RTL with either counter wrapping instead
of saturating fail the case. ``make test`` runs it on three seeds of each
build. Timed alone, the testbench built by ``dv/unit/pwrmgr/run.sh`` ran the
case in about 1.3 s per seed in the large build and 0.9 s in the small build.
The figures above predate the case.
