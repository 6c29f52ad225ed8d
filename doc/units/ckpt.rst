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
   * - Release bit per checkpoint (freed in the cycle before)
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
   * - Offer registers (lowest free ids, offer and further thermometer per
       thread)
     - 2 x 4, 2 x 2, 2 x 2
     - ids 0 and 1, both thermometers full
   * - Thread-live vector
     - 2 x 16
     - 0
   * - Free count
     - 5
     - ``NUM_CKPTS``
   * - Walk active bit and step per thread
     - 2 x (1 + 3)
     - idle, step 0
   * - Walk tag register per thread
     - 2 x 8 x 9
     - none (data only)
   * - Write register (valid, id and map per slot)
     - 2 x (1 + 4 + 576)
     - invalid, id and map none (data only)
   * - Restore valid and restore map per thread
     - 2 x (1 + 576)
     - invalid, map none (data only)
   * - Error flop
     - 1
     - 0
   * - First-cycle flag
     - 1
     - 0

A checkpoint that a resolution, mispredict or flush frees stays live for one
more cycle with its release bit set, and leaves the live vector at the edge
after. In that cycle it is no longer owned. The checks of resolutions,
mispredicts and writes read the owned vector (live and not released), so it
takes no request, while the offer and the free count still count it live.
This keeps the redirect and resolution ports off the offer path.

Age is kept as a matrix rather than as sequence numbers. When checkpoint
``d`` is offered to the considered thread, column ``d`` is set from the live
checkpoints of that thread and row ``d`` is cleared, whether or not rename
reserves it, so the late reserve bits do not reach the matrix. An offered
checkpoint is not live, and a row is only read through the owned vector, so
the bits of an offer that was not taken and those left over from freed
checkpoints never matter. The two checkpoints offered at one edge are
ordered by slot.

The thread-live flops (``ck_thread_live``) are formed twice from flops for
each checkpoint, once as kept and once as taken by the reservation, and the
reserve bits, qualified by a slot decode that also comes from flops, select
between the two at the end.

Reservation
-----------

The offer is computed from the next live vector at the end of each cycle and
registered. The base figures (free count and the count each thread holds)
are taken once from the owned vector, which comes from flops. Each of the
four sets of reserved slots only takes its own ids out of them, and the
lowest free ids are found by prefix ORs. ``ck_avail_id`` holds the lowest
free ids in slot order and is shared by both threads. ``ck_avail_valid``
holds one thermometer per thread (bits ``t*CKPT_PER_GROUP`` up) and comes
straight from flops, and rename picks the thread's word itself.
``ck_avail_more`` is a second thermometer per thread, also from flops, whose
bit ``s`` is set when the thread could take ``CKPT_PER_GROUP + s + 1``
checkpoints under the reserve rule below. Only rename's bound checker reads
it, to judge the thread choice against the unit's own offer. No path runs
through the unit from ``rn_ck_tid`` to an output.

A thread may take checkpoints only while the free count after taking them
still covers the reserve owed to every other thread. The reserve owed to
thread ``u`` is ``CKPT_RESERVE`` less what ``u`` holds, floored at zero. With
16 checkpoints and a reserve of 2, a thread in a long miss can hold at most 14
while the other holds none, so the other thread can always place a group with
two branches. The small build has one thread and a reserve of 0.

``rn_ck_reserve[i]`` marks ``ck_avail_id[i]`` live for ``rn_ck_tid`` at the
edge. The next offer is computed from the state after that edge, so an id is
never offered twice and two groups back to back cannot take the same
checkpoint. A reservation by a thread with a redirect that acts in the same
cycle (see ``ck_thread_live`` under Ports) is dropped, because its group in
RN1 is killed. Ids freed in cycle C are offered from C+2.

Write, resolve and restore
--------------------------

``rn_ck_write[i]`` stores ``rn_ck_write_map`` slot ``i`` into checkpoint
``rn_ck_write_id[i]``, but only when that checkpoint is owned by
``rn_ck_write_tid`` in the cycle of the write and that thread has no
redirect that acts in the cycle. Rename sends the write from its flops, so
the write of a group killed in RN2 reaches the unit and is dropped here. The
check is made in that cycle and the map is held in a write register for one
cycle before it enters the store, because the maps leave RN2 late in the
cycle. A restore of the checkpoint in the cycle after the write takes its
map from the write register, so the delay cannot be seen at the ports.

A resolution (``br_valid[i]``) in cycle C releases its checkpoint, which is
free from C+2. Up to ``BR_RESOLVE`` resolutions are taken per cycle. A
resolution is not checked against a thread, and frees the checkpoint it
names whichever thread owns it.

A mispredict of thread ``t`` (``redir_kind`` 0) in cycle C on a checkpoint
that ``t`` owns is registered. ``ck_restore_valid[t]`` is high in C+1, with
the map read in C on ``ck_restore_map[t]``, and rename loads it at the end of
C+1. No group of ``t`` reads the map before C+2, because the redirect killed
every group of ``t`` in rename in C and a group presented in C+1 reaches RN1
in C+2. The checkpoint and every younger checkpoint of ``t`` are released in
C, reserved ones included, so the ids held by a killed RN2 group come back
this way. They are offered from C+2.

Commit maps and walk
--------------------

Every commit slot (``rl_valid`` and ``rl_commit``) writes entry
``{rl_fp, rl_lreg}`` of its thread's commit map with ``rl_tag``. Slots are
applied in order, so the highest slot wins on one entry. Entry 0 (integer x0)
is never written and stays ``ZERO_TAG``.

An exception or flush of thread ``t`` (``redir_kind`` 1 or 2) frees every
checkpoint of ``t`` and starts the walk. In the first cycle after reset it
starts no walk, because no group has been renamed yet and the speculative
maps still equal the commit maps. Rename is then ready from the second cycle
after reset, as the interface requires.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``ck_walk_busy[t]``
     - ``ck_walk_valid[t]``
     - ``ck_walk_step[t]``
   * - R (redirect)
     - 0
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

Both walk outputs come from the walk flop and are always equal. Rename keeps
the thread out of RN1 in cycle R from its own redirect input.

In each walk cycle ``ck_walk_tag[t]`` holds commit-map entries
``step*WALK_RATE + k``, read from the commit map as it stands in that cycle.
The tags are registered. At each edge the entries of the next step are read
from the commit map with the commits of the cycle applied, which is the map
of the next cycle. Commits of cycle R are in the map from R+1, so they are
copied. A new flush during the walk restarts it at step 0 from the following
cycle. In the cycle of that flush the walk goes on at its old step, and the
restarted walk writes every entry again. A mispredict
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
       freed by the mispredict are offered from the second cycle after
   * - Resolution or mispredict of a checkpoint released in the cycle before
     - An error, as for a free checkpoint
   * - Write of a group whose thread has a redirect that acts in the cycle
     - Dropped
   * - Mispredict that acts, exception or flush of ``t``, and a reservation
       by ``t``
     - The reservation is dropped
   * - Mispredict of ``t`` on a checkpoint that ``t`` does not hold, and a
       reservation or write by ``t``
     - The reservation or write is taken, and the mispredict only sets the
       error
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

Ports
-----

The redirect, resolution and release ports are those of ``alp_top``.
``rn_ck_tid`` is rename's pick thread (``rn_pick_tid``).

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``rn_ck_tid``
     - in
     - Thread of the group in RN1
   * - ``ck_avail_valid``, ``ck_avail_id``
     - out
     - Offer, one thermometer per thread and the lowest free ids in slot
       order, from flops
   * - ``ck_avail_more``
     - out
     - Checkpoints each thread could take beyond one group's worth, one
       thermometer per thread, from flops
   * - ``rn_ck_reserve``
     - in
     - Takes each offered id for ``rn_ck_tid`` as the group enters RN2
   * - ``rn_ck_write``, ``rn_ck_write_id``, ``rn_ck_write_tid``,
       ``rn_ck_write_map``
     - in
     - Checkpoint writes of the RN2 group. The valid, id and thread leave
       rename's flops, and the maps end in the write register here
   * - ``redir_valid``, ``redir_kind``, ``redir_ckpt``
     - in
     - Redirects per thread
   * - ``br_valid``, ``br_ckpt``
     - in
     - Resolutions of correctly predicted branches
   * - ``rl_valid``, ``rl_commit``, ``rl_tid``, ``rl_fp``, ``rl_lreg``,
       ``rl_tag``
     - in
     - Release bus, whose commit slots write the commit maps
   * - ``ck_restore_valid``, ``ck_restore_map``
     - out
     - Restore of a thread's map, a cycle after its mispredict, from flops
   * - ``ck_walk_busy``, ``ck_walk_valid``, ``ck_walk_step``, ``ck_walk_tag``
     - out
     - Walk per thread, as in the table above, from flops
   * - ``ck_free_count``
     - out
     - Free checkpoints, read as CKPT_FREE
   * - ``ck_thread_live``
     - out
     - Checkpoints held by each thread in this cycle (bit t * NUM_CKPTS + c),
       live and not being released, from flops. Every unit that acts on
       redirects qualifies mispredicts with it
   * - ``ck_err``
     - out
     - Error pulse, from a flop

Checks
------

The bound checker ``alp_ckpt_sva`` holds: offered ids are free and distinct,
a reservation is of an offered id and leaves it live for its thread, no
reservation comes from a killed group, a write that is not killed names a
checkpoint its thread owns, the free count equals the checkpoints not live,
the free count covers the reserve owed to all threads, a restore follows
exactly the good mispredicts of the cycle before, a restored checkpoint is
released and then free, a flush releases every checkpoint of its thread, and
the walk runs its steps in order with busy and valid as in the table above.
The reorder buffer must send no commit for a thread in its walk, but for the
cycle of a flush that restarts it, which is checked too.

The unit testbench (``dv/unit/ckpt/run.sh``) runs directed cases and a random
driver against an independent C++ model (both offer thermometers of every
thread, restore maps, walk tags,
free count and errors) with the checker bound. The unit is also tested
together with rename in ``dv/unit/rename`` and at the top level.

Timing
------

The offer starts from the live, release and owner flops, and the reservation
from rename selects one of the four prepared offers at the end. The redirect
and resolution ports end in the release, restore, error and walk flops, so
no top-level input runs through the offer logic. The restore map is a
16-to-1 multiplexer of 576 bits per thread with the write register ahead of
it, and it ends in the restore register. Every output of the unit leaves a
flop. The store write starts from the write register, so the late maps of
RN2 and the store select, which fans out to every checkpoint, sit in
separate cycles. ``rn_ck_reserve`` runs logic on both sides of the border,
because the offer of the next cycle must know which ids it takes
(``make pnr-borders``).

Synthesis and layout figures of the unit are given in the README (Measured
results). The worst large path with ideal clocks runs from ``rn_ck_reserve``
through the offer select to the offer id flops.
