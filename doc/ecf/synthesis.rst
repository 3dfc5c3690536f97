Eigenvector clutter filter synthesis
====================================

The eigenvector clutter filter is synthesized unit by unit and as a whole block at the ASAP7 slow corner
against the block's one SDC, the same as the color-flow block's: a 2,778 ps clock with 50 ps of uncertainty,
and each port timed against a virtual clock with a fifth of the period on each side. ``make synth-ecf-units``
runs synthesis on each of the eight units of ``cfi_ecf_top`` alone and prints a line of cells, area and worst
setup slack for each. The solver's figures include the reciprocal square root and the Rayleigh-Ritz unit,
which it instantiates.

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
correlation matrix by 33-bit operands, and its correlation store holds the exact upper triangle of C in flops.
The correlator's flops are the 528 exact accumulators of the upper triangle. These figures were measured on the
release 1.0 RTL, whose lanes formed twelve partial products of 11 x 31 bits each, and were not measured again
for release 1.1. Its lanes form eight, of 22 x 31 and 11 x 31 bits, and its changes to the solver, the
Rayleigh-Ritz unit, the filter, the block store and the control are timed by the whole-block synthesis and the
layouts below.

Synthesis sizes each adder to the time that its path leaves, so a unit's slack is the margin of its logic only
where even the smallest adders meet the clock. The filter forms its sums of products in carry-save form and
adds the two words in pieces of at most 25 bits, one piece a stage, and its slowest paths are the 17 x 9-bit
partial products of the projection pass.

Whole block
-----------

``make synth-ecf`` synthesizes ``cfi_ecf_top`` into one netlist at the slow corner against the same SDC, so the
paths between units are timed together with those inside them. Each of the eight units is kept as a module of
its own, as are the solver's lane and the Rayleigh-Ritz unit. Synthesis builds each kept module once, for the
port times that its places in the block leave it, so the 32 lanes, which take their index as a port, are mapped
once. The block is built for the 2,778 ps clock at high effort, under a fan-out limit of 24 and with synthesis
aiming at 78 % of the period, on four threads by default (three for the figures below). The target fails when
either slack of the table below is negative.

The first whole-block run, on the block flattened, asked synthesis for the fastest netlist rather than for one
that meets the clock. Under that goal synthesis searches for the shortest period that it can reach, builds the
design a second time at another goal and effort to compare the two, and in a flat design maps each of the 32
lanes where it stands. That run was stopped after 50 minutes in technology mapping and was not repeated. On
one lane alone the same goal took eight times as long as a build for the clock at the same effort, for twice
the cells (37,806 against 17,674). The per-unit figures above were built under that goal, which is why their
slacks lie far above zero.

.. list-table:: ``make synth-ecf``, slow corner, 2,778 ps
   :header-rows: 1

   * - Result
     - Value
   * - Cells
     - 1,592,438
   * - Flops
     - 232,314
   * - Area
     - 334,467 µm²
   * - Macros
     - 32 fakeram7_2048x39, 16 fakeregfile_64x64
   * - Worst setup slack, estimate with the buffers and wires of layout
     - +111 ps, inside a solver lane (``conj_b_q`` to ``prod_q``)
   * - Worst setup slack, netlist with ideal clocks and unbuffered nets
     - +6.9 ps, inside a solver lane (``prod_q[129]``)
   * - Run time
     - 934 s on three threads, with the builds of the modules that did not change taken from the cache
   * - Peak memory
     - 2.5 GB

Synthesis keeps each module's build in a cache under ``build/``, so a second run on the same RTL, such as the
one of ``make gate-ecf``, takes its builds from there and gives the same netlist.

The two slacks differ because synthesis sizes each path for the estimate, which counts the buffers and the
repair of layout, while the netlist timed as written drives every net from the cell that synthesis chose. An
aim of 78 % of the period has synthesis build the paths fast enough that the netlist meets the clock as
written as well, which at 96 % it did not by 357 ps, in the wide products and sums of the solver lanes, the
correlator's lanes and the filter. The solver lane is built for it. Its A operand is the or of its A register
and the correlation store's output, which is zero outside a read, in place of a select. Each real product is
reduced in full adders to a sum word and a carry word, and the complex product adds the four words. The product
of a subtraction is negated in the product stage, so the accumulator only adds, and the accumulator's
first-term and subtract selects are held once for every quarter of each part. The block store holds its port
phase in five registers, one for its control and one for each bank's address select and write enable, so no
register drives the sixteen bank macros.

.. list-table:: Worst path into each unit from outside it, ``make synth-ecf``, ideal clocks
   :header-rows: 1

   * - Into
     - From
     - Slack (ps)
   * - ``u_ctrl``
     - ``psel_i``
     - +362
   * - ``u_output``
     - ``u_filter`` (output beat)
     - +756
   * - ``u_ingest``
     - ``s_axis_tvalid_i``
     - +893
   * - ``u_filter``
     - ``u_output`` (skid buffer ready)
     - +1,580
   * - ``u_correlator``
     - ``u_solver`` (correlation store free)
     - +1,653
   * - ``u_solver``
     - ``psel_i``, through the control's start-basis grant
     - +1,660
   * - ``u_block_store``
     - ``u_solver`` (basis page)
     - +1,898
   * - ``u_corner_turn``
     - ``u_ingest`` (block accepted)
     - +2,025

Every path between units meets the clock with at least 362 ps to spare, also with unbuffered nets.

Gate level
----------

``make gate-ecf``, which ``make gate`` and ``make netcheck`` run beside the color-flow block's check,
synthesizes the block as ``make synth-ecf`` does and runs two testbenches on the netlist with the ASAP7 cell
models and no timing. The reset check starts every cell from X, holds the reset for four cycles, and checks
that no port accepts or offers a transfer in reset, that ``s_axis_tready_o`` and ``pready_o`` rise on the
first edge after it, that the other control outputs stay low and known, that every register reads its reset
value, and that a beat offered in the first cycle after reset is counted as a stray beat. The top-level test
is ``ecf_smoke``, the block's own smoke test from the test list: three blocks of 16 frames by 64 pixels with
K = 4, I = 4 and k = 2, checked by the testbench's scoreboard against the model.

.. list-table:: ``make gate-ecf``
   :header-rows: 1

   * - Check
     - Result
     - Time
   * - Reset from X
     - Pass
     - 20 s
   * - ``ecf_smoke`` (9,071 cycles)
     - Pass, 3,072 samples out, all equal to the model
     - 219 s

The checks ran on the netlist of the ``make synth-ecf`` run above, given to the script as its second word, on a
machine busy with layouts. The times include compiling the netlist.

Limits
------

The per-unit figures are those of each unit alone, and they time the paths between units only against each
unit's port budgets. ``make synth-ecf`` times those paths in one netlist.

Layout
------

``make pnr`` lays out both blocks and ``make pnr-ecf`` the eigenvector clutter filter alone, unit by unit, from
the flow configuration and constraints of the color-flow block. Each layout unit is synthesized alone, then
placed, routed and timed by the stock OpenROAD flow on ASAP7 at the slow (WC) and fast (BC) corners, both at
2,778 ps. Every data port and the reset input have a minimum delay of 20 ps and a maximum delay of 556 ps on
the virtual port clock, which follows the clock tree. The corner turn and the block store get a core twice as
wide as tall, so that their sixteen bank macros fit in one row. Every other setting is the color-flow block's.
A sub-unit is laid out with its parameters at their defaults.

The units under 40,000 cells are laid out whole. The filter, at 129,803 cells, and the Rayleigh-Ritz unit, at
293,028 cells with its angle and rotation engines and the rank rule, are laid out whole as well, and so is the
correlator. The layout script builds the correlator for the clock of the constraints, under a fan-out limit of
24 and an aim of 96 % of the period, and every other unit for the fastest netlist, because under that goal the
correlator was still in technology mapping after 27 minutes.
The solver, at 1,337,837 cells in release 1.0, is laid out as its sub-units: one lane (``cfi_ecf_sv_lane``,
which takes its lane index as a port, so one layout serves all 32), the sequencer, the tree that sums the
lanes, the reciprocal square root, the Rayleigh-Ritz unit and the correlation store (``cfi_ecf_sv_cstore``),
which is laid out whole. Its 235,861 cells took 16 minutes to synthesize and lay out on three cores, and 39 % of
its cells after layout are hold buffers, because its multiplexers read the stored entries straight from their
registers.

The figures below were measured on the release 1.1 RTL by the layout script of ``make pnr-ecf`` on three cores
(``NUM_CORES=3``) and by ``make equiv-ecf``, with ``UNITS=`` naming the units. Every unit was laid out and
proved again. The units whose RTL is that of release 1.0 (output, ingest, corner turn, sequencer, tree and
reciprocal square root) gave the same figures as then. The whole correlator was laid out later, on the same
RTL, in place of its lane of row 0. The solver lane and the correlation store were then changed for the
whole-block timing, and both were laid out and proved again on the new RTL. Cells after layout include the
clock tree, the port buffers and the hold buffers, but no filler, tap or decap cells. Area counts those cells and the
macros. Slack is in picoseconds. The worst setup slack of every layout is at WC and the worst hold slack at BC.
Equivalence is the result of ``make equiv-ecf``, the part of ``make netcheck`` that proves the routed netlists
of this block.

.. list-table:: ``make pnr-ecf`` and ``make netcheck``, 2,778 ps at both corners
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
     - ``cfi_ecf_output``, whole
     - 1,285
     - 1,751
     - 215
     - +1,579
     - +9
     - 0
     - 1,830 of 1,830
     - equivalent
   * - Ingest
     - ``cfi_ecf_ingest``, whole
     - 728
     - 1,565
     - 177
     - +1,384
     - +10
     - 0
     - 1,730 of 1,730
     - equivalent
   * - Control
     - ``cfi_ecf_ctrl``, whole
     - 3,322
     - 7,840
     - 1,772
     - +782
     - +11
     - 0
     - 8,381 of 8,381
     - equivalent
   * - Corner turn
     - ``cfi_ecf_corner_turn``, whole
     - 3,206
     - 7,469
     - 55,036
     - +750
     - +10
     - 0
     - 8,082 of 8,082
     - equivalent, unknowns free
   * - Block store
     - ``cfi_ecf_block_store``, whole
     - 5,926
     - 11,382
     - 55,555
     - +1,023
     - +7
     - 0
     - 12,052 of 12,052
     - equivalent
   * - Correlator
     - ``cfi_ecf_correlator``, whole
     - 247,074
     - 398,973
     - 52,517
     - +197
     - +8
     - 0
     - 418,892 of 418,892
     - equivalent
   * - Solver
     - ``cfi_ecf_sv_lane``, one lane
     - 31,107
     - 42,397
     - 4,889
     - +1,302
     - +8
     - 0
     - 44,795 of 44,795
     - equivalent
   * - Solver
     - ``cfi_ecf_sv_cstore``, correlation store, whole
     - 235,861
     - 430,509
     - 50,534
     - +1,019
     - +10
     - 0
     - 433,308 of 433,308
     - equivalent
   * - Solver
     - ``cfi_ecf_sv_seq``, sequencer
     - 380
     - 433
     - 49
     - +1,298
     - +10
     - 0
     - 453 of 453
     - equivalent, unknowns free
   * - Solver
     - ``cfi_ecf_sv_tree``, tree
     - 43,825
     - 55,034
     - 6,173
     - +1,619
     - +8
     - 0
     - 60,159 of 60,159
     - equivalent
   * - Solver
     - ``cfi_ecf_rsqrt``, reciprocal square root
     - 10,779
     - 11,728
     - 1,440
     - +1,573
     - +8
     - 0
     - 12,309 of 12,309
     - equivalent
   * - Solver
     - ``cfi_ecf_jacobi``, Rayleigh-Ritz unit, whole
     - 293,028
     - 377,045
     - 45,606
     - +604
     - +6
     - 0
     - 400,035 of 400,035
     - equivalent, unknowns free
   * - Filter
     - ``cfi_ecf_filter``, whole
     - 129,803
     - 158,390
     - 24,768
     - +1,007
     - +7
     - 0
     - 186,711 of 186,711
     - equivalent

Every layout has every net routed and no design-rule violation after detailed routing or in the final check,
and meets setup and hold at both corners. Every routed netlist is proved equal to the release 1.1 RTL. Hold
buffers are a large share of the cells, as in the color-flow block, because the 50 ps clock uncertainty applies
to hold checks as well.

What the layouts leave unchecked
--------------------------------

Layout and equivalence of a sub-unit say nothing of the logic around it. The following is timed only by the
synthesis of its unit alone (``make synth-ecf-units``), with the synthesis tool's wire estimate and no
placement, and no routed netlist of it is proved equal to the RTL:

- The solver's own logic: block start, exponent and normalized trace, the warm-valid flag and start rows, the
  operation pipeline and operand broadcast, the column exponents and rounding shifts, the floor on the squared
  norm, the entries of H, the basis rows and the publication of pages. The wiring between the sequencer, the
  correlation store, the 32 lanes, the tree, the reciprocal square root and the Rayleigh-Ritz unit is not laid
  out, so the fan-out of the broadcast operands to 32 lanes is timed without wires. The solver whole is out of
  reach of this machine (its sub-units alone are about 2 million cells after layout). A trial layout of its own
  logic, 24,669 cells, with the lane, the tree, the reciprocal square root, the Rayleigh-Ritz unit and the
  correlation store as hard blocks, placed but missed setup by 7,352 ps at placement, on the sequencer's
  selection of one lane's vector row from all 32 lanes into the broadcast operand, which crosses the die in one
  cycle. It was stopped in clock tree synthesis and is not part of ``make pnr``.
- The paths between units, in both blocks, are timed only against each unit's port budgets.

Equivalence
-----------

``make netcheck`` proves the routed netlist of every layout equal to the RTL of its unit or sub-unit, with the
memory macros compared at their pins, and then runs the gate-level checks of both blocks. The proofs take
registers as free, with no pairing of registers between netlist and RTL, and start after one cycle of reset:
every power-up of the netlist must then act as some power-up of the RTL. This is weaker than a proof from
equal start states. It is needed because the datapath registers of this block have no reset, and synthesis
may give such a register a fixed start value. Where the RTL itself leaves a value unknown, the proof lets
that value take any value in the netlist. This holds in three layouts: the corner turn, whose six-entry
output queue can read past its last entry, and the solver's sequencer and the Rayleigh-Ritz unit's rank rule,
whose unique case statements give an unknown value in unused state codes. No reachable state reads past the
queue or holds an unused state code, but the proofs do not show that.
