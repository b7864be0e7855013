# Scoria-TIADC

Scoria-TIADC is the background calibration and correction engine of a
16-way, 12-bit time-interleaved ADC in a DOCSIS 4.0 full-band cable receiver.
The converter delivers 32 samples per cycle of a 400 MHz frame clock
(12.8 GS/s). The block corrects the static nonlinearity, offset, gain and
timing skew of every sub-ADC and sends the corrected frame out on an
AXI4-Stream port at a fixed latency. A calibration loop measures the corrected
stream, solves for residual errors, commits new coefficients atomically,
checks every commit and rolls back a bad one.

Every unit of the block is built and runs end to end in `sco_top`: the
datapath, the statistics, the solver's window and table programs, the
coefficient unit with its decision points, checks and rollbacks, the
histogram unit and the table loop, the health unit with exclusion, faults,
freeze and the fault log, and the APB4 register file with its interrupt.
Every calibration scenario runs at `sco_top` with each input of the
calibration core written through the APB, and again at the core's own ports.

```
 adc_code/ovr ──► ingress ──► lutpool ──► ogain ──► skew ──► egress ──► AXI4-Stream
                    │  raw codes   ▲          ▲         ▲   │ corrected frame
                    ▼              │          │         │   ▼
                   hist ◄──┐     tables    coefficients ◄── stats ◄── period
                    │      │       ▲          ▲  (generation token)
                    ▼      │       │          │         │
                  solver ──┴───────┴──────► coef ◄── health ◄── events from every unit
                    ▲                         ▲  ▲      │
                    │                      tloop ┘      │
                    └──────────── regs (APB4) ┴─────────┘──► irq
```

## Release 1.0

Release 1.0 is the block's first release, and this version builds on it.
Every feature of the requirements is built and runs at `sco_top` (below).
Targets 2, 3 and 4 are met on the RTL over their whole stated range, and
target 1 on the RTL for −1 dBFS tones from 100 MHz to 1.8 GHz, at every
k·fs/(2M) and k·fs/M with 1 MHz either side, under the fixed skew pattern and
in the 8-way and 4-way builds (Measured results, each with its make target).
Since release 1.0 the coefficient unit has gained the step schedule for
broadband traffic (remainders carried between updates, one step limit per
kind resetting to 7, 10 and 10, re-acquisition, the repeated check of fine
commits) and the degraded mode of the 4-way build (register map version 1.1),
the skew unit's fill sums were narrowed, which is proved to change no output,
and the second skew pass now subtracts the square term of each sample's own
skew. With it, target 1 holds at the corners of the skew range: on the RTL
for skews of ±4 ps on half the channels and for +4, 0, −4, 0 ps at W = 12
and W = 16, and on the model's closed loop for every corner pattern tried in
the 16-way, 8-way and 4-way builds. The long target runs were measured on
the skew unit without the square term, some of them at commit `9078278`,
and have not been repeated on this RTL (Long runs). The short target tests
of `make test` pass on this RTL, and so does the model's closed loop for
targets 1 and 2 (`make model-targets`), which is bit exact with the RTL in
every test of `make test`. On broadband traffic that never repeats, the
model's closed loop holds every spur below −73 dBFS from window 2048 on at
(16, 12) on the DOCSIS-like band, measured without the square term; the flat
band noise and the 8-way and 4-way builds were run only part of the way
(Known issues). Coverage, the seven proofs and the 29 mutants run in CI (a
thirtieth left the table with its line, see Known issues).

The reduced layout of this RTL meets setup and hold at both corners with
every port timed against the register clock, its clock tree lies within the
range that the ports are timed for, no pin misses its slew or capacitance
limit, and its gate-level test and reset checks pass. Listed as misses, each
with its best figure (Known issues): target 2 on broadband traffic, and the
equivalence of the two routed skew passes, which has no answer within its
budget, so `make pnr` fails on those two proofs. No known
issue loses, duplicates or misplaces a sample or frame, and none hangs the
block. The calibration's stated limits under particular traffic are listed
with the spur levels they leave.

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
  transfer). Every spare port access reaches the macros one cycle after its
  request, from a command register and one write data register per set. A parity error zeroes the sample's delta, flags the lane in
  TUSER and reports the channel. A set that was never committed gives delta 0.
- Per-channel offset subtraction and 18-bit gain with rounding and
  saturation.
- Skew correction in two passes, each with a 15-tap antisymmetric
  differentiator across the stitched stream and one multiplier per lane, the
  second pass on the once-corrected stream. The second pass also subtracts
  the square term of each sample's own skew times the second difference of
  the once-corrected stream, which removes the gain error τ²ω²/2 that two
  first-order passes leave.
- AXI4-Stream output of 32 × 16-bit samples with per-lane over-range and
  parity flags in TUSER, and overrun detection when TREADY is low.
- Generation token: every stage loads its coefficients, maps and bypass bits
  when the token frame arrives.
- Statistics at the skew output: seven 48-bit saturating window sums per
  slot at 32 lanes a cycle (mean, power, adjacent-difference energy with the
  wrap into the next frame, lag-1 and lag-2 products, second-difference
  energy, over-range count), products rounded by a shift fixed per (P, W), a
  piecewise-linear Hann taper from block sums, block variation flags, half
  and full snapshots copied in one cycle, and one read port for four readers
  that grants a waiting software read within 4093 cycles.
- Period sequencer: settle, accumulation of 2^W frames (W from 10 to 18),
  a solve slot of 4096 cycles and a decision point on frames fixed by the
  configuration and frame validity.
- Solver window program on a microsequenced engine: a microcode ROM
  (generated constant table), one pipelined multiplier, radix-4 iterative
  divide and square root, scratch on the RAM wrappers. It computes the common
  noise term (AR(2) of slot-averaged lags, floored at q²/12 and capped),
  offsets, gains and skew gaps with zero mean round the ring (with the double
  link across one excluded slot), gates every kind and raises the arithmetic
  fault on an exception. Its worst case is counted from the microcode and
  checked by an assertion against the budget.
- Coefficient unit: shadow, active and last-good banks and table maps,
  limits with mean removal, halvings, an exact zero sum and a 22-bit remainder
  per kind and channel carried between updates, the step
  schedule, the residual-spread metric, decision rows 1 to 10, the check
  with confirmation and rollback for a worse metric, a time-out or a
  cancellation, retire on a parity error, software tokens for bypass, lane
  map, shadow commit and spare commit, and the spare lock. A waiting shadow
  commit takes the limiters from the solver, so its token keeps the bound of
  `doc/core.rst`.
- Step schedule with one `MU_SHIFT_MAX` field per kind (reset 7, 10 and 10
  for offsets, gains and skews) and 16-bit acquisition counts, and a 22-bit remainder per kind and channel that
  carries the part of each update below one unit into the next commit, so a
  settled kind has no rounding dead zone. Per kind and channel, a 24-bit re-acquisition detector
  fed by the full-step updates of the limiter's first pass, which restarts a
  kind's schedule when its residual stays away from zero. The check of a fine
  commit (every changed gain and skew kind at a step size shift of at least
  `CHECK_SHIFT`) is repeated once before a rollback. In the 4-way build, gain
  and skew hold while a channel is excluded or the window left a slot out,
  shown in `STATUS.DEGRADED`. Register map version 1.1.
- Histogram unit: P lane RAMs and an ensemble RAM of 2^N 32-bit counters,
  two counters a word, each a read-modify-write pipeline at one increment a
  cycle with forwarding at every distance and saturation; runs cleared at
  their start, counted in samples per channel over accumulation frames only,
  abandoned on a gap, freeze, a lane map change, exclusion or a change of
  ownership, and five totals per run.
- Solver table program on the window program's engine: code density,
  forward and backward smoothing, code widths forced to zero where the
  excitation is low, the slow trend of the code width errors removed before
  the centres are summed, code centres with the weighted mean and slope removed,
  deltas in 1/16 LSB with the monotone rule, written to the spare in chunks of
  at most 512 cycles that never delay the window program, and a verify pass.
- Table loop: runs armed at decision points (retired channels first, then
  round robin), eligibility after a fixed credit of solver time, the verify
  check before it, table swaps alternating with coefficient commits, the
  spare lock, rollback of a swap, drops on exclusion, freeze and ownership,
  and the refresh of retired tables, where a queued channel leaves the
  channel choice while its own run, table or swap check is under way.
- Health: window verdict reasons 1 to 12 in their order, presented at solve
  slot cycle 1023. Dead candidates are found from the slot variances first,
  and the saturation, clipping and out-of-band tests leave out the sums that
  touch them, so a dead channel under in-band broadband traffic is excluded
  within the bound of `doc/health.rst` while an interferer above fs/6 still
  invalidates the window. The out-of-band test reads every pair and triple
  of the filled stream, excluded slots included, so an interferer reaches it
  with a channel excluded as it does with every channel included. The other slots must agree in power (the
  candidates' neighbours within twice the limit), so a tone near k·fs/(2M)
  excludes nothing. Stuck channels from
  the ingress counters, the exclusion mask with its effects on every
  estimate, the metric, runs and waiting tables; run verdicts; the six faults
  and freeze within 3 cycles; the 32-entry fault log with overflow.
- Skew passes that fill an excluded channel's samples from their neighbours,
  so a stuck channel stays out of its neighbours' correction.
- APB4 register file: every register of `doc/interface.rst` with its reset,
  access type, legal ranges and PSLVERR rules, wait states on the spare,
  histogram and snapshot ports, ownership, software tokens, event counters,
  fault log readout and the interrupt with `irq_o`, and a generated C header
  (`sw/sco_regs.h`, from `sw/gen_regs_header.py`).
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
| `rtl/` | package, units, `sco_datapath`, `sco_core`, `sco_top`, file list `sco_top.f` (and one per calibration unit), `lib/` wrappers, `asap7/` macro mapping and models, `gen/` generators of the skew taps and the solver microcode |
| `dv/` | reference model (`model/`), testbenches (`tb/`), scenarios (`tests/cases/`), test list, mutants |
| `sw/` | C register header and its generator |
| `formal/` | SymbiYosys proofs, and the equivalence script of the skew unit against the RTL of the long runs |
| `doc/` | specification (reStructuredText), `interface.rst` is normative for ports and registers, `core.rst` for the calibration core's unit interfaces and cycle rules |
| `syn/` | timing constraints |
| `tools/` | everything that names the team's simulator, synthesis, layout and equivalence tools |

## Building and testing

The test command is `make ci`. It runs `make formal`, `make lint`, `make
elab` and `make test` side by side, then `make coverage` and `make mutants`
once `make test` has finished, and prints the reports in the order lint,
test, elab, formal, coverage, mutants, each failed step followed by a `FAIL
make <step>` line. `.ci/run` installs what is missing and calls it. The
number of jobs follows `nproc` and the free memory. `dv/run_tests.py` builds
each testbench once per build with line and cover point coverage, starts a
run as soon as its build and vectors exist (the longest chains first),
compiles a build at `-O0` where its runs are short enough that the build
time saved outweighs them (`dv/ci/durations.tsv`), and keeps vectors in `build/vector_cache/` under a hash of the model, scenario,
build and level. A calibration scenario runs on the core testbench under one
simulator and on the top-level twin under the other (doc/verification.rst,
"Simulators"). Verilator's C++ goes through ccache in `build/ccache/`. The tools are Verilator 5.052, slang 11,
Yosys 0.69 with SymbiYosys, Python 3.11 with NumPy and pytest, and the four
tools listed in `tools/README.rst`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the six builds (16,12), (8,12), (4,12), (16,10), (16,14), (4,10) |
| `make test` | the model's own tests in up to four processes, beside every test of `dv/tests/tests.toml` not marked long, under Verilator (random initial state, coverage on) and the simulator |
| `make elab` | synthesis reads the whole design on every build and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | the seven proofs in `formal/`, each within 30 minutes |
| `make skew-equivalence` | proves `sco_skew` at (16, 12) equal to a copy of its own sources with fill sums two bits wider, written at run time (outside CI) |
| `make mutants` | the mutant table of the units whose tests pass; a mutant runs first under the simulator where its test does, and a run stops at its first failing check |
| `make coverage` | merges the coverage data of `make test` and fails below 90% of lines or branches, on an unhit cover property or plan cover point, and on an exclusion without a reason or one that matches nothing (`dv/coverage/exclusions.toml`) |
| `make test-long` | the tests marked long: the target runs at W = 16 and W = 18 and the unit runs on every build (several processor-hours and up to 8 GB a job, outside CI) |
| `make model-targets` | the model's closed loop for targets 1 and 2 at W = 16, three plant seeds at (16, 12) and one at (8, 12) and (4, 12) (outside CI) |
| `make synth` | synthesis of `sco_top`, or of `SYNTH_TOP`, at the slow corner, with the netlist's timing before buffering, its endpoints below zero and its worst paths in `build/synth/` (outside CI) |
| `make pnr` | synthesis and layout of the 8-lane, 4-channel, 10-bit build of `sco_top` from `syn/pnr/config.mk` and `syn/constraints.sdc` at the slow and fast corners, with every unit, the two skew passes and the parts of the statistics kept as modules, the report check (timing, slew and capacitance limits, routing, design rules, antennas and wiring of the final layout, port delays, constraints, macros and the clock tree's arrival against the ports' range), the equivalence check of the routed netlist unit by unit and level by level, a gate-level test against the model's vectors and the reset check from an unknown state, every check made after a failed one (outside CI; it fails on the equivalence of the two skew passes, see Known issues). `make pnr-units` runs the same equivalence checks on the synthesized netlist |

## Measured results

Synthesis figures are the synthesis tool's estimate of layout at the ASAP7
slow corner (RVT) for a 2.5 ns clock. Spur figures follow
`doc/verification.rst` ("Spurs"): the converter's common offset, which the
block never changes, is removed from each record before the window, so the
0 Hz bin of a tone on k·fs/M holds only its interleaving image. A figure of
`make test-long` was measured on the RTL of release 1.0, before the loop
changes of this version, unless it is given for commit `9078278`, and one
marked as an earlier run before the last long runs of that release (Long
runs).

| Figure | Value | Measured by |
|---|---|---|
| input-to-output latency | 29 cycles, the model's, constant through solver commits, confirmations, rollbacks, software commits, retires, bypass, lane map changes, gaps, parity errors, an overrun, freeze and resets, against the limit of 32 | `make test` (`target_latency`, and every replay testbench checks each frame at the model's latency) |
| bit-exactness against the model | every output frame, token, decision, verdict, log entry and snapshot read equal on every scenario | `make test`, `make test-long` |
| target 1 on the RTL, 100 to 900 MHz: convergence for 16 windows on the eight-tone multitone, then −1 dBFS tones at 100 to 900 MHz with 399, 400, 401, 799, 800 and 801 MHz, four periods each with adaptation running | worst interleaving spur −86.89 dBFS over the 52 records at commit `9078278` (100 MHz, image at 900 MHz), with the 800 MHz records at −93.01 to −93.47 dBFS. Release 1.0 read −87.06 dBFS, and −90.39 to −90.76 dBFS at 800 MHz | `make test-long` (`target_spur_a`) |
| target 1 on the RTL, 1000 MHz to 1.8 GHz, the same way, with 1199, 1200, 1201, 1599, 1600 and 1601 MHz | worst interleaving spur −87.85 dBFS over the 52 records (1800 MHz), at exactly 1600 MHz −89.51 to −89.96 dBFS | `make test-long` (`target_spur_b`) |
| target 1 on the RTL at every k·fs/(2M) and k·fs/M in the band (400, 800, 1200 and 1600 MHz) and 1 MHz either side, plant errors at the corners of their ranges with alternating signs | worst interleaving spur −77.75 dBFS over the 48 records | `make test-long` (`target_spur_alias`), an earlier run |
| target 1 on the RTL, skews +4, 0, −4, 0 ps repeated over the 16 channels, with the loop | worst −70.26 dBFS at 1.8 GHz and −73.47 dBFS at 100 MHz at commit `9078278`, both met (0.26 dB margin at 1.8 GHz). The earlier run on release 1.0 read −70.14 and −71.37 dBFS | `make test-long` (`target_spur_skew_pattern`) |
| target 1 on the RTL in the (8, 12) and (4, 12) builds at 100, 950 and 1800 MHz, with the loop | worst −74.25 and −73.64 dBFS | `make test-long` (`target_spur_8way`, `target_spur_4way`), an earlier run |
| DR-16 alias case on the RTL, W = 16, a −1 dBFS tone at 800.012256 MHz for 16 windows after convergence | worst interleaving spur −79.1 dBFS over the 16 records, no bad commit | `make test-long` (`case3_alias`), an earlier run |
| the same alias case at W = 12 | worst interleaving spur −94.5 dBFS, no bad commit | `make test` (`case3_alias_w12`) |
| target 2 on the RTL, W = 16, default coefficients, random plant skews within ±4 ps, gains ±2%, offsets ±8 LSB, −1 dBFS tone at 237, 1013 and 1787 MHz, records of 8192 frames back to back from the first valid frame | every interleaving spur below −70 dBFS from 139,264 cycles (237 and 1013 MHz) and 204,800 cycles (1787 MHz) on, against 1,048,576; worst after that −95.5, −79.7 and −71.1 dBFS; nothing excluded. At commit `9078278` the run at 237 MHz meets it from 139,264 cycles on as well, worst after that −94.46 dBFS | `make test-long` (`target_convergence_237`, `_1013`, `_1787`), an earlier run |
| target 2 on the RTL under the eight-tone multitone, with the active coefficients applied at every decision point to 26 tones of −1 dBFS from 100 MHz to 1.8 GHz, five plant seeds and the two fixed patterns | converged from the first valid frame at 139,322 cycles (seed 1), 208,983 cycles (seeds 2 to 5), 139,322 cycles (every error at a corner, alternating signs) and 417,966 cycles (skews +4, 0, −4, 0 ps, where 1.8 GHz comes last), against 1,048,576; worst spur over the sweep points from then on −72.3 to −75.5 dBFS, and −70.13 dBFS for the skew pattern. At commit `9078278` the skew pattern converges at 417,966 cycles again, worst −70.13 dBFS from then on | `make test-long` (`target_convergence_multitone_1` to `_5`, `_corners`, `_skew_pattern`), an earlier run |
| target 4 on the RTL, (4, 10) build, −13 dBFS multitone off the 1 MHz grid, plant code levels with 0.35 LSB RMS of DNL, one table per channel from a run of 2^18 samples, measured on the output with offset, gain and skew bypassed | residual DNL 0.060, 0.055, 0.055 and 0.059 LSB RMS for channels 0 to 3 (0.35 before correction), over the 376 to 388 codes the traffic excites, against 0.1 | `make test-long` (`target_dnl`), an earlier run |
| target 4 on the RTL, triangle-wave multitone at 0.97 of full scale and `DISTINCT_MIN` at reset | residual DNL 0.081, 0.089, 0.091 and 0.083 LSB RMS over 943, 927, 913 and 943 of 1024 codes with at least 64 counts (89.2% to 92.1%) | `make test-long` (`target_dnl_wide`), an earlier run |
| target 4 on the RTL, traffic that excites nearly every code, `DISTINCT_MIN` at reset, plant DNL 0.32 LSB RMS | residual DNL 0.078, 0.085, 0.087 and 0.081 LSB RMS over 96.8%, 94.6%, 93.3% and 96.2% of the codes with at least 64 counts, no sample at a rail or over range | `make test-long` (`target_dnl_triangle`), an earlier run |
| target 4 on the RTL at W = 14, −13 dBFS multitone | residual DNL 0.061, 0.058, 0.052 and 0.065 LSB RMS | `make test` (`target_dnl_short`) |
| convergence on the RTL, W = 12, plant errors within the target ranges | every interleaving spur below −70 dBFS on the three tones measured after convergence (worst −98.0 dBFS, at 1787 MHz) | `make test` (`target_convergence_short`) |
| target 1 on the RTL at the corners of the skew range, W = 12, 16 windows on the multitone from reset, then the 26 tones of the sweep on the committed generation, skews +4 and −4 ps on channels 0 to 7 and zero on 8 to 15, or +4, 0, −4, 0 ps repeated | worst −88.75 dBFS (1800 MHz) and −86.03 dBFS (1600 MHz), both simulators | `make test` (`target_spur_skew_half_w12`, `target_spur_skew_cycle_w12`) |
| convergence time on the RTL, W = 12, eight-tone multitone from default coefficients, plant errors within the target ranges, six-tone sweep at every decision point | every spur below −70 dBFS from cycle 16,442 on, against 131,536 (16 periods of the window); worst later sweep −71.3 dBFS | `make test` (`target_convergence_cycles` and its top-level twin) |
| target 1 with 3 dB to spare on broadband traffic that never repeats, model's closed loop from reset at W = 16, sweeps of eleven −1 dBFS tones every fourth window, plant seed 1 | DOCSIS-like band (−15 dBFS, 108 MHz to 1.794 GHz) at (16, 12), offsets' field at 4: below −73 dBFS from window 560, worst −75.51 dBFS over windows 1025 to 2048 and −75.18 dBFS over 2049 to 2432; the same on plant seed 2 with the skews and gains ramping at the specified drift from window 1: from window 272, worst −75.66 dBFS over 2049 to 2304. Flat band noise (−9 dBFS, 5 MHz to 1.8 GHz) at the reset fields, runs stopped near window 1750 when this version was submitted: below −73 dBFS from window 236 at (16, 12) and 116 at (8, 12) to their end (worst −78.81 and −77.93 dBFS after window 1024); at (4, 12) a spur of −72.84 dBFS near window 1340, then below −73 dBFS to the end. DOCSIS-like band at (8, 12) and (4, 12), offsets' field at 4, stopped near window 818: below −73 dBFS from windows 120 and 64 on (`doc/verification.rst`, "Broadband traffic") | `make model-broadband` |
| target 2 on the same runs: cycles from reset until every later spur is below −70 dBFS | DOCSIS-like: 22,848,808 (window 328) at (16, 12), 3,343,728 (window 48) on seed 2, 1,114,576 (window 16) at (8, 12), 557,288 (window 8) at (4, 12); flat: 9,195,252 (window 132) at (16, 12), 4,179,660 (window 60) at (8, 12), 3,343,728 (window 48) at (4, 12); against 1,048,576 (see Known issues) | `make model-broadband` |
| commit check on steady broadband traffic, model, W = 16, windows 1025 to the end of every run above | metric 191 ± 70 per window, 1 rollback in 5,923 windows, the check repeated 9 times; no restart, no fault | `make model-broadband` |
| re-acquisition detectors on steady broadband traffic, model, W = 16, windows 2049 to 2432 | the 2^−4 average of the full-step updates peaks at 5.7 / 166 / 110 offset, gain and skew units on the DOCSIS-like band (6.3 / 161 / 141 on seed 2), against restart limits of 0, 512 and 512 | `make model-broadband` |
| drift after settling, model, (16, 12), DOCSIS-like band, from window 2049 | ramps of 2.5 · 10^−5 ps and 1.5 · 10^−7 of gain a window, and of 10^−4 ps and 6 · 10^−7, for 384 windows: worst spur −75.17 and −74.10 dBFS (−75.18 dBFS without a ramp); a step of every skew by up to ±1 ps and every gain by up to ±0.5%: gains restarted at window 2064, skews at 2067, every spur below −70 dBFS again from window 2208, 160 windows after the step | `make model-broadband` (`docsis_16_12` and its branches) |
| a step of the plant errors after settling, W = 12, restart limits scaled to the window | restart logged, every spur −73.0 dBFS four windows after the step; with the restart off the model reads −53.7 dBFS | `make test` (`restart`, `restart_none` and their top-level twins) |
| 4-way build with a channel excluded, interferer at 3fs/8, near it, and a tone at fs/8 | gain and skew hold (degraded mode), nothing commits to them, sweeps afterwards −94.4, −92.2 and −89.4 dBFS | `make test` (`interferer_three_eighths_four`, `interferer_near_three_eighths_four`, `eighth_tone_excluded`) |
| targets 1 and 2 on the model's closed loop, W = 16, 16 windows, random skews within ±4 ps, gains ±2%, offsets ±8 LSB, four −13 dBFS traffic tones, then eleven −1 dBFS tones from 100 MHz to 1.8 GHz away from k·fs/(2M), measured through the coefficients and the tables the loop has committed | target 2 met from the first window in every run; worst spur over the final sweep −92.8, −90.2 and −94.2 dBFS on seeds 1 to 3 at (16, 12), −92.6 dBFS at (8, 12) and −88.4 dBFS at (4, 12), table swaps included (−81.8, −85.3, −81.7, −78.8 and −75.3 dBFS before the square term of the skew) | `make model-targets` |
| target 1 on the model at the corners of the skew range, eight-tone multitone at −13 dBFS RMS for 16 windows from reset, then 38 tones of −1 dBFS from 100 MHz to 1.8 GHz through the committed coefficients, and the same tones through the plant's exact coefficients; patterns +4/−4 ps on half the channels, +4, 0, −4, 0, +4/−4 on every channel, +4, +4, −4, −4, one channel at +4 ps and random ±4 ps signs (three seeds), in the (16, 12), (8, 12) and (4, 12) builds | every row met. Through the loop the worst is −75.0 dBFS (random signs, (4, 12), seed 3) at W = 12 and W = 16; with exact coefficients −71.5 dBFS (+4, +4, −4, −4 at 1.8 GHz). The first pattern reads −85.4 to −90.8 dBFS through the loop. Without the square term (a copy of the model) the first pattern failed through the loop at −68.1 to −68.3 dBFS and the second with exact coefficients at −66.8 dBFS | `make model-targets` |
| table swaps in the (4, 12) build under the closed loop of `make model-targets`, spur sweep of eleven −1 dBFS tones at every decision point | worst −74.8 dBFS over the 165 records after the first 11 (the loop's first windows), table swaps included; the table program before its trend removal failed this test at −62.7 dBFS from window 9 | `make test-long` (`table_swap_tone`), an earlier run |
| interferers above fs/6 (fs/4, 6.35 GHz, 4800.02 MHz) with one channel stuck, one dead, or two excluded, then an in-band tone, in the 4-, 8- and 16-way builds | nothing commits while an interferer is present; afterwards the worst spur is −95.5, −93.7 and −92.1 dBFS (stuck), −88.4, −86.6 and −90.7 dBFS (dead) and −81.0, −81.3 and −81.1 dBFS (pair) in the 4-, 8- and 16-way builds | `make test` (`interferer_stuck_bands`, `interferer_dead_bands`, `interferer_pair_bands` and their top-level twins) |
| dead channel under the eight-tone multitone at the reset configuration, from power-up and after convergence (also 1000 LSB above mid-scale); with an interferer above fs/6; under a −1 dBFS tone at 400 MHz + 20 Hz | excluded within the bound of `doc/health.rst`; nothing excluded while the interferer is present or under the 400 MHz tone; every target scenario fails on any exclusion | `make test` (`dead_broadband`, `dead_broadband_converged`, `dead_with_interferer`, `dead_tone400` and their top-level twins), `make test-long` (`top_case2_tone400`, 8,990,792 checks on the RTL of release 1.0) |
| mutants (29 rows, one line each, drawn with `shuf`, in the datapath, statistics, histogram, solver, coefficient, health, register and table loop units) | 30 killed on the RTL of release 1.0, none waived, none survived; on this version M24 left the table because the limits' rewrite removed its line, and four rows follow their moved lines (see the CI row for this version's run) | `make mutants` |
| line, branch and cover point coverage of the RTL over the Verilator runs of `make test` | lines 923 of 924 (99.9%), branches 1151 of 1160 (99.2%) against 90%; 166 cover properties hit and the rest excluded with their reasons; 33 of 33 plan cover points hit | `make coverage` (the clean-clone run of this version) |
| table map permutation, no table read while written, only the spare written | proved, k-induction depth 4, base case 4 cycles, at L = 8, M = 4, N = 4 | `make formal` |
| a commit never mixes banks: token spacing, stable pending generation, whole-bank commits, exact rollback, one generation per frame in every stage | proved, k-induction depth 4, base case 4 cycles, `sco_period`, `sco_coef` and `sco_datapath` at L = 8, M = 4, N = 4 | `make formal` |
| an invalid window never commits, no commit while a check is pending | proved, k-induction depth 4, base case 4 cycles, `sco_period` and `sco_coef` at M = 4, N = 4 with the full window and solve slot | `make formal` |
| each histogram increment lands exactly once, forwarding included | proved, k-induction depth 16, base case 16 cycles, `sco_hist` at L = 8, M = 4, N = 4 | `make formal` |
| every fault reaches freeze within 3 cycles of its source | proved, k-induction depth 6, base case 6 cycles, the fault slice of `sco_health` at L = 8, M = 4, N = 4 with every source free | `make formal` |
| the statistics' read port grants a software read that has waited 4093 cycles before any hardware reader | proved, k-induction depth 6, base case 6 cycles, `sco_stats_port` with every request free; the same property runs as an assertion in every testbench that holds the statistics | `make formal` |
| `sco_skew` with fill sums of W + 10 bits equal to a copy of its own sources with W + 12 bits, written at run time | proved at (16, 12) by Yosys's `equiv_make`, `equiv_simple -seq 2` and `equiv_induct -seq 2`: 183,720 paired bits, 1,088 of them (the fill outputs) by `equiv_simple` and the rest by merging the logic both share, 396 s and 1.4 GB beside two simulation jobs; with the word one bit narrower the same script at L = 8, M = 4 proved none of the 272 fill outputs by `equiv_simple` | `make skew-equivalence` |
| ownership of the shadow bank, spare set and histogram RAMs while adaptation runs, each software request cleared exactly once, every APB access within its wait states | proved, k-induction depth 8, base case 8 cycles, `sco_regs` at L = 8, M = 4, N = 4 with every input free; every proved property also runs as a concurrent assertion in the testbenches | `make formal` |
| synthesis of `sco_top`, (16, 12) | met with 70 ps to spare on the estimate, 867,616 cells, 166,278 of them flip-flops, 34 `fakeram7_2048x39` (tables) and 64 `fakeregfile_128x64` (48 histogram, 16 solver scratch), 264,230 µm², 93 s wall. Before buffering, 1615 endpoints below zero, worst −366.1 ps (total −132,993 ps), with the ports timed against the clocks of `doc/interface.rst` ("Port timing") | `make synth` from a clean clone at commit `3cdf842` |
| synthesis of units alone | `sco_coef` met with 6 ps to spare (60,463 cells, with the remainders of the limits), `sco_health` met with 49 ps to spare (19,969 cells), `sco_solver` with 46 ps (41,682 cells), `sco_lutpool` with 60 ps (27,397 cells), `sco_stats` with 2 ps (380,868 cells) | `make synth SYNTH_TOP=<unit>` |
| layout of the 8-lane, 4-channel, 10-bit build, this RTL, with every port timed against the register clock from 200 to 580 ps after `clk_i` | 273,691 cells after synthesis with the units, the two skew passes and the parts of the statistics kept as modules, 53,360 flip-flops, 38 macros placed in columns with their halo; every net routed (477,373 signal nets), 0 router DRC violations, and on the final layout 0 design rule markers, 0 antenna violations and 0 wiring faults; every port with a minimum and a maximum delay. Setup +32.4 ps and hold +76.6 ps at the slow corner, setup +731.1 ps and hold +7.0 ps at the fast corner, met, and no pin beyond its slew or capacitance limit at either corner. The clock reaches the register clock pins 373.2 to 553.4 ps after `clk_i` at the slow corner and 218.8 to 319.5 ps at the fast corner, within the ports' range. The layout steps took 637 s on 3 threads, peak 4.7 GB | `make pnr` (`pnr-synth`, `pnr-layout`, `pnr-report`) from a clean clone at commit `3cdf842`, the last change to the RTL, the layout scripts or the tools; no layout was run after it |
| equivalence of the routed netlist of that build, unit by unit | proved: `sco_rst_sync`, `sco_egress`, `sco_ogain`, `sco_ingress`, `sco_period`, `sco_tloop`, `sco_regs`, `sco_health`, `sco_hist`, `sco_lutpool`, `sco_coef`, `sco_stats_slot` and its copies `sco_stats_slot$1` to `$3`, `sco_stats_variation`, `sco_stats_flags` and `sco_stats_port` (0 to 9 s each, at most 0.4 GB), `sco_solver` (657 s, 2.6 GB) and `sco_stats_lanes` (76 s, 0.6 GB), and the levels `sco_skew`, `sco_datapath`, `sco_stats`, `sco_core` and `sco_top` with the modules below them as boxes (1 to 3 s each; 84 and 1 open box pins connected again before `sco_core` and `sco_top`, each unread). No answer within the budget of 1,800 s for the two skew passes: `u_first` at 1,792 s with 391 points open (2.9 GB) and `u_second` at 1,794 s with 2,486 points open (3.6 GB), so 25 of the 27 proofs pass (Known issues). All proofs took 4,438 s, and `make pnr` 5,200 s in all | `make pnr` (`pnr-equivalence`) from a clean clone at commit `3cdf842` |
| equivalence of the parts of the statistics and the solver on the synthesized netlist of a build that also kept `sco_solver_seq`, `sco_solver_exec`, `sco_solver_div`, `sco_solver_sqrt` and `sco_solver_mul` as modules | proved: `sco_stats_lanes` (742 s, 1.1 GB), the other parts of the statistics and `sco_stats` as a level (1 to 9 s each), `sco_solver_div` (4 s), `sco_solver_sqrt` (1 s), `sco_solver_mul` (6 s), `sco_solver_exec` with those three as boxes (34 s, 0.6 GB) and `sco_solver` with `sco_solver_seq` and `sco_solver_exec` as boxes (2 s). `sco_solver_seq` had no answer at its budget (1,787 s, 2.7 GB, five bits of the next microcode address open), so the solver stays one unit | `make pnr-equivalence PNR_EQ_NETLISTS=synthesized` with those modules added to `PNR_HIER_MODULES`, `PNR_EQ_UNITS` and `PNR_EQ_LEVELS` |
| `sco_skew` of the reduced build before the square term, synthesized alone with its inner stages kept, as the flow of the second attempt did it | proved, 55,991 cells, 827 s and 1.7 GB on one thread with a budget of 2,400 s | the second attempt's `make pnr-units` (`PNR_UNITS=sco_skew PNR_THREADS=1 PNR_UNIT_BUDGET=2400`), run before the flow changed |
| equivalence of the synthesized netlist of the reduced build before the square term, unit by unit | proved on one thread: `sco_rst_sync`, `sco_egress`, `sco_ogain`, `sco_ingress`, `sco_period`, `sco_tloop`, `sco_regs`, `sco_health`, `sco_hist`, `sco_lutpool` and `sco_coef` (4 to 20 s each, at most 0.3 GB); no answer for `sco_solver` (900 s budget) or `sco_skew` (1,490 s, 5,204 points open); `sco_stats` and the levels were not run on it | `make pnr-units` (its proofs, `pnr-equivalence` with `PNR_EQ_NETLISTS=synthesized`, on the netlist of `make pnr`) |
| gate-level test: the synthesized netlist of that build from an unknown state, with the kit's cell models and the project's macro models, against the model's vectors of `top_identity` at 8 lanes | 1488 checks passed, 0 failed | `make pnr-gates` on the netlist of `make pnr` |
| reset from an unknown state with no initial values: every control output of `sco_top` known after reset | passes on the RTL at (16, 12) and on the synthesized and routed netlists of the reduced build | `make pnr-xstart` on the layout of `make pnr` |
| solver table program, worst case from the microcode | 62,583 (N = 10), 249,975 (N = 12) and 999,543 (N = 14) cycles of solver time against 2^(N+6) = 65,536, 262,144 and 1,048,576; the window program still starts at solve slot cycle 128 | `rtl/gen/sco_solver_ucode_gen.py`, checked by assertions in every `make test` run |
| solver window program, worst case from the microcode | done by solve slot cycle 3376 (M = 16), 2105 (M = 8), 1477 (M = 4) against 3583, with 16·M port stalls assumed | `rtl/gen/sco_solver_ucode_gen.py`, checked by an assertion in every `make test` run |
| interleaving spurs with exact coefficients and no loop, skews ±4 ps on half the channels, gains ±2%, offsets ±8 LSB, −1 dBFS tone up to 1.8 GHz | worst −79.9 dBFS (M = 16), −80.3 dBFS (M = 8), −82.3 dBFS (M = 4) | `make model-test` (`test_oracle_skew_spur_target`) |
| `.ci/run` on a clean clone, two cores | at commit `377df5e`, with every process held on two processors by `taskset` (`make` saw 2 processors), an empty `HOME` and no other job on the machine: 47 min 5 s, within the 90-minute limit; lint 12 of 12, model tests 602 passed (4 skipped on purpose, 5 expected failures), 446 testbench runs passed and 0 failed, elab 6 of 6, formal 7 of 7, coverage 219 passed (lines 929 of 930, branches 1153 of 1162), mutants 29 of 29 | `.ci/run` |
| `.ci/run` on a clean clone, eight cores | at commit `3cdf842`, this version's code and tests, with an empty `HOME`, on eight cores shared with the equivalence proofs of a layout run: 24 min 29 s; lint, test, elab, formal, coverage and mutants passed with the counts of the two-core row (lines 929 of 930, branches 1153 of 1162, mutants 29 of 29) | `.ci/run` |

### Long runs

The results of the fourth column were measured on the RTL of release 1.0,
before the loop changes of this version (the new step schedule with its
remainders, re-acquisition, repeated check and degraded mode). The tests
with a result in the last column were repeated on the RTL of commit
`9078278`, and the others have not been. The skew unit of this version also
subtracts the square term of the skew, so its output differs from both, and the
coefficient unit's vectors differ from the first commit with the remainders.

The 68 tests marked long in `dv/tests/tests.toml` run in `make test-long`,
and so do the 10 tests that `make test` runs at a shortened window, at their
scenarios' own window under the suffix `_full`. The core-level target runs
passed in a first round on that RTL, and their figures are
those under Measured results. The second round, one process a test, ran
every test that had not yet run on it (the `top_` twins, the `_full`
and `_all` tests, `table_eligibility_w14`, `case4_gaussian_spurs` and the two
broadband known issues) and repeated `target_spur_a` and `target_spur_b`.
The model's faster vector generation and the scenario expectations landed
during that round; the vectors are the same byte for byte, and the
expectations only add checks on the model's run. A `top_` test runs the scenario of the row above it at
`sco_top` under the simulator, with every core input written through the
APB. Every run is
compared bit for bit with the model, and the checks counted are those of the
testbench. Spurs and DNL are measured on the core-level runs only.

| Test | Builds | What it checks | Result on the RTL of release 1.0 | Measured by | Result at commit `9078278` |
|---|---|---|---|---|---|
| `target_spur_a` | (16, 12) | target 1: convergence on the multitone, then −1 dBFS tones from 100 to 900 MHz with 399, 401, 799 and 801 MHz, four periods each, every interleaving spur below −70 dBFS | passed, 14,213,759 checks, worst interleaving spur −87.06 dBFS (100 MHz, image at 900 MHz) | `make test-long` | passed, 14,213,779 checks, worst interleaving spur −86.89 dBFS (100 MHz, image at 900 MHz) |
| `top_target_spur_a` | (16, 12) | the scenario above at `sco_top` | passed, 14,216,459 checks | `make test-long` |
| `target_spur_b` | (16, 12) | target 1 in the same way from 1000 to 1800 MHz with 1199, 1201, 1599 and 1601 MHz | passed, 14,213,753 checks, worst interleaving spur −87.85 dBFS (1800 MHz, image at 5400 MHz) | `make test-long` |
| `top_target_spur_b` | (16, 12) | the scenario above at `sco_top` | passed, 14,216,453 checks | `make test-long` |
| `target_spur_alias` | (16, 12) | target 1 at every k·fs/(2M) and k·fs/M in the band and 1 MHz either side, every plant error at a corner of its range | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_spur_alias` | (16, 12) | the scenario above at `sco_top` | passed, 13,380,305 checks | `make test-long` |
| `target_spur_skew_pattern` | (16, 12) | target 1 at 1.8 GHz and 100 MHz with skews of +4, 0, −4 and 0 ps repeated | passed in the first round (Measured results) | `make test-long` | passed, 5,016,766 checks, worst interleaving spur −70.26 dBFS at 1.8 GHz and −73.47 dBFS at 100 MHz |
| `top_target_spur_skew_pattern` | (16, 12) | the scenario above at `sco_top` | passed, 5,019,464 checks | `make test-long` |
| `target_spur_skew_half_w16` | (16, 12) | target 1 at W = 16 after 16 windows of the multitone from reset, 26 tones through the committed coefficients, skews +4 and −4 ps on channels 0 to 7 and zero on 8 to 15 | new in this version, passed on this RTL under Verilator, worst interleaving spur −88.01 dBFS (1600 MHz); −68.1 dBFS on the model without the square term | `make test-long` | not run |
| `target_spur_skew_cycle_w16` | (16, 12) | the same with skews of +4, 0, −4 and 0 ps repeated | new in this version, passed on this RTL under Verilator, worst interleaving spur −89.42 dBFS; −70.28 dBFS on the model without the square term | `make test-long` | not run |
| `target_spur_8way` | (8, 12) | target 1 at 100, 950 and 1800 MHz in the 8-way build | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_spur_8way` | (8, 12) | the scenario above at `sco_top` | passed, 5,854,424 checks | `make test-long` |
| `target_spur_4way` | (4, 12) | target 1 at 100, 950 and 1800 MHz in the 4-way build | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_spur_4way` | (4, 12) | the scenario above at `sco_top` | passed, 5,853,867 checks | `make test-long` |
| `target_convergence_237` | (16, 12) | target 2 from reset under a −1 dBFS tone at 237 MHz, every record after the first 16 windows below −70 dBFS | passed in the first round (Measured results) | `make test-long` | passed, 3,933,088 checks, every interleaving spur below −70 dBFS from 139,264 cycles on, worst after that −94.46 dBFS |
| `top_target_convergence_237` | (16, 12) | the scenario above at `sco_top` | passed, 3,935,769 checks | `make test-long` |
| `target_convergence_1013` | (16, 12) | the same at 1013 MHz | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_convergence_1013` | (16, 12) | the scenario above at `sco_top` | passed, 3,935,766 checks | `make test-long` |
| `target_convergence_1787` | (16, 12) | the same at 1787 MHz | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_convergence_1787` | (16, 12) | the scenario above at `sco_top` | passed, 3,935,783 checks | `make test-long` |
| `target_convergence_multitone_1` | (16, 12) | target 2 under the multitone, plant seed 1, convergence time against 1,048,576 cycles | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_convergence_multitone_1` | (16, 12) | the scenario above at `sco_top` | passed, 4,183,347 checks | `make test-long` |
| `target_convergence_multitone_2` | (16, 12) | the same, plant seed 2 | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_convergence_multitone_2` | (16, 12) | the scenario above at `sco_top` | passed, 4,183,361 checks | `make test-long` |
| `target_convergence_multitone_3` | (16, 12) | the same, plant seed 3 | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_convergence_multitone_3` | (16, 12) | the scenario above at `sco_top` | passed, 4,183,364 checks | `make test-long` |
| `target_convergence_multitone_4` | (16, 12) | the same, plant seed 4 | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_convergence_multitone_4` | (16, 12) | the scenario above at `sco_top` | passed, 4,183,362 checks | `make test-long` |
| `target_convergence_multitone_5` | (16, 12) | the same, plant seed 5 | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_convergence_multitone_5` | (16, 12) | the scenario above at `sco_top` | passed, 4,183,366 checks | `make test-long` |
| `target_convergence_skew_pattern` | (16, 12) | the same, skews of +4, 0, −4 and 0 ps repeated | passed in the first round (Measured results) | `make test-long` | passed, 4,180,674 checks, converged at 417,966 cycles from the first valid frame, worst −70.13 dBFS over the 16 sweep points from then on |
| `top_target_convergence_skew_pattern` | (16, 12) | the scenario above at `sco_top` | passed, 4,183,360 checks | `make test-long` |
| `target_convergence_corners` | (16, 12) | the same, every plant error at a corner of its range | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_convergence_corners` | (16, 12) | the scenario above at `sco_top` | passed, 4,183,336 checks | `make test-long` |
| `target_dnl` | (4, 10) | target 4: residual DNL of each channel below 0.1 LSB RMS after its table from a run of 2^18 samples | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_dnl` | (4, 10) | the scenario above at `sco_top` | passed, 3,767,679 checks | `make test-long` |
| `target_dnl_wide` | (4, 10) | target 4 on a triangle-wave multitone with `DISTINCT_MIN` at reset | passed in the first round (Measured results), not repeated | `make test-long` |
| `target_dnl_triangle` | (4, 10) | target 4 on traffic that excites nearly every code, with at least 90% of each channel's codes at 64 counts | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_target_dnl_triangle` | (4, 10) | the scenario above at `sco_top` | passed, 3,767,682 checks | `make test-long` |
| `table_swap_tone` | (4, 12) | every interleaving spur below −70 dBFS at every decision point through the first table swaps | passed in the first round (Measured results), not repeated | `make test-long` |
| `table_eligibility_w14` | (16, 12) | table refreshes at W = 14 with the coefficient loop running, at least two table swaps and no fault | passed, 3,571,094 checks, 2 table swaps. With its earlier tone at 211 MHz each channel saw at most 800 phases and 620 to 929 codes against `DISTINCT_MIN` = 2048 at reset, so every run was judged invalid, as the specification requires, and no table was built; the scenario now uses a tone off the 1 MHz grid | `make test-long` |
| `top_table_eligibility_w14` | (16, 12) | the scenario above at `sco_top` | passed, 3,782,813 checks | `make test-long` |
| `case1_broadband` | (16, 12) | flat traffic to 1.8 GHz for 16 windows from reset, nothing excluded (DR-14) | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_case1_broadband` | (16, 12) | the scenario above at `sco_top` | passed, 3,347,274 checks | `make test-long` |
| `case1_broadband_spurs` | (16, 12) | target 1 after broadband traffic whose band noise repeats every 2^17 samples (listed known issue) | fails as listed (known issue), bit for bit with the model on both simulators (3,344,574 checks), worst interleaving spur −43.13 dBFS after the last window | `make test-long` | fails as listed (known issue), bit for bit with the model on Verilator (3,344,578 checks), worst interleaving spur −43.12 dBFS after the last window (1799.8 MHz, image at 600.2 MHz). The simulator's run was not repeated |
| `case1_broadband_line_free` | (16, 12) | target 1 after broadband traffic with no line on k·fs/(2M) (listed known issue) | fails as listed (known issue), bit for bit with the model on both simulators (3,344,578 checks), worst interleaving spur −58.83 dBFS after the last window | `make test-long` | fails as listed (known issue), bit for bit with the model on Verilator (3,344,578 checks), worst interleaving spur −58.81 dBFS after the last window (1799.8 MHz, image at 999.8 MHz). The simulator's run was not repeated |
| `broadband_docsis` | (16, 12) | 128 windows from reset on the DOCSIS-like band that never repeats, tone sweeps over the last eight (listed known issue) | not run; the model's figures at windows 120 to 128 read −66.1 to −66.6 dBFS | `make test-long` |
| `broadband_flat` | (16, 12) | the same on flat band noise at −9 dBFS (listed known issue) | not run; the model's figures read −69.5 to −70.6 dBFS | `make test-long` |
| `case2_tone400` | (16, 12) | a −1 dBFS tone at 400 MHz + 20 Hz for 40 windows excludes nothing, then a dead channel under the multitone is excluded (DR-15, DR-19) | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_case2_tone400` | (16, 12) | the scenario above at `sco_top` | passed, 8,990,792 checks | `make test-long` |
| `case3_alias` | (16, 12) | a −1 dBFS tone at 800.012256 MHz for 16 windows after convergence, every interleaving spur below −70 dBFS (DR-16) | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_case3_alias` | (16, 12) | the scenario above at `sco_top` | passed, 6,691,591 checks | `make test-long` |
| `case4_gaussian` | (16, 12) | 32 windows of Gaussian traffic after convergence, with the step shift of every commit (DR-17) | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_case4_gaussian` | (16, 12) | the scenario above at `sco_top` | passed, 10,036,007 checks | `make test-long` |
| `case4_gaussian_spurs` | (16, 12) | the broadband measurement of target 1 on the same run, every spur below −70 dBFS (listed known issue) | fails as listed (known issue), bit for bit with the model on both simulators (10,033,307 checks), worst interleaving spur −56.94 dBFS after the first Gaussian window and −45.99 dBFS after the last (1799.8 MHz, image at 600.2 MHz). The spur measurement of the simulator's run stopped with an import error of the model and was not repeated | `make test-long` |
| `case6_stuck` | (16, 12) | channel 5 stuck between skews of +4 and −4 ps, excluded, with the skew error of the other channels below 0.1 ps RMS and no ramp (DR-18) | passed in the first round (Measured results), not repeated | `make test-long` |
| `top_case6_stuck` | (16, 12) | the scenario above at `sco_top` | passed, 3,347,280 checks | `make test-long` |
| `stats_dr1` | all six | no window sum saturates under a −1 dBFS and a full-scale tone at W = 18 (DR-1) | passed on all six builds in the first round, not repeated | `make test-long` |
| `top_stats_dr1` | all six | the scenario above at `sco_top` | passed, 6 runs, 1,808,967 to 1,811,775 checks each | `make test-long` |
| `stuck_exclusion_full` | (16, 12) | `stuck_exclusion` at its scenario's window, W = 12 | passed, 494,264 checks | `make test-long` |
| `top_stuck_exclusion_full` | (16, 12) | the scenario above at `sco_top` | passed, 705,988 checks | `make test-long` |
| `stuck_exclusion_power_up_full` | (16, 12) | `stuck_exclusion_power_up` at W = 12 | passed, 395,454 checks | `make test-long` |
| `top_stuck_exclusion_power_up_full` | (16, 12) | the scenario above at `sco_top` | passed, 582,477 checks | `make test-long` |
| `stuck_faults_full` | (16, 12) | `stuck_faults` at W = 12 | passed, 271,958 checks | `make test-long` |
| `top_stuck_faults_full` | (16, 12) | the scenario above at `sco_top` | passed, 483,683 checks | `make test-long` |
| `freeze_bound_full` | (16, 12) | `freeze_bound` at W = 12 | passed, 1,013,043 checks | `make test-long` |
| `top_freeze_bound_full` | (16, 12) | the scenario above at `sco_top` | passed, 1,224,788 checks | `make test-long` |
| `exclude_clear_edge_full` | (4, 10) | `exclude_clear_edge` at W = 12 | passed, 49,561 checks | `make test-long` |
| `top_exclude_clear_edge_full` | (4, 10) | the scenario above at `sco_top` | passed, 260,252 checks | `make test-long` |
| `stats_unit_all` | all six | statistics unit testbench, two seeds | passed, 24 runs, 5 checks each | `make test-long` |
| `solver_exact_all` | all six | solver unit testbench, every program output bit for bit, two seeds | passed, 24 runs, 63 checks each | `make test-long` |
| `limiter_all` | all six | coefficient unit testbench, limits and halvings, two seeds | passed, 24 runs, 5,466,255 checks each | `make test-long` |
| `decision_rows_all` | all six | coefficient unit testbench, decision rows 1 to 10, two seeds | passed, 24 runs, 10,932,489 checks each | `make test-long` |
| `hist_unit_all` | all six | histogram unit testbench, two seeds | passed, 24 runs, 4 checks each | `make test-long` |
| `stats_exact_all` | all six | every snapshot sum read through the snapshot port at W = 10 and 12 | passed, 6 runs, 96,361 to 97,711 checks each | `make test-long` |
| `top_stats_exact_all` | all six | the scenario above at `sco_top` | passed, 6 runs, 307,206 to 310,518 checks each | `make test-long` |
| `invariants_all` | all six | the coefficient and table invariants after every token | passed, 6 runs, 324,935 to 371,893 checks each | `make test-long` |
| `top_invariants_all` | all six | the scenario above at `sco_top` | passed, 6 runs, 536,154 to 638,278 checks each. A first run on (16, 10) stopped in the model, whose run logs the rollback fault (`LOG_FAULT_ROLLBACKS`) where a scenario expectation added in this round asked for no fault; that expectation was taken out again, because the model, the reference for this scenario, reaches that fault on the top-level run of (16, 10) | `make test-long` |

## Known issues

Misses, each listed with its best figure:

- Target 1 on live broadband traffic, second attempt. The specification asks
  for every interleaving spur below −73 dBFS from window 2048 on at W = 16,
  from reset, on both broadband kinds in the (16, 12), (8, 12) and (4, 12)
  builds (`doc/calibration.rst`, "Broadband traffic and drift"). The first
  attempt (`MU_SHIFT_MAX` 4, 8, 8) settled at −70.33 dBFS on the DOCSIS-like
  band. This version resets the fields to 7, 10 and 10. Shown on the model
  (`make model-broadband`, plant seed 1): the DOCSIS-like band at (16, 12)
  below −73 dBFS from window 560, worst −75.18 dBFS over windows 2049 to 2432,
  and on seed 2 with the specified drift −75.66 dBFS; both runs had the
  offsets' field at 4, before its reset became 7. The flat band noise with
  the offsets at 4 left offset spurs of up to −69.35 dBFS after window 1024,
  which set their reset to 7. Not shown to the stated window, because the
  runs were stopped when this version was submitted: the flat runs at the
  reset fields, below −73 dBFS from window 236 at (16, 12) and from window 116
  at (8, 12) to their end near window 1750 (worst −78.81 and −77.93 dBFS after
  window 1024), and the DOCSIS-like runs at (8, 12) and (4, 12), with the
  offsets at 4, below −73 dBFS from windows 120 and 64 to their end near
  window 818. The flat run at (4, 12) came closest to the limit, with a spur
  of −72.84 dBFS near window 1340, after its step had reached 1/1024, and was
  below −73 dBFS from there to its end near window 1760. The 4-way build's own floor on
  tones is −73.64 dBFS (`target_spur_4way`), so 3 dB of margin is not
  expected there. One seed per build and kind, besides seed 2 at (16, 12).
  The long tests `broadband_docsis` and `broadband_flat` (128 windows) stay
  listed as known issues and have not run on the RTL. The drift the settled
  loop tracks is shown for 384 windows after settling, shorter than the
  loop's time constant of 1024 windows, so the limit of 10^−4 ps and
  6 · 10^−7 a window is an estimate from the lag.
- Target 2 on broadband traffic. The cycles from reset until every later
  spur stays below −70 dBFS are 22,848,808 on the DOCSIS-like band at
  (16, 12) (window 328), 3,343,728 on seed 2, 1,114,576 (window 16) at (8, 12) and
  557,288 (window 8) at (4, 12), and on the flat band noise 9,195,252 (window 132), 4,179,660 (window 60) and
  3,343,728 (window 48), against 1,048,576. Every figure above that is a miss of target 2 on that
  traffic, so only the DOCSIS-like band at (4, 12) meets it: the step schedule averages the random
  part of broadband statistics over hundreds of windows. Target 2 on tone and
  multitone traffic is unchanged and met.
- Repeating broadband records. Band noise that repeats every 2^17 samples
  with lines on k·fs/M leaves −43.12 dBFS on the RTL of commit `9078278`
  (`case1_broadband_spurs`, −43.13 dBFS on release 1.0) and −45.99 dBFS on
  the RTL of release 1.0 (`case4_gaussian_spurs`), and band noise that
  repeats every 2^24 samples −58.81 dBFS after 16 windows at commit
  `9078278` (`case1_broadband_line_free`, −58.83 dBFS on release 1.0),
  because the loop commits the
  per-channel bias of the repeated record, which no check on the window sums
  can tell from a mismatch (`doc/estimators.rst`, "Broadband and repeating
  traffic"). They stay long tests listed as known issues, and
  `case4_gaussian_spurs` was not run again with the new schedule.
- Equivalence of the routed skew passes. The routed netlist is proved unit
  by unit: synthesis and layout keep every unit, the two passes of the skew
  unit, the parts of the statistics and the levels above them as modules
  with the ports of their RTL, each is proved against its RTL, and each
  level with the modules below it as black boxes (`doc/verification.rst`,
  "Layout and equivalence"). On the layout of this RTL every proof passes
  but the two passes of `sco_skew`, `u_first` and `u_second`, which have no
  answer at the budget of 1,800 s (on the layout of this RTL `u_first` at 1,792 s with 391 points open and `u_second` at 1,794 s with 2,486 points open). The level `sco_skew` proves
  with both passes as boxes. The open points begin in the fill of excluded
  samples, whose constant weights synthesis writes as adder trees of another
  shape; without the fill the first pass proved in 8.4 s. Tried without
  success: the synthesis stages as hints (those of the whole design are too
  large for the checker, and with those of the unit synthesized alone
  `sco_skew` still had 5,913 points open), registers paired one to one
  (refused, because synthesis drops 140 and 220 register bits that nothing
  observes), and a sequential check by Yosys and ABC from a zero start (no
  answer in 1,800 s). The layout drops a module pin that nothing inside the
  module reads once a buffer is put on its net, so before a level is proved
  each such pin is connected as in the synthesized netlist, and the proof
  fails unless every reader of the net is a module input with no load in
  the routed module.
- Equivalence time of the routed `sco_solver`. It proved in 721 s on the
  layout of this RTL and in 691 to 1,322 s on other layouts of this session
  and on a loaded machine, against the budget of 1,800 s. Splitting the
  solver does not help, because its sequencer (`sco_solver_seq`) alone had
  no answer within the budget on the synthesized netlist, with five bits of
  the next microcode address open.
- Mutant table. Row M24, in the limiter's rounding, left the table when the
  limits were rewritten for the remainders, because its line is gone, so 29
  rows run. The draw script draws a unit only once; the new lines of the
  coefficient unit (remainders, detectors, repeated check, degraded hold)
  have no mutant rows yet.

Calibration limits, each stated in the specification with a test that shows
it:

- A weak out-of-band interferer under strong in-band traffic passes the
  out-of-band test, with or without an excluded channel, because the test is
  a ratio of difference energies. Under the −13 dBFS multitone of target 1
  an interferer at fs/4 reads out of band only from about −24 dBFS, and a
  weaker one is committed as an offset pattern, as a tone at k·fs/M is
  (`doc/health.rst`, design review DR-30). The plausibility limits bound
  what commits.
- In the 4-way build with a channel excluded, the three included slots hold
  the same samples for an interferer at exactly 3fs/8 as for a tone at fs/8,
  and a tone at exactly fs/8 at a fixed phase reads as a gain and skew
  pattern. Gain and skew therefore hold in that build while a channel is
  excluded or the window left a slot out (degraded mode,
  `doc/calibration.rst`), and offsets and tables go on. Under the interferer
  or the tone nothing commits to gain or skew, and the sweeps afterwards read
  −94.4, −92.2 and −89.4 dBFS (`interferer_three_eighths_four`,
  `interferer_near_three_eighths_four`, `eighth_tone_excluded`, 4-way RTL,
  `make test`), where they read −38.5 dBFS before the hold. In degraded mode
  the loop does not follow a drift of gain or skew. With channels 0 and 2
  excluded at mid-scale an interferer alone between about 4.6 and 5.2 GHz
  reads in band. In the 8-way and 16-way builds no single interferer above
  fs/6 gives the included slots the samples of an in-band tone
  (`test_alias_excluded`).
- An in-band tone at exactly fs/(2M) (800 MHz in the 8-way build, 400 MHz in
  the 16-way build) at −20 dBFS over in-band tones at −18 dBFS passes every
  gate and commits a gain and skew pattern, with a channel excluded or not.
  Exploratory model runs, which are not in the test list, read −37.5 and
  −41.2 dBFS after it with channel 1 excluded and −40.9 and −46.3 dBFS with
  every channel converting (design review DR-34). This is the limit that
  `doc/estimators.rst` states for tones on k·fs/(2M).
- In the 4-way build the fill of an excluded channel reads that channel's
  own output at the taps four places away. With the channel stuck at a rail,
  target traffic below about −19 dBFS RMS (−25 dBFS at half scale) and a
  −1 dBFS tone below about 118 MHz read out of band, so calibration pauses
  with no fault and logs out-of-band windows. Taking excluded samples as zero
  in the fill would close this and was not done. The filled samples also
  interpolate neighbours that are not yet skew-corrected, so with an
  excluded channel and ±4 ps plant skews the output carries about −54.6 dBFS
  at 1447 MHz in the 8-way build and about −42 dBFS in the 4-way build.
- The dead-channel verdict's limits: in the 4-way build a tone at a multiple
  of fs/8 is judged from its local phase (`eighth_phase`, DR-22); below
  W = 14, Gaussian traffic can delay the exclusion (`dead_gaussian_short`,
  DR-23); a weak channel with a gain of about 0.13 to 0.3 (up to 0.65 in the
  4-way build) leaves every window out of band with no exclusion and no
  fault (`weak_channel`, DR-24); a double failure in the 4-way build is
  reported as spread and raises no fault (`dead_second`, `dead_unjudged`,
  DR-25). With two neighbouring channels of a 4-way build excluded every
  window is invalid, so nothing commits until software includes one again
  (`interferer_two_excluded`, DR-28).
- A tone below about −40 dBFS within a few kHz of k·fs/M is absorbed as
  offsets, and the table loop can worsen INL on Gaussian input and needs a
  broadband signal. A dead channel together with a tone near k·fs/(2M)
  invalidates every window without a fault; `doc/health.rst` says how
  software recognizes it, and `dead_tone400` shows the log and counters it
  sees.
- The table program's trend removal runs one way, from the top code down,
  which costs about 0.01 LSB RMS of residual DNL (`target_dnl` went from
  0.054 to about 0.060 LSB RMS on channel 0). With no DNL in the plant the
  tables still hold 0.2 to 0.5 LSB RMS of noise (about 1.4 LSB in
  `case3_alias`), which adds no spur above the target. A histogram that is
  not smooth still passes the run verdict.
- `target_spur_skew_pattern` met target 1 at 1.8 GHz by 0.26 dB on the skew
  unit without the square term and has not been repeated on this RTL. On the
  model's closed loop the same pattern now reads −89.1 dBFS at W = 16
  (`make model-targets`), and `target_spur_skew_cycle_w12` reads −86.0 dBFS
  on the RTL (`make test`). The test of this pattern passes without the
  square term as well (−70.1 dBFS on the model), so only the test of the
  first pattern (`target_spur_skew_half_w12`, −68.0 dBFS without it) fails
  before the mend.
- With exact coefficients the pattern +4, +4, −4, −4 ps reads −71.5 dBFS at
  1.8 GHz on the model in every build, the least margin of the corner
  patterns (`make model-targets`). The loop reads −75.1 dBFS on it.

Verification and implementation notes:

- Layout margins. The clock tree builder left the clock pins of some
  scratch register files of the solver up to 90 ps earlier than the
  flip-flops at the fast corner, below the ports' range, and a bound on its
  skew gave a balanced tree that reached its latest pin at the slow corner
  553 to 620 ps after `clk_i`. The layout therefore delays every clock pin
  that the placement estimate puts below 250 ps (`doc/verification.rst`,
  "Layout and equivalence"). On the layout of this RTL the earliest pin at
  the fast corner is 18.8 ps inside the range and the latest at the slow
  corner 26.6 ps, the routed early pins came 22 to 28 ps earlier than the
  estimate on the layout where the floor was set, and the worst hold slack
  at the fast corner is +7.0 ps. A netlist that moves these by more will
  fail `make pnr-report`.
- The long tests and their results on the RTL of release 1.0 are listed under Long runs.
- Short target tests: `target_latency` and every replay test compare each
  frame at the model's latency and fail above the specification's 32 cycles
  (DR-33). `target_convergence_cycles` counts the cycles to convergence at
  W = 12 against 16 periods of its window (131,536 cycles); it converged at
  16,442, so only a slowdown of about eight times fails it. `stats_dr1` has
  no scenario expectation of its own, so its claim that no sum saturates
  rests on the bit-exact match with the model.
- The remainders put the residue of each update on the lowest-numbered
  included channel, which on a residual without noise swings by up to about
  8 units (10 fs of skew, 61 ppm of gain at M = 16) while the others dither
  by one (DR-46, an expected failure of the model's tests). A shadow bank
  whose change does not sum to zero now has its mean spread over the
  channels instead of the residue landing on the lowest channel alone; a
  bank that sums to zero is taken as written.
- The short broadband loop test (`test_broadband_loop`, W = 12) raises the
  restart limits four times, as the specification tells software to do below
  W = 16, because noise alone reaches the reset limits at W = 12 (one restart
  in 64 windows). The restart test (`restart`) passes at −73.0 dBFS four
  windows after its step, against −70.
- Some scenario claims have no expectation that the model can check, so a
  change of stimulus that lost them would still write vectors: a table
  program dropped by a freeze, an ownership change or an exclusion
  (`freeze_bound`, `ownership_abort`, `owner_write`, `table_program_exclusion`
  check it through log counts only), the exclusion mask held through an
  `EXCLUDE` clear at the exclusion edge, the variation flags per window, and
  the first skew proposal of `case1_link`.
- Before buffering, the netlist of `make synth` still has 1615 endpoints
  below zero (worst −366.1 ps, from the solver's table flag into the
  statistics' read port): 928 in the statistics unit, 371 in the solver,
  215 in the datapath (213 in the skew unit, 2 in the gain unit), 89 in the
  coefficient unit and 12 in the health unit.
  Synthesis results of one build vary by about ±100 ps on untouched paths
  from run to run, and every figure above is from a single run.
- The spare port takes a write in the cycle of a spare set change no longer
  into the macros. The lock protocol makes that cycle unreachable, an
  assertion covers it, and `doc/datapath.rst` says so.
- Hold repair adds about 137,000 hold buffers, most of them on short paths
  between registers, because the clock uncertainty of 50 ps counts at hold
  as well, and on the input paths, which are held against an arrival of
  200 ps at both corners. After the clock tree a second repair with twice the
  stock buffer budget adds 150 ps of hold uncertainty on the outputs, because
  the placement estimate put the output paths 50 to 160 ps later at the fast
  corner than the extracted routing does. The least hold slack at the fast
  corner is again at the table macros' write data, fed by the spare set's
  write data register through one inverter.
- The spur measurement's removal of the common offset assumes a plant
  without per-level reference errors and committed offsets of zero mean; no
  test that measures a tone near k·fs/M breaks either.
- The top-level twins run the calibration scenarios through the register
  file with a few adaptations to the bus, listed in `dv/tb/README.rst`: a
  twin first runs one period with the reset configuration, accesses that the
  core scenario makes once a cycle are spread to the rate of the APB, and
  `hwrite` steps are left out because `HIST_DATA` is read only. The final
  readback reads every register that a read returns without side effects;
  `SNAP_LO`, `SPARE_RDATA` and `HIST_DATA` are left out because each read
  issues a port request. Fields whose model value changes within 4 cycles of
  the read, `STATUS.SOLVER_BUSY` in the solve slot, `STATUS.TABLE_BUSY` while
  a table job is armed but not started (the specification does not say
  whether such a job counts), and `SPARE_STATUS` other than `LOCKED` while a
  table program runs are masked, as `dv/tb/README.rst` lists. The datapath
  content reaches the top through software only where software can set it: a
  skew of −32768 and a gain of 262143 cannot be committed, and `top_monotone`
  checks its ramps with the skew correction bypassed.
- The datapath scenarios `dp_counters` and `dp_excluded` have no scenario of
  their own at the top; the counters are read through the APB by
  `top_overrange` and `top_regs_counters`, and an exclusion by
  `top_stuck_exclusion`.
- `target_dnl` generates the tones at frequencies off the 1 MHz grid: whole-MHz
  tones repeat every 3,200 samples of a channel in the (4, 10) build and leave
  0.21 LSB RMS of DNL. It sets `DISTINCT_MIN` to 256, because the −13 dBFS
  multitone hits about 540 codes per channel against the reset 2^(N−1) = 512
  only just; the table scenarios do the same. `target_dnl_wide` keeps the
  reset `DISTINCT_MIN` and excites at least 64 counts on 89.2% to 92.1% of
  each channel's codes. `target_dnl_triangle` reaches 90% on every channel
  with a plant DNL of 0.32 LSB RMS; with the 0.35 LSB RMS of the other DNL
  scenarios the narrowest codes of channel 2 cannot all reach 64 counts in
  2^18 samples.
- Saturation of the 32-bit over-range counters and of the histogram counters
  is checked only in the model's own tests and, for the histogram, by the
  proof's induction, because no legal run reaches it; the histogram's
  saturation cover point is excluded from coverage for that reason.
- The coefficient unit's own testbench (`dv/tb/coef`) has a reference
  written by the unit's designer, which follows the RTL's structure. The
  independent check of that unit is the core-level and top-level tests
  against the model.
- The arithmetic fault is raised by legal data in one case only: the dead
  test excludes one channel and the stuck test every other included channel
  at one edge (`fault_arith`); `doc/estimators.rst` states it.
- The point "ownership change with a solver write in flight" is reached by
  `owner_write_core`, which stops adaptation in the one cycle of a write;
  a change in the table program's timing moves that cycle, as it did once
  already.
- The spare port held for a whole verify pass cannot be reached through the
  APB (the next access comes at least two cycles after the `VERIFY` write),
  so it is covered by the register file's own testbench (`regs_spare_hold`).
