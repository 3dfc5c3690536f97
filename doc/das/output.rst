Output
======

The output unit (``cfi_das_output``) holds the samples of the summation in the output queue and sends them on
the block's AXI4-Stream master. The line generator issues a sample only against a credit of this queue, so the
queue has no ready towards the summation and never overflows. The unit returns one credit for every sample
taken on the port, sets TUSER and TLAST from the sample's markers, and reports the events that the control
unit counts.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - clock and active-low asynchronous reset
   * - ``valid_i``, ``sample_i``
     - in
     - 1, ``cfi_das_sample_t``
     - one output sample from the summation, with no ready
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1, 1
     - handshake of the block's output port
   * - ``m_axis_tdata_o``
     - out
     - 32
     - I in [15:0], Q in [31:16]
   * - ``m_axis_tuser_o``
     - out
     - 2
     - [0] first sample of the firing, [1] the firing's group bit on its first sample, zero otherwise
   * - ``m_axis_tlast_o``
     - out
     - 1
     - last sample of the firing
   * - ``credit_o``
     - out
     - 1
     - one-cycle pulse from a register, in the cycle after every edge that takes a sample
   * - ``firing_done_o``, ``firing_done_page_o``
     - out
     - 1, 1
     - high in the cycle whose ending edge takes the last sample of a firing, with the firing's geometry page
   * - ``saturated_o``
     - out
     - 1
     - high in the cycle whose ending edge takes a saturated sample

The parameters ``Depth`` (OutQueueDepth) and ``Loop`` (CreditLoop) are set to other values only by the formal
harness.

``firing_done_o`` and ``saturated_o`` are combinational from ``m_axis_tready_i`` and the port registers. The
control unit counts them on the same edge that takes the sample, and releases the firing's page on that edge,
as the interface requires.

Queue
-----

The queue is a ``cfi_sram_1r1w`` of OutQueueDepth = 128 words of 37 bits (``cfi_das_sample_t``), which the
wrapper maps to two fakeregfile_64x64 macros. A write pointer takes every sample in the cycle it arrives. A read
is issued when the memory holds a sample and the prefetch buffer has room for it and for the read already in
flight. The memory's read data, one cycle later, is pushed into a four-entry prefetch buffer (``cfi_fifo``),
and the port register loads from the head of that buffer when it is empty or its sample is being taken. The
prefetch buffer keeps ``m_axis_tready_i`` off the memory's read enable.

A read and a write never reach one word in one cycle, because a word is read only after it was written and a
word is written again only after its sample has left the memory.

.. list-table:: Latencies
   :header-rows: 1

   * - Path
     - Cycles
   * - ``valid_i`` to ``m_axis_tvalid_o``, empty queue (QueueToPort)
     - 4
   * - edge that takes a sample to ``credit_o`` (CreditReturn)
     - 1

Credits
-------

The line generator starts from reset with OutQueueDepth credits, takes one for every output sample it issues
(a pair of slots at C > 32 takes one) and gets one back with every ``credit_o`` pulse, which it may spend in the
same cycle. A sample therefore holds its credit from its issue until the cycle after the edge that takes it,
and the samples holding credits are all somewhere between the issue and the port register. Their number never
exceeds OutQueueDepth, so the queue cannot overflow.

For the port to send one sample a cycle without a gap, a credit must come back before the line generator runs
out. The loop from an issue to the return of its credit is

.. code-block:: none

   CreditLoop = IssueFanout + LaneLatency + SumLatency + QueueToPort + CreditReturn
              = 2 + 37 + 10 + 4 + 1 = 54 cycles

and the queue is deeper than the loop (128 against 54), so with ``m_axis_tready_i`` held high the line
generator never waits for a credit. An assertion checks OutQueueDepth ≥ CreditLoop with the package's values.

Port
----

TVALID, TDATA, TUSER and TLAST are registers. Once TVALID is high the register holds its sample until it is
taken. With ``m_axis_tready_i`` high and samples in the queue the port sends one sample every cycle.

In reset TVALID, TDATA, TUSER, TLAST and ``credit_o`` are low, and every sample in the queue is lost.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - QueueCoversCreditLoop
     - the queue is at least as deep as the credit loop
   * - QueueNoOverflow, QueueStoredInRange, QueuePrefetchRoom
     - a sample arrives only while fewer than OutQueueDepth samples are held between the queue's input and the
       port, the memory's count stays in range, and the prefetch buffer has room for every read
   * - QueueValidKnown, QueueSampleKnown
     - the input valid is never unknown, and neither is an arriving sample
   * - QueueFirstOpens, QueueInsideFiring
     - on the input, a firing's first sample follows the previous firing's last, and every other sample falls
       inside an open firing
   * - OutputAxis_hold, OutputValidKnown, OutputAxisKnown
     - TVALID held with a stable sample until taken, and never unknown, with TDATA, TUSER and TLAST known
       while it is high
   * - OutputFirstOpens, OutputInsideFiring, OutputGroupOnFirst
     - the same framing on the port, and TUSER[1] only on a first sample
   * - OutputCreditAfterTaken
     - a credit follows an edge that took a sample

Cover points mark backpressure, a full prefetch buffer, a taken saturated sample and a queue holding at least a
whole credit loop of samples.

Order proof
-----------

``make formal-das_order`` runs SymbiYosys on the summation and the output unit together
(``dv/das/formal/order.sby``, harness ``cfi_das_order_formal``). The harness stands in for the line generator
and the lanes. It issues samples against the queue's credits with free choices of timing, slot pairing, firing
length, markers on either slot of a pair, page and shift, passes the tag through two fan-out stages, and
gives the lanes a fixed delay (``TagDelay`` = 2) with zero data. The queue has ``Depth`` = 3 and the prefetch
buffer its four entries. Reset is applied in the first cycle only, and the port's ready is free.

One sample, chosen freely among the samples that open a firing, is issued with the group bit set, and every
other sample without it. The harness counts the samples issued before it that have not yet left (``ahead_q``).

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Properties
   * - prove
     - k-induction, depth 24, unbounded
     - The watched sample leaves exactly when every sample issued before it has left, carries TUSER[0], and
       leaves once, so no sample is lost, added or reordered between the issue and the port. No sample is
       taken that was not issued, and the harness's credits plus the samples in flight always equal the
       depth. The one-expression forms of the units' own assertions (the pairing rules of the summation, no
       queue overflow, the prefetch room, the framing at the queue input and at the port, and the port held
       stable until taken). The invariants that close the induction: the samples held in every stage from the
       issue to the port, in order, match the harness's count, frame whole firings from the port's open
       firing to the issue's, and hold the watched sample at the place that ``ahead_q`` names; the queue's
       pointers agree with its counts
   * - progress
     - bounded model check, depth 40
     - Everything above, and with the port held ready from its issue the watched sample leaves within its
       transit (19 cycles at these sizes) plus one cycle for every sample that can be queued ahead of it
   * - cover
     - cover, depth 40
     - A paired watched sample taken after the credits ran out, and a watched sample that waited behind
       other samples with the port ready

In the runs so far the prove task passed in 30 to 75 seconds, the progress task in 3.5 to 7.5 minutes
depending on the machine's load, and the cover task reached both points by step 21. Two faults planted by hand fail the prove task
with a trace from reset: reads that skip an address when a sample arrives in the same cycle (step 18) and a
first marker taken from slot 1 of a pair only (step 13).

The data is zero in this harness and the registers without reset start at zero, so the proof covers the
order, the markers and the flow control, not the arithmetic, which the summation's own testbench and the
top-level tests check against the interface's formula. Every property of the units is also a concurrent
assertion of the RTL, run in every simulation, and the top checks in simulation that the samples between the
issue and the port never exceed OutQueueDepth and that none is taken that was not issued. The harness-level
properties about the watched sample are not run in simulation, where the testbench's scoreboard checks every
sample against the model.
