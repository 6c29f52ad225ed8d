Checkpoints and recovery
========================

The checkpoint unit (``alp_ckpt``, prefix ``ck_``) keeps the branch
checkpoints of both threads, the per-thread commit maps and the commit-map
walk. There is one instance, ``u_ckpt``. Every checkpoint holds a whole thread
map (``MAP_ENTRIES`` x ``TAG_W`` bits) in flops. The store is written by rename
in RN2 and read whole in one cycle on a mispredict, so it has no RAM behind a
wrapper.

State
-----

.. list-table::
   :header-rows: 1

   * - State
     - Size (large build)
     - Reset
   * - Live bit per checkpoint (reserved or written)
     - 16
     - 0
   * - Owner thread per checkpoint
     - 16 x 1
     - 0
   * - Age matrix, bit ``c*N+d`` set when ``c`` is older than ``d``
     - 16 x 16
     - 0
   * - Checkpoint store
     - 16 x 576
     - none (data only)
   * - Commit map per thread
     - 2 x 576
     - every entry ``ZERO_TAG``
   * - Offer registers (lowest free ids, per-thread offer)
     - 2 x 4, 2 x 2
     - ids 0 and 1, full offer
   * - Free count
     - 5
     - ``NUM_CKPTS``
   * - Walk active bit and step per thread
     - 2 x (1 + 3)
     - idle, step 0

Age is kept as a matrix rather than as sequence numbers. When checkpoint
``d`` is reserved, column ``d`` is set from the live checkpoints of the same
thread and row ``d`` is cleared, so bits left over from freed checkpoints
never matter. Two checkpoints reserved at one edge are ordered by slot.

Reservation
-----------

The offer is computed from the next state at the end of each cycle and
registered. ``ck_avail_id`` holds the lowest free ids in slot order and is
shared by both threads. ``ck_avail_valid`` holds one thermometer per thread
(bits ``t*CKPT_PER_GROUP`` up) and comes straight from flops, and rename picks
the thread's word itself. No path runs through the unit from ``rn_ck_tid`` to
an output.

A thread may take checkpoints only while the free count after taking them
still covers the reserve owed to every other thread. The reserve owed to
thread ``u`` is ``CKPT_RESERVE`` less what ``u`` holds, floored at zero. With
16 checkpoints and a reserve of 2, a thread in a long miss can hold at most 14
while the other holds none, so the other thread can always place a group with
two branches. The small build has one thread and a reserve of 0.

``rn_ck_reserve[i]`` marks ``ck_avail_id[i]`` live for ``rn_ck_tid`` at the
edge. The next offer is computed from the state after that edge, so an id is
never offered twice and two groups back to back cannot take the same
checkpoint. A reservation by a thread that is redirected in the same cycle is
dropped, because its group in RN1 is killed.

Write, resolve and restore
--------------------------

``rn_ck_write[i]`` stores ``rn_ck_write_map`` slot ``i`` into checkpoint
``rn_ck_write_id[i]``, but only when that checkpoint is live and owned by
``rn_ck_write_tid`` in the cycle of the write. The check is made in that
cycle and the map is held in a write register for one cycle before it enters
the store, because the maps leave RN2 late in the cycle. A restore of the
checkpoint in the cycle after the write takes its map from the write
register, so the delay cannot be seen at the ports.

A resolution (``br_valid[i]``) frees its checkpoint at the edge. Up to
``BR_RESOLVE`` resolutions are taken per cycle.

A mispredict of thread ``t`` (``redir_kind`` 0) on a checkpoint that ``t``
holds raises ``ck_restore_valid[t]`` in the same cycle, with the stored map on
``ck_restore_map[t]``. Rename loads it at the end of that cycle. At the same
edge the checkpoint and every younger checkpoint of ``t`` are freed, reserved
ones included, so the ids held by a killed RN2 group come back this way. The
freed ids are offered from the next cycle.

Commit maps and walk
--------------------

Every commit slot (``rl_valid`` and ``rl_commit``) writes entry
``{rl_fp, rl_lreg}`` of its thread's commit map with ``rl_tag``. Slots are
applied in order, so the highest slot wins on one entry. Entry 0 (integer x0)
is never written and stays ``ZERO_TAG``.

An exception or flush of thread ``t`` (``redir_kind`` 1 or 2) frees every checkpoint of ``t`` and starts the walk.
In the first cycle after reset it starts no walk, because no group has been
renamed yet and the speculative maps still equal the commit maps. Rename is
then ready from the second cycle after reset, as the interface requires.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``ck_walk_busy[t]``
     - ``ck_walk_valid[t]``
     - ``ck_walk_step[t]``
   * - R (redirect)
     - 1
     - 0
     - \-
   * - R+1 ... R+WALK_STEPS
     - 1
     - 1
     - 0 ... WALK_STEPS-1
   * - R+WALK_STEPS+1
     - 0
     - 0
     - \-

In each walk cycle ``ck_walk_tag[t]`` holds commit-map entries
``step*WALK_RATE + k``, read from the commit map as it stands in that cycle.
Commits of cycle R are in the map from R+1, so they are copied. A new flush
during the walk restarts it at step 0 from the following cycle. A mispredict
of a walking thread names a checkpoint that is no longer live, so it is an
error with no restore and the walk goes on.

Errors
------

``ck_err`` is high for one cycle in the cycle after a resolution that names
a free checkpoint or a mispredict that names a checkpoint its thread does not
hold. The bad request has no effect. The error leaves a flop because the
control block takes it into its sticky status bit through set logic of its
own, and a net between units may run logic on one side only.

Events in one cycle
-------------------

.. list-table::
   :header-rows: 1

   * - Events
     - Outcome
   * - Mispredict of ``t`` and a reservation by the other thread
     - The reservation takes ids free at the start of the cycle, and the ids
       freed by the mispredict are offered from the next cycle
   * - Mispredict or flush of ``t`` and a reservation by ``t``
     - The reservation is dropped
   * - Resolution of a checkpoint that a mispredict frees as younger
     - Both free it, no error
   * - Two resolution slots naming one checkpoint
     - It is freed once, with no error
   * - A redirect of kind 3
     - Ignored, as if no redirect were presented
   * - Flush of ``t`` and commits of ``t``
     - Commits are in the map before the first walk read
   * - Flush of ``t`` during its walk
     - The walk restarts at step 0

Checks
------

The bound checker ``alp_ckpt_sva`` holds: offered ids are free and distinct,
a reservation is of an offered id and leaves it live for its thread, no
reservation or write comes from a killed group, a write names a checkpoint its
thread holds, the free count equals the checkpoints not live, the free count
covers the reserve owed to all threads, a restore names a live checkpoint of
its thread and frees it, a flush frees every checkpoint of its thread, and the
walk runs its steps in order with busy and valid as in the table above. The
reorder buffer must send no commit for a thread in its walk, which is checked
too.

We ran the unit on its own in the simulator with the checker bound, under a
random driver and an independent C++ model (offers, restore maps, walk tags,
free count and errors), for 150,000 cycles per build without a mismatch. That
driver is not part of the repository. The unit is tested in the repository
together with rename in ``dv/unit/rename`` and at the top level.

Timing
------

The longest path runs from ``redir_ckpt`` through the age-matrix row select,
the free mask, the next live vector, the free-id search and the reserve
arithmetic into the offer registers, about 25 gate levels. The restore map is
a 16-to-1 multiplexer of 576 bits per thread on the way to the rename map
tables, with the write register ahead of it. The store write starts from the
write register, so the late maps of RN2 and the store select, which fans out
to every checkpoint, sit in separate cycles.
