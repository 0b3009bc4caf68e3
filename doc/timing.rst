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
time a unit may take at most, and each holds a margin over the plain cost of
the work that is noted in the table. ``N`` is the forward transform size and
``M`` the inverse transform size of the mode (the FFT and IFFT columns of the
mode table).

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Name
     - Value (clocks)
     - Meaning
   * - ``T_FE``
     - 768 for decimation 1 and 2, 4,608 for decimation 3 and 12
     - Front end: from E to the cycle in which the last kept sample of the
       last stream has been summed into the input ring. The plain cost is
       the 64-clock consumption delay plus the filter support (128 or 1,024
       samples, 4 clocks each), which leaves 192 or 448 clocks for the
       mixer, filter and ring pipelines.
   * - ``J``
     - N/4 + 16
     - Forward transform job: the transform input is busy for N/4 beats and
       at most 16 clocks of gap per job.
   * - ``T_FL``
     - N/4 + 128
     - Forward transform latency: from the last input beat of a job to the
       last output beat of the same job. The core takes a job of another
       size only after the previous job has left it, so T_FL of the previous
       size also bounds the time from the last input beat of a job to the
       first input beat of a job of another size. The plain cost of both is
       N/4 + 64.
   * - ``C``
     - M/4 + 4
     - Correlator job, one per stream, frequency occasion and root: M/4
       beats of the inverse transform and at most 4 clocks of overhead.
   * - ``T_CL``
     - M/4 + 128
     - Inverse transform and combiner latency: from the last input beat of a
       correlator job to the last word of its profile in the profile buffer.
   * - ``C`` (detector)
     - M/4 + 4
     - Detector scan of one profile: one pass over the M/4 profile words and
       at most 4 clocks of overhead. The scan rate equals the correlator
       job rate, so the detector keeps pace with the profiles.
   * - ``T_DL``
     - 128 + 3·W_L
     - Detector latency: from the end of the scan of the last profile to
       ``dr_occ_done``. The window decisions, the leakage mask and the result
       pass of the last profile take about three clocks for each of its
       windows, one after the other, and overlap the scan of the following
       profile otherwise.
   * - ``T_REC``
     - 48
     - Report writer time for one record: 34 beats and the writer's own
       overhead, up to the B response of a fabric without latency or back
       pressure.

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
   * - ``W``
     - Correlator work for one stream, F·R·C.
   * - ``W_L``
     - Windows of the last root: the number of preambles p below ``NPRE``
       whose root slot is ``NROOT`` - 1, each counted 1 + ``NALIAS`` times.

Formula
-------

With the committed schedule ``fft_free``, ``N_prev``, ``corr_free``,
``det_free``, ``rec_free`` and ``rec_pend`` (see `Schedule`_), the bound of
an occasion is computed as follows:

    A = max(E + T_FE, fft_free) if N = N_prev

    A = max(E + T_FE, fft_free + T_FL(N_prev)) if N differs from N_prev

    C_end = max(corr_free + S·W, A + T_FL + J + W + (S - 1)·max(J, W))

    D_end = max(det_free + W, C_end + T_CL + C) + T_DL

    R_end = max(D_end, rec_free + rec_pend, E + rec_pend) + F·T_REC

    BOUND = R_end - E + FABRIC_ALLOW

T_FL(N_prev) is N_prev/4 + 128, and J, T_FL, C and T_CL without an argument
belong to the occasion's own sizes. The forward transform takes the S
streams of the occasion one job after the other from A on, so the spectrum of
the k-th stream (k = 0 to S - 1) is complete at A + (k + 1)·J + T_FL. The
correlator works on the k-th stream only after that spectrum is complete and
after its work on the previous stream (or the previous occasion), so its end
is the maximum over the chain. The closed form of ``C_end`` is that maximum.
Profiles become final one correlator job apart during the pass over the last
stream, and the detector scans them at the same rate, so it ends one scan
after the last profile unless it is still busy with earlier work. The records
follow the detector, the previous accepted occasion's records and the error
records of the descriptors rejected since then.

When the transform size changes, the first job also waits until the last job
of the previous occasion has left the core, which is at most N_prev/4 + 64
clocks after ``fft_free``. A job of the same size enters a busy core only a
whole number of jobs after the previous one. That case needs no term,
because ``ORDER`` keeps the last kept sample of an occasion at least 6,720
clocks after the drain of the previous occasion when both have the same size.

``BUDGET`` is decided on the exact value of ``BOUND``. The context field
``BOUND`` is 20 bits wide and holds 1,048,575 for larger values, which can
only occur for an occasion that is rejected anyway.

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
       ``det_free`` = D_end - T_DL, ``rec_free`` = R_end, ``rec_pend`` = 0.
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

Worked numbers
--------------

The short and long targets start from an empty schedule with the default
fabric allowance of 4,096 clocks, so A = E + T_FE.

Short target: L_RA = 139 at 30 kHz (decimation 2, N = 2048, M = 256), FDM 8,
8 streams, 4 roots with 16 preambles each. J = 528, T_FL = 640, C = 68,
W = 2,176 (the 256 inverse transforms take 16,384 clocks of the correlator),
W_L = 16, T_DL = 176.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Term
     - Value (clocks after E)
   * - A
     - 768
   * - C_end
     - 768 + 640 + 528 + 2,176 + 7·2,176 = 19,344
   * - D_end
     - 19,344 + 192 + 68 + 176 = 19,780
   * - R_end
     - 19,780 + 8·48 = 20,164
   * - BOUND
     - 24,260, below ``LIMIT_SHORT`` = 24,576, accepted

Long target: format 0 (1.25 kHz, decimation 12, N = 8192, M = 1024), FDM 1,
8 streams, 8 roots with 8 preambles each. J = 2,064, T_FL = 2,176, C = 260,
W = 2,080, W_L = 8, T_DL = 152.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Term
     - Value (clocks after E)
   * - A
     - 4,608
   * - C_end
     - 4,608 + 2,176 + 2,064 + 2,080 + 7·2,080 = 25,488
   * - D_end
     - 25,488 + 384 + 260 + 152 = 26,284
   * - R_end
     - 26,284 + 48 = 26,332
   * - BOUND
     - 30,428, below ``LIMIT_LONG`` = 73,728, accepted

Size change: the first occasion is format 0 as in the long target but with
one root and one preamble (W = 260, W_L = 1). It starts from an empty
schedule at E0 and leaves ``fft_free`` = E0 + 21,120 and ``corr_free`` =
E0 + 23,556. It is followed at E1 = E0 + 21,504, the earliest that ``ORDER``
allows with one repetition of NU = 4,096, by an occasion with L_RA = 139 at
30 kHz (decimation 2, N = 2048, M = 256), FDM 1, 8 streams and one root with
one preamble (J = 528, T_FL = 640, C = 68, W = 68, W_L = 1). The drain term
E0 + 21,120 + 2,176 = E1 + 1,792 sets A.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Term
     - Value (clocks after E1)
   * - A
     - 1,792, against 768 without the size change
   * - C_end
     - 1,792 + 640 + 528 + 68 + 7·528 = 6,724
   * - D_end
     - 6,724 + 192 + 68 + 131 = 7,115
   * - R_end
     - 7,115 + 48 = 7,163
   * - BOUND
     - 11,259

Under the default limits the following cases with 8 streams and 4 roots of
16 preambles are
rejected with ``BUDGET``. At decimation 2 the same cases occupy more bins than
the region allows and are rejected with ``REGION`` first.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Case
     - W
     - BOUND
     - Limit
   * - L_RA = 571, 30 kHz, FDM 4, decimation 1
     - 4,160
     - 41,348
     - 24,576
   * - L_RA = 1151, 15 kHz, FDM 4, decimation 1
     - 8,256
     - 76,676
     - 24,576

Without the region check the decimation 2 variants give 40,324 and 74,628.
