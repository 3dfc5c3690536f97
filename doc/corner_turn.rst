Corner-turn buffer and slow-time reader
=======================================

The corner turn holds two banks of 32,768 words of 32 bits. Each bank is one ``cfi_sram_1p`` of sixteen
2,048-word macros, so a bank has one port that either the writer or the reader drives in any cycle. The ingest
fills one bank in arrival order while the reader walks the other in slow-time order and streams one sample per
cycle to the wall filter. The bank depth is the parameter ``BankDepth`` (32,768 in the shipped build), which
the formal proofs set smaller.

Bank ownership
--------------

Each bank belongs either to the writer or to the reader. Both banks belong to the writer after reset, and the
writer fills bank 0 first.

* The writer hands its bank to the reader with the write of the last sample of a well-formed group
  (``write_release_i``). The reader may read that bank in the next cycle. The writer moves to the other bank.
* The reader hands the bank back when it issues the group's last read. The writer may write it in the next
  cycle.
* A dropped group never hands its bank over. The writer starts the next group at address 0 of the same bank.

A cycle here is the cycle in which the bank's port register holds the access, so both handovers leave no idle
port cycle. Ownership is a flop per bank. The reader decides each read from registered state in the cycle
before the port register loads, and the writer grants (see the Ingest chapter) are formed from the same state
one cycle further ahead. The grant for the bank that the reader is about to release counts the release only
if the reader's last read is sure to issue, that is the reader is issuing the second-to-last read and has a
spare output credit.

Descriptor queue
----------------

The ingest pushes one descriptor per slot into a four-entry in-order queue (``cfi_fifo``). The entry holds the
group context, the firing stride G·B, and the bank the writer owned at the push, which for a well-formed group
is the bank being released in that cycle. ``desc_ready_o`` is high while the queue has room for two more
pushes, counting a push in the current cycle. A well-formed group's descriptor reaches the head no earlier than
its bank is released, so the reader never waits on the bank of the head entry.

Slow-time reader
----------------

The reader takes the head descriptor when it is idle. A token (dropped = 1) becomes one output beat with
mark.token set and no read. A well-formed group becomes E·G·B reads, beam outer, gate middle and firing inner.
The address steps by G·B between firings, returns to the gate's base plus B at the next gate and to the beam's
base plus 1 at the next beam. Three adders form those candidates from registered bases, so no multiply is made
per sample. The first read is issued in the cycle the descriptor is popped, at address 0, and the next group
starts in the cycle after the previous group's last read, so there is no gap between ensembles, lines, groups
or tokens.

.. list-table::
   :header-rows: 1

   * - Marker
     - Set on the read of
   * - first_sample, last_sample
     - firing 0, firing E-1
   * - first_gate, last_gate
     - gate 0, gate G-1
   * - first_line, last_line
     - beam 0, beam B-1
   * - token
     - a dropped slot, every other marker clear

Read pipeline and output
------------------------

A read is issued in cycle n, the bank's port register holds it in cycle n+1, the macro answers in cycle n+2 and
the 16-to-1 select inside the wrapper is registered at the end of that cycle. The beat enters a six-entry output
queue in cycle n+3 and can leave in cycle n+4. A credit counter of beats issued and not yet taken holds the reads
in flight, so the reader stops issuing when the output queue could overflow and no read is ever lost under
backpressure. Six entries cover the four-cycle round trip plus the spare credit that the writer grant relies
on.

The group context does not travel through the pipeline. It is pushed into a five-entry context queue when a
group's first read or a token is issued and popped when that beat leaves. ``m_beat_o.ctx`` shows the head of
that queue on a group's first beat and on a token, and zero on every other beat so that a stalled beat stays
stable. Five entries cover the round trip, so tokens leave at one per cycle and a run of dropped groups (a
group start on every beat, for example) does not hold the input back while the output is ready.

Timing
------

The bank address, write data and request are registered in front of each bank. Read data is registered after
the wrapper's 16-to-1 select and before any logic. The longest paths are one 15-bit add with a four-way select
in the address walk and a 5-to-10-bit compare feeding the issue decision and grants.

Assertions
----------

The unit carries concurrent assertions that the writer writes only a bank it owns, the reader reads only a
released bank, the two never use one bank in the same cycle, a well-formed descriptor is pushed exactly with its
bank release, the queues never overflow, the credit count equals the beats in flight, groups are read in the order
in which they were released and each once, and the output beat is held stable under backpressure.

Formal proof
------------

``make formal`` runs SymbiYosys on the ingest and the corner turn together, with ``BankDepth`` set to 8. Every
input is free after a reset in the first cycle: the stream with any TUSER pattern and gaps, ENABLE, commit
requests and the output ready. A later reset reaches the same state with other memory contents, which are
free at the start anyway. The configuration offered for a commit is one of eight shapes of E·G·B from 4 to 8
samples (E from 2 to 4, G and B from 1 to 2) with F from 1 to 3, and control applies it as the register map
describes. These shapes are smaller than the specification allows. The logic depends on the lower limits only
through E >= 2 in the reader and at least four beats per group for the firing-stride pipeline of the ingest,
which every shape meets. Each sample carries as a tag the index that its group will have among the
well-formed groups.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Properties
   * - prove
     - PDR, unbounded
     - The writer writes only a bank it owns, the reader reads only a released bank, the two never use one
       bank in one cycle, a bank is released exactly with a well-formed descriptor, groups are read in release
       order and each once, the queues never overflow, every write falls inside the bank, and the invariants
       that close the induction (credits, count of readable banks, bank order, at most six beats in flight)
   * - data
     - k-induction of length 4, unbounded
     - Every sample of the k-th group read carries tag k, so no group is read out of order, twice or skipped,
       and no dropped group's data reaches the output. The properties of the prove task are assumed here.

The induction of the data task is closed by invariants over the queues, the reader's walk, the ingest's
position and the tags in flight, which the verification chapter lists. Tags are counted modulo 8 and are the
same for every sample of a group, so the proof covers the order of groups, not the order of samples within a
group. Every property of the prove task is also a concurrent assertion of the RTL with the same meaning, run
in every simulation. The RTL counterpart of the data task is the read-order assertion together with the
ownership assertions, and the testbench scoreboard checks the data itself.
