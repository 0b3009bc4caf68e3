# Interlaken-PRACH

Interlaken-PRACH is a 5G NR physical random access channel receiver for one
100 MHz FR1 carrier. It takes eight time-domain IQ streams at 122.88 Msps,
finds the preambles of every occasion that software schedules through a ring
of descriptors, and writes one report record per frequency occasion over
AXI4: each detected preamble with its delay and peak power, the noise floor,
and the occasion's frame, slot and indices. It is written in Verilog-2005 for
one 491.52 MHz clock on ASAP7.

```
 s_axis_rx[0..7] ─► stream ingest ─► band extraction ─► CP window ─► FFT ─► correlation path ─► detector ─► report writer ─► m_axi (W)
 slot strobe ────► slot timer ─┘ (arm)   (NCO, decimation)  (input ring)      (extraction, spectrum store,        │          │
                                                                              root sequences, inverse FFT,        │          └─► irq
 m_axi (R) ─► descriptor fetch ─► admission ─► context table (read by tag) ── combiner, profile buffer)           │
 s_axil ─► registers (shadow set, counters, interrupts, soft reset)     └──────── order tokens ──────────────────────┘
```

## Features

- Every long and short preamble format, L = 139, 571, 839 and 1151, with the
  decimation modes of the mode table in `doc/interface.rst`.
- Up to eight frequency occasions and 64 preambles per occasion, up to 64
  roots, alias windows for restricted sets, N_cs = 0.
- Occasion timing from the descriptor alone, with the 16κ prefix extension
  over all repetitions and the timing offset.
- Admission control with field, region, late, order and latency-bound checks,
  and one record per frequency occasion for every descriptor, in order,
  including error records for rejected, damaged, dropped and time-jump cases.
- Zadoff-Chu roots generated from the closed form with modular arithmetic and
  no per-root storage.
- Detector with a noise floor that excludes peaks, programmable threshold, a
  single-peak rule across window edges, peaks taken beside lags that no
  window holds, and sub-bin delay interpolation.
- Successive cancellation, chosen per descriptor (field `K`, 0 to 4): the K
  strongest preambles of each frequency occasion above a programmed level
  are subtracted from the stored spectra and the occasion is searched
  again, with the cancelled entries flagged in the record.
- Record times that follow the descriptors alone, never the samples, within
  a bound that admission computes for every occasion.
- Memories on one-port macros in their largest usable shapes, with the
  organization and its bank maps in `doc/memory.rst`.
- Shadow settings switched at slot starts, soft reset that drains the AXI
  master, interrupt with enables and counters. The register header for
  software is `include/ipr_regs.h`.

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped RTL (`rtl/ipr.f`), waivers in `rtl/lint_waivers.vlt` |
| `make test` | Unit and top-level tests and the reference model's checks, in parallel |
| `make unit T="name ..."` | Selected tests from `dv/lists/*.list` |
| `make elab` | Elaboration check for latches, loops, undriven and multiply driven nets |
| `make mutants` | Deliberate one-line test bugs from `dv/mutants/mutants.tsv`, each on a copy |
| `make formal` | Proofs of the control invariants |
| `make coverage` | Line and branch coverage with Verilator, and the cover points |
| `make synth`, `make synth-units` | Synthesis of the block and of each unit |
| `make pnr` | Layout of each unit with its checks and equivalence proof, then the checks of `make pnr-gls` (`PNR_GLS_RUN=0` leaves them out) |
| `make pnr-gls` | Gate-level reset check and one top-level test on the synthesized netlist |
| `make pnr-gls-fault` | The same top-level test on a copy of the netlist with one planted fault, which must fail |
| `make model-test`, `make model-check`, `make model-accuracy` | Reference model checks, NumPy cross-checks and the accuracy run |

The CI test command is `bash .ci/run`, which runs lint, elab, test, formal,
mutants and coverage and ends with a line `N passed, N failed`. In CI every
simulation test runs once, in the coverage step, which gives its verdict
and its coverage. The test step runs the reference model's checks and any
test listed in `dv/coverage/known_failing.list` (`doc/verification.rst`,
Continuous integration). It installs
what it needs from the distribution's packages where they are missing. The
simulator, synthesis, layout and equivalence tools must be installed on the
machine. Which tool runs each step,
and the tool versions, are in `tools/README.rst`.

## Measured results

Every figure comes from the make target named with it. Missed targets,
failing tests kept in the suite and open weaknesses are listed in
`doc/known_issues.rst`.

The block is past 40,000 cells, so `make pnr` lays it out unit by unit, at
full size. Each of the 27 units of `syn/pnr/units.list` is synthesized
alone and placed and routed as a block of its own, all from one layout
configuration (`syn/pnr/config.mk`, with the settings of single units in
`syn/pnr/units/`) and one SDC (`syn/ipr_layout.sdc`). The units hold every
register and macro of the block, and the ports of the units have budgets
that add up along every net between units (`syn/port_budgets.tsv`), both
checked by `make pnr-budgets` before any layout. The combinational logic
of `ipr_top` and `ipr_corr_path` between the units is not laid out, and the
assembled block is not timed as a whole (`doc/units/pnr.rst`).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Short formats A1, A2, A3, B1, B4, C0 and C2 at 15 and 30 kHz (L = 139, FDM 8, 8 streams, 4 roots, closest spacing, 8 to 48 occasions): worst record time after the last sample | 24,576 clocks | 19,616 clocks (C2, 15 kHz), bound 23,867 at 15 kHz and 22,843 at 30 kHz, nothing dropped | `make unit T="top_lat_a1_15k ... top_lat_c2_30k"` |
| Long format 0, FDM 1, 8 streams, 8 roots | 73,728 clocks | 22,554 clocks, bound 27,116 | `make unit T=top_latency_long` |
| Latency independent of the data (noise, strong multipath, clipped input), every format and mode | equal record times | 49 of 49 records equal over three sequences | `make unit T="top_data_independence top_data_independence_wide top_data_independence_long"` |
| Cancellation with K = 4: format 0, FDM 1, 8 streams, 8 roots | 73,728 clocks | 48,503 clocks, bound 53,693 | `make unit T=top_sic_latency_long` |
| Cancellation with K = 4: L = 139 at 30 kHz, FDM 2, 8 streams, 4 roots, default limits and allowance | 24,576 clocks | 13,501 clocks, bound 18,706 | `make unit T=top_sic_latency_short` |
| Latency independent of the data with K = 1 to 4 (noise, strong preambles, clipped input) | equal record times | 11 of 11 records equal over three runs | `make unit T=top_sic_data_independence` |
| Cancellation depth: clean preamble 30 dB above the noise, 32 fractional delays, L = 139 at 15 and 30 kHz, 571, 839 at 1.25 and 5 kHz, 1151 | 20 dB at the peak bin | at least 51.9 dB in fixed point and 57.3 dB in double precision | `make model-cancel` |
| Near-far gain: L = 139 at 30 kHz, a preamble 40 dB above the noise and one 15 dB weaker on another root, 100 draws | weak one found in 90% with K = 1 | single search 7 of 100, K = 1 100 of 100 in both modes, strong one reported once in 100 of 100 | `make model-cancel` |
| Fixed-point against double-precision decisions | 99% | 100% of 52,928 | `make model-accuracy` |
| Delay error, peaks 6 dB above threshold, at least 210 peaks a mode over 1, 4 and 8 streams | ±2 samples | within 1.00 sample in four modes; five modes miss, at the Cramér-Rao bound (`doc/known_issues.rst`) | `make model-accuracy` |
| Records equal to the model, top level | every record | 82 top-level tests with every unit checker bound, 16 of them with cancellation; 192 simulation tests in all, each run once in the coverage build, three of them known failures (`doc/known_issues.rst`) | `bash .ci/run` |
| Line and branch coverage of the RTL | 90% | 99.4% and 99.7%, 39 of 39 cover points | `make coverage` |
| Formal proofs | | 7 jobs pass: FIFO, context table, arm queue, queue of ends and descriptor fetch proven; report writer record order and releases proven with 4 tokens and checked to 44 cycles with 32 | `make formal` |
| Mutants (deliberate test bugs) | 30 | 33 rows: 29 killed, 3 proven equivalent, 1 waived; the draw for the canceller added four rows, all killed, and M16 left the table because its line no longer exists | `make mutants` |
| CI run on 8 cores | 30 minutes | 42.2 minutes (2,531 s), 240 passed, 0 failed, on an idle machine; 24.9 minutes idle before cancellation; on 2 cores 79.5 minutes on the release RTL | `bash .ci/run` |
| Synthesis at the slow corner, 2,035 ps | met | 83 ps estimated slack; cells, area and macros of every unit in `doc/units/synth.rst` | `make synth` |
| Port budgets of the units: output and input delay of every net between units add up to the period | every net | 357 nets and 54 feed-throughs add up; 600 ps on every port fails 292 of them | `make pnr-budgets` |
| Layout, unit by unit, both corners, with slew, capacitance and fanout limits, under the port budgets | clean | all 27 units pass every check and are proven equal to their RTL, on the present RTL; worst setup slack 23.8 ps at WC (`ipr_rg_share`), worst hold slack 3.7 ps at BC (`ipr_div_pipe`); the units in 48.7 minutes on 8 cores after `make synth` (5.7 minutes), beside the gate-level checks (65.6 minutes, see the next row) | `make pnr` |
| Synthesized netlist of the top, from unknown state | reset and one top-level test | reset check (95 checks) and `top_main_path` (2 records equal to the model) pass on the netlist of the present RTL, and the same test fails on a copy of the release 1.1 netlist with one planted fault | `make pnr-gls` (part of `make pnr`), `make pnr-gls-fault` |

## Release 1.1

Release 1.1 adds successive cancellation. A descriptor with `K` above zero
runs a first search, cancels up to K preambles of each frequency occasion
whose power is at least `GAMMA` times the noise of their own profile, and
searches the residual again (`doc/interface.rst`, Successive cancellation).
The record keeps the first search's entry of each cancelled preamble, with
the `CANCELLED` flag, and the first search's noise and exponent in header
words 6 and 7. Admission bounds the second search through the same chain
as the first and assigns the spectrum store halves, whose release times
now also keep a new occasion out of a half in use under a raised limit.
The `ID` register reads 0x49505211. With `K` = 0 every record and record
time is as in release 1.0, except that under a raised limit an occasion
whose store half would still be in use is now rejected with `BUDGET`.

Since release 1.1 the slot announced by the first strobe after a reset is
received in full, a late first-of-slot sample realigns its stream at the
first round of the slot, and a peak is assigned to a cyclic-shift window by
its interpolated position with a tolerance of two samples, in both
directions, so a preamble delayed to the end of its zone keeps its index.
The detector holds three more macros for this. Two bound checkers and the
cover-point verdict of the coverage step were corrected. The ports of every
unit now have delay budgets that add up along every net between units, and
a driving cell and a load, and every unit was laid out again under them.

## Release 1.0

Release 1.0 contains every feature listed above but successive cancellation,
in RTL, wired at the top and tested there. The `ID` register reads 0x49505210. Its missed targets were
the delay accuracy of five modes, hold at the fast corner in two units and
the correlator's equivalence proof. After the release every port that
carries a shared quantity took its named width, the delay line's fetch flag
got a reset, the detector's peak store got a third bank so that many-window
profiles meet the pass interval and start of the latency bound, and every
RAM wrapper access is checked against its depth. The units were laid out
again with 20 ps of hold uncertainty and the slew, capacitance and fanout
checks, and both units now meet hold. The correlator's proof passes with
the stages of synthesis as hints. The figures above are of the present RTL
except where a row names the release. The targets and weaknesses still open
are listed with their figures in `doc/known_issues.rst`.
None of them is a known data corruption or hang.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL, `ipr.f` file list, `ipr_defs.vh` shared widths and fields |
| `include/` | Register header for software |
| `dv/` | Unit testbenches (`dv/unit`), top-level testbench (`dv/top`), reference model (`dv/model`), bound checkers, formal harnesses, test lists, mutant table |
| `doc/` | Specification and design manual in reStructuredText, starting at `doc/index.rst` |
| `syn/` | Timing constraints and layout settings |
| `scripts/` | Test, mutant and table generator scripts |
| `tools/` | Tool bindings |
