Front end
=========

The front end turns eight jittered sample streams into time-aligned rounds,
keeps the block's sample count, arms occasions at their arm points, and
mixes and decimates the streams of the armed occasion. It consists of
``ipr_stream_ingest``, ``ipr_slot_timer`` and ``ipr_band_extract``. The
arithmetic of band extraction is given in the band extraction section of
:doc:`../arithmetic`.

Time base
---------

A round lasts four clocks and consumes one sample of every stream. The
count advances by one every round, wraps at 2^32 and runs on through every
realignment. Its labels (SFN, slot, sample and the frame position
slot·61,440 + sample) are set by each strobe. Time comparisons in the arm
queue take the difference of two counts as a signed 32-bit number.

A strobe sampled in clock S announces the slot whose sample 0 is consumed in
the round that starts at clock S + 64. That round carries the labels of the
strobe's SFN and slot with sample 0, and ``tm_strobe`` is asserted in its
first clock. The first strobe after reset locks the counter. Without a
strobe the counter runs on and advances slot and SFN by itself.

A strobe that arrives other than 245,760 clocks after the previous one, or
whose SFN and slot are not the successors of the previous strobe's, asserts
``tm_jump`` in the same clock as ``tm_strobe``. An off-period strobe also
asserts ``ev_strobe_err`` and deasserts ``tm_locked`` from the strobe until
the new alignment starts. A new alignment never shortens a round. The round
that would otherwise be cut is stretched to between five and seven clocks,
with ``tm_phase`` held at 3, and the ingest still issues exactly four
lanes for it.

Arm queue
---------

The queue holds sixteen entries. ``arm_ready`` is low only when it is full.
The head's arm time is compared with the count of the next round, and
``arm_fire`` is asserted in the first clock of the round whose count equals
it. A head whose arm time has already passed is cancelled with reason
``LATE``. The lateness check takes three clocks after the head changes, so
one late entry is cancelled per round. At a time jump every entry present,
including one pushed in the jump clock, is cancelled with reason
``TIMEJUMP`` at one entry per clock, and nothing fires meanwhile.

Stream ingest
-------------

Every stream has a 32-entry buffer in a RAM wrapper, with the first-of-slot
flags kept in registers. A flag is cleared when its sample leaves the
buffer. ``s_axis_rx_tready`` is the reset itself, so a sample in the first
clock after reset is taken. The fill level is checked in the first clock of
every round, before that round's read.

.. list-table::
   :header-rows: 1

   * - State
     - At a round
     - Otherwise
   * - Good
     - Fill below 4 or above 28 is a gap or overflow (``ev_stream_err``).
       A head whose first-of-slot flag disagrees with sample 0 is a slip
       (``ev_slip``). Otherwise the head is read.
     - A write to a full buffer is an overflow. Leaves for flush while
       unlocked.
   * - Flush
     - Damaged.
     - Heads without the first-of-slot flag are discarded, one a clock,
       until a flagged one is at the head.
   * - Sync
     - At sample 0 the flagged head is checked as in the good state.
       Otherwise damaged.
     - If the fill rises above 28 the held sample is dropped and the stream
       returns to flush.

An early first-of-slot sample reaches the head at a round other than
sample 0. The stream slips there and holds the sample in the sync state
until sample 0, which realigns the stream at it. A late one is still behind
the head at sample 0. The stream slips at that round, drops the samples
ahead of the oldest flagged one and consumes the flagged one as sample 0
in the same round. The lane of that round is damaged, and the stream is
good from the next round on. If no flagged sample is held at sample 0, the
stream goes to flush and stays damaged until it is realigned at its next
first-of-slot sample.

The oldest flagged sample is searched from the read pointer one clock
before every round, over the flags held in that clock. A sample written in
the same clock is checked from a register of its own and is taken only if
no older one is flagged. The result is valid at the round because a good
stream reads only at rounds.

While ``tm_locked`` is low no round is checked and no event is raised. A
good stream goes to flush, and flush and sync run as they do between
rounds, so a flagged head is held and dropped only when the fill exceeds
28. The first round with ``tm_locked`` high is sample 0 of the slot that
the strobe announced, and a stream in sync is checked there as in the good
state. The announced slot is therefore received in full after a reset,
after the release of a soft reset and after a strobe off its period, also
when the streams ran long before the strobe.

Damaged samples reach the lanes with ``ing_bad`` set and zero data. Events
come only from the good state and from the check of a held flag at sample
0, never from flush.

The read issued in the first clock of a round returns in the next. Lanes
for stream pairs 0 to 3 leave in the four following clocks, so phase p of
the round that starts in clock c appears in clock c + 2 + p.

Band extraction
---------------

The context header is read in the clock after ``arm_fire`` and held as the
pending occasion. It takes effect on the lanes whose ``ing_time`` equals its
arm time, which are the lanes of the round that ``arm_fire`` marked. The
oscillator phase is kept once per round and shared by the eight streams.

All streams are filtered whatever the mask. Each filter is a polyphase
transposed FIR shared by the streams in time. Per lane it has one
multiplier per accumulator and component, and one register set of
accumulators for each of the four stream pairs, so that one sample per lane
and clock is accepted.

.. list-table::
   :header-rows: 1

   * - Filter
     - Accumulators per stream and component
     - Multipliers
   * - Mixer
     - none
     - 8
   * - ``d3``
     - 30
     - 120
   * - ``hbs``
     - 10
     - 40
   * - ``hb``
     - 34
     - 136

Every mode reaches the output twelve clocks after the mixer. The bypass,
the decimation 2 path into ``hb`` and the decimation 3 output are delayed
to match the decimation 12 chain. This keeps the data of consecutive
occasions in count order inside every filter, so a new occasion can arm one
sample after the previous window ends even when the modes differ. The mode
and the arm marker travel with the samples, and each filter reloads its
branch counter on the first input after the arm marker.

Latency
~~~~~~~

A kept output leaves 20 clocks after the lane that carries its last input
sample. Counted from the nominal cycle of that sample, the latency is
86 + p clocks, where p is the stream pair and the last input sample of
output i is S + D·i + G (G as in the arithmetic section).

.. list-table::
   :header-rows: 1

   * - Decimation
     - G (input samples)
     - From nominal cycle of sample S + D·i to output i (clocks)
   * - 1
     - 0
     - 86 + p
   * - 2
     - 33
     - 218 + p
   * - 3
     - 44
     - 262 + p
   * - 12
     - 269
     - 1,162 + p

Damage
~~~~~~

From the arm round the rounds of the occasion's window are counted, so a
time jump inside the window does not end it early. A damaged sample of a
masked stream in the window asserts ``bad_set`` once. ``bx_idle`` is high
when no header is pending, no window is open, no kept output is still to
leave and no slip mark is waiting.

Slips
~~~~~

A slip is reported after the damage it stands for, so band extraction keeps
the windows of the occasions it has armed and marks them when the slip
arrives, including windows that closed before it. The rule uses three
rounds of the count:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Round
     - Meaning
   * - A, E
     - First and last round of the occasion's window. A is the arm round and
       E is the last kept sample plus the filter support, which are the
       rounds watched by the damage check.
   * - C
     - Check round of stream s: sample 0 of the last slot whose first-of-slot
       check the stream passed. For an early slip it is the start of the
       current slot, for a late one the start of the previous slot.
   * - T
     - Slip round, the round whose first clock comes one clock before the
       ``ing_slip`` pulse of stream s (the pulse of ``ev_slip``).

An occasion is marked bad when its mask includes s, A ≤ T and E ≥ C. Both
ends of the interval [C, T] are included. Counts are compared as signed
32-bit differences.

C is found from the lanes alone. The first good round after a damaged one
is taken as a check round, and C then advances by 61,440 rounds at every
slot start that the stream passes good. A stream's lanes turn good at a
first-of-slot check, or in the round after a late slip that realigns the
stream. A late slip is recognized as a slip taken in a round that is
exactly 61,440 rounds after C while the previous round was good. When the
next round is good, the slip round becomes C and that round counts as the
first after it, so the following checks fall on slot starts again. An early
slip in the round before a slot start is one round short of that count and
is not taken for a late one.

Until the next slot start C is then the slot start of the late slip,
although the stream did not pass that check. This changes no mark. A window
that arms no later than the late slip and ends inside its interval is
marked by the late slip itself, and a window that arms after the late slip
also ends after it. Should a slip arrive for a stream whose previous round
was damaged, C is taken as T. This happens for an early slip in the round
after a late one.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - State
     - Entries
     - Content
   * - Stream checks
     - 8
     - C, rounds since C, lane good in the previous round, late slip in the
       previous round.
   * - Slips
     - 8
     - T, the start of the interval and a request flag, set by the stream's
       own lane of round T.
   * - Request order
     - 8
     - Stream numbers of the waiting requests, oldest first, and their count.
   * - Windows
     - 16, by tag
     - Mask, A, E, open flag and age. Written at the arm round, E at the
       close of the window.
   * - Pending marks
     - 16
     - One bit per tag.

The start of the interval (C, or T after a damaged round) is taken at the
lane of round T, because C moves at the next round after a late slip and
a slip can wait longer than that for its compare. A stream that slips again
while its previous slip still waits, such as an early slip in the round
after a late one, keeps one request with the new T and the older start.
Its new interval starts between the older start and the round after the
previous T, so the one compare marks the same windows as two would.

Slips are compared in the order of their requests, one stream a clock, with
all sixteen windows in parallel, and the matches are set in the pending
mask. A request that a new slip joins keeps its place, and of two requests
made in one clock the lower stream goes first. A slip whose lane comes in
the clock in which its stream's request is compared makes a new request.
At most eight requests wait, one a stream, so a request has at most seven
ahead of it however the slips of the other streams follow each other.

Pending tags are drained lowest first, one a clock. The tag's header is read back
through ``ctx_rd_tag``, and the mark is issued on ``bad_set`` in the next
clock if the header's arm time still equals A. A context that was freed and
taken by a new descriptor holds another arm time, so its mark is dropped.
The header read of an arm has the port first and a damage mark has
``bad_set`` first. A mark that loses ``bad_set`` returns to the pending mask.
A window whose tag arms again is replaced, and its pending mark is dropped in
the same clock.

Every slip is compared within eight clocks of its lane, and every pending
mark leaves within 48 clocks. A mark has an effect only if it reaches the
context table before the report writer takes the occasion's status, because
the writer reads the bad flag once.

A closed window is dropped at the third tick of a 65,536-round counter after
it closed, at least 131,072 rounds after E. No interval reaches back that far
because C is at most 61,440 rounds before T, and the kept times stay well
inside the signed range of a difference.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``bx_modes``
     - Every mode bit-exact against the C model of the arithmetic section,
       with random oscillator words, random masks and full-scale and clipped
       input, and a tone sweep per mode measuring passband gain (±0.1 dB)
       and alias rejection (60 dB).
   * - ``bx_damage``
     - Damaged samples of masked and unmasked streams inside the window.
   * - ``bx_slip``
     - Slips of one, two and all eight streams over twenty slots, early and
       late, against windows that end at C or one round before it, open or
       closed windows, windows that arm one or two rounds after T, masks
       without the slipped stream, and contexts taken by a new descriptor
       before the slip or in the clock of the match. Late slips realigned at
       T, one followed by an early slip in the next round and one by a second
       late slip a slot later, with windows that end at the next C. An early
       slip one round before a slot start, with a window that ends one round
       before the next C. Late slips of all eight streams at one slot start,
       once alone and once followed by early slips of streams 0, 1, 4 and 5
       in the next round, with windows of streams 7 and 4 that end at C,
       between C and T or one round before C. Late slips of streams 6 and 7,
       whose lanes come in the last clock of a round, followed by early slips
       in the next round. Late slips of all eight streams followed by early
       slips of streams 0 to 5, which slip early again in the round after the
       next slot start beside late slips of streams 6 and 7, and late slips
       of all eight followed by early slips of all eight. Marks are also made
       to wait for a damage mark and for an arm's header read. Every
       occasion's outcome is compared with the rule computed from the
       schedule.
   * - ``tm_jump``
     - Lock, strobes on and off period, an SFN jump, free running, and arm,
       late and time-jump cancel sequences.
   * - ``ing_errors``
     - Skewed and jittered streams across five slots with a gap, an
       overflow and a slip in mid-slot, a first-of-slot flag one sample
       late, reset in mid-traffic and a sample in the first clock after
       reset.
   * - ``ing_first_slot``
     - Sample 0 of the first slot after a reset from 32 clocks early to 32
       late, streams running for two slots or 2,000 samples before the
       strobe, a reset 100 clocks before a strobe and a strobe 6,000 clocks
       early. Every locked round must be good, every unlocked one damaged,
       no event may occur and the fill may not exceed 29 while unlocked.
   * - ``ing_late_slip``
     - First-of-slot samples 1 to 12 places late, one written in the clock
       before the round, beside a missing flag, a flag written in the
       round's first clock and an early flag. Lanes and slip rounds are
       compared with the stream plan.
