Synthesis
=========

The design is synthesized for the 491.52 MHz clock (2,035 ps) at the slow
corner of the ASAP7 PDK, with the RVT standard cells of the SS NLDM libraries
and the constraints of ``syn/ipr_top.sdc``. Every input other than ``clk``
has a maximum input delay of 600 ps, every output a maximum output delay of
600 ps, the minimum delays are 50 ps, and the clock has 50 ps of
uncertainty. ``IPR_MACROS`` is defined, so the RAM wrappers place the macros
of the memory organization (:doc:`../memory`) for each array over 4,096 bits
and keep smaller arrays in registers.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Result
   * - ``make synth``
     - Synthesizes ``ipr_top`` from ``rtl/ipr.f`` and writes the netlist,
       the timing, estimate, cell and memory reports and the log to
       ``build/synth/ipr_top/``.
   * - ``make synth-units``
     - Synthesizes each module of ``syn/units.list`` alone, with its default
       parameters and the same libraries and constraints, into
       ``build/synth/units/<module>/``. One line is printed for each unit,
       then a summary, and both are kept in ``build/synth/units/summary.txt``.

Every module of ``rtl/ipr.f`` is synthesized by one of the two targets,
alone or inside a module of ``syn/units.list``.

A run fails if synthesis stops, if a constraint cannot be applied, if the
log lacks the slack or if a unit misses the clock. Such a unit is marked
``MISSED`` in its line.

The slack is the estimate of synthesis for the placed design, which includes
wires, the clock tree and the buffers that layout will put on nets of high
fan-out. Each line also gives the worst slack of a static timing report of
the netlist as written (``unbuffered``). That report has no such buffers and
no clock tree, so it is far lower than the estimate on nets that drive
many loads (for example the stage tags of the transform) and is not used to
judge the clock. Hold is not timed by synthesis.

Results
-------

The table rows are from ``make synth`` (``ipr_top``) and ``make
synth-units`` (the other modules) on the RTL before the last two timing
fixes, when ``ipr_combiner`` missed 2,035 ps by 20 ps (``c7_pair_high_reg``
to ``c8_beat_reg``) and the top missed it by 20 ps in the third filter of band
extraction. The fixes split the combiner's wide adds across their registers
and decode the filter's row select one stage early, with no added stage.
Synthesis run again after them gives the slacks below. Cells and area of
these runs were not recorded, and the other rows were not run again. The
row of ``ipr_cp_window`` and its worst path are from ``make synth-units`` on
its present RTL, which registers the commands and the read data of the ring
banks (:doc:`fft`).

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Module
     - Slack (ps)
     - Worst path
   * - ``ipr_top`` (``make synth``)
     - 18
     - In ``ipr_cp_window`` before its bank registers,
       ``acc_read_third_reg`` to ``sum_data_reg``
   * - ``ipr_combiner``
     - 9
     - Squares, c1 to c2
   * - ``ipr_band_extract``
     - 5
     -
   * - ``ipr_corr_path``
     - 0
     - Inverse transform

The slack of a few picoseconds is expected, because synthesis trades every
spare picosecond for area. The unbuffered figure is negative in several
units, by up to 1,068 ps at the top and 1,152 ps in ``ipr_corr_path``, on nets
of high fan-out that layout buffers. Which of the two figures layout
confirms is decided by ``make pnr`` (:doc:`pnr`), not here.

.. list-table::
   :header-rows: 1
   :widths: 26 12 14 16 10 14

   * - Module
     - Slack (ps)
     - Cells
     - Area (um2)
     - Macros
     - Unbuffered (ps)
   * - ``ipr_top``
     - -20
     - 963,471
     - 851,084
     - 296
     - -1,068
   * - ``ipr_csr``
     - 29
     - 4,511
     - 594
     - 0
     - 11
   * - ``ipr_desc_fetch``
     - 88
     - 3,452
     - 1,027
     - 2
     - -23
   * - ``ipr_admission``
     - 27
     - 13,227
     - 1,968
     - 0
     - -172
   * - ``ipr_ctx_table``
     - 68
     - 19,879
     - 6,377
     - 4
     - -18
   * - ``ipr_slot_timer``
     - 551
     - 3,060
     - 439
     - 0
     - 557
   * - ``ipr_stream_ingest``
     - 365
     - 32,354
     - 4,750
     - 0
     - 373
   * - ``ipr_band_extract``
     - 9
     - 221,989
     - 32,586
     - 0
     - -257
   * - ``ipr_cp_window``
     - 72
     - 37,738
     - 407,882
     - 120
     - 83
   * - ``ipr_fft``
     - 26
     - 193,856
     - 56,972
     - 21
     - -289
   * - ``ipr_fft_core``
     - 15
     - 195,553
     - 57,206
     - 21
     - -295
   * - ``ipr_root_gen``
     - 24
     - 12,583
     - 1,434
     - 0
     - -120
   * - ``ipr_report_writer``
     - 117
     - 24,745
     - 6,401
     - 2
     - -51
   * - ``ipr_fifo``
     - 882
     - 156
     - 22
     - 0
     - 982
   * - ``ipr_corr_path``
     - 1
     - 227,013
     - 284,056
     - 116
     - -1,152
   * - ``ipr_sc_extract``
     - 6
     - 5,653
     - 912
     - 0
     - 26
   * - ``ipr_spec_store``
     - 813
     - 2,676
     - 214,989
     - 64
     - 773
   * - ``ipr_correlator``
     - 4
     - 183,113
     - 43,345
     - 12
     - -190
   * - ``ipr_combiner``
     - -20
     - 20,075
     - 2,979
     - 0
     - -161
   * - ``ipr_prof_buf``
     - 251
     - 9,293
     - 21,176
     - 40
     - -3
   * - ``ipr_detector``
     - 9
     - 184,551
     - 48,378
     - 31
     - -199
   * - ``ipr_div_pipe``
     - 376
     - 710
     - 111
     - 0
     - 326
   * - ``ipr_div_iter``
     - 809
     - 268
     - 41
     - 0
     - 917

The top contains 194,739 registers and 296 macros, which take 710,674 um2 of
its area by their Liberty views. The standard cells take the remaining
140,410 um2.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Macro
     - Count
     - Placed by
   * - ``fakeram7_2048x39``
     - 184
     - ``ipr_cp_window`` (120), ``ipr_spec_store`` in ``ipr_corr_path`` (64)
   * - ``fakeram_256x128``
     - 58
     - ``ipr_fft`` (21), ``ipr_correlator`` (12) and ``ipr_prof_buf`` (8) in
       ``ipr_corr_path``, ``ipr_detector`` (13), ``ipr_ctx_table`` (2),
       ``ipr_report_writer`` (2)
   * - ``fakeregfile_128x64``
     - 40
     - ``ipr_prof_buf`` in ``ipr_corr_path`` (32), ``ipr_detector`` (6),
       ``ipr_desc_fetch`` (2)
   * - ``fakeram_512x8``
     - 12
     - ``ipr_detector``
   * - ``fakeram7_256x32``
     - 2
     - ``ipr_ctx_table``

Worst paths
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Latest path
   * - ``ipr_top``
     - Decimation-by-3 filter of band extraction,
       ``u_band_extract.u_d3.e2_pair_reg`` through the partial sum add to
       its accumulator rows ``g_acc[4].acc_reg``.
   * - ``ipr_cp_window``
     - Context header input ``ctx_rd_hdr`` through the lane decoding to the
       sample registers of a stream (``gather_reg``).
   * - ``ipr_fft_core``
     - Twiddle register ``tw_cos_reg`` to the partial products of the
       complex multiplier.
   * - ``ipr_corr_path``
     - Complex products of the correlator, ``u_cmul.p4_root_reg`` to
       ``u_cmul.p5_products_reg``.
   * - ``ipr_root_gen``
     - Root table read data ``rt_rd_data`` to the modular multiplier
       register ``x1_reg``.
   * - ``ipr_band_extract``
     - Pair select ``e2_pair_reg`` of the third filter (``u_hb``) through the
       partial sum add to its accumulator rows.
   * - ``ipr_combiner``
     - ``c7_pair_high_reg`` to ``c8_beat_reg``, 20 ps short.
   * - ``ipr_detector``
     - Peak token ``u_peak.token_reg`` to ``u_peak.m5_high_reg``.

The partial sums of ``ipr_bx_fir`` are held in one register row for each
lane, component and pair, selected by the pair, rather than in an array.
Synthesis otherwise infers a memory of up to 17,408 bits from the array,
which is over the 4,096-bit limit for registers and which no macro can
replace, because every row is read, shifted and written back each cycle.
Its latency is unchanged.
