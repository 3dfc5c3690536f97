Eigenvector clutter filter verification
=======================================

The block-level testbench drives ``cfi_ecf_top`` through its stream, register and interrupt ports and compares
everything the block presents with a bit-exact transaction-level model. Unit testbenches check the correlator,
the eigen solver, the Rayleigh-Ritz unit and the filter at their own ports, formal proofs cover the control, the
corner turn and the block store, and a set of planted faults measures whether the tests notice a broken design. The model,
the testbenches and the tests were written from the specification chapters, the package and the ports of the
top, without the RTL bodies of the block. Where the design and the model disagree, the specification decides
which one is fixed.

Testbench
---------

The testbench ``tb_ecf`` is built from plain classes joined by mailboxes and direct calls, without UVM. Every
test runs the same environment and differs only in the traffic it queues and the knobs it sets. The knobs are
plusargs (``+test``, ``+case``, shapes such as ``+frames`` and ``+pixels``, ``+gaps``, ``+ready``,
``+stalls``, ``+rounds``, ``+max_samples``), so a test line means the same in the simulator and in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Job
   * - Configuration class
     - Draws a legal set over the whole range of the Interface chapter (N 8 to 32, P 64 to 2,048,
       P·N ≤ 16,384, K 2 to 8 with K ≤ N - 2, I 1 to 16, fixed or adaptive rank with k, k_min and
       k_max ≤ K - 2, any τ, start mode, page and gain). Shapes are drawn through classes so that the ends of
       each range (N = 8, 16, 32, P = 64 and 2,048, K = 2 and 8) come up often. Size knobs cap P·N and I to keep
       a test short.
   * - Start basis
     - Real orthonormal polynomial vectors and random complex orthonormal vectors, both made by two passes of
       Gram-Schmidt in real arithmetic and rounded to s1.14, as well as pages of arbitrary words.
   * - Stream source
     - Builds blocks in frame-major order with a random frame-start bit on the block-start beat and at most one
       framing fault: cut short at any beat, an early frame start at any beat, a missing frame start in any
       frame, or extra beats at the end of a frame. It also sends runs of stray beats with or without frame
       starts. The data is tissue clutter (up to eight slow complex modes, each 12 dB below the one before,
       with random spatial weights, a Doppler tone and noise), random words, small values, zeros, a single
       nonzero sample or full scale.
   * - Stream driver
     - Drives ``s_axis`` with optional random gaps of one to four cycles and drops its queue at reset.
   * - Sink
     - Drives ``m_axis_tready_i`` high at a set percentage of cycles, with optional stalls of up to 200 cycles
       (``+stalls`` sets their chance per thousand cycles) and a hold used to fill the pipeline.
   * - APB master
     - Zero-wait APB4 transfers with random PPROT, one at a time, each failing the test when PREADY stays low
       for 16 cycles.
   * - Monitor
     - On every clock edge hands the model the events of that edge in its order (see Checking), checks every
       APB read and the PSLVERR of every write against the model, checks both interrupt pins, records input
       stalls and the edges of block completion, first output beat and last output beat, and samples the cover
       groups.
   * - Scoreboard
     - Compares every output beat (TDATA, TUSER and TLAST) with the model, checks the markers and the rank
       against the block's own configuration, checks every output pixel for orthogonality to the vectors that
       the model published for its block, and reports what is left over at the end.
   * - Timing class
     - T(N, K, I) and Hold(N, K, I) of the Eigen solver chapter with J(K) of the Rayleigh-Ritz chapter, taken
       from the model, the steady-state stall T - P·N and the latency bound S + T + N + 64.
   * - Input ready check
     - Checks ``s_axis_tready_o`` on every edge against the two rules of Input ready below.
   * - Coverage collector
     - The cover groups of the test plan (see Cover points).
   * - DUT wrapper
     - Instantiates the top and holds the port assertions listed below.
   * - Watchdog
     - Fails the test after 4,000,000 cycles (``+watchdog=N``) and when a drain leaves complete blocks unsent
       for 300,000 cycles.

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
     - TDATA, TUSER and TLAST are known while ``m_axis_tvalid_o`` is high.
   * - ``output_hold``
     - An output beat not taken stays offered with TDATA, TUSER and TLAST unchanged.
   * - ``apb_no_wait``
     - PREADY is high in every access phase, except in the first cycle after reset.
   * - ``apb_error_in_access``
     - PSLVERR is low outside access phases.
   * - ``apb_read_known``
     - PRDATA is known at a completed read below the start-basis window. Start-basis words are undefined
       until written, so their reads are checked by the model byte by byte instead.

A test ends by waiting until every complete block has left, waiting 20 more cycles for the counters to
settle, reading every register once (ID to SATURATED and the eight RITZ words) against the model, and checking
that no block is left half sent. It prints ``TEST PASSED`` only when no check, assertion, watchdog or model
rule has failed.

Checking
--------

Reference model
~~~~~~~~~~~~~~~

The model ``cfi_ecf_model`` holds the shadow registers, the active set and the commit rules, the ingest's
framing check, the start-basis store with a record of which bytes have been written since power-up, the
counters and interrupt status, the STOPPED report and the warm-valid flag. For each accepted beat it opens,
fills, drops or discards a block exactly as the Interface chapter's framing table describes, and it keeps every
complete block with its captured configuration and start page until its last beat has left. A dropped block
holds its start page on exactly the edges that the Interface chapter states for a drop by a beat and for a drop
by clearing ENABLE.

The numeric chain is bit-exact and follows the arithmetic chapters: the exact correlation sums and trace of the
Correlator chapter, the normalization, iterations, Gram-Schmidt passes, floor, reciprocal square root, products
for H, Jacobi rounds, sort and rank of the Eigen solver and Rayleigh-Ritz chapters, and the projection,
subtraction and output rounding of the Filter chapter and the Interface chapter. A block's expected output is
worked out when its first output beat is taken. At that point the model knows which block was solved before
it, so it can start the block from the earlier block's result when a warm start applies.

Events of one clock edge are applied in this order, which follows the Interface chapter's table of requests
meeting in one cycle:

#. The APB read, which answers from the state before the edge.
#. The accepted input beat, with any pending commit that a block start applies on the same edge.
#. The APB write, so a shadow write lands after a commit applied on the same edge, and a beat accepted on the
   edge of a write clearing ENABLE still opens or completes its block.
#. The output beat taken.

A pending commit is decided on every edge after the COMMIT write except the edge after a shadow write, where
the legality register still describes the old shadows. Legality, refusal and the edge of application are
compared exactly through CONTROL, STATUS and IRQ_STATUS.

Scoreboard
~~~~~~~~~~

Every output beat is compared bit for bit with the model in order. The markers are also checked against the
block's own N and P (TUSER[1] on the first beat, TUSER[0] on the first sample of every pixel, TLAST on beat
P·N - 1), and the rank in TUSER[5:2] must stay the same over the block and lie within K - 2 and the configured
k or k_max. Beside the
bit-exact comparison, each output pixel is checked in double precision to be orthogonal to the first k vectors
that the model published, within a bound in input LSB that allows for the s1.26 basis, its departure from
orthonormality and the output rounding at the block's gain. That check is skipped for a pixel with a part on
the rails, for a block whose start page was not fully written, and for a block whose warm or cold start is
still open (see below). The test's summary line prints how many pixels were checked and skipped and the
closest approach to the bound.

Input ready
~~~~~~~~~~~

The input ready check applies two rules of the Interface chapter (Throughput and latency) on every edge out
of reset, each decided from the model's state before that edge:

* Within a block ``s_axis_tready_o`` is high. The rule covers every edge after the one that accepts a block
  start, up to and including the one that accepts the block's last beat, or the edge that drops the block.
  It holds in every test, whatever the configuration and the output ready.
* In steady state ``s_axis_tready_o`` is high, whether a beat is offered or not. Steady state holds on an edge
  when every block accepted and not yet fully output (the open one included), the active set and a legal
  pending set all have the same N, P and K, each has T(N, K, I) ≤ P·N, and ``m_axis_tready_i`` has been high
  on every edge since the oldest of those blocks was accepted, this edge included. With no block in the
  pipeline only the sets count. A change of N, P or K therefore ends steady state until every block of the
  old shape has left, which leaves out the commit stalls that the Interface chapter allows, and an output stall
  ends it until every block accepted before the stall has left.

Each test prints how many edges each rule covered. The throughput tests with T(N, K, I) ≤ P·N fail when the
steady-state rule did not cover every edge from their first accepted beat to their last.

Windows left open by the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Interface chapter leaves some timing open at the ports. The model then accepts every outcome that a design
following the specification could give, and narrows it as soon as the ports tell. Where a read falls inside a
window, a counter is compared with a range and a bit is masked.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Open point
     - What the model accepts
   * - Latency of counters and IRQ_STATUS bits
     - An event at the port on edge e lands on any edge from e to e + 8. A counter read returns a value in the
       range that those windows allow, and a status bit is masked while it may or may not be set.
   * - Clear of a counter or W1C of a status bit
     - An event on the clearing edge or later counts. An event up to eight edges earlier may or may not
       survive the clear.
   * - STATUS[2] (block open) and STATUS[5] (busy)
     - Masked for eight cycles after the model's level changes.
   * - Interrupt pins
     - The pins are registered from IRQ_STATUS, so either of the two edges before may be the one they show.
       Both pins are left unchecked for two cycles after an IRQ_ENABLE write.
   * - STOPPED when ENABLE is set again
     - A stop report due within eight cycles before ENABLE was set again may or may not land.
   * - Start page held by a complete block
     - In use up to and including the earliest edge on which its basis can be published (the edge of its
       last beat plus P·N plus T(N, K, I)), and open after it until its first output beat is taken.
   * - Refused start-basis write inside a window
     - The model follows PSLVERR and updates its copy of the store to match.
   * - Warm-valid flag and the start a block takes
     - The flag is cleared by any ENABLE-low cycle. The model knows the previous block's publication and the
       next block's solve start only within windows. When an ENABLE-low cycle may fall between the two, it keeps
       both the cold and the warm result of the next block as candidates, and the first output beat that tells
       them apart removes the wrong one. STATUS[6] is masked while the flag is undecided.
   * - LAST_BLOCK and RITZ
     - Masked while a complete block may have published its basis but has not yet had its first output beat
       taken, and where two candidate results differ.
   * - Start-basis words never written
     - Bytes not written since power-up are masked in reads, and a block that uses such a word is checked
       for framing and markers only.

Windows that end at a block's first output beat end when that beat is taken, because the monitor does not
report the edge on which it is first offered. Under output backpressure they are therefore wider than they
need be.

Tests
-----

Every test of ``dv/ecf/tests.list`` runs from a fixed seed with assertions on, and ``make test TESTS=ecf_``
runs them all in the simulator, each with a 1,200 s limit. The tests of the first three tables use ``tb_ecf``
and carry the checks of the previous section, so the Checks column adds only what the test checks beyond
them. The last column names the finding of the design review chapter for which the review lists the test, by
its subject (the Rayleigh-Ritz step, the last block solved without a next block, the warm start after reset,
the long last frame and the all-zero block).

.. list-table:: Flow and data
   :header-rows: 1
   :widths: 22 34 32 12

   * - Test
     - Drives
     - Checks
     - Finding
   * - ``ecf_smoke``
     - N = 16, P = 64, K = 4, I = 4, k = 2, three clutter blocks
     - Three blocks out, BLOCKS_DONE = 3
     -
   * - ``ecf_random_1`` to ``_4``
     - Rounds of a random legal set (P·N ≤ 4,096, or 16,384 in ``_4``), one to four items of traffic each
       (good blocks of every data kind, cut-short, early-frame, missing-frame and long-frame blocks, stray
       runs), then a new set committed while a block goes in, after a disable and drain, or behind drained
       traffic. Warm sets of the same shape follow each other at random. A register process alongside reads
       registers, writes IRQ_ENABLE, W1C and counter clears under traffic, writes to read-only and unmapped
       offsets and reads start-basis words. Gaps, output ready and long stalls are drawn per test.
     - Everything through the model. Start pages are reloaded only once the model says they are free.
     -
   * - ``ecf_random_backpressure``
     - As above with output ready at 50%, 20% input gaps and long output stalls
     - As above
     -
   * - ``ecf_random_gaps``
     - As above with 60% input gaps and P·N ≤ 2,048
     - As above
     -
   * - ``ecf_throughput_n32_p512_k8_i8``, ``_n8_p2048``, ``_n8_p2048_i1``, ``_n16_p1024_i12``,
       ``_n16_p256_i8``, ``ecf_throughput_random_1`` to ``_3``
     - Back-to-back blocks of one set with T(N, K, I) ≤ P·N (the random lines draw such a set over the full
       range), no gaps, output always ready
     - TREADY never low while a beat is offered, and the steady-state rule of Input ready on every edge from
       the first beat to the last
     -
   * - ``ecf_throughput_solve_equals_block``, ``_n8``
     - Five and eight back-to-back blocks of a set with T(N, K, I) = P·N exactly, output always ready. The test
       searches N, K and I from N = 16, K = 6 (N = 8, K = 4 in ``_n8``) with the model's T(N, K, I) until
       T is a multiple of N and P = T / N is legal, so the set follows the formula.
     - As above, and every output beat through the model
     -
   * - ``ecf_throughput_n16_p256_i16``, ``_n8_p128_i16``, ``_small_stall``, ``_small_i8``,
       ``_random_stall``
     - Back-to-back blocks of a set with T(N, K, I) > P·N
     - Input stall at most T - P·N between any two block completions, and exactly T - P·N between every pair
       after the first block that stalls. Each of these lines sends six blocks or more and fails when no block
       reaches that steady state (a shorter run checks only the upper bound).
     -
   * - ``ecf_latency_n32_k8_i8``
     - A lone block at N = 32, P = 512, K = 8, I = 8, k = 4 with nothing after it, twice
     - The block comes out in full, DONE is set and ``irq_done_o`` high, the latency from its last beat to its
       first output beat is at most S + T + N + 64 and, at T(32, 8, 8), at most S + 8,192 + 32 + 64.
     - Last block solved without a next block
   * - ``ecf_latency_smallest``
     - The same at N = 8, P = 64, K = 2, I = 1, k = 0
     - As above
     - Last block solved without a next block
   * - ``ecf_latency_lower_n``
     - A block at N = 32 and directly behind it a block at N = 16, then a lone block at N = 16
     - Both blocks out, and the lone block's latency and DONE as above
     - Last block solved without a next block
   * - ``ecf_zero``, ``ecf_zero_n32``
     - K = 8, k or k_max = 6, τ = 0, in fixed and adaptive rank, and adaptive with k_min = 3: an all-zero
       block, a block with one nonzero sample, a clutter block and another all-zero block (N = 16, P = 64, and
       N = 32, P = 128)
     - LAST_BLOCK valid with rank 0 and TUSER rank 0 for every all-zero block
     - All-zero block
   * - ``ecf_corner_tight``
     - K = N - 2 = 6 at N = 8, fixed rank 4, then adaptive 1 to 4 with τ = 0x0400, clutter and random data
     - Through the model
     -
   * - ``ecf_corner_largest``
     - P·N = 16,384 at N = 32, K = 8, I = 8 and at N = 8, P = 2,048, full-scale data, small data at gain 6
     - Through the model
     -
   * - ``ecf_corner_saturate_hold``
     - Full-scale data at k = 0 and gain 15 with the output held for 200 cycles after TVALID rises
     - SATURATED reads 0 and IRQ_STATUS.SATURATED is clear while the beats wait, and SATURATED reads 512 after
       the block has left
     -

.. list-table:: Framing and enable
   :header-rows: 1
   :widths: 22 34 32 12

   * - Test
     - Drives
     - Checks
     - Finding
   * - ``ecf_framing_cut_short``
     - Blocks cut short after half their beats, one beat before their end and after their first beat, one with
       a commit pending that the cutting block start applies, each followed by a good block (N = 8, P = 64, 10%
       gaps)
     - BLOCKS_DROPPED and STRAY_BEATS exact after each case, BLOCKS_DONE and every good block out
     -
   * - ``ecf_framing_early_frame``
     - Early frame starts in frame 1 and on the last beat
     - As above, with the stray beats from the fault to the end of the block counted
     -
   * - ``ecf_framing_missing_frame``
     - Missing frame starts in frame 1 and in the last frame
     - As above
     -
   * - ``ecf_framing_stray_after``
     - One beat without and 17 beats with frame starts between complete blocks
     - As above, and the blocks before them are output
     -
   * - ``ecf_framing_stray_before_first``
     - 25 beats after ENABLE is set and before the first block start
     - As above
     -
   * - ``ecf_framing_stray_disabled``
     - A whole block and 9 beats while ENABLE is 0
     - Every beat stray
     -
   * - ``ecf_framing_long_last_one``, ``_long_last_many``
     - A block followed by one beat, or by 3·P + 5 beats, before the next block start
     - The block is output and the extra beats are stray
     - Long last frame
   * - ``ecf_framing_long_middle``
     - One extra beat at the end of the middle frame and of frame 0
     - The block is dropped and the rest of its beats are stray
     - Long last frame
   * - ``ecf_framing_clear_under_stray``
     - STRAY_BEATS cleared in the middle of a 400-beat stray run
     - The count after the clear lies between 200 and 400, and every read through the model's window
     -
   * - ``ecf_framing_all``
     - The ten cases above in one run at N = 12, P = 100 with 30% gaps and output ready at 60%
     - As above
     -
   * - ``ecf_disable``, ``ecf_disable_backpressure``
     - ENABLE cleared in mid-block with two complete blocks in the pipeline, on the edge that accepts a block
       start, on the edge that accepts a block's last beat, in the last frame, and cleared and set again while
       blocks drain (output ready 100% and 40%)
     - Complete blocks are output and the partial one dropped, STOPPED set once drained and not set when
       ENABLE returns in time, BLOCKS_DONE and BLOCKS_DROPPED exact
     -

.. list-table:: Configuration, start basis and reset
   :header-rows: 1
   :widths: 22 34 32 12

   * - Test
     - Drives
     - Checks
     - Finding
   * - ``ecf_commit_boundary``
     - A new set committed while blocks of the old one go in
     - LAST_BLOCK rank of the new set after its blocks
     -
   * - ``ecf_commit_edge``
     - A COMMIT write completing one edge before, on and after the edge of a block start
     - The block start takes the new set only when the write came first, seen in the output through the model
       and in LAST_BLOCK
     -
   * - ``ecf_commit_back_to_back``
     - A new COMMIT write on the edge where the earlier request applies
     - The earlier set applies there and the later one at the next block start
     -
   * - ``ecf_commit_refused``
     - Three illegal sets (K = N - 1, P·N = 32,768, k_min > k_max) committed under traffic
     - CONFIG set, the request cleared, blocks continue with the old set
     -
   * - ``ecf_commit_shadow_race``
     - A RANK write completing on the edge where a pending request applies
     - The applied set is the old shadow, and the next commit takes the written value
     -
   * - ``ecf_commit_enable_commit``
     - A commit while disabled, ENABLE and COMMIT in one write, and ENABLE cleared with a request pending
     - The first applies at once, the second waits for the first block start, the third applies on the next
       edge
     -
   * - ``ecf_commit_reshape_lower_n``, ``_raise_n``, ``_lower_p``
     - N 32 to 16, N 8 to 32 and P 1,024 to 128, committed behind back-to-back blocks with the output unstalled
     - The longest input stall is at most P_old·N_old + T(N_old, K_old, I_old), four blocks out
     -
   * - ``ecf_corner_drain``
     - A commit applied while earlier blocks still drain against 30% output ready
     - Through the model
     -
   * - ``ecf_corner_cut_short``
     - A block cut short at beat 300, then good blocks
     - Through the model
     -
   * - ``ecf_basis``
     - Both pages written in full and by random strobes while disabled, every word read back, unmapped
       offsets read and written, writes to the active page, to the page of a pending request, to the page of a
       block in flight, and on the edge of a block start
     - PSLVERR and BASIS for every refused write, reads of unmapped offsets zero with PSLVERR, both pages
       free after a stop
     -
   * - ``ecf_basis_drop_page``
     - A partial block dropped by a write clearing ENABLE, with a start-basis write to its page two to four
       edges later, and a partial block dropped by a block start that applies a request for the other page,
       with the write zero to three edges after the block start
     - PSLVERR exactly while the Interface chapter says the dropped block holds its page, STATUS[3] and
       STATUS[4] after each write
     -
   * - ``ecf_reset``
     - Reset with nothing in flight, with a block open and blocks in the pipeline, and with the output held
       and the pipeline full, each followed by an APB access and a beat in the first cycle after reset
     - Every register at its reset value, the first beat accepted as stray, blocks after the reset output
       from the start pages loaded before it
     -
   * - ``ecf_reset_held``
     - A CONTROL write and a FRAMES read whose setup phase falls in reset and whose access phase is held across
       its end
     - Exactly one wait state, no PSLVERR, the write takes effect and the read returns 16
     -
   * - ``ecf_warm_reset``
     - Warm start at N = 16, K = 6, reset while blocks are in flight, then the same warm set again
     - STATUS[6] clear after reset, the first block after reset starts from its page, every block through the
       model
     -
   * - ``ecf_warm_n_change``
     - Warm blocks, N changed to 24 and back, then ENABLE cleared and set again
     - Warm starts only where N and K match, STATUS[6] clear while disabled
     -
   * - ``ecf_reset_random_1``, ``_2``, ``_backpressure``
     - Ten rounds of a random legal set (P·N ≤ 4,096) with random traffic, each ended by ``rst_ni`` at one of
       five points: part way into a block at the input, while a complete block is read or solved before its
       first output beat, part way through a block on the output with output ready at 15 to 60 %, inside an
       APB transfer (in its setup phase, on the edge that ends it or in its access phase), and with a commit
       pending or on the edge of its COMMIT write. Every point comes up once, the rest at random. Reset falls on
       a clock edge or at any 100 ps step inside a cycle, spans 1 to 25 clock edges (one round in ten 41 to
       301) and is released on an edge. A beat with random TUSER and an APB access are offered from the
       releasing edge or one edge later. Traffic then resumes with the reset set, a new random set, or the
       previous N and K in warm mode, sometimes after beats of the lost block without its block start.
       ``_2`` adds 10 % input gaps, ``_backpressure`` runs with output ready at 40 %, long stalls and 20 %
       input gaps.
     - TREADY, TVALID, PREADY, PSLVERR and both interrupts low as reset falls and in every cycle of it. TREADY
       low on the releasing edge and the beat taken on the edge after, the access without a wait state, a
       transfer held across reset completing two edges after the release to its own address without PSLVERR.
       Every register read back at the reset value of the register map and STRAY_BEATS at 1, STATUS[6] clear
       once the new set is enabled, the beats without a block start stray, and every block accepted after a
       reset through the model. Each of the five points reached at least once.
     -
   * - ``ecf_illegal_1``, ``_2``, ``_3``
     - A random legal set and random traffic, then one illegal set of each kind in random order: N below 8 or
       above 32, P below 64 or above 2,048, P·N above 16,384, K below 2 or above 8, K above N - 2, I of 0 or
       above 16, k above K - 2 in fixed and in adaptive rank, k_max above K - 2, k_min above K - 2, and k_min
       above k_max. Each is committed in one of four ways, each taken at least three times a run: part way into
       a block, while disabled, with ENABLE and COMMIT in one write, or by the shadow write that makes a
       pending legal request illegal. New legal sets are committed
       between them, while enabled and while disabled, and a block shaped as the refused set sometimes follows.
       ``_2`` runs with output ready at 60 %, long stalls and 20 % input gaps, ``_3`` with eight more
       illegal sets and P·N up to 8,192.
     - Every shadow and CONTROL write without PSLVERR. After each illegal request CONTROL[1] and STATUS[1]
       read 0, IRQ_STATUS.CONFIG reads 1 and then 0 after its W1C, and the model's active set is the one the
       test last committed. A request made illegal by a shadow write still reads pending in the cycle after
       that write. Every block after a refusal framed and filtered with the set in force, through the model.
       A legal request reads pending until its block start while enabled and is gone on the next edge while
       disabled, with CONFIG clear.
     -

.. list-table:: Random start state, accuracy, model and units
   :header-rows: 1
   :widths: 22 34 32 12

   * - Test
     - Drives
     - Checks
     - Finding
   * - ``ecf_smoke_random_init``, ``ecf_random_5_random_init``, ``ecf_random_6_random_init``,
       ``ecf_reset_random_init``, ``ecf_reset_random_random_init``, ``ecf_reset_random_random_init_2``
     - The smoke, random, reset and random reset tests from a random start state (see Random start state),
       the last with output ready at 60 % and long stalls
     - As the tests they repeat
     -
   * - ``ecf_warm_reset_random_init``, ``_2``
     - ``ecf_warm_reset`` from two random start states
     - As ``ecf_warm_reset``
     - Warm start after reset
   * - ``ecf_exact_n32_k8``, ``ecf_exact_n8_k6``
     - ``tb_ecf_accuracy`` on the two cases of the design review
     - Share of pixels within the same-algorithm and exact-filter bounds of the numeric verification chapter
     - Rayleigh-Ritz step
   * - ``ecf_n8_k2_fixed`` and the other eight accuracy cases
     - ``tb_ecf_accuracy`` on the generated cases
     - As above, without the exact-filter bound
     -
   * - ``ecf_model_selftest``
     - The model on hand-worked cases
     - See Unit testbenches
     -
   * - ``ecf_header``
     - The software register header
     - See Unit testbenches
     -
   * - ``ecf_correlator_unit``, ``_2``, ``_random_init``
     - ``tb_correlator``, seeds 1, 2 and 3
     - See Unit testbenches
     -
   * - ``ecf_solver_unit``, ``_random_init``
     - ``tb_solver`` on the solver vector file
     - See Unit testbenches
     -
   * - ``ecf_jacobi_unit``, ``_11``
     - ``tb_jacobi``, seeds 1 and 11
     - See Unit testbenches
     -
   * - ``ecf_filter_unit_1``, ``_2``, ``_random_init``
     - ``tb_filter``, seeds 1, 2 and 11
     - See Unit testbenches
     -

The accuracy testbench, its cases and its pass rule are described in the numeric verification chapter. Every
line of the test list is marked ``pass``, and the result of each run is in the output of ``make test``.

Of the design review's findings, the test named for the last block without a next block checks that the block
comes out and its latency, and the test lowering N checks that both blocks come out. A stream that stops
because ENABLE is cleared after a complete block is exercised by ``ecf_disable``. The correlator bench checks
that a block followed by nothing hands over its columns, and that its columns are right after N falls from 32
to 16. The solver bench and the model's self-test check the all-zero rules at the solver and in the model, and
``ecf_framing_all`` repeats the long-frame cases under gaps and backpressure, but the review does not name
them.

Unit testbenches
----------------

The unit testbenches take their expected values either from the bench's own implementation of the chapter's
integer formulas, or from vector files that the bit-exact NumPy study of the numeric verification chapter
writes. Both are independent of the RTL and of each other. Each generated vector file names the command that
wrote it in its header.

.. list-table::
   :header-rows: 1
   :widths: 14 30 28 28

   * - Testbench
     - Stimulus
     - Expected values
     - Checks
   * - ``tb_correlator`` (``cfi_ecf_correlator``)
     - Blocks at N = 8 to 32 of random, full-scale, small, zero and single-sample data, random shapes, every
       sample at -32,768 with N = 8, P = 2,048, a fall from N = 32 to 16, and a block followed by nothing.
       Random input gaps, output ready and a block store that holds off for up to 6,000 cycles.
     - Exact sums and trace formed by the bench from the samples as it generates them
     - Forwarded beats unchanged and in order, every column of C and the trace bit for bit, the column index,
       the last-column flag and the configuration, no column while the store is busy, no input stall at full
       rate, and a shortest time of 5 cycles from the last beat to the last column and of 2 cycles to forward a
       beat
   * - ``tb_solver`` (``cfi_ecf_solver`` with the Rayleigh-Ritz and reciprocal square root units)
     - The blocks of ``dv/ecf/tests/cases/solver_vectors.txt``, each with its correlation columns, start page,
       configuration and flags for timed blocks, ENABLE-low cycles, resets in mid-solve and random handshakes
     - The study's ``solve()`` in the formats of the Eigen solver chapter, written by
       ``dv/ecf/unit/gen_solver_vectors.py``
     - At each publication the basis rows, rank, status and RITZ values bit for bit and the start page
       released. H and the zeroed flags at the Rayleigh-Ritz unit's inputs bit for bit. Without reference to
       the vectors: rank at most K - 2, a fixed rank kept unless C is zero, a zero C giving rank 0 with every
       column zeroed and exponent 0, and zeroed vectors written as zero. T(N, K, I) of timed blocks and the
       interval between queued publications equal to the formula with J(K) as measured at the Rayleigh-Ritz
       unit's ports, Hold(N, K, I) exact, T(32, 8, 8) at most 8,192, the warm-valid flag after reset and after
       the last publication. The bench fails when the file leaves a warm start, a warm start with a zeroed
       vector, a refused warm start, a zeroed column or an interval check unexercised.
   * - ``tb_jacobi`` (``cfi_ecf_rsqrt``, ``cfi_ecf_jacobi``)
     - Reciprocal square roots of every input up to 2^16, of each power of two and its neighbours, and of
       40,000 random inputs. Random Hermitian matrices for every K (all-zero, diagonal, rank-deficient, full
       rank and spread), with random zeroed columns carrying full-range values, writes beyond K and a write
       below the diagonal that must be ignored. The 158 cases of ``dv/ecf/tests/cases/jacobi_vectors.txt``:
       106 drawn from seed 1 (every kind above at every K), the 8 x 8 matrix of the bench's seed 11 that five
       sweeps left 5.4 times above the rounding level, and 50 drawn from seeds 2 to 6, each seed giving three
       matrices with clustered eigenvalues and three with eigenvalues spread over 60 dB at K = 8, and one of
       each at K = 6 and 7, and two diagonal matrices (K = 8 and 2) with one entry at 2^36 - 1, whose RITZ
       takes its clamp at 2^24 - 1.
     - The reciprocal square root from the bench's own seed table and integer steps of the Rayleigh-Ritz
       chapter. The vector file from the study's ``jacobi()``, written by ``dv/ecf/unit/gen_jacobi_vectors.py``,
       which also flags a case whose study result misses the rounding level (none at m + 3 sweeps).
     - Reciprocal square root bit for bit and within 2^-25 relative error. J(K) exactly as the chapter's table
       for every K. For the vector file Q, order, RITZ, zeroed count and rank bit for bit. For every solve Q
       unitary within 2^-19 and Q^H H Q diagonal within the rounding level of the Rayleigh-Ritz chapter
       (2^-18 of the norm of H plus 64), a flagged case of the file being the only one allowed to miss it.
       The order a permutation sorted by RITZ with inactive columns last, rank at most K - 2 and rank 0 for a
       zero trace.
   * - ``tb_filter`` (``cfi_ecf_filter`` and ``cfi_ecf_output``)
     - Blocks of one to six pixels at every N from 8 to 32 and every rank 0 to 6, orthonormal, raw, large and
       unit bases, random, full-scale, extreme, clutter and zero data, gains 0 to 15, random input gaps, basis
       write gaps and output ready, and a reset in mid-traffic
     - The bench's own integer formulas of the Filter chapter and the output rounding of the Interface chapter
     - Every filter beat and every output beat, the page release of every block, a done pulse with every last
       beat, one saturation pulse for each saturated sample, the pixel latency of 17 cycles through the filter
       and 2 through the output stage, no input stall at a fixed N of 8, 16 and 32, the stall on a fall of N
       within the Filter chapter's bound, and that both c and y saturate at least once
   * - ``tb_ecf_model_selftest``
     - The model alone
     - Hand-worked values: reciprocal square roots of powers of four and its error bound over every input
       length, output rounding and saturation at the half-way points, a 2 x 2 Rayleigh-Ritz step, the adaptive
       rank rule, counter saturation and the same-edge clear, framing sequences, commit rules, an all-zero
       block, saturation under backpressure, warm starts around ENABLE-low cycles, a rank-one block whose
       eigenvector is known in closed form, and the orthonormality of published vectors for noise blocks
     - Every value listed. The framing and warm cases take the output beats from the model itself, so they
       check its bookkeeping rather than its arithmetic.
   * - ``tb_ecf_regs_header``
     - The software header through a C shim
     - Offsets, fields and constants of the package
     - Every value of the header equal to the package

``tb_solver`` and ``tb_jacobi`` also compare with the transaction-level model when run with ``+model``
(``tb_solver`` then draws its own random blocks instead of reading the file), which the test list does once
for each (``ecf_solver_unit_model`` and ``ecf_jacobi_unit_model``, seed 2). The filter's own orthogonality
check is read by ``tb_filter`` and printed, but the bench does not fail on it.

Both benches read their vector files at run time from ``dv/ecf/tests/cases`` (``+vectors=`` names another
file), so a new vector file needs no new build. They keep their steps as methods of a class declared inside
the bench module. Verilator inlines a module task at every call and unrolls its fixed loops, and with the
steps written as module tasks the initial block of each bench became one C++ function of 100,000 lines
(``tb_jacobi``) and 238,000 lines (``tb_solver``), whose compile had not finished after an hour. As class
methods, each step is compiled once, and both benches run in ``make coverage``.

With the Rayleigh-Ritz unit at m + 3 sweeps, ``make test`` (``ecf_jacobi_unit``, ``_11`` and ``_model``,
seeds 1, 11 and 2) found no solve above the rounding level. The largest error was 0.055 of the rounding level
and the largest unitarity error 6.2 · 10^-7, the same with every seed.

The vector files are written in the formats that the Eigen solver and Rayleigh-Ritz chapters specify (Cn six
bits wider, a working column of magnitude up to 2^27, vectors in s1.26, Q in s1.28, c and σ in s1.27).
They must be written again with their generators when a format changes.

Random start state
------------------

A line with ``+random_init=N`` starts the module named by ``+random_init_module`` (the top by default) from
random two-state values drawn from seed N. In ``tb_ecf`` reset falls before the first clock edge, so reset
control state is set at once while datapath flops and memories keep their random values. The testbench fails
at once if the design still starts unknown.

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Test
     - Module
     - Purpose
   * - ``ecf_smoke_random_init``, ``ecf_random_5_random_init``, ``ecf_random_6_random_init``
     - ``cfi_ecf_top``
     - No output depends on unreset state, and every output beat still equals the model
   * - ``ecf_reset_random_init``
     - ``cfi_ecf_top``
     - Reset values of every register from a random start
   * - ``ecf_reset_random_random_init``, ``_2``
     - ``cfi_ecf_top``
     - Resets under random traffic from a random start, with the reset values and blocks of
       ``ecf_reset_random_1``
   * - ``ecf_warm_reset_random_init``, ``_2``
     - ``cfi_ecf_top``
     - A block in warm mode after power-up and after a reset in mid-traffic starts from its start page, not
       from the unreset warm result
   * - ``ecf_correlator_unit_random_init``
     - ``cfi_ecf_correlator``
     - Sums cleared before the first block
   * - ``ecf_solver_unit_random_init``
     - ``cfi_ecf_solver``
     - Every publication bit for bit from a random start
   * - ``ecf_filter_unit_random_init``
     - ``cfi_ecf_filter``
     - Every output beat from a random start

Formal proofs
-------------

``make formal`` runs SymbiYosys on the three proofs of the block beside those of the color-flow processor. A task
that fails, errors or ends undecided makes SymbiYosys exit with an error, which stops the target. The concurrent
assertions of the modules under proof are part of each proof, beside the harness's own.

Corner turn
~~~~~~~~~~~

The harness ``cfi_ecf_ct_formal`` joins the ingest and the corner turn with ``BankDepth`` set to 16 and drives
TVALID, both TUSER bits, ENABLE, commit requests and the output ready freely after a reset in the first cycle.
A commit offers one of four shapes (P x N of 2 x 2, 3 x 2, 2 x 4 and 4 x 3), applied at once while disabled and
otherwise on the edge that the ingest signals. These shapes are far below the legal P and N and were chosen to
keep the state small. Every sample carries as data the index of its block start, dropped blocks included, and
the harness keeps the indices of released blocks in release order.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Task
     - Engine
     - Result
   * - prove
     - PDR (abc pdr)
     - Unbounded proof of every write address inside the bank and of the concurrent assertions of the ingest
       and the corner turn, 23 assertions in all, a count the script checks.
   * - data
     - BMC (abc bmc3), 24 steps
     - Every sample read out carries the index of the block released in that place, no block is read before it
       is released, and at most four released blocks wait. Bounded to 24 cycles.
   * - reach
     - BMC cover (yices), 24 steps
     - A second and a third block are read out in full within the depth of the data task, so that depth
       reaches blocks read back to back.
   * - order
     - k-induction (yices), induction length 2
     - Unbounded proof that every beat leaves with the block index and in-block position of its read, that
       the k-th block read is the k-th released and is walked pixel-major, and that no beat is lost or added.
       Each sample also carries its position in its block. The prove task's assertions are assumed here, and
       96 assertions of the harness, invariants included, are proved.

Control
~~~~~~~

The harness ``cfi_ecf_ctrl_formal`` joins the control unit and the ingest. The APB master is free within the
protocol, and so are the input stream, the corner turn's grant, the done and saturation events and the solver's
store reads. The solver releases only a page that a complete, unreleased block captured, and block starts wait
while six complete blocks are held. The start-basis store is replaced by one with free read data.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Task
     - Engine
     - Result
   * - prove
     - k-induction (yices), induction length 3
     - Unbounded proof of the four counters (saturation, one step per event, clear on write, a clear meeting an
       event reads 1, read-back), of the start-page rule at the APB port with the release of a dropped block's
       page one edge after the dropping beat, of the races of a window write with a block start, a release and
       a drop, and of the page counts, 41 assertions in all.
   * - races
     - BMC cover (yices), 20 steps
     - A window write on a block start's edge, a write refused on the edge after a dropping beat, and a write
       accepted on the edge after that.
   * - counters
     - BMC cover (yices), 4 steps, free start
     - Each counter at 0xFFFFFFFF meets an event, with and without a clearing write.

Block store
~~~~~~~~~~~

The harness ``cfi_ecf_block_store_formal`` drives the block store sized for 8 samples, with two block and two
publication queue entries. Input beats, block ends, markers, publications and the output ready are free, and an
offered transfer is held until taken. One sample chosen by the solver carries a 1, and every other a 0. The
block number travels in the configuration field and the publication number in the rank field. The script gives
every register without an initial value a zero initial value, which affects only the base case.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Task
     - Engine
     - Result
   * - prove
     - k-induction (bitwuzla), induction length 4
     - Unbounded proof that the chosen sample leaves exactly once, at its place in arrival order and with its
       own markers, that nothing leaves when nothing is stored, that every sample leaves with its own block's
       configuration and publication record, that no sample of an unpublished block leaves, and that occupancy
       stays within the store. Invariants on the store's pointers, block ends and queued block numbers close
       the induction (17 assertions of the harness).
   * - cover
     - BMC cover (bitwuzla), 40 steps
     - Reaches the chosen sample leaving, a full store, a block end on the second sample of a written pair, and
       the chosen sample leaving after the read pointer wraps.

Cover points
------------

The coverage collector of ``tb_ecf`` samples the configuration of every block at its block start, every model
event with its place in the block, every arranged race, input gaps and output stalls, every output beat and
every APB access. ``make coverage`` fails when a bin that is not excluded is missed, and reports the hits.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Group
     - Bins
   * - Configuration
     - N 8, 9 to 15, 16, 17 to 31, 32. P 64, 65 to 255, 256 to 1,024, 1,025 to 2,047, 2,048. P·N 512 to 2,047,
       2,048 to 16,383, 16,384. K each of 2 to 8, K = N - 2. I 1, 2 to 7, 8, 9 to 15, 16. Rank mode, rank (k or
       k_max) each of 0 to 6, start mode, start page, gain 0, 1 to 14, 15. P·N crossed with I, rank mode
       crossed with start mode.
   * - Input events
     - Complete, cut short, early frame, missing frame, stray, dropped by ENABLE, commit while disabled, commit
       at a block start, commit refused, start-basis write refused, warm start, saturated sample. Cut short,
       early frame and ENABLE drop each in the first, a middle and the last frame, missing frame in a middle and
       the last frame.
   * - Races
     - Shadow write at a commit, COMMIT write at a block start, COMMIT write while a request applies, ENABLE
       and COMMIT in one write, ENABLE cleared at a block start and at a last beat, counter clear under events,
       start-basis write at a block start, ENABLE cleared with a request pending
   * - Flow
     - Input gap 0, 1 to 3, 4 or more cycles. Output stall 0, 1 to 3, 4 to 63, 64 or more cycles.
   * - Output
     - Rank 0 to 6 on TUSER, a sample on the rails or not
   * - Register port
     - Read and write of control, shadow, result, counter, start-basis and unmapped offsets, refused
       start-basis write
   * - Reset
     - Idle, block open, output busy, access in the first cycle after reset, access held across reset, warm
       mode in mid-traffic

The race bins are sampled when a test arranges the race, not when the edges are seen to meet. The start-basis
write at a block start in ``ecf_basis`` goes to a page that a pending request already holds, so it is refused
whichever edge the block start falls on.

Planted faults
--------------

``dv/ecf/mutants/table.tsv`` holds 30 faults drawn by the mutant draw script with the block's units and a
fixed seed. The script takes every assignment of each unit's files outside simulation-only regions and
assertion macros, changes its first operator that one of a fixed list of rules matches (``==`` to ``!=``,
``&&`` to ``||``, ``<`` to ``<=``, ``+`` to ``-``, a 1'b1 to 1'b0 and so on), and files the line as control when
the unit is the control unit or the line names a control word (valid, ready, count, last, enable, pending,
bank, release, done and the like), else as datapath. It draws half of the rows from each class and spreads
them over the units in turn. Each row names the test that runs against it, the test the script assigns to the
unit. The split follows the word list, so a state flag whose name holds none of the words is filed as
datapath.

``make mutants`` applies each fault to a copy of the repository and runs the row's test there. A fault is
killed when the test fails, by a check, an assertion or the testbench watchdog. A wall-clock time-out, a copy
that does not build and a line that can no longer be found are not kills, and the target fails while any
fault is neither killed nor waived in ``dv/ecf/mutants/waivers.tsv``, which holds two waivers with their
reasons (e24 and e31). The result of every row is in the target's output.

The script leaves out the regions under ```ifndef SYNTHESIS`` but not those under ```ifdef FORMAL``. In release
1.1 the line of the earlier e31, in the Rayleigh-Ritz angle engine, was rewritten, so that row left the table
and one more was drawn. The new e31 lies in the corner turn's formal-only properties, which the simulator does
not build. The corner turn's order proof ends in an error under it, and it is waived.

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 18 44

   * - Fault
     - Unit
     - Class
     - Operator
     - Test
   * - e01
     - Rayleigh-Ritz
     - control
     - zero to one
     - ``ecf_jacobi_unit``
   * - e02
     - Block store
     - control
     - ``==`` to ``!=``
     - ``ecf_random_backpressure``
   * - e03
     - Solver
     - control
     - ``==`` to ``!=``
     - ``ecf_solver_unit``
   * - e04
     - Control
     - control
     - ``&&`` to ``||``
     - ``ecf_random_1``
   * - e05
     - Filter
     - control
     - ``==`` to ``!=``
     - ``ecf_filter_unit_1``
   * - e06
     - Corner turn
     - control
     - ``==`` to ``!=``
     - ``ecf_random_1``
   * - e07
     - Correlator
     - control
     - zero to one
     - ``ecf_correlator_unit``
   * - e08
     - Ingest
     - control
     - zero to one
     - ``ecf_framing_all``
   * - e09
     - Output
     - control
     - zero to one
     - ``ecf_random_backpressure``
   * - e10
     - Rayleigh-Ritz
     - control
     - one to zero
     - ``ecf_jacobi_unit``
   * - e11
     - Block store
     - control
     - ``!=`` to ``==``
     - ``ecf_random_backpressure``
   * - e12
     - Solver
     - control
     - ``==`` to ``!=``
     - ``ecf_solver_unit``
   * - e13
     - Control
     - control
     - ``==`` to ``!=``
     - ``ecf_basis_drop_page`` (``ecf_random_1`` no longer catches it since the solve time changed)
   * - e14
     - Filter
     - control
     - ``&&`` to ``||``
     - ``ecf_filter_unit_1``
   * - e15
     - Corner turn
     - control
     - one to zero
     - ``ecf_random_1``
   * - e16
     - Solver
     - datapath
     - ``+`` to ``-``
     - ``ecf_solver_unit``
   * - e17
     - Rayleigh-Ritz
     - datapath
     - zero to one
     - ``ecf_jacobi_unit``
   * - e18
     - Block store
     - datapath
     - drop ``!``
     - ``ecf_random_backpressure``
   * - e19
     - Output
     - datapath
     - zero to one
     - ``ecf_random_backpressure``
   * - e20
     - Corner turn
     - datapath
     - ``+`` to ``-``
     - ``ecf_random_1``
   * - e21
     - Filter
     - datapath
     - ``+`` to ``-``
     - ``ecf_filter_unit_1``
   * - e22
     - Ingest
     - datapath
     - zero to one
     - ``ecf_framing_all``
   * - e23
     - Correlator
     - datapath
     - ``<`` to ``<=``
     - ``ecf_correlator_unit``
   * - e24
     - Solver
     - datapath
     - zero to one
     - ``ecf_solver_unit``
   * - e25
     - Rayleigh-Ritz
     - datapath
     - ``+`` to ``-``
     - ``ecf_jacobi_unit``
   * - e26
     - Block store
     - datapath
     - ``<`` to ``<=``
     - ``ecf_random_backpressure``
   * - e27
     - Output
     - datapath
     - ``+`` to ``-``
     - ``ecf_random_backpressure``
   * - e28
     - Corner turn
     - datapath
     - ``+`` to ``-``
     - ``ecf_random_1``
   * - e29
     - Filter
     - datapath
     - ``+`` to ``-``
     - ``ecf_filter_unit_1``
   * - e30
     - Ingest
     - datapath
     - ``-`` to ``+``
     - ``ecf_framing_all``
   * - e31
     - Corner turn
     - control
     - ``==`` to ``!=``
     - ``ecf_random_1``

Coverage runs
-------------

``make coverage`` builds every testbench of the test list in Verilator with line and user coverage, runs every
``pass`` line that ``dv/ecf/coverage/skip.txt`` does not list, merges the results and reports line and branch
coverage of ``rtl/*.sv``, the cover bins of the test plan and the cover properties of the RTL. The target fails
when a build or a run fails, when a report section is missing, when line or branch coverage is below 90%, when
a test-plan bin is missed and not excluded, or when an exclusion no longer matches a coverage point. The RTL
cover properties are reported but do not fail the target. The figures are in the target's output.

``dv/ecf/coverage/exclusions.txt`` excludes the regions under ```ifndef SYNTHESIS``, which hold assertion
bookkeeping that is never built into the block, and the five constant functions of ``cfi_ecf_jacobi``
(position permutation, Q source, H block, block table and round table) and the level count of
``cfi_ecf_flt_csa``, which run only at elaboration, so Verilator never counts their lines. No cover bin is
excluded.

.. list-table:: Tests left out of the coverage run
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Reason
   * - ``ecf_smoke_random_init``, ``ecf_random_5_random_init``, ``ecf_random_6_random_init``,
       ``ecf_reset_random_init``, ``ecf_warm_reset_random_init``, ``ecf_warm_reset_random_init_2``,
       ``ecf_reset_random_random_init``, ``ecf_reset_random_random_init_2``,
       ``ecf_correlator_unit_random_init``, ``ecf_solver_unit_random_init``, ``ecf_filter_unit_random_init``
     - Verilator's random reset reaches the testbench as well as the design and has no form that starts the
       design alone
   * - ``ecf_header``
     - Compares the software header with the package and instantiates no RTL
   * - ``ecf_model_selftest``
     - Checks the model alone and instantiates no RTL

Not checked
-----------

* Counter saturation at 0xFFFFFFFF is not reached in a simulation of useful length. The control's proof covers
  it, and the model's self-test checks the model's own saturation.
* The exact cycle of a counter, status bit, STOPPED or interrupt is not checked, only that it falls within
  the windows above. The same-edge rule for a status event and its clearing write is checked only as far as
  the port events decide it. That of a counter is proved in the control's proof.
* The rule that ``s_axis_tready_o`` is low only between blocks is checked within blocks and in steady state
  (see Input ready). Between blocks outside steady state only the stall bounds of the throughput and reshape
  tests apply.
* The latency bound is checked only in the three latency tests, and the steady-state stall of small blocks
  only in the throughput tests.
* When an ENABLE-low cycle falls inside a publication window, either start of the next block is accepted.
* The orthogonality check of the scoreboard skips pixels on the rails, blocks with unwritten start words and
  blocks with two candidate results.
* The random reset tests let at least one full round pass between two resets, so no reset falls in the
  first cycles after another. The Interface chapter names the wait state only for a transfer whose setup
  phase fell in reset. A transfer whose access phase is cut by reset is held to the same outcome, which
  follows from PREADY rising on the first edge at which ``rst_ni`` is high.
* The illegal-set tests never decide an illegal request on the edge of a block start.
* The solver and Rayleigh-Ritz unit testbenches are not compared with the transaction-level model in the
  test list (see Unit testbenches).
* The corner-turn proofs use shapes below the legal range, and the unbounded order proof assumes the prove
  task's assertions. The block-store proof uses a store of 8 samples. The control's proof leaves out the
  start-basis store's contents, and its release race has no cover trace, because a block takes at least 512
  beats.
* The start-basis write at a capturing block start does not decide its own outcome in ``ecf_basis`` (see
  Cover points). An APB access held across the end of reset is tested for a CONTROL write and a FRAMES read
  only.
