Synthesis
=========

The design is synthesized for the 491.52 MHz clock (2,035 ps) at the slow
corner of the ASAP7 PDK, with the RVT standard cells of the SS NLDM libraries
and the constraints of ``syn/ipr_top.sdc``. Every input other than ``clk``
has an input delay of 600 ps, every output an output delay of 600 ps, and the
clock has 50 ps of uncertainty. ``IPR_MACROS`` is defined, so the RAM
wrappers place a fakeram or fakeregfile macro for each array over 4,096 bits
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

Every unit and the top meet 2,035 ps by the synthesis estimate
(``make synth`` for ``ipr_top``, ``make synth-units`` for the rest). The
slack of a few picoseconds is expected, because synthesis trades every spare
picosecond for area. The unbuffered figure is negative in several units, by
up to 3,028 ps at the top, on nets of high fan-out that layout buffers. Which
of the two figures layout confirms is decided by ``make pnr``
(:doc:`pnr`), not here. The rows of ``ipr_top``, ``ipr_desc_fetch``,
``ipr_admission``, ``ipr_root_gen`` and ``ipr_detector`` are from the
current RTL; the other units have not changed since their rows were taken.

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
     - 21
     - 909,316
     - 564,911
     - 1331
     - -3,028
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
     - 5
     - 12,615
     - 1,874
     - 0
     - -191
   * - ``ipr_ctx_table``
     - 593
     - 4,602
     - 11,903
     - 46
     - 482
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
     - 1
     - 42,280
     - 170,781
     - 480
     - -63
   * - ``ipr_fft``
     - 34
     - 185,163
     - 40,357
     - 51
     - -2,166
   * - ``ipr_fft_core``
     - 2
     - 186,877
     - 40,476
     - 51
     - -2,089
   * - ``ipr_corr_path``
     - 1
     - 215,422
     - 228,974
     - 591
     - -2,889
   * - ``ipr_sc_extract``
     - 6
     - 5,653
     - 912
     - 0
     - 26
   * - ``ipr_spec_store``
     - 367
     - 8,229
     - 177,074
     - 512
     - 128
   * - ``ipr_correlator``
     - 19
     - 177,229
     - 29,692
     - 15
     - -230
   * - ``ipr_combiner``
     - 0
     - 19,860
     - 2,949
     - 0
     - -136
   * - ``ipr_prof_buf``
     - 467
     - 5,881
     - 18,461
     - 64
     - 577
   * - ``ipr_root_gen``
     - 10
     - 12,602
     - 1,433
     - 0
     - -85
   * - ``ipr_detector``
     - 7
     - 145,826
     - 68,211
     - 170
     - -3,026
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
   * - ``ipr_report_writer``
     - 208
     - 20,963
     - 5,243
     - 8
     - 4
   * - ``ipr_fifo``
     - 882
     - 156
     - 22
     - 0
     - 982

The top contains 170,928 registers and 395 macros, which take 673,936 um2 of
its area. The standard cells take the remaining 126,252 um2.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Macro
     - Count
     - Placed by
   * - ``fakeram7_2048x39``
     - 184
     - ``ipr_cp_window`` (120), ``ipr_spec_store`` (64)
   * - ``fakeregfile_128x64``
     - 184
     - ``ipr_prof_buf`` (64), both ``ipr_fft_core`` instances (54),
       ``ipr_detector`` (40), ``ipr_ctx_table`` (16),
       ``ipr_report_writer`` (8), ``ipr_desc_fetch`` (2)
   * - ``fakeregfile_64x64``
     - 27
     - ``ipr_ctx_table``, both ``ipr_fft_core`` instances, ``ipr_detector``

Worst paths
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Latest path
   * - ``ipr_top``
     - Complex products of the correlator, ``u_cmul.p4_y_reg`` to
       ``u_cmul.p5_products_reg``.
   * - ``ipr_cp_window``
     - Bank select ``acc_read_third_reg`` through the accumulate add to
       ``sum_data_reg``.
   * - ``ipr_fft_core``
     - Twiddle register to the partial products of the complex multiplier.
   * - ``ipr_root_gen``
     - ``lcode_reg`` to the first products ``prod1_reg``.
   * - ``ipr_band_extract``
     - Pair select ``e2_pair_reg`` of the decimation-by-3 filter through the
       partial sum add to its row registers.
   * - ``ipr_combiner``
     - ``c2_square_reg`` to ``c3_power_reg``.
   * - ``ipr_detector``
     - ``log2n_reg`` to ``u_scan.r2_boundary_reg``.

The partial sums of ``ipr_bx_fir`` are held in one register row for each
lane, component and pair, selected by the pair, rather than in an array.
Synthesis otherwise infers a memory of up to 17,408 bits from the array,
which is over the 4,096-bit limit for registers and which no macro can
replace, because every row is read, shifted and written back each cycle.
Its latency is unchanged.
