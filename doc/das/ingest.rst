Ingest
======

The ingest (``cfi_das_ingest``) takes one beat of four channels per cycle from the AXI4-Stream port, checks
the framing of every beat against the configuration of the firing it belongs to, and writes the four samples
of each beat into the channel buffers of the four lanes that own those channels. A firing fills one half of
the buffers, and the ingest owns the writer side of the half handover with the line generator. For every
firing whose first line fits the line table it pushes one descriptor (``cfi_das_desc_t``) to the line
generator on the edge that accepts the firing start, and when the firing completes it releases its half to
the reader on the edge that accepts the W-th beat. The line generator chapter describes the reader side.

The beat is decoded in the cycle it is accepted. The events to the control unit, the descriptor push and the
release or drop of a fill are driven in that cycle, so they take effect on the edge that accepts the beat.
The write to the lanes leaves through a delay line, and the ready is a flop.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``, ``s_axis_tdata_i``, ``s_axis_tuser_i``
     - in, out, in, in
     - Input stream, see the interface chapter
   * - ``enable_i``
     - in
     - ENABLE register bit
   * - ``active_cfg_i``, ``pending_cfg_i``
     - in
     - Active and shadow sets of the control unit
   * - ``commit_pending_i``
     - in
     - A legal commit request is pending
   * - ``commit_apply_o``
     - out
     - The edge at the end of this cycle accepts a firing start that takes the pending set
   * - ``firing_open_o``
     - out
     - A firing is being written (STATUS[2])
   * - ``firing_start_o``, ``firing_start_page_o``
     - out
     - The edge at the end of this cycle accepts a firing start while ENABLE is 1, with the firing's page
   * - ``firing_complete_o``
     - out
     - The edge at the end of this cycle accepts the W-th beat of a firing
   * - ``firing_drop_o``, ``firing_drop_page_o``
     - out
     - The edge at the end of this cycle drops a firing for its first line or because ENABLE is 0
   * - ``firing_cut_o``, ``firing_cut_page_o``
     - out
     - The edge at the end of this cycle drops the open firing because a firing start cut it short
   * - ``stray_beat_o``
     - out
     - The edge at the end of this cycle accepts a stray beat
   * - ``write_o``
     - out
     - Delayed write bus to the lanes (``cfi_das_write_t``)
   * - ``desc_valid_o``, ``desc_ready_i``, ``desc_o``
     - out, in, out
     - Descriptor push on the edge that accepts the firing start
   * - ``fill_release_o``
     - out
     - The open firing is complete, and its half passes to the reader on this edge
   * - ``fill_drop_o``
     - out
     - The open firing is dropped on this edge, and its descriptor is void
   * - ``read_release_i``
     - in
     - The reader presents its last issue from its oldest half in this cycle

Framing
-------

The ingest keeps the position of the next beat in its firing as a channel group g (0 to C/4 - 1) and a sample
n (0 to N_in - 1), each compared with its limit from the firing's configuration, and a state: idle, writing,
or discarding after a first-line drop. While ENABLE is 1 an accepted beat is handled as follows.

.. list-table::
   :header-rows: 1

   * - Beat
     - State
     - Action
   * - TUSER[0] set, L + M ≤ 512
     - any
     - Opens a firing at (n, g) = (0, 0) and writes the beat. An open firing is cut short.
   * - TUSER[0] set, L + M > 512
     - any
     - The firing is dropped at once and its W beats are discarded. An open firing is cut short.
   * - TUSER[0] clear
     - writing
     - Written at the next position. The W-th beat completes the firing.
   * - TUSER[0] clear
     - discarding
     - Discarded. The W-th beat ends the discarded firing.
   * - TUSER[0] clear
     - idle
     - Stray

L is TUSER[10:2] of the firing start and M the LINES value of the firing's set. A firing start in the
discarding state opens a new firing and drops nothing, so a firing dropped for its first line is counted once.
While ENABLE is 0 every accepted beat is stray, and a writing firing is dropped in the first cycle that
``enable_i`` reads 0, whether or not a beat arrives. A discarded firing simply ends then, and its remaining
beats are stray.

A firing is open (``firing_open_o``, STATUS[2]) only in the writing state. A firing dropped for its first
line is never open, but the ready stays high for its beats, which are neither written nor stray.

Configuration capture
---------------------

A firing start takes ``pending_cfg_i`` when ``commit_pending_i`` is high in its cycle and ``active_cfg_i``
otherwise, and ``commit_apply_o`` is high in the same cycle so that the control unit applies the set on that
edge. The first-line check, the limits of the framing counters and the descriptor all use the chosen set. The
limits and the page are registered at the firing start, so a commit while a firing is open does not change it.

Events
------

Every event is combinational from the accepted beat and the registered state, and refers to the edge at the
end of its cycle.

.. list-table::
   :header-rows: 1

   * - Case
     - Events in the cycle
   * - Firing start, L + M ≤ 512, nothing open
     - ``firing_start_o``, ``desc_valid_o``
   * - Firing start that cuts an open firing short
     - ``firing_start_o``, ``firing_cut_o`` with the open firing's page, ``fill_drop_o``, and ``desc_valid_o``
       when L + M ≤ 512
   * - Firing start, L + M > 512
     - ``firing_start_o``, ``firing_drop_o`` with the new firing's page, no descriptor
   * - W-th beat of a written firing
     - ``firing_complete_o``, ``fill_release_o``
   * - First cycle with ENABLE 0 and a firing open
     - ``firing_drop_o`` with the open firing's page, ``fill_drop_o``
   * - Stray beat
     - ``stray_beat_o``

``firing_cut_o`` and ``firing_drop_o`` are both high when a firing start cuts an open firing short and is
itself dropped for its first line, so that two firings are counted. ``fill_drop_o`` is raised only for a
firing that pushed a descriptor.

Writes
------

Beat (n, g) carries channels 4g to 4g + 3 of sample n. Channel c is owned by lane c mod 32 in slot c / 32, so
the beat goes to the four lanes of quad g mod 8 in slot g / 8. The write record carries the half, the slot,
the quad, the sample index n and the four samples, and the lane at position j of the quad takes sample j.

The record of a beat accepted on the edge that ends cycle b is presented on ``write_o`` in cycle
b + IngestWriteDelay, through a delay line of IngestWriteDelay flops whose valid bits are reset. The lane adds
LaneWriteLatency, so the write reaches the RAM port RamLatency cycles after the accepting edge, exactly as
late as a read reaches it after its issue. Ownership therefore changes hands at the ingest and at the line
generator, and both sides reach the RAM ports in that order. Only beats of a written firing produce a record.

Half handover
-------------

The ingest keeps, for each half, whether it belongs to the reader, the half it writes, and the half that the
reader releases next. Halves are filled and read in turn. A completed firing passes its half to the reader and
the writer moves to the other half. A dropped firing keeps its half, and the next firing writes it again from
the start.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``desc_valid_o``
     - Pushes the firing's descriptor on the edge that accepts its start, with the half it writes
   * - ``fill_release_o``
     - The edge accepts the W-th beat. The line generator may present the firing's first issue in the next
       cycle.
   * - ``fill_drop_o``
     - The edge drops the most recently pushed firing. Its descriptor, its fetch and any point computed for it
       are discarded.
   * - ``read_release_i``
     - The line generator presents the last issue of its oldest firing in this cycle. The half is free for the
       ingest from the next cycle.

``s_axis_tready_o`` is a flop. It is low in reset and rises on the first edge with ``rst_ni`` high. It is
loaded every cycle with the state after the edge: high while a firing is being written or discarded, and
otherwise high exactly when the half that the next firing would write does not belong to the reader. A
release in cycle c therefore raises the ready in cycle c + 1, and a beat can be taken into the half in that
cycle. The reader's last read and the writer's first write of the half then reach the RAM ports in
consecutive cycles. With the ready low every beat waits, stray beats included.

The descriptor has no handshake of its own. The line generator holds two descriptors, and a third can only
be pushed after one has left or with the drop of the newest, so ``desc_ready_i`` is high whenever a
descriptor is pushed, which an assertion checks.

Throughput
----------

At a fixed configuration the ingest takes a beat in every cycle across firings while the reader releases each
half no later than the cycle in which the next firing's last beat is accepted. With R ≤ W that holds, and with
R > W the ready falls for exactly R - W cycles a firing in the steady state. The block's throughput tests measure both at the top (``make test``).

Assertions
----------

The unit checks that a descriptor is pushed only with room, that every beat written lands in a half that the
reader does not hold, that a read release names a half that the reader holds, that the ready flop equals the
registered state, that a firing never both completes and drops, that ``commit_apply_o`` comes only with a
pending request and ENABLE, that nothing is written while ENABLE is 0, that the position stays inside the
firing, and that every descriptor ends in exactly one release or one drop.
