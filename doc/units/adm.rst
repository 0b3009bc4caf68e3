Admission
=========

``ipr_admission`` takes one descriptor at a time from the descriptor queue,
checks it, writes its tables into a free context while it streams in, and
ends it with exactly one order token. An accepted descriptor also gets its
context header and an arm queue entry. The unit contains two submodules:
``ipr_adm_timing`` decodes the mode and computes the occasion timing, and
``ipr_adm_bound`` computes the latency bound of :doc:`../timing`, holds
the committed schedule and assigns the spectrum store half.

Descriptor flow
---------------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Action
   * - ``IDLE``
     - Waits for beat 0. ``adm_idle`` is high only here.
   * - ``HEAD``
     - Takes beats 0 to 3 at full rate and keeps header words 0 to 10.
       The handshake of beat 2 starts the timing pipeline.
   * - ``GATE``
     - Holds beat 4 until a context is free. It also lets the descriptor
       pass without a context once the header verdict is known and is a
       reject, or once the arm point has passed. The header verdict uses the
       bound without the windows of the last root. The tag offered by the
       context table is latched here.
   * - ``TABLE``
     - Takes beats 4 to 43 and unpacks them into one table entry a cycle.
       Only the used entries (below ``NROOT`` or ``NPRE``) are checked and
       written, so a beat without used entries costs one cycle.
   * - ``DECIDE``
     - Waits for the last entry check and for the bound with the final
       window count, then pushes the token.

The root table and the preamble table are written speculatively at
``{tag, slot}`` of the latched free context. The context stays free until
``ctx_wr``, because only admission allocates, so a rejected descriptor leaves
it free with stale table contents. A descriptor that passed the gate without a
context writes nothing and can only end rejected. It keeps the verdict that
let it pass, because a time jump can move the ``ORDER`` reference back after
its tables went unwritten.

A descriptor with all 64 roots and 64 preambles takes about 145 cycles. A
descriptor with few entries takes the 44 beats plus the wait for the bound,
which ends no earlier than nine cycles after the last entry check.

Timing pipeline
---------------

``ipr_adm_timing`` has nine register stages with at most one 32-bit add in a
path, and its result is marked valid ten cycles after the start. The stages
recompute every cycle from header words that stay unchanged until
the next descriptor, and a shift register marks the result valid. The count,
SFN and frame sample are taken in the cycle of the start, so the frame
mapping of a descriptor belongs to one count. A time jump restarts the
pipeline one cycle after ``tm_jump`` when the header is loaded.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Mode table, l = L0 + NT·NDUR + 14·NSLOT, field checks (``K`` above 4
       among them), frame base
       (count minus frame sample), frame difference, NREP·NU, region
       compares of the eight bins, end of each frequency occasion
       (``BIN[f]`` + L_RA).
   * - 2
     - l·(N_u + N_CP) by shifts and adds, e(l), frame difference times 75,
       overlap compares of the 28 occasion pairs.
   * - 3
     - t_0, frame start, subframe offset (SUBFRAME·15·2^13), overlap
       verdict.
   * - 4
     - End of the repetitions t_0 + CP + NREP·NU, subframe start.
   * - 5
     - Prefix extension for the short formats, occasion start.
   * - 6 to 8
     - Prefix plus timing offset, ``seq_start``, ``last`` and ``arm``. Stage
       6 also forms the upper 12 bits of the occasion start plus and minus
       one.
   * - 9
     - ``ORDER`` end (last plus filter support plus one) and the verdicts.

Unused alias fields are not checked: ``ALIAS0`` is checked when ``NALIAS`` is
at least 1 and ``ALIAS1`` when it is 2.

Two frequency occasions f and g below 2^FDM_LOG2 overlap when each one starts
before the other one ends, that is when ``BIN[g]`` < ``BIN[f]`` + L_RA and
``BIN[f]`` < ``BIN[g]`` + L_RA. Occasions that touch (``BIN[g]`` =
``BIN[f]`` + L_RA) do not overlap. The compares use the full signed 16-bit
bins, so an overlap is reported as ``INVALID`` even when the bins also lie
outside the region. The bins of unused occasions are ignored. The overlap
verdict joins the field checks in stage 9 and does not change the latency of
the pipeline.

The prefix plus timing offset fits in 20 signed bits. Stage 7 therefore adds
only the low 20 bits to the occasion start and takes the upper 12 bits of
``seq_start`` from the start itself, its successor (carry with a positive
prefix) or its predecessor (no carry with a negative prefix).

Bound and schedule
------------------

``ipr_adm_bound`` starts when the timing result is valid and takes 16 cycles.
Times are kept in clocks modulo 2^34 on the scale of :doc:`../timing`, and a
later-of-two operation compares by the sign of the difference.

The detector terms of the bound depend on the preamble table, which arrives
after the header. Admission counts two window numbers while the entries pass
the check stage, and every used preamble entry adds 1 + ``NALIAS`` to them.
W_L counts the entries whose root slot equals ``NROOT`` - 1. W_max is the
largest count of one root slot. It is found from a running count that
restarts when the root slot changes, which is exact because the table check
rejects a table whose root slots decrease. Both counts are cleared at every
push, so they are zero while a descriptor waits in ``GATE``.

The bound pipeline takes the pass excess X = max(0, W_max + 12 - M/4) and
the start excess Y - X, which is 12 when X is positive, in one register,
multiplies X by ``NROOT`` in the next, and shifts the product by
``FDM_LOG2`` and adds Y - X in the third, which gives (P - 1)·X + Y. That
sum is added to the detector work and to the detector tail in stage 3, and the detector latency takes
W_max in place of W_L when X is positive. The counts therefore pass thirteen
registers up to ``over``. Because the bound never falls when a count grows,
a bound over the limit with partial counts is also over the limit with the
final ones, and the gate may use it. ``header_done`` marks the result over
the header after 16 cycles. The counts are final from the first cycle in
``DECIDE`` with no entry in the check stage, and ``done`` also requires them
to have been final for thirteen cycles. A time jump restarts the pipeline
but keeps the counts.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Bits
     - Content
   * - ``last_root_reg``
     - 7
     - ``NROOT`` - 1, in ``ipr_admission``.
   * - ``last_windows_reg``
     - 9
     - W_L counted so far, in ``ipr_admission``. It reaches 256 only for a
       table with ``NALIAS`` = 3, which is rejected ``INVALID``.
   * - ``root_windows_reg``
     - 9
     - Windows of the root slot of the latest entry, in ``ipr_admission``.
   * - ``most_windows_reg``
     - 9
     - W_max counted so far, in ``ipr_admission``.
   * - ``excess_reg``
     - 12
     - X.
   * - ``start_extra_reg``
     - 12
     - Y - X.
   * - ``pass_excess_reg``
     - 24
     - (P - 1)·X + Y, added to S_end.
   * - ``tail_windows_reg``
     - 9
     - W_max when X is positive, W_L otherwise.
   * - ``det_latency_reg``
     - 10
     - T_DL.
   * - ``settle_reg``
     - 13
     - Shift register of the final count flag.

The schedule registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Bits
     - Content
   * - ``fft_free_reg``
     - 34
     - End of the forward transform input of the last accepted occasion.
   * - ``fft_drain_reg``
     - 34
     - ``fft_free_reg`` plus T_FL of the same occasion's forward size, the
       earliest start of a job of another size.
   * - ``fft_size_reg``
     - 4
     - Log2 of the forward size of the last accepted occasion (N_prev), 13
       after reset.
   * - ``corr_free_reg``
     - 34
     - End of its correlator work.
   * - ``det_free_reg``
     - 34
     - End of its last detector pass (S_end), which is D_end minus the
       occasion's own T_DL.
   * - ``rec_free_reg``
     - 34
     - End of its records.
   * - ``rec_pend_reg``
     - 24
     - Writer time of the error records of descriptors rejected since, which
       saturates.

Stage 1 takes ``fft_free_reg`` when the occasion's forward size equals
``fft_size_reg`` and ``fft_drain_reg`` otherwise.

Every entry that falls behind four times the count is pulled up to it each
cycle, the release times of the store halves included. This cannot change a bound, because every term it is compared with
lies after the count, and it keeps every stored time within reach of the
modulo comparison. The schedule is kept through a time jump.

Cancellation terms
~~~~~~~~~~~~~~~~~~

With ``K`` above zero the detector end moves on by T_SEL + T_X, the second
correlator pass S·W after T_CS, the second detector tail, another T_DL and
T_MG. T_X depends on the header only and is formed in five registers beside
the other stage terms: the store words W_L and max(G_L, W_L) are looked up
from ``LCODE``, (S - 1)·W_L is a 9 by 4 bit product, the factor K + 1 a 13
by 4 bit product and F a shift. The window-dependent parts (the detector
tail and T_DL) are added into three offsets that are ready with
``scan_end_reg``, so ``det_end_reg`` takes its usual single add and the
counts still pass thirteen registers up to ``over``. With ``K`` = 0 the
offset is T_DL and every term is that of release 1.0.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Register
     - Bits
     - Content
   * - ``cancel_work_reg``
     - 24
     - T_SEL + T_X + T_CS.
   * - ``second_corr_reg``
     - 24
     - ``cancel_work_reg`` plus S·W.
   * - ``det_offset_reg``
     - 24
     - T_DL, or with ``K`` above zero the whole distance from S_end of the
       first search to D_end.
   * - ``second_corr_end_reg``
     - 34
     - C2_end, taken by ``corr_free_reg`` at a commit with ``K`` above zero.
   * - ``second_scan_end_reg``
     - 34
     - S2_end, taken by ``det_free_reg`` at a commit with ``K`` above zero.

Store halves
~~~~~~~~~~~~

The half is chosen in the first stage of the bound pipeline. An occasion
whose F·W_L exceeds 844 words takes both halves (``DOUBLE``) and carries
``HALF`` = 0. Any other occasion takes the half in ``next_half_reg``. A commit
of a one-half occasion flips ``next_half_reg``, a commit of a two-half
occasion clears it, and reset (which a soft reset drives through
``core_rst_n``) clears it. Rejected descriptors leave it and the release
times unchanged.

``first_write_reg`` holds E + N/4 and is compared with the release time of
every half the occasion takes by the sign of the 34-bit difference. A late
half sets ``half_late_reg``, which joins the limit compare in ``over``, so
the rejection is ``BUDGET`` and is known with the header verdict. At a commit
the halves taken get C_end, or C2_end with ``K`` above zero.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Register
     - Bits
     - Content
   * - ``rel_free_reg[0]``, ``rel_free_reg[1]``
     - 34
     - Release time of each half, cleared by reset and then held at the
       count, which stands for minus infinity.
   * - ``next_half_reg``
     - 1
     - Half of the next one-half occasion.
   * - ``store_half``, ``store_double``
     - 1
     - Half and two-half flag of the occasion in the pipeline, written into
       the context header as ``HALF`` and ``DOUBLE``.
   * - ``half_late_reg``
     - 1
     - A half that the occasion takes is released after E + N/4.

Late and order verdicts
-----------------------

The ``LATE`` and ``ORDER`` verdicts are registered every cycle from the
current count (``arm - 64 - tm_count`` negative, ``tm_locked`` low or a frame
difference of 512 or more) and from the ``ORDER`` reference. The decision
therefore uses the count of the cycle before the push. While a descriptor
waits for token or arm queue space the verdict is re-evaluated, so an
occasion whose arm point passes meanwhile is rejected ``LATE``. No token is
pushed in the cycle of a jump or the cycle after it.

The ``ORDER`` reference is the end (last kept sample plus filter support plus
one) of the last accepted occasion. A time jump cancels the occasions still
in the arm queue, while the armed ones keep taking samples, so the reference
is then replaced by the end of the latest armed occasion. Admission learns
which occasion armed from the arm queue itself. Every entry leaves that queue
as exactly one ``arm_fire`` or ``cancel_valid`` pulse, in the order of
acceptance, so a 16-entry queue of ends in admission is written at each arm
entry and read at each of these pulses. The end read at an ``arm_fire`` is
kept as the armed end. The arm queue only fires an entry at least three
cycles after it was written, and ``arm_fire`` never comes in the cycle of
``tm_jump``, so the armed end is complete when the jump takes it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Content
   * - ``order_end_reg``, ``order_valid_reg``
     - ``ORDER`` reference, taken at an accept or from the armed end at
       ``tm_jump``.
   * - ``armed_end_reg``, ``armed_valid_reg``
     - End of the latest armed occasion, taken at ``arm_fire``.
   * - ``end_mem``, ``end_wr_reg``, ``end_rd_reg``
     - Ends of the occasions in the arm queue, 16 entries of 32 bits.

Both references are compared with the count by the sign of a 32-bit
difference, so each one is dropped (its valid bit cleared) in the cycle after
the count passes it. A passed reference cannot reject an occasion that is not
``LATE``, so this gives the same verdicts as holding the reference at the
count. A reference left from before an idle period of 2^31 samples (17.5 s)
or more therefore never rejects the next descriptor.

The arm point of a descriptor is fixed when its timing is computed and is
compared with the live count for ``LATE``. Once the decision is ready, a
``LATE`` verdict seen while the token waits for ``tok_ready`` is held in
``late_wait_reg`` until the push, and a time jump clears it. Without it, a
token that waited more than 2^31 samples (17.5 s) would see the sign of the
difference turn back and could be accepted. The admission bench runs the
count on by more than 2^31 samples during such a wait and expects ``LATE``
from the reference model at the count where the arm point had passed.

Outputs
-------

``tok_valid`` is raised only in a cycle in which ``tok_ready`` is high, and an
accepted token also needs ``arm_ready``. Token and arm entry therefore move in
the same cycle, and the sinks must drive ready without waiting for valid.
``ctx_wr``, ``ctx_hdr``, ``ev_accept`` and ``ev_reject`` follow one cycle
after the push. The header carries ``K`` from descriptor word 0 and the
store half. ``BOUND`` in the context holds 1,048,575 when the bound does
not fit in 20 bits. ``LSYM`` is zero in the token when the reason is
``INVALID``. ``soft_stop`` holds ``desc_ready`` low and stops the push.

Verification
------------

The unit test (``adm_main``, ``adm_seed7``, ``adm_seed3`` and ``adm_seed11``
in ``dv/lists/adm.list``) drives descriptors with random gaps into the unit
with a behavioural context table, token sink and arm queue. The arm queue
model holds 16 entries, offers ready at random while it has space, fires an
entry in the first cycle of its arm count, cancels every entry at a time jump
and cancels an entry whose arm count has passed. While it is full the count
skips to eight samples before its head, which only shortens the wait.
Time jumps are raised in the first cycle of a count, as the slot timer
raises them. A C reference written from
:doc:`../interface` and :doc:`../timing` computes every verdict, time and
bound over DPI, and the testbench compares every token, arm entry, context
header and table entry with it. The testbench also checks that each table is
written in slot order from slot 0 with all used entries or none, and that
``rt_flush`` and ``pt_flush`` come alone in the clock after the last write of
an odd count and in no other clock. The reference also checks itself against the
worked numbers of :doc:`../timing`. The checker ``ipr_adm_chk`` covers the
descriptor handshake, one token per descriptor, tokens and arm entries, and
the context write. The checker ``ipr_adm_windows_chk`` covers the window
count, which is zero while idle, stays unchanged once final and has been
final for eight cycles at every push. The checker ``ipr_adm_sched_chk``
covers the drain time, which lies 0 to 2,120 clocks after ``fft_free_reg``,
the stored size, and the store halves: the two-half flag against the list of
:doc:`../timing` (L_RA = 571 and 839 with FDM 8, 1151 with FDM 4 and 8), the
alternation and its restart, and the release time written at each
commit. The checker ``ipr_adm_order_chk`` covers the queue of
ends (no overflow, no read while empty, never ``arm_fire`` with
``cancel_valid`` or ``tm_jump``) and keeps every valid reference less than
2^30 samples ahead of the count or dropped one cycle after it falls behind.

The directed cases are every long and short format at its spacings, C0 at
30 kHz on l = 14, configurations 76 and 149, A2 at 15 kHz on l = 4, B4 on
l = 0, every ``INVALID`` and ``REGION`` variant, late and unlocked cases, an
``ORDER`` overlap, the budget cases of :doc:`../timing`, a wait for contexts
with an occasion that turns late meanwhile, and a time jump. A random mix with
back pressure and a negative timing offset follows. A size change right
after an 8,192-point occasion is sent alone, after a rejected descriptor,
across a time jump and across a reset. At that spacing the drain has passed
before E + T_FE, and every variant must carry the bound 9,723. A long
occasion that a time jump cancels before it arms is then followed by a short
occasion at the same count, which must be accepted with its transform start
set by the drain of the cancelled occasion.

The worked numbers of :doc:`../timing` are checked as directed cases with
token and arm queues always ready, so the push follows the table as early
as possible. The short target (22,852) and the long target (27,116) are sent
with the default limits and with a limit one below their bound, which must
give ``BUDGET``. The two decimation 1 cases (40,580 and 76,164) are sent with
the default limits, which must give ``BUDGET``, and with a limit equal to
their bound. Every accepted case must carry its worked value in ``BOUND``.
The short target is then sent with 1, 16 and 64 preambles on
the last root and 0, 1 and 2 alias windows each, while the other roots keep
random alias windows. Every case must have W_L and W_max in the reference
equal to the counts of the built table, and a bound of
22,852 + 3·(W_T - 16) + 31·X + Y, with W_T, X and Y as in :doc:`../timing`.
With 64 preambles on the last root that
is 23,392 without alias windows, and the cases with one and two alias
windows (25,632 and 27,872) must give ``BUDGET``. Further cases have no
preamble on the last root (bound 22,804), a single root with 64 preambles of
one alias window each (W_max = 128, bound 11,536) or two (W_max = 192, bound
12,240), two roots with 180 windows on the first and 4 on the last (bound
17,148), and a time jump while a descriptor with W_L = 64 waits for the
token queue (bound 23,392).

The reference also computes the cancellation terms and the store halves from
:doc:`../timing`. For ``K`` = 1 to 4 five descriptors are sent: the long
target (format 0, FDM 1, 8 streams, 8 roots), L_RA = 139 at 30 kHz with
FDM 2, 8 streams and 4 roots, L_RA = 571 with FDM 4, L_RA = 1151 with FDM 2
and the short target. Each is then sent again with the same tables and the
limit of its class at its reference bound, which must be accepted with that
bound, and one below, which must give ``BUDGET``. The first two must be
accepted under the default limits. With ``K`` = 4 the reference gives 53,693
for the long target (C2_end = E + 48,505) and 18,724 for the L_RA = 139 case
with 16 windows on the last root, the worked numbers of :doc:`../timing`. ``K`` = 5, 6 and 7 must give
``INVALID``, and a random mutation sets ``K`` above 4 as well.

The half sequence is checked from a reset: one-half occasions at 30 kHz,
two-half occasions (L_RA = 1151 with FDM 4, format 0 with FDM 8), an
``INVALID`` descriptor in between, a second reset and a soft reset (intake
stopped, then reset). The testbench tracks the expected half by the rule of
:doc:`../timing`. Last, fourteen back-to-back two-symbol occasions at 30 kHz
with FDM 8, 8 streams, 4 roots and ``K`` = 4 are sent with the limit raised
to 1,048,575. The correlator falls behind, and every occasion whose half is
released after E + N/4 must give ``BUDGET`` while all others are accepted.
With every seed of the list the fifth, ninth and thirteenth are rejected.

The overlap cases then place the frequency occasions in a row in shuffled
order, with the unused bins set onto occasion 0. For FDM 1, 2, 4 and 8 and
every L_RA a row of touching occasions must be accepted, except FDM 8 at L_RA
571 and 1,151, whose rows are wider than the region and must end ``REGION``.
For FDM 2, 4 and 8 and every L_RA a row in which one pair shares exactly one
bin must end ``INVALID``. Sixty rows with random gaps, one-bin overlaps, partial
overlaps and coinciding occasions follow. The last cases use timing offsets of
-2^17 and 2^17 - 1, and the test fails unless at least one accepted
``seq_start`` borrowed from the upper 12 bits and one carried into them.

Two cases cover the ``ORDER`` reference. In the first, a long occasion at
1.25 kHz is accepted and a C0 occasion two subframes later is accepted
behind it. A time jump comes 100 samples after the long occasion has armed,
so the C0 occasion is cancelled. A C0 descriptor whose arm point is the last
sample of the long occasion's window must then end ``ORDER``, and one whose
arm point is the end of that window must be accepted. The timing offset
places both arm points exactly, and the latency limits are raised so that
the bound does not decide. In the second case an occasion is accepted and
the count then advances by 10·2^28 samples in steps of 2^28, after which a
new occasion must be accepted. Both cases fail on the previous design,
which dropped the reference at a jump and kept it without limit otherwise.
