Coverage
========

We measure line and branch coverage of the design in ``rtl/core`` with
Verilator's line coverage, which also records both arms of every ``if`` and
``?:``. The unit testbenches and the top-level tests of both builds run on
coverage builds, their counts are merged with ``verilator_coverage``, and the
merged counts are checked against the target of 90% of lines and 90% of
branches. The bound checkers, the coverage writer and the testbench are not
counted.

How it is measured
------------------

``dv/coverage/run.sh OUTDIR`` does the whole run:

- The top level of each build is built once with ``COVERAGE=1 dv/run_top.sh``
  and runs the first test of its build. The other tests of
  ``dv/tests/top/tests.list`` are dealt out, longest first, to four runners
  per build that share the model. The instruction-set simulator streams are
  made once for all runners.
- Every unit script in ``dv/unit`` runs for both builds with the coverage
  flags in ``UNIT_VFLAGS``. The module in ``dv/coverage/alp_cov_dump.sv`` is
  bound into the unit testbench top and writes the counts through DPI when
  the model's ``final()`` is called. The register block and rename
  testbenches never call ``final()``, so their counts are written every 50
  clocks instead, and up to 49 clocks at the end of each of their runs are
  not counted.
- Counts are only taken from top-level tests that pass and from unit scripts
  whose every case passes.
- ``dv/coverage/select.py`` keeps the points of ``rtl/core``, drops the
  instance and the parameter variant from each point, and leaves out the
  points on excluded lines. Every build, instance and parameter set of a
  module therefore counts against one set of points, and a point is covered
  when any test reaches it in any of them. ``verilator_coverage`` then merges
  equal points and gives the figures.
- ``dv/coverage/alp_cov.vlt`` turns line coverage off in ``rtl/sva`` and
  ``dv/coverage``, so the checkers add no points and their code stays small.

A line point is one of Verilator's statement blocks, so the line figure
counts blocks, not source lines. A branch point is one arm of an ``if``,
``else`` or ``?:``. Case items are line points. Toggle coverage is not
measured.

The run prints one ``PASS`` or ``FAIL`` line for each of line and branch
coverage, the figures of each build and of each file, and one line for each
cover point of the test plan. Those cover points are counted by the harness
and printed on its ``STATS`` and ``COVER`` lines, and the run sums them over
the passing tests of each build. A test that names a cover point with a
``--need-`` option fails when the point is not hit, and the run also lists
every such option with the passing tests that hit it. The annotated sources
are written to ``OUTDIR/annotate``, with ``%00`` on lines whose points were
never reached.

The coverage build of the top level took most of an hour per build when
Verilator grouped its C++ into two compile units (``-j 2``) of about 150 MB
each. The coverage branch of ``dv/run_top.sh`` now builds with four jobs and
up to 32 groups, and leaves the checkers out of the coverage.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion per line, as
``FILE:FIRST-LAST reason`` or ``FILE:/PATTERN/ reason``, where the pattern is
matched against the source line of each point. Only code that cannot be
reached is excluded, never code that the tests miss. The run lists every
excluded point in ``OUTDIR/merge/excluded-all.txt`` and warns about an
exclusion that matches no point.

The exclusion list is empty. No point has yet been shown to be unreachable,
because the whole run has not yet finished (see below).

Figures
-------

The command is ``dv/coverage/run.sh build/coverage``. The first whole run was
started on the tree without the bank power manager, on a machine shared with
other long jobs (load average near 40 on eight cores). It had not finished
after 75 minutes: the top-level coverage models were still compiling (small
build 90 of 166 files, large build 2 of 401 files), and the allocator, cache,
arbiter, rename and writeback unit runs had not yet written counts. The run
time on an idle machine with eight cores is therefore not known yet.

What was measured, from the checkpoint and register block unit testbenches
of both builds only (``COVERAGE_MERGE_ONLY=1`` on the partial run):

.. list-table::
   :header-rows: 1

   * - File
     - Line points
     - Branch points
   * - ``alp_ckpt.v``
     - 100.0% (49/49)
     - 100.0% (54/54)
   * - ``alp_csr.v``
     - 100.0% (20/20)
     - 100.0% (28/28)

These two files are a small part of ``rtl/core``, so these figures say
nothing about the 90% target for the design. The target is not yet shown to
be met, and the cover points of the test plan have not yet been counted on a
coverage run.

Uncovered areas
---------------

No uncovered area is known yet, because no top-level coverage run has
finished. The annotated sources of a finished run list them.
