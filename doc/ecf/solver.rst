Eigen solver
============

The eigen solver (``cfi_ecf_solver``) finds the K dominant eigenvectors of each block's correlation matrix C
by subspace iteration and a final Rayleigh-Ritz step, and publishes them as the block's clutter basis. It
keeps the exact upper triangle of C in a correlation store, reads it in a block-normalized fixed-point form
Cn, and runs every product on 32 complex multiply-accumulate lanes, one lane for each row of the vectors.
Each of I iterations forms W = Cn V and orthonormalizes W column by column with two passes of classical
Gram-Schmidt, using the reciprocal square root ``cfi_ecf_rsqrt``. After the last iteration the lanes form
H = V^H Cn V, ``cfi_ecf_jacobi`` diagonalizes it, sorts the Ritz values and picks the rank, and the lanes
rotate V into the sorted Ritz vectors, which are written into a free page of the filter's basis store.

The reciprocal square root, the Jacobi sweeps, the sort, the rank rule and the format of the Ritz values
are defined in the Rayleigh-Ritz chapter. Everything else the solver computes is defined bit for bit below.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``enable_i``
     - in
     - 1
     - ENABLE register bit, used only by the warm-valid flag
   * - ``store_free_o``
     - out
     - 1
     - Registered. High while the correlation store may be written
   * - ``col_write_i``
     - in
     - 1
     - Writes column ``col_index_i`` of C
   * - ``col_index_i``
     - in
     - ``FrameIdxW``
     - Column m
   * - ``col_data_i``
     - in
     - ``cfi_ecf_corr_t [FramesMax]``
     - Entry n is C[n][m] for n ≤ m, exact 44-bit parts
   * - ``col_last_i``
     - in
     - 1
     - Marks column N - 1, the block's last
   * - ``col_trace_i``
     - in
     - ``TraceW``
     - Exact trace of C, with the last column
   * - ``col_cfg_i``
     - in
     - ``cfi_ecf_cfg_t``
     - The block's configuration, with the last column
   * - ``start_read_o``
     - out
     - 1
     - Start-basis row request
   * - ``start_addr_o``
     - out
     - ``StartAddrW``
     - {page, n}
   * - ``start_grant_i``
     - in
     - 1
     - The request is taken on an edge where grant is high
   * - ``start_data_i``
     - in
     - ``StartRowW``
     - Row n of the page in the cycle after the grant edge, vector j in bits [32j+31:32j]
   * - ``start_release_o``
     - out
     - 1
     - Pulse, the block no longer needs its start page
   * - ``start_release_page_o``
     - out
     - 1
     - The released start page
   * - ``basis_write_o``
     - out
     - 1
     - Writes one row of a basis page
   * - ``basis_page_o``
     - out
     - 1
     - Page written
   * - ``basis_addr_o``
     - out
     - ``BasisAddrW``
     - Row n
   * - ``basis_data_o``
     - out
     - ``BasisRowW``
     - Element n of vector j in bits [56j+55:56j], real s1.26 in the low 28 bits
   * - ``page_release_i``
     - in
     - 1
     - The filter has read a page for the last time
   * - ``page_release_page_i``
     - in
     - 1
     - The released page
   * - ``publish_valid_o``
     - out
     - 1
     - Publication record valid, held until taken
   * - ``publish_ready_i``
     - in
     - 1
     - Publication record taken
   * - ``publish_o``
     - out
     - ``cfi_ecf_publish_t``
     - {page, rank k}
   * - ``status_valid_o``
     - out
     - 1
     - Pulse in the publication cycle
   * - ``status_o``
     - out
     - ``cfi_ecf_status_t``
     - {rank k, zeroed columns Z, exponent e_reg}
   * - ``ritz_o``
     - out
     - ``RitzW x VectorsMax``
     - Sorted Ritz values, zero for j ≥ K
   * - ``warm_valid_o``
     - out
     - 1
     - Warm-valid flag

Integer notation
----------------

Every quantity is an integer or a complex number with integer parts. A product of complex numbers and a sum
is exact. The following functions are applied to the real and imaginary parts separately.

.. list-table::
   :header-rows: 1

   * - Function
     - Definition
   * - R(x, s)
     - floor((x + 2^(s-1)) / 2^s) for s ≥ 1, and x · 2^(-s) for s ≤ 0. A shift by s with rounding half up
   * - sat_b(x)
     - min(max(x, -2^(b-1)), 2^(b-1) - 1)
   * - len(x)
     - For x ≥ 0, the number of binary digits of x, with len(0) = 0
   * - slen(x)
     - len(x) for x ≥ 0 and len(-x - 1) for x < 0, so that -2^slen(x) ≤ x < 2^slen(x)
   * - slen(u)
     - For a complex column u, the largest slen of the real and imaginary parts of u[t] over t < N

conj(a) negates the imaginary part of a. Rows and columns are numbered from 0, and rows t ≥ N of every column
are zero.

Formats
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Parts
     - Unit
     - Range
   * - C[n][m], n ≤ m
     - 44-bit signed
     - input LSB squared
     - exact
   * - trace
     - 46-bit unsigned
     - input LSB squared
     - exact
   * - e, block exponent
     - 7-bit signed
     -
     - -28 to 17
   * - e_reg, reported exponent
     - 7-bit signed
     -
     - -22 to 23
   * - Cn[n][m]
     - 31-bit signed
     - 2^e input LSB squared
     - magnitude of each part at most 2^29
   * - trace_n
     - 30-bit unsigned
     - 2^e input LSB squared
     - 2^28 to 2^29, or 0
   * - V, q, start and published vectors
     - 28-bit signed, s1.26
     - 2^-26
     -
   * - start value
     - 16-bit signed, s1.14
     - 2^-14
     -
   * - w, working column
     - 29-bit signed
     - 2^G (per column)
     - magnitude at most 2^27 after each column shift
   * - r, projection coefficient
     - 32-bit signed, saturated
     - unit of w
     -
   * - S, squared norm
     - 61-bit unsigned
     - unit of w squared
     -
   * - u, product Cn q for H
     - 33-bit signed, saturated
     - 2^-2 of Cn
     -
   * - H[i][j]
     - 38-bit signed, saturated
     - 2^-6 of Cn
     -
   * - lane accumulator
     - 64-bit signed
     -
     - every sum below fits without wrapping

Correlation store
-----------------

The correlation store holds the exact upper triangle of one C, the entries C[n][m] with n ≤ m < 32, in flops.
The correlator writes column m with ``col_write_i``. Entry n of ``col_data_i`` is stored as C[n][m] for n ≤ m
and ignored for n > m, and the imaginary part of the diagonal entry C[m][m] is taken as zero. With the last
column (``col_last_i``) the solver also captures ``col_trace_i`` and ``col_cfg_i``.

``store_free_o`` is high after reset. It falls on the edge that writes a column with ``col_last_i`` set and
stays low while the solver needs that C. It rises again on the edge after the last read of C by the products
for H (see Solve time), so the next block's columns can be written while the Rayleigh-Ritz step, the rotation
and the publication of the current block go on. The correlator writes only while ``store_free_o`` is high.

A handed-over C waits in the store until the solver is idle. The solve of a block starts in the cycle after
its last column is written when the solver is idle, and otherwise in the cycle after the publication of the
block before it. The configuration, trace and exponent used by a solve are those captured with its last
column.

Normalization
-------------

The block exponent is chosen so that the normalized trace has its leading one at bit 28:

.. code-block:: none

   L        = len(trace)
   e        = L - 29            when trace > 0
   e        = 0                 when trace = 0
   e_reg    = L - 23            when trace > 0
   e_reg    = 0                 when trace = 0
   Cn[n][m] = R(C[n][m], e)     for n <= m < N
   Cn[m][n] = conj(Cn[n][m])    for n < m < N
   trace_n  = R(trace, e)

The rounding is applied to the upper triangle and the lower triangle is its conjugate, so Cn is exactly
Hermitian. Because C is positive semidefinite, every part of every entry is at most the trace in magnitude,
so every part of Cn is at most 2^29 in magnitude and trace_n lies between 2^28 and 2^29. An all-zero C has
e = 0, Cn = 0 and trace_n = 0. A Ritz value λ of Cn stands for λ · 2^e in units of the input LSB squared.
The exponent reported in ``status_o`` and in LAST_BLOCK is e_reg, which is e + 6 for a nonzero trace, so a
reported Ritz value RITZ stands for about RITZ · 2^e_reg as the Rayleigh-Ritz chapter states.

Start vectors
-------------

The solve reads rows n = 0 to N - 1 of its start page, in that order, each with one request on
``start_read_o`` at ``start_addr_o`` = {page, n}, where page is ``start_page`` of the block's configuration.
A request stays up until it is taken on an edge with ``start_grant_i`` high, and the next row is requested in
the following cycle. Start value j of row n (bits [32j+15:32j] real, [32j+31:32j+16] imaginary, s1.14) is
widened to s1.26:

.. code-block:: none

   s[n][j] = start value * 2^12

The warm-valid flag (``warm_valid_o``) is cleared by reset and in every cycle ``enable_i`` is 0, and it is set
on the edge that publishes a basis while ``enable_i`` is 1. Every publication, whatever ``enable_i``, makes
that block's published vectors v_0 to v_(K-1), its zeroed count Z, and its N, K and start mode the warm
result. A solve starts warm when its start mode is warm, the flag is set in its first cycle, and the warm
result has the same N and K and was itself solved in warm mode. Otherwise it starts from its start page.

.. code-block:: none

   loaded start:  V[n][j] = s[n][j]                                   for n < N, j < K
   warm start:    V[n][j] = s[n][j]       when j >= K - Z   (a zeroed vector of the warm result)
                  V[n][j] = v_j[n]        otherwise

A warm start reads the start page in the same way as a loaded one, so both take the same time. Columns j ≥ K
are never used.

Iteration
---------

Each of the I iterations computes the new columns q_0 to q_(K-1) from the current V and then replaces V by
them. Column j of W uses the V of the start of the iteration.

Product with C
~~~~~~~~~~~~~~

.. code-block:: none

   W_j[t] = sum over m < N of Cn[t][m] * V[m][j]          t < N, exact
   g      = slen(W_j) - 27
   w[t]   = R(W_j[t], g)
   G      = g

After the shift every part of w is at most 2^27 in magnitude. The rounding can reach 2^27 itself, so w is
held in 29-bit parts and never saturated. G is the column's exponent, w[t] · 2^G approximates the exact
value W_j[t] in units of 2^-26 of Cn. A column of zeros gives g = -27 and w = 0.

Gram-Schmidt
~~~~~~~~~~~~

For j ≥ 1 the column is orthogonalized twice against q_0 to q_(j-1), the new columns of this iteration. Each
pass takes every coefficient from the same w and then subtracts them together:

.. code-block:: none

   r_i    = sat32(R(sum over t < N of conj(q_i[t]) * w[t], 26))      i < j
   a[t]   = w[t] * 2^26 - sum over i < j of q_i[t] * r_i             exact
   g      = slen(a) - 27
   w[t]   = R(a[t], g)
   G      = G + g - 26

A zeroed column q_i is zero, so its r_i is zero and it takes no part in the result. Column 0 has no pass.

Norm, floor and scaling
~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: none

   S      = sum over t < N of Re(w[t])^2 + Im(w[t])^2
   F      = 74 - 2 * G
   zeroed = S < 2^max(F, 0)

The floor compares the residual with the nominal normalized trace 2^29. In units of Cn the squared residual
is S · 2^(2G - 52), and the column is zeroed when it is below 2^22, that is when the residual's norm is below
2^-18 of 2^29. S = 0 is always zeroed, so an all-zero C zeroes every column. A column that is not zeroed is
scaled by the reciprocal square root of S, a mantissa m (26 bits, unsigned) and an exponent x (8 bits,
signed) with S^(-1/2) approximately m · 2^x, as the Rayleigh-Ritz chapter defines them:

.. code-block:: none

   q_j[t] = sat28(R(w[t] * m, -(x + 26)))      not zeroed
   q_j[t] = 0                                  zeroed

A zeroed column gives W_j = 0 in the next iteration and is zeroed again, so it stays zero for the rest of the
block. After the last iteration z_j is 1 for every zeroed column and Z is the number of zeroed columns.

Rayleigh-Ritz products
----------------------

After the last iteration the lanes form the upper triangle of H = V^H Cn V from the final columns q_j:

.. code-block:: none

   W_j[t]  = sum over m < N of Cn[t][m] * q_j[m]                       exact
   u_j[t]  = sat33(R(W_j[t], 24))                                     2^-2 of Cn
   H[i][j] = sat38(R(sum over t < N of conj(q_i[t]) * u_j[t], 22))    i <= j, 2^-6 of Cn
   Im H[j][j] = 0

The entries are written to ``cfi_ecf_jacobi`` one a cycle, column by column (j = 0 to K-1, and i = 0 to j
within a column). The Jacobi unit then gets the zeroed columns z_j, trace_n and the block's configuration.
It returns the unitary Q (columns are the eigenvectors of H, complex s1.26), the sorted order o_0 to
o_(K-1) (largest Ritz value first, zeroed columns last), the sorted Ritz values, Z and the rank k, as the
Rayleigh-Ritz chapter defines them.

Rotation and publication
------------------------

The published vector in sorted position p is:

.. code-block:: none

   v_p[t] = sat28(R(sum over i < K of q_i[t] * Q[i][o_p], 26))        p < K - Z
   v_p[t] = 0                                                          K - Z <= p < K, and p >= K

The solver writes rows n = 0 to N - 1 of the basis page, in that order on consecutive cycles, with
``basis_data_o`` holding v_0[n] to v_7[n]. Rows n ≥ N are not written. The page is the next of 0, 1, 0, 1 ...
in publication order after reset. A page is in use from the edge that publishes into it until
``page_release_i`` names it, and the solver waits before the first row while the page is in use.

``publish_valid_o`` rises in the cycle after the last row and carries {page, k}. The publication is the edge
on which ``publish_valid_o`` and ``publish_ready_i`` are both high. In that cycle ``status_valid_o`` and
``start_release_o`` are high, ``status_o`` is {k, Z, e_reg}, ``ritz_o`` holds the sorted Ritz values (zero for
j ≥ K), and ``start_release_page_o`` is the block's start page. Blocks are published in the order their last
columns were written.

Solve time
----------

The solve time T(N, K, I) counts the edges from the one that writes a block's last column to the one that
publishes its basis, the edge on which ``publish_valid_o`` and ``publish_ready_i`` are both high, for a solver
that is idle when the column is written, ``start_grant_i`` and ``publish_ready_i`` high and the page free.
J(K) is the number of cycles from the one in which ``start_i`` of the Rayleigh-Ritz unit is high to the one in
which its ``done_o`` is high, as the Rayleigh-Ritz chapter states it (154 cycles for K = 2 and 1,897 for
K = 7 and 8). The schedule is fixed and depends on no data. Cycle 0 is the first cycle of the solve, the one
after the edge that writes the last column.

.. list-table::
   :header-rows: 1

   * - Step
     - First cycle
     - Cycles
   * - Start rows
     - 0
     - N + 1
   * - Iterations
     - A = N + 1
     - I · It(N, K)
   * - Products for H
     - B = A + I · It(N, K)
     - K·N + 6
   * - Entries of H
     - B + K·N + 6
     - K(K+1)/2 + 10
   * - Jacobi, start pulse to done pulse
     - D = B + K·N + K(K+1)/2 + 16
     - J(K) + 1
   * - Rotation
     - D + J(K) + 1
     - K² + 8
   * - Rows (``basis_write_o``)
     - D + J(K) + K² + 9
     - N
   * - Publication (``publish_valid_o`` high)
     - D + J(K) + K² + N + 9
     - 1

.. code-block:: none

   It(N, K)      = K*N + (K^2 + 113*K - 74) / 2
   T(N, K, I)    = 2*N + 27 + I * It(N, K) + K*N + K*(K+1)/2 + K^2 + J(K)
   Hold(N, K, I) = N + 1 + I * It(N, K) + K*N

The publication edge ends the first cycle of ``publish_valid_o``. Hold(N, K, I) counts the edges from the
one that writes the last column to the one on which ``store_free_o`` rises, which is the edge after the last
read of C.

Within an iteration the K·N products of W come first, one a cycle. Column j of Gram-Schmidt then takes
26 cycles for j = 0 and 56 + j cycles for 1 ≤ j ≤ K - 2, and the last column takes 2K + 48 cycles to the first
product of the next step. A pass of column j lasts 15 + j cycles. Every product has a latency of 8 cycles from
its issue to its rounded lane result and 9 cycles to its sum over the lanes, a subtraction takes its
coefficient in the cycle the sum leaves the lane sum tree, and the reciprocal square root adds 10 cycles.
Column j + 1 starts max(7 - j, 1) cycles after the scaling of column j, because it reads q_j only in its
last coefficient product.

A cycle in which ``start_read_o`` is high and ``start_grant_i`` is low adds one cycle to T, and so does every
cycle the rows wait for the page and every cycle ``publish_valid_o`` waits for ``publish_ready_i``. One solve
runs at a time. A block whose last column is written while the solver is busy starts on the publication edge
of the block before it, that is, its cycle 0 is the cycle after that edge, and its T and Hold are counted from
that edge. Blocks whose correlation matrices are handed over before the publication of the block before
them are therefore published one every T(N, K, I) cycles.

At the limits:

.. list-table::
   :header-rows: 1

   * - N, K, I
     - T(N, K, I)
     - Hold(N, K, I)
   * - 32, 8, 8
     - 6,071 + J(8) = 7,968
     - 5,913
   * - 8, 2, 1
     - 160 + J(2) = 314
     - 119

T(32, 8, 8) must be at most 8,192 cycles, which leaves 2,121 cycles for J(8). The solver unit testbench
(``tb_solver``) measures T and Hold of a block solved from idle at both configurations and compares them with
the formulas, with J(K) taken from the Rayleigh-Ritz unit's ports. It also compares the interval between the
publications of every pair of queued blocks without stalls with T of the later block. The figures in the
table are those it printed.

Orthonormality
--------------

For every published block and every pair of published vectors p, p' < K - Z:

.. code-block:: none

   | sum over n < N of conj(v_p[n]) * v_p'[n]  -  delta(p, p') * 2^52 |  <=  2^36

that is, the Gram matrix is within 2^-16 of the identity in every real and imaginary part. The vectors in
positions p ≥ K - Z are exactly zero. The bound is not derived. A simulation-only check in the solver asserts
it on every publication, and the largest deviation over the blocks of the unit testbench's vector file is
2^-21.7.

Datapath
--------

The correlation store keeps the 528 entries of the upper triangle in flops, 44-bit parts without the
imaginary part of the diagonal. Lane t reads entry (t, c) or (c, t) of column c through its own multiplexer
and normalizes it in the next stage. Each lane also holds its row of V and of the result columns W (eight
complex values each) and one working value of the Gram-Schmidt column, so a column is read across the lanes
and a published row is read from one lane.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - The sequencer issues the operation, the correlation store selects column c, a broadcast operand is
       picked (V[c][j], the coefficient from the lane sum, the reciprocal square root or an entry of Q)
   * - 1
     - Normalization of Cn, operand selection in the lanes
   * - 2
     - Four real products per lane, the 31-bit A operand times the 33-bit B operand, each reduced in full
       adders to a sum word and a carry word of 65 bits
   * - 3
     - Complex product, the words of both real products summed in one carry-save tree of four terms, with
       either operand conjugated, negated for a subtraction, which the lane sum tree does not read
   * - 4
     - Accumulation, or the first level of the sum over the lanes
   * - 5
     - Column shift from the magnitude bits of all lanes, accumulation held for rounding
   * - 6
     - Shift by s - 1
   * - 7
     - Rounding of the last bit, saturation and write into V, W or the working value

The A operand is Cn, the working value or a vector element, and the B operand is a vector element, the
coefficient r, the mantissa m, u or an entry of Q, so a subtraction multiplies q_i[t] by the broadcast
coefficient. The correlation store's output is zero outside a product of Cn and the lane's A register is zero
in one, so the lane ors the two into the A operand. The saturation of stage 7 is decided on the shifted value,
beside the rounding add. The sum over the 32 lanes has five 70-bit adder levels and leaves the tree in stage 9.
The sequencer issues the operations of the schedule above, one a cycle, with the gaps that the latencies need,
and never waits on data.

Assertions
----------

The solver asserts that a column is written only while ``store_free_o`` is high, that the columns of a block
come in order 0 to N - 1, that the publication record is held until taken, that no row is written into a
page in use, that a page is released only while in use, and that pages are published alternately. In
simulation only it also checks on every handover that C is Hermitian positive semidefinite in the sense that
every diagonal entry is non-negative and |C[n][m]|² ≤ C[n][n] · C[m][m], and checks the orthonormality bound
above.

Unit testbench
--------------

The unit testbench ``tb_solver`` drives the blocks of the vector file ``dv/ecf/tests/cases/solver_vectors.txt``
in order and compares, bit for bit, every entry of H and the zeroed flags handed to the Rayleigh-Ritz unit,
and every basis row, the rank, the status and the Ritz values at each publication. The file is written by
``dv/ecf/unit/gen_solver_vectors.py`` with ``solve()`` of the bit-exact precision study at the widened formats
(Cn 6 bits wider, working column 27 bits, vectors s1.26, Q s1.28, c and σ s1.27), which is an implementation of
the arithmetic above apart from the RTL, and the file names the command that wrote it. The generator also
applies the warm start rule. The 39 blocks cover random, full-scale and clutter-like C of N = 8 to 32 and
K = 2 to 8, rank-deficient, all-zero and one-sample C, I = 1 and 16, fixed and adaptive rank, start pages of
two directions, warm starts with and without a zeroed vector of the warm result, a warm start refused after
ENABLE was low, a reset in the middle of a solve, and random blocks back to back with grant, ready and page
stalls. With ``+model`` the testbench instead draws random blocks and takes the results from the
transaction-level model of the block.
