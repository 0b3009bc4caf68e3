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
   * - Delay accuracy in five modes (``make model-accuracy``,
       ``model_accuracy`` kept as a known failure)
     - Over at least 210 peaks a mode, 6 dB above threshold, five modes miss
       ±2 samples in the fixed-point and the double-precision mode alike:
       formats 0 to 2 (worst 19.33 samples, 65.6 % within ±2), format 3 at
       decimation 12 (4.33, 96.2 %) and 3 (3.66, 99.1 %), L = 139 at 15 kHz
       (7.84, 81.4 %) and at 30 kHz (2.41, 96.2 %). The Cramér-Rao bound on
       delay at the scoring level for one stream is 7.31, 1.83, 1.83, 3.68
       and 1.84 samples, and the rms error is 0.75 to 1.15 times the bound
       at each peak's own SNR, so the three-point estimator already reaches
       it and no estimator change was made (:doc:`arith/detector`, Delay
       precision). With eight streams only formats 0 to 2 (bound 2.59) and
       L = 139 at 15 kHz (1.30) still miss. Decisions agree on 100 % of
       52,928.
   * - Layout of the assembled block (``make pnr``)
     - The block is laid out unit by unit, as the requirements allow past
       40,000 cells. The 27 units of ``syn/pnr/units.list`` hold every
       register and macro, which ``make pnr-budgets`` checks. The
       combinational logic of ``ipr_top`` and ``ipr_corr_path`` that joins
       them is timed only by the budgets' allowance of 40 ps a cell, and the
       assembled block, with its clock tree and the wires between the units,
       is neither laid out nor timed. The whole top is far past what one run
       of the flow takes on the machines of the project.
   * - Port budgets and unequal clock trees
     - The port delays of the layout count from one register of each unit,
       so the budgets add up only where the top's clock tree balances the
       trees of the units. Their insertion delays at WC range from 91 ps in
       ``ipr_csr`` to 746 ps in ``ipr_cp_window``, at the launch of each
       unit's worst path. The top's tree is not built.
   * - Mutant M13
     - Waived (``dv/mutants/waived.tsv``). The equivalence proof needs the
       timing, bound and state machine of admission unmatched, so each of
       its 18 output partitions holds both whole admission units, and the
       first did not finish in 20 minutes.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - CI time
     - The requirements aim CI at half an hour. The present suite took
       2,531 s (42.2 minutes) on 8 cores on an idle machine. Its coverage
       step ran 192 tests in 2,522 s, 1,154 s of them in
       ``top_data_independence_long``, whose run sets the step's wall time.
       The suite before successive cancellation took 1,494 s on an idle
       machine. A run beside other simulations at a load of 15 to 22
       ran past the time limits of three jobs.
   * - Simulator runs in CI
     - CI takes the verdict of every simulation test from the Verilator
       coverage build. The simulator runs them under ``make test`` and
       ``make unit``, and in CI only for the mutants and for the tests of
       ``dv/coverage/known_failing.list``. A fault that shows in the
       simulator alone is not found by CI.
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
   * - Spectrum store halves
     - The forward transform has no back-pressure, so a new occasion is kept
       out of a store half that is still in use only by admission's release
       times (:doc:`timing`, Spectrum store halves), which bound the real
       release from above. The store's checker flags an overrun in
       simulation. Under a raised limit this rejects with ``BUDGET`` some
       occasions that release 1.0 accepted and then overwrote.
   * - Bound after an off-period strobe
     - The bound assumes the count runs on through a time jump. After a
       strobe off its period it is not guaranteed for occasions in flight.
   * - Off-period strobe labels
     - The relabelling of the count after a strobe that is off by a number
       of clocks that is not a multiple of four is not specified, and only
       multiples of four are tested.
   * - Area
     - The input ring keeps one ``fakeram7_2048x39`` array per bank, half
       used (120 macros, 406,437 um2), because the array shared by streams s
       and s + 2 failed the CP window unit tests, which feed the kept
       streams faster than band extraction does. Band extraction keeps
       37,888 bits of partial sums in flip-flops, because each row is read,
       changed and written back in one clock.
   * - Formal depth of the report writer
     - ``rw_record_order``, ``rw_record_known`` and ``rw_release_owned`` are
       proved by k-induction with 4 tokens only. With 32 tokens the induction
       step did not finish in 10 minutes, and they are checked to 44 cycles.
       The report writer job takes about 860 s of its 900 s limit on a
       loaded machine. The fetch proof assumes that ``DESC_PROD`` stays
       within 2^14 of the oldest descriptor held.
   * - Latency constants measured at the top only
     - ``T_CS`` and ``T_FE`` are measured only by ``ipr_corr_stage_chk`` in
       the top-level tests, and ``T_FE`` at decimation 3 on two occasions.
       The preamble table's read latency of 3 raised the worst short latency
       of ``top_latency_short`` by 5 clocks, and ``T_DS`` was not measured
       again after it. Every record still meets its bound in every test.
   * - Detector margin at 56 to 68 windows
     - With the three-bank peak store the pass interval of a profile of 56
       to 68 windows at M = 256 equals ``C_D`` exactly, and the pass ends 1
       clock before ``T_DS`` at 56, 59 and 68 windows, because the
       preparation of a profile waits for the window stage three profiles
       back. ``det_margins`` measures these counts and passes, with no
       margin left.
   * - Transform drain term
     - The size-change term of the bound can only be reached after a time
       jump that cancels an occasion. Only an admission unit case covers
       it.
   * - Decimation 3 front end
     - ``T_FE`` at decimation 3 was measured (204 clocks) before the ring
       banks of the CP window were registered, which added 5 to 6 clocks at
       the other decimations, and not since. The limit is 1,152.
   * - Layout port delays
     - The port delays of the layout count from the clock's arrival at one
       register of the unit, not the earliest, so they can be off by the
       tree skew (up to 46 ps seen at WC).
   * - Duplicate roots in random descriptors
     - Random top-level tests can put one root into two root slots (first
       root 69 or 138 at L = 139 with four roots). It is legal input, and
       these tests compare records bit-exactly with the model and score no
       delay, so it gives no false error. The accuracy run draws distinct
       roots.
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
   * - Cancellation after a strobe off its period
     - The release times of the store halves stay valid through a
       realignment because the count runs on, but no test runs a strobe off
       its period during an occasion with ``K`` above zero.
   * - Weak preamble on a neighbouring shift of a strong one, K = 0
     - A window gives one peak, the highest of its own bins. When a preamble
       6 to 20 dB weaker lies on the shift next to a strong one, that bin is
       often the strong preamble's main lobe at the window's edge, which is
       no local maximum, the strong preamble's own peak, which moves to the
       strong preamble's window, or one of its sidelobes, which the leakage
       mask removes, and the weaker preamble is missed. A sidelobe of a
       strong preamble that is itself missed this way can be reported as a
       preamble that was not sent. ``det_near_shift`` fails 1,186 of its
       checks against what was sent (1,127 missed, 25 off by more than
       2 samples, 34 not sent), among them all 24 mid-zone pairs at L = 139
       and 30 kHz. ``top_near_shift`` misses the weaker preamble in 18 of its
       26 occasions (all pairs 6 to 20 dB apart at N_cs = 69, 34 and 23 with
       the strong one undelayed) and finds it in the controls and with
       K = 1, and ``det_gap_near_far`` fails its 15 cases of
       N_cs = floor(L/2). The RTL, ``det_ref.c`` and the reference model
       agree in every record (``dv/known_failing.list``). Taking the highest local maximum of a window
       instead finds only the pairs 6 dB apart and adds false detections,
       so it was not built. Finding these preambles needs more than one
       candidate a window, or the masking set during the pass.
   * - Delay near the whole sequence with N_cs = 0
     - With N_cs = 0 the window is the whole profile, and a preamble delayed
       to within 8 samples of the whole sequence (L = 139 at 30 kHz, 4,088
       to 4,093 of 4,096 samples) is reported at delay 0, because a negative
       position in the window is clamped to zero. Cyclically that delay lies
       3 to 8 samples from 0, outside the ±2 samples of the delay target. No
       test drives it.
   * - Strobe off its period during an occasion
     - The specification lets a strobe off its period realign the streams
       at the announced slot or at the next one, and the testbench accepts
       either outcome for an occasion that meets only that interval, but no
       test places an occasion there.
   * - Schedule after a time jump
     - Occasions cancelled at a time jump keep their place in the latency
       schedule, so a new occasion placed inside a cancelled occasion's
       window can be rejected ``BUDGET`` although its real latency would fit.
