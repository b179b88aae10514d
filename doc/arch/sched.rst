.. ============================================================================
.. sched.rst : interval scheduler datasheet
.. ============================================================================

=============================
fj_sched Interval Scheduler
=============================

1 Design
========

The interval scheduler owns the epoch (global interval number ``gin``, stamp
within the redo generation, and generation ``gen``) and the quiesce handshake
with the L2. It is a small state machine with a 32-bit period counter and a
32-bit acknowledge timer. Every output is registered.

After reset the epoch is zero. ``i_start`` advances ``gin`` and ``gen`` by
one, clears the stamp and the period counter, and stops the period counter
until ``i_start_done``. The new epoch is visible from the cycle after
``i_start``.

1.1 Checkpoint
--------------

While ``i_enable`` is high and ``i_start_done`` has been seen, the period
counter counts every cycle. It is cleared in the cycle that ``o_advance`` is
high. A checkpoint starts when the counter reaches ``undo_period``, or after
a pulse on ``i_sw_ckpt`` or ``i_force_ckpt``. With the scheduler idle,
``o_quiesce_req`` rises exactly ``undo_period`` cycles after the cycle in
which ``o_advance`` was high, and two cycles after a request pulse.

A checkpoint raises ``o_quiesce_req`` in ``CHECKPOINT`` mode and waits for
``i_quiesce_ack``. In the next cycle ``o_advance`` is high for one cycle and
``o_epoch`` already shows the new epoch. Writes accepted in that cycle belong
to the old interval. The request falls one cycle later, and the scheduler
waits for the acknowledge to fall before it starts anything else.

A request pulse is remembered until the next advance. A pulse that arrives in
or after the cycle that decides the advance is kept, so it causes a further
checkpoint.

1.2 Epoch update
----------------

Every advance adds one to ``gin``. The stamp and generation change as in the
table below, where the boundary is due when ``stamp + 1 >= redo_ratio`` and
allowed when ``i_slot_ready`` is high and ``i_redo_hold`` and
``i_hold_commit`` are low. These inputs are sampled in the cycle before
``o_advance``.

.. list-table:: Epoch update at an advance
   :header-rows: 1

   * - Advance
     - New generation when
     - Otherwise
   * - Checkpoint
     - Boundary due and allowed
     - ``stamp + 1``
   * - Rollback
     - Stamp is 127, or boundary due and allowed
     - ``stamp + 1``

A new generation clears the stamp, adds one to ``gen`` and pulses
``o_redo_boundary`` with ``o_advance``. A boundary that is due but not allowed
is postponed one undo interval at a time while the stamp keeps counting. At
stamp 127 no checkpoint starts, from the period or from a request, until the
boundary is allowed, so the undo interval is lengthened instead.

``o_boundary_wait`` is a register that rises with the first advance that
postpones a due boundary, or with the first cycle in which a wanted
checkpoint is held back for the boundary, and falls with the boundary, a
start, the advance after a restart or the engine turned off. The trie
escalates its background writes while it is high.

A pulse on ``i_force_redo`` (redo abort) or ``i_force_lost`` (lost trie)
makes the boundary due at the next advance. Until that boundary is taken, a
checkpoint starts only while the boundary is allowed, so the advance after an
abort waits for the fold that holds ``i_redo_hold`` and is always the
boundary. A rollback advance cannot wait. It takes the boundary only if it is
allowed, and the request is otherwise kept for the next checkpoint.

``o_overrun`` is pulsed once per generation when a checkpoint is wanted at
stamp 127 (period reached or a request pending) while ``i_hold_commit`` is
high. The committer then aborts the checkpoint of the previous trie.

After an ``i_restart`` pulse the next advance of either kind starts a new
generation whatever the boundary conditions, and ``o_redo_boundary`` stays
low. The restore that pulses it has started the trie walker, the filter and
the undo-log writer again, so the committer has no previous trie to take.
That advance also clears the forced and lost boundary requests. Its
generation is one more than the larger of ``gen`` and the value taken from
``i_restart_gen`` with the pulse, which is the last generation of the
restored point, so generations keep rising after a power loss.

2 Ports
=======

The scheduler has the ports below, besides ``i_clk`` and ``i_rst_n``.

.. list-table:: fj_sched ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``
     - in
     - ``undo_period``, ``redo_ratio`` (1 to 127) and ``quiesce_timeout`` are used
   * - ``i_enable``, ``i_start``, ``i_start_done``
     - in
     - Engine on, start pulse, start finished
   * - ``o_epoch``, ``o_advance``
     - out
     - Current epoch, advance pulse
   * - ``o_quiesce_req``, ``o_quiesce_mode``, ``i_quiesce_ack``
     - out, out, in
     - Four-phase handshake with the L2
   * - ``i_sw_ckpt``, ``i_force_ckpt``
     - in
     - Checkpoint request pulses
   * - ``i_rb_req``, ``o_rb_quiesced``, ``i_rb_done``
     - in, out, in
     - Rollback quiesce
   * - ``i_freeze``
     - in
     - Hold a ``CHECKPOINT`` quiesce with no advance
   * - ``i_mark_pend``
     - in
     - The interceptor still holds the mark of the last advance
   * - ``i_slot_ready``, ``i_redo_hold``, ``i_hold_commit``
     - in
     - Redo boundary allowed
   * - ``i_force_redo``, ``i_force_lost``
     - in
     - Boundary forced after a redo abort or a lost trie
   * - ``o_mid``, ``o_overrun``
     - out
     - Copy start advance, overrun at stamp 127
   * - ``i_restart``, ``i_restart_gen``
     - in
     - The units were started again by a restore, and the last generation
       of the restored point
   * - ``o_redo_boundary``
     - out
     - New generation, with ``o_advance``
   * - ``o_boundary_wait``
     - out
     - A due redo boundary waits to be allowed
   * - ``o_timeout``
     - out
     - One pulse per request not acknowledged in time
   * - ``o_quiescing``
     - out
     - ``o_quiesce_req`` is high, or ``i_quiesce_ack`` was high in the cycle
       before

No quiesce request is raised from idle while ``i_mark_pend`` is high. The
filter can hold the mark for a long time when its miss queue is full, and a
second advance in that time would change the epoch that the mark carries, so
one interval would never be seen by the filter. A checkpoint, rollback or
freeze that comes meanwhile is served once the mark is taken, in the usual
order of priority.

3 Rollback and freeze
=====================

``i_rb_req`` is a level. From idle it raises the request in ``ROLLBACK``
mode. If a checkpoint request is raised and not yet acknowledged, the mode
changes to ``ROLLBACK`` and the checkpoint's advance is cancelled. If the
checkpoint has been acknowledged, it finishes in ``CHECKPOINT`` mode and the
rollback quiesce follows. A checkpoint that is held at stamp 127 with the
acknowledge high is dropped with no advance when a rollback is requested.

After the acknowledge, ``o_rb_quiesced`` is high until ``i_rb_done``. The
rollback advance then pulses ``o_advance`` with the epoch update of 1.2, and
the request falls in ``ROLLBACK`` mode, so the L2 invalidates its lines. If
``i_rb_req`` falls while ``o_rb_quiesced`` is high and ``i_rb_done`` has not
been seen, the request is dropped with no advance.

``i_freeze`` is a level with priority below a rollback from idle. It raises
the request in ``CHECKPOINT`` mode, or takes over a checkpoint request that
is already raised, and holds it with no advance while it stays high. When it
falls the request is dropped with no advance. A checkpoint that was taken over
is still pending, so it runs after the freeze. A rollback request is not
served while a freeze holds the quiesce. The mode never changes while the
acknowledge is high.

4 Timeout
=========

If ``i_quiesce_ack`` is still low ``quiesce_timeout`` cycles after
``o_quiesce_req`` rose, ``o_timeout`` pulses once in that cycle and the
request stays high. A mode change does not restart the timer. A value of zero
disables the timeout.

5 Assertions
============

The module carries the concurrent assertions below under ``FJ_ASSERT``.

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Property
   * - ``a_req_rise``, ``a_req_fall``
     - Four-phase order of request and acknowledge
   * - ``a_advance_acked``, ``a_one_advance``
     - One advance per quiesce, only after the acknowledge
   * - ``a_stamp_wrap``
     - An advance from stamp 127 starts a new generation
   * - ``a_boundary_with_advance``
     - ``o_redo_boundary`` only with ``o_advance``
   * - ``a_restart_generation``
     - The advance after ``i_restart`` takes stamp 0 and no boundary
   * - ``a_mode_stable``
     - Mode stable while the acknowledge is high
   * - ``a_epoch_change``
     - The epoch changes only at an advance or after a start

6 Verification
==============

The unit testbench (``dv/unit/sched``) runs an L2 model with a programmable
acknowledge delay and compares every cycle's epoch and every boundary pulse
with a reference epoch kept in the testbench. At every advance it also
checks ``o_boundary_wait`` against the reference, high exactly when a due
boundary was not taken. The directed cases and their
results are listed below, with a period of 60 cycles and a timeout of 50.

.. list-table:: Unit test cases
   :header-rows: 1

   * - Case
     - Checked
   * - Period
     - Request exactly 60 cycles after each advance, boundary every third advance
   * - Software and forced checkpoints
     - Request two cycles after the pulse, a pulse during a checkpoint remembered
   * - Postponement
     - Stamp keeps counting without a slot or with the redo hold
   * - Stamp 127
     - No checkpoint without a slot, new generation once allowed
   * - Timeout
     - One pulse exactly 50 cycles after the request
   * - Rollback
     - From idle, during an unacknowledged checkpoint, after a checkpoint advance,
       and at stamp 127
   * - Freeze
     - From idle and during a checkpoint, held with no advance

Both Verilator 5.052 and Icarus Verilog 13 pass every case.
