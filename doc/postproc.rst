Post-processing
===============

The post-processing unit turns each estimate into a 32-bit record, holds a whole line in a two-line record
buffer until the line's flash decision is known, and then passes the line to the AXI writer at one record per
cycle with the flash flag applied. The record layout, the flow flag and the flash rule are those of the
specification (Records and addressing in the interface chapter). The unit adds no rounding, so the reference
model needs nothing beyond those rules.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``s_valid_i``, ``s_ready_o``, ``s_beat_i``
     - in, out, in
     - Line stream of estimates (``cfi_est_beat_t``), one beat per gate, and one frame-close token per frame
   * - ``m_valid_o``, ``m_ready_i``, ``m_beat_o``
     - out, in, out
     - Line stream of records (``cfi_rec_beat_t``) with the same markers, line index and contexts
   * - ``flash_line_o``
     - out
     - One-cycle pulse for every line flagged as flash, counted in FLASH_LINES

Write side
----------

The input passes through a ``cfi_skid`` so that ``s_ready_o`` is a flop. The thresholds are taken from the
context of a line's first beat and held for the rest of the line. In the cycle a beat is taken the unit forms
the record without its flash bit and decides whether the gate counts towards flash (power at least the flash
power threshold). One cycle later the record is written into the line's bank at the gate index, and the gate
count is updated. On the line's last gate the count is compared with the flash gate count, and the line is
closed: its bank is marked full and a line descriptor (line index, length, bank, flash) is queued. A
frame-close token writes nothing and queues a token descriptor.

The record buffer is two ``cfi_sram_1p`` of 1,024 x 32 bits, one line each, which map to one
``fakeram7_2048x39`` each. The write side fills one bank while the read side empties the other. A beat is
taken only while the bank it needs is free, or is being freed by its last read in the same cycle, and while
the descriptor and context queues have room for the push that a line end or token makes.

Read side
---------

The read side takes the descriptors in order. A line becomes one read per gate, from gate 0 to the line's last
gate, and the bank is handed back to the write side when the last read is issued. A token becomes one beat
with no read. Each bank's read data is registered before the bank select and the flash bit, and the beat then
enters a four-entry output queue. A read is issued only while the output queue has room for every read in
flight, so backpressure from the writer stops the reads and no record is lost.

Contexts travel in their own four-entry queue, pushed with the descriptor and popped when the line's first
record or the token leaves. ``m_beat_o.ctx`` shows the head of that queue on first-gate beats and tokens and
zero on every other beat. The head entry can be rewritten by a push into an empty queue, so showing it on
every beat would change a beat that waits under backpressure.

Throughput and latency
----------------------

With the output always ready the unit takes one beat per cycle while the line length stays the same, because a
line is read out in as many cycles as the next line takes to arrive. A stall can occur where a line is
followed by a shorter one (at a commit that lowers G) or where several frame-close tokens arrive with fewer
than two lines between them. Neither happens at the estimator's rate, which is at most one result every four
cycles outside frame-end flushes. Behind the input buffer, a line's first record is ready four cycles after its last estimate.

Timing
------

The longest paths are the threshold compares behind the context select on the skid output, and the 11-bit
flash count add and compare into the descriptor. Every bank output is registered before any logic.

Assertions
----------

The unit asserts the line framing of its input (first gate, gates, last gate, then a token only between
lines), that the line length equals G, that a bank is written only while free and read only while full, that
no bank is written and read in one cycle, that the queues never overflow and that the output beat is held
stable under backpressure.
