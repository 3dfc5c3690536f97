Eigenvector clutter filter interface
====================================

The eigenvector clutter filter takes blocks of compounded plane-wave frames on an AXI4-Stream slave, finds
the dominant eigenvectors of each block's temporal correlation matrix, and sends every pixel's slow-time
ensemble with the clutter subspace projected out on an AXI4-Stream master. Software configures it and loads
its start basis through an APB4 slave, and two level interrupts report completed blocks and errors. The block
has one clock and one reset and shares no port or register with the color-flow processor.

Ports
-----

The top module is ``cfi_ecf_top``. It has no parameters. Every port is synchronous to ``clk_i``.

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
     - Level interrupt, OR of ``IRQ_STATUS[1:0] & IRQ_ENABLE[1:0]``
   * - ``irq_error_o``
     - out
     - 1
     - Level interrupt, OR of ``IRQ_STATUS[5:2] & IRQ_ENABLE[5:2]``

.. list-table:: Frames in (AXI4-Stream slave)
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
     - [0] frame start, [1] block start

.. list-table:: Filtered ensembles out (AXI4-Stream master)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Beat valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - Beat taken when high together with valid
   * - ``m_axis_tdata_o``
     - out
     - 32
     - Filtered I in [15:0], filtered Q in [31:16], both two's complement
   * - ``m_axis_tuser_o``
     - out
     - 6
     - [0] first sample of a pixel, [1] first sample of the block, [5:2] rank k applied to the block
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last sample of the block

Neither stream has TKEEP, TSTRB, TID or TDEST. Once ``m_axis_tvalid_o`` is high it stays high, with
TDATA, TUSER and TLAST unchanged, until the beat is taken.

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
     - Read data, valid in the cycle that ``pready_o`` completes a read
   * - ``pready_o``
     - out
     - 1
     - Low in reset, high from the first clock edge after reset (see Reset)
   * - ``pslverr_o``
     - out
     - 1
     - Error response, see the register map. Low outside access phases and in reset

Data model
----------

A frame is P pixels of one compounded image (64 to 2,048), sent pixel by pixel. A block is N consecutive
frames of the same pixels (8 to 32), so a block is P·N beats in frame-major order: frame 0 pixel 0, frame 0
pixel 1, and so on. P·N is at most 16,384. For pixel p the block holds the slow-time ensemble x_p[0] to
x_p[N-1].

``s_axis_tuser_i[1]`` marks the first beat of a block and counts as a frame start as well, so
``s_axis_tuser_i[0]`` is ignored on that beat. ``s_axis_tuser_i[0]`` must be set on the first beat of frames
1 to N-1 and clear on every other beat of the block.

The block's configuration is captured from the active register set on the edge that accepts its block start.
It travels with the block, so a later commit never changes a block already accepted.

For each well-formed block the filter forms the correlation matrix of the pixel ensembles, C[n][m] = sum over
p of x_p[n] conj(x_p[m]), iterates K basis vectors I times from the start basis, applies the Rayleigh-Ritz
step, chooses the rank k and projects the first k sorted vectors out of every pixel's ensemble. Note that the
eigenvectors of this C are the temporal modes themselves: a clutter mode x_p[n] = a_p u[n] gives C = Σ|a_p|²
u u^H, whose dominant eigenvector is u, and the filter's projection v^H x removes it. The arithmetic is given bit for
bit in the correlator, eigen solver, Rayleigh-Ritz and filter chapters.

Output
~~~~~~

The output of a block is pixel-major: the N filtered samples y_p[0] to y_p[N-1] of pixel 0, then those of pixel
1, up to pixel P-1, so P·N beats. Blocks leave in the order they were accepted. TUSER[0] is set on the first
sample of every pixel, TUSER[1] on the block's first sample, TUSER[5:2] carries the block's rank k on every
beat, and TLAST is set on the block's last sample.

Each part of a filtered sample is y in s19.12 (the filter chapter), scaled by the output gain g of the block
(GAIN register, 0 to 15), rounded half up and saturated:

   out = min(32767, max(-32768, floor((y · 2^g + 2^11) / 2^12)))

where y is the signed 32-bit integer of the s19.12 value. A sample whose I or Q part saturates increments
SATURATED once and sets IRQ_STATUS.SATURATED, when the beat is taken on the output.

Framing errors
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Block start before the block has N frames (cut short)
     - The partial block is dropped. The block-start beat opens the next block, so no beat is lost.
   * - Frame start on a beat that is not a frame's first (early frame start), or no frame start on the
       first beat of frames 1 to N-1 (missing frame start, a frame other than the last longer than P)
     - The block is dropped. That beat and every beat up to the next block start are stray.
   * - Beats after a block's P·N-th beat and before the next block start, with or without a frame start
     - Stray. The block before them is complete and is output.
   * - Beats before the first block start after ENABLE is set, and every beat while ENABLE is 0
     - Stray
   * - ENABLE cleared while a block is open
     - The partial block is dropped. Blocks already complete finish and are output.

A block ends with its P·N-th beat, and only then is it complete. A stray beat is accepted, discarded and
counted in STRAY_BEATS. A dropped block is counted in BLOCKS_DROPPED, sets IRQ_STATUS.DROPPED and produces
no output. The ingest resynchronizes on the next block start.

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

A block passes four stages that run at the same time on different blocks: reception into a corner-turn bank
(S = P·N cycles), the pixel-major read through the correlator into the block store (S cycles), the solve (T
cycles), and the filter pass to the output (S cycles). T = T(N, K, I) is the solve time stated in the eigen
solver chapter, counted from the edge on which the correlator writes the block's last column to the edge that
publishes the block's basis. The solver works on one block at a time and starts the next on the edge of that
publication, so it takes one block every T cycles.

``s_axis_tready_o`` is low only in reset and between blocks, while the corner turn still reads the bank that
the next block would be written into. It then stays low for any beat, stray beats included, until that bank is
released. Within a block it stays high.

With ``m_axis_tready_i`` held high and a fixed legal configuration with T(N, K, I) ≤ P·N,
``s_axis_tready_o`` stays high for any number of back-to-back blocks. For a smaller block the correlator
waits for the solver before the block's last pixel, and in steady state the input stalls by
T(N, K, I) - P·N cycles per block.

A change of N, P or K by a commit can stall the input more than once while the blocks before it drain. The
stalls of one commit add up to at most P_old·N_old + T(N_old, K_old, I_old) cycles.

Latency is counted from the edge that accepts a block's last beat to the edge that presents its first output
beat. With the output unstalled and no earlier block in the pipeline it is at most S + T(N, K, I) + N + 64 cycles.

Register map
------------

Registers are 32 bits wide at word addresses, and ``paddr_i[1:0]`` is ignored. An access takes effect on the
clock edge that ends its access phase, and a read returns the register contents of the access phase. Every
access completes without a wait state, except as stated under Reset. Reserved bits read as zero and ignore
writes. ``pstrb_i`` selects the bytes written in every writable register and in the start-basis window.
Writes to the read-only registers ID, STATUS, LAST_BLOCK and RITZ complete without an error and change
nothing. Accesses to unmapped addresses complete with ``pslverr_o`` set, reads return zero, and writes
change nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - [31:16] block code (0xECF0), [15:8] major version (1), [7:0] minor version (1)
   * - 0x004
     - CONTROL
     - RW
     - [0] ENABLE (0). [1] COMMIT, write 1 to request a commit, reads 1 while the request is pending.
   * - 0x008
     - STATUS
     - RO
     - [0] enabled, [1] commit pending, [2] block open, [3] start page 0 in use, [4] start page 1 in use,
       [5] busy, [6] warm valid
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - [0] DONE, [1] STOPPED, [2] DROPPED, [3] SATURATED, [4] CONFIG, [5] BASIS (all 0)
   * - 0x010
     - IRQ_ENABLE
     - RW
     - Same bit positions as IRQ_STATUS (0)
   * - 0x020
     - FRAMES
     - RW, shadowed
     - [5:0] frames per block N (16)
   * - 0x024
     - PIXELS
     - RW, shadowed
     - [11:0] pixels per frame P (512)
   * - 0x028
     - SUBSPACE
     - RW, shadowed
     - [3:0] vectors iterated K (4), [12:8] iterations I (4)
   * - 0x02C
     - RANK
     - RW, shadowed
     - [3:0] fixed rank k (2), [8] adaptive (0), [19:16] k_min (0), [27:24] k_max (2)
   * - 0x030
     - TAU
     - RW, shadowed
     - [15:0] adaptive threshold τ, an unsigned fraction of 2^16 (0x0100)
   * - 0x034
     - START
     - RW, shadowed
     - [0] warm start (0), [8] start page (0)
   * - 0x038
     - GAIN
     - RW, shadowed
     - [3:0] output gain g, a left shift of 0 to 15 bits (0)
   * - 0x040
     - LAST_BLOCK
     - RO
     - [3:0] rank k, [7:4] zeroed columns, [22:16] exponent e (two's complement), [31] valid (all 0)
   * - 0x060 + 4·j
     - RITZ
     - RO
     - [23:0] Ritz value j of the last block, largest first (0), j from 0 to 7
   * - 0x080
     - BLOCKS_DONE
     - RO, write clears
     - Blocks whose last sample has left
   * - 0x084
     - BLOCKS_DROPPED
     - RO, write clears
     - Blocks dropped by a framing error or by clearing ENABLE
   * - 0x088
     - STRAY_BEATS
     - RO, write clears
     - Beats accepted and discarded
   * - 0x08C
     - SATURATED
     - RO, write clears
     - Output samples with a saturated part
   * - 0x800 + 0x400·p + 0x80·j + 4·n
     - START_BASIS
     - RW
     - [15:0] real part, [31:16] imaginary part of start vector j, element n, page p, both s1.14 (p 0 to 1,
       j 0 to 7, n 0 to 31)

STATUS[2] is set while the ingest has accepted a block start and the block has neither ended nor been
dropped. STATUS[5] is set while a block is open or any complete block has not yet sent its last sample.
STATUS[6] is the warm-valid flag of the eigen solver.

LAST_BLOCK and RITZ describe the most recently published basis and change on the edge that publishes it.
LAST_BLOCK[31] is set by the first publication after reset. The exponent e and the RITZ format are defined in
the Rayleigh-Ritz chapter: λ_j is approximately RITZ_j · 2^e in units of the squared input LSB. Ritz values j ≥
K read zero.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - DONE
     - A block's last sample is taken on the output
   * - STOPPED
     - ENABLE is 0 and the pipeline has emptied after ENABLE was cleared, that is on the first edge after the
       clearing write at which STATUS[5] reads 0. Setting ENABLE again before then cancels it.
   * - DROPPED
     - A block is dropped
   * - SATURATED
     - An output sample saturates
   * - CONFIG
     - A commit request is refused
   * - BASIS
     - A start-basis write is refused

``irq_done_o`` is the OR of bits 1 and 0 of ``IRQ_STATUS & IRQ_ENABLE``, and ``irq_error_o`` the OR of bits 5
to 2. Both are driven from registers and are low in reset.

Counters
~~~~~~~~

The four counters are 32 bits wide and saturate at 0xFFFFFFFF. Any write to a counter's address clears it,
whatever the data and strobes, and completes without an error. Counters and status bits are updated a few
cycles after the event at the port that causes them, and software and tests must not depend on the exact
latency. It is at most 8 cycles.

Configuration and commit
------------------------

The registers from FRAMES to GAIN are shadows. Software writes them at any time and reads back what it
wrote. The active set, which the ingest captures at each block start, changes only by a commit. The set is
legal when every one of these holds:

* N from 8 to 32, P from 64 to 2,048 and P·N ≤ 16,384
* K from 2 to 8 and K ≤ N - 2, I from 1 to 16
* k ≤ K - 2, k_min ≤ K - 2, k_max ≤ K - 2 and k_min ≤ k_max, whatever the rank mode

τ, the start mode, the start page and the gain take any value.

A commit is requested by writing CONTROL with COMMIT set. While a request is pending and the set is
illegal, the request is refused: the pending bit clears, IRQ_STATUS.CONFIG is set, and the active set is
unchanged. Legality is kept in a register computed every cycle from the shadows, so a request is refused on
the edge after it is written, and in the cycle after a shadow write the legality register still describes the
previous shadow set, so a pending request neither applies nor is refused in that cycle. A legal pending request
applies in one clock edge, which copies the shadows to the active set and clears the pending bit:

* while ENABLE is 0, on the edge after the request is written,
* while ENABLE is 1, on the edge that accepts a block start. That block's framing check and captured
  configuration already use the new set.

Requests meeting in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests in the same cycle
     - Outcome
   * - Shadow write and a commit applying
     - The applied set is the shadow as it was before the write. The write lands in the shadow afterwards and
       waits for a later commit.
   * - COMMIT write and an earlier request applying
     - The earlier request applies and the write sets a new pending request
   * - ENABLE and COMMIT set by one write
     - The request waits for the first block start, which applies it
   * - ENABLE cleared while a request is pending
     - The request applies on the next edge if legal
   * - Block start accepted on the edge that completes a write clearing ENABLE
     - The beat is accepted as a block start while ENABLE is still 1, and the block is then dropped
   * - Last beat of a block accepted on the edge that completes a write clearing ENABLE
     - The block is complete and is output
   * - Counter event and a write clearing the counter
     - The counter is cleared and the event is counted, so it reads 1
   * - Status event and a W1C write of the same bit
     - The bit stays set
   * - Start-basis write and a block start capturing that page
     - The capture counts, so the write is refused
   * - Start-basis write and the release of that page
     - The page is still in use in the access phase, so the write is refused
   * - Start-basis write on the edge that accepts the beat that drops a block holding that page, or on the
       next edge
     - The dropped block still holds the page, so the write is refused. From the second edge after that beat
       the dropped block no longer holds it.
   * - Start-basis access and a read of the store by the eigen solver
     - The APB access goes first and the solver's read waits

Start basis
-----------

The start-basis store holds two pages of eight vectors of 32 complex values in s1.14 (a signed 16-bit value
divided by 2^14). A block uses vectors 0 to K-1 of its start page and elements 0 to N-1 of each. The window is
readable and writable. Each of ``pstrb_i[3:0]`` writes its byte. The store contents are not reset: they are
undefined after power-up and kept through ``rst_ni``.

A page is in use while a block holds it, while ENABLE is 1 and the active set names it, and while ENABLE is 1
and a commit request is pending whose shadow set names it. A block holds its start page from the edge that
accepts its block start. A complete block holds it up to and including the edge that publishes its basis. A
block dropped by a beat holds it up to and including the edge after the one that accepts that beat, and a block
dropped by a write that clears ENABLE holds it up to and including the second edge after the one that completes
the write. A write to a page in use is refused: ``pslverr_o`` is set, the store is unchanged, and
IRQ_STATUS.BASIS is set. A read of a page in use completes normally.
STATUS[3] and STATUS[4] show which pages are in use.

Warm start
~~~~~~~~~~

In warm start mode a block starts its iterations from the result of the block solved just before it, which
suits a steady scan whose clutter changes slowly. The eigen solver keeps a warm-valid flag (STATUS[6]):

* The flag is cleared by reset and in every cycle that ENABLE is 0.
* When a block's basis is published while ENABLE is 1, the flag is set and that block's K sorted result
  vectors become the warm result.
* A block starts warm when its start mode is warm, the flag is set when its solve begins, and the block solved
  just before it had the same N and K and was in warm mode too. Otherwise it starts from its start page.
* In a warm start, a zeroed vector of the warm result is replaced by the start vector of the same index.

Enable and stop
---------------

ENABLE set lets the ingest open a block at the next block start. Until then, and while ENABLE is 0, every
beat is accepted as a stray beat. Clearing ENABLE drops a partial block and stops new blocks. Every complete
block still passes through the pipeline and is output, each setting DONE, and STOPPED is set once STATUS[5]
reads 0.

Reset
-----

``rst_ni`` resets the whole block, which has one clock domain. Every control register returns to its reset
value, every block in flight is lost, the warm-valid flag is cleared, and the start-basis store keeps its
contents. While ``rst_ni`` is low ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``pready_o`` and both interrupts
are low, so no port accepts or offers a transfer. After reset the first block start after ENABLE is set opens a
new block. The stream source and sink must be reset with the block, because blocks in flight are abandoned.

``pready_o`` and ``s_axis_tready_o`` rise on the first clock edge at which ``rst_ni`` is high. In the first
cycle after reset ends the APB port takes an access normally and a beat offered on the input is accepted as a
stray beat. A transfer whose setup phase fell in reset and whose master waits in the access phase across that
edge sees one wait state, and then completes normally to its own address with its own write data and strobes.
The same holds for a transfer whose access phase began before the reset and whose master holds it through the
reset.
