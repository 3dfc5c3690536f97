Eigenvector clutter filter design review
========================================

The plan of the eigenvector clutter filter was reviewed once before design work, by a reviewer who had only
the requirements and the plan and who worked concrete cases through it. Each finding below was shown with a
failing case, and its fix went into the plan before the RTL was written. The budgets were recomputed without a
fault: exact correlation sums fit 44-bit parts and the trace 46 bits, the accumulators are about 46,500 flops,
the block store's peak is S + T ≤ 2S while T ≤ S, and eight iterations at N = 32, K = 8 are about 107,000
complex multiply-accumulates, so at least 13 lanes are needed and 32 lanes leave room for the Rayleigh-Ritz
step. Every finding has a test that covers it, a line of ``dv/ecf/tests.list`` run under ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - N = 32, P = 512, rank-8 clutter 30 to 60 dB above the blood, k = 6, I = 4 from a polynomial start
       basis. Without a Rayleigh-Ritz step the first k columns converge only at the ratio of the k-th to the
       (k+1)-th eigenvalue, and in double precision 19 of 20 blocks miss 99 % of pixels within 1 dB of the
       exact filter, whatever K is.
     - High
     - After the last iteration H = V^H C V is diagonalized by cyclic Jacobi rotations, V is rotated and
       sorted by Ritz value, and the rank rule works on the sorted values with k at most K - 2.
     - ``ecf_exact_n32_k8``, ``ecf_exact_n8_k6``
   * - The stream ends after a block, or ENABLE is cleared after it. If C passed to the solver only when the
       next block restarts the correlator, that block would never be solved, output or reported done, a late
       next block would add its gap to the latency, and lowering N from 32 to 16 would never restart columns
       16 to 31.
     - High
     - Each column is copied to the solver and cleared as it takes its last product, on sample m of the
       block's own last pixel. The correlator waits there while the solver holds its store.
     - ``ecf_latency_n32_k8_i8`` and ``ecf_latency_smallest`` (a lone block with nothing after it, output in
       full with DONE, latency measured), ``ecf_latency_lower_n``
   * - Warm start with N and K unchanged after a reset in mid-traffic or at power-up. The first block would
       start from the previous result in datapath state that is not reset, unknown at gate level and
       seed-dependent from a random start state.
     - High
     - A warm-valid flag, cleared by reset and while ENABLE is 0, set when a basis is published. A warm start
       also needs the previous block to have had the same N, K and start mode.
     - ``ecf_warm_reset_random_init``, ``ecf_warm_reset_random_init_2``
   * - P = 64, N = 8, frame 7 carries 65 beats. The writer has released the bank after beat 512, and beat 513
       would make the block a frame longer than P to be dropped, while the reader already outputs it.
     - Medium
     - A block ends with its P·N-th beat. Later beats up to the next block start are stray, discarded and
       counted, and the block before them is output.
     - ``ecf_framing_long_last_one``, ``ecf_framing_long_last_many``, ``ecf_framing_long_middle``
   * - An all-zero block in adaptive rank with K = 8. The trace is zero, so the floor is zero, a squared norm
       of zero is not below it, the reciprocal square root of zero is taken, and every Ritz value of zero
       passes the rank test, so rank 8 would be reported. The block exponent of C = 0 was undefined.
     - Medium
     - A column is zeroed when its squared norm is at or below the floor, a zero trace forces k = 0, and the
       exponent of C = 0 is defined as 0.
     - ``ecf_zero``, ``ecf_zero_n32`` (an all-zero block and a block with one nonzero sample, each in fixed
       and adaptive rank)

Faults found in sign-off
------------------------

The faults below were found after the review, while the block was synthesized, laid out and checked for its
release. They were not found by a reviewer of the plan, and each fix was made in the RTL or the chapters.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A random Hermitian 8 x 8 matrix (seed 11 of the Rayleigh-Ritz bench) ends five Jacobi sweeps 5.4 times
       above the rounding-level bound, so the Rayleigh-Ritz result depends on whether a matrix converged in
       time.
     - Medium
     - m + 3 sweeps with m = K/2 rounded up, which adds 532 cycles to T(32, 8, 8), now 7,968.
     - ``ecf_jacobi_unit``, ``ecf_jacobi_unit_11`` (rounding-level bound on every solve), ``make
       ecf-jacobi-study``
   * - The projection filter met the clock by 25 ps when synthesized alone, which leaves nothing for placement
       and wiring, on a 38-bit add of the subtraction pass's adder tree.
     - Medium
     - Sums of products in carry-save form, added in pieces of at most 25 bits a stage. The filter's latency
       fell from 20 to 17 cycles.
     - ``make synth-ecf-units`` (+379 ps), ``make pnr-ecf`` (+1,007 ps at WC)
   * - In the whole block, one solver register drove the operand select of all 32 lanes in front of their
       partial products, 1,343 ps late before buffering.
     - Medium
     - Each lane registers its own decodes of the operation a stage earlier.
     - ``make synth-ecf``
   * - In the whole block, the correlator's 44-bit accumulate add passed the accumulators' write select and
       missed the clock by 67 ps by the synthesis estimate.
     - Low
     - The write-back takes a register stage of its own, and rows below the column take a zero term, so the
       handover sum needs no select after the add.
     - ``make synth-ecf``, ``ecf_correlator_unit``
   * - The testbench held a dropped block's start page in use for eight cycles, where the interface chapter
       named two, so a design that released the page late would have passed.
     - Low
     - The interface chapter states the exact edges (through the edge after the dropping beat, or the second
       edge after the write clearing ENABLE), and the model holds exactly those.
     - ``ecf_basis_drop_page``, ``make formal-ecf_ctrl``

   * - In the whole block, a solver lane summed six partial products into its complex product and missed the
       clock by 30 ps by the synthesis estimate.
     - Low
     - Each real product is formed from one 31 x 22 and one 31 x 11 partial product, so the sum adds four
       terms, and the lane holds its selects once for each part.
     - ``make synth-ecf``, ``make pnr-ecf`` (``cfi_ecf_sv_lane``), ``ecf_solver_unit``
   * - In the whole block, the block store's port phase register drove the write enables of all sixteen bank
       macros and both address selects, 494 ps late in the netlist as written.
     - Low
     - The phase is held in five registers, one for the control and one for each bank's address select and
       write enable.
     - ``make synth-ecf``, ``make pnr-ecf`` (``cfi_ecf_block_store``), ``ecf_corner_store_full``
   * - Two-state casts of the rank in the filter and a two-state count of zero columns in the Rayleigh-Ritz
       unit read an unknown as zero, where the netlist takes any value.
     - Low
     - The rank is compared and the zero columns are counted in four states.
     - ``make elab``, ``ecf_filter_unit_1``, ``ecf_jacobi_unit``
