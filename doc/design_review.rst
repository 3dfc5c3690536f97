Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and a
second time from the same two documents while the design was being built. The RTL of every unit was then read
once more before release, against the requirements and the specification, after the filter output was
widened. Each finding below was shown with a concrete failing case. The first review's fixes went into the plan
before the RTL was written. The rows after the coefficient store come from the second review, from the clutter
tests and from the release reading, and the last comes from judging the clutter tests against the
double-precision chain on the orthonormal basis. Every finding has a test or run that covers it. The test
names are lines of ``dv/tests.list`` and run under ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Clutter 60 dB above a 32 LSB tone at 20 dB SNR. With y rounded to two fraction bits and an s1.17
       basis, 12.7 % of gates at E = 4 order 1 and 21.1 % at E = 6 order 4 were more than 2 LSB off in phase,
       and 3.2 % at E = 32 order 0 from a constant clutter residue.
     - High
     - Basis in s1.22 and wider autocorrelation and averaging sums. The projection and output roundings of
       this fix were later widened again (next row), and the basis as well (last row).
     - ``clutter_e4_o1``, ``clutter_e5_o3``, ``clutter_e6_o4``, ``clutter_e32_o0`` and three random
       configurations
   * - The same clutter with the tone anywhere in the band. Where the filter removes the tone, a gate keeps 1
       to 3 LSB of noise, and with c in s18.9 and y in s18.5 only 85.2 % of gates at E = 4 order 1 were within
       bounds (worst 14.2 LSB). A bit-exact NumPy study put the misses at up to 35 % over orders 0 to 4.
     - High
     - Projection coefficients in s18.16 and filter output in s18.12, exact autocorrelation sums of 67 bits in
       units of 2^-24 LSB² and averaged sums of 73 bits. The loaded basis format is unchanged.
     - the 19 ``clutter_*_fullband`` cases (every order at its shortest ensemble, at E = 16 and E = 32, and
       four random configurations), ``make precision-study``
   * - F = 2 with a commit pending from G = 256, B = 8 to G = 128, B = 16. The last slot is cut short by the
       next frame's group start, whose descriptor took the old set, so lines 8 to 15 were never written.
     - High
     - A pending legal commit applies on the edge that accepts the group start opening slot 0, and that
       group's framing check and context take the new set through a bypass. Legality is a registered flag.
     - ``top_commit_boundary_f1``, ``top_commit_boundary_f2``, ``top_commit_boundary_f1_cut``,
       ``top_commit_boundary_f2_cut``
   * - F = 4, Kl = 3, the sequencer stops at beat 3,000 of slot 1. The ingest waits forever, the frame never
       completes, and after a restart the old frame's slots swallow good groups.
     - High
     - Clearing ENABLE aborts at once. The partial group is dropped, the frame is closed with one abort
       token, done is reported with ABORTED, and the next frame starts at slot 0.
     - ``top_abort``
   * - Page 0 active, a group that captured page 0 still waits in the corner-turn buffer, software clears
       ENABLE and rewrites page 0. The group is later filtered with the new basis.
     - High
     - Each page counts its holders from descriptor capture until the group leaves the subtraction pass.
       Writes to a page with holders, or named by the active or pending set while enabled, are refused with
       PSLVERR.
     - ``top_coef``
   * - E = 32, G = 1,024, B = 1 committed to E = 4, G = 1,024, B = 8. The last long ensemble holds the
       subtraction pass, the filter stops, and the zero-slack bank handover passes the stall to TREADY.
     - Medium
     - The stall is allowed once per such commit and bounded by E_old plus the projection latency of six
       cycles.
     - ``top_commit_lower_e``, ``top_commit_keep_e``
   * - E = 4, G = 1,024, B = 8, Ka = 15, F = 1, Kl changed from 3 to 1. The old frame's last-line flush must
       leave before the new line 0, and the input stalls for about 900 cycles.
     - Medium
     - The lateral stage has one line of latency for every kernel size, so the flush always finishes first.
     - ``top_commit_kl_3_1``, ``top_commit_kl_3_2``, ``top_commit_kl_1_3``
   * - E = 4, one tap, R0 = 11,337 in units of 2^-4 LSB². The closed form of the power code rounds up where
       the interpolated table rounds down, so a model written from closed forms fails about 0.026 % of records.
     - Medium
     - The specification defines every estimator code as the table algorithm, and the model runs it. The
       closed forms are checked as bounds.
     - ``unit_estimator``
   * - The two filter passes each read a row of five basis values every cycle, and every macro has one read
       port, so one store would halve the filter rate.
     - Medium
     - Two 1R1W copies of the store, written together, one read port for each pass.
     - ``top_throughput_e4_g1024_b8``, and the memory report of ``make synth``
   * - Old frame E = 4, G = 1,024, B = 1, commit to E = 16, G = 16, B = 16. The old frame's last-line flush
       emits 1,024 gates while a new line takes 256 cycles, so without an interlock the new frame's output
       mixes with the old line.
     - High
     - The averaging unit holds the new frame's output, and its writes to line-buffer addresses the flush has
       not read, until the flush ends. The stall this costs is stated in the spatial averaging chapter.
     - ``top_commit_shrink_g``
   * - A group captures page 0 and is then dropped. Its token carries no samples, no last ensemble leaves the
       subtraction pass, and page 0 stays in use until reset.
     - High
     - The wall filter releases a page for every group or token it retires, so holds and releases pair one
       for one.
     - ``top_coef``
   * - An APB write whose setup phase falls in reset and whose master waits in the access phase across the
       end of reset. The address register is loaded only in a setup phase, so the access completes one cycle
       later to offset 0x000 and the write to CONTROL is lost without an error.
     - Medium
     - The address and the access kind are captured in every cycle in which an access does not complete, so
       a waiting access completes to its own address. The specification states the wait state of the first
       cycle after reset.
     - ``top_reset_apb_held``
   * - Clutter 60 dB above a tone at 20 dB SNR, judged against the double-precision chain on the orthonormal
       basis instead of the stored words. The basis rounded to s1.22 lets the clutter through at about 2^-23 of
       its amplitude, so only 98.88 % of gates at E = 4 order 1 full band and 97.3 % at E = 8 order 1 were
       within bounds.
     - Medium
     - Basis in s1.30, the whole APB data word, which cuts that leak by 2^8. The shifts of the projection and
       subtraction follow, and c and y keep their formats.
     - the ``clutter_*`` cases, judged against the chain on the orthonormal basis

The log power offset of the plan used only codes up to 560 of 1,023. The offset was raised to 160, so the code
spans mean powers from about 2^-10 to 2^36 LSB². This was noted and needs no test of its own.
