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

The basis value b_k[n] is the signed 24-bit word (s1.22, units of 2^-22) for vector k and sample n in the
coefficient store page p, where p is the page of the group context, k = 0 to order. Entries with n >= E or
k > order are never used and can hold any value.

Projection
~~~~~~~~~~

For each component and each k from 0 to order:

.. code-block:: none

   P_k = sum over n = 0..E-1 of b_k[n] * x[n]                  (exact, units of 2^-22)
   c_k = sat28(floor((P_k + 2^12) / 2^13))                     (units of 2^-9)

The division by 2^13 rounds half up, and sat28 then limits the result to the signed 28-bit range
-2^27 to 2^27 - 1. The coefficient c_k is s18.9.

Subtraction
~~~~~~~~~~~

For each component and each n from 0 to E-1:

.. code-block:: none

   S[n] = x[n] * 2^31 - sum over k = 0..order of c_k * b_k[n]  (exact, units of 2^-31)
   y[n] = sat24(floor((S[n] + 2^25) / 2^26))                   (units of 2^-5)

The division by 2^26 rounds half up, and sat24 then limits the result to the signed 24-bit range
-2^23 to 2^23 - 1. The output y[n] is s18.5.

For an orthonormal basis neither saturation can act. The projection is bounded by the norm of the ensemble,
|c_k| <= sqrt(32) * 2^15 = 2^17.5 LSB, below the c range of 2^18. The filtered ensemble is (I - P)x plus
rounding, so |y[n]| <= 2^17.5 + 1 LSB, below the y range of 2^18.

The filtered samples go to the autocorrelation unit, which forms the lag-zero and lag-one sums as the
Autocorrelation chapter defines them.

Orthogonality bound
~~~~~~~~~~~~~~~~~~~

The two roundings leave a small component of y along each basis vector. Write b_k, c_k and y in sample LSB
(b_k[n] / 2^22, c_k / 2^9, y[n] / 2^5) and let p_k = P_k / 2^22 be the exact projection and
g_kj = sum over n of b_k[n] * b_j[n] the Gram matrix of the stored basis. The rounding of y adds
d[n] = y[n] - S[n] / 2^31 with -2^-6 < d[n] <= 2^-6. Summing gives, exactly,

.. code-block:: none

   sum_n b_k[n] * y[n] = (p_k - c_k) - sum_j c_j * (g_kj - delta_kj) + sum_n b_k[n] * d[n]

When c_k does not saturate, the rounding of c gives -2^-10 <= p_k - c_k < 2^-10. For every ensemble, every
component and every k from 0 to order the filter therefore guarantees

.. code-block:: none

   |sum_n b_k[n] * y[n]| <= 2^-10 + sum_j |c_j| * |g_kj - delta_kj| + 2^-6 * sum_n |b_k[n]|     (LSB)

with j and n running over 0..order and 0..E-1. For an orthonormal basis the Gram term vanishes, and because
sum_n |b_k[n]| <= sqrt(E) for a unit vector, the bound is

.. code-block:: none

   |sum_n b_k[n] * y[n]| <= 2^-10 + 2^-6 * sqrt(E)     (LSB)

which is 0.032 LSB at E = 4 and 0.089 LSB at E = 32. A basis quantized to s1.22 is orthonormal only to within
about 2^-22 per Gram entry, so the tests check the first form, with the Gram term computed from the stored
words, on every ensemble.
