Ingest and corner-turn writer
=============================

The ingest takes one sample per cycle from the AXI4-Stream port, checks the framing of every beat against the
configuration of the frame it belongs to, and writes the samples of a group in arrival order into the
corner-turn bank that the writer owns. Sample (e, g, b) lands at address e·G·B + g·B + b, which is a plain
counter from 0. For every slot the ingest pushes exactly one descriptor (a group context, ``cfi_ctx_t``) into
the corner turn's descriptor queue, in slot order. The corner turn chapter describes the banks and the reader.

The beat is decoded in the cycle it is accepted at the port. Every decision is registered there, so the write,
the descriptor push, the counter events and the page hold appear on the unit's outputs one cycle after the
beat was accepted. Only ``commit_apply_o`` is driven in the accepting cycle, because control applies the
commit on that same edge.

Framing
-------

The ingest keeps three counters for the position of the next beat in its group (beam, gate and firing), each
compared with its limit (B-1, G-1, E-1) taken from the frame's configuration, and a flag that says the next
beat is the first of a firing. Nothing in the framing check needs the product G·B.

.. list-table::
   :header-rows: 1

   * - Beat
     - Group open
     - Action
   * - TUSER[1] set
     - no
     - Opens the next slot, written at address 0
   * - TUSER[1] set
     - yes
     - Cut short. The open group is dropped (token pushed), and the beat opens the next slot in the same bank
       at address 0
   * - TUSER[1] clear
     - no
     - Discarded, ``beat_discarded_o``
   * - TUSER[0] differs from the firing-start flag
     - yes
     - Framing error. The group is dropped (token pushed, ``group_dropped_o``) and the beat is discarded
   * - TUSER[0] agrees
     - yes
     - Written at the next address. On the group's last beat the bank is released, the descriptor is pushed
       and ``group_accepted_o`` pulses

TUSER[0] is not looked at on a group-start beat. After a framing error the group is closed, so every beat up
to the next group start falls in the third row.

Slots and frames
----------------

Every accepted group start takes one slot. A group start opens slot 0 of a new frame when no frame is open, or
when it cuts short the frame's last slot. Otherwise it takes the slot after the previous one. The frame closes
when its last slot (F-1) ends, complete or dropped. ``frame_active_o`` is high from the edge that opens slot 0
until the frame closes or is aborted.

The configuration of a frame is captured into a register when slot 0 opens and is used for the framing check and
the context of every slot of that frame, so a commit that control applies at once while ENABLE is 0 never
changes an open frame. If ``commit_pending_i`` is high on the edge that accepts the group start opening slot 0,
``commit_apply_o`` is high in that cycle and the frame takes ``pending_cfg_i`` in place of ``active_cfg_i``.

Descriptors and events
----------------------

Each descriptor carries the frame's configuration, the slot, first_slot (slot 0), last_slot (slot F-1),
dropped and aborted. A well-formed group's descriptor is pushed together with the write of its last sample and
the bank release. A dropped group's token is pushed on the cycle after the beat that dropped it. At most one
descriptor is pushed per cycle.

.. list-table::
   :header-rows: 1

   * - Output
     - Pulses one cycle after
   * - ``group_accepted_o``
     - the last beat of a well-formed group
   * - ``group_dropped_o``
     - a framing error, a cut-short group start, or an abort that drops a partial group
   * - ``beat_discarded_o``
     - a discarded beat, the beat with a framing error included
   * - ``page_hold_o``, ``page_hold_page_o``
     - every accepted group start (page of its frame), and an abort token that has no group start

The page holds therefore pair one for one with the descriptors.

Flow control
------------

``s_axis_tready_o`` is the AND of a ready flop and ``enable_i``, so it is low in reset and in every cycle in which
ENABLE reads 0. The ready flop is set for cycle n+1 only if the beat taken in that cycle can be handled. Its
write reaches the corner turn in cycle n+2 and its descriptor, if any, is pushed then. The corner turn grants
both one cycle ahead.

* ``write_ready_i`` says that a write in cycle n+2 to the writer's current bank will be taken, and
  ``write_ready_swap_i`` says the same for the other bank. The ingest uses the second when the beat of cycle n
  completes a group, because that write releases the current bank.
* ``desc_ready_i`` says that the descriptor queue has room for a push in each of cycles n+1 and n+2.

The grants do not depend on the beat, so the ready also drops for a beat that would have been discarded.

Abort
-----

When ``enable_i`` is 0 while a frame is open, the ingest pushes one token for the current slot with dropped,
aborted and last_slot set and closes the frame. The current slot is that of the partial group if one is open
(the group is dropped and counted), otherwise the slot after the last one that ended, and in that case the
token comes with its own page hold. If the descriptor queue has no room the abort waits, and the ready stays
low until it has been done even if ENABLE is set again. A closed frame is not reopened by the abort. The next
group start after ENABLE is set opens slot 0, and the writer starts again at address 0 of the bank it owns.

Throughput
----------

With the corner turn's output always ready, the input accepts a beat in every cycle at every legal fixed
configuration, across back-to-back groups and frames. The bank handovers are exactly one cycle each way and the
descriptor queue never holds more than one entry in this case.

At a commit that shrinks the group size N = E·G·B, the new groups fill the free bank faster than the reader
empties the other one, and the input may stall once, for at most N_old - N_new cycles. A commit that does not
shrink N causes no stall in the corner turn.

Corner-turn interface
---------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``write_o``
     - 1
     - Write a sample into the writer's bank
   * - ``write_addr_o``
     - 15
     - Bank address, e·G·B + g·B + b
   * - ``write_data_o``
     - 32
     - Sample, I in [15:0], Q in [31:16]
   * - ``write_release_o``
     - 1
     - With ``write_o``, last sample of a well-formed group. The bank passes to the reader
   * - ``write_ready_i``, ``write_ready_swap_i``
     - 1 each
     - Write grants for the cycle after next, see Flow control
   * - ``desc_valid_o``
     - 1
     - Push a descriptor (no handshake, granted by ``desc_ready_i`` two cycles before)
   * - ``desc_ctx_o``
     - ``cfi_ctx_t``
     - Group context
   * - ``desc_firing_len_o``
     - 16
     - G·B of the frame, the reader's firing stride. It is formed from the frame's configuration in a
       three-stage pipeline and is valid for every well-formed group
