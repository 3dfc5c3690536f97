Architecture
============

Seiad-CFI is a single in-order pipeline of seven units on one clock. Samples are corner-turned through a
ping-pong SRAM buffer so that each ensemble can be read in slow time, then filtered, autocorrelated,
averaged, estimated, thresholded and written as records.

.. code-block:: text

   s_axis ──> ingest ──> corner turn ──> wall filter ──> autocorrelation ──> spatial averaging
               │          (2 banks)          │ ▲                                   │
               │                             │ │ basis rows                        v
   apb <──> control <────────────────────────┘ │                               estimator
               │  coefficient store ───────────┘                                   │
               │                                                                   v
   irq <───────┘ <──────────── counters, frame done ─── axi writer <─── post-processing ──> m_axi

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Chapter
   * - Ingest and corner-turn writer
     - ``cfi_ingest``
     - Ingest
   * - Corner-turn buffer and slow-time reader
     - ``cfi_corner_turn``
     - Corner turn
   * - Regression wall filter
     - ``cfi_wall_filter``
     - Wall filter
   * - Autocorrelation
     - ``cfi_autocorr``
     - Autocorrelation
   * - Spatial averaging
     - ``cfi_spatial_avg``
     - Spatial averaging
   * - Estimator
     - ``cfi_estimator``
     - Estimator
   * - Post-processing and writer
     - ``cfi_postproc``, ``cfi_axi_writer``
     - Post-processing, AXI writer
   * - Control
     - ``cfi_ctrl``
     - Control

Shared widths, number formats, register offsets and the beat types live in ``cfi_pkg``. Memories are reached
only through ``cfi_sram_1p`` and ``cfi_sram_1r1w``, which tile the platform's memory macros, so no unit holds
an array larger than 4,096 bits of flops outside a wrapper.

Streams between units
---------------------

Units are joined by valid and ready handshakes. A beat is held stable from the cycle its valid rises until it
is taken, and valid never waits for ready. Every unit registers its ready towards its upstream neighbour, so
no combinational path runs from one unit's ready input to another unit's ready output.

The ingest and the corner turn form one unit of the requirements, the corner-turn writer, and are joined by
write and descriptor grants rather than a stream. The corner turn forms those grants combinationally from its
own registered state together with the ingest's registered write, release and descriptor push of the same
cycle. The path is short (two flops and a few
gates), it ends in the ingest's registered TREADY, and no ready input of another unit reaches it.

.. list-table::
   :header-rows: 1

   * - Stream
     - Beat type
     - One beat per
     - Order
   * - Corner turn to wall filter
     - ``cfi_sample_beat_t``
     - Sample
     - Beam, then gate, then firing
   * - Wall filter to autocorrelation
     - ``cfi_filt_beat_t``
     - Filtered sample
     - As above
   * - Autocorrelation to spatial averaging
     - ``cfi_acf_beat_t``
     - Ensemble (gate)
     - Beam, then gate
   * - Spatial averaging to estimator
     - ``cfi_sum_beat_t``
     - Gate of a frame line
     - Line, then gate
   * - Estimator to post-processing
     - ``cfi_est_beat_t``
     - Gate of a frame line
     - As above
   * - Post-processing to AXI writer
     - ``cfi_rec_beat_t``
     - Record
     - As above

Each beat carries markers for the first and last sample, gate and line as the stream needs them.

Configuration travels with the data. The ingest captures the active configuration into a group context
(``cfi_ctx_t``) when it accepts a group start. On the sample and ensemble streams the context is valid on the
group's first beat, and each unit keeps the fields it needs in a small context FIFO until the group has left
it. On the line streams the context is valid on the first gate of every line. No unit downstream of the
ingest reads the live configuration registers.

A dropped slot still travels as a token, a single beat with the token marker set and no data, so every unit
sees every slot in order. The spatial averaging unit treats a dropped slot as a border of the box and absorbs
its token. After a frame's last line it sends one frame-close token, which the AXI writer uses to report the
frame done once the frame's B responses have returned. An abort sends a single token for the remainder of
the frame, marked aborted.

Page holds pair one for one. The ingest raises a hold on the coefficient page of every descriptor it pushes,
and the wall filter releases one for every group or token it retires.
