Numeric verification of the eigenvector clutter filter
======================================================

The accuracy of the eigenvector clutter filter is measured on generated blocks of tissue clutter, blood and
noise against two references that NumPy computes in double precision from the same integer samples. The
accuracy testbench streams the blocks through ``cfi_ecf_top`` and compares the power and lag-one phase of
every output pixel with the references. A bit-exact NumPy implementation of the arithmetic chapters runs the
same blocks, so the formats can be judged against the targets before and apart from the RTL. The generator,
the references, the study and the testbench were written from the specification chapters, the package and
the top's ports, without the RTL bodies.

Stimulus
--------

``dv/ecf/numpy/ecf_cases.py`` draws every case from one seed (20261221). A case is a legal configuration and
enough blocks of P pixels to give at least 4,096 pixels. Each block of N frames carries, for every pixel p
and frame n:

* tissue clutter, the sum over r temporal modes (r from 1 to 8) of the mode times a complex Gaussian weight
  drawn for the pixel and the mode. The modes are orthonormal polynomials of degree 0 to r-1 over the N
  frames, slow complex exponentials exp(j2πfn) with f uniform from -0.15 to 0.15 cycles per frame and a
  drift of 0.002 cycles per frame (one standard deviation) from block to block, or polynomials for the
  lower half of the modes and exponentials for the rest. Each mode's mean power is drawn from 30 to 60 dB
  above the blood power, with the levels at least 2 dB apart.
* blood of unit amplitude with a Doppler frequency uniform from -0.5 to 0.5 cycles per frame and a phase
  uniform over the circle, both drawn for each pixel,
* complex white noise 20 dB below the blood.

The sum is scaled so that the largest I or Q part of the block is 31,000 and rounded to 16-bit integers, so
nothing clips. The start page holds orthonormal polynomials (vector j of degree j) or a random unitary basis,
rounded to s1.14. The output gain g is the largest for which the largest filtered part of either reference,
times 2^g, stays at or below 16,384, half of full scale.

Correlation and the references
------------------------------

Both references use the correlation of the pixel ensembles, C[n][m] = sum over p of x_p[n]·conj(x_p[m]), as
the Interface chapter defines it. Its dominant eigenvectors span the clutter that y = x - V_k V_k^H x
removes.

Chain a runs the block's algorithm in double precision:

* C is scaled to Cn = C·2^-e, with e = len(trace) - 29 as in the Eigen solver chapter, so that its norms
  and the floor are in the solver's units.
* The start vectors are the s1.14 start values, or in warm mode after the first block, the previous block's
  sorted result with its zeroed vectors replaced by the start vectors of the same index.
* Each of I iterations forms W = Cn V and orthonormalizes it column by column with two passes of classical
  Gram-Schmidt against the earlier columns of the iteration. A column whose squared norm is below 2^22 is
  zeroed for the rest of the block.
* H = V^H Cn V of the nonzero columns is diagonalized by numpy.linalg.eigh, V is rotated and sorted by Ritz
  value, largest first, with the zeroed columns last.
* The rank is the fixed k, or the number of leading nonzero columns with λ_j·2^16 ≥ τ·trace, clamped to
  k_min and k_max.

Chain b, the exact filter, takes the k dominant eigenvectors of C from numpy.linalg.eigh, with k of chain a.
Each chain filters every pixel as y = x - V_k V_k^H x and multiplies by 2^g. For every pixel the case file
holds the mean squared magnitude of y over the N samples in squared output LSB (in dB) and the lag-one phase
atan2(Im R1, Re R1)·2048/π with R1 = sum over n of y[n+1]·conj(y[n]), from chain a, and the power from chain
b in the exact-filter cases.

A fixed-point solver can only follow chain a where chain a's decisions are clear of their thresholds and its
vectors lie above the precision of the normalized C. The generator therefore keeps these rules, and draws the
data of a case again (at most 20 times) when one of the first two fails:

* τ of an adaptive case is chosen after the solves as the value farthest in dB from every Ritz value of every
  block, among those that count at most the clutter rank, and must be at least 1 dB from each.
* Every squared norm after Gram-Schmidt in chain a is at least a factor of 2 away from the floor.
* The fixed k and k_min are at most the clutter rank, so the filter never removes noise-subspace vectors,
  which the rounded Cn does not determine.

Cases
-----

The case files are ``dv/ecf/tests/cases/ecf_<name>.dat``. Each starts with text lines (configuration, start
page, each block's rank in chain a and whether it starts warm, and one reference line a pixel), then a line
``samples`` with the beat count, followed by the beats in stream order as 16-bit little-endian I and Q. The
12 files take 4.2 MB.

.. list-table::
   :header-rows: 1

   * - Case
     - N
     - P x blocks
     - K
     - I
     - Rank
     - Start
     - Clutter (rank)
     - g
   * - ``ecf_n8_k2_fixed``
     - 8
     - 2,048 x 2
     - 2
     - 2
     - fixed 0
     - loaded, polynomial
     - exponential (1)
     - 0
   * - ``ecf_n8_k4_fixed``
     - 8
     - 2,048 x 2
     - 4
     - 4
     - fixed 2
     - loaded, polynomial
     - exponential (2)
     - 9
   * - ``ecf_n16_k5_adaptive``
     - 16
     - 1,024 x 4
     - 5
     - 3
     - adaptive, τ = 1, 1 to 3
     - loaded, random
     - polynomial (3)
     - 9
   * - ``ecf_n16_k3_adaptive_warm``
     - 16
     - 1,024 x 4
     - 3
     - 1
     - adaptive, τ = 423, 0 to 1
     - warm, polynomial
     - exponential (1)
     - 5
   * - ``ecf_n24_k7_fixed_warm``
     - 24
     - 512 x 8
     - 7
     - 2
     - fixed 5
     - warm, polynomial
     - exponential (5)
     - 9
   * - ``ecf_n32_k6_adaptive``
     - 32
     - 512 x 8
     - 6
     - 6
     - adaptive, τ = 197, 2 to 4
     - loaded, polynomial
     - mixed (6)
     - 4
   * - ``ecf_exact_n32_k8``
     - 32
     - 512 x 8
     - 8
     - 4
     - fixed 6
     - loaded, polynomial
     - polynomial (8)
     - 1
   * - ``ecf_exact_n8_k6``
     - 8
     - 2,048 x 2
     - 6
     - 4
     - fixed 4
     - loaded, polynomial
     - polynomial (6)
     - 2
   * - ``ecf_random0``
     - 29
     - 303 x 14
     - 7
     - 4
     - fixed 3
     - warm, polynomial
     - polynomial (7)
     - 0
   * - ``ecf_random1``
     - 9
     - 1,406 x 3
     - 6
     - 4
     - fixed 3
     - loaded, polynomial
     - exponential (5)
     - 2
   * - ``ecf_random2``
     - 17
     - 585 x 8
     - 4
     - 2
     - adaptive, τ = 1, 0 to 2
     - warm, random
     - polynomial (7)
     - 0
   * - ``ecf_random3``
     - 11
     - 137 x 30
     - 3
     - 10
     - fixed 1
     - loaded, polynomial
     - mixed (1)
     - 9

The two exact-filter cases are those of the design review (rank-8 clutter at N = 32, K = 8, k = 6, and rank-6
clutter at N = 8, K = 6, k = 4), both with I = 4 from the polynomial start basis. The four random cases are
legal configurations drawn from the same seed. Every chosen rank of chain a equals the configured or clamped
rank on every block, and chain a lies within 1 dB of the exact filter on every pixel of every case.

Accuracy testbench
------------------

``tb_ecf_accuracy`` (``dv/ecf/numpy/tb_ecf_accuracy.sv``) reads the case named by ``+case=``, resets the
block, writes the K x N start values into the start page, programs the shadow registers, commits while
disabled, checks that the commit applied, sets ENABLE and streams the blocks frame by frame with the block
and frame starts in TUSER. The input has random gaps and the output random backpressure, 10% of cycles each by
default (``+gap=`` and ``+stall=`` set them). It checks every output beat: exactly P·N beats a block in
pixel-major order with the first-sample, first-of-block and TLAST markers in place, the rank in TUSER[5:2]
equal to chain a's, and no beat after the last block. It then forms each pixel's mean power and lag-one phase
from the 16-bit output and compares them with the references.

A pixel is within when its power is within 0.5 dB and its phase within 2 LSB (modulo 4,096) of chain a. In the
exact-filter cases it must also be within 1 dB of chain b. The test prints the share within, the worst errors
and every pixel that misses with its figures and references, and passes when 99% of the pixels are within
each bound that applies, every beat check holds, BLOCKS_DONE equals the number of blocks, BLOCKS_DROPPED,
STRAY_BEATS and SATURATED are zero, and LAST_BLOCK is valid with the last block's rank. Each case is a test of
``make test`` with the case's name (``ecf_n8_k2_fixed`` to ``ecf_random3``), seed 1, expected to pass.

Specified formats
-----------------

The block is specified at the widened formats below, which replaced the formats first specified after the
precision study showed that those miss the same-algorithm target. The Eigen solver, Rayleigh-Ritz step and
Projection filter chapters define every step at the specified formats.

.. list-table::
   :header-rows: 1

   * - Quantity
     - First formats
     - Specified formats
   * - Cn, parts
     - 25-bit signed, trace_n from 2^22 to 2^23
     - 31-bit signed, trace_n from 2^28 to 2^29
   * - block exponent e
     - len(trace) - 23
     - len(trace) - 29 (reported e_reg = e + 6)
   * - working column w, magnitude
     - at most 2^21
     - at most 2^27
   * - column floor
     - S < 2^max(54 - 2G, 0)
     - S < 2^max(74 - 2G, 0)
   * - V, q, start and published vectors
     - s1.22
     - s1.26
   * - H, parts
     - 32-bit signed
     - 38-bit signed
   * - c and σ of a rotation
     - s1.23
     - s1.27
   * - Q, accumulated
     - s1.24
     - s1.28
   * - filter coefficient c
     - sat36(R(P, 6))
     - sat36(R(P, 10))

Results on the block
--------------------

The figures below were measured by the 12 accuracy tests of ``make test`` (run alone with the test runner's
name filter), in the simulator, seed 1, with the default gaps and backpressure, on the RTL at the specified
formats. Every test passed. Every beat check and counter held, no output sample saturated, and the rank in
TUSER equals chain a's on every block. Each figure equals the precision study's at the specified formats to
the rounding of the stored references (0.01 LSB and 0.001 dB).

.. list-table::
   :header-rows: 1

   * - Case
     - Within
     - Worst power error (dB)
     - Worst phase error (LSB)
     - Within 1 dB of the exact filter
     - Result
   * - ``ecf_n8_k2_fixed``
     - 100.00%
     - 0.000
     - 0.00
     -
     - pass
   * - ``ecf_n8_k4_fixed``
     - 99.85%
     - 0.003
     - 5.03
     -
     - pass
   * - ``ecf_n16_k5_adaptive``
     - 99.88%
     - 0.003
     - 3.48
     -
     - pass
   * - ``ecf_n16_k3_adaptive_warm``
     - 99.98%
     - 0.002
     - 2.71
     -
     - pass
   * - ``ecf_n24_k7_fixed_warm``
     - 99.61%
     - 0.003
     - 8.69
     -
     - pass
   * - ``ecf_n32_k6_adaptive``
     - 100.00%
     - 0.006
     - 1.90
     -
     - pass
   * - ``ecf_exact_n32_k8``
     - 100.00%
     - 0.003
     - 0.48
     - 100.00% (worst 0.003 dB)
     - pass
   * - ``ecf_exact_n8_k6``
     - 99.98%
     - 0.005
     - 2.08
     - 100.00% (worst 0.005 dB)
     - pass
   * - ``ecf_random0``
     - 100.00%
     - 0.002
     - 0.27
     -
     - pass
   * - ``ecf_random1``
     - 99.72%
     - 0.030
     - 21.41
     -
     - pass
   * - ``ecf_random2``
     - 100.00%
     - 0.002
     - 0.56
     -
     - pass
   * - ``ecf_random3``
     - 99.98%
     - 0.002
     - 2.37
     -
     - pass

The lowest share within is 99.61% (``ecf_n24_k7_fixed_warm``), the worst power error 0.030 dB and the worst
phase error 21.41 LSB (both ``ecf_random1``). Both exact-filter cases have every pixel within 1 dB of the
exact filter, with a worst error of 0.005 dB.

Precision study
---------------

``dv/ecf/numpy/precision_study.py`` implements the Eigen solver and Rayleigh-Ritz chapters (normalization,
start and warm vectors, products, Gram-Schmidt with the column shifts, floor, reciprocal square root by the
seed table and Newton step, products for H, the Jacobi rounds with their permutation, wraps and roundings, the
Ritz values, sort and rank, the rotation into sorted order) and the Projection filter chapter and the output
rounding of the Output stage chapter, bit for bit with exact integers. Its default formats are the specified
ones. It takes the exact C of each block from the integer samples, runs the 12 cases (50,018 pixels) with the
specified formats and with named variants, and compares the 16-bit output of every pixel with the references.
A pixel has margin when it is within half of each bound (0.25 dB and 1 LSB). The figures at the specified
formats are what the accuracy tests must measure on an RTL that follows the chapters.

``make ecf-precision-study`` runs it (about one minute) and exits with an error when the specified formats
miss a target on any case. The figures below come from one run, which exited without error.

.. list-table:: Specified formats
   :header-rows: 1

   * - Case
     - Within
     - With margin
     - Worst power error (dB)
     - Worst phase error (LSB)
     - Within 1 dB of the exact filter
   * - ``ecf_n8_k2_fixed``
     - 100.00%
     - 100.00%
     - 0.000
     - 0.00
     -
   * - ``ecf_n8_k4_fixed``
     - 99.85%
     - 99.56%
     - 0.003
     - 5.03
     -
   * - ``ecf_n16_k5_adaptive``
     - 99.88%
     - 99.37%
     - 0.003
     - 3.47
     -
   * - ``ecf_n16_k3_adaptive_warm``
     - 99.98%
     - 99.93%
     - 0.002
     - 2.71
     -
   * - ``ecf_n24_k7_fixed_warm``
     - 99.61%
     - 98.88%
     - 0.003
     - 8.69
     -
   * - ``ecf_n32_k6_adaptive``
     - 100.00%
     - 99.95%
     - 0.006
     - 1.90
     -
   * - ``ecf_exact_n32_k8``
     - 100.00%
     - 100.00%
     - 0.003
     - 0.48
     - 100.00% (worst 0.003 dB)
   * - ``ecf_exact_n8_k6``
     - 99.98%
     - 99.85%
     - 0.005
     - 2.07
     - 100.00% (worst 0.005 dB)
   * - ``ecf_random0``
     - 100.00%
     - 100.00%
     - 0.002
     - 0.27
     -
   * - ``ecf_random1``
     - 99.72%
     - 99.15%
     - 0.030
     - 21.41
     -
   * - ``ecf_random2``
     - 100.00%
     - 100.00%
     - 0.001
     - 0.55
     -
   * - ``ecf_random3``
     - 99.98%
     - 99.98%
     - 0.002
     - 2.38
     -

Every share within is at least 99.61%, and the exact-filter target is met on both cases with a wide margin.
The rank equals chain a's on every block and no output saturates. The misses are phase misses on pixels
whose filtered output is mostly noise, because the blood lay in the clutter band and was removed with it.
Their lag-one coherence is low, so 2 LSB of phase needs an output error some 60 to 75 dB below the output,
while the clutter stands up to 80 dB above that noise. The margin over the target is thin on
``ecf_n24_k7_fixed_warm``.

The variants change one or more formats of the specified set or of the first formats. The first formats are
those of the table in Specified formats.

.. list-table:: Lowest share within over the 12 cases
   :header-rows: 1

   * - Formats
     - Lowest within
     - Case
   * - specified
     - 99.61% (98.88% with margin)
     - ``ecf_n24_k7_fixed_warm``
   * - specified, four Jacobi sweeps
     - 99.61%, every figure as specified
     - ``ecf_n24_k7_fixed_warm``
   * - Cn 8 bits wider than first, w 2^29, vectors s1.28, Q s1.30, c and σ s1.29
     - 99.72% (99.15% with margin)
     - ``ecf_random1``
   * - first
     - 87.77%
     - ``ecf_n24_k7_fixed_warm``
   * - first, C conjugated as first specified
     - 0.00%
     - six cases
   * - first, Cn 4 bits wider (trace_n at bit 26)
     - 96.29%
     - ``ecf_n24_k7_fixed_warm``
   * - first, w of magnitude 2^25
     - 87.35%
     - ``ecf_n24_k7_fixed_warm``
   * - first, vectors s1.26, Q s1.28, c and σ s1.27
     - 87.67%
     - ``ecf_n24_k7_fixed_warm``
   * - first, Cn 4 bits wider, w 2^25, vectors s1.26, Q s1.28, c and σ s1.27
     - 98.29%
     - ``ecf_n24_k7_fixed_warm``
   * - first, four Jacobi sweeps
     - 87.77%, every figure as with the specified sweeps
     - ``ecf_n24_k7_fixed_warm``

.. list-table:: First formats
   :header-rows: 1

   * - Case
     - Within
     - Worst power error (dB)
     - Worst phase error (LSB)
   * - ``ecf_n8_k2_fixed``
     - 100.00%
     - 0.000
     - 0.00
   * - ``ecf_n8_k4_fixed``
     - 96.39%
     - 0.031
     - 27.14
   * - ``ecf_n16_k5_adaptive``
     - 93.48%
     - 0.107
     - 91.37
   * - ``ecf_n16_k3_adaptive_warm``
     - 99.95%
     - 0.003
     - 3.06
   * - ``ecf_n24_k7_fixed_warm``
     - 87.77%
     - 0.234
     - 890.40
   * - ``ecf_n32_k6_adaptive``
     - 100.00%
     - 0.010
     - 1.78
   * - ``ecf_exact_n32_k8``
     - 100.00%
     - 0.004
     - 0.47
   * - ``ecf_exact_n8_k6``
     - 100.00%
     - 0.005
     - 1.88
   * - ``ecf_random0``
     - 100.00%
     - 0.002
     - 0.27
   * - ``ecf_random1``
     - 99.69%
     - 0.030
     - 26.15
   * - ``ecf_random2``
     - 100.00%
     - 0.001
     - 0.62
   * - ``ecf_random3``
     - 99.73%
     - 0.018
     - 14.44

No single format of the first set meets the target when widened alone, and the smallest set tried that meets
it is the specified one. With every format 2 bits wider still, the share within settles at 99.72% on
``ecf_random1``, where the output rounding of a small gain (g = 2) and the lowest coherences set the limit.
Four Jacobi sweeps give the same results as the specified m + 3 on these cases.

Findings
--------

Two faults of the first specification were found with these cases:

* The correlation was first specified as the sum of conj(x_p[n])·x_p[m], whose dominant eigenvectors are the
  conjugates of the clutter modes, while the filter projects with v^H x. The filter then left complex clutter
  in place, and eleven of the 12 cases failed on the block with 0% to 33% of pixels within. C is now the sum
  of x_p[n]·conj(x_p[m]) in the Interface chapter and in the RTL, as the variant "C conjugated as first
  specified" shows.
* The first formats missed the same-algorithm target on ``ecf_n8_k4_fixed``, ``ecf_n16_k5_adaptive`` and
  ``ecf_n24_k7_fixed_warm`` (lowest 87.77%), because the clutter subspace must be right to about 2^-26 for
  the noise-dominated pixels. Cn, the working column and the vectors were widened together to the specified
  formats, which give 99.61%.

What was run
------------

* The 12 accuracy tests, each once in the simulator with seed 1 and the default gaps and backpressure.
* The full precision study with its default seed and all variants.
* The case generator into a scratch folder, whose files were byte-identical to the committed case files.

The accuracy tests were not run with other seeds, other gap and backpressure settings or in Verilator for
these figures. The study and the references cover only the 12 cases, drawn from one seed. The study checks the
chapters' arithmetic against the targets and is not compared bit for bit with the RTL here. The bit-exact
comparisons are made by the unit testbenches of the solver and the Rayleigh-Ritz unit, whose vectors come from
the study's functions.

Regenerating the cases
----------------------

``make ecf-cases`` (``python3 dv/ecf/numpy/ecf_cases.py``) rewrites every case file from the default seed and
prints, for each case, its configuration, the ranks of chain a, how many draws it took, the agreement of chain
a with the exact filter and the smallest threshold and floor margins. It needs NumPy only and takes about
20 seconds. A new seed or case list changes every file, and the results above must then be measured again.
