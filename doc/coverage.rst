Coverage
========

Line, branch and cover point coverage is measured with Verilator 5.052, which builds the same testbenches
that the simulator runs. ``make coverage`` builds the five testbenches with line and user coverage, runs the
test list in them, merges the coverage files with ``verilator_coverage`` and reports over ``rtl/*.sv``. The
target fails when a build or a run fails, when a report section is missing, when line or branch coverage is
below 90%, or when a cover bin of the test plan is not hit and not excluded.

Build and runs
--------------

Each testbench is built with ``--binary --timing --assert --coverage-line --coverage-user`` from
``rtl/cfi.f``, ``dv/macros.f`` and its own file list. Builds go to ``build/coverage``.

.. list-table::
   :header-rows: 1

   * - Top
     - File list
   * - ``tb``
     - ``dv/tb.f``
   * - ``tb_wall_filter``
     - ``dv/unit/wall_filter.f``
   * - ``tb_spatial_avg``
     - ``dv/unit/spatial_avg.f``
   * - ``tb_estimator``
     - ``dv/unit/estimator.f``
   * - ``tb_clutter``
     - ``dv/numpy/clutter.f``

Every ``pass`` line of ``dv/tests.list`` is run with its own plusargs and its seed given as
``+verilator+seed+N``. A run passes on the same rule as in ``make test``. The two simulators draw different
random numbers from one seed, so a random test runs other configurations and data here than in ``make test``.
Lines marked ``xfail`` are not run, and ``dv/coverage/skip.txt`` lists the lines left out with their reasons.
At present these are the six random-start lines, because Verilator's random reset reaches the testbench as
well as the design and has no form that starts the design alone, and the register header and model self-test
lines, which instantiate no RTL.

Verilator places a line point on each run of procedural statements and a point on each arm of an ``if``, a
``case`` and a conditional operator, including the conditional operators of continuous assignments. The report
counts every arm point as a branch, those that Verilator files as line points in combinational blocks
included. A continuous assignment without a conditional operator has no point. A source line or branch counts
as hit when any instance of its module hits it, in any testbench. Files whose elaborated code holds no
procedural statement have no points (the packages, the generated estimator table package, ``cfi_top`` and
``cfi_sram_1r1w`` at the size of the coefficient store), and generate branches that the build does not
elaborate are not counted.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds every exclusion with its reason, and the report lists each excluded line
range with its first source line. A listed range that no longer holds a coverage point fails the target.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - Regions under ```ifndef SYNTHESIS`` and ```ifdef CFI_CT_CHECKS``
     - Assertion bookkeeping that is not built into the block
   * - The pointer wrap in ``cfi_fifo`` (an ``if`` arm that ends in ``return`` inside a function)
     - Verilator never counts such an arm, although it runs on every wrap. A small probe shows a wrap taken
       three times and counted zero times.
   * - Cross bins that the test plan removes with ``ignore_bins`` (framing faults crossed with place and slot,
       commits at a boundary crossed with the gap)
     - Verilator ignores ``ignore_bins`` in crosses (warning COVERIGN), so the plan's own bins are restored
       here
   * - Order 3 and 4 crossed with E = 4
     - E must be at least order plus two
   * - Power code 1023
     - The filtered sample stays below 2^17.5 per component, so the mean power stays below 2^36 LSB² and the
       code at or below 736
   * - PSLVERR on control, shadow, counter and coefficient reads, and no PSLVERR on unmapped accesses
     - Only unmapped accesses and refused coefficient writes complete with PSLVERR

Results
-------

Measured with ``make coverage`` on 90 runs (every pass line but the six random-start lines and the two lines
that instantiate no RTL). The run took 152 s within a ``make ci`` on 8 cores from clean build folders, and the
target passed. A rerun with unchanged sources reuses the builds and takes under a minute.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Lines excluded
   * - Control (``cfi_ctrl``, ``cfi_ctrl_coef``)
     - 180 of 180
     - 83 of 83
     - 12
   * - Ingest
     - 130 of 130
     - 57 of 57
     - 7
   * - Corner turn
     - 116 of 116
     - 34 of 34
     - 52
   * - Wall filter (``cfi_wall_filter``, ``cfi_wf_*``)
     - 212 of 212
     - 66 of 66
     - 8
   * - Autocorrelation
     - 70 of 70
     - 16 of 16
     - 6
   * - Spatial averaging (``cfi_spatial_avg``, ``cfi_sa_*``)
     - 292 of 292
     - 105 of 105
     - 0
   * - Estimator (``cfi_estimator``, ``cfi_est_*``)
     - 159 of 159
     - 39 of 39
     - 0
   * - Post-processing
     - 125 of 125
     - 54 of 54
     - 0
   * - Writer (``cfi_axi_writer``, ``cfi_aw_planner``)
     - 164 of 164
     - 76 of 76
     - 91
   * - Shared (``cfi_fifo``, ``cfi_skid``, ``cfi_sram_1p``, ``cfi_sram_1r1w``, ``cfi_out_stage``)
     - 63 of 63
     - 36 of 36
     - 2
   * - Total
     - 1,511 of 1,511 (100%)
     - 566 of 566 (100%)
     - 178
   * - Total before exclusions
     - 1,678 of 1,689 (99.3%)
     - 633 of 641 (98.8%)
     -

.. list-table::
   :header-rows: 1

   * - Cover group of the test plan
     - Bins hit
     - Bins excluded
   * - Configuration
     - 55 of 55
     - 2
   * - Framing
     - 36 of 36
     - 62
   * - Records
     - 12 of 12
     - 1
   * - Write port
     - 14 of 14
     - 0
   * - Register port
     - 20 of 20
     - 9

The 30 cover properties of the RTL were all hit. The testbench's own line of cover group totals reads 0.0%
under Verilator, whose ``get_coverage()`` returns 0, and the report reads the bins from the coverage file
instead.

The top-level and clutter runs alone leave 10 lines and 7 branches unreached, measured before the filter
and autocorrelation shared their output stage. They are the saturation arms of the projection and
subtraction passes and the clamp of a negative variance level, which only the unit testbenches reach.
