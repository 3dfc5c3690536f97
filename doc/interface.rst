Interface specification
=======================

Seiad-CFI has one clock, one reset and three ports. Beamformed IQ samples arrive on an AXI4-Stream slave,
one complex sample per beat. Records leave through an AXI4 write master into an acoustic-grid buffer in
memory. Software reaches the registers and the basis coefficient store through an APB4 slave, and two
level interrupts report frame completion and errors.

Ports
-----

The top module is ``cfi_top``. Every port is synchronous to ``clk_i``.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``AxiAddrW``
     - 40
     - Width of ``m_axi_awaddr_o``
   * - ``AxiIdW``
     - 4
     - Width of the AXI ID signals
   * - ``AxiId``
     - 0
     - Constant value driven on ``m_axi_awid_o``

.. list-table:: Clock, reset and interrupts
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 360 MHz nominal
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset, deasserted synchronously to ``clk_i``
   * - ``irq_done_o``
     - out
     - 1
     - Level interrupt, ``IRQ_STATUS.DONE & IRQ_ENABLE.DONE``
   * - ``irq_error_o``
     - out
     - 1
     - Level interrupt, OR of ``IRQ_STATUS[5:2] & IRQ_ENABLE[5:2]``

.. list-table:: Sample stream (AXI4-Stream slave)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - Beat valid
   * - ``s_axis_tready_o``
     - out
     - 1
     - Beat accepted when high together with valid
   * - ``s_axis_tdata_i``
     - in
     - 32
     - I in [15:0], Q in [31:16], both two's complement
   * - ``s_axis_tuser_i``
     - in
     - 2
     - [0] firing start, [1] group start

The stream has no TLAST, TKEEP, TSTRB or TID.

.. list-table:: Record writes (AXI4 write master, AW, W and B channels)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Value or use
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1, 1
     - Address handshake
   * - ``m_axi_awid_o``
     - out
     - ``AxiIdW``
     - ``AxiId``
   * - ``m_axi_awaddr_o``
     - out
     - ``AxiAddrW``
     - Burst start address, 16-byte aligned
   * - ``m_axi_awlen_o``
     - out
     - 8
     - Beats minus one, 0 to 15
   * - ``m_axi_awsize_o``
     - out
     - 3
     - 4 (16 bytes)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - INCR (``2'b01``)
   * - ``m_axi_awlock_o``
     - out
     - 1
     - 0
   * - ``m_axi_awcache_o``
     - out
     - 4
     - ``4'b0011``
   * - ``m_axi_awprot_o``
     - out
     - 3
     - ``3'b000``
   * - ``m_axi_awqos_o``
     - out
     - 4
     - 0
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1, 1
     - Data handshake
   * - ``m_axi_wdata_o``
     - out
     - 128
     - Four records, gate ``g`` in bytes ``4*(g mod 4)`` to ``4*(g mod 4)+3``
   * - ``m_axi_wstrb_o``
     - out
     - 16
     - All ones except on a line's last beat when G is not a multiple of four
   * - ``m_axi_wlast_o``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1, 1
     - Response handshake, ``m_axi_bready_o`` rises on the first clock edge after reset and then stays high
   * - ``m_axi_bid_i``
     - in
     - ``AxiIdW``
     - Not checked
   * - ``m_axi_bresp_i``
     - in
     - 2
     - Anything other than OKAY is counted as an error

.. list-table:: Registers (APB4 slave)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - Byte address, bits [1:0] ignored
   * - ``pwdata_i``, ``pstrb_i``
     - in
     - 32, 4
     - Write data and byte strobes
   * - ``pprot_i``
     - in
     - 3
     - Ignored
   * - ``prdata_o``
     - out
     - 32
     - Read data
   * - ``pready_o``
     - out
     - 1
     - Low in reset, high from the first clock edge after reset (see Reset)
   * - ``pslverr_o``
     - out
     - 1
     - Error response, see the register map. Low outside access phases and in reset

Acquisition model
-----------------

An interleave group holds E firings (4 to 32) of G range gates (16 to 1,024) on B receive beams (1 to 16),
with E·G·B at most 32,768. Within a firing the beamformer sends the samples gate-major and beam-minor
(gate 0 beam 0, gate 0 beam 1, and so on), so a firing is G·B beats and a group is E·G·B beats.

``s_axis_tuser_i[1]`` marks the first beat of a group. ``s_axis_tuser_i[0]`` must be set on the first beat of
every later firing and clear on every other beat of the group. It is ignored on the group's first beat, which
always counts as a firing start. A group start on any beat other than the expected first beat of a group
begins a new group.

A frame is a sequence of F groups (1 to 255, the GROUPS register). Each group start uses one slot of the
frame. Slot k holds lines k·B to k·B+B-1 of the color box, so the box is F·B lines wide and G gates deep.
Slot counting starts at slot 0 with the first group start after ENABLE is set. When slot F-1 has ended,
complete or dropped, the next group start opens slot 0 of the next frame. The frame boundary is the gap
between the end of a frame's last slot and that group start, and it can be zero cycles long.

Framing errors
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Beat without group start while no group is open
     - Accepted, discarded and counted in BEATS_DISCARDED
   * - Firing start on a beat that is not a firing's first (early)
     - The group is dropped and counted in GROUPS_DROPPED, IRQ_STATUS.DROPPED is set. That beat and every
       beat up to the next group start are discarded and counted in BEATS_DISCARDED.
   * - No firing start on a firing's first beat (missing)
     - As for an early firing start
   * - Group start before the group is complete (cut short)
     - The partial group is dropped and counted as above. The group-start beat is not discarded: it opens the
       next slot, and no beat is lost.
   * - Group cut short with nothing behind it
     - The group stays open until software clears ENABLE, which aborts the frame
   * - ENABLE cleared while a frame is open
     - Abort: a partial group is dropped and counted, the rest of the frame's slots are closed, the frame is
       reported done with IRQ_STATUS.ABORTED, and every line of the frame's well-formed groups is still written

A completed well-formed group is counted in GROUPS_ACCEPTED. A dropped slot writes no record. A dropped slot
still uses its slot, so its lines are left unwritten and the spatial averaging treats them as outside the box.

Throughput
~~~~~~~~~~

With the write port unstalled, ``s_axis_tready_o`` stays high after ENABLE is set at every legal fixed
configuration, for any number of back-to-back groups and frames. A commit can stall the input more than once
after the frame boundary where it applies. The stalls of one commit add up to at most the sum of the rows that
apply:

.. list-table::
   :header-rows: 1

   * - Commit
     - Largest stall
   * - Group size N = E·G·B reduced
     - N_old - N_new cycles
   * - E reduced
     - E_old plus the wall filter's projection latency, as given in the wall filter chapter
   * - Line length G reduced below the old frame's
     - As given in the spatial averaging chapter for the frame-end flush
   * - Any other change
     - None

Records and addressing
----------------------

Every gate of every line of every well-formed group yields one 32-bit record.

.. list-table:: Record
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [11:0]
     - phase
     - Mean Doppler phase, two's complement, π at 2048, from -2048 to 2047
   * - [21:12]
     - power
     - Log power code, 0 for zero power, otherwise 1 to 1023
   * - [29:22]
     - variance
     - Variance code, 0 to 255
   * - [30]
     - flow
     - Flow flag
   * - [31]
     - flash
     - Flash flag of the record's line

The line index within the frame is slot·B + beam. The record of gate g on line l is written at
``grid_base + l·line_pitch + 4·g``. Both base and pitch are 16-byte aligned, so every line starts on a beat.
Lines are written in increasing line order within a frame, and frames in order. The estimates are written
whatever the flags say.

The flow flag is set when power ≥ POWER_THRESH, variance ≤ VAR_THRESH, and the record is outside the
velocity-power reject region, which holds the records with \|phase\| ≤ velocity limit and power ≥ tissue power.
For the flag, \|phase\| of -2048 is 2048.

For flash, the gates of a line whose power is at least the flash power threshold are counted. When the flash
gate count is nonzero and the line's count reaches it, every record of the line carries the flash flag, and
FLASH_LINES increments once for the line.

Bursts
~~~~~~

A line is cut into INCR bursts in address order, each as long as possible up to 16 beats without crossing a
4 KB boundary or the end of the line. The last beat of a line has ``m_axi_wstrb_o`` clear on the lanes past
gate G-1. W beats follow the order of their AW. Once ``m_axi_wvalid_o`` is raised for a burst it stays high
until the burst's WLAST beat is taken, and W beats may lead their AW. At most eight bursts are outstanding
(AW accepted and B not yet received).

A B response other than OKAY increments AXI_ERRORS and sets IRQ_STATUS.AXI. The block does not stop or retry.
A frame is done when its last slot has passed through the pipeline and every B response of its bursts has
returned. IRQ_STATUS.DONE is then set (with ABORTED for an aborted frame) and FRAMES_DONE counts it.

Register map
------------

Registers are 32 bits wide at word addresses, and ``paddr_i[1:0]`` is ignored. An access takes effect on the
clock edge that ends its access phase, and a read returns the register contents of the access phase. Reserved
bits read as zero and ignore writes. ``pstrb_i`` selects the bytes written in every writable register and in
the coefficient window. Writes to the read-only registers ID and STATUS are ignored and complete without an
error. Accesses to unmapped addresses, which include vectors 5 to 7 of each coefficient page (page offsets
0x280 to 0x3FC), complete with ``pslverr_o`` set, reads return zero, and writes change nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - [31:16] block code (0xCF1D), [15:8] major version (1), [7:0] minor version (1), so 0xCF1D0101 for
       release 1.1
   * - 0x004
     - CONTROL
     - RW
     - [0] ENABLE (0). [1] COMMIT, write 1 to request a commit, reads 1 while the request is pending.
   * - 0x008
     - STATUS
     - RO
     - [0] enabled, [1] commit pending, [2] frame open, [3] page 0 in use, [4] page 1 in use
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - [0] DONE, [1] ABORTED, [2] DROPPED, [3] CONFIG, [4] COEF, [5] AXI (all 0)
   * - 0x010
     - IRQ_ENABLE
     - RW
     - Same bit positions as IRQ_STATUS (0)
   * - 0x020
     - ENSEMBLE
     - RW, shadowed
     - [5:0] ensemble length E (8)
   * - 0x024
     - FILTER
     - RW, shadowed
     - [2:0] filter order (1), [8] coefficient page (0)
   * - 0x028
     - GATES
     - RW, shadowed
     - [10:0] gates per line G (256)
   * - 0x02C
     - BEAMS
     - RW, shadowed
     - [4:0] beams per group B (4)
   * - 0x030
     - GROUPS
     - RW, shadowed
     - [7:0] groups per frame F (1)
   * - 0x034
     - KERNEL
     - RW, shadowed
     - [3:0] axial kernel Ka (1), [9:8] lateral kernel Kl (1)
   * - 0x038
     - POWER_THRESH
     - RW, shadowed
     - [9:0] power threshold (0)
   * - 0x03C
     - VAR_THRESH
     - RW, shadowed
     - [7:0] variance threshold (255)
   * - 0x040
     - REJECT
     - RW, shadowed
     - [11:0] velocity limit (0), [25:16] tissue power (1023)
   * - 0x044
     - FLASH
     - RW, shadowed
     - [9:0] flash power threshold (1023), [26:16] flash gate count, 0 disables (0)
   * - 0x048
     - GRID_BASE_LO
     - RW, shadowed
     - [31:4] grid base bits 31:4 (0)
   * - 0x04C
     - GRID_BASE_HI
     - RW, shadowed
     - [31:0] grid base bits 63:32 (0), bits above ``AxiAddrW`` are not driven
   * - 0x050
     - LINE_PITCH
     - RW, shadowed
     - [23:4] line pitch in bytes (1024)
   * - 0x080
     - GROUPS_ACCEPTED
     - RO, write clears
     - Well-formed groups completed
   * - 0x084
     - GROUPS_DROPPED
     - RO, write clears
     - Groups dropped by a framing error, a cut-short group or an abort
   * - 0x088
     - BEATS_DISCARDED
     - RO, write clears
     - Beats accepted and discarded
   * - 0x08C
     - FRAMES_DONE
     - RO, write clears
     - Frames reported done, aborted frames included
   * - 0x090
     - FLASH_LINES
     - RO, write clears
     - Lines flagged as flash
   * - 0x094
     - AXI_ERRORS
     - RO, write clears
     - B responses other than OKAY
   * - 0x800 + 0x400·p + 0x80·k + 4·n
     - COEF
     - WO
     - [31:0] basis value b_k[n] of page p in s1.30 (p 0 to 1, k 0 to 4, n 0 to 31)

Interrupts
~~~~~~~~~~

``irq_done_o`` is ``IRQ_STATUS.DONE & IRQ_ENABLE.DONE``. ``irq_error_o`` is the OR of bits 5 to 2 of
``IRQ_STATUS & IRQ_ENABLE``. ABORTED is set together with DONE and drives neither output. Both outputs are
driven from registers and are low in reset.

Counters
~~~~~~~~

The six counters are 32 bits wide and saturate at 0xFFFFFFFF. Any write to a counter's address clears it,
whatever the data and strobes, and completes without an error. Counters and status bits are updated a few
cycles after the event at the port that causes them, and software and tests must not depend on the exact
latency. It is at most 8 cycles.

Configuration and commit
------------------------

The configuration registers from ENSEMBLE to LINE_PITCH are shadows. Software writes them at any time and
reads back what it wrote. The active set, which the ingest captures into each group's context, changes only
by a commit. Configuration travels with the data, so groups already accepted finish with the set they were
captured with.

A commit is requested by writing CONTROL with COMMIT set. Legality is kept in a register computed every cycle
from the shadows. The set is legal when every one of these holds:

* E from 4 to 32, order from 0 to 4, and E ≥ order + 2
* G from 16 to 1,024, B from 1 to 16, and E·G·B ≤ 32,768
* F from 1 to 255, Ka from 1 to 15, Kl from 1 to 3
* line pitch ≥ 4·G

Thresholds, the velocity limit, the flash settings and the grid base take any value.

While a request is pending and the set is illegal, the request is refused: the pending bit clears,
IRQ_STATUS.CONFIG is set, and the active set is unchanged. A request written on one edge is refused on the
next, so COMMIT and STATUS[1] read 1 for one cycle. The legality register describes the previous shadow set
in the cycle after a shadow write, so a pending request neither applies nor is refused in that cycle. A legal pending request applies in one clock edge,
which copies the shadows to the active set and clears the pending bit:

* while ENABLE is 0, on the next edge (after the request is written, or after the write that clears ENABLE),
* while ENABLE is 1, on the edge that accepts the group start opening slot 0 of a frame. That group's framing
  check and context already use the new set.

Between frames the block therefore holds a pending request until the next frame's first group start, and
``STATUS[1]`` stays set until then.

Requests meeting in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests in the same cycle
     - Outcome
   * - Shadow write and a commit applying
     - The applied set is the shadow as it was before the write. The write lands in the shadow afterwards
       and waits for a later commit.
   * - COMMIT write and an earlier request applying
     - The earlier request applies and the write sets a new pending request
   * - ENABLE and COMMIT set by one write
     - The request waits for the first group start, which applies it
   * - Shadow write while a request is pending, and a group start opening slot 0 on the next edge
     - The group uses the active set and the request waits for the next frame. With ENABLE 0 the request
       applies one cycle later.
   * - Counter event and a write clearing the counter
     - The counter is cleared and the event is counted, so it reads 1
   * - Status event and a W1C write of the same bit
     - The bit stays set
   * - Coefficient write and a page capture by the ingest
     - The capture counts, so the write is refused
   * - Beat accepted on the edge that completes a write clearing ENABLE
     - The beat belongs to the frame, which is then aborted. No beat is accepted after that edge. If that beat
       ends the frame's last slot, the frame is complete and is reported done without ABORTED.

Coefficient store
-----------------

The store holds two pages of five basis vectors of 32 values, b_k[n] in s1.30 (a signed 32-bit value divided
by 2^30). A configuration names its page in FILTER[8]. Order K uses vectors 0 to K and the first E values of
each. The basis is expected to be orthonormal over n = 0 to E-1. Other bases are processed with the same
arithmetic, and the filter output saturates in its own format.

The window is write-only. Reads return zero without an error. Each bit of ``pstrb_i`` writes its byte of the
coefficient. A write with ``pstrb_i``
zero to a free page changes nothing and completes without an error.

A page is in use while any group that captured it has not yet left the wall filter's subtraction pass, dropped
groups included, while ENABLE is 1 and the active set names it, and while ENABLE is 1 and a pending request
names it. A write to a page in use is refused with ``pslverr_o`` set, the store is unchanged, and
IRQ_STATUS.COEF is set. STATUS[3] and STATUS[4] show which pages are in use. The store contents are not reset.
They are undefined after power-up and kept through ``rst_ni``.

Enable and abort
----------------

ENABLE set lets ``s_axis_tready_o`` rise. The first group start after that opens slot 0 of a new frame.
Clearing ENABLE while a frame is open aborts the frame at once. ``s_axis_tready_o`` falls, a partly received
group is dropped, the frame's remaining slots are closed, the pipeline drains, and the frame is reported done
with ABORTED. Clearing ENABLE between frames has no effect other than stopping the input. A group cut short with
no group start behind it is ended this way.

Reset
-----

``rst_ni`` resets the whole block, which has one clock domain. Every control register returns to its reset
value and the active set holds the shadows' reset values. Every transfer in flight is lost, and the
coefficient store keeps its contents. While ``rst_ni`` is low ``s_axis_tready_o``, ``m_axi_awvalid_o``,
``m_axi_wvalid_o``, ``m_axi_bready_o``, ``pready_o`` and both interrupts are low. The AXI slave and the stream
source must be reset with the block, because bursts in flight are abandoned.

``pready_o`` rises on the first clock edge at which ``rst_ni`` is high, and no access after that edge has a
wait state. A transfer whose setup phase fell in reset and whose master waits in the access phase across that
edge sees one wait state, and then completes normally to its own address with its own write data and strobes.
In the first cycle after reset ends the APB port takes an access normally. ``s_axis_tready_o`` stays low until
ENABLE is written, so a beat offered then waits. The AXI master has nothing to send, and ``m_axi_bready_o`` is
still low in that cycle because no burst can be outstanding.
