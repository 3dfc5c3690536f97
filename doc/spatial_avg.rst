Spatial averaging
=================

The spatial averaging unit adds the autocorrelation sums of neighbouring gates and lines of the color box.
It takes one ensemble beat per gate from the autocorrelation unit and delivers one line beat per gate and line
to the estimator, with the sums and the number of taps that went into them.

Arithmetic
----------

The result is defined by the exact integer sums below. Nothing is rounded or saturated.

Box and inputs
~~~~~~~~~~~~~~

The box of a frame is gates 0 to G-1 of the frame's lines 0 to F·B-1, where line = slot·B + beam. The input
values a[l][g] = (R0, R1_re, R1_im) of line l and gate g are the autocorrelation sums in units of 2^-24 LSB^2.
R0 is unsigned and at most 2^66, and R1_re and R1_im are signed and below 2^66 in magnitude.

A line is inside the box when it belongs to a well-formed group of the frame. The lines of a dropped slot, the
lines of the slots that an abort token closes, lines below 0 and lines past the frame's last line are
outside. A dropped slot is therefore a border on both of its sides, and the line next to it is treated as if
it were at the edge of the box. Lines of different groups of one frame are neighbours, so lateral windows
cross group boundaries inside a frame but never a frame boundary.

Windows
~~~~~~~

The axial kernel Ka (1 to 15 gates) and the lateral kernel Kl (1 to 3 lines) come from the frame's
configuration. A window of K taps covers the offsets below. Odd windows are centred, and even windows reach
one tap further towards lower indices.

.. list-table::
   :header-rows: 1

   * - K
     - Lowest offset
     - Highest offset
   * - odd
     - -(K-1)/2
     - (K-1)/2
   * - even
     - -K/2
     - K/2-1

The lateral kernel Kl = 2 therefore covers lines l-1 and l, and Kl = 3 covers l-1, l and l+1. The axial kernel
Ka = 4 covers gates g-2 to g+1.

Sums
~~~~

For every gate g of every line l inside the box:

.. code-block:: none

   T(l, g)      = set of taps (l', g') with l' - l in the lateral window, g' - g in the axial window,
                  line l' inside the box and 0 <= g' <= G-1
   R0(l, g)     = sum over T(l, g) of a[l'][g'].R0
   R1_re(l, g)  = sum over T(l, g) of a[l'][g'].R1_re
   R1_im(l, g)  = sum over T(l, g) of a[l'][g'].R1_im
   taps(l, g)   = number of taps in T(l, g)

The sums are carried in SumW = 73 bits (R0 unsigned, R1_re and R1_im two's complement). At most 45 taps
of values up to 2^66 stay below 2^72, so the sums never wrap. The tap count lies between 1 and 45 and is
the product of the axial and lateral counts, because G does not change inside a frame. Ka = 1 and Kl = 1
pass every input through unchanged with taps = 1.

Because every sum is exact and every input has ``R0 >= |R1_re|`` and ``R0 >= |R1_im|``, so does every output.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``s_valid_i``, ``s_ready_o``, ``s_beat_i``
     - in, out, in
     - Ensemble stream (``cfi_acf_beat_t``), one beat per gate and line, and one beat per slot token
   * - ``m_valid_o``, ``m_ready_i``, ``m_beat_o``
     - out, in, out
     - Line stream (``cfi_sum_beat_t``), one beat per gate of every line inside the box, and one frame-close
       token per frame

Streams
-------

The input arrives in group order, beam (line) outer and gate inner. The group context is read on the group's
first beat (first_line and first_gate set) and on tokens. A token stands for a dropped slot, or for an abort,
which drops every remaining slot of the frame and carries ``last_slot`` and ``aborted``. A frame ends with
the group or token whose ``ctx.last_slot`` is 1.

The output carries one beat per gate of every line inside the box, lines in increasing order within the
frame, and the line index slot·B + beam in ``m_beat_o.line``. The ctx field holds the context of the line's
group on every beat of a line. After the frame's last line the unit emits exactly one frame-close token
(``mark.token`` set, sums and line index 0) with the context of the frame's last slot, so
``ctx.aborted`` tells whether the frame was aborted. A frame whose slots were all dropped still yields its
frame-close token. Slot tokens that do not end a frame produce no output.

Ka = 0 and Kl = 0 are refused by the configuration check and never reach the unit.

Latency
~~~~~~~

The lateral stage has one line of latency for every kernel size. The output for line l-1 is produced while
line l arrives, gate by gate. A line with no line after it in the box (the frame's last line, and the last
line before a dropped slot) leaves by a flush from the line buffer, which starts once the line's last gate
has been issued to the line buffer. The first output of a frame therefore waits for the frame's second line or for its flush. The axial
stage adds (Ka-1)/2 gates, rounded down, plus a fixed pipeline of a few cycles.

Design
------

The unit is a chain of an input buffer, the axial stage, an eight-entry queue, the lateral stage with the line
buffer, an eight-entry output queue and an output register. Both queues are filled under credits, so neither
stage has to stall its pipeline. The input buffer is a ``cfi_skid``, so ``s_ready_o`` is a flop.

Group contexts are kept in a four-entry context FIFO, pushed when a group's first beat or a frame-ending token
enters the axial stage and popped when the group's last output beat or the frame-close token is loaded into
the output register. The output register joins the head context to every beat it loads. The axial stage
keeps the few context fields it needs (Ka, Kl, G, B and the last-slot flag) from the group's first beat, and
only a small per-line record (line index, last line of the group, last line of the frame, Kl, G) travels
through the pipeline.

Axial stage
~~~~~~~~~~~

The axial stage keeps a running sum of each component over a delay line of 16 entries of raw input values,
indexed by the step number modulo 16. At step k of a line the entering tap is gate k and the leaving tap is
gate k-Ka, so after the step the sum covers gates k-Ka+1 to k, which is the window of output gate
k-(Ka-1)/2 (rounded down). The leaving tap is 0 while k < Ka. After the line's last gate the stage runs
(Ka-1)/2 (rounded down) flush steps with an entering value of 0, and these steps cannot be overtaken by the
next line's beats. A step emits a result once k reaches (Ka-1)/2. The axial tap count runs alongside, adding
one for an entering gate and removing one for a leaving gate.

Axial sums are carried in AxSumW = 71 bits (two's complement, R0 taken as unsigned), which holds 15 inputs
up to 2^66. Each running sum is split at bit 36. The difference of the entering and leaving taps is formed low
half first, the low accumulator adds the low difference one cycle later, and the high accumulator adds the high
difference and the registered carry one cycle after that. No add is wider than 36 bits plus a carry, and the
stage takes one step per cycle.

Line buffer
~~~~~~~~~~~

The line buffer is one ``cfi_sram_1p`` of 1,024 words of LineBufW = 434 bits, which maps to eight
``fakeram7_256x256`` (two wide, four deep). The word at gate g holds the axial sums and axial tap counts of the
two most recent lines of the current segment of consecutive lines, the newer one in the upper half.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - newer
     - 433:217
     - R0, R1_re, R1_im (71 bits each) and the axial tap count (4 bits) of the newer line
   * - older
     - 216:0
     - The same for the line before it

The lateral stage handles every axial result with one of three operations.

.. list-table::
   :header-rows: 1

   * - Operation
     - Used for
     - Port use
   * - Line
     - A gate of a line that has a stored line before it. Produces the output of the stored line.
     - Read of gate g, then a write of {entering, newer} three cycles later
   * - First-line write
     - A gate of the first line after a border (frame start or dropped slot). Produces no output.
     - One write of {entering, 0}
   * - Flush read
     - A gate of a line with no line after it. Produces the output of the stored newer line.
     - One read

The read data is registered before any logic. The output of line m is newer + older + entering for Kl = 3,
newer + older for Kl = 2, and newer for Kl = 1, where older is left out when line m-1 is outside the box and
the flush has no entering line. The three operands pass through a 3:2 carry-save stage and a 73-bit add split
at bit 36 over two cycles. The tap count is the stored axial count times the number of lines used.

Port schedule
~~~~~~~~~~~~~

The port carries one access per cycle, chosen in this order of priority:

#. The write-back of a line operation, three cycles after its read. This slot is reserved when the read is
   issued, so the write-back is never delayed.
#. A first-line write at gate g, allowed while a flush runs only if the flush has already issued its read of
   gate g or g is not below the flushed line's G.
#. The read of a line operation, issued only while no flush and no frame-close token are pending, and while
   the output queue has a free credit.
#. A flush read, issued in gate order while the output queue has a free credit.

A line operation costs two port cycles per gate and the others one, so the port keeps up with one gate every
two cycles, twice the fastest input rate. The flush of a frame reads each gate address before the next frame's
first line writes it, whatever the new G. Addresses at or beyond the old G are written at once, and addresses
below it wait for the flush read, which is ahead of them from the start because the flush begins before the
next frame's first axial result and runs at up to one read per cycle. A frame-close token is issued into the
same pipeline after the flush's last read, so the output order is fixed by the order of issue.

Because the next frame's line operations wait for the flush, the next frame's output and every line-buffer
write that needs a flushed address are held until the flush ends, and each line leaves complete and in order.
A slot token with no stored line does not wait for a running flush. If it ends a frame, its frame-close token
is queued behind the flush, and up to four such tokens can wait.

Throughput
----------

The input rate is at most one ensemble per four cycles. At a fixed legal configuration the unit never lowers
``s_ready_o`` while ``m_ready_i`` is high and the post-processing unit drains its line buffer at one record per
cycle, including E = 4, Ka = 15, Kl = 3 and one group per frame. The flush of a frame's last line takes G
cycles plus one cycle for each first-line write that shares the port, while the next frame's first line takes
E·G ≥ 4·G cycles to arrive, so the flush is always finished first. This also holds at commits that change Ka,
Kl, B or F, or that raise G.

A commit that lowers G can stall the input. In the worst case the old frame's last line is long and the
new lines are short (E = 4, G = 1,024, B = 1 committed to E = 16, G = 16, B = 16). The flush of the old line
emits G_old results while a new line takes only E_new·G_new cycles, so the new frame's second line is held
behind the flush. The post-processing unit then holds the flushed line until it has left at one record per
cycle, which blocks the new frame's second output line for up to G_old more cycles. From the cycle the old
frame's last beat enters the unit, the flush takes at most G_old + G_new + 3 port cycles, and the blocked
output clears at most G_old cycles after the flush, so ``s_ready_o`` of this unit is low for at most

.. code-block:: none

   2·G_old + G_new + 128 cycles

in total at such a commit, with the output port of the block unstalled. The constant covers the pipelines of
this unit, the estimator and the post-processing unit. In the example the bound is 2,192 cycles. The stall
at the block's TREADY is no longer than this.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Built from
   * - Line buffer
     - 1,024 x 434 bits
     - ``cfi_sram_1p``, eight ``fakeram7_256x256``
   * - Input buffer
     - 2 x 407 bits
     - ``cfi_skid``, flops
   * - Axial delay line
     - 16 x 201 bits
     - Flops
   * - Axial result queue
     - 8 x 258 bits
     - ``cfi_fifo``, flops
   * - Output queue
     - 8 x 241 bits
     - ``cfi_fifo``, flops
   * - Context FIFO
     - 4 x 201 bits
     - ``cfi_fifo``, flops

Timing
------

Every add over 37 bits is split with a registered carry. The longest paths are the 16:1 delay-line select
behind the step count into the leaving-tap register, the queue head select into the line-buffer address and
write-data registers, and the carry-save stage with the 36-bit low add behind the registered read data.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``InBeat``, ``OutBeat``
     - A beat is held stable until it is taken, at the input and at the output
   * - ``OutRealPart``, ``OutImagPart``
     - R0 >= \|R1_re\| and R0 >= \|R1_im\| on every output beat that is not a token
   * - ``OutTaps``
     - The tap count lies between 1 and 45
   * - ``OutLineOrder``, ``OutLineStart``, ``OutLineGates``, ``OutSameLine``
     - Lines leave in increasing order within a frame, a line's beats run from first_gate to last_gate
       without a token between them, and every beat of a line carries its line index
   * - ``OutContext``
     - A beat is loaded only with a context in the context FIFO
   * - ``AxialFirstGate``, ``AxialLastGate``, ``AxialLineStart``, ``AxialLineGates``,
       ``AxialTokenBetweenLines``
     - The input markers agree with the gate count and G, and a token never arrives inside a line
   * - ``AxialTokenDropped``, ``AxialGroupKept``, ``AxialFirstSlot``
     - Tokens carry ``ctx.dropped``, group starts do not, and a first slot has slot index 0
   * - ``LateralPortOnce``, ``LateralPipeOnce``
     - At most one line-buffer access and one pipeline entry per cycle
   * - ``LateralFlushAhead``
     - A first-line write never reaches a word that the running flush has still to read
   * - ``LateralReadData``
     - Every read returns known data
   * - Credit and queue bounds
     - No queue or credit counter overflows or underflows
