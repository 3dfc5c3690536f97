# Seiad-CFI

Seiad-CFI is a color-flow Doppler processor for vascular ultrasound. It takes beamformed IQ ensembles of 4 to
32 firings on an AXI4-Stream port, removes clutter with a polynomial-regression wall filter, estimates
lag-one Kasai autocorrelation with spatial averaging, and writes one 32-bit velocity, power and variance
record per gate and beam through an AXI4 write master. It is configured over APB4 and runs one complex sample
per clock at 360 MHz on ASAP7.

```
 s_axis ─> ingest ─> corner turn ─> wall filter ─> autocorrelation ─> spatial averaging ─> estimator
             │       (2 x 32K words)     ▲                                                    │
             │                           │ basis rows                                         v
 apb <──> control ── coefficient store ──┘                                             post-processing
             ▲                                                                                │
 irq <───────┴───────────── counters, frame done ───────────────── axi writer <──────────────┘
                                                                        │
                                                                        └──> m_axi (128-bit writes)
```

## Features

- Ensembles of 4 to 32 firings, 16 to 1,024 gates and 1 to 16 beams per interleave group, up to 32,768
  samples, all set at run time.
- Regression wall filter of order 0 to 4 with a software-loaded orthonormal basis (s1.22) in two coefficient
  pages, projection coefficients in s18.16 and filtered samples in s18.12.
- Exact lag-zero and lag-one autocorrelation sums (67 bits), exact axial (1 to 15 gates) and lateral (1 to 3 lines) averaging with
  correct box borders and dropped slots treated as borders.
- Table-and-interpolation arctangent, log power and variance, defined bit for bit in the estimator chapter.
- Power, variance and velocity-power thresholds, per-line flash flagging, 4 KB-safe INCR bursts with up to
  eight outstanding.
- Shadowed configuration applied at frame boundaries, framing checks with drop counting and resynchronization,
  abort by clearing ENABLE, done and error interrupts.

## Documents

The specification is in `doc/`: `interface.rst` (ports, registers, timing of commits and races),
`architecture.rst` and one chapter per unit, `verification.rst` and `verification_numeric.rst` (test plan),
`coverage.rst`, `synthesis.rst` and `design_review.rst`. The register header for software is `sw/cfi_regs.h`.

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab`, `make formal`, `make coverage`,
`make mutants` and `make test`. `.ci/run` calls it, and it took about ten minutes on 8 cores. `make synth`
and `make pnr` run outside CI. The layout is made unit by unit, every unit at full size, from one flow
configuration (`syn/config.mk`) and one SDC (`syn/cfi.sdc`), because the whole block is over 200,000 cells.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/lint.vlt` |
| `make elab` | reads the design with synthesis semantics and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every test of `dv/tests.list` in the simulator, in parallel |
| `make formal` | SymbiYosys proofs of the corner turn (bank ownership, write ordering), the AXI writer and the control counters at small sizes |
| `make coverage` | the same tests in Verilator, line, branch and cover-point coverage of `rtl/` |
| `make mutants` | the 30 planted faults of `dv/mutants/table.tsv`, each run on a copy against its test |
| `make synth` | synthesis of the whole block at the slow corner with timing reports in `build/synth/` |
| `make pnr` | layout of each unit at both corners, then `make netcheck`: routed netlists against the RTL and the block's netlist in the simulator (outside CI) |
| `make tables` | regenerates the estimator's constant tables |
| `make cases` | regenerates the clutter cases of `dv/tests/cases` from a fixed seed |
| `make precision-study` | the bit-exact study of the filter's fraction bits over the full-band clutter cases |
| `make atan-bound` | checks the arctangent bound over every normalised 16-bit mantissa pair (about five minutes) |

The simulator, synthesis and the other team tools are named only in `tools/`, whose README lists them with
their versions.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| Throughput | a sample every cycle at every legal fixed configuration, write port unstalled | 0 stall cycles at E=16 G=512 B=4, E=32 G=1024 B=1, E=4 G=1024 B=8, E=4 G=16 B=1 with one group per frame, and random legal configurations | `make test` (`top_throughput_*`) |
| Commit stalls | once, within the bounds of the interface chapter | lowering E 32 to 4: 0 cycles (bound E_old + 6). G 1,024 to 16: 741 cycles (bound 2,192). Kl changes: 0 | `make test` (`top_commit_*`) |
| Arctangent | within 1 LSB of double-precision atan2 for every nonzero R1 | worst 1 LSB over 260,584 RTL inputs, and over every normalised 16-bit mantissa pair of the algorithm | `make test` (`unit_estimator`), `make atan-bound` |
| Clutter rejection | 99 % of gates within 0.5 dB and 2 LSB of the NumPy chain, tone anywhere in the band | 99.95 % at E=6 order 4 (2 of 4,096 gates missed, both with a mean power below the lowest power code), 100 % in the 18 other full-band cases (every order at its shortest ensemble, at E=16 and E=32, four random configurations with averaging) and the 7 passband cases. Worst 1.998 LSB and 1.42 dB | `make test` (`clutter_*`), `make precision-study` |
| Power and variance | within one code of the closed forms | worst 1 code | `make test` (`unit_estimator`) |
| Clock, synthesis | 360 MHz (2,778 ps) at the ASAP7 slow corner | setup met with a worst slack of +1,328 ps, 220,698 cells, 45,307 registers, 169,094 µm² with 34 fakeram7_2048x39, 8 fakeram7_256x256 and 4 fakeregfile_64x64 | `make synth` |
| Clock, layout | no negative setup or hold slack at the slow and fast corners, every net routed, no DRC violation | every unit laid out alone at full size: worst setup slack +504 ps (WC, corner turn), worst hold slack +6 ps (BC, wall filter), 0 DRC violations, every net routed. Per-unit figures in the synthesis chapter | `make pnr` |
| Netlists | routed netlists equal to the RTL, block netlist passes a top-level test and leaves reset known from X | all nine routed netlists proved equivalent, `top_smoke` passes on the synthesized block, every control output known after reset from an X start | `make pnr` (`make netcheck`) |
| Coverage | 90 % of lines and branches | 100 % of 1,511 lines and 566 branches after the listed exclusions (99.3 % and 98.8 % before), every cover point of the test plan hit | `make coverage` |
| Mutants | every planted fault caught, at most two waived | 29 of 30 killed, 1 waived as equivalent | `make mutants` |
| Formal | ownership, ordering, nothing lost, progress, at small sizes | corner turn: ownership proved unbounded (PDR), write ordering unbounded (k-induction, length 4). Writer: outstanding limit, 4 KB rule, buffered bursts and start latency unbounded (k-induction), burst beats and WLAST by BMC to 20 cycles, record order by BMC to 14. Control counters: saturation, step and clear unbounded | `make formal` |

## Release 1.0

The ID register reads 0xCF1D0100 (block code 0xCF1D, version 1.0). This release contains every unit of the
chain at the full parameter range, the filter at s18.16 projections and s18.12 output, which meets the
clutter-rejection target with the tone anywhere in the band, the layout of every unit at both corners with its
routed netlist proved equal to the RTL, and the proofs of the corner turn, the writer and the control counters.
Its known issues are listed below. None of them is a missing feature, a data corruption or a hang.

## Known issues

- A commit that shortens the line (lower G) stalls the input once while the old frame's last line is flushed,
  by at most 2·G_old + G_new + 128 cycles. This allowance is stated in the spatial averaging chapter and goes
  beyond the plan's commit stall budget of N_old - N_new cycles.
- The layout is signed off unit by unit, because the block is over 200,000 cells. The ports of each unit are
  timed against a virtual clock that follows the clock tree, with a fifth of the period on each side, so the
  paths between units are checked by those budgets and not on one layout of the whole block. Hold buffers are
  14 % to 46 % of each unit's cells, because the 50 ps clock uncertainty applies to hold as well. DRC is the
  router's own check, and no separate ASAP7 sign-off deck was run.
- Equivalence is proved unit by unit, so the wiring between units in `cfi_top` is checked only by the gate-level
  run of `top_smoke` on the synthesized block, which has no timing. The proofs take every power-up of the
  netlist against some power-up of the RTL after one reset cycle (the stricter reset mode gave no answer on the
  wall filter in 20 minutes), and in five units they let an unknown of the RTL, such as a read past the end of a
  fifo whose depth is not a power of two, take any value.
- The writer's burst-order and record-order proofs are bounded (20 and 14 cycles), which reaches only the first
  bursts after reset, and its progress proof bounds only the writer's own start latency, not the wait for B
  responses at the outstanding limit. The corner-turn proofs run at group sizes of 4 to 8 samples and prove the
  order of groups, not of samples within a group. Simulation assertions check every burst and record.
- The coverage run leaves out the random-start tests, because Verilator's random reset also reaches the
  testbench. Verilator and the simulator draw different random numbers from one seed, so the random tests run
  different configurations in the two.
- The coefficient window is write-only, because both read ports of the coefficient store serve the filter's two
  passes. Software cannot read the basis back.
- The testbench takes its register offsets from the RTL package, not from `sw/cfi_regs.h`. The test
  `top_register_header` compares every offset, field position and reset value of the header with the package.
- After a counter is cleared under traffic, the testbench accepts the next read of FRAMES_DONE, FLASH_LINES and
  AXI_ERRORS within a window of events that may have been counted on either side of the clear (32 cycles), and
  of the input-side counters within four events. Where the model cannot decide whether a coefficient page is
  still in use, it takes the design's PSLVERR as expected. No test has hit that window.
- A long run of dropped groups (for example a group start on every beat) slows the input, because the wall
  filter passes a dropped-slot token about every four cycles. The specification promises no rate for
  malformed input.
- The clutter cases are committed as generated files of about 16 MB in `dv/tests/cases`.
