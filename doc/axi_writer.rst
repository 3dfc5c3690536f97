AXI writer
==========

The AXI writer packs records four to a 128-bit beat, cuts every line into INCR bursts and drives the AW, W and
B channels of the record port. Data and addresses are handled apart. Records go into a data buffer of two full
bursts as they arrive, while a planner computes each line's address and cuts the line into bursts. A burst's
AW and its first W beat both wait until every beat of the burst is in the buffer, so WVALID never drops inside
a burst. The burst rules, the write strobes and the frame-done and error outputs are those of the
specification (Bursts in the interface chapter).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``s_valid_i``, ``s_ready_o``, ``s_beat_i``
     - in, out, in
     - Line stream of records (``cfi_rec_beat_t``) and frame-close tokens
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - both
     - AXI4 write master, as in the interface chapter
   * - ``frame_done_o``, ``frame_aborted_o``
     - out
     - One-cycle pulse when a frame-close token has passed and every B response before it has returned, with
       the token's aborted flag
   * - ``axi_error_o``
     - out
     - One-cycle pulse for every B response other than OKAY

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``AxiAddrW``
     - 40
     - Address width; the low bits of the grid base are used
   * - ``AxiIdW``
     - 4
     - ID width
   * - ``AxiId``
     - 0
     - The constant AWID

Packing
-------

The input passes through a ``cfi_skid`` holding only the fields the writer uses. Gate g of a line goes to lane
g mod 4 of the beat being filled, which sits in the data buffer itself. Each record is one masked write of its
own lane, so no beat is assembled outside the buffer. The beat is committed on lane 3 or on the line's last
gate, and its lane mask is stored with it in a small flop array. The data buffer holds 32 beats of 128 bits,
two full bursts, in a ``cfi_sram_1r1w``. At 4,096 bits the wrapper builds it from flops, and a larger buffer
would map to register-file macros without a change here. A record is taken only while a buffer entry is free.

Line address and burst planner
------------------------------

On a line's first record the planner takes the grid base, the line pitch, G and the line index. The address
``grid_base + line·line_pitch`` takes three stages: two 12 x 10 partial products of the line index and the
pitch in beats, their sum, then the add of the base. The result and the line length in beats enter a
four-entry line queue. A first record or a token is taken only while that queue and its pipeline have room.

The planner takes one line at a time from the queue and emits one burst per cycle into an eight-entry burst
queue. Each burst is as long as possible, up to 16 beats, without passing the next 4 KB boundary or the end of
the line. Only the low 12 address bits decide the length, so the cut needs a 5-bit compare and the address
advance is one add. Each burst entry carries the running count of planned beats at its end. A token becomes a
token entry behind the last burst of its frame.

AW and W channels
-----------------

The AW and W channels walk the burst queue with their own pointers, and an entry leaves the queue when both
have passed it. A burst is buffered once the running count of committed beats reaches the burst's end count.

* AW: a buffered burst is loaded into the AW output register when fewer than eight bursts are issued without a
  B response. A token entry records the number of bursts issued so far as the frame's target and pushes it into
  a four-entry frame queue.
* W: a burst starts when the W output register is free, every beat of the burst was committed at least two
  cycles before, and its first beat waits in the prefetch queue. Its beats then follow at one per cycle while
  WREADY allows. WLAST is set on the burst's last beat, and the lane mask sets WSTRB. W skips token entries.

The buffer's read data is valid one cycle after the read, and the macro behind the wrapper does not hold it, so
the W output register cannot load from the buffer directly. A prefetch reads committed beats in order into a
queue of three beats, one read per cycle while the queue and the read in flight leave room, and the W output
register loads from the head of that queue. Three entries keep one beat per cycle with a credit taken from
registered state only. A beat read in cycle t can be loaded in cycle t+2, so the burst start condition waits
for the commit count of the previous cycle. With every beat of the burst committed two cycles ahead, the
prefetch stays ahead of the W channel and WVALID never drops inside a burst.

Both output registers load from registered state, so every AXI output comes from a flop. The W channel may run
ahead of the AW channel when the outstanding limit holds AW back. The AW channel may lead by a few cycles
because W also waits for the prefetch. A burst whose last beat is committed in cycle c starts on W in cycle
c+2 at the earliest, or c+3 for a one-beat burst.

B channel and frame done
------------------------

BREADY rises on the first edge after reset and stays high. Every B response increments a count, and a
response other than OKAY pulses ``axi_error_o`` one cycle later, with no effect on the traffic. The head of the
frame queue is done when the B count reaches its target, which pulses ``frame_done_o`` with the frame's
aborted flag. A frame without a well-formed line therefore reports done as soon as its token passes and the
earlier bursts have answered.

Throughput
----------

With AWREADY and WREADY high and B responses returning within a few cycles, the writer takes one record per
cycle without a stall. A 16-beat burst is filled in 64 cycles and sent in 16, so the second half of the data
buffer always has room. The prefetch adds latency but no gap between beats. When AXI stalls, the data buffer,
the burst queue and the line queue fill in turn and ``s_ready_o`` falls, so no record is dropped or repeated.

Timing
------

The line address multiply is split over two stages and the base add has a third, so no stage holds more than a
12 x 10 multiply or one 40-bit add. The longest remaining paths are the planner's address advance (the 5-bit
length compare followed by the address add) and the burst queue head select that decides the load enable of
the W output register.

Assertions
----------

The unit asserts at its AXI pins that AWVALID and WVALID hold with a stable payload until taken, that AWLEN is
below 16 and every address is 16-byte aligned, and that WSTRB covers lane 0. Internally it asserts the input
line framing, that the data buffer, burst queue, line queue, prefetch queue and frame queue never overflow or
underflow, and that the planner's bursts stay inside their page. The assertions below are also proved by ``make formal`` (the Formal proofs section of the system
verification chapter), in the task named. An unbounded task holds for every reachable state, and a BMC task
holds for the stated number of cycles after reset.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
     - Proof
   * - ``OutstandingMax``, ``OutstandingIssued``
     - At most eight bursts are outstanding at the pins (AW taken, B not yet received) and in the credit count
       of issued bursts.
     - count, unbounded
   * - ``BOnlyOutstanding``, ``BOnlyIssued``
     - No B response is taken while no burst is outstanding.
     - count, unbounded
   * - ``AwNo4kCross``, ``QueueInPage``
     - No burst crosses a 4 KB boundary, at the pins or in the burst queue.
     - page, unbounded
   * - ``AwWholeBurstBuffered``
     - When AWVALID is raised, the beats committed to the data buffer cover every burst issued so far, this
       one included.
     - wchan, unbounded
   * - ``WInsideBurst``, ``WBurstNotTooLong``, ``FetchBeatReady``
     - WVALID stays high from the first beat of a burst to its WLAST beat, no W burst passes 16 beats, and
       the W output register loads only from a filled prefetch queue.
     - wchan, unbounded
   * - ``BurstBeatsMatchLen``
     - The k-th W burst has exactly AWLEN+1 beats of the k-th AW, with WLAST on its last beat only, so W
       beats follow the AW order.
     - order, BMC 20 cycles, for one burst index chosen by the solver
   * - ``WRecordsInOrder``, ``WLanesAccepted``, ``WStrbPrefix``
     - Every record taken at the input leaves once, in input order, in a W lane whose strobes are set, the
       strobed lanes form a prefix of the beat, and no strobed lane lies beyond the records taken.
     - data, BMC 14 cycles, for one record index chosen by the solver
   * - ``BurstStartProgress``
     - With AWREADY and WREADY high, a buffered burst at the head of the AW queue with fewer than eight bursts
       outstanding, or at the head of the W queue, leaves within one cycle (N = 1).
     - progress, unbounded

The simulation assertions of the order and data rows check every burst and record through logs of AWLEN values
and of the records taken, while the proofs track one chosen index. The proofs are closed by further invariants
of the writer and planner, listed in the system verification chapter, which are also concurrent assertions. The
progress bound covers the writer's own latency. A burst held back by the outstanding limit or the frame queue
waits for B responses, which the memory controls, and no bound is proved for that wait.
