Ingest
======

The ingest (``cfi_ecf_ingest``) takes one sample per cycle from the AXI4-Stream port, checks the framing of
every beat against the configuration of the block it belongs to, and writes the samples of a block in arrival
order into the corner-turn bank that it owns. Sample p of frame n lands at address n·P + p, which is a plain
counter from 0. For every well-formed block it releases the bank after the last sample and pushes one
descriptor (``cfi_ecf_desc_t``) with the block's configuration to the corner turn. The corner turn chapter
describes the banks and the reader.

Each beat is decoded in the cycle it is accepted. Every decision is registered there, so the write, the
release, the descriptor, the counter events and the page events appear on the unit's outputs one cycle after
the beat. Only ``commit_apply_o`` is driven in the accepting cycle, because the control unit applies the commit
on that same edge.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``, ``s_axis_tdata_i``, ``s_axis_tuser_i``
     - in, out, in, in
     - Input stream, TUSER[0] frame start, TUSER[1] block start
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
     - The edge at the end of this cycle accepts a block start that takes the pending set
   * - ``block_open_o``
     - out
     - A block is open (STATUS[2])
   * - ``block_accepted_o``
     - out
     - Pulse, a block completed well-formed
   * - ``block_dropped_o``
     - out
     - Pulse, a block was dropped
   * - ``stray_beat_o``
     - out
     - Pulse, a beat was accepted and discarded
   * - ``page_hold_o``, ``page_hold_page_o``
     - out
     - Pulse with the start page of a block whose block start was accepted
   * - ``page_drop_o``, ``page_drop_page_o``
     - out
     - Pulse with the start page of a dropped block
   * - ``write_o``, ``write_addr_o``, ``write_data_o``, ``write_release_o``
     - out
     - Bank write, see the corner turn chapter
   * - ``write_ready_i``
     - in
     - Per-bank write grant of the corner turn for the cycle after next
   * - ``desc_valid_o``, ``desc_ready_i``, ``desc_o``
     - out, in, out
     - Descriptor push, the configuration captured at the block start and the bank released

Framing
-------

The ingest keeps the position of the next beat in its block as a pixel counter and a frame counter, each compared
with its limit (P-1, N-1) taken from the block's configuration, a flag that says the next beat is the first of a
frame, and the write address. While ENABLE is 1 an accepted beat is handled as follows.

.. list-table::
   :header-rows: 1

   * - Beat
     - Block open
     - Action
   * - TUSER[1] set
     - no
     - Opens a block, written at address 0
   * - TUSER[1] set
     - yes
     - Cut short. The open block is dropped, and the beat opens the next block at address 0 of the same bank.
   * - TUSER[1] clear
     - no
     - Stray
   * - TUSER[0] differs from the frame-start flag
     - yes
     - Framing error. The block is dropped and the beat is stray.
   * - TUSER[0] agrees
     - yes
     - Written at the next address. The P·N-th beat completes the block.

TUSER[0] is ignored on a block-start beat. A framing error covers both an early frame start (TUSER[0] set on a
beat that is not a frame's first) and a missing one (TUSER[0] clear on the first beat of frames 1 to N-1, a
frame longer than P). The block ends with its P·N-th beat and is closed, so every later beat up to the next
block start is stray, whatever its TUSER[0]. A dropped block is closed too, so the beats after a framing error
are stray until the next block start.

While ENABLE is 0 every accepted beat is stray, the block-start beats included, and an open block is dropped in
the first cycle that ENABLE reads 0, whether or not a beat arrives. Beats before the first block start after
ENABLE is set find no open block and are stray as well.

Configuration capture
---------------------

The configuration of a block is captured on the edge that accepts its block start and is used for the framing
check and the descriptor. If ``commit_pending_i`` is high in that cycle, ``commit_apply_o`` is high, the block
takes ``pending_cfg_i`` in place of ``active_cfg_i``, and the control unit copies the same set into the active
set on that edge. ENABLE is 1 whenever a block start is accepted, so ``commit_apply_o`` is never raised while
ENABLE is 0. The captured set changes only at the next block start, so a commit that applies while a block is
open never changes that block.

Events
------

.. list-table::
   :header-rows: 1

   * - Output
     - Pulses one cycle after
   * - ``write_o``
     - a beat that opens a block or is written into it
   * - ``write_release_o``, ``desc_valid_o``, ``block_accepted_o``
     - the P·N-th beat of a block, together with its write
   * - ``block_dropped_o``, ``page_drop_o``
     - a framing error, a cut-short block start, or the first cycle with ENABLE 0 and a block open
   * - ``stray_beat_o``
     - a stray beat, the beat with a framing error included
   * - ``page_hold_o``
     - an accepted block start while ENABLE is 1

``page_hold_page_o`` carries the start page of the new block and ``page_drop_page_o`` that of the dropped one.
A cut-short block start raises a drop of the old block and a hold of the new one in the same cycle. Every hold
is followed by exactly one drop or one descriptor, and a descriptor's block keeps its page until the eigen
solver releases it at publication. ``block_open_o`` is the open flag itself. It rises one cycle after the block
start and falls one cycle after the beat that ends or drops the block, in the cycle in which
``block_accepted_o`` or ``block_dropped_o`` pulses.

Flow control
------------

``s_axis_tready_o`` is a flop. It is cleared by reset, so it is low in reset and rises on the first clock edge
after reset. ENABLE does not gate it, so beats are taken while the block is disabled and counted as stray.

The flop is loaded in cycle n with the corner turn's grant for the bank that the beat of cycle n+1 would be
written into: the bank the ingest owns, or the other bank when the beat of cycle n completes a block. The beat of
cycle n+1 reaches the corner turn on ``write_o`` in cycle n+2, which is the cycle the grant covers. Within a
block the ingest owns its bank, so the grant is always high. The ready falls only between blocks, while the
reader still holds the bank that the next block would need, and then it falls for stray beats too, because the
grant does not depend on the beat.

At a fixed configuration with the corner turn's output ready the grant never falls, so the input takes a beat in
every cycle across back-to-back blocks, as the corner turn chapter shows. A commit that shrinks P·N lets the new
block fill the writer's bank before the reader has emptied the other one, and the input then stalls once by at
most P_old·N_old - P_new·N_new cycles at the corner turn.

The descriptor has no handshake of its own. The corner turn's queue has room for every released bank, so
``desc_ready_i`` is high whenever a descriptor is pushed, which an assertion checks.

Assertions
----------

The unit checks that a descriptor is pushed only with room in the queue and only with a release and its write,
that ``commit_apply_o`` comes only with a pending request and ENABLE, that no beat is written while ENABLE is 0,
that a block never both completes and drops, that the position counters stay inside the block and the write
address equals n·P + p, that a release comes exactly after P·N writes, and that every page hold ends in one drop
or one descriptor.
