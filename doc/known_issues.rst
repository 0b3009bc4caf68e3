Known issues
============

This is the one list of missed targets, failing tests kept in the suite,
features not yet built and weaknesses found. Each entry has a line and a
reason. Figures name the make target that measured them.

Targets and checks not met
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Delay accuracy on a few noisy peaks (``model_accuracy``, known
       failure)
     - ``make model-accuracy`` misses ±2 samples for peaks 6 dB above
       threshold on one peak each in two modes: formats 0 to 2 at 1.25 kHz
       (2.12 samples, one bin is 96 samples) and L = 139 at 15 kHz (2.77).
       The double-precision mode misses on the same peaks (2.12 and 2.74),
       so the three-point estimator at that signal-to-noise ratio, not the
       fixed-point arithmetic, sets the figure. Every other mode is within
       1.48 samples, and decisions agree on 100% of 10,240.
   * - Layout of units with many macros (``make pnr``)
     - ``ipr_ctx_table`` (533 router faults), ``ipr_report_writer`` (418),
       ``ipr_correlator`` (338), ``ipr_fft_sdf_stage`` (697) and
       ``ipr_prof_buf`` (over 4,000) do not route clean: the faults sit at
       the edge pins of the fakeram and fakeregfile macros. Two attempts
       (a pin-snap hook and wider halos) did not clear them. Twelve units
       pass every check at both corners; see :doc:`units/pnr`.
   * - Equivalence of ``ipr_band_extract`` after layout (``make pnr``)
     - The routed netlist meets timing at both corners, but the equivalence
       check ended without an answer (exit 2), which counts as a failure.
   * - Whole block not laid out
     - ``ipr_top`` (about 900,000 cells and 1,331 macros) was not placed and
       routed. Its synthesized netlist passes the gate-level reset check and
       ``top_main_path`` from unknown state (``make pnr-gls``, 55 minutes),
       without timing.
   * - Raw timing of high fan-out nets (``make synth``)
     - Synthesis meets 2,035 ps by its placed estimate in every unit, but
       its unbuffered timing is negative by up to 3,033 ps at the top
       (transform stage tags, detector selects). Only the units listed as
       passing in :doc:`units/pnr` are confirmed after layout.
   * - CI run time
     - ``.ci/run`` took about 35 minutes on 8 cores (test 2, formal 4,
       mutants 6, coverage 23), over the half hour aimed at. Coverage builds
       the top-level testbench once for each of its 34 tests, about two
       minutes of compiling each, because a model of every test ran six
       times slower. On fewer cores it takes longer.
   * - Mutants M13 and M16
     - Two reset-value mutants are waived as equivalent without a machine
       proof (``dv/mutants/waived.tsv``).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Stream loss inside the fill band
     - With jitter of ±8 samples, a loss or insertion of up to about 11
       samples keeps the fill level inside its band and is found only at the
       next first-of-slot check. Occasions whose records have started by
       then are reported as good and only the slip status, counter and
       interrupt tell of it.
   * - Input ring sharing
     - Two 8,192-point occasions that share a ring bank stay clear of each
       other only because of the minimum occasion length and spacing. The
       bank-clash assertion checks it in simulation.
   * - Spectrum store overrun
     - The forward transform has no back-pressure, so a new occasion is kept
       out of a store half that is still in use only by the latency budget.
       A checker flags it in simulation.
   * - Bound after an off-period strobe
     - The bound assumes the count runs on through a time jump. After a
       strobe off its period it is not guaranteed for occasions in flight.
   * - Port timing of the units
     - The port delays are relative to the ideal clock, so hold repair adds
       many buffers behind the inputs of some units (23,000 on
       ``ipr_stream_ingest``).
   * - Area
     - The band extraction keeps about 38 kbit of filter partial sums in
       flip-flops, the detector about 150 kbit of per-profile state, and
       the context headers are five RAM copies of 16 x 371 bits on mostly
       empty macro tiles.
   * - Formal depth
     - Record order of the report writer (``rw_record_order``,
       ``rw_record_known``) and ``rw_release_owned`` are checked only to 20
       cycles with four-beat records and to 44 cycles with full records. Its
       burst and beat properties and the descriptor fetch are proved
       (:doc:`verification`). The fetch proof assumes that ``DESC_PROD``
       stays within 2^14 of the oldest descriptor held, so the wrap of the
       16-bit index with a descriptor held is not covered.
   * - Off-period strobe labels
     - The relabelling of the count after a strobe that is off by a number
       of clocks that is not a multiple of four is not specified, and only
       multiples of four are tested.
   * - Transform drain term
     - The size-change term of the bound cannot change a bound in any
       sequence that the order rule allows: the next occasion's last sample
       always lies at least 1,600 clocks past the drain. Only the admission
       unit test, which places occasions without that spacing, tells the
       term apart. The same-size spacing also rests on the order rule.
   * - Mutant M27
     - The detector tests kill M27 from the random start state of the
       simulator runs, but not from every start state (it survives a run
       from zero), so the kill depends on the list seed.
   * - Seeds across simulators
     - A list seed gives different random stimulus in the simulator and in
       the coverage build, so a random test covers other cases in each and a
       failure seen in one is reproduced in the other only by recording the
       draws.
   * - Sequence operators in the coverage build
     - Verilator 5.052 was seen to match a goto repetition (``[->1]``) past
       its first hit and to miss a violation of ``[*0:$]``. The checkers
       run in both simulators, but a checker with these operators may stay
       silent in the coverage build.
   * - Netlist test
     - Only ``top_main_path`` runs on the synthesized netlist, without
       timing, and it was not shown to fail with a fault planted in the
       netlist. No routed netlist was simulated.
   * - Late verdict after a very long wait
     - A descriptor that has a context and is already late, then waits more
       than 2^31 samples (17.5 s) for space in the token queue, sees the sign
       of its late test turn back and can be accepted (:doc:`units/adm`).
   * - Queue of occasion ends
     - Admission's queue of ends follows the arm queue on the assumptions
       that the arm queue holds 16 entries, fires an entry at least three
       cycles after writing it and never fires in the cycle of a time jump.
       The checker ``ipr_adm_order_chk`` asserts this in the admission unit
       test only, and it is not proved.
   * - Schedule after a time jump
     - Occasions cancelled at a time jump keep their place in the latency
       schedule, so a new occasion placed inside a cancelled occasion's
       window can be rejected ``BUDGET`` although its real latency would fit.
