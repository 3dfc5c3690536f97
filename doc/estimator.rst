Estimator
=========

The estimator turns every averaged autocorrelation beat into a phase, a log power and a variance code. It is
one pipeline without stalls inside, so it takes one beat per cycle and delivers one per cycle. The phase path
reduces R1 to the first octant, normalises the larger component, multiplies the smaller one by a table
reciprocal and looks the ratio up in an arctangent table. The power path normalises R0 and looks up its
logarithm. The variance path reuses the ratio for the magnitude of R1 and the normalised R0 for a second
reciprocal. Every table is read with linear interpolation, and all arithmetic after table generation is
integer.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - clk_i
     - in
     - logic
     - Clock.
   * - rst_ni
     - in
     - logic
     - Asynchronous reset, active low.
   * - s_valid_i, s_ready_o
     - in, out
     - logic
     - Input handshake. s_ready_o is a register output.
   * - s_beat_i
     - in
     - cfi_sum_beat_t
     - Averaged sums R0, R1 and tap count, markers, line and context.
   * - m_valid_o, m_ready_i
     - out, in
     - logic
     - Output handshake.
   * - m_beat_o
     - out
     - cfi_est_beat_t
     - Phase, power and variance codes, with markers, line and context of the input beat.

Stream behaviour
----------------

Every input beat yields exactly one output beat, in order. The markers and the line index are passed through
unchanged. A token beat carries no estimate, so its phase, power and variance fields are 0.

The context of a line is taken from the input beat with first_gate set (or a token) and kept in a five-entry
context FIFO until the line's last_gate beat (or the token) leaves the unit. The output ctx field is therefore
valid on every beat of a line and on every token. The ensemble length E used for the power code of every beat
of a line is ctx.cfg.ensemble of that line's first_gate beat. The tap count comes with each beat.

The input is accepted under a credit scheme. The datapath has 21 register stages and writes a 24-entry output
FIFO, so a beat can leave 22 cycles after it was accepted. s_ready_o is a register and is set when the beats
in flight plus those in the output FIFO leave room for one more, and the context FIFO has a free entry. With
m_ready_i held high the unit accepts a beat every cycle indefinitely. With at least 16 gates per line, no more
than three lines and a frame-close token are in the unit at once, so the context FIFO never holds the input
back. Shorter lines, which the line stream never carries, and runs of tokens (frames that closed without a
line) can slow the input, down to five such beats in 23 cycles.

Arithmetic
----------

Every code is defined by the integer steps below, and the tables are defined by their formulas. In the
steps, x >> k is floor(x / 2^k) (an arithmetic shift, which rounds towards minus infinity for negative x),
and every "+ 2^(k-1)" before such a shift rounds half up. min and max are the integer minimum and maximum.

Inputs
~~~~~~

R0 is the unsigned 73-bit lag-zero sum, and R1 = Re + j Im has signed 73-bit components, both in units of
2^-24 LSB^2. T is the tap count (1 to 45) and E the ensemble length (4 to 32). Every legal input has
R0 >= |R1|. The steps below give the stated result for any 73-bit input, legal or not.

Tables
~~~~~~

Every entry is floor(v + 1/2) of a value v evaluated in double precision. No entry lies within 5 x 10^-4 of
a rounding tie, so any correct double-precision evaluation gives the same integers.

.. list-table::
   :header-rows: 1

   * - table
     - entries
     - formula
     - entry width
   * - RECIP[i]
     - i = 0 to 128
     - 2^17 / (1 + i/128)
     - 18 bits, 65,536 to 131,072
   * - LOG2[i]
     - i = 0 to 64
     - 4096 * log2(1 + i/64)
     - 13 bits, 0 to 4,096
   * - LOGN[k]
     - k = 0 to 63
     - 4096 * log2(k), with LOGN[0] = 0
     - 15 bits, 0 to 24,483
   * - ATAN[j]
     - j = 0 to 128
     - 64 * (2048/pi) * atan(j/128)
     - 16 bits, 0 to 32,768
   * - SQRT[j]
     - j = 0 to 128
     - 2^15 * sqrt(1 + (j/128)^2)
     - 16 bits, 32,768 to 46,341

RECIP has 128 segments over a mantissa in [1, 2) and holds the reciprocal with 17 fraction bits. LOG2 has 64
segments and holds 16 * log2 in units of 2^-8 of a power code. LOGN is read without interpolation. ATAN and
SQRT share 128 segments over a ratio in [0, 1], ATAN in units of 2^-6 phase LSB (pi = 2048) and SQRT with 15
fraction bits.

The generated table package (make tables) holds each interpolated table as its first entries, one for each
segment, and the difference from each entry to the next, so the hardware reads both operands of the
interpolation directly.

Normalisation
~~~~~~~~~~~~~

For an integer v with 0 < v < 2^73, the leading-zero count lz(v) is 72 - floor(log2(v)), that is, the number
of zero bits above the highest one bit in a 73-bit word. The 16-bit mantissa is

.. code-block:: none

   mant(v) = (v * 2^lz(v)) >> 57                  (2^15 <= mant(v) < 2^16)

that is, the highest 16 bits of v after the shift. Lower bits are dropped.

Reciprocal
~~~~~~~~~~

For a mantissa m (2^15 <= m < 2^16), with segment i = (m >> 8) - 128 (bits 14 to 8 of m) and fraction
f = m mod 256:

.. code-block:: none

   recip(m) = RECIP[i] - (((RECIP[i] - RECIP[i+1]) * f + 128) >> 8)

recip(m) approximates 2^32 / m, and its value lies in 65,536 to 131,072.

Phase
~~~~~

Octant reduction. A = |Re| and B = |Im| (73-bit unsigned, so |-2^72| = 2^72). The swap flag s is 1 when
B > A. The larger value is X = max(A, B) and the smaller is Y = min(A, B). When X = 0 the phase is 0 and the
remaining steps are skipped.

Ratio. Both values are shifted by the leading-zero count of X:

.. code-block:: none

   n  = lz(X)
   xm = (X * 2^n) >> 57                           (= mant(X))
   ym = (Y * 2^n) >> 57                           (0 <= ym <= xm)
   q  = min((ym * recip(xm) + 2^15) >> 16, 65535) (ratio Y/X in units of 2^-16)

Arctangent. With segment j = q >> 9 (0 to 127) and fraction g = q mod 512:

.. code-block:: none

   w = ATAN[j] + (((ATAN[j+1] - ATAN[j]) * g + 256) >> 9)   (units of 2^-6 LSB)
   a = (w + 32) >> 6                                          (0 to 512)

Unfold. The first-octant angle a is mapped to the full circle with integer steps:

.. code-block:: none

   p1 = s ? 1024 - a : a
   p2 = (Re < 0) ? 2048 - p1 : p1
   p3 = (Im < 0) ? -p2 : p2
   phase = p3 wrapped to the signed 12-bit range (p3 = 2048 gives -2048)

R1 on the negative real axis (Im = 0, Re < 0) gives p3 = 2048 and so phase -2048. Im = 0 with Re > 0 gives
0, and Re = 0 gives 1024 or -1024 by the sign of Im. When A = B the swap flag is 0.

Log power
~~~~~~~~~

The code approximates round(16 * log2(P)) + 160 for the mean power P = R0 * 2^-24 / (E * T) in LSB^2, so
code 0 stands for a mean power of 2^-10 LSB^2. The input unit lies 14 octaves (224 codes) below that, and the
code is 16 * (log2(R0 / (E * T)) - 14). With R0 > 0:

.. code-block:: none

   n0 = lz(R0)
   r  = mant(R0)
   i  = (r >> 9) - 64                             (bits 14 to 9 of r)
   f  = r mod 512
   l  = LOG2[i] + (((LOG2[i+1] - LOG2[i]) * f + 256) >> 9)
   c  = 4096 * (72 - 14 - n0) + l - LOGN[E] - LOGN[T]  (signed, units of 2^-8 code)
   power = min(max((c + 128) >> 8, 1), 1023)

R0 = 0 gives power 0. E and T are used as 6-bit indices, so an out-of-range value reads the table entry of
that index, and 0 reads 0. The exponent term 72 - 14 - n0 lies between -14 and 58, so c is negative for small
R0 and the lower clamp gives 1. LOGN is never negative, so no code exceeds 944 and the upper clamp never acts.

Variance
~~~~~~~~

The code approximates round(255 * (1 - |R1| / R0)). The magnitude is formed as |R1| = X * sqrt(1 + t^2) with
the phase ratio t, and the division uses the reciprocal of the R0 mantissa. With R0 > 0 and X > 0, and with
n, xm, j, g from the phase steps and n0, r from the power steps:

.. code-block:: none

   sq  = SQRT[j] + (((SQRT[j+1] - SQRT[j]) * g + 256) >> 9)  (sqrt(1 + t^2), 15 fraction bits)
   mg  = (xm * sq + 2^14) >> 15                              (17 bits, |R1| mantissa in units of 2^-15)
   pr  = mg * recip(r)                                       (35 bits)
   d   = n - n0
   rho = ((pr >> (15 + d)) + 1) >> 1                         (|R1| / R0 in units of 2^-16)
   variance = min(max((255 * (65536 - rho) + 2^15) >> 16, 0), 255)

The step for rho equals (pr + 2^(15+d)) >> (16 + d), a rounding to nearest. Because pr < 2^34, rho is 0 for
every d >= 19. d < 0 means X > R0, which no legal input has, and gives variance 0. Because rho is never
negative, the upper clamp of the variance never acts. The remaining cases are:

.. list-table::
   :header-rows: 1

   * - input
     - phase
     - power
     - variance
   * - R0 = 0, R1 = 0 (all-zero ensemble)
     - 0
     - 0
     - 0
   * - R0 = 0, R1 not 0 (illegal)
     - by the phase steps
     - 0
     - 0
   * - R0 > 0, R1 = 0
     - 0
     - by the power steps
     - 255
   * - token beat
     - 0
     - 0
     - 0

Accuracy
~~~~~~~~

The codes above differ from the closed forms only by table and rounding error. The closed forms, evaluated in
double precision, are:

.. list-table::
   :header-rows: 1

   * - code
     - closed form
     - bound
   * - phase
     - round(atan2(Im, Re) * 2048 / pi), wrapped to -2048 to 2047
     - within 1, modulo 4,096, for every nonzero R1
   * - power
     - min(max(round(16 * log2(R0 * 2^-24 / (E * T))) + 160, 1), 1023)
     - within 1 for R0 > 0
   * - variance
     - min(max(round(255 * (1 - |R1| / R0)), 0), 255)
     - within 1 for R0 > 0 and R0 >= |R1|

The table sizes follow from an error budget with a wide margin. Before its final rounding to a, the
first-octant angle w / 64 is budgeted to stay within 0.06 LSB of 2048/pi * atan(Y/X) for every 73-bit input.
The parts are the arctangent table with its interpolation (below 0.02 LSB for every q), the reciprocal
(relative error below 2^-15.5 for every mantissa), the dropped low bits of X and Y (at most 2^-15 relative),
and the rounding of q. A pre-rounding error below 1 LSB is enough for the 1 LSB bound, so results differ
from the closed form only where the exact angle lies near a rounding half point. The budgets for the power
and variance codes are 0.01 and 0.05 code in the same way.

Pipeline
--------

The datapath is 21 register stages from the input register to the output FIFO write. Every stage has a valid
bit that is reset, and the datapath registers have no reset. No stage stalls. Leading-zero counts are split
into a per-byte count and a select in the next stage, and every table read has its own register stage. No
multiplier is wider than 17 x 9. The three wide products (ym * recip(xm), xm * sq and mg * recip(r)) are
each formed as two partial products, split on the second operand, and summed in the next stage. No adder is
wider than 35 bits except the 73-bit negations of stage 2 and the 73-bit compare of stage 3, which have their
stages to themselves.

.. list-table::
   :header-rows: 1

   * - stage
     - phase and variance path
     - power path
   * - 1
     - input register
     - input register, E held for the line
   * - 2
     - |Re|, |Im|
     - per-byte zero count of R0, LOGN reads
   * - 3
     - compare, select X and Y
     - lz(R0), LOGN sum
   * - 4
     - per-byte zero count of X
     - mant(R0)
   * - 5
     - lz(X)
     - LOG2 read
   * - 6
     - xm, ym, exponent distance d
     - slope product
   * - 7
     - RECIP read for xm
     - l
   * - 8
     - slope product
     - c
   * - 9
     - recip(xm)
     - power code
   * - 10
     - partial products of ym * recip(xm)
     - carried
   * - 11
     - q
     - carried
   * - 12
     - ATAN and SQRT reads
     - carried
   * - 13
     - slope products
     - mant(R0) carried
   * - 14
     - w, sq
     - RECIP read for mant(R0)
   * - 15
     - a, partial products of xm * sq
     - slope product
   * - 16
     - unfold to phase, mg
     - recip(r)
   * - 17
     - partial products of mg * recip(r)
     - carried
   * - 18
     - pr
     - carried
   * - 19
     - rho
     - carried
   * - 20
     - 255 * (65536 - rho) + 2^15
     - carried
   * - 21
     - variance code and special cases
     - carried

The phase is carried from stage 16 and the power code from stage 9 to stage 21, where a token's codes are
set to 0 and the beat is written to the output FIFO.

Assertions
~~~~~~~~~~

The unit asserts that the output beat is held while m_valid_o is high and m_ready_i low, that the output and
context FIFOs never overflow or underflow, that the credit count never exceeds the output FIFO depth, that
R0 >= max(|Re|, |Im|) on every non-token input beat (a necessary condition of R0 >= |R1|), that a beat with
R0 = 0 leaves with power and variance 0 and any other non-token beat with power 1 or more, and that a token
leaves with all three codes 0.

Verification
------------

The unit testbench compares every output with a model of the steps above, bit for bit, and with the closed
forms within the stated bounds. It sweeps every normalised pair of 9-bit components (X from 256 to 511 and Y
from 0 to X, 98,432 pairs), placing each pair in one of the eight octants in turn and shifting it by a
random exponent. At that width the components enter the phase steps without dropped bits, and every segment
of RECIP, ATAN and SQRT is reached.
