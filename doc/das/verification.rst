Delay-and-sum beamformer verification
=====================================

The block-level testbench drives ``cfi_das_top`` through its stream, register and interrupt ports and compares
everything the block presents with a bit-exact transaction-level model. The lane has a unit testbench of its
own, one test chains the beamformer into the color-flow processor, and the channel-data cases of the NumPy
generator carry a double-precision beamformer that the accuracy tests measure against. The model, the
testbenches and the tests were written from the interface chapter, the package and the ports of the top,
without the RTL bodies of the block. Where the design and the model disagree, the specification decides which
one is fixed.

Testbench
---------

The testbench ``tb_das`` is built from plain classes joined by mailboxes and direct calls, without UVM. Every
test runs the same environment and differs only in the traffic it queues and the knobs it sets. The knobs are
plusargs (``+test``, ``+case``, sizes such as ``+channels``, ``+samples``, ``+lines`` and ``+depth``,
``+gaps``, ``+ready``, ``+stalls``, ``+rounds``, ``+max_beats``, ``+max_reads``), so a test line means the
same in the simulator and in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Job
   * - Configuration class
     - Draws a legal set over the whole range of the interface chapter: C a multiple of 4 from 4 to 64, N_in 64
       to 2,048, M 1 to 16, N_out 16 to 2,048, ρ from 0 to 4.0, any α, h_min from 1/16 sample, any shift,
       page and mask. The ends of each range come up often, and size knobs cap W = C·N_in/4 and
       R = M·N_out·P. A relation knob asks for R < W, R = W or R > W.
   * - Geometry
     - Builds a page as software would: element positions of a flat array (straight and steered lines), a
       phased array with lines over ±45° and a convex array with lines over ±30°, each with the aperture rule
       of the interface chapter for its kind, or random positions and line entries with junk in the reserved
       bits. The depth step is chosen so that the read positions fill the record, and a fit factor lets the far
       end of a line leave it. Windows are rectangular, Hann, Hamming, Tukey, triangular or random.
   * - Stream source
     - Builds firings time-major from a record of C channels by N_in samples, with the first line and group
       bit in TUSER on the first beat and random junk in TUSER[10:1] on every other beat. A firing can be cut
       short after any beat. It also sends stray beats. The data is random words, small values, zeros, full
       scale, tones with a phase per channel, or one impulse per channel.
   * - Stream driver
     - Drives ``s_axis`` with optional random gaps of one to four cycles. It drops its queue at reset and when
       a test clears ENABLE, and withdraws a beat on offer only in reset. Beside the port it marks each
       firing's own first and last beat for the monitor.
   * - Sink
     - Drives ``m_axis_tready_i`` high at a set percentage of cycles, with optional stalls of up to 200 cycles,
       a hold to fill the pipeline, and a manual mode in which the test drives it.
   * - APB master
     - APB4 transfers with random PPROT, one at a time, counting the wait states of each and failing the test
       when PREADY stays low for 16 cycles.
   * - Monitor
     - On every clock edge hands the model the events of that edge in the model's order (accepted beat, APB
       write, APB read, taken output sample, end of edge), checks every APB read and the PSLVERR of every
       write, checks both interrupt pins, and records input stalls, firing start and end edges, the edge that
       presents each firing's first sample and the spacing of output samples.
   * - Scoreboard
     - Hands every output sample to the model, which compares TDATA, TUSER and TLAST bit for bit in order, and
       checks TUSER[0], TUSER[1] and TLAST against the sample's place in its firing. It keeps the samples of a
       firing when a test asks for them.
   * - Timing class
     - W, R, P, the steady-state stall R - W and the latency bound of 128 cycles.
   * - Input ready check
     - Checks ``s_axis_tready_o`` on every edge within a firing, and on every edge of a run that must not
       stall.
   * - Coverage collector
     - The cover groups of Cover points below.
   * - DUT wrapper
     - Instantiates the top and holds the port assertions listed below.
   * - Watchdog
     - Fails the test after 2,000,000 cycles (``+watchdog=N``) and when a drain leaves expected samples unsent
       for 200,000 cycles.

The DUT wrapper asserts on every edge:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assertion
     - Rule
   * - ``quiet_in_reset``
     - While ``rst_ni`` is low, TREADY, TVALID, PREADY, PSLVERR and both interrupts are 0.
   * - ``outputs_known``
     - Out of reset, TREADY, TVALID, PREADY, PSLVERR and both interrupts are never X or Z.
   * - ``output_payload_known``
     - TDATA, TUSER and TLAST of ``m_axis`` are known while TVALID is high.
   * - ``output_hold``, ``input_hold``
     - A beat offered and not taken stays offered with its payload unchanged, on both streams.
   * - ``input_payload_known``
     - The source never offers an unknown beat.
   * - ``register_no_wait``
     - PREADY is high in every access phase outside the line table window, except in the first cycle after
       reset.
   * - ``line_two_waits``
     - Every access to the line table window, refused and unmapped ones included, sees exactly two wait
       states.
   * - ``apb_error_in_access``
     - PSLVERR is low outside access phases.
   * - ``apb_read_known``
     - PRDATA and PSLVERR are known at a completed read below the page windows. Page words are undefined until
       written, so their reads are checked by the model instead.
   * - ``apb_master_stable``
     - The testbench's own APB master holds a transfer steady until PREADY.

A test ends by waiting until every expected sample has left, waiting 20 more cycles for the counters to
settle, reading every register once against the model, and checking that no firing is left half sent and that
at least one output sample was checked. It prints ``TEST PASSED`` only when no check, assertion or watchdog has
failed, the wrapper's assertions included, and the simulator's exit code must be 0 as well.

Checking
--------

Reference model
~~~~~~~~~~~~~~~

The model ``cfi_das_model`` holds the shadow registers, the active set and the commit rules, the ingest's
framing check, both geometry pages with a record of the bytes written since power-up, the pages in use, the
counters and interrupt status. A firing's expected samples are computed when its last beat is accepted, from
the record and the page contents at that point, by the arithmetic of the interface chapter (stepped line
values, half-width reciprocal, exact squares and the rounded root, interpolation, phase, the quadrant step and
18 CORDIC iterations, window weight, sum, gain correction, shift, rounding and saturation).

Counters, STATUS[5:2] and IRQ_STATUS may lag their port event by up to eight edges. A read of one of them
passes when it matches the model's value at some lag from 0 to 8. CONTROL, STATUS[1:0], the shadows and every
other register are compared exactly. The interrupt pins are checked against the masked status with the same
lag. A page word never written since power-up matches any read, and a firing that reads one fails the test,
because its samples are undefined.

Input ready
~~~~~~~~~~~

Within a firing ``s_axis_tready_o`` must be high. The rule covers every edge from the one after the edge that
accepts a firing start up to the one that accepts its last beat or drops it, and also the beats of a firing
dropped for its first line. It holds in every test, whatever the configuration and the output ready. The
testbench checks the same rule a second time from the beats its source marked, without the model: from a
firing start taken while ENABLE is 1 up to the firing's own last beat, the start that cuts it short, or ENABLE
cleared.

The throughput tests with R ≤ W add a further rule: TREADY is high on every edge from the first beat of the
run to the last, whether a beat is offered or not.

Tests
-----

Every test of ``dv/das/tests.list`` runs from a fixed seed with assertions on, and
``make test TESTS=das_`` runs them all in the simulator. The tests use ``tb_das`` and carry the checks of the
previous section, so the Checks column adds only what the test checks beyond them. The last column names the
finding of the design review for which the review lists the test.

.. list-table:: Flow and data
   :header-rows: 1
   :widths: 22 34 32 12

   * - Test
     - Drives
     - Checks
     - Finding
   * - ``das_smoke``, ``das_smoke_two_pass``
     - Three firings at C = 8, N_in = 64, M = 2, N_out = 16, and at C = 40 with both channel slots
     - Three firings out, FIRINGS_DONE = 3, FIRINGS_DROPPED = 0, DONE set
     -
   * - ``das_random_1`` to ``_6``, ``das_random_larger``
     - Rounds of a random legal set (W and R up to 1,024, 2,048 in ``_4`` and 4,096 in ``_larger``, C above 32
       in every second round) on alternating pages, each committed while enabled so that it applies at a
       firing start. Each round loads its page with a random geometry kind, window and first line, and sends
       one to three firings of random data and group bits, now and then cut short, with a first line past the
       table or followed by stray beats. A register process alongside reads every register, writes
       IRQ_ENABLE, clears IRQ_STATUS bits, writes ID, STATUS and unmapped offsets, and reads written page
       words.
     - FIRINGS_DONE and FIRINGS_DROPPED equal the test's own counts, every complete firing out with the group
       bit it was sent with
     -
   * - ``das_random_backpressure``, ``das_random_gaps``
     - As above with output ready at 50 %, long stalls and 20 % input gaps, or 60 % input gaps
     - As above
     -
   * - ``das_random_disable``, ``_2``
     - As above, and in 40 % or 60 % of the rounds ENABLE is cleared at a random point of the round's traffic
       and the pipeline drained before the next round sets it again
     - Every firing out through the model, and the counters through the model's reads, since a drop by ENABLE
       can fall on any firing
     -
   * - ``das_random_edge_grid``, ``_2``
     - As above, with every round or half of them on an edge grid: a linear, steered, phased or convex page
       whose array coordinates, aperture centres and steps, ranges and h_min are multiples of half the pitch
       (itself a multiple of 2^-5 sample), ALPHA = 0.5, and a rectangular, Hamming or random window, so that
       aperture edges fall exactly on elements
     - As above, and at least one enabled channel inside its record exactly on an aperture edge
     -
   * - ``das_extreme_1`` to ``_3``
     - Rounds of a random set with ρ of 0 or 4.0, α of 0 or its largest value, h_min at either end, every
       shift, and pages at the ends of their ranges: coordinates at the corners of s11.16, steps at the ends
       of s3.28 so that stepped values wrap, random windows. Half of the lines place channel 0's read position
       in its record at k = 0. Full-scale or random data.
     - Through the model
     -
   * - ``das_apod_sweep``, ``_random_window``
     - Every element at the origin and every focal point at one spot, so each channel reads the middle of its
       record on every issue, while the aperture range of 16 lines steps through the half-widths from 2^-4
       samples to past the clamp (16,384 of them at C = 64 with a Hann window, and at C = 36 with a random
       window and α = 1.46). Each channel carries a constant of its own.
     - Through the model, with at least half the samples nonzero, so that the sum depends on the weight and
       half-width reciprocal of every focal point
     -
   * - ``das_apod_reciprocal_band``
     - One channel at an aperture offset just below half the half-width, swept by the aperture centre over
       8,192 values, a window stepping from 0 to its largest value at u = 1/2, α = 0 and h_min from the band
       of normalized half-widths where the reciprocal's estimate is furthest low (0x40403 and three random
       values), a constant record below half scale
     - Through the model, with a quarter of the samples or more nonzero, so that one LSB of the reciprocal
       changes a sample
     -
   * - ``das_apod_edge_tie``
     - Eleven firings, each after a commit while disabled: C = 4, N_in = 64, M = 1, N_out = 16, ρ = 0,
       ALPHA = 0, SHIFT = 0, element c at x = s = c samples, one line with z0 = r0 = 4 samples and
       sz = ts = rs = 0.5 sample, a record that is zero except channel 3 at I = 8000. Channel 3 lies at
       D = H for h_min of 3.0, 4.0 and 5.0 samples (the aperture centre above or below it), with a
       rectangular and a Hamming window, and at D = H - 1 and H + 1 LSB
     - Every sample zero at D ≥ H, and at D = H - 1 within 2 LSB of 8000 times the model's edge weight, each
       sample checked directly as well as through the model
     -

.. list-table:: Framing, enable and reset
   :header-rows: 1
   :widths: 22 34 32 12

   * - Test
     - Drives
     - Checks
     - Finding
   * - ``das_framing_cut_short``
     - Firings cut short after 1, W/2 and W - 1 beats, each cut by the next firing start, and one cut by a
       start that is itself dropped for its first line (C = 8, N_in = 64)
     - Firings out, FIRINGS_DONE, FIRINGS_DROPPED and STRAY_BEATS exact, DROPPED set
     -
   * - ``das_framing_stray_after``
     - 5, 1 and W + 3 stray beats after complete firings
     - As above, and the firings before them are output
     -
   * - ``das_framing_stray_before_first``, ``das_framing_stray_disabled``
     - Beats while disabled, a whole firing while disabled, beats after ENABLE and before the first firing
       start, and part of a firing after ENABLE is cleared
     - Every such beat stray
     -
   * - ``das_framing_first_line``
     - Firings with L + M above 512, one with L + M = 512, and stray beats between them
     - The first kind dropped with its beats not stray, the second output
     -
   * - ``das_framing_start_in_dropped``
     - Firings dropped for their first line and cut after W/3, 1 and W - 1 beats by a new firing start, one of
       them by another firing dropped for its first line
     - The drop counted once, the firing started among the discarded beats output
     -
   * - ``das_framing_all``, ``_2``
     - The cases above at random, 14 firings with 60 % output ready and 30 % input gaps, and 20 firings at
       C = 36 with 50 % output ready
     - As above
     -
   * - ``das_disable``, ``das_disable_backpressure``
     - ENABLE cleared in mid-firing with two complete firings in the pipeline and the output held, on the edge
       that accepts a firing start, on the edge that accepts a last beat, one edge before a last beat, written
       0 again while already 0, and cleared and set again while firings drain
     - Complete firings output and the partial one dropped, STATUS[5] high while they drain, STOPPED set once
       drained, not by a write of 0 while disabled and not when ENABLE returns in time, FIRINGS_DONE and
       FIRINGS_DROPPED exact
     -
   * - ``das_reset``
     - Reset with nothing in flight, with a firing open and firings in the pipeline, and with the output held
       and the pipeline full, each followed by an APB read and a beat in the first cycle after reset
     - The read without a wait state, the beat taken as stray, every register at its reset value, firings
       after the reset output from the pages loaded before it
     -
   * - ``das_reset_held``
     - A CONTROL write and a SAMPLES read whose setup phase falls in reset and whose access phase is held across
       its end, then a LINES write and a DEPTH read whose access phase begins before a reset that falls
       between two edges, held through it
     - Exactly one wait state after the release, no PSLVERR, the writes take effect and the reads return the
       reset values
     -
   * - ``das_reset_random``, ``_backpressure``
     - Rounds of a random set and traffic, each ended by a reset in a firing at the input, while firings are
       read, or part way through a firing on the output, followed by an APB read or an IRQ_ENABLE write and a
       beat in the first cycle after it (``_backpressure`` with input gaps and output stalls)
     - As ``das_reset``, and a firing of a fresh set output after the last reset
     -
   * - ``das_smoke_random_init``, ``das_random_random_init``, ``das_random_7_random_init``,
       ``das_reset_random_init``, ``das_reset_random_random_init``
     - The smoke, random and reset tests from a random start state of the whole block
     - As the tests they repeat
     -

.. list-table:: Configuration, pages and registers
   :header-rows: 1
   :widths: 22 34 32 12

   * - Test
     - Drives
     - Checks
     - Finding
   * - ``das_commit_boundary``
     - Five sets committed behind firings in flight, changing C (64, 8, 36, 16, 4), N_in, M and the page at
       every step
     - Every firing has the M·N_out samples of the set it started under
     -
   * - ``das_commit_refused``
     - Every illegal kind alone (C of 0, 2, 30, 68 and 127, N_in of 0, 63 and 2,049, M of 0, 17 and 31, N_out
       of 0, 15 and 2,049, ρ above 4.0, h_min of 0 and 0xFFF), committed while enabled with ENABLE cleared
       in the same write and while disabled with ENABLE set in it, then the legal end of every rule
     - PSLVERR, CONFIG set, CONTROL unchanged and the request not pending after each refusal, the old set
       still in force, every legal end taken
     -
   * - ``das_commit_enable_commit``
     - ENABLE and COMMIT set by one write while disabled
     - The request pending until the first firing start, which applies it
     -
   * - ``das_commit_shadow_illegal``
     - A shadow write that makes a pending request illegal, and one that keeps it legal with a firing start
       in the cycle after it
     - The first request refused (pending cleared, CONFIG set, old set in force). The firing start after the
       second write takes the active set and leaves the request pending, and the next start applies it with
       the written value
     -
   * - ``das_commit_back_to_back``
     - Two requests before a firing start, a COMMIT write on the edge of a firing start that applies an
       earlier request, a shadow write on that edge, and ENABLE cleared with a request pending
     - The shadows at the start apply, a new request pending after the race, the racing shadow write applies
       only with the next commit, the request applies when ENABLE is cleared
     -
   * - ``das_pages_held``
     - Page writes against the active set, a pending set and firings in flight with the output held, then
       writes to the freed page every second edge as the output drains
     - Writes refused with PSLVERR and PAGE while the page is in use, STATUS[4:3], the first write taken
       exactly one or two edges after the last sample of the last firing holding the page
     -
   * - ``das_pages_drop``
     - A firing on page 0 cut short by a start on page 1, with a page-0 write 0 to 3 edges after the drop, the
       same at 1 and 2 edges with a cutting start that is itself dropped for its first line, and a firing
       dropped by clearing ENABLE followed by page writes
     - The drop edge and the next refused, later edges taken
     -
   * - ``das_pages_edges``
     - A page write on the edge of the firing start that applies a request naming the page, and one on the
       edge that takes the last sample of the last firing holding its page, the output driven a sample at a
       time
     - Both refused, a write two edges after the last sample taken
     -
   * - ``das_pages_windows``
     - Random position, window and line table writes with random strobes on both pages while page 0 is in
       use, read back, unmapped words of every window, and line table reads while firings fetch from the page
     - Strobed bytes against the testbench's own image, two wait states on the line table and none elsewhere,
       PSLVERR on the page in use and on unmapped words
     -
   * - ``das_registers_map``
     - ID, reset values, every shadow bit written and read back with full and single-byte strobes, reserved
       bits, writes to ID and STATUS, eleven unmapped offsets, address bits [1:0]
     - Values against the register map, PSLVERR and zero data on unmapped offsets
     -
   * - ``das_registers_counters``
     - Stray beats, complete, saturating and dropped firings, then IRQ_ENABLE and W1C, counter clears with
       every strobe, a clear on the edge of a stray beat and one edge before it, and a W1C of DONE on the edge
       that takes a firing's last sample
     - Every counter exact, the pins following IRQ_STATUS and IRQ_ENABLE, the racing clear counting the beat,
       DONE still set after the racing W1C
     -

The counters saturate at 0xFFFFFFFF, which no test reaches, so no simulation checks saturation. The control
unit's proof covers it (see Proofs).

.. list-table:: Throughput, latency, accuracy and review findings
   :header-rows: 1
   :widths: 22 34 32 12

   * - Test
     - Drives
     - Checks
     - Finding
   * - ``das_throughput_c16_n256_m4_d256``, ``_c64_n128_m4_d256``, ``_c4_n64_m1_d16``, ``_c36_n512_m8_d128``,
       ``_c24_n300_m3_d100``, ``das_throughput_random_1`` to ``_4``
     - Back-to-back firings of one set with R ≤ W (R = W at P = 1 and P = 2, R < W at P = 1 and P = 2, random
       sets with R < W), no gaps, output always ready
     - No input stall cycle, TREADY high on every edge of the run, one output sample every P cycles within a
       firing
     -
   * - ``das_throughput_random_stall``, ``_2``
     - Six back-to-back firings of a random set with R > W
     - At most R - W stall cycles between firing ends, and exactly R - W from the third firing on
     -
   * - ``das_throughput_reshape``
     - Sets committed behind back-to-back firings, one of them lowering W below the R before it
     - At most R_old - W_new stall cycles over the firings of each new set, none where W_new ≥ R_old
     -
   * - ``das_latency_small``, ``das_latency_two_pass``, ``das_latency_large``
     - A lone firing, twice, at C = 4, N_in = 64, at C = 36, N_in = 256, M = 4 and at C = 64, N_in = 2,048,
       M = 16
     - At most 128 cycles from the edge that accepts the last beat to the edge that presents the first sample,
       DONE and ``irq_done_o``
     -
   * - ``das_accuracy_*``
     - One case firing of the NumPy generator each: straight, steered, phased and convex geometries, 16, 32
       and 64 channels, M = 1, 4 and 16, ρ from 0.25 to 4, speckle, point targets, a masked and a rectangular
       window case, and a convex Hamming case whose aperture edges fall on elements
     - Every sample equal to the generator's bit-exact one and to the model's, error power at least 60 dB below
       the double-precision output's power, and for point targets the envelope peak at the double-precision
       line and depth with at least half its magnitude
     -
   * - ``das_finding1_convex_30``, ``das_finding1_phased_45``
     - Lines at ±30° and 0° on a convex array whose elements span ±35°, and at ±45° and 0° on a phased array,
       every channel carrying one constant, ρ = 0
     - No blank depth sample on any line
     - 1
   * - ``das_finding1_case_convex30_points``, ``_phased45_points``
     - The generator's point targets along a convex 30° line and a phased 45° line
     - As the accuracy tests, so every point target imaged at its depth
     - 1
   * - ``das_finding2_lower_channels``
     - Full-scale firings at C = 64 into both halves, then zero firings at C = 16 and C = 36 into the first
       half, mask all ones
     - Every sample of the zero firings exactly zero
     - 2
   * - ``das_finding2_first_after_reset``
     - C = 4 as the first firing after reset from a random start state, with only channels 0 to 3 written, a
       zero firing and two random ones
     - Every sample of the zero firing exactly zero
     - 2
   * - ``das_finding3_equal_c64_n2048_m16_d1024``, ``das_finding3_equal_random`` to ``_3``
     - Back-to-back firings at R = W = 32,768, and at three random sets with R = W
     - As the throughput tests with R ≤ W
     - 3
   * - ``das_finding3_over_by_4``, ``_two_pass``
     - R = W + 4 at P = 1 (C = 8, N_in = 64, N_out = 132) and at P = 2 (C = 64, N_in = 64, M = 2, N_out = 257)
     - Exactly 4 stall cycles a firing in the steady state
     - 3
   * - ``das_finding4_case_phased45_rho4``, ``das_finding4_case_linear_rho4``
     - The generator's cases at ρ = 4
     - As the accuracy tests
     - 4
   * - ``das_finding5_equal_p1``, ``das_finding5_equal_c32_n2048_m16_d1024``
     - Back-to-back firings at P = 1 and R = W (1,024 and 16,384), output always ready
     - No input stall, and no gap in the output within a firing
     - 5

The lines ``das_model_selftest`` and ``das_model_cases`` run the model's own benches, ``das_header`` compares
the software register header with the package, ``das_lane_unit``, ``_2`` and ``_random_init`` run the lane's
unit testbench, and ``das_chain`` and ``das_chain_c64`` the chain test into the color-flow processor.

Lane and chain testbenches
--------------------------

The lane has a testbench of its own (``tb_das_lane``). Lanes 0 and 31 share the issue and write buses and hold
their own element positions for both pages and slots. The testbench fills both halves of the channel buffers,
with writes to the other quads in between, and issues random and extreme focal points: flat arrays straight and
steered to 20°, phased lines to 45°, convex lines to 30°, elements far off the line and points at the corners of
the coordinate range. Each output is compared bit for bit, LaneLatency cycles after its issue, with the integer
arithmetic of the interface chapter written again in the testbench, and the read position of the delay stage must
lie within 2^-16 samples of the double-precision delay. A channel that is masked, outside its aperture or outside
its record must give exactly zero, also when its buffer words were never written or the lane starts from a random
state. The issue carries H with its reciprocal, and the aperture is decided by D ≥ H. Random points are placed at
D = H - 1 and D = H and within two LSB of the edge, and a set of issues puts each tested lane at D = H - 1, H and
H + 1 for ten half-widths that are not powers of two (3 and 5 samples, 0x30001, 0x1001, 0x40403, 2^27 - 1 and
four random odd values) and for 4 and 1/16 sample, with a rectangular and a Hamming window. The tie must give
zero and D = H - 1 a nonzero sample with the chapter's weight. Two cases put the reader's last issue and the
writer's first write of a half, and the writer's last write and the reader's first issue, on the closest edges
that the latency match allows.

The chain test (``tb_das_chain``) connects the beamformer's output stream to the color-flow processor's input.
Every beat between the blocks is checked against the beamformer model, and the model's beat is what the
color-flow model receives, so the color-flow records written to memory are checked against the two models in
series.

Results
-------

The figures below were measured by ``make test TESTS=das_`` on the block as committed with this test plan,
where all 99 lines of ``dv/das/tests.list`` passed. Each test prints its figure in its log.

.. list-table:: Throughput, output unstalled
   :header-rows: 1
   :widths: 40 12 12 6 30

   * - Set (C, N_in, M, N_out)
     - W
     - R
     - P
     - Input stall cycles
   * - 64, 2,048, 16, 1,024
     - 32,768
     - 32,768
     - 2
     - 0 over 3 firings
   * - 32, 2,048, 16, 1,024
     - 16,384
     - 16,384
     - 1
     - 0 over 3 firings
   * - 16, 256, 4, 256 and 8, 512, 2, 512
     - 1,024
     - 1,024
     - 1
     - 0 over 3 firings each
   * - 64, 128, 4, 256
     - 2,048
     - 2,048
     - 2
     - 0 over 3 firings
   * - 36, 512, 8, 128
     - 4,608
     - 2,048
     - 2
     - 0 over 3 firings
   * - 24, 300, 3, 100 and 4, 64, 1, 16
     - 1,800 and 64
     - 300 and 16
     - 1
     - 0
   * - Seven random sets with R ≤ W, three of them R = W
     -
     -
     - 1, 2
     - 0
   * - 8, 64, 1, 132
     - 128
     - 132
     - 1
     - 4 a firing from the third on
   * - 64, 64, 2, 257
     - 1,024
     - 1,028
     - 2
     - 4 a firing from the third on
   * - Two random sets with R > W
     -
     -
     - 1
     - R - W (2,231 and 3,181) a firing from the third on

With R ≤ W the output sent one sample every P cycles within every firing. In ``das_throughput_reshape`` a
commit from R = 1,024 to W = 256 stalled the input 768 cycles once, which is R_old - W_new, and the other
commits none.

.. list-table:: Latency and accuracy
   :header-rows: 1
   :widths: 45 55

   * - Measurement
     - Result
   * - Last beat in to first sample out, beamforming side idle
     - 53 cycles at C = 4, N_in = 64, 54 at C = 36, N_in = 256, M = 4 and at C = 64, N_in = 2,048, M = 16
       (bound 128)
   * - Error power against the double-precision beamformer, 12 cases
     - -70.8 dB (convex 30° point targets) to -80.4 dB, -74.0 and -73.6 dB at ρ = 4 (target -60 dB), every
       sample bit-exact
   * - Point targets of the three point-target cases
     - 12 of 12 peak at the double-precision line and depth
   * - Blank depth samples on convex 30° and phased 45° lines
     - 0 of 288 each
   * - Nonzero samples of zero firings over stale channels (C lowered to 16 and 36, C = 4 first after reset)
     - 0
   * - Nonzero samples with channel 3 exactly on the aperture edge (``das_apod_edge_tie``)
     - 0 of 80, and 64 of 64 within 2 LSB of the model's edge weight one LSB inside
   * - Error power of the case with 100 channels on an aperture edge (``convex30_c32_m4_rho1_edge_ties``)
     - -80.0 dB, every sample bit-exact

Proofs
------

Three proofs run under ``make formal`` and cover what simulation misses most easily. Each property is also a
concurrent assertion of the RTL that runs in every simulation containing its units.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Target
     - Proves
     - Described in
   * - ``make formal-das_halves``
     - Writes and reads reach the channel buffer halves in handover order, and every read finds its half last
       written by its own firing, over the ingest and the line generator (bounded)
     - Delay-and-sum beamformer architecture, section Half ownership proof
   * - ``make formal-das_order``
     - Samples leave in issue order, none is lost or duplicated between issue and the port, and the output
       queue never overflows, over the summation and the output unit (unbounded)
     - Output, section Order proof
   * - ``make formal-das_ctrl``
     - The four counters, saturation at 0xFFFFFFFF included, and the refusal of page writes while a firing
       holds the page, in the control unit (unbounded)
     - Control, section Formal proof

The depths, harnesses and what each proof leaves out are given in those sections.

Cover points
------------

The coverage collector samples the configuration of every firing the source builds, every counted event and
commit from the model, every arranged race, input gaps and output stalls, every output sample and every APB
access. In Verilator the cover groups are read from the coverage database.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Group
     - Bins
   * - Configuration
     - C 4, 8 to 32, 36 to 60, 64. P 1 and 2. N_in 64, 65 to 2,047, 2,048. M 1, 2 to 15, 16. N_out 16, 17 to
       1,023, 1,024 to 2,048. R below, equal to and above W. ρ 0, below 0.25, 1.0, above 1.0, 4.0. Shift 0,
       1 to 14, 15. Page 0 and 1. Mask full or partial. Geometry linear, steered, phased, convex, random.
       Window rectangular, Hann, Hamming, Tukey, triangular, random. P crossed with the R-W relation and with
       the page.
   * - Events
     - Complete, cut short, first line past the table, dropped by ENABLE, stray, commit while disabled, commit
       at a firing start, commit refused, page write refused, saturated sample, stopped
   * - Races
     - Shadow write at a commit, COMMIT write at a firing start, COMMIT write behind a pending one, ENABLE and
       COMMIT in one write, ENABLE cleared at a firing start and at a last beat, counter clear on a stray
       beat, page write at a firing start capturing the page, at the last output sample of its firing and at a
       drop, W1C at a status event, shadow write making a request illegal, firing start in the cycle after a
       shadow write, line table read during a fetch
   * - Flow
     - Input gap 0, 1 to 3, 4 or more cycles. Output stall 0, 1 to 3, 4 to 63, 64 or more cycles.
   * - Output
     - A saturated sample or not, a zero sample or not
   * - Register port
     - Reads and writes of control, shadow, counter, position, window, line table and unmapped offsets, and
       refused control, position, window and line table writes
   * - Reset
     - Idle, firing open, output busy, access in the first cycle after reset, access held across reset
   * - Aperture edge
     - An enabled channel inside its record at D = H - 1, H and H + 1, crossed with H a power of two or not

The race bins are sampled when a test arranges the race, not when the edges are seen to meet. The aperture
edge bins are sampled from the page and set of every firing that ``das_apod_edge_tie`` and the edge grid rounds
send.
