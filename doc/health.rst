Health
======

The health unit judges every window and every histogram run, keeps the
channel exclusion mask, raises faults, owns freeze and writes the fault log.
It reads the full snapshot with its own sequential arithmetic, so it keeps
working while the solver is stopped. Slot means m\ :sub:`s`, variances
v\ :sub:`s` and the sets I, P1 and P3 are those of :doc:`estimators`,
computed from the full snapshot.

Window verdict
--------------

The verdict of a window is ready within 1024 cycles of the start of its solve
slot. A window is valid when none of the reasons below holds. An invalid
window never commits, and it does not serve as the check window of a pending
commit.

The dead candidates D of the window are found first, from the slot
variances, together with the slots, pairs and triples whose sums do not read
them:

.. code-block:: text

   v_max = max_{s ∈ I} v_s
   D     = { s ∈ I : v_s · 2^DEAD_SHIFT < v_max }      dead candidates
   R     = I \ D
   T     = { s ∈ I : s, s − 1 or s − 2 in D }          sums touch a candidate
   F     = { s ∉ I : a slot of D is within four places of s }
   C     = { 0 … M − 1 } \ (D ∪ F)                    clear slots
   P1D   = { s : s − 1 and s in C }
   P3D   = { s : s − 2, s − 1 and s in C }

F holds the excluded slots whose filled samples read a candidate (see
`Out-of-band test with excluded channels`_). Note that P1D and P3D range over
every slot, excluded slots included, and not over P1 and P3. D is empty when
I is empty or ``DEAD_SHIFT`` is 0, and T and F are then empty, C holds every
slot, P1D every pair and P3D every triple. The reasons are taken in this
order, and the first that holds is the window's reason.

.. list-table::
   :header-rows: 1
   :widths: 5 24 71

   * - Order
     - Reason (log code)
     - Condition
   * - 1
     - gap (``LOG_WINDOW_GAP``)
     - a frame from settle 1 to the second frame after the accumulation
       phase is not valid at the statistics tap
   * - 2
     - token (``LOG_WINDOW_TOKEN``)
     - a software token frame reached the statistics tap between settle 0
       and the decision point
   * - 3
     - bypass (``LOG_WINDOW_BYPASS``)
     - a bypass bit is set in the generation of the window
   * - 4
     - parity (``LOG_WINDOW_PARITY``)
     - a frame from settle 0 to the second frame after the accumulation
       phase has a parity error flag in any lane
   * - 5
     - exclusion (``LOG_WINDOW_EXCLUSION``)
     - the exclusion mask changed between settle 0 and the verdict
   * - 6
     - saturation (``LOG_WINDOW_SATURATION``)
     - a sum of a slot of I outside T, or of an excluded slot of C,
       saturated during the window (bit 2 of ``STAT_FLAGS``)
   * - 7
     - clipping (``LOG_WINDOW_CLIP``)
     - Σ\ :sub:`s ∈ R` ``STAT_OVERRANGE``\ :sub:`s` >
       (\|R\| · P · 2^W) >> ``CLIP_SHIFT``
   * - 8
     - silent (``LOG_WINDOW_SILENT``)
     - Σ\ :sub:`s ∈ I` v\ :sub:`s` < Λ and Σ\ :sub:`s ∈ I` m\ :sub:`s`\ ² < Λ,
       with Λ = M\ :sub:`I` · ``SILENT_LIMIT`` · 2^(40 − 2N)
   * - 9
     - DC (``LOG_WINDOW_DC``)
     - Σ\ :sub:`s ∈ I` v\ :sub:`s` < Λ and Σ\ :sub:`s ∈ I` m\ :sub:`s`\ ² ≥ Λ
   * - 10
     - out of band (``LOG_WINDOW_OUT_OF_BAND``)
     - 256 · \|P1D\| · Σ\ :sub:`s ∈ P3D` ``STAT_DIFF2``\ :sub:`s` >
       ``OOB_RATIO`` · \|P3D\| · Σ\ :sub:`s ∈ P1D` ``STAT_DIFF``\ :sub:`s`
   * - 11
     - spread (``LOG_WINDOW_SPREAD``)
     - D is not empty, and P1D or P3D is empty or the slots of R disagree
       (see `Dead channels`_)
   * - 12
     - exclusion (``LOG_WINDOW_EXCLUSION``)
     - D is not empty, P1D and P3D are not empty and the slots of R agree.
       The verdict excludes the channels of D

For a single tone of angular frequency ω per sample the ratio of the
second-difference energy to the adjacent-difference energy is
4 sin²(ω/2), which is 1 at fs/6, so the reset ``OOB_RATIO`` of 256 marks any
window with more energy above fs/6 than a single tone there. The test
compares total energies, so an interferer is out of band only when it
carries enough of the difference energy. Under the multitone of target 1
(see `Out-of-band test with excluded channels`_) an interferer at fs/4 reads
out of band from about −24 dBFS up at its worst phase, and a weaker one
enters the estimates like a mismatch (see :doc:`estimators`). ``SILENT_LIMIT``
is a variance in (1/16 LSB)², and Λ is the same limit in 2^−16 output LSB²
summed over the included slots.

A slot with almost no signal between live neighbors turns the difference of
each pair that touches it into the neighbor's sample, and the second
difference of the triple centered on it into y[m] + y[m − 2]. Under in-band
traffic these pairs and triples read as energy above fs/6, so the
out-of-band test is taken over the pairs and triples clear of every
candidate. An excluded slot within four places of a candidate is not clear
either, because the candidate's samples enter its fill. In the 16-way build,
and in the 8-way build with no channel excluded, an interferer above fs/6
puts nearly the same share of its energy into the remaining pairs and
triples, so it still makes the window out of band when a dead channel is
present, and nothing is excluded. When
every pair or every triple touches a candidate the band cannot be judged,
the inequality reads 0 > 0, and the window is invalid for spread with the
channel of the lowest candidate. This happens only when an exclusion would
leave two or more channels excluded, for example with two candidates in the
4-way build, or with one candidate in the 4-way build and a channel already
excluded. No fault is raised for it, since a healthy slot can be a candidate
under a tone.

A dead slot at a level far from mid-scale can saturate the sums that touch
it and adds its own over-range counts, so saturation leaves out the slots of
T and clipping is counted over R. Silent and DC are taken over I. Silent or
DC input leaves every variance near zero, so D can hold any slots, and such
a window is still judged silent or DC because reasons 8 and 9 come before
the dead test. A clipped window excludes nothing.

In the 4-way build with a candidate and no excluded channel, P1D holds two
pairs and P3D one triple, so a tone at a multiple of fs/8 is judged from the
phase of its fixed sample pattern in those slots alone. With a candidate
present, an interferer there can pass the test and an in-band tone there can
fail it. Once the channel is excluded, the next windows are judged over
every pair and triple of the filled stream.

Dead channels
~~~~~~~~~~~~~

A dead sub-ADC still produces codes, but its slot has far less power than
the others. Its slot is a candidate in D, and the exclusion test runs only
when reasons 1 to 10 do not hold. When D is empty the window is valid.
Otherwise the neighbors of the candidates are set apart:

.. code-block:: text

   B     = { s ∈ R : s − 1 ∈ D or s + 1 ∈ D }      neighbors
   Q     = R \ B
   v_ref = max_{s ∈ Q} v_s

The slots of R agree when Q is not empty, when for every *s* in Q

.. code-block:: text

   (v_ref − v_s) · 2^16 ≤ PLAUS_GAIN · v_ref

and when for every *s* in B

.. code-block:: text

   |v_s − v_ref| · 2^16 ≤ 2 · PLAUS_GAIN · v_ref

A candidate is not filled before it is excluded, so the skew correction of
every slot within seven places reads the dead samples in place of the signal.
That moves a neighbor's power by about 2 h\ :sub:`1` τ ρ\ :sub:`1` of
itself, where τ is its skew in sample periods, h\ :sub:`1` = 0.924 the first
tap of the differentiator and ρ\ :sub:`1` the lag-1 correlation of the
traffic. Converged skews within ±8 ps move it by up to 20 %, so the
neighbors are held to twice the power limit in both directions. The slot
means are not compared, because a dead level away from mid-scale moves the
means of the slots up to three places away through the other taps, and a
tone that moves the slot means (near k · fs/M) also spreads the slot powers
or leaves every variance below the silent limit.

If they agree, the channel of every slot in D is excluded, each logs
``LOG_EXCLUDE_DEAD`` with its channel, and the window is invalid with reason
12. If they do not, the mask is left unchanged and the window is invalid with
reason 11.

The agreement test keeps a legal tone from excluding a healthy channel. A
−1 dBFS tone at 400 MHz + 20 Hz reaches every sub-ADC near its Nyquist
frequency, and the slot whose samples fall on the zero crossings has 38.5 dB
less power than the largest. The phase drifts, so nine periods later (W = 16)
the next slot takes its place, and a second exclusion would freeze a healthy
converter. The powers of the slots in Q differ by a factor of 29, far
outside ``PLAUS_GAIN``, so these windows are invalid for spread instead. The
pairs and triples clear of the quiet slot read the tone's ratio
4 sin²(π/32) ≈ 0.04, so reason 10 does not hold first.

A channel that is dead from reset is excluded by the verdict of the first
window, in solve slot cycle 1023 of the first period, which is 2^W + 1025
cycles after the first valid frame reaches the statistics tap (66,561 cycles
at W = 16). A channel that dies later is excluded at the latest by the
verdict of the first window whose accumulation phase starts after its first
dead frame reaches the statistics tap, which is the second verdict after the
death. With no gap at settle 0 this is at most 2^(W+1) + S + 1079 cycles
after the first dead frame is presented at the converter port (136,247
cycles at W = 16). The window that contains the death keeps part of the
channel's power, so its verdict can be valid, invalid or an exclusion.
Both bounds hold at the reset configuration for in-band broadband traffic
with the offset, gain and skew ranges of the targets, at any output level of
the dead channel, from power-up and after convergence, when no reason from
1 to 9 holds for the window. In the 16-way build, and in the 8-way build
with no channel excluded, a window that holds an interferer above fs/6
excludes nothing, and the bound then counts from the first frame after the
interferer has gone. Below W = 14 the window estimates of Gaussian traffic scatter by more
than the agreement limits, so the exclusion can come later or not at all. A
multitone of a few tones is not affected.

A channel whose slot power is above 2^−``DEAD_SHIFT`` of v\ :sub:`max` but
low enough for its pairs and triples to read as out of band is not a
candidate, and every window is invalid for out-of-band energy while it
lasts. Under the multitone of the targets this spans channel gains from
about 0.125 to 0.3 in the 16-way build and to 0.6 in the 4-way build.
Nothing is excluded and no fault is raised. A channel with a higher gain is
corrected until the gain bound fault.

A dead channel under a tone near k·fs/(2M) is not excluded while the tone
lasts. The slot on the tone's zero crossings is a second candidate and the
other slots disagree, so every window is invalid for spread. No fault is
raised and the coefficients stay as they are. Software recognizes the
condition by ``INVALID_COUNT`` advancing with ``WINDOW_COUNT`` while
``FAULT`` and ``EXCLUDE`` stay zero, with ``IRQ_RAW.WINDOW`` and
``IRQ_RAW.LOG`` set but not ``IRQ_RAW.FAULT`` or ``IRQ_RAW.EXCLUDE``. The
newest window entry of the fault log is ``LOG_WINDOW_SPREAD`` with the
channel of the lowest candidate, and no later entry follows while the
condition lasts, since window entries are written only on a change of log
code. The slot variances of the full snapshot then show the dead slot below
the largest by more than ``DEAD_SHIFT`` in every window, while the quiet slot
of the tone moves as the tone drifts.

Stuck channels
~~~~~~~~~~~~~~

The ingress run-length counters (``stuck_o``, :doc:`datapath`) are looked at
in every cycle. Channel *c* is stuck when every lane of *c* in the active
lane map is stuck and at least one lane of another included channel is not.
A stuck channel is excluded in that cycle and logs ``LOG_EXCLUDE_STUCK``. When
every channel is stuck together (silent input) nothing is excluded, and the
window is judged silent or DC.

Exclusion
~~~~~~~~~

The exclusion mask holds one bit per channel. A bit is set only by the two
tests above and is cleared only by software (``EXCLUDE``, W1C). Every change
of the mask invalidates the window in progress, cancels a pending check at
the next decision point (see :doc:`calibration`), abandons a histogram run
on that channel and drops a waiting table of that channel. A channel joins or
leaves the included set at settle 0 of the next window.

An excluded channel keeps its coefficients and its table. Every sum that
touches one of its samples is left out of every estimate, test and metric,
except the out-of-band test and the saturation test that guards it (see
`Out-of-band test with excluded channels`_). For an excluded slot *x*:

.. list-table::
   :header-rows: 1
   :widths: 34 24 42

   * - Sums left out
     - Slots
     - Used by
   * - all seven sums of the slot
     - *x*
     - means, variances, offset and gain references, silent, DC, clipping,
       dead test, block variation
   * - ``STAT_DIFF``, ``STAT_LAG1`` (set P1)
     - *x*, *x* + 1
     - skew gaps, metric, λ
   * - ``STAT_LAG2`` (set P2)
     - *x*, *x* + 2
     - λ
   * - ``STAT_DIFF2`` (set P3)
     - *x*, *x* + 1, *x* + 2
     - double-gap reference

A dead candidate is left out of the saturation, clipping and out-of-band
tests of its own window in the same way (sets T, R, F, P1D and P3D), and of
nothing else, since a window with a candidate never commits.

The noise λ is one value for all slots, estimated from lags averaged over the
slots that remain, so no slot next to an excluded one falls back to a
different noise term. The skew ring is closed across the excluded slot by the
double gap of :doc:`estimators`. A second excluded channel raises the
exclusion fault.

Out-of-band test with excluded channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The statistics tap the skew output, where every sample of an excluded
channel holds its fill, the interpolation of its eight nearest neighbors,
corrected by the second skew pass (see :doc:`datapath`). The out-of-band test
therefore reads the pairs and triples of excluded slots as well, so an
interferer above fs/6 reaches the test through every pair and triple of the
stream. Taken over P1 and P3 alone, the test keeps two pairs and one triple
in the 4-way build with one channel excluded. An interferer alone at exactly
fs/4 is then a fixed pattern in those slots, and at a third of its phases it
reads below 1 and the window is valid. The interferer is a DC alias in every
sub-ADC, so the offsets commit its pattern. Over the filled stream it reads
at least 2.0 at every phase. The sums of excluded slots enter no other test,
and the saturation test covers them because the out-of-band test reads them.

For a tone of angular frequency ω per sample the fill returns H(ω) times the
sample, with

.. code-block:: text

   H(ω) = 2^−7 · Σ_{k=1..4} g[k] · cos(kω)

which is 1 within 0.6 % up to 0.156 fs, 0.99 at fs/6, 0.77 at fs/4, −0.94 at
3fs/8 and −2.66 at fs/2. Below fs/6 the filled samples follow the signal, and
above it they differ from it, so a filled slot shifts the reading of the
pairs and triples that touch it. For a single tone at every phase with one
channel excluded, the test reads within 1 % of the tone's own ratio
4 sin²(ω/2) between fs/6 and fs/5, and at least 1.38 above fs/5 in every
build, except at 3fs/8 in the 4-way build (see below). This is the margin
left against the reset ``OOB_RATIO``. In the 8-way and 16-way builds an
in-band tone reads within 1.1 % of its own ratio.

The levels below are in dBFS RMS against a full-scale sine, and the
multitone of target 1 is eight tones at 137 + 218·k MHz (k = 0 … 7) at
−13 dBFS RMS. It reads 0.427 with no channel excluded.

In the 4-way build the taps four places away fall on the excluded channel
itself, so the fill reads that channel's output y in place of the signal x.
The filled sample is off by 2^−6 · (x[m − 4] − y[m − 4] + x[m + 4] − y[m + 4]),
about 1/32 of the signal less 1/32 of the channel's output level. Like any
error confined to one slot this reads 3 on its own, so it adds to the
out-of-band reading and never hides an interferer, but it makes in-band
windows invalid where the traffic has little difference energy. The level
term does not scale with the traffic, so the loss grows as the traffic falls.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Traffic (4-way build, one channel excluded)
     - Output of the excluded channel
     - Out of band
   * - −1 dBFS tone
     - mid-scale
     - below about 63 MHz
   * - −1 dBFS tone
     - at a rail
     - below about 118 MHz
   * - multitone of target 1, any level
     - mid-scale
     - never (reads 0.429)
   * - multitone of target 1
     - half of full scale
     - at −25 dBFS RMS and below
   * - multitone of target 1
     - at a rail
     - at −19 dBFS RMS and below (0.62 at −13 dBFS RMS)

Nothing commits from such a window. Software sees it as
``LOG_WINDOW_OUT_OF_BAND`` entries with ``EXCLUDE`` not zero in the 4-way
build, and ``INVALID_COUNT`` advancing with ``WINDOW_COUNT``, while no
interferer is present. The 8-way and 16-way builds are not affected.

With two excluded channels within four places of each other, each fill
reads the other channel's output with weights up to 0.8. In the 4-way build
with two neighboring channels excluded at mid-scale the multitone of target
1 reads 1.74, so every window is out of band. With their outputs far from
mid-scale on opposite sides (half of full scale or more) the sums of the
filled slots saturate, and the windows are invalid for saturation instead.
Nothing commits in either case. With channels 0 and 2 excluded at mid-scale,
however, an interferer alone between about 4.6 and 5.2 GHz reads below 1
and the window is valid. In the 8-way and 16-way builds the reading with two
excluded channels depends on their distance and levels (two neighbors at
mid-scale read 0.97 in the 16-way build), and the offsets and gains commit
whenever it is below the limit. Such a mask follows the exclusion fault,
which software must have cleared for calibration to run.

At 3fs/8 in the 4-way build (4.8 GHz at 12.8 GS/s) the filled stream reads
0.59 at the worst phase. An interferer alone passes the test at about a
tenth of its phases, and at −20 dBFS over tones at 137, 571, 1013 and
1447 MHz at −18 dBFS each at about a fifth. An interferer whose phase drifts
by less than about a tenth of a cycle over the window behaves in the same
way. At the worst phase the three included slots hold exactly the samples of
a tone at fs/8, and near it nearly so, and no test on them can tell the two
apart. The same holds in the 8-way build with two channels excluded four
places apart. For the estimators such a window holds a tone at exactly fs/8
with a channel excluded, and their gating need not hold the gain and skew
kinds for it. On the reference model, in the (4, 12) build with channel 1
excluded, the interferer at phase π/4 and a tone at exactly fs/8 and phase
−π/4 give the same windows and commit the same gains, 2 % to 4 % away from
the plant's. The same fs/8 tone with no channel excluded commits the plant's
gains. The limit therefore lies with the estimates and not with the verdict.

Histogram runs
--------------

A run that has counted all its samples is judged at its end. It is invalid
when the first of these holds, and it is then logged and produces no table:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Log code
     - Condition
   * - ``LOG_RUN_FEW_CODES``
     - distinct codes < ``DISTINCT_MIN``
   * - ``LOG_RUN_RAIL``
     - rail low + rail high > 2^(``RUN_LOG2`` − ``RAIL_SHIFT``)

A run that stops early is abandoned and logged with the first that applies:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Log code
     - Cause
   * - ``LOG_RUN_GAP``
     - a frame of an accumulation phase was not valid while the run counted
   * - ``LOG_RUN_EXCLUSION``
     - the run's channel was excluded
   * - ``LOG_RUN_ABANDONED``
     - freeze, a lane map token or a change of ownership

The over-range total is recorded but not judged, since over-range codes sit
at the rails and the rail test covers them.

Faults
------

A fault sets its bit in ``FAULT`` (see :doc:`interface`), logs its code and
asserts freeze. Every fault is an event. It is raised once when its condition
arises, and clearing the fault does not raise it again while the condition
that caused it stays.

.. list-table::
   :header-rows: 1
   :widths: 5 14 14 44 23

   * - Bit
     - Fault
     - Source
     - Condition
     - Log code, channel field
   * - 0
     - rollbacks
     - ``sco_coef``
     - the consecutive metric rollbacks reach ``FAULT_ROLLBACKS``
     - ``LOG_FAULT_ROLLBACKS``, 0
   * - 1
     - bound
     - ``sco_coef``
     - the consecutive bound hits of a kind reach ``FAULT_BOUNDS``
     - ``LOG_FAULT_BOUND``, kind
   * - 2
     - arithmetic
     - ``sco_solver``
     - an arithmetic exception, or a window program still running at the
       end of its budget
     - ``LOG_FAULT_ARITHMETIC``, 0
   * - 3
     - verify
     - ``sco_tloop``
     - the verify pass of a solver table ended with a result other than
       ``VERIFY_PASS``, judged in the cycle before its eligibility decision
       point (see :doc:`core`)
     - ``LOG_FAULT_VERIFY``, channel of the run
   * - 4
     - exclusion
     - ``sco_health``
     - an exclusion leaves two or more channels excluded
     - ``LOG_FAULT_EXCLUSION``, channel just excluded
   * - 5
     - overrun
     - ``sco_egress``
     - TVALID high with TREADY low
     - ``LOG_FAULT_OVERRUN``, 0

The first two are the divergence faults: an estimator whose commits keep
making the spread worse, or one that keeps asking for more than the limits
allow. A verify pass started by software reports its result in
``SPARE_STATUS`` and is not a fault.

Freeze
------

Freeze is asserted while any ``FAULT`` bit is set. A fault condition that
occurs at its source in cycle *t* asserts freeze in cycle *t* + 3 at the
latest, for every fault, which the formal proof states as its bound. Under
freeze:

* nothing commits. A pending check rolls back at the next decision point,
  and retires still take place,
* adaptation does not run, so the window program and the table program
  stop, the histogram run of the table loop is abandoned, the spare is
  cleared and a waiting table is dropped,
* the statistics, the health unit and the metric keep running, and windows
  are judged and logged as usual,
* the datapath keeps its latency and its active generation.

Freeze ends in the cycle after software has cleared the last ``FAULT`` bit.
Adaptation then runs again if ``ADAPT_EN`` is set and no bypass bit is set,
and the acquisition counts of the step size start from zero.

Fault log
---------

The fault log is a FIFO of 32 entries of ``log_entry_t``: the 6-bit log code,
the channel field (``chan_t``) and the 16-bit window index at the time of the
event, which is the number of windows ended since reset (see
:doc:`calibration`).
The log takes at most one entry per cycle. Events that occur together are
written in the order of this table, in consecutive cycles. When the log is
full an entry is dropped and the overflow flag is set until software clears
it. Reset empties the log.

.. list-table::
   :header-rows: 1
   :widths: 36 30 34

   * - Event
     - Codes
     - Entries
   * - invalid window
     - ``LOG_WINDOW_*``
     - one when the window's log code differs from that of the previous
       window's verdict, a valid window counting as a verdict of its own. The
       first window after reset is compared with a valid verdict, so a first
       invalid window is logged. Channel field: the lowest channel with a
       parity error for parity, the channel of the lowest dead candidate for
       spread, 0 otherwise
   * - exclusion
     - ``LOG_EXCLUDE_STUCK``, ``LOG_EXCLUDE_DEAD``
     - one per excluded channel
   * - kind held
     - ``LOG_KIND_HOLD``
     - one per kind that goes from not held to held. Channel field: 0
       offset, 1 gain, 2 skew
   * - degraded hold
     - ``LOG_KIND_DEGRADED``
     - one per kind (gain, then skew) that enters the hold of the 4-way
       build with a channel excluded. Channel field: the kind
   * - bound hit
     - ``LOG_KIND_BOUND``
     - one per kind and decision point. Channel field: the kind
   * - restart
     - ``LOG_RESTART``
     - one per kind that restarts its acquisition. Channel field: the kind
   * - rollback
     - ``LOG_ROLLBACK_METRIC``, ``LOG_ROLLBACK_TIMEOUT``,
       ``LOG_ROLLBACK_CANCEL``
     - one per rollback. Channel field: the channel of a table swap, 0 for
       coefficients
   * - repeated check
     - ``LOG_CHECK_REPEAT``
     - one per check of a fine commit that fails for the first time. Channel
       field: 0
   * - retire
     - ``LOG_TABLE_RETIRE``
     - one per retired channel
   * - histogram run
     - ``LOG_RUN_*``
     - one per invalid or abandoned run, with the run's channel
   * - fault
     - ``LOG_FAULT_*``
     - one per fault, as in `Faults`_

Window entries are logged on a change of reason, so a condition that lasts
writes one entry and cannot flood the log. ``INVALID_COUNT`` counts every
invalid window.

The interrupt sources and their enables are given in :doc:`interface`.
