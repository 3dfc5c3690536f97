Synthesis
=========

The whole block is synthesized at the ASAP7 slow corner (RVT cells, SS libraries) against ``syn/cfi.sdc``,
which sets a 2,778 ps clock with 50 ps of uncertainty and input and output delays of a fifth of the period
on every data port. The memory macros enter as Liberty cells through the RAM wrappers. The reset input is a
false path before layout because its net is still unbuffered, and that is the only timing exception.

The figures below were measured by ``make synth`` on the RTL as committed. They come from the synthesis tool's
own timing with its wire estimate. Hold was not timed, and no layout has been run.

.. list-table:: Totals
   :header-rows: 1

   * - Quantity
     - Value
   * - Cells
     - 196,026, of which 40,671 are registers
   * - Area
     - 165,111 µm², macros included
   * - Worst setup slack
     - +1,293 ps (no failing endpoint)
   * - Macros
     - 34 fakeram7_2048x39 (corner-turn banks and post-processing buffer), 8 fakeram7_256x256 (averaging line
       buffer), 4 fakeregfile_64x64 (coefficient store)

.. list-table:: Worst path ending in each unit
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Path
   * - Control
     - 1,387
     - ``psel_i`` to a counter register
   * - Ingest
     - 1,293
     - ``s_axis_tuser_i[1]`` to the registered TREADY
   * - Corner turn
     - 1,747
     - output queue pointer to the context queue count
   * - Wall filter
     - 1,679
     - registered basis row to a subtraction multiplier stage
   * - Autocorrelation
     - 1,760
     - operand register to a product stage
   * - Spatial averaging
     - 1,686
     - input buffer to the axial running sum
   * - Estimator
     - 1,687
     - reciprocal to the variance product
   * - Post-processing
     - 1,796
     - descriptor state to the input buffer
   * - AXI writer
     - 1,497
     - ``m_axi_wready_i`` to the data buffer count

An earlier run of the same target missed the clock by 291 ps in the wall filter's subtraction sums and the
autocorrelation products, and then by 74 ps from the APB address to the counters. The sums were split into
short carry segments, the basis rows were registered inside the filter, and the APB address is now registered in
the setup phase.
