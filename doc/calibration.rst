Calibration
===========

Calibration measures the corrected stream over windows, solves for the
residual errors of every channel and changes coefficients and tables only at
decision points. A decision point closes every calibration period. It falls on
a frame fixed by the configuration, by frame validity, by window verdicts and
by APB writes, and never by the run time of the solver, so a model that sees
the same frames and writes issues the same tokens on the same frames. Every
commit is checked over the following valid window and is rolled back when the
residual spread got worse.

The statistics and the solver are specified in :doc:`estimators`, window
verdicts, exclusion, faults and freeze in :doc:`health`, and the registers in
:doc:`interface`.

Calibration period
------------------

A period is a sequence of frames counted at the statistics tap (the skew
output, which a frame presented at the converter port in cycle *c* reaches in
cycle *c* + 28). A decision point is the last cycle of a period, and the next
period starts in the following cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Phase
     - Frames
     - Use
   * - transit
     - 27
     - frames presented before the decision point, still in the pipeline.
       Not accumulated
   * - settle
     - 2
     - settle 0 is the first valid frame at the statistics tap after the
       transit phase, settle 1 is the frame after it. Not accumulated
   * - accumulation
     - 2^W
     - accumulated by the statistics. Frames 0 to 2^(W−1) − 1 are the first
       half, and the rest are the second half
   * - solve slot
     - S = 4096
     - the solver, the health unit and the coefficient unit work on the
       snapshots. Its last cycle is the decision point

Settle 0 waits for a valid frame, so a period does not advance while no
traffic arrives. Every later phase counts cycles whether or not their frames
are valid, and a frame that is not valid makes the window invalid (see
:doc:`health`). When a decision point issues a token, the token frame is the
first frame of the next period that reaches the statistics tap after the
transit phase, so the settle frames and the window are processed with the new
generation in every stage. The two settle frames hold the reach of the skew
passes and of the adjacent-difference sums into older frames.

After reset the first period starts in the first cycle after reset with no
transit phase, and its settle 0 is the first valid frame to reach the
statistics tap. Without gaps at settle 0 a period lasts 2^W + S + 29 cycles,
which is 69,661 cycles at W = 16. Fifteen periods take 1,044,915 cycles, which
is within the 16 · 2^16 = 1,048,576 cycles of the convergence target counted
from the first valid frame.

``WINDOW_LOG2`` is read at each decision point and at reset, and it sets W for
the period that follows. The window index of a period is the number of
windows that have ended since reset, modulo 2^16, where a window ends with
the last frame of its accumulation phase. It tags fault log entries and
snapshots.

Snapshots
~~~~~~~~~

The statistics copy their running sums into the half snapshot after the last
frame of the first half, and into the full snapshot after the last frame of
the accumulation phase, each in one cycle. Both snapshots then stay unchanged
until the same point of the next period. The solver, the health unit and the
coefficient unit read both snapshots during the solve slot.

Work in the solve slot
~~~~~~~~~~~~~~~~~~~~~~

The window verdict, the proposal and the metric are all ready before the
decision point.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Work
     - Unit
     - Budget
   * - window verdict, exclusion of a dead channel
     - ``sco_health``
     - complete within 1024 cycles of the solve slot start
   * - window program (proposal)
     - ``sco_solver``
     - starts when the running table program chunk ends, at most 512 cycles
       after the solve slot start, and completes within S − 512 cycles of
       the solve slot start
   * - metric
     - ``sco_coef``
     - complete within 1024 cycles of the solve slot start
   * - limits
     - ``sco_coef``
     - complete within the last 512 cycles of the solve slot

An assertion checks each budget. A window program that has not completed by
the end of its budget raises the arithmetic fault and its proposal is dropped.
The window program runs while adaptation runs, on every window. Its result is
used only when the window is valid.

Decision points
---------------

A decision point does at most one of these things, and issues at most one
token:

* commit the proposal of the window that ended in this period,
* commit a verified table swap,
* roll back the commit under check,
* retire one or more tables,
* nothing.

The choice follows the first row of this table whose condition holds. A
cancellation and a retire share one token (row 2), which is the only case in
which one token carries two changes. State changes listed as "then" happen at
the same decision point.

.. list-table::
   :header-rows: 1
   :widths: 5 45 50

   * - Row
     - Condition
     - Action
   * - 1
     - a check is pending and freeze is asserted
     - roll back, log ``LOG_ROLLBACK_CANCEL``, then retire every channel
       whose retire is requested
   * - 2
     - a check is pending and, since its commit, a retire was requested or
       the exclusion mask changed
     - roll back, log ``LOG_ROLLBACK_CANCEL``, then retire every channel
       whose retire is requested
   * - 3
     - a retire is requested
     - retire every channel whose retire is requested
   * - 4
     - a check is pending, this window is valid and its metric is worse than
       the baseline (see `Residual-spread metric`_)
     - roll back, log ``LOG_ROLLBACK_METRIC``. A fine commit whose check has
       not failed before is not rolled back: its check is repeated over the
       next valid window, and ``LOG_CHECK_REPEAT`` is logged
   * - 5
     - a check is pending, this window is valid and its metric is not worse
     - confirm the commit, then continue with rows 7 to 10
   * - 6
     - a check is pending and this window is invalid
     - age the check. At ``CHECK_TIMEOUT`` roll back and log
       ``LOG_ROLLBACK_TIMEOUT``, otherwise nothing
   * - 7
     - freeze is asserted, or adaptation does not run, or this window is
       invalid
     - nothing
   * - 8
     - a table is eligible and verified, and the last commit was a
       coefficient commit or this window has no proposal
     - commit the table swap
   * - 9
     - this window has a proposal
     - commit the proposal
   * - 10
     - otherwise
     - nothing

A window has a proposal when at least one kind enabled in ``KIND_EN`` is not
held and its limited update (see `Limits`_) changes at least one channel. The
last commit is a coefficient commit after reset, so a table may take the
first decision point. Coefficient updates and table swaps never share a
decision point, and neither can starve the other.

A retire is requested for a channel when one of its lanes had a parity error
on a valid frame (``parity_chan_o``) since the previous decision point. A
retire clears the valid bit of the channel's set in the next generation, so
its lanes use delta 0, and queues a refresh of its table (see `Table loop`_).
A retire under freeze is allowed, because it only removes a table that is
known to be damaged. Each retired channel logs ``LOG_TABLE_RETIRE``.

Commit and check
----------------

The coefficient unit holds three banks of offset, gain and skew for every
channel: shadow, active and last-good. It also holds the active and last-good
table maps. At reset all three banks hold identity coefficients and both
table maps hold the reset table map.

A commit copies the limited proposal (or a verified table swap) into the
pending generation and issues the token. The bank that was active stays in
last-good. The check state records the kind of commit (coefficients or
table, and for a table its channel), the baseline metric and an age of zero.
While the check is pending nothing else commits.

The check window is the first valid window after the commit. All of it runs
on the new generation, because the token frame comes before settle 0 of the
next period. Its decision point compares its metric with the baseline
(rows 4 and 5). The same window also yields the next proposal, which may
commit at that decision point after the confirmation.

Confirmation copies the active bank and the active table map into last-good.
Rollback issues a token whose generation holds the last-good bank and the
last-good table map. A rolled back table set becomes the spare again, with
its contents unchanged, and the token clears its writer tag and verified bit
as for any change of the spare. The spare lock of a table swap ends as
described in `Table loop`_. The proposal of the window whose decision point
rolls back is dropped.

A solver commit is fine when the gain and skew kinds that it changes each
have a step size shift *u* of at least ``CHECK_SHIFT`` (see `Step size`_).
The offsets do not count, because the metric hardly sees them. Software
commits and table swaps are never fine. The metric of one window cannot tell a fine
commit from the one before it, because the change that such a commit makes is
smaller than the spread of the metric between two windows. A fine commit whose
check window has a worse metric therefore keeps its check pending, with the
same baseline and age, and is rolled back only when the next valid window is
worse as well. No other commit is made while the check is repeated. A bad
commit that is not fine is rolled back at its first check window, as before.

A rollback for a worse metric increments the consecutive rollback count, and
a confirmation clears it. A repeated check does not count. The count reaching ``FAULT_ROLLBACKS`` raises the
rollback fault. Rollbacks for time-out or cancellation leave the count
unchanged.

Limits
------

A proposal carries, for each kind, a residual vector with one value per
channel in an extended unit of the coefficient, 2^−F of it (see
:doc:`estimators`). Excluded channels have residual 0. The coefficient unit
turns each kind's residual into an update separately, with the step size
shift *u* of that kind (see `Step size`_):

1. The mean over the included channels, ⌊Σr\ :sub:`c` / M\ :sub:`I`⌋ with
   M\ :sub:`I` the number of included channels, is subtracted from the
   residual of every included channel.
2. For *h* = 0, 1, …, ``HALVINGS_MAX``, with *k* = F + *u* + *h*:

   a. every included channel takes x\ :sub:`c` = ``rnd``\ (r\ :sub:`c`,
      *k* − 16) + ρ\ :sub:`c`, in units of 2^−16 of the coefficient, where
      ρ\ :sub:`c` is the channel's remainder (see below) and a negative
      shift is a shift to the left,
   b. the mean over the included channels, ⌊Σx\ :sub:`c` / M\ :sub:`I`⌋,
      is subtracted from x\ :sub:`c` of every included channel,
   c. every included channel takes Δ\ :sub:`c` = ``rnd``\ (x\ :sub:`c`,
      16), and every excluded channel takes Δ\ :sub:`c` = 0,
   d. the residue −ΣΔ\ :sub:`c` is added to Δ of the lowest-numbered
      included channel, so that the update sums to exactly zero,
   e. the update fits when every included channel has \|Δ\ :sub:`c`\| no
      greater than the step limit and its new value within the bound.

3. The first *h* at which the update fits gives the committed update, and
   every included channel's remainder becomes ρ\ :sub:`c` = x\ :sub:`c` −
   Δ\ :sub:`c` · 2^16 when the update commits. When no *h* fits, the kind
   keeps its active values and remainders, logs ``LOG_KIND_BOUND`` with the
   kind in the channel field (0 offset, 1 gain, 2 skew) and counts a bound
   hit.

The remainders carry the part of each update that the coefficient's unit
cannot hold into the next commit, so that a settled kind follows a residual
of less than one unit per window instead of rounding it away. After step 3b
the remainders of a kind sum to between 0 and M\ :sub:`I` − 1, and each
remainder stays within ±(M/2 + 1) · 2^16, so 22 bits hold it. An excluded
channel keeps its remainder. Every remainder returns to zero at reset,
whenever the acquisition counts return to zero, at every rollback and at
every software commit, and the remainders of a kind return to zero at its
restart.

.. list-table::
   :header-rows: 1
   :widths: 14 14 22 24 26

   * - Kind
     - F
     - Step limit
     - Bound on the new value
     - Center
   * - offset
     - 20 − N
     - ``OFFSET_STEP``
     - \|offset\| ≤ ``OFFSET_LIMIT``
     - 0
   * - gain
     - 20
     - ``GAIN_STEP``
     - \|gain − 131072\| ≤ ``GAIN_LIMIT``
     - 131072 (1.0)
   * - skew
     - 4
     - ``SKEW_STEP``
     - \|skew\| ≤ ``SKEW_LIMIT``
     - 0

Because every update of every kind sums to zero over all channels, the skews
of the M channels always sum to exactly zero, the gains always average
exactly 1.0, and the offsets keep their mean of zero, starting from reset.
The common offset, gain and delay of the converter are signal properties that
the block never changes. Excluded channels keep their values and stay in
these sums. A kind that fits its limits after a bound hit clears its bound
hit count, and the count reaching ``FAULT_BOUNDS`` raises the bound fault.
An assertion checks after every token that every active value is within its
bound and that the skews sum to zero.

Step size
~~~~~~~~~

Each kind has an acquisition count *n*, the number of confirmed solver
commits that updated that kind, which saturates at 65535. The step size
shift of the kind is *u* = min(⌊log\ :sub:`2`\ (*n* + 1)⌋, ``MU_SHIFT_MAX``),
with one field of ``MU_SHIFT_MAX`` for each kind, so the first commit takes
the whole residual and later commits average over roughly *n* windows until
the step reaches 2^−``MU_SHIFT_MAX``. The counts return to zero at reset, at a
restart of the kind (see `Re-acquisition`_) and whenever adaptation starts to
run (``ADAPT_EN`` set, freeze ended or bypass cleared).

The schedule exists because a single window does not average broadband
traffic well. A signal with a continuous spectrum adds a random part to every
slot statistic (see :doc:`estimators`), and the committed values carry the
average of that part over the windows that the step spans. The fine settled
step of the gains and skews is what brings their error on broadband traffic
below target 1. The offsets settle at a coarser step of 1/128, because their
random part is smaller: on Gaussian traffic of 512 LSB RMS from 108 MHz to
1794 MHz at W = 16, the tapered slot means carry 1.6 LSB RMS of random error,
which a step of 1/128 averages to 0.1 LSB RMS. A step of 1/16 left 0.29 LSB
RMS, and offset spurs of the flat band noise of :doc:`verification` that
reached −69.4 dBFS in single windows.

An update smaller than one unit of the coefficient is carried in the
channel's remainder (see `Limits`_) until it reaches a unit, so a settled
kind corrects a residual error of any size at the rate of its step, on
traffic without noise as on broadband traffic.

Re-acquisition
~~~~~~~~~~~~~~

A settled kind follows a step change of the converter's errors only at its
fine step. Each kind therefore has a detector per channel, which restarts the
acquisition of the kind when its residual stays away from zero. The detector
takes the full-step update of every included channel, d\ :sub:`c` =
``rnd``\ (r\ :sub:`c`, F), from the mean-removed residual of step 1 of
`Limits`_, clamped to ±32767. Excluded channels take d\ :sub:`c` = 0. With
S = ``RESTART_SHIFT``, each detector value a\ :sub:`c` (24 bits, signed) is
updated as

.. code-block:: text

   a_c = a_c + d_c − (a_c >>> S)          (>>> is an arithmetic shift)

so that a constant residual d gives a\ :sub:`c` = d · 2^S. Because
\|d\ :sub:`c`\| ≤ 32767 and S ≤ 7, \|a\ :sub:`c`\| stays below 2^22 and
never overflows. The detectors of a
kind run only while its step size shift *u* is greater than S, and are zero
otherwise. They update at every decision point that evaluates rows 8 to 10,
directly or after row 5, for every kind that is enabled and not held. When
the kind's limit ``RESTART_OFFSET``, ``RESTART_GAIN`` or ``RESTART_SKEW`` is
not zero and \|a\ :sub:`c`\| > limit · 2^S for some channel, the kind
restarts at that decision point: after the decision point's own action, its
acquisition count and every detector value of the kind return to zero, and
``LOG_RESTART`` is logged with the kind in the channel field. The next commit
of the kind then takes the whole residual, and the schedule starts again. A
limit of zero turns the restart of its kind off.

The limits are set well above the spread of the averaged residual on
broadband traffic at W = 16, so noise does not restart a kind. On both kinds
of broadband traffic of :doc:`verification` the 2^−4 average of the
full-step updates stays below 156 gain units and 111 skew units, against the
reset limits of 512 (``make model-broadband``). Their unit is the
coefficient's, as for the step limits. At a smaller W the random part of the
residual grows as 2^((16 − W)/2), and software that runs the loop at a
smaller W raises the limits to match. ``RESTART_OFFSET`` resets to 0, so the
offsets never restart. At their settled step they follow a step of the
converter's offsets with a time constant of 128 windows, which needs no
restart. Software changes ``RESTART_SHIFT`` only while
adaptation is stopped, because the detector values keep the scale of the old
shift until they clear when adaptation starts to run.

Broadband traffic and drift
~~~~~~~~~~~~~~~~~~~~~~~~~~~

On broadband traffic the error of the committed values is the average of the
random part of the residual over the windows that the step spans, so it falls
by about 3 dB for each step of ``MU_SHIFT_MAX`` once the schedule has reached
it. At the reset fields the offsets reach their step of 1/128 after 127
confirmed commits and the gains and skews their step of 1/1024 after 1023.
The loop is specified, at W = 16 and from reset with converter errors within
the ranges of target 1, to hold every interleaving spur of the committed
coefficients below −73 dBFS (target 1 with 3 dB to spare) from window 2048 on,
on both kinds of broadband traffic of :doc:`verification`, in the (16, 12),
(8, 12) and (4, 12) builds. The reset fields come from the model's closed
loop. With the gains and skews at 8, the DOCSIS-like band left spurs of up to
−70.3 dBFS after settling, and with the offsets at 4, the offsets' own spurs
on the flat band noise reached −69.4 dBFS after window 1024.

A settled loop follows a slow drift of the converter's errors with a lag of
about 2^``MU_SHIFT_MAX`` windows times the drift per window. The
specification takes a skew drift of at most 0.05 ps/K and a gain drift of at
most 0.01 %/K for the converter, and a die temperature slew of at most 1 K/s.
A window of W = 16 lasts 174 µs, so that is 9 · 10^−6 ps of skew and
1.7 · 10^−8 of gain per window. At the reset fields the lag of a drift of
2.5 · 10^−5 ps and 1.5 · 10^−7 per window is 0.026 ps and 1.5 · 10^−4, far
below target 1, and the largest drift that the settled loop tracks within
target 1 is estimated at 10^−4 ps of skew and 6 · 10^−7 of gain per window,
whose lag of 0.1 ps and 6 · 10^−4 leaves spurs near −70 dBFS at 1.8 GHz. A
step of the converter's errors within the ranges of target 1 is followed at
the settled step with a time constant of about 1024 windows, so a step that
lifts the averaged residual above a restart limit (a step of up to ±1 ps of
skew and ±0.5% of gain lifts it to about 680 units, against 512) restarts its
kind, which then acquires again as from reset. The specification requires
every spur below −70 dBFS again within 400 windows of such a step.

Residual-spread metric
----------------------

The metric is computed by the coefficient unit from the full snapshot, with
its own sequential arithmetic and independent of the solver. Let P1 be the
set of slots *s* for which slots *s* − 1 and *s* are both included (pair *s*
joins slot *s* − 1 to slot *s*, and slot −1 is slot M − 1), *n* its size,
e\ :sub:`s` the ``STAT_DIFF`` sum of slot *s* and T = Σ e\ :sub:`s` over P1:

.. code-block:: text

   dev = Σ_{s ∈ P1} | n · e_s − T |
   metric = floor(dev · 2^16 / (n · T))           (0 when T = 0)

The metric is the mean absolute relative deviation of the adjacent-difference
energies in units of 2^−16. The check fails when

.. code-block:: text

   metric_check > metric_base + (metric_base >> METRIC_MARGIN) + METRIC_FLOOR

The margin absorbs the change of signal between two windows, and the floor
the statistical spread of the metric. On Gaussian traffic at W = 16 the
metric of a calibrated converter is about 235 with a standard deviation of
63, and 0.3 ps RMS of skew error raises it to about 570. On a pure tone a
calibrated converter gives a metric below 10, and the same skew error about
600. The metric measures mainly skew and gain errors. It hardly sees offset
errors, which the gating, the bounds and the step limits protect instead.

Degraded mode
-------------

With a channel excluded in the 4-way build, the three included slots cannot
separate an interferer from in-band traffic. An interferer at exactly 3fs/8
reads in those slots as a tone at fs/8 does, and a tone at exactly fs/8 at a
fixed phase reads as a pattern of gain and skew errors. Every check on the
window sums passes such a window, so the estimates of gain and skew are not
observable there. In the 4-way build, the gain and skew kinds therefore hold
at every decision point whose window left a slot out or at which any bit of
the exclusion mask is set, as a kind held by its gating does, and
``STATUS.DEGRADED`` is set. The window's own set of included slots counts as
well as the mask, because the mask can change after the window's estimates
were made. Each of the two
kinds logs ``LOG_KIND_DEGRADED`` when it enters this hold. Offsets and tables
go on adapting, because a slot mean is not moved by a tone off the multiples
of fs/M. The hold ends at the first decision point whose window had every slot
included and at which the mask is clear, and the acquisition counts of gain
and skew are left as they were.

Table loop
----------

The table loop refreshes one channel's correction table at a time through the
spare set. A histogram run counts the raw codes of the channel (see
:doc:`estimators`). At its end the health unit judges the run, and a valid run
is handed to the solver's table program, which writes the new table into the
spare set, all copies at once, with writer tag ``WRITER_SOLVER``, and starts a
verify pass.

Runs are armed at decision points. A run is armed when adaptation runs, table
updates are enabled in ``KIND_EN``, the histogram RAMs are free and an
included channel can be chosen. The channel is the lowest-numbered channel
with a queued refresh that is not already being served (see below), or else
the next included channel after the channel of the previous run, in
round-robin order. The RAMs are free from reset, after a
run that ended invalid or was abandoned, and from the eligibility decision
point of the previous valid run on.

The table program starts when the run has ended valid and the spare is free,
which means not locked and not holding a verified table that waits for its
commit. Let *d*\ :sub:`0` be the cycle in which the run ended or the cycle in
which the spare became free, whichever is later. The table becomes eligible
at the E-th decision point after *d*\ :sub:`0`, with

.. code-block:: text

   E = 1 + ceil((2^(N+6) + 2^(N−1) + 8) / (2^W + 29))

2^(N+6) cycles bound the table program, 2^(N−1) + 8 bound the verify pass,
and 2^W + 29 is the least solver time that a period leaves to the table
program after the window program and one chunk. An assertion checks that
program and verify pass have finished at the eligibility decision point.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - E
     - W = 10
     - W = 12
     - W = 16
     - W = 18
   * - N = 10
     - 64
     - 18
     - 3
     - 2
   * - N = 12
     - 252
     - 66
     - 6
     - 3
   * - N = 14
     - 1005
     - 258
     - 18
     - 6

From the eligibility decision point on, a verified table waits in the spare
until row 8 commits it. A waiting table is dropped, and the spare is cleared,
when its channel is excluded, when ownership changes or when freeze is
asserted. A verify pass that does not pass raises the verify fault.

A table commit swaps the channel's set with the spare and sets the valid bit
of the channel's new set. The old set becomes the spare and holds the
channel's previous table, so the coefficient unit asserts the spare lock
(``spare_lock_i``) in the cycle in which it issues the token of the swap and
holds it until the swap is confirmed. A rollback token moves the spare back,
and the lock is then held in the token's cycle and the 31 cycles after it,
until that token has passed the table read stage. A swap that is confirmed
when its token issues also holds the lock for those 32 cycles. No writer
therefore meets a token that moves the spare set or the 31 cycles after it. A
locked spare refuses writes from the table program and from the APB alike, and
the table program waits while the spare is locked. The writer tag, the
clearing of the spare and the verify pass follow :doc:`datapath`. The
coefficient unit clears the spare (``spare_clear_i``) when ownership changes,
when the table program is aborted and when a waiting table is dropped, and a
set written by two writers is never verified.

A channel's refresh is queued when its table is retired, and the queue entry
is cleared when a table for that channel is confirmed. A queued channel is not
chosen again while a run of that channel is under way, its table waits for
its commit or its table swap is under check. It is chosen again when that run
is abandoned or invalid, the table is dropped or fails its verify pass, or the
swap is rolled back.

Ownership and software
----------------------

Adaptation runs while ``ADAPT_EN`` is set, no bypass bit is set and freeze is
not asserted. While it runs, the solver owns the shadow bank, the spare set
and the histogram RAMs. Otherwise software owns them (see :doc:`interface`).
A change of ownership aborts the window program and the table program,
abandons the histogram run and clears the spare. A check that is pending
stays pending.

A software change (a lane map apply, a bypass change, a software commit of
the shadow bank or of the spare) issues its token in a cycle that the
register file chooses (see :doc:`interface`). It never moves a decision
point. The window whose period contains the cycle in which the token frame
reaches the statistics tap, from settle 0 to the decision point, is invalid.

A software commit of the shadow bank uses the shadow bank as the proposal:
the residual of each kind is the shadow value minus the active value, in
coefficient units (F = 0, *u* = 0), passed through the same limits for every
included channel. A software commit of the spare requires a verified spare
and swaps it like a table commit, except that the spare is locked from the
cycle in which the register file accepts the request. Either commit is then
checked. Its baseline is the metric of the window of the most recent decision
point, when that window was valid and no token has issued since its
accumulation phase ended. Without such a window the commit is confirmed when
its token issues.

Constants
---------

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Constant
     - Value
     - Meaning
   * - G
     - 2
     - settle frames
   * - S
     - 4096
     - solve slot frames
   * - transit
     - 27
     - frames between a decision point and its token frame at the statistics
       tap
   * - ``CHECK_TIMEOUT``
     - 4
     - decision points with invalid windows after which a pending check rolls
       back
   * - ``HALVINGS_MAX``
     - 4
     - halvings of an update before a bound hit
   * - ``CHUNK``
     - 512
     - longest table program chunk, in cycles

Configuration
-------------

These values are programmed through ``CTRL`` and the calibration
configuration registers (see :doc:`interface`). A value written to a
configuration register takes effect at the next decision point and holds for
the period that follows, whether or not adaptation runs. ``STUCK_THRESHOLD``
is the exception and acts from the cycle after its write. A histogram run or
capture and its table program keep the ``RUN_LOG2``, ``EXC_MIN``, ``ENS_MIN``
and ``SMOOTH_SHIFT`` that were in effect when the run was armed or started,
and the run is judged with the ``DISTINCT_MIN`` and ``RAIL_SHIFT`` in effect
when it is judged. Offsets and offset-like limits are in 1/16 code
LSB, gains in 2^−17, skews in Ts/65536 and variances in (1/16 LSB)^2.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Name
     - Width
     - Reset
     - Meaning
   * - ``ADAPT_EN``
     - 1
     - 0
     - adaptation enable (``CTRL``)
   * - ``BYPASS_LUT`` ``BYPASS_OGAIN`` ``BYPASS_SKEW``
     - 1 each
     - 0
     - bypass bits of the next software token (``CTRL``)
   * - ``KIND_EN``
     - 4
     - 0xF
     - kinds the solver may update: bit 0 offset, 1 gain, 2 skew, 3 table
   * - ``WINDOW_LOG2``
     - 5
     - 16
     - W, the accumulation phase is 2^W frames, legal 10 to 18
   * - ``MU_SHIFT_MAX``
     - 4 each
     - 7, 10, 10
     - largest step size shift of the offsets, gains and skews, see
       `Step size`_
   * - ``CHECK_SHIFT``
     - 4
     - 5
     - smallest step size shift of a fine commit, see `Commit and check`_
   * - ``RESTART_SHIFT``
     - 3
     - 4
     - detector average over 2^``RESTART_SHIFT`` windows, see
       `Re-acquisition`_
   * - ``RESTART_OFFSET``
     - 15
     - 0
     - restart limit of the offsets, 0 turns it off
   * - ``RESTART_GAIN``
     - 15
     - 512
     - restart limit of the gains, 0 turns it off
   * - ``RESTART_SKEW``
     - 15
     - 512
     - restart limit of the skews, 0 turns it off
   * - ``OFFSET_LIMIT``
     - 16
     - 512
     - bound on \|offset\|
   * - ``OFFSET_STEP``
     - 16
     - 256
     - bound on the offset step of one commit
   * - ``GAIN_LIMIT``
     - 16
     - 8192
     - bound on \|gain − 1.0\|
   * - ``GAIN_STEP``
     - 16
     - 4096
     - bound on the gain step of one commit
   * - ``SKEW_LIMIT``
     - 15
     - 8192
     - bound on \|skew\|
   * - ``SKEW_STEP``
     - 15
     - 4096
     - bound on the skew step of one commit
   * - ``PLAUS_OFFSET``
     - 16
     - 256
     - plausibility limit of an offset residual
   * - ``PLAUS_GAIN``
     - 16
     - 8192
     - plausibility limit of a relative slot power deviation, 2^−16
   * - ``PLAUS_SKEW``
     - 16
     - 6554
     - plausibility limit of a skew gap
   * - ``HALF_K``
     - 8
     - 48
     - half-window agreement limit, in noise variances
   * - ``VAR_K``
     - 8
     - 8
     - block variation limit, in noise variances
   * - ``NOISE_CAP``
     - 16
     - 1024
     - upper limit of the noise variance λ
   * - ``OOB_RATIO``
     - 10
     - 256
     - out-of-band ratio k, 2^−8
   * - ``CLIP_SHIFT``
     - 5
     - 12
     - a window is invalid with more than (M\ :sub:`I` · P · 2^W) >>
       ``CLIP_SHIFT`` over-range samples in its included slots
   * - ``SILENT_LIMIT``
     - 16
     - 4096
     - mean slot variance below which the input is silent or DC
   * - ``STUCK_THRESHOLD``
     - 16
     - 1024
     - run length of one code that marks a lane stuck, 0 disables
   * - ``DEAD_SHIFT``
     - 4
     - 6
     - a slot is a dead candidate below 2^−``DEAD_SHIFT`` of the largest slot
       variance, and 0 turns the dead test off
   * - ``METRIC_MARGIN``
     - 4
     - 3
     - check margin, a shift of the baseline metric
   * - ``METRIC_FLOOR``
     - 16
     - 256
     - check noise floor, 2^−16
   * - ``FAULT_ROLLBACKS``
     - 4
     - 4
     - consecutive metric rollbacks that raise a fault, legal 1 to 15
   * - ``FAULT_BOUNDS``
     - 4
     - 4
     - consecutive bound hits of one kind that raise a fault, legal 1 to 15
   * - ``RUN_LOG2``
     - 5
     - N + 8
     - histogram run and capture length, 2^``RUN_LOG2`` samples per channel,
       legal N + 4 to 22
   * - ``EXC_MIN``
     - 16
     - 64
     - excitation threshold of the smoothed histogram, counts
   * - ``ENS_MIN``
     - 16
     - 8
     - excitation threshold of the ensemble histogram, counts
   * - ``SMOOTH_SHIFT``
     - 3
     - 2
     - pole of the amplitude smoothing, 2^−``SMOOTH_SHIFT``, legal 1 to 7
   * - ``DISTINCT_MIN``
     - 15
     - 2^(N−1)
     - distinct codes a run must hit
   * - ``RAIL_SHIFT``
     - 5
     - 6
     - a run is invalid with more than 2^(``RUN_LOG2`` − ``RAIL_SHIFT``) rail
       counts
