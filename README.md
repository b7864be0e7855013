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
- Skew correction in two first-order passes, each with a 15-tap
  antisymmetric differentiator across the stitched stream and one multiplier
  per lane, the second pass on the once-corrected stream.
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
  limits with mean removal, halvings and an exact zero sum, the step
  schedule, the residual-spread metric, decision rows 1 to 10, the check
  with confirmation and rollback for a worse metric, a time-out or a
  cancellation, retire on a parity error, software tokens for bypass, lane
  map, shadow commit and spare commit, and the spare lock. A waiting shadow
  commit takes the limiters from the solver, so its token keeps the bound of
  `doc/core.rst`.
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
| `formal/` | SymbiYosys proofs |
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
| `make formal` | the seven proofs in `formal/`, each within 10 minutes |
| `make mutants` | the mutant table of the units whose tests pass; a mutant runs first under the simulator where its test does, and a run stops at its first failing check |
| `make coverage` | merges the coverage data of `make test` and fails below 90% of lines or branches, on an unhit cover property or plan cover point, and on an exclusion without a reason or one that matches nothing (`dv/coverage/exclusions.toml`) |
| `make test-long` | the tests marked long: the target runs at W = 16 and W = 18 and the unit runs on every build (several processor-hours and up to 8 GB a job, outside CI) |
| `make model-targets` | the model's closed loop for targets 1 and 2 at W = 16, three plant seeds at (16, 12) and one at (8, 12) and (4, 12) (outside CI) |
| `make synth` | synthesis of `sco_top`, or of `SYNTH_TOP`, at the slow corner, with the netlist's timing before buffering, its endpoints below zero and its worst paths in `build/synth/` (outside CI) |
| `make pnr` | synthesis and layout of the 8-lane, 4-channel, 10-bit build of `sco_top` from `syn/pnr/config.mk` and `syn/constraints.sdc` at the slow and fast corners, the report check, the equivalence checks of the synthesized and the routed netlist, a gate-level test against the model's vectors and the reset check from an unknown state (outside CI; see Known issues). `make pnr-units` checks the equivalence of each unit of that build on its own |

## Measured results

Synthesis figures are the synthesis tool's estimate of layout at the ASAP7
slow corner (RVT) for a 2.5 ns clock. The layout of the reduced build does
not pass yet (see Known issues).

| Figure | Value | Measured by |
|---|---|---|
| input-to-output latency | 29 cycles, constant through solver commits, confirmations, rollbacks, software commits, retires, bypass, lane map changes, gaps, parity errors, an overrun, freeze and resets | `make test` (`target_latency`, and every testbench checks each frame at 29 cycles) |
| bit-exactness against the model | every output frame, token, decision, verdict, log entry and snapshot read equal on every scenario | `make test` |
| convergence on the RTL, W = 12, plant errors within the target ranges | every interleaving spur below −70 dBFS on the three tones measured after convergence (worst −106.6 dBFS) | `make test` (`target_convergence_short`) |
| target 2 on the RTL, W = 16, default coefficients, plant skews within ±4 ps, gains ±2%, offsets ±8 LSB, −1 dBFS tone at 237, 1013 and 1787 MHz, records of 8192 frames back to back from the first valid frame, run to 1.31 million cycles | every interleaving spur below −70 dBFS from 139,264 cycles (237 and 1013 MHz) and 204,800 cycles (1787 MHz) on, against 1,048,576; worst after that −95.5, −79.7 and −71.1 dBFS; every frame and event equal to the model, nothing excluded; the same figures on this version | `make test-long` (`target_convergence_237`, `_1013`, `_1787`) |
| target 1 on the RTL, part a: convergence for 16 windows on the eight-tone multitone, then −1 dBFS tones at 100 to 900 MHz with 399, 400, 401, 799, 800 and 801 MHz, four periods each with adaptation running, 4.7 million cycles | worst interleaving spur −80.0 dBFS over the 52 records; every frame and event equal to the model | `make test-long` (`target_spur_a`) |
| DR-16 alias case on the RTL, W = 16, a −1 dBFS tone at 800.012256 MHz for 16 windows after convergence | −80.4 dBFS over the 16 records on the previous version; on this version −80.4 to −84.4 dBFS for 8 periods, then −65.7 dBFS, a miss (see Known issues) | `make test-long` (`case3_alias`) |
| the same alias case at W = 12 | worst interleaving spur −80.3 dBFS (10.3 dB below the target), no bad commit | `make test` (`case3_alias_w12`) |
| dead channel under the eight-tone multitone at the reset configuration, from power-up and after convergence (also 1000 LSB above mid-scale); with an interferer above fs/6; under a −1 dBFS tone at 400 MHz + 20 Hz | excluded within the bound of `doc/health.rst` (first verdict from power-up, second verdict after a later death); nothing excluded while the interferer is present or under the 400 MHz tone; every target scenario fails on any exclusion | `make test` (`dead_broadband`, `dead_broadband_converged`, `dead_with_interferer`, `dead_tone400` and their top-level twins), `make test-long` (`case2_tone400`, 8,988,092 checks) |
| targets 1 and 2 on the model's closed loop, W = 16, 16 windows, random skews within ±4 ps, gains ±2%, offsets ±8 LSB, four −13 dBFS traffic tones, then eleven −1 dBFS tones from 100 MHz to 1.8 GHz away from k·fs/(2M), measured through the coefficients and the tables that the loop has committed | target 2 met from the first window in every run. Worst spur after 16 windows −74.1, −74.6 and −74.6 dBFS on seeds 1 to 3 at (16, 12) and −72.0 dBFS at (8, 12); at (4, 12) −75.2 dBFS until the table loop's first swaps, then −61.9 dBFS, a miss (see Known issues) | `make model-targets` |
| mutants (30 rows, one line each, drawn with `shuf`, in the datapath, statistics, histogram, solver, coefficient, health, register and table loop units; the row on the solver's unused shift base left with its line) | 30 killed by a failing check, none waived, none survived | `make mutants` |
| table map permutation, no table read while written, only the spare written | proved, k-induction depth 4, base case 4 cycles, at L = 8, M = 4, N = 4 | `make formal` |
| a commit never mixes banks: token spacing, stable pending generation, whole-bank commits, exact rollback, one generation per frame in every stage | proved, k-induction depth 4, base case 4 cycles, `sco_period`, `sco_coef` and `sco_datapath` at L = 8, M = 4, N = 4 | `make formal` |
| an invalid window never commits, no commit while a check is pending | proved, k-induction depth 4, base case 4 cycles, `sco_period` and `sco_coef` at M = 4, N = 4 with the full window and solve slot | `make formal` |
| target 4 on the RTL, (4, 10) build, −13 dBFS multitone off the 1 MHz grid, plant code levels with 0.35 LSB RMS of DNL, one table per channel from a run of 2^18 samples, measured on the output with offset, gain and skew bypassed against the plant's levels | residual DNL 0.054, 0.045, 0.048 and 0.052 LSB RMS for channels 0 to 3, over the 376 to 388 codes the traffic excites, against 0.1; the same figures on this version | `make test-long` (`target_dnl`) |
| target 4 on the RTL, as above with a triangle-wave multitone at 0.97 of full scale and `DISTINCT_MIN` at reset | residual DNL 0.082, 0.092, 0.088 and 0.081 LSB RMS for channels 0 to 3 (before correction 0.35), over 943, 927, 913 and 943 of 1024 codes with at least 64 counts (1010, 989, 977 and 1002 hit), no rail code | `make test-long` (`target_dnl_wide`) |
| target 4 on the RTL at W = 14, −13 dBFS multitone | residual DNL 0.055, 0.049, 0.045 and 0.053 LSB RMS | `make test` (`target_dnl_short`) |
| synthesis of `sco_top`, (16, 12) | worst slack +57 ps (met), 814,045 cells, 153,145 of them flip-flops, 34 `fakeram7_2048x39` (tables) and 64 `fakeregfile_128x64` (48 histogram, 16 solver scratch), 254,398 µm²; ten high-fanout nets left to the layout for buffering | `make synth` |
| gate-level test: the synthesized netlist of the 8-lane, 4-channel, 10-bit build from an unknown state, with the kit's cell models and the project's macro models, against the model's vectors of `top_identity` at 8 lanes | 1488 checks passed, 0 failed | `make pnr` (`pnr-gates`) |
| reset from an unknown state with no initial values: every control output of `sco_top` known after reset | passes on the RTL at (16, 12) and on the routed netlist of the reduced build | `make pnr` (`pnr-xstart`) |
| synthesis of `sco_health`, `sco_hist`, `sco_tloop` and `sco_regs` alone, before the dead-channel verdict and the refresh queue change | met with 14, 100, 662 and 44 ps to spare | `make synth SYNTH_TOP=<unit>` |
| solver table program, worst case from the microcode | 59,511 (N = 10), 237,687 (N = 12) and 950,391 (N = 14) cycles of solver time against 2^(N+6) = 65,536, 262,144 and 1,048,576; the window program still starts at solve slot cycle 128 | `rtl/gen/sco_solver_ucode_gen.py`, checked by assertions in every `make test` run |
| each histogram increment lands exactly once, forwarding included | proved, k-induction depth 16, base case 16 cycles, `sco_hist` at L = 8, M = 4, N = 4 | `make formal` |
| every fault reaches freeze within 3 cycles of its source | proved, k-induction depth 6, base case 6 cycles, the fault slice of `sco_health` at L = 8, M = 4, N = 4 with every source free | `make formal` |
| the statistics' read port grants a software read that has waited 4093 cycles before any hardware reader | proved, k-induction depth 6, base case 6 cycles, `sco_stats_port` with every request free; the same property runs as an assertion in every testbench that holds the statistics | `make formal` |
| ownership of the shadow bank, spare set and histogram RAMs while adaptation runs, each software request cleared exactly once, every APB access within its wait states | proved, k-induction depth 8, base case 8 cycles, `sco_regs` at L = 8, M = 4, N = 4 with every input free; every proved property also runs as a concurrent assertion in the testbenches | `make formal` |
| line, branch and cover point coverage of the RTL over the Verilator runs of `make test` | lines 899 of 900 (99.9%), branches 1078 of 1086 (99.3%) against 90%; 151 of 151 cover properties hit and 4 excluded with their reasons; 28 of 28 plan cover points hit | `make coverage` |
| `.ci/run` on a clean clone, pinned to six cores while a two-core run (see Known issues) used the other two | 32 min 19 s: lint 12 of 12, model tests 435 passed (4 skipped on purpose, 2 expected failures), 383 testbench runs passed and 0 failed (2 runs of a listed known issue), elab 6 of 6, formal 7 of 7, mutants 30 of 30. The coverage step of that run failed on two faults of the check itself (a known-issue test without data, an exclusion of a point Verilator does not make), which were fixed; the fixed check passes on that run's data | `.ci/run` |
| synthesis of `sco_datapath`, tables on `fakeram7_2048x39`, before the skew passes' exclusion fill | 269,506 cells, 45,158 of them flip-flops, met with 15 ps to spare | `make synth SYNTH_TOP=sco_datapath` |
| synthesis of `sco_stats`, before the read port's grant bound | 372,181 cells, 84,264 of them flip-flops, met with 28 ps to spare | `make synth SYNTH_TOP=sco_stats` |
| synthesis of `sco_solver`, scratch on 16 `fakeregfile_128x64`, before the table program | 33,169 cells, 4,676 of them flip-flops, met with 33 ps to spare | `make synth SYNTH_TOP=sco_solver` |
| solver window program, worst case from the microcode | done by solve slot cycle 3376 (M = 16), 2105 (M = 8), 1477 (M = 4) against 3583, with 16·M port stalls assumed | `rtl/gen/sco_solver_ucode_gen.py`, checked by an assertion in every `make test` run |
| interleaving spurs with exact coefficients and no loop, skews ±4 ps on half the channels, gains ±2%, offsets ±8 LSB, −1 dBFS tone up to 1.8 GHz | worst −70.1 dBFS (M = 16 and 8), −68.8 dBFS (M = 4) | `make model-test` (`test_oracle_skew_spur_target`) |

## Known issues

- `case3_alias` (W = 16, a −1 dBFS tone at 800.012256 MHz) passed on the
  previous version at −80.4 dBFS and fails on this one: 8 periods stay below
  −80 dBFS, then from period 9 on the worst spur is −65.7 to −67.0 dBFS, with
  images at k·fs/M + f. The RTL and the model agree on all 6,688,891 checks,
  so the calibration itself now behaves differently; the images suggest a
  table swap, as in the 4-way closed-loop miss below, but the cause was not
  found in this version. The test is listed as a known issue.
  `case3_alias_w12` in `make test` stays at −80.3 dBFS. `target_spur_a` was
  started on this version and had not finished when this was written.
- The out-of-band test leaves out every sum that touches an excluded
  channel. In the 4-way build it then keeps two pairs and one triple, and an
  interferer at exactly fs/4 can read as in band, so gain and skew (and, with
  other phases, offset) commit under it (design review DR-30, high). The test
  `interferer_excluded` fails on the model for this reason and is listed as a
  known issue in `dv/tests/tests.toml`. Judging the band on the stream with
  the excluded channel filled from its neighbours would close it, but changes
  every exclusion scenario, and is not done. This is a coefficient corruption
  under an interferer, so the block is not released while it stands.
- The new dead-channel verdict has stated limits, each with a test that
  shows the specified outcome: in the 4-way build a tone at a multiple of
  fs/8 is judged from its local phase (`eighth_phase`, DR-22); below W = 14,
  Gaussian traffic can delay the exclusion (`dead_gaussian_short`, DR-23); a
  weak channel with a gain of about 0.13 to 0.3 (up to 0.6 in the 4-way
  build) leaves every window out of band with no exclusion and no fault
  (`weak_channel`, DR-24); a double failure in the 4-way build is reported as
  spread and raises no fault (`dead_second`, `dead_unjudged`, DR-25); and with
  two channels of a 4-way build excluded and the fault cleared, an interferer
  passes as valid (`interferer_two_excluded`, DR-28).
- The spur check on the coefficients that broadband traffic commits misses
  target 1 on the model's run (the testbench checks every token of the RTL
  against that run, so the RTL commits the same coefficients). After 16
  windows at W = 16 of flat band noise with no lines on k·fs/(2M), the gains
  and skews keep errors of up to 0.24% and 0.32 ps in a first-harmonic
  pattern across the channels, which leaves −58.8 dBFS at 1.8 GHz and
  −65.4 dBFS at 100 MHz (`case1_broadband_line_free`). With the band noise of
  `case1_broadband` and `case4_gaussian`, which repeats every 2^17 samples and
  has lines at 800 and 1600 MHz, the loop commits the per-channel bias of the
  repeated samples and the worst spur is −43.3 and −45.4 dBFS
  (`case1_broadband_spurs`, `case4_gaussian_spurs`). The three are long tests
  listed as known issues; their RTL runs were not made. The eight-tone traffic
  of targets 1 and 2 stays below −70 dBFS (results above).
- Target 1 misses on the model's closed loop in the (4, 12) build once the
  table loop has swapped its first tables: −61.9 dBFS at 1.8 GHz (images at
  fs/M − f and 2fs/M + f), after −75.2 dBFS before the swaps. The tables are
  built from −13 dBFS traffic that excites only the middle codes, and a
  −1 dBFS tone then meets per-channel residuals that differ between the
  channels. The (8, 12) build drops from −78.8 to −72.0 dBFS (an offset image)
  at its first swap. The sweep applies the tables only since this version,
  so the earlier figures of `make model-targets` did not show it. A fix in the
  table program (or the table loop's excitation rule) is needed.
- Target 1 is measured on the RTL from 100 to 900 MHz and on the model's
  closed loop with four traffic tones, and target 2 on the RTL with one plant
  seed. Not run, because each takes hours on the RTL: `target_spur_b`
  (900 MHz to 1.8 GHz with the loop), every k·fs/(2M) and k·fs/M in the band
  ±1 MHz, the fixed +4, 0, −4, 0 ps pattern with the loop (no scenario yet),
  the (8, 12) and (4, 12) builds on the RTL, five plant seeds and the fixed
  error patterns for target 2, `stats_dr1` at W = 18, `table_eligibility_w14`,
  the `_all` unit runs, the `_full` runs of the scenarios that `make test`
  takes at W = 10, and the long top-level twins other than `top_target_dnl`
  and `top_case2_tone400`. `case6_stuck` and `top_case6_stuck` were run on
  this version and pass (3,344,580 and 3,347,280 checks).
- `make pnr` does not pass. The 8-lane, 4-channel, 10-bit build of `sco_top`
  was chosen because it is the smallest the RTL takes (the solver's table
  budget is defined for N = 10, 12 and 14), and it still synthesizes to
  240,148 cells. Its detailed route ends with 3,235 violations, most on M4 at
  the edges of macros that the macro placer put about 1 µm apart despite the
  halo, so extraction and the sign-off timing at the two corners did not run.
  After global route the estimated timing met at both corners (setup +75 ps
  at the slow corner, hold +0.65 ps at the fast corner). The equivalence
  check of the routed netlist and of the synthesized netlist gave no answer
  within 1,031 and 2,702 seconds, which counts as a failure. Placing the
  macros explicitly is the next step. The gate-level test and the reset check
  from an unknown state pass (results above).
- Before buffering, the netlist's own timing had 2145 endpoints below zero
  (worst −655 ps, on the solver's write-back select, the statistics' slope
  operand and the APB write data that reaches all 34 table macros in one
  cycle). These nets were not changed, and the reduced layout showed no setup
  violation after global route.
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
- The skew pattern +4, 0, −4, 0 ps at (16, 12) gave −66.8 dBFS at 1.8 GHz with
  exact coefficients and no gain compensation; with the loop the gains absorb
  the second-order skew term at the frequencies of the traffic, but this
  fixed pattern is not yet measured with the loop.
- `target_dnl` generates the tones at frequencies off the 1 MHz grid: whole-MHz
  tones repeat every 3,200 samples of a channel in the (4, 10) build and leave
  0.21 LSB RMS of DNL. It sets `DISTINCT_MIN` to 256, because the −13 dBFS
  multitone hits about 540 codes per channel against the reset 2^(N−1) = 512
  only just; the table scenarios do the same. `target_dnl_wide` keeps the
  reset `DISTINCT_MIN`, and its triangle-wave multitone excites at least 64
  counts on 89.2% to 92.1% of each channel's codes, just under the 90% aimed
  at on channel 2.
- Saturation of the 32-bit over-range counters and of the histogram counters
  is checked only in the model's own tests and, for the histogram, by the
  proof's induction, because no legal run reaches it; the histogram's
  saturation cover point is excluded from coverage for that reason.
- Calibration plan weaknesses found while writing the specification: a tone
  below about −40 dBFS within a few kHz of k·fs/M is absorbed as offsets, and
  the table loop can worsen INL on Gaussian input and needs a broadband
  signal. A dead channel together with a tone near k·fs/(2M) invalidates
  every window without a fault; `doc/health.rst` says how software recognizes
  it, and `dead_tone400` shows the log and counters it sees.
- The coefficient unit's own testbench (`dv/tb/coef`) has a reference
  written by the unit's designer, which follows the RTL's structure. The
  independent check of that unit is the core-level and top-level tests
  against the model.
- The arithmetic fault is raised by legal data in one case only: the dead
  test excludes one channel and the stuck test every other included channel
  at one edge (`fault_arith`); `doc/estimators.rst` states it.
- The point "ownership change with a solver write in flight" is reached by
  `owner_write_core`, which stops adaptation in the one cycle of a write;
  a change in the table program's timing would move that cycle.
- The spare port held for a whole verify pass cannot be reached through the
  APB (the next access comes at least two cycles after the `VERIFY` write),
  so it is covered by the register file's own testbench (`regs_spare_hold`).
- The testbenches' reset sequencing in `plan()` of `sco_bench` and
  `sco_core_bench` is still written twice.
- CI time: the clean-clone run above took 32 min 19 s on six cores, which
  is over the half hour aimed at for eight cores (by its processor time of
  about 182 minutes, eight cores would take about 25 minutes, not measured).
  A clean-clone run pinned to two cores, started beside it, had after
  70 minutes finished lint, elab and formal, all 42 builds and about 238 of
  the 385 testbench runs, but not the test step, coverage or mutants, so its
  total was not measured. By processor time it needs at least 91 minutes,
  and by its pace about two hours, over the 100 minutes aimed at and near
  CI's two-hour limit. The test step is most of
  it (152 processor-minutes), then the mutants (22) and lint (6).
