Autocorrelation
===============

The autocorrelation unit reduces every filtered ensemble to its lag-zero and lag-one sums and emits one
ensemble beat per gate and beam.

Arithmetic
----------

The inputs are the filtered samples yi[n] and yq[n] of one ensemble (s18.12, units of 2^-12 LSB), n = 0 to
E-1. The sums are exact, in units of 2^-24 LSB^2, and are carried in AcfW = 67 bits:

.. code-block:: none

   R0    = sum over n = 0..E-1 of yi[n]^2 + yq[n]^2
   R1_re = sum over n = 1..E-1 of yi[n] * yi[n-1] + yq[n] * yq[n-1]
   R1_im = sum over n = 1..E-1 of yq[n] * yi[n-1] - yi[n] * yq[n-1]

so R1 = sum y[n] * conj(y[n-1]). R0 is unsigned, R1_re and R1_im are signed. No sum can overflow, because
``|yi|, |yq| <= 2^30`` in units of 2^-12, so ``R0 <= 2^66`` and ``|R1_re|, |R1_im| < 2^66`` for any input. For
the output of an orthonormal filter R0 is below 2^61.

Because the sums are exact, ``R0 >= |R1|``, and so ``R0 >= |R1_re|`` and ``R0 >= |R1_im|``, on every beat.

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
     - 1, 1, cfi_filt_beat_t
     - Filtered samples from the wall filter. ``s_ready_o`` is a flop.
   * - ``m_valid_o``, ``m_ready_i``, ``m_beat_o``
     - out, in, out
     - 1, 1, cfi_acf_beat_t
     - One beat per ensemble or token to the spatial averaging unit, driven from flops

Pipeline
--------

A skid buffer (cfi_skid) registers ``s_ready_o``. Every accepted sample is registered together with the previous
sample of the stream, one pair of operand registers for each of the six 31 x 31 products: yi², yq²,
yi[n]·yi[n-1], yq[n]·yq[n-1], yq[n]·yi[n-1] and yi[n]·yq[n-1]. A product takes two stages, the first forming the
first factor times eight 4-bit pieces of the second (the top piece signed), the second adding them separately
below and above bit 31, so that no carry crosses bit 31. The next stage adds the products into the three
per-sample terms, half by half, with the lag-one terms forced to zero on the ensemble's first sample, and the
stage after that adds the terms into the ensemble sums, also half by half (41 bits each), restarting on the first
sample. When the ensemble's last sample has been added, each sum is joined as (high + floor(low/2^31))·2^31 +
(low mod 2^31) on its way into a four-entry output queue, and a flop stage drives ``m_beat_o``. The queue, its
credits and the flop stage are the output stage (cfi_out_stage) that the wall filter uses too.

.. list-table:: Stage timing, in cycles after a sample is accepted
   :header-rows: 1

   * - Cycle
     - Step
   * - 1
     - operand pairs registered
   * - 2
     - piece products
   * - 3
     - product halves
   * - 4
     - per-sample terms
   * - 5
     - sums, joined into the output queue after the last sample

The unit takes one sample a cycle while its output is free. It accepts a beat that ends an ensemble, or a
token, only while it holds a credit for a place in the output queue, and the other beats without one. Four
credits cover the six-cycle round trip at the highest result rate of one per four cycles. A run of tokens,
one result each, is therefore accepted at four every six cycles.

Markers and context
-------------------

The output beat carries first_line, last_line, first_gate and last_gate, each set when any sample of the
ensemble had it set. A token is one input beat and one output beat with only mark.token set and zero sums.
The group context is pushed into a four-entry context queue on a group's first sample (first_line,
first_gate and first_sample set) and on a token, and popped when the group's last ensemble or the token
leaves the output stage. ``m_beat_o.ctx`` shows the head of that queue on every beat. The unit needs neither
E nor G from the context, because the markers delimit ensembles and groups.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - AcfIn_hold, AcfOut_hold
     - valid held with a stable beat until taken, at both streams
   * - AcfCtxBound
     - the context queue never overflows
   * - OutStageReserve, OutStageCredit, OutStageRoom, OutStageCount, OutStageContext (output stage)
     - a result is accepted only with a credit, the output queue never overflows, and a context is present
       for every output beat
   * - AcfPowerReal, AcfPowerImag
     - ``R0 >= |R1_re|`` and ``R0 >= |R1_im|`` on every output beat
   * - AcfPowerMagnitude
     - R0² >= R1_re² + R1_im² on every output beat (simulation only)

Cover points mark a result waiting for a credit (AcfCreditWait), a token leaving the unit (AcfTokenOut) and an
ensemble with R0 = 0 (AcfZeroPower).
