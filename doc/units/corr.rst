Correlation path
================

``ipr_corr_path`` takes the forward transform of every (occasion, stream),
keeps the bins of each frequency occasion in the spectrum store, correlates
them with every root sequence through the inverse transform, and sums the
power delay profiles of the streams into the profile buffer, from which the
detector reads them. Its arithmetic is given in the correlation path section
of :doc:`../arithmetic`.

::

  fout ─► ipr_sc_extract ─► ipr_spec_store ─► ipr_correlator ─► ipr_fft_core ─► ipr_combiner ─► ipr_prof_buf ─► pb_rd
               │ shifts, exponent     ▲             │  ▲ rg_*       (inverse)          │ pf_*          ▲ pf_done
               └──────────────────────┼─────────────┘  │                               └──────────────┘
                                      └─ half release ─┘

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``ipr_sc_extract``
     - Selects the kept bins of every frequency occasion, writes them into
       the store, finds the normalisation shift of each (occasion, stream)
       and announces each complete stream.
   * - ``ipr_spec_store``
     - 64 one-port banks of 844 words of 36 bits (I and Q of one bin).
   * - ``ipr_corr_seq``
     - Occasion entries, loop nest, root requests and the read queue of
       issued profiles.
   * - ``ipr_corr_read``
     - Root beats, store reads and realignment, product queue.
   * - ``ipr_correlator``
     - Job queue, transform feeder and the inverse ``ipr_fft_core``, with
       the two units above.
   * - ``ipr_corr_cmul``
     - Normalisation and conjugate multiply, four elements a cycle.
   * - ``ipr_combiner``
     - Power, exponent alignment, running sums, final profiles,
       first-pass sum and announcements.
   * - ``ipr_prof_buf``
     - Running-sum array and final-profile array (each 2,048 words of four
       u32 bins, one read and one write port), storage claims.
   * - ``ipr_rg_share``
     - Root generator requests of the correlator and the canceller, placed
       in ``ipr_top`` beside ``ipr_corr_path``.

Subcarrier extraction
---------------------

A forward beat carries bin ``q·N/4 + k'`` in lane q. The context header is
read by ``fout_tag`` and returns one cycle later, so the beat is delayed by
one stage to meet it. Each lane's bin is turned into a signed offset and
compared with the range ``BIN[f]`` to ``BIN[f] + L - 1`` of all eight
frequency occasions. A lane is kept by the lowest occasion that contains it.
Frequency occasions of one descriptor must not overlap, which admission does
not check.

The OR of the one's complement magnitudes of the kept words is collected per
frequency occasion during the job, and the shift of every occasion is formed
after the last beat. The announcement (``sx_*``) carries the tag, the stream,
the store half, the eight shifts and ``fout_exp``. It is raised four cycles
after the last beat, when the last write has been issued.

The store half of an occasion is assigned by admission and read from the
context with the other fields (``IPR_HS_HALF``, ``IPR_HS_DOUBLE``). An
occasion whose region is larger than one half takes both (see below).

Spectrum store
--------------

The store has two halves. Each half holds, for each of the eight streams, four
sub-banks of 844 words. Element n of frequency occasion f sits at bin
``b = (BIN[f] + n) mod N``. With ``c = BIN[f] mod 4`` and
``W_L = ceil(L/4) + 1`` words per occasion:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - Stream bank
     - The job's stream.
   * - Sub-bank
     - ``(b + floor(b / (N/4))) mod 4``
   * - Word
     - ``f'·W_L + floor((c + n) / 4)``
   * - Half
     - The occasion's half, or ``f >= F/2`` for a two-half occasion.

f' is f, or f mod F/2 for a two-half occasion. A word thus holds four
consecutive bins of one aligned group (``4a`` to ``4a + 3``), each in its own
sub-bank. Every sub-bank is one ``fakeram7_2048x39`` macro, 64 in all
(:doc:`../memory`).

.. list-table:: Words per stream
   :header-rows: 1

   * - L
     - W_L
     - Largest F in one half
     - Two halves
   * - 139
     - 36
     - 8
     - never
   * - 571
     - 144
     - 4
     - F = 8
   * - 839
     - 211
     - 4
     - F = 8
   * - 1151
     - 289
     - 2
     - F = 4

Both access patterns are free of bank conflicts:

- A forward beat has four bins ``q·N/4 + k'`` of one stream. N/4 is a multiple
  of four, so the sub-bank is ``(k' + q) mod 4``, a different one for each
  lane, whatever occasion keeps the lane.
- A correlator read fetches one word, the aligned group ``4a`` to ``4a + 3``.
  An aligned group never crosses a quarter (N/4 is a multiple of four), so
  the four bins have the same quarter and four different residues mod 4.
- Writes of stream s and reads of the same half and stream never meet. The
  correlator reads a stream only after its announcement, and a half is
  rewritten only after the correlator has released it. The bound checker
  asserts both.
- The canceller writes only the half of the occasion between its searches,
  and the extraction writes only another half (see `Canceller ports`_).

The half is released (``rel_*``) seven cycles after the last read of the
occasion's final profile is issued, when the data of that read have left the
store. The forward transform has no back-pressure, so the
latency budget must keep a new occasion's data from reaching a half that has
not been released. The extraction does not stall or drop data. An overrun
would overwrite the spectrum in use, and the checker flags it.

The store is pipelined for its layout, in which the 64 macros fill most of
the unit. A group holds the four banks of one half and one sub-bank, with the
registers of its bank and group stages placed next to them.

.. list-table:: Store stages
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Registers
   * - Port
     - Every write and read input.
   * - Bank
     - Enable, write enable and address of each bank, write data of each
       group. A write wins over a read of the same bank, which the checker
       forbids.
   * - Group
     - The word of the one bank of the group that was read, or zero.
   * - Output
     - ``rd_data``, the word of the one group of each sub-bank that was read.
       It holds its value until the next read returns.

The canceller has a second write port (``cx_wr_*``) with one enable, address
and word a sub-bank, all of one half and stream. Its requests take the same
two stages as the extraction's. A group has one write data register, so a
canceller write that meets an extraction write in the same group (half,
sub-bank and block of four streams) is dropped and the extraction write is
done. The schedule keeps the two in different halves, and the store's
checker flags a write of each in one group or one bank.

Writes and reads take the same two request stages, so every bank sees the
accesses in port order. A read issued in the cycle after a write of its word
returns the new word. Read data are on ``rd_data`` five cycles after the read
is on the ports. A reset drops the requests in flight.

Correlator
----------

Loop nest
~~~~~~~~~

Profile j = f·R + r of an occasion is processed in groups of
``G = 8192/M`` profiles (32, 8 or 4). Inside a group the streams of the mask
run in increasing order, and for each stream the profiles of the group run
in increasing j. A profile is issued when:

- the spectrum of its stream has been announced,
- the read queue and the root request queue have room,
- on the last stream of the mask, its final storage is free (see
  `Profile buffer`_).

Issue pushes a descriptor into the two-entry read queue and a request (tag,
root slot, length code) into the two-entry root request queue. Root requests
therefore run up to three profiles ahead of the reads, and root beats wait in
an eight-beat queue.

Reads and products
~~~~~~~~~~~~~~~~~~

For each profile the read engine reads ``W_L`` words, aligned groups
``floor(BIN[f]/4)`` onwards, one a cycle. From the second word on, each read
also takes one root beat and produces one product beat (elements 4b to
4b + 3), so a read waits for a root beat and for a free place in the 16-beat
product queue, counted by a credit counter. The data returns five cycles after
the store sees the read (see `Spectrum store`_). The 16 credits cover the
read and multiply pipeline, so the reads still run at one a cycle.

.. list-table:: Read pipeline
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - a0
     - Read issued, root beat taken.
   * - a1 to a5
     - Store port, bank, group and output stages.
   * - a6
     - Sub-bank rotation undone by the quarter, realignment by ``BIN[f] mod 4``
       with the previous word, elements at or beyond L set to zero.
   * - p3
     - Normalisation shift, rounding by two bits, saturation to 16 bits.
   * - p4, p5
     - Four 16 x 16 products per element, then the sum and difference.
   * - p6, p7
     - Rounding by 14 bits, saturation to 18 bits, into the product queue.

Transform jobs
~~~~~~~~~~~~~~

The feeder takes one job descriptor at a time and sends M/4 beats to
``ipr_fft_core`` with ``in_inverse`` set: the first ``ceil(L/4)`` from the
product queue, the rest zero. Its next job starts in the cycle after the last
beat is taken. The job carries, in ``in_meta``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [21]
     - Pass, 1 for the second search (``pf_pass``)
   * - [20:17]
     - Tag
   * - [16:14]
     - Frequency occasion
   * - [13:8]
     - Root slot
   * - [7:3]
     - Slot in the group
   * - [2]
     - First stream of the mask
   * - [1]
     - Last stream of the mask
   * - [0]
     - Last profile of the occasion (``pf_last``)

Second search
~~~~~~~~~~~~~

The sequencer reads ``K`` from the header (``IPR_HC_K``). With ``K`` = 0 an
occasion runs as described above. With ``K`` above zero the loop nest is
the first search (pass bit 0), and the read of its last profile raises
``cf_valid`` with the tag instead of the half release, seven clocks after
the read is issued. The sequencer then waits. Each ``cx_sh_valid`` replaces
the shift of one (frequency occasion, stream) of the waiting occasion, and
the stream exponent is kept. After ``cx_done_valid`` with the occasion's tag
the whole loop nest runs again with the pass bit set. Every spectrum is
already announced, so profiles are issued without waiting for the forward
transform. The half is released after the last read of the second search,
and the next occasion's first search starts only after the second search
has issued its last profile.

The normalisation shifts an element left by the shift in 18 bits before the
rounding, as in the first search. A shift above the one formed from the
stored words (17 less the bit length of their magnitudes) would overflow, so
the canceller must send exactly the shift of the residual, as its
arithmetic requires.

Per-profile timing
~~~~~~~~~~~~~~~~~~

The reads of a profile take ``W_L`` cycles while its job takes M/4 beats, a
margin of 28, 112, 45 and 223 cycles for L = 139, 571, 839 and 1151. Root
requests run ahead and the product queue holds 16 beats, so the first product
of the next profile is ready before the feeder needs it as long as the root
generator answers within that margin less the nine cycles of the read
pipeline. Profiles then follow with no idle cycle at the core input, and the
jobs of an occasion take M/4 clocks each (C in :doc:`../timing`). Between
occasions the sequencer spends three cycles reading the header, which the
read and job queues hide.

Every count in the correlator and the combiner comes from the descriptor:
the words read from ``W_L``, the root beats from the length code, the beats
of a job from M and the pipeline depths are fixed. No stage waits on a data
value, so the time of every job depends only on the descriptor, the order of
the occasions and the hand-shakes with the root generator, the forward
transform and the detector. The inverse transform core holds its pipeline
only while a job is open and its input pauses. The product queue fills
ahead of each job, so the feeder does not pause inside a job, and no pause
was seen in the unit or top-level tests. The time from the announcement of
the first spectrum of an occasion to its first transform beat, with an idle
correlator, is part of T_CS in :doc:`../timing`.

Canceller ports
---------------

The canceller connects to ``ipr_corr_path`` through the ports below. Its
reads share the store's read port with the correlator's. The enables are
ORed, the correlator's fields win if both read in one clock, which the
checker forbids, and the read data go to both five clocks later.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Meaning
   * - ``cf_valid``, ``cf_tag``
     - out
     - Pulse when the last read of the first search has left the store.
   * - ``cx_sh_valid``, ``cx_sh_tag``, ``cx_sh_fo``, ``cx_sh_stream``,
       ``cx_sh_value``
     - in
     - New shift of one (frequency occasion, stream) for the second search.
   * - ``cx_done_valid``, ``cx_done_tag``
     - in
     - Pulse after the last shift and the last write of the occasion.
   * - ``cx_rd_en``, ``cx_rd_half``, ``cx_rd_stream``, ``cx_rd_addr``,
       ``cx_rd_data``
     - in, out
     - Store reads, one word of every sub-bank, data five clocks later.
   * - ``cx_wr_en[3:0]``, ``cx_wr_half``, ``cx_wr_stream``,
       ``cx_wr_addr``, ``cx_wr_data``
     - in
     - Store writes, one enable, address and word a sub-bank.
   * - ``pf_pass``
     - out
     - Pass bit of an announced profile, beside ``pf_tag``.

Root generator sharing
----------------------

``ipr_rg_share`` passes the requests of the correlator (``cr_*``) and the
canceller (``cx_*``) to the one root generator and returns the beats of each
sequence, up to ``rg_last``, to the requester that asked for it. The
correlator has priority. A request that the generator has not yet taken
keeps its grant, so the generator sees it unchanged. The owner of every
accepted request is kept in a queue of four entries, and a request is held
while the queue is full. The head owner gets the beats, and its ready is the
generator's ready. The two requesters do not work at the same time in the
chip, but the arbiter is correct for any overlap.

Profile buffer
--------------

The buffer has two arrays of 2,048 words, each word four u32 bins. A profile
of slot p occupies words ``p·M/4`` to ``p·M/4 + M/4 - 1`` in both. Bin
``q·M/4 + k'`` of the transform output is lane q of word ``p·M/4 + k'`` of
the final profiles, and of word ``p·M/4 + j`` of the running sums, where j
is the beat of column k' within the job.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Array
     - Written by
     - Read by
   * - Running sums
     - Combiner, every stream but the last
     - Combiner, every stream but the first
   * - Final profiles
     - Combiner, last stream
     - Detector (``pb_rd_*``, addresses below 2,048)

The running sums are an ``ipr_ram_pair`` of rows of two words on one-port
macros, with a read latency of two cycles. The combiner keeps the sum of a
column at its beat number within the job, so the transform's bit-reversed
column order becomes an ascending run of M/4 words for both the read and
the write, and the reads and writes alternate on the port. The final
profiles are written in column order and read by the detector in natural
order. They sit in four one-port banks of 512 words, where word A of a
profile of 2^l words is placed in bank {A[l - 1], A[0]}, so that neither
side uses one bank in two consecutive clocks. A final write to the bank
being read waits one clock in a register of one word. The combiner gives
the job's ``log2n`` with every final word (``fin_wr_log2n``), and a table of
the size of every 64-word block gives the read side its map. The map, the
write buffer and their checks are described in :doc:`../memory`, section
Profile buffer. Because the final pass writes into its own array, a group
may accumulate while the detector still reads the profiles of the previous
group, which is what the alternating halves of a single array would
otherwise provide.

The detector port has these rules. Reads in consecutive clocks go to the
next word of the profile or, after its last word, to word 0 of a new
profile. Gaps are allowed and a read is never repeated. The combiner writes
at most one final word a clock, in transform order, and may pause.
``pb_rd_addr`` is
12 bits wide and every read stays below word 2,048. ``pb_rd_data`` is valid
only in the clock two clocks after the request, because a macro's output
changes at its next access.

The final array is claimed in blocks of 64 words. The correlator issues a
last-stream job only when every block of its slot is free, and claims them in
the same cycle. A claim is released by the ``pf_done`` of its profile, in
order. ``pf_base`` is ``p·M/4``.

The combiner re-reads a running sum one job after writing it (at least 64
cycles), while the write lands six cycles after the read, which is issued
from ``c0``.

Combiner
--------

.. list-table:: Combiner pipeline
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - c0
     - Exponent of the slot: the first beat computes the new running
       exponent and both shifts, and stores the exponent per slot.
   * - c1
     - Running sum read, squares of I and Q.
   * - c2, c3
     - Power (36 bits), running sum returned.
   * - c4, c5
     - Alignment shifts keeping one rounding bit, then the rounding adds.
   * - c6
     - Sum, saturation, write to the running-sum or final array.
   * - c7 to c10
     - First-pass sum of the final words (the carry out of the low 32 bits
       is added one cycle later), then the announcement.

The pass bit of the job travels with it to the announcement (``pf_pass``).

Announcements wait in a 32-entry queue for ``pf_ready``. There are never more
than 32 outstanding, because each holds at least one claimed block.

Verification
------------

Expected values come from ``dv/unit/corr/corr_ref.c``, written from the
arithmetic section. Most tests replace the inverse transform with a
behavioural ``ipr_fft_core`` (``dv/unit/corr/ipr_fft_core_stub.sv``): an
exact DFT in double precision scaled to 18 bits (``corr_ifft_dft.c``), with
outputs in bit-reversed quarter-column order. It checks every job it receives
(occasion, root, exponent, all M points) against the model and answers with
the same DFT, so the combiner and the profile buffer are checked against the
model's own products. The ``corr_path_core_*`` tests run the real core
instead, and the model then takes the core's own reference
(``dv/unit/fft_core/fft_ref.c`` through ``corr_ifft_core.c``).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Content
   * - ``spec_store``
     - The store alone against a bank model, with random writes and reads on
       a few words so that reads often follow a write of their word. Every
       read is compared five cycles after the request and while it is held.
       Covers resets in mid-traffic with an access in the first cycle after.
       ``spec_store_pipe_macro`` runs the same bench on the macro models.
   * - ``spec_store_cx``
     - The same bench with canceller writes in 40 % of the sub-banks of a
       clock, kept out of the read's bank and the extraction's groups.
   * - ``sc_extract``
     - Extraction and store alone. Every element is read back at the
       place the bank map gives. Shifts, exponents and two-half
       decisions are checked. Covers a reset in mid-occasion, L of 139 to
       1151, FDM 1 to 8, both two-half cases and the bin at -N/2.
   * - ``correlator_latency``
     - L = 139, FDM 8, eight streams, four roots: 256 jobs must take at most
       64 clocks each at the core input, with no gap (measured: 16,384
       clocks).
   * - ``correlator_slow_detector``
     - Back-to-back occasions of every size while the final storage is held
       300 cycles per profile.
   * - ``combiner``
     - Combiner and profile buffer driven with random transform outputs,
       1 to 8 streams, partial groups, exponent changes between streams and
       a saturating sum.
   * - ``corr_path_basic``, ``_latency``, ``_sizes``, ``_fdm``
     - The whole path, bit-exact against the model from forward spectra to
       the words the detector reads, with random stalls of the root
       generator, the core input and the detector.
   * - ``corr_path_reset``
     - Reset in the middle of an occasion, then the back-to-back sizes
       scenario.
   * - ``corr_path_reset_held``
     - Reset in the first clock, after 2,000 clocks of the sizes scenario,
       in which a final word waits in the profile buffer's hold register,
       then the sizes scenario again.
   * - ``combiner_macro``, ``corr_path_*_macro``
     - The ``combiner`` test and the six ``corr_path`` tests above with
       ``IPR_MACROS`` and the macro models, so that the profile buffer's
       read data is valid for one clock only.
   * - ``corr_path_sic``, ``_sic_macro``, ``corr_path_core_sic``
     - Five back-to-back occasions with ``K`` of 0 to 4, one on both halves.
       The bench plays the canceller: after ``cf_valid`` and the last
       first-search profile it reads words through the shared port, writes
       24 words through ``cx_wr_*`` and reads them back, sends new shifts
       (the shift of the changed words or one less) and ``cx_done_valid``.
       The model takes the same words and shifts, and the second-search
       jobs and profiles are checked bit-exact against it, with
       ``pf_pass`` on every profile. It also checks that ``cf_valid`` and
       the release come seven clocks after the issue of the last read of
       their search, that the release follows the second search, that the
       correlator does not read between ``cf_valid`` and done, and that the
       second search starts within T_CS of done (measured: 17 to 20 clocks
       with the bench's root generator).
   * - ``corr_path_sic_reset``
     - Reset while the correlator waits for done and the stand-in writes the
       store, then the ``corr_path_sic`` scenario.
   * - ``rg_share``
     - ``ipr_rg_share`` alone. Both requesters ask at random, often in the
       same clock, and the generator model keeps up to three sequences in
       flight. Every beat is checked at its requester.
   * - ``corr_path_core_basic``, ``_latency``, ``_sizes``
     - The whole path with the real inverse transform core, bit-exact at
       the detector's port. The latency case requires its 256 jobs to run
       back to back (measured: 16,384 clocks) and every final profile to be
       announced within T_CL = M/4 + 72 clocks of the last input beat of its
       job (measured: M/4 + 65).

The bound checkers (``dv/checkers/ipr_corr_*.sv`` and
``ipr_spec_store_chk.sv``) assert that no store bank is read and written in
one cycle, that every store read is answered by exactly one group of each
sub-bank, that the four kept lanes of a beat use four
sub-banks, that no occasion enters an unreleased half, that root requests
and core input are held until taken, that the product queue cannot
overflow, that final storage is claimed only when free and written only when
claimed, that the detector reads only claimed blocks, that rg_last falls on
the last beat, and that no running sum is read while its update is in
flight. For cancellation they assert that the correlator and the canceller
never read in one clock, that a canceller write meets neither a read of its
bank nor an extraction write in its group, that shifts and done arrive only
while the sequencer waits on the same occasion, and, for ``ipr_rg_share``,
that the generator's request is held until taken and each beat reaches the
requester of the oldest open sequence. The profile buffer's checker also holds the detector port to its
rules, computes the bank and row of every final write and read, asserts
that each word reaches its bank in its clock or the next with no bank
accessed twice in a clock, and compares every read with the last word
written to its address.

At the top level the checker ``ipr_corr_stage_chk`` holds T_FE, T_FL, T_CS
and T_CL of :doc:`../timing` to their limits, each where its start condition
is met (an idle transform input for T_FE, an idle correlator for T_CS). It
also measures the detector stages T_DS, C_D and T_DL, which the detector's
own tests check, and prints the worst case of every stage as a ``MEASURE``
line.

For an occasion with ``K`` above zero it holds T_X, from the later of
``cf_valid`` and the last selection slot to ``cx_done_valid``, to the value
of :doc:`../timing` for the occasion's F, K, S and L, and the second
search's T_CS, from ``cx_done_valid`` to the first input beat of its first
inverse job, to 112. T_SEL starts and T_MG ends inside the detector, so
they are measured together with T_DL: from the end of the first search's
last pass to the last selection slot (``stage_t_dl_sel``) and from the end
of the second search's last pass to ``dr_occ_done`` (``stage_t_dl_mg``). The
checker takes the selection slots from the canceller's ``sel_*`` port. The
``corr_path_sic`` tests run the same checker on the bench's stand-in.

The core scales every job by 1/(2M) and requires ``in_exp`` at or below 113.
The extraction shift keeps the products near full scale, so ``in_exp`` stays
close to the forward exponent, far below that limit.
