Root generator and detector
===========================

Root generator
--------------

``ipr_root_gen`` turns a request (tag, root slot, length code) into ceil(L/4)
beats of four frequency-domain root sequence values. The arithmetic is given
in :doc:`../arithmetic` (Root sequence generation). The unit has three parts:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``ipr_rg_inv``
     - Reduces the root, computes q = u^(L - 2) mod L and the eight lane start
       values, and holds them until the stream part takes them.
   * - ``ipr_rg_modmul``
     - Four-stage modular multiplier with addend and Barrett reduction, one
       operation a clock, tagged results.
   * - ``ipr_rg_table``
     - Generated quarter-wave table, 1024 entries of cosine and sine, read by
       each of the four lanes.

Request and inversion
~~~~~~~~~~~~~~~~~~~~~

``req_ready`` is high while the inversion part is idle and no root read is in
flight. An accepted request reads the root table at {tag, slot} in the same
cycle, and the root enters the inversion one cycle later. The inversion uses
one multiplier. The root is reduced first (5 cycles), then every exponent bit
takes 5 cycles, in which the square is issued in the first cycle and the
conditional multiply in the second. The eight start products are issued in
eight consecutive cycles after the last exponent bit. The start values are
valid 19 + 5·n_L cycles after the request was accepted (59 cycles for
L = 139, 69 for 571 and 839, 74 for 1151). While they wait for the stream
part, the next request is not accepted.

Streaming
~~~~~~~~~

The stream part loads the start values when it is idle or in the cycle that
issues the last beat of the current sequence, so sequences follow each other
without a gap once their inversions are done. Each issued beat advances the
four lanes by two modular additions. The pipeline after the recurrence is:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Operation
   * - 1
     - r·K_L, 11 by 16 bits.
   * - 2
     - Rounding shift to the 12-bit table index.
   * - 3
     - Table read.
   * - 4
     - Quadrant rotation, zeroing of lanes with k ≥ L, output register.

All stages hold while ``out_valid`` is high and ``out_ready`` is low. A beat
leaves 4 cycles after it is issued. The sustained rate is one sequence per
max(ceil(L/4), 20 + 5·n_L) cycles, so short sequences (L = 139, 35 beats)
are limited by the inversion to one per 60 cycles, and the longer ones run
at one beat a clock.

Verification
~~~~~~~~~~~~

``det_root_gen`` streams every root of L = 139, random and extreme roots of
every length, with phases of random back-pressure, and compares every point
with ``dv/unit/root_gen/rg_ref.c``, which computes q by the extended Euclid
algorithm and the phase directly from k. The checker
``ipr_det_rg_chk`` asserts the output handshake, the root read and the beat
count of every stream. The reference itself is checked against a direct DFT
by ``python3 dv/unit/root_gen/check_zc.py`` (options ``--roots`` and
``--seed``), which prints one line per length and ends with
"N passed, N failed".

Detector
--------

The detector arithmetic and decision rules are given in :doc:`../arithmetic`
(Detection). The reference model ``dv/unit/detector/det_ref.c`` implements
them, and ``det_model`` checks the model against the scenarios of ideal
correlation profiles: a clean undelayed preamble at every cyclic shift of one
root (including C_v = 104 with L = 139, M = 256 and N_cs = 13), a delay whose
peak bins lie in two windows, N_cs = 0, two preambles 20 dB apart, an alias
window, noise-only profiles, the three longer lengths and the exponent
alignment of a frequency occasion. It also places one preamble of format 0
(L = 839, 1.25 kHz, one bin of 96 samples) at 64 delays 0.75 samples apart
and requires every delay to be within 2 samples on clean input.

``ipr_detector`` takes one profile at a time through the phases below and
holds the results of the current frequency occasion until its last profile
is done. Control state is reset synchronously, and a reset in the middle of
a profile drops the occasion.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``ipr_detector``
     - Profile handshake, context read, α and β levels, noise floors through
       ``ipr_div_iter``, the occasion's noise sum and exponent, the result
       store (64 entries) and the ``dr_*`` outputs.
   * - ``ipr_det_prep``
     - Walks the preamble table from the occasion's running pointer and
       turns every window into its first bin, end bin, S256(c) and length,
       one window a clock through a nine-stage pipeline.
   * - ``ipr_det_scan``
     - Reads the profile once, keeps the boundary bitmaps and the owner maps,
       sums the noise bins and holds the four lanes.
   * - ``ipr_det_lane``
     - Running maximum of one quarter of the profile, split into pieces at
       every boundary bin.
   * - ``ipr_det_window``
     - One window a clock: piece lookup, quarter heads, peak test,
       interpolation through ``ipr_div_pipe`` (nine quotient bits) and the
       bias table, and the move to the next window.
   * - ``ipr_det_peak``
     - Masking set, leakage mask, strongest kept peak of each preamble and
       the delay conversion.

Phases of a profile
~~~~~~~~~~~~~~~~~~~

An accepted profile reads its context in the next cycle. The preparation
then reads the preambles whose root slot equals the profile's, from the
pointer where the previous profile of the frequency occasion stopped. The
table must be sorted by root slot. An entry of a lower root slot is skipped,
and the walk stops at the first entry of a higher one or at ``NPRE``. Each
window marks its first bin and, for N < L, its end bin in two bitmaps of
2048 bits. The lowest ordinal with a given first bin is written into the
owner maps at that bin.

The pass reads word w of the profile for w = 0 to M/4 - 1 and issues
``pf_done`` with the last read. Lane q takes bin q·M/4 + w. A piece starts
at the first bin of the quarter and at every boundary bin, and it ends at
the next boundary or at the end of the quarter. A piece that starts at a
window's first bin is written into the piece bank of its quarter at the
owner's ordinal, with its maximum, the bin and both neighbours. The first
piece of each quarter is also kept in a register (the quarter head).
Neighbours across a quarter edge are filled in later from the first and last
bins of every quarter.

A window is the piece at its first bin followed by quarter heads, as long as
the previous piece ended at the end of its quarter and the next quarter does
not start at a boundary. Four compare stages take at most four heads, and a
head replaces the maximum only when it is strictly larger, which keeps the
first maximum in window order.

The window pipeline starts when β·noise_p is known, about 50 cycles after
the pass, and its peaks go through the masking set as they leave. The mask
pass then reads the stored peaks back, and the decisions are written into
the result store at the preamble's index in the occasion.

A frequency occasion ends with the profile whose root slot is ``NROOT`` - 1,
or with ``pf_last``. The occasion's noise is then divided, the results are
sent one a clock with their power aligned to the occasion's exponent, and
``dr_fo_valid`` follows. ``dr_occ_done`` comes one cycle after the last
``dr_fo_valid`` of the occasion.

Rate
~~~~

The phases do not overlap yet, so the unit takes far longer than the
M/4 + 4 cycles of the correlator. The steady-state interval between
accepted profiles, measured by ``det_rate`` on two frequency occasions of
eight roots with eight preambles each, is:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Case
     - Measured
     - Target
     - M/4
   * - L = 139
     - 234
     - 68
     - 64
   * - L = 571 and 839
     - 426
     - 260
     - 256
   * - L = 1151
     - 682
     - 516
     - 512

The latency from the end of the last pass of a frequency occasion to its
``dr_fo_valid`` is up to 238 cycles with 64 preambles and up to 189 cycles
in the ``det_rtl`` scenarios, against the 128 cycles of ``T_DL``.

Full rate needs the preparation of the next profile and the window phase of
the previous one to run during the pass. The window list, owner maps and
end map can take a profile bit in their address, but the boundary bitmaps
are read by the preparation, the lanes and the window lookups of three
different profiles at once, so they need three sets. The piece banks, quarter
heads and edge powers need two. The window phase itself is longer than M/4
for L = 139 (noise division, window pipeline, mask pass and result pass in
sequence), so it must be split into stages that hand a profile on with its
own peak store and masking set, and the occasion's noise division needs a
divider of its own.

Pipeline timing
~~~~~~~~~~~~~~~

No stage holds more than one 16 by 16 product or one 32-bit add. The
following paths are split over two cycles:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Split
   * - Boundary bitmap reads
     - The lanes and the window lookups first register the 64-bit group of
       the bin, then select the bit. The owner and end maps are written one
       cycle after the mark, from the registered group of its first bin.
   * - Interpolation subtractions
     - r - l, l - r and 2·c0 - l are formed in 16-bit halves over two
       cycles, and 2·c0 - l - r over the next two. The magnitude of the
       numerator is the one of the two differences that is not negative.
   * - Normalising shift
     - The bit length of den >> 16 is found for bits 25 to 34 and 16 to 24
       in one cycle and combined in the next.
   * - Position products
     - x·R_L is formed as two 12 by 12 products whose sum with the rounding
       constant is a 25-bit add.
   * - Best peak of a preamble
     - The stored best of the preamble is read a cycle before the compare.
       A win in the previous cycle for the same preamble is forwarded.
   * - Result read
     - The best peak is registered before the delay is scaled by D.
   * - Noise sums
     - The sum of the noise bins is kept in a 17-bit low part and a 26-bit
       high part that takes the carry a cycle later. The occasion's Σ is
       added in a 19-bit and a 19-bit half in consecutive cycles of the level
       phase.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Store
     - Size
     - Use
   * - Boundary bitmaps
     - 2 × 2048 bits
     - Flip-flops, cleared for every profile.
   * - Owner maps
     - 4 × 512 × 8, 2048 × 8
     - Per quarter for the lanes and first-bin lookups, one map for the
       end-bin lookup of the move.
   * - Piece banks
     - 4 × 256 × 108
     - Pieces by owner ordinal.
   * - Window list
     - 256 × 69
     - Window geometry in preparation order.
   * - Peak store
     - 256 × 78
     - Found peaks awaiting the mask.
   * - Result store
     - 64 × 65
     - Results of the frequency occasion with their profile exponent.

Verification
~~~~~~~~~~~~

``det_div`` tests both dividers against the testbench's own division.
``det_rtl`` runs the RTL against ``dv/unit/detector/det_ref.c`` over DPI-C
and compares every ``dr_valid``, ``dr_fo_valid`` and ``dr_occ_done``
bit-exactly. The profiles are built in C: a clean undelayed preamble at
every cyclic shift of one root, C_v = 104 with L = 139, a delay straddling
two windows, N_cs = 0, two preambles 20 dB apart, alias windows, noise-only
profiles, three frequency occasions of three roots with different
exponents, L = 571, 839 and 1151, eight back-to-back profiles, peaks within
half a bin of a window end, plateaus, overlapping and coinciding windows,
format 0 delays at random fractions of a bin, consecutive peaks held by one
preamble (stronger first and stronger last), and a reset in the middle of a
pass. The testbench holds a behavioural profile buffer and the context and
preamble table stubs. The checker ``ipr_det_chk`` asserts the profile
handshake, one ``pf_done`` per accepted profile with no read after it, the
preamble order of the results, the frequency occasion line after its
preambles and ``dr_occ_done`` last. The checker ``ipr_det_win_chk``
asserts that the interpolation divider gets n' < d' and that the bias table
index is at most 128.

``det_rate`` uses the same testbench with back-to-back profiles of every
length, compares the results in the same way, and fails when the mean
interval between accepted profiles after the first two exceeds M/4 + 4.
