Output stage
============

The output stage (``cfi_ecf_output``) turns each filtered sample into the 16-bit I and Q of the output
stream. It applies the block's gain, rounds, saturates and counts saturated samples, sets TUSER and TLAST from
the sample's markers, and drives the AXI4-Stream master from registers. It takes one beat a cycle.

Arithmetic
----------

Each part y of a filtered sample (``y.i`` and ``y.q`` of ``cfi_ecf_filt_beat_t``, a signed 32-bit integer in
units of 2^-12, s19.12) becomes

.. code-block:: none

   out = sat16(floor((y·2^g + 2^11) / 2^12))

where g is the beat's ``gain`` (0 to 15, the GAIN register of the block) and sat16 limits the result to -32768
to 32767. y·2^g + 2^11 is exact in 47 bits and the division rounds half up. With g = 0 and a filter of rank 0
the output equals the input sample.

A sample saturates when either part is limited by sat16. It counts once, whether one part or both are
limited.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_valid_i``, ``s_ready_o``, ``s_beat_i``
     - in, out, in
     - 1, 1, cfi_ecf_filt_beat_t
     - Filtered samples from the projection filter. ``s_ready_o`` is a flop.
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1, 1
     - AXI4-Stream handshake of the block's output port
   * - ``m_axis_tdata_o``
     - out
     - 32
     - I in [15:0], Q in [31:16]
   * - ``m_axis_tuser_o``
     - out
     - 6
     - [0] first sample of a pixel, [1] first sample of the block, [5:2] rank k of the block
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last sample of the block
   * - ``block_done_o``
     - out
     - 1
     - One-cycle pulse for every block, in the cycle after the edge that takes its TLAST beat
   * - ``saturated_o``
     - out
     - 1
     - One-cycle pulse for every saturated sample, in the cycle after its beat is taken

TUSER[0] is the beat's ``pixel_first`` marker, TUSER[1] its ``block_first`` marker, TUSER[5:2] its ``rank``
and TLAST its ``block_last`` marker. The ``pixel_last`` marker is not used.

Pipeline
--------

The gain shift and the addition of the rounding half are made on the incoming beat, ahead of a two-entry
skid buffer (cfi_skid) that registers ``s_ready_o``. The division by 2^12 and the saturation are made on the
skid buffer's output as it loads the output register. The output register holds TVALID, TDATA, TUSER and
TLAST. It loads a beat when it is empty or when its beat is being taken, and it holds the beat stable
otherwise, so TVALID stays high with unchanged TDATA, TUSER and TLAST until the beat is taken.
``m_axis_tready_i`` reaches the output register and the skid buffer's read side but never ``s_ready_o``.

A beat taken from the filter on one edge is presented on ``m_axis`` from the next edge when the output
register is free, so the stage adds two cycles from the rise of ``s_valid_i`` to the rise of
``m_axis_tvalid_o``. With ``m_axis_tready_i`` high it passes one beat a cycle without a gap. Under
backpressure it holds up to three beats: two in the skid buffer and one in the output register.

Counting
~~~~~~~~

``saturated_o`` pulses once for each saturated sample, in the cycle after the edge on which its beat is
taken. The output register keeps a flag with the sample, so a beat held under backpressure is counted only
when it leaves. ``block_done_o`` pulses in the cycle after
the edge on which the beat with TLAST is taken, which is once for every block.

Reset
~~~~~

In reset ``m_axis_tvalid_o``, ``s_ready_o``, ``block_done_o`` and ``saturated_o`` are low and TDATA, TUSER
and TLAST are zero. ``s_ready_o`` rises on the first edge after reset ends. Beats held in the stage are lost
in a reset.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - OutputIn_hold, OutputAxis_hold
     - valid held with a stable beat until taken, on the input and on ``m_axis``
   * - OutputValidKnown, OutputAxisKnown, OutputGainKnown
     - TVALID is never unknown, and neither are TDATA, TUSER and TLAST while it is high or the gain of an
       offered beat
   * - OutputBlockFirstOnce, OutputLastOnce, OutputInsideBlock
     - one TLAST for every block: a block's first beat is taken only after the previous block's TLAST
       beat, and every other beat, the TLAST beat included, falls inside an open block
   * - OutputBlockStartsPixel
     - the block's first beat is also the first sample of a pixel
   * - OutputDoneAfterLast
     - ``block_done_o`` follows an edge that took a TLAST beat

Cover points mark backpressure on ``m_axis`` (OutputBackpressure), a saturated sample (OutputSaturated) and a
saturated sample held under backpressure (OutputSaturatedHeld).
