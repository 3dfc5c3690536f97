Numeric verification
====================

The numeric datapath (wall filter, autocorrelation, spatial averaging and estimator) is checked in two ways.
Reference models follow the arithmetic of each unit's chapter bit for bit and give the expected value of every
beat in the unit testbenches and in the top-level scoreboard. A double-precision NumPy chain gives the values
that the clutter-rejection target is measured against. The models and tests were written from the
specification chapters and the shared package alone, without the RTL bodies.

Reference models
----------------

Each model is a class in the reference model package. Every value is a plain integer in the units of the
specification, and every sum is exact.

.. list-table::
   :header-rows: 1

   * - Class
     - Computes
     - Defined by
   * - ``cfi_filter_model``
     - c_k and y[n] of one ensemble from the stored s1.30 basis, with both roundings and saturations
     - Regression wall filter, Arithmetic
   * - ``cfi_acf_model``
     - R0, R1_re and R1_im of one filtered ensemble
     - Autocorrelation, Arithmetic
   * - ``cfi_avg_model``
     - Box sums and tap counts of one frame, with dropped and missing lines outside the box
     - Spatial averaging, Arithmetic
   * - ``cfi_est_model``
     - Phase, power and variance codes by the table algorithm
     - Estimator, Arithmetic

The estimator model builds RECIP, LOG2, LOGN, ATAN and SQRT itself from the table formulas when it is
constructed. It reads neither the generated table package nor its script.

Unit testbenches
----------------

Each unit testbench drives the unit alone with random input gaps and random output backpressure, compares
every output beat with the model, and fails on a handshake assertion, a unit assertion, a mismatch or a
watchdog of cycles without output.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``unit_wall_filter``
     - One group at every legal pair of E and order (E = order + 2 included) with a basis orthonormalised from
       polynomials, groups with random orthonormal bases, groups with arbitrary words that drive c and y into
       saturation, random, full-scale, extreme and clutter data, tokens between groups, and E, order and page
       changing from group to group. The testbench holds the coefficient store with two read ports of two
       cycles, rewrites a page as soon as no group holds it and fills unused entries with random words.
     - y bit for bit, markers, context on group first beats and tokens, zero data on tokens. The
       orthogonality bound of the chapter (first form, Gram term from the stored words) on every ensemble and
       component. On clutter that lies in the basis span, the residue bound from the two roundings and the
       basis quantisation. One page release per group and token, in order, with its page. At the end, input
       stalls with the output always ready, at fixed E and when E drops.
   * - ``unit_spatial_avg``
     - Every pair of Ka and Kl, G = 16 and 1,024, B = 1 and 16, one to five groups per frame, dropped slots at
       the first, a middle and the last slot, aborts at the first, a middle and the last slot, and
       configuration changes between frames (E = 4, G = 1,024, B = 1 followed by E = 16, G = 16, B = 16, and
       Kl changing 3 to 1, 1 to 3 and 3 to 2). Input beats are at most one per E cycles.
     - Sums and tap counts bit for bit, line index and output order, the line's context on every beat, and
       one frame-close token per frame with the context of the frame's last slot and zero sums. At the end,
       input stalls with the output always ready, at a fixed configuration and when G drops.
   * - ``unit_estimator``
     - Every normalised pair of 9-bit components (X from 256 to 511, Y from 0 to X, 98,432 pairs) in the eight
       octants in turn with a random exponent, edge values (axes, diagonals, the negative real axis,
       R0 = \|R1\|, R0 = 0, the smallest nonzero R1, the most negative components), every 16-bit mantissa once
       as X and once as the mantissa of R0, X = 65,535 with every Y up to X (every ratio q but one), and
       60,000 random R1 of random width up to 72 bits. Every reciprocal, logarithm, arctangent and square-root
       interpolation input is reached, which the 9-bit sweep alone does not do. R0 is at least \|R1\| in exact
       arithmetic. Lines of 64 beats, each with a
       random E, and a token after some lines. Then 2,000 inputs with R0 below \|R1\| (R0 = 0 in a quarter of
       them), whose codes the chapter also defines, with the unit's assertions switched off for that phase
       only, because its input check rejects them.
     - Codes bit for bit, markers, line and context, zero codes on tokens. Phase within 1 LSB (modulo 4,096)
       of the rounded double-precision atan2, power and variance within one code of their closed forms. At the
       end, 2,000 beats at one a cycle with the output always ready and no input stall.

Unit results
------------

All figures below were measured with ``make test`` on the named tests, seed 1.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Test
   * - Phase against atan2
     - within 1 LSB for every nonzero R1
     - worst 1 LSB over 260,584 inputs
     - ``unit_estimator``
   * - Power code against closed form
     - within 1 code
     - worst 1 code over 260,218 inputs
     - ``unit_estimator``
   * - Variance code against closed form
     - within 1 code
     - worst 1 code over 258,535 inputs
     - ``unit_estimator``
   * - Orthogonality of y to the basis
     - within the chapter's bound
     - every ensemble with an orthonormal basis (of 5,159 ensembles), smallest margin 4.2·10^-6 LSB
     - ``unit_wall_filter``
   * - Clutter residue in the basis span
     - within the rounding bound
     - worst 0 LSB (every sample rounds to zero)
     - ``unit_wall_filter``
   * - Estimator input stalls at full rate, 2,000 beats
     - none
     - none
     - ``unit_estimator``
   * - Spatial averaging input stalls, E = 4, Ka = 15, Kl = 3, F = 1 and 3
     - none
     - none
     - ``unit_spatial_avg``
   * - Spatial averaging input stall when G drops from 1,024 (E = 4, B = 1) to 16 (E = 16, B = 16)
     - at most 2,192 cycles (2·G_old + G_new + 128)
     - 513 cycles
     - ``unit_spatial_avg``
   * - Wall filter input stalls at full rate, fixed E of 4, 5, 8, 17 and 32
     - none
     - none
     - ``unit_wall_filter``
   * - Wall filter input stall when E drops from 32 to 4
     - at most 38 cycles (E_old plus 6)
     - 0 cycles
     - ``unit_wall_filter``

Clutter rejection
-----------------

Stimulus
~~~~~~~~

The clutter cases are generated by ``dv/numpy/clutter_cases.py`` and committed in ``dv/tests/cases``. Every
gate and beam carries, over its E firings:

* clutter, a complex polynomial of degree up to the filter order with random coefficients, scaled so that
  its largest I or Q sample is 32,000,
* a Doppler tone whose amplitude is 60 dB below the clutter's peak magnitude, with a random start phase,
* complex white noise 20 dB below the tone,

rounded to 16-bit I and Q. In the full-band cases the tone frequency is uniform over -0.5 to 0.5 cycles per
firing, so the filter removes the tone of many gates and leaves them only filtered noise of a few LSB or less.
In the passband cases the frequency is drawn from the band in which the exact filter keeps at least half of
its peak tone power. The passband and full-band cases are drawn in a fixed order from one seed.

The low-tone cases set the levels from the tone instead. Each gate draws a tone amplitude uniform from 0 to
20 LSB, a tone frequency uniform over the band and a random start phase. Its clutter, a complex polynomial of
degree up to the filter order with random coefficients, is scaled to unit mean power and then to 60 dB above
the tone, and the noise is 20 dB below the tone. Weak tones under strong clutter are where the rounding of
the basis shows. Each low-tone case is drawn from its own seed, which its name carries (``_s1``, ``_s2``).
Every gate of every case is judged, whatever its tone.

The NumPy chain works in double precision on the integer samples. It builds the orthonormal polynomial basis
over n = 0 to E-1 in double precision (a QR factorization of the centred Vandermonde matrix), projects every
ensemble onto it and subtracts the projection. It then forms R0 and R1 as the Autocorrelation chapter does,
applies the box sums of the Spatial averaging chapter with the same kernel and borders, and gives the phase
atan2(Im, Re)·2048/π and the mean power R0 / (E·taps) in LSB². The block is loaded with the same basis
rounded to s1.30 (round to nearest), so the rounding of the basis counts against the block.

Cases
~~~~~

The full-band cases take every order at its shortest ensemble (E = order + 2, with E = 4 for orders 0 to 2),
at E = 16 and at E = 32, with Ka = Kl = 1 so that every gate stands on its own ensemble, and four legal
configurations drawn at random with random kernels. Each holds at least 4,096 gates. Where one group of at
most 32,768 samples is too small, the gates are spread over several groups of one frame. The low-tone cases
are one full group each with Ka = Kl = 1, two seeds for each of three configurations. The passband cases are
small configurations of 256 to 448 gates.

.. list-table::
   :header-rows: 1

   * - Test
     - E
     - Order
     - G
     - B
     - F
     - Ka
     - Kl
     - Tone
   * - ``clutter_e4_o0_fullband``, ``clutter_e4_o1_fullband``, ``clutter_e4_o2_fullband``
     - 4
     - 0, 1, 2
     - 1,024
     - 4
     - 1
     - 1
     - 1
     - full band
   * - ``clutter_e5_o3_fullband``, ``clutter_e6_o4_fullband``
     - 5, 6
     - 3, 4
     - 1,024
     - 4
     - 1
     - 1
     - 1
     - full band
   * - ``clutter_e16_o0_fullband`` to ``clutter_e16_o4_fullband``
     - 16
     - 0 to 4
     - 512
     - 4
     - 2
     - 1
     - 1
     - full band
   * - ``clutter_e32_o0_fullband`` to ``clutter_e32_o4_fullband``
     - 32
     - 0 to 4
     - 256
     - 4
     - 4
     - 1
     - 1
     - full band
   * - ``clutter_random3_fullband``
     - 19
     - 4
     - 167
     - 7
     - 4
     - 9
     - 2
     - full band
   * - ``clutter_random4_fullband``
     - 29
     - 0
     - 64
     - 12
     - 6
     - 9
     - 2
     - full band
   * - ``clutter_random5_fullband``
     - 18
     - 2
     - 169
     - 9
     - 3
     - 15
     - 2
     - full band
   * - ``clutter_random6_fullband``
     - 12
     - 3
     - 100
     - 12
     - 4
     - 14
     - 2
     - full band
   * - ``clutter_e8_o1_lowtone_s1``, ``clutter_e8_o1_lowtone_s2``
     - 8
     - 1
     - 1,024
     - 4
     - 1
     - 1
     - 1
     - low tone
   * - ``clutter_e6_o4_lowtone_s1``, ``clutter_e6_o4_lowtone_s2``
     - 6
     - 4
     - 1,024
     - 4
     - 1
     - 1
     - 1
     - low tone
   * - ``clutter_e32_o4_lowtone_s1``, ``clutter_e32_o4_lowtone_s2``
     - 32
     - 4
     - 256
     - 4
     - 1
     - 1
     - 1
     - low tone
   * - ``clutter_e4_o1``, ``clutter_e5_o3``, ``clutter_e6_o4``, ``clutter_e32_o0``
     - 4, 5, 6, 32
     - 1, 3, 4, 0
     - 64
     - 4
     - 1
     - 1
     - 1
     - passband
   * - ``clutter_random0``
     - 18
     - 0
     - 112
     - 4
     - 1
     - 15
     - 2
     - passband
   * - ``clutter_random1``
     - 7
     - 4
     - 65
     - 3
     - 2
     - 1
     - 3
     - passband
   * - ``clutter_random2``
     - 4
     - 2
     - 212
     - 1
     - 2
     - 3
     - 2
     - passband

Check
~~~~~

``tb_clutter`` programs the configuration through the APB port, loads the basis, sends the groups through
``cfi_top`` with input gaps and write-channel backpressure, and takes the records from the AXI write
channels. The system scoreboard also checks every record against the bit-exact model. A gate is within when
its phase is within 2 LSB (modulo 4,096) of the NumPy phase and its power is within 0.5 dB, taking the code
as 16·log2(P) + 160. The case file holds the NumPy phase to four decimals and the power to seven significant
digits, and the generator judges its own figures on these written values. Where R1 is real in exact
arithmetic, a code 2 LSB from ±2048 is therefore within in both, whatever the last bits of the double-precision
atan2. The test prints the share of gates within, the worst phase and power errors and every miss with its
line, gate, codes and errors. The target is 99% of gates for each case. The longest case,
E = 32 with 131,072 samples, runs in about ten seconds.

Results
~~~~~~~

All figures below were measured with ``make test`` on the named tests, seed 1. The target is 99% of gates
within 2 LSB of phase and 0.5 dB of power.

.. list-table::
   :header-rows: 1

   * - Test
     - Gates
     - Within
     - Misses
     - Worst phase error (LSB)
     - Worst power error (dB)
   * - ``clutter_e4_o0_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.515
     - 0.094
   * - ``clutter_e4_o1_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.682
     - 0.094
   * - ``clutter_e4_o2_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.000
     - 0.095
   * - ``clutter_e5_o3_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.000
     - 0.096
   * - ``clutter_e6_o4_fullband``
     - 4,096
     - 99.95%
     - 2
     - 1.000
     - 1.881
   * - ``clutter_e16_o0_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.517
     - 0.095
   * - ``clutter_e16_o1_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.517
     - 0.094
   * - ``clutter_e16_o2_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.577
     - 0.094
   * - ``clutter_e16_o3_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.935
     - 0.095
   * - ``clutter_e16_o4_fullband``
     - 4,096
     - 99.98%
     - 1
     - 2.460
     - 0.094
   * - ``clutter_e32_o0_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.513
     - 0.094
   * - ``clutter_e32_o1_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.729
     - 0.094
   * - ``clutter_e32_o2_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.575
     - 0.094
   * - ``clutter_e32_o3_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.523
     - 0.095
   * - ``clutter_e32_o4_fullband``
     - 4,096
     - 100.00%
     - 0
     - 0.675
     - 0.094
   * - ``clutter_random3_fullband``
     - 4,676
     - 100.00%
     - 0
     - 0.517
     - 0.094
   * - ``clutter_random4_fullband``
     - 4,608
     - 100.00%
     - 0
     - 0.515
     - 0.095
   * - ``clutter_random5_fullband``
     - 4,563
     - 100.00%
     - 0
     - 0.512
     - 0.094
   * - ``clutter_random6_fullband``
     - 4,800
     - 100.00%
     - 0
     - 0.516
     - 0.094
   * - ``clutter_e8_o1_lowtone_s1``
     - 4,096
     - 99.90%
     - 4
     - 96.271
     - 236.400
   * - ``clutter_e8_o1_lowtone_s2``
     - 4,096
     - 99.95%
     - 2
     - 101.042
     - 239.855
   * - ``clutter_e6_o4_lowtone_s1``
     - 4,096
     - 99.56%
     - 18
     - 167.598
     - 223.378
   * - ``clutter_e6_o4_lowtone_s2``
     - 4,096
     - 99.58%
     - 17
     - 30.655
     - 226.340
   * - ``clutter_e32_o4_lowtone_s1``
     - 1,024
     - 100.00%
     - 0
     - 0.718
     - 0.094
   * - ``clutter_e32_o4_lowtone_s2``
     - 1,024
     - 100.00%
     - 0
     - 1.048
     - 0.094
   * - ``clutter_e4_o1``
     - 256
     - 100.00%
     - 0
     - 0.506
     - 0.094
   * - ``clutter_e5_o3``
     - 256
     - 100.00%
     - 0
     - 0.000
     - 0.094
   * - ``clutter_e6_o4``
     - 256
     - 100.00%
     - 0
     - 0.000
     - 0.094
   * - ``clutter_e32_o0``
     - 256
     - 100.00%
     - 0
     - 0.501
     - 0.094
   * - ``clutter_random0``
     - 448
     - 100.00%
     - 0
     - 0.503
     - 0.094
   * - ``clutter_random1``
     - 390
     - 100.00%
     - 0
     - 0.504
     - 0.094
   * - ``clutter_random2``
     - 424
     - 100.00%
     - 0
     - 0.000
     - 0.094

When E = order + 2 only one direction is left after the filter, so R1 is real and the phase is 0 or π in both
chains. Those cases test the power path and the sign of R1 rather than the phase interpolation.

Every case meets the target. The misses that remain are of three kinds.

* Power below the lowest code. At E = 6 and order 4 the filtered ensemble is a multiple of the one basis
  vector left, and the smallest nonzero multiple that 16-bit samples allow has a mean power of 1/1,512 LSB²
  (6.6·10^-4). The estimator gives such a gate code 1, which stands for 2^-9.94 LSB², so its power is off by
  1.88 dB while its phase is exact. These are the two misses of ``clutter_e6_o4_fullband`` (line 0 gate 855
  and line 3 gate 151), 14 of the 18 misses of ``clutter_e6_o4_lowtone_s1`` and 16 of the 17 of
  ``clutter_e6_o4_lowtone_s2``. The lower clamp of the power code causes them, and they remain at any width.
* Ensembles that lie in the basis span. Where a weak tone leaves 16-bit samples that are exactly a polynomial
  of degree up to the order, the block's output is zero and it gives power code 0 and phase 0 as the
  Estimator chapter defines for R0 = 0. The NumPy chain leaves a residue of its own rounding, 10^-27 to
  10^-22 LSB², with an arbitrary phase. These are the four misses of ``clutter_e8_o1_lowtone_s1``, one of
  ``clutter_e8_o1_lowtone_s2``, four of ``clutter_e6_o4_lowtone_s1`` and one of ``clutter_e6_o4_lowtone_s2``,
  and they also remain at any width.
* Rounding of c and y. Line 1 gate 415 of ``clutter_e16_o4_fullband`` (2.46 LSB at 9.0 LSB²) and line 1 gate
  20 of ``clutter_e8_o1_lowtone_s2`` (4.95 LSB at 0.25 LSB²) are gates with a small lag-one correlation.
  Both are within with two more fraction bits on c and on y.

Precision of the filter
-----------------------

The fraction bits of the basis b_k[n], the projection coefficients c_k and the filter output y[n] were chosen
with ``dv/numpy/precision_study.py``. It runs the arithmetic of the Regression wall filter and Autocorrelation
chapters bit for bit, with the basis rounded to s1.b and the rounding of c and y to a given number of
fraction bits, every other sum exact and the averaging sums exact, and takes the phase and power codes by the
table algorithm of the Estimator chapter. It shares the stimulus and the NumPy chain with the case generator
and runs on the 25 full-band and low-tone cases (688,373 gates).

A gate has margin when the exact atan2 of its fixed-point R1 lies within 0.5 LSB of the NumPy phase and its
fixed-point mean power within 0.218 dB of the NumPy power. Such a gate stays within the target for any
estimator result inside the Estimator chapter's bounds (1 LSB of phase and 1 code of power from the rounded
closed form). The table gives the lowest share of gates within (codes by the table algorithm) and with margin
over the 25 cases, the number of gates without margin over all of them, the worst phase error of the codes
and the worst error of the fixed-point mean power over the gates whose NumPy power is at least that of code 1.
The figures come from one run of ``make precision-study`` with the default seed.

.. list-table::
   :header-rows: 1

   * - Basis
     - c
     - y
     - Lowest within
     - Lowest with margin
     - Gates without margin
     - Worst phase error (LSB)
     - Worst mean power error (dB)
   * - s1.18
     - s18.16
     - s18.12
     - 72.27%
     - 33.15%
     - 16,153
     - 2046.000
     - 10.7620
   * - s1.22
     - s18.16
     - s18.12
     - 98.22%
     - 89.21%
     - 3,439
     - 167.598
     - 0.4884
   * - s1.24
     - s18.16
     - s18.12
     - 97.68%
     - 75.83%
     - 3,301
     - 1779.695
     - 0.0256
   * - s1.26
     - s18.16
     - s18.12
     - 99.54%
     - 98.29%
     - 250
     - 1101.384
     - 0.0128
   * - s1.28
     - s18.16
     - s18.12
     - 99.54%
     - 99.41%
     - 81
     - 167.598
     - 0.0128
   * - s1.30
     - s18.16
     - s18.12
     - 99.56%
     - 99.58%
     - 41
     - 167.598
     - 0.0128
   * - s1.32
     - s18.16
     - s18.12
     - 99.56%
     - 99.58%
     - 40
     - 167.598
     - 0.0128
   * - s1.30
     - s18.9
     - s18.5
     - 85.40%
     - 70.95%
     - 7,530
     - 296.981
     - 0.9007
   * - s1.30
     - s18.12
     - s18.8
     - 97.12%
     - 90.36%
     - 1,622
     - 167.598
     - 0.1368
   * - s1.30
     - s18.14
     - s18.10
     - 99.54%
     - 97.27%
     - 304
     - 167.598
     - 0.0508
   * - s1.30
     - s18.18
     - s18.14
     - 99.56%
     - 99.90%
     - 11
     - 167.598
     - 0.0021
   * - s1.30
     - s18.16
     - s18.5
     - 85.40%
     - 70.95%
     - 6,515
     - 296.981
     - 0.9007
   * - s1.30
     - s18.16
     - s18.8
     - 97.12%
     - 90.36%
     - 1,388
     - 167.598
     - 0.1368
   * - s1.30
     - s18.16
     - s18.10
     - 99.54%
     - 97.27%
     - 293
     - 167.598
     - 0.0508
   * - s1.30
     - s18.9
     - s18.12
     - 97.53%
     - 80.10%
     - 1,946
     - 799.384
     - 0.0135
   * - s1.30
     - s18.12
     - s18.12
     - 99.56%
     - 98.68%
     - 137
     - 167.598
     - 0.0169
   * - s1.30
     - s18.14
     - s18.12
     - 99.56%
     - 99.54%
     - 69
     - 167.598
     - 0.0128

The rounding of the basis sets the precision once y has 12 fraction bits. Each word rounded to s1.22 is off
by up to 2^-23, which tilts the span, and clutter 60 dB above a weak tone leaks through the tilt. So s1.22
leaves 3,439 gates without margin and its lowest case at 98.22%. How much leaks depends on how the rounding
of each basis falls, so the share does not fall steadily with the width (s1.24 is worse than s1.22 at E = 6,
order 4). At s1.26, s1.28 and s1.30 the count falls to 250, 81 and 41, and two more bits take away only one
more. The basis is s1.30, which fills the 32-bit APB data word. With the basis at s1.30, y at 5, 8 and 10
fraction bits keeps only 85.40%, 97.12% and 99.54% of the gates of the worst case within, and c at 9 bits
with y at 12 bits keeps 97.53%. At the chosen widths the lowest share within, 99.56% for
``clutter_e6_o4_lowtone_s1``, is set by gates below the lowest power code and gates whose ensemble lies in
the basis span, which remain at any width, and the worst phase error by the arbitrary phase of the latter.
At the package widths the chain's share within, worst errors and misses equal those that ``tb_clutter``
measures on the block, case for case.

Arctangent over every mantissa pair
-----------------------------------

The estimator testbench runs the RTL over every 9-bit component pair and reaches every interpolation input,
but not every 16-bit mantissa pair. ``dv/numpy/atan_bound.py``
runs the phase steps of the Estimator chapter over every normalised 16-bit mantissa pair (1,610,629,120
pairs) and checks the rounded angle against the rounded double-precision atan of every ratio that the pair
can stand for once the low bits of X and Y have been dropped. The worst error was 1 LSB, and the worst error
before the final rounding was 0.025 LSB on exact 16-bit pairs. Because the unfolding into the other octants
is exact integer arithmetic, this bounds the phase of every nonzero R1 of the model. The script takes about
five minutes on one core, so it runs as ``make atan-bound`` and is not part of ``make test``. The figures
above come from one run of it.

Regenerating the cases
----------------------

``make cases`` rewrites every clutter case and needs NumPy only. For each case it also prints the share of
gates within, the worst errors and every miss of the bit-exact chain at the package widths, which the test on
the block must reproduce. ``make precision-study`` prints the study tables from the same cases in about half a
minute. The files state that they are generated. Basis words are stored as 32-bit hexadecimal words and
samples as one TDATA word in hexadecimal per line, and the 32 files take about 18 MB. A new seed or
configuration list changes the files drawn from it, and the results tables must then be measured again.
