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
- Regression wall filter of order 0 to 4 with a software-loaded orthonormal basis in two coefficient pages.
- Lag-zero and lag-one autocorrelation, exact axial (1 to 15 gates) and lateral (1 to 3 lines) averaging with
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
`make mutants` and `make test`. `.ci/run` calls it, and it took about ten minutes on 8 cores.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/lint.vlt` |
| `make elab` | reads the design with synthesis semantics and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every test of `dv/tests.list` in the simulator, in parallel |
| `make formal` | SymbiYosys proofs of corner-turn bank ownership and write ordering at a small bank size |
| `make coverage` | the same tests in Verilator, line, branch and cover-point coverage of `rtl/` |
| `make mutants` | the 30 planted faults of `dv/mutants/table.tsv`, each run on a copy against its test |
| `make synth` | synthesis of the whole block at the slow corner with timing reports in `build/synth/` |
| `make tables` | regenerates the estimator's constant tables |
| `make atan-bound` | checks the arctangent bound over every normalised 16-bit mantissa pair (about five minutes) |

The simulator, synthesis and the other team tools are named only in `tools/`, whose README lists them with
their versions.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| Throughput | a sample every cycle at every legal fixed configuration, write port unstalled | 0 stall cycles at E=16 G=512 B=4, E=32 G=1024 B=1, E=4 G=1024 B=8, E=4 G=16 B=1 with one group per frame, and random legal configurations | `make test` (`top_throughput_*`) |
| Commit stalls | once, within the bounds of the interface chapter | lowering E 32 to 4: 0 cycles (bound E_old + 6). G 1,024 to 16: 741 cycles (bound 2,192). Kl changes: 0 | `make test` (`top_commit_*`) |
| Arctangent | within 1 LSB of double-precision atan2 for every nonzero R1 | worst 1 LSB over 260,485 RTL inputs, and over every normalised 16-bit mantissa pair of the algorithm | `make test` (`unit_estimator`), `make atan-bound` |
| Clutter rejection | 99 % of gates within 0.5 dB and 2 LSB of the NumPy chain | 100 % at E=4 order 1, E=5 order 3, E=6 order 4, E=32 order 0 and three random configurations, tone in the filter's passband. Worst 0.76 LSB and 0.10 dB | `make test` (`clutter_*`) |
| Power and variance | within one code of the closed forms | worst 1 code | `make test` (`unit_estimator`) |
| Clock | 360 MHz (2,778 ps) at the ASAP7 slow corner | setup met after synthesis with a worst slack of +1,293 ps (hold not timed before layout), 196,026 cells, 40,671 registers, 165,111 µm² with 34 fakeram7_2048x39, 8 fakeram7_256x256 and 4 fakeregfile_64x64. Per-unit paths in the synthesis chapter | `make synth` |
| Coverage | 90 % of lines and branches | 100 % of 1,496 lines and 564 branches after the listed exclusions (99.9 % and 99.8 % before), every cover point of the test plan hit | `make coverage` |
| Mutants | every planted fault caught, at most two waived | 29 of 30 killed, 1 waived as equivalent | `make mutants` |
| Formal | bank ownership and write ordering | ownership proved unbounded (PDR), ordering by BMC to depth 22, at a small bank size | `make formal` |

## Known issues

- The clutter-rejection target is missed when the Doppler tone may lie anywhere in the band. At E = 4 order 1
  only 85.2 % of gates are within bounds (`clutter_e4_o1_fullband`, marked as a known failure). Where the
  filter removes the tone, a gate keeps 1 to 3 LSB of noise, and the s18.5 rounding of the filter output moves
  its phase by up to 14 LSB. A NumPy estimate of the fixed-point chain puts the misses at about 12 % for
  E = 4 order 1, 16 % for E = 6 order 4 and 2 % for E = 5 order 3. More fraction bits on the filter output
  would be needed.
- A commit that shortens the line (lower G) stalls the input once while the old frame's last line is flushed,
  by at most 2·G_old + G_new + 128 cycles. This allowance is stated in the spatial averaging chapter and goes
  beyond the stall budget of the plan.
- Layout has not been run. `make pnr` (place and route at both corners, hold timing, routed-netlist
  equivalence, the synthesized netlist's top-level test and its reset check from unknown state) is not
  written yet, and timing is known only from synthesis.
- Counter saturation is not tested, because 2^32 events cannot be reached through the ports in a test.
- The coverage run leaves out the random-start tests, because Verilator's random reset also reaches the
  testbench. Verilator and the simulator draw different random numbers from one seed, so the random tests run
  different configurations in the two.
- The coefficient window is write-only, so software cannot read the basis back.
- The testbench takes its register offsets from the RTL package, not from `sw/cfi_regs.h`. The test
  `top_register_header` compares every offset, field position and reset value of the header with the package.
- A long run of dropped groups (for example a group start on every beat) slows the input, because the wall
  filter passes a dropped-slot token about every four cycles. The specification promises no rate for
  malformed input.
- The write-ordering proof of the corner turn is bounded at 22 cycles (enough for three groups to reach the
  output), and both proofs run at group sizes of 4 to 8 samples. The unbounded ordering proof did not converge.
