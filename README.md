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
  single-peak rule across window edges and sub-bin delay interpolation.
- Shadow settings switched at slot strobes, soft reset that drains the AXI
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
| `make pnr`, `make pnr-gls` | Layout of each unit with equivalence checks, and the gate-level reset check |
| `make model-test`, `make model-check`, `make model-accuracy` | Reference model checks, NumPy cross-checks and the accuracy run |

The CI test command is `bash .ci/run`, which runs lint, elab, test, formal,
mutants and coverage and ends with a line `N passed, N failed`. It installs
what it needs from the distribution's packages where they are missing. The
simulator, synthesis, layout and equivalence tools must be installed on the
machine. Which tool runs each step,
and the tool versions, are in `tools/README.rst`.

## Measured results

Every figure comes from the make target named with it. Missed targets,
failing tests kept in the suite and open weaknesses are listed in
`doc/known_issues.rst`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Short formats (L = 139, 30 kHz, FDM 8, 8 streams, 4 roots, 14 back-to-back occasions): worst record time after the last sample | 24,576 clocks | 18,572 clocks, nothing dropped | `make unit T=top_latency_short` |
| Long format 0, FDM 1, 8 streams, 8 roots | 73,728 clocks | 22,572 clocks | `make unit T=top_latency_long` |
| Fixed-point against double-precision decisions | 99% | 100% of 10,240 | `make model-accuracy` |
| Delay error, peaks 6 dB above threshold | ±2 samples | within 1.48 samples in seven modes; 2.12 (formats 0 to 2) and 2.77 (L = 139, 15 kHz), where double precision also misses | `make model-accuracy` |
| Records equal to the model, top level | every record | 34 top-level tests pass | `make test` |
| Line and branch coverage of the RTL | 90% | 98.9% and 98.7%, every test passing | `make coverage` |
| Formal proofs | | FIFO, context table, arm queue and descriptor fetch proven; report writer bursts and beats proven, record order bounded at 20 cycles (4-beat records) and 44 (full records) | `make formal` |
| Mutants | 30 | 25 killed, 3 proven equivalent, 2 waived | `make mutants` |
| Synthesis at the slow corner, 2,035 ps | met | 21 ps estimated slack, 909,316 cells, 564,911 µm² with 1,331 macros | `make synth` |
| Layout, unit by unit, both corners | clean | 12 units clean and proven equal to their RTL; 5 units with many macros do not route clean | `make pnr` |
| Synthesized netlist of the top, from unknown state | reset and one top-level test | reset check and `top_main_path` pass, 55 minutes, no timing | `make pnr-gls` |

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
