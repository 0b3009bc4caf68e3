Canceller
=========

``ipr_canceller`` carries out the cancellation phase of an occasion with
``K`` above zero (:doc:`../interface`, Successive cancellation). Its
arithmetic is given in :doc:`../arithmetic` (Successive cancellation) and its
time limit, T_X, in :doc:`../timing`. It sits in ``ipr_top`` beside
``ipr_corr_path``, shares the store's read port and the root generator with
the correlator, and writes the store through a second write port of the
correlation path. The correlator and the
canceller never work at the same time, because the canceller starts only
after the correlator's last first-search read of the occasion and the
correlator starts the second search only after the canceller is done.

.. list-table:: Canceller ports
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Dir
     - Meaning
   * - ``cx_rd_tag``, ``cx_rd_hdr``
     - out, in
     - Context header read (format ``IPR_HX_*``), data one clock after the
       tag.
   * - ``cf_valid``, ``cf_tag``
     - in
     - One-clock pulse: the correlator's last first-search read of the
       occasion has left the store.
   * - ``sel_valid``, ``sel_ready``, ``sel_tag``, ``sel_fo``, ``sel_slot``,
       ``sel_hit``, ``sel_root``, ``sel_pos``, ``sel_last``
     - in, out
     - Selection slots from the detector, F·K of them an occasion in the
       order (frequency occasion, slot). ``sel_slot`` is j - 1,
       ``sel_hit`` is low for an empty slot, ``sel_root`` is r_j,
       ``sel_pos`` is x_j (m + 8 bits used) and ``sel_last`` marks the
       occasion's last slot.
   * - ``rg_req_*``, ``rg_valid``, ``rg_ready``, ``rg_data``, ``rg_last``
     - out, in
     - Root sequence requests and beats, as between the correlator and the
       root generator.
   * - ``st_rd_en``, ``st_rd_half``, ``st_rd_stream``, ``st_rd_addr``,
       ``st_rd_data``
     - out, in
     - Store reads, one word of every sub-bank, data five clocks later.
   * - ``st_wr_en[3:0]``, ``st_wr_half``, ``st_wr_stream``, ``st_wr_addr``,
       ``st_wr_data``
     - out
     - Store writes, one enable, address and word a sub-bank, all of one
       stream and half.
   * - ``sh_valid``, ``sh_tag``, ``sh_fo``, ``sh_stream``, ``sh_value``
     - out
     - The residual's normalisation shift of one (frequency occasion,
       stream), after its last write has been issued.
   * - ``done_valid``, ``done_tag``
     - out
     - One-clock pulse after the last shift of the occasion and after its
       last write has reached the store.

The canceller takes an occasion when both its ``cf`` pulse and its last
selection slot have arrived, in either order, and finishes it before it
takes the next. The time from the later of the two to ``done_valid`` is at
most T_X and does not depend on the data.

Design
------

The canceller works through an occasion in the order of the arithmetic. For
each frequency occasion f it makes K + 1 passes, and each pass reads the
W_S words of (f, s) for every stream s of the mask in increasing order. Pass
t subtracts slot t from the words it reads (from t = 1), correlates the
updated words with the reference of slot t + 1 (up to t = K - 1), and writes
the updated words back (from t = 1). An empty slot runs the same way with
h = 0, and its root sequence is that of root slot 0.

.. list-table:: Modules
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``ipr_canceller``
     - Selection slots, header, root requests, read loop, reference and
       residual buffers, write-back and announcements.
   * - ``ipr_canc_ref``
     - Phase ramp, quarter-wave table (``ipr_rg_table``), reference g of one
       sequence and its placement in store word order.
   * - ``ipr_canc_update``
     - Subtraction, correlation with the next reference, per-stream
       estimates and the fresh shift of each stream.
   * - ``ipr_canc_est``
     - The estimate h = sat21((c·R_L + 2^(n_L + 35)) >> (n_L + 36)) in six
       stages, one instance for I and one for Q.

Start
~~~~~

The selection slots are kept in registers by (frequency occasion, slot),
whatever their order, and ``sel_ready`` is low from the last slot until the
occasion is done. The occasion starts in the clock after the later of the
``cf`` pulse and the last slot. The header is read by the tag of the slots (or
of ``cf``), latched one clock later, and the first root request is raised in
the third clock after the start.

Root sequences and references
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The root requests and the references run in sequence order q = f·K + j - 1,
one sequence for each (frequency occasion, slot). Requests are raised as soon
as the generator accepts them, so the generator works up to one sequence
ahead of the references. ``ipr_canc_ref`` turns the W_S - 1 root beats of a
sequence into W_S reference words. Word w of a sequence holds in lane k the
reference of element n = 4w + k - (``BIN[f]`` mod 4), and zero where n is
outside 0 to L - 1, so that a reference word lines up with the store word it
multiplies. The last word takes no root beat.

.. list-table:: Reference pipeline
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - r0
     - Root beat taken, exact phase of the beat (4b·x_j mod 2^(m + 8))
       advanced.
   * - r1
     - Phase of each lane.
   * - r2
     - Table index, rounded to 1/4096 of a turn.
   * - r3
     - Quarter-wave table.
   * - r4
     - Quadrant rotation and conjugation (E).
   * - r5
     - Four 16 x 16 products per element.
   * - r6
     - Rounding by 15 bits and saturation (g).
   * - r7
     - Placement by ``BIN[f]`` mod 4 with the previous beat, write into the
       reference buffer.

The reference buffer holds two sequences side by side, sequence q in side
q mod 2, each side an ``ipr_ram_dp`` of 289 words of 128 bits. The sides are
separate arrays rather than one array with byte enables, because a shared
write mask would fan out to every macro pin of the buffer and missed setup
by 1.6 ns after layout. Pass t of frequency occasion f reads the word of
both sequences it needs (slot t for the subtraction, slot t + 1 for the
estimate) in one read of both sides.
Sequence q is written over sequence q - 2. Word w of sequence q is produced
only after the last stream of the last pass that uses sequence q - 2 has read
its word w, so the next sequence fills the buffer behind the reads of the
pass before it. A read of the store that needs word w of the estimate's
sequence waits until that word has been written.

Store reads and updates
~~~~~~~~~~~~~~~~~~~~~~~

The read loop issues one store read a clock, frequency occasion, pass,
stream and word from the outermost. The reference buffer is read four clocks
later, so that both words meet the store data.

.. list-table:: Update pipeline, clocks after the read is issued
   :header-rows: 1
   :widths: 12 88

   * - Clock
     - Work
   * - 0
     - Read issued with its word, lanes of f, bin quarter and pass flags.
   * - 1 to 5
     - Store stages. The reference buffer is read in clock 5.
   * - 6
     - Store data, sub-bank rotation undone.
   * - 7
     - Lanes in bin order, h of the stream (zero in pass 0).
   * - 8 to 10
     - h·g, sum, rounding by 17 bits, subtraction and saturation to 18 bits.
   * - 11
     - Updated word into the residual buffer (writing passes), OR of the
       magnitudes of the lanes of f.
   * - 11 to 14
     - Correlation products, lane sums, word sum, running sum c of the
       stream.
   * - 15 to 20
     - Estimate of the stream's next slot (``ipr_canc_est``), zero for an
       empty slot.

Write-back
~~~~~~~~~~

The stream banks are one-port, so the updated words of a stream cannot be
written while the stream is read. They wait in the residual buffer, an
``ipr_ram_dp`` of two sides of 289 words of 148 bits (the four lane enables
and the word), and a write engine writes them, one word a clock, starting in
the clock after the stream's last read. With more than one stream these
writes go beside the reads of the next stream. Only the lanes that hold
elements of f are enabled. The shift of the stream is announced one clock
after its last write is on the ports, and ``done_valid`` follows the last
write of the occasion by three clocks, when it has passed the store's two
request stages.

With ``IPR_MACROS`` the reference buffer takes 12 and the residual buffer
15 ``fakeregfile_128x64`` macros.

A stream is read again only after the write-back of its previous pass has
finished, which holds the next pass with one stream for W_S clocks and with
two streams for one clock. After a pass without writes, a stream is read
again no earlier than 15 clocks after its last read, when its new estimate
has been written.

Timing
~~~~~~

Every count comes from the header, and no stage waits on a data value, so
the time from the start to ``done_valid`` depends only on the descriptor and
on the hand-shakes of the root generator. The time is the generator's first
sequence (about T_RG), the reads at one word a clock, the write-back of the
last stream of each writing pass with one stream, the wait for the first
estimate with one stream, and the last write-back. With more than one stream
the pass that writes takes S·W_S clocks plus one clock a stream with two
streams. A pass waits for the generator when G_L exceeds the time of the
pass before it, which happens only for L = 139 with one stream.

A reset drops the occasion in progress: every control register of the
canceller and of its pipelines is reset, and the selection slots already
taken are forgotten.

Verification
------------

The unit testbench (``dv/unit/canceller``) checks every store word, every
shift and every hand-shake against the reference of the arithmetic, with a
root generator model that follows the generator's timing. The bound checker
``ipr_canc_chk`` asserts that hand-shakes are held until taken, that no bank
is read and written in one clock, that every read and write stays in the
occasion's words, streams and half, that every selection slot arrives in
order before the occasion starts, that ``done_valid`` comes at least three
clocks after the last write and after F·S shifts, with F·(K + 1)·S·W_S reads,
the written words of the occasion and F·K·ceil(L/4) root beats, and that the
time from the later of ``cf`` and the last slot to ``done_valid`` stays
within T_X. It prints that time for every occasion and the worst case as
``MEASURE canc_t_x`` lines.

Expected values come from ``dv/model/ipr_cancel.c``, the reference of the
arithmetic that the end-to-end model also calls, written from the
specification and not from the RTL. ``canc_ref`` checks the reference
alone: clean preambles of all four lengths built from the closed-form
sequence with a known gain and delay, at positions 0, 1 and 255 and near
256·M, two roots in one occasion, an empty slot and full-scale input, must
leave a residual at least 20 dB down in both modes (worst 36.0 dB) and give
h within 1% of the gain plus the leakage of the other root. The bench keeps
a store with the bank map of :doc:`corr` and its five-clock read latency, a
root generator with its inversion and beat timing and optional random
stalls, and the context header, and sends the selection slots and ``cf`` in
four orders with stalls. After ``done`` it compares every word of the whole
store with the reference residual or its old value and every shift with
the reference. It also requires one root request for each (frequency
occasion, slot), root slot 0 for an empty slot, no access before ``cf`` or
after ``done``, and equal times for two runs of each descriptor, one with
preambles and one with noise and other slots.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Content
   * - ``canc_basic``
     - L = 139, one and eight streams, K = 1 to 4, slots and ``cf`` in every
       order.
   * - ``canc_sizes``
     - L = 571, 839 and 1151 with their transform sizes, FDM 1.
   * - ``canc_fdm``
     - FDM 1 to 8, one-half and two-half occasions, random generator stalls.
   * - ``canc_slots``
     - Empty slots, two slots on one root, positions near 0 and 256·M.
   * - ``canc_saturation``
     - Full-scale spectra whose residual saturates.
   * - ``canc_reset``
     - A reset in the middle of an occasion, with a slot in the first cycle
       after it, then a whole occasion.
   * - ``canc_back_to_back``
     - Occasions back to back without a gap, with weak preambles.
   * - ``canc_latency``
     - The largest occasions of every length, against T_X.

The bench found one fault: a shift amount of the phase mask four bits wide
that wrapped, so that the estimate saturated and every residual clipped.

.. list-table:: T_X measured in the unit tests
   :header-rows: 1
   :widths: 46 18 18 18

   * - Case
     - Clocks
     - T_X
     - Margin
   * - L = 139, N = 2048, F = 8, S = 8, K = 4
     - 11,638
     - 14,244
     - 2,606
   * - L = 571, N = 8192, F = 8, S = 8, K = 4, two halves
     - 46,316
     - 47,962
     - 1,646
   * - L = 839, N = 8192, F = 8, S = 8, K = 4, two halves
     - 67,823
     - 69,469
     - 1,646
   * - L = 1151, N = 8192, F = 4, S = 8, K = 4, two halves
     - 46,626
     - 47,472
     - 846
   * - L = 571, 839 and 1151, F = 1, S = 8, K = 1
     - 2,540, 3,679, 5,010
     - 2,666, 3,805, 5,136
     - 126

The least margin without stalls of the root generator is 126 clocks, that of
the tests with random generator stalls 80 clocks.
