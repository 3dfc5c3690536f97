Eigenvector clutter filter synthesis
====================================

The eigenvector clutter filter is synthesized unit by unit at the ASAP7 slow corner against the block's one
SDC, the same as the color-flow block's: a 2,778 ps clock with 50 ps of uncertainty, and each port timed
against a virtual clock with a fifth of the period on each side. ``make synth-ecf-units`` runs synthesis on
each of the eight units of ``cfi_ecf_top`` alone and prints a line of cells, area and worst setup slack for
each. The solver's figures include the reciprocal square root and the Rayleigh-Ritz unit, which it
instantiates.

Results
-------

.. list-table:: ``make synth-ecf-units``, slow corner, 2,778 ps
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (µm²)
     - Macros
     - Worst setup slack (ps)
   * - ``cfi_ecf_ctrl``
     - 3,301
     - 506
     - 1,390
     - 4 fakeregfile_64x64
     - +1,376
   * - ``cfi_ecf_ingest``
     - 728
     - 163
     - 110
     -
     - +1,489
   * - ``cfi_ecf_corner_turn``
     - 3,206
     - 675
     - 54,119
     - 16 fakeram7_2048x39
     - +1,456
   * - ``cfi_ecf_correlator``
     - 327,790
     - 61,170
     - 47,244
     -
     - +1,426
   * - ``cfi_ecf_block_store``
     - 6,279
     - 1,196
     - 54,603
     - 16 fakeram7_2048x39
     - +1,726
   * - ``cfi_ecf_solver``
     - 1,337,837
     - 145,383
     - 182,048
     -
     - +1,229
   * - ``cfi_ecf_filter``
     - 129,803
     - 19,652
     - 22,248
     - 12 fakeregfile_64x64
     - +379
   * - ``cfi_ecf_output``
     - 1,285
     - 200
     - 180
     -
     - +1,692
   * - Sum
     - 1,810,229
     - 228,945
     - 361,942
     - 32 fakeram7_2048x39, 16 fakeregfile_64x64
     -

Every unit meets setup. The solver is half of the area. Its 32 lanes multiply 31-bit parts of the normalized
correlation matrix by 33-bit operands in twelve partial products of 11 x 31 bits each, and its correlation
store holds the exact upper triangle of C in flops. The correlator's flops are the 528 exact accumulators of
the upper triangle.

Synthesis sizes each adder to the time that its path leaves, so a unit's slack is the margin of its logic only
where even the smallest adders meet the clock. The filter forms its sums of products in carry-save form and
adds the two words in pieces of at most 25 bits, one piece a stage, and its slowest paths are the 17 x 9-bit
partial products of the projection pass.

Limits
------

The figures are those of each unit alone. The paths between units are timed only against each unit's port
budgets. ``make synth-ecf``, which synthesizes the whole block at once, was run once, on the first formats of
the solver, and was stopped after 50 minutes in technology mapping without a result, so the block has no
figure of its own. No layout has been made.
