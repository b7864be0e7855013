Design review
=============

Each row is a fault that was shown with a concrete case before design work,
with its fix and the tests that cover it. A test marked long in
``dv/tests/tests.toml`` runs in ``make test-long`` and is named as covering a
row only where it passed on the RTL of this version, in one of the two rounds
of long runs that the README lists. Every other test named runs in
``make test``. Rows DR-35 to DR-46 come from a review of the step schedule,
re-acquisition, repeated check and degraded mode that read the specification
of those rules alone, while their first implementation was being written. Where a long run that bears on a row failed, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - On the (4,10) build at W = 16, a −1 dBFS tone at 100 MHz accumulates
       about 2.2e14 in the signed lag-1 sum, which exceeds 2^47. The sum
       saturates before the window ends, so every window is invalid and the
       loop never commits. The default build at W = 18 fails in the same way.
     - high
     - Every product is shifted right with rounding, by an amount fixed per
       (P, W), before it is accumulated. The shift is chosen so that no
       in-band signal up to full scale saturates any of the seven sums in any
       build or at any W.
     - stats_dr1_w16, this case on the (4, 10) build, every snapshot sum
       bit-exact with the model. top_stats_dr1 (a long run), a −1 dBFS and a
       full-scale tone at 100 MHz at W = 18 on every build at the top level,
       bit-exact with the model. The same scenario on the core (stats_dr1) passed
       on every build in the first round.
   * - DR-2
     - After convergence, a tone at 801 MHz appears at 1 MHz in every
       sub-ADC. A window spans only 163.84 cycles of that beat, so the slot
       means keep a residue of about 27 output LSB that reads as 1.7 LSB
       offsets. Once committed, these raise an 800 MHz spur to −61.6 dBFS,
       and the residual-spread metric does not see it. Slot powers fail in
       the same way near 400 MHz and 1.2 GHz, and at exactly 400 MHz the gain
       and skew proposals are unbounded.
     - high
     - The slot sums are tapered over each half window, and each kind of
       estimate must agree between the two half windows, vary across blocks
       no more than noise allows and have plausible spreads across slots, or
       it holds for that window. The target runs include every k·fs/(2M) and
       the frequencies 1 MHz on either side, after convergence on a
       multitone.
     - target_spur_a and target_spur_b (long runs), tones from 100 MHz to 1.8
       GHz with every k·fs/(2M) and k·fs/M in the band and 1 MHz on either
       side, after convergence on a multitone, no spur above −87.06 dBFS, and
       stats_variation and stats_variation_excluded. target_spur_alias, the
       same frequencies with every plant error at a corner of its range, no
       spur above −77.75 dBFS in the first round. Its top-level twin, which
       takes no spur measurement, passed bit for bit with the model.
   * - DR-3
     - A table swap of channel 3 waits for its check while windows are
       invalid. Meanwhile the table program of channel 4, or an APB preload
       under freeze, overwrites the spare, which still holds channel 3's old
       set. A rollback then maps channel 3 onto a partly written set that
       was never verified.
     - high
     - The spare is locked against every writer from the token of the swap
       until the swap is confirmed, and after a rollback until its token has
       passed the table read stage 32 cycles later.
     - lutpool (locked spare refuses writes); top_table_rollback, a table
       swap rolled back by a retire during its check while a finished run
       waits for the locked spare, tables compared through the output, on the
       core and through the register file (top_table_rollback_apb);
       lock_after_rollback, APB preload, read, VERIFY and CLEAR refused in
       the cycles after a rollback token and accepted after them
   * - DR-4
     - Channel 7 is stuck at mid-code and is excluded. Its samples still
       reach the second-difference sums of slots 7 to 9 and the lag sums of
       slots 8 and 9, so the out-of-band ratio reads about 2.1 and every
       window is invalid. Raising the threshold instead lets the noise
       estimate of slot 8 drive the corrected adjacent energy negative.
     - high
     - Every sum that touches an excluded channel is left out of every
       estimate, test and metric, and the noise is one value estimated from
       the slots that remain. A corrected energy that is not positive makes
       the skew kind hold for the window and is not a fault.
     - stuck_exclusion and stuck_exclusion_power_up, a stuck channel under a
       tone after convergence and from power-up, with the neighbors'
       coefficients compared with the same run without the stuck channel
   * - DR-5
     - A soft error at a frequently hit code of channel 5's table makes
       every window invalid while a coefficient commit waits for its check.
       The check never completes, the table is never retired, and the block
       never freezes.
     - high
     - A parity retire, a change of exclusion or a freeze cancels a pending
       check and rolls it back in the same token. A check that sees only
       invalid windows for a fixed number of decision points is rolled
       back.
     - dp_parity (datapath response to the error); retire_parity, a
       persistent parity error injected during a pending check; core_parity
   * - DR-6
     - The histogram RAMs were cleared only when a table program finished.
       After power-up, or after a run abandoned at a gap, the next run counts
       on top of stale or foreign counts, and the resulting table passes
       verify and commits.
     - high
     - Every run begins by clearing its RAMs. A run is abandoned on a gap,
       freeze, map change, exclusion of its channel or change of ownership.
     - hist_unit (unit testbench, random RAM content at start and a run
       after an abandoned run); top_hist_abandon, every abandon cause and then
       a clean run whose table is compared with the model, on the core and
       through the register file (top_hist_abandon_apb)
   * - DR-7
     - On the (4,10) build only two of a channel's eight lanes were counted.
       After 2^18 samples per channel the histogram held 2^16 counts, and the
       residual DNL came out near 0.13 LSB RMS, above the 0.1 LSB target.
     - high
     - The histogram unit has one RAM per lane of the selected channel (P in
       all) plus the ensemble RAM, and the run length is counted in samples
       per channel.
     - target_dnl_short, the same case on the (4, 10) build at W = 14. The long
       runs target_dnl, target_dnl_wide and target_dnl_triangle, the last two
       with traffic over nearly every code, passed in the first round. The
       top-level twins of target_dnl and target_dnl_triangle, which take no DNL
       measurement, passed bit for bit with the model.
   * - DR-8
     - Software disables adaptation while the table program has written half
       of the spare, preloads part of it and enables adaptation again. The
       program resumes, and a table written by two writers passes verify and
       commits. A solver write still in flight can also meet the first APB
       write at the one-port macro.
     - medium
     - A change of ownership aborts the table program, abandons its run and
       marks the spare unwritten. A set with more than one writer is never
       verified or committed. Requests from both writers pass through one
       port in order.
     - lutpool (writer tag and mixed-writer verify); ownership_abort, an
       ownership change during a run, a table program and a waiting table
   * - DR-9
     - The lane map takes two APB writes, and a token follows the first one.
       Frames then run on an illegal map in which two lanes read one
       one-port table in the same cycle.
     - medium
     - The map is written to shadow registers and takes effect through a
       separate apply, which checks legality and is refused with PSLVERR
       for an illegal map.
     - dp_lanemap (map rotation under traffic); top_lanemap_apply, an illegal
       map refused and a legal one applied under traffic
   * - DR-10
     - Whether a finished table can commit at decision point d or d + 1
       depends on the solver's data-dependent run time, so the commit frames
       expected by the model drift away from those of the RTL.
     - medium
     - A table becomes eligible a fixed number of periods after its run,
       which covers the worst-case program and verify pass. An assertion
       checks that both have finished by then.
     - table_eligibility, bit-exact across several table swaps, and
       table_eligibility_w14 (a long run), two table swaps at W = 14 with the
       coefficient loop running, on the core and at the top level
   * - DR-11
     - A period is S + transit + G + 2^16 cycles. With S = 8192, sixteen
       periods take longer than the 16 × 2^16 cycles of the convergence
       target.
     - medium
     - S is at most 4096, so fifteen periods fit, and convergence is counted
       in cycles from the first valid frame.
     - target_convergence_short (W = 12). The long runs at W = 16 that measure
       the convergence time, target_convergence_237, _1013 and _1787 under a
       tone and target_convergence_corners and _skew_pattern under the
       multitone, passed in the first round. Their top-level twins, which
       take no spur measurement, passed bit for bit with the model.
   * - DR-12
     - When a token passes, output samples on both sides of the frame
       boundary read differentiator neighbors corrected by the other
       generation, so a whole output frame is not corrected by one
       generation.
     - medium
     - The generation rule and its proof are stated on the coefficients each
       stage selects for a frame. The datapath specification and the model
       define the boundary samples, which with two skew passes reach 14
       samples on each side of the boundary.
     - dp_skew_boundary, bit-exact across tokens with non-zero skew
   * - DR-13
     - One first-order skew pass takes its derivative from neighbors that are
       themselves skewed. A 1.6 GHz tone with skews alternating between +4
       and −4 ps on half of the channels then leaves an image near
       −57 dBFS.
     - high
     - The skew unit runs a second pass on the once-corrected stream. The
       pass adds nine cycles, and the latency of 29 cycles stays within the
       required 32. Two first-order passes still leave τ²ω²/2 on the skewed
       channels, about −68 dBFS at 1.8 GHz with the coefficients that the
       loop commits on the multitone, so the second pass also subtracts the
       square term of the sample's own skew.
     - dp_skew_spur, target_spur_skew_half_w12 and
       target_spur_skew_cycle_w12 (the loop on the multitone, then tones
       from 100 MHz to 1.8 GHz through the committed coefficients), and
       their W = 16 versions (long)
   * - DR-14
     - On broadband traffic the AR(2) prediction error is mostly signal. A
       flat spectrum to 1.8 GHz has lags 0.875 and 0.555 and an AR(2) error
       of 0.046 of its power without any noise. Each slot's own lags carry
       its own sampling interval, so the per-slot AR(2) error of a wider gap
       rises by more than its energy does. A gap widened by 0.02 Ts reads
       2.2% narrow, and the skew estimate takes the wrong sign.
     - high
     - One noise variance serves every slot. It is the AR(2) prediction
       error of the lags averaged over the included slots, floored at the
       quantization noise q²/12 and capped at ``NOISE_CAP``.
     - case1_link, the widened interval read as wide, and case1_broadband at
       the top level (top_case1_broadband, a long run). case1_broadband on the
       core passed in the first round.
   * - DR-15
     - A −1 dBFS tone at 400 MHz + 20 Hz. The slot that samples near the
       zero crossings has 38.5 dB less power than the largest and passes as
       dead, so its healthy channel is excluded. Nine periods later at
       W = 16 the next slot takes its place, and the second exclusion raises
       the exclusion fault and freezes calibration.
     - high
     - Dead candidates are excluded only when the remaining slots agree in
       power within ``PLAUS_GAIN`` and in mean within ``PLAUS_OFFSET``.
       Otherwise the window is invalid (``LOG_WINDOW_SPREAD``) and the mask
       is unchanged. Under this tone the other slots' powers differ by a
       factor of 29.
     - case2_tone400 at the top level (top_case2_tone400, a long run) and
       dead_tone400, and dead_exclusion for the exclusion itself. case2_tone400
       on the core passed in the first round.
   * - DR-16
     - A −1 dBFS tone at 800.012256 MHz beats 1.004 times in each half
       window. The two halves agree within 0.18 LSB on a false offset
       pattern of 7.3 LSB, so the half-window check passes, and the
       committed offsets give an 800 MHz spur near −49 dBFS.
     - high
     - The window sums carry a piecewise linear Hann taper over each half.
       A block variation test holds a kind when slot means or powers move
       from block to block by more than ``VAR_K`` times white noise, and
       the half-window check compares the halves against the noise of a
       half-window estimate (``HALF_K``). A −1 dBFS tone swept within ±3 MHz
       of 400, 800, 1200 and 1600 MHz passes only updates that leave spurs
       below −78 dBFS.
     - case3_alias_w12 at W = 12, no spur above −94.5 dBFS over its 16 periods.
       case3_alias at W = 16, no spur above −79.1 dBFS, passed in the first round. Its top-level twin,
       which takes no spur measurement, passed bit for bit with the model.
   * - DR-17
     - Gaussian traffic of 512 LSB RMS from 108 MHz to 1794 MHz at W = 16
       leaves 1.6 LSB RMS of random error in the tapered slot means. With a
       step of 1 this error is committed as offsets every window, and the
       interleaving spurs sit near −61 dBFS.
     - high
     - Each kind steps by 2^−u with u = min(⌊log2(n + 1)⌋,
       ``MU_SHIFT_MAX``), where n counts its confirmed solver commits and
       restarts from zero when adaptation starts. At a step of 1/16 the
       error settles at 0.29 LSB RMS and the spurs near −76 dBFS.
     - Not covered. case4_gaussian_spurs (a long run and a listed known issue)
       runs this traffic bit for bit with the model and shows −45.99 dBFS after
       the last Gaussian window on this version, because the band noise of the
       scenario repeats every 2^17 samples. top_case4_gaussian (a long run)
       matches the model bit for bit on the same traffic at the top level, and
       case4_gaussian on the core passed in the first round.
   * - DR-18
     - Channel 5 is stuck and excluded between channel 4 at +4 ps and
       channel 6 at −4 ps. Forcing the remaining gaps to zero mean spreads
       their +8 ps sum over the ring, and the healthy channels settle on a
       ramp from −4 ps to +4 ps that the metric cannot see, because every
       remaining gap is then equal.
     - high
     - The ring is closed across the excluded slot by the double interval
       from its left to its right neighbor, measured from the lag-2 energy,
       normalized by the other lag-2 energies and counted as two intervals
       in the zero-mean step. The same case then converges to 0.02 ps RMS.
     - case6_stuck at the top level (top_case6_stuck, a long run), and
       test_double_link_through_datapath_correction in the model's tests.
       case6_stuck on the core passed in the first round.
   * - DR-19
     - Channel 9 goes dead under the multitone of the targets (eight tones
       from 137 MHz to 1663 MHz) at the reset ``OOB_RATIO``. The pairs and
       triples that touch its slot carry the neighbors' whole signal in
       ``STAT_DIFF`` and ``STAT_DIFF2``, so every window is out of band, the
       dead test never runs, nothing is excluded, no fault is raised and the
       loop never commits again.
     - high
     - The dead candidates are found from the slot variances before the
       reasons that read slot sums. The out-of-band test is taken over the
       pairs and triples clear of every candidate, saturation leaves out the
       slots whose sums touch one, and clipping is counted over the slots
       that remain. The exclusion comes within two verdicts of the death.
     - dead_broadband (from power-up), dead_broadband_converged (after
       convergence) and dead_with_interferer with their top-level twins, and
       case2_tone400 at the top level (top_case2_tone400, a long run).
       case2_tone400 on the core passed in the first round.
   * - DR-20
     - After convergence channel 5 dies between channels 4 and 6, both at
       +4 ps with the others at −4 ps. Until it is excluded its samples are
       not filled, so the skew correction of each neighbor reads them, and
       channel 6 falls to 0.75 of the largest slot power. The agreement
       limit is 0.875, so every window is invalid for spread. On the
       alternating edge pattern of the targets a neighbor reads 0.85 in
       every build.
     - high
     - The candidates' neighbors are compared in power alone with the
       largest power of the other slots, within twice ``PLAUS_GAIN`` in both
       directions. Converged skews within ±8 ps move a neighbor's power by
       up to 20 %.
     - dead_broadband_converged, on the alternating edge pattern of the
       targets
   * - DR-21
     - A dead sub-ADC sits near a rail with its low bits toggling, so the
       stuck test does not fire. ``STAT_DIFF2`` of the slot after it reaches
       2^47 and saturates, and every window is invalid for saturation. If
       the sub-ADC also raises over-range, its slot alone is 256 times the
       clipping limit.
     - high
     - Saturation leaves out the slots whose sums touch a candidate, and
       clipping is counted over the slots that are not candidates.
     - dead_tone400 (its third part, a dead slot between two slots near the
       peaks of a tone at 400 MHz, whose triple saturates)
   * - DR-22
     - In the 4-way build the pruned out-of-band test keeps two pairs and
       one triple. A tone at a multiple of fs/8 is then judged from its
       local phase, so an interferer at 3.2 GHz passes for half its phases
       and lets a dead channel be excluded, and an in-band tone at 1.6 GHz
       reads out of band.
     - low
     - None. The candidate's window cannot see the interferer with the
       sums it has left, and excluding a dead channel under it is the
       outcome the requirement asks for. The limit is stated in the
       specification. After the exclusion the next windows are judged on the
       filled stream, where the interferer reads out of band.
     - eighth_phase
   * - DR-23
     - Gaussian traffic at W = 10 with channel 5 dead from power-up. The slot
       powers scatter by about 4 % and the slot means by about 13 LSB, so
       the other slots disagree in most windows, nothing commits, and the
       dead channel is never excluded.
     - medium
     - None in the design. The exclusion bound is stated for the reset
       window (W = 16), and the specification states that below W = 14 the
       exclusion of a dead channel under random traffic can come late or
       not at all.
     - dead_gaussian_short
   * - DR-24
     - Channel 5 passes its signal at a gain of 0.13 to 0.3. It is not a
       dead candidate (below 1/64 of the largest power), and its pairs and
       triples read out of band, so every window is invalid for out-of-band
       energy, nothing is excluded and no fault is raised.
     - medium
     - None. A looser threshold for the pruned sets would let an interferer
       whose aliases quiet a few slots pass as valid, and a lower
       ``DEAD_SHIFT`` would make the windows of tones near k·fs/(2M)
       invalid. The gain range is stated in the specification.
     - weak_channel
   * - DR-25
     - In the 4-way build a second dead channel, or a dead channel next to
       an excluded one, leaves no pair or no triple clear of the candidates.
       Every window was taken as out of band, naming no channel, and no
       fault was raised.
     - medium
     - The window is invalid for spread with the channel of the lowest
       candidate. No fault is raised, because a tone at a multiple of fs/8
       can make a healthy slot a candidate in the same way.
     - dead_second
   * - DR-26
     - ``DEAD_SHIFT`` = 0 makes every slot but the largest a candidate,
       so every window is out of band (formerly every channel but one was
       excluded).
     - low
     - ``DEAD_SHIFT`` = 0 turns the dead test off, so D is empty.
     - dead_shift_off
   * - DR-27
     - Reasons 5 and 12 share ``LOG_WINDOW_EXCLUSION``. A window invalid
       for an exclusion by software followed by one that excludes a dead
       channel writes one entry or two depending on whether reasons or log
       codes are compared.
     - low
     - Window entries compare log codes.
     - exclusion_log_code
   * - DR-28
     - In the 4-way build channels 0 and 1 are excluded and the exclusion
       fault is cleared by software, so I = {2, 3}, P1 holds one pair and P3
       none. The out-of-band inequality reads 0 > 0, and an interferer at
       3.1 GHz passes as valid.
     - low
     - The out-of-band test reads the filled stream (see DR-30). Each filled
       slot then reads the other excluded channel's output, and with two
       neighboring channels excluded every window is invalid (out of band,
       or saturation when their outputs are far apart), with or without the
       interferer. With channels 0 and 2 excluded at mid-scale an interferer
       alone near 3fs/8 still reads below the limit, which the specification
       states.
     - interferer_two_excluded, interferer_pair_bands on the 4-, 8- and
       16-way builds, and its top-level twin
   * - DR-29
     - After convergence channel 5 dies at 500 code LSB or more from
       mid-scale. Through the second and third taps of the differentiator
       the slots two and three places away read mean errors of about
       260 output LSB at 7 ps, beyond ``PLAUS_OFFSET``, so every window is
       invalid for spread and nothing is excluded.
     - high
     - The agreement test compares slot powers alone. A tone that moves the
       slot means also spreads the slot powers or leaves every variance
       below the silent limit.
     - dead_broadband_converged (its second part, a channel dead 1000 LSB
       above mid-scale)
   * - DR-30
     - In the 4-way build channel 1 is excluded (stuck or dead) and an
       interferer sits at exactly fs/4. With I = {0, 2, 3} the test keeps
       two pairs and one triple and reads 0.29, so the window is valid. The
       interferer is a DC alias, so the offset kind commits a pattern of
       ±9.4 LSB, which leaves a spur near −47 dBFS at fs/4 once the
       interferer has gone.
     - high
     - The out-of-band test reads every pair and triple of the filled stream,
       excluded slots included, and leaves out only those that read a dead
       candidate, directly or through a fill. This brings the excluded case
       up to the full set of slots. An interferer alone at exactly fs/4 then
       reads at least 2.0 at every phase in the 4-way build. Under in-band
       traffic that carries more difference energy than the interferer it
       still passes, as it does with no channel excluded, and the
       specification states the level. At exactly 3fs/8 it reads 0.59 at
       the worst phase, where the included slots hold the samples of a tone
       at fs/8, and the gain and skew estimates then commit as they do under
       a legal tone at fs/8 with a channel excluded.
     - interferer_excluded, eighth_phase (its window after the exclusion),
       interferer_stuck_bands and interferer_dead_bands on the 4-, 8- and
       16-way builds, and their top-level twins
   * - DR-31
     - The agreement text named the neighbor set N, which is also the
       resolution.
     - low
     - The neighbor set is named B.
     - none needed
   * - DR-32
     - The exclusion bound was stated for windows with no reason from 1 to
       5, but a multitone that clips, or traffic below the silent limit,
       holds reason 7 or 8 under in-band traffic and stops the exclusion.
     - low
     - The bound is stated for windows with no reason from 1 to 9.
     - none needed
   * - DR-33
     - ``target_latency`` and every replay test compared each output frame in
       the cycle ``DATAPATH_LATENCY`` after its input, a constant of the RTL
       package. A latency that grew in the package and the RTL together, even
       past 32 cycles, would still have passed.
     - medium
     - The test runner passes the model's latency to the testbench, whose
       stream checker compares every frame at that latency and fails when it
       exceeds the specification's 32 cycles or differs from the package.
     - target_latency and every other replay test
   * - DR-34
     - In the 8-way and 16-way builds, an in-band tone at exactly fs/(2M)
       (800 MHz and 400 MHz) at −20 dBFS over in-band tones at −18 dBFS,
       with channel 1 excluded, passes every gate and commits a gain and skew
       pattern. The sweep after it reads −37.5 and −41.2 dBFS on the model.
     - medium
     - None. The same tone commits the same kind of pattern with every
       channel converting (−40.9 and −46.3 dBFS), which the estimators'
       specification states for tones on k·fs/(2M), so the exclusion adds no
       case and the degraded hold is not extended. No single interferer above
       fs/6 gives the included slots of these builds the samples of an
       in-band tone, and the mirror of fs/(2M) about fs/4 is refused.
     - test_alias_excluded in the model's tests
   * - DR-35
     - A settled kind at a step size shift of 8 rounds away every update below 128 units. On a tone, which does not dither the rounding, a channel that drifts stops about 128 units off (0.1% of gain, 0.15 ps of skew), and a drift on alternating channels leaves skew spurs near −56 dBFS at 1.8 GHz with no log and no fault.
     - high
     - Each kind and channel carries a remainder of 2^−16 units into the next commit, so a residual of less than one unit per window is corrected at the rate of the step. The remainders of a kind sum to between 0 and M_I − 1 and stay within 22 bits.
     - test_remainders (a quarter unit a window commits a unit every four windows, the sum bound at M_I = 15 and 16, the clears), limiter_all and decision_rows_all on both simulators
   * - DR-36
     - A restart limit of 512 units set against the spread of the averaged residual that the broadband figures of 16 windows imply (2.5 to 8 standard deviations) would let noise restart a kind every few hundred windows, and each restart commits one window's noise in full.
     - high
     - The spread was measured on both kinds of broadband traffic at W = 16: the 2^−4 average of the full-step updates peaks at 156 gain and 111 skew units against the limit of 512. At W = 12 noise reaches the reset limits (one restart in 64 windows), and the specification states that software raises the limits by 2^((16 − W)/2) below W = 16.
     - test_broadband_loop (W = 12, limits raised four times, no restart), restart_none and its top-level twin
   * - DR-37
     - The offsets settle at a step size shift of 4, below ``CHECK_SHIFT`` = 5, and nearly every broadband commit moves an offset, so no commit would be fine and every check would rest on one window.
     - high
     - A commit is fine when the gain and skew kinds that it changes have reached ``CHECK_SHIFT``. The offsets do not count, because the metric hardly sees them.
     - test_remainders (fine judged by gain and skew), check_repeat_rollback, check_repeat_confirm and their top-level twins
   * - DR-38
     - A step of the converter's errors below the restart limit (for example 0.6 ps on alternating channels) is left to the settled step, which needs several hundred windows at W = 16 to bring it back within target 1.
     - medium
     - None in the design. The step response is stated in the specification with its figure from the model's closed loop, and a step of ±1 ps and ±0.5% lifts the averaged updates to 683 and 660 units, above the restart limits.
     - restart and its top-level twin (W = 12, limits scaled to the window)
   * - DR-39
     - In the 4-way build, software clears ``EXCLUDE`` after the verdict. The window was estimated from three slots, the mask at d − 1 is clear, and gain and skew from three slots would commit.
     - medium
     - The degraded hold also applies at a decision point whose window left a slot out, so it ends only at the first window with every slot included.
     - test_degraded (the window that left a slot out holds with the mask clear), degraded_release and its top-level twin
   * - DR-40
     - A kind pinned at its bound with a small outward residual fits at a halving that rounds the update to zero, so its bound hit count clears and no bound fault is raised.
     - medium
     - With the remainders, the rounded-away part accumulates until the update reaches a unit at every halving, and then the kind counts a bound hit as before.
     - test_remainders (no fit keeps values and remainders), limiter_all
   * - DR-41
     - The layout of ``MU_SHIFT_MAX`` changed, so software written for the first register map that writes 4 sets the gain and skew fields to 0.
     - medium
     - The register map version reads 1.1, and doc/interface.rst states the change.
     - top_regs (the register map scenario), test_regs (the map against the document), regs_race
   * - DR-42
     - With a largest step shift that does not exceed ``RESTART_SHIFT``, a kind's detectors never run, so its restart limit has no effect.
     - low
     - The specification states it. ``RESTART_OFFSET`` resets to 0, so the offsets, which settle at a shift of 7, never restart at the reset values.
     - test_reacquisition (the offsets at a largest shift of ``RESTART_SHIFT``, and the offsets at the reset values)
   * - DR-43
     - The detector's saturation can never act, because \|a\| stays below 2^22, and a limit of 32768 or more could never be reached.
     - low
     - No saturation, the bound is asserted, and the limits are 15 bits.
     - test_reacquisition (no saturation, bound below 2^22), coef_reacquire
   * - DR-44
     - A change of ``RESTART_SHIFT`` leaves the detector values at the old scale, so a kind can restart at once after the write.
     - low
     - None. Software changes ``RESTART_SHIFT`` with adaptation stopped, which clears the detectors.
     - none
   * - DR-45
     - A restart at a decision point that also commits the kind commits at the fine step, and the confirmation of that commit sets the count to 1, so the schedule after a restart differs from the one after reset by one commit.
     - low
     - None. The order is stated in the specification.
     - test_reacquisition (restart, then the full step)
   * - DR-46
     - The residue of step 3d goes to the lowest-numbered included channel, so with remainders that channel's applied value swings by up to M/2 units on a residual without noise, about 9 fs of skew or 57 ppm of gain at M = 16.
     - low
     - None. The swing leaves spurs far below target 1.
     - test_remainders (a noise-free loop settles every channel, an expected failure that records the swing)
