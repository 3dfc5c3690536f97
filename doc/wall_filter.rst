Regression wall filter
======================

The wall filter removes slow-time clutter from every ensemble by projecting it onto K = order + 1 basis vectors
held in the coefficient store and subtracting the projection. Two passes run on each ensemble. The projection
pass computes one coefficient per basis vector and component while the ensemble streams in. The subtraction
pass then replays the buffered samples and subtracts the weighted basis. Successive ensembles overlap, so the
filter takes and delivers one sample per cycle.

Arithmetic
----------

The result of the filter is defined bit for bit by the integer steps below. Every sum and product is exact,
and the only roundings are the two named ones.

Inputs and basis
~~~~~~~~~~~~~~~~

The inputs x[n] are the signed 16-bit I and Q samples of one ensemble, n = 0 to E-1. The I and Q components
are filtered separately with the same basis.

The basis value b_k[n] is the signed 32-bit word (s1.30, units of 2^-30) for vector k and sample n in the
coefficient store page p, where p is the page of the group context, k = 0 to order. Entries with n >= E or
k > order are never used and can hold any value.

Projection
~~~~~~~~~~

For each component and each k from 0 to order:

.. code-block:: none

   P_k = sum over n = 0..E-1 of b_k[n] * x[n]                  (exact, units of 2^-30)
   c_k = sat35(floor((P_k + 2^13) / 2^14))                     (units of 2^-16)

The division by 2^14 rounds half up, and sat35 then limits the result to the signed 35-bit range
-2^34 to 2^34 - 1. The coefficient c_k is s18.16 (ProjW = 35, ProjFrac = 16).

Subtraction
~~~~~~~~~~~

For each component and each n from 0 to E-1:

.. code-block:: none

   S[n] = x[n] * 2^46 - sum over k = 0..order of c_k * b_k[n]  (exact, units of 2^-46)
   y[n] = sat31(floor((S[n] + 2^33) / 2^34))                   (units of 2^-12)

The division by 2^34 rounds half up, and sat31 then limits the result to the signed 31-bit range
-2^30 to 2^30 - 1. The output y[n] is s18.12 (FiltW = 31, FiltFrac = 12).

For an orthonormal basis neither saturation can act. The projection is bounded by the norm of the ensemble,
``|c_k| <= sqrt(32) * 2^15 = 2^17.5`` LSB, below the c range of 2^18. The filtered ensemble is (I - P)x plus
rounding, so ``|y[n]| <= 2^17.5 + 1`` LSB, below the y range of 2^18.

The filtered samples go to the autocorrelation unit, which forms the lag-zero and lag-one sums as the
Autocorrelation chapter defines them.

Orthogonality bound
~~~~~~~~~~~~~~~~~~~

The two roundings leave a small component of y along each basis vector. Write b_k, c_k and y in sample LSB
(b_k[n] / 2^30, c_k / 2^16, y[n] / 2^12) and let p_k = P_k / 2^30 be the exact projection and
g_kj = sum over n of b_k[n] * b_j[n] the Gram matrix of the stored basis. The rounding of y adds
d[n] = y[n] - S[n] / 2^46 with -2^-13 < d[n] <= 2^-13. Summing gives, exactly,

.. code-block:: none

   sum_n b_k[n] * y[n] = (p_k - c_k) - sum_j c_j * (g_kj - delta_kj) + sum_n b_k[n] * d[n]

When c_k does not saturate, the rounding of c gives -2^-17 <= p_k - c_k < 2^-17. For every ensemble, every
component and every k from 0 to order the filter therefore guarantees

.. code-block:: none

   |sum_n b_k[n] * y[n]| <= 2^-17 + sum_j |c_j| * |g_kj - delta_kj| + 2^-13 * sum_n |b_k[n]|     (LSB)

with j and n running over 0..order and 0..E-1. For an orthonormal basis the Gram term vanishes, and because
``sum_n |b_k[n]| <= sqrt(E)`` for a unit vector, the bound is

.. code-block:: none

   |sum_n b_k[n] * y[n]| <= 2^-17 + 2^-13 * sqrt(E)     (LSB)

which is 0.00025 LSB at E = 4 and 0.00070 LSB at E = 32. A basis quantized to s1.30 is orthonormal only to within
about 2^-30 per Gram entry, so the tests check the first form, with the Gram term computed from the stored
words, on every ensemble.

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
     - 1, 1, cfi_sample_beat_t
     - Sample stream from the slow-time reader. ``s_ready_o`` is a flop.
   * - ``proj_coef_read_o``, ``proj_coef_addr_o``
     - out
     - 1, 6
     - Projection pass read of the coefficient store, address {page, n}
   * - ``proj_coef_data_i``
     - in
     - 160
     - b_k[n] at bits [32k+31:32k], valid CoefReadLatency = 2 cycles after the address
   * - ``sub_coef_read_o``, ``sub_coef_addr_o``, ``sub_coef_data_i``
     - out, out, in
     - 1, 6, 160
     - Subtraction pass read port, same format and latency
   * - ``page_release_o``, ``page_release_page_o``
     - out
     - 1, 1
     - One pulse with the page for every group or token that the filter retires
   * - ``m_valid_o``, ``m_ready_i``, ``m_beat_o``
     - out, in, out
     - 1, 1, cfi_filt_beat_t
     - Filtered sample stream to the autocorrelation unit, driven from flops

Pipeline
--------

A two-entry skid buffer (cfi_skid) takes the sample stream and registers ``s_ready_o``. Behind it the writer
accepts at most one beat a cycle, stores the sample in the ensemble buffer and starts it down the projection
pipeline. The ensemble buffer holds three ensembles of up to 32 samples (3 x 32 x 32 bits), used as a ring of
slots. It is a cfi_sram_1r1w of 96 words of 32 bits at address slot·32 + n, with one write and one read port
and a registered read one cycle after the address. At 3,072 bits it is below the wrapper's macro threshold, so
the wrapper builds it from flops. The write is registered and lands in the cycle after the writer accepts the
sample. A slot is normally filled, waits while the projection of its ensemble completes, and is then read by
the subtraction pass. The group context (E, order, page) is taken from the context of the group's
first beat and kept in the writer, so every sample carries its own E, order and page down the pipeline.

The projection pass presents the coefficient address from a register in the cycle after the sample is accepted.
The returned coefficient row and the sample are registered, and the ten 16 x 32 products (I and Q for five
vectors) take two stages. The first forms the products of x with the four bytes of b_k (the top byte signed,
the others unsigned). The second adds them, separately below and above bit 24, so that no carry crosses bit 24
and each sum stays short. The accumulators keep the two halves of P_k (31 bits each), the lower one seeded with
the rounding half 2^13 on the ensemble's first sample. When the last sample has been added, c_k =
sat35(high·2^10 + floor(low/2^14)) is written to the slot's own coefficient register (3 slots x 10 x 35 bits).
Vectors above the order are forced to zero there.

When an ensemble's last sample reaches the coefficient data stage, its descriptor (slot, E, order, page, markers,
group end) enters an eight-entry ensemble queue. The subtraction sequencer takes the head of the queue and issues
one sample a cycle, and takes the next descriptor on the same edge as the last sample of the current one, so
consecutive ensembles leave without a gap. The subtraction pass presents its coefficient address and reads the
sample from the buffer in the same cycle. When the coefficient row returns, the slot's coefficients are loaded
into a working register on the ensemble's first sample, and the row is registered with the vectors above the
order cleared, because their words in the store can hold any value. Each c_k·b_k[n] is formed in two stages as
b_k[n] times seven 5-bit pieces of c_k (the top piece signed), summed separately below and above bit 34, the
rounding point of y. The adder tree sums the lower halves and the upper halves of x[n]·2^46 + 2^33 and the five
negated products in two levels, 41 bits wide, and its third level adds the carries of the lower sum,
floor(low/2^34), to the upper sum. The result is floor((S[n] + 2^33)/2^34) exactly, and y[n] is its saturation.

.. list-table:: Stage timing, in cycles after the writer accepts the sample (projection) or the sequencer
   issues it (subtraction)
   :header-rows: 1

   * - Cycle
     - Projection pass
     - Subtraction pass
   * - 1
     - coefficient address, buffer write
     - coefficient address, buffer read
   * - 2
     -
     - buffer data registered
   * - 3
     - coefficient data, descriptor of the last sample enters the ensemble queue
     - coefficient data, page release decided for a group's last sample or a token
   * - 4
     - coefficient row and sample registered
     - coefficient row registered, working coefficients loaded on the first sample
   * - 5
     - byte products
     - piece products
   * - 6
     - product halves
     - product halves
   * - 7
     - accumulators
     - adder tree level 1
   * - 8
     - c_k held in the slot register
     - adder tree level 2
   * - 9
     -
     - adder tree level 3, y[n] enters the output queue

The projection latency is 6 cycles, counted from the cycle in which the writer accepts an ensemble's last
sample to the cycle in which the subtraction pass presents the address of that ensemble's first sample. With
the sequencer idle, the descriptor is visible in the queue 4 cycles after the last sample is accepted, the
sequencer takes it in the next cycle and issues the first sample in the cycle after that. The working register
takes c_k in the first cycle in which the slot register holds it, so the two passes need no handshake beyond
the queue.

Buffer slots
~~~~~~~~~~~~

A slot is pending from the acceptance of its ensemble's last sample until the sequencer issues that
ensemble's last sample. The writer may write sample n into a pending slot only while the subtraction pass is
reading that slot and has already issued sample n, and it may never write the last sample of its own ensemble
there. A slot therefore holds at most one ensemble that still has to be subtracted. The read of an issued
sample is presented no later than the cycle in which the writer accepts the sample that replaces it, and the
write lands one cycle after that. An overwritten sample has therefore always been read, and a write never meets
the read of the same entry on one edge. The filter does not depend on what the wrapper returns for such a pair
(the old word from flops, unknown bits from a macro).

At a fixed E the writer enters the third slot after the one that is being read 2E+1 cycles after that slot's
last sample was accepted, while the read of sample n of that slot is presented 6+n cycles after it. At E = 4
the margin is three cycles, so the filter accepts one sample a cycle at every fixed configuration, across
ensembles, lines, groups and frames. Two slots would leave no margin at E = 4.

Flow control
~~~~~~~~~~~~

The pipeline behind the writer never stalls. The subtraction sequencer issues a sample only while it holds a
credit for a place in the sixteen-entry output queue, which covers the ten cycles from issue to the queue and
the round trip of the credit. The output queue, the credit counter and the flop stage that drives ``m_valid_o``
and ``m_beat_o`` form the output stage (cfi_out_stage), which the autocorrelation unit uses as well. The flop
stage takes the group context from the head of the context queue as each beat enters it. ``m_ready_i``
reaches nothing but the output stage, so there is no combinational path from ``m_ready_i`` to ``s_ready_o``.

Backpressure on the output stops the sequencer. The writer then runs on until it finds a pending slot that
the sequencer is not reading, and the skid buffer drops ``s_ready_o`` one cycle later.

Changes of E, order and page
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each pass takes E, order and page from the ensemble that it is working on, so groups of different
configurations follow each other without a gap, and neither pass waits for the other to change its setting.
A higher E never stalls the input. At a commit that lowers E, the last long ensemble holds its slot while the
subtraction pass works through it, so the writer fills the other two slots with short ensembles and then
waits to finish the third. The input stalls once, for at most E_old + 6 cycles (the old ensemble length plus
the projection latency), and the filter then runs at one sample a cycle again.

Groups and tokens
-----------------

The group context is pushed into a four-entry context queue when the writer accepts a group's first beat
(first_line, first_gate and first_sample set) or a token, and popped when the group's last beat or the token
leaves the output stage. ``m_beat_o.ctx`` carries the head of that queue on every beat, which is the group's
own context on its first beat and on a token. A group's first beat or a token waits while four contexts are
in flight, which never happens at a fixed configuration because a group is at least 16 ensembles long. A
run of tokens holds a context each for about sixteen cycles, so it is accepted at about one token
every four cycles.

A token (mark.token set) is one beat. It writes no buffer entry and reads no coefficient, and it travels
through the projection pipeline, the ensemble queue and the subtraction pipeline in its place between the
ensembles, so it leaves in order as one beat with its markers unchanged. Its data field is zero.

Markers on the output are set per ensemble. first_sample and last_sample mark samples 0 and E-1.
first_line, last_line, first_gate and last_gate are set on every sample of an ensemble in which any input
beat had them set, which matches the reader, which sets them on every read of the gate or beam.

Page release
~~~~~~~~~~~~

``page_release_o`` pulses for one cycle, with the page in ``page_release_page_o``, for every group and every
token, in order. For a group the pulse comes in the cycle after the coefficient data of its last sample has
been returned to the subtraction pass (four cycles after that sample is issued), so no read of the page
follows it. For a token it comes at the same point of the token's passage. Holds and releases therefore pair
one for one, dropped slots included.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - FilterIn_hold, FilterOut_hold
     - valid held with a stable beat until taken, at both streams
   * - FilterFirstSample, FilterLastSample, FilterTokenAligned, FilterEnsembleLegal
     - the input markers agree with the sample count of the group's E, and E is legal
   * - FilterPendingDisjoint
     - the writer never completes an ensemble in a pending slot
   * - FilterBufferNoOverwrite, FilterBufferReadWritten
     - every buffered sample is read exactly once before it is overwritten (simulation only)
   * - FilterBufferNoCollision
     - the buffer is never written and read at the same address in one cycle
   * - FilterCoefReady, FilterCoefNotOverwritten
     - c_k of a slot is complete when loaded and is not replaced before it is loaded
   * - FilterSequencedPending, FilterSlotRange
     - the sequencer only reads pending slots, and slot numbers stay below three
   * - FilterQueueBound, FilterQueueCount, FilterCtxBound
     - the ensemble queue and the context queue never overflow
   * - OutStageReserve, OutStageCredit, OutStageRoom, OutStageCount, OutStageContext (output stage)
     - a credit is held for every beat issued, the output queue never overflows, and a context is present
       for every output beat

Cover points mark the cases that a test should reach: a write into a slot that is still being read
(FilterOverwriteDuringRead), the writer waiting for a slot (FilterSlotWait) or a context entry
(FilterContextWait), the sequencer waiting for a credit (FilterCreditWait), two tokens in a row
(FilterTokenAfterToken), consecutive ensembles of different length (FilterEnsembleChange) an ensemble
taken on the edge that ends the previous one (FilterBackToBack) and both coefficient ports reading in one cycle
(FilterBothPassesRead).

Resources
---------

The filter has twenty multipliers: ten 16 x 32 in the projection pass and ten 35 x 32 in the subtraction
pass, each in two stages after its registered inputs. The ensemble buffer (3,072 bits) sits behind the RAM
wrapper as described above. The other flops in arrays are the slot coefficients (1,050 bits), the working
coefficients (350 bits), the registered coefficient rows (one for the projection pass and one for each
component of the subtraction pass, 3 x 160 bits), the output queue (16 x 70 bits) and the context queue (4
contexts).
