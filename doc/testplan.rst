Test plan
=========

Every test is one line of a list in ``dv/lists/`` and runs from a random
initial register state with a fixed seed. ``make test`` runs them all and
``make unit T="..."`` a selection. A simulation test passes only when the
simulator exits cleanly, the log reports ``TEST PASSED`` and no bound
assertion has failed. Expected values come from the reference model
(``dv/model``) at the top level and from each unit's own C reference in the
unit tests, never from the design.

Top level
---------

The top-level testbench (``dv/top``) drives the block through its ports only.
Every test compares every record word for word with the model and checks the
three invariants: exactly one record per frequency occasion of every
descriptor in descriptor order, a clean undelayed preamble detected once at
its own index, and every record acknowledged within the bound of
:doc:`timing` after the nominal cycle of the occasion's last sample.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - What they add
   * - ``top_main_path``, ``top_c0_l14``, ``top_layouts``
     - The main path with C0 and A1, the occasion on the 0.5 ms instant, and
       the directed layouts of configurations 76 (A3) and 149 (C0 at 30 kHz).
   * - ``top_random_1`` to ``_3``, ``top_random_modes_1`` to ``_4``
     - Random occasions over every row of the mode table, FDM, masks, roots,
       N_cs, UE delays, powers, frequency offsets, multipath, noise, jitter
       and memory back-pressure.
   * - ``top_window_edge``, ``top_ncs_zero``, ``top_near_far``,
       ``top_full_scale``, ``top_desc_change``, ``top_alias``
     - The corner cases: delays at a window edge (also with the highest bin
       on an end bin that no window holds), N_cs = 0, two preambles
       20 dB apart on one root, saturated input, descriptor changes between
       back-to-back C0 occasions, restricted-set alias windows.
   * - ``top_zone_end``
     - A clean preamble 7.5, 6, 4 and 2.5 samples before the end of its zone
       (L = 139 at 30 kHz, N_cs = 17, four streams), beyond the two-sample
       edge tolerance of the detector. It must be detected at its own index
       within ±2 samples of its delay, and no other preamble may be.
   * - ``top_gap_shift``
     - A clean preamble 0 to 4 samples late on the last shift of a root
       whose lags before its window lie in no zone (L = 139 at 30 kHz,
       N_cs = 34, C_v = 102, four streams). It must be detected at its own
       index within ±2 samples of its delay, and no other preamble may be.
   * - ``top_near_shift``
     - A preamble with no delay and a weaker one on the neighbouring shift
       of one root, whose window edge the strong main lobe reaches
       (L = 139 at 30 kHz, N_cs = 69, 34 and 23, 6 to 20 dB apart, four
       streams), and controls on shifts that are not neighbours and with
       K = 1. Both must be detected at their own index, the weaker one within
       ±2 samples of its delay, and no other preamble may be. The weaker one
       is missed under the detection rule in 18 of the 26 occasions (a known
       failure).
   * - ``top_reject``, ``top_desc_error``, ``top_write_error``
     - Every reject reason, a descriptor read error with halt and queue
       reset, a record write error.
   * - ``top_commit``, ``top_report_stall``
     - Shadow settings committed while occasions are queued, and a stalled
       report ring with drops and resume.
   * - ``top_hard_reset``, ``top_soft_reset``
     - ``rst_n`` and the soft reset in mid-traffic, each followed by a
       register access in the first cycle after it.
   * - ``top_stream_gap``, ``top_stream_overflow``, ``top_stream_slip``
     - Stream errors in mid-occasion on one stream.
   * - ``top_slip_late``, ``top_slip_early``
     - A first-of-slot sample three rounds late or early on one stream,
       with valid occasions of that slot after the round of the slip.
   * - ``top_slip_all_late``
     - Every stream three rounds late at one slot start, with occasions of
       the previous slot on stream 0 alone and on stream 7 alone whose
       records are still unwritten at the slip, and a valid occasion on
       every stream after it.
   * - ``top_slip_late_early``
     - Late slips followed by early slips in the next round, first on
       streams 6 and 7, whose lanes come last in a round, then late on every
       stream and early on streams 0 to 5. Occasions whose windows closed
       before the slips, occasions on streams that held and dropped their
       early sample, on streams that slipped late only and after the
       realignment, the slip count and the interrupt.
   * - ``top_first_slot``, ``top_first_slot_early``, ``top_first_slot_late``,
       ``top_first_slot_running``, ``top_first_slot_soft_reset``
     - An occasion in the slot announced by the first strobe after ``rst_n``
       or after the release of a soft reset, with sample 0 on time, 8 clocks
       early or late, or the streams running before the strobe.
   * - ``top_slip_freed``, ``top_qreset_offer``
     - A slip that marks an occasion after its records were written and its
       context freed, and queue resets at every offset against four
       descriptors in flight.
   * - ``top_sfn_jump``, ``top_sfn_wrap``, ``top_strobe_off``,
       ``top_jump_schedule``
     - Time jumps, the frame number wrap and an early strobe.
   * - ``top_latency_short``, ``top_latency_long``
     - The latency targets, printed as ``MEASURE`` lines.
   * - ``top_lat_<format>_<scs>``
     - The short target for formats A1, A2, A3, B1, B4, C0 and C2 at 15 and
       30 kHz with FDM 8, 8 streams and 4 roots, occasions as close as the
       order rule allows, 48 of them for A1 and B1 at 30 kHz. A ``MEASURE``
       line per test gives the worst record time and the model's bound.
       Cover points ``cp_class_short``, ``cp_mode_15k_139``,
       ``cp_mode_30k_139``, ``cp_fdm_8`` and ``cp_mask_8_streams``.
   * - ``top_data_independence``, ``top_data_independence_wide``,
       ``top_data_independence_long``
     - Latency that depends only on the descriptor: three sequences that
       together hold every format and every row of the mode table, each run
       on noise, on a strong preamble for every preamble and on clipped
       input, with the B response time of every record equal in the three
       runs. Occasions with few preambles a table, and the long sequences on
       one root, must detect at least half of their preambles on strong
       preambles and a different number on noise, and the detection counts
       are printed.
       Cover points ``cp_class_short``, ``cp_class_long``, every
       ``cp_mode_<scs>_<L>[_wide]``, ``cp_fdm_1`` to ``cp_fdm_8``,
       ``cp_mask_1_stream``, ``cp_mask_8_streams``, ``cp_ncs_zero`` and
       ``cp_two_detections_one_root``.
   * - ``top_size_change``
     - Occasions of 8,192-point forward transforms followed as closely as
       the order rule allows by 2,048- and 4,096-point ones, each record
       checked against the model's bound.
   * - ``top_sic_skirt``
     - Successive cancellation with K = 1 of a UE on the last bin of its
       window, 40 dB over the first search's noise, with delay errors up to
       an eighth of a bin and with a second path at -6 dB one bin later,
       in the next window. Only the UE's own preamble may be detected.
   * - ``top_sic_shift``
     - A dominant cancelled preamble whose removal changes the
       normalisation shift, so the first search's exponent (``EXP1``) and
       the second's differ.
   * - ``top_sic_gamma``
     - γ of 25 dB, above 4L/3, committed through ``GAMMA``. One strong
       preamble on each of four roots in turn must be cancelled, although
       it stands less than γ over the frequency occasion's noise.
   * - ``top_sic_store_halves``
     - Back-to-back two-symbol A1 occasions at 30 kHz, FDM 8, 8 streams,
       4 roots, K = 4, with ``LIMIT_SHORT`` raised. The occasions whose
       store half is released too late are ``BUDGET`` under the raised
       limit, and the store checkers see no overwrite.
   * - ``top_sic_near_far``, ``top_sic_k_change``, ``top_sic_stream_gap``,
       ``top_sic_full_scale``
     - Two preambles of one root 20 dB apart with K = 2, K changing between
       back-to-back C0 occasions and between occasions with and without
       cancellation, a stream gap in an occasion with K = 4, and clipped
       input with K = 4.
   * - ``top_sic_soft_reset``, ``top_sic_hard_reset``
     - Soft reset and ``rst_n`` in the cancellation phase of an FDM 8
       occasion with K = 4, placed by the terms of the bound, each followed
       by a register access in the first cycle after it, the cancellation
       level's reset or surviving value, and occasions with cancellation.
   * - ``top_sic_random_1`` to ``_3``
     - The random short occasions of ``top_random_1`` with K drawn from 0
       to 4 for each descriptor and up to six UEs.
   * - ``top_sic_latency_long``, ``top_sic_latency_short``
     - The latency targets with K = 4, every record against its bound and
       the stage checkers on every term: format 0, FDM 1, 8 streams,
       8 roots within 73,728 clocks, and 14 back-to-back short occasions
       at 30 kHz, L = 139, FDM 2, 8 streams, 4 roots within 24,576 clocks,
       all accepted under the reset limits and fabric allowance. Each
       prints a ``MEASURE`` line with the worst record time and the bound.
   * - ``top_sic_data_independence``
     - Six descriptors with K = 1 to 4 run as in ``top_data_independence``.
       The model cancels nothing on noise and exactly K preambles of every
       frequency occasion on strong preambles, and every record time is the
       same in the three runs.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - Unit
   * - ``csr_regs``, ``csr_commit``, ``csr_soft_reset``
     - Registers, shadow set, soft reset.
   * - ``fetch_flow``, ``fetch_err``
     - Descriptor fetch.
   * - ``ctx_lifecycle``
     - Context table.
   * - ``rw_flow``, ``rw_drop``
     - Report writer.
   * - ``adm_main``, ``adm_seed3``, ``adm_seed7``, ``adm_seed11``
     - Admission: timing of every format, every reason, the bound.
   * - ``tm_jump``, ``ing_errors``, ``ing_first_slot``, ``ing_late_slip``,
       ``bx_modes``, ``bx_damage``, ``bx_slip``
     - Slot timer, stream ingest, band extraction.
   * - ``fft_core_*``, ``cp_window_*``
     - Transform core at every size in both directions, CP window.
   * - ``spec_store``, ``sc_extract``, ``combiner``, ``correlator_*``,
       ``corr_path_*``
     - Correlation path, with the transform core and alone.
   * - ``det_root_gen``, ``det_model``, ``det_div``, ``det_rtl``,
       ``det_rate``, ``det_b2b``, ``det_latency``, ``det_reset_sweep``,
       ``det_prep_walk``
     - Root generator and detector, bit-exact, rate and latency.
   * - ``det_edge``
     - Clean preambles a few samples before the end of their zone, each
       detected at the preamble and delay the window assignment gives.
   * - ``det_gap``
     - Clean preambles next to lags of no window, on the last shift and at
       the end of the zone of C_v = 0 for every unrestricted N_cs, with a
       weaker preamble, a plateau and alias windows.
   * - ``det_gap_near_far``
     - The near-far pairs of the gap sweep with N_cs = floor(L/2), where the
       preamble on the last shift lies 20 dB below one on C_v = 0 and is
       missed under the detection rule (a known failure).
   * - ``det_gap_edges``
     - Clean preambles whose highest bin lies in no window, next to a
       window's first or end bin, at quarter edges, at bin M - 1 and in gaps
       of one bin, each given by the reference with the peak on the intended
       bin and, where it has a delay, detected alone at its own index within
       ±2 samples.
   * - ``det_near_shift``
     - A strong and a weaker preamble on neighbouring shifts for every
       unrestricted N_cs, compared with the reference and with what was sent
       (a known failure), and shaped and random profiles at quarter edges,
       window edges and bins of no window.
   * - ``det_timing``, ``det_margins``
     - Detector timing that does not follow the data, and the pass interval
       and start against ``C_D`` and ``T_DS`` for tables of many windows.
   * - ``formal_*``
     - The formal properties as concurrent assertions in simulation.
   * - ``model_test``, ``model_check``, ``model_accuracy``
     - The reference model's own tests, its NumPy cross-checks and the
       accuracy run.
   * - ``coverage_report``
     - The verdict of the coverage report on small data files with every
       cover point hit, with one missed and with none.

Mutants
-------

``make mutants`` applies the deliberate test bugs of
``dv/mutants/mutants.tsv`` one at a time to a copy of the repository and runs
each row's tests there (``dv/mutants/README.rst``).
