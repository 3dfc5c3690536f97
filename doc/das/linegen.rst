Line generator
==============

The line generator (``cfi_das_linegen``) turns each firing's descriptor into the stream of issues that drives
the 32 lanes: one (line, depth, slot) a cycle in output order, each carrying the stepped focal point, transmit
time, reference phase and aperture centre of its line at its depth, the aperture half-width and its reciprocal,
and the firing's own fields. It holds the two line table pages, fetches the firing's M entries into a
line-state set while the firing before it is issued, owns the reader side of the half handover with the
ingest, and issues only against the output queue's credits.

A firing passes four parts of the unit in turn:

* the descriptor is kept in one of two line-state sets, oldest firing first,
* the fetch copies entries L to L + M - 1 of the firing's page into the set,
* the producer launches one focal point a cycle into a fixed pipeline of stepping and reciprocal stages,
  whose results wait in a point queue,
* the issue stage takes points from the queue once the firing's half is readable and a credit is free, and
  presents them on ``issue_o``, once at P = 1 and as slot 0 and slot 1 on consecutive cycles at P = 2.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``desc_valid_i``, ``desc_ready_o``, ``desc_i``
     - in, out, in
     - Descriptor push from the ingest, on the edge that accepts the firing start
   * - ``fill_release_i``
     - in
     - The newest firing is complete on this edge, and its half becomes readable
   * - ``fill_drop_i``
     - in
     - The newest firing is dropped on this edge
   * - ``read_release_o``
     - out
     - The last issue of the oldest firing is presented in this cycle
   * - ``line_req_i``, ``line_access_i``
     - in
     - Line table access from the register window, one cycle per access
   * - ``line_ack_o``, ``line_rdata_o``
     - out
     - Acknowledge and read word, one cycle after the request
   * - ``credit_i``
     - in
     - One output sample has left the output queue
   * - ``issue_o``
     - out
     - Issue broadcast (``cfi_das_issue_t``), registered, ``tag.valid`` reset

Line table
----------

Each page is one ``cfi_sram_1p`` of 512 entries of 364 bits (``cfi_das_line_t``): the five coordinate bases
x0, z0, t0, a0 and r0 in 28 bits, and ψ0 and the six steps in 32 bits. The RAM wrapper maps each page to four
256 x 256 macros.

The register window reaches the page named in ``line_access_i`` in the cycle of ``line_req_i``. The entry is
read in that cycle, ``line_ack_o`` is high in the next cycle with ``line_rdata_o`` set to the stored word of
the field (bits [31:28] of a base field read zero), and a write merges its strobed bytes into that word and
writes the whole entry back on the edge that ends the acknowledge cycle. The macros have no write mask, so
every write is a read-modify-write of one entry. Requests are at least three cycles apart, so a write-back
never meets the next request. A fetch of the same page waits in both cycles, and a fetch of the other page goes
on.

Line-state sets
---------------

The unit holds up to two firings, each in a set (0 or 1) with its descriptor and four flags: fetched (all M
entries copied), produced (all points launched), readable (the ingest released its half) and the set's place
in the order. The oldest firing is at the head. A descriptor goes into the set after the newest, or into the
newest's own set when ``fill_drop_i`` drops it in the same cycle. The head leaves on the edge that loads its
last issue. A third firing can be pushed only after the head has left, because its half must first be free for
the ingest, or together with the drop of the newest.

The M entries of both sets sit in one ``cfi_sram_1r1w`` of 32 entries, addressed by set and line. The fetch
writes it and the producer reads it, always in different sets, because a set is read only once it is fetched
and written only until then.

Fetch
-----

The fetch serves the oldest set that is not yet fetched. It reads entry L + i of the set's page in any cycle in
which the window does not use that page, registers the entry in the next cycle and writes it into the
line-state RAM in the cycle after. The set is fetched on the edge that writes entry M - 1. With the window
taking at most two of every three cycles of a page, the 16 entries of the largest firing are fetched within
about 50 cycles of the firing start, and a firing lasts at least 64 cycles, so the fetch is complete long
before the firing.

Stepping
--------

For line m at depth sample k the producer reads entry m of its set, and ``cfi_das_lg_step`` forms every value
exactly as the interface chapter's Arithmetic section gives it. The five coordinates are
((b·2^12 + k·d + 2^11) >> 12) mod 2^28 from a 32 x 12-bit product, and ψ20 is the top 20 bits of
(ψ0 + k·ψs) mod 2^32. A point is therefore a function of its line entry and k alone, and no per-line
accumulator is kept. A point computed for a firing that is later dropped needs no undoing, and the producer
can move ahead into the next firing without saving any state. The product costs five 32 x 12-bit multipliers
and one for ψ, in place of five 44-bit accumulators and ψ for each of 32 lines.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Producer launches (set, m, k) and reads the line-state RAM
   * - 1
     - Entry registered, and k once for each product
   * - 2
     - k times the high and the low 16 bits of each step d and of ψs, the high part of d signed
   * - 3
     - The sum of base and both parts, rounded and wrapped to X, Z, T, a and r, and ψ20

Half-width and reciprocal
-------------------------

``cfi_das_lg_recip`` forms H = min(max((α·r) >> 14, h_min), 2^27 - 1), the position n of its leading one,
Hn = H·2^(26-n) and Gm = floor(2^46 / Hn) once per point, one point a cycle, in LgRecipLatency = 10 stages.
H is kept in a delay line from stage 3 and leaves with Gm and n, because the lanes decide the aperture by
comparing the offset with H itself. The firing's α and h_min are selected from its set one cycle before stage 1
and registered, so that the set select does not lie in front of the product.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - α times the high 14 bits (signed) and the low 14 bits of r
   * - 2
     - α·r, the sum of the two parts
   * - 3
     - Shift by 14 and clamp to [h_min, 2^27 - 1]
   * - 4
     - Leading one n, normalized Hn
   * - 5
     - Seed t from bits [25:18] of Hn, -t, and the head term h = -(2^8 + Hn[25:18])·t mod 2^13
   * - 6
     - E = 2^38 - Hn·t, 31 bits signed, formed as (h·2^18 + Hn[17:0]·(-t)) mod 2^31
   * - 7
     - t times the high 16 bits (signed) and the low 15 bits of E
   * - 8
     - Newton estimate q = t·2^8 + ((t·E) >> 30), formed as (t·2^38 + t·E) >> 30 with t·E the sum of the two
       parts
   * - 9
     - Low 31 bits of q·Hn, and Hn, 2Hn, 3Hn, 4Hn and 5Hn
   * - 10
     - Remainder 2^46 - q·Hn and the exact quotient q + j

The seed table holds t = round(2^38 / midpoint) for the 256 segments of [2^26, 2^27), and is generated by
rtl/gen_das_recip_table.py into ``cfi_das_recip_table_pkg``. One Newton step leaves the estimate low by 0 to
5. The remainder is below 6·Hn < 2^30, so only the low 31 bits of q·Hn are needed (2^46 is zero modulo
2^31), and j is the number of the multiples Hn, 2Hn, 3Hn, 4Hn and 5Hn that the remainder reaches, all compared
at once. A NumPy model of these steps with the generated table was compared with the exact quotient for every
Hn in [2^26, 2^27), run by hand: no mismatch, and a largest correction of 5. E is the low 31 bits of Hn·(-t),
because 2^38 is zero modulo 2^31, and its split into the head term and the tail product was compared with
2^38 - Hn·t for every Hn in the same range, also by hand, with no mismatch. Neither check is part of the
regression.

Point queue and issue
---------------------

A launched point reaches the queue LgPointLatency = 14 cycles after launch, the RAM read, three stepping
stages and ten reciprocal stages, and waits there for its issue. The queue has 16 entries. The producer
launches a point only while fewer than 16 are in flight or queued, so the pipeline never stalls and the queue
never overflows, and with 14 cycles in flight it keeps up with one issue a cycle.

The producer serves the head firing until all its points are launched and then the newest firing, as soon as
that one is fetched. So the first points of the next firing are waiting at the head of the queue before the
firing is complete. When the newest firing is dropped, every point of its set in the pipeline or the queue is
marked dead where it stands, the producer restarts that set at (0, 0) for the firing that replaces it, and the
issue stage removes dead points from the queue head at one a cycle without issuing them. Dead points can only
follow the live points of the head firing, and at most 16 are removed, well within the 64 cycles that the
replacing firing needs before it can be read.

The issue stage presents slot 0 of the head point when the point belongs to the head firing, its set is
readable (or ``fill_release_i`` makes it readable on this edge) and a credit is free. At P = 2 slot 1 of the
same point follows in the next cycle without a credit. There is no other condition, so lines and firings
follow each other without a bubble and R = M·N_out·P.

.. list-table::
   :header-rows: 1

   * - Field of ``issue_o``
     - Value
   * - ``tag.valid``
     - An issue is presented in this cycle
   * - ``tag.first``
     - Slot 0 of the firing's first point (k = 0, m = 0)
   * - ``tag.last``
     - The firing's last issue: slot 0 of its last point at P = 1, slot 1 at P = 2
   * - ``tag.group``, ``tag.paired``, ``tag.page``, ``tag.shift``
     - The firing's group bit (on every issue), P = 2, geometry page and output shift
   * - ``tag.slot``
     - Channel slot of this issue
   * - ``half``, ``samples``, ``mask``, ``rho``
     - The firing's half, N_in, effective channel mask and ρ
   * - ``x``, ``z``, ``t``, ``a``
     - Stepped X, Z, T and a of the point
   * - ``psi``
     - ψ20 of the point
   * - ``half_width``
     - H of the point
   * - ``recip``, ``recip_shift``
     - Gm and n of the point

Credits
-------

The unit starts with OutQueueDepth credits and takes one at each slot-0 issue. Every ``credit_i`` pulse
returns one, and a pulse counts in its own cycle, so a credit that returns with the count at zero lets slot 0
issue on that same edge. The credit loop is therefore the one that the output chapter sizes the queue for, and
with the output port unstalled the issue never waits for a credit.

Half handover timing
--------------------

Ownership changes at the issue and at the ingest's accept, and both sides reach a lane's RAM port RamLatency
cycles later. Both handovers are decided from registered state one cycle ahead.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Last beat of a firing accepted (``fill_release_i``)
     - b
   * - Earliest first issue of that firing on ``issue_o``
     - b + 1
   * - Last issue of a firing on ``issue_o`` (``read_release_o``)
     - c
   * - Earliest beat accepted into that half
     - c + 1

The write of the beat of cycle b reaches the RAM port in cycle b + RamLatency and the first read of the firing
in cycle b + 1 + RamLatency. The last read of the half reaches it in cycle c + RamLatency and the first write of
the next firing in cycle c + 1 + RamLatency. Neither handover costs a cycle, and the ingest's ready stays high
across firings at R = W.

When the reader is idle and the firing's points are queued, which the fetch and producer ensure because a
firing lasts at least 64 cycles, the first issue is presented in the cycle after the last beat. The rest of
the block's latency is the fan-out, the lanes, the summation and the output queue.

Assertions
----------

The unit checks that slot 0 is issued only from a readable set that is the head firing, that slot 1 follows
from the same readable set, that a firing leaves only once and only when readable, that a release or a drop
from the ingest names a set that is not readable, that a descriptor is pushed only with room, that the credits
never exceed OutQueueDepth and a credit never returns to a full count, that the queue and the launches in
flight never exceed 16, that window requests are at least two cycles apart, that a fetch stays inside the
table, that the fetch and the producer never use the same set of the line-state RAM at once, that every live
point's reciprocal lies in [2^19, 2^20] with n in 12 to 26 and the leading one of H at bit n, and that an issue
is never unknown.
