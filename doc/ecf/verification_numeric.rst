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

Both references use the correlation of the pixel ensembles, R[n][m] = sum over p of x_p[n]·conj(x_p[m]),
whose dominant eigenvectors span the clutter that y = x - V_k V_k^H x removes. R is the conjugate of the
matrix C that the Interface chapter defines. With complex temporal modes the eigenvectors of C span the
conjugate subspace, and the filter then leaves the clutter in place (see Known issues).

Chain a runs the block's algorithm in double precision:

* R is scaled by 2^-e, with e = len(trace) - 23 as in the Eigen solver chapter, so that its norms and the
  floor are in the solver's units.
* The start vectors are the s1.14 start values, or in warm mode after the first block, the previous block's
  sorted result with its zeroed vectors replaced by the start vectors of the same index.
* Each of I iterations forms W = RV and orthonormalizes it column by column with two passes of classical
  Gram-Schmidt against the earlier columns of the iteration. A column whose squared norm is below 2^10 is
  zeroed for the rest of the block.
* H = V^H R V of the nonzero columns is diagonalized by numpy.linalg.eigh, V is rotated and sorted by Ritz
  value, largest first, with the zeroed columns last.
* The rank is the fixed k, or the number of leading nonzero columns with λ_j·2^16 ≥ τ·trace, clamped to
  k_min and k_max.

Chain b, the exact filter, takes the k dominant eigenvectors of R from numpy.linalg.eigh, with k of chain a.
Each chain filters every pixel as y = x - V_k V_k^H x and multiplies by 2^g. For every pixel the case file
holds the mean of |y|² over the N samples in squared output LSB (in dB) and the lag-one phase
atan2(Im R1, Re R1)·2048/π with R1 = sum over n of y[n+1]·conj(y[n]), from chain a, and the power from chain
b in the exact-filter cases.

A fixed-point solver can only follow chain a where chain a's decisions are clear of their thresholds and its
vectors lie above the precision of the normalized C. The generator therefore keeps these rules, and draws the
data of a case again (at most 20 times) when one of the first two fails:

* τ of an adaptive case is chosen after the solves as the value farthest in dB from every Ritz value of every
  block, among those that count at most the clutter rank, and must be at least 1 dB from each.
* Every squared norm after Gram-Schmidt in chain a is at least a factor of 2 away from the floor.
* The fixed k and k_min are at most the clutter rank, so the filter never removes noise-subspace vectors,
  which a C rounded to 25 bits does not determine.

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
STRAY_BEATS and SATURATED are zero, and LAST_BLOCK is valid with the last block's rank. The test runs in the
simulator and in Verilator. Each case is a line of the block's test list.

Results on the block
--------------------

The figures below were measured by running ``tb_ecf_accuracy`` in the simulator on each case, seed 1, with the
default gaps and backpressure, on RTL whose Rayleigh-Ritz unit was complete. Every beat check and counter
held, except SATURATED where the table says so. The block follows the chapters, so it removes the conjugate
subspace (see Known issues), and every figure equals the precision study's figure for C as the correlator sums
it, to the rounding of the stored references.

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
     - 0.00%
     - 40.460
     - 2047.98
     -
     - fail, saturation
   * - ``ecf_n16_k5_adaptive``
     - 32.84%
     - 2.919
     - 2014.39
     -
     - fail
   * - ``ecf_n16_k3_adaptive_warm``
     - 0.00%
     - 40.308
     - 2047.95
     -
     - fail, saturation
   * - ``ecf_n24_k7_fixed_warm``
     - 0.00%
     - 36.159
     - 2047.65
     -
     - fail, saturation
   * - ``ecf_n32_k6_adaptive``
     - 0.00%
     - 44.078
     - 1981.45
     -
     - fail, saturation
   * - ``ecf_exact_n32_k8``
     - 1.42%
     - 9.905
     - 576.44
     - 66.82%
     - fail
   * - ``ecf_exact_n8_k6``
     - 5.74%
     - 4.036
     - 626.23
     - 97.17%
     - fail
   * - ``ecf_random0``
     - 3.47%
     - 5.808
     - 287.77
     -
     - fail
   * - ``ecf_random1``
     - 0.00%
     - 50.880
     - 2014.69
     -
     - fail, saturation
   * - ``ecf_random2``
     - 7.69%
     - 2.428
     - 294.68
     -
     - fail
   * - ``ecf_random3``
     - 0.00%
     - 34.803
     - 2047.86
     -
     - fail, saturation

The failing cases are marked as expected failures in the test list until the conjugation is fixed. After that
fix the precision study predicts the figures of its Specified formats table, which still miss the target on
three cases.

Precision study
---------------

``dv/ecf/numpy/precision_study.py`` implements the Eigen solver and Rayleigh-Ritz chapters (normalization,
start and warm vectors, products, Gram-Schmidt with the column shifts, floor, reciprocal square root by the
seed table and Newton step, products for H, the Jacobi rounds with their permutation, wraps and roundings, the
Ritz values, sort and rank, the rotation into sorted order) and the Projection filter chapter and the output
rounding of the Interface chapter, bit for bit with exact integers. It takes the exact C of each block from
the integer samples and the conjugate of C as its input, as the references do (see Known issues). It runs
the 12 cases (50,018 pixels) with the specified formats and with named formats widened, and compares the
16-bit output of every pixel with the references. A pixel has margin when it is within half of each bound
(0.25 dB and 1 LSB). The study's figures at the specified formats are what the testbench must measure on an
RTL that follows the chapters.

The figures below come from one run of ``python3 dv/ecf/numpy/precision_study.py`` (about five minutes). It
exits with an error while the specified formats miss a target.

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
     - 96.39%
     - 92.87%
     - 0.031
     - 27.14
     -
   * - ``ecf_n16_k5_adaptive``
     - 93.48%
     - 91.58%
     - 0.107
     - 91.37
     -
   * - ``ecf_n16_k3_adaptive_warm``
     - 99.95%
     - 99.93%
     - 0.003
     - 3.06
     -
   * - ``ecf_n24_k7_fixed_warm``
     - 87.77%
     - 84.23%
     - 0.234
     - 890.40
     -
   * - ``ecf_n32_k6_adaptive``
     - 100.00%
     - 99.90%
     - 0.010
     - 1.78
     -
   * - ``ecf_exact_n32_k8``
     - 100.00%
     - 100.00%
     - 0.004
     - 0.47
     - 100.00% (worst 0.004 dB)
   * - ``ecf_exact_n8_k6``
     - 100.00%
     - 99.78%
     - 0.005
     - 1.88
     - 100.00% (worst 0.005 dB)
   * - ``ecf_random0``
     - 100.00%
     - 100.00%
     - 0.002
     - 0.27
     -
   * - ``ecf_random1``
     - 99.69%
     - 99.05%
     - 0.030
     - 26.15
     -
   * - ``ecf_random2``
     - 100.00%
     - 100.00%
     - 0.001
     - 0.62
     -
   * - ``ecf_random3``
     - 99.73%
     - 99.39%
     - 0.018
     - 14.44
     -

The exact-filter target is met on both cases with a wide margin. The same-algorithm target is missed on three
cases, and every miss is a phase miss. The missed pixels are those whose filtered output is mostly noise,
because the blood lay in the clutter band and was removed with it. Their lag-one coherence |R1|/R0 is low
(median 0.3 among the misses), so 2 LSB of phase (3.1 mrad) needs an output error some 60 to 75 dB below the
output, while the clutter stands up to 80 dB above that noise. The clutter subspace must then be right to
about 2^-26, and three formats fall short of it: Cn (25-bit parts with the trace at bit 22), the working
column w (magnitude 2^21) and the vectors and published basis (s1.22). The rank is the same as chain a's on
every block, no output saturates, and no power error exceeds 0.24 dB.

.. list-table:: Widened formats, lowest share within over the 12 cases
   :header-rows: 1

   * - Formats
     - Lowest within
     - Case
   * - specified
     - 87.77%
     - ``ecf_n24_k7_fixed_warm``
   * - Cn 4 bits wider (trace at bit 26)
     - 96.29%
     - ``ecf_n24_k7_fixed_warm``
   * - w of magnitude 2^25
     - 87.35%
     - ``ecf_n24_k7_fixed_warm``
   * - vectors and basis s1.26, Q s1.28, c and σ s1.27
     - 87.67%
     - ``ecf_n24_k7_fixed_warm``
   * - Cn 4 bits wider, w 2^25, vectors s1.26, Q s1.28, c and σ s1.27
     - 98.29%
     - ``ecf_n24_k7_fixed_warm``
   * - Cn 6 bits wider, w 2^27, vectors s1.26, Q s1.28, c and σ s1.27
     - 99.61% (98.88% with margin)
     - ``ecf_n24_k7_fixed_warm``
   * - Cn 8 bits wider, w 2^29, vectors s1.28, Q s1.30, c and σ s1.29
     - 99.72% (99.15% with margin)
     - ``ecf_random1``
   * - four Jacobi sweeps
     - 87.77%, every figure as specified
     - ``ecf_n24_k7_fixed_warm``

No single format meets the target alone. The smallest set tried that meets it widens Cn by 6 bits, w by
6 bits and the vectors by 4 bits together, and its margin is thin. With every format wide the share within
settles at 99.72% on ``ecf_random1``, where the output rounding of a small gain (g = 2) and the lowest
coherences set the limit. Four sweeps give the same results as five on these cases.

Known issues
------------

* The filter removes the conjugate of the clutter subspace. The Interface chapter defines C[n][m] as the sum
  of conj(x_p[n])·x_p[m], whose dominant eigenvectors are the conjugates of the clutter modes, and the filter
  projects with v^H x. Polynomial modes are real and hide it only while the clutter rank is at most k. With
  C as the correlator sums it the study gives 0% to 33% of pixels within on the cases with complex modes and
  on the exact-filter cases (1.42% and 5.74% within, 66.82% and 97.17% within 1 dB of the exact filter).
  Accumulating x_p[n]·conj(x_p[m]) in the correlator, or negating the imaginary part of C in the solver, keeps
  the filter, the basis and warm start as they are, and the references assume that fix.
* The specified formats miss the same-algorithm target on ``ecf_n8_k4_fixed``, ``ecf_n16_k5_adaptive`` and
  ``ecf_n24_k7_fixed_warm`` (precision study above).
* Eleven of the twelve accuracy cases fail on the block (Results on the block).

Regenerating the cases
----------------------

``python3 dv/ecf/numpy/ecf_cases.py`` rewrites every case file from the default seed and prints, for each case,
its configuration, the ranks of chain a, how many draws it took, the agreement of chain a with the exact
filter and the smallest threshold and floor margins. It needs NumPy only and takes a few seconds. A new seed
or case list changes every file, and the results above must then be measured again.
