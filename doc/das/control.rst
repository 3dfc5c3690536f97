Control
=======

The control unit (``cfi_das_ctrl``) is the APB4 slave of the delay-and-sum beamformer. It holds the shadow and
active configuration sets and decides when a commit applies, keeps the two geometry pages of channel positions
and windows, forwards line table accesses to the line generator, keeps the use count of each page, counts
complete firings for the busy and stop status, and owns the interrupt status and the event counters. The
register map and the outcome of requests that meet in one cycle are given in the interface chapter. This
chapter describes how the unit implements them.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cfi_das_ctrl``
     - APB decode and read multiplexer, line table window, shadow and active sets, legality flag, commit, page
       use counts, complete firings and stop, interrupt status, counters
   * - ``cfi_das_ctrl_pages``
     - Position and window registers of both pages, their byte-strobe writes and read multiplexer

APB slave
---------

``pready_o`` comes from a flop that is cleared by reset and set on the first clock edge after reset, so it is
low in reset. Register and page accesses complete without a wait state. For a line table access a second flop,
loaded from ``paddr_i[15]`` in the setup phase and kept through the first access cycle, holds ``pready_o`` low
for the two wait states, so no path runs from the port's inputs to ``pready_o``. An access takes effect on the
clock edge that ends its access phase, and an access phase held across the end of reset takes one wait state
more.

Address bits 15 to 2 are registered in every cycle in which PSEL is high outside an access phase, which includes
the setup phase and the wait state after reset, and the access phase decodes the registered word address. This
keeps the port input out of the paths into the counters, the shadow set and the pages. It relies on
``paddr_i`` being stable from setup to the end of the access, which the APB protocol requires and an assertion
checks. Read data and ``pslverr_o`` are not registered, so a read returns the contents of the access phase.
``prdata_o`` is zero outside read access phases. ``paddr_i[1:0]`` and ``pprot_i`` are ignored.

.. list-table:: Address decode
   :header-rows: 1

   * - Address
     - Target
   * - 0x0000 to 0x0060 (listed offsets)
     - Registers, decoded by a case on the word address
   * - 0x1000 to 0x17FC
     - Positions: page = bit 10, channel c = bits 9 to 4, coordinate j = bits 3 to 2 (j = 3 unmapped)
   * - 0x1800 to 0x19FC
     - Windows: page = bit 8, entry i = bits 7 to 2 (i ≥ 33 unmapped)
   * - 0x8000 to 0xFFFC
     - Line table of the page in LINE_PAGE: entry e = bits 14 to 6, field f = bits 5 to 2 (f ≥ 12 unmapped)
   * - any other
     - Unmapped, ``pslverr_o`` set, reads return zero, writes change nothing

Every writable field is written through ``pstrb_i``: the register's read value is merged with the written bytes,
so fields in unselected bytes keep their value. ENABLE and COMMIT are taken only when ``pstrb_i[0]`` is set, and
so is the W1C clear of IRQ_STATUS. A write to a counter clears it whatever the data and strobes. Writes to ID and
STATUS change nothing and complete without an error. An unmapped access sets no interrupt status bit, also
inside a page window.

Shadow, active set and commit
-----------------------------

The shadow set is a register of type ``cfi_das_cfg_t`` that software writes and reads back. The active set is a
second register of the same type, and it changes only when a commit applies. ``active_cfg_o`` drives the active
set, ``pending_cfg_o`` the shadow set, and ``enable_o`` the ENABLE bit.

The legality flag is a register loaded every cycle from a check of the shadow set. A second flop (stale) is set
for the one cycle after a shadow write, while the flag still describes the previous shadow set. The commit logic
uses these terms:

.. list-table::
   :header-rows: 1

   * - Term
     - Condition
   * - legal
     - C a multiple of 4 from 4 to 64, N_in from 64 to 2,048, M from 1 to 16, N_out from 16 to 2,048,
       ρ ≤ 0x40000000, h_min ≥ 0x1000
   * - refused write
     - CONTROL write with ``pstrb_i[0]`` and COMMIT set while legal is low
   * - ``commit_pending_o``
     - pending and legal and not stale
   * - apply
     - ``commit_pending_o`` and (ENABLE is 0 or ``commit_apply_i``)
   * - refuse
     - pending and not legal and not stale

A refused write completes with ``pslverr_o`` set and IRQ_STATUS.CONFIG set on its edge, and it changes neither
ENABLE nor pending nor the stop flag. APB places a setup phase between a shadow write and the next access, so
the flag is never stale in the access phase of a CONTROL write, which an assertion checks.

On apply the shadow set is copied to the active set and pending clears. The copy takes the shadow value of the
cycle before the edge, so a shadow write completing on the same edge lands after the copy. On refuse pending
clears and IRQ_STATUS.CONFIG is set. A COMMIT write sets pending on its edge, after either of them.

While ENABLE is 0 a request applies on the edge after it is written. Clearing ENABLE while a request is pending
lets it apply on the next edge. A shadow write that completes on edge n while a request is pending lowers
``commit_pending_o`` in the cycle that ends on edge n + 1, so nothing applies or is refused on that edge. The
request is refused on edge n + 2 if the new set is illegal, and otherwise applies on the first later edge
allowed above. This keeps an illegal shadow set from reaching the ingest.

The ingest raises ``commit_apply_i`` only in a cycle whose edge accepts a firing start while
``commit_pending_o`` and ENABLE are high. It captures ``pending_cfg_o`` into that firing, which is the value that
the active set takes on the same edge.

Geometry pages
--------------

``cfi_das_ctrl_pages`` holds 2 x 64 x 3 positions of 28 bits and 2 x 33 window entries of 17 bits in flops
without reset, because software state survives ``rst_ni``. Each register has its own write enable from the
decoded address and merges the strobed bytes of ``pwdata_i`` into its value, with the bits above the field
dropped. All registers drive ``positions_o`` and ``window_o`` directly, so every lane sees its own entries in
every cycle. A read selects the addressed register through a multiplexer from the registered word address.

Line table window
-----------------

The line table sits in the line generator's single-port RAMs, and the control unit only carries the access
there. Every access to 0x8000 to 0xFFFC has an access phase of exactly three cycles, counted from a 2-bit wait
counter that runs while the access phase lasts:

.. list-table::
   :header-rows: 1

   * - Access cycle
     - ``pready_o``
     - Line port
   * - 1
     - low
     - idle
   * - 2
     - low
     - ``line_req_o`` high with ``line_access_o`` (write, page from LINE_PAGE, entry, field, ``pwdata_i``,
       ``pstrb_i``), when the field is mapped and the access is not a refused write
   * - 3
     - high
     - ``line_ack_i`` high with ``line_rdata_i``, the stored word with its reserved bits zero

The line generator answers every request in the next cycle and merges a write's strobed bytes into the entry on
the edge that ends that cycle, which is the edge that completes the APB access. A read returns ``line_rdata_i``
through ``prdata_o`` in cycle 3. A refused write or an unmapped field never reaches the line generator, and the
unit completes the access itself in cycle 3 with ``pslverr_o`` set and zero read data. The refusal is decided in
cycle 2 and registered, so IRQ_STATUS.PAGE is set on the edge that completes the access.

Page use
--------

Each page has a hold count of ``PageHoldW`` (6) bits. Events of one cycle combine in one update:

.. list-table::
   :header-rows: 1

   * - Event
     - Count of page
     - Edge
   * - ``firing_start_i``
     - ``firing_start_page_i`` + 1
     - the edge that ends the event cycle
   * - ``firing_done_i``
     - ``firing_done_page_i`` - 1
     - the edge that ends the event cycle
   * - ``firing_drop_i``
     - ``firing_drop_page_i`` - 1
     - the edge after the one that ends the event cycle
   * - ``firing_cut_i``
     - ``firing_cut_page_i`` - 1
     - the edge after the one that ends the event cycle

Page p is in use when any of these holds:

* its count is not zero,
* ENABLE is 1 and the active set names page p,
* ENABLE is 1, a request is pending and the shadow set names page p.

The in-use bits drive STATUS[4:3] and decide every window write in its access phase. A write to a position,
window or line table entry of a page in use completes with ``pslverr_o`` set, writes nothing and sets
IRQ_STATUS.PAGE, whatever the strobes are. A read completes normally in either case.

A firing start is accepted only while ENABLE is 1, and the firing's page is then named by the active set or by
the shadow set of the request that the firing applies, so a window write on that edge is refused although the
count rises only on it. Only APB writes can make a free page busy, so a page that is free when a line table
write is decided stays free until the write completes. A done or a drop lowers the count on or after its edge,
so a window write in the same access phase is still refused, as the interface chapter requires.

Unit events
-----------

The ingest and the output report firings to the control unit with one-cycle pulses, each counted on the edge
that ends the cycle in which it is high.

.. list-table::
   :header-rows: 1

   * - Input
     - High in the cycle whose edge
   * - ``firing_start_i``, ``firing_start_page_i``
     - accepts a firing start while ENABLE is 1, also for a firing dropped for its first line
   * - ``firing_complete_i``
     - accepts the firing's W-th beat
   * - ``firing_drop_i``, ``firing_drop_page_i``
     - drops a firing for its first line (its own firing start), or drops the open firing because ENABLE was
       cleared (the edge after the one that completes the clearing write)
   * - ``firing_cut_i``, ``firing_cut_page_i``
     - accepts a firing start while a firing is open, which cuts the open firing short. The page is that of
       the open firing
   * - ``stray_beat_i``
     - accepts a stray beat
   * - ``firing_done_i``, ``firing_done_page_i``
     - takes the firing's last sample on ``m_axis``
   * - ``saturated_i``
     - takes a sample with a saturated part on ``m_axis``

``firing_open_i`` is a level, high from the edge that accepts a firing start to the edge that completes or
drops the firing, and it is STATUS[2]. A firing dropped for its first line is never open. The page inputs are
read only while their pulse is high. ``firing_cut_i`` and ``firing_drop_i`` are both high when the firing start
that cuts the open firing short is itself dropped for its first line, and the two firings are then counted and
released separately.

Complete firings and stop
-------------------------

A count of ``PageHoldW`` bits holds the firings that completed and have not yet sent their last sample.
``firing_complete_i`` adds one and ``firing_done_i`` subtracts one. STATUS[5] (busy) is high while
``firing_open_i`` is high or the count is not zero. ``firing_open_i`` falls on the edge on which the count rises,
so busy has no gap between reception and output.

A CONTROL write that clears ENABLE while it is 1 arms the stop flag, and a CONTROL write that sets ENABLE
disarms it. On every edge at which the flag is armed and busy is low, IRQ_STATUS.STOPPED is set and the flag
disarms. An open firing is dropped on the edge after the clearing write, so busy is still high in that cycle, and
STOPPED is set no earlier than the second edge after the clearing write.

Interrupts and counters
-----------------------

IRQ_STATUS bits are set by one-cycle events: ``firing_done_i`` sets DONE, the stop rule sets STOPPED,
``firing_drop_i`` or ``firing_cut_i`` sets DROPPED, ``saturated_i`` sets SATURATED, a refused COMMIT write or a refused pending
request sets CONFIG, and a refused page write sets PAGE. A W1C write clears the bits set in byte 0 of its data,
and an event on the same edge wins. ``irq_done_o`` and ``irq_error_o`` are flops loaded with the OR of the next
status ANDed with the next enable over bits 1 to 0 and 5 to 2, so they follow IRQ_STATUS and IRQ_ENABLE in the
same cycle.

The four counters are 32-bit registers. In one cycle the write clear is applied first and the event increment
second, and the sum saturates at 0xFFFFFFFF. FIRINGS_DROPPED steps by two when a cut and a first-line drop
come in one cycle, so a clear meeting them leaves 2.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event input
   * - FIRINGS_DONE
     - ``firing_done_i``
   * - FIRINGS_DROPPED
     - ``firing_drop_i`` plus ``firing_cut_i``
   * - STRAY_BEATS
     - ``stray_beat_i``
   * - SATURATED
     - ``saturated_i``

Latency
-------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - APB setup phase
     - Register or page access completes
     - 1 (no wait state)
   * - APB setup phase
     - Line table access completes
     - 3 (two wait states)
   * - Event input high in cycle c
     - IRQ_STATUS bit, counter and interrupt output changed, seen by a read in cycle c + 1
     - 1
   * - ``firing_start_i`` high in cycle c
     - Page in use, window write refused
     - 0 (named by a set)
   * - ``firing_done_i`` high in cycle c
     - Count lowered, a window write allowed from cycle c + 1 if nothing else holds the page
     - 1
   * - ``firing_drop_i`` or ``firing_cut_i`` high in cycle c
     - Count lowered, a window write allowed from cycle c + 2 if nothing else holds the page
     - 2

Assertions
----------

The unit checks the APB protocol at its port (PENABLE only with PSEL, setup followed by access, address, direction
and write data stable through the access and its wait states, PREADY high from the first edge after reset except
in a line table access) and that its responses are known outside page reads. On the line port it checks that a
request comes only in the second access cycle, that ``line_ack_i`` follows every request by exactly one cycle
and comes at no other time, that the acknowledge ends the access, and that a request to write is never made
for a page in use. Read data of the line table are not checked for unknown values, because software may read
words that were never written. It checks that ``commit_apply_i`` arrives only with a firing start
while ``commit_pending_o`` and ENABLE are high, that every applied set and the active set pass the legality
check and a refused one fails it, that a refused COMMIT write leaves ENABLE unchanged, that a firing start comes
only while ENABLE is 1 and names the page of the set that the ingest captures, that no page count and no firing
count overflows or underflows, that a position or window write reaches the pages only for a free page, that
STOPPED is set only while ENABLE is 0, and that the interrupt outputs equal the masked status.

Each counter carries five assertions, stated from the event inputs and the APB access to its address. A write to
the address clears the counter, or sets it to the number of events on the same edge. Events add their number and
the sum saturates at 0xFFFFFFFF. Without a write or an event the counter holds, and a read of
the address returns it.

The page rule is checked at the port against a count kept apart from the unit's own. For each page it is the
firing starts minus the done pulses, the drops and the cuts, each drop and cut one edge late. A position or
window write completing to a page that this count holds or that a set names must answer ``pslverr_o``, and one
to a page that is neither must not. A line table write decided for such a page must not raise ``line_req_o``,
and one for a free page must. The unit's hold count must equal the separate count.

Formal proof
------------

``dv/das/formal/ctrl.sby`` runs SymbiYosys on the control unit in a harness that plays the ingest, the output and
the line generator. Reset is applied in the first cycle. The APB master is free within the protocol: an access
phase follows its setup phase and is held until PREADY with the address, direction, data and strobes of the setup
phase. The line generator answers every request in the next cycle with free read data. The unit events are free
within what the ingest and output can produce:

* a firing start only while ENABLE is 1, with the page of the set that the ingest captures, and only while fewer
  than six firings are open or complete,
* a firing start while a firing is open cuts that firing short,
* a drop names the firing started in the same cycle (its first line), or else the open firing while ENABLE is 0,
* a completion only for the open firing, and never with a start or a drop,
* a done only for a page with a complete firing.

The geometry page registers are replaced by a model with free read data, because no property depends on their
contents and the full registers make the model far slower to build.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Properties
   * - prove
     - k-induction, depth 3, unbounded
     - The counter assertions above for all four counters, the page rule assertions above for both pages, the
       count assertions of the unit, and from the harness: a position write to a page that the open firing, a
       complete firing not yet done or a firing dropped on the edge before holds is refused, no line table
       write request is made for such a page, and the unit's hold count equals the number of such firings
   * - races
     - cover, depth 12
     - A position write refused while ENABLE is 0 for the page of the open firing, a write refused on the edge
       after a drop, a write that goes through on the second edge after a drop or cut, and a cut and a
       first-line drop of the other page on one edge
   * - counters
     - cover, depth 4, from any start state
     - Each counter at 0xFFFFFFFF meets an event, with and without a clearing write

Every property of the unit is also a concurrent assertion of the RTL, run in every simulation that contains the
unit. The harness properties that count firings as the ingest sees them run in the proof only.
