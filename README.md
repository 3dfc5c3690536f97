# Seiad-CFI

Seiad-CFI is an IP repository of ultrasound Doppler processing blocks in SystemVerilog for ASAP7 at one
360 MHz clock. Each block has its own top, ports, registers, register header, specification chapters, tests
and sign-off, and the blocks share only the library modules in `rtl/` (fifo, skid buffer, RAM wrappers and
assertion macros).

| block | top | file list | specification | register header |
| --- | --- | --- | --- | --- |
| Color-flow processor, release 1.1 | `cfi_top` | `rtl/cfi.f` | `doc/*.rst` | `sw/cfi_regs.h` |
| Eigenvector clutter filter, release 1.1 | `cfi_ecf_top` | `rtl/ecf.f` | `doc/ecf/*.rst` | `sw/cfi_ecf_regs.h` |
| Delay-and-sum beamformer, version 0.1 (before release) | `cfi_das_top` | `rtl/das.f` | `doc/das/*.rst` | `sw/cfi_das_regs.h` |

# Color-flow processor

The color-flow processor is a color-flow Doppler processor for vascular ultrasound. It takes beamformed IQ
ensembles of 4 to 32 firings on an AXI4-Stream port, removes clutter with a polynomial-regression wall filter,
estimates lag-one Kasai autocorrelation with spatial averaging, and writes one 32-bit velocity, power and
variance record per gate and beam through an AXI4 write master. It is configured over APB4 and runs one complex
sample per clock at 360 MHz on ASAP7.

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
- Regression wall filter of order 0 to 4 with a software-loaded orthonormal basis (s1.30) in two coefficient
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

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| Throughput | a sample every cycle at every legal fixed configuration, write port unstalled | 0 stall cycles at E=16 G=512 B=4, E=32 G=1024 B=1, E=4 G=1024 B=8, E=4 G=16 B=1 with one group per frame, and random legal configurations | `make test` (`top_throughput_*`) |
| Commit stalls | one or more stalls, adding up to at most the sum of the rows of the interface chapter that apply | lowering E 32 to 4: 0 cycles (bound E_old + 6). G 1,024 to 16: 741 cycles (bound 2,192). Kl changes: 0. E 21 to 4 with N 5,376 to 640: 4,750 cycles in all (sum of the two rows 4,763). G 1,024 to 16 with N 16,384 to 128: 18,037 cycles in all (sum 18,448) | `make test` (`top_commit_*`, the last two in `top_commit_e_and_n` and `top_commit_g_and_n`) |
| Arctangent | within 1 LSB of double-precision atan2 for every nonzero R1 | worst 1 LSB over 260,584 RTL inputs, and over every normalised 16-bit mantissa pair of the algorithm | `make test` (`unit_estimator`), `make atan-bound` |
| Clutter rejection | 99 % of gates within 0.5 dB and 2 LSB of the double-precision NumPy chain on the orthonormal basis, tone anywhere in the band | lowest 99.56 % (`clutter_e6_o4_lowtone_s1`, 18 of 4,096 gates missed) over 6 cases with tones of 0 to 20 LSB, 99.95 % at E=6 order 4 and 99.98 % at E=16 order 4 in the 19 full-band cases (the other 17 at 100 %), 100 % in the 7 passband cases. The misses are gates below the lowest power code, ensembles exactly in the basis span, and two gates of small lag-one correlation (see the numeric verification chapter) | `make test` (`clutter_*`), `make precision-study` |
| Power and variance | within one code of the closed forms | worst 1 code | `make test` (`unit_estimator`) |
| Clock, synthesis | 360 MHz (2,778 ps) at the ASAP7 slow corner | setup met with a worst slack of +1,341 ps on the release 1.1 RTL, 246,952 cells, 46,555 registers, 172,813 µm² with 34 fakeram7_2048x39, 8 fakeram7_256x256 and 6 fakeregfile_64x64 | `make synth-cfi` |
| Clock, layout | no negative setup or hold slack at the slow and fast corners, every net routed, no DRC violation | every unit laid out alone at full size: worst setup slack +504 ps (WC, corner turn), worst hold slack +7 ps (BC, spatial averaging and AXI writer), 0 DRC violations, every net routed. The wall filter (+1,543 ps WC setup, +8 ps BC hold) and the control unit (+870 ps, +8 ps) were laid out again on the release 1.1 RTL. The other seven units were not, because their RTL has not changed. Per-unit figures in the synthesis chapter | `make pnr` (`UNITS="cfi_wall_filter cfi_ctrl"` for release 1.1) |
| Netlists | routed netlists equal to the RTL, block netlist passes a top-level test and leaves reset known from X | all nine routed netlists proved equivalent, the wall filter and the control unit again on the release 1.1 RTL. On the release 1.1 block netlist, `top_smoke` passes with its 512 records equal to the model, and every control output is known after reset from an X start, with the ID reading 0xCF1D0101 | `make equiv-cfi`, `make gate-cfi` |
| Coverage | 90 % of lines and branches | 100 % of 1,511 lines and 566 branches after the listed exclusions (99.3 % and 98.8 % before), every cover point of the test plan hit | `make coverage` |
| Mutants | every planted fault caught, at most two waived | 29 of 30 killed, 1 waived as equivalent | `make mutants` |
| Formal | ownership, ordering, nothing lost, progress, at small sizes | corner turn: ownership proved unbounded (PDR), write ordering unbounded (k-induction, length 4). Writer: outstanding limit, 4 KB rule, buffered bursts and start latency unbounded (k-induction), burst beats and WLAST by BMC to 20 cycles, record order by BMC to 14. Control counters: saturation, step and clear unbounded | `make formal` |

## Release 1.1

The ID register reads 0xCF1D0101 (block code 0xCF1D, version 1.1). This release contains every unit of the
chain at the full parameter range, the filter at s18.16 projections and s18.12 output, the layout of every unit
at both corners with its routed netlist proved equal to the RTL, and the proofs of the corner turn, the writer
and the control counters. Release 1.1 changes the following.

- The basis is held in s1.30, the whole 32-bit APB data word, instead of s1.22, and the projection and
  subtraction round at the matching points. Software must write each coefficient as an s1.30 word. The
  clutter-rejection target is met against a double-precision chain that filters with the orthonormal basis
  itself, on which the 24-bit basis let clutter through at about 2^-23 of its amplitude.
- The coefficient store's two copies are 64 x 160 bits, in three regfile macros each. The wall filter and the
  control unit are laid out again and proved equal to the release 1.1 RTL. The other seven units are
  unchanged and keep their release 1.0 layouts and proofs.
- The interface chapter bounds the commit stalls by the sum of the rows that apply and the counter latency by
  8 cycles, and states a beat that completes a frame on the edge that clears ENABLE, a request pending at
  that edge and the active set after reset.

Its known issues are listed below. None of them is a missing feature, a data corruption or a hang.

## Known issues

- A commit that shortens the line (lower G) stalls the input while the old frame's last line is flushed, by at
  most 2·G_old + G_new + 128 cycles in total. This allowance is stated in the spatial averaging chapter and goes
  beyond the plan's commit stall budget of N_old - N_new cycles.
- The layout is signed off unit by unit, because the block is over 200,000 cells. The ports of each unit are
  timed against a virtual clock that follows the clock tree, with a fifth of the period on each side, so the
  paths between units are checked by those budgets and not on one layout of the whole block. Hold buffers are
  14 % to 53 % of each unit's cells, because the 50 ps clock uncertainty applies to hold as well. DRC is the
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
- The clutter cases are committed as generated files of about 18 MB in `dv/tests/cases`.

# Eigenvector clutter filter

The eigenvector clutter filter removes tissue clutter from plane-wave ultrafast Doppler data. It takes blocks
of N compounded frames of P pixels on an AXI4-Stream port, sums the block's N x N temporal correlation matrix,
finds its K dominant eigenvectors by subspace iteration with a Rayleigh-Ritz step, and sends every pixel's
slow-time ensemble with the first k of them projected out on an AXI4-Stream master. It is configured and
loaded with its start basis over APB4 and runs one complex sample per clock at 360 MHz on ASAP7.

```
 s_axis ──> ingest ──> corner turn ──> correlator ──────────> block store ──> filter ──> output ──> m_axis
             │          (2 x 16K words)     │ C columns          ▲  (32K)       ▲
             │                              v                    │ publish      │ basis pages
             │                        eigen solver ──────────────┴──────────────┘
             │                        (32 lanes, Gram-Schmidt, Jacobi, rank)
             │                              ▲ start basis   │ status
 apb <──> control ──────────────────────────┘               │
 irq <───────┘ <───────── counters, done ───────────────────┘
```

## Features

- Blocks of 8 to 32 frames of 64 to 2,048 pixels, up to 16,384 samples, 2 to 8 iterated vectors (at most
  N - 2) and 1 to 16 iterations, all set at run time and applied at a block start.
- Exact correlation sums (44-bit parts, 46-bit trace) handed to the solver column by column during the block's
  own last pixel, so a block with nothing after it is still solved.
- Subspace iteration on 32 complex multiply-accumulate lanes with two passes of classical Gram-Schmidt per
  column, a reciprocal square root by table and Newton step, a floor that zeroes rank-deficient columns, and a
  Rayleigh-Ritz step by m + 3 cyclic Jacobi sweeps on the K x K matrix (m = K/2 rounded up), with the Ritz
  vectors sorted by Ritz value. The correlation matrix is block-normalized to 31-bit parts and the basis is published in s1.26.
- Fixed rank, or adaptive rank on λ_j ≥ τ·trace(C) clamped to k_min..k_max, never above K - 2, and rank 0
  for an all-zero block.
- Two start-basis pages loaded by software (readable back), or a warm start from the previous block's result
  guarded by a warm-valid flag.
- Projection filter at one sample per cycle, bubble-free across pixels and blocks, output gain of 0 to 15 bits
  with rounding, saturation and counting.
- Framing checks with drop counting and resynchronization, stray-beat counting, shadowed configuration,
  done, stop and error interrupts, and the last block's rank and Ritz values in registers.

## Documents

The specification is in `doc/ecf/`: `interface.rst` (ports, registers, framing, commits and races),
`architecture.rst`, one chapter per unit (`ingest.rst`, `corner_turn.rst`, `correlator.rst`,
`block_store.rst`, `solver.rst`, `ritz.rst`, `filter.rst`, `output.rst`, `control.rst`), `verification.rst`,
`verification_numeric.rst`, `synthesis.rst` and `design_review.rst`. The register header for software is
`sw/cfi_ecf_regs.h`.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| Throughput | a sample every cycle for back-to-back blocks with T(N, K, I) ≤ P·N, output unstalled | 0 stall cycles at N=32 P=512 K=8 I=8, N=8 P=2048, five more fixed and three random configurations, and at T = P·N exactly (N=16 P=112 K=6 I=1 and N=8 P=170 K=4 I=3). The input ready is checked high within every block in every test. Smaller blocks stall exactly T - P·N a block in the steady state, as stated | `make test` (`ecf_throughput_*`) |
| Solve time | T(32, 8, 8) ≤ 8,192 cycles | 7,968 cycles, equal to the formula of the eigen solver chapter, and 314 at N=8 K=2 I=1 | `make test` (`ecf_solver_unit`, `ecf_throughput_*`) |
| Rayleigh-Ritz step | every solve at the rounding-level bound of the Rayleigh-Ritz chapter | worst 0.055 of the bound over the 158 matrices of the unit bench's vector file and its random matrices, and 0.077 over 4,901 random matrices of seven kinds at K = 2 to 8 in the bit-exact study | `make test` (`ecf_jacobi_unit*`), `make ecf-jacobi-study` |
| Latency | within S + T + N + 64 cycles of the block's last input beat | 24,417 cycles at N=32 P=512 K=8 I=8 (bound 24,448), 867 at N=8 P=64 K=2 I=1 (bound 898), 11,281 at N=16 P=512 K=6 I=4 (bound 11,312) | `make test` (`ecf_latency_*`) |
| Accuracy, same algorithm | 99 % of pixels within 0.5 dB and 2 LSB of phase of the double-precision chain | lowest case 99.61 % (`ecf_n24_k7_fixed_warm`), the 11 other cases 99.72 % to 100 %, over 12 cases of at least 4,096 pixels at N = 8 to 32, K = 2 to 8, fixed and adaptive rank, loaded and warm start | `make test` (`ecf_exact_*`, `ecf_n*`, `ecf_random*`), `make ecf-precision-study` |
| Accuracy, exact filter | 99 % of pixels within 1 dB of numpy.linalg.eigh at the same rank, I = 4 | 100 % in both cases (N=32 K=8 k=6 with rank-8 clutter, N=8 K=6 k=4 with rank-6 clutter), worst 0.005 dB | `make test` (`ecf_exact_*`) |
| Clock, synthesis | 360 MHz (2,778 ps) at the ASAP7 slow corner, whole block | met as written, with ideal clocks and unbuffered nets, by +6.9 ps, and by synthesis's estimate of layout by +111 ps, both inside a solver lane. 1,592,438 cells, 232,314 flops, 334,467 µm² with 32 fakeram7_2048x39 and 16 fakeregfile_64x64. Every path between units met (worst +362 ps) | `make synth-ecf` |
| Clock, layout | no negative setup or hold slack at the slow and fast corners, every net routed, no DRC violation | every layout meets setup and hold at WC and BC with every net routed and 0 DRC violations, worst setup slack +197 ps (correlator) and worst hold slack +6.0 ps (Rayleigh-Ritz unit). Laid out whole: output, ingest, control, corner turn, block store, correlator (398,973 cells after layout), filter and the Rayleigh-Ritz unit. In parts: the solver as one lane, its correlation store (430,509 cells after layout), sequencer, tree and reciprocal square root. The correlator, the solver lane and the correlation store were laid out on the current RTL, the other units on the release 1.1 RTL, which is theirs. Per-unit figures in the synthesis chapter | `make pnr-ecf` |
| Netlists | routed netlists equal to the RTL, block netlist passes a top-level test and leaves reset known from X | All 13 routed netlists proved equal to their RTL. The netlist of `make synth-ecf` passes `ecf_smoke` with 3,072 samples equal to the model, and every control output is known after reset from an X start | `make netcheck` (`make equiv-ecf`, `make gate-ecf`) |
| Coverage | 90 % of lines and branches | 99.3 % of 2,088 lines and 98.5 % of 819 branches after the listed exclusions (95.9 % and 96.1 % before), every cover point of the test plan hit, 41 of the 42 cover properties of the RTL reached, on the release 1.0 RTL (not run again; release 1.1 removes the unreached one) | `make coverage` |
| Mutants | every planted fault caught, at most two waived | 28 of 30 killed, 2 waived, every row run on the release 1.1 RTL | `make mutants` |
| Formal | bank ownership, ordering and the block store's nothing-lost property at small sizes | Corner turn and ingest: bank ownership unbounded (PDR), block and sample order within each block, nothing lost or added, unbounded (k-induction), sample data order also by BMC to 24 cycles. Block store: nothing lost, duplicated or reordered, and nothing released before publication, unbounded (k-induction). Control and ingest: the four counters (saturate, step, clear on write, a clear meeting an event) and the start-page rule with its three races, unbounded (k-induction). On release 1.1 the block store's and the control's proofs were run again and pass, and the corner turn's RTL is unchanged | `make formal` |

## Release 1.1

The ID register reads 0xECF00101 (block code 0xECF0, version 1.1). The release contains every unit of release
1.0 at the full parameter range, its results are bit for bit those of release 1.0, and T(32, 8, 8) is still
7,968 cycles. Release 1.1 changes the following.

- Each solver lane ors its A operand with the correlation store's output, which is zero outside a read, in
  place of a select, reduces each real product in full adders to a sum word and a carry word, negates the
  product of a subtraction in the product stage so that its accumulator only adds, and holds its operand,
  conjugate, subtract and first-term selects in several copies.
- The block store holds its port phase in five registers, one for its control and one for each bank's address
  select and write enable, so that no register drives the sixteen bank macros.
- The Rayleigh-Ritz unit's angle engine takes its half-angle products as two partial products, added in the
  rounding stage.
- The filter's passes compare the rank in four states, and the Rayleigh-Ritz unit counts its zero columns in
  four states, so that no unknown reaches a two-state value. The lint of synthesis gives no warning that an
  unknown may pass an operator.
- The block store's cover property of a basis published before its block's last sample is stored is removed,
  and the reason that this cannot happen is written in its place.
- The whole-block synthesis runs under a fan-out limit of 24 and aims at 78 % of the period, and `make
  synth-ecf` fails on a miss by the estimate of layout as well as on one as written. Both are met.
- The correlator and the solver's correlation store are laid out whole and proved equal to their RTL, and
  the solver lane and the Rayleigh-Ritz unit are laid out again on their current RTL. Every other unit is
  laid out and proved again, with new figures for the block store, the control and the filter, whose RTL
  changed.
- One planted fault whose line was rewritten left the table, and the one drawn in its place is waived.

Its known issues are listed below. None of them is a missing feature, a data corruption or a hang.

## Known issues

- The layout is signed off by unit and sub-unit, because the whole block is about 1.6 million cells. The
  correlator is laid out whole and the solver as one lane, its correlation store, its sequencer, its tree, the
  reciprocal square root and the Rayleigh-Ritz unit. The solver's own logic (24,669 cells: operand broadcast,
  exponents, shifts, the entries of H and the basis rows), the wiring between its sub-units and the paths
  between units are timed only by synthesis. The solver does not fit this machine's memory whole, and a trial
  layout of its own logic with the sub-units as hard blocks missed setup by 7,352 ps at placement, on the
  selection of one lane's vector row from all 32 lanes into the broadcast operand, which would need another
  pipeline stage. Three of the proofs let an unknown of the RTL take any value (the corner turn's six-entry
  queue, and `unique case` in the sequencer and the rank rule). Every proof starts after one reset cycle with
  the registers free.
- The whole-block synthesis meets the clock as written by only 6.9 ps, in a solver lane's product stage. It
  aims at 78 % of the period to get there, and has 8 % more cells than the netlist built at 96 % before the
  solver lane was rebuilt for it.
- The line and branch coverage build of the solver bench takes about 20 minutes in Verilator on a busy
  machine (`make coverage-ecf`, in `.ci/run`), because each of the 32 solver lanes' four full-adder reductions
  is written out bit by bit.
- The accuracy target is met with a thin margin. The lowest case has 99.61 % of its pixels within bounds, and
  the misses are pixels whose output is mostly noise because the blood was removed with the clutter.
- The testbench accepts counters and status bits within 8 cycles of their port event. Publication is not seen
  at the ports, so the model leaves a complete block's start page and the warm-start decision open between the
  block's earliest publication and its first output beat.
- The control's proof takes the start-basis store with free read data, the release race has no cover trace
  (a legal block needs at least 512 beats), and a start-basis write on the edge after a write that clears
  ENABLE cannot be made from one APB master. The corner turn's unbounded order proof assumes the properties
  that its bank-ownership proof proves. The counters never reach 0xFFFFFFFF in simulation, only in the proof.
- Outside the steady state of a fixed configuration, the input ready is checked only through the stall bounds,
  and the steady state is taken to begin after the first block that stalls, which the runs show but nothing
  proves.
- The reshape tests (`ecf_commit_reshape_*`) check the longest input stall of a commit against
  P_old·N_old + T(N_old, K_old, I_old), not the sum of its stalls, which is what the interface chapter bounds.
- The random reset tests put at least one round of traffic between resets, and no illegal request is decided
  on the edge of a block start.
- One run of `ecf_illegal_3` in a Verilator coverage build of an earlier revision, before the filter's
  carry-save rework, gave one output sample 1 LSB off the model. The same commit built again without coverage
  passed, the test has passed in every run since, and the cause was not found.
- The corner-turn proofs run at frame and block shapes of 12 samples or fewer, and the block-store proof at 8
  samples with registers started at zero.
- At an output gain of 0 the testbench's orthogonality check is loose, because the output rounding allows
  about 0.7·Σ|v| LSB.
- The lint of synthesis warns that the corner turn's six-entry queue, a library fifo, could read past its end,
  because its 3-bit pointers could count past 5. The fifo asserts in every test that its pointers stay below
  its depth, and the corner turn's order proof proves it.
- The solver bench's vector file does not tell the Jacobi sweep count apart, so only the Rayleigh-Ritz bench
  checks it. Five constant functions of the Rayleigh-Ritz unit and one of the filter are excluded from
  coverage, because Verilator counts no line of a function that runs only at elaboration.
- Two planted faults are waived: e24, the solver's warm-use reset value, as equivalent, and e31, which lies in
  the corner turn's formal-only properties that the simulator does not build (its order proof fails under it).
- The accuracy cases are committed as generated files of about 4.2 MB in `dv/ecf/tests/cases`.
# Delay-and-sum beamformer

The delay-and-sum beamformer forms up to 16 receive lines per firing from the baseband IQ records of up to 64
channels, with dynamic receive focusing and dynamic apodization. For every channel, line and depth sample it
computes the read position from the geometry (exact squares and a square root rounded to nearest), linearly
interpolates the channel's record there, rotates the sample by the demodulation phase with a CORDIC and weights
it by a window measured along the array. Each of 32 lanes owns two channels, and one channel slot is issued a
cycle. The output stream has the order and TUSER meaning of the color-flow processor's input, so the two blocks
can be chained. It is configured over APB4, and meets 360 MHz at the ASAP7 slow corner in its whole-block
synthesis and in the layout of each unit. Its ID register reads 0xDA500001
(version 0.1): the block is feature-complete and tested, and its release follows sign-off.

```
                       write bus, delayed to the read latency
 s_axis ──> ingest ────────────────────────────────────────┐
 (4 channels │ descriptors, half handover                   v
  a beat)    v                                        32 lanes, 2 channels each:
          line generator ──> issue fan-out ──────────> channel buffers (two halves), read position,
          (line table pages,                           interpolation, CORDIC rotation, apodization
           stepping, 1/h)  <──── credits ────┐                     │
             ▲                               │                     v
 apb <──> control ── positions, windows ─────┼──────────> summation (adder tree, slot pairs, gain, shift)
 irq <───────┘ <──── counters, done ─────── output queue <──────────┘
                                               └──> m_axis
```

## Features

- 4 to 64 channels (a multiple of 4) of 64 to 2,048 samples, 1 to 16 lines of 16 to 2,048 depth samples a
  firing, ρ = f_d/f_s from 0 to 4, all set at run time and applied at a firing start.
- Focal point, transmit time, reference phase, aperture centre and range of every line stepped in depth from a
  512-entry line table, so flat (straight and steered), phased and convex geometries are covered.
- Read position within 2^-17 samples of the exact value, phase kept to 2^-20 cycle, an 18-iteration CORDIC
  whose gain is removed once after the sum.
- Aperture half-width max(α·r, h_min) with its reciprocal by table, Newton step and exact correction, and a
  33-entry window with interpolation. A masked channel, a channel at or above C, one outside the aperture or
  outside its record contributes exactly zero.
- Two geometry pages (channel positions, windows, line tables) with refused writes while a page is in use.
- Half handover and output credits that cost no cycle, so the input never stalls while R = M·N_out·P ≤ W =
  C·N_in/4, and stalls exactly R - W a firing otherwise.
- Framing checks with drop counting and resynchronization, stray-beat counting, shadowed configuration with
  refused illegal commits, saturation counting, done, stop and error interrupts.

## Documents

The specification is in `doc/das/`: `interface.rst` (ports, registers, the arithmetic bit for bit, framing,
commits, pages and races), `architecture.rst`, one chapter per unit (`control.rst`, `ingest.rst`,
`linegen.rst`, `lane.rst`, `summation.rst`, `output.rst`), `verification.rst`, `verification_numeric.rst`,
`synthesis.rst` and `design_review.rst`. The register header for software is `sw/cfi_das_regs.h`.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| Throughput, R ≤ W | no input stall with the output unstalled, for every legal configuration with R ≤ W | 0 stall cycles at C=64 N_in=2,048 M=16 N_out=1,024 (R = W = 32,768, P = 2), C=32 N_in=2,048 M=16 N_out=1,024 (R = W, P = 1), three more sets at R = W, three at R < W (C=4 N_in=64 M=1 N_out=16 among them) and seven random legal sets, with the input ready checked high on every edge, and output samples exactly P cycles apart within every firing | `make test` (`das_throughput_*`, `das_finding3_*`, `das_finding5_*`) |
| Throughput, R > W | a stall of exactly R - W a firing in the steady state | exactly 4 cycles a firing at R = W + 4 with P = 1 and P = 2, and 2,231 and 3,181 in two random sets. A commit that lowered W below the previous R stalled once by exactly R_old - W_new | `make test` (`das_finding3_over_by_4*`, `das_throughput_random_stall*`, `das_throughput_reshape`) |
| Latency | first output sample within 128 cycles of the firing's last beat, reader idle | 53 to 54 cycles at C = 4 to 64 | `make test` (`das_latency_*`) |
| Accuracy | error power 60 dB below the double-precision output on every test firing, ρ to 4, four geometries | -70.8 dB to -80.4 dB over the 12 channel-data cases (C = 16, 32, 64, M = 1, 4, 16, ρ = 0.25 to 4, flat straight and steered, phased 45° and convex 30°, one convex case with aperture edges exactly on elements under a Hamming window), and -65.9 dB at worst over the study's 360 firings. All 12 isolated point targets peak at the double-precision line and depth, and no depth sample of the phased and convex lines is blank | `make test` (`das_accuracy_*`, `das_finding1_*`, `das_finding4_*`), `make das-precision-study` |
| Read position | within 2^-16 samples of the double-precision delay | worst 7.6·10⁻⁶ samples over about 12,000 outputs of two lanes per run, every zero case exactly zero | `make test` (`das_lane_unit*`) |
| Bit-exact model | every output sample equal to the model on every test | every sample of every test, and every color-flow record of the chained tests equal to the color-flow model fed with the beamformer model's output | `make test` |
| Clock, synthesis | 360 MHz (2,778 ps) at the ASAP7 slow corner, whole block | met as written, with ideal clocks and unbuffered nets, by +93 ps (line generator), and by synthesis's estimate of layout by +232 ps. 905,683 cells, 200,011 flops, 589,512 µm² with 128 fakeram7_2048x39, 8 fakeram7_256x256 and 8 fakeregfile_64x64. Every path between units met as written (worst +171 ps, into the control unit) | `make synth-das` |
| Clock, synthesis of each unit | 2,778 ps at the slow corner for each unit alone | every unit meets: control +1,271 ps (55,803 cells), ingest +1,373 ps, line generator +1,528 ps, lane +1,543 ps (42,151 cells and 4 fakeram7_2048x39 each, 32 lanes), summation +1,707 ps, output +1,538 ps, on the RTL before the lane took its index as a port and the line generator's products were split (not run again) | `make synth-das-units` |
| Clock, layout | no negative setup or hold slack at the slow and fast corners, every net routed, no DRC violation | every unit laid out alone at full size meets setup and hold at WC and BC with every net routed and 0 DRC violations: worst setup slack +693 ps and worst hold slack +6.5 ps (both the control unit, 175,455 cells after layout). One lane layout serves all 32. Per-unit figures in the synthesis chapter | `make pnr-das` |
| Netlists | routed netlists equal to the RTL, block netlist passes a top-level test and leaves reset known from X | all six routed netlists proved equal to their RTL. The netlist of `make synth-das` passes `das_smoke` with its 96 samples equal to the model, and every control output is known after reset from an X start | `make equiv-das`, `make gate-das` |
| Coverage | 90 % of lines and branches, the test plan's cover points | 99.6 % of 1,029 lines and 98.4 % of 310 branches after the listed exclusions (99.5 % and 98.5 % before), all 121 bins of the test plan's cover points hit, and the 32 cover properties of the RTL reached | `make coverage` (`make coverage-das`) |
| Mutants | every planted fault caught, at most two waived | 29 of 30 killed, 1 waived as equivalent (d04, proved by eqy) | `make mutants` (`make mutants-das`) |
| Formal | half ownership at the buffer ports, output order, nothing lost or duplicated between issue and output, the counters | control: the four counters and the page-write refusal, unbounded (k-induction). Summation and output: order, nothing lost, added or reordered, queue never overflows, unbounded (k-induction, depth 24), and progress by BMC to 40 cycles. Ingest and line generator: half ownership and the write bus timing by BMC to 36 cycles at small sizes | `make formal` (`formal-das_ctrl`, `formal-das_order`, `formal-das_halves`) |

## Known issues

- The block is laid out unit by unit, because it is about 0.9 million cells. The issue fan-out registers of
  `cfi_das_top` and the wiring between the units (the issue fan-out and the write bus to 32 lanes, the
  geometry pages read by every lane, the lane outputs into the adder tree) are timed only by the whole-block
  synthesis, without the wires of layout. Hold buffers are 59 % of the control unit's cells after layout, one
  or more for each of its 12,428 ports.
- The whole-block synthesis aims at 80 % of the period, because at 96 % the netlist as written missed by up to
  396 ps. The per-unit synthesis figures are of the RTL before the lane took its index as a port and the line
  generator's products were split for that run, and were not measured again.
- The read position is within 2^-17 samples of the exact delay of the focal point and transmit time that the
  lane receives, which are rounded to 2^-16 samples when they are stepped. Against the exactly stepped values
  of the line table it is within 1.2·2^-16 samples (`make das-precision-study`). The accuracy target is met
  with these errors included.
- The lane, the summation and the line generator have far more slack than the clock needs (every unit above
  +1,200 ps), so their pipelines could be shorter, and the datapath registers have no clock enables.
- The half ownership proof is bounded (36 cycles from reset, four small firing shapes, the line table and
  line-state macros cut free). An unbounded PDR run on the same harness had not finished after 15 minutes.
- Counters never reach saturation in simulation, only in the control unit's proof.
- Accuracy is measured on one firing per channel-data case. The random and extreme tests check bit-exact
  agreement with the model only.
- The lane bench drives the lane at its ports, not through the ingest's beat order. The chained tests run one
  fixed geometry each, and the color-flow side sees a memory that is always ready.
- Race cover bins of the testbench are sampled when a test arranges the race, not when the edges are seen to
  meet. The throughput tests at R ≤ W send three firings each.
- The two planted faults in the reciprocal's correction (d20, d25) are caught only by the apodization tests,
  because the random tests saturate many samples.
- One planted fault (d04, the lane's reset value of a register that feeds only an assertion) is waived as
  equivalent. Its eqy configuration is not committed.
- Three of the control unit's planted faults (d01, d07, d13) fall in the unit's own check logic, which is built
  for simulation and proofs only, because the draw script skips only regions guarded by `ifndef SYNTHESIS`.
  The checks' assertions catch them, so they measure those checks rather than the tests. The table keeps them,
  as its rules require.
- The branch of a counter that saturates is reached only in the control unit's proof, never in simulation.
- The random edge-grid runs place channels exactly on the aperture edge (D = H) but never one LSB either side.
  Those neighbours are reached only by `das_apod_edge_tie` and the lane bench. The double-precision beamformer
  takes h without the clamp to 2^27 - 1 units of 2^-16 samples, which the Geometry section does not state.

# Building and testing

The test command is `make ci`, which runs `make lint` and `make elab`, then `make formal`, `make coverage` and
`make mutants` side by side, each with its own build folder and a share of the cores, and `make test` last,
over the three blocks. `.ci/run` calls it, and it took 69 minutes on 8 cores (`bash .ci/run` from a clean
clone with an empty HOME, 306 tests, 61 of those minutes in the clutter filter's coverage), with synthesis and
layout runs sharing the machine. `make synth`, `make synth-ecf-units`, `make synth-das-units`, `make pnr` and
`make netcheck` run outside CI. Each block is over 40,000 cells, so each is
laid out unit by unit from one flow configuration (`syn/config.mk`) and one SDC (`syn/cfi.sdc`), every unit at
full size: every color-flow and beamformer unit whole, and the eigenvector clutter filter's units whole except
the solver, which is laid out as its sub-units, as its known issues say. `make pnr` lays out two units at a
time on four cores each (`PNR_JOBS` and `NUM_CORES` change that).

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each block's build, waivers in `rtl/lint.vlt` |
| `make elab` | reads each block with synthesis semantics and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every test of `dv/tests.list`, `dv/ecf/tests.list` and `dv/das/tests.list` in the simulator, in parallel |
| `make formal` | SymbiYosys proofs at small sizes, one target a proof (`make formal-NAME`): the color-flow corner turn, AXI writer and control counters, and the filter's corner turn with its ingest, its control with its ingest, and its block store, and the beamformer's control, its ingest with its line generator, and its summation with its output |
| `make coverage` | the same tests in Verilator, line, branch and cover-point coverage of each block's `rtl/` files (`make coverage-cfi`, `make coverage-ecf`, `make coverage-das`) |
| `make mutants` | the 30 planted faults of each of `dv/mutants/table.tsv`, `dv/ecf/mutants/table.tsv` and `dv/das/mutants/table.tsv`, each run on a copy against its test (`make mutants-cfi`, `make mutants-ecf`, `make mutants-das`) |
| `make synth` | synthesis of the three blocks at the slow corner, the color-flow processor flat (`make synth-cfi`), the eigenvector clutter filter and the beamformer with their units kept (`make synth-ecf`, `make synth-das`), reports in `build/synth/`, `build/synth_ecf/` and `build/synth_das/`. Each fails on a negative setup slack, and the last two also on one by the estimate of layout |
| `make synth-ecf-units` | each unit of the eigenvector clutter filter synthesized alone, a line of cells, area and slack per unit |
| `make synth-das-units` | each unit of the beamformer synthesized alone, a line of cells, area and slack per unit (`UNITS=` and `SYNTH_THREADS=` pick units and threads) |
| `make pnr` | layout of each unit of the three blocks at both corners, then `make netcheck`; it fails on any unit that misses setup or hold at either corner, leaves a net unrouted, has a DRC violation or an unconstrained port. `make pnr-ecf` and `make pnr-das` lay out one block alone, and `UNITS=` names units or sub-units |
| `make netcheck` | routed netlists against the RTL (`make equiv-cfi`, `make equiv-ecf`, `make equiv-das`) and each block's synthesized netlist in the simulator from X and through a top-level test (`make gate-cfi`, `make gate-ecf`, `make gate-das`) |
| `make tables` | regenerates the estimator's constant tables, the reciprocal square root's seed table and the beamformer's reciprocal seed table |
| `make cases` | regenerates the clutter cases of `dv/tests/cases` from a fixed seed |
| `make precision-study` | the bit-exact study of the wall filter's fraction bits over the full-band clutter cases |
| `make ecf-cases` | regenerates the eigenvector clutter filter's accuracy cases from a fixed seed |
| `make ecf-precision-study` | the bit-exact study of the eigenvector clutter filter's formats over its accuracy cases |
| `make ecf-jacobi-study` | the convergence of the bit-exact Rayleigh-Ritz step over random Hermitian matrices of seven kinds |
| `make das-cases` | regenerates the beamformer's channel-data cases of `dv/das/tests/cases` from a fixed seed |
| `make das-precision-study` | the bit-exact study of the beamformer's formats against the double-precision beamformer |
| `make atan-bound` | checks the arctangent bound over every normalised 16-bit mantissa pair (about five minutes) |

The simulator, synthesis and the other team tools are named only in `tools/`, whose README lists them with their versions.
