Place and route
===============

The block is laid out unit by unit. The whole of ``ipr_top`` synthesizes to
about 870,000 cells and 395 macros, far past what one run of the stock
OpenROAD-flow-scripts takes on the machines of the project, so each unit of
``syn/pnr/units.list`` is synthesized alone and placed and routed as a block
of its own on the asap7 platform. Every unit takes its netlist from the same
synthesis script as ``make synth-units``, and all of them share one layout
configuration (``syn/pnr/config.mk``) and the constraints of
``syn/ipr_top.sdc`` unchanged, because every unit names its clock port
``clk``. The ports therefore keep the full budget of the top: 600 ps of
maximum and 50 ps of minimum delay on every input and output, and 50 ps of
clock uncertainty for setup and for hold.

Running
-------

``make pnr`` runs every unit of ``syn/pnr/units.list``, two at a time
(``PNR_JOBS``) on four cores each (``PNR_CORES``), then the gate-level
checks of the top (see `Gate-level simulation`_). Each unit leaves its
synthesis, layout, timing and equivalence runs in ``build/pnr/<unit>/`` and
one line in ``build/pnr/summary.txt``. ``PNR_UNITS`` names other units, and
``make pnr-gls`` runs the gate-level checks alone.

A unit passes only if all of the following hold. Anything that cannot be
run or read, such as a missing report or an equivalence run that ends
without an answer, fails the unit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Routing
     - No violation left by the router, none found by a rule check of the
       final layout, and no open or dangling wire.
   * - Timing
     - Worst setup and hold slack of at least 0 ps at the slow (WC) and at
       the fast (BC) corner, each timed alone on the extracted wires of the
       final layout, with no unconstrained endpoint and no loop.
   * - Equivalence
     - The routed netlist, without filler and tap cells, is proved equal to
       the RTL of the unit with ``IPR_MACROS`` defined. Macros are compared
       at their pins. Only a proof counts.

Layout settings
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - Corners
     - WC: SS libraries, 0.63 V, 100 C. BC: FF libraries, 0.77 V, 25 C.
       RVT cells only. The macros have one Liberty view, used at both.
   * - Floorplan
     - 45 % core utilization, square, 2 um margin, placement density 0.60.
   * - Macros
     - Placed by the flow with a 2 um halo, then moved by up to 24 nm so that
       a track of the next metal layer runs 11 nm inside the centre of their
       edge pins (``MACRO_PIN_TRACK_OFFSET``).
   * - Hold buffers
     - Up to 60 % of the cell count in each repair (``HOLD_BUFFER_PERCENT``).
   * - Routing layers
     - M2 to M7, clock from M4, as the platform sets them.

Per-unit changes go into ``syn/pnr/units/<unit>.mk``, which the
configuration reads last.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Unit
     - Setting
     - Reason
   * - ``ipr_ctx_table``
     - Hold buffers up to 100 %
     - 657 input bits feed the write data of 46 macros.
   * - ``ipr_stream_ingest``
     - Hold buffers up to 100 %
     - Every register behind the sample ports needs hold buffers.
   * - ``ipr_report_writer``
     - Macro halo 5 um
     - The eight buffer macros are placed side by side.

The fakeram and fakeregfile macros have 24 nm pins at their very edge, next
to supply rails on the same layer. As placed, the two macros of
``ipr_desc_fetch`` left over 300 spacing faults and shorts at their pins.
Moving them so that a track of the next layer runs 11 nm inside the pin
centre cleared these, which is why every macro is moved after placement. The
same move does not clear the macros of the larger units (see `Results`_).

Hold at the fast corner is the hard side. The port delays are set against
the ideal clock, while the registers behind the ports see the latency of the
unit's clock tree (30 to 360 ps on the units below), so every path from an
input must be delayed by about that latency. Hold repair does this at each
register, not at the port, which costs a few hundred buffers on small units
and 23,000 on ``ipr_stream_ingest``, where it adds 47 % to the area. The
default cap on hold buffers (a fifth of the cells) stopped the repair of
``ipr_desc_fetch`` at -3.5 ps, hence the higher cap, and units with wide
inputs raise it to 100 % in their own file.

Results
-------

All figures are from the final layouts of ``make pnr`` with the settings
above. Cells are the standard cells without fillers and taps, including the
buffers of timing repair, and the area counts these cells and the macros.
The four timing columns give the worst slack in picoseconds. Every unit
that reached a final layout has a total negative slack of 0 at both corners.
``ipr_bx_fir``, ``ipr_corr_cmul`` and ``ipr_det_lane`` are parts of the band
extraction, the correlator and the detector, synthesized alone with their
default parameters. The equivalence run of ``ipr_band_extract`` ended
after 56 minutes without an answer (exit 2), with 29,925 registers of the
RTL unrelated to the netlist, so the unit fails. The checker suggests naming
the reset (``rst_n`` low) in the job, which was not tried.

.. list-table::
   :header-rows: 1
   :widths: 22 9 7 10 8 10 9 10 9 8 10

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Router faults
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Equal
     - Result
   * - ``ipr_csr``
     - 6,125
     - 0
     - 737
     - 0
     - 124.0
     - 56.5
     - 583.0
     - 7.6
     - yes
     - pass
   * - ``ipr_desc_fetch``
     - 6,326
     - 2
     - 1,274
     - 0
     - 96.9
     - 69.4
     - 560.0
     - 4.0
     - yes
     - pass
   * - ``ipr_slot_timer``
     - 4,904
     - 0
     - 598
     - 0
     - 583.8
     - 52.9
     - 1110.1
     - 6.8
     - yes
     - pass
   * - ``ipr_admission``
     - 15,550
     - 0
     - 1,964
     - 0
     - 24.3
     - 66.7
     - 621.6
     - 5.2
     - yes
     - pass
   * - ``ipr_stream_ingest``
     - 57,059
     - 0
     - 6,992
     - 0
     - 405.2
     - 74.3
     - 607.0
     - 6.8
     - yes
     - pass
   * - ``ipr_root_gen``
     - 13,769
     - 0
     - 1,551
     - 0
     - 161.3
     - 50.0
     - 743.7
     - 7.0
     - yes
     - pass
   * - ``ipr_fifo``
     - 218
     - 0
     - 29
     - 0
     - 977.1
     - 35.6
     - 1183.6
     - 8.7
     - yes
     - pass
   * - ``ipr_sc_extract``
     - 10,527
     - 0
     - 1,329
     - 0
     - 327.3
     - 56.3
     - 761.3
     - 5.8
     - yes
     - pass
   * - ``ipr_combiner``
     - 28,792
     - 0
     - 3,808
     - 0
     - 27.1
     - 65.1
     - 747.2
     - 4.1
     - yes
     - pass
   * - ``ipr_div_pipe``
     - 1,234
     - 0
     - 158
     - 0
     - 416.1
     - 41.5
     - 913.3
     - 5.8
     - yes
     - pass
   * - ``ipr_div_iter``
     - 518
     - 0
     - 65
     - 0
     - 1003.2
     - 36.2
     - 1210.2
     - 8.6
     - yes
     - pass
   * - ``ipr_band_extract``
     - 305,635
     - 0
     - 39,743
     - 0
     - 62.0
     - 62.3
     - 649.7
     - 1.1
     - no
     - fail
   * - ``ipr_bx_fir``
     - 112,861
     - 0
     - 14,734
     - 0
     - 116.3
     - 64.2
     - 1067.6
     - 6.9
     - yes
     - pass
   * - ``ipr_corr_cmul``
     - 12,202
     - 0
     - 1,637
     - 0
     - 142.2
     - 68.2
     - 929.3
     - 5.5
     - yes
     - pass
   * - ``ipr_det_lane``
     - 1,859
     - 0
     - 219
     - 0
     - 251.8
     - 37.7
     - 616.8
     - 7.1
     - yes
     - pass

Units with fakeregfile macros do not route, except ``ipr_desc_fetch`` with
two. The router leaves spacing faults, cut spacing faults and shorts on M4
and V4 in front of the edge pins of some of the macros, where the pins are
0.144 um apart and 24 nm from the supply rails inside the macro. Whether a
macro routes depends on where its pins fall against the tracks, but no
offset that was tried cleared every macro, and neither did a 5 um halo nor
vias inside the pins. With shorts left, extraction refuses the layout, so
these units have no timing or equivalence result.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - Unit
     - Macros
     - Router faults
     - Note
   * - ``ipr_ctx_table``
     - 46
     - 533
     - Also needs 11,700 hold buffers against a tree of 166 to 353 ps,
       because its 657 input bits feed the write data of the macros.
   * - ``ipr_report_writer``
     - 8
     - 487
     - With a 5 um halo; 418 with 2 um.
   * - ``ipr_correlator``
     - 15
     - 338
     - 177,000 cells from synthesis.
   * - ``ipr_fft_sdf_stage``
     - 24
     - 697
     - Default parameters.
   * - ``ipr_prof_buf``
     - 64
     - over 4,000
     - Stopped in the sixth round of the router.

Gate-level simulation
---------------------

``make pnr-gls``, which ``make pnr`` runs after the units, synthesizes
``ipr_top`` by the same script as ``make synth`` (or takes the netlist named
by ``PNR_GLS_NETLIST``) and runs two simulations on that netlist: a reset
check and one top-level test. The step fails unless both pass. Both start
from unknown register and memory contents and run in four states with the
cell models of the PDK listed in ``syn/pnr/cells.f`` (timing checks off)
and the memory models of ``syn/pnr/macro_models.v``.

The memory models hold their read data while not enabled and replace the
word on a write, as the wrappers without macros do. The models of the
platform do not fit the pins of the fakeregfile macros and return unknown
data whenever a memory is not enabled, so they are not used.

The reset testbench ``syn/pnr/ipr_top_reset_tb.sv`` holds ``rst_n`` low for
16 cycles with every input at 0, then keeps the block idle for 64 cycles. It
checks every valid, ready and ``irq`` output at each edge:

* from the second edge in reset, each is known and low;
* after reset, each is known;
* after the idle cycles, every ``s_axis_rx_tready`` bit is high and the
  response valids, the memory request valids and ``irq`` are low.

The same testbench passes on the RTL, and fails with every output unknown
when ``rst_n`` is never asserted, so the check can fail.

The top-level test runs the testbench of ``dv/top`` on the netlist through
``syn/pnr/ipr_top_tb_gls.f``, which lists the netlist, the cell models and
the memory models in place of the RTL. The protocol and reset checkers are
bound to the ports of ``ipr_top``, so they check the netlist too. The test is
``top_main_path`` with the seed of its line in ``dv/lists/top.list``
(``PNR_GLS_TEST`` names another). It is the shortest top-level test that
pushes descriptors, runs occasions end to end and compares their records
with the model: a C0 and an A1 occasion at 30 kHz, with one preamble each,
give two records, and the warm-up slot takes the first 248,379 cycles. It
passes on the same rule as every simulation.

The simulator runs this netlist at about 135 cycles a second, with one
thread as with four, so the test takes 55 minutes and the whole step,
with synthesis, 61 minutes. Its two-state mode
with a random start and Verilator were tried and are not faster on a netlist
of this size. Both grew past 8 GB, and the Verilator build was stopped
after 26 minutes, before its model was written.

.. list-table::
   :header-rows: 1
   :widths: 22 30 12 14 10

   * - Test
     - Netlist
     - Cycles
     - Wall time
     - Result
   * - Reset check
     - 909,316 cells, 1,331 macros
     - 80
     - 7 s
     - pass, 95 checks
   * - ``top_main_path``
     - 909,316 cells, 1,331 macros
     - 428,061
     - 56 min
     - pass, 2 records compared

The netlist in the table is the one of ``make synth`` on the final RTL,
given to the step by ``PNR_GLS_NETLIST``. On the netlist the test compares both records word by word with the model
and measures the same worst latency as on the RTL, 2,050 clocks.

Planted fault
~~~~~~~~~~~~~

``make pnr-gls-fault`` shows that the test on the netlist can fail. It
copies the netlist into ``build/pnr/gls_fault/``, changes one cell of the
copy and runs the same test on it, in the same way as ``make pnr-gls``. The
cell, the pin and the change are set by ``PNR_GLS_FAULT`` (an instance name,
a pin and ``0``, ``1`` or ``invert``). A constant replaces the net of an input
pin, and ``invert`` puts an inverter behind an output pin. The step passes
only if the test ends with ``TEST FAILED``, so a build error or a time-out
does not count.

The default fault ties the data pin of the register
``u_report_writer.u_issue.gen_hdr0_reg[16]`` to 0. That register holds bit 0 of
``NDET`` in word 0 of the record being written, and both records of
``top_main_path`` have one detection, so each should be written with
``NDET`` = 0 and differ from the model.

The run below used the netlist of ``make synth`` on the RTL before the
correlator, report writer and detector splits (909,316 cells, 1,331 macros),
in which the register was ``u_report_writer.gen_hdr0_reg[16]``. The copy
differs from that netlist in this one pin. The netlist without the fault was
not simulated again, and the passing run above was on a netlist of the same
size. Both records were compared and each differed from the model in word 0 alone,
which held 0 where ``NDET`` = 1 was expected, so the scoreboard failed both
and the test ended with ``TEST FAILED``.

.. list-table::
   :header-rows: 1
   :widths: 28 22 28 12 10

   * - Fault
     - Test
     - Seen
     - Wall time
     - Result
   * - ``D`` of ``u_report_writer.gen_hdr0_reg[16]`` tied to 0
     - ``top_main_path``, seed 1017
     - Word 0 of both records 00000000 against 00010000, 4 errors
     - 119 min
     - fails as it should

The wall time is that of a machine shared with other runs, on which the
simulation had a half to nine tenths of one core. The same test on the
netlist without the fault took 56 minutes.

Not run
-------

* The whole of ``ipr_top`` was not laid out, nor were ``ipr_fft``,
  ``ipr_fft_core``, ``ipr_corr_path``, ``ipr_detector``, ``ipr_cp_window``
  and ``ipr_spec_store``. All of these hold macros, which do not route at
  present.
* Only ``top_main_path`` runs on the netlist, and no routed netlist was
  simulated. The netlist runs have no timing.
* Only the rule check of the router was run. There is no DRC or LVS deck for
  asap7 beyond the flow's, and the GDS was not checked in KLayout.
* Each unit is proved against its own RTL. The units are not proved
  together as ``ipr_top``.
* The macros have a single Liberty view, so their timing is the same at both
  corners.
