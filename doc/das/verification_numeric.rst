Numeric verification of the delay-and-sum beamformer
====================================================

The beamformer's output is checked at two levels. Every test compares it bit for bit with the transaction-level
model, and the accuracy cases also compare it with a double-precision beamformer of the same algorithm, which
shows that the fixed-point formats of the Arithmetic section of the interface chapter carry the 60 dB target.
A bit-exact NumPy study over the geometries, channel counts, line counts and demodulation ratios of the
block's targets checks the formats against that target and shows the margin that narrower ones would leave. The models, the study and the case generator were written from the
interface chapter, the package and the top's ports, without the RTL bodies.

Models
------

Three implementations of the Arithmetic section are kept, each written separately.

.. list-table::
   :header-rows: 1

   * - Model
     - Source
     - Use
   * - Transaction-level model
     - ``dv/das/model/cfi_das_model_pkg.sv``
     - Scoreboard of the top-level tests and of the chain test
   * - Bit-exact NumPy model
     - ``dv/das/numpy/das_model.py`` (``beamform``)
     - Expected output of the cases, precision study
   * - Double-precision beamformer
     - ``dv/das/numpy/das_model.py`` (``reference``)
     - Accuracy reference of the cases and the study

The transaction-level model holds the registers, the commit and page rules, the framing and the counters, and
computes a firing's output when its last beat is accepted. Its arithmetic class gives every intermediate of
one channel (read position, phase, offset, weight, rotated sample and contribution) so that a failing sample
can be taken apart. It runs in the simulator and in Verilator.

The double-precision beamformer takes the same register values and differs from the Arithmetic section only
where the section rounds:

* the stepped values are b + k·d without rounding, and ψ is (ψ0 + k·ψs)/2^32 modulo one cycle,
* the read position is T + sqrt((X - x_c)² + (Z - z_c)²) in double precision,
* the record is interpolated linearly at τ without rounding,
* the rotation is exactly e^{j2π(ρτ - ψ)},
* the half-width is max(α·r, h_min) and u = \|s_c - a\|/h, with the same window table interpolated linearly,
  and a channel is inside the aperture only when \|s_c - a\| < h, so a channel exactly on the edge contributes
  zero as in the block,
* the record check and the effective mask are the chapter's, and the sum is scaled by 2^-s without rounding
  or saturation.

Its output is in output LSBs, so it is directly comparable with the block's output. The accuracy of a firing is
the error power of the block's output against the double-precision output, relative to the power of the
double-precision output, in dB. The target is -60 dB or lower for every firing.

Channel data
------------

Distances are in samples, the distance sound travels in one baseband sample period, so ρ = f_d/f_s fixes the
wavelength as 1/ρ samples. A scene is an array, a transmit wave and M lines.

.. list-table::
   :header-rows: 1

   * - Geometry
     - Elements
     - Transmit time T of a point
     - Lines
     - Aperture centre a and range r
   * - Linear
     - Pitch of one wavelength on z = 0, s = x
     - Plane wave at 0°, T = z
     - Vertical, half a pitch apart
     - a = X, r = Z
   * - Linear steered
     - As linear
     - Plane wave at 15°, T = x sin 15° + z cos 15°
     - At 15°, half a pitch apart
     - a = X, r = Z
   * - Phased
     - Pitch of half a wavelength on z = 0, s = x
     - Diverging wave from the array centre, T = range
     - From the centre, 0.75° apart, the last at 45°
     - a = 0, r = range
   * - Convex
     - Pitch of one wavelength on an arc spanning 70°, s = arc length
     - Diverging wave from the arc's centre, T = radial distance beyond the arc
     - Along the normal, half a pitch apart, the last at 30°
     - a = arc position of the line, r = depth along the normal

Every line starts 8 samples deep and steps half a sample a depth sample, so one output depth sample is one
record sample of round trip. The reference phase is ψ = 2ρT along the line, which brings the output close to
baseband along depth. The minimum half-width h_min is one pitch, so that the aperture is never empty at the
first depth, and α is 0.5 (F-number 1) unless a case states otherwise.

Each firing's record is formed per channel as the receiver would form it. Point scatterers of unit amplitude,
and for speckle 200 or 300 scatterers of Gaussian amplitude spread uniformly over the imaged region, echo a
Gaussian-windowed pulse at f_d with a standard deviation of max(1, 0.8/ρ) samples. The echoes are summed at 8 + ⌈8ρ⌉
times the baseband rate with the round-trip delay T(P) + \|P - e_c\| of each scatterer P and
element e_c, demodulated by e^{-j2πf_d t}, low-pass filtered by a Hann-windowed sinc at half the baseband rate
and decimated to f_s. The record is scaled so that its largest I or Q part is 70 % of full scale and rounded
to 16 bits. The output shift is the smallest for which the double-precision output's largest part stays below
half of full scale, so the bit-exact output does not saturate.

Precision study
---------------

``make das-precision-study`` runs ``dv/das/numpy/precision_study.py``, which beamforms 360 firings with both
NumPy models: the four geometries, C = 16, 32 and 64, M = 1, 4 and 16, ρ = 0.25, 0.5, 1, 2 and 4, each once
with four point targets on the last line and once with speckle, 64 depth samples a line and the shortest
record (a multiple of 64 samples) that holds every read position. α is 0.5, and 0.35 at C = 64 so that the
aperture still grows over the depth range. It prints every firing, prints each miss of
the error target, of the peak rule or of the imaging rule, and exits non-zero on a miss.

.. list-table:: Worst error power per geometry, ``make das-precision-study``
   :header-rows: 1

   * - Geometry
     - Point targets (dB)
     - Speckle (dB)
   * - Linear
     - -66.9
     - -74.4
   * - Linear steered 15°
     - -67.4
     - -71.2
   * - Phased, 45° line
     - -68.4
     - -68.6
   * - Convex, 30° line
     - -65.9
     - -69.6

The worst firing of the 360 is at -65.9 dB, 5.9 dB inside the target, and no firing misses. Every point target's
envelope peak in the bit-exact output lies at the line and depth sample of the double-precision output's peak,
no focal point of any line has an empty aperture, and every point target on a steered, phased or convex line
is imaged. A target is imaged when its own focal point is within 6 dB of the envelope peak around it, searched
over all lines and 6 depth samples either side. A target in the multiline scenes can peak on a neighbouring
line, because the lines are closer than the lateral resolution, and the imaging rule allows for that.

The blanking check is shown to work by running the flat array's aperture rule (a = X and r = Z) on the 45° and
30° lines, with C = 64, M = 1 and 128 depth samples. The study requires some focal points to be blanked there,
and finds 54 and 99 of 128 on the phased line at ρ = 1 and 2, and 90 and 117 of 128 on the convex line.

The study also measures the read position of every channel below C at every focal point against the
double-precision delay. Against the root of the stepped values X, Z and T, the worst error is 0.500·2^-16
samples, within the 2^-17 that the chapter states (a larger error is a miss). Against a delay from exactly
stepped values (b + k·d without rounding) it is 1.198·2^-16 samples, because the rounding of X, Z and T to
2^-16 adds to that of the root. A bound of 2^-16 on the read position therefore holds against the stepped values
that the lane receives, and not against exact stepping.

The study also runs the speckle firings at ρ = 4 and M = 4 with one format narrowed at a time. The root
truncated to 2^-10 samples, the bound that the design review rejected, and a weight kept to 2^-8 both miss the
target, while a phase kept to 2^-12 cycle still meets it. The chapter keeps the phase to 2^-20 cycle.

.. list-table:: Narrower formats, worst of 12 speckle firings at ρ = 4, ``make das-precision-study``
   :header-rows: 1

   * - Format
     - Error (dB)
   * - Chapter's formats
     - -71.4
   * - Root truncated to 2^-10 sample
     - -36.2
   * - Phase kept to 2^-12 cycle
     - -60.8
   * - Weight kept to 2^-8
     - -48.0

Cases
-----

``make das-cases`` runs ``dv/das/numpy/das_cases.py`` with the fixed seed 2029 and writes the cases to
``dv/das/tests/cases/`` with the list ``das_cases.list``, which holds the line ``generated das-cases``, the
number of cases and one file name a line. The files are generated
and are committed with their generator. They take 1.3 MB. The error column is the bit-exact output against the
double-precision output, as ``make das-cases`` prints it.

.. list-table::
   :header-rows: 1

   * - Case
     - C
     - N_in
     - M
     - N_out
     - ρ
     - Scene
     - Error (dB)
   * - ``linear_c16_m1_rho025_speckle``
     - 16
     - 256
     - 1
     - 96
     - 0.25
     - Speckle
     - -80.4
   * - ``linear_c32_m4_rho1_speckle``
     - 32
     - 256
     - 4
     - 64
     - 1
     - Speckle, first line 100, group bit set
     - -75.5
   * - ``linear_steered_c64_m4_rho2_speckle``
     - 64
     - 256
     - 4
     - 48
     - 2
     - Speckle, first line 508
     - -75.1
   * - ``phased45_c32_m16_rho4_speckle``
     - 32
     - 256
     - 16
     - 32
     - 4
     - Speckle, page 1, first line 3
     - -74.0
   * - ``convex30_c64_m1_rho3_speckle``
     - 64
     - 384
     - 1
     - 128
     - 3
     - Speckle
     - -74.2
   * - ``convex30_c16_m16_rho05_speckle``
     - 16
     - 128
     - 16
     - 32
     - 0.5
     - Speckle, Tukey window (ratio 0.5)
     - -79.3
   * - ``phased45_c64_m1_rho1_mask``
     - 64
     - 256
     - 1
     - 128
     - 1
     - Speckle, channels 16 to 19 and 24 to 27 masked, h_min 0.25
     - -74.5
   * - ``linear_c64_m16_rho4_rect``
     - 64
     - 192
     - 16
     - 32
     - 4
     - Speckle, rectangular window, α 0.75
     - -73.6
   * - ``linear_steered_c32_m1_points``
     - 32
     - 384
     - 1
     - 128
     - 1.5
     - Point targets at depths 16, 48, 80 and 112
     - -76.6
   * - ``phased45_c32_m4_points``
     - 32
     - 384
     - 4
     - 128
     - 2
     - Point targets on the 45° line at depths 16, 48, 80 and 112
     - -75.0
   * - ``convex30_c32_m4_points``
     - 32
     - 384
     - 4
     - 128
     - 1
     - Point targets on the 30° line at depths 16, 48, 80 and 112
     - -70.8
   * - ``convex30_c32_m4_rho1_edge_ties``
     - 32
     - 256
     - 4
     - 112
     - 1
     - Speckle, Hamming window, arc positions of the lines on the half-pitch grid, so that 100 channels lie
       exactly on an aperture edge (94 of them at a half-width that is not a power of two)
     - -80.0

The cases use the Hann window unless stated. Before it writes them, the generator runs both NumPy models on one
channel at D = H - 1, H and H + 1 for half-widths of 3, 4 and 5 samples with a rectangular and a Hamming window,
and counts a miss unless the channel contributes its edge weight inside the edge and zero elsewhere. The
positions of the channels at and above C are written far outside the array, where only the effective mask keeps
them out of the sum.

A case file is plain text that ``$fscanf`` reads as a keyword followed by its values, with hexadecimal values
written without a prefix.

.. list-table:: Case file
   :header-rows: 1

   * - Keyword
     - Values
   * - ``das_case``
     - Format version (1)
   * - ``generated``
     - ``das-cases``, the make target that writes the file
   * - ``name``
     - Case name
   * - ``config``
     - C, N_in, M, N_out (decimal), RHO, ALPHA, HALF_WIDTH (hex), SHIFT, PAGE (decimal), MASK_LO, MASK_HI (hex)
   * - ``firing``
     - First line L and group bit
   * - ``position``
     - Channel c, then x, z and s as 28-bit words (64 lines)
   * - ``window``
     - Entry i and its 17-bit word (33 lines)
   * - ``line``
     - Entry e, then its 12 words in field order (M lines, entries L to L + M - 1)
   * - ``beats``
     - W, followed by W lines of 128-bit TDATA in stream order. TUSER is {L, group, 1} on the first beat and
       zero after it
   * - ``outputs``
     - M·N_out, followed by one line a sample in output order: TDATA, TUSER and TLAST of the bit-exact output,
       then the I and Q parts of the double-precision output
   * - ``points``
     - Number of point targets checked, followed by one ``point`` line each with the line, the depth sample and
       the half-width in depth samples of the peak search
   * - ``end``
     - End of the case

Cross-check
-----------

The case bench ``tb_das_model_cases`` (test ``das_model_cases``) loads every case, writes its registers and page
through the transaction-level model's APB calls, sends its beats, and takes each output beat of the case file,
which the NumPy bit-exact model wrote, against the model's expected beat. On all 12 cases the two agree on every
sample, in the simulator and in Verilator. The bench also recomputes each case's error power from the file and
the peak of each point target. The model's self-test ``das_model_selftest`` checks the arithmetic against
hand-worked vectors (a single channel at its focal point, a sample halfway between two record samples, u just
below and at 1, a channel at D = H - 1, H and H + 1 for half-widths of 3, 4 and 5 samples, the first and last
legal read positions, a quarter-cycle phase, saturation, the rounded root, the step rounding and wrap, and the
reciprocal) and the register rules on short event sequences.

The RTL runs these cases in the top-level accuracy tests, which compare its output with the case's bit-exact
output and with the double-precision output. Those results are recorded with the tests.
