Control unit
============

The control unit (``cfi_ctrl``) is the APB4 slave of the block. It holds the shadow and active configuration
sets, decides when a commit applies, counts the holders of each coefficient page, keeps the coefficient
store, and owns the interrupt status and the event counters. The register map and the outcome of requests
that meet in one cycle are given in the Interface chapter. This chapter describes how the unit implements
them.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cfi_ctrl``
     - APB decode and read mux, shadow and active sets, legality flag, commit, page use counts, interrupt
       status, counters
   * - ``cfi_ctrl_coef``
     - Two copies of the coefficient store and their read data registers
   * - ``cfi_sram_1r1w``
     - RAM wrapper of each copy (three ``fakeregfile_64x64`` macros side by side)

APB slave
---------

The slave has no wait states. ``pready_o`` comes from a register that is cleared by reset and set on the
first clock edge after reset ends, so it is low in reset and high in every later cycle. An access phase held
across the end of reset therefore takes one wait state. An access
takes effect on the clock edge that ends its access phase.

Address bits 11 to 2 are registered in every cycle in which PSEL is high and no access ends, which includes
the setup phase and the wait state after reset, and the access phase decodes the registered word address. This keeps the port input out of the paths into the counters and the shadow set. It
relies on ``paddr_i`` being stable from setup to access, which the APB protocol requires and an assertion
checks. Read data and ``pslverr_o`` are not registered, so a read returns the register contents of the access
phase. ``prdata_o`` is zero outside read access phases.

The decode ignores ``paddr_i[1:0]``. ``pprot_i`` is ignored. A write to a
read-only register (ID, STATUS) is ignored and completes without an error. In the coefficient window,
addresses with a vector number of 5 to 7 are unmapped and complete with ``pslverr_o`` set. Every writable
field is written through ``pstrb_i``. The read value of a register is merged with the written bytes, so
fields in unselected bytes keep their value.

Shadow, active set and commit
-----------------------------

The shadow set is a register of type ``cfi_cfg_t`` that software writes and reads back. The active set is a
second register of the same type, and it changes only when a commit applies. ``active_cfg_o`` drives the
active set, ``pending_cfg_o`` drives the shadow set, and ``enable_o`` is the ENABLE register bit.

The legality flag is a register loaded every cycle from a check of the shadow set. The check includes the
product E·G·B, so the flag is registered to keep the multiplier out of the ingest's paths. A second register
(stale) is set for the one cycle after a shadow write, while the flag still describes the previous shadow
set. The commit logic uses three terms:

.. list-table::
   :header-rows: 1

   * - Term
     - Condition
   * - ``commit_pending_o``
     - pending and legal and not stale
   * - apply
     - ``commit_pending_o`` and (ENABLE is 0 or ``commit_apply_i``)
   * - refuse
     - pending and not legal

On apply the shadow set is copied to the active set and pending clears. The copy takes the shadow value of
the cycle before the edge, so a shadow write completing on the same edge lands after the copy. On refuse
pending clears and IRQ_STATUS.CONFIG is set. A COMMIT write sets pending on its edge, after either of them.

A request written while ENABLE is 0 is applied or refused on the next edge, because APB cannot complete a
shadow write in the cycle just before a commit write. Note that a shadow write while a request is pending
lowers ``commit_pending_o`` for one cycle. A group start that opens slot 0 in that cycle uses the active set,
and the request waits for the next frame (or, with ENABLE 0, applies one cycle later). This keeps an illegal
shadow set from reaching the ingest, and it lets the ingest register values derived from ``pending_cfg_o``.

The ingest raises ``commit_apply_i`` only on the edge that accepts a slot-0 group start while
``commit_pending_o`` is high. It captures ``pending_cfg_o`` into that group's context, which is the same value
that the active set takes on that edge.

Page use
--------

Each of the two pages has a 5-bit hold count. ``page_hold_i`` adds one to the count of ``page_hold_page_i``
and ``page_release_i`` subtracts one from the count of ``page_release_page_i``. A hold and a release of the
same page in one cycle leave the count unchanged. The count has room for 31 holders, and assertions check that
it never overflows or underflows.

Page p is in use when any of these holds:

* its count is not zero,
* a hold of page p arrives in the same cycle,
* ENABLE is 1 and the active set names page p,
* ENABLE is 1, a request is pending and the shadow set names page p.

The in-use bits drive STATUS[4:3] and decide every coefficient write. A write to a page in use completes with
``pslverr_o`` set, writes nothing and sets IRQ_STATUS.COEF. This holds whatever the strobes are.

Coefficient store
-----------------

The store has two identical copies, one read by the projection pass and one by the subtraction pass. Each copy
is a 64 x 160-bit ``cfi_sram_1r1w`` addressed by {page, n}, with b_k[n] in bits 32k+31 to 32k. The wrapper
builds it from three macros, and the upper 32 bits of the third are not used. An APB write of b_k[n] writes
both copies on its edge, with the value replicated into all five fields and a bit write mask that selects field
k and, within it, each of bytes 0 to 3 whose ``pstrb_i`` bit is set. A coefficient is therefore written without a
read.

A read address presented on a filter port with its read enable is looked up by the macro on the next edge,
and the macro output is registered on the edge after that, so the data is valid CoefReadLatency = 2 cycles
after the address. The data register loads only in the cycle after a read, so it holds its value otherwise.
A filter read of a word that an APB write changes on the same edge returns undefined bits, which the page use
rule prevents for any page the filter is reading. The contents are not reset.

Interrupts and counters
-----------------------

IRQ_STATUS bits are set by one-cycle events from the units: ``frame_done_i`` sets DONE, ``frame_aborted_i``
(which the writer raises only together with ``frame_done_i``) sets ABORTED, ``group_dropped_i`` sets DROPPED,
a refused commit sets CONFIG, a refused coefficient write sets COEF and ``axi_error_i`` sets AXI. A W1C write clears the bits set in byte 0 of its
data, and an event on the same edge wins. The interrupt outputs are the AND of the status and enable
registers.

The six counters are 32-bit registers. In one cycle the write clear is applied first and the event increment
second, and the increment is skipped at 0xFFFFFFFF. Each counter takes one event input: ``group_accepted_i``,
``group_dropped_i``, ``beat_discarded_i``, ``frame_done_i``, ``flash_line_i`` and ``axi_error_i``.

Assertions
----------

The unit checks the APB protocol at its port (PENABLE only with PSEL, setup followed by access, address and
write data stable through the access, PREADY high from the first edge after reset) and that its responses are known. It checks that
``commit_apply_i`` arrives only while ``commit_pending_o`` and ENABLE are high, that ``frame_aborted_i`` comes
only with ``frame_done_i``, that every applied set and the
active set pass the legality check, that no page count overflows or underflows, that a coefficient write
reaches the store only for a free page, and that the decode uses the address of the access phase.

Each counter carries five assertions, stated from the event input and the APB access to its address. A write
to the address clears the counter, or sets it to 1 when the event comes on the same edge. An event adds exactly
one below 0xFFFFFFFF and leaves 0xFFFFFFFF unchanged. Without a write or an event the counter holds, and a read
of the address returns it. ``make formal`` proves them unbounded, as the verification chapter describes.
