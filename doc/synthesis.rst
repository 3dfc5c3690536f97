Synthesis
=========

The whole block is synthesized at the ASAP7 slow corner (RVT cells, SS libraries) against ``syn/cfi.sdc``,
which sets a 2,778 ps clock with 50 ps of uncertainty and input and output delays of a fifth of the period
on every data port, on a virtual clock of the same period. The memory macros enter as Liberty cells through the
RAM wrappers. The reset input is a false path until placement has buffered its net, and that is the only
timing exception.

The figures below were measured by ``make synth-cfi`` on the release 1.1 RTL, with the s1.30 basis. They come
from the synthesis tool's own timing with its wire estimate. Hold is timed only after layout (see Layout).

.. list-table:: Totals
   :header-rows: 1

   * - Quantity
     - Value
   * - Cells
     - 246,952, of which 46,555 are registers
   * - Area
     - 172,813 µm², macros included
   * - Worst setup slack
     - +1,341 ps, ``psel_i`` to ``prdata_o`` (no failing endpoint)
   * - Macros
     - 34 fakeram7_2048x39 (corner-turn banks and post-processing buffer), 8 fakeram7_256x256 (averaging line
       buffer), 6 fakeregfile_64x64 (coefficient store, three for each of its two copies)

.. list-table:: Worst path ending in each unit
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Path
   * - Control
     - 1,504
     - ``pwrite_i`` to a counter register
   * - Ingest
     - 1,566
     - ``s_axis_tvalid_i`` to the gate counter
   * - Corner turn
     - 1,726
     - descriptor queue read pointer to the last-gate register
   * - Wall filter
     - 1,683
     - registered projection coefficient to a subtraction multiplier stage
   * - Autocorrelation
     - 1,727
     - operand register to a product stage
   * - Spatial averaging
     - 1,744
     - credit count to the metadata register of the axial stage
   * - Estimator
     - 1,713
     - reciprocal to a product stage of the arctangent
   * - Post-processing
     - 1,801
     - descriptor issue pointer to the context register
   * - AXI writer
     - 1,631
     - ``m_axi_wready_i`` to the W data register

Earlier runs of the same target missed the clock by 291 ps in the wall filter's subtraction sums and the
autocorrelation products, and then by 74 ps from the APB address to the counters. The sums were split into
short carry segments, the basis rows were registered inside the filter, and the APB address is registered
before the access phase decodes it. Neither the wider filter output nor the s1.30 basis added a failing
path, because the wider products are cut into wider or more pieces and the wider sums are split near their
middle.

Layout
======

The block is too large to be laid out whole, so ``make pnr`` lays it out unit by unit, from one flow
configuration (``syn/config.mk``) and the constraints above. Every unit of the chain is laid out at full size,
with all of its logic and memory macros. Each unit is synthesized alone and then placed, routed and timed by
the stock OpenROAD flow scripts on ASAP7. Timing is signed off on the extracted routed layout at the slow corner
(WC, SS libraries at 0.63 V and 100 °C) and at the fast corner (BC, FF libraries at 0.77 V and 25 °C), both at
2,778 ps. ``make pnr UNITS=cfi_estimator`` lays out the named units again.

The port delays are set on a virtual clock of the same period. A unit port faces a register of the
neighbouring unit on the same clock tree, so layout gives that clock the latency of the tree. Every data port
and the reset input have a minimum delay of 20 ps and a maximum delay of 556 ps. The false path from
``rst_ni`` holds only until placement has buffered the reset net. From clock tree synthesis on, the recovery
and removal checks of every reset flop are timed. It is the only timing exception. Hold is repaired with
10 ps in hand after clock tree synthesis and global routing, with no cap on the number of hold buffers, and
again with 5 ps in hand on the extracted layout after detailed routing, which alone took up to 44 ps of hold
slack at the data pins of macros.

The target fails if a routed netlist, DEF or GDS is missing, a report line is not understood, a port has no
delay or an endpoint is unconstrained, a signal net has no wire, the router or the final design-rule check
finds a violation, the reset is not timed, the macro count differs from the budget, or a setup or hold slack at
either corner is negative.

The wall filter and the control unit were laid out on the release 1.1 RTL by the layout step of ``make pnr
UNITS="cfi_wall_filter cfi_ctrl"``, and ``make equiv-cfi`` with the same units proved both routed netlists
equal to the RTL (49 s and 5 s). The other seven units were not laid out again, because their RTL has not
changed since ``make pnr`` measured their rows. Release 1.1 changes only the two units above and the package
parameters that they alone use, and the one other change since then is a simulation assertion in the shared
fifo.

Cells after layout include the clock tree, the port buffers and the hold buffers, but no filler, tap or decap
cells. Hold buffers are counted separately as well. Area counts those cells and the macros. Slack is in
picoseconds.

.. list-table:: Layout of each unit
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells after layout
     - Hold buffers
     - Area (µm²)
     - Macros
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC violations
     - Routed nets
   * - Control
     - 4,448
     - 12,080
     - 6,432
     - 2,676
     - 6
     - 870
     - 17
     - 1,190
     - 8
     - 0
     - 12,475 of 12,475
   * - Ingest
     - 2,064
     - 4,464
     - 1,631
     - 541
     - 0
     - 1,350
     - 15
     - 1,461
     - 10
     - 0
     - 4,891 of 4,891
   * - Corner turn
     - 10,150
     - 22,916
     - 10,037
     - 111,004
     - 32
     - 504
     - 12
     - 974
     - 9
     - 0
     - 24,188 of 24,188
   * - Wall filter
     - 112,998
     - 136,555
     - 21,328
     - 16,970
     - 0
     - 1,543
     - 25
     - 1,747
     - 8
     - 0
     - 144,458 of 144,458
   * - Autocorrelation
     - 47,425
     - 55,918
     - 7,715
     - 6,809
     - 0
     - 1,653
     - 20
     - 1,825
     - 9
     - 0
     - 58,418 of 58,418
   * - Spatial averaging
     - 46,251
     - 75,889
     - 24,665
     - 31,996
     - 8
     - 1,568
     - 26
     - 1,761
     - 7
     - 0
     - 78,340 of 78,340
   * - Estimator
     - 21,415
     - 32,977
     - 10,737
     - 4,098
     - 0
     - 1,501
     - 23
     - 1,798
     - 8
     - 0
     - 33,577 of 33,577
   * - Post-processing
     - 7,987
     - 13,842
     - 4,972
     - 8,427
     - 2
     - 1,495
     - 48
     - 1,771
     - 10
     - 0
     - 14,154 of 14,154
   * - AXI writer
     - 24,734
     - 36,338
     - 9,818
     - 4,811
     - 0
     - 1,530
     - 20
     - 1,767
     - 7
     - 0
     - 36,489 of 36,489

Every unit meets setup and hold at both corners, with every net routed and no design-rule violation. The
smallest setup slack, 504 ps, is on the combinational path of the corner turn from ``desc_valid_i`` to
``desc_ready_o``. There the port clock leaves at the latest arrival of the tree (459 ps) and is captured at the
earliest (232 ps). Hold at the fast corner ends near the repair margin, as expected. Hold buffers make up
from a seventh (autocorrelation) to over half (control) of the cells after layout, because the 50 ps clock
uncertainty holds for hold checks as well as for setup.

The routed netlist and DEF of each unit are ``build/pnr/<unit>/results/asap7/<unit>/base/6_final.v`` and
``6_final.def``, beside the GDS and the flow's reports in ``build/pnr/<unit>/reports``.
