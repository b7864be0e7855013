# Scoria-TIADC

Scoria-TIADC is the background calibration and correction engine of a
16-way, 12-bit time-interleaved ADC in a DOCSIS 4.0 full-band cable receiver.
The converter delivers 32 samples per cycle of a 400 MHz frame clock
(12.8 GS/s). The block corrects the static nonlinearity, offset, gain and
timing skew of every sub-ADC and sends the corrected frame out on an
AXI4-Stream port at a fixed latency. A calibration loop measures the corrected
stream, solves for residual errors, commits new coefficients atomically,
checks every commit and rolls back a bad one.

The datapath is built and runs end to end in `sco_top`. The calibration units
are specified in `doc/` and are not built yet, so the block runs with identity
coefficients and every table set invalid (see Known issues).

```
 adc_code/ovr ──► ingress ──► lutpool ──► ogain ──► skew ──► egress ──► AXI4-Stream
                    │  raw codes   ▲          ▲         ▲   │ corrected frame
                    ▼              │          │         │   ▼
                   hist ◄──┐     tables    coefficients ◄── stats
                    │      │       ▲          ▲  (generation token)
                    ▼      │       │          │         │
                  solver ──┴───────┴──────► coef ◄── health ◄── events from every unit
                    ▲                         ▲         │
                    └──────────── regs (APB4) ┴─────────┘──► irq

 built: ingress, lutpool, ogain, skew, egress, sco_datapath, sco_top
 specified, not built: stats, hist, solver, coef, health, regs
```

## Features

Built and tested:

- 32 lanes of N-bit offset-binary code with over-range, one frame per cycle,
  no stall, constant latency of 29 cycles through tokens, bypass, gaps,
  parity errors and resets.
- Lane-to-channel map applied by a generation token, with per-lane stuck
  run-length and over-range counters.
- L + P code-indexed correction tables (34 by default) of 8-bit deltas in
  1/16 LSB with even parity, on one-port RAMs. Sets of P tables per channel
  plus a rotating spare set, a spare write and read port in entry pairs, a
  writer tag and lock, and a verify pass (parity, equal copies, monotone
  transfer). A parity error zeroes the sample's delta, flags the lane in
  TUSER and reports the channel. A set that was never committed gives delta 0.
- Per-channel offset subtraction and 18-bit gain with rounding and
  saturation.
- Skew correction in two first-order passes, each with a 15-tap
  antisymmetric differentiator across the stitched stream and one multiplier
  per lane, the second pass on the once-corrected stream.
- AXI4-Stream output of 32 × 16-bit samples with per-lane over-range and
  parity flags in TUSER, and overrun detection when TREADY is low.
- Generation token: every stage loads its coefficients, maps and bypass bits
  when the token frame arrives.
- RAM wrappers with behavioral models and an ASAP7 mapping onto
  `fakeram7_2048x39` and `fakeregfile_128x64`, with the project's own models
  of those macros, and a reset synchronizer. The table and parity scenarios
  also run on the mapped wrappers.

The parameters are the interleave factor (4, 8 or 16) and the resolution (10,
12 or 14 bits), set by the macros `SCO_NUM_CHANNELS` and `SCO_CODE_WIDTH`. The
default build is (16, 12).

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | package, units, `sco_datapath`, `sco_top`, file list `sco_top.f`, `lib/` wrappers, `asap7/` macro mapping and models, `gen/` generator of the skew taps |
| `dv/` | reference model (`model/`), testbenches (`tb/`), scenarios (`tests/cases/`), test list, mutants |
| `formal/` | SymbiYosys proofs |
| `doc/` | specification (reStructuredText), `interface.rst` is normative for ports and registers |
| `syn/` | timing constraints |
| `tools/` | everything that names the team's simulator, synthesis, layout and equivalence tools |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make test`, `make
elab` and `make mutants`. `.ci/run` installs what is missing and calls it.
The tools are Verilator 5.052, slang 11, Yosys 0.69 with SymbiYosys, Python
3.11 with NumPy and pytest, and the four tools listed in `tools/README.rst`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the six builds (16,12), (8,12), (4,12), (16,10), (16,14), (4,10) |
| `make test` | the model's own tests, then every test of `dv/tests/tests.toml` under Verilator (random initial state) and the simulator |
| `make elab` | synthesis reads the whole design on every build and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | the proofs in `formal/` (outside CI for now) |
| `make mutants` | the mutant table of the units whose tests pass |
| `make synth` | synthesis of `sco_top`, or of `SYNTH_TOP`, at the slow corner (outside CI) |

## Measured results

| Figure | Value | Measured by |
|---|---|---|
| input-to-output latency | 29 cycles, constant through tokens, bypass, gaps, parity errors, overruns and resets | `make test` (every testbench checks each frame at 29 cycles) |
| datapath bit-exactness against the model | every output frame equal on all scenarios | `make test` |
| mutants of the datapath units (13 of the 30, one line each, drawn with `shuf`) | 13 killed, none survived, none waived | `make mutants` |
| table map permutation, no table read while written, only the spare written | proved, k-induction depth 4, base case 4 cycles, at L = 8, M = 4, N = 4 | `make formal` |
| synthesis of `sco_datapath` at the ASAP7 slow corner (RVT), tables on `fakeram7_2048x39` | 271,461 cells, 37,862 of them flip-flops; the 2.5 ns clock is met with 22 ps to spare by the synthesis estimate of layout (no placement or routing) | `make synth SYNTH_TOP=sco_datapath` |
| interleaving spurs with exact coefficients, skews ±4 ps on half the channels, gains ±2%, offsets ±8 LSB, −1 dBFS tone up to 1.8 GHz | worst −70.1 dBFS (M = 16 and 8), −68.8 dBFS (M = 4) | `make model-test` (`test_oracle_skew_spur_target`) |

The requirement's four targets need the calibration loop. Target 3 (latency at
most 32 cycles) is met by the datapath as measured above, and its check
through commits and faults waits for the calibration units. Targets 1, 2 and
4 are not measured yet.

## Known issues

- The calibration units (stats, hist, solver, coef, health, regs) are not
  built. The block runs the reset generation, the APB port answers every
  access with PSLVERR and `irq_o` stays low. Targets 1, 2 and 4 are not
  measured, and coverage and the four remaining proofs wait for them.
- With exact skew coefficients and no gain compensation, the second-order
  skew residual leaves an interleaving spur of −68.8 dBFS at 1.8 GHz on the
  4-way builds (`test_oracle_skew_spur_target[4,12]` and `[4,10]`, listed as
  expected failures), and a scratch measurement of the pattern +4, 0, −4, 0 ps
  at (16, 12) gave −66.8 dBFS at 1.8 GHz. Target 1 relies on the gain loop
  absorbing this term at the tone frequency, which is not measured yet.
- Saturation of the 32-bit over-range counters is checked only in the
  model's own tests, because a testbench would need 2^32 valid frames.
- The layout flow (`make pnr`), the equivalence check of netlists and the
  gate-level test of the synthesized netlist are not set up yet. The timing
  figure above is the synthesis estimate only.
- Calibration plan weaknesses found while writing the specification: the
  alias gating has no margin at W = 12; a tone below about −40 dBFS within a
  few kHz of k·fs/M is absorbed as offsets; a dead channel together with a
  tone near k·fs/(2M) invalidates every window without a fault; the
  end-to-end convergence was not simulated; the table loop can worsen INL on
  Gaussian input and needs a broadband signal; the solver's cycle budget is
  not counted against microcode.
