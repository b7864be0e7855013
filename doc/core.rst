Calibration core
================

``sco_core`` holds the datapath and the calibration units. Its ports carry
the configuration, the software requests and the status that the register
file maps onto the APB registers, and ``sco_top`` instantiates it behind the
reset synchronizer. This page gives the units' interfaces and the cycle rules
that the reference model shares with the RTL. The rules of calibration
themselves are in :doc:`calibration`, :doc:`estimators` and :doc:`health`.

.. code-block:: text

              code frame                              sample frame (tap)
   adc ──► sco_datapath ─────────────────────────────────────┬──────────► m_axis
              ▲   token, pending generation                  ▼
              │                                   sco_period ──► period_t to every unit
              │                                       │
          sco_coef ◄── proposal ── sco_solver ◄───────┤
              ▲  ▲                     ▲              ▼
              │  └── verdict ── sco_health ◄── snapshot port ── sco_stats
              └──── metric reads ─────────────────────┘

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Work
   * - ``sco_period``
     - the period sequencer at the statistics tap and the configuration in
       effect
   * - ``sco_stats``
     - the window sums, taper, block variation, snapshots and the snapshot
       read port
   * - ``sco_solver``
     - the window program on the snapshots, which gives the proposal and the
       gating of each kind
   * - ``sco_coef``
     - banks, limits, metric, decision points, checks, rollbacks, software
       requests and the generation token
   * - ``sco_health``
     - window verdict, included slots, fault bits and freeze, and the order of
       log entries

Period sequencer
----------------

``sco_period`` follows the frames at the statistics tap (``sample_frame_o``
of the datapath) and presents ``period_t`` for the frame at the tap in the
same cycle. Its phases are those of :doc:`calibration`.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value for the frame at the tap in this cycle
   * - ``phase``
     - ``PHASE_TRANSIT``, ``PHASE_WAIT``, ``PHASE_SETTLE``, ``PHASE_ACCUM``
       or ``PHASE_SOLVE``
   * - ``count``
     - 0 to 26 in transit, 0 or 1 in settle, the accumulation frame index
       0 to 2^W − 1, or the solve slot cycle 0 to 4095. Zero while waiting
   * - ``settle0``
     - this frame is settle 0
   * - ``half_last``
     - last frame of the first half (accumulation frame 2^(W−1) − 1)
   * - ``window_last``
     - last accumulation frame
   * - ``decision``
     - decision point (solve slot cycle 4095)
   * - ``window_log2``
     - W of this period
   * - ``window_index``
     - windows ended since reset, modulo 2^16. It increments in the cycle
       after ``window_last``, so the solve slot sees the window it judges
       counted

After reset the phase is ``PHASE_WAIT``. While waiting, the first cycle whose
tap frame is valid is settle 0, and ``period_t`` shows it in that same cycle
(phase ``PHASE_SETTLE``, count 0). Settle 1 follows in the next cycle, then
2^W accumulation frames, the 4096 cycles of the solve slot and 27 cycles of
transit, whatever the validity of their frames, and then the sequencer waits
again.

The configuration in effect (``cfg_o``) is loaded from ``cfg_i`` at the edge
that ends the first cycle after reset and at the edge that ends every
decision point, and holds the reset values of :doc:`calibration` until the
first load. ``window_log2`` of ``period_t`` is its ``WINDOW_LOG2``. The
exception is ``STUCK_THRESHOLD``, which the datapath takes from ``cfg_i``
directly.

Solve slot schedule
-------------------

All times are solve slot cycles, counted by ``period_t.count``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Event
   * - 0 to 127
     - the statistics finish the full snapshot and its flags. No unit reads
       the snapshot before cycle 128
   * - 128
     - the health unit, the coefficient unit's metric and the window program
       start reading. The window program starts when adaptation runs in this
       cycle, and takes the included slots, the lane map, the active gains
       and the configuration as they are in this cycle
   * - 1023
     - the verdict is presented (``verdict_t.done`` rises in this cycle,
       whenever its arithmetic ended) and the metric is ready
   * - by 3583
     - the window program is done (``proposal_t.done``)
   * - 3584
     - the solver raises the arithmetic fault of a window program that met an
       exception, or that is still running, and drops its proposal. A window
       program is aborted, done or not, and leaves neither a proposal nor an
       arithmetic fault when adaptation does not run in some cycle from 128 to
       3583
   * - 3584 to 4094
     - the coefficient unit limits the proposal when adaptation runs in cycle
       3584, with the acquisition counts and the remainders as they stand in
       that cycle
   * - 4095
     - decision point

The half and full snapshots stay unchanged from cycle 128 to the decision
point. The half snapshot is complete within 128 cycles of the last frame of
the first half.

Snapshot read port
------------------

``sco_stats`` has one read port for four readers, in priority order health,
coefficient unit, solver and software (``reader_e``). A reader holds its
``stats_req_t`` valid and unchanged until ``snap_gnt_o`` grants it, unless its
work is aborted, and the response (``stats_rsp_t``, shared by all readers) is
valid exactly two cycles after the grant cycle. One request is granted per
cycle. A snapshot that has not been taken since reset reads zero. The software
reader may read at any time and sees the snapshot as it is in the cycle of its
grant. The health unit reads at most six sums of every slot and the
coefficient unit two, so in a solve slot the solver waits at most 8 · M cycles
for the port because of the other hardware readers.

The software reader is granted within ``SNAP_GRANT_MAX`` = 4093 cycles: a
software request that has been held for 4093 cycles without a grant is granted
in the next cycle, ahead of the hardware readers. With the register file's
three cycles this bounds a ``SNAP_LO`` read at 4096 wait states. The hardware
readers read only from solve slot cycle 128 until their work ends, at cycle
3583 at the latest, so a software request waits at most 3456 cycles while they
keep to that schedule, and the promotion never delays them.

Decision points
---------------

The coefficient unit takes the decision of decision point *d* from what it
sees in cycle *d* − 1 and earlier, and registers the outcome at the edge that
ends cycle *d* − 1. The token, with its pending generation, is presented to
the datapath in cycle *d*, which makes the token frame the frame presented in
cycle *d*. It reaches the statistics tap in cycle *d* + 28, right after the 27
transit cycles. The banks, the check state and the counts show the outcome
from cycle *d* on, and ``coef_event_t`` pulses for one cycle in cycle *d*.

A parity event (``parity_chan_o``) in cycle *t* requests a retire at the first
decision point *d* with *t* ≤ *d* − 1. The verdict, the proposal, the metric
and freeze are taken as they are in cycle *d* − 1.

These rules settle what :doc:`calibration` leaves to the implementation:

* The held state of each kind is updated at every decision point whose
  window is valid and whose window program is done. A kind is held when it is
  enabled in ``KIND_EN`` and its gating failed. A kind that goes from not held
  to held raises ``kind_hold`` of ``coef_event_t``. The held state resets to
  not held.
* The limits of a kind count at every decision point that evaluates rows 8
  and 9, directly or after row 5, for every kind that is enabled and not held.
  A kind that finds no fitting *h* raises ``bound_hit`` and increments its
  bound hit count, and a kind that fits clears it. When a count becomes equal
  to ``FAULT_BOUNDS``, ``fault_bound`` is raised with the lowest such kind.
  Counts saturate at 15.
* The degraded hold of the 4-way build follows the included slots latched
  at settle 0 of the decision point's window and the exclusion mask as it is
  in cycle *d* − 1. A kind under the degraded hold counts as held for the
  limits, the detectors and the proposal, but the held state of the gating and
  its ``kind_hold`` event are kept apart from it.
* The detector values of `Re-acquisition` in :doc:`calibration` take the
  full-step updates of the proposal limited in cycles 3584 to 4094, and a
  restart is registered with the outcome of the decision point.
* The check state holds whether the pending commit is fine and whether its
  check has failed once. Both clear at every commit.
* A kind is under the degraded hold when the window left a slot out or the
  mask has a bit set, and the kind is enabled in ``KIND_EN``, as for the
  gating. ``LOG_KIND_DEGRADED`` is raised when a kind goes from not under it
  to under it. ``STATUS.DEGRADED`` shows whether the window of the latest
  decision point left a slot out or its mask in cycle *d* − 1 had a bit set,
  from cycle *d* on and whatever ``KIND_EN`` holds. It stays 0 in the other
  builds.
* A kind's detector values clear at every decision point at which its step
  size shift, from the counts in cycle 3584, is not greater than
  ``RESTART_SHIFT``, whether or not the detectors update there. They also
  clear, with the acquisition counts, in every cycle in which adaptation
  starts to run.
* A solver commit is fine when the step size shift that its limits used for
  each gain and skew kind that it changes (from the counts in cycle 3584) is
  at least ``CHECK_SHIFT``. A commit that changes only the offsets is
  therefore fine. A repeated check takes row 4 with no action and no token.
* The remainders of a kind whose limits fit are written at a decision point
  that takes row 9 or row 10, also when the kind's update is zero, so that a
  residual of less than one unit a window builds up without a commit. Row 8,
  the rows that do not evaluate the limits, a held kind and a kind that finds
  no fitting *h* keep them. The remainder of an excluded channel is not
  written.
* The limits take the remainders as they stand in cycle 3584, as they take
  the acquisition counts, so an adaptation start in that cycle clears both
  before the limits take them. An adaptation start in cycles 3585 to *d* − 1
  clears them when it happens, and the decision point then writes the
  remainders of its limits over the cleared ones. An adaptation start in cycle
  *d* − 1 leaves every acquisition count at zero, whatever the decision point
  confirms.
* A rollback clears every remainder at its decision point, and a restart
  clears the remainders of its kind after the decision point's own action.
* The consecutive rollback count saturates at 15, and ``fault_rollbacks`` is
  raised when it becomes equal to ``FAULT_ROLLBACKS``.
* An acquisition count increments when a solver commit whose update changed
  the kind (a non-zero Δ for at least one channel) is confirmed. Counts clear
  at reset and in every cycle in which adaptation starts to run.
* A rollback token carries the last-good bank and the last-good table map,
  with the lane map and bypass bits of the newest token.
* A solver commit also writes the committed bank into the shadow bank, which
  holds the latest proposal while the solver owns it. A rollback and a
  software commit leave the shadow bank as it is.
* ``row`` of ``coef_event_t`` is the row taken (1 to 10), and for row 5 it is
  the row taken after the confirmation (7 to 10). ``confirm`` marks a
  confirmation, by row 5 or when a software commit is confirmed at its token.

Software tokens
---------------

A software change waits in ``sw_req_i`` (a lane map apply, a shadow commit or
a spare commit) or as a difference between the bypass bits of ``ctrl_i`` and
those of the newest token. The coefficient unit issues a software token in
the first cycle *t* in which a change waits, no token issued in cycles
*t* − 29 to *t* − 1, and no decision point falls in cycles *t* to *t* + 29 (the
sequencer is not in the solve slot at cycle 4066 or later). The decision to
issue is registered at the edge that ends cycle *t* − 1. The token carries the
bypass bits of ``ctrl_i`` in cycle *t* − 1 and every request waiting then, and
``sw_taken_o`` pulses in cycle *t*, after which the register file clears the
requests it carried. A shadow or spare commit request that waits while
adaptation starts to run or freeze is asserted is cancelled instead,
``sw_cancel_o`` pulses, and the request is not carried.

A shadow commit takes the limits of :doc:`calibration` with F = 0 and
u = 0 for every kind on the residual shadow − active, one channel at a time,
before it can travel. Its limits take every remainder as zero, and the token
of a shadow or spare commit clears every remainder. Its limits start in the first cycle *r* in which the
request is seen and again in the cycle after every decision point while it
waits, and the request counts as waiting from cycle *r* + 11M + 206, where *r*
is the latest start. No software token issues while those limits run, so a
change that waits with the commit travels with it. A shadow commit therefore
issues its token at most 11M + 206 cycles later than the other requests. It
counts no bound hit. The limits of the solver's proposal end in cycle
3584 + 11M + 205, which is 3965 at M = 16, and take the
included channels as they are in cycle 3584, and the bound of an offset is
also at most 2^(N+4) − 1, the largest value that a bank entry holds.

The shadow commit and the solver's proposal share one set of limiters, and
the shadow commit has them first. The solver's limits do not start in cycle
3584 while a shadow commit request waits, and a shadow commit whose limits
start stops the solver's limits of the same solve slot, running or ended. A
decision point *d* therefore has no proposal when a shadow commit request
waited (seen, neither carried nor cancelled) in any of the solve slot cycles
3584 to *d* − 1: rows 8 and 9 see no proposal and no kind counts a bound
hit, while the held state is updated as usual. The register file requests a
commit only while adaptation does not run, so this changes a decision only
when adaptation starts to run again before it, which cancels the request. A
spare
commit swaps the spare set with the set of ``spare_chan``. The check that
follows uses the baseline rule of :doc:`calibration`. While a spare commit
request waits, the coefficient unit holds the spare lock.

The register file requests a commit only while adaptation does not run, freeze
is not asserted and no check is pending. At the core's ports a commit that
meets a pending check replaces it: the last-good bank and table map take the
active ones, and the new commit is checked under the baseline rule.

Log order
---------

The health unit writes the log entries (``log_o``, one per cycle). It keeps a
pending bit for every event of the event table of :doc:`health` (for the
retires one per channel, for the kinds one per kind) and in each cycle writes
the first pending entry in the order of that table, so events that occur
together are written in consecutive cycles. An event in cycle *t* sets its
pending bit at the edge that ends cycle *t*, so its entry is written in cycle
*t* + 1 at the earliest. An event that arrives while its pending bit is still
set, other than in the cycle its entry is written, is lost. The window index
of an entry is the one in the cycle it is written. The window entry of a
decision point is raised in cycle *d*, together with the events of the
coefficient unit.

Health
------

The verdict is computed from the full snapshot and from the events seen at
the tap during the period. The reasons that depend on the exclusion mask's
changes (5) and on the dead candidates (10 to 12) come with the exclusion
logic. A software token frame that reaches the tap after the verdict is done
and before the decision point turns it into reason 2. The verdict in cycle
*d* − 1 is final.

The bypass reason uses the bypass bits of the newest token as they are at
settle 0. A token that changes them later within the window is itself a
reason 2.

``FAULT`` holds one bit per fault. A fault event in cycle *t* sets its bit
at the edge that ends cycle *t*, and freeze (``frozen`` of
``core_status_t``) is the OR of the bits, so freeze follows within one
cycle. ``fault_clear_i`` clears the bits it has set at the same edge, and a
bit set by an event at that edge stays set. The overrun fault is raised in
the cycle in which ``overrun_o`` rises.

Adaptation runs while ``ADAPT_EN`` is set, no bypass bit of ``ctrl_i`` is set
and freeze is not asserted. Every change of ``running`` is a change of
ownership, and the core clears the spare in the cycle in which it is seen.

Histogram runs
--------------

``sco_hist`` counts the code frame at the ingress output (``code_frame_o`` of
the datapath), which reaches the statistics tap ``HIST_LEAD`` = 26 cycles
later. ``sco_period`` presents ``ahead_accum_o`` for that frame: it is high in
cycle *t* exactly when ``period_t.phase`` will be ``PHASE_ACCUM`` in cycle
*t* + 26, computed by a second sequencer that runs 26 cycles ahead on the
valid bits at the ingress output (an assertion compares the two).

A start (``hist_start_t``, from the table loop at a decision point or from
the register file for a capture) in cycle *s* clears the RAMs in cycles
*s* + 1 to *s* + 2^(N−1), two counters per word, and the run counts from
cycle *s* + 2^(N−1) + 1 on. A frame at the ingress output in a cycle *t* in
which the run counts is counted when it is valid and ``ahead_accum_o`` is
high. Lane RAM *r* counts lane *s*\ :sub:`c` + *r* · M, where *s*\ :sub:`c`
is the slot whose lane carries channel *c* in the frame's own channel field
(``ctl.chan``), and the ensemble RAM counts lane *i* mod L in the *i*-th
counted frame.

* A run finishes with the frame that brings its samples to 2^``RUN_LOG2``.
  If that frame is at the ingress output in cycle *t*, ``hist_run_t.done``
  pulses in cycle *t* + ``HIST_END_DELAY`` (4), when every increment has
  been written and the five totals hold their final values.
* A run is abandoned in cycle *t* when, in that cycle and while it clears or
  counts (before the frame that finishes it), one of these holds, and
  ``done`` pulses in cycle *t* + 1 with ``abandoned`` and the first cause
  that applies: a frame at the ingress output is not valid while
  ``ahead_accum_o`` is high and the run counts (``LOG_RUN_GAP``), the run's
  channel is excluded (``excluded_o`` of the health unit, ``LOG_RUN_EXCLUSION``),
  or freeze is asserted, the newest lane map differs from the one of the
  cycle before, or ownership changes (``running`` differs from the cycle
  before, ``LOG_RUN_ABANDONED``).
* The records of ``hist_run_t`` (channel, source, totals) hold from the
  ``done`` pulse until the next one. The totals of an abandoned run are those
  counted so far.

``busy_o`` is high from the cycle after a start while the run clears or
counts and until its records are loaded, which is cycle *t* + 3 after a
finishing frame in cycle *t* and cycle *t* + 1 after an abandon in cycle
*t*. No start and no port request arrives while it is high (assertions check
both), and a port request answers two cycles later, with zero data for a
write. The
RAM port (``hist_req_t``, ``hist_rsp_t``) serves one owner: the solver while
adaptation runs, software otherwise. A request in cycle *t* is answered in
cycle *t* + 2 (``HIST_READ_LATENCY``), and a read returns every write
requested in an earlier cycle. The port is not served while a run clears or
counts, and its owner does not use it then.

Table loop
----------

``sco_tloop`` runs the table loop of :doc:`calibration`. It arms runs,
starts the table program, makes the table eligible and drops it, and keeps
the refresh queue. Its cycle rules are these:

* A run is armed at decision point *d* when, in cycle *d* − 1, adaptation
  runs, ``KIND_EN`` bit 3 is set in the configuration in effect, freeze is
  not asserted, the RAMs are free and the channel chosen below is not
  excluded. The start is presented in cycle *d*, with the channel and the
  ``RUN_LOG2``, ``EXC_MIN``, ``ENS_MIN`` and ``SMOOTH_SHIFT`` in effect in
  cycle *d*, which the run and its table program keep (``table_job_t``).
* The channel is the lowest-numbered channel that is queued for a refresh,
  not served (see below) and not excluded, or else the first channel after
  the channel of the previous run, in round-robin order, that is not
  excluded. Before the first run the previous channel is M − 1.
* The RAMs are free from reset, from the cycle after the ``done`` pulse of a
  run that was abandoned, from the cycle after a run was judged invalid, from
  cycle *d* − 1 of the eligibility decision point *d* of a valid run, and
  from the cycle after its table was dropped. A run that ended valid keeps
  them until then, and so does its table program.
* The health unit judges a finished run in the cycle after its ``done``
  pulse (``run_judged_o`` with ``run_valid_o``). *d*\ :sub:`0` is that cycle
  for a valid run of the table loop, or the first later cycle in which the
  spare is free: not locked (``spare_lock``) and not holding a table that
  waits for its commit. The table program starts (``table_start_o``) in
  cycle *d*\ :sub:`0` + 1.
* Let *d*\ :sub:`1` be the first decision point after *d*\ :sub:`0`. Every
  later decision point adds 2^W + 29 to a credit, with W of the period that
  ends there. The eligibility decision point is the first at which the credit
  reaches ``TABLE_BOUND`` = 2^(N+6) + 2^(N−1) + 8. With a constant W it is
  the E-th decision point after *d*\ :sub:`0`, as in :doc:`calibration`.
* In cycle *d* − 1 of the eligibility decision point *d* the table program
  has ended and its verify pass has ended (assertion). If the pass ended with
  ``VERIFY_PASS`` and the spare is verified with tag ``WRITER_SOLVER``, the
  table waits: ``table_ready_o`` is high from cycle *d* − 1 until the
  decision point whose token swaps it (``ACTION_TABLE``), with
  ``table_chan_o`` the run's channel. Otherwise ``verify_fault_o`` pulses in
  cycle *d* − 1 with the channel, and the health unit raises the verify
  fault.
* A valid run whose table is not yet swapped (waiting for the spare, in its
  program or waiting for row 8) is dropped in cycle *t* when its channel is
  excluded, freeze is asserted or ownership changes in cycle *t*, and before
  it waits for row 8 also when adaptation does not run in cycle *t* (ownership
  may have changed between its finishing frame and its verdict). A table
  swapped at decision point *t* is not dropped. On a drop the program is
  aborted (``table_abort_o``), ``table_ready_o`` is low from cycle *t* on, so
  no decision point swaps a dropped table, and
  ``spare_clear_o`` pulses in cycle *t* when the program has started. A
  dropped table frees the spare and the RAMs.
* The queue bit of a channel is set by ``event_o.retire`` and cleared when a
  table swap of that channel is confirmed (``swap_confirm_i``, by row 5 or at
  the token of a software spare commit). Reset clears the queue.
* A queued channel is served, and left out of the queued choice at decision
  point *d*, when in cycle *d* − 1 the RAMs hold a run or a table of that
  channel, or a check of a table swap of that channel is pending. The RAMs
  hold the run from the cycle of the decision point that armed it until the
  cycle of its abandon (``done`` with ``abandoned``), of an invalid
  verdict, of a drop or of a verify fault, and the table waits from the
  eligibility decision point until the cycle of its swap or drop. A channel
  whose run or table ends in one of these ways, or whose swap is rolled back
  or is replaced by a software commit at the core's ports, is chosen again
  from the next cycle on while it stays queued. The round-robin choice
  ignores the queue.

The table program yields to the window program: it runs in chunks of at most
``CHUNK`` = 512 cycles and starts no chunk that could still run at solve slot
cycle 128, so the window program always starts at cycle 128, and the table
program waits while the spare is locked. Its worst-case length is counted
from the microcode and checked by an assertion against 2^(N+6) cycles of
solver time. A change of ownership or ``table_abort_i`` aborts it; it then
writes nothing more.

Exclusion and the rest of health
--------------------------------

* Stuck channels. The health unit registers ``stuck_o`` and the channel field
  of the code frame at the ingress output (the active lane map) of cycle *t*,
  and in cycle *t* + 1 excludes every channel that is stuck by the rule of
  :doc:`health`. The exclusion event is in cycle *t* + 1 and the mask shows it
  from cycle *t* + 2.
* The datapath registers the mask once in its skew unit, so a frame
  presented at ``adc_code_i`` in cycle *c* is filled with the mask that
  ``excluded_o`` holds in cycle *c* + 9 (see :doc:`datapath`).
* Dead channels. The verdict that excludes a dead channel does so in the
  cycle in which ``verdict_t.done`` rises, which is the cycle of the exclusion
  event.
* ``exclude_clear_i`` clears mask bits at the edge that ends its cycle, and a
  bit set by an exclusion at the same edge stays set. A test that finds a
  channel whose bit is set in that cycle excludes nothing new, so a channel
  that stays stuck keeps its bit through a clear with no new event.
* An exclusion that leaves two or more channels excluded raises the exclusion
  fault in the cycle of its exclusion event, with the channel just excluded
  (the lowest, when several are excluded in one cycle).
* Reason 5 holds when the mask changed between settle 0 and the cycle before
  ``done`` rises. The included slots are latched at settle 0 (as above).
* Run verdicts. In the cycle after a ``done`` pulse the health unit judges a
  finished run (``LOG_RUN_FEW_CODES``, then ``LOG_RUN_RAIL``) and logs an
  invalid or abandoned run with its cause and channel; that cycle is the
  event cycle of the entry. Captures are judged and logged the same way.
* The verify fault is raised in the cycle of ``verify_fault_o`` of the table
  loop, and the exclusion fault as stated. Every fault event at its source in
  cycle *t* sets its bit at the edge that ends cycle *t*, except that the
  stuck test adds its register stage, so freeze follows a fault condition
  within ``FREEZE_BOUND`` = 3 cycles.
* The fault log FIFO holds 32 ``log_entry_t``. The entry of ``log_o`` is
  pushed in its cycle. ``log_pop_i`` removes the head at the edge that ends
  its cycle; a pop of an empty log does nothing; a push into a full log at
  the edge of a pop is kept; any other push into a full log is dropped,
  ``log_lost_o`` pulses in that cycle and the overflow flag is set until
  ``log_overflow_clear_i`` (a set at the same edge wins).

Interrupt events
----------------

``irq_event_o`` has one bit per ``IRQ_RAW`` bit (``IRQ_*`` of the package)
and pulses in the cycle of the event: a ``FAULT`` bit rises, ``log_o`` is
pushed into the log, ``log_lost_o``, ``verdict_t.done`` rises, a token
commits (``ACTION_COMMIT``, ``ACTION_TABLE`` or a software commit), a token
rolls back, ``event_o.confirm``, an ``EXCLUDE`` bit rises, ``parity_chan_o``
is not zero, a verify pass started by ``verify_start_i`` ends, a capture
ends (its ``done`` pulse), ``sw_taken_o``, ``overrun_o`` is high (in every
overrun cycle, while the overrun fault is raised only where it begins).

Ports
-----

.. list-table:: ``sco_core``
   :header-rows: 1
   :widths: 24 6 22 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - frame clock, synchronized reset
   * - ``adc_valid_i``, ``adc_code_i``, ``adc_ovr_i``
     - in
     -
     - converter frame, as at ``sco_top``
   * - ``m_axis_*``
     -
     -
     - stream, as at ``sco_top``
   * - ``cfg_i``
     - in
     - ``cal_cfg_t``
     - configuration registers
   * - ``ctrl_i``
     - in
     - ``ctrl_t``
     - ``CTRL``: adaptation enable and bypass bits
   * - ``sw_req_i``
     - in
     - ``sw_req_t``
     - software changes waiting for a token
   * - ``sw_taken_o``, ``sw_cancel_o``
     - out
     - logic
     - the waiting requests were carried by a token, or cancelled
   * - ``shadow_wr_i``
     - in
     - ``shadow_wr_t``
     - write of one shadow entry (value in the low bits, as in
       ``COEF_OFFSET``, ``COEF_GAIN`` and ``COEF_SKEW``)
   * - ``fault_clear_i``
     - in
     - ``logic [6]``
     - clear ``FAULT`` bits
   * - ``overrange_clear_i``
     - in
     - logic
     - clear the over-range counters
   * - ``snap_req_i``, ``snap_gnt_o``, ``snap_rsp_o``
     -
     - ``stats_req_t``, logic, ``stats_rsp_t``
     - software reader of the snapshot port
   * - ``tbl_*``, ``spare_clear_i``, ``verify_start_i``, ``spare_status_o``
     -
     -
     - software side of the spare port, as at ``sco_datapath``
   * - ``stuck_o``, ``overrange_count_o``, ``parity_chan_o``, ``overrun_o``
     - out
     -
     - as at ``sco_datapath``
   * - ``status_o``
     - out
     - ``core_status_t``
     - phase, window index, running, frozen, check pending, token flags,
       faults, exclusion mask and included slots
   * - ``generation_o``
     - out
     - ``generation_t``
     - generation of the newest token
   * - ``shadow_o``, ``active_o``, ``lastgood_o``
     - out
     - ``coef_bank_t``
     - the three banks
   * - ``token_o``
     - out
     - logic
     - a token is presented to the datapath in this cycle
   * - ``verdict_o``
     - out
     - ``verdict_t``
     - verdict of the current solve slot
   * - ``event_o``
     - out
     - ``coef_event_t``
     - decision and token events
   * - ``log_o``
     - out
     - ``log_event_t``
     - log entry written in this cycle

.. list-table:: unit ports (clock and reset omitted)
   :header-rows: 1
   :widths: 14 26 6 22 32

   * - Unit
     - Port
     - Dir
     - Type
     - Meaning
   * - period
     - ``tap_valid_i``
     - in
     - logic
     - valid bit of the frame at the tap
   * -
     - ``cfg_i``, ``cfg_o``
     -
     - ``cal_cfg_t``
     - configuration written and in effect
   * -
     - ``period_o``
     - out
     - ``period_t``
     - period of the tap frame
   * - stats
     - ``frame_i``
     - in
     - ``sample_frame_t``
     - frame at the tap
   * -
     - ``period_i``, ``cfg_i``
     - in
     -
     - period and configuration in effect
   * -
     - ``included_i``
     - in
     - ``logic [M]``
     - included slots, as at settle 0
   * -
     - ``snap_req_i``, ``snap_gnt_o``
     -
     - ``stats_req_t [4]``, ``logic [4]``
     - readers in ``reader_e`` order
   * -
     - ``snap_rsp_o``
     - out
     - ``stats_rsp_t``
     - response, two cycles after the grant
   * - solver
     - ``period_i``, ``cfg_i``, ``included_i``
     - in
     -
     - as above
   * -
     - ``running_i``
     - in
     - logic
     - adaptation runs. Its fall aborts the program
   * -
     - ``lanemap_i``, ``gain_i``
     - in
     - ``lanemap_t``, ``coef_bank_t``
     - newest lane map and active gains
   * -
     - ``snap_req_o``, ``snap_gnt_i``, ``snap_rsp_i``
     -
     -
     - snapshot reader
   * -
     - ``proposal_o``
     - out
     - ``proposal_t``
     - residuals by channel and held kinds. ``done`` clears at the decision
       point
   * -
     - ``busy_o``, ``arith_fault_o``
     - out
     - logic
     - program running, arithmetic fault event
   * - coef
     - ``period_i``, ``cfg_i``, ``ctrl_i``, ``running_i``, ``frozen_i``
     - in
     -
     - as above
   * -
     - ``included_i``, ``excluded_i``
     - in
     - ``logic [M]``
     - included slots and excluded channels
   * -
     - ``proposal_i``, ``verdict_i``
     - in
     -
     - from the solver and the health unit
   * -
     - ``parity_chan_i``
     - in
     - ``logic [M]``
     - retire requests
   * -
     - ``sw_req_i``, ``shadow_wr_i``, ``sw_taken_o``, ``sw_cancel_o``
     -
     -
     - software requests
   * -
     - ``snap_req_o``, ``snap_gnt_i``, ``snap_rsp_i``
     -
     -
     - snapshot reader for the metric
   * -
     - ``token_o``, ``pending_o``
     - out
     - logic, ``generation_t``
     - to the datapath. ``pending_o`` is the newest generation
   * -
     - ``spare_lock_o``
     - out
     - logic
     - spare lock
   * -
     - ``shadow_o``, ``active_o``, ``lastgood_o``
     - out
     - ``coef_bank_t``
     - banks
   * -
     - ``event_o``, ``check_pending_o``, ``token_flight_o``, ``token_wait_o``
     - out
     -
     - events and status
   * - health
     - ``period_i``, ``cfg_i``, ``frame_i``
     - in
     -
     - as above
   * -
     - ``bypass_i``
     - in
     - ``bypass_t``
     - bypass bits of the newest token
   * -
     - ``event_i``, ``arith_fault_i``, ``overrun_i``
     - in
     -
     - events of the coefficient unit, the solver and the egress
   * -
     - ``verify_fault_i``, ``verify_chan_i``, ``run_log_i``
     - in
     - logic, ``chan_t``, ``log_event_t``
     - verify fault of a solver table and histogram run entries, from the
       table loop (held low until it is built)
   * -
     - ``fault_clear_i``
     - in
     - ``logic [6]``
     - clear ``FAULT`` bits
   * -
     - ``snap_req_o``, ``snap_gnt_i``, ``snap_rsp_i``
     -
     -
     - snapshot reader
   * -
     - ``verdict_o``
     - out
     - ``verdict_t``
     - verdict, ``done`` clears at the decision point
   * -
     - ``included_o``, ``excluded_o``
     - out
     - ``logic [M]``
     - included slots, latched at settle 0, and excluded channels
   * -
     - ``fault_o``, ``frozen_o``, ``log_o``
     - out
     -
     - fault bits, freeze and the log entry of this cycle

.. list-table:: unit ports of the table loop (clock and reset omitted)
   :header-rows: 1
   :widths: 14 26 6 22 32

   * - Unit
     - Port
     - Dir
     - Type
     - Meaning
   * - period
     - ``ahead_accum_o``
     - out
     - logic
     - the frame at the ingress output will be an accumulation frame at the
       tap
   * - hist
     - ``frame_i``, ``ahead_accum_i``
     - in
     - ``code_frame_t``, logic
     - frame at the ingress output
   * -
     - ``start_i``
     - in
     - ``hist_start_t``
     - start of a run or capture
   * -
     - ``frozen_i``, ``owner_change_i``, ``lanemap_i``, ``excluded_i``
     - in
     - logic, logic, ``lanemap_t``, ``logic [M]``
     - abandon causes; ``lanemap_i`` is the newest lane map
   * -
     - ``req_i``, ``rsp_o``
     -
     - ``hist_req_t``, ``hist_rsp_t``
     - RAM port of the owner
   * -
     - ``run_o``, ``busy_o``
     - out
     - ``hist_run_t``, logic
     - last run, a run clears or counts
   * - tloop
     - ``period_i``, ``cfg_i``, ``running_i``, ``frozen_i``, ``excluded_i``
     - in
     -
     - as above
   * -
     - ``event_i``, ``spare_lock_i``, ``spare_status_i``
     - in
     - ``coef_event_t``, logic, ``spare_status_t``
     - decisions, lock and spare state
   * -
     - ``run_i``, ``run_judged_i``, ``run_valid_i``
     - in
     - ``hist_run_t``, logic, logic
     - run end and its verdict
   * -
     - ``hist_start_o``
     - out
     - ``hist_start_t``
     - armed run
   * -
     - ``table_start_o``, ``table_job_o``, ``table_abort_o``, ``table_done_i``
     -
     - logic, ``table_job_t``, logic, logic
     - table program control; ``table_done_i`` pulses when the program has
       written every pair and started its verify pass
   * -
     - ``swap_confirm_i``, ``swap_chan_i``
     - in
     - logic, ``chan_t``
     - a table swap (by row 8 or a software spare commit) is confirmed
   * -
     - ``table_ready_o``, ``table_chan_o``
     - out
     - logic, ``chan_t``
     - eligible verified table, to the coefficient unit
   * -
     - ``busy_o``
     - out
     - logic
     - the loop holds a valid run's table (``table_busy_o`` of the core)
   * -
     - ``verify_fault_o``, ``verify_chan_o``
     - out
     - logic, ``chan_t``
     - verify fault event
   * -
     - ``spare_clear_o``
     - out
     - logic
     - clear the spare of a dropped table
   * - coef
     - ``sw_commit_o``, ``swap_confirm_o``, ``swap_chan_o``
     - out
     - logic, logic, ``chan_t``
     - a software token commits, a table swap is confirmed and its channel
   * - solver
     - ``table_start_i``, ``table_job_i``, ``table_abort_i``, ``table_done_o``
     -
     -
     - table program control, as at the table loop
   * -
     - ``hist_req_o``, ``hist_rsp_i``
     -
     - ``hist_req_t``, ``hist_rsp_t``
     - histogram RAM port
   * -
     - ``tbl_req_o``, ``tbl_ready_i``, ``tbl_refused_i``, ``spare_lock_i``
     -
     - ``tbl_req_t``, logic, logic, logic
     - spare port, shared with software by ownership
   * -
     - ``verify_start_o``, ``table_busy_o``
     - out
     - logic
     - verify pass of the written table, program running
   * - health
     - ``stuck_i``, ``lane_chan_i``
     - in
     - ``logic [L]``, ``chan_t [L]``
     - ingress stuck flags and the channel field of the code frame
   * -
     - ``exclude_clear_i``
     - in
     - ``logic [M]``
     - ``EXCLUDE`` W1C
   * -
     - ``run_i``, ``run_judged_o``, ``run_valid_o``
     -
     - ``hist_run_t``, logic, logic
     - run verdict, in the cycle after ``done`` (replaces ``run_log_i``)
   * -
     - ``log_pop_i``, ``log_overflow_clear_i``
     - in
     - logic
     - fault log readout
   * -
     - ``log_head_o``, ``log_count_o``, ``log_overflow_o``, ``log_lost_o``
     - out
     - ``log_entry_t``, ``logic [6]``, logic, logic
     - oldest entry, entries held, overflow flag, an entry dropped

``sco_core`` adds these ports for the register file: ``exclude_clear_i``,
``log_pop_i``, ``log_overflow_clear_i``, ``log_head_o``, ``log_count_o``,
``log_overflow_o``, ``hist_capture_i`` (``hist_start_t``, run length taken
from the configuration in effect), ``hist_req_i``, ``hist_rsp_o``,
``hist_run_o``, ``hist_busy_o``, ``irq_event_o`` (``logic [NUM_IRQ]``),
``table_busy_o`` (the table loop holds a table from the start of its program
until it is swapped or dropped) and ``snap_copy_o`` (``logic [2]``, pulses in
the cycle in which the half (bit 0) or the full (bit 1) snapshot is complete,
accumulation frame 2^(W−1) + 127 and solve slot cycle 128, taken from the
period).

The register file drives the configuration, ``ctrl_i`` and the software
requests of ``sw_req_i`` from registers, so a write shows at these ports from
the first access cycle on. Every one-cycle request (``shadow_wr_i``,
``fault_clear_i``, ``exclude_clear_i``, ``log_pop_i``,
``log_overflow_clear_i``, ``overrange_clear_i``, ``spare_clear_i``,
``verify_start_i``, ``hist_capture_i``) and the first cycle of a port request
(``tbl_req_i``, ``hist_req_i``, ``snap_req_i``) are presented in the setup
cycle that ends at the edge that takes the access, so the core acts on them at
that edge. These are combinational paths from the APB inputs into the core;
every output of ``sco_top`` stays driven by a flip-flop.

The spare port of ``sco_datapath`` takes the solver's requests while
adaptation runs and the software's otherwise, and a verify pass starts from
either.
