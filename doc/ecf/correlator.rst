Correlator
==========

The correlator forms the exact correlation matrix of every block while the block's samples pass through it
on their way to the block store. It receives each pixel's slow-time ensemble x_p[0] to x_p[N-1] from the
corner turn, keeps the samples of the current pixel in registers, and as x_p[m] arrives it adds
x_p[n] · conj(x_p[m]) into C[n][m] for every n from 0 to m, the correlation of the pixel ensembles that the
Interface chapter defines. The upper triangle of C (n ≤ m) is therefore
complete once the last pixel's sample m has been added, and column m is handed to the eigen solver at that
moment. Every sample is forwarded unchanged to the block store.

The module is ``cfi_ecf_correlator``. It contains 32 lanes (``cfi_ecf_corr_lane``), one per row n of C. Lane n
holds the accumulators C[n][m] for m from n to 31, the sample x_p[n] of the current pixel, and one complex
16 x 16 multiplier, so the correlator has 32 complex multipliers and 528 complex accumulators (46,464 flops).
Two further real multipliers form |x|^2 for the trace.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``s_valid_i``, ``s_ready_o``, ``s_beat_i``
     - in, out, in
     - ``cfi_ecf_beat_t``
     - Pixel-major samples from the corner turn. ``s_ready_o`` is a register.
   * - ``m_valid_o``, ``m_ready_i``, ``m_beat_o``
     - out, in, out
     - ``cfi_ecf_beat_t``
     - The same beats, unchanged and in order, to the block store. ``m_valid_o`` and ``m_beat_o`` are
       registers.
   * - ``store_free_i``
     - in
     - 1
     - High while the solver's correlation store may be written
   * - ``col_write_o``
     - out
     - 1
     - Column write, one cycle per column
   * - ``col_index_o``
     - out
     - 5
     - Column index m
   * - ``col_data_o``
     - out
     - 32 x ``cfi_ecf_corr_t``
     - Entry n is C[n][m] for n ≤ m and zero for n > m
   * - ``col_last_o``
     - out
     - 1
     - Set with the write of column N-1
   * - ``col_trace_o``
     - out
     - 46
     - Trace of C, valid with ``col_last_o``
   * - ``col_cfg_o``
     - out
     - ``cfi_ecf_cfg_t``
     - Configuration of the block, valid with ``col_last_o``

Every handover output is a register.

Arithmetic
----------

For samples a = x_p[n] and b = x_p[m], each with 16-bit two's complement parts a.i, a.q, b.i and b.q, the
term added to C[n][m] is

   re = a.i · b.i + a.q · b.q

   im = a.q · b.i - a.i · b.q

and the trace adds b.i² + b.q² for every sample of the block. All sums are exact. An entry has 44-bit
two's complement real and imaginary parts (``cfi_ecf_corr_t``). The largest magnitude is P · 2^31 on the
diagonal when every sample is -32768 - 32768j, and P is at most 2,048, so 2^42 is never exceeded. The diagonal
is real, its imaginary part is exactly zero. The trace is a 46-bit unsigned sum that reaches 2^45 at P·N =
16,384 with every sample at -32768 - 32768j. No entry or trace saturates or wraps for any legal
configuration.

Pipeline
--------

The input beat passes a skid buffer (``cfi_skid``), so ``s_ready_o`` is registered. A beat is accepted from
the skid buffer in cycle a when the forward buffer can take it and the store rule below allows it. The
accepted beat enters the forward buffer, also a ``cfi_skid``, and the product pipeline, which never stalls.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - a
     - Beat accepted from the input buffer. Lane m loads x_p[m] into its sample register, and every lane n ≤ m
       loads its operand (x_p[n], or x_p[m] itself in lane m).
   * - a + 1
     - Four registered 16 x 16 products per lane, two for the sample power
   * - a + 2
     - Product sums of 33 bits, and each lane reads its accumulator C[n][m] into a register
   * - a + 3
     - One 44-bit add per lane into a write-back register or, on the block's last pixel, into the column
       register
   * - a + 4
     - The sum written back to C[n][m], and ``col_write_o`` high for column m on the block's last pixel

.. list-table:: Latencies, from the cycle of the handshake at ``s_valid_i`` with nothing buffered
   :header-rows: 1

   * - Path
     - Cycles
   * - Input handshake to the beat at ``m_valid_o``
     - 2
   * - Input handshake of x_(P-1)[m] to the write of column m
     - 5
   * - Input handshake of the block's last beat to ``col_last_o``
     - 5

The write-back has a cycle of its own so that the add does not pass the accumulators' write select. The read
of C[n][m] in cycle a + 2 and its write in cycle a + 4 do not meet another access to the same column,
because the next sample that touches column m is sample m of the next pixel, at least N ≥ 8 accepted beats
later. The same holds across a block boundary, whatever the next block's N.

An accumulator is not reset. Each column has a live bit, cleared by reset and by the column's handover and set
by its first accumulation. A column that is not live reads as zero, so every block starts from zero sums
without a clearing pass, and the first beat of the next block can be accepted in the cycle after the last
beat of the previous one.

The position in the block is kept by a frame counter (0 to N-1) and a pixel counter, both reset, using the
configuration carried on the beat. The pixel markers and block markers on the beats must agree with these
counters, which the assertions check.

Handover
--------

The handover of a block is driven by its own last pixel, P-1. As column m takes its last product (sample m of
pixel P-1), the sum C[n][m] for every n ≤ m goes to the column register instead of the accumulator, the
column's live bit is cleared, and ``col_write_o`` is raised with ``col_index_o`` = m one cycle later. The
columns of a block are written in the order 0 to N-1. ``col_last_o`` marks column N-1 and comes with the
block's trace and configuration. A block followed by no other block is therefore handed over in full, and a
block with a smaller N after a larger one never leaves columns of the earlier block behind.

The store rule is the only place where the correlator waits for the solver. The first beat of a block's last
pixel is accepted only in a cycle in which ``store_free_i`` is high. While it is low the input is held at that
beat, and those cycles count in the solve time. Once that beat has been accepted, the N columns are written
on the N cycles a + 4 of the pixel's N accepted beats. Those are consecutive cycles when the pixel's beats are
accepted back to back, and a column write is delayed only by a gap in the input or a full forward buffer. The
solver holds ``store_free_i`` high until after the last column has been written, so ``col_write_o`` is never
high while ``store_free_i`` is low.

Throughput
----------

At a fixed configuration, with ``store_free_i`` high at each block's last pixel and ``m_ready_i`` high, the
correlator accepts one beat every cycle with no gap at pixel or block boundaries, and ``s_ready_o`` stays
high. A stall at ``m_ready_i`` stalls the input after the two entries of the forward buffer are full.

Reset
-----

Reset clears the input and forward buffers, the counters, the pipeline valid bits, the live bits and the trace.
Beats of a partly received block are lost, and the next beat is taken as the first beat of a block. The
accumulators, samples, products and column registers are not reset, and every use of them is qualified by a
reset valid bit.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Name
     - Checks
   * - ``InputHold``, ``ForwardHold``
     - A beat offered on either stream stays valid and unchanged until taken
   * - ``MarkPixelFirst``, ``MarkPixelLast``, ``MarkBlockFirst``, ``MarkBlockLast``
     - The beat markers agree with the frame and pixel counters
   * - ``FramesLegal``, ``PixelsLegal``, ``BlockConfigStable``
     - N and P are legal and the configuration is the same on every beat of a block
   * - ``ColumnOrder``, ``ColumnLast``, ``ColumnLastWrite``
     - Columns are written 0 to N-1, and the last column is N-1
   * - ``ColumnStoreFree``, ``LastPixelStoreFree``
     - No column is written and no last pixel is started while ``store_free_i`` is low
   * - ``ForwardCount``
     - Exactly P·N beats are forwarded per block
   * - ``HandoverPsd``
     - At handover every diagonal entry is non-negative and real, |C[n][m]|² ≤ C[n][n] · C[m][m] for n < m
       (against the diagonals already handed over), and entries n > m are zero (simulation only)
   * - ``LaneDiagonalReal``, ``LaneOffsetInRange``
     - In each lane, the diagonal term has a zero imaginary part and the accumulator index is in range

Verification
------------

The unit testbench ``tb_correlator`` (``dv/ecf/unit/correlator.f``) drives random blocks at N = 8, 9 and 32
with P = 64, four random legal N and P, a block of N = 32 followed by one of N = 16, a block of N = 8 and
P = 2,048 with every sample at -32768 - 32768j (the widest sums), and a last block followed by nothing. Data
are random, full-scale, small, all zero, or a single nonzero sample. Input gaps, output backpressure and a
store model that holds ``store_free_i`` low for up to 6,000 cycles after each handover are random. The
testbench forms C and the trace from the samples itself with exact integer sums and checks every column
entry, the column order, ``col_last_o``, the trace, the configuration, and every forwarded beat. In a first
phase at full rate it checks that the input never stalls and that the latencies above are met.
