Control
=======

The control unit (``cfi_ecf_ctrl``) is the APB4 slave of the eigenvector clutter filter. It holds the shadow
and active configuration sets and decides when a commit applies, keeps the start-basis store and the use count
of each of its pages, counts blocks in flight for the busy and stop status, latches the status of the last
published block, and owns the interrupt status and the event counters. The register map and the outcome of
requests that meet in one cycle are given in the interface chapter. This chapter describes how the unit
implements them.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cfi_ecf_ctrl``
     - APB decode and read mux, shadow and active sets, legality flag, commit, page use counts, blocks in
       flight and stop, last-block status, interrupt status, counters
   * - ``cfi_ecf_ctrl_start``
     - Start-basis store, the arbitration between the APB port and the eigen solver, the write mask
   * - ``cfi_sram_1r1w``
     - RAM wrapper of the store (four ``fakeregfile_64x64`` macros side by side)

APB slave
---------

``pready_o`` comes from a flop that is cleared by reset and set on the first clock edge after reset, so it is
low in reset and high in every later cycle, and an access takes effect on the clock edge that ends its access
phase. An access phase held across the end of reset therefore takes one wait state.

Address bits 11 to 2 are registered in every cycle in which PSEL is high and no access ends, which includes the
setup phase and the wait state after reset, and the access phase decodes the registered word address. This keeps
the port input out of the paths into the counters, the shadow set and the store. It relies on ``paddr_i`` being
stable from setup to access, which the APB protocol requires and an assertion checks. Read data and
``pslverr_o`` are not registered, so a read returns the contents of the access phase. ``prdata_o`` is zero
outside read access phases. ``paddr_i[1:0]`` and ``pprot_i`` are ignored.

.. list-table:: Address decode
   :header-rows: 1

   * - Address
     - Target
   * - 0x000 to 0x040 (listed offsets), 0x080 to 0x08C
     - Registers, decoded by a case on the word address
   * - 0x060 to 0x07C
     - RITZ_j, j = address bits 4 to 2
   * - 0x800 to 0xFFC
     - Start-basis window: page = bit 10, vector j = bits 9 to 7, element n = bits 6 to 2
   * - any other
     - Unmapped, ``pslverr_o`` set, reads return zero, writes change nothing

Every writable field is written through ``pstrb_i``: the register's read value is merged with the written bytes,
so fields in unselected bytes keep their value. ENABLE and COMMIT are taken only when ``pstrb_i[0]`` is set, and
so is the W1C clear of IRQ_STATUS. A write to a counter clears it whatever the data and strobes. Writes to ID,
STATUS, LAST_BLOCK and RITZ change nothing and complete without an error.

Shadow, active set and commit
-----------------------------

The shadow set is a register of type ``cfi_ecf_cfg_t`` that software writes and reads back. The active set is a
second register of the same type, and it changes only when a commit applies. ``active_cfg_o`` drives the active
set, ``pending_cfg_o`` the shadow set, and ``enable_o`` the ENABLE bit.

The legality flag is a register loaded every cycle from a check of the shadow set. The check includes the product
P·N, so the flag is registered to keep the multiplier out of the ingest's paths. A second flop (stale) is set for
the one cycle after a shadow write, while the flag still describes the previous shadow set. The commit logic uses
four terms:

.. list-table::
   :header-rows: 1

   * - Term
     - Condition
   * - legal
     - N from 8 to 32, P from 64 to 2,048, P·N ≤ 16,384, K from 2 to 8, K ≤ N - 2, I from 1 to 16, k + 2 ≤ K,
       k_min + 2 ≤ K, k_max + 2 ≤ K, k_min ≤ k_max
   * - ``commit_pending_o``
     - pending and legal and not stale
   * - apply
     - ``commit_pending_o`` and (ENABLE is 0 or ``commit_apply_i``)
   * - refuse
     - pending and not legal and not stale

τ, the rank mode, the start mode, the start page and the gain do not enter the check. On apply the shadow set is
copied to the active set and pending clears. The copy takes the shadow value of the cycle before the edge, so a
shadow write completing on the same edge lands after the copy. On refuse pending clears and IRQ_STATUS.CONFIG is
set. A COMMIT write sets pending on its edge, after either of them.

While ENABLE is 0 a request is applied or refused on the edge after it is written, because APB cannot complete
a shadow write in the cycle just before a COMMIT write. Clearing ENABLE while a request is pending lets it apply
on the next edge. A shadow write while a request is pending lowers ``commit_pending_o`` for one cycle, and a
block start in that cycle uses the active set, so the request waits for the next block start (or, with ENABLE 0,
applies one cycle later). This keeps an illegal shadow set from reaching the ingest.

The ingest raises ``commit_apply_i`` only on the edge that accepts a block start while ``commit_pending_o`` and
ENABLE are high. It captures ``pending_cfg_o`` into that block, which is the value that the active set takes on
the same edge.

Start-basis store
-----------------

The store is one 64 x 256-bit ``cfi_sram_1r1w`` addressed by {page, n}. Row {p, n} holds element n of the
eight start vectors of page p, vector j in bits 32j+31 to 32j (real part in the low half), which is the row that
the eigen solver reads. An APB write of vector j, element n writes row {p, n} on its edge with the data
replicated into all eight words and a bit write mask that selects word j and, within it, the bytes whose
``pstrb_i`` bits are set, so an element is written without a read. A write with no strobe set writes nothing.

The store has one read port for two users. An APB read of the window is looked up at the end of every cycle in
which PSEL is high, PWRITE is low, ``paddr_i[11]`` is set and no access ends, which is the setup phase (and the
wait state after reset), so the row is at the macro output in the access phase and the read needs no wait state.
The word of the addressed vector is selected from the row into ``prdata_o``. The eigen solver requests a row
with ``start_read_i`` and ``start_addr_i``, and the request is taken on an edge where ``start_grant_o`` is high.
``start_data_o`` is the macro output, valid in the cycle after that edge only.

``start_grant_o`` is low in every cycle in which the APB port looks up a row and in the access phase of every
window write that writes the store, so the APB port goes first and the solver's request waits. A solver request
waits one cycle per window transfer. The store contents are not reset.

Page use
--------

Each of the two start pages has a 5-bit hold count. ``page_hold_i`` adds one to the count of
``page_hold_page_i``, ``page_drop_i`` subtracts one from the count of ``page_drop_page_i``, and
``start_release_i`` subtracts one from the count of ``start_release_page_i``. Events of one cycle combine in
one update. The count has room for 31 holders, and assertions check that it never overflows or underflows.

Page p is in use when any of these holds:

* its count is not zero,
* a hold of page p arrives in the same cycle,
* ENABLE is 1 and the active set names page p,
* ENABLE is 1, a request is pending and the shadow set names page p.

The in-use bits drive STATUS[4:3] and decide every window write. A write to a page in use completes with
``pslverr_o`` set, writes nothing and sets IRQ_STATUS.BASIS, whatever the strobes are. A read completes
normally in either case.

The ingest raises the hold one cycle after it accepts a block start, but in the accepting cycle ENABLE is 1 and
the block's page is named by the active set, or by the shadow set of the request that the block applies, so a
window write on that edge is refused. A release lowers the count on its edge, so a window write in the same
access phase is still refused.

Blocks in flight and stop
-------------------------

A 6-bit count holds the blocks that completed well-formed and have not yet sent their last sample.
``block_accepted_i`` adds one and ``block_done_i`` subtracts one. STATUS[5] (busy) is high while the ingest has
a block open, while ``block_accepted_i`` is high (the cycle between the fall of ``block_open_i`` and the count
update) or while the count is not zero.

A CONTROL write that clears ENABLE while it is 1 arms the stop flag, and a CONTROL write that sets ENABLE
disarms it. On every edge at which the flag is armed and busy is low, IRQ_STATUS.STOPPED is set and the flag
disarms. Because the ingest drops an open block in the first cycle that ENABLE reads 0, busy is still high in
that cycle, and STOPPED is set no earlier than the second edge after the clearing write.

Status of the last block
------------------------

LAST_BLOCK and RITZ are registers loaded from ``status_i`` and ``ritz_i`` on every edge at which
``status_valid_i`` is high, which the eigen solver raises at publication. LAST_BLOCK[31] is set by the first of
them. STATUS[6] is ``warm_valid_i`` as it is in the read cycle.

Interrupts and counters
-----------------------

IRQ_STATUS bits are set by one-cycle events: ``block_done_i`` sets DONE, the stop rule sets STOPPED,
``block_dropped_i`` sets DROPPED, ``saturated_i`` sets SATURATED, a refused commit sets CONFIG and a refused
window write sets BASIS. A W1C write clears the bits set in byte 0 of its data, and an event on the same edge
wins. ``irq_done_o`` and ``irq_error_o`` are flops loaded with the OR of the next status ANDed with the next
enable over bits 1 to 0 and 5 to 2, so they follow IRQ_STATUS and IRQ_ENABLE in the same cycle.

The four counters are 32-bit registers. In one cycle the write clear is applied first and the event increment
second, and the increment is skipped at 0xFFFFFFFF.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event input
   * - BLOCKS_DONE
     - ``block_done_i``
   * - BLOCKS_DROPPED
     - ``block_dropped_i``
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
     - Access phase completes, registers and window alike
     - 1 (no wait state)
   * - Event input high in cycle c
     - IRQ_STATUS bit, counter and interrupt output changed, seen by a read in cycle c+1
     - 1
   * - ``status_valid_i`` high in cycle c
     - LAST_BLOCK and RITZ changed
     - 1
   * - Solver request taken on an edge
     - ``start_data_o`` valid
     - 1
   * - ``page_hold_i`` high in cycle c
     - Page in use, window write refused
     - 0
   * - Drop or release in cycle c
     - Count lowered, a window write allowed from cycle c+1 if nothing else holds the page
     - 1

Assertions
----------

The unit checks the APB protocol at its port (PENABLE only with PSEL, setup followed by access, address and write
data stable through the access, PREADY high from the first edge after reset) and that its responses are known
outside window reads. It checks that ``commit_apply_i`` arrives only while ``commit_pending_o`` and ENABLE are
high, that every applied set and the active set pass the legality check and a refused one fails it, that no page
count and no block count overflows or underflows, that a window write reaches the store only for a free page,
that a window read was looked up in the cycle before its access phase, that a granted solver read never meets
an APB use of the store, that STOPPED is set only while ENABLE is 0, and that the interrupt outputs equal the
masked status.

Each counter carries five assertions, stated from the event input and the APB access to its address. A write to
the address clears the counter, or sets it to 1 when the event comes on the same edge. An event adds exactly one
below 0xFFFFFFFF and leaves 0xFFFFFFFF unchanged. Without a write or an event the counter holds, and a read of
the address returns it.

Two assertions cover the page races from the unit's own inputs. A window write never reaches the store on an
edge that lowers that page's count by a drop or a release, and never on the edge before a hold of that page
arrives, which is the edge of the block start that captures it.

Formal proof
------------

``dv/ecf/formal/ctrl.sby`` runs SymbiYosys on the control unit and the ingest together, connected as in the top.
Reset is applied in the first cycle. The APB master is free within the protocol (an access phase follows its
setup phase with the same address and direction), and so are the input stream with any TUSER pattern and gaps,
the corner turn's write grant, the done and saturation events and the solver's store reads. The solver's
releases are free, except that a page is released only while a complete block that captured it has not been
released yet, and a block start is offered only while fewer than six complete blocks wait, which keeps the
counts in range as the pipeline does. The store is replaced by a model whose read data are free, because no
property depends on its contents.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Properties
   * - prove
     - k-induction, depth 3, unbounded
     - The counter assertions above for all four counters. The page rule of the interface chapter at the APB
       port: a window write is refused whenever a block holds its page, counted from the edge that accepts the
       block start, through the edge after the beat that drops it (or the second edge after the write that
       clears ENABLE) or through the edge of its release, and a write to a page that no block holds and no set
       names goes through. The three races by name (a write on the block start's edge, on a release, on the
       edge after a dropping beat), the two page-race assertions and the count assertions of the unit, and the
       invariants that close the induction (the unit's count equals the port rule's count less a hold still in
       the ingest's register, and every held block is open, complete or being dropped)
   * - races
     - cover, depth 20
     - A window write on a block start's edge, a write refused on the edge after a dropping beat while no set
       names the page, and a write that goes through on the second edge after a dropping beat
   * - counters
     - cover, depth 4, from any start state
     - Each counter at 0xFFFFFFFF meets an event, with and without a clearing write

The release race is not reached by the races task, because a block completes only after at least 512 beats, far
beyond its depth. The prove task covers it for every trace. Every property of the unit itself is also a concurrent
assertion of the RTL, run in every simulation. Of the properties that span the two units, the page rule at the
APB port (a write to a held page is refused, a write to a page neither held nor named goes through) is also a
concurrent assertion of the block's top, run in every simulation of the block. The drop timing inside the ingest
and the invariants are run in the proof only.
