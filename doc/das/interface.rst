Delay-and-sum beamformer interface
==================================

The delay-and-sum beamformer forms M receive lines per firing from the baseband IQ records of up to 64
receive channels. Every channel is delayed, interpolated, rotated and weighted for every line and depth
sample, from a geometry that software loads into one of two pages, and the weighted channels are summed into
one complex output sample. Channel data arrive on an AXI4-Stream slave and the lines leave on an AXI4-Stream
master in the order and with the TUSER meaning that the color-flow processor's input expects. Software
configures the block through an APB4 slave, and two level interrupts report completed firings and errors. The
block has one clock and one reset and shares no port or register with the other blocks.

Ports
-----

The top module is ``cfi_das_top``. It has no parameters. Every port is synchronous to ``clk_i``.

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

.. list-table:: Channel data in (AXI4-Stream slave)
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
     - 128
     - Four channels, channel 4g + j in bits [32j+31:32j], each with I in the low and Q in the high 16 bits,
       both two's complement
   * - ``s_axis_tuser_i``
     - in
     - 11
     - [0] firing start, [1] group start, [10:2] first line of the firing in the line table

.. list-table:: Beamformed lines out (AXI4-Stream master)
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
     - I in [15:0], Q in [31:16], both two's complement
   * - ``m_axis_tuser_o``
     - out
     - 2
     - [0] first sample of a firing, [1] the firing's group-start bit, on its first sample only
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last sample of a firing

Neither stream has TKEEP, TSTRB, TID or TDEST. Once ``m_axis_tvalid_o`` is high it stays high, with
TDATA, TUSER and TLAST unchanged, until the beat is taken. ``m_axis_tvalid_o`` is driven from a register.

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
     - 16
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
     - Low in reset. Every access completes without a wait state except line table accesses and the cases
       under Reset
   * - ``pslverr_o``
     - out
     - 1
     - Error response, see the register map. Low outside access phases and in reset

Data model
----------

Firings and records
~~~~~~~~~~~~~~~~~~~

A firing's record is N_in consecutive baseband samples (64 to 2,048) of each of C channels (4 to 64, a
multiple of 4). Sample 0 is the first sample after the acquisition start. The record is sent time-major: beat
(n, g) carries channels 4g to 4g + 3 of sample n, for n = 0 to N_in - 1 and, within each n, g = 0 to C/4 - 1.
A firing is therefore W = C·N_in/4 beats.

The first beat of a firing has ``s_axis_tuser_i[0]`` set. On that beat ``s_axis_tuser_i[1]`` is the
firing's group-start bit, which the block only passes to its output, and ``s_axis_tuser_i[10:2]`` is the
firing's first line L in the line table. ``s_axis_tuser_i[10:1]`` are ignored on every other beat, and
``s_axis_tuser_i[0]`` set on any beat starts a firing.

Geometry
~~~~~~~~

Distances are in samples: one unit is the distance sound travels in one sample period. Coordinates are s11.16
values (28-bit two's complement divided by 2^16). A firing forms M lines (1 to 16) of N_out depth samples
(16 to 2,048) each, from entries L to L + M - 1 of the line table page named by its configuration.

Line m of the firing at depth sample k has its focal point (X, Z), its transmit time T after record sample 0,
its reference phase ψ in cycles, its aperture centre a along the array, and its aperture range r. Each is
stepped from its line table entry, as given under Arithmetic. Channel c has its element at (x_c, z_c) and its
array coordinate s_c (x for a flat array, arc length for a convex one), from the position window of the same
page. The read position of channel c is

   τ_c = T + sqrt((X - x_c)² + (Z - z_c)²)          (samples)

and its contribution is its record linearly interpolated at τ_c, rotated by e^{j2π(ρτ_c - ψ)} and weighted by
w_c. ρ = f_d / f_s is the demodulation frequency over the baseband rate (RHO register). The output sample is

   y(m, k) = G · Σ_c w_c · x_c(τ_c) · e^{j2π(ρτ_c - ψ)}

with the output gain G = 2^-s of the SHIFT register, rounded and saturated to 16 bits.

Apodization uses the aperture half-width h = max(α·r, h_min), where α = 1/(2·F-number) (ALPHA register) and
h_min is the minimum half-width (HALF_WIDTH register). The normalized offset of channel c is u_c = \|s_c - a\| /
h. The weight is w_c = W(u_c) for u_c < 1 and zero otherwise, where W is the page's window of 33 entries on
[0, 1] with linear interpolation between them.

A channel contributes exactly zero when any of these holds:

* its bit of the firing's effective mask is clear. The effective mask is the channel-enable mask (MASK_LO,
  MASK_HI) with every channel c ≥ C cleared,
* u_c ≥ 1,
* its read position is outside its record: τ_c < 0 or ⌊τ_c⌋ + 1 > N_in - 1.

Such a channel is never read into the sum, so buffer words that no firing wrote, or that an earlier firing
wrote at a larger C, never reach the output.

Output
~~~~~~

A firing's output is M·N_out samples, depth-major and line-minor: (k, m) = (0, 0), (0, 1) to (0, M-1), then
(1, 0) and so on. With N_out gates and M beams this is the gate-major, beam-minor order of the color-flow
processor's input. Firings leave in the order they were accepted. TUSER[0] is set on the first sample of the
firing, TUSER[1] carries the firing's group-start bit on that sample and is zero on the others, and TLAST is
set on the firing's last sample. A dropped firing produces no output.

Arithmetic
----------

Every operation below is on integers. ``>>`` is an arithmetic shift right, that is a floor division by a power
of two, also for negative values. A value given as sN.F is an integer divided by 2^F.

Stepped line values
~~~~~~~~~~~~~~~~~~~

For each of the five coordinate fields (X, Z, T, a, r) with base b (s11.16) and step d (s3.28) from the line
table entry, depth sample k gives

   acc = b · 2^12 + k · d
   v   = ((acc + 2^11) >> 12) mod 2^28, read as a 28-bit two's complement value

so the value is rounded half up to s11.16 and wraps if it leaves the coordinate range. Software must keep the
values in range. The phase is stepped modulo one cycle from the u0.32 fields ψ0 and ψs:

   ψ32 = (ψ0 + k · ψs) mod 2^32
   ψ20 = ψ32 >> 12

Aperture half-width and its reciprocal
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With r the stepped range (s11.16), α the ALPHA register (u2.14) and h_min the HALF_WIDTH register (u11.16),
the half-width in units of 2^-16 samples is

   H = min(max((α · r) >> 14, h_min), 2^27 - 1)

so 2^12 ≤ H < 2^27 because h_min is at least 2^12. With n the position of the leading one of H (12 to 26),
the normalized half-width and its reciprocal mantissa are

   Hn = H · 2^(26 - n)                 (2^26 ≤ Hn < 2^27)
   Gm = floor(2^46 / Hn)               (2^19 ≤ Gm ≤ 2^20)

H, Gm and n are formed once per focal point. Gm is the exact quotient rounded down.

Read position
~~~~~~~~~~~~~

For channel c, with X, Z, T the stepped values and x_c, z_c from the position window (all s11.16):

   dx = X - x_c,  dz = Z - z_c                       (29-bit)
   Q  = dx² + dz²                                    (exact, units 2^-32, below 2^57)
   R  = floor(sqrt(Q)), plus one if Q - R² > R       (the root rounded to nearest, units 2^-16)
   τ  = T + R                                        (30-bit, units 2^-16 samples)

R is the root of Q rounded to the nearest integer, which never ties. τ is within 2^-17 samples of the exact
value of T + sqrt(Q)/2^16.

With n0 = τ >> 16 and f = τ mod 2^16, the channel is inside its record when τ ≥ 0 and n0 ≤ N_in - 2.

Interpolation
~~~~~~~~~~~~~

For each part p (I and Q) of the channel's record samples x[n0] and x[n0 + 1] (16-bit):

   v_p = (x_p[n0] · 2^16 + (x_p[n0 + 1] - x_p[n0]) · f + 2^9) >> 10

so v is s15.6 in 22 bits, rounded half up.

Phase and rotation
~~~~~~~~~~~~~~~~~~

With ρ the RHO register (u3.28), the phase in units of 2^-20 cycle is

   φ = (((τ · ρ) >> 24) - ψ20) mod 2^20

that is bits [43:24] of the two's complement product τ·ρ, minus ψ20, modulo 2^20.

The rotation by 2πφ/2^20 is a quadrant step and 18 CORDIC iterations. With q = φ >> 18 and the residual
angle φr = φ mod 2^18, the quadrant step gives (x0, y0) = 4 · (v_I, v_Q) for q = 0, 4 · (-v_Q, v_I) for q = 1,
4 · (-v_I, -v_Q) for q = 2 and 4 · (v_Q, -v_I) for q = 3, and the angle z0 = 16 · φr in units of 2^-24 cycle.
Iteration i = 0 to 17 computes

   if z_i ≥ 0:  x_{i+1} = x_i - (y_i >> i),  y_{i+1} = y_i + (x_i >> i),  z_{i+1} = z_i - A_i
   otherwise:   x_{i+1} = x_i + (y_i >> i),  y_{i+1} = y_i - (x_i >> i),  z_{i+1} = z_i + A_i

with A_i = round(2^24 · atan(2^-i) / 2π):

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - A_i
     - 2097152
     - 1238021
     - 654136
     - 332050
     - 166669
     - 83416
     - 41718
     - 20860
     - 10430
   * - i
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
     - 17
   * - A_i
     - 5215
     - 2608
     - 1304
     - 652
     - 326
     - 163
     - 81
     - 41
     - 20

The rotated part (x_18, y_18) is s17.8 in 26 bits and carries the CORDIC gain of about 1.64676, which is
removed after the summation. No intermediate value overflows 26 bits.

Apodization weight
~~~~~~~~~~~~~~~~~~

With a the stepped aperture centre and s_c from the position window (both s11.16):

   D = \|s_c - a\|                                      (units 2^-16 samples)
   U = (D · Gm) >> (n + 4)                            (u in units of 2^-16)

The channel is outside the aperture, and its weight is zero, when D ≥ H, compared as exact integers. U does
not decide this, because Gm is rounded down and D = H gives U = 2^16 - 1 when H is not a power of two. For
D < H, U is below 2^16. With i = U >> 11 (0 to 31) and f = U mod 2^11, and W the page's window entries
(u1.16):

   w = W[i] + (((W[i + 1] - W[i]) · f) >> 11)

so w is 17 bits, from 0 to 0x1FFFF.

Channel contribution and sum
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The contribution of a channel that is not forced to zero is, for each part,

   o = (x_18 · w + 2^15) >> 16           (or y_18 for the Q part, s18.8 in 27 bits)

and zero otherwise. The sum S over all 64 channels is exact (33 bits). The output parts are

   out = min(32767, max(-32768, (S · 159188 + 2^(25+s)) >> (26 + s)))

where 159188 = round(2^18 / 1.64676) removes the CORDIC gain and s is the SHIFT register of the firing.
An output sample whose I or Q part saturates increments SATURATED once and sets IRQ_STATUS.SATURATED, on
the edge that takes it on the output.

Framing errors
--------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Firing start before the firing's W-th beat (cut short)
     - The partial firing is dropped. The firing-start beat opens the next firing, so no beat is lost.
   * - Firing start with L + M > 512
     - The firing is dropped on its first beat. Its W beats are accepted and discarded, and while ENABLE
       stays 1 they are not stray. A firing start among them opens a new firing, and the dropped firing is not
       counted again.
   * - Beats after a firing's W-th beat and before the next firing start
     - Stray. The firing before them is complete and is output.
   * - Beats before the first firing start after ENABLE is set, and every beat while ENABLE is 0, also the
       remaining beats of a firing dropped for its first line
     - Stray
   * - ENABLE cleared while a firing is open
     - The partial firing is dropped. Firings already complete finish and are output.

A firing ends with its W-th beat, and only then is it complete. A stray beat is accepted, discarded and
counted in STRAY_BEATS. A dropped firing is counted once in FIRINGS_DROPPED, sets IRQ_STATUS.DROPPED and
produces no output. The ingest resynchronizes on the next firing start.

Throughput and latency
----------------------

A firing passes three stages that run at the same time on different firings: reception into one half of the
channel buffers (W = C·N_in/4 cycles), the beamforming read (R cycles), and the output. The read issues one
channel slot a cycle, so R = M·N_out·P with P = 1 for C ≤ 32 and P = 2 for C > 32, with no idle cycle between
lines or firings. The two halves alternate. A half becomes free for the input on the cycle after the read's
last issue from it, and a complete firing can be read from the cycle after its last beat.

``s_axis_tready_o`` is low only in reset and while no firing is open and neither half is free for the input.
It then stays low for any beat, stray beats included, until a half is released. Within a firing it stays
high, also within a firing dropped for its first line.

With ``m_axis_tready_i`` held high and a fixed legal configuration with R ≤ W, ``s_axis_tready_o`` stays high
for any number of back-to-back firings, and the output sends one sample every P cycles within a firing. With
R > W the input stalls exactly R - W cycles a firing in the steady state. After a commit the input waits only
for the release of a half, so a commit that lowers W below the R of the firing before it stalls the input
once by at most R_old - W_new cycles, and no commit costs a stall of its own.

Latency is counted from the edge that accepts a firing's last beat to the edge that presents its first output
beat. When no earlier firing is being read or output, it is at most 128 cycles.

Registers
---------

Registers are 32 bits wide at word addresses, and ``paddr_i[1:0]`` is ignored. An access takes effect on the
clock edge that ends its access phase, and a read returns the register contents of the access phase.
Reserved bits read as zero and ignore writes. ``pstrb_i`` selects the bytes written in every writable register
and window. Writes to the read-only registers ID and STATUS complete without an error and change nothing.
Accesses to unmapped addresses complete with ``pslverr_o`` set, reads return zero, and writes change nothing.
This includes the unmapped words inside the page windows, which never set IRQ_STATUS.PAGE.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x0000
     - ID
     - RO
     - [31:16] block code (0xDA50), [15:8] major version (0), [7:0] minor version (1)
   * - 0x0004
     - CONTROL
     - RW
     - [0] ENABLE (0). [1] COMMIT, write 1 to request a commit, reads 1 while the request is pending.
   * - 0x0008
     - STATUS
     - RO
     - [0] enabled, [1] commit pending, [2] firing open, [3] page 0 in use, [4] page 1 in use, [5] busy
   * - 0x000C
     - IRQ_STATUS
     - W1C
     - [0] DONE, [1] STOPPED, [2] DROPPED, [3] SATURATED, [4] CONFIG, [5] PAGE (all 0)
   * - 0x0010
     - IRQ_ENABLE
     - RW
     - Same bit positions as IRQ_STATUS (0)
   * - 0x0020
     - CHANNELS
     - RW, shadowed
     - [6:0] channels C (64)
   * - 0x0024
     - SAMPLES
     - RW, shadowed
     - [11:0] samples per channel N_in (2,048)
   * - 0x0028
     - LINES
     - RW, shadowed
     - [4:0] lines per firing M (16)
   * - 0x002C
     - DEPTH
     - RW, shadowed
     - [11:0] depth samples per line N_out (1,024)
   * - 0x0030
     - RHO
     - RW, shadowed
     - [30:0] ρ, u3.28 (0x10000000, that is 1.0)
   * - 0x0034
     - ALPHA
     - RW, shadowed
     - [15:0] α, u2.14 (0x2000, that is 0.5)
   * - 0x0038
     - HALF_WIDTH
     - RW, shadowed
     - [26:0] h_min, u11.16 in samples (0x10000, that is 1.0)
   * - 0x003C
     - SHIFT
     - RW, shadowed
     - [3:0] output shift s (6)
   * - 0x0040
     - PAGE
     - RW, shadowed
     - [0] geometry page (0)
   * - 0x0044
     - MASK_LO
     - RW, shadowed
     - [31:0] enable of channels 0 to 31 (all 1)
   * - 0x0048
     - MASK_HI
     - RW, shadowed
     - [31:0] enable of channels 32 to 63 (all 1)
   * - 0x0050
     - FIRINGS_DONE
     - RO, write clears
     - Firings whose last sample has left
   * - 0x0054
     - FIRINGS_DROPPED
     - RO, write clears
     - Firings dropped by a framing error, their first line or by clearing ENABLE
   * - 0x0058
     - STRAY_BEATS
     - RO, write clears
     - Beats accepted and discarded as stray
   * - 0x005C
     - SATURATED
     - RO, write clears
     - Output samples with a saturated part
   * - 0x0060
     - LINE_PAGE
     - RW
     - [0] page shown in the line table window (0)
   * - 0x1000 + 0x400·p + 0x10·c + 4·j
     - POSITION
     - RW
     - [27:0] x_c (j = 0), z_c (j = 1) or s_c (j = 2) of channel c (0 to 63) in page p, s11.16. j = 3 is
       unmapped.
   * - 0x1800 + 0x100·p + 4·i
     - WINDOW
     - RW
     - [16:0] window entry W[i] (i = 0 to 32) of page p, u1.16. i = 33 to 63 are unmapped.
   * - 0x8000 + 0x40·e + 4·f
     - LINE
     - RW
     - Field f (0 to 11) of line table entry e (0 to 511) in the page selected by LINE_PAGE. f = 12 to 15
       are unmapped.

STATUS[2] is set while the ingest has accepted a firing start and the firing has neither ended nor been
dropped. STATUS[5] is set while a firing is open or any complete firing has not yet sent its last sample.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - DONE
     - A firing's last sample is taken on the output
   * - STOPPED
     - ENABLE is 0 and the pipeline has emptied after a write changed ENABLE from 1 to 0, that is on the first
       edge after that write at which STATUS[5] reads 0. Setting ENABLE again before then cancels it. A write
       of 0 while ENABLE is already 0 does not set it.
   * - DROPPED
     - A firing is dropped
   * - SATURATED
     - An output sample with a saturated part is taken
   * - CONFIG
     - A commit request is refused
   * - PAGE
     - A write to a geometry page is refused

``irq_done_o`` is the OR of bits 1 and 0 of ``IRQ_STATUS & IRQ_ENABLE``, and ``irq_error_o`` the OR of bits 5
to 2. Both are driven from registers and are low in reset.

Counters
~~~~~~~~

The four counters are 32 bits wide and saturate at 0xFFFFFFFF. Any write to a counter's address clears it,
whatever the data and strobes, and completes without an error. Counters and status bits are updated a few
cycles after the event at the port that causes them, and that latency is not specified, so software and tests
must not depend on the exact cycle. It is at most 8 cycles. This holds for STATUS[5:2] and IRQ_STATUS too.
CONTROL, STATUS[1:0] and the shadows change only by APB writes and by a commit applying, and have no such
latency.

Configuration and commit
------------------------

The registers from CHANNELS to MASK_HI are shadows. Software writes them at any time and reads back what it
wrote. The active set, which the ingest captures at each firing start, changes only by a commit. The set is
legal when every one of these holds:

* C is a multiple of 4 from 4 to 64
* N_in from 64 to 2,048
* M from 1 to 16
* N_out from 16 to 2,048
* ρ at most 4.0 (0x40000000)
* h_min at least 0x1000 (1/16 sample)

α, the output shift, the page and the mask take any value. A set that breaks any rule above is illegal, and
there is no other illegal kind.

A commit is requested by writing CONTROL with COMMIT set. When the shadow set is illegal in the access phase
of that write, the write is refused: it completes with ``pslverr_o`` set, IRQ_STATUS.CONFIG is set, and
neither ENABLE nor the active set changes. Otherwise the request becomes pending. A shadow write can make the
set illegal while a request is pending. The request is then refused on the second edge after that write
completes: the pending bit clears, IRQ_STATUS.CONFIG is set, and the active set is unchanged. Legality is kept in a
register computed every cycle from the shadows, so in the cycle after a shadow write a pending request neither
applies nor is refused. A legal pending request applies in one clock edge, which copies the shadows to the
active set and clears the pending bit:

* while ENABLE is 0, on the edge after the request is written,
* while ENABLE is 1, on the edge that accepts a firing start. That firing's framing check and captured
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
     - The request waits for the first firing start, which applies it
   * - ENABLE cleared while a request is pending
     - The request applies on the next edge if legal
   * - Firing start accepted on the edge that completes a write clearing ENABLE
     - The beat is accepted as a firing start while ENABLE is still 1, and the firing is then dropped
   * - Last beat of a firing accepted on the edge that completes a write clearing ENABLE
     - The firing is complete and is output
   * - Counter event and a write clearing the counter
     - The counter is cleared and the event is counted, so it reads 1
   * - Status event and a W1C write of the same bit
     - The bit stays set
   * - Page write and a firing start capturing that page
     - The page is named by the active or pending set, so the write is refused
   * - Page write on the edge that takes the last output sample of a firing holding that page
     - The firing still holds the page, so the write is refused
   * - Page write on the edge of a drop, or on the next edge
     - The dropped firing still holds its page, so the write is refused
   * - Firing start that cuts a firing short and is itself dropped for its first line
     - Both firings are dropped on that edge and FIRINGS_DROPPED counts two. Each holds its own page up to and
       including the next edge.
   * - Line table access and the line generator's fetch of the same page
     - The APB access goes first and the fetch waits

Geometry pages
--------------

Each of the two pages holds the positions of the 64 channels, the 33-entry window and 512 line table
entries. A firing uses the page named by its configuration. Every window is readable and writable, and each
of ``pstrb_i[3:0]`` writes its byte. The contents are not reset: they are undefined after power-up and kept
through ``rst_ni``. Software must write the positions of every enabled channel below C, the window and the
firing's line table entries of a page before a firing uses it.

Line table
~~~~~~~~~~

An entry holds twelve 32-bit words. Bits [31:28] of the base words are reserved.

.. list-table::
   :header-rows: 1

   * - f
     - Field
     - Bits, format
   * - 0
     - x0, focal point x at k = 0
     - [27:0], s11.16
   * - 1
     - z0, focal point z at k = 0
     - [27:0], s11.16
   * - 2
     - t0, transmit time at k = 0
     - [27:0], s11.16
   * - 3
     - ψ0, reference phase at k = 0
     - [31:0], u0.32 cycles
   * - 4
     - a0, aperture centre at k = 0
     - [27:0], s11.16
   * - 5
     - r0, aperture range at k = 0
     - [27:0], s11.16
   * - 6
     - sx, step of x a depth sample
     - [31:0], s3.28
   * - 7
     - sz, step of z
     - [31:0], s3.28
   * - 8
     - ts, step of t
     - [31:0], s3.28
   * - 9
     - ψs, step of ψ
     - [31:0], u0.32 cycles, modulo one cycle
   * - 10
     - as, step of a
     - [31:0], s3.28
   * - 11
     - rs, step of r
     - [31:0], s3.28

Software chooses the aperture rule for its geometry. For an unsteered line of a flat array a = X and r = Z,
for a phased line a is the array centre and r the range along the line, and for a convex array a is the arc
position of the line and r its depth along the normal.

The line table window shows the page selected by LINE_PAGE. Every access to it, a refused or unmapped one
included, completes with exactly two wait states. A write replaces the strobed bytes of one word and leaves
the other words of the entry unchanged.

Pages in use
~~~~~~~~~~~~

A page is in use while a firing holds it, while ENABLE is 1 and the active set names it, and while ENABLE is 1
and a commit request is pending whose shadow set names it. A firing holds its page from the edge that accepts
its firing start. A complete firing holds it up to and including the edge that takes its last output sample.
A dropped firing holds it up to and including the edge after the drop: a firing cut short is dropped on the
edge that accepts the next firing start, a firing dropped for its first line on the edge that accepts its own
firing start, and a firing dropped by a write that clears ENABLE on the edge after the one that completes the
write.

A write to any window of a page in use is refused: ``pslverr_o`` is set, the page is unchanged, and
IRQ_STATUS.PAGE is set. The decision is taken in the write's access phase. Reads of a page in use complete
normally, the line table window with its two wait states. STATUS[3] and STATUS[4] show which pages are in
use.

Enable and stop
---------------

ENABLE set lets the ingest open a firing at the next firing start. Until then, and while ENABLE is 0, every
beat is accepted as a stray beat. Clearing ENABLE drops a partial firing and stops new firings. Every complete
firing still passes through the pipeline and is output, each setting DONE, and STOPPED is set once STATUS[5]
reads 0.

Reset
-----

``rst_ni`` resets the whole block, which has one clock domain. Every control register returns to its reset
value, every firing in flight is lost, and the geometry pages and channel buffers keep their contents. While
``rst_ni`` is low ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``pready_o`` and both interrupts are low, so no
port accepts or offers a transfer. After reset the first firing start after ENABLE is set opens a new firing.
The stream source and sink must be reset with the block, because firings in flight are abandoned.

``pready_o`` and ``s_axis_tready_o`` rise on the first clock edge at which ``rst_ni`` is high. In the first
cycle after reset ends the APB port takes an access normally and a beat offered on the input is accepted as a
stray beat. A transfer whose setup phase fell in reset and whose master waits in the access phase across that
edge sees one wait state, and then completes normally to its own address with its own write data and strobes.
The same holds for a transfer whose access phase began before the reset and whose master holds it through the
reset.
