Delay-and-sum beamformer synthesis
==================================

The delay-and-sum beamformer is synthesized unit by unit at the ASAP7 slow corner against the SDC that the
other blocks use: a 2,778 ps clock with 50 ps of uncertainty, and each port timed against a virtual clock with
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
the issue type changed.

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

What was not run
----------------

The whole block has not been synthesized: ``make synth`` covers the color-flow processor and the clutter filter
only, and no target synthesizes ``cfi_das_top`` whole, so paths between units (the issue fan-out to 32 lanes, the
geometry pages to every lane, the 32 lane outputs into the adder tree) are timed here only against the port
budgets of each unit. A synthesis of ``cfi_das_top`` by hand, with the unit script on two threads, was stopped
after 14 minutes in technology mapping at 10 GB of memory, to spare a shared machine, and gave no figures. No
layout, equivalence check or gate-level simulation of the block has been run.
