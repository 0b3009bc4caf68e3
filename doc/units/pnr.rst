Place and route
===============

The block is laid out unit by unit. The whole of ``ipr_top`` is far past
what one run of the stock OpenROAD-flow-scripts takes on the machines of the
project (:doc:`synth` gives its size), so each unit of
``syn/pnr/units.list`` is synthesized alone and placed and routed as a block
of its own on the asap7 platform. The list holds every module of
``rtl/ipr.f``, alone or inside a unit (see `Coverage`_). Every unit takes
its netlist from the same synthesis script as ``make synth-units``, and all
of them share one layout configuration (``syn/pnr/config.mk``) and the
constraints of ``syn/ipr_layout.sdc`` (see `Constraints`_).

Running
-------

``make pnr`` first checks the port budgets (see `Checking the budgets`_)
and lays out no unit if they do not add up. It then runs every unit of
``syn/pnr/units.list``, two at a time
(``PNR_JOBS``) on four cores each (``PNR_CORES``). Each unit leaves its
synthesis, layout, timing and equivalence runs in ``build/pnr/<unit>/`` and
one line in ``build/pnr/summary.txt``. ``PNR_UNITS`` names other units. With
``PNR_KEEP_LAYOUT=1`` a unit that has a final layout keeps it, and only the
checks, the timing and the equivalence run are redone. After the units it
runs the gate-level checks of the top (see `Gate-level simulation`_), which
``PNR_GLS_RUN=0`` leaves out and ``make pnr-gls`` runs alone. The step
fails if any unit fails or either gate-level check fails.

A unit starts only when enough memory is free, so that units run side by
side cannot take the same memory. Every unit reserves ``PNR_MEM_GB``
(9 GB by default). Before it starts, a unit waits until the available
memory of the machine covers its own reservation plus, for every unit
already running, the part of that unit's reservation that its processes do
not hold yet. The running units are registered in ``PNR_MEM_DIR``, which
all runs on the machine share. A unit that has waited for ``PNR_MEM_WAIT``
seconds (6 hours by default) fails. The guard was checked with two units on
a stand-in synthesis step that waits 45 s and fails: with ``PNR_MEM_GB=12``
and 22 GB available, the second unit was held back until the first had
ended, with ``PNR_MEM_GB=2`` both started at once, and a single unit with
``PNR_MEM_GB=64`` failed after its wait.

A unit passes only if all of the following hold. Anything that cannot be
run or read, such as a missing report or an equivalence run that ends
without an answer, fails the unit. The limit check was seen to fail: with
a 20 ps slew limit, a fanout limit of 4 and a 1 fF capacitance limit added
to the final constraints of ``ipr_csr``, the sign-off script counted 15,947
slew, 2,775 capacitance and 345 fanout violations at WC.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Routing
     - No violation left by the router, none found by a rule check of the
       final layout, and no open or dangling wire. ``6_final.def`` holds
       every layer blockage of the final layout.
   * - Timing
     - Worst setup and hold slack of at least 0 ps at the slow (WC) and at
       the fast (BC) corner, each timed alone on the extracted wires of the
       final layout, with no unconstrained endpoint and no loop.
   * - Slew, capacitance and fanout
     - No pin over its maximum slew, capacitance or fanout at either corner,
       on the same timing. The limits are those of the Liberty files (320 ps
       of slew on the cells, 227 ps on the macro pins, and the capacitance
       limit of each output). Neither the Liberty files nor the
       platform set a fanout limit, so no fanout is checked, although a
       limit set by a library or constraint would be counted.
   * - Equivalence
     - The routed netlist, without filler and tap cells, is proved equal to
       the RTL of the unit with ``IPR_MACROS`` defined. Macros are compared
       at their pins. Only a proof counts.

Constraints
-----------

Every unit names its clock port ``clk``, so one set of constraints serves
the top and every unit: ``syn/ipr_top.sdc`` in synthesis, which
``syn/ipr_layout.sdc`` reads in layout. The clock has a period of 2,035 ps
and 50 ps of setup uncertainty.

Port budgets
~~~~~~~~~~~~

Each port of each unit takes its maximum and minimum delay from
``syn/port_budgets.tsv``, found by the name of the design (``DESIGN_NAME``).
A row names a unit or ``*``, a port or ``*``, the direction and the two
delays in ps, and a later row replaces an earlier one. A ``through`` row
names an input and an output that the unit joins without a register, and
the ``glue`` row allows 40 ps for each cell of the top's own logic on a net
between units (the idle terms of ``ipr_top`` and the spectrum store's read
selection in ``ipr_corr_path``).

For every net from an output of one unit to an input of another, the output
delay of the driver and the input delay of each receiver add up to at least
the period, plus the glue allowance. The driver then has 2,035 - 50 ps less
its output delay from its registers to the port, and the receiver the same
less its input delay from the port to its registers. Together they have at
most 1,935 ps, which leaves the 50 ps of uncertainty of each side to the
wire of the top. A feed-through is left the period less the uncertainty and
its input and output delays, so a path through several units is held to
one period. The minimum delays add up to zero at most: an input may change
25 ps after the clock, and an output must hold its value until then.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Ports
     - Maximum (ps)
     - Minimum (ps)
     - Share of the unit
   * - Outputs (default)
     - 1,235
     - -25
     - 750 ps from a register to the port
   * - Inputs (default)
     - 800
     - 25
     - 1,185 ps from the port to a register
   * - Ports of ``ipr_top``
     - 600
     - 50
     - The block's own budget

Besides the defaults, the table holds 198 rows for the units at the top
(109 inputs, 89 outputs), 33 for modules that are laid out or synthesized
alone but are not units of the top, and 54 feed-throughs. The rows of the units at the top were set from the port
delays of the units as synthesized under the former constraints, timed at
WC on the netlists with the drive and load below, per port: from a register
to each output, from each input to a register, and from each input to each
output. For each net
the earliest time at which the driver can deliver and the latest at which
its receivers can take it were found along the chains of feed-throughs. A
net keeps the default split where it fits with 50 ps to spare on either
side, and otherwise its budget is set in the middle of that window. Where
the estimate of synthesis then missed, budget was moved to the missing side
from a neighbour with slack. The rows of ``ipr_det_lane`` and
``ipr_ram_pair``, which are laid out alone as well, keep 600 ps on the ports
of their feed-throughs and read paths, which face their parent's logic.
``ipr_corr_path`` and ``ipr_fft_core``, synthesized alone by
``make synth-units``, take the budgets of the units at their ports, with
100 ps more on the outputs of ``ipr_corr_path``, whose tree synthesis
estimates longer than those of its units.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Worst port delay of the former netlists
     - Delay (ps)
     - Port
   * - Register to output
     - 843
     - ``ipr_canceller`` ``rg_ready``
   * - Input to register
     - 1,344
     - ``ipr_root_gen`` ``rt_rd_data``
   * - Input to output
     - 839
     - ``ipr_combiner`` ``ix_log2n`` to ``acc_rd_addr``

The path of the last row runs from the output registers of the inverse
transform in ``ipr_correlator`` through ``slot_base + beat`` in
``ipr_combiner`` to the read address of the running sums in
``ipr_prof_buf``. It is the tightest chain between units. At the budgets of
the table the correlator, the combiner and the profile buffer meet the
estimate of synthesis with 4, 8 and 3 ps to spare, and the combiner's share
of the chain is 450 ps.

Drive and load
~~~~~~~~~~~~~~

Every input other than the clock is driven by ``BUFx2_ASAP7_75t_R``
(pin ``Y``), the buffer that the layout places at the output port of the
neighbouring unit. Every output is loaded with 10 fF: the input of that
buffer at the neighbour (0.51 fF at WC) and 50 um of wire at the
0.173 fF/um of the platform's signal wires. The slew and capacitance checks
therefore cover the port nets at both corners.

Checking the budgets
~~~~~~~~~~~~~~~~~~~~

``make pnr-budgets``, which ``make pnr`` runs before any unit, elaborates
``ipr_top`` with every unit of ``syn/pnr/units.list`` as a black box, follows
every net of the top from an output of a unit or an input of the block,
through the top's own logic, to an input of a unit or an output of the
block, and checks the table against it. An input of the block counts as an
output whose delay leaves the block's input delay, and an output of the
block likewise. The check fails on a net whose maximum delays fall short of
the period and glue allowance, on minimum delays that add up above zero, on
a feed-through left no time, on a row that names a port the unit lacks, on
a cell of the top that is not combinational and on anything it cannot read.
Rows of modules that are laid out or synthesized alone but are not units
of the top (``ipr_det_lane`` and ``ipr_corr_path``, for two) are not
checked. It lists
every net and feed-through in ``build/pnr/budgets/connections.txt``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Table
     - ``make pnr-budgets``
   * - Former constraints, 600 ps on every port, 50 ps minimum
     - fails: 357 nets, 292 short of the period and 292 with minimum
       delays above zero
   * - ``syn/port_budgets.tsv``
     - passes: 357 nets, 54 feed-throughs, no miss

Layout
~~~~~~

Setup keeps 50 ps of uncertainty, and hold has 20 ps. After the clock tree
is built the clock is propagated, so the skew that the 50 ps covered in
synthesis is computed. The 20 ps cover the difference between the
route estimate and extraction, and on-chip variation.

The top is taken to balance the clock trees of the units, so that the
register across a port sees the clock when the unit's own registers do.
Every port delay of the layout therefore counts from the clock's arrival at
one register of the unit, the first that the timer lists, at each corner.
Counted from the ideal edge, a unit's tree takes its insertion delay from
the budget of every output and gives it to every input. The first layouts
under the budgets were timed so and missed setup at WC by 575 ps at
``fin_log2n`` of ``ipr_cp_window``, whose tree takes 746 ps, and by 217 ps at
``pb_rd_data`` of ``ipr_prof_buf`` (374 ps). For the minimum delays, the
ideal edge made hold repair delay every input path by the whole tree, which
cost 23,000 hold buffers behind the inputs of ``ipr_stream_ingest``. A
virtual clock with a fixed source latency was tried first. The tree is about
1.8 times as slow at WC as at BC, so a latency measured at BC left 3,575
input endpoints of ``ipr_stream_ingest`` short of hold at WC before repair,
where the reference register leaves none. The reference register lies within
the skew of the tree (up to 21 ps at BC and 27 ps at WC on
``ipr_stream_ingest``, and 29 ps and 46 ps on ``ipr_band_extract``), which
is the most by which a port path can differ from the model.

Synthesis keeps the ideal edge and estimates the tree of each unit itself
(205 ps for ``ipr_cp_window`` and 243 ps for ``ipr_correlator``), so its
estimate is the harder one on outputs and the easier one on inputs. It
times no hold.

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
       edge pins (``MACRO_PIN_TRACK_OFFSET``, hook
       ``syn/pnr/macro_snap.tcl``). The same hook blocks V4 over the edge
       pins of the ``fakeregfile`` macros (``MACRO_PIN_VIA_BLOCK``), so every
       pin of those macros is left on M4.
   * - Hold buffers
     - After the clock tree, the flow's repair, which stops at a fifth of the
       cells, then a second repair of up to 60 % of the cells
       (``HOLD_BUFFER_PERCENT``, hook ``syn/pnr/hold_repair.tcl``). After
       global routing, the flow's repair alone. After detailed routing, the
       flow's repair of slew and capacitance and then a hold repair with
       3 ps of margin, both on the extracted wires
       (``ROUTE_HOLD_SLACK_MARGIN``, hook ``syn/pnr/route_hold.tcl``),
       followed by an incremental global route and a detailed route of the
       changed nets with the arguments of the flow's route step. The design
       rules are repaired once more after that hold repair, because hold
       buffers in front of far macro pins drove their wires up to 23 ps past
       the slew limit in ``ipr_spec_store`` (and 3.4 ps in
       ``ipr_cp_window``).
   * - Final DEF
     - The flow deletes the routing obstructions before it writes
       ``6_final.def``. The hook ``syn/pnr/final_def.tcl`` makes the V4
       blockages over the ``fakeregfile`` pins again and writes the DEF once
       more, so that it holds them as ``6_final.odb`` does. The GDS, which
       the flow writes from this DEF, takes no shapes from blockages (the
       GDS of ``ipr_desc_fetch`` has no V4 shape over 1 um long).
   * - Routing layers
     - M2 to M7, clock from M4, as the platform sets them.

The hooks use OpenROAD's commands and the flow's own repair procedure, and
the flow names them through its variables ``POST_MACRO_PLACE_TCL``,
``POST_CTS_TCL``, ``POST_DETAIL_ROUTE_TCL`` and ``POST_FINAL_REPORT_TCL``.
The flow has no repair after detailed routing of its own, and it drops
``HOLD_SLACK_MARGIN`` in its route step, so the route hook has a margin
variable of its own. The flow has no variable for the cap on hold buffers,
hence the second repair. Per-unit changes go into
``syn/pnr/units/<unit>.mk``, which the configuration reads last. A file
``syn/pnr/units/<unit>.v`` is added to the sources of its unit, so that a
module can be laid out at parameters of its own.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Unit
     - Setting
     - Reason
   * - ``ipr_report_writer``
     - Macro halo 5 um
     - Set for the eight register-file macros that the unit held before,
       whose 2 um channels did not route. Its two 256x128 macros route with
       it.
   * - ``ipr_cp_window``
     - Hold repair margin 20 ps (``HOLD_SLACK_MARGIN``) after the clock
       tree and global routing
     - Set when the unit was laid out with 50 ps of hold uncertainty, after
       its first layout missed hold at BC by 4.5 ps on bank register to
       macro paths.
   * - ``ipr_detector``
     - Hold repair margin 15 ps (``HOLD_SLACK_MARGIN``) after the clock
       tree and global routing
     - Set when the unit was laid out with 50 ps of hold uncertainty, after
       its first layout missed hold at BC by 6.9 ps at the window-list
       macros.
   * - ``ipr_fft``
     - Equivalence wall budget 7,200 s (``EQUIVALENCE_WALL``)
     - The proof from any power-up state ended without an answer after the
       default hour on a loaded machine, and passed in 72 minutes (9 GB) on
       the same layout. Its registers cannot be matched one to one.
   * - ``ipr_fft``
     - Equivalence guided by the stages of synthesis
       (``EQUIVALENCE_HINTS = stages``)
     - The transform core is the correlator's. With the stages the proof of
       the present layout from any power-up state took about 5 minutes.
       Without them the layout before the delay line reset took 21 minutes.
   * - ``ipr_correlator``
     - Equivalence guided by the stages of synthesis
       (``EQUIVALENCE_HINTS = stages``)
     - Without them the proof ended without an answer from any power-up
       state and, from the end of a reset, after the hour of its budget (see
       `Correlator`_).
   * - ``ipr_canceller``
     - Equivalence guided by the stages of synthesis
       (``EQUIVALENCE_HINTS = stages``)
     - The product and estimate stages hold no reset. Without the stages the
       proof of the first layout had no answer after 35 minutes. With them
       the proof of the present layout passed.
   * - ``ipr_spec_store``
     - Die of 524 by 724 um (``DIE_AREA``, ``CORE_AREA``) and the banks
       placed by ``syn/pnr/units/ipr_spec_store_macros.tcl``
       (``MACRO_PLACEMENT_TCL``)
     - The 64 banks stand in eight columns of two groups. Each column pairs
       a mirrored and an unmirrored macro around a 20 um channel that their
       pins face and that holds the bank and group registers, and a 40 um
       channel runs across the middle. Placed by the macro placer on a die
       sized by utilization, the banks of a group stood apart, many with
       their pins against the back of a neighbour, and the layout missed
       setup by 1,652 ps at WC on paths through up to 150 repeaters.
   * - ``ipr_band_extract``
     - Equivalence from the end of a reset (``EQUIVALENCE_RESET``)
     - The filter rows and data stages hold no reset, so the routed netlist
       is compared with the RTL from a reset rather than from any state.

The fakeram and fakeregfile macros have 24 nm pins at their very edge, next
to supply rails on the same layer. As placed, the two macros of
``ipr_desc_fetch`` left over 300 spacing faults and shorts at their pins.
Moving them so that a track of the next layer runs 11 nm inside the pin
centre cleared these, which is why every macro is moved after placement.

On later netlists the move left 411 router faults at the register-file
macro that the placer set in R0, 366 of them on M4, and the same number
with a 5 um halo. The LEF of ``fakeregfile_128x64`` leaves M4 free between
the edge pins and the M4 rails, which start 48 nm inside the edge. Where the
router reached a pin by a via from M5 on the snapped track, the pin and the
via landing fell short of the M4 minimum area, and the patch that the router
added ran onto the rails and the obstruction. The mirrored macro, whose
pins were all left on M4, routed clean. A V4 blockage over the pin edges,
one pin width wider on each side, makes every pin leave on M4. It took
``ipr_desc_fetch`` from 411 faults to none and ``ipr_prof_buf`` from 3,599 to
none, and three units without register files routed as before. The
blockage is kept in the layout database, which the final rule check reads,
and in ``6_final.def`` (see the final DEF in the settings table).

Hold at the fast corner is the hard side. With the 50 ps of hold
uncertainty of the release layouts, the short paths between registers had
to cover the skew of the tree once more on top of the computed skew. On the
tree of ``ipr_stream_ingest`` before repair, 8,622 register endpoints
missed hold at BC by up to 14 ps and no input did, and the flow's cap
stopped the repair of that unit and of ``ipr_div_pipe`` short, hence the
second repair. With 20 ps the same unit takes one hold buffer.

Coverage
--------

Every module of ``rtl/ipr.f`` is laid out at least once. The table gives,
for each unit, the modules that it places and that are not units of their
own. ``ipr_top`` and ``ipr_corr_path`` are covered through their units,
since every module that they place is a unit of the list. Their own logic,
which joins the units, is not laid out. It holds no register and no macro,
because the budget check fails on any cell of the top that is neither a
unit of the list nor combinational. No unit is taken at reduced
parameters. ``ipr_bx_fir``, ``ipr_corr_cmul``, ``ipr_det_lane``,
``ipr_ram_pair`` and ``ipr_ram_line`` are laid out alone at their default
parameters as well as inside their parents. For ``ipr_bx_fir`` these are the
parameters of the third filter of band extraction (``u_hb``).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Unit
     - Modules inside it that are not units
   * - ``ipr_desc_fetch``
     - ``ipr_ram_dp``
   * - ``ipr_ctx_table``
     - ``ipr_ram_sp``
   * - ``ipr_slot_timer``
     - ``ipr_tm_arm_queue``
   * - ``ipr_admission``
     - ``ipr_adm_bound``, ``ipr_adm_timing``
   * - ``ipr_stream_ingest``
     - ``ipr_ing_stream``, ``ipr_ram_dp``
   * - ``ipr_root_gen``
     - ``ipr_rg_inv``, ``ipr_rg_modmul``, ``ipr_rg_table``
   * - ``ipr_canceller``
     - ``ipr_canc_est``, ``ipr_canc_ref``, ``ipr_canc_update``,
       ``ipr_rg_table``, ``ipr_ram_dp``
   * - ``ipr_report_writer``
     - ``ipr_ram_sp``, ``ipr_rw_issue``, ``ipr_rw_queue``,
       ``ipr_rw_store``
   * - ``ipr_band_extract``
     - ``ipr_bx_coef_d3``, ``ipr_bx_coef_hb``, ``ipr_bx_coef_hbs``,
       ``ipr_bx_delay``, ``ipr_bx_mixer``, ``ipr_bx_sine_rom``,
       ``ipr_bx_slip``
   * - ``ipr_bx_fir``
     - ``ipr_bx_coef_d3``, ``ipr_bx_coef_hb``, ``ipr_bx_coef_hbs``
   * - ``ipr_correlator``
     - ``ipr_corr_read``, ``ipr_corr_seq``, ``ipr_fft_cmul``,
       ``ipr_fft_core``, ``ipr_fft_half_add``, ``ipr_fft_radix4``,
       ``ipr_fft_sdf_stage``, ``ipr_fft_twiddle``,
       ``ipr_fft_twiddle_octant``, ``ipr_ram_sp``
   * - ``ipr_prof_buf``
     - ``ipr_ram_dp``, ``ipr_ram_sp``
   * - ``ipr_cp_window``
     - ``ipr_cpw_stream``, ``ipr_ram_sp``
   * - ``ipr_spec_store``
     - ``ipr_ram_sp``
   * - ``ipr_fft``
     - ``ipr_fft_cmul``, ``ipr_fft_core``, ``ipr_fft_half_add``,
       ``ipr_fft_radix4``, ``ipr_fft_sdf_stage``, ``ipr_fft_twiddle``,
       ``ipr_fft_twiddle_octant``, ``ipr_ram_sp``
   * - ``ipr_detector``
     - ``ipr_det_bias_rom``, ``ipr_det_emit``, ``ipr_det_marks``,
       ``ipr_det_mask_rom``, ``ipr_det_peak``, ``ipr_det_prep``,
       ``ipr_det_records``, ``ipr_det_result``, ``ipr_det_scan``,
       ``ipr_det_sequencer``, ``ipr_det_window``, ``ipr_ram_dp``,
       ``ipr_ram_sp``
   * - ``ipr_ram_pair``
     - ``ipr_ram_sp``
   * - ``ipr_ram_line``
     - ``ipr_ram_sp``

Results
-------

Every unit of the list was laid out under the port budgets and the drive
and load of `Constraints`_, with the settings above, by one ``make pnr`` on
a clean checkout of the present RTL and settings, after ``make synth``
(5.7 minutes), on 8 cores. The units ran two at a time on four cores each,
the defaults, and all 27 took 48.7 minutes. That run left out the
gate-level checks, which then ran only on request. They ran beside it as
``make pnr-gls`` on the netlist of the same ``make synth`` (see
`Gate-level simulation`_). Cells are the standard cells without fillers and taps,
including the buffers of timing repair, and the area counts these cells and
the macros. Hold buffers are those of every hold repair. The four timing
columns give the worst slack in picoseconds, and the router faults are
those left by the router and those found by the rule check of the final
layout.

.. list-table::
   :header-rows: 1
   :widths: 18 9 6 9 8 6 7 7 7 7 8 5 6

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Hold buffers
     - Router faults
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Slew, cap, fanout
     - Equal
     - Result
   * - ``ipr_csr``
     - 5,023
     - 0
     - 681
     - 29
     - 0
     - 174.4
     - 25.2
     - 246.6
     - 8.9
     - 0
     - yes
     - pass
   * - ``ipr_desc_fetch``
     - 4,408
     - 2
     - 1,126
     - 440
     - 0
     - 113.8
     - 27.2
     - 343.3
     - 12.4
     - 0
     - yes
     - pass
   * - ``ipr_ctx_table``
     - 26,129
     - 4
     - 7,210
     - 479
     - 0
     - 60.6
     - 29.3
     - 397.4
     - 12.8
     - 0
     - yes
     - pass
   * - ``ipr_slot_timer``
     - 3,329
     - 0
     - 471
     - 20
     - 0
     - 189.1
     - 38.5
     - 371.6
     - 8.0
     - 0
     - yes
     - pass
   * - ``ipr_admission``
     - 16,170
     - 0
     - 2,422
     - 305
     - 0
     - 36.7
     - 17.7
     - 86.0
     - 6.6
     - 0
     - yes
     - pass
   * - ``ipr_stream_ingest``
     - 36,898
     - 0
     - 5,287
     - 193
     - 0
     - 207.7
     - 33.2
     - 286.6
     - 12.5
     - 0
     - yes
     - pass
   * - ``ipr_root_gen``
     - 13,100
     - 0
     - 1,500
     - 135
     - 0
     - 31.5
     - 18.8
     - 56.7
     - 8.0
     - 0
     - yes
     - pass
   * - ``ipr_canceller``
     - 65,678
     - 27
     - 16,551
     - 1,852
     - 0
     - 149.3
     - 21.0
     - 366.8
     - 4.6
     - 0
     - yes
     - pass
   * - ``ipr_rg_share``
     - 140
     - 0
     - 16
     - 0
     - 0
     - 23.8
     - 29.5
     - 72.4
     - 4.0
     - 0
     - yes
     - pass
   * - ``ipr_report_writer``
     - 29,524
     - 2
     - 7,138
     - 419
     - 0
     - 153.7
     - 26.9
     - 325.2
     - 9.5
     - 0
     - yes
     - pass
   * - ``ipr_fifo``
     - 184
     - 0
     - 26
     - 1
     - 0
     - 370.8
     - 38.3
     - 568.2
     - 18.2
     - 0
     - yes
     - pass
   * - ``ipr_sc_extract``
     - 6,812
     - 0
     - 1,014
     - 397
     - 0
     - 274.9
     - 19.5
     - 325.9
     - 7.6
     - 0
     - yes
     - pass
   * - ``ipr_combiner``
     - 22,382
     - 0
     - 3,262
     - 569
     - 0
     - 57.1
     - 17.6
     - 139.3
     - 5.6
     - 0
     - yes
     - pass
   * - ``ipr_div_pipe``
     - 806
     - 0
     - 122
     - 23
     - 0
     - 232.9
     - 4.4
     - 653.2
     - 3.7
     - 0
     - yes
     - pass
   * - ``ipr_div_iter``
     - 369
     - 0
     - 51
     - 4
     - 0
     - 568.1
     - 19.0
     - 665.3
     - 8.2
     - 0
     - yes
     - pass
   * - ``ipr_band_extract``
     - 236,662
     - 0
     - 34,305
     - 627
     - 0
     - 139.5
     - 22.5
     - 302.4
     - 7.7
     - 0
     - yes
     - pass
   * - ``ipr_bx_fir``
     - 92,773
     - 0
     - 13,063
     - 185
     - 0
     - 192.5
     - 16.1
     - 651.1
     - 8.2
     - 0
     - yes
     - pass
   * - ``ipr_corr_cmul``
     - 11,032
     - 0
     - 1,533
     - 256
     - 0
     - 134.6
     - 16.4
     - 635.6
     - 7.1
     - 0
     - yes
     - pass
   * - ``ipr_det_lane``
     - 2,441
     - 0
     - 326
     - 38
     - 0
     - 291.7
     - 25.0
     - 511.2
     - 9.6
     - 0
     - yes
     - pass
   * - ``ipr_correlator``
     - 201,428
     - 12
     - 45,641
     - 2,769
     - 0
     - 178.0
     - 19.7
     - 333.0
     - 7.5
     - 0
     - yes
     - pass
   * - ``ipr_prof_buf``
     - 13,084
     - 16
     - 24,325
     - 936
     - 0
     - 149.6
     - 11.4
     - 361.6
     - 5.6
     - 0
     - yes
     - pass
   * - ``ipr_cp_window``
     - 62,002
     - 120
     - 416,042
     - 5,446
     - 0
     - 68.2
     - 33.2
     - 223.1
     - 12.1
     - 0
     - yes
     - pass
   * - ``ipr_spec_store``
     - 14,147
     - 64
     - 219,993
     - 1,764
     - 0
     - 502.0
     - 16.8
     - 640.6
     - 7.8
     - 0
     - yes
     - pass
   * - ``ipr_fft``
     - 211,598
     - 21
     - 59,404
     - 3,164
     - 0
     - 111.2
     - 23.3
     - 228.4
     - 11.0
     - 0
     - yes
     - pass
   * - ``ipr_detector``
     - 305,950
     - 35
     - 76,861
     - 6,435
     - 0
     - 51.6
     - 30.7
     - 140.5
     - 12.6
     - 0
     - yes
     - pass
   * - ``ipr_ram_pair``
     - 5,328
     - 32
     - 12,097
     - 68
     - 0
     - 460.7
     - 13.7
     - 835.9
     - 8.2
     - 0
     - yes
     - pass
   * - ``ipr_ram_line``
     - 2,452
     - 3
     - 4,592
     - 102
     - 0
     - 546.3
     - 32.7
     - 656.7
     - 15.0
     - 0
     - yes
     - pass

Sign-off drops the library name from the driving cells of the
constraints that the flow writes, so that each corner drives the inputs
with the same cell of its own library (``syn/pnr/signoff_timing.tcl``).
``ipr_ctx_table`` takes the root address from ``ipr_root_gen`` as changing
at the clock, with minimum delays of 0 ps on both ports, because the
feed-through of ``ipr_root_gen`` from ``req_root`` to ``rt_rd_addr`` has
80 ps of setup share and cannot also hold its output 25 ps past the clock.

The clock trees of the units reach their registers in the times below,
from the sign-off timing of their layouts during the release work.
``ipr_admission`` was laid out again after the table was taken, the units
that passed later are not in it, and the table was not taken again for the
layouts above. The port delays count from one of these registers.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - BC earliest (ps)
     - BC latest (ps)
     - WC earliest (ps)
     - WC latest (ps)
   * - ``ipr_csr``
     - 42
     - 54
     - 70
     - 89
   * - ``ipr_ctx_table``
     - 58
     - 138
     - 87
     - 255
   * - ``ipr_slot_timer``
     - 43
     - 53
     - 75
     - 90
   * - ``ipr_admission``
     - 67
     - 84
     - 115
     - 140
   * - ``ipr_stream_ingest``
     - 86
     - 108
     - 143
     - 171
   * - ``ipr_root_gen``
     - 50
     - 60
     - 79
     - 96
   * - ``ipr_report_writer``
     - 65
     - 122
     - 96
     - 199
   * - ``ipr_fifo``
     - 15
     - 18
     - 27
     - 32
   * - ``ipr_sc_extract``
     - 50
     - 64
     - 83
     - 102
   * - ``ipr_div_pipe``
     - 33
     - 40
     - 60
     - 70
   * - ``ipr_div_iter``
     - 32
     - 39
     - 62
     - 73
   * - ``ipr_band_extract``
     - 166
     - 195
     - 281
     - 327
   * - ``ipr_bx_fir``
     - 130
     - 150
     - 231
     - 254
   * - ``ipr_corr_cmul``
     - 53
     - 67
     - 85
     - 103
   * - ``ipr_det_lane``
     - 36
     - 41
     - 66
     - 74
   * - ``ipr_spec_store``
     - 282
     - 481
     - 476
     - 851
   * - ``ipr_ram_pair``
     - 74
     - 171
     - 132
     - 317
   * - ``ipr_ram_line``
     - 57
     - 73
     - 92
     - 113

Band extraction
~~~~~~~~~~~~~~~

The routed netlist of ``ipr_band_extract`` is proved equal to its RTL from
the end of a reset. The equivalence job names ``rst_n`` low for 16 clocks,
the length of the reset check of the top, as the checker suggested after the
run from any power-up state had ended without an answer after 56 minutes.
The filter rows and the data stages hold no reset, so the checker leaves
them free after the reset, and a pass says that the netlist behaves as the
RTL from every state that a reset of 16 clocks leaves. The proof of the
release layout took 35 minutes on two threads, and that of the present
layout 490 s on four (``make pnr``). Because the
whole unit is proved, its submodules were not proved one by one.
``ipr_bx_fir`` is laid out and proved alone as well.

Detector
~~~~~~~~

The feed-through from ``pf_tag`` to ``ctx_rd_tag`` in ``ipr_det_records``
has the least time of the unit's paths under the port budgets, 129 ps
between the port delays in the synthesis estimate. ``pf_tag`` therefore
drives only the tag register and the read-tag multiplexer, and the record
tags are written from the register a clock later, with which synthesis
meets the clock by 18 ps (``make synth-units``). The layout of
``ipr_detector`` routes clean with its six register files and 29 one-port
macros and is proved equal to its RTL from any state.

Correlator
~~~~~~~~~~

The routed netlist of ``ipr_correlator`` is proved equal to its RTL from any
power-up state. Synthesis of the unit writes the design at its inner stages,
and the equivalence job of the routed netlist takes a copy of them as hints
(``EQUIVALENCE_HINTS = stages`` in the unit's settings). The checker uses
the hints to guide its search and takes nothing in them on trust, so the
proof claims as much as one without them. Writing the stages does not change
the netlist, which came out byte for byte the same without them.

Without the hints, the proof of the release layout ended without an answer
from any power-up state after about 32 minutes, and from the end of a reset
of 16 clocks it ran out of the hour of its budget. An earlier layout, on the
RTL before the spectrum store's read was pipelined, had passed from any
state in 34 minutes. The transform data stages and the read pipeline hold
no reset, which is why the reset was tried. On the present layout the job
without the hints again ended without an answer from any power-up state, and
the checker asked for the reset. The proof from a reset without the hints
was not repeated on that layout.

Each proof below ran on three threads, and the memory is the peak that the
checker reports.

.. list-table::
   :header-rows: 1
   :widths: 34 24 12 10 20

   * - Netlist
     - Start
     - Wall time
     - Memory
     - Result
   * - Synthesized, 185,327 cells
     - End of a 16-clock reset
     - 180 s
     - 8.4 GB
     - equal
   * - Routed, 198,745 cells
     - End of a 16-clock reset
     - 199 s
     - 8.3 GB
     - equal
   * - Routed, 198,745 cells
     - Any power-up state
     - 161 s
     - 8.4 GB
     - equal
   * - Routed, 198,745 cells
     - Any power-up state, without hints
     - 1,486 s
     - 5.8 GB
     - no answer
   * - Synthesized, one cell changed
     - End of a 16-clock reset
     - 697 s
     - 8.5 GB
     - not equal, as it should be

The fault row shows that the check with hints can fail. In a copy of the
synthesized netlist one ``AND2x2`` cell was made an ``OR2x2`` with the same
pins. The checker found a difference at ``wd_in[63]`` of a delay line macro
of the third transform stage (``u_ifft.g_stage[2]``) on a trace of 56
clocks and ended with the verdict not equal. The copy is not part of the
flow.

The layout routes clean, meets setup and hold at both corners (6.9 ps of
hold at BC) and has no pin over its slew, capacitance or fanout limit. The
proof from any state is the one of the unit's settings, and its row comes
from ``make pnr`` with ``PNR_KEEP_LAYOUT=1``, which took 3 minutes on
three cores. The layout itself was made by ``make pnr`` with the proof from
a reset, in 9 minutes 19 s from synthesis to the end of the proof. Because
the whole unit is proved at once, its submodules were not proved one by
one.

Units with macros
~~~~~~~~~~~~~~~~~

The memory organization (:doc:`../memory`) places most arrays on one-port
macros with sparse pins. ``ipr_ram_line`` at its default size places three
``fakeram_256x128`` and ``ipr_ram_pair`` places 32 ``fakeram7_256x32``, and both route clean (see `Results`_), which
is the first layout of the 256x128 shape. ``ipr_report_writer`` holds its
buffer on two ``fakeram_256x128`` and ``ipr_ctx_table`` its root and
preamble tables on two ``fakeram7_256x32`` and two ``fakeram_256x128``, and
both pass.

``ipr_desc_fetch`` keeps its two ``fakeregfile_128x64``. With the via
blockage of `Layout settings`_ it passes on the shared 2 um halo, and it
passed with a 5 um halo as well (4,887 cells, WC setup 282.5 ps).

``ipr_spec_store`` places its 64 banks on one ``fakeram7_2048x39`` each.
Its first layout missed setup by 2,957 ps at WC and by 967 ps at BC, on the
selection among the 64 bank outputs across a core of 699 um. The store now
registers every request at its ports, again at each bank, and the read word
at each group of four banks before the output, so no path crosses the core
in one clock (:doc:`corr`). With these stages its layout under the former
port delays passed, with the macros in rows by sub-bank and the banks of a
group side by side. Under the port budgets it passes with the banks placed
by hand around the channels of their registers (see the settings table).

``ipr_cp_window`` places its 120 ring banks in a core of about 955 um. Its
first layout missed setup by 343 ps at WC, from the output queue's read
selection to ``fin_data`` and from the ring macros through the selection to
``norm_data_reg``. The unit now registers each bank's commands and read
data, and serves its outputs from a queue with its head in a register. The
release layout, with 50 ps of hold uncertainty, met setup at both corners
but missed hold at BC by 4.6 ps on three paths from a bank register to a
macro pin, after the extracted wires had taken 20 to 25 ps of the 20 ps
margin of the repair after global routing. With 20 ps of hold uncertainty
and the repairs after detailed routing, both new attempts meet setup and
hold at both corners (13.8 ps of hold at BC) and are proved equal, but miss
the slew limit. The first, whose route step repaired hold alone, left three
pins over 320 ps at WC and one at BC, up to 364.8 ps at the input of a
buffer. The second, with the slew repair on the extracted wires, leaves
one, the output of the hold buffer ``hold59119`` (``HB1xp67_ASAP7_75t_R``),
which drives the ``wd_in[4]`` pin of one ring macro with 323.4 ps at WC.
Its layout under the port budgets passes every check, with no pin over a
limit.

Both release attempts of ``ipr_detector``, with 50 ps of hold uncertainty,
missed hold at BC on the ``wd_in`` pins of the window-list macros of
``u_marks``, by up to 6.9 ps and then 3.9 ps, because the global-route
estimate put the wire delay of those nets up to 28 ps above the extracted
value. With 20 ps of hold uncertainty and the repair after detailed routing
its layout under the former port delays passes at the first attempt, with
13.0 ps of hold at BC and 4,422 hold buffers against 47,467.

In the flow the repair after global routing is the last hold repair, so a
hold margin smaller than the gap between estimated and extracted wires left
such paths short. The repair after detailed routing works on the extracted
wires instead.

``ipr_prof_buf`` places eight ``fakeram_256x128`` for the running sums and
32 ``fakeregfile_128x64`` for the final profiles. Its first attempt left
3,599 router faults, 3,589 of them at the register-file macros. The second,
with the via blockage, passes.

Gate-level simulation
---------------------

``make pnr-gls``, which ``make pnr`` runs after the units unless
``PNR_GLS_RUN=0`` is given, synthesizes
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

The simulator ran the netlist of an earlier release candidate at about 135
cycles a second, with one thread as with four, so the test took 55 minutes
and the whole step, with synthesis, 61 minutes. On the netlist of the RTL
before release 1.1 it took 49 minutes on a machine shared with a CI run. Its
two-state mode with a random start and Verilator were tried and are not faster on a netlist of
this size. Both grew past 8 GB, and the Verilator build was stopped after
26 minutes, before its model was written.

.. list-table::
   :header-rows: 1
   :widths: 22 30 12 14 10

   * - Test
     - Netlist
     - Cycles
     - Wall time
     - Result
   * - Reset check, present RTL
     - 1,130,987 cells, 303 macros
     - 80
     - 6 s
     - pass, 95 checks
   * - ``top_main_path``, present RTL
     - 1,130,987 cells, 303 macros
     - not printed
     - 65 min
     - pass, 2 records compared
   * - Reset check, release 1.1
     - 1,105,585 cells, 300 macros
     - 80
     - 10 s
     - pass, 95 checks
   * - ``top_main_path``, release 1.1
     - 1,105,585 cells, 300 macros
     - not printed
     - 64 min
     - pass, 2 records compared
   * - Reset check, before release 1.1
     - 974,028 cells, 273 macros
     - 80
     - 6 s
     - pass, 95 checks
   * - ``top_main_path``, before release 1.1
     - 974,028 cells, 273 macros
     - not printed
     - 49 min
     - pass, 2 records compared

Each netlist in the table is the one of ``make synth`` on the RTL its row
names, given to the step by ``PNR_GLS_NETLIST``. The present netlist ran
beside the unit layouts of `Results`_. The release 1.0 netlist (970,423
cells, 272 macros) passed the same two checks, the test in 63 minutes. On
the netlist the test compares both records word by word with the model.
On the present netlist it measures the same worst latency as on the
present RTL, 2,057 clocks.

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

The run below used the netlist of the table above, of ``make synth`` on the
present RTL, and the copy differs from it in this one pin. The test on the
netlist without the fault passed beside it. Both records were compared and
each differed from the model in word 0 alone, which held 0 where ``NDET`` =
1 was expected, so the scoreboard failed both and the test ended with
``TEST FAILED``. An earlier run on the netlist before the correlator, report
writer and detector splits (909,316 cells, 1,331 macros), in which the
register was ``u_report_writer.gen_hdr0_reg[16]``, failed in the same way in
119 minutes.

.. list-table::
   :header-rows: 1
   :widths: 28 22 28 12 10

   * - Fault
     - Test
     - Seen
     - Wall time
     - Result
   * - ``D`` of ``u_report_writer.u_issue.gen_hdr0_reg[16]`` tied to 0
     - ``top_main_path``, seed 1017
     - Both records differ from the model in one word, ``NDET`` 0 where 1
       was expected, 4 errors
     - 49 min
     - fails as it should

The wall time is that of a machine shared with a CI run and the test on the
netlist without the fault, which took as long. On the netlist of release 1.1
both runs were taken beside a CI run: ``top_main_path`` passes in 64
minutes, and with the planted fault it fails with 4 errors, as it should.

Not run
-------

* Only ``top_main_path`` runs on the netlist, and no routed netlist was
  simulated. The netlist runs have no timing.
* Only the rule check of the router was run. There is no DRC or LVS deck for
  asap7 beyond the flow's, and the GDS was not checked in KLayout.
* Only ``ipr_correlator``, ``ipr_fft`` and ``ipr_canceller`` are proved
  with the stages of synthesis as hints. The proofs of the other units were not run with them.
* Each unit is proved against its own RTL. The units are not proved
  together as ``ipr_top``.
* The macros have a single Liberty view, so their timing is the same at both
  corners.
* The reference register of the minimum port delays is the first register
  that the timer lists, not the earliest one of the tree.
