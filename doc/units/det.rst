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
alignment of a frequency occasion.

The divider circuits are in place. ``ipr_div_iter`` is the iterative
restoring divider for the noise floors (one quotient bit a clock, 43 cycles
for a profile, well inside the M/4 cycles of a pass), and ``ipr_div_pipe`` is
the six-stage pipelined divider of the interpolation (one peak a clock).
``ipr_det_bias_rom`` and ``ipr_det_mask_rom`` are the generated bias and mask
tables. ``det_div`` tests both dividers against the testbench's own
division.

The detector RTL (``ipr_detector``) is not yet in the repository. The
intended structure reads each profile once, maps every bin to its lag cell
λ(b), and accumulates the window maxima during the pass from a per-profile
map of window start cells, so that the window decisions after the pass run at
one window a clock.
