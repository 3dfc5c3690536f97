Delay-and-sum beamformer synthesis
==================================

The delay-and-sum beamformer is synthesized unit by unit and as a whole block at the ASAP7 slow corner against
the SDC that the other blocks use: a 2,778 ps clock with 50 ps of uncertainty, and each port timed against a virtual clock with
a fifth of the period (556 ps) on each side. ``make synth-das-units`` runs synthesis on each of the six units of
``cfi_das_top`` alone, from ``rtl/das.f``, and prints a line of cells, area and worst setup slack for each.
``UNITS`` picks units and ``SYNTH_THREADS`` the thread count. Each unit's figures include the sub-modules it
instantiates: the control unit its geometry pages, the line generator its stepping and reciprocal stages, and
the lane its delay, square root, rotation and apodization.

Results
-------

.. list-table:: ``make synth-das-units``, slow corner, 2,778 ps
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (µm²)
     - Macros
     - Worst setup slack (ps)
   * - ``cfi_das_ctrl``
     - 55,803
     - 12,421
     - 7,763
     -
     - +1,271
   * - ``cfi_das_ingest``
     - 7,354
     - 3,228
     - 1,180
     -
     - +1,373
   * - ``cfi_das_linegen``
     - 36,205
     - 6,766
     - 28,540
     - 8 fakeram7_256x256, 6 fakeregfile_64x64
     - +1,528
   * - ``cfi_das_lane`` (one of 32)
     - 42,151
     - 5,420
     - 18,995
     - 4 fakeram7_2048x39
     - +1,543
   * - ``cfi_das_sum``
     - 13,723
     - 2,702
     - 2,054
     -
     - +1,707
   * - ``cfi_das_output``
     - 988
     - 218
     - 608
     - 2 fakeregfile_64x64
     - +1,538

The line generator and lane rows come from ``SYNTH_THREADS=1 make synth-das-units UNITS="cfi_das_lane
cfi_das_linegen"`` on the RTL of commit 2b60afd, and the other rows from ``SYNTH_THREADS=2 make
synth-das-units`` on the RTL of commit 9a599f0. Between the two commits only the line generator, the lane and
the issue type changed. The rows were not measured again after the lane took its index as a port and the line
generator's products were split for the whole-block timing (below), so the line generator and lane rows are of
the earlier RTL.

Every unit meets setup at the first attempt. The area includes the macros: the lane's four channel buffer
macros are 13,415 µm² of its 18,995, and the line generator's area is mostly its two line table pages. With 32
lanes the block holds about 1.46 million cells and 128 fakeram7_2048x39 macros in the lanes alone, and the lanes
are about 94 % of the sum of the units' areas. The control unit's flops are nearly all the two geometry pages (positions
and windows), which every lane reads every cycle.

In every unit the worst path starts or ends at a port, whose 556 ps budget for the neighbour is taken off. The
summation's worst path is the first level of the adder tree behind the lane outputs, and the output unit's is
the combinational path from ``m_axis_tready_i`` to ``firing_done_o``, which the control unit takes on the same
edge. Paths inside the units are shorter still: the summation's stages are one level of the adder tree, half of
the gain product or the shift, and the lane's longest internal path is the interpolation's 17 x 17-bit product of
the sample difference and the fraction.

Whole block
-----------

``make synth-das`` synthesizes ``cfi_das_top`` into one netlist at the slow corner against the same SDC, so the
paths between units are timed together with those inside them. Each of the six units is kept as a module of its
own and built once for the port times that its places in the block leave it. The 32 lanes take their index as
an input port (``lane_i``), so they are one module, mapped once. The block is built for the 2,778 ps clock at
high effort, under a fan-out limit of 16 and with synthesis aiming at 80 % of the period, on four threads by
default (three for the figures below). The target fails when the worst setup slack of the netlist as written,
or that of synthesis's estimate of layout, is negative.

.. list-table:: ``make synth-das``, slow corner, 2,778 ps
   :header-rows: 1

   * - Result
     - Value
   * - Cells
     - 905,683 (the 32 lanes 801,888, the control unit 52,020, the line generator 30,424)
   * - Flops
     - 200,011
   * - Area
     - 589,512 µm², of which 453,143 µm² are macros
   * - Macros
     - 128 fakeram7_2048x39, 8 fakeram7_256x256, 8 fakeregfile_64x64
   * - Worst setup slack, estimate with the buffers and wires of layout
     - +232 ps
   * - Worst setup slack, netlist with ideal clocks and unbuffered nets
     - +93 ps, inside the line generator's stepping (``depth_q`` to ``part_low_q``)
   * - Run time
     - 118 s on three threads, 133 s of CPU time
   * - Peak memory
     - 1.1 GB

The first whole-block run kept the units but missed by 95 ps by the estimate and by 396 ps as written, every
failing path inside a unit. The lanes, the summation and the control unit met once synthesis aimed at 85 % or
80 % of the period instead of 96 %. The misses that stayed were in the line generator, whose products lie one to a
stage and were built with slow carry chains behind operand nets of 13 to 31 loads. The reciprocal now takes ten
stages: α·r in two partial products, the seed looked up a stage ahead of its product, the seed error formed
from a table of its head term and an 18 x 13-bit product, and the Newton correction as two partial products
added into the estimate. The stepping forms k times each step in two halves, each product from its own copy of
k, and the firing's α and h_min are selected a cycle ahead of the reciprocal. A point now reaches the line
generator's queue 14 cycles after launch, and the block's ports see no change.

.. list-table:: Worst path into each unit from outside it, ``make synth-das``, ideal clocks
   :header-rows: 1

   * - Into
     - From
     - Slack (ps)
   * - ``u_ctrl``
     - ``penable_i``, through the counter clear
     - +171
   * - ``gen_lane[*].u_lane``
     - the issue fan-out copies (``issue_copy_q``)
     - +240
   * - ``u_linegen``
     - ``s_axis_tvalid_i``, through the ingest's release of a filled half
     - +885
   * - ``u_sum``
     - a lane output (``out_q``)
     - +961
   * - ``u_ingest``
     - ``s_axis_tvalid_i``
     - +1,385
   * - ``u_output``
     - ``m_axis_tready_i``
     - +1,617

Every path between units meets the clock as written with at least 171 ps to spare, so the paths that the unit
runs could time only against port budgets need no fan-out stage or registered event: the ingest's write bus into
the 32 lanes and the geometry pages into every lane (both above +240 ps, the worst path into the lanes being the
issue's), the ingest's events and half release, which reach the line generator and the control unit in the
cycle of the input beat, and the output's done and saturation events, which reach the control unit in the cycle
of ``m_axis_tready_i``. These figures are without the wires of layout across the 32 lanes, which no layout of
the whole block has measured.

Synthesis keeps each module's build in a cache under ``build/``. The run in the table built every module anew.

What was not run
----------------

The unit rows of the first table were not run again on the current RTL. The whole-block netlist has not been
laid out, so its slacks are those of synthesis's estimate and of the netlist as written.
