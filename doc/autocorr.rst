Autocorrelation
===============

The autocorrelation unit reduces every filtered ensemble to its lag-zero and lag-one sums and emits one
ensemble beat per gate and beam.

Arithmetic
----------

The inputs are the filtered samples yi[n] and yq[n] of one ensemble (s18.5, units of 2^-5 LSB), n = 0 to
E-1. The sums are exact, in units of 2^-10 LSB^2, and are carried in AcfW = 53 bits:

.. code-block:: none

   R0    = sum over n = 0..E-1 of yi[n]^2 + yq[n]^2
   R1_re = sum over n = 1..E-1 of yi[n] * yi[n-1] + yq[n] * yq[n-1]
   R1_im = sum over n = 1..E-1 of yq[n] * yi[n-1] - yi[n] * yq[n-1]

so R1 = sum y[n] * conj(y[n-1]). R0 is unsigned, R1_re and R1_im are signed. No sum can overflow, because
|yi|, |yq| < 2^23 in these units, so R0 < 2^52 and |R1_re|, |R1_im| < 2^52 for any input. For the output of
an orthonormal filter R0 is below 2^46.

Because the sums are exact, R0 >= |R1|, and so R0 >= |R1_re| and R0 >= |R1_im|, on every beat.
