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

Layout
------

``make pnr`` lays out the beamformer with the other two blocks, and ``make pnr-das`` lays it out alone, unit by
unit, from the flow configuration and constraints that the other blocks use. The block is about 0.9 million
cells, so it is laid out as its six units, each synthesized alone and then placed, routed and timed by the stock
OpenROAD flow on ASAP7 at the slow (WC) and fast (BC) corners, both at 2,778 ps. Every data port and the reset
input have a minimum delay of 20 ps and a maximum delay of 556 ps on the virtual port clock, which follows the
clock tree. The lane takes its index as a port, so one layout serves all 32 lanes. The control unit has 12,428
ports, more than the default die has pin positions for, so its core is at 20 % utilization with pins on metals 4
to 7. Every other setting is that of the other blocks.

Cells after layout include the clock tree, the port buffers and the hold buffers, but no filler, tap or decap
cells. Area counts those cells and the macros. Slack is in picoseconds, the worst setup slack of each layout is
at WC and the worst hold slack at BC. Equivalence is the result of ``make equiv-das``. The line generator was
laid out on the RTL of commit 9a60d83 and every other unit on that of commit e019c88, which are the current RTL
of each.

.. list-table:: ``make pnr-das`` and ``make equiv-das``, 2,778 ps at both corners
   :header-rows: 1

   * - Unit
     - Layout
     - Cells after synthesis
     - Cells after layout
     - Area (µm²)
     - Setup WC
     - Hold BC
     - DRC violations
     - Routed nets
     - Equivalence
   * - Output
     - ``cfi_das_output``
     - 988
     - 2,062
     - 697
     - +1,171
     - +9
     - 0
     - 2,175 of 2,175
     - equivalent
   * - Ingest
     - ``cfi_das_ingest``
     - 7,354
     - 16,791
     - 2,065
     - +1,155
     - +9
     - 0
     - 17,294 of 17,294
     - equivalent
   * - Summation
     - ``cfi_das_sum``
     - 13,723
     - 20,668
     - 2,640
     - +1,575
     - +10
     - 0
     - 23,473 of 23,473
     - equivalent
   * - Line generator
     - ``cfi_das_linegen``
     - 38,814
     - 60,839
     - 31,263
     - +749
     - +10
     - 0
     - 63,218 of 63,218
     - equivalent
   * - Lane
     - ``cfi_das_lane``, one of 32
     - 43,099
     - 54,323
     - 20,182
     - +1,493
     - +9
     - 0
     - 57,748 of 57,748
     - equivalent
   * - Control
     - ``cfi_das_ctrl``
     - 55,803
     - 175,455
     - 18,845
     - +693
     - +7
     - 0
     - 175,559 of 175,559
     - equivalent

Every layout has every net routed and no design-rule violation, and meets setup and hold at both corners. Hold
buffers are 18 % (lane) to 59 % (control unit) of the cells after layout, because the 50 ps clock uncertainty
applies to hold as well and the ports' minimum delays are 20 ps. The control unit's 102,687 are one or more for
each of its ports.

Gate level
----------

``make gate-das``, which ``make gate`` and ``make netcheck`` run beside the other blocks' checks, synthesizes the
block as ``make synth-das`` does and runs two testbenches on the netlist with the ASAP7 cell models and no
timing. The reset check starts every cell from X with the reset asserted, and over three resets checks that the
control outputs are low in reset and known out of it, that ``s_axis_tready_o`` and ``pready_o`` rise on the
first edge after it, that an ID read and an input beat in the first cycle after reset complete (the beat as a
stray beat), that every register reads its reset value, and that an APB write held across the release of a
reset lands with one wait state. The top-level test is ``das_smoke`` from the test list: three firings of 8
channels by 64 samples into 2 lines of 16 depth samples, checked against the model.

.. list-table:: ``make gate-das`` on the netlist of ``make synth-das``
   :header-rows: 1

   * - Check
     - Result
     - Time
   * - Reset from X
     - Pass
     - 5 s
   * - ``das_smoke`` (1,201 cycles)
     - Pass, 96 samples out, all equal to the model
     - 10 s

What was not run
----------------

The unit rows of the first table were not run again on the current RTL. The whole block is not laid out, so the
issue fan-out registers of ``cfi_das_top`` and the wiring between the units are timed only by the whole-block
synthesis, without the wires of layout.
