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
| `make coverage` | Line and branch coverage with Verilator |
| `make synth`, `make synth-units` | Synthesis of the block and of each unit |
| `make model-test`, `make model-check`, `make model-accuracy` | Reference model checks, NumPy cross-checks and the accuracy run |

The CI test command is `bash .ci/run`, which runs lint, elab, test and
mutants and ends with a line `N passed, N failed`. Which tool runs each step,
and the tool versions, are in `tools/README.rst`.

## Measured results

The figures below come from the make targets named with them. The one list of
missed targets, failing tests kept in the suite and open weaknesses is
`doc/known_issues.rst`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Short formats, L = 139, 30 kHz, FDM 8, 8 streams, 4 roots: worst report time after the last sample | 24,576 clocks | see below | `make unit T=top_latency_short` |
| Long format 0, FDM 1, 8 streams, 8 roots | 73,728 clocks | 23,667 clocks | `make unit T=top_latency_long` |
| Fixed-point and double-precision decision agreement | 99% | 100% of 10,240 | `make model-accuracy` |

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
