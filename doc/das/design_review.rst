Delay-and-sum beamformer design review
======================================

The plan of the delay-and-sum beamformer was reviewed once before design work, by a reviewer who had only the
requirements and the plan and who worked concrete cases through it. Each of the first five findings below was
shown with a failing case, and its fix went into the plan before the RTL was written. The budgets were
recomputed without a fault: W = C·N_in/4 = 32,768 beats at 64 channels and 2,048 samples, which R = 16 x 1,024
x 2 meets exactly; 2 x 64 x 2,048 words of 32 bits fit 128 fakeram7_2048x39 macros, with samples i and i + 1
always in opposite parity macros; one beat writes four distinct lanes; the first line field addresses 512
entries; and the latency from the last beat to the first output is far below 128 cycles. The last row is a
fault found later in the RTL, and its fix changed what the issue carries to the lanes. Every finding has a test
that covers it, a line of ``dv/das/tests.list`` run under ``make test``, and finding 3 also a proof.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A convex array of radius 60 mm, elements within ±35°, F-number 2, a line normal to the array at 30°
       and 40 mm deep. With the aperture measured as \|X - x_c\| / (α·Z), no element lies within the aperture
       beyond about 8.4 mm, so the line is blank. A phased-array line at 45° goes blank beyond about 0.94
       times the aperture. The same-algorithm reference is blank too, so no accuracy test would notice.
     - High
     - The aperture is measured along the array relative to the line: each channel has an array coordinate
       s_c, each line an aperture centre a and range r stepped in depth, h = max(α·r, h_min) and
       u_c = \|s_c - a\|·g.
     - ``das_finding1_convex_30``, ``das_finding1_phased_45``, ``das_finding1_case_convex30_points``,
       ``das_finding1_case_phased45_points`` (point targets imaged at every depth of the line), and the
       accuracy cases at those geometries
   * - A firing at C = 64 goes into half 0, C = 36 is committed, and the firing after next reuses half 0 at
       P = 2: slot 1 of lanes 4 to 31 still holds channels 36 to 63 of the first firing, which an all-ones
       mask lets into the sum. After reset a first firing at C = 16 reads buffer words never written.
     - High
     - The firing's effective mask clears every channel at or above C, and a masked, out-of-aperture or
       out-of-record channel is forced to zero by a select, not by a multiply by zero.
     - ``das_finding2_lower_channels`` (C lowered from 64 to 16 and to 36 into the same half with an all-ones
       mask), ``das_finding2_first_after_reset`` (C = 4 as the first firing from a random start state)
   * - C = 64, N_in = 2,048, M = 16, N_out = 1,024, so W = R = 32,768. A read reaches the buffer about 20
       cycles after its issue. If the reader released a half only when its last read had passed the buffer,
       the writer would wait that long every firing, and the input would stall although R ≤ W.
     - Medium
     - Ownership changes at the ingest's acceptance and at the line generator's issue, and the write bus is
       delayed to the same latency as the reads, so both reach the buffer ports in handover order and the
       handover costs no cycle. The latency match is a package constant with assertions at the top.
     - ``das_finding3_equal_c64_n2048_m16_d1024``, ``das_finding3_equal_random`` (no stall at R = W),
       ``das_finding3_over_by_4``, ``das_finding3_over_by_4_two_pass`` (exactly R - W a firing),
       ``make formal-das_halves``
   * - A delay error δ common to the channels turns the coherent sum by 2πρδ. A root truncated to 2^-10 has a
       mean error of 2^-11, which at ρ = 2 puts the error only 44 dB below a focused point target, and the
       accuracy tests stopped at ρ = 2 although ρ reaches 4.
     - Medium
     - The root rounds to nearest and the read position is within 2^-16 samples of the double-precision
       value, the phase is kept to 2^-16 of a cycle, and the accuracy tests run to ρ = 4.
     - ``das_lane_unit``, ``das_lane_unit_2``, ``das_lane_unit_random_init`` (the read position within 2^-16
       samples over random and extreme geometries), ``das_finding4_case_linear_rho4``,
       ``das_finding4_case_phased45_rho4``
   * - Issue-to-queue latency L = 50, C = 32, N_in = 2,048, M = 16, N_out = 1,024. A credit returns only after
       its sample reaches the queue, leaves it and the freed count is registered back, at least L + 2 cycles.
       With a queue of depth L the issue runs at L/(L + 2), R grows from 16,384 to about 17,039 cycles, the
       input stalls about 655 cycles a firing and the output shows gaps with TREADY high.
     - Medium
     - The queue is at least as deep as the whole credit loop (issue to queue, queue to port, credit
       return): OutQueueDepth = 128 against CreditLoop = 54, with an assertion.
     - ``das_finding5_equal_p1``, ``das_finding5_equal_c32_n2048_m16_d1024`` (no input stall at R = W with
       P = 1, and one output sample every cycle within each firing with TREADY held high)
   * - C = 4, N_in = 64, M = 1, N_out = 16, h_min = 3.0 samples, ALPHA = 0, element c at s_c = c samples,
       aperture centre 0 and a rectangular window, with a record that is zero except channel 3 at I = 8000.
       Channel 3 lies at u = 1, but every output sample is 0x00001F40 instead of zero. The lane took the
       aperture from U = (D·Gm) >> (n + 4), and Gm is rounded down, so D = H gives U = 2^16 - 1 whenever H is
       not a power of two and the channel keeps the window's edge value. With a Hamming window in a convex
       geometry whose aperture edges fall on elements, the error power is only 51.6 dB below the
       double-precision output, which misses the 60 dB target.
     - High
     - The channel is outside the aperture when D ≥ H, compared as exact integers. The line generator carries
       H with its reciprocal in the issue, and the lane compares it with D beside the offset multiply, so the
       lane latency is unchanged.
     - ``das_apod_edge_tie`` (the tie at h_min of 3.0, 4.0 and 5.0 samples with a rectangular and a Hamming
       window), the tie checks of ``das_lane_unit``, ``das_lane_unit_2`` and ``das_lane_unit_random_init``
       (D = H - 1, H and H + 1 over ten half-widths that are not powers of two),
       ``das_random_edge_grid``, ``das_random_edge_grid_2``, ``das_accuracy_convex30_c32_m4_rho1_edge_ties``
