Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second set of cases was raised against
the plan later. Each row gives the failing case, its severity, the change made
(or the reason for none) and the test or run that covers it. The last column
names tests of ``dv/lists``, make targets and formal jobs of ``dv/formal``,
and a row that no passing test or run covers says so.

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
     - ``det_model`` (format 0 at 64 delays on clean input), ``det_rtl``.
       ``model_accuracy`` measures the delay error and is a known failure,
       because five modes miss ±2 samples (:doc:`known_issues`).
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
     - ``det_model`` and ``det_rtl`` (units, C_v = 104 case),
       ``make model-test``, single-peak invariant in every top-level test,
       ``top_window_edge``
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
     - ``adm_main`` (unit), ``top_size_change``, ``model_test``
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
     - ``adm_main`` (unit), ``top_jump_inflight``, ``model_test``
   * - C3
     - A read error arriving in the cycle in which the fetch chose its next
       burst let one more request out, and a queue reset kept a descriptor
       that admission had not started.
     - medium
     - An error beat blocks the next request in its own cycle, and a queue
       reset flushes every descriptor of which admission has taken no beat.
     - Formal jobs ``desc_fetch`` and ``desc_fetch_spec``, ``fetch_err``
       (unit)
   * - C4
     - L = 139 at 15 kHz (N = 4,096, M = 256), FDM 8, 8 streams, 4 roots of
       16 preambles. The bound with the old constants was C_end = 20,368,
       D_end = 20,804, R_end = 21,188 and BOUND = 25,284 with the default
       fabric allowance, so admission rejected every 15 kHz short format
       with ``BUDGET``. The inverse transform jobs already ran back to back,
       and the 4 clocks a job and the constants' margins existed only in the
       budget.
     - high
     - Every constant was brought to its measured worst case plus a stated
       margin, and the detector's start and pass interval became terms of
       their own (:doc:`timing`). The old bound counted the last pass as
       one correlator job after T_CL, which hid about M/4 + 36 clocks in the
       T_CL margin. The bound is now 23,876 at 15 kHz and 22,852 at 30 kHz.
     - ``top_lat_*`` (14 tests), ``top_latency_short``, ``adm_main``,
       ``ipr_corr_stage_chk`` in every top-level test
   * - C5
     - The detector's mask stage read back only the windows that had found a
       local maximum, and its noise divider was skipped when no bin was
       below the alpha level, so the record time followed the data. With
       equal clipped peaks on one preamble the best-peak compare read the
       stored finder one bit off and kept the wrong window's peak.
     - high
     - Every window's token is stored with a found flag and the mask reads
       all windows, the divider always runs, and the compare reads the right
       field. The rule that every stage's cycle count follows the descriptor
       alone is stated in :doc:`units/det`.
     - ``det_timing``, ``top_data_independence``
   * - C6
     - A profile with more windows than M/4 (L = 139, one root with 64
       preambles and two alias windows each) holds the detector for W + 4
       clocks a pass, while the bound assumed M/4 + 4, so the occasion could
       finish about 1,000 clocks after its bound.
     - high
     - The bound's pass interval follows the largest window count of any
       root of the descriptor (:doc:`timing`).
     - ``adm_main``, ``top_many_windows``

Review of the memory organization
---------------------------------

The memory organization (:doc:`memory`) was reviewed before it was built by
a reviewer who had no part in it and read only the requirements, the
specification and the plan.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Change
     - Covered by
   * - M1
     - The two-word wrapper kept a fetched row in a row register. Occasion A
       used context 0 with one root, so the root entry's row stayed held. A
       was released, descriptor B took context 0 with another root and its
       entry was written with no read in between, and B's first root request
       returned A's root.
     - high
     - A write into the held row, in the write buffer or to the array,
       updates the row register.
     - ``ram_pair_*`` (unit, with a scoreboard of every read against the
       last write), ``ipr_ram_pair_chk``
   * - M2
     - The detector's end maps stay on ``fakeregfile_128x64``, whose
       0.144 um pins are the ones that fault in routing.
     - medium
     - A layout of the detector decides them. If it does not route clean,
       the end maps need a one-port organization.
     - ``make pnr`` (``ipr_detector``): the six register files route clean
       and the unit is proved equal, and it misses hold at BC by 3.9 ps
       (:doc:`known_issues`).
   * - M3
     - The owner maps are 512 x 8, exactly 4,096 bits, which the wrapper
       rule keeps in registers, so the plan's 12 macros would have been
       49,152 flip-flops.
     - medium
     - A ``SHAPE`` given to the wrapper places the named macro at any size.
     - ``ram_tiles_macro``, ``det_rtl_macro``
   * - M4
     - The inverse transform stalls in mid-job and record generation stalls
       on write back-pressure, so reads of the two-word wrapper come in runs
       with gaps, which the plan's read rule forbade.
     - medium
     - Reads are ascending runs from an even address with gaps of any
       length. A reader that counts room for its data counts two reads in
       flight.
     - ``ram_pair_*``, ``corr_path_*``, ``rw_flow``
   * - M5
     - A slip mark of an old occasion drained in the clock in which its
       context was given to a new descriptor read the old header, matched
       the old window and marked the new occasion bad.
     - medium
     - A read in the clock of a write of the same context returns the new
       header, and the allocation clears the armed state that the mark
       needs.
     - ``ctx_lifecycle``, formal job ``ctx_table`` (``ctx_header_read``)
   * - M6
     - The preamble table's two extra read clocks were charged to T_DL,
       although the walk comes before the pass.
     - low
     - The walk's clocks are budgeted against the profile interval.
     - ``det_rate_pt3``, ``det_b2b_pt3``
   * - M7
     - The descriptor buffer kept two ``fakeregfile_128x64`` for area alone.
     - low
     - Kept as the one exception for area, because the unit routes clean
       with them. The reason is given in :doc:`memory`.
     - ``make pnr`` (``ipr_desc_fetch``, :doc:`units/pnr`)

Review of the one-port final profiles
-------------------------------------

The move of the final profiles from 32 ``fakeregfile_128x64`` to four
one-port banks of 512 x 128 with a one-word hold register (:doc:`memory`)
was reviewed before it was built by a reviewer who read only the
requirements, the specification and the plan. The reviewer also ran a
clock-by-clock model of the plan (``scripts/prof_hold_model.py``) with size
changes, transform pauses and resets, in which two injected faults were seen.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Change
     - Covered by
   * - P1
     - A buffer that let the read win and dropped the clashing write passed
       every proposed clash assertion, because only bank and row were
       shadowed.
     - medium
     - The profile checker keeps a 2,048-word data shadow, computes the bank
       and row of each write itself, and requires the macro write in that
       clock or the next.
     - ``combiner``, ``corr_path_*`` and their ``_macro`` runs
       (``a_write_lands``, ``a_read_data``)
   * - P2
     - A reader that stalls by repeating its address reads one bank in two
       consecutive clocks, so a held word cannot drain.
     - medium
     - Port rule: reads in consecutive clocks go to the next word or to
       word 0 of a new profile, and repeats are not allowed. Asserted.
     - ``corr_path_*`` (``a_read_order``)
   * - P3
     - Macro read data is valid only in the clock after the read, while the
       flip-flop model holds it, so a late consumer passes in RTL and fails
       on macros.
     - medium
     - The rule is stated for ``pb_rd_data``, and the path tests also run
       with the macro models.
     - ``combiner_macro``, ``corr_path_*_macro``
   * - P4
     - The plan's results table gave a wrong occupancy for two pairs of
       sizes.
     - low
     - Corrected from the script's output.
     - ``scripts/prof_bank_check.py``
   * - P5
     - The code of the profile size on ``fin_wr_log2n`` was not given.
     - low
     - Codes 0, 1 and 2 for log2n of 8, 10 and 11, and any other value is
       asserted against while a final word is written.
     - ``corr_path_sizes`` (``a_write_size``)
   * - P6
     - A hold compare against the bank of the request clock would meet the
       macro read of the previous request.
     - low
     - The compare uses the registered read bank ``read_sel_reg``.
     - ``corr_path_*`` (``a_held_bank_free``)
   * - P7
     - Reads at 2,048 and above were not defined.
     - low
     - ``pb_rd_addr`` is 12 bits and reads are asserted below 2,048.
     - ``corr_path_*`` (``a_read_range``)

Layout and timing changes
-------------------------

These cases were found in layout and tests this release and changed the
design without a separate review.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Change
     - Covered by
   * - L1
     - The router left hundreds to thousands of faults at the edge pins of
       the register-file macros where it reached a pin by a via from M5.
     - high
     - V4 is blocked over the pin edges of the ``fakeregfile`` macros.
     - ``make pnr`` (``ipr_desc_fetch``, ``ipr_prof_buf``, ``ipr_detector``)
   * - L2
     - If the spectrum store's write path had fewer request stages than its
       read path, a read one clock after a write of the same word would
       return the old word.
     - high
     - Writes and reads pass the same two request stages.
     - ``spec_store``, ``spec_store_pipe_macro``
   * - L3
     - The spectrum store and the CP window selected among their banks
       across the core in one clock and missed setup by up to 2,957 ps.
     - high
     - Registered bank commands and read data, with the read latency of
       the store at 5 clocks and 5 to 6 clocks more in the CP window.
     - ``make pnr`` (``ipr_spec_store``, ``ipr_cp_window``), ``top_lat_*``
   * - L4
     - A descriptor already late whose token then waited 2^31 samples saw
       the sign of its arm test turn back and was accepted.
     - medium
     - Admission holds a late verdict seen while the token waits.
     - ``adm_main``


Successive cancellation
-----------------------

The plan of successive cancellation was reviewed before design work by a
reviewer who had no part in it and read the requirements, the plan and the
specification of the built block (rows S1 to S5). The specification written
from the plan was reviewed again before it was built, by another reviewer
with no part in it (rows C1 to C10).

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Change
     - Covered by
   * - S1
     - L = 139 at 30 kHz, a UE 40 dB above the noise on the last bin of a
       window with a second path one bin later at -6 dB. After the main
       path was cancelled, the residual at the first bin of the next window
       was a local maximum 34 dB above the noise and was reported as the
       next preamble. A single path at 0.125 bin of delay error leaves a
       skirt with the same effect.
     - high
     - Cancelled peaks take part in the second search at their first-search
       bin and power: a peak in their main lobe or under their leakage mask
       is no detection (:doc:`arithmetic`, Second search).
     - ``top_sic_skirt``, ``det_sic``, ``model_sic_test``
   * - S2
     - L = 139 at 30 kHz, FDM 2, 8 streams, 4 roots, K = 4: a pass that
       subtracts one slot and estimates the next needs two root sequences at
       once, so the cancellation took at least 7,680 clocks against the
       plan's 5,184, and the second search's own tail was left out.
     - high
     - The second search runs through the bound's own chain after the whole
       cancellation phase, whose term counts the root generator, the store
       latency and each turnaround. The canceller keeps two sequences.
     - ``top_sic_latency_short``, ``top_sic_latency_long`` (stage checker),
       ``canc_latency``, ``adm_main``
   * - S3
     - The canceller forms the normalisation shift afresh from the smaller
       residual. A shift 2 higher lowered the second search's exponent by
       4, so a cancelled entry's first-search power read 12 dB low against
       the record's one exponent.
     - medium
     - Header word 7 carries the first search's exponent, which applies to
       word 6 and to every cancelled entry.
     - ``top_sic_shift``, ``model_sic_test``
   * - S4
     - L = 139, four roots, one preamble 40 dB up: its leakage lifts the
       other profiles' floors, so its power over the occasion's noise tends
       to 4L/3 = 22.7 dB, and with γ = 25 dB nothing was ever cancelled.
     - medium
     - γ is compared with the first-search noise of the preamble's own
       profile.
     - ``top_sic_gamma``, ``det_sic``, ``model_sic_test``
   * - S5
     - Back-to-back two-symbol occasions at 30 kHz, FDM 8, 8 streams, 4
       roots, K = 4, limit raised: occasion n + 3 started writing n + 1's
       store half about 3,800 clocks before n + 1's second search ended. The
       same backlog is reachable without cancellation.
     - medium
     - Admission assigns the halves and keeps their release times, and
       rejects with ``BUDGET`` an occasion whose half is released after its
       first spectrum word can arrive (:doc:`timing`, Spectrum store halves).
     - ``top_sic_store_halves``, ``adm_main``
   * - C1
     - The first term of the cancellation phase was not an upper bound for
       L = 571 and longer: a pass that writes needs each stream's one-port
       banks for its reads and its writes, and the first root beat comes
       24 + 5·n_L clocks after the request. L = 1151, FDM 2, one stream,
       K = 4 needed at least 5,279 clocks against 3,354.
     - high
     - T_X charges two streams' words for a writing pass, the first root
       beat and one stream's writes at the end.
     - ``canc_latency``, ``canc_sizes``, ``canc_fdm`` (checker bound),
       ``adm_main``, ``top_sic_latency_long``
   * - C2
     - With one sequence buffer, every stream's pass needs the other
       sequence again from the root generator, which takes 60 clocks a
       sequence at L = 139 against 36 words.
     - medium
     - The canceller keeps two sequences, each generated once per frequency
       occasion and slot.
     - ``canc_latency``
   * - C3
     - A strobe far off its period was taken to move the count, so the
       release times of the halves would no longer hold.
     - medium
     - None. The count runs on through realignments and only its labels
       change (:doc:`interface`, Sample streams and slot timing), so the
       release times stay valid.
     - No test with K above zero. ``top_strobe_off`` with K = 0
   * - C4
     - W_L named both the windows of the last root and the store words of
       an occasion and stream, which moves T_DL or T_X far off.
     - medium
     - The store words are W_S.
     - ``adm_main``, ``model_sic_test`` (worked numbers)
   * - C5
     - A skirt test added to the second search could lengthen the
       detector's pass and break C_D and T_DS, whose margins are thin.
     - medium
     - Every slot of the frequency occasion is tested in parallel inside the
       mask stages, with no added clock, and C_D, T_DS and T_DL hold for
       both searches.
     - ``det_sic`` (times equal to K = 0), ``top_sic_data_independence``
   * - C6
     - The selection key P_rep needs the record exponent of the frequency
       occasion, known only after its last profile.
     - medium
     - None to the rule. The detector ranks the entries as they leave after
       the last profile of the frequency occasion, where the exponent is
       known, keeping up to K places.
     - ``det_sic``, ``top_sic_random_1`` to ``_3``
   * - C7
     - "Found by its main window" was ambiguous for a peak moved to the
       next window, which can be an alias window.
     - low
     - The window that holds the peak after the move decides.
     - ``det_sic`` (moves between main and alias windows),
       ``model_sic_test``
   * - C8
     - The correlation path's chapter still let extraction choose its own
       half, which differs from admission's choice after an occasion closed
       by a time jump.
     - low
     - Extraction takes the half from the context.
     - ``sc_extract``, ``corr_path_sic``
   * - C9
     - A release time at minus infinity in a modular time register reads as
       the future after a long idle period.
     - low
     - Release times are held at the count like the other free times.
     - ``adm_main``
   * - C10
     - Text slips: the width of the γ product, a missing pointer to the
       worked numbers, the register header without the new fields, and an
       impossible position of 256·M.
     - low
     - Corrected.
     - Review of the text

Review of the stream realignment, the window tolerance and the port budgets
---------------------------------------------------------------------------

The realignment of the first slot after a reset and of a late first-of-slot
sample, the two-sample edge tolerance of the window assignment with its
backward move, and the port budgets of the units were reviewed after they
were built, by a reviewer who had no part in them. Rows R1 to R7 give the
cases raised.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Change
     - Covered by
   * - R1
     - A late slip realigned at slot start S5 left the slip unit's check
       round at S5 + 1, and so at S6 + 1 a slot later. An occasion whose
       window ends exactly at S6 was not marked by an early slip in slot 6.
     - high
     - After a late realignment the check round is taken as the slip round,
       so later checks fall on slot starts again.
     - ``bx_slip`` (occasions 43 and 44)
   * - R2
     - L = 139 with four preambles of N_cs = 34 leaves lags 34 to 36 in no
       window. An undelayed preamble with C_v = 102 has its highest bin
       there and is found by no window, and so for other N_cs at L = 139
       and L = 839.
     - high
     - A window takes its peak on an uncovered bin next to either of its
       edges (rows R8 and R9).
     - ``det_gap``, ``top_gap_shift``, model checks
   * - R3
     - A preamble delayed into the last two samples of its zone is reported
       as the next preamble with delay zero.
     - high
     - None. Within the delay tolerance such a preamble cannot be told apart
       from the next preamble undelayed, which must give a single peak at
       its own shift. The arithmetic chapter says so.
     - ``det_edge``, ``top_window_edge``
   * - R4
     - A stream that is already damaged at a slot start raises no slip,
       which the Slip row did not say.
     - medium
     - The row says that only a stream that is not damaged slips.
     - ``ing_first_slot``
   * - R5
     - An early first-of-slot sample held past a fill level of 28 is
       dropped, and the stream waits a slot, which the interface did not
       say.
     - medium
     - The Slip row says so.
     - ``ing_errors``
   * - R6
     - The Slip row named the wrong first-of-slot sample for the
       realignment after a missing one.
     - low
     - Corrected.
     - Review of the text
   * - R7
     - The count of per-port rows of the budget table in the layout chapter
       was two short.
     - low
     - Corrected.
     - Review of the text

Review of the peak on an uncovered bin
--------------------------------------

The first form of the change for R2, a window searched from the bin before
its first bin when that bin lies in no window, was reviewed before it was
built, by a reviewer who had no part in it, on an implementation of the
arithmetic chapter of its own over ideal profiles with and without noise.
It swept every unrestricted N_cs of 38.211 for L = 139 and L = 839 with
one clean preamble on each shift, and pairs of preambles 15 to 25 dB apart.
The rule was changed as rows R8 and R9 give before the design was changed.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Change
     - Covered by
   * - R8
     - With the bin before the first bin inside the search, the skirt of a
       strong preamble near the end of the previous zone can become the
       window's maximum, and a preamble 20 dB weaker in that window is lost
       (L = 139 at 30 kHz, N_cs = 46, strong C_v = 0 at 1,296.6 samples,
       weak C_v = 46 undelayed).
     - medium
     - The maximum is taken over the window's own bins, and the peak steps
       to the uncovered bin only when the maximum is on the first bin and
       the uncovered bin is not lower.
     - ``det_gap``, model checks
   * - R9
     - The end bin of a zone before uncovered lags is searched by no window,
       so a clean preamble a few samples before the end of its zone is
       missed or reported as another preamble (L = 139 at 30 kHz, N_cs = 19,
       C_v = 0 at 552.1 samples).
     - high
     - The peak also steps to an uncovered end bin when the maximum is on
       the window's last bin and the end bin is higher. A one-bin gap is
       split by the distance of the interpolated position to the two window
       edges.
     - ``det_gap``, ``det_gap_edges``, ``top_window_edge``, model checks
   * - R10
     - The text did not say that a backward move from the bin before the
       first bin needs overlapping windows.
     - low
     - Corrected.
     - Review of the text


Review of the local-maximum peak and the slip order
----------------------------------------------------

Two changes were reviewed before they were built, by a reviewer who had no
part in them, on an implementation of the arithmetic chapter of its own:
a window's peak taken as its highest local maximum (with the steps to an
uncovered bin kept as candidates), for a weaker preamble on the shift next
to a strong one with ``K`` = 0, and slips compared in the order of their
requests. The peak rule was swept over every unrestricted N_cs of 38.211 at
L = 139 (15 and 30 kHz) and L = 839 (1.25 and 5 kHz), with single
preambles at 19 delays on every shift, pairs 0 to 20 dB apart and random
sets of one to four preambles, about 80,000 profiles. The slip order was
checked over 30,002 legal sequences of late and early slips. The peak rule
was not built (rows R11 to R13). The slip order was built with the wording
of row R15.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Change
     - Covered by
   * - R11
     - The strong preamble's own peak bin lies on the last bin of the weaker
       preamble's window, becomes that window's peak and moves forward to
       the strong preamble's window, so the weaker preamble is lost under
       both rules (L = 139 at 30 kHz, N_cs = 34, C_v = 34 undelayed,
       C_v = 68 20 dB weaker at 390 to 440 samples, 20 of 20 seeds).
     - high
     - Rule not built. A window needs a candidate that stays besides one
       that moves, or candidates selected after assignment (listed in
       :doc:`known_issues`).
     - ``det_near_shift``, ``top_near_shift`` (known failures)
   * - R12
     - A sidelobe of the strong preamble inside the window outranks a
       preamble 15 dB or more weaker and is then removed by the leakage
       mask, so the window gives nothing under both rules (L = 139 at
       30 kHz, N_cs = 69, C_v = 0 undelayed, C_v = 69 15 dB weaker at 740
       to 980 samples, bin 253 with G = 0.0323).
     - high
     - Rule not built. The mask must be known when a window's candidates
       are ranked (listed in :doc:`known_issues`).
     - ``det_near_shift``, ``top_near_shift``, ``det_gap_near_far`` (known
       failures)
   * - R13
     - Where row R11 loses a strong preamble, its sidelobe in the next
       window is not masked and is reported as a preamble that was not sent
       under the local-maximum rule, where the present rule gives no peak
       (L = 139 at 30 kHz, N_cs = 2, C_v = 32 and 34 at equal power,
       C_v = 36 reported at 25.9 samples).
     - medium
     - Rule not built.
     - ``det_near_shift`` (known failure)
   * - R14
     - With N_cs = 0, a delay within 8 samples of the whole sequence is
       reported as delay 0, because a negative rel is clamped (L = 139 at
       30 kHz, 4,088 to 4,093 of 4,096 samples). Cyclically such a delay is
       3 to 8 samples from delay 0.
     - low
     - None. Listed in :doc:`known_issues`.
     - No test
   * - R15
     - The text did not say what a slip does whose lane comes in the clock
       in which its stream's request is compared. All eight streams late at
       round R and streams 0 to 5 early at R + 1 give stream 5 its early
       lane in the clock of its late compare, and the worst wait is then
       exactly eight clocks.
     - wording
     - Such a slip makes a new request, and the front-end chapter says so.
       The checker follows each request to its compare.
     - ``bx_slip``, ``top_slip_late_early``
