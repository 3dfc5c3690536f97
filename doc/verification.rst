System verification
===================

The top-level testbench drives ``cfi_top`` through its three ports and checks everything it writes against a
transaction-level reference model. The model and the tests were written from the interface specification, the
microarchitecture chapters, the shared package and the ports of the top module, without the RTL bodies. Where
the two disagree, the specification decides which one is fixed.

Testbench
---------

The testbench is built from plain classes joined by mailboxes and direct calls. There is no UVM. Every test
runs the same environment and differs only in the stimulus it queues and the knobs it sets.

.. list-table::
   :header-rows: 1

   * - Component
     - Job
   * - Configuration class
     - Draws a legal configuration over the full range (E 4 to 32, order 0 to 4 with E ≥ order + 2, G 16 to
       1,024, B 1 to 16, E·G·B ≤ 32,768, every Ka and Kl, F, thresholds, flash settings, base and pitch). Size
       knobs cap E·G·B and F so that a test stays short.
   * - Basis
     - Orthonormal polynomial bases by modified Gram-Schmidt in real arithmetic, rounded to s1.30, and random
       orthonormal bases from random vectors by the same procedure.
   * - Stream source
     - Builds groups in the beamformer's order with one framing fault where asked (early or missing firing
       start at any beat, cut short at any beat, stray beats), with data that is random, small, zero, full
       scale, alternating in sign, or polynomial clutter with a tone and noise.
   * - Stream driver
     - Drives the AXI4-Stream port with optional random gaps and counts the cycles in which TVALID is high and
       TREADY low after the first accepted beat.
   * - APB driver
     - Zero-wait APB4 transfers with random PPROT, using the register offsets of the shared package.
   * - Memory model
     - AXI4 write slave with random AWREADY and WREADY, random or fixed B delays, a full hold, and SLVERR,
       DECERR or EXOKAY injection (each counts as an error). It checks the AW fields, 16-byte alignment,
       burst length, 4 KB crossings, WLAST, split records in WSTRB, payload stability under stall, WVALID
       inside a burst, the limit of eight outstanding bursts, BREADY high in every cycle out of reset but the
       first (every cycle with ``+bready_first_cycle``) and the reset values. It pairs W beats with their AW
       even when the data leads, and records how far the data leads and the edge of every B response.
   * - Monitor
     - Feeds the model with every accepted beat and every completed APB access in clock order, and checks
       every APB read against the model.
   * - Scoreboard
     - Compares every record (address and value) and every burst (address and length) with the model, in
       order, and reports what is left over at the end. This checks that every gate and beam of every
       accepted group yields exactly one record, in order. Frames are reported done in order, so when
       ``irq_done_o`` rises with DONE enabled, at least one more frame is done than at its previous rise, and
       every record and every B response of the frames counted so far must have been seen on an earlier edge.
       The same holds for the count of a FRAMES_DONE read in the tests that never clear it.
   * - Watchdog
     - Fails the test after a cycle limit (``+watchdog=N``, default 2,000,000) and when a drain makes no
       progress.

The same testbench builds in Verilator 5.052 for the coverage run. Its knobs are plusargs (``+test``,
``+case``, sizes such as ``+max_samples``, and the memory and gap percentages), so a test line means the same
in both simulators.

A test ends by waiting for the block to drain, reading every status register and counter against the model,
checking both interrupt outputs, and printing ``TEST PASSED`` or ``TEST FAILED``. Any mismatch, assertion or
watchdog expiry fails it.

Reference model
---------------

The system model holds the register file, the shadow and active sets, the commit rules, the framing check,
slots and frames, the counters and the interrupt status. When a group completes, it cuts the group into
ensembles in the corner-turn order (beam outer, gate middle, firing inner) and runs the wall filter and
autocorrelation models on each. When a frame closes, it runs the spatial averaging model over the frame's
lines, with dropped and missing slots outside the box, then the estimator model, the thresholds and the flash
rule, and appends the frame's records and bursts to the expected lists. The numeric stage classes are shared
with the unit testbenches (see the numeric verification chapter).

Events of one clock edge are applied in this order, which follows the specification's table of requests
meeting in one cycle:

#. APB reads, which return the state before the edge.
#. Writes that clear a counter or an interrupt status bit, so an event on the same edge is kept.
#. The accepted stream beat.
#. Every other APB write, so a shadow write lands after a commit that applies on the same edge and a beat on
   the edge that clears ENABLE still belongs to the aborted frame.

The specification leaves three things open at the transaction level, and the model says so rather than guess:

* The latency from a port event to its counter or status bit. Status bits that follow traffic, STATUS[2]
  within eight cycles of a beat or an ENABLE change, and every counter are compared only once the block has
  drained. After a clear under traffic, GROUPS_ACCEPTED, GROUPS_DROPPED and BEATS_DISCARDED may read up to four
  more than the model, and FRAMES_DONE, FLASH_LINES and AXI_ERRORS (which the model counts when a frame closes
  at the input, ahead of the writer) are not checked until the next quiet read. In both cases the model takes
  the read value. A W1C of IRQ_STATUS under traffic likewise leaves the bits it clears open until the next
  quiet read. Only the random tests clear counters or status bits under traffic.
* Whether a page is still held by a group in flight. A coefficient write is checked against the model when
  the page is in use by ENABLE and the active or pending set, or when it is free because the block has drained
  or no group has captured it. Otherwise the model follows PSLVERR, and the directed test asserts the outcome
  it has arranged.
* The exact cycle of frame done. DONE, ABORTED and FRAMES_DONE are compared after the drain, and frame done
  is checked only as coming after the frame's records and B responses.

Tests
-----

Every test runs from a fixed seed with assertions on. ``make test TESTS=top_`` runs them all.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``top_smoke``
     - E = 8, order 1, G = 64, B = 2, F = 2, two frames, every record.
   * - ``top_throughput_*``
     - No TREADY stall after the first beat at E=16 G=512 B=4, E=32 G=1024 B=1, E=4 G=1024 B=8, E=4 G=16 B=1
       with one group per frame, and three random legal sets. Prints ``throughput: <config> stalls=<n>``.
   * - ``top_malformed_first``, ``_last``, ``_handover``, ``_last_slot``
     - Early and missing firing starts and cut-short groups at the first beats, at the last beat, right after
       a bank handover and in the last slot with the next frame directly behind. Stray beats are discarded.
       Records of the good slots, counters and DROPPED.
   * - ``top_commit_boundary_f1``, ``_f2``, ``_f1_cut``, ``_f2_cut``
     - A commit pending at a zero-length frame boundary (back-to-back groups, and a last slot cut short by the
       next frame's group start) changes G and B at the same group size, and a second commit changes them back.
       Every record of the four frames.
   * - ``top_commit_lower_e``
     - E = 32, G = 1,024, B = 1 to E = 4, G = 1,024, B = 8 under full input. Stall at most E_old + 6.
   * - ``top_commit_keep_e``
     - A commit that keeps E and raises G. No stall.
   * - ``top_commit_kl_3_1``, ``_3_2``, ``_1_3``
     - E = 4, G = 1,024, B = 8, Ka = 15, Kl changed at a commit under full input. No stall, every record.
   * - ``top_commit_shrink_g``
     - G 1,024 to 16 with E 4 to 16 and B 1 to 16. Stall at most 2·G_old + G_new + 128, every record.
   * - ``top_commit_race``
     - A shadow write and, separately, a COMMIT write completing from two edges before to three edges after
       the group start that opens a frame, with a request pending. The records show which set each frame took.
       Also ENABLE and COMMIT in one write.
   * - ``top_reconfig_drain``
     - A commit written while the previous frame still drains through a slow memory. Old groups keep their
       set, the next frame takes the new one.
   * - ``top_abort_lower_e``
     - An abort of a partial group at E = 7, then a commit to E = 6 while disabled.
   * - ``top_abort``
     - A group cut short mid-firing with nothing behind it, STATUS shows the frame open, a pending commit, then
       ENABLE cleared. The accepted lines are written, DONE and ABORTED set, the next frame starts at slot 0
       with the new set. Also an abort between slots and with no frame open, and an abort while the input is
       held inside a group behind a full descriptor queue of dropped-slot tokens, with ENABLE set again at
       once.
   * - ``top_coef``
     - Coefficient writes refused with PSLVERR for the active page and for a page held by groups waiting in
       the corner turn behind a held memory, with ENABLE set and clear, and STATUS showing the held page.
       Accepted once free, after a dropped group and after an abort. A new random basis and byte-strobed
       rewrites show in the records.
   * - ``top_e_order2``
     - E = order + 2 for orders 2, 3 and 4, E = 12 at order 2, and E = 32 at orders 0 and 4 with full-scale
       data.
   * - ``top_negative_axis``
     - Alternating real ensembles, R1 on the negative real axis, phase -2048, with and without averaging.
   * - ``top_all_zero``
     - All-zero ensembles give phase, power and variance 0.
   * - ``top_thresholds``
     - Replayed data with power, variance, velocity limit and tissue power set equal to values of chosen
       gates and one step off, and the flash gate count at count - 1, count, count + 1 and 0.
   * - ``top_gates_17_19``
     - G = 17, 18 and 19, partial WSTRB on each line's last beat.
   * - ``top_split_4k``
     - Lines longer than 4 KB and lines starting 48 bytes before a 4 KB boundary, near the top of the 40-bit
       address space.
   * - ``top_large_frame``
     - F = 255 with B = 16 (4,080 lines) at the largest pitch, with grid base bits above the bus width set, and
       F = 255 with B = 1.
   * - ``top_line_pitch_16k``
     - Line pitches above 16 KB whose upper and lower ten bits of the pitch in beats differ, so that the two
       partial products of the line address cannot stand in for each other: 0x5A5A50 with 4,080 lines
       (F = 255, B = 16), 0x4010 with 2,600 lines (F = 200, B = 13), 0x800000 with 4,080 lines and a random
       pitch from 0x4010 up with 2,420 lines (F = 220, B = 11, G = 48). Every record address is checked.
   * - ``top_outstanding``
     - B responses held for 1,200 cycles. Eight bursts outstanding and never nine.
   * - ``top_backpressure``
     - Random AWREADY and WREADY, slow B responses and a 15,000-cycle hold that must reach TREADY. No record
       lost.
   * - ``top_axi_errors``
     - SLVERR, DECERR and EXOKAY on 30% of bursts. AXI_ERRORS and the AXI bit, records unchanged.
   * - ``top_done_timing``
     - B responses held for 3,000 cycles. ``irq_done_o`` stays low until the frame's last B response and
       rises within 200 cycles of it.
   * - ``top_writer_aw_hold``, ``_g98``
     - AWREADY is held low for 200 to 2,000 cycles at a time with open windows of 30 to 300 cycles, WREADY is
       random at 50% and B responses take 200 to 400 cycles (E = 4, G = 256, B = 8, F = 2, six groups). W beats
       must lead their AW by at least a whole burst, the AW side must reach eight outstanding bursts, and every
       record is checked. DONE is cleared at every rise of ``irq_done_o``, so each frame done is checked
       against its B responses. The second run has G = 98, so lines end in a nine-beat burst with a partial
       WSTRB, and a base 240 bytes below a 4 KB boundary.
   * - ``top_writer_empty_frames``
     - Frames in which every slot is dropped (a cut-short first slot, then missing and early firing starts),
       E = 4, G = 64, B = 4, F = 3. Three follow a frame whose last B responses are held by a stalled memory,
       and FRAMES_DONE must stay 0 until the stall ends and then count all four. Three more are sent with the
       memory stalled and nothing outstanding, and each must be reported done during the stall. Five more
       are mixed with good frames under random stall windows. No record is written for them, and every rise
       of ``irq_done_o`` is checked as above.
   * - ``top_registers``
     - Every register's reset value and read-back with byte strobes, unmapped addresses and the unused vectors
       of the coefficient window, thirteen illegal commits, the largest legal set, a sweep of the edge on which
       a dropped group meets the W1C of DROPPED and the clear of GROUPS_DROPPED (both must keep the event from
       the same offset on), and a counter cleared under traffic.
   * - ``top_reset``
     - Reset in mid-frame with bursts outstanding, during a held memory, and in the first cycles of a frame,
       each followed by an APB read and an offered group start in the first cycle after reset. The coefficient
       store keeps its contents through reset.
   * - ``top_bready_first_cycle``
     - The reset test with BREADY also checked in the first cycle after each reset, where it must be low
       because it rises on the first edge after reset. Every test checks that it is high from the second
       cycle on.
   * - ``top_reset_apb_held``
     - An APB write to CONTROL and a read of GATES, each with its setup phase in reset and its access phase
       held across the end of reset. Each takes exactly one wait state and completes to its own address.
   * - ``top_random_*``
     - Random rounds of configuration, basis, malformed and good groups, stream gaps, memory delays and errors,
       with commits pending under traffic, commits while disabled, aborts and resets. Beside the stimulus, a
       register process reads registers, writes thresholds, IRQ_ENABLE, W1C and counter clears, refused
       coefficient writes to the active page, unmapped and zero-strobe writes. ``top_random_slow_memory``
       holds AWREADY at 5% and WREADY at 10% with B delays up to 200 cycles, ``top_random_gaps`` leaves
       gaps before 90% of the beats, and ``top_random_soak_*`` run twelve rounds at full group sizes.
   * - ``top_wide_sums``
     - Full-scale data through bases far from orthonormal (alternating full-scale words and random words), so
       c and y saturate and the autocorrelation and averaged sums reach 67 and 72 bits, every record checked
       against the model.
   * - ``model_selftest``
     - The reference model's filter, sums and estimator codes on hand-worked vectors (rounding ties, both
       saturations, sums above 2^64, the power unit offset, the negative real axis). The same check runs
       whenever the system model is built, so every top-level test fails on a model error.
   * - ``*_bp``
     - The cut-short commit boundary, abort, last-slot and reset tests again with AWREADY at 20%, WREADY at
       30%, B delays up to 100 cycles and stream gaps before 10% of the beats.
   * - ``*_random_init``
     - The smoke, reset and random tests from a random start state of the design (``+random_init=N``). The
       testbench fails such a run when the design starts unknown.

Cover points
------------

The testbench samples these cover groups and prints their totals at the end of each test. The coverage run
reads them from the coverage database.

.. list-table::
   :header-rows: 1

   * - Group
     - Points
   * - Configuration (each frame)
     - E (4, 5 to 8, 9 to 16, 17 to 31, 32), order 0 to 4 crossed with E, E = order + 2, G (16, 17 to 19, 20 to
       255, 256 to 1,023, 1,024), B (1, 2 to 8, 9 to 15, 16), F (1, 2 to 3, more), Ka (1, even, odd, 15), Kl 1
       to 3, page.
   * - Framing
     - Accepted, early, missing, cut short, discarded, abort with a partial group, abort between slots, commit
       while disabled, at a frame boundary and refused. Faults crossed with place in the group (first beats,
       middle, last beat) and slot (first, middle, last). Commits at a boundary crossed with a zero-length gap.
   * - Records
     - Flow and flash flags, phase -2048 and 0, power 0 and 1,023, variance 0 and 255.
   * - Write port
     - Burst of 1, 2 to 15 and 16 beats, burst ending on a 4 KB boundary, partial WSTRB, every BRESP,
       outstanding count up to eight.
   * - Register port
     - Control, shadow, counter, coefficient and unmapped regions, read and write, PSLVERR.

Formal proofs
-------------

``make formal`` runs SymbiYosys and fails when any task fails or ends undecided. Every property of a proof is
also a concurrent assertion that runs in every simulation, except where it names state of the proof harness.

Corner turn
~~~~~~~~~~~

The harness ``cfi_ct_formal`` joins the ingest and the corner turn with ``BankDepth`` set to 8, under the
inputs, shapes and sample tags that the corner-turn chapter describes.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
   * - prove
     - PDR
     - Unbounded proof of bank ownership, release with a well-formed descriptor, read order, queue room, the
       bound of six beats in flight and the invariants that close the induction (19 assertions).
   * - data
     - k-induction, induction length 4
     - Unbounded proof that every sample of the k-th group read carries tag k, and that at most four
       well-formed groups are released and not yet read. The assertions of the prove task are assumed.

The induction of the data task is closed by 63 further assertions: the pointers of the descriptor and output queues, the banks and firing lengths of the
queued descriptors, the reader's address walk and strides, the ingest's position and its firing-length
pipeline, the first beats in flight, and the tag held by every bank word, port register, pipeline stage and
output queue entry. A group's first beat is followed by at least three more, so at most two groups begin among
the six beats in flight. The assertions on corner-turn and ingest state alone are also concurrent assertions of
those modules (``CtOutPointers``, ``CtQueuePointers``, ``CtQueueBanks``, ``CtQueueLengths``, ``CtReadSeq``,
``CtReaderStrides``, ``CtReaderWalk``, ``CtFlightBound``, ``CtFlightFirsts``, ``CtFlightActive``,
``CtFlightIdle``, ``IngestFrameLimits``, ``IngestFillLimit``, ``IngestReleaseFull`` and the ingest's range and
address checks). Those that name harness state (the tags, the offered shapes, the size each bank was released
with and the age of the ingest's frame configuration) exist only in the harness. In simulation the scoreboard
checks the data that they describe.

Control counters
~~~~~~~~~~~~~~~~

The harness ``cfi_ctrl_formal`` drives every input of ``cfi_ctrl`` freely after a reset in the first cycle and
assumes only the APB protocol (an access phase follows its setup phase with the same address and direction).
For each of the six counters it proves the counter assertions of the control chapter: a write to the
counter's address clears it and an event on the same edge makes it 1, an event adds exactly one below
0xFFFFFFFF and leaves 0xFFFFFFFF unchanged, the counter holds otherwise, and a read returns it. The decode is
also proved to use the address of the access phase.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
   * - prove
     - k-induction, induction length 2
     - Unbounded proof. The induction step starts from any state, so it covers a counter at 0xFFFFFFFF.
   * - cover
     - BMC cover, 4 steps, from a free start without reset
     - Reaches, for every counter, an event at 0xFFFFFFFF without a write, and an event at 0xFFFFFFFF with a
       clearing write on the same edge, so neither case is proved vacuously.

AXI writer
~~~~~~~~~~

The harness ``cfi_wr_formal`` drives ``cfi_axi_writer`` with a 16-bit address after a reset in the first cycle.
The line stream has gaps and offers frame-close tokens and lines of 1 to 127 gates in any order, with any
16-byte aligned grid base, any pitch below 4 KB, line indices 0 to 15 and any record values. These lines are
shorter than the specification's 16 to 1,024 gates but reach every burst length from 1 to 16 beats, two bursts
per line and the 4 KB cut. The memory model keeps AWREADY and WREADY free and gives a B response, held until it
is taken, only for a burst whose AW and last W beat it has taken.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
   * - count
     - k-induction, induction length 2
     - Unbounded proof that at most eight bursts are outstanding, both at the pins and in the writer's own
       credit count, and that no B response is taken while none is outstanding. The burst queue's outputs and
       the planner's burst valid are cut points, so the proof holds for any burst contents.
   * - page
     - k-induction, induction length 2
     - Unbounded proof that AWLEN is below 16 and no burst crosses a 4 KB boundary, with every queued burst
       aligned and inside its page.
   * - wchan
     - k-induction, induction length 2
     - Unbounded proof that AW is raised only when the beats of every burst issued so far, its own included,
       have been committed to the data buffer, that WVALID stays high inside a burst, that no W burst passes 16
       beats and that the W output register loads only from a filled prefetch queue.
   * - order
     - BMC, 20 steps
     - The k-th W burst, for a k chosen by the solver, has AWLEN+1 beats of the k-th AW with WLAST on its last
       beat only. Bounded.
   * - data
     - BMC, 14 steps
     - For a record index chosen by the solver, the record leaves in the W lane that follows the records
       before it in input order, strobed lanes form a prefix of the beat, and no strobed lane lies beyond the
       records taken. Bounded.
   * - progress
     - k-induction, induction length 3
     - Unbounded proof that, with AWREADY and WREADY high, a buffered burst at the head of the AW queue with
       fewer than eight bursts outstanding, or at the head of the W queue, leaves within one cycle. A wait
       for B responses at the outstanding limit or the frame queue is not bounded by this proof.

The inductions are closed by further assertions: the writer's AW accepted count equals its issue count less a
pending AWVALID, the harness counts equal the writer's, lines in the input buffer and in the planner's pipeline
and line queue have 1 to 1,024 gates and an aligned address, the planner's in-flight count and line queue
pointers agree, the queue windows are at most eight entries, every queued burst ends at the planner's running
beat count less the later bursts, the AW and W channels start at the beats issued and loaded so far, the
prefetch holds the beats committed and not yet fetched, and it is two beats ahead once two beats were committed
two cycles before. Each of these is also a concurrent assertion of the writer or planner
(``AcceptedIssued``, ``InLineLegal``, ``LinesLegal``, ``LineCountBound``, ``LineQueuePointers``,
``QueueWindows``, ``QueueChained``, ``AwOrigin``, ``WOrigin``, ``FetchSplit``, ``FetchNear``, ``WBurstHeld``,
``WRegister``), except the match of the harness counts. The order and data tasks check harness state, and
their concurrent counterparts in the writer check every burst and record rather than a chosen one:
``BurstBeatsMatchLen`` compares a log of AWLEN values with the beats of each W burst, and ``WRecordsInOrder``
compares every strobed lane with a log of the records taken.

PDR did not converge on the order and data tasks within about five minutes, and their chosen-index state has
no invariants that would close an induction, so both are bounded. Their depths reach only the first bursts and
records after reset, because the solver time grows steeply beyond them, so they add little beyond the
simulation assertions.

Not covered
-----------

* Counter saturation at 0xFFFFFFFF cannot be reached from the ports in a simulation of useful length, and the
  testbench does not force internal state, so saturation is not tested in simulation. It is proved formally
  (see Formal proofs).
* The same-edge rule for a counter or status event and its clearing write is checked in simulation only as
  consistency between DROPPED and GROUPS_DROPPED, because the latency from the port to the event is not
  specified. For the counters it is proved formally at the control unit's ports. The same-edge rule of the
  status bits is not proved.
