Lane
====

The lane (``cfi_das_lane``) forms the contribution of one channel to one output sample. The block has 32
lanes, and lane t (input ``lane_i``) holds the records of channels t and t + 32 in its own buffers.
Every cycle it takes the issue broadcast by the line generator, computes the channel's read position from
the focal point and the element position, reads the two record samples around it, interpolates them, rotates
the result by the channel's phase, weights it by the apodization window and hands it to the summation. The
pipeline has a fixed length of 37 cycles and never stalls. Its result is defined bit for bit by the
delay-and-sum beamformer interface, section Arithmetic, and the lane computes exactly those integer steps.

The lane has three sub-modules, all instantiated once:

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Work
   * - ``u_delay``
     - ``cfi_das_lane_delay``
     - differences, exact squares, their sum, the root (``cfi_das_lane_sqrt``), τ, record check and read
       addresses
   * - ``u_rotate``
     - ``cfi_das_lane_rotate``
     - complex linear interpolation, phase and CORDIC rotation
   * - ``u_apod``
     - ``cfi_das_lane_apod``
     - aperture offset and flag, reciprocal multiply, window lookup and interpolation

The channel buffers, the write path, the weight multiply and the zero select are in the lane itself.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock and active-low asynchronous reset
   * - ``lane_i``
     - in
     - ``logic [LaneIdxW-1:0]``
     - the lane's index t, a constant of the top. The lane is one module for every t, so synthesis and
       layout build it once
   * - ``issue_i``
     - in
     - ``cfi_das_issue_t``
     - the issue, after the top's two fan-out stages. ``tag.valid``, ``tag.page``, ``tag.slot``, ``half``,
       ``samples``, ``mask``, ``rho``, ``x``, ``z``, ``t``, ``psi``, ``a``, ``half_width``, ``recip`` and
       ``recip_shift`` are used
   * - ``write_i``
     - in
     - ``cfi_das_write_t``
     - the delayed write bus from the ingest, shared by all lanes
   * - ``positions_i``
     - in
     - ``cfi_das_pos_t [Pages-1:0][Slots-1:0]``
     - x, z and s of channels t (slot 0) and t + 32 (slot 1) of both geometry pages
   * - ``window_i``
     - in
     - ``logic [Pages-1:0][WindowEntries-1:0][WindowW-1:0]``
     - the 33 window entries of both pages
   * - ``out_o``
     - out
     - ``cfi_das_lane_out_t``
     - the contribution, s18.8 in each part, of the issue presented ``LaneLatency`` cycles earlier

For an issue with ``tag.slot`` = k the lane works on channel c = t + 32k, with the element position
``positions_i[tag.page][k]``, the window ``window_i[tag.page]`` and mask bit ``mask[c]``. ``half_width`` is
the aperture half-width H (27 bits), ``recip`` the mantissa Gm (21 bits) and ``recip_shift`` the exponent n
(5 bits) of its reciprocal. The geometry pages are only read, and must hold still from the issue until its
result leaves, which the page rules of the interface guarantee.

Pipeline
--------

Stage n below is the register loaded on the n-th clock edge after the issue is presented at ``issue_i``, so
its contents belong to that issue during cycle n. The delay path and the apodization path start together
from the issue. The apodization weight is ready at stage 7 and waits in a delay line of 28 stages for the
rotated sample.

.. list-table:: Lane stages
   :header-rows: 1

   * - Stage
     - Delay and read path
     - Apodization path
   * - 1
     - \|X - x_c\| and \|Z - z_c\|, both differences formed side by side and the positive one kept, and
       N_in - 2
     - D = \|s_c - a\| in the same way, H registered, and the shift n + 4
   * - 2
     - three 14 x 14 partial products of each magnitude
     - D times Gm as two 14 x 21 partial products, and the aperture flag D < H
   * - 3
     - dx² and dz², 56 bits each
     - D·Gm, 49 bits
   * - 4
     - Q = dx² + dz², 57 bits
     - U = (D·Gm) >> (n + 4), its low 16 bits
   * - 5 to 19
     - the root, two bits a stage
     - 5: W[i] and W[i + 1] - W[i]. 6: the slope times f, from 2^-11 up. 7: the weight w
   * - 20
     - τ = T + R (``u_delay.tau_o``)
     -
   * - 21
     - record check, the two word addresses and the read request, at the RAM ports
     -
   * - 22
     - read data, samples n0 and n0 + 1 selected by half and parity
     -
   * - 23
     - sample differences, and the four partial products of τ·ρ
     -
   * - 24
     - differences times f, and φ
     -
   * - 25
     - interpolated sample v, 22 bits a part
     -
   * - 26
     - quadrant step, (x0, y0) and z0
     -
   * - 27 to 35
     - CORDIC iterations 0 to 17, two a stage
     -
   * - 36
     - x18 and y18 times w, two 13 x 17 partial products a part
     -
   * - 37
     - contribution o with the zero select, ``out_o``
     -

Read position
~~~~~~~~~~~~~

Each square is formed from the 14-bit halves of the 28-bit magnitude. The two outer partial products sit
side by side in the 56-bit square and only the middle one is added, shifted by 15 bits.

The root module (``cfi_das_lane_sqrt``) does not return R itself. It runs a radix-4 digit recurrence on
4Q (padded to 60 bits) and returns R2 = floor(sqrt(4Q)), 30 bits, after 15 stages. Each stage brings in four
operand bits and forms the three trial remainders for the digits 1, 2 and 3 side by side, so a stage holds
one subtraction of at most 36 bits and a select. Because sqrt(Q) + 1/2 is never an integer,
floor((R2 + 1) / 2) is the root of Q rounded to nearest, which is the chapter's R. The delay adds it to T as
T + (R2 >> 1) + R2[0], with the lowest bit as the carry in, so the rounding costs no stage. The partial root,
the remainder and the unused operand bits are registered at their exact width in each stage.

``u_delay.tau_o`` (30 bits signed, units of 2^-16 samples) and ``u_delay.tau_valid_o`` hold τ of an issue
in stage 20. The lane's unit testbench reads τ there.

Record check and read
~~~~~~~~~~~~~~~~~~~~~

In stage 20 the delay compares n0 = τ >> 16 with N_in - 2 and checks the sign of τ. The read request of
stage 21 is the issue's valid bit and mask bit and the record check together. The even RAM is addressed at
{slot, (n0 + 1) >> 1} and the odd RAM at {slot, n0 >> 1}. A masked or out-of-record channel does not read.

Rotation
~~~~~~~~

The phase needs only the product τ·ρ modulo 2^44. ``u_rotate`` cuts τ into a signed top part of 15 bits and
an unsigned low part of 15 bits, and ρ into 15 and 16 bits, and keeps each of the four partial products only
up to bit 43. The next stage adds the four with ψ20·2^24 subtracted, and bits 43:24 of that sum are φ.

The CORDIC carries x and y at 26 bits and z at 24 bits. A stage holds two iterations, the second steered by
the sign of the first one's z. Every shift is fixed wiring.

Aperture
~~~~~~~~

The aperture flag is the exact comparison D < H of the 28-bit offset with the 27-bit half-width. It is made in
stage 2 from registers, beside the partial products of D·Gm, so it adds no stage. U takes no part in the
decision. Inside the aperture U is always below 2^16, so the window index i and
the fraction f are bits 15:11 and 10:0 of U and the bits above are not kept. Outside the aperture the weight
path runs on those low bits all the same, and the zero select drops its result.

Weight and zero select
~~~~~~~~~~~~~~~~~~~~~~

The rotated parts are cut into a signed top of 13 bits and an unsigned low half of 13 bits, each multiplied by
w in stage 36. Stage 37 adds the two products with the rounding half 2^15 and keeps bits 42:16.

The output register takes that sum only when three flags are all set: the read request (valid, mask and
record), carried from stage 21, and the aperture flag, carried from stage 2. Otherwise it loads zero. This is
a select, so a read word that is unknown, or a channel that never read at all, cannot reach ``out_o``. The
data path from the RAMs onward carries no valid bit and is free to hold unknown values, including the
unknown read data that the macro model presents in cycles without a read. The output register is reset to
zero, and an invalid issue leaves zero as well.

Channel buffers
---------------

The lane has four ``cfi_sram_1p`` instances of 2,048 words of 32 bits, each mapped to one fakeram7_2048x39
macro by the wrapper. The word is ``cfi_das_iq_t`` (I in bits 15:0, Q in bits 31:16).

.. list-table::
   :header-rows: 1

   * - Instance
     - Half
     - Samples
     - Word address
   * - ``gen_half[0].gen_parity[0].u_ram``
     - 0
     - even
     - {slot, sample >> 1}
   * - ``gen_half[0].gen_parity[1].u_ram``
     - 0
     - odd
     - {slot, sample >> 1}
   * - ``gen_half[1].gen_parity[0].u_ram``
     - 1
     - even
     - {slot, sample >> 1}
   * - ``gen_half[1].gen_parity[1].u_ram``
     - 1
     - odd
     - {slot, sample >> 1}

Samples n0 and n0 + 1 always sit in different parity RAMs, so one read of each RAM of the half gives both.

Write path
~~~~~~~~~~

A write on ``write_i`` belongs to the lane when ``write_i.quad`` is t / 4. The lane registers it once and
drives the RAM port of half ``write_i.half`` and parity ``write_i.index[0]`` from that register, at address
{``write_i.slot``, ``write_i.index`` >> 1}, with data ``write_i.data[t mod 4]``. The word is therefore
written on the first edge after the one that takes ``write_i`` (``LaneWriteLatency`` = 1).

RAM-port timing
~~~~~~~~~~~~~~~

The read for an issue reaches the RAM ports in stage 21 (``LaneReadLatency`` = 21), so the macros capture it
on the 22nd edge after the issue is presented and the data are back in stage 22. Ownership of a half changes
where the ingest accepts a beat and where the line generator issues. The ingest delays its write bus by
``IngestWriteDelay`` = ``RamLatency`` - 1 cycles, and ``RamLatency`` = ``IssueFanout`` + ``LaneReadLatency``,
so a write and a read reach the RAM ports exactly as many cycles after their ownership decision. The reader's
last read of a half then comes at least one cycle before the writer's first write into it, and the reader's
first read of a newly filled half comes after the writer's last write.

Each RAM port serves either a read or a write in a cycle, and the write has priority in the address mux. A
read and a write of the same half never meet, which the assertions below check. Reads of one half and writes
of the other go on in the same cycle on different macros.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Constant (``cfi_das_pkg``)
     - Value
     - Meaning
   * - ``LaneReadLatency``
     - 21
     - issue at ``issue_i`` to the read request at the RAM ports
   * - ``LaneWriteLatency``
     - 1
     - ``write_i`` to the write at the RAM ports
   * - ``LaneLatency``
     - 37
     - issue at ``issue_i`` to its contribution on ``out_o``

τ is in stage 20, one cycle before the read. The summation takes its markers from the issue and delays them
by ``LaneLatency`` itself, so ``out_o`` carries no valid bit.

Reset
-----

The valid bits of the delay, the valid bits that the rotation and the apodization keep for their assertions,
the lane's write register valid, the read request and its keep flags, and the
output register are reset. Every other register is qualified by one of these and has no reset. In reset the
RAMs see no request. The RAM contents are not cleared, and the zero select keeps a word that no firing wrote
away from the output.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - ``RamReadWriteApart`` (each RAM)
     - a RAM never gets a read and a write in the same cycle
   * - ``WriteAvoidsReadHalf``
     - no write reaches the half of a valid issue at the RAM ports in the same cycle, masked and out-of-record
       issues included
   * - ``RotateAngleResidual``
     - the angle left after the 18th iteration is within ±A_17 (20), for every channel that read
   * - ``ApodWeightInSegment``
     - the weight lies between W[i] and W[i + 1] of its segment, for every valid issue inside the aperture
   * - ``ApodOffsetBelowOne``
     - U is below 2^16 for every valid issue inside the aperture
   * - ``TauKnown``
     - τ of a valid issue is never unknown
   * - ``OutKnown``
     - ``out_o`` is never unknown after reset
   * - ``LaneLatencyMatch``, ``DelayStagesMatch``, ``RotateStagesMatch``
     - the package constants agree with the stages the RTL builds
   * - ``SramReqKnown``, ``SramAddrKnown`` (in ``cfi_sram_1p``)
     - the request is always known, and the address of a request is known

Timing and resources
--------------------

Every stage holds at most one carry-propagate addition of up to 57 bits, one multiplier no larger than 17 x 17
or 14 x 21 bits, one subtraction followed by a select, or two CORDIC iterations. The aperture comparison sits
beside the 14 x 21-bit partial products in stage 2. ``make synth-das-units UNITS=cfi_das_lane`` synthesizes the
lane alone at the slow corner with the block's 2,778 ps clock, and the block's synthesis chapter gives the cell
count, area and worst slack it reported. The lane holds about 5,400 flops, of which the root stages and the
lines that carry the phase inputs, τ, the weight and the flags take the most.
