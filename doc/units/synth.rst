Synthesis
=========

The design is synthesized for the 491.52 MHz clock (2,035 ps) at the slow
corner of the ASAP7 PDK, with the RVT standard cells of the SS NLDM libraries
and the constraints of ``syn/ipr_top.sdc``. The clock has 50 ps of
uncertainty. The ports of the design take their delays from
``syn/port_budgets.tsv``: 600 ps on every input and output of ``ipr_top``,
and on the units the budgets that add up between them (:doc:`pnr`,
Constraints). Every input is driven by a ``BUFx2_ASAP7_75t_R`` and every
output loaded with 10 fF. ``IPR_MACROS`` is defined, so the RAM wrappers place the macros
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

The top row is from ``make synth`` and the unit rows from
``make synth-units``, both on the present RTL under the port budgets. The
top meets the clock with 83 ps of estimated slack.

The slack of a few picoseconds is expected, because synthesis trades every
spare picosecond for area. The unbuffered figure is negative in several
units, by up to 1,003 ps at the top and 536 ps in ``ipr_corr_path``, on
nets of high fan-out that layout buffers. Which of the two figures layout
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
     - 83
     - 1,130,987
     - 897,582
     - 303
     - -1008
   * - ``ipr_csr``
     - 23
     - 4,463
     - 622
     - 0
     - -111
   * - ``ipr_desc_fetch``
     - 11
     - 3,342
     - 1,019
     - 2
     - -75
   * - ``ipr_admission``
     - 1
     - 14,602
     - 2,263
     - 0
     - -148
   * - ``ipr_ctx_table``
     - 8
     - 22,926
     - 6,815
     - 4
     - -116
   * - ``ipr_slot_timer``
     - 49
     - 3,104
     - 440
     - 0
     - -23
   * - ``ipr_stream_ingest``
     - 5
     - 34,955
     - 5,029
     - 0
     - -68
   * - ``ipr_band_extract``
     - 20
     - 221,611
     - 32,918
     - 0
     - -226
   * - ``ipr_cp_window``
     - 28
     - 37,759
     - 407,884
     - 120
     - -176
   * - ``ipr_fft``
     - 6
     - 194,009
     - 57,004
     - 21
     - -193
   * - ``ipr_fft_core``
     - 2
     - 193,227
     - 56,968
     - 21
     - -200
   * - ``ipr_root_gen``
     - 0
     - 12,520
     - 1,429
     - 0
     - -92
   * - ``ipr_canceller``
     - 22
     - 57,997
     - 15,661
     - 27
     - -127
   * - ``ipr_report_writer``
     - 1
     - 27,543
     - 6,791
     - 2
     - 52
   * - ``ipr_fifo``
     - 223
     - 156
     - 22
     - 0
     - 290
   * - ``ipr_corr_path``
     - 13
     - 227,385
     - 287,033
     - 92
     - -536
   * - ``ipr_sc_extract``
     - 2
     - 5,665
     - 912
     - 0
     - -13
   * - ``ipr_spec_store``
     - 249
     - 8,090
     - 215,922
     - 64
     - 95
   * - ``ipr_correlator``
     - 4
     - 187,885
     - 43,867
     - 12
     - -228
   * - ``ipr_combiner``
     - 8
     - 20,532
     - 3,041
     - 0
     - -111
   * - ``ipr_prof_buf``
     - 3
     - 9,805
     - 23,478
     - 16
     - -294
   * - ``ipr_detector``
     - 18
     - 274,194
     - 73,100
     - 35
     - -288
   * - ``ipr_div_pipe``
     - 146
     - 710
     - 111
     - 0
     - 105
   * - ``ipr_div_iter``
     - 178
     - 269
     - 42
     - 0
     - 281

The top contains 232,449 registers. Its macros take 731,743 um2 of its area
by their Liberty views, and the standard cells take the remaining
165,839 um2.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Macro
     - Count
     - Placed by
   * - ``fakeram7_2048x39``
     - 187
     - ``ipr_cp_window`` (120), ``ipr_spec_store`` in ``ipr_corr_path`` (64),
       ``ipr_detector`` (3)
   * - ``fakeram_256x128``
     - 67
     - ``ipr_fft`` (21), ``ipr_correlator`` (12) and ``ipr_prof_buf`` (16) in
       ``ipr_corr_path``, ``ipr_detector`` (14), ``ipr_ctx_table`` (2),
       ``ipr_report_writer`` (2)
   * - ``fakeregfile_128x64``
     - 35
     - ``ipr_canceller`` (27), ``ipr_detector`` (6), ``ipr_desc_fetch`` (2)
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
     - Decimation 3 filter of band extraction, ``u_band_extract.u_d3.e2_select_reg``
       through the partial sum add to its accumulator rows
       ``g_acc[13].acc_reg``.
   * - ``ipr_cp_window``
     - Context header input ``ctx_rd_hdr`` through the lane decoding to the
       sample registers of a stream (``gather_reg``).
   * - ``ipr_fft_core``
     - Twiddle register ``tw_cos_reg`` to the partial products of the
       complex multiplier (``g_product[2].high_reg``).
   * - ``ipr_corr_path``
     - Butterfly register of the inverse transform's second stage to the
       partial products of its complex multiplier.
   * - ``ipr_root_gen``
     - Length code ``lcode_reg`` to the modular product ``prod1_reg``.
   * - ``ipr_band_extract``
     - Pair select ``u_hb.e2_select_reg`` of the third filter through the
       partial sum add to its accumulator rows.
   * - ``ipr_combiner``
     - Input ``ix_first`` to the output ``acc_rd_addr``, between the port
       budgets.
   * - ``ipr_detector``
     - Noise index ``u_records.noise_index_reg`` through the γ product to
       ``u_records.gamma_high_reg``.

The partial sums of ``ipr_bx_fir`` are held in one register row for each
lane, component and pair, selected by the pair, rather than in an array.
Synthesis otherwise infers a memory of up to 17,408 bits from the array,
which is over the 4,096-bit limit for registers and which no macro can
replace, because every row is read, shifted and written back each cycle.
Its latency is unchanged.
