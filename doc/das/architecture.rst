Delay-and-sum beamformer architecture
=====================================

The delay-and-sum beamformer is a pipeline of six units on one clock. The ingest writes each firing's channel
records into one half of the lanes' channel buffers, the line generator turns the firing's line table entries
into one focal point a cycle and broadcasts it to 32 lanes, every lane forms the delayed, rotated and weighted
contribution of its channel, the summation adds the 32 contributions into one output sample, and the output
unit sends the samples on the stream. The control unit holds the registers and the geometry pages.

.. code-block:: text

                      write bus (delayed)
   s_axis ──> ingest ───────────────────────────┐
               │ descriptor, half release        v
               v                          ┌─> lane 0 ──┐
             line generator ──> fan-out ──┼─> ...      ├──> summation ──> output ──> m_axis
               ▲  ▲  (line table)   (x4)  └─> lane 31 ─┘                   │
               │  └──────────────── credits ───────────────────────────────┘
   apb <──> control ──> geometry pages (positions, windows) to every lane
   irq <───────┘ <──── firing events, done, saturated

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Chapter
   * - Control and geometry pages
     - ``cfi_das_ctrl``, ``cfi_das_ctrl_pages``
     - Control
   * - Ingest
     - ``cfi_das_ingest``
     - Ingest
   * - Line generator, with the line stepping and the half-width reciprocal
     - ``cfi_das_linegen``, ``cfi_das_lg_step``, ``cfi_das_lg_recip``
     - Line generator
   * - Lane (32 instances), with the delay, the square root, the rotation and the apodization
     - ``cfi_das_lane``, ``cfi_das_lane_delay``, ``cfi_das_lane_sqrt``, ``cfi_das_lane_rotate``,
       ``cfi_das_lane_apod``
     - Lane
   * - Summation
     - ``cfi_das_sum``
     - Summation
   * - Output
     - ``cfi_das_output``
     - Output

Types, widths, latencies and register offsets live in ``cfi_das_pkg``. The block shares only the library
modules with the other blocks: ``cfi_skid``, ``cfi_fifo``, ``cfi_sram_1p``, ``cfi_sram_1r1w`` and the
assertion macros. Every memory larger than 4,096 bits is reached through one of the two RAM wrappers.

Interfaces between units
------------------------

The descriptor stream is a valid and ready handshake. Everything after the line generator's issue is a fixed
pipeline without backpressure: the line generator issues a sample only against a credit of the output queue,
so nothing between the issue and the queue ever has to wait.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
     - Meaning
   * - Ingest
     - Line generator
     - ``desc_valid``, ``desc_ready``, ``desc`` (``cfi_das_desc_t``)
     - One descriptor per firing that passes the first-line check, pushed on the edge that accepts its
       firing start: the configuration snapshot, first line, group bit, half and effective channel mask
   * - Ingest
     - Line generator
     - ``fill_release``, ``fill_drop``
     - The firing in the write half is complete (its half becomes readable) or dropped
   * - Line generator
     - Ingest
     - ``read_release``
     - The last issue of the firing in the read half, which is then free for the writer
   * - Ingest
     - Lanes
     - ``write`` (``cfi_das_write_t``)
     - Four samples of one beat for the four lanes of one quad, delayed by IngestWriteDelay cycles
   * - Line generator
     - Lanes, summation
     - ``issue`` (``cfi_das_issue_t``)
     - One (line, depth, slot) a cycle, through two registered fan-out stages of four copies, one copy for
       every eight lanes. The summation takes the tag of the first copy
   * - Lanes
     - Summation
     - ``lane_out`` (``cfi_das_lane_out_t`` x 32)
     - Each lane's contribution, LaneLatency cycles after the lane took the issue
   * - Summation
     - Output
     - ``sum_valid``, ``sum_sample`` (``cfi_das_sample_t``)
     - One output sample, SumLatency cycles after the lane outputs of its last slot
   * - Output
     - Line generator
     - ``credit``
     - One pulse for every sample taken on the port
   * - Control
     - Ingest
     - ``enable``, ``active_cfg``, ``pending_cfg``, ``commit_pending``, ``commit_apply``
     - The configuration a firing start captures, and the commit it applies
   * - Ingest, output
     - Control
     - firing start, complete, drop, cut short and stray events, ``firing_done``, ``saturated``
     - Counters, status, interrupts and the page holds
   * - Control
     - Line generator
     - ``line_req``, ``line_access``, ``line_ack``, ``line_rdata``
     - The register window into the line table
   * - Control
     - Lanes
     - ``positions``, ``window``
     - Both geometry pages, read by every lane every cycle

The configuration travels with the firing. The ingest captures it on the edge that accepts the firing start,
and no unit after the ingest reads the live registers.

Latencies and the credit loop
-----------------------------

.. list-table::
   :header-rows: 1

   * - Constant
     - Cycles
     - From, to
   * - IssueFanout
     - 2
     - ``issue`` to the lanes' ``issue_i``
   * - LaneReadLatency
     - 21
     - the lane's ``issue_i`` to its buffer read
   * - RamLatency
     - 23
     - ``issue`` to the buffer read (IssueFanout + LaneReadLatency)
   * - LaneWriteLatency
     - 1
     - the lane's ``write_i`` to its buffer write
   * - IngestWriteDelay
     - 22
     - a beat's acceptance to ``write`` (RamLatency - LaneWriteLatency)
   * - LaneLatency
     - 37
     - the lane's ``issue_i`` to ``lane_out``
   * - SumLatency
     - 10
     - ``lane_out`` of the last slot to ``sum_valid``
   * - QueueToPort
     - 4
     - ``sum_valid`` to ``m_axis_tvalid_o`` on an empty queue
   * - CreditReturn
     - 1
     - the edge that takes a sample to ``credit``
   * - CreditLoop
     - 54
     - IssueFanout + LaneLatency + SumLatency + QueueToPort + CreditReturn
   * - OutQueueDepth
     - 128
     - samples the output queue holds, and the line generator's credits after reset

A credit is held by a sample from its issue until the cycle after the edge that takes it on the port. The queue
is deeper than the whole loop, so with the port ready the line generator never waits for a credit and the port
sends one sample every P cycles. The output chapter gives the derivation. An assertion of the top checks
OutQueueDepth ≥ CreditLoop, and another checks that the samples between the issue and the port never exceed
OutQueueDepth.

With the reader idle, the first sample of a firing reaches the port about 16 cycles (the fetch and the point
pipeline) plus CreditLoop - CreditReturn cycles after the firing's last beat, well inside the 128 cycles that
the interface allows.

Half handover
-------------

Each lane holds two halves of its channel buffers. The ingest writes a firing into the half it owns while the
lanes read the other. The ingest releases its half on the edge that accepts the firing's last beat, and the
line generator may issue from it in the next cycle. The line generator releases the half with the firing's last
issue, and the ingest may accept beats for it in the next cycle. A dropped firing never releases its half,
which the next firing then fills again.

Ownership changes hands at the ingest's acceptance and at the line generator's issue, but the buffers are
reached later: a read RamLatency cycles after its issue, and a write LaneWriteLatency cycles after the write bus,
which the ingest delays by IngestWriteDelay, so RamLatency cycles after the beat's acceptance in all. Writes and
reads therefore reach the buffer ports in the order in which ownership changed, the last reads of a half come
before the first writes of the next firing into it, and the handover costs no cycle in either direction.

The top carries two assertions on this timing, run in every simulation (HalfOneSideAtPorts and
HalfReadOwnFiring): writes and reads never meet on one half at the buffer ports, and every read finds its half
last written by its own firing, whose last beat has landed. A firing is named there by its count of firing
starts, on the write bus by its first write (sample 0 of quad 0, slot 0). With IngestWriteDelay shortened by four
cycles in a copy of the package, ``das_finding3_over_by_4`` stops on HalfOneSideAtPorts.

Half ownership proof
~~~~~~~~~~~~~~~~~~~~

``make formal-das_halves`` runs SymbiYosys on the ingest and the line generator RTL together
(``dv/das/formal/halves.sby``, harness ``cfi_das_halves_formal``). The harness drives every input freely: the
stream with any TUSER pattern and gaps, ENABLE, line table accesses at least three cycles apart, and credits for
issued samples. The configuration captured at each firing start is one of four small shapes (C x N_in of
4 x 2, 8 x 1, 36 x 1 and 4 x 3, so W of 2, 2, 9 and 3 beats, with M·N_out of 2, 2, 2 and 1), and the first
line is free, so firings are also dropped for their first line, cut short and dropped by ENABLE. The line
table and line-state macros are cut free (their read data is any value), which leaves the control of both
units as it is and drops only the geometry.

The lanes are replaced by the buffer-port timing. A write reaches the ports RamLatency cycles after its beat's
acceptance and a read RamLatency cycles after its issue, so the two sides meet the ports in the order of
acceptance and issue, shifted by the same number of cycles. The harness therefore checks the port properties
at acceptance and issue, and checks separately that the write bus carries every accepted beat exactly
IngestWriteDelay cycles later, with IngestWriteDelay + LaneWriteLatency = RamLatency.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Properties
   * - bmc
     - bounded model check, depth 36
     - The write bus timing above, writes and reads never meet on one half, every read finds its half last
       written by its own firing with that firing's last beat written, a firing is issued only after it was
       released, and never more than two firings are released
   * - cover
     - cover, depth 28
     - The third firing writes a half that the reader has handed back while the other half is read (step
       21), and is then read from that half (step 23)

The proof is bounded: it covers every input sequence of 36 cycles from reset, which holds both handovers of one
half and the first reads after its reuse, but not longer sequences of drops and reuses. In the runs so far the
bmc task passed in 3 to 6 minutes and the cover task in 1.5 to 4.5 minutes, depending on the machine's load. Two faults planted by hand fail the bmc
task with a trace from reset: a write bus taken one stage early from the ingest's delay line
(HalvesWriteTiming, step 24), and a read release on the edge that loads the firing's last issue instead of
with it (HalvesReadOwnFiring, step 21). An unbounded proof by PDR on the same harness was tried by hand and
had not finished after 15 minutes, so it is not run.

Clock and reset
---------------

The block has one clock, ``clk_i``, at 360 MHz (2,778 ps), and one active-low asynchronous reset, ``rst_ni``,
released synchronously. Control state and every valid bit are reset. Datapath registers, the channel buffers,
the line table and the geometry pages are not reset, and every datapath register is qualified by a reset valid
bit before it reaches a port or a control decision. In reset no port accepts or offers a transfer, and every
firing in flight is lost. The line generator's credits return to OutQueueDepth with the queue emptied in the
same reset.
