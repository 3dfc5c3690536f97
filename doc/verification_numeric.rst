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
     - c_k and y[n] of one ensemble from the stored s1.22 basis, with both roundings and saturations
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
       60,000 random R1 of random width up to 59 bits. Every reciprocal, logarithm, arctangent and square-root
       interpolation input is reached, which the 9-bit sweep alone does not do. R0 is at least \|R1\| in exact
       arithmetic. Lines of 64 beats, each with a
       random E, and a token after some lines. Then 2,000 inputs with R0 below \|R1\| (R0 = 0 in a quarter of
       them), whose codes the chapter also defines, with the unit's assertions switched off for that phase
       only, because its input check rejects them.
     - Codes bit for bit, markers, line and context, zero codes on tokens. Phase within 1 LSB (modulo 4,096)
       of the rounded double-precision atan2, power and variance within one code of their closed forms. At the
       end, 2,000 beats at one a cycle with the output always ready and no input stall.

Clutter rejection
-----------------

Stimulus
~~~~~~~~

The clutter cases are generated by ``dv/numpy/clutter_cases.py`` from a fixed seed and committed in
``dv/tests/cases``. Every gate and beam carries, over its E firings:

* clutter, a complex polynomial of degree up to the filter order with random coefficients, scaled so that
  its largest I or Q sample is 32,000,
* a Doppler tone whose amplitude is 60 dB below the clutter's peak magnitude, at a random frequency in the
  wall filter's passband (where the exact filter keeps at least half of its peak tone power), with a random
  start phase,
* complex white noise 20 dB below the tone,

rounded to 16-bit I and Q. The NumPy chain filters these integer samples with the exact orthonormal
polynomial basis in double precision, forms R0 and R1 as the Autocorrelation chapter does, applies the same
box sums as the Spatial averaging chapter, and gives the phase atan2(Im, Re)·2048/π and the mean power
R0 / (E·taps) in LSB². The block is loaded with the same basis rounded to s1.22.

Check
~~~~~

``tb_clutter`` programs the configuration through the APB port, loads the basis, sends the groups through
``cfi_top`` with input gaps and write-channel backpressure, and takes the records from the AXI write
channels. The system scoreboard also checks every record against the bit-exact model. A gate is within when its phase is within 2 LSB (modulo 4,096) of the
NumPy phase and its power is within 0.5 dB, taking the code as 16·log2(P) + 160. Every miss is printed. The
target is 99% of gates for each case.

Results
-------

All figures below were measured with ``make test`` on the named tests, seed 1.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Test
   * - Phase against atan2
     - within 1 LSB for every nonzero R1
     - worst 1 LSB over 260,485 inputs
     - ``unit_estimator``
   * - Power code against closed form
     - within 1 code
     - worst 1 code over 260,133 inputs
     - ``unit_estimator``
   * - Variance code against closed form
     - within 1 code
     - worst 1 code over 258,919 inputs
     - ``unit_estimator``
   * - Orthogonality of y to the basis
     - within the chapter's bound
     - every ensemble with an orthonormal basis (5,267 of 5,363), smallest margin 0.00098 LSB
     - ``unit_wall_filter``
   * - Clutter residue in the basis span
     - within the rounding bound
     - worst 0.031 LSB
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
   * - Clutter, E = 4, order 1
     - 99% within
     - 100% of 256 gates, worst phase 0.76 LSB, worst power 0.10 dB
     - ``clutter_e4_o1``
   * - Clutter, E = 5, order 3
     - 99% within
     - 100% of 256 gates, worst phase 0.00 LSB, worst power 0.10 dB
     - ``clutter_e5_o3``
   * - Clutter, E = 6, order 4
     - 99% within
     - 100% of 256 gates, worst phase 0.00 LSB, worst power 0.09 dB
     - ``clutter_e6_o4``
   * - Clutter, E = 32, order 0
     - 99% within
     - 100% of 256 gates, worst phase 0.52 LSB, worst power 0.09 dB
     - ``clutter_e32_o0``
   * - Clutter, E = 18, order 0, Ka = 15, Kl = 2
     - 99% within
     - 100% of 448 gates, worst phase 0.54 LSB, worst power 0.09 dB
     - ``clutter_random0``
   * - Clutter, E = 7, order 4, F = 2, Kl = 3
     - 99% within
     - 100% of 390 gates, worst phase 0.69 LSB, worst power 0.10 dB
     - ``clutter_random1``
   * - Clutter, E = 4, order 2, F = 2, Ka = 3, Kl = 2
     - 99% within
     - 100% of 424 gates, worst phase 0.00 LSB, worst power 0.10 dB
     - ``clutter_random2``
   * - Clutter, E = 4, order 1, tone anywhere in the band
     - 99% within
     - 85.2% of 256 gates, worst phase 14.2 LSB (known failure)
     - ``clutter_e4_o1_fullband``

When E = order + 2 only one direction is left after the filter, so R1 is real and the phase is 0 or π in both
chains. Those cases test the power path and the sign of R1 rather than the phase interpolation.

The full-band case misses the target. Where the tone falls in the filter's stopband the gate keeps only
filtered noise of about 1 to 3 LSB, and the rounding of y to five fraction bits moves the phase of so small a
signal by several LSB. The power stays within 0.1 dB at every gate. The committed cases therefore place the
tone in the passband, and the full-band case is kept as a known failure.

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

``python3 dv/numpy/clutter_cases.py`` rewrites every clutter case from the default seed and needs NumPy only.
The files state that they are generated. A new seed or configuration list changes every file, and the
results table must then be measured again.
