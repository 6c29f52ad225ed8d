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

The coverage model compiles the code that runs every cycle with ``-O1``
and the code that runs once (initial and settle) without optimization, in
64 groups of C++. ``make test`` runs the top-level tests on it, so no second
top-level model is built.

Cover points
------------

The cover points are counted by the harness and printed on its ``STATS``
and ``COVER`` lines. The run sums each counter of
``dv/coverage/cover_points.txt`` over the passing top-level tests of each
build and fails on a counter that no passing test of either build hit. The
first seven are the cover points of the test plan's checks (Test plan,
Checks and cover points), and the others count the meetings and floor cases
of its later sections:

.. list-table::
   :header-rows: 1

   * - Counter
     - Cover point
   * - ``replays``
     - replay
   * - ``saturated``
     - move count saturation
   * - ``mispredicts``
     - mispredict
   * - ``mispredict_with_saturation``
     - mispredict next to a saturated move
   * - ``stale_tag_reads``
     - read of a freed and reallocated tag
   * - ``walk_other_full_groups``
     - full group of one thread during the other's walk
   * - ``exceptions``
     - exception or flush
   * - ``release_elim``
     - release and elimination of one tag in one cycle
   * - ``multi_release``
     - releases of one tag on two or more slots of one cycle
   * - ``multi_release_free``
     - such releases taking the count to zero
   * - ``rn2_kill_moves``
     - mispredict killing a group with a move in the second rename stage
   * - ``ckpt_reuse_earliest``
     - checkpoint shown again four cycles after its free
   * - ``last_credit_pairs``
     - two groups back to back with one credit between them
   * - ``last_ckpt_pairs``
     - two groups back to back with checkpoints for the first only
   * - ``resolve_mispredicted``
     - resolution and mispredict of one checkpoint in one cycle
   * - ``resolve_twice``
     - two resolutions of one checkpoint in one cycle
   * - ``exception_commits``
     - exception or flush with commits of its thread
   * - ``multi_commit_walked``
     - commit map entry of two commits copied by a walk
   * - ``wb_over_ports``
     - three or more results accepted for one bank in one cycle
   * - ``redirect_fills``
     - redirect of a thread that owns held FP fill entries
   * - ``port_checks``
     - slots covered by the read ports of their banks
   * - ``shared_tag_reads``
     - such slots in a bank with more reads than ports
   * - ``retry_priority``
     - retried slots covered while their bank had more than two tags
   * - ``free_in_wb``
     - register released to zero in the cycle its result is accepted
   * - ``toggle_fills``
     - FP cache disabled while a slot holds fill entries
   * - ``ckpt_other_thread``
     - checkpoint of a mispredict taken by the other thread
   * - ``both_redirects``
     - redirects of both threads in one cycle
   * - ``takeover_redirects``
     - take-over of a slot as the old owner's thread is redirected
   * - ``retained_reads``
     - integer slots reading a value held in a retained bank
   * - ``floor_write_gating``
     - floor write while a bank of its file is in its gating handshake
   * - ``floor_write_waking``
     - floor write while a bank of its file is waking
   * - ``pair_to_long_miss``
     - switch to the long-miss floor pair in traffic
   * - ``pair_to_normal``
     - switch back to the normal floor pair in traffic
   * - ``short_in_gating_isolated``
     - group short of registers in the first isolated cycle of a gating
   * - ``short_in_gating_off_ack_high``
     - group short of registers with the enable low and the acknowledge high
   * - ``short_in_gating_ack_low_1``
     - group short of registers in the first cycle with the acknowledge low
   * - ``shortfall_wake_banks_width_less_two``
     - shortfall of the rename width less two covered in one decision
   * - ``spare_held_by_stalled_thread``
     - stalled thread holding the spare capacity of the integer file

A test that names a cover point with a ``--need-`` option fails when the
point is not hit, so a passing test with such an option has hit it. The run
fails on an option that no passing test names, and prints for each option
how many of the tests that name it passed. The bank power points
(``--need-gated``, ``--need-retained`` and the rest) are only named by the
power tests.

The run prints one ``PASS`` or ``FAIL`` line for line and branch coverage of
each build and of both, one per counter and ``--need-`` option, and the
figures of each file. The annotated sources are written to
``OUTDIR/annotate``, with ``%00`` on lines whose points were never reached.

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

Measured by ``make coverage`` in one ``.ci/run`` of commit 6793046, whose
RTL and tests are those of this version, on a clean clone on an 8-core
machine. It took the counts that ``make
test`` left, from every unit testbench of both builds and from the top-level
tests that passed (120 of 122 on the large build and 94 of 97 on the small
build, the five known failures left out), and built nothing itself.

.. list-table::
   :header-rows: 1

   * - Counts
     - Line points
     - Branch points
   * - Large build
     - 99.5% (868/872)
     - 99.3% (695/700)
   * - Small build
     - 98.5% (859/872)
     - 94.3% (660/700)
   * - Both builds
     - 99.9% (871/872)
     - 99.9% (699/700)

Every one of the 38 counters and of the 87 ``--need-`` options of the
top-level tests was hit by a passing test in the same run.

Points not reached
------------------

Two points are reached in neither build. Both are constant in every build
and are not excluded:

- ``alp_pwrmgr_bank.v`` line 173, the ``default`` item of the case on
  ``state_q`` (a line point). The four-bit state has 16 encodings and every
  one of them has an item of its own.
- ``alp_alloc_pick.v`` line 438, the ``if`` arm for a bank left over from
  the pairs of a half (a branch point). ``HALF_BANKS`` is 4 on the large
  build and 2 on the small build, so it is never odd.

The large build misses the arms that only a file of four banks selects, in
``alp_alloc.v`` and ``alp_alloc_pick.v`` (below). Those are its other three
line points and four branch points.

The small build misses 12 more line points and 39 more branch points. Each
is constant or unreachable there, and the large build reaches every one of
them:

.. list-table::
   :header-rows: 1

   * - File and lines
     - Points
     - Why the small build does not reach them
   * - ``alp_rename.v`` 334 to 348, 392, 428, 440 to 447, 465 to 466, 535 to
       538, 554 to 555, 627 to 628, 648 to 649
     - 8 line, 24 branch
     - One thread. These are the thread choice of the first rename stage
       (the contest of two groups for the checkpoints, the reserve owed to
       the other thread, the turn and the alternation), the per-thread
       selects of the picked group, its register need, its checkpoints and
       the next pick, and the turn flop, which is written only when
       ``NUM_THREADS`` is above one. Each is a loop from thread 1 or a test
       of another thread
   * - ``alp_rename_map.v`` 71 to 73
     - 1 line, 4 branch
     - One thread. The map read for a thread other than thread 0
   * - ``alp_alloc_pick.v`` 355 to 358
     - 1 line, 2 branch
     - One thread. The extra and spare starts of a thread other than
       thread 0
   * - ``alp_ckpt.v`` 432
     - 1 branch
     - One thread. The checkpoint reserve owed to another thread
   * - ``alp_pwrmgr_file.v`` 190
     - 1 branch
     - One thread. The live registers of another thread in a bank
   * - ``alp_alloc.v`` 635, 636 and 698; ``alp_alloc_pick.v`` 432 and 500
     - 1 line, 4 branch
     - Four banks. ``NEED_SELECT`` is true for four banks, so the
       allocator keeps a spare figure per group need, and
       ``VALID_IN_DECODE`` is false, so the pick valid is applied at the
       candidates instead of in the pattern decode. The arms of the other
       setting are not reached. The large build misses the opposite arms
       (``alp_alloc.v`` 635, 636 and 700 to 705, ``alp_alloc_pick.v`` 432
       and 500)
   * - ``alp_share.v`` 196, 198 and 199
     - 3 branch
     - Rename width four. The saturating arms of the move counts take a
       count above seven, and one plus the four slots of a group reach
       five at most
   * - ``alp_rdarb.v`` 519
     - 1 line
     - One FP read slot. A split three-source slot takes ports in operand
       order, and with no other FP slot ahead of it its first source
       always gets a port, so the first fill never starts at the second
       source

The saturated arms of the empty-run and idle-run counters of
``alp_pwrmgr_bank.v`` (``empty_run_q`` and ``idle_run_q`` held at
``RUN_MAX``) need 65,535 cycles of an empty, powered bank with gating off, or
of an idle one with retention off. The ``idle`` case of the power manager
testbench runs 66,000 such cycles and then requires banks to be gated and
retained on the saturated runs, which a counter that wrapped would miss.
``make test`` runs it on three seeds of each build, and the run above
reached both arms in both builds.
