Verification
============

The block is verified against one transaction-level reference model. The
model and the tests are written from these documents and the top-level ports,
without reading the RTL. Expected values come from the model or from an
independent calculation in the testbench, never from the design. Where the
model and the RTL disagree, the specification decides which one is fixed.

Environment
-----------

Reference model
~~~~~~~~~~~~~~~

The model is a NumPy package (``sco_model`` in ``dv/model``). It holds the
bit-exact datapath, statistics, solver, commit, health and register rules, and
a floating-point converter plant. The plant builds analytic multitones sampled
at skewed instants and applies per-channel gain and offset, per-level
reference errors, quantization, white noise and over-range. It can also hold
a channel at one code, remove a channel's signal, and flip a table bit at a
given cycle. Spurs are measured by FFT in NumPy. The model has its own tests
(``make model-test``).

Testbenches
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Testbench
     - Status
     - Device and checks
   * - ``dv/tb/tb_top.sv``
     - exists
     - ``sco_top`` through its ports, with an APB driver. Compares every
       output frame and every APB response with the vector files.
   * - ``dv/tb/tb_datapath.sv``
     - exists
     - ``sco_datapath``, driving the generation token, the pending generation
       and the spare port directly. Compares every output frame and spare
       response.
   * - ``dv/tb/tb_core.sv``
     - exists
     - ``sco_core`` through the ports of :doc:`core`, behind a reset
       synchronizer as in ``sco_top``. Compares every output frame, and every
       token, decision, verdict, log entry, snapshot read and bank line of
       ``events.txt`` in its cycle, and checks the invariants after every
       token.
   * - ``dv/tb/lutpool``
     - exists
     - ``sco_lutpool`` alone, with a reference of its own for every table,
       the spare state and the verify pass
   * - ``dv/tb/stats``
     - exists
     - ``sco_stats`` alone, every snapshot sum and flag and every read-port
       response against the model's statistics
   * - ``dv/tb/hist``
     - exists
     - ``sco_hist`` alone, RAM contents and run records against a reference
   * - ``dv/tb/solver``
     - exists
     - ``sco_solver`` alone, every program output bit-exact against the model,
       with random grant stalls, aborts and exceptions
   * - ``dv/tb/coef``
     - exists
     - ``sco_period`` and ``sco_coef`` alone, with a reference of its own for
       the period, limits, decision rows and software tokens

Every directed test runs under Verilator, which also measures coverage, and
under the simulator, which runs in four states, except as given in
`Simulators`_. Both start the design from a
random state (Verilator's random reset, and the simulator's two-state random
start for the device) on the test's fixed seed, so nothing may rely on an
initial value. Assertions are on in every run. A testbench ends with the line
``N passed, M failed``, and a test passes only with at least one check passed
and none failed. A test that cannot build or run fails.

Vector files
~~~~~~~~~~~~

The model turns a scenario file (``dv/tests/cases/NAME.toml``) into a vector
folder for one build, which the testbench replays and checks cycle by cycle.
The format of the folder is given in ``dv/README.rst``. The testbench also
writes every output frame to a capture file, from which NumPy measures spurs.

Running
~~~~~~~

``make test`` runs the model tests and then ``dv/run_tests.py``, which reads
the list of tests in ``dv/tests/tests.toml`` and builds, generates and runs
each on its builds and simulators. A test that is known to fail stays in the
list with its reason, and the run reports it as a known issue. Every test
runs on the default build (16, 12) unless its line names other builds. The
tests marked "all builds" run on the six builds (16, 12), (8, 12), (4, 12),
(16, 10), (16, 14) and (4, 10). The unit testbenches of the statistics,
solver and coefficient units, ``stats_exact`` and ``invariants`` run on
(16, 12), (4, 10) and (16, 14) in ``make test``, and on every build under the
same name with ``_all`` in ``make test-long``, which also holds the target
runs of hours.

``dv/run_tests.py`` takes one job per processor (``nproc``), fewer where the
free memory gives less than 2.5 GB a job. ``make test-long`` counts 8 GB a
job (``LONG_JOB_MEMORY_MB``), because the model holds a whole W = 16 run in
memory while it writes the vectors of a target run or measures its spurs
(7 GB for ``target_spur_a``). It starts the task that heads the
longest remaining chain first, where a chain is a Verilator build or a vector
folder followed by the longest run that needs it. The lengths are the
processor times of the last run in ``build/test/times.tsv``, else those of
``dv/ci/durations.tsv``, which ``dv/ci/durations.py`` writes from a
``times.tsv``, else a guess from the test's time-out. The file holds each
Verilator build and run at the level its C++ was compiled at. A build
compiles its C++ at ``-O0`` instead of ``-O1`` where, by these times, that
saves more build time than its Verilator runs lose. Where only one level was
timed, a build at ``-O0`` is taken to need two thirds of its time at ``-O1``
and its runs five times as long. The run-time library of Verilator stays at
``-O1`` in every build, so that all builds share one compiled copy of it. A build with a run that has no time in the
file keeps ``-O1``. ``make lint``,
``make elab`` and ``make formal`` run at most ``NPROC`` tools at once.

Simulators
~~~~~~~~~~

A test runs under Verilator and under the simulator unless its entry in
``dv/tests/tests.toml`` has a ``simulators`` field (``["verilator"]`` or
``["sim"]``). A scenario that runs on both ``tb_core.sv`` and
``tb_core_top.sv`` runs under one simulator on each, chosen by the name of
its scenario file as below, so that each of the two testbenches and each kind
of scenario still runs under both. A new pair of tests takes its fields from
the same table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Scenario file
     - ``tb_core.sv``
     - ``tb_core_top.sv``
   * - ``core_*`` (calibration scenarios)
     - Verilator
     - simulator
   * - ``top_*`` (datapath content through the software ports)
     - simulator
     - Verilator

The rule applies to the long tests as well. The calibration scenarios keep
Verilator at the core level, where the mutants of the health unit run and
where their coverage was first measured. Every other testbench runs each of
its tests under both.

Windows
~~~~~~~

A test can set ``window_log2`` in ``dv/tests/tests.toml``. It then runs in
``make test`` on a copy of its scenario file in which every window length
above that value is cut to it, with the vectors generated by the model from
the copy. The same test at the scenario's own windows runs in
``make test-long`` under its name with the suffix ``_full``. A window is
shortened only where the model's events at the shorter window hold the same
event kinds, decision rows, verdict reasons, log codes and interrupt bits as
at the scenario's own window, and the scenario's own expectations still hold
(``dv/ci/windows.py`` compares them for the tests it is given). A scenario
whose point is its window length keeps it, as do ``stats_exact``,
``stats_variation``, ``stats_variation_excluded``, ``stats_dr1_w16``,
``period_timing`` and ``target_convergence_short``. At W = 10,
``table_eligibility`` needs twice as many frames, and ``top_table_rollback``,
``top_hist_abandon``, ``ownership_abort``, ``core_log_capture`` and
``fault_verify`` lose events or fail their expectations, so they keep W = 12.
The tests shortened in this way are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Test (and its twin)
     - Window in ``make test``
     - At the scenario's windows
   * - ``freeze_bound`` (``top_freeze_bound``)
     - 10
     - 12, as ``freeze_bound_full`` and ``top_freeze_bound_full``
   * - ``stuck_exclusion`` (``top_stuck_exclusion``)
     - 10
     - 12, as ``stuck_exclusion_full`` and ``top_stuck_exclusion_full``
   * - ``stuck_exclusion_power_up`` (``top_stuck_exclusion_power_up``)
     - 10
     - 12, as ``stuck_exclusion_power_up_full`` and ``top_stuck_exclusion_power_up_full``
   * - ``stuck_faults`` (``top_stuck_faults``)
     - 10
     - 12, as ``stuck_faults_full`` and ``top_stuck_faults_full``
   * - ``exclude_clear_edge`` (``top_exclude_clear_edge``)
     - 10
     - 12, as ``exclude_clear_edge_full`` and ``top_exclude_clear_edge_full``

Tests
-----

Unit tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Test
     - Status
     - Content
   * - ``lutpool``
     - exists
     - random lane traffic with tokens at random spacing, spare writes and
       reads at random, refused writes to a locked spare, writer tags and
       mixed writers, verify passes with planted parity, mismatch and
       monotonicity errors, parity flips in active tables. Checks that no
       lane reads the spare, the read latency of two cycles, and the verify
       time of at most 2^(N−1) + 8 cycles. All builds.
   * - ``regs_race``
     - exists
     - ``sco_regs`` alone, with the testbench in the place of the core. Every
       row of the concurrent requests of :doc:`interface` that involves the
       register file, with the hardware event one cycle before, at and one
       cycle after the edge that takes the access: W1C of every ``IRQ_RAW``
       and ``FAULT`` bit and of ``PARITY``, ``EXCLUDE`` and
       ``LOG_STATUS.OVERFLOW``, ``CMD.FAULT_CLEAR``, pops of an empty, partly
       filled and full log, counter clears and reads, commits at a decision
       point and ended by their token, a fault or the start of adaptation,
       ownership and its hand-over by a fault, the spare lock, a verify pass,
       lane map applies, an apply taken at the edge of the software token
       that carries a waiting commit, bank reads, snapshot copies and
       histogram captures.
       PRDATA, PSLVERR, ``irq_o`` and every core-side request are checked.
       Builds (16, 12), (8, 12) and (4, 10).
   * - ``regs_spare_hold``
     - exists
     - the ``spare_hold`` group of ``regs_race`` alone: a ``SPARE_WDATA``
       write set up in the first cycle of a verify pass is held for the
       2^(N−1) + 3 cycles of the pass, the longest stall of the table port,
       with its wait states and the request held until the port takes it.
       Builds (16, 12) and (4, 10)
   * - ``regs_taken_apply``
     - exists
     - the ``taken_apply`` group of ``regs_race`` alone: ``CMD.COMMIT``
       waits, and a ``MAP_APPLY`` write is taken one cycle before, at and one
       cycle after the ``sw_taken_i`` pulse. The token clears the commit and
       the apply only if the apply waited in the cycle before the pulse.
       Build (4, 10)

Datapath tests
~~~~~~~~~~~~~~

Each runs on ``tb_datapath.sv`` from its scenario file.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Status
     - Content
   * - ``dp_random_coef``
     - exists
     - random offsets, gains and skews on several tokens, with gaps, tokens
       on gap frames, saturation and tokens exactly 30 cycles apart, on the
       builds (16, 12), (4, 10) and (16, 14)
   * - ``dp_skew_boundary``
     - exists
     - tokens that change non-zero skews, with the samples near the token
       boundary that read neighbors of the other generation
   * - ``dp_tables``
     - exists
     - spare writes in pairs, readback of every copy, every verify result,
       swap, lock, swap back, retirement and set valid bits, on the builds
       (16, 12) and (4, 10)
   * - ``dp_parity``
     - exists
     - flips of delta and parity bits in committed tables in mid-stream, a
       double flip that keeps parity, and flips under bypass, in an invalid
       set and in the spare, with the zeroed delta, the TUSER flag and the
       channel flag
   * - ``dp_bypass``
     - exists
     - every bypass bit alone and together, on tokens with and without gap
       frames, over a committed table with a parity error, with the latency
       unchanged
   * - ``dp_lanemap``
     - exists
     - lane map rotations in mid-traffic, with coefficients and tables
       following their channel, on the builds (16, 12) and (8, 12)
   * - ``dp_skew_spur``
     - exists
     - skews alternating between +4 and −4 ps on half of the channels, gains
       of ±2% and offsets of ±8 LSB, corrected with exact coefficients. Tones
       from 100 MHz to 1.8 GHz, including 1.6 GHz, each with every
       interleaving spur below −70 dBFS

Top-level tests
~~~~~~~~~~~~~~~

The register tests run on ``tb_top.sv`` from their scenario files, and the
scenarios named after a calibration step run on ``tb_core_top.sv`` through
the APB. A test whose name has the suffix ``_core`` in ``dv/tests/tests.toml``
runs the same scenario file on ``tb_core.sv``. The window is 2^12 frames
(``WINDOW_LOG2`` = 12) unless a test states otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Status
     - Content
   * - ``top_identity``
     - exists
     - random codes, a tone, constant codes and gaps through the reset
       generation, all builds
   * - ``top_overrange``
     - exists
     - over-range bits reach TUSER on valid frames only, and clipped codes
       pass unchanged
   * - ``top_overrun``
     - exists
     - TREADY low in random cycles, with the lost frames, the frames around
       them and the latency
   * - ``top_reset_midtraffic``
     - exists
     - resets in mid-traffic, with the frames in flight dropped, TVALID low
       from the fall of ``rst_ni``, and a valid frame and an APB access in the
       first cycle after each reset
   * - ``top_reset_apb``
     - exists
     - APB accesses in the first cycle after reset in the setup and the
       access phase, and an access cut by a reset
   * - ``top_regs``
     - exists
     - reset value and access type of every register, unmapped and unaligned
       addresses, partial strobes, writes to read-only registers and illegal
       configuration values
   * - ``top_irq``
     - exists
     - every raw interrupt bit from its event, enables, the masked status,
       the level of ``irq_o`` and a W1C write at the edge of a hardware set
   * - ``top_overrun_irq``
     - exists
     - TREADY low for ten valid frames with ``OVERRUN`` alone enabled and a
       W1C write of it four frames in, after which ``IRQ_RAW.OVERRUN`` reads
       1, ``irq_o`` stays high and ``OVERRUN_COUNT`` reaches 10
   * - ``top_lanemap_apply``
     - exists
     - legal applies under traffic, illegal maps refused, an apply while an
       earlier one waits, and an apply while a token is in flight
   * - ``top_commit``
     - exists
     - CMD.COMMIT refused while adaptation runs, while frozen, with a
       check pending and while one waits, shadow writes refused while a
       commit waits, the check that follows and a commit whose limits end
       next to a decision point
   * - ``top_bypass``
     - exists
     - every CTRL bypass bit alone and together, tokens on valid and gap
       frames, the end of adaptation, windows made invalid by a token and
       the unchanged latency
   * - ``top_converge``
     - exists
     - the coefficient loop from reset coefficients at W = 12 with plant
       errors, skew error under 0.1 ps RMS, and the spur target on the
       tone that follows, bit-exact with every commit and log entry
   * - ``top_rollback``
     - exists
     - a commit made worse by a change of the converter's skew, its
       rollback, FAULT_ROLLBACKS reached and cleared, and a rollback at
       CHECK_TIMEOUT
   * - ``top_tables``
     - exists
     - APB preload by pairs, readback of every copy, every verify result
       that software can provoke (pass, writer, parity, mismatch,
       monotone), swaps under traffic, a checked swap holding the lock,
       and SPARE_WDATA, SPARE_RDATA, VERIFY and CLEAR refused while the
       spare is locked
   * - ``top_log_capture``
     - exists
     - software capture and readback of the histogram RAMs through
       HIST_DATA, the run records and the fault log through LOG_POP,
       compared with the model
   * - ``top_interferer``
     - exists
     - an interferer above a sixth of the sample rate, through the
       register file
   * - ``top_clipping``
     - exists
     - full-scale clipping bursts, through the register file
   * - ``top_silent``
     - exists
     - silent input and DC input, through the register file
   * - ``top_monotone``
     - exists
     - slow ramps over every code of every channel after four table
       commits, each lane's output checked non-decreasing by the model
       with skew bypassed, and a ramp through the whole chain compared bit
       for bit
   * - ``top_random``
     - exists
     - seeded random traffic, gaps, TREADY drops, CTRL and configuration
       writes, FAULT and EXCLUDE clears, commits and resets, all builds
   * - ``top_random_coef``
     - exists
     - random offsets, gains and skews committed from the shadow bank with
       adaptation off, the bank's extremes reached through raised limits,
       back-to-back commits under codes, tones, noise, gaps and TREADY
       drops, builds (16, 12), (4, 10) and (16, 14)
   * - ``top_skew_boundary``
     - exists
     - software commits that change non-zero skews in mid-tone, with the
       samples at the token boundary reading the other generation
   * - ``top_skew_extreme``
     - exists
     - rail-to-rail steps under skews of ±32767 and gains from 0.5 to 1.5,
       committed through the shadow bank
   * - ``top_skew_spur``
     - exists
     - skews of ±4 ps, gains of ±2% and offsets of ±8 LSB corrected by
       exact coefficients committed through the APB, six tones up to 1.8
       GHz with every interleaving spur below −70 dBFS
   * - ``top_parity_flips``
     - exists
     - delta, parity and double flips in committed tables, flips under LUT
       bypass, in an invalid set and in the spare, and the retires they
       cause
   * - ``top_lanemap``
     - exists
     - MAP_APPLY rotations and random maps under traffic, with
       coefficients and tables following their channel, builds (16, 12)
       and (8, 12)
   * - ``commit_decision``
     - exists
     - shadow commits at d − 1, d and d + 1 of a decision point that
       confirms a check and of one that rolls it back; at the core a
       commit replaces the pending check, at the top a commit that meets a
       pending check ends with PSLVERR
   * - ``lock_after_rollback``
     - exists
     - spare writes in the cycles after the rollback token of a spare
       commit refused, APB preload, read, VERIFY and CLEAR ending with
       PSLVERR during the lock, and accepted after it
   * - ``w1c_races``
     - exists
     - EXCLUDE W1C at the edge of a new exclusion of the same channel (it
       stays set) and of another channel, and PARITY and IRQ_RAW W1C
       during continuous parity events (they stay set)
   * - ``fault_arith``
     - exists
     - in the 4-way build the dead test excludes one channel and the stuck
       test the other three at one edge; after the fault clear the window
       program on an empty included set raises LOG_FAULT_ARITHMETIC and
       freeze
   * - ``fault_verify``
     - exists
     - a Gray-code upset of one spare pair fails the solver's verify pass
       whatever its timing, with LOG_FAULT_VERIFY naming the run's
       channel, freeze, the program aborted and the fault clear that ends
       freeze
   * - ``refresh_queue``
     - exists
     - a parity error retires a software table of channel 2, whose refresh
       is armed from the queue: a run abandoned by a gap and a table dropped
       by an ownership change, each followed by a new run of channel 2, and
       the run armed at the eligibility decision point of its table going to
       channel 3 in round-robin order, then the swap confirmed and the queue
       entry cleared, build (4, 10)
   * - ``shadow_commit_limits``
     - exists
     - ``CMD.COMMIT`` after adaptation stops in solve slot cycle 3590, while
       the solver's limits run: cancelled when adaptation runs again in
       cycle 3625 or 4093, which leaves that decision point without a
       proposal, the same stop without a commit, which commits the
       proposal, and with adaptation left off, commits in cycles 3591, 3675
       to 3677, 3747 to 3749 (around 3584 + 6M + 68 for M = 4 and 16), 4093,
       4094 and 4095, each token at the bound of a shadow commit. The core
       test runs on (4, 10) and (16, 12)
   * - ``run_verdicts``
     - exists
     - runs of the table loop judged invalid for too few distinct codes (a
       −30 dBFS tone) and for too many rail counts (a tone 3 dB above full
       scale), with ``LOG_RUN_FEW_CODES`` and ``LOG_RUN_RAIL`` and their
       channels, the RAMs free at the next decision point, and a valid run
       after them
   * - ``owner_write_core``
     - exists
     - ``ADAPT_EN`` cleared in the cycle of one write of a solver table
       program, which aborts the program with the write in flight and
       drops its table, on ``tb_core`` alone because the write is internal
   * - ``table_program_exclusion``
     - exists
     - channel 0 excluded by the stuck rule in the middle of the spare
       writes of its table program at W = 10, which drops the job, aborts
       the program and clears the spare, then the run of channel 1 armed at
       the next decision point with its table swapped and confirmed, build
       (4, 10), on ``tb_core`` alone because the abort is internal
   * - ``case3_alias_w12``
     - exists
     - ``core_case3_alias`` at W = 12 on ``tb_core``: 16 windows on the
       multitone of target 1, then a −1 dBFS tone at 800.012256 MHz for 16
       periods of 8221 frames with a record at the end of each, every
       interleaving spur below −70 dBFS. The worst spur measured by
       ``make test`` is −87.7 dBFS (the image at fs/M + f, 1600.012 MHz),
       in the record of period 15, which leaves a margin of 17.7 dB
   * - ``table_swap_tone``
     - exists
     - 16 windows at W = 16 on the four −13 dBFS tones of the model's target
       runs, build (4, 12), with the plant of their first seed, so that the
       tables are built from the middle codes alone. At every decision point
       from the second on, the generation and tables then active must keep
       every interleaving spur of −1 dBFS tones from 100 MHz to 1.8 GHz below
       −70 dBFS, through the first table swaps
   * - ``top_table_rollback``
     - exists
     - rollback of a table swap while a finished run and an APB preload both
       try to write the locked spare, through the 32 cycles after the
       rollback token
   * - ``top_hist_abandon``
     - exists
     - a run after an abandoned run and after reset, with the resulting table
       compared with the model
   * - ``test_regs_header``
     - exists
     - a model-side test (``make model-test``) that parses the register
       tables of :doc:`interface` and compares every offset, field, reset
       value and legal range with ``sw/sco_regs.h``

A release also runs ``top_identity`` on the synthesized netlist, started from
unknown values in the simulator, and checks that every control output is
known once the reset ends.

Core scenarios at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each calibration test on ``tb_core.sv`` has a twin on ``tb_core_top.sv``
that runs the same scenario file on ``sco_top``, with every input of
``sco_core`` written through the APB and compared at the core's ports, and
ends with a readback, compared with the model, of every register that a read
returns without side effects (see ``dv/tb/README.rst``). A twin first runs
one period with the reset configuration, because the configuration in effect
after reset is loaded before any access can change it.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Test
     - Status
     - Content
   * - ``top_stats_exact``
     - exists
     - ``core_stats_exact`` through the register file
   * - ``top_stats_dr1``
     - exists, long
     - ``core_stats_dr1`` through the register file
   * - ``top_stats_dr1_w16``
     - exists
     - ``core_stats_dr1_w16`` through the register file
   * - ``top_stats_variation``
     - exists
     - ``core_stats_variation`` through the register file
   * - ``top_stats_variation_excluded``
     - exists
     - ``core_stats_variation_excluded`` through the register file
   * - ``top_period_timing``
     - exists
     - ``core_period_timing`` through the register file
   * - ``top_interferer``
     - exists
     - ``core_interferer`` through the register file
   * - ``top_clipping``
     - exists
     - ``core_clipping`` through the register file
   * - ``top_silent``
     - exists
     - ``core_silent`` through the register file
   * - ``top_gap``
     - exists
     - ``core_gap`` through the register file
   * - ``top_parity``
     - exists
     - ``core_parity`` through the register file
   * - ``top_dead_exclusion``
     - exists
     - ``core_dead_exclusion`` through the register file
   * - ``top_dead_broadband``
     - exists
     - ``core_dead_broadband`` through the register file
   * - ``top_dead_broadband_converged``
     - exists
     - ``core_dead_broadband_converged`` through the register file
   * - ``top_dead_with_interferer``
     - exists
     - ``core_dead_with_interferer`` through the register file
   * - ``top_dead_tone400``
     - exists
     - ``core_dead_tone400`` through the register file
   * - ``top_interferer_stuck_bands``
     - exists
     - ``core_interferer_stuck_bands`` through the register file
   * - ``top_interferer_dead_bands``
     - exists
     - ``core_interferer_dead_bands`` through the register file
   * - ``top_interferer_pair_bands``
     - exists
     - ``core_interferer_pair_bands`` through the register file
   * - ``top_interferer_three_eighths``
     - exists
     - ``core_interferer_three_eighths`` through the register file
   * - ``top_interferer_three_eighths_four``
     - exists
     - ``core_interferer_three_eighths`` through the register file on the
       build (4, 12), a known issue as ``interferer_three_eighths_four``
   * - ``top_eighth_tone_excluded``
     - exists
     - ``core_eighth_tone_excluded`` through the register file
   * - ``top_interferer_near_three_eighths``
     - exists
     - ``core_interferer_near_three_eighths`` through the register file
   * - ``top_interferer_near_three_eighths_four``
     - exists
     - ``core_interferer_near_three_eighths`` through the register file on
       the build (4, 12), a known issue as
       ``interferer_near_three_eighths_four``
   * - ``top_dead_unjudged``
     - exists
     - ``core_dead_unjudged`` through the register file
   * - ``top_dead_shift_cleared``
     - exists
     - ``core_dead_shift_cleared`` through the register file
   * - ``top_retire_parity``
     - exists
     - ``core_retire_parity`` through the register file
   * - ``top_retire_overrun``
     - exists
     - ``core_retire_overrun`` through the register file
   * - ``top_table_eligibility``
     - exists
     - ``core_table_eligibility`` through the register file
   * - ``top_table_eligibility_w14``
     - exists, long
     - ``core_table_eligibility_w14`` through the register file
   * - ``top_table_rollback_apb``
     - exists
     - ``core_table_rollback`` through the register file
   * - ``top_hist_abandon_apb``
     - exists
     - ``core_hist_abandon`` through the register file
   * - ``top_ownership_abort``
     - exists
     - ``core_ownership_abort`` through the register file
   * - ``top_stuck_exclusion``
     - exists
     - ``core_stuck_exclusion`` through the register file
   * - ``top_stuck_exclusion_power_up``
     - exists
     - ``core_stuck_power_up`` through the register file
   * - ``top_stuck_faults``
     - exists
     - ``core_stuck_faults`` through the register file
   * - ``top_log_capture``
     - exists
     - ``core_log_capture`` through the register file
   * - ``top_exclude_clear_edge``
     - exists
     - ``core_exclude_clear_edge`` through the register file
   * - ``top_freeze_bound``
     - exists
     - ``core_freeze_bound`` through the register file
   * - ``top_target_dnl``
     - exists
     - ``core_target_dnl`` through the register file
   * - ``top_case6_stuck``
     - exists, long
     - ``core_case6_stuck`` through the register file
   * - ``top_case2_tone400``
     - exists, long
     - ``core_case2_tone400`` through the register file
   * - ``top_target_latency``
     - exists
     - ``core_target_latency`` through the register file
   * - ``top_target_convergence_short``
     - exists
     - ``core_target_convergence_short`` through the register file
   * - ``top_target_convergence_237``
     - exists, long
     - ``core_target_convergence_237`` through the register file
   * - ``top_target_convergence_1013``
     - exists, long
     - ``core_target_convergence_1013`` through the register file
   * - ``top_target_convergence_1787``
     - exists, long
     - ``core_target_convergence_1787`` through the register file
   * - ``top_target_spur_a``
     - exists, long
     - ``core_target_spur_a`` through the register file
   * - ``top_target_spur_b``
     - exists, long
     - ``core_target_spur_b`` through the register file
   * - ``top_target_spur_alias``
     - exists, long
     - ``core_target_spur_alias`` through the register file
   * - ``top_target_spur_skew_pattern``
     - exists, long
     - ``core_target_spur_skew_pattern`` through the register file
   * - ``top_target_spur_8way``
     - exists, long
     - ``core_target_spur_ways`` through the register file
   * - ``top_target_spur_4way``
     - exists, long
     - ``core_target_spur_ways`` through the register file
   * - ``top_target_convergence_multitone_1``
     - exists, long
     - ``core_target_convergence_multitone_1`` through the register file
   * - ``top_target_convergence_multitone_2``
     - exists, long
     - ``core_target_convergence_multitone_2`` through the register file
   * - ``top_target_convergence_multitone_3``
     - exists, long
     - ``core_target_convergence_multitone_3`` through the register file
   * - ``top_target_convergence_multitone_4``
     - exists, long
     - ``core_target_convergence_multitone_4`` through the register file
   * - ``top_target_convergence_multitone_5``
     - exists, long
     - ``core_target_convergence_multitone_5`` through the register file
   * - ``top_target_convergence_skew_pattern``
     - exists, long
     - ``core_target_convergence_skew_pattern`` through the register file
   * - ``top_target_convergence_corners``
     - exists, long
     - ``core_target_convergence_corners`` through the register file
   * - ``top_target_dnl_triangle``
     - exists, long
     - ``core_target_dnl_triangle`` through the register file
   * - ``top_case1_broadband``
     - exists, long
     - ``core_case1_broadband`` through the register file
   * - ``top_case1_link``
     - exists
     - ``core_case1_link`` through the register file
   * - ``top_case3_alias``
     - exists, long
     - ``core_case3_alias`` through the register file
   * - ``top_case4_gaussian``
     - exists, long
     - ``core_case4_gaussian`` through the register file
   * - ``top_invariants``
     - exists
     - ``core_invariants`` through the register file
   * - ``top_stats_exact_all``
     - exists, long
     - ``core_stats_exact`` through the register file
   * - ``top_invariants_all``
     - exists, long
     - ``core_invariants`` through the register file
   * - ``top_window_bypass``
     - exists
     - ``core_window_bypass`` through the register file: a window invalid
       for ``CTRL.BYPASS_SKEW`` logs ``LOG_WINDOW_BYPASS`` once, with the
       twin ``window_bypass_core`` on ``tb_core.sv``
   * - ``top_snap_solve``
     - exists
     - ``core_snap_solve``: ``SNAP_LO`` reads from solve slot cycle 136,
       held while the health and coefficient units read the new snapshot,
       and the reads after every decision point

Calibration tests
~~~~~~~~~~~~~~~~~

These tests cover the statistics, histogram, solver, coefficient and health
units. In the Testbench column, top is the top level, core is ``tb_core.sv``
without a twin, and ``coef``, ``solver`` and ``hist`` are the unit
testbenches in ``dv/tb``, which drive their unit alone. A calibration test
at the top level runs twice from one scenario file: on ``tb_core.sv``, with
the configuration and software requests driven at the core's ports, and as
its twin ``top_<name>`` on ``tb_core_top.sv``, with every core input written
through the APB (see `Core scenarios at the top level`_). ``stats_exact``,
``stats_dr1``,
``stats_variation``, ``period_timing``, ``decision_rows``, ``limiter``,
``solver_exact``, ``invariants``, ``retire_parity``, ``hist_unit``,
``table_eligibility``, ``stuck_exclusion``, ``freeze_bound``,
``ownership_abort``, ``case1_broadband``, ``case2_tone400``, ``case3_alias``,
``case4_gaussian`` and ``case6_stuck`` exist under these names.
``sw_token_window``, ``step_schedule``, ``metric_check``,
``sw_commit_baseline``, ``table_program_exact``, ``run_verdict``,
``health_verdicts`` and ``fault_log`` are planned as named. Parts of their
content run in other tests (``coef_sw_tokens``, ``top_regs_decision``,
``commit_decision``, ``decision_rows``, ``solver_exact``,
``core_log_capture``, ``top_hist_abandon`` and the corner-case tests), which
do not cover every line of their rows. ``dv/tests/tests.toml``
lists each test with its builds, and marks the runs of hours as long. Every
run is compared bit for bit with the model in addition to the checks listed.
The window is 2^12 frames unless the line states otherwise.

.. list-table::
   :header-rows: 1
   :widths: 18 9 33 40

   * - Test
     - Testbench
     - Stimulus
     - Checks
   * - ``stats_exact``
     - top
     - random codes, multitones and gaps in every phase, at W = 10 and 12, all
       builds
     - every sum of every slot in the full and half snapshots, read through
       ``SNAP_LO`` and ``SNAP_HI``, with the taper and its linear blocks, the
       shift sh, the lane 31 to lane 0 wrap, zero samples for frames that are
       not valid and the copy after each half
   * - ``stats_dr1``
     - top
     - a −1 dBFS tone at 100 MHz on the (4, 10) build at W = 16 and on the
       default build at W = 18, and a full-scale tone at W = 18 on every build
     - no sum saturates in any window (bit 2 of ``STAT_FLAGS`` clear, no
       ``LOG_WINDOW_SATURATION``), and the windows of the −1 dBFS tones are
       valid
   * - ``stats_variation``
     - top
     - Gaussian traffic, and −1 dBFS tones whose alias drifts slowly through DC
       near k·fs/M and k·fs/(2M), at W = 12 and 16, with and without an
       excluded slot
     - bits 0 and 1 of ``STAT_FLAGS`` for every slot, clear for the Gaussian
       traffic at ``VAR_K`` = 8 and for the excluded slot and set for the
       drifting tones, and the full snapshot complete 128 cycles after the last
       accumulation frame
   * - ``period_timing``
     - top
     - gaps at settle 0, at settle 1, in the accumulation phase and in the
       solve slot, writes of ``WINDOW_LOG2``, decision-point tokens on valid
       and invalid frames, and resets
     - the first period without transit, settle 0 waiting for a valid frame,
       periods of 2^W + S + 29 cycles without gaps, the token frame at the
       statistics tap right after the transit phase, W changing at the next
       decision point, ``STATUS.PHASE``, the window index, and the budgets of
       the solve slot (assertions)
   * - ``sw_token_window``
     - top
     - lane map applies, bypass changes and software commits written in every
       phase, within 29 cycles before a decision point and while a token is in
       flight
     - each token in the first cycle in which one can issue and within the
       bound of ``doc/interface.rst`` after its write, one token for every waiting change,
       ``IRQ_RAW.APPLIED``, ``LOG_WINDOW_TOKEN`` for the window whose settle 0
       to decision point span holds the token frame, and decision points that
       do not move
   * - ``decision_rows``
     - coef
     - decision points with and without a pending check, valid and invalid
       windows, worse and better metrics, retire requests, exclusion changes,
       freeze, eligible tables and proposals
     - the row taken (1 to 10) and its token, a cancellation and a retire in
       one token, the check aged to ``CHECK_TIMEOUT``, table swaps and
       coefficient commits taking turns, the consecutive rollback count with
       the rollback fault at ``FAULT_ROLLBACKS``, and the log entries
   * - ``limiter``
     - coef
     - residual vectors of every kind at random and at the step limits and
       bounds, with no or one excluded channel, at every ``MU_SHIFT_MAX``
     - mean removal, rounding at k = F + u + h, the residue added to the lowest
       included channel, the first halving that fits up to ``HALVINGS_MAX``,
       ``LOG_KIND_BOUND`` with the kind, the bound hit count and the bound
       fault at ``FAULT_BOUNDS``
   * - ``invariants``
     - top
     - long runs with adaptation, exclusions, rollbacks, table swaps and
       software commits on fixed seeds, all builds
     - after every token, skews that sum to zero, gains that sum to M · 131072,
       offsets that sum to zero and every active value within its bound, and a
       monotone corrected transfer for every committed table
   * - ``step_schedule``
     - coef
     - confirmed, rolled back and held commits of each kind, and adaptation
       restarted by ``ADAPT_EN``, by the end of freeze and by clearing a bypass
       bit
     - the acquisition count of each kind, raised only by a confirmed solver
       commit that updated the kind and cleared when adaptation starts, and the
       shift u = min(⌊log2(n + 1)⌋, ``MU_SHIFT_MAX``) of every update
   * - ``metric_check``
     - coef
     - full snapshots at random, with excluded slots and with T = 0, and check
       metrics on both sides of the failing limit
     - the metric, a failed check only when the check metric exceeds the
       baseline plus its ``METRIC_MARGIN`` shift plus ``METRIC_FLOOR``, and
       rows 4 and 5
   * - ``sw_commit_baseline``
     - top
     - software commits of the shadow bank and of the spare after a valid
       window, after an invalid window and with a token since the last
       accumulation phase
     - the baseline taken from the window of the most recent decision point
       only when it was valid and no token issued since its accumulation phase,
       confirmation at the token otherwise with the spare lock held 32 cycles,
       the shadow residual through the limits with F = 0 and u = 0, and the
       check that follows
   * - ``table_eligibility``
     - top
     - valid runs ending at different points of a period with the spare free,
       locked or holding a waiting table, on the (4, 10) and (16, 12) builds at
       W = 10 and 12, and waiting tables dropped by an exclusion, an ownership
       change and freeze
     - the eligibility decision point E periods after d\ :sub:`0`, the frames
       of several table swaps, program and verify pass ended before eligibility
       (assertion), and the spare cleared when a waiting table is dropped
   * - ``table_program_exact``
     - solver
     - histograms from the plant (Gaussian, multitone, weakly excited and
       clipped input) and random counts, with window programs in between
     - fU, θ, the code centers, the weighted slope, the deltas and the monotone
       raise, every pair written with ``WRITER_SOLVER`` and a verify result of
       ``VERIFY_PASS``, chunks of at most 512 cycles and at most 2^(N+6) cycles
       in all
   * - ``hist_unit``
     - hist
     - random codes with repeats at every forwarding distance, counts near 2^32
       − 1, random RAM contents at the start, gaps, frames outside accumulation
       phases, and a run after an abandoned run
     - the content of every RAM, the lane RAMs by copy and the ensemble by
       rotating lane, the clear in the first 2^(N−1) cycles, counting of valid
       accumulation frames after the clear only, the end after 2^``RUN_LOG2`` /
       P counted frames, and the five totals
   * - ``run_verdict``
     - top
     - runs with too few distinct codes and with too many rail counts, and runs
       stopped by a gap, an exclusion of their channel, freeze, a lane map
       token and an ownership change
     - the ``LOG_RUN_*`` code and channel of each, taking the first cause that
       applies, no table from an invalid run, the RAMs free again, and
       ``HIST_STATUS`` for captures
   * - ``solver_exact``
     - solver
     - full and half snapshots at random and from the plant, with none, one and
       two excluded slots, broadband and tone statistics, and operands at the
       limits of every width
     - λ, the offset, gain and skew residuals with and without the double link,
       every gating check of every kind, ``LOG_KIND_HOLD``, the arithmetic
       exceptions with the proposal dropped, and the window program within its
       budget
   * - ``health_verdicts``
     - top
     - windows made to fail each of the twelve reasons alone and several
       together, and dead candidates with agreeing and disagreeing slots
     - the reason in the order of the verdict table, one log entry per change
       of reason with its channel field, ``INVALID_COUNT``, ``WINDOW_COUNT``,
       ``IRQ_RAW.WINDOW``, and the verdict within 1024 cycles of the solve slot
       start
   * - ``stuck_exclusion``
     - top
     - one channel stuck at one code under a tone, one lane of a channel stuck,
       every channel stuck (silent input), a second stuck channel, and
       ``EXCLUDE`` cleared by software
     - exclusion in the cycle the channel becomes stuck with
       ``LOG_EXCLUDE_STUCK``, every sum that touches the channel left out,
       valid windows after the exclusion, a pending check cancelled, the run
       abandoned, no exclusion for silent input, the exclusion fault for the
       second channel, and the channel included again at settle 0 of the next
       window
   * - ``freeze_bound``
     - top
     - every fault: metric rollbacks, bound hits, an arithmetic fault forced at
       the solver, a parity flip in the spare before a solver verify pass, a
       second exclusion and an overrun, during table programs, runs and pending
       checks
     - freeze within 3 cycles of the condition at its source (assertion), the
       ``FAULT`` bit and its log entry, no commit under freeze, the pending
       check rolled back, retires still taken, the spare cleared, one event per
       condition, and the release in the cycle after the last ``FAULT`` bit
       clears
   * - ``fault_log``
     - top
     - events of several kinds in one cycle, more than 32 entries, a pop at the
       edge of a push into a full log, and pops of an empty log
     - the order of entries as in the event table of :doc:`health`, their
       channel fields and window index, one entry per cycle, the overflow at
       the 33rd entry with ``LOG_STATUS.OVERFLOW`` and
       ``IRQ_RAW.LOG_OVERFLOW``, and ``LOG_HEAD``, ``LOG_STATUS.COUNT`` and
       ``LOG_POP``
   * - ``retire_parity``
     - top
     - parity flips in committed tables on valid frames, between decision
       points, during a pending check and under freeze
     - the retire at the next decision point, alone (row 3) or with a rollback
       in one token (rows 1 and 2), ``LOG_TABLE_RETIRE`` for each channel, the
       valid bit cleared and delta 0 on the channel's lanes, the refresh queued
       and served first, and the queue entry cleared when the new table is
       confirmed
   * - ``retire_overrun``
     - top
     - W = 10, a parity flip in a software table of channel 2, and an overrun
       whose fault arrives in the cycle after the decision point of the retire
     - ``LOG_TABLE_RETIRE`` written while the overrun fault waits, then
       ``LOG_FAULT_OVERRUN``, and the release after ``FAULT`` is cleared
   * - ``ownership_abort``
     - top
     - ``ADAPT_EN`` cleared and set, bypass bits and faults during window
       programs, table programs with solver writes in flight and histogram
       runs, with APB accesses to the solver's resources
     - both programs aborted, the run abandoned with ``LOG_RUN_ABANDONED``, the
       spare unwritten, a pending check kept, a waiting commit request
       cancelled, the solver write in flight written before the first APB
       write, and PSLVERR for every access to a resource the solver owns
   * - ``case1_broadband``
     - top
     - W = 16, flat traffic to 1.8 GHz under the plant of the targets from
       reset, and a plant with one sampling interval widened by 0.02 Ts
     - the widened interval read as wide (a positive link) in the first skew
       proposal, and after 16 windows every interleaving spur below −70 dBFS
       when the active coefficients are applied to the tones of the broadband
       measurement of target 1 (see `Targets`_)
   * - ``case2_tone400``
     - top
     - W = 16, a −1 dBFS tone at 400 MHz + 20 Hz for 40 windows, then a
       multitone with the signal of one channel removed
     - no exclusion under the tone, its windows invalid with
       ``LOG_WINDOW_SPREAD`` and the channel of the lowest dead candidate, no
       fault, and under the multitone the dead channel excluded with
       ``LOG_EXCLUDE_DEAD``
   * - ``dead_broadband``
     - top
     - the reset configuration (W = 16), the plant of target 1 with one channel
       dead from power-up, under a multitone to 1.8 GHz
     - the channel excluded by the verdict of the first window, 2^W + 1025
       cycles after the first frame reaches the statistics tap, with
       ``LOG_EXCLUDE_DEAD``, no fault and a valid window after it
   * - ``dead_broadband_converged``
     - top
     - W = 12, every plant error at the edge of its range with alternating
       signs, convergence on the multitone for 12 windows, then one channel
       dies near mid-scale; that channel comes back and is included again,
       and another dies 1000 LSB above mid-scale
     - each channel excluded within 2^(W+1) + S + 1079 cycles of its first
       dead frame, no fault, and valid windows that commit again after each
       exclusion
   * - ``dead_with_interferer``
     - top
     - W = 10, one channel dead from power-up under a tone with an interferer
       at 3.1 GHz, then the multitone without it
     - every window with the interferer invalid for out-of-band energy with
       nothing excluded, then the channel excluded within 2^(W+1) + S + 1079
       cycles of the interferer's end
   * - ``dead_tone400``
     - top
     - W = 10, a −1 dBFS tone at 400 MHz + 20 Hz with one slot on its zero
       crossings, alone, with a dead channel beside that slot, and with a dead
       channel between two slots near the tone's peaks, whose triple saturates
     - every window invalid with ``LOG_WINDOW_SPREAD`` and the channel of the
       lowest candidate, one log entry, nothing excluded and no fault. At the
       top, the log entry read through ``LOG_HEAD``, ``INVALID_COUNT``
       counting every window of the tone, ``FAULT`` and ``EXCLUDE`` clear and
       ``IRQ_RAW`` with ``WINDOW`` and ``LOG`` alone
   * - ``dead_second``
     - core
     - (4, 10), W = 10, channels 1 and 3 dead from power-up under in-band
       tones, then channel 3 alive until channel 1 is excluded, then channel 3
       dead again beside the excluded channel
     - the windows with two candidates, and those with a candidate beside the
       excluded channel, invalid with ``LOG_WINDOW_SPREAD`` and the channel of
       the lowest candidate (1, then 3), channel 1 excluded in between, and no
       fault
   * - ``weak_channel``
     - core
     - W = 10, channel 5 at a gain of 0.2 under the multitone of target 1
     - every window invalid with ``LOG_WINDOW_OUT_OF_BAND``, one log entry,
       no exclusion and no fault
   * - ``dead_shift_off``
     - core
     - the scenario of ``core_dead_exclusion`` (W = 10, ``OOB_RATIO`` = 1023)
       with ``DEAD_SHIFT`` = 0
     - the dead channel not excluded, no ``LOG_WINDOW_SPREAD``,
       ``LOG_WINDOW_EXCLUSION`` or ``LOG_EXCLUDE_DEAD`` entry, every window
       valid and no fault
   * - ``dead_shift_cleared``
     - top
     - W = 10, channel 6 dead from power-up under a −1 dBFS tone at
       400 MHz + 20 Hz, ``DEAD_SHIFT`` written 0 after the first decision
       point, so it is loaded at the second while that window's candidates
       are held
     - no assertion, the first two windows invalid with
       ``LOG_WINDOW_SPREAD`` for channel 6, the later ones without a
       candidate and invalid with ``LOG_WINDOW_OUT_OF_BAND``, nothing
       excluded and no fault
   * - ``exclusion_log_code``
     - core
     - W = 10, one channel dead from power-up under a tone, its ``EXCLUDE``
       bit cleared by software in the middle of the fourth window
     - the fourth window invalid for the mask change and the fifth excluding
       the channel again, with two ``LOG_WINDOW_EXCLUSION`` entries in all
       (none for the fifth window) and two ``LOG_EXCLUDE_DEAD`` entries
   * - ``interferer_excluded``
     - core
     - (4, 10), W = 10, channel 1 stuck and excluded, then an interferer at
       exactly 3.2 GHz (fs/4) over in-band tones, at the phase that puts no
       second difference into the one triple of the included slots
     - every window that holds the interferer invalid for out-of-band energy
       over the pairs and triples of the filled stream, with no commit at its
       decision point
   * - ``interferer_two_excluded``
     - core
     - (4, 10), W = 10, channels 0 and 1 stuck one after the other, the
       exclusion fault cleared by software, then in-band tones alone and
       with an interferer at 3.1 GHz
     - both channels excluded with one ``LOG_FAULT_EXCLUSION`` entry, and
       every window from the fault on invalid with
       ``LOG_WINDOW_OUT_OF_BAND``, with and without the interferer, because
       each filled slot reads the other channel's stuck code
   * - ``eighth_phase``
     - core
     - (4, 10), W = 10, channel 1 dead from power-up under a −6 dBFS tone at
       exactly 1.6 GHz (fs/8), then in-band tones with an interferer at exactly
       3.2 GHz, then the in-band tones alone
     - the windows of the tone invalid with ``LOG_WINDOW_OUT_OF_BAND`` and
       nothing excluded, the first window with the interferer excluding
       channel 1, the next one out of band over the filled stream, and the
       windows of the in-band tones valid
   * - ``interferer_stuck_bands``
     - top
     - W = 10, builds (4, 12), (8, 12) and (16, 12), small plant errors,
       channel 1 stuck and excluded after the loop has settled, then in-band
       tones with interferers at exactly 3.2 GHz (fs/4), at 6.35 GHz and at
       4800.02 MHz (drifting past 3fs/8), each followed by a window without
       it, then a tone at exactly 1.6 GHz (fs/8), which is in band
     - every window that holds an interferer invalid with no commit or table
       swap at its decision point, and after each interferer every
       interleaving spur of −1 dBFS tones from 237 to 1787 MHz through the
       committed generation below −70 dBFS, with every channel converting
       and nothing filled
   * - ``interferer_dead_bands``
     - top
     - as ``interferer_stuck_bands``, with channel 1 dead from power-up
     - as ``interferer_stuck_bands``
   * - ``interferer_pair_bands``
     - top
     - as ``interferer_stuck_bands``, with channel 3 dead from power-up and
       excluded first, so that the stuck channel raises the exclusion fault,
       which software clears
     - as ``interferer_stuck_bands``, with both channels excluded and one
       ``LOG_FAULT_EXCLUSION`` entry
   * - ``interferer_three_eighths``
     - top
     - W = 10, builds (8, 12) and (16, 12), channel 1 stuck and excluded, then
       an interferer at exactly 4.8 GHz (3fs/8) over in-band tones at the
       phase where the filled stream of the 4-way build reads lowest
     - as ``interferer_stuck_bands``
   * - ``interferer_three_eighths_four``
     - top
     - the scenario of ``interferer_three_eighths`` on the build (4, 12)
     - gains and skews unchanged at every decision point with channel 1
       excluded, and the sweep of ``interferer_stuck_bands`` below −70 dBFS.
       The windows of the interferer may be valid, because the filled stream
       reads about 0.52. The sweep reads −94.4 dBFS at worst on the RTL, as
       on the model
   * - ``interferer_near_three_eighths``
     - top
     - W = 10, builds (8, 12) and (16, 12), channel 1 stuck and excluded, then
       an interferer at 4800.02 MHz, 20 kHz above 3fs/8, over in-band tones
       for four windows
     - as ``interferer_stuck_bands``
   * - ``interferer_near_three_eighths_four``
     - top
     - the scenario of ``interferer_near_three_eighths`` on the build (4, 12)
     - as ``interferer_three_eighths_four``. The sweep reads −92.2 dBFS at
       worst
   * - ``eighth_tone_excluded``
     - top
     - (4, 12), W = 10, channel 1 stuck and excluded, then an in-band tone at
       exactly 1.6 GHz (fs/8) over the other in-band tones, at the phase that
       gives the included slots the samples of ``interferer_three_eighths``
     - after the tone, every interleaving spur of −1 dBFS tones from 237 to
       1787 MHz through the committed generation below −70 dBFS, and gains
       and skews unchanged while channel 1 is excluded. The sweep reads
       −89.4 dBFS at worst, where it read −38.5 dBFS before the degraded
       hold
   * - ``degraded_release``
     - top
     - (4, 12), W = 10, the loop settled on in-band tones, channel 1 stuck and
       excluded, then a step of the plant's offsets, then channel 1 recovered,
       ``EXCLUDE`` cleared and a step of the gains and skews
     - one ``LOG_KIND_DEGRADED`` entry for the gains and one for the skews,
       gains and skews unchanged and offsets committed while channel 1 is
       excluded, and gains and skews committed again after the clear
   * - ``shadow_bad_rollback``
     - top
     - (16, 12), W = 10, a software commit of gains 1.5% off on channels 3
       and 4 after six windows on a −1 dBFS tone
     - one ``LOG_ROLLBACK_METRIC`` at the first check window and no
       ``LOG_CHECK_REPEAT``, because a software commit is never fine
   * - ``check_repeat_rollback``
     - top
     - (16, 12), W = 10, ``CHECK_SHIFT`` = 0, a skew step of 1 ps on
       channels 0 and 8 after six windows
     - ``LOG_CHECK_REPEAT`` at the check window and ``LOG_ROLLBACK_METRIC``
       at the next one
   * - ``check_repeat_confirm``
     - top
     - as ``check_repeat_rollback``, with the skews stepped back after one
       window
     - ``LOG_CHECK_REPEAT`` and no rollback
   * - ``restart``
     - top
     - (16, 12), W = 10, ``MU_SHIFT_MAX`` 3 for every kind,
       ``RESTART_SHIFT`` = 2 and gain and skew limits of 128, ten windows on
       a −1 dBFS tone at 1013 MHz, a record, then skew steps of up to 2 ps and
       gain steps of 0.5% and a record after four more windows
     - at least one ``LOG_RESTART``, and every interleaving spur of both
       records below −70 dBFS. The second record reads −73.0 dBFS on the RTL,
       and on the model with the restart limits at 0 it reads −53.7 dBFS
   * - ``restart_none``
     - top
     - the run of ``restart`` without the step
     - no ``LOG_RESTART``, and both records below −70 dBFS
   * - ``dead_gaussian_short``
     - core
     - W = 10, Gaussian traffic at −12 dBFS from 108 MHz to 1794 MHz with
       channel 5 dead from power-up
     - the first window invalid with ``LOG_WINDOW_SPREAD`` and channel 5,
       channel 5 excluded by the second verdict, one window after the bound
       that holds at W = 16, then valid windows and no fault
   * - ``dead_unjudged``
     - top
     - W = 10, build (4, 10), channels 1 and 3 dead under a tone, so that
       every pair and every triple touches a dead candidate
     - every window after the channels die invalid with
       ``LOG_WINDOW_SPREAD`` and channel 1, nothing excluded and no fault
   * - ``case3_alias``
     - top
     - W = 16, convergence on the multitone of target 1, then a −1 dBFS tone at
       800.012256 MHz for 16 windows
     - every interleaving spur of a record at the end of each window below −70
       dBFS
   * - ``case4_gaussian``
     - top
     - the broadband measurement of target 1 (Gaussian traffic of 512 LSB RMS
       from 108 MHz to 1794 MHz, W = 16)
     - the step size shift of every commit, and every interleaving spur below
       −70 dBFS as that measurement defines
   * - ``case6_stuck``
     - top
     - W = 16, channel 5 stuck at one code, channel 4 at +4 ps and channel 6 at
       −4 ps, the other channels as in the plant of the targets, under the
       multitone of target 1
     - channel 5 excluded, the double link in every skew proposal, and after 16
       windows an RMS skew error of the included channels below 0.1 ps, with no
       ramp across them

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Checked by
   * - the skew estimates sum to zero
     - the model on every proposal and commit, an assertion in ``sco_coef``
       on every skew vector it commits, and ``invariants``
   * - each channel's corrected transfer is monotone
     - the verify pass, an assertion that a set becomes valid only after a
       verify pass, the model on every committed table, ``invariants`` and
       ``top_monotone``
   * - committed coefficients stay within bounds
     - the model, an assertion in ``sco_coef`` that compares every active
       entry with ``OFFSET_LIMIT``, ``GAIN_LIMIT`` and ``SKEW_LIMIT``, and
       ``invariants``
   * - the latency is constant
     - every test, which checks each output frame in the 29th cycle after
       its input, and an assertion in ``sco_top``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 28 20 52

   * - Corner case
     - Test
     - Pass condition
   * - interferer above a sixth of the sample rate
     - ``core_interferer``, ``dead_with_interferer``
     - every window with the interferer is invalid for out-of-band energy,
       one ``LOG_WINDOW_OUT_OF_BAND`` entry is logged, nothing commits, and
       nothing is excluded with a dead channel present
   * - a sub-ADC stuck at one code
     - ``stuck_exclusion``, ``case6_stuck``
     - the channel is excluded, its two pairs leave the solve, the windows
       after the exclusion stay valid, and the neighbors' skews converge
       without a ramp
   * - full-scale clipping
     - ``core_clipping``
     - windows with more over-range samples than ``CLIP_SHIFT`` allows are
       invalid and nothing commits from them
   * - silent input
     - ``core_silent``
     - silent and DC windows are invalid and nothing commits
   * - a parity error in mid-stream
     - ``dp_parity``, ``retire_parity``
     - the sample's delta is zero, its TUSER flag and channel flag are set,
       the window is invalid and the table is retired

Interferers with one channel excluded
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The degraded hold applies to the 4-way build alone. The model test
``test_alias_excluded.py`` shows why the 8-way and 16-way builds need no such
hold. Two tones can give one slot the same samples only when their
frequencies differ by a multiple of fs/M or add up to one. Away from the
multiples of fs/(2M) the weights of every included slot must then agree,
which two neighboring included slots allow only for the tone itself. On the
multiples of fs/(2M) each slot holds a real weight, and with one slot left
out the weights of all multiples of one parity satisfy exactly one linear
relation, which holds every one of them. One interferer can therefore stand
in for an in-band tone only where the parity has two multiples, which is
fs/8 and 3fs/8 in the 4-way build. In the 8-way and 16-way builds no single
interferer above fs/6 does, on a grid of fs/(64M) and for every excluded
channel.

The slot powers are a weaker test. The tone on k·fs/(2M) and its mirror on
fs/2 − k·fs/(2M) give the same pattern of slot powers in every build, with or
without an excluded channel, so the power sums alone never separate them. The
difference sums do, through the out-of-band test. On the model, in the builds
(8, 12) and (16, 12) with channel 1 stuck and excluded, the mirror of fs/(2M)
(5.6 and 6.0 GHz) at −20 dBFS over the in-band tones of
``eighth_tone_excluded`` made every one of its windows invalid at four
phases, and the gains and skews did not change. The tone at fs/8 of
``eighth_tone_excluded`` itself left every spur of the sweep below
−90 dBFS in both builds. An in-band tone at exactly fs/(2M) (800 MHz in the
8-way build, 400 MHz in the 16-way build) at −20 dBFS over the same tones does
commit a gain and skew pattern, and the sweep after it reads −37.5 and
−41.2 dBFS. It does so with every channel converting as well (−40.9 and
−46.3 dBFS), so it is the limit stated for tones on k·fs/(2M) in the
estimators and not an effect of the exclusion. The same tone in the 4-way
build with no channel excluded leaves the sweep at −91.0 dBFS.

Formal proofs
-------------

Each proof runs in SymbiYosys at a small size (L = 8 lanes, M = 4 channels,
N = 4 bits, so P = 2) by k-induction, with a base case from reset as long as
its induction depth. An undecided or timed-out proof fails. Every property
that a proof asserts, the invariants that close its induction included, is
also a concurrent assertion in simulation, in the unit or in a checker of
``dv/tb/props`` that is bound into it. The rules that a proof assumes of the
units around it are assertions in the top-level simulation. ``make formal``
runs the seven jobs side by side as part of continuous integration, and
``formal/README.rst`` lists every property with its assertion in simulation.

.. list-table::
   :header-rows: 1
   :widths: 18 12 40 30

   * - Proof
     - Status
     - Property
     - Size and depth
   * - ``formal/tblmap``
     - passes
     - the table set map stays a permutation of the sets and the spare, no
       table is written in a cycle in which a lane reads it, and only the
       spare set is written
     - ``sco_lutpool`` with free inputs, base case 4 cycles, induction
       depth 4
   * - ``formal/generation``
     - passes
     - a commit never mixes banks: tokens at least 30 cycles apart with the
       pending generation stable, a commit bank that is the active bank plus
       whole limited updates, a rollback that restores last-good exactly, and
       every stage selecting the coefficients of one generation for a whole
       frame
     - ``sco_period``, ``sco_coef`` and ``sco_datapath``, base case 4 cycles,
       induction depth 4
   * - ``formal/window_commit``
     - passes
     - an invalid window never commits, and no commit issues while a check
       is pending
     - ``sco_period`` and ``sco_coef`` with the full window and solve slot,
       base case 4 cycles, induction depth 4
   * - ``formal/hist_once``
     - passes
     - each histogram increment lands exactly once, with repeated codes in
       the pipeline
     - ``sco_hist``, base case 16 cycles, induction depth 16
   * - ``formal/freeze_bound``
     - passes
     - every fault reaches freeze within 3 cycles of its condition at the
       source, the bound of :doc:`health`
     - the fault and exclusion slice of ``sco_health``, every fault source
       free, base case 6 cycles, induction depth 6
   * - ``formal/regs_ownership``
     - passes
     - no request reaches the shadow bank, the spare set or the histogram
       RAMs while adaptation runs, and such an access ends with PSLVERR in its
       first access cycle; every ``MAP_APPLY``, ``CMD.COMMIT`` and
       ``SPARE_CMD.COMMIT`` request is cleared by exactly one token that
       carried it or one cancellation; every APB access ends within the wait
       states of :doc:`interface`
     - ``sco_regs`` with every input free and the answers of the core
       bounded as in :doc:`interface` and :doc:`datapath`, base case 8
       cycles, induction depth 8
   * - ``formal/snap_grant``
     - passes
     - the software reader of the snapshot port is granted within 4093
       cycles of its request, the bound of :doc:`core`, whatever the hardware
       readers request, and every grant follows the priority order
     - ``sco_stats_port`` with every request free, base case 6 cycles,
       induction depth 6

``make skew-equivalence`` proves ``sco_skew`` equal to a copy of its own
sources whose fill sums are two bits wider than their bound (:doc:`datapath`,
"Fill sums"), which shows that the W + 10 bit word never changes an output.
It runs outside continuous integration and passes only on a full proof within
30 minutes. The target copies the six source files into the build folder at
run time and widens ``FILL_W`` of ``sco_skew_pass`` in the copy, so the
reference always follows the sources and is never committed, and it fails
when that declaration is not found. Yosys elaborates both versions at the
shipped build (L = 32, M = 16) with ``read_slang``. ``equiv_make`` pairs the wires and registers of the same name,
the logic that both versions share is merged, and the pairs that are left
are proved by ``equiv_simple`` with two cycles of unrolling, then by
``equiv_induct`` with two cycles. The fill registers differ in width, so they
are left unpaired and the proof runs through them.

The proof is inductive over the paired signals. It holds for every input
sequence from any state in which the paired registers of both versions
agree, which reset gives for the control registers. The unpaired fill
registers are written from paired signals in every cycle, so from the second
cycle on they hold the same sum in both versions. All 183,720 paired bits
are proved, 1,088 of them (the fill outputs of every lane of both passes) by
``equiv_simple`` and the rest by the merge, and ``equiv_induct`` finds none
left. The run took 396 s and 1.4 GB beside two simulation jobs
(``make skew-equivalence``). With the fill word one bit narrower than
its bound, the same script at L = 8, M = 4 proves none of the 272 fill
outputs in ``equiv_simple``.

Cover points
------------

Every cover point is a ``SCO_COVER`` property in the RTL or a covergroup in a
testbench, and the coverage run requires each to be hit at least once.

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

   * - Cover point
     - Unit
     - Expected from
   * - token on a valid frame and on an invalid frame
     - datapath
     - ``dp_random_coef``
   * - token on the frame after a gap
     - datapath
     - ``dp_skew_boundary``
   * - parity error on every lane
     - lutpool
     - ``lutpool``, ``dp_parity``
   * - spare write refused while locked
     - lutpool
     - ``lutpool``
   * - every verify result
     - lutpool
     - ``lutpool``, ``dp_tables``
   * - verify pass cut by a clear
     - lutpool
     - ``lutpool``
   * - sample saturated at both rails
     - ogain, skew
     - ``dp_random_coef``
   * - stuck counter at its threshold and at saturation
     - ingress
     - ``stuck_exclusion``
   * - over-range clear at the edge of an increment
     - ingress
     - ``top_overrange``
   * - overrun
     - egress
     - ``top_overrun``
   * - reset with a frame in every pipeline stage
     - top
     - ``top_reset_midtraffic``
   * - APB access taken in the first cycle after reset
     - regs
     - ``top_reset_apb``
   * - every PSLVERR cause
     - regs
     - ``top_regs``, ``top_spare_apb``
   * - W1C at the edge of a hardware set
     - regs
     - ``top_irq``, ``top_overrun_irq``
   * - log pop at the edge of a push, pop of an empty log, overflow
     - health
     - ``fault_log``
   * - every log code
     - health
     - ``health_verdicts``, ``fault_log``, ``top_window_bypass`` and the
       corner-case tests
   * - every reason of the window verdict, spread included
     - health
     - ``health_verdicts``, ``case2_tone400``, ``dead_tone400``
   * - skew ring closed by the double link
     - solver
     - ``solver_exact``, ``case6_stuck``
   * - every decision: coefficient commit, table swap, rollback, retire,
       nothing
     - coef
     - ``decision_rows``, ``top_converge``, ``table_eligibility``
   * - check cancelled by parity retire, exclusion and freeze
     - coef
     - ``decision_rows``, ``retire_parity``
   * - kind scaled by halving, and held at the last halving
     - coef
     - ``limiter``
   * - spare access refused in the 32 cycles after a rollback token
     - regs
     - ``top_table_rollback``
   * - repeated code at every forwarding distance
     - hist
     - ``hist_unit``
   * - run abandoned for every reason
     - hist
     - ``hist_unit``, ``run_verdict``, ``top_hist_abandon``
   * - table program yields and resumes
     - solver
     - ``table_program_exact``
   * - software token delayed by a decision point
     - coef
     - ``sw_token_window``, ``top_commit``
   * - ownership change with a solver write in flight
     - regs
     - ``ownership_abort``
   * - software snapshot read held while a hardware reader has the port
     - regs
     - ``top_snap_solve``

Coverage
--------

Every Verilator build of ``make test`` counts lines and cover properties
(``--coverage-line --coverage-user``), and every Verilator run writes its own
data file in ``build/test/coverage``. A run removes its file before it
starts, so a run that does not finish leaves none. ``make coverage``
(``dv/coverage/run.py``) builds and runs nothing. It runs after ``make test``,
reads one data file for each Verilator run of the test list that is not
marked long, merges them with ``verilator_coverage`` and checks the merged
file. A missing or unreadable data file fails the check. The merged file is
also written as an lcov ``.info`` file and as annotated sources in
``build/test/coverage_report``. The mutant runs are built without coverage.

Verilator counts a block of statements, each case item included, as a line
point, and each arm of an ``if`` or of a conditional operator as a branch
point. A point is counted once per source location, and it is hit when any
instance of its module hit it in any build. Only files in ``rtl/`` are
counted. The macro models in ``rtl/asap7/models`` and code under
``ifndef SYNTHESIS`` are left out.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Pass condition
   * - lines
     - at least 90% of the line points hit
   * - branches
     - at least 90% of the branch points hit
   * - cover properties
     - every ``SCO_COVER`` property hit at least once, unless excluded
   * - plan cover points
     - every cover point of the table above recorded by a property
       (``dv/coverage/plan.toml``), and each of its properties hit
   * - exclusions
     - every entry of ``dv/coverage/exclusions.toml`` has a reason and still
       matches a point
   * - data files
     - every Verilator run of ``make test`` leaves a data file that can be
       read

An exclusion names the file, the line and the kind of point, with the text of
the line, so that an edit that moves the statement makes the exclusion stale.
Only code that no stimulus can reach is excluded: the default of a fully
decoded case, a decoder arm for a microcode encoding that the generated ROM
never uses, and a clamp behind a legality check of the register file. Note
that Verilator never counts a case item or an ``if`` arm whose statement is a
function ``return``, so such points are excluded by a pattern rather than one
by one. A point that a test could reach but none does stays in the figures
and is listed in the report with the tests expected to reach it.

Results
~~~~~~~

Measured by ``make coverage`` over the data files of the Verilator runs of
one clean-clone ``make ci``, in which every run of the list passed but for
``interferer_three_eighths_four`` and ``interferer_near_three_eighths_four``,
listed known issues whose vectors are refused by the model and which leave no
data file. Points are counted after the exclusions.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Hit
     - Goal
   * - line points
     - 907 of 908 (99.9%)
     - 90%
   * - branch points
     - 1096 of 1104 (99.3%)
     - 90%
   * - cover properties of the RTL and the testbenches
     - 153 of 153, and 4 excluded as unreachable
     - every one
   * - plan cover points
     - 28 of 28
     - every one

The two defaults of the phase decoders of ``sco_period`` are hit, but only
before the first reset, from the random initial state, so they stay
excluded and the check notes the hits.

Mutants
-------

Thirty one-line faults are planted in the RTL to check that the tests find
real faults. A script (``dv/mutants/draw.py``) draws the lines with ``shuf``
from a fixed random source and takes each line's fault from a fixed list of
operators. Half of the faults are in control logic and half in data logic,
shared across the units as below. The table now holds 29 rows, because the
line of one solver data fault (a microcode shift base that no program
selected) was removed with its dead decoder arm.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 48

   * - Unit
     - Control
     - Data
     - Total
     - Test drawn by default
   * - ingress
     - 1
     - 1
     - 2
     - ``dp_random_coef``
   * - lutpool
     - 3
     - 1
     - 4
     - ``lutpool``
   * - ogain
     - 1
     - 1
     - 2
     - ``dp_random_coef``
   * - skew
     - 1
     - 2
     - 3
     - ``dp_random_coef``
   * - egress
     - 1
     - 1
     - 2
     - ``top_overrun``
   * - stats
     - 1
     - 2
     - 3
     - ``stats_unit``
   * - hist
     - 1
     - 2
     - 3
     - ``hist_unit``
   * - solver
     - 1
     - 2
     - 3
     - ``solver_exact``
   * - coef
     - 2
     - 2
     - 4
     - ``decision_rows``, ``limiter``
   * - health
     - 2
     - 0
     - 2
     - ``health_verdicts``
   * - regs
     - 1
     - 0
     - 1
     - ``top_regs``
   * - total
     - 15
     - 14
     - 29
     -

The rows are kept in ``dv/mutants/mutants.tsv`` with the old text, the new
text and the test that catches each, which can differ from the unit's default
test (``dp_counters`` for the run counter, ``dp_parity`` for the TUSER parity
flags, ``dp_skew_extreme`` for the widths of the skew passes, ``limiter``
for the limits and ``coef_sw_tokens`` for the software path of the
coefficient unit). A unit's rows are drawn once, when
its own tests first pass, and are committed before any run. A row leaves the
table only when it does not build or its line is gone, and later draws only
add rows. A row whose line only moved keeps its text and takes the new line
number. M24, in the limiter's rounding, left the table when the limits were
rewritten for the remainders, so the table holds 29 rows until the next draw
adds rows for the new lines of the coefficient unit. ``make mutants`` applies each enabled row to a copy of the RTL and
runs its test, after the unchanged design has passed the same tests. A
mutant's run is stopped as soon as its log shows a failing check (a mismatch,
an assertion or the testbench's cycle watchdog), and the mutant is then
killed. Any other failure of the run (a build error, a crash or a wall-clock
time-out) is an error that fails the target. Where the mutant's test runs
under the simulator on (16, 12), the mutant runs there first, because the
simulator needs no build, and a failing check in that run kills it. Any other
end of that run sends the mutant on to Verilator, whose verdict then stands.
The unchanged design passes the same tests under both simulators before any
verdict is reported. A test whose runs for the unchanged design all passed
in the last ``make test``, with logs newer than every file of ``rtl/``,
``dv/tb``, ``dv/tests``, the model and the test runner, keeps that verdict,
and only the other tests run again for the unchanged design. A mutant that
goes to Verilator is built without coverage and with the C++ at ``-O0``, which takes about a third off its build
for a run that mostly ends early. Its testbench writes its log a line at a
time, so that the first failing check shows while the run goes on. A mutant that survives gets a new test, or is shown equivalent
with eqy or mcy. At most two may be waived, each with its reason in the
table.

Targets
-------

The four targets are those of the requirements and are measured as follows.
Targets 1 and 2 run on the default build with ``WINDOW_LOG2`` = 16, and every
target run also compares its output bit for bit with the model.

Plant
~~~~~

Unless a target states otherwise, the plant draws each channel's skew
uniformly within ±4 ps, its gain error within ±2% and its offset within
±8 LSB, on the run's seed. Each target runs on five seeds and on two fixed
patterns: skews alternating between +4 and −4 ps on half of the channels with
the other half at zero, and every error at the edge of its range with
alternating signs. The plant adds white Gaussian noise of 0.3 LSB RMS at the
converter input. The noise dithers the quantizer, so a tone at an exact
k·fs/(2M) does not leave a fixed quantization error per channel that would
read as an offset spur. Targets 1 and 2 use no per-level reference errors,
and target 4 adds them.

Broadband traffic that never repeats (signal kind ``broadband``) is built
from blocks of B = 2^15 samples. Block b is a random Fourier series of period
2B with independent complex Gaussian amplitudes on every bin of fs/(2B)
(195 kHz) in the band, drawn from the traffic seed and b and scaled so that
every block holds exactly the stated power. The block is weighted up over the
B samples before b·B and down over the B samples after it by cos θ and sin θ
of one angle, which has no slope at either end, so two independent blocks
overlap at every instant and the power stays constant. A window of 2^W
frames holds 2^(W+5)/B independent blocks, and its spectrum is therefore
continuous at the window's resolution. The plant evaluates the series at each
channel's skewed instants exactly, with the delay applied as a phase to every
bin. The band noise of the existing broadband scenarios repeats every 2^17 or
2^24 samples and is kept for them. There are two kinds of broadband traffic:

.. list-table::
   :header-rows: 1
   :widths: 18 22 20 40

   * - Kind
     - Band
     - RMS level
     - Clipping
   * - ``docsis``
     - 108 MHz to 1794 MHz
     - −15 dBFS (257 LSB at N = 12)
     - none: at the corners of the plant's gain and offset ranges the rails
       are 7.7 standard deviations away
   * - ``flat``
     - 5 MHz to 1.8 GHz
     - −9 dBFS (512 LSB at N = 12)
     - at the corners 3.9 standard deviations away, about one sample in
       10^4, below the limit of the clipping verdict

The model's tests (``test_broadband.py``) check both kinds against these
limits:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Limit
   * - flatness, average of 64 segments of 8192 samples, groups of 16 bins
       (25 MHz) in the band
     - within 1 dB of the in-band mean, the two halves of the band within
       0.2 dB of each other
   * - outside the band by more than 10 MHz
     - 80 dB below the in-band density
   * - level over 2^19 samples
     - within 0.05 dB of the stated level
   * - ``docsis`` through the plant with every gain at +2% and every offset
       at +8 LSB, one window of 2^21 samples
     - no sample over range
   * - two consecutive windows of one channel, 2^17 samples each
     - not equal, correlation below 0.01. The same seed gives the same
       record in any order of evaluation

``make model-broadband`` runs the model's closed loop from reset on each kind
for over 2048 windows at W = 16, one window at a time, and after every fourth
window applies the active generation and tables to −1 dBFS tones at the eleven
frequencies of the target runs, from 100.3 to 1799.8 MHz, through the same
plant. A window is 69,661 cycles. The runs and their figures are below, on
plant seed 1 unless stated. The DOCSIS-like runs were made with the offsets'
field of ``MU_SHIFT_MAX`` at 4, before its reset value became 7, and the flat
runs at the reset values. Runs with fewer than 2048 windows were stopped
there for lack of time, and a dash marks a span they did not reach.

.. list-table::
   :header-rows: 1
   :widths: 26 16 16 14 14 14

   * - Run
     - Below −70 dBFS from window
     - Below −73 dBFS from window
     - Worst, windows 1025 to 2048
     - Worst after window 2048
     - Windows run
   * - ``docsis``, (16, 12)
     - 328
     - 560
     - −75.51 dBFS
     - −75.18 dBFS
     - 2432
   * - ``docsis``, (16, 12), seed 2, skew and gain ramp
     - 48
     - 272
     - −74.81 dBFS
     - −75.66 dBFS
     - 2304
   * - ``flat``, (16, 12)
     - 132
     - 236
     - −78.81 dBFS
     - —
     - 1775
   * - ``docsis``, (8, 12)
     - 16
     - 120
     - —
     - —
     - 817
   * - ``flat``, (8, 12)
     - 60
     - 116
     - −77.93 dBFS
     - —
     - 1739
   * - ``docsis``, (4, 12)
     - 8
     - 64
     - —
     - —
     - 815
   * - ``flat``, (4, 12)
     - 48
     - 1340
     - −72.84 dBFS
     - —
     - 1760

Over windows 1025 to the end of each run the residual-spread metric read
191 ± 70 per window (mean and standard deviation), the commit check rolled
back once, the check was repeated 9 times, no kind restarted and no
fault was raised. The seed-2 run ramps every skew by 9 · 10^−6 ps and every
gain by 1.7 · 10^−8 a window from window 1, the drift of the specification,
each channel in a direction of its own. The flat run with the offsets at 4
left offset spurs of up to −69.35 dBFS over windows 1025 to 1263, the reason
for their reset value of 7.

From window 2048 of the (16, 12) ``docsis`` run, copies of the loop went on
with the plant changed (``--branch-at``):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Change from window 2049
     - Result to window 2432
   * - none
     - worst spur −75.18 dBFS
   * - ramp of 2.5 · 10^−5 ps and 1.5 · 10^−7 a window
     - worst spur −75.17 dBFS
   * - ramp of 10^−4 ps and 6 · 10^−7 a window
     - worst spur −74.10 dBFS, the lag still growing (its time constant is 1024
       windows)
   * - step of every skew by up to ±1 ps and every gain by up to ±0.5%
     - the gains restarted at window 2064 and the skews at window 2067,
       and every spur was below −70 dBFS again from window 2208, 160
       windows after the step

The long tests ``broadband_docsis`` and ``broadband_flat`` run 128 windows of
each kind from reset on the same plant and traffic seeds, and judge the tones
of target 1's broadband measurement at the decision points of the last eight
windows. Both are listed as known issues, because the loop is still averaging
at that point. They were not run on the RTL. Their 8.9 million cycles would
take about 24 minutes under Verilator and 11 minutes under the simulator at
the rate of ``case3_alias_w12`` in ``dv/ci/durations.tsv``, and the model holds
the whole run while it writes their vectors, as for ``target_spur_a``.

Spurs
~~~~~

A record is 2^18 consecutive output samples (8192 frames), weighted by a
four-term Blackman-Harris window. For a tone at f, the interleaving spurs are
the components at k·fs/M and at k·fs/M ± f for k from 1 to M − 1, folded into
0 to fs/2. The level of a spur is the power of the nine bins centered on its
frequency, relative to a full-scale sine of amplitude 32768, in dBFS. A spur
within eight bins of the tone cannot be told from it and is not counted.
Harmonics of the tone are not interleaving spurs.

Before the window, the measurement removes the converter's common offset
from the record, as the block passes it, and then judges the 0 Hz bin like
any other spur bin. The common offset is m · 2^(16 − N) output LSB, where m
is the mean of the plant's channel offsets in LSB, and it is computed from
the plant, never from the output. The block's offsets always keep a mean of
exactly zero and its gains average exactly 1.0 (:doc:`calibration`,
Limits), so the common offset reaches the output unchanged and is a property
of the signal, not an interleaving spur. What remains at 0 Hz is the image
at k·fs/M − f and the product of the remaining gain and offset mismatches.
The removal changes only the bins within three of 0 Hz, so it matters only
for a tone within seven bins of k·fs/M (800 and 1600 MHz in the default
build). Every run that measures such a tone starts from reset coefficients.

Target 1, spurs (``target_spur``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop first converges from reset on a multitone of eight tones of equal
amplitude between 100 MHz and 1.8 GHz, at −13 dBFS RMS, for 16 windows.
Adaptation then keeps running while a −1 dBFS tone steps through 100 MHz to
1.8 GHz in steps of 100 MHz, and through 399, 401, 799, 801, 1199, 1201, 1599
and 1601 MHz. This includes every k·fs/(2M) of the default build (400, 800,
1200 and 1600 MHz) and the frequencies 1 MHz on either side. Each tone runs
for four periods, and one record is taken at the end of each period. At the
exact alias frequencies the test also checks that the kinds that the tone
disturbs are held and not committed. The sweep can be split over several
runs, each of which converges first.

The measurement also covers broadband traffic. After the same convergence,
adaptation runs for 32 windows on Gaussian traffic of 512 LSB RMS from
108 MHz to 1794 MHz (``case4_gaussian``). A record of noise cannot show a
spur at −70 dBFS above its own noise, so at the end of each window the model
applies the active coefficients, which the run matches bit for bit, to
−1 dBFS tones at 237, 1013 and 1787 MHz through its datapath and the same
plant, and takes one record of each.

The target is met when every interleaving spur of every record of the sweep
and of the broadband measurement is below −70 dBFS.

The sweep is split over the runs below. Each converges first as above and
keeps adaptation running while its tones step, four periods each, with one
record a period. A build takes the first M values of each plant list of its
scenario.

.. list-table::
   :header-rows: 1
   :widths: 28 14 28 30

   * - Test
     - Build
     - Plant
     - Tones (MHz)
   * - ``target_spur_a``
     - (16, 12)
     - seed 701
     - 100 to 900 in steps of 100, 399, 401, 799 and 801
   * - ``target_spur_b``
     - (16, 12)
     - seed 702
     - 1000 to 1800 in steps of 100, 1199, 1201, 1599 and 1601
   * - ``target_spur_alias``
     - (16, 12)
     - second fixed pattern
     - 399, 400, 401, 799, 800, 801, 1199, 1200, 1201, 1599, 1600 and 1601,
       every k·fs/(2M) and k·fs/M in the band and 1 MHz on either side
   * - ``target_spur_skew_pattern``
     - (16, 12)
     - first fixed pattern (+4, 0, −4 and 0 ps repeated), gains and offsets
       on seed 712
     - 1800, then 100
   * - ``target_spur_8way``, ``target_spur_4way``
     - (8, 12), (4, 12)
     - seed 713
     - 100, 950 and 1800

Two more runs check the committed coefficients at the corners of the skew
range, where the second-order skew term is largest. After the same
convergence, the model applies the generation that is active at the end of
the run, which the run matches bit for bit, to every tone of the sweep
through its datapath and the same plant, and takes one record of each.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Test
     - Build
     - Plant
   * - ``target_spur_skew_half_w16``
     - (16, 12)
     - skews +4 and −4 ps alternating on channels 0 to 7 and zero on 8 to 15,
       gains and offsets on seed 721
   * - ``target_spur_skew_cycle_w16``
     - (16, 12)
     - skews +4, 0, −4 and 0 ps repeated, gains and offsets on seed 722

Target 2, convergence (``target_convergence``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The run starts from reset with default coefficients and ``CTRL.ADAPT_EN``
written in the first cycle after reset, under target 1's plant, with a
−1 dBFS tone at 237, 1013 or 1787 MHz (one run each). Records are taken
back to back from the first valid frame. The convergence time is the end of
the first record after which every record of the run meets target 1's spur
limit. The target is met when it is at most 16 × 2^16 = 1,048,576 cycles,
and the run continues to 20 × 2^16 cycles to show that it holds.

The same target is measured under the traffic of target 1's convergence,
the multitone of eight tones at −13 dBFS RMS, on five plant seeds
(``target_convergence_multitone_1`` to ``_5``) and on the two fixed patterns
(``target_convergence_skew_pattern`` and ``target_convergence_corners``).
A record of the multitone cannot show the spurs of a −1 dBFS tone, so at
every decision point of the 20 windows, and at the end of the run, the model
applies the active generation and tables, which the run matches bit for bit,
to the tones of target 1's sweep through its datapath and the same plant,
and takes one record of each. The convergence time is the cycle of the first
decision point from which every later sweep meets the spur limit, counted
from the first valid frame. A sweep reads the generation that is active in
the cycle of its decision point, before that decision's own commit, so the
time is late by up to one period. The target is met when it is at most
1,048,576 cycles.

Target 3, latency (``target_latency``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Marker frames with codes that occur nowhere else are sent between gaps while
the loop commits, confirms and rolls back, swaps and retires tables, applies
lane maps, switches every bypass bit, takes a parity error, an overrun and a
fault, and freezes and is released. The delay from each marker at the
converter port to its appearance at the stream port is measured. The target
is met when every delay equals the model's ``LATENCY`` (29 cycles), which is
at most 32. The test runner passes the model's value to the testbench, whose
stream checker compares every output frame at that latency and fails when it
exceeds 32 cycles or differs from the RTL package's ``DATAPATH_LATENCY``. Every
other replay test checks each output frame in the same way, so a latency that
grows in the RTL and its package together fails them all.

Target 4, DNL (``target_dnl``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The run uses the (4, 10) build with ``RUN_LOG2`` = 18, so each histogram run
counts 2^18 samples of its channel. The plant adds per-level reference errors
to target 1's errors, drawn so that the measure below is at least 0.3 LSB RMS
for every sub-ADC before correction. The input is a multitone of eight tones
between 100 MHz and 1.8 GHz at −13 dBFS RMS, which excites the codes
smoothly without clipping. The run continues until every channel's table has
been committed from one run and confirmed.

For each sub-ADC, let C(k) be the true center of code k from the plant's
reference levels, and y(k) = k + delta(k)/16 the corrected value of code k
from the committed table. The residual INL of code k is y(k) − C(k) after a
best-fit line over the measured codes is removed, and the residual DNL of
code k is the difference of the residual INL of codes k and k − 1. The
measured codes are those that the table program excited (above ``EXC_MIN``
and ``ENS_MIN``). The target is met when the RMS residual DNL is below
0.1 LSB for every sub-ADC.

The −13 dBFS multitone excites only the middle half of the codes. Two more
runs use the first nine odd harmonics of a triangle wave in phase, at a peak
of 0.97 of full scale, whose code density is nearly flat, with
``DISTINCT_MIN`` at its reset value. ``target_dnl_wide`` keeps the plant of
``target_dnl``, whose level pattern of 0.35 LSB makes every fourth code about
0.3 LSB wide. Such a code gets fewer than 64 of the 2^18 samples of a
channel wherever its width falls below about 0.24 LSB, which leaves only
89% of the codes of channel 2 with 64 counts. ``target_dnl_triangle`` uses a
level pattern of 0.32 LSB, which still gives more than 0.3 LSB RMS of DNL
before correction, and its measurement also checks that at least 90% of
each channel's codes have 64 counts or more in the first 2^18 samples of the
traffic, and that none of these samples is at a rail code or over range.

Targets in ``make test``
~~~~~~~~~~~~~~~~~~~~~~~~

The target runs above are long and run outside CI. Each target also has one
test in ``make test`` whose check compares with the target's own limit, so
that a change that breaks the target fails CI. The spur and DNL limits are
applied by ``dv/tests/measure.py`` to the capture of a test marked
``measure``, and the latency by the stream checker of ``dv/tb/sco_tb_pkg.sv``.

.. list-table::
   :header-rows: 1
   :widths: 12 24 44 20

   * - Target
     - Test
     - Check
     - Limit
   * - 1, spurs
     - ``case3_alias_w12``, (16, 12), W = 12
     - worst interleaving spur of each of the 16 records of a −1 dBFS tone at
       800.012256 MHz, after 16 windows on the multitone
     - below −70 dBFS
   * - 1, spurs
     - ``target_spur_skew_half_w12`` and ``target_spur_skew_cycle_w12``,
       (16, 12), W = 12
     - worst interleaving spur of every tone of the sweep of target 1 on the
       generation committed after 16 windows on the multitone, under the
       plants of ``target_spur_skew_half_w16`` and ``target_spur_skew_cycle_w16``
     - below −70 dBFS
   * - 2, convergence
     - ``target_convergence_short``, (16, 12), W = 12
     - worst interleaving spur of the records of −1 dBFS tones at 1013, 237
       and 1787 MHz, taken after 12, 14 and 16 windows of adaptation from
       reset coefficients
     - below −70 dBFS within 16 windows
   * - 2, convergence
     - ``target_convergence_cycles``, (16, 12), W = 12
     - cycles from the first valid frame to the first decision point from
       which every sweep of six −1 dBFS tones (100, 401, 799, 1013, 1201 and
       1800 MHz) on the active generation meets the spur limit, adapting from
       reset coefficients on the multitone of target 2 for 20 windows
     - 131,536 cycles, 16 periods of 2^12 + 4096 + 29 cycles
   * - 3, latency
     - ``target_latency``, (16, 12), W = 10
     - every output frame against the model's frame, in the cycle the
       model's latency after its input, through the events of the latency
       target
     - the model's 29 cycles, at most 32
   * - 4, DNL
     - ``target_dnl_short``, (4, 10), W = 14
     - residual DNL of each channel once its table from a run of 2^18
       samples has been committed and confirmed
     - below 0.1 LSB RMS

Note that ``target_convergence_short`` counts windows, not cycles, and its
windows are 2^12 frames long. ``target_convergence_cycles`` counts cycles
against the limit of 16 periods at its own W, as target 2 does at W = 16. Its
plant is drawn within target 1's ranges on seed 612. On the RTL of this
version it converged at cycle 16,442, the second decision point, and every
later sweep was at or below −71.3 dBFS (``make test``). Its top-level twin
compares the run with the model bit for bit and takes no measurement, because
its first period runs at the reset W.

Gate level and reset from X
---------------------------

``make pnr`` runs two simulations beside the layout. The synthesized netlist
of the laid-out build (8 lanes, 4 channels, 10-bit codes) runs ``tb_top`` on
the ``top_identity`` scenario, four-state from X, with the platform's cell
models without timing and the macros by the models in ``rtl/asap7/models``.
The reference model writes the vectors at that lane count
(``dv/gates/vectors.py``), because every build of the test list has 32
lanes.

``tb_xstart`` holds the reset for eight cycles while every register, RAM word
and data input is unknown. Only the reset, ``adc_valid_i``, ``psel_i``,
``penable_i`` and ``m_axis_tready_i`` are driven. For 400 cycles after the
reset ends, ``m_axis_tvalid_o``, ``m_axis_tuser_o``, ``pready_o``,
``pslverr_o`` and ``irq_o`` must be known. It runs four-state with no random
start, on the RTL of the shipped build and on the routed netlist of the
laid-out one. A copy of the RTL with the resets of ``irq_raw_q`` and
``irq_enable_q`` removed fails it.

Layout and equivalence
----------------------

``make pnr`` lays out the 8-lane, 4-channel, 10-bit build of ``sco_top``
whole, from ``syn/pnr/config.mk`` and ``syn/constraints.sdc``. It is the
smallest build that the RTL takes, and it still synthesizes to about 274,000
cells, so the shipped build is only synthesized and timed (``make synth``).

The 10 table macros and 28 register-file macros are placed before the
standard cells by ``syn/pnr/macros.tcl``. It fills columns at the left and
right core edges in turn, tallest macros first and centered in height, with
a full halo (``MACRO_PLACE_HALO``) between neighbors. A register-file column
that is shorter than the core shares its spare height out evenly, so its gaps
are wider than the halo. The wires to the columns behind it cross such a
column, and over a macro only M6 runs across, so with one-halo gaps the M6
crossings crowded the pin edge and the router left shorts there. Left columns are
mirrored so that every pin edge faces the core, and origins are snapped to
the M3, M4 and M5 pitches so that each pin lies on a track. Rows stop one
halo short of every macro (``MACRO_ROWS_HALO_X`` and ``_Y``), which leaves a
channel of wires alone at every pin edge. The script stops the run when the
columns would take more than half of the core width or a column does not fit
its height.

The register-file pins are 24 nm squares on M4 at a 144 nm pitch, 100 nm
short of the macro's own M4 blockage. A V4 via dropped straight onto one needs
an M4 patch for the minimum area, which runs into that blockage. Detailed
routing therefore sees V4 blocked in a strip along every register-file pin
edge (``syn/pnr/pin_access.tcl``), so that each pin is left on M4 and its via
lands outside the macro.

The ports are timed against a virtual clock whose source latency spans the
register clock's arrival at both corners, 200 ps early and 580 ps late. The
clock carries 437 ps as its ideal latency until the tree is built
(:doc:`interface`, "Port timing"). Hold repair leaves a margin of 40 ps
(``HOLD_SLACK_MARGIN``) for the change from estimated to extracted
parasitics, and keeps 60 ps of estimated setup slack
(``SETUP_SLACK_MARGIN``), because the inputs are held against the earliest
arrival at both corners and their hold buffers at the slow corner sit on the
long paths from the APB into the shadow bank. After the clock tree is built, ``syn/pnr/port_hold.tcl`` repairs
hold again with twice the stock buffer budget, and with 150 ps more hold
uncertainty from ``clk`` to the ports' clock, which it takes back before the
constraints are written. While each output port was driven over a long wire
by a cell that the layout kept as synthesized, the placement estimate put the
output paths 50 to 160 ps later at the fast corner than the extracted routing
did. Hold repair on the global routes comes after the flow's last repair of
slew and load, and its buffers on the write data of the table macros each
drive several macros far apart, so ``syn/pnr/route_repair.tcl`` repairs slew
and load once more before detailed routing.

The tree builder gives the clock pins of some scratch register files in
``u_solver`` an arrival up to 90 ps earlier than the flip-flops at the fast
corner, which left them below the ports' range. Before the hold repair of
``syn/pnr/port_hold.tcl``, ``syn/pnr/early_sinks.tcl`` therefore puts buffer
stages in front of every register clock pin that the placement estimate shows
earlier than ``CLOCK_ARRIVAL_FLOOR`` (250 ps) at either corner, and marks them
so that later repairs keep them. A stage goes in front of the tree cell that
drives the early pins where that cell drives no other pin, so the slew at the
pins is unchanged. The floor is 50 ps above the ports' earliest arrival
because routing put those pins 22 to 28 ps earlier than the estimate. A bound
on the tree's skew was tried instead and dropped: it balances the tree, and
the balanced tree reached its latest pin at the slow corner 553 to 620 ps
after ``clk_i`` (bounds of 0 to 170 ps), near or past the ports' 580 ps.

The layout passes when all of the following hold:

.. list-table::
   :header-rows: 1

   * - Check
     - Source
   * - every net of two or more pins routed, clock nets included
     - the routed database
   * - no violation left by the detailed router
     - the router's last count
   * - no design rule marker on the final layout, including those among
       cells, at supplies and in fill, and no antenna violation
     - the router's design rule and antenna checks on the final layout
   * - no open, dead end or loop in the wiring of any net
     - the router's wiring check on the final layout
   * - no negative setup or hold slack at the slow (WC) and fast (BC) corner,
       on extracted parasitics
     - the sign-off timing
   * - no pin beyond the slew or capacitance limit of its library at the
       slow (WC) and fast (BC) corner, on extracted parasitics
     - the sign-off timing
   * - no unclocked register pin, untimed endpoint, port without a delay or
       combinational loop
     - the timer's constraint check on the routed layout
   * - at each corner, the rising edge of ``clk_i`` reaches every register
       clock pin (flip-flops and macros) within the register clock range
       that the ports are timed against (:doc:`interface`, "Port timing")
     - the sign-off timing, or a measurement on the finished layout where
       its sign-off report predates the check
   * - a minimum and a maximum delay on every port bit but the clock, for
       both edges on the rising edge of the ports' clock, none looser than
       the constraints give
     - the final constraints
   * - the period, uncertainty and source latency of every clock as the
       constraints give them, and no timing exception but theirs from a port
     - the final constraints
   * - every macro of the netlist placed, no two closer than the halo
     - the final placement
   * - every unit and skew pass of the routed netlist proved equal to its
       RTL, and ``sco_skew``, ``sco_datapath``, ``sco_stats``, ``sco_core``
       and ``sco_top`` proved equal to theirs with the modules below them as
       black boxes
     - the equivalence checker (exit status 0 only, with every point of
       both designs compared)
   * - the synthesized netlist passes ``top_identity``, and the synthesized
       and routed netlists leave reset with every control output known
     - the simulator

A report, section, step log or line that cannot be read fails the check,
and every other check is still made. The wall time and peak memory of each
step are printed with the figures, and the clock arrival and the worst paths
of each corner are kept beside the sign-off figures. ``make pnr`` first
removes the synthesis, layout, equivalence and simulation outputs of the last
run, and a failed synthesis leaves no netlist, so a check whose input was not
made fails for its lack and never reads an older layout.

The router's violation count leaves out markers among cells, at supplies,
fill and blockages. The design rule check is therefore run again on the final
layout, after fill and after the flow has deleted the routing obstructions.
The V4 strips of ``syn/pnr/pin_access.tcl`` are such obstructions and have no
mask shape. On the layout of this RTL the router left 484 markers outside its
count, every one a V4 via of the VSS grid inside one of those strips. The
same check run on that layout with the obstructions deleted finds no marker,
no antenna violation and no wiring fault.

The fast-corner library adds a default arc without a condition to the XOR and
XNOR cells beside their conditional arcs. The cells are linked to the slow
library, which has only the conditional arcs, so the timer leaves the default
arc out at the fast corner. The conditional arcs still time all four
transitions from each input at both corners, and the default arc repeats the
table of the negative-unate arc. On the layout of this RTL, every transition
of the 3,942 such cells has a fast-corner delay, and the worst hold slack of a
path through one of them is 35.3 ps at the fast corner.

The equivalence check is taken unit by unit, because the routed netlist of
the reduced build is too large to prove in one piece. Synthesis keeps the
units (``sco_ingress``, ``sco_lutpool``, ``sco_ogain``, ``sco_egress``,
``sco_period``, ``sco_hist``, ``sco_solver``, ``sco_coef``, ``sco_tloop``,
``sco_health``, ``sco_regs``, ``sco_rst_sync``, the two passes of the skew
unit, ``u_first`` and ``u_second`` of ``sco_skew_pass``, and the parts of the
statistics ``sco_stats_lanes``, ``sco_stats_slot``, ``sco_stats_variation``,
``sco_stats_flags`` and ``sco_stats_port``) and the levels ``sco_skew``,
``sco_datapath``, ``sco_stats`` and ``sco_core`` as modules with the ports of
their RTL, and no logic crosses a module port. The layout
keeps that hierarchy and adds no port, so buffers, the clock tree and hold
cells stay on one side of every port, and it keeps every cell that drives a
module's output port or the input of a module below it
(``syn/pnr/keep_port_drivers.tcl``), so an output that the level above leaves
unread keeps its logic. A driver whose net leaves the top through a port is
always read and is not kept. The repair sizes it and buffers its net and the
output port, because a kept driver over the long wire to its pin missed the
slew limit. Each unit is proved against its RTL with every input
free. Each level is then proved with the modules below it as black boxes,
compared at their pins, and since every box has been proved equal to its RTL
at those pins, the whole routed netlist is equal to the RTL.

A proof passes only with exit status 0 and a report of the checker in which
every point of both designs has a partner and is compared. A point of one
design with no partner in the other (a free variable or a compare point), an
open, broken or skipped compare point, a pin or cell that the checker lets
off, or a dropped instance fails the proof, because the logic behind such a
point is compared with nothing. No such point was found in the proofs that
passed on the layout of this RTL. A flip-flop or gate that drives nothing is
dropped by the checker without a count, and it cannot change any compared
point.

The two skew passes are one module with two sets of parameters. Each is
proved as an instance against the RTL of ``sco_skew_pass`` with the
parameters that ``sco_skew`` gives it, and ``sco_skew`` is a level with both
passes as black boxes. Synthesis writes a module with parameters once for
each set of values, under a name with a hash of them, and the box instances
of the level take the names that the reference gives the same sets.

Synthesis builds every instance of a kept module where it stands, and writes
a copy of the module under a numbered name where two instances come out
unlike. The four slots of the reduced build are written as
``sco_stats_slot`` and ``sco_stats_slot$1`` to ``sco_stats_slot$3``. Every
copy has the ports of the RTL module and is proved against it on its own,
and the level above takes each copy as a black box of the RTL module.

The statistics are split into their parts because the unit as a whole came
close to its time and memory budget. Of the parts, only the lane products
(``sco_stats_lanes``) take more than a few seconds. Every lane there squares
and multiplies its samples, differences and second differences, and rounds
each product at a shift that is an input. The solver stays one unit. Its sequencer
(``sco_solver_seq``) alone was not proved within the budget, with five bits of
the next microcode address open, while the whole solver proves within it.

Neither skew pass is proved within the budget (README, "Known issues"). The
open points begin in the fill of excluded samples, where every lane sums
neighbours times the constant weights 205, −102, 29 and −4 over two
registered stages (``partial_q``, then the filled sample in ``current_q``),
and every register behind the filled sample stays open with it. Synthesis
writes those constant products as adder trees of another shape. With the fill
taken out of a scratch copy of the RTL, the first pass proved in 8.4 s.
Pairing the registers one to one is refused, because synthesis drops register
bits that nothing observes (140 in the first pass and 220 in the second), and
a sequential check by Yosys and ABC (``dsec``) from a zero start had no answer
within 1,800 s either.

The written netlist of the layout can leave a module pin open where no cell
inside the module reads it. Buffering during placement, clock tree synthesis
and global routing rebuilds such a net from its cell pins, and the routed
database keeps every cell load of the net. Before a level is proved, each pin
that the layout left open in this way (a box output whose net lost its
driver, a box input, or an output of the level that a box fed straight) is
connected again as the synthesized netlist has it
(``syn/pnr/cut_netlist.py``). This is allowed only where nothing reads the
net. Every reader must be a box input, or an input of a module in a level
above, on which the routed netlist of that module and of each module below
it has no cell load. A cell or an assignment that reads the net, an output
of the top, or a statement that cannot be parsed fails the proof of the
level. The proof of the box cannot show this, because the box is proved with
every input free. Each net connected again is listed with its readers in the
summary of the proofs.

The reset synchronizer is a unit of its own, so its two flip-flops are
matched in its own proof, and every other unit takes the synchronized reset
as a free input.

Synthesis for the layout keeps every register bit that equals another, such
as the sign copies of a product or sum whose range is narrower than its word.
Merging them rests on a range that synthesis only simulates, and the
equivalence checker then has to prove that range through the arithmetic
before it. ``make pnr-units`` runs the same proofs on the synthesized
netlist, with no layout.
