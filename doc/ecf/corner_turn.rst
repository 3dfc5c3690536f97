Corner turn
===========

The corner turn (``cfi_ecf_corner_turn``) turns the frame-major input into pixel-major ensembles. It holds two
banks of 16,384 words of 32 bits. The ingest writes a block into one bank in arrival order while the reader
walks the other bank pixel by pixel and streams one sample per cycle to the correlator. Each bank is one
``cfi_sram_1p`` of 16,384 x 32 bits, which the wrapper builds from eight ``fakeram7_2048x39`` macros, so a bank
has one port that either the writer or the reader drives in any cycle. The bank depth is the parameter
``BankDepth`` (16,384 in the shipped build), which the formal proof sets smaller.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``write_i``
     - in
     - 1
     - Write one sample into the writer's bank
   * - ``write_addr_i``
     - in
     - 14
     - Bank address n·P + p
   * - ``write_data_i``
     - in
     - ``cfi_ecf_iq_t``
     - Sample, I in [15:0], Q in [31:16]
   * - ``write_release_i``
     - in
     - 1
     - With ``write_i``, the last sample of a well-formed block. The bank passes to the reader.
   * - ``write_ready_o``
     - out
     - 2
     - Bit b grants a write to bank b two cycles later, see Bank ownership
   * - ``desc_valid_i``, ``desc_ready_o``
     - in, out
     - 1, 1
     - Descriptor push, with the release
   * - ``desc_i``
     - in
     - ``cfi_ecf_desc_t``
     - The block's configuration and the bank being released
   * - ``m_valid_o``, ``m_ready_i``
     - out, in
     - 1, 1
     - Output handshake
   * - ``m_beat_o``
     - out
     - ``cfi_ecf_beat_t``
     - Sample, markers and the block's configuration

Bank ownership
--------------

Each bank belongs either to the writer or to the reader, which is one flop per bank (readable). Both banks belong
to the writer after reset, and the writer fills bank 0 first.

* The writer hands its bank to the reader with the write of the last sample of a well-formed block
  (``write_release_i``), and moves to the other bank. The reader may issue its first read of that bank in the
  next cycle.
* The reader hands the bank back when it issues the block's last read. A write to that bank may reach the
  corner turn in the next cycle.
* A dropped block never hands its bank over. The ingest starts the next block at address 0 of the same bank.

Every access passes a port register in front of the bank, so a write seen on ``write_i`` in cycle w uses the
bank's port in cycle w+1, and a read issued in cycle r uses it in cycle r+1. Both handovers therefore leave no
idle port cycle and never let the two sides meet on one bank.

The ingest registers its ready, so it must know in cycle n whether a write in cycle n+2 will find its bank free.
``write_ready_o[b]`` is high in cycle n when bank b will belong to the writer in cycle n+2:

* bank b is not readable and is not being released by a write in cycle n, or
* the reader issues the last read of bank b in cycle n, or
* the reader issues the second-to-last read of bank b in cycle n and has a spare output credit after it, so the
  last read is sure to issue in cycle n+1.

The grant depends only on registered state and on the reader's issue decision, which is itself formed from
registered state. At a fixed configuration with the output ready, the writer and the reader run one block
apart in lock step: the reader issues the last read of bank A in the cycle before the first write of the next
block into bank A, and the reader starts the block just released on the cycle after its release. The input
therefore never stalls.

Descriptor queue
----------------

The ingest pushes one descriptor per well-formed block in the cycle of its release. The descriptor holds the
configuration captured at the block start and the bank being released, which must equal the corner turn's own
writer bank (an assertion checks it). The queue is a two-entry ``cfi_fifo``. Each entry stands for a released
bank that the reader has not started, so two entries always suffice and ``desc_ready_o`` (the queue is not
full) is high whenever a descriptor arrives. Dropped blocks push nothing.

Pixel-major reader
------------------

The reader takes the head descriptor when it is idle, the head's bank is readable, and it has an output credit
and room in its configuration queue. It then issues P·N reads at one per cycle, pixel outer and frame inner, so
sample x_p[n] is read from address n·P + p. The address steps by P between frames and returns to the pixel base
plus one at the next pixel, so the walk uses two adders on registered values and no multiplier. The first read
is issued in the cycle the descriptor is popped, at address 0, and the next block starts in the cycle after the
previous block's last read, so there is no gap between pixels or blocks.

.. list-table:: Markers
   :header-rows: 1

   * - Marker
     - Set on the read of
   * - ``pixel_first``, ``pixel_last``
     - frame 0, frame N-1
   * - ``block_first``
     - pixel 0, frame 0
   * - ``block_last``
     - pixel P-1, frame N-1

Read pipeline and output
------------------------

A read is issued in cycle r, the bank's port register holds it in cycle r+1, the macro answers in cycle r+2
(with the wrapper's eight-to-one row select), and the data is registered at the end of that cycle. The beat enters
a six-entry output queue at the end of cycle r+3 and is offered on ``m_valid_o`` from cycle r+4. A credit
counter of reads issued and not yet taken stops the reader before the output queue could overflow, so no read
is lost under backpressure. Six entries cover the four-cycle round trip and the spare credit that the write
grant relies on. The queue's 3-bit pointers wrap after entry 5, so the lint of synthesis warns that a read could
pass the last entry. No pointer ever reaches 6 or 7, which the FIFO's own assertion checks in every simulation and
the order task of the proof below proves.

The block's configuration does not travel through the read pipeline. It is pushed into a two-entry
configuration queue when the block's first read is issued and popped when its ``block_last`` beat is taken.
``m_beat_o.cfg`` shows the head of that queue on every beat of the block. At most two blocks have beats in
flight at any legal block size, so the queue never holds the reader back. The reader still waits for room in
it, which happens only with the blocks of four samples used in the formal proof.

``m_valid_o`` comes from the output queue's count register and ``m_beat_o`` from its head entry, so the output
is held stable under backpressure.

.. list-table:: Latency
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``write_i`` with ``write_release_i``
     - First read of the released bank issued
     - 1
   * - Read issued
     - Beat offered on ``m_valid_o``
     - 4
   * - Last read of a bank issued
     - Next write into that bank on ``write_i``
     - 1
   * - ``write_i`` with ``write_release_i``
     - First beat of the block offered, reader idle and output ready
     - 5

Timing
------

The bank address, write data and request are registered in front of each bank, and the read data is
registered after the wrapper's row select, so no logic sits between a macro and a flop other than the select.
The longest paths are the 14-bit address adders of the walk and the 11-bit pixel compare that feeds the issue
decision and the write grant.

Assertions
----------

The unit carries concurrent assertions that the writer writes only a bank it owns, the reader reads only a
readable bank, the two never use one bank in the same cycle, a descriptor comes exactly with a release and
names the writer's bank, the head of the queue and the active block own their banks, every write falls inside
the bank, the queues never overflow, the credit count equals the reads in flight, blocks are read in the
order they were released and each once, and the output beat is held stable and known while it is offered.

Formal proof
------------

``dv/ecf/formal/corner_turn.sby`` runs SymbiYosys on the ingest and the corner turn together, with
``BankDepth`` set to 16. Reset is applied in the first cycle, and every other input is free: the stream with
any TUSER pattern and gaps, ENABLE, commit requests and the output ready. The configuration offered for a commit
is one of four shapes (P x N of 2 x 2, 3 x 2, 2 x 4 and 4 x 3), and a harness applies it as the control unit
does, at once while ENABLE is 0 and on a block start otherwise. These sizes are far below the specification's.
The logic depends on the lower limits only through N ≥ 2 in the reader's second-to-last read, which every shape
meets.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Properties
   * - prove
     - PDR, unbounded
     - The writer writes only a bank it owns, the reader reads only a readable bank, the two never use one bank
       in one cycle, a bank is released exactly with its descriptor and that descriptor names it, blocks are
       read in release order and each once, the queues never overflow, every write falls inside the bank, and
       the invariants that close the induction (credits, readable banks, queue count, bank order)
   * - data
     - bounded model check, depth 24
     - Every sample of the k-th block read carries the tag of the k-th block released, so no block is read out
       of order or twice, no data of a dropped or earlier block reaches the output, and no block is read before
       it was released
   * - reach
     - cover, depth 24
     - The last beat of the second block leaves by step 19 and that of the third block by step 23, so the
       data task sees three blocks written and read back to back with both handovers
   * - order
     - k-induction, depth 2, unbounded
     - Every beat leaves with the tag and position of the read that produced it, the reads of the k-th block
       started carry the tag of the k-th block released and walk its positions pixel-major (x_p[n] at n·P + p,
       frame inner), and no beat is lost or added between the read and the output. The invariants that close
       the induction state the word at every address below the length of each released bank and below the
       ingest's write front in the bank being written, the reader's walk against a walk kept by the harness, the
       words in the read pipeline and the output queue, the output queue's pointers (below 6) and the
       descriptor queue in release order. The properties of the prove task are taken as assumptions here.

Every sample is written with the index of its block among all block starts (a tag counted modulo 16), and the
harness keeps the tags of the released blocks in release order. The data task therefore checks the order of
blocks and not the order of samples within a block. The order task also writes each sample's position in its
block (its beat count since the block start) above the tag, so it checks the order of samples within each block
as well. A mutant that skips the write of a cut-short block start, so that a dropped block's first sample stays
in the bank, fails the data task at step 13 and the order task, and mutants that start the walk at address 1 or
repeat a pixel fail the order task. The data task is bounded, so it covers every input sequence of 24 cycles from
reset, which the reach task shows to be enough for three blocks of four samples, or for fewer blocks mixed with
drops and stray beats. The order task covers every trace, and the data task also checks the block order against
the harness's count of blocks output. An unbounded proof of the data task by PDR did not
converge within 25 minutes and is not run. The order task leans on the prove task: a fault that breaks one of the
prove task's properties can pass the order task and is caught by the prove task. Every property of the prove task
is also a concurrent assertion of the RTL with the same meaning, run in every simulation. The order task's
properties are about the harness's tags and positions and are not run in simulation, where the testbench
scoreboard checks the data itself.
