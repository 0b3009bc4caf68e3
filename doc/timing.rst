Latency bound
=============

Admission computes for every occasion an upper bound of the time from the
nominal cycle of its last kept sample to the B response of its last record.
The bound is built from the descriptor, the values taken at admission and a
schedule that admission commits for every accepted occasion. The schedule
holds the times at which the forward transform, the correlator, the detector
and the report writer become free. An occasion whose bound exceeds the limit
of its class (``LIMIT_SHORT`` or ``LIMIT_LONG``) is rejected with reason
``BUDGET``. The bound of an accepted occasion is kept in the context
(``BOUND``), and every record of the occasion must have its B response within
``BOUND`` clocks of the nominal cycle of the occasion's last kept sample.

Time base
---------

Times are counted in clocks on a scale on which the nominal cycle of the
sample with count ``c`` is ``4c``. Sample ``c`` is consumed in the round that
starts at ``4c + 64``. The occasion's last kept sample ``LAST`` (see
:doc:`interface`, Occasion timing) gives the origin

    E = 4·LAST

and the bound is a difference of two times on this scale, so the origin of
the count cancels.

Pipeline constants
------------------

The constants below are limits that the units must meet. Each one is the
measured worst case of its unit plus the margin given in the table. ``N`` is
the forward transform size and ``M`` the inverse transform size of the mode
(the FFT and IFFT columns of the mode table). The figures marked top level
were taken over the top-level tests of ``make test`` by the stage checker
``ipr_corr_stage_chk``, which prints them as ``MEASURE`` lines and fails a
test when T_FE, T_FL, T_CS or T_CL exceeds its limit.

.. list-table::
   :header-rows: 1
   :widths: 12 16 52 20

   * - Name
     - Value (clocks)
     - Meaning
     - Measured, margin
   * - ``T_FE``
     - 192 for decimation 1 and 2, 1,152 for decimation 3 and 12
     - Front end: from E to the first input beat of the occasion's first
       forward job, when the transform core is free. It covers the filter
       support, the window and the input ring.
     - 41, 170 and 1,071 for decimation 1, 2 and 12 (top level, with the
       registered ring banks). Decimation 3 measured 204 before them and was
       not exercised since. Margin 22 over decimation 2 and 81 over
       decimation 12.
   * - ``J``
     - N/4 + 16
     - Forward transform job: the transform input is busy for N/4 beats and
       at most 16 clocks of gap per job.
     - N/4, no gap (top level).
   * - ``T_FL``
     - N/4 + 72
     - Forward transform latency: from the last input beat of a job to the
       last output beat of the same job. The core takes a job of another
       size only after the previous job has left it, so T_FL of the previous
       size also bounds the time from the last input beat of a job to the
       first input beat of a job of another size.
     - N/4 + 64 (``fft_core_*`` and top level). Margin 8.
   * - ``T_CS``
     - 112
     - Correlator start: from the last output beat of a stream's forward
       job to the first input beat of the correlator's first inverse job on
       that spectrum, when the correlator waits for it. It covers the
       announcement, the header read, the first root inversion and the read
       and multiply pipeline.
     - 87, 97 and 102 for M = 256, 1,024 and 2,048 (top level), with the
       store's read latency of five clocks. Margin 10.
   * - ``C``
     - M/4
     - Correlator job, one per stream, frequency occasion and root. The
       jobs of an occasion enter the inverse transform back to back.
     - M/4 (``correlator_latency``, ``corr_path_core_latency`` and top
       level).
   * - ``T_CL``
     - M/4 + 72
     - Inverse transform and combiner latency: from the last input beat of
       a correlator job on the last stream to the announcement of its final
       profile (``pf_valid``), while the detector takes every profile when it
       is announced. A profile that waits behind one the detector holds is
       covered by the excess terms X and Y instead.
     - M/4 + 65 (``corr_path_core_latency`` and top level). Margin 7.
   * - ``C_D``
     - M/4 + 4 + X
     - Detector pass interval: the time from the end of one pass to the end
       of the next while the detector has profiles waiting. A profile of n
       windows holds the preparation and the window stage for about n + 4
       clocks when n exceeds M/4. Near n = M/4 the preparation, the pass and
       the window stage of three profiles in turn make one interval of each
       three n + 16.
     - M/4 + 2 (``det_rate``). Margin 2. n + 4 with n = 96 to 192 at
       M = 256, margin 12. n + 16 with 64 windows, margin 0. 190 and 100
       clocks with roots of 4 and 180 and of 2 and 90 windows, margin 6
       (``det_margins``).
   * - ``T_DS``
     - M/2 + 32 + Y
     - Detector start: from the announcement of a profile to the end of its
       pass (``pf_done``) when the detector is idle, or when the previous
       pass ends too soon after the announcement to hide the preparation.
       The preparation grows by one clock for every window of the profile.
     - M/2 + 19 with 64 windows and M = 256 (top level). M/4 + n + 19 with
       n = 192 and M = 256. Margin 3 with 41 windows, 5 with 53, 9 with 64
       and 20 or more from 96 windows on, 30 with roots of 4 and 180 windows
       and 13 with roots of 2 and 90 (``det_margins``).
   * - ``T_DL``
     - 104 + 3·W_T
     - Detector latency: from the end of the pass of the last profile to
       ``dr_occ_done``. The window decisions, the leakage mask and the result
       pass of the last profile take about three clocks for each of its
       windows. When X is positive, the stages of the earlier profiles may
       still hold the last one back, so the largest root counts.
     - 96 with W_L of 1 to 8, 99 with 13, 105 with 16 and 245 with 64
       (``det_rtl``, ``det_latency`` and top level), 506 with 192 windows on
       every profile (``det_timing``). Margin 8 or more.
   * - ``T_REC``
     - 48
     - Report writer time for one record: 34 beats and the writer's own
       overhead, up to the B response of a fabric without latency or back
       pressure.
     -

Descriptor quantities
---------------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Symbol
     - Value
   * - ``S``
     - Number of streams in ``SMASK`` (1 to 8).
   * - ``F``
     - Number of frequency occasions, 2^``FDM_LOG2``.
   * - ``R``
     - ``NROOT``.
   * - ``P``
     - Profiles of one stream, F·R.
   * - ``W``
     - Correlator work for one stream, P·C.
   * - ``W_L``
     - Windows of the last root: the number of preambles p below ``NPRE``
       whose root slot is ``NROOT`` - 1, each counted 1 + ``NALIAS`` times.
   * - ``W_max``
     - Windows of the root with the most, counted as for W_L.
   * - ``X``
     - Detector pass excess, max(0, W_max + 12 - M/4). It is zero for every
       table with at most M/4 - 12 windows on each root.
   * - ``Y``
     - Detector start excess, max(0, W_max + 24 - M/4).
   * - ``W_T``
     - W_max when X is positive, W_L otherwise.

Formula
-------

With the committed schedule ``fft_free``, ``N_prev``, ``corr_free``,
``det_free``, ``rec_free`` and ``rec_pend`` (see `Schedule`_), the bound of
an occasion is computed as follows:

    A = max(E + T_FE, fft_free) if N = N_prev

    A = max(E + T_FE, fft_free + T_FL(N_prev)) if N differs from N_prev

    C_end = max(corr_free + S·W, A + T_FL + T_CS + J + W + (S - 1)·max(J, W))

    S_end = max(det_free + P·C_D, C_end + T_CL + T_DS + (P - 1)·(C_D - C))

    D_end = S_end + T_DL

    R_end = max(D_end, rec_free + rec_pend, E + rec_pend) + F·T_REC

    BOUND = R_end - E + FABRIC_ALLOW

T_FL(N_prev) is N_prev/4 + 72, and J, T_FL, C, T_CL, C_D and T_DS without
an argument belong to the occasion's own sizes. The forward transform takes
the S streams of the occasion one job after the other from A on, so the
spectrum of the k-th stream (k = 0 to S - 1) is complete at
A + (k + 1)·J + T_FL. The correlator starts on the k-th stream T_CS after
that spectrum is complete, or right after its work on the previous stream
(or the previous occasion) when that ends later, because it issues the next
profiles while the current ones are still in flight. Its end is the maximum
over the chain, and the closed form of ``C_end`` is that maximum.

Profiles become final one correlator job apart during the pass over the last
stream, the last one T_CL after ``C_end``. The detector ends a pass T_DS
after the announcement when it is idle and C_D after its previous pass
otherwise. C_D is at least C, so the last pass ends at most
(P - 1)·(C_D - C) later than the pace of the correlator would allow, or
P·C_D after the detector became free, which gives ``S_end``. The records
follow the detector, the previous accepted occasion's records and the error
records of the descriptors rejected since then.

The detector passes every M/4 + 2 clocks while every profile has at most
M/4 windows, and every n + 4 clocks for a profile of n windows above
that. C_D takes the
largest root of the table for every profile. S_end therefore grows by
(P - 1)·X + Y on both sides of its maximum. Only L_RA = 139, where
M/4 = 64, admits a root with more windows than M/4 - 24, because a table
holds at most 64 preambles of three windows each.

When the transform size changes, the first job also waits until the last job
of the previous occasion has left the core, which is at most N_prev/4 + 64
clocks after ``fft_free``. A job of the same size enters a busy core only a
whole number of jobs after the previous one. That case needs no term,
because ``ORDER`` keeps the last kept sample of an occasion at least 6,720
clocks after the drain of the previous occasion when both have the same size.

``BUDGET`` is decided on the exact value of ``BOUND``. The context field
``BOUND`` is 20 bits wide and holds 1,048,575 for larger values, which can
only occur for an occasion that is rejected anyway.

Successive cancellation
~~~~~~~~~~~~~~~~~~~~~~~

With ``K`` above zero the chain above is the first search, and its
``D_end`` is written D1_end. Selection, the cancellation phase and the second
search follow, and the second search runs through the same chain of
constants:

    X_end = D1_end + T_SEL + T_X

    T_X = T_RG + F·(G' + (S - 1)·W_S + T_XG)
          + F·K·(G' + (max(S, 2) - 1)·W_S + T_XG) + W_S + T_XE,
    G' = max(G_L, W_S)

    C2_end = X_end + T_CS + S·W

    S2_end = C2_end + T_CL + T_DS + (P - 1)·(C_D - C)

    D_end = S2_end + T_DL + T_MG

and ``R_end`` and ``BOUND`` follow from this ``D_end`` as above. W_S is
ceil(L/4) + 1, the store words of one (frequency occasion, stream), G_L is
max(ceil(L/4), 20 + 5·n_L), the root generator's time for one sequence, and
T_RG = 24 + 5·n_L the time from a root request to its first beat
(:doc:`units/det`, Root generator). The canceller makes K + 1 passes for
each frequency occasion, each over the S streams: pass t subtracts slot t
(from t = 1) and estimates slot t + 1 (up to t = K - 1). A pass that writes
reads and writes every word of a stream on the stream's one-port banks, so
with one stream it takes two words' time a word, and with more streams the
writes of one stream go beside the reads of the next, leaving one stream's
writes after the last pass. The canceller keeps two sequences in a buffer,
so each root is generated once per frequency occasion and slot. The second search
finds every spectrum in the store, so its correlator work is S·W without
waiting for the forward transform, and the detector is free because the
first search of the same occasion was its last work.

.. list-table::
   :header-rows: 1
   :widths: 12 16 52 20

   * - Name
     - Value (clocks)
     - Meaning
     - Measured, margin
   * - ``T_SEL``
     - 48
     - Selection: from the end of the first search's last result (the time
       D1_end bounds) to the last selection slot of the occasion at the
       canceller.
     - 32 (``det_sic``). Margin 16.
   * - ``T_XG``
     - 40
     - Canceller gap of one pass: the root sequence's first beat, the store's
       read latency and the turnaround of the estimate before the pass that
       uses it.
     - T_X as a whole: least margin 126 clocks without generator stalls
       (``canc_sizes``, L = 571, FDM 1, K = 1), 246 and 686 in
       ``top_sic_latency_long`` and ``top_sic_latency_short``.
   * - ``T_XE``
     - 64
     - Canceller end: from the last pass to the announcement of the last
       normalisation shift and the end of the last write.
     - Within T_X, as above.
   * - ``T_MG``
     - 16
     - Merge of the first-search entries into the records.
     - 0 (``det_sic``: the second search ends as many clocks after its last
       pass as a search with ``K`` = 0). Margin 16.

On accept the schedule takes ``corr_free`` = C2_end and ``det_free`` =
S2_end.

Format 0, FDM 1, 8 streams, 8 roots, ``K`` = 4 (W_S = 211, G_L = 210,
T_RG = 74): D1_end = 22,972 as in the long target below, T_X = 74 + 1,728 +
4·1,728 + 211 + 64 = 8,989, X_end = 32,009, C2_end = 32,009 + 112 + 16,384 =
48,505, S2_end = 48,505 + 328 + 544 + 28 = 49,405, D_end = 49,549,
R_end = 49,597 and ``BOUND`` = 53,693 against 73,728.

L_RA = 139 at 30 kHz, FDM 2, 8 streams, 4 roots of 16 preambles, ``K`` = 4
(W_S = 36, G_L = 60, T_RG = 64, P = 8, W = 512): C_end = 192 + 584 + 112 +
528 + 512 + 7·528 = 5,624, S_end = 5,624 + 136 + 160 + 7·4 = 5,948,
D1_end = 6,100, T_X = 64 + 2·352 + 8·352 + 36 + 64 = 3,684,
X_end = 9,832, C2_end = 9,832 + 112 + 4,096 = 14,040, S2_end = 14,040 + 136
+ 160 + 28 = 14,364, D_end = 14,532, R_end = 14,628 and ``BOUND`` = 18,724
against 24,576.

Spectrum store halves
~~~~~~~~~~~~~~~~~~~~~

Admission assigns each accepted occasion its store half. An occasion whose
F·W_L exceeds 844 words takes both halves (L_RA = 571 and 839 with FDM 8,
L_RA = 1151 with FDM 4). The others alternate between the halves in
acceptance order, starting with half 0 after reset, after a soft reset and
after a two-half occasion. The schedule holds the release time of each half,
``rel_free[0]`` and ``rel_free[1]``, at minus infinity after reset and soft
reset, and each is held at the count once the count passes it, like the
other free times. The count runs on through realignments, so the release
times stay valid across a strobe off its period. An occasion is rejected with
``BUDGET`` when a half that it takes has

    rel_free[h] > E + N/4

because its first spectrum word can be written as early as N/4 clocks after
E. On accept, every half that the occasion takes gets ``rel_free[h]`` =
C_end with ``K`` = 0 and C2_end with ``K`` above zero, the end of its last
correlator job. A rejected occasion changes neither the halves nor their
release times. The release times bound the store's own release, which
follows the last read of the occasion, so no spectrum word is written into a
half that is still read, also when a raised limit lets occasions queue
behind the correlator.

Schedule
--------

The schedule starts empty at reset and at a soft reset, with ``fft_free``,
``corr_free``, ``det_free`` and ``rec_free`` at minus infinity, ``rec_pend``
at zero and ``N_prev`` unset. A soft reset empties the transform core as
well. While ``N_prev`` is unset, ``fft_free`` is at minus infinity and A is
E + T_FE for either size. The schedule changes only when admission decides on
a descriptor.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Decision
     - Update
   * - Accept
     - ``fft_free`` = A + S·J, ``N_prev`` = N, ``corr_free`` = C_end,
       ``det_free`` = S_end, ``rec_free`` = R_end, ``rec_pend`` = 0, with
       C2_end and S2_end in place of C_end and S_end for ``K`` above zero,
       and the release times of the occasion's store halves.
   * - Reject
     - ``rec_pend`` = ``rec_pend`` + F·T_REC. The error records of a
       rejected descriptor are written in token order, so they delay the
       next accepted occasion's records.

The term E + rec_pend in ``R_end`` holds because a rejected descriptor's
token is pushed before the next accepted occasion's arm point, and so before
its E. Many rejected descriptors between two accepted ones make the bound of
the second pessimistic.

A time jump sets the ``ORDER`` reference to the end of the latest armed
occasion and keeps the schedule, ``N_prev`` included, because the count runs
on through a jump and the occasions in flight keep their resources. The
schedule of the occasions cancelled at the jump stays as well, which can
only make a later bound larger. Occasions cancelled at the jump never reach the
transform, but the bound of a later occasion still covers the drain after
every size change among the occasions that do run, because ``fft_free`` never
decreases from one accepted occasion to the next. A strobe off its period
moves the count by less than a slot. The bound is not guaranteed for
occasions in flight at that moment, which are marked bad anyway, nor for the
next occasion admitted after it.

The bound holds when the fabric delays the records of an occasion by at most
the fabric allowance in total. The allowance is not carried into the
schedule, so a fabric that is slower than that can delay later occasions past
their bound as well.

Independence of the data
------------------------

The time from the nominal cycle of an occasion's last kept sample to the B
response of each of its records depends only on the descriptors admitted
since reset, the values taken at admission and the response times of the
fabric, never on the sample values. A step whose length could follow the
data (local maxima, bins above the noise-exclusion level, detections,
saturated values) always takes its worst-case number of cycles.
``top_data_independence``, ``top_data_independence_wide`` and
``top_data_independence_long`` each run one descriptor sequence on noise, on
strong preambles with multipath and on clipped input, and require every
record's time to be the same in the three runs. Together the sequences hold
every format and every row of the mode table.

Worked numbers
--------------

The short and long targets start from an empty schedule with the default
fabric allowance of 4,096 clocks, so A = E + T_FE. The bound depends on the
format only through the decimation and the two transform sizes, so every
short format with L_RA = 139 at one subcarrier spacing (A1 to C2) has the
same bound. The two spacings differ in N.

Short target at 30 kHz: L_RA = 139 (decimation 2, N = 2048, M = 256), FDM 8,
8 streams, 4 roots with 16 preambles each. J = 528, T_FL = 584,
T_CS = 112, C = 64, P = 32, W = 2,048 (the 256 inverse transforms take
16,384 clocks of the correlator), T_CL = 136, C_D = 68, T_DS = 160,
W_L = 16, T_DL = 152.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Term
     - Value (clocks after E)
   * - A
     - 192
   * - C_end
     - 192 + 584 + 112 + 528 + 2,048 + 7·2,048 = 17,800
   * - S_end
     - 17,800 + 136 + 160 + 31·4 = 18,220
   * - D_end
     - 18,220 + 152 = 18,372
   * - R_end
     - 18,372 + 8·48 = 18,756
   * - BOUND
     - 22,852, which is 1,724 below ``LIMIT_SHORT`` = 24,576, accepted

Short target at 15 kHz: the same occasion with N = 4096 (decimation 2,
M = 256). J = 1,040 and T_FL = 1,096, the other values as above.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Term
     - Value (clocks after E)
   * - A
     - 192
   * - C_end
     - 192 + 1,096 + 112 + 1,040 + 2,048 + 7·2,048 = 18,824
   * - S_end
     - 18,824 + 136 + 160 + 31·4 = 19,244
   * - D_end
     - 19,244 + 152 = 19,396
   * - R_end
     - 19,396 + 8·48 = 19,780
   * - BOUND
     - 23,876, which is 700 below ``LIMIT_SHORT``, accepted

Long target: format 0 (1.25 kHz, decimation 12, N = 8192, M = 1024), FDM 1,
8 streams, 8 roots with 8 preambles each. J = 2,064, T_FL = 2,120,
T_CS = 112, C = 256, P = 8, W = 2,048, T_CL = 328, C_D = 260, T_DS = 544,
W_L = 8, T_DL = 128.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Term
     - Value (clocks after E)
   * - A
     - 1,152
   * - C_end
     - 1,152 + 2,120 + 112 + 2,064 + 2,048 + 7·2,064 = 21,944
   * - S_end
     - 21,944 + 328 + 544 + 7·4 = 22,844
   * - D_end
     - 22,844 + 128 = 22,972
   * - R_end
     - 22,972 + 48 = 23,020
   * - BOUND
     - 27,116, below ``LIMIT_LONG`` = 73,728, accepted

Size change: the first occasion is format 0 as in the long target but with
one root and one preamble (W = 256, W_L = 1). It starts from an empty
schedule at E0 and leaves ``fft_free`` = E0 + 17,664 and ``corr_free`` =
E0 + 20,152, so the core has drained at E0 + 19,784. An occasion with
L_RA = 139 at 30 kHz (decimation 2, N = 2048, M = 256), FDM 1, 8 streams
and one root with one preamble (J = 528, T_FL = 584, C = 64, W = 64,
W_L = 1, T_DL = 107) follows at E1 = E0 + 21,504, the earliest that
``ORDER`` allows with one repetition of NU = 4,096. The drain lies before
E1 + T_FE, so A = 192 and the bound is 9,723, as without the size change.
The drain term sets A only when E1 comes earlier, which ``ORDER`` permits
only after a time jump has cancelled the first occasion. At E1 = E0 + 18,000
the drain is E1 + 1,784:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Term
     - Value (clocks after E1)
   * - A
     - 1,784, against 192 without the size change
   * - C_end
     - 1,784 + 584 + 112 + 528 + 64 + 7·528 = 6,768
   * - S_end
     - 6,768 + 136 + 160 = 7,064
   * - D_end
     - 7,064 + 107 = 7,171
   * - R_end
     - 7,171 + 48 = 7,219
   * - BOUND
     - 11,315, against 9,723 without the size change

Many windows: the short target at 30 kHz with one root of 64 preambles and
two alias windows each, so W_max = W_L = 192, X = 140, Y = 152, P = 8 and
W = 512. C_D = 208, T_DS = 312 and T_DL = 680.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Term
     - Value (clocks after E)
   * - A
     - 192
   * - C_end
     - 192 + 584 + 112 + 528 + 512 + 7·528 = 5,624
   * - S_end
     - 5,624 + 136 + 312 + 7·144 = 7,080
   * - D_end
     - 7,080 + 680 = 7,760
   * - R_end
     - 7,760 + 8·48 = 8,144
   * - BOUND
     - 12,240, against 11,108 without the excess terms, accepted

``top_many_windows`` runs this occasion with a fabric allowance of 64 clocks,
together with a table of 138 windows on the first of two roots and 18 on
the last (bound 16,350 with the default allowance) and an occasion at
L_RA = 839 with 192 windows on one root, where X is zero.

Under the default limits the following cases with 8 streams and 4 roots of
16 preambles are rejected with ``BUDGET``. At decimation 2 the same cases
occupy more bins than the region allows and are rejected with ``REGION``
first.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Case
     - W
     - BOUND
     - Limit
   * - L_RA = 571, 30 kHz, FDM 4, decimation 1
     - 4,096
     - 40,580
     - 24,576
   * - L_RA = 1151, 15 kHz, FDM 4, decimation 1
     - 8,192
     - 76,164
     - 24,576

Without the region check the decimation 2 variants give 39,556 and 74,116.
