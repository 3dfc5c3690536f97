Summation
=========

The summation (``cfi_das_sum``) adds the contributions of the 32 lanes into one complex sum, adds the two
channel slots of a sample when the firing has more than 32 channels, removes the CORDIC gain and scales,
rounds and saturates the result to the 16-bit I and Q of an output sample. It is a fixed pipeline that takes
one lane word a cycle and never stalls. Its result is defined bit for bit by the delay-and-sum beamformer
interface, section Arithmetic.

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
   * - ``tag_i``
     - in
     - ``cfi_das_tag_t``
     - the issue's tag, in the cycle in which the lanes take the same issue (the first fan-out copy)
   * - ``lane_i``
     - in
     - ``cfi_das_lane_out_t [Lanes-1:0]``
     - the lanes' outputs, s18.8 parts, LaneLatency cycles after the issue
   * - ``valid_o``
     - out
     - logic
     - one cycle for every output sample
   * - ``sample_o``
     - out
     - ``cfi_das_sample_t``
     - I and Q, the first, last, group and page markers and the saturated flag

The parameter ``TagDelay`` (LaneLatency) sets the delay of the tag. Only the formal harness sets it to another
value.

Pipeline
--------

The tag is delayed by LaneLatency cycles in a shift register, so that it meets the lane outputs of its own
issue. From there the data and the tag move together through ten stages, and ``valid_o`` rises SumLatency = 10
cycles after the lane outputs of the sample's last slot.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Width
   * - 1 to 5
     - adder tree, one level a stage: 16, 8, 4, 2 and 1 complex sums
     - 28 to 32 bits a part
   * - 6
     - slot pairing
     - 33 bits (SumW)
   * - 7
     - S·310 and S·468, the gain constant 159188 split at bit 9
     - 51 bits
   * - 8
     - S·310·2^9 + S·468 = S·159188
     - 51 bits
   * - 9
     - arithmetic shift right by 25 + s
     - 26 bits
   * - 10
     - rounding, saturation and the saturated flag
     - 16 bits

Every sum is exact. The tree adds the lanes in pairs (lanes 2i and 2i + 1 first), and each level grows by one
bit, so the 32-lane sum fits in 32 bits and the paired sum in 33 bits. The product S·159188 is below 2^50 in
magnitude and is exact in 51 bits.

Slot pairing
~~~~~~~~~~~~

When the tag has ``paired`` set, the line generator issues slot 0 and slot 1 of one output sample on
consecutive cycles, so the 32-lane sum of slot 0 leaves stage 5 one cycle ahead of that of slot 1. Stage 5's
sum is copied into a holding register every cycle, and on slot 1 stage 6 adds the holding register to the new
sum. Slot 0 of a paired sample produces no output. Without ``paired`` every tag produces one output and slot is
0. The first and last markers are taken from either slot of a pair (the OR of both), and the group, page and
shift from slot 1.

Rounding and saturation
~~~~~~~~~~~~~~~~~~~~~~~

The interface gives out = (S·159188 + 2^(25+s)) >> (26 + s). Stage 9 forms q = (S·159188) >> (25 + s), and
stage 10 forms (q + 1) >> 1, which is the same value, because the bits below 2^(25+s) cannot carry into the
result once the rounding half is added. The result is limited to -32768 to 32767, and the sample is flagged
saturated when either part is limited. A sample saturated in both parts carries one flag and is counted once.

Reset
~~~~~

The valid bits of the tag delay, the tree, the pairing stage and the scaling stages are reset. Data registers
and tag fields other than valid are not reset, and never reach ``valid_o``. Samples in flight are lost in a
reset.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - SumTagValidKnown, SumTagKnown
     - the tag's valid bit is never unknown, and no field of a valid tag is
   * - SumSlotOnlyPaired
     - slot 1 is issued only for a paired sample
   * - SumPairAdjacent, SumPairComplete
     - slot 1 of a paired sample follows its slot 0 on the next cycle, and every slot 1 that reaches the
       pairing stage has its slot 0 in the holding register
   * - SumLaneKnown, SumOutKnown
     - the lane sums of a valid tag and every output sample are known

Verification
------------

The unit was checked alone by a short testbench, outside the repository, against the interface's formula
evaluated on 64-bit integers: random, small and extreme lane values (every lane at the largest positive or
negative value), every shift, paired and unpaired samples with random gaps, and the exact cycle of each
output. About 10,000 samples a seed with about 2,200 saturated passed on four seeds. The block's top-level
tests check it against the transaction-level model. Its place in the order proof is given in the output
chapter.
