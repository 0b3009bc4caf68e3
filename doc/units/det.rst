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
and requires every delay to be within 2 samples on clean input. For
successive cancellation it checks the order and ties of the selection, the
level T_γ and the candidate rule, the alignment of cancelled powers, the
positions modulo the profile and the skirt rule on a profile of two peaks.

``ipr_detector`` runs the stages below as a pipeline, so that the
preparation of one profile, the pass over the next older one and the window,
mask and result stages of older ones proceed at the same time. Control state
is reset synchronously, and a reset in the middle of a profile drops every
profile in flight.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``ipr_detector``
     - The unit's top, which connects the modules below.
   * - ``ipr_det_sequencer``
     - Profile handshake, sequence numbers of every stage and the start
       conditions of the stages.
   * - ``ipr_det_records``
     - Context read, the profile records, α and β levels and the profile
       noise floor through ``ipr_div_iter``.
   * - ``ipr_det_prep``
     - Walks the preamble table from the occasion's running pointer, one
       entry a clock, and turns every window into its first bin, end bin,
       S256(c), length and the widths of a one-lag gap at either edge through
       a nine-stage pipeline.
   * - ``ipr_det_marks``
     - Boundary bitmaps, owner maps, end maps, back maps and window lists of three
       profiles.
   * - ``ipr_det_scan``
     - Reads the profile once, sums the noise bins, holds the four lanes and
       keeps the piece banks, quarter heads and edge powers of two profiles.
   * - ``ipr_det_lane``
     - Running maximum of one quarter of the profile, split into pieces at
       every boundary bin, with the power tests of the steps to a bin of no
       window.
   * - ``ipr_det_window``
     - One window a clock: piece lookup, quarter heads, the step to a bin of
       no window, local maximum test, interpolation through ``ipr_div_pipe``
       (nine quotient bits) and the bias table, the split of a one-bin gap
       and the move to the next or previous window.
   * - ``ipr_det_peak``
     - Masking sets and window tokens of three profiles, the threshold, the
       leakage mask and the strongest kept peak of each preamble.
   * - ``ipr_det_result``
     - Reads the strongest peak of each preamble of a profile and converts
       its delay.
   * - ``ipr_det_emit``
     - Exponent and noise sum of each frequency occasion, the occasion noise
       through a second ``ipr_div_iter``, the result store of two frequency
       occasions and the ``dr_*`` outputs.

Stages of a profile
~~~~~~~~~~~~~~~~~~~

Every accepted profile gets a sequence number and a record (eight records),
and each stage takes the profiles in sequence order. The context is read in
the cycle after acceptance. A profile uses one of three boundary sets in
turn and a parity (its sequence number modulo 2) for the structures that
two profiles share. The token store and the masking sets have three banks,
which the window stage and the mask each take in turn.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Stage
     - Work
     - Starts when
   * - Preparation
     - Table walk and window geometry into the profile's boundary set.
     - The walk of the previous profile has stopped and the set has been
       released by the window stage of the profile three back.
   * - Pass
     - Reads words 0 to M/4 - 1, issues ``pf_done`` with the last read, and
       ends seven cycles later with the piece banks, heads, edge powers and
       noise sums complete.
     - The profile is prepared, the previous pass has ended its reads one
       cycle before, and the window stage has released the profile two back.
   * - Noise
     - noise_p = floor(N_s / N_c) and β·noise_p, then the occasion's Σ.
     - The end of the pass.
   * - Windows
     - One window a clock, 31 cycles from the list read to the peak.
     - The pass has ended and the mask of the profile three back is done.
   * - Mask
     - Reads the token of every window back one a clock, applies the
       threshold and the leakage mask to the local maxima and keeps the
       strongest peak of each preamble.
     - All tokens of the profile are stored, β·noise_p is known and the
       result stage has read the profile two back.
   * - Result
     - One preamble a clock into the result store of the frequency occasion.
     - The mask is done and the store holds at most the frequency occasion
       being sent and the next one.

The preparation reads the preambles whose root slot equals the profile's,
from the pointer where the previous profile of the frequency occasion
stopped. The table must be sorted by root slot. An entry of a lower root
slot is skipped, and the walk stops at the first entry of a higher one or at
``NPRE``. The parameter ``PT_LAT`` of ``ipr_detector`` (1 by default) gives
the read latency of the preamble table. The walk keeps ``PT_LAT`` + 1
entries between its reads and its head, so it reads one entry a clock for
any latency, and reads still in flight when a walk stops are dropped. Each window marks its first bin and, for N < L, its end bin in two
bitmaps of 2048 bits. The lowest ordinal with a given first bin is written
into the owner maps at that bin, and each window's entry in the list holds
the owner of its first bin.

Lane q of the pass takes bin q·M/4 + w. A piece starts at the first bin of
the quarter and at every boundary bin, and it ends at the next boundary or at
the end of the quarter. A piece that starts at a window's first bin is
written into the piece bank of its quarter at the owner's ordinal, with its
maximum, the bin and both neighbours. The first piece of each quarter is
also kept (the quarter head). Neighbours across a quarter edge are filled in
by the window stage from the first and last bins of every quarter.

A window is the piece at its first bin followed by quarter heads, as long as
the previous piece ended at the end of its quarter and the next quarter does
not start at a boundary. Four compare stages take at most four heads, and a
head replaces the maximum only when it is strictly larger, which keeps the
first maximum in window order.

A bin lies in no window exactly when the piece that holds it starts at an end
bin that is no first bin, or is a quarter head without a boundary and the
last bin of the previous quarter lies in no window. Each lane marks its
pieces as starting at a first bin, at an end bin alone, or as a head without
a boundary, and the last bin of every quarter is resolved from these marks
when the pass closes. The steps of the peak to b_s - 1 or to the end bin
(:doc:`../arithmetic`, Detection, Peaks) then need no compare in the window
stage:

- A first bin that follows a piece of no window in its own quarter is
  tested in the lane. When P[b_s - 1] ≥ P[b_s] and the maximum of the piece
  stays on b_s, the piece is marked, and its right neighbour is replaced by
  P[b_s - 2].
- A first bin at the start of a quarter, or the first boundary of a quarter
  that starts without one when that boundary is a first bin, is tested when
  the pass closes, with the coverage of the previous quarter's last bin. The
  bins before it are kept per quarter.
- A piece whose maximum is on its last bin and which closes at a boundary
  with more power is marked, and its left neighbour is replaced by the bin
  after that boundary. Pieces are written a cycle after they close, so that
  this bin is known. A last bin at the end of a quarter is tested against
  the next quarter's first bin when the pass closes.

A replaced neighbour is only read after the step, because a peak that stays
on its bin fails the local maximum test in both cases. The window stage
takes the step to b_s - 1 whenever the maximum is on b_s and the piece or
the quarter is marked, and the step to the end bin when the maximum is on
the bin before the window's own end bin, no window starts at the end bin and
the piece or the quarter edge is marked. The neighbours across quarter edges
come from the first, second, last and second to last bins of every quarter.

When the bin stepped to lies between two windows (a gap of one bin), the
window keeps its peak only on its side of the midpoint. Preparation gives
every window two widths in 1/256 bin, G_e = S256((c + N + 1) mod L) -
S256(c + N) after its end and G_s = S256(c) - S256((c - 1) mod L) before its
start, each mod 256·M. The last stage keeps the peak if 2·(rel - len) < G_e
after a step to the end bin, and if 2·rel + G_s ≥ 0 after a step to
b_s - 1, as :doc:`../arithmetic` (Detection, Assignment to a window)
requires. A window that does not keep its peak gives a token without a local
maximum.

The window stage does not wait for the threshold. It stores a token for every window, at the window's place in the
list, with a flag that tells whether the window gave a local maximum, and the
masking set holds the four strongest local maxima. The mask stage drops the
tokens without a local maximum and those with P_w ≤ T_β, and masks the others
against the members of the set. This gives the same decisions as a set of
found peaks, because a member stronger than a found peak is itself found.

The last stages of a window assign its peak (:doc:`../arithmetic`, Detection,
Assignment to a window). The window stage takes L, M, the decimation D and
the forward size with each profile and forms the edge tolerance E256 in the
cycle after, as floor(256/D) from a four-entry table shifted right by
f - m - 1 (0 to 3 over the mode table). The bias table, the wrap of rel and
E256 are read in the late stages from these held values, so a profile that
differs in any of them is taken only once no token of the previous profile
is in flight.

The target of a forward move is the owner of the window's end bin, read
from the end map. The target of a backward move is read from the back map
at the window's first bin. For every bin at which a window of N < L ends,
preparation writes the lowest such window and its length len' into the back
map, and the end bitmap tells which bins hold an entry. Both lookups are
made in the clock after the list read, so the set is released as before,
and the previous window and len' go with the window to the last stage.

A frequency occasion ends with the profile whose root slot is ``NROOT`` - 1,
or with ``pf_last``. Its exponent E is known when that profile is accepted,
so the results of earlier roots are sent while the last profile is still in
the pipeline. A result is sent once the result stage has written it (or has
passed its index, for preambles of no profile), with its power aligned to E.
``dr_fo_valid`` follows the last result and the occasion noise, and
``dr_occ_done`` comes one cycle after the last ``dr_fo_valid`` of the
occasion. Up to six frequency occasions can be open, and two can hold
results.

Rate and latency
~~~~~~~~~~~~~~~~

In steady state a pass starts every M/4 + 2 cycles, so a profile is accepted
every M/4 + 2 cycles, as long as a profile has at most M/4 windows
(preamble windows and alias windows together). A profile with more windows
holds the preparation and the window stage for one cycle per window, and
profiles of W windows each are then accepted every W + 4 cycles (196 cycles
with 192 windows at L = 139, measured by ``det_timing``). The latency bound
of :doc:`../timing` adds the excess of the root with the most windows to its
pass interval and detector start.

``det_rate`` measures the mean interval between accepted profiles after the
first two, on two frequency occasions of eight roots with eight preambles
each:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Case
     - Measured
     - Limit M/4 + 4
   * - L = 139
     - 63.2
     - 68
   * - L = 571 and 839
     - 240.5
     - 260
   * - L = 1151
     - 476.8
     - 516

The mean is below M/4 + 2 because the first profiles are accepted before
their passes start.

Data-independent timing
~~~~~~~~~~~~~~~~~~~~~~~

The number of cycles of every stage is set by the descriptor and the
preamble table, never by the profile data:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Stage
     - Cycles
   * - Preparation
     - One a table entry read and one a window.
   * - Pass
     - M/4 reads, and the end of the pass seven cycles after the last read.
   * - Noise
     - 44 cycles of the divider and four for the β level. The divider also
       runs when no bin is below T_α, and its quotient is then replaced by
       A.
   * - Windows
     - max(W, 1) issue cycles for the W windows of the profile, and 31
       cycles to the last token.
   * - Mask
     - max(W, 1) reads and nine cycles to the last decision, whatever the
       number of local maxima, detections or masked peaks.
   * - Result
     - max(P, 1) reads for the P preambles of the profile's root slot, and
       three cycles to the last result.

The start of each stage depends only on the ends of earlier stages, so the
cycle of every ``pf_ready``, ``pf_done``, ``dr_valid``, ``dr_fo_valid`` and
``dr_occ_done`` is fixed by the descriptors, the preamble tables and the
cycles at which the profiles are offered.

When the stages of the earlier profiles have drained by the end of the
last pass of an occasion, ``dr_occ_done`` comes

    max(96, 2·W_L + P_L + 58)

cycles after the last ``pf_done`` of the occasion. W_L is the number of
windows of the last root (``W_L`` in :doc:`../timing`) and P_L the number
of its preambles. The 96 cycles are the profile and occasion noise dividers
in turn. Because P_L ≤ W_L, the latency stays below ``T_DL`` = 104 + 3·W_L.
A last profile whose window stage must wait for the mask of the profile
three back comes later by that wait.

.. list-table::
   :header-rows: 1
   :widths: 50 15 15 20

   * - Case (``det_timing``, ``make unit T=det_timing``)
     - W_L
     - P_L
     - Cycles after the last ``pf_done``
   * - L = 139, FDM 8, 4 roots of 16 preambles, 4 alias windows
     - 20
     - 16
     - 114
   * - L = 839, 8 roots of 8 preambles, 2 with two alias windows
     - 12
     - 8
     - 96
   * - L = 1151, 64 preambles with two alias windows on the last root
     - 192
     - 64
     - 506
   * - L = 139, FDM 2, 64 preambles with two alias windows on the last root
     - 192
     - 64
     - 506
   * - L = 139, FDM 8, one root of 64 preambles with two alias windows
     - 192
     - 64
     - 506

In the last case every profile has 192 windows, more than M/4, and the
stages of the earlier profiles still drain by the end of the last pass.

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
   * - Move to the next window
     - len - E256 is formed in the stage that adds the wrap to rel, so the
       move itself is decided by the sign of rel - (len - E256). The
       backward move is decided by the sign of rel + E256 in the same
       stage, beside rel + len'.
   * - Step to a bin of no window
     - The power tests are made in the lanes beside the running maximum and
       in the cycle that keeps the quarter heads. The neighbour stage of the
       window only selects, and the wrap of rel for b_s - 1 is chosen in the
       stage before the add. The split of a one-bin gap adds 2·len + G in
       the stage before its test.
   * - Result read
     - The best peak is registered before the delay is scaled by D.
   * - Noise sums
     - The bins of a word are added in pairs and then in fours as a 17-bit
       low part and a 15-bit high part, and the sum of the noise bins is kept
       in a 17-bit low part and a 26-bit high part that takes the carry a
       cycle later. The occasion's Σ is
       added in a 19-bit and a 19-bit half in consecutive cycles after the
       profile noise is known.

Successive cancellation
~~~~~~~~~~~~~~~~~~~~~~~

With ``K`` above zero the detector sees each occasion twice, first with
``pf_pass`` low and then with it high, and builds the record from both
searches (:doc:`../interface`, Successive cancellation). The stages above
run unchanged in both searches, and ``ipr_det_sic`` sits between the
frequency occasion lines of ``ipr_det_emit`` and the ``dr_*`` outputs. With
``K`` = 0 it passes every line through in the same cycle, so records and
their times are those of a single search, and ``dr_cancel``, ``dr_noise1``
and ``dr_exp1`` are zero.

.. list-table:: Ports added for cancellation
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Dir
     - Meaning
   * - ``pf_pass``
     - in
     - Search of the announced profile, 0 first and 1 second.
   * - ``sel_valid``, ``sel_ready``, ``sel_tag``, ``sel_fo``, ``sel_slot``,
       ``sel_hit``, ``sel_root``, ``sel_pos``, ``sel_last``
     - out, in
     - Selection slots to the canceller (:doc:`canc`).
   * - ``dr_cancel``
     - out
     - Entry bit ``CANCELLED``, with ``dr_valid``.
   * - ``dr_noise1``, ``dr_exp1``
     - out
     - First-search noise and exponent of the frequency occasion, with
       ``dr_fo_valid``.

``K`` is read with the context header and γ with the arm-time word. The
result stage marks a preamble as a candidate when its strongest kept peak
is held by a main window after the hand-over and P_w ≥ T_γ, T_γ being
formed from the profile noise floor together with the β level. Beside the
best peak store, the mask keeps the holder's main window flag, the peak's
bin and its position x256 mod 2^19, and the result stage cuts the position
to m + 8 bits.

In the first search no line leaves the detector. As the entries of a
frequency occasion are sent, in preamble order and with their record power,
a sorted list of K places takes a candidate while it has a free place or
when the candidate is strictly stronger than the weakest entry held, so
ties stay with the lower preamble. The
frequency occasion's line moves the list and the line's noise and exponent
into the kept slots of that frequency occasion. One cycle after the first
search's last line the detector sends the F·K slots, one a clock while
``sel_ready`` is high, so the last slot leaves F·K cycles after the point
at which ``dr_occ_done`` would have been sent.

In the second search each profile's mask stage loads the kept slots of its
frequency occasion whose root slot is the profile's, brings P_c to the
profile's exponent and keeps them by token bank like the masking sets.
Beside the four members of the masking set, each token is tested against
the cancelled peaks in the same seven mask stages, and a token inside the
main lobe or under the mask of a cancelled peak does not compete for its
preamble. The masking set itself still holds the profile's own local maxima.

The merge compares every entry of the second search with the kept slots of
its frequency occasion in the cycle in which it is sent. A selected
preamble gets its first-search ``DELAY`` and ``POWER`` with ``dr_cancel``
set, and each line carries the kept noise and exponent on ``dr_noise1`` and
``dr_exp1``. No stage waits
for the data, and the second search's records are sent in the cycles of a
single search of the same profiles.

Storage
~~~~~~~

The stores that a stage writes for one profile while another stage reads
them for another profile are split into banks by boundary set or by profile
parity, and each bank is a one-port array (``ipr_ram_sp``) on one macro of
the named shape. The sequencing of the stages keeps the writer and the
reader on different banks. The end maps are the only two-port arrays on
macros, because preparation reads and writes the same set in one clock.

.. list-table::
   :header-rows: 1
   :widths: 24 22 16 38

   * - Store
     - Size
     - Array
     - Use
   * - Boundary bitmaps
     - 3 × 2 × 2048 bits
     - Flip-flops
     - A set cleared when its preparation starts.
   * - Owner maps
     - 12 × 512 × 8
     - One-port, a bank a quarter and set, ``fakeram_512x8``
     - Owner of every first bin of the quarter, read by the lanes.
   * - End maps
     - 3 × 256 × 64
     - Two-port with a byte enable a bin, ``fakeregfile_128x64``
     - Owner of every first bin, eight bins a word, read for the owner of a
       shared first bin and for the target of a move.
   * - Back maps
     - 3 × 2048 × 29
     - One-port, a bank a set, ``fakeram7_2048x39``
     - Lowest window of N < L that ends at each bin and its length, read
       for the target of a backward move.
   * - Window list
     - 3 × 256 × 99
     - One-port, a bank a set, ``fakeram_256x128``
     - Window geometry and owner in preparation order.
   * - Piece banks
     - 8 × 256 × 112
     - One-port, a bank a quarter and parity, ``fakeram_256x128``
     - Pieces by owner ordinal.
   * - Quarter heads and edges
     - 2 × 4 × 289 bits
     - Flip-flops
     - Taken after the last piece of a pass is written, with the steps
       across quarter edges.
   * - Token store
     - 3 × 256 × 100
     - One-port, a bank a profile in turn, ``fakeram_256x128``
     - Window tokens awaiting the mask, by window.
   * - Masking sets
     - 4 × 4 × 51 bits
     - Flip-flops
     - Four strongest local maxima of a profile, by token bank. The fourth
       set is never selected.
   * - Best peaks
     - 2 × 64 × 61
     - Flip-flops
     - Strongest kept peak of each preamble, by parity.
   * - Peak places
     - 2 × 64 × 31
     - Flip-flops
     - Main window flag, bin and position of each best peak, read only by
       the result stage.
   * - Result store
     - 2 × 64 × 64
     - Flip-flops, a bank a frequency occasion
     - Results of two frequency occasions with their profile exponent. The
       detect flags are kept beside the written flags.
   * - Selection fields
     - 2 × 64 × 37
     - Flip-flops, beside the result store
     - Candidate flag, root slot, bin and position of each result.
   * - Kept slots
     - 8 × 4 × 139 and 8 × 40 bits
     - Flip-flops, a field an array
     - Selected preambles of each frequency occasion with the entry, peak
       and position the merge, the mask and the slots need, and the first
       search's line. Every array holds 1,024 bits or less.

Verification
~~~~~~~~~~~~

``det_div`` tests both dividers against the testbench's own division.
``det_rtl`` runs the RTL against ``dv/unit/detector/det_ref.c`` over DPI-C
and compares every ``dr_valid``, ``dr_fo_valid`` and ``dr_occ_done``
bit-exactly. The profiles are built in C: a clean undelayed preamble at
every cyclic shift of one root, C_v = 104 with L = 139, a delay straddling
two windows, N_cs = 0, two preambles 20 dB apart, alias windows, noise-only
profiles, three frequency occasions of three roots with different
exponents, L = 571, 839 and 1151, eight back-to-back profiles, peaks near a
window end on both sides of the edge tolerance, plateaus, overlapping and
coinciding windows,
format 0 delays at random fractions of a bin, consecutive peaks held by one
preamble (stronger first and stronger last), and a reset in the middle of a
pass. The testbench holds a behavioural profile buffer and the context and
preamble table stubs. The checker ``ipr_det_chk`` asserts the profile
handshake, one ``pf_done`` per accepted profile with no read after it, the
preamble order of the results, the frequency occasion line after its
preambles and ``dr_occ_done`` last. The checker ``ipr_det_win_chk``
asserts that the interpolation divider gets n' < d', that the bias table
index is at most 128, that the window stage never takes a profile of
another mode while tokens are in flight, and that a peak moves back only
from the first bin of its window or the bin before it and to a delay that is
not negative. From the boundary bitmaps of the set, read when a window
issues, it asserts that a peak steps to b_s - 1 only when that bin lies in
no window, and to the bin after the window's last bin only when that is the
window's own end bin and no window starts there.

``det_edge`` uses the same testbench on clean preambles of L = 139 with
N_cs = 17 at 30 and 15 kHz. Each frequency occasion holds one preamble
delayed to 2.5 to 7.5 samples before the end of its zone, which must be
detected alone at its own index, or to 0.25 to 1.5 samples before, which
must be detected alone by the preamble whose window starts there. The
delays that keep their index are run on preambles 3, 4, 6 and 7, whose
highest bin stays inside their own window, and on preambles 1, 2 and 5,
whose highest bin can be the first bin of the next window, so that their
peak must move back. The undelayed preambles of C_v = 104 and 117 with
N_cs = 13 are run at 15 kHz. Besides the comparison with the reference,
every detection must be within 2 samples of the delay that the profile was
built with.

``det_gap`` uses the same testbench on every unrestricted N_cs of L = 139
at 30 and 15 kHz and of L = 839 at 1.25 and 5 kHz (decimation 12 and 3).
Each root holds as many preambles as the table allows, so the lags between
the zone of C_v = 0 and that of the last shift belong to no window. Each
N_cs runs five occasions of eight profiles. Two put a clean preamble on the
last shift at 16 delays from 0 to 4 samples, and two put one on C_v = 0 at
16 delays over the last half bin of its zone. The fifth holds four other
shifts at 0 and 2 samples, three profiles with a preamble on the last shift
20 dB below one on the shift farthest from it, and a profile in which bins
b_s - 1 and b_s of the last shift are set equal, where that window starts
in the first half of bin b_s - 1. Two more occasions place preambles at the
edges of alias windows next to lags of no window (L = 139 with N_cs = 34
and L = 839 with N_cs = 76). The expected records come from the detector of
the block model. Besides the comparison, every preamble sent must be
detected at its own index within 2 samples of its delay, and no other
preamble may be detected. The delay of the weaker preamble of a pair is
scored only when its power is at least 4·T_β, because the stronger
preamble's sidelobes raise the noise floor and the accuracy target holds
only 6 dB above the threshold. The 377 occasions take about 5 s.

With N_cs = floor(L/2) (69 at L = 139 and 419 at L = 839) the root holds two
preambles, and the stronger preamble of a pair is on C_v = 0. The window of
the last shift then ends where the zone of C_v = 0 starts, and the stronger
preamble's main lobe reaches that window's last bin well above the weaker
preamble. That bin is the window's maximum and no local maximum, so the
weaker preamble is missed under the detection rule. These 15 profiles run
in ``det_gap_near_far``, with the same data and checks, and their five
occasions in ``det_gap`` keep their other five profiles.
``det_gap_near_far`` is a known failure.

``det_gap_edges`` uses the same testbench on clean preambles whose highest
bin lies in no window, at the places where the pipeline splits its work.
Four occasions of L = 139 at 30 kHz with N_cs = 34 carry C_v = 102 at 0, 1,
2.5 and 4 samples, and L = 839 at 1.25 kHz with N_cs = 13 carries
C_v = 819 at the same delays. Further cases place the first bin after a gap
at a quarter start and after a gap that crosses a quarter start, a
preamble 0.5 to 3 samples before the end of a zone that no window follows
(L = 139 at 15 kHz) and 10 to 29 samples before it (L = 839), an end bin
at a quarter start, the step from bin 0 to bin M - 1, one-bin gaps at a
quarter start, inside a quarter and at bin M - 1, two windows at one first
bin of which the shorter ends in a gap, and a window of N = L cut by
another window. The expected records come from ``det_ref.c``, which must
detect one preamble in every frequency occasion and take its peak on the
bin the case was built for. Where a case gives a delay, the preamble must
be detected alone at its own index within 2 samples of it.

``det_near_shift`` uses the same testbench on two preambles on neighbouring
shifts of one root, for every unrestricted N_cs of the modes of ``det_gap``.
The strong preamble is undelayed or 4 samples before the end of its zone.
The weaker one lies 6, 15 or 20 dB below it at eight delays across its own
zone, either on the shift whose window ends where the strong zone starts or
on the shift whose window follows that zone. Each mode and N_cs runs eight
occasions of eight profiles, which take both strong delays and both sides
once with the pair across the lags of no window between C_v = 0 and the last
shift, and once with the strong shift stepped through the table from one
profile to the next. Three occasions at L = 139 and 30 kHz put the weaker
preamble mid-zone on the next shift (C_v = 0 and 69 with N_cs = 69, C_v = 0
and 34 or 34 and 68 with N_cs = 34, C_v = 46 and 69 with N_cs = 23).

Besides the comparison with ``det_ref.c``, the records of the reference and
of the RTL are checked against what was sent, with the peak of each preamble
taken as the highest local maximum of the profile within a bin of its
position:

- The strong preamble must be detected at its own index within 2 samples.
- The weaker preamble must be detected at its own index wherever its peak
  lies above T_β and is kept by the leakage mask of the strong one, within
  half a bin of its delay. From 4·T_β up, and where the strong preamble's
  sidelobe envelope P/(π·x)^2 lies 30 dB below the weaker peak, it must be
  within 2 samples. A closer sidelobe moves the interpolated position by more
  than 2 samples at 1.25 kHz.
- No other preamble may be detected.
- Peaks less than two lags apart share a main lobe, and such a pair is only
  compared with the reference.

Four occasions at L = 139 and 30 kHz carry shaped profiles, a floor of 1000
with a few bins set, at the places where the pass splits its work: local
maxima on the first and the last bin of a quarter next to a higher bin that
is no local maximum, a local maximum whose right neighbour is the equal or
higher first bin of the next quarter, steps to an end bin and to the bin
before a first bin that are and are not local maxima, windows that only a
step gives a peak, plateaus where two windows meet and across a quarter
edge, equal maxima in two quarters of one window, bins M - 1 and 0, a gap of
one bin, and a window of N = L with a plateau across its first bin. The
reference must give each profile the peak bins, or the missing peaks, that
:doc:`../arithmetic` (Detection, Peaks) requires. Twelve occasions of
random tables with shifts left out, on profiles of a few power levels with
half of their shapes on first bins, end bins and quarter edges, are
compared with the reference only. The 619 occasions take about 11 s.

The RTL agrees with the reference in every record. Against what was sent
the test fails, and it is a known failure (:doc:`../known_issues`, Weak
preamble on a neighbouring shift of a strong one).

``det_rate`` uses the same testbench with back-to-back profiles of every
length, compares the results in the same way, and fails when the mean
interval between accepted profiles after the first two exceeds M/4 + 4.

``det_b2b`` sends four occasions with different tags (L = 139, FDM 8, four
roots, 16 preambles a root) without a gap, each profile offered on the
correlator's grid of M/4 + 4 cycles. It compares every result and checks the
order of the occasions, and it fails when ``pf_ready`` holds a profile more
than four cycles past its slot on the grid. ``det_latency`` runs 64
preambles on the last of four roots and fails when ``dr_occ_done`` comes
more than ``T_DL`` cycles after the last ``pf_done``.

``det_timing`` runs the five descriptors of the table above, each from
reset on the correlator's grid, with three kinds of profiles: noise only,
a strong preamble in every window with an echo, delays that straddle the
window ends and paths in every alias window, and full-scale profiles in
which half of the profiles are clipped flat at 2^32 - 1 (no bin below T_α
with α = 1.0) and the others hold clipped peaks. It compares every result
with the reference and fails when the cycle of any accept, ``dr_valid``,
``dr_fo_valid`` or ``dr_occ_done`` differs from the run with noise only,
or when ``dr_occ_done`` comes more than ``T_DL`` cycles after the last
``pf_done``.

``det_margins`` checks the pass interval ``C_D`` and the detector start
``T_DS`` of :doc:`../timing` on tables with more than M/4 - 24 windows on a
root, which only L = 139 admits, and on the largest tables at M = 1,024 and
2,048. Each table runs four occasions from reset in three patterns: each
profile offered in the cycle after the previous one is taken, offers every
M/4 cycles, and offers a delay after the previous acceptance that steps by
29 cycles through the sum of the two limits. A pass must end within ``C_D``
of the previous ``pf_done`` or within ``T_DS`` of its offer, whichever is
later, with X and Y of the root with the most windows. The test prints one
line per table with the worst interval and the worst start, each under the
rule that gave its pass the later limit, and fails on any pass past its
limit. It also compares every result with the reference.

.. list-table::
   :header-rows: 1
   :widths: 40 8 10 10 8 12 8

   * - Table (``make unit T=det_margins``)
     - M
     - Interval
     - Mean
     - ``C_D``
     - Start
     - ``T_DS``
   * - L = 139, FDM 8, one root of 41 windows
     - 256
     - 66
     - 66.0
     - 68
     - 158
     - 161
   * - The same with 53 windows
     - 256
     - 66
     - 66.0
     - 69
     - 168
     - 173
   * - 56 windows
     - 256
     - 72
     - 67.8
     - 72
     - 175
     - 176
   * - 59 windows
     - 256
     - 75
     - 69.7
     - 75
     - 178
     - 179
   * - 64 windows
     - 256
     - 80
     - 73.1
     - 80
     - 175
     - 184
   * - 68 windows
     - 256
     - 84
     - 75.8
     - 84
     - 187
     - 188
   * - 96 windows
     - 256
     - 100
     - 100.0
     - 112
     - 191
     - 216
   * - 128 windows
     - 256
     - 132
     - 132.0
     - 144
     - 211
     - 248
   * - 160 windows
     - 256
     - 164
     - 164.0
     - 176
     - 260
     - 280
   * - 192 windows
     - 256
     - 196
     - 196.0
     - 208
     - 275
     - 312
   * - L = 139, FDM 4, roots of 4 and 180 windows
     - 256
     - 190
     - 126.2
     - 196
     - 270
     - 300
   * - L = 139, FDM 4, roots of 180 and 4 windows
     - 256
     - 190
     - 124.6
     - 196
     - 263
     - 300
   * - L = 139, FDM 2, roots of 2, 90, 2 and 90 windows
     - 256
     - 100
     - 82.3
     - 106
     - 197
     - 210
   * - L = 571, FDM 4, roots of 4 and 180 windows
     - 1,024
     - 258
     - 258.0
     - 260
     - 536
     - 544
   * - L = 839, FDM 8, one root of 192 windows
     - 1,024
     - 258
     - 258.0
     - 260
     - 529
     - 544
   * - L = 1151, FDM 4, one root of 192 windows
     - 2,048
     - 514
     - 514.0
     - 516
     - 753
     - 1,056

Every table meets both limits. The 64-window table reaches ``C_D``
exactly, because near M/4 windows the preparation of a profile waits for
the window stage of the profile three back to release its boundary set, and
one pass of each three then waits for that preparation.

With two token banks the window stage of a profile had to wait until the
mask of the profile two back was done, and that mask starts only about 30
cycles after its own window stage ends. Two profiles then took 2·W + 43
cycles, so the interval alternated between W + 16 and W + 27 with one root
and reached 337 cycles with roots of 4 and 180 windows. The third bank lets
the window stage run while the mask of the profile two back reads its
tokens.

``det_rtl_pt3``, ``det_rate_pt3`` and ``det_b2b_pt3`` repeat ``det_rtl``,
``det_rate`` and ``det_b2b`` with a preamble table read of three cycles
(``PT_LAT`` = 3), and ``det_prep_walk_lat3`` repeats ``det_prep_walk``.

``det_prep_walk`` drives the preamble walk alone with a table of two root
slots whose last entry of slot 0 has no, one and then two alias windows. The
walk of slot 0 must stop at the first entry of slot 1 with one window for
each entry and alias, and the walk of slot 1 must start there. An earlier
walk reloaded its second queue entry from a read pointer that had moved on
while the head emitted its alias windows, so it skipped the first preamble
of the next slot.

The checker ``ipr_det_stage_chk`` asserts that both dividers are free when
they start, that the pass and the window stage never use the same piece
bank parity, that the mask and the result stage never read the same best
store, that no token is stored into the bank being masked, that results go
only to the buffers of the frequency occasion being sent and the next one,
and that a boundary set is reused only after its release. The checker
``ipr_det_bank_chk`` asserts that no bank of the owner maps, the back maps,
the window list, the piece banks or the token store is written and read in
one clock.
``det_rtl_macro`` and ``det_timing_macro`` run ``det_rtl`` and
``det_timing`` on the simulation models of the macros.

``det_sic`` drives two-pass occasions through the same testbench, which
stands in for the canceller: the second search gets the first search's
paths less each selected preamble's path, estimated at its first-search
position, and less the paths that a case marks as leakage. The reference
model adds the candidate rule, the selection, the skirt rule and the merge,
and every slot, entry and line is compared. The cases are a strong
preamble with weaker peaks in the other roots that go with it, a preamble
40 dB up on one of four roots at L = 139 with γ above 4L/3, a path near a
window end with delay errors of up to 1/8 bin and a second path one bin
later at -6 dB (on both sides of the hand-over to the next window), two
preambles of one root 20 dB apart with K = 2, empty slots with K = 3,
second-search exponents up to 9 below the first search's, a preamble seen
only through its alias window, a peak exactly at T_γ, and peaks handed
from an alias window to the next preamble's main window and from a main
window to an alias window. Each case fails
when the model does not give the situation it was built for. The test
also runs one case with random back-pressure on the slots, a reset while
slots are sent followed by a full case, and one case between occasions with
K = 0. Its timing part runs one descriptor (L = 139, FDM 8,
four roots, K = 4) with noise only, many peaks and full-scale peaks, and
fails when a slot, entry or line moves between the kinds of data, when the
last slot comes more than ``T_SEL`` after the first search's end, or when
the second search's ``dr_occ_done`` comes more than ``T_MG`` later after
its last pass than with K = 0 on the same profiles. ``det_sic_macro``
repeats it on the macro models.

.. list-table::
   :header-rows: 1
   :widths: 50 16 16 18

   * - ``det_sic``, timing part
     - Measured
     - Limit
     - Name
   * - Last slot after the first search's end (F·K = 32)
     - 32
     - 48
     - ``T_SEL``
   * - Second search's done after its last pass, less the same with K = 0
     - 0
     - 16
     - ``T_MG``

The checker ``ipr_det_sic_chk`` asserts that a waiting slot holds, that no
line is kept while slots are sent, that no candidate is taken with K = 0,
that a preamble fills at most one slot, that ``dr_cancel`` comes only with
a detected entry and that ``dr_noise1`` and ``dr_exp1`` are zero on lines of
occasions with K = 0.
