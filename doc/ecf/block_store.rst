Block store
===========

The block store holds every block, in the pixel-major order in which the correlator forwards it, until the
eigen solver has published the block's basis, and then feeds it to the projection filter. It is a circular
buffer of 32,768 samples. Blocks are stored back to back with no gap, so a block of odd length leaves the
next block starting in the middle of a two-sample word. A block is released to the filter only after its
publication record has arrived, and each output beat carries that record with the sample.

The module is ``cfi_ecf_block_store``. The parameter ``Samples`` (32,768, a power of two) sets the capacity.
``BlockDepth`` (8) and ``PublishDepth`` (4) set the depth of the block and publication queues. The formal
proof uses smaller values, and the shipped build uses the defaults.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``s_valid_i``, ``s_ready_o``, ``s_beat_i``
     - in, out, in
     - ``cfi_ecf_beat_t``
     - Samples from the correlator. ``s_ready_o`` is a register.
   * - ``publish_valid_i``, ``publish_ready_o``, ``publish_i``
     - in, out, in
     - ``cfi_ecf_publish_t``
     - One record {page, rank} per block, in block order. ``publish_ready_o`` is a register.
   * - ``m_valid_o``, ``m_ready_i``, ``m_beat_o``
     - out, in, out
     - ``cfi_ecf_filt_in_t``
     - Samples to the filter, each with its block's configuration and publication record

Storage
-------

Sample address a (0 to 32,767) lies in bank a[0] at word a[14:1]. Bank 0 holds the even samples and bank 1
the odd ones. Each bank is one ``cfi_sram_1p`` of 16,384 entries of 36 bits, the sample and its four markers,
which maps to eight ``fakeram7_2048x39`` macros, so the store uses sixteen. The configuration of a block is
kept once, in the block queue.

Any two consecutive sample addresses fall in different banks, so a pair can be written or read in one access
whatever its alignment. Bank 1 uses word a[14:1] of the first address a of the pair, and bank 0 uses the same
word plus a[0].

The port alternates: writes in the first cycle after reset and every second cycle after it, reads in the
other cycles. Each access moves up to two consecutive samples, so each side moves up to one sample per cycle
on average.

Write side
----------

The input passes a skid buffer (``cfi_skid``) and a one-sample held register. In a write cycle the held sample
and the skid head are written together when there is room for both, or the held sample alone. Without a held
sample, the skid head is written alone. In a read cycle the skid head moves into the held register if that is
empty. A sample that completes a pair is therefore never waited for, and a block's last sample is written in
the first write cycle after it arrives, even when nothing follows it.

A write needs room in the RAM: the used count (samples written and not yet read) plus the samples written must
not exceed 32,768. Writing a block's last sample also pushes the block's configuration into the block queue
and the address after that sample into the end queue, so it needs room in the block queue, and at most one
block ends per write. The input stalls only when the RAM is full, or when a block's last sample finds the
block queue full, which takes eight blocks stored and not yet fully output.

Release
-------

Publication records enter a four-entry queue. An unreleased count keeps the records that have not yet
released their block. A block is released in the cycle after both its record has arrived and its last sample
has been written. The release moves the released pointer to the block's end, which comes from the end queue.
The record may arrive before the block's last sample has reached the store, and it then waits.

Only samples between the read pointer and the released pointer are read, so no sample of an unpublished block
is ever output. Blocks are released in order because both the records and the ends are queued in block order.

Read side
---------

In a read cycle up to two released samples are read from the read pointer, as many as are released and fit in
the four-entry output buffer. The read data return in the next cycle and enter the output buffer, which takes
two entries at once and gives one a cycle. The read pointer and the used count move on the read cycle, and a
location that has been read may be written from the next write cycle on.

The output beat is the head of the output buffer, with the configuration at the head of the block queue and
the record at the head of the publication queue. Both heads are popped when the block's last sample is taken,
so every sample leaves with its own block's configuration and record.

Timing
------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Publication handshake to ``m_valid_o`` of the block's first sample, with the block's last sample
       written and the output buffer empty
     - 4 or 5
   * - Handshake of a published block's last beat at ``s_valid_i`` to ``m_valid_o`` of that block's first
       sample, with nothing buffered and the output buffer empty
     - 6 or 7
   * - Sustained rate on each side
     - one sample a cycle

The two values of each path depend on the port phase.

Capacity
--------

The full 32,768 samples can be occupied. Three further samples can be accepted and wait in the skid buffer and
held register. A block of S = P·N samples is written over S cycles and released T cycles after its last
sample plus a fixed latency of less than 16 cycles through the correlator, the solver handover and this unit,
so the peak occupancy at one sample per cycle is S + T plus that latency. At N = 32 and P = 512 (S = 16,384)
the solve time T(32, 8, 8) of at most 8,192 cycles keeps the peak below 24,600 samples, and the input is
never stalled. When T comes within the fixed latency of S = 16,384, the peak reaches the capacity and the
input can stall for a few cycles per block.

Reset
-----

Reset empties the skid buffer, the held register, the queues and the output buffer, clears the pointers and
the used count, and sets the port phase to a write cycle. ``s_ready_o``, ``publish_ready_o`` and ``m_valid_o``
are low in reset. Stored samples and records are lost. The RAM contents are not reset and are never read
before they are written.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Name
     - Checks
   * - ``InputHold``, ``PublishHold``, ``OutputHold``
     - An offered beat or record stays valid and unchanged until taken
   * - ``UsedBound``, ``UsedPointers``, ``NoOverwrite``
     - The used count is at most the capacity, equals the pointer difference, and no write exceeds it
   * - ``ReleasedWritten``, ``ReadReleased``
     - The released pointer never passes the write pointer, and no read passes the released pointer
   * - ``PortPhase``
     - A cycle reads or writes, never both
   * - ``EndQueueRoom``, ``EndWithinBlocks``, ``UnreleasedBound``, ``PublishRoom``
     - Queue bounds and the relation between the block, end and publication queues
   * - ``OutputHasBlock``, ``OutputReleased``
     - An output sample has a configuration and a record, and belongs to a released block
   * - ``OutBuffer*``, ``Fifo*``, ``Skid*``
     - Overflow, underflow and pointer range of the buffers

Formal proof
------------

The harness ``cfi_ecf_block_store_formal`` (``dv/ecf/formal/block_store.sby``) runs the store at eight
samples, with two-entry block and publication queues. The input offers any unbounded sequence of samples in
blocks of any length from one sample up, with any markers. The publication records and the output ready are
free, and both upstream units hold an offered transfer. One sample, chosen freely when it is accepted, carries
a one and every other sample a zero. The harness then counts down the samples that were accepted before it and
have not yet left. The properties are:

* a sample carrying the one leaves only when no earlier sample is still inside,
* the first sample to leave after all earlier ones have left carries the one,
* it carries the markers it arrived with,
* no sample leaves when none is inside, and at most the capacity plus seven samples are inside,
* every sample leaves with its own block's configuration and publication record,
* no sample leaves before its block's record has arrived,
* the used count never exceeds the capacity, including the samples being written.

Because the tracked sample is chosen freely, the first three properties show that the samples leave in the
order they arrived, each exactly once, for every sample that leaves. The proof does not show progress.
Registers without reset start at zero in the proof, which the encoding makes safe: an unwritten location that
is output in place of the tracked sample reads zero and fails the second property.

The task ``prove`` is an unbounded proof by k-induction of depth 4. To make the properties inductive the
harness also asserts invariants of the store's state, each checked in the same proof:

* the samples stored in the output buffer, the read in flight, the used part of the RAM, the held register and
  the skid buffer number exactly the samples in flight, and only the tracked sample carries a one, at the
  position and with the markers it must have,
* the block queue, the publication queue, the samples not yet written and the next input carry consecutive
  block numbers,
* the pointers are ordered (read, released, queued ends, write), the used count equals the written samples,
  the unreleased count plus the block queue's count equals the publication queue's count plus the end
  queue's count, and the buffers' pointers and counts agree,
* the released samples end with a block's last sample, and every later block end in the RAM is in the end
  queue.

The task ``cover`` shows within 40 cycles that the tracked sample is output, that the RAM fills, that a block
ends on the first sample of a two-sample write, and that a sample is output after the pointers have wrapped.
