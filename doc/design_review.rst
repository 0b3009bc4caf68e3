Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second set of cases was raised against
the plan later. Each row gives the failing case, its severity, the change made
(or the reason for none) and the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 1
     - C0 at 30 kHz, l = 14 starts on the 0.5 ms instant (sample 61,440), so
       its prefix is 2,544 samples. Without the 16κ extension the window
       opened 64 samples early, four profile bins, and with N_cs = 2 an
       on-time UE was reported as its neighbour.
     - high
     - The prefix of short formats is extended by 64 samples for every 0.5 ms
       instant in the preamble's interval (interface, Occasion timing).
     - ``adm_main`` (unit, C0 at l = 14 and configurations 76 and 149), ``top_c0_l14``, ``top_layouts``
   * - 2
     - Combining repetitions after the FFT needs a read-modify-write of the
       spectrum store in the FFT's scattered order at about five accesses a
       clock on one-port macros.
     - high
     - Repetitions are summed in the time domain in the input ring, the FFT
       being linear. The spectrum store is written once, banked by stream
       with a skewed sub-bank index.
     - ``cp_window_reps`` (unit), ``sc_extract`` and ``corr_path_*`` with the store bank assertions, ``top_layouts`` (A3), ``top_random_modes_*`` (B4)
   * - 3
     - The combiner's read-modify-write, the FFT reading a stream of the input
       ring while it is written, and the FFT delay lines each need a read and
       a write in one clock. On one-port macros the correlator falls to two
       points a clock.
     - high
     - Memory rule: two banks steered to opposite operations, double-width
       words, or one-read-one-write macros, with a bank map per store.
     - Bank-conflict assertions in the unit checkers (``cp_window_wide``,
       ``corr_path_*``, ``combiner``), latency target test
       ``top_latency_short``
   * - 4
     - The latency estimate left out the detector's pass, so a bound built on
       it was exceeded by every record.
     - medium
     - The detector reads each profile as soon as its last stream is added.
       The bound of :doc:`timing` includes the detector and is an upper bound
       of the pipeline.
     - Record-time check on every record of every top-level test,
       ``det_rate``, ``det_latency``
   * - 5
     - A commit between admission and the arm point changed the timing offset
       of an occasion already scheduled and moved its arm point before the
       strobe that installed it.
     - medium
     - Timing offset, limits and allowance change only while no descriptor is
       held. α and β are taken at the arm point (see row S6).
     - ``top_commit``, ``csr_commit`` (unit)
   * - 6
     - Format 0 with eight streams and eight roots misses 150 µs at FDM 8
       (131,072 clocks of inverse transforms alone).
     - high as reported
     - None. The correlator is fixed at one inverse FFT of four points a
       clock and the long target names no FDM, so it is measured at FDM 1.
       Larger FDM is served against the descriptor's own bound when software
       raises the limit.
     - ``top_latency_long`` at FDM 1
   * - 7
     - Three-point interpolation is biased on these profiles, up to 19
       samples for formats 0 to 2.
     - high
     - A bias-correction table for each (L, N_IFFT) follows the three-point
       estimate.
     - ``model_accuracy`` (known failure on a few noisy peaks, see
       :doc:`known_issues`), ``det_model``, ``det_rtl``
   * - 8
     - L = 571 or 1151 at FDM 4, four roots and eight streams need 32,768 or
       65,536 correlator clocks, over the short limit.
     - medium
     - None. Admission rejects them as over budget under the default limit.
     - ``adm_main`` (unit), ``top_reject``
   * - 9
     - With the report ring and the report buffer full, a dropped occasion
       kept its context and got no record. After 14 drops admission stalled.
     - high
     - A dropped occasion's context is freed as soon as it is done and its
       token is marked. It later gets ``DROPPED`` error records.
     - ``rw_drop`` (unit), ``top_report_stall``
   * - 10
     - ``rst_n`` in mid-burst left the fabric with an open write burst and
       pending read beats.
     - high
     - ``rst_n`` has AMBA ARESETn meaning for the AXI interfaces. A reset of
       one instance in a live system uses the soft reset, which drains the
       AXI master first.
     - ``top_hard_reset``, ``top_soft_reset``, ``fetch_err`` (unit)
   * - 11
     - A sample loss that kept the buffer non-empty was found only at the next
       first-of-slot check, after the damaged occasion had been reported and
       its tag reused.
     - medium
     - The fill level must stay in a band around its aligned level, so a loss
       is found within the jitter allowance. A slip found later raises a
       status bit, a counter and an interrupt, never a record.
     - ``ing_errors`` (unit), ``top_stream_gap``, ``top_stream_overflow``,
       ``top_stream_slip``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Change
     - Covered by
   * - S1
     - L = 139, 256 bins, N_cs = 13. A clean preamble with C_v = 104 peaks at
       bin 64.46, so bin 64 falls in the window of C_v = 117 at -0.9 dB and
       both preambles were reported.
     - high
     - A window maximum counts only if it is a local maximum across window
       edges and is not leakage of a stronger peak of the same profile. An
       edge peak belongs to one preamble.
     - ``det_model`` and ``det_rtl`` (units, C_v = 104 case), single-peak
       invariant in every top-level test, ``top_window_edge``
   * - S2
     - The prefix extension counted instants only over one repetition. A2 at
       15 kHz, l = 4, ends after the instant at 15,360κ, so its prefix is 16κ
       longer and every delay read 64 samples high.
     - high
     - The interval covers every repetition: [t_0, t_0 + CP + NREP·NU].
     - ``adm_main`` (A2 at l = 4, B4 at l = 0)
   * - S3
     - A strobe on its period but with a new SFN left accepted occasions that
       never armed at the head of the in-order report writer, blocking every
       later report.
     - high
     - A strobe whose SFN and slot are not the expected successors, or that is
       off its period, is a time jump. Every accepted occasion not yet armed
       is closed with a ``TIMEJUMP`` error record, and admission sets its
       order reference to the end of the latest armed occasion (see C2).
     - ``tm_jump`` (unit), ``top_sfn_jump``, ``top_strobe_off``,
       ``top_jump_schedule``, ``formal_tm_jump``
   * - S4
     - A bad occasion's error record could be written at once and its context
       freed and reused while its data was still in the pipeline, so the
       next occasion was reported from the old samples.
     - high
     - A bad occasion runs through the pipeline like a good one. Its context
       is freed only when it is done and its records are acknowledged.
     - ``ctx_lifecycle`` (unit), ``formal_ctx_table``, ``top_stream_gap``
   * - S5
     - Occasions between a stream gap and the stream's realignment were
       reported as good although they used a shifted or missing stream.
     - medium
     - A damaged stream stays damaged until it is realigned. Every occasion
       whose mask and window meet that interval, including one that arms
       during it, is bad.
     - ``bx_damage``, ``bx_slip`` (units), ``top_stream_gap``,
       ``top_stream_slip``
   * - S6
     - The same descriptor took the old or the new β depending on whether its
       fetch completed a few cycles before or after the strobe that applied a
       commit.
     - medium
     - α and β are copied at the occasion's arm point. The other staged values
       apply only while no descriptor is held.
     - ``top_commit``, ``csr_commit`` (unit)

Changes after the reviews
-------------------------

The cases below were found by proofs, tests and reasoning while the block was
built, and each changed the plan. They were not put to a separate review.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Change
     - Covered by
   * - C1
     - An occasion with an 8,192-point forward transform followed closely by
       one with a smaller transform waits for the transform to drain, which
       the latency bound did not include.
     - low
     - The bound starts the next job no earlier than the previous job's
       free time plus T_FL of its size when the size changes. The order rule
       keeps every allowed sequence clear of the term.
     - ``adm_main`` (unit), ``top_size_change``, model tests
   * - C2
     - After a time jump admission dropped its order reference, so a new
       occasion could arm inside the window of an occasion still taking
       samples and switch the front end's settings under it, and the older
       occasion was reported good. After 2^31 samples without an accepted
       occasion the reference also compared the wrong way and rejected every
       descriptor.
     - high
     - After a jump the reference is the end of the latest armed occasion,
       and a reference that the count has passed rejects nothing.
     - ``adm_main`` (unit), ``top_jump_inflight``, model tests
   * - C3
     - A read error arriving in the cycle in which the fetch chose its next
       burst let one more request out, and a queue reset kept a descriptor
       that admission had not started.
     - medium
     - An error beat blocks the next request in its own cycle, and a queue
       reset flushes every descriptor of which admission has taken no beat.
     - ``desc_fetch``, ``desc_fetch_spec`` (formal), ``fetch_err`` (unit)
