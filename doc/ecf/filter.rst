Projection filter
=================

The projection filter (``cfi_ecf_filter``) removes the clutter subspace from every pixel's slow-time
ensemble. For each pixel it forms the coefficients c_j = v_j^H x of the first k basis vectors of its block and
then outputs y = x - V_k c. It is the complex form of the color-flow block's regression wall filter: a
projection pass computes the coefficients while the ensemble streams in, a subtraction pass replays the
buffered ensemble and subtracts the weighted basis, and a three-slot ensemble buffer lets the two passes work
on different pixels at once. The filter takes and delivers one sample per cycle across pixel and block
boundaries.

Arithmetic
----------

The result of the filter is defined bit for bit by the integer steps below. Every product and sum is exact,
and the only roundings are the two named ones.

Inputs and basis
~~~~~~~~~~~~~~~~

X[n] = Xr[n] + i·Xi[n] is sample n of the pixel's ensemble (n = 0 to N-1), with Xr the I part and Xi the Q
part, both signed 16-bit integers. V_j[n] = Vr_j[n] + i·Vi_j[n] is element n of basis vector j in the block's
basis page, both parts signed 28-bit integers in units of 2^-26 (s1.26). Vector j of row n sits in bits
[56j+55:56j] of the row, the real part in the low 28 bits. The rank k (0 to 6) and the page come from the
block's publication record. Only vectors j < k and rows n < N are used. The words of the other vectors,
including vectors 6 and 7, which the filter does not store, never reach the result.

Projection
~~~~~~~~~~

For every j < k:

.. code-block:: none

   Pr_j = sum over n = 0..N-1 of (Vr_j[n]·Xr[n] + Vi_j[n]·Xi[n])      (exact, units of 2^-26)
   Pi_j = sum over n = 0..N-1 of (Vr_j[n]·Xi[n] - Vi_j[n]·Xr[n])
   Cr_j = sat36(floor((Pr_j + 2^9) / 2^10))                         (units of 2^-16)
   Ci_j = sat36(floor((Pi_j + 2^9) / 2^10))

P_j = Pr_j + i·Pi_j is the exact conj(v_j)·x product sum. The division by 2^10 rounds half up, and sat36
limits each part to the signed 36-bit range -2^35 to 2^35 - 1. The coefficient C_j = Cr_j + i·Ci_j is
s19.16 in each part.

Subtraction
~~~~~~~~~~~

For every n from 0 to N-1:

.. code-block:: none

   Sr[n] = Xr[n]·2^42 + 2^29 - sum over j < k of (Vr_j[n]·Cr_j - Vi_j[n]·Ci_j)    (exact, units of 2^-42)
   Si[n] = Xi[n]·2^42 + 2^29 - sum over j < k of (Vr_j[n]·Ci_j + Vi_j[n]·Cr_j)
   Yr[n] = sat32(floor(Sr[n] / 2^30))                                           (units of 2^-12)
   Yi[n] = sat32(floor(Si[n] / 2^30))

The term 2^29 makes the division by 2^30 round half up, so y is rounded once, from the exact S. sat32 limits
each part to the signed 32-bit range -2^31 to 2^31 - 1. The output Y[n] = Yr[n] + i·Yi[n] is s19.12 in each
part (FiltW = 32, FiltFrac = 12) and leaves as ``y.i`` and ``y.q`` of ``cfi_ecf_filt_beat_t``. For any basis
words and coefficients |S| stays below 2^66, so S needs a signed 67-bit integer. A signed 64-bit integer can
overflow once the words are far from unit norm, and a model must then carry S wider or in two parts.

With k = 0 every sum is empty and Y[n] = X[n]·2^12 exactly, so the filter passes the ensemble through.

Ranges and error
~~~~~~~~~~~~~~~~

The coefficient never saturates for vectors of norm below 1.99. A pixel has ||x|| ≤ 2^18 LSB (32 samples
of magnitude 2^15.5 at most), so each part of c_j is at most 1.99·2^18 LSB, inside the s19.16 range of 2^19.
For a basis of unit-norm, mutually orthogonal vectors y is the projection of x onto the orthogonal complement
plus rounding, so ``|y[n]| ≤ 2^18 + 1`` LSB, inside the s19.12 range, and y never saturates either. Only
words far from an orthonormal basis can drive c or y into saturation.

Against the exact result x - V_k V_k^H x of the stored basis, each part of y[n] is off by at most
``2^-13 + 2^-16.5 · sum over j < k of |v_j[n]|`` LSB, which is below 0.0002 LSB for unit vectors and k = 6.

Orthogonality bound
~~~~~~~~~~~~~~~~~~~

In LSB of the input samples write v_j[n] = V_j[n]/2^26, c_j = C_j/2^16, y[n] = Y[n]/2^12, p_j = P_j/2^26, and
let g_jl = sum over n of conj(v_j[n])·v_l[n] be the Gram matrix of the stored words. The rounding of c gives
each part of c_j - p_j in (-2^-17, 2^-17], and the rounding of y adds d[n] with each part in (-2^-13,
2^-13]. Then, exactly,

.. code-block:: none

   sum_n conj(v_j[n])·y[n] = (p_j - c_j) - sum over l < k of (g_jl - delta_jl)·c_l + sum_n conj(v_j[n])·d[n]

so for every pixel in which neither c nor y saturates, and every j < k, the filter guarantees

.. code-block:: none

   |sum_n conj(v_j[n])·y[n]| ≤ 2^-16.5 + sum over l < k of |g_jl - delta_jl|·|c_l| + 2^-12.5 · sum_n |v_j[n]|

in LSB, with complex magnitudes throughout. For an exactly orthonormal basis the Gram term vanishes and
``sum_n |v_j[n]| ≤ sqrt(N)``, which gives 0.00050 LSB at N = 8 and 0.00099 LSB at N = 32. A basis rounded to
s1.26 is orthonormal only to about 2^-26 per Gram entry, so the check is made in the first form, with the Gram
term computed from the stored words.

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
     - 1, 1, cfi_ecf_filt_in_t
     - Pixel-major sample stream from the block store with the block's publication record. ``s_ready_o``
       is a flop.
   * - ``basis_write_i``, ``basis_page_i``, ``basis_addr_i``
     - in
     - 1, 1, 5
     - Write of basis row n = ``basis_addr_i`` of a page, taken on the clock edge
   * - ``basis_data_i``
     - in
     - 448
     - The row, vector j in bits [56j+55:56j]. Bits [447:336] (vectors 6 and 7) are not stored.
   * - ``page_release_o``, ``page_release_page_o``
     - out
     - 1, 1
     - One pulse with the page for every block, after the block's last read of its page
   * - ``m_valid_o``, ``m_ready_i``, ``m_beat_o``
     - out, in, out
     - 1, 1, cfi_ecf_filt_beat_t
     - Filtered sample stream to the output stage, driven from flops

Block parameters
~~~~~~~~~~~~~~~~

The filter takes N (``cfg.frames``), the gain (``cfg.gain``), the rank and the page (``basis``) from the
beat that carries ``mark.block_first`` and holds them for every later beat of the block. These fields are
ignored on the other beats. Pixel boundaries come from the filter's own count of N samples. The
``pixel_first``, ``pixel_last`` and ``block_last`` markers must agree with that count, and assertions check it.
The output beat carries the block's gain and rank, and markers regenerated from the count: ``pixel_first`` and
``pixel_last`` on samples 0 and N-1, ``block_first`` on sample 0 of the block's first pixel and ``block_last``
on sample N-1 of its last pixel.

Basis store
-----------

The basis store holds both pages in two copies, one read port for each pass. Each copy is a cfi_sram_1r1w of
64 rows of 336 bits at address {page, n}, which the wrapper builds from six fakeregfile_64x64 macros. A
write from the port goes to both copies on the same edge. The read data is registered one cycle after the
address. The filter reads a page only between the block's first beat and the page release, and the eigen
solver writes a page only while it is free, so a write never meets a read of the same row. An assertion
checks this.

Page release
~~~~~~~~~~~~

``page_release_o`` pulses for one cycle, with the page in ``page_release_page_o``, once for every block and in
block order. The pulse is high in the cycle after edge 1 of the block's last sample (see the stage timing
below), the edge on which the subtraction pass reads that sample's row. No read of the page follows it, and
a write in the cycle of the pulse lands after the last read. A block of rank 0 releases its page like any other.

Pipeline
--------

A two-entry skid buffer (cfi_skid) takes the input stream and registers ``s_ready_o``. Behind it the writer
accepts at most one beat a cycle. It writes the sample into the ensemble buffer and starts it down the
projection pipeline. The ensemble buffer holds three pixels of up to 32 samples (3 x 32 x 32 bits) as a
ring of slots. Each slot is a cfi_sram_1r1w of 32 words at address n, built from flops because it is below
the wrapper's macro threshold, so no address can pass the end of a slot. Its write lands in the cycle after
the writer accepts the sample.

Wide sums are never formed with a long carry. Each multiplier (cfi_ecf_flt_mult) cuts both operands into
pieces, the top piece signed and the others unsigned, and registers the short partial products. Every sum of
products is then formed in carry-save form (cfi_ecf_flt_csa), as a sum word and a carry word of full width
built from full adders alone, and the two words are added in pieces of at most 25 bits, one piece a stage,
each passing its carry to the next. A product that is subtracted enters the carry-save sum as its complement,
and the +1 of each such product is folded into a constant word. All sums are exact, so the result is the one
defined above.

The projection pass presents the row address {page, n} in the cycle after the writer accepts sample n. The
row is registered with the vectors at or above the rank cleared, together with the sample, which is held
once for each vector. Each of the 24 real products (four for each of six vectors) is the sample times the
four bytes of the basis word. The accumulators of conj(v)·x hold P_j in carry-save form, 50 bits wide, and
take the eight partial products of a sample in one stage. On a pixel's first sample they start from the
rounding half 2^9 instead of their old contents. Two more stages add the two words into
floor((P_j + 2^9)/2^10), and after the pixel's last sample the saturated C_j is written into the slot's own
coefficient register. Vectors at or above the rank give C_j = 0.

Four edges after the writer accepts a pixel's last sample, its descriptor (slot, N, rank, page, gain, block
markers) enters a four-entry pixel queue. The subtraction sequencer takes the head of the queue and issues
one sample a cycle. It takes the next descriptor on the edge that issues the current pixel's last sample, so
consecutive pixels leave without a gap. An issued sample presents its buffer address and its row address in
the same cycle. When the row returns, the slot's coefficients are loaded into a working register on the
pixel's first sample, and the row is registered with the vectors at or above the rank cleared. Each of the 24
products V·C is formed from twelve partial products of 12-bit pieces of the basis word and 9-bit pieces of
the coefficient. One stage reduces the 24 partial products of each vector and part to a carry-save pair, and
the next reduces the six pairs and the word X·2^42 + 2^29 to one pair, 67 bits wide. Three stages then add
the pair in pieces of 23, 22 and 22 bits, and the top 37 bits are floor(S[n]/2^30), which is saturated on its
way into the output queue.

.. list-table:: Stage timing, in clock edges after the writer accepts the sample (projection) or the
   sequencer issues it (subtraction)
   :header-rows: 1

   * - Edge
     - Projection pass
     - Subtraction pass
   * - 0
     - sample accepted, row address presented
     - sample issued, buffer and row addresses presented
   * - 1
     - buffer write, row read
     - buffer read, row read, page release decided on the block's last sample
   * - 2
     - row and sample registered
     - row and sample registered, coefficients loaded on the pixel's first sample
   * - 3
     - partial products
     - partial products
   * - 4
     - accumulators, descriptor of the last sample enters the pixel queue
     - carry-save pair for each vector
   * - 5
     - low 25 bits added
     - carry-save pair of S[n]
   * - 6
     - floor((P_j + 2^9)/2^10)
     - low 23 bits added
   * - 7
     - C_j written into the slot register
     - next 22 bits added
   * - 8
     -
     - top 22 bits added, floor(S[n]/2^30)
   * - 9
     -
     - Y[n] enters the output queue
   * - 10
     -
     - Y[n] in the output register, ``m_valid_o`` high

The projection latency is 6 cycles, from the edge on which the writer accepts a pixel's last sample to the
edge on which the sequencer issues its first sample, when the sequencer is idle. The working register loads
C_j on edge 2 of the first sample, which is the first edge after the slot register holds it, so the two
passes need no handshake beyond the pixel queue.

Latency
~~~~~~~

With the output unstalled and the pipeline idle, the first sample of a pixel leaves 17 cycles after the input
beat of the pixel's last sample: one cycle in the skid buffer, six of projection latency and ten in the
subtraction pass. Sample n of the pixel follows n cycles after the first. The filter unit bench
(tb_filter, in make test) measures the figure.

Buffer slots
~~~~~~~~~~~~

A slot is pending from the acceptance of its pixel's last sample until the sequencer issues that pixel's last
sample. The writer may write sample n into a pending slot only while the sequencer is reading that slot and
has already issued sample n, and it never writes the last sample of its own pixel there. A slot therefore
holds at most one projected pixel that still has to be subtracted. The read of an issued sample is presented
no later than the cycle in which the writer accepts the sample that replaces it, and the write lands a cycle
after that, so an overwritten sample has always been read.

At a fixed N the writer enters the slot that is being read 2N + 1 cycles after that slot's last sample was
accepted, while sample n of that slot is issued 6 + n cycles after it. At N = 8 that leaves a margin of 10
cycles, so the filter accepts one sample a cycle at every fixed N, across pixels and blocks. The rank, page
and gain may change at every block without a gap.

Flow control
~~~~~~~~~~~~

The pipeline behind the writer never stalls. The sequencer issues a sample only while it holds a credit for a
place in the sixteen-entry output queue, which covers the ten edges from issue to the output register and
the return of the credit. The output queue, the credit counter and the flop stage that drives ``m_valid_o``
and ``m_beat_o`` form cfi_ecf_flt_out. ``m_ready_i`` reaches nothing but that stage, so there is no
combinational path from ``m_ready_i`` to ``s_ready_o``. Backpressure on the output stops the sequencer. The
writer then runs on until it reaches a pending slot that the sequencer is not reading, and the skid buffer
drops ``s_ready_o`` one cycle later.

Change of N
~~~~~~~~~~~

A block of larger N than the one before it never stalls the input. When N falls, the last long pixel holds
its slot while the subtraction pass reads it, and the writer fills the other two slots with short pixels and
then waits to finish the third in that slot. The input then stalls once, for at most N_old + 6 - 3·N_new
cycles (14 cycles from N = 32 to N = 8), and the filter runs at one sample a cycle again. The filter unit
bench (tb_filter, in make test) measures the stall from 32 to 8, 32 to 16, 12 to 8 and 8 to 32, and checks
that a fixed N of 8, 16 and 32 never stalls.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - FilterIn_hold, FilterOut_hold, FltOutBeat_hold
     - valid held with a stable beat until taken, on both streams
   * - FilterPixelFirst, FilterPixelLast, FilterBlockFirstAligned, FilterBlockLastAligned
     - the input markers agree with the filter's count of N samples a pixel
   * - FilterFramesLegal, FilterRankLegal
     - N is 8 to 32 and k is at most 6 on every block's first beat
   * - FilterPendingDisjoint, FilterSlotRange, FilterSequencedPending
     - the writer never completes a pixel in a pending slot, and the sequencer reads only pending slots
   * - FilterReadSlotRange, FilterQueueSlotRange
     - the sequencer and the buffer read only the three slots
   * - FilterBufferNoOverwrite, FilterBufferReadWritten
     - every buffered sample is read exactly once before it is overwritten (simulation only)
   * - FilterBufferNoCollision, FilterStoreNoCollision
     - no write meets a read of the same word in the ensemble buffer or the basis store
   * - FilterCoefReady, FilterCoefNotOverwritten
     - a slot's coefficients are complete when loaded and are not replaced before they are loaded
   * - FilterQueueBound, FilterQueueCount, FltOutReserve, FltOutCredit, FltOutRoom, FltOutCount
     - the pixel queue and the output queue never overflow, and every output entry holds a credit
   * - FilterReleaseOnce, FilterReleaseBeforeFinish, release order check
     - one page release for every block, in block order, with the block's page, before the block's last
       sample leaves (simulation only)
   * - orthogonality check (cfi_ecf_flt_check)
     - every output pixel meets the orthogonality bound above for every j < k, unless c or y saturated
       (simulation only)

Cover points mark the cases a test should reach: a write into a slot still being read
(FilterOverwriteDuringRead), the writer waiting for a slot (FilterSlotWait), the sequencer waiting for a
credit (FilterCreditWait), pixels and blocks issued back to back (FilterBackToBack, FilterBlockToBlock), a
change of N between pixels (FilterFramesChange), ranks 0 and 6 (FilterRankZero, FilterRankTop) and a basis
write in the cycle of a page release (FilterReleaseAndWrite).

Resources
---------

The filter has 48 multipliers: 24 of 16 x 28 bits in the projection pass, each of four partial products,
and 24 of 28 x 36 bits in the subtraction pass, each of twelve partial products. The basis store takes twelve
fakeregfile_64x64 macros. The flops in arrays are the ensemble buffer (3 x 1,024 bits), the slot coefficient
registers (3 x 432 bits), the working coefficients (432 bits), the registered rows (2 x 336 bits) and the
output queue (16 x 76 bits).
