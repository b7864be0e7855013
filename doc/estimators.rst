Estimators
==========

The statistics unit accumulates seven sums per time slot over each window of
the corrected stream. The solver turns them into residual offsets, gains and
skews, gates each kind, and turns finished histogram runs into correction
tables. The estimators follow the reference thesis (Elbornsson, Equalization
of Distortion in A/D Converters): skew from the energy of adjacent
differences with the noise removed (section 4.3), noise from an AR prediction
error or q²/12 (sections 4.3.3 and 4.3.4), and tables from code density
against a smoothed amplitude distribution (section 2.4). Every result below is
defined exactly in integers, and the model reproduces it bit for bit. How the
microcode reaches it is free.

Arithmetic
----------

Every intermediate value is an exact integer unless a width is stated.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Notation
     - Value
   * - ``rnd(v, k)``
     - (v + 2^(k−1)) >>> k for k ≥ 1, and v for k = 0 (round half up, as in
       :doc:`datapath`)
   * - ``shift(v, k)``
     - v · 2^k for k ≥ 0, ``rnd(v, −k)`` for k < 0
   * - ``⌊a / b⌋``
     - the floor of the exact quotient, for b > 0 and any sign of a
   * - ``divround(a, b)``
     - ⌊(2a + b) / 2b⌋, the quotient rounded half up, for b > 0
   * - ``isqrt(x)``
     - the largest integer whose square is at most x, for x ≥ 0
   * - ``bitlen(x)``
     - the number of bits of x ≥ 0, with ``bitlen(0)`` = 0
   * - ``clamp(v, lo, hi)``
     - v limited to the range lo to hi
   * - ``v >> k``, ``v >>> k``
     - ⌊v / 2^k⌋, written ``>>`` for values that cannot be negative and
       ``>>>`` for signed values

Slot indices are taken modulo M, so slot −1 is slot M − 1. I is the set of
included slots (slots whose channel is not excluded), M\ :sub:`I` its size,
and ``map[s]`` the channel of slot *s* in the active lane map.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Set
     - Members
     - Use
   * - P1
     - *s* with *s* − 1 and *s* in I
     - adjacent pairs, lag 1
   * - P2
     - *s* with *s* − 2 and *s* in I
     - lag 2
   * - P3
     - *s* with *s* − 2, *s* − 1 and *s* in I
     - second differences, double gaps

Statistics (sco_stats)
----------------------

Samples
~~~~~~~

The statistics tap the skew output (``sample_frame_o``), the data that the
egress sends. y[m] is the 16-bit sample of stream sample *m*. Samples of a
frame that is not valid are taken as zero, as sample and as neighbor, and its
over-range bits as zero. For lane 0 the previous samples y[m − 1] and
y[m − 2] are lanes 31 and 30 of the previous frame, and for lane 1 y[m − 2]
is lane 31 of the previous frame. Lane *l* belongs to slot *l* mod M.

For every lane the unit forms seven values. The products are shifted right
with rounding by

.. code-block:: text

   sh = log2(P) + W − 6

which is 5 to 15 over the legal builds and windows.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Sum (``stat_e``)
     - Lane value
     - Meaning
   * - ``STAT_SUM``
     - y[m]
     - mean
   * - ``STAT_SQUARE``
     - ``rnd(y[m]², sh)``
     - power
   * - ``STAT_DIFF``
     - ``rnd((y[m] − y[m−1])², sh)``
     - adjacent-difference energy of the pair ending in the slot
   * - ``STAT_LAG1``
     - ``rnd(y[m] · y[m−1], sh)``
     - lag-1 product
   * - ``STAT_LAG2``
     - ``rnd(y[m] · y[m−2], sh)``
     - lag-2 product
   * - ``STAT_DIFF2``
     - ``rnd((y[m] − 2y[m−1] + y[m−2])², sh)``
     - second-difference energy, out-of-band monitor
   * - ``STAT_OVERRANGE``
     - over-range bit of lane *l*
     - clipping

X\ :sub:`s`\ (f) is the sum of a lane value over the P lanes of slot *s* in
accumulation frame *f*.

Taper
~~~~~

The six sums other than ``STAT_OVERRANGE`` are weighted with a piecewise
linear Hann taper over each half window, so that a tone whose alias in every
sub-ADC lies near DC (near k · fs/M) or whose square does (near k · fs/2M)
leaks little into the slot statistics. Each half of the accumulation phase is
64 blocks of N\ :sub:`b` = 2^(W−7) frames. The knots are

.. code-block:: text

   k_j = floor(1024 · (1 − cos(2π j / 64)) + 1/2),   j = 0 … 64

      0    5   20   44   78  121  173  232  300  374  455  541  632  727
    824  924 1024 1124 1224 1321 1416 1507 1593 1674 1748 1816 1875 1927
   1970 2004 2028 2043 2048 2043 2028 2004 1970 1927 1875 1816 1748 1674
   1593 1507 1416 1321 1224 1124 1024  924  824  727  632  541  455  374
    300  232  173  121   78   44   20    5    0

and k\ :sub:`1` + … + k\ :sub:`63` = 65536. The knots are fine enough
that their rounding adds no leakage floor. Knots rounded at a scale of 32
leave a floor near 10^−3, which lets a tone bias the slot powers.

For block *j* of a half, with frames *f* = 0 … N\ :sub:`b` − 1 of the
block,

.. code-block:: text

   B0_j = Σ_f X(f)
   B1_j = Σ_f f · X(f)
   T_j  = k_j · B0_j + rnd((k_{j+1} − k_j) · (2 · B1_j + B0_j), W − 6)

which gives frame *f* the weight k\ :sub:`j` + (k\ :sub:`j+1` −
k\ :sub:`j`) (2f + 1) / 2N\ :sub:`b`. The half sum is the sum of T\ :sub:`j`
over its 64 blocks, and the full sum is the first half sum plus the second.
Each addition into a window sum saturates to ±(2^47 − 1) and sets the sum's
saturation flag, which stays set until the next window. The over-range sum is
the plain count over the frames of its half or window.

A stepped taper would not do. Its steps put images of the Hann main lobe at
one cycle per block, where a −1 dBFS tone near 800 MHz ± 0.78 MHz at W = 16
leaves offsets that give an 800 MHz spur near −43 dBFS. The linear taper puts
those images below the −70 dBFS target (see `Gating`_).

The total weight of a slot is P · 2^(W+10) samples, and 2^sh · 2^16 equals
it, so a full sum of products is the mean of the product in units of 2^−16
output LSB², and a full ``STAT_SUM`` is the mean sample times
P · 2^(W+10).

Ranges
~~~~~~

A signal band-limited to fs/6 with \|y\| ≤ 2^15 has
\|y[m] − y[m−1]\| ≤ (π/3) · 2^15 and \|y[m] − 2y[m−1] + y[m−2]\| ≤
(π/3)² · 2^15, so every product is below 1.2 · 2^30 in magnitude. Each
rounded product adds at most 1/2, and the linear weighting adds at most 1/2 per
block.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Sum
     - Largest magnitude (in-band, full scale)
     - Largest over all builds
   * - products, full window
     - 2^16 · 1.2 · 2^30 + P · 2^(W+9) + 128
     - 0.6 · 2^47 + 2^30
   * - ``STAT_SQUARE``, ``STAT_LAG1``, ``STAT_LAG2``, any signal
     - 2^16 · 2^30 + P · 2^(W+9) + 128
     - 0.5 · 2^47 + 2^30
   * - ``STAT_SUM``
     - P · 2^(W+10) · 2^15
     - 2^46
   * - ``STAT_OVERRANGE``
     - P · 2^W
     - 2^21

Every sum of every build and window therefore stays below 2^47 − 1 for
in-band signals up to full scale. As an example, a −1 dBFS tone at 100 MHz in
the (4, 10) build at W = 16 has a mean lag-1 product of 4.3 · 10^8, which
puts 2.8 · 10^13 into the lag-1 sum, a fifth of the limit. Only
``STAT_DIFF`` and ``STAT_DIFF2`` can saturate, and only for a signal with
energy above fs/6, which makes the window invalid in any case. For any input
B0 fits 35 bits and B1 fits 46 bits, so block sums never overflow.

Block variation
~~~~~~~~~~~~~~~

The taper cannot remove a tone whose alias moves slowly across the window.
Such a tone shows as slot means or slot powers that change from block to
block. For this test the window is taken as 128 blocks *b* = 0 … 127 (both
halves), using the untapered block sums of the included slots:

.. code-block:: text

   b1[b][s] = B0 of STAT_SUM,    T1[b] = Σ_{s ∈ I} b1[b][s]
   b2[b][s] = B0 of STAT_SQUARE, T2[b] = Σ_{s ∈ I} b2[b][s]

Two scale shifts are fixed from the first block:

.. code-block:: text

   β   = bitlen(T2[0])
   e_p = max(0, β − 14)
   e_m = max(0, floor((β + sh) / 2) − 7)

For every block and every included slot:

.. code-block:: text

   p1 = clamp(rnd(M_I · b1[b][s] − T1[b], e_m), −32768, 32767)
   p2 = clamp(rnd(M_I · b2[b][s] − T2[b], e_p), −32768, 32767)
   Q1[s] += p1    R1[s] += p1²
   Q2[s] += p2    R2[s] += p2²

At the end of the window, with U = Σ\ :sub:`b` T2[b] and
Ū = ``rnd(U, 7 + e_p)``:

.. code-block:: text

   V1[s] = R1[s] − rnd(Q1[s]², 7)
   V2[s] = R2[s] − rnd(Q2[s]², 7)
   mean flag of s:   V1[s] · 2^(2·e_m) > VAR_K · (M_I − 1) · U · 2^sh
   power flag of s:  V2[s] · M_I · P · 2^W > VAR_K · (M_I − 1) · Ū² · 2^15

V1 and V2 are the variances of the slot's pattern over the blocks. The right
sides are ``VAR_K`` times what white noise of the window's power gives, so
Gaussian traffic reads about 1 and ``VAR_K`` = 8 leaves a wide margin. Slots
outside I have both flags clear. I is the included set at settle 0 of the
window, since an exclusion change invalidates the window.

Snapshots
~~~~~~~~~

The snapshot holds, for every slot, the seven sums of the full window and of
the first half, and for the full window an eighth entry ``STAT_FLAGS`` with
the mean flag in bit 0, the power flag in bit 1 and the saturation flag of
any of the slot's sums during the window in bit 2. The full snapshot is
complete, flags included, 128 cycles after the last accumulation frame. Its
reader port is ``stats_req_t`` with a 4-bit ``stat_e``.

Solver window program (sco_solver)
----------------------------------

The window program reads the full snapshot F and the half snapshot A, and
forms the second half as B = F − A. In the views A and B every sum is
doubled, so the three views share the full-window scale. A valid window has no
saturated sum, so the views are exact.

Slot quantities
~~~~~~~~~~~~~~~

For each view and slot, with values in output LSB:

.. code-block:: text

   m_s  = rnd(STAT_SUM_s, log2(P) + W + 2)            mean, 2^−8
   v_s  = max(0, STAT_SQUARE_s − m_s²)                  variance, 2^−16
   E_s  = max(0, STAT_DIFF_s − (m_s − m_{s−1})²)       pair s−1 to s, 2^−16
   c1_s = STAT_LAG1_s − m_s · m_{s−1}                   lag-1 covariance
   c2_s = STAT_LAG2_s − m_s · m_{s−2}                   lag-2 covariance
   F2_s = max(0, v_s + v_{s−2} − 2 · c2_s)              pair s−2 to s, 2^−16

Normalized ratio
~~~~~~~~~~~~~~~~

Several estimates divide a slot's value by the mean over a set J. For
x\ :sub:`s` ≥ 0:

.. code-block:: text

   T  = Σ_{j ∈ J} x_j                   (the kind holds when T = 0)
   e  = max(0, bitlen(T) − 32)
   q  = floor(2^56 / (T >> e))
   nratio(x_s, J) = rnd((x_s >> e) · q · |J|, 36)

The result is x\ :sub:`s` / mean\ :sub:`J`\ (x) in units of 2^−20. The
product never exceeds 2^56 times the size of J.

Noise
~~~~~

One noise variance λ is estimated per window from the full view, by the AR(2)
prediction error of the slot-averaged lags (thesis, section 4.3.4), floored
at the quantization noise q²/12 (section 4.3.3) and capped at ``NOISE_CAP``:

.. code-block:: text

   R0 = floor(Σ_{s ∈ I}  v_s  / M_I)
   R1 = floor(Σ_{s ∈ P1} c1_s / |P1|)
   R2 = floor(Σ_{s ∈ P2} c2_s / |P2|)
   e  = max(0, bitlen(R0) − 31)
   ρ1 = clamp(floor((R1 >>> e) · 2^30 / (R0 >> e)), −2^30, 2^30)
   ρ2 = clamp(floor((R2 >>> e) · 2^30 / (R0 >> e)), −2^30, 2^30)
   sq = rnd(ρ1², 30)
   a  = 2^30 − ρ2
   b  = 2^30 + ρ2 − 2 · sq
   c  = 2^30 − sq
   r  = min(floor(a · b / c), 2^30)  when b > 0 and c > 0, else 0
   λ_AR  = shift((R0 >> e) · r, e − 30)
   λ_q   = floor(2^(48 − 2N) / 12)
   λ_cap = NOISE_CAP · 2^(40 − 2N)
   λ  = max(λ_q, min(λ_AR, λ_cap))

When R0 >> e is 0, λ = λ\ :sub:`q`. λ serves only the skew kind, so it is not
formed when that kind holds for two or more excluded slots, where P1 or P2
can be empty. r / 2^30 is the Yule-Walker prediction
error (1 − ρ2)(1 + ρ2 − 2ρ1²) / (1 − ρ1²) relative to the variance. λ is in
2^−16 output LSB², and λ\ :sub:`q` is 21.3 output LSB² at N = 12.

The noise is common to all slots on purpose. An AR(2) model does not fit a
broadband signal, whose prediction error is then mostly signal: a flat
spectrum to 1.8 GHz has lags 0.875 and 0.555 and an AR(2) error of 0.046 of
its power with no noise at all. A slot's own lags contain its own sampling
interval, so per-slot noise terms subtract more from a wide gap than from a
narrow one. A gap widened by 0.02 Ts then reads 2.2% narrow, and the loop
walks the wrong way. Lags averaged over the ring carry no timing error, and
the cap keeps the signal's share of the prediction error from reaching the
energies. Sums that touch an excluded slot are left out of R0, R1 and R2.

Offsets
~~~~~~~

From the full view, the offset residual of slot *s* is its mean less the mean
of the included slots:

.. code-block:: text

   m_I = floor(Σ_{s ∈ I} m_s / M_I)
   o_s = m_s − m_I                     2^−8 output LSB

The residual vector is r\ :sub:`map[s]` = o\ :sub:`s` with F = 20 − N, which
makes it 2^−(20−N) of the 1/16 LSB offset unit. A positive residual raises the
channel's offset, which lowers its output mean. The gain between offset and
output is ignored, because it is within a few percent of one.

Gains
~~~~~

.. code-block:: text

   u_s = nratio(v_s, I)                power relative to the mean, 2^−20
   g_s = isqrt(floor(2^60 / u_s))      sqrt(mean / power), 2^−20
   r_map[s] = gain_map[s] · (g_s − 2^20)

gain\ :sub:`c` is the active gain of channel *c*, so the residual is the
multiplicative update in units of 2^−37 (F = 20). A u\ :sub:`s` of 0 holds
the kind.

Skews
~~~~~

Skew comes from the energy of adjacent differences (thesis, section 4.3.1,
equations 4.8 to 4.10). A sampling interval that is longer than Ts by
δ gives an energy larger by about (1 + δ/Ts)², after the noise 2λ of the two
samples is taken off (section 4.3.2). The slots form a ring of M intervals
that add up to M · Ts.

.. code-block:: text

   E'_s = E_s − 2λ                      for s ∈ P1 (the kind holds if any ≤ 0)
   ε_s  = nratio(E'_s, P1)
   ℓ_s  = isqrt(ε_s · 2^20) − 2^20      interval s−1 to s, less Ts, 2^−20 Ts

The thesis normalizes the square roots by their mean, and this normalizes the
energies before the root. The two differ by a factor common to all gaps,
which the zero-mean step below removes to first order. Because the estimate is
made on corrected data, each window refines the previous commit, which is the
fixed-point refinement of the thesis (equation 4.7).

When one slot *x* is excluded, pairs *x* and *x* + 1 are missing and the ring
is closed by the double interval from slot *x* − 1 to slot *x* + 1, measured
from the lag-2 energy and normalized by the other lag-2 energies:

.. code-block:: text

   d    = x + 1
   E2'_j = F2_j − 2λ        for j = d and j ∈ P3
                            (the kind holds if any ≤ 0 or P3 is empty)
   ε_d  = nratio(E2'_d, P3)
   ℓ_d  = 2 · isqrt(ε_d · 2^20) − 2^21   double interval less 2 Ts, 2^−20 Ts

With two or more excluded slots the skew kind holds. The links are made zero
mean over the closed ring, the double link counting as two intervals:

.. code-block:: text

   μ    = (Σ_{s ∈ P1} ℓ_s + ℓ_d) >>> log2(M)        (ℓ_d = 0 without exclusion)
   ℓ_s  = ℓ_s − μ   for s ∈ P1
   ℓ_d  = ℓ_d − 2μ

The skews follow by a cumulative sum along the ring, starting at slot
s\ :sub:`0` = 0 without exclusion and at s\ :sub:`0` = *x* + 1 with one:

.. code-block:: text

   τ_{s0} = 0
   τ_s    = τ_{s−1} + ℓ_s     for s = s0 + 1, s0 + 2, …, up to the slot
                              before s0 (before x with an exclusion)
   τ̄      = floor(Σ_{s ∈ I} τ_s / M_I)
   r_map[s] = τ_s − τ̄

The residual is in 2^−20 Ts, which is 2^−4 of the skew unit (F = 4). A
positive residual means the channel samples late, and raising its skew
subtracts more of the derivative.

Without the double link, forcing the remaining gaps to zero mean is wrong. A
stuck channel 5 between channel 4 at +4 ps and channel 6 at −4 ps leaves
gaps that sum to +8 ps, and the loop settles on a ramp from −4 ps to +4 ps
across the healthy channels, which the metric cannot see because every
remaining gap is then equal. With the double link the same case converges
in six windows of W = 12 under 24 tones between 108 MHz and 1.8 GHz. The
included channels end 0.017 ps RMS from the plant when the solver's
committed skews are subtracted from the plant directly
(``test_double_link_converges_without_ramp``), and 0.024 ps RMS when the
datapath corrects the samples (``test_double_link_through_datapath_correction``),
both in the model's tests (``make model-test``). The second figure relies on
the fill of excluded samples in the skew unit. Without it the neighbors'
derivatives read the stuck code, and the same run ends 2.4 ps RMS away.

Gating
~~~~~~

Each kind is computed from the full view and holds for the window when any of
its checks fails. A held kind keeps its active values and logs
``LOG_KIND_HOLD`` with the kind in the channel field, once each time it goes
from not held to held. The other kinds may still commit. The half checks use
the views A and B and compare the two halves against the white-noise variance
of a half-window estimate, so broadband traffic passes and a signal whose
statistics change between the halves fails. Let
H = ``HALF_K`` · 2^(42 − W − log2(P)).

.. list-table::
   :header-rows: 1
   :widths: 14 30 28 28

   * - Kind
     - Halves disagree
     - Variation
     - Plausibility
   * - offset
     - (o\ :sup:`A`\ :sub:`s` − o\ :sup:`B`\ :sub:`s`)² >
       ⌊``HALF_K`` · v\ :sub:`s` / 2^(log2(P) + W − 1)⌋ for an *s* in I
     - mean flag of an *s* in I
     - \|o\ :sub:`s`\| > ``PLAUS_OFFSET`` · 2^(20 − N) for an *s* in I
   * - gain
     - (u\ :sup:`A`\ :sub:`s` − u\ :sup:`B`\ :sub:`s`)² > H for an *s* in I
     - power flag of an *s* in I
     - \|u\ :sub:`s` − 2^20\| > 16 · ``PLAUS_GAIN`` for an *s* in I
   * - skew
     - (ε\ :sup:`A`\ :sub:`s` − ε\ :sup:`B`\ :sub:`s`)² > H for an *s* in
       P1, or a non-positive E' in view A or B
     - power flag of an *s* in I
     - \|ℓ\ :sub:`s`\| > 16 · ``PLAUS_SKEW`` for an *s* in P1, or
       \|ℓ\ :sub:`d`\| > 32 · ``PLAUS_SKEW``

The three layers cover each other. A tone whose alias passes through DC
within a few cycles per window moves the block pattern and sets the
variation flags, one that stays still for the whole window makes an
implausible spread, and a faster one is removed by the taper. Over a sweep of
a −1 dBFS tone within ±3 MHz of 400, 800, 1200 and 1600 MHz at W = 16, in
250 Hz steps, every update that passes the gating gives an interleaving spur
below −78 dBFS. Without the taper and the variation test the half-window check
alone commits offsets at 800.012256 MHz, where each half holds 1.004 beat
cycles, the two halves agree within 0.18 LSB on a false 7.3 LSB pattern, and
the committed offsets make an 800 MHz spur at −49 dBFS. At exactly k · fs/2M
or k · fs/M the error is not observable from the signal. The plausibility
checks hold the kinds that a strong tone disturbs, and a weaker one passes
them and is committed like a mismatch (see `Broadband and repeating
traffic`_).

Broadband and repeating traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A signal with a continuous spectrum adds a random part to every slot
statistic. Two of its components whose frequencies differ or add up to
k · fs/M leave a product at k · fs/M in every slot sum. Across the slots it
reads as a mismatch pattern of harmonic k, with a phase that changes from one
window to the next. Its size relative to the statistic does not depend on the
signal level and falls as 2^(−W/2). A band that ends at 1.8 GHz reaches only
the harmonics 1 to 4 of the default build. The cumulative sum of the links
raises the first harmonic of the skews by 1/(2 sin(π/M)), which is 2.6 at
M = 16. Most of the skew error of a broadband run lies in that harmonic and
shows as images at fs/M ± f. The step schedule (see :doc:`calibration`)
averages the random part over the windows of a run, and the eight-tone
traffic of the targets, which has no pair of components on k · fs/M, has none.

Sixteen windows of W = 16 do not average it below the level of target 1. After
16 windows of flat band noise from 5 MHz to 1.8 GHz at −9 dBFS, with no line
on a multiple of fs/2M (``case1_broadband_line_free``), the committed gains
and skews are off by up to 0.24% and 0.32 ps in a pattern of the harmonics 1
to 3, and a −1 dBFS tone at 1.8 GHz shows an image at −58.8 dBFS
(``make test-long``). The error is estimation noise and not a bias of the
estimators. It falls only with more samples, and the 2^20 cycles of the
convergence target hold too few of them for this traffic. The noise of this
case also repeats every 2^24 samples, about seven and a half windows, and its
error stops falling after that (see below). On traffic that does not repeat,
the step schedule of :doc:`calibration` goes on averaging after the
convergence target, and the error goes on falling until the step settles
(see "Broadband traffic and drift" there). The gain error of a window also
enters the adjacent-difference energies of both pairs of its channel, and the
skews of a broadband run follow the gain error as well as their own noise. A
larger ``MU_SHIFT_MAX`` lowers the error that the schedule settles at on
broadband traffic, at the cost of a slower response to drift.

Traffic that repeats every R samples gives every channel the same R/M samples
in each window, and its random part is the same in every window. The loop then
commits the mean, power and difference energy of that record as offsets, gains
and skews, however many windows it runs. A spectral line on k · fs/M is the
limit of this case. It aliases to a constant of its own phase in every
channel, as the tone at k · fs/M above does, and unless it is strong the
plausibility checks pass it. The block does not refuse such windows. Their
statistics agree between the halves and from block to block exactly as those
of a mismatch do, so no check on the window sums can tell the two apart, and a
check that refused windows whose halves agree better than noise would also
refuse the tone and multitone traffic of the targets. The plausibility limits
and the bounds keep the committed values in range. Band noise that repeats
every 2^17 samples, with lines at 800 and 1600 MHz, leaves images of a −1 dBFS
tone up to −43.1 dBFS after 16 windows (``case1_broadband_spurs``,
``make test-long``).

Exceptions
~~~~~~~~~~

Every division and square root above has a positive divisor and a
non-negative operand by construction, or a stated rule for the case that
would not. The solver raises the arithmetic fault when an iterative divide is
started with a divisor of zero or less, when an ``isqrt`` operand is negative,
or when a result does not fit the width of its scratch word. The proposal of
that window is dropped. Legal data reaches only one of these cases: when the
dead test excludes one channel and the stuck test every other included
channel at one edge (each counts the others as still included), every slot
is excluded, and once the exclusion fault is cleared the window program divides
by an included count M_I of zero. The arithmetic fault then freezes the loop
again, which is the intended outcome for a block with no usable channel
(``fault_arith``).

Histograms (sco_hist)
---------------------

The histogram unit counts raw codes at the ingress output (``code_frame_o``).
It has P lane RAMs and one ensemble RAM of 2^N counters of 32 bits. During a
run on channel *c*, lane RAM *r* counts the code of the lane of copy *r*
(lane ``map⁻¹[c]`` + *r* · M) in every counted frame, and the ensemble RAM
counts one lane per counted frame, lane *i* mod L in the *i*-th counted frame
of the run (*i* = 0, 1, …). Each RAM is a read-modify-write pipeline that
takes one increment per cycle, and increments of the same code in flight are
forwarded so that each counts exactly once. Counters saturate at 2^32 − 1.

A run is armed at a decision point (see :doc:`calibration`) or started by a
software capture. Its first 2^(N−1) cycles clear every RAM, whatever it held
from reset or an earlier run. A frame is counted when it is valid, when it is
a frame of an accumulation phase (as it will be at the statistics tap), and
when it reaches the ingress output after the clear has ended. The run ends
after 2^``RUN_LOG2`` / P counted frames, which is 2^``RUN_LOG2`` samples of
the channel. Counting pauses outside accumulation phases, so a run spans
several windows when it is long.

At its end the run records five totals, which the health unit judges (see
:doc:`health`):

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Total
     - Counts
   * - samples
     - counted samples of the channel, 2^``RUN_LOG2`` for a finished run
   * - rail low, rail high
     - counted samples of the channel at code 0 and at code 2^N − 1
   * - over-range
     - counted samples of the channel with the over-range bit set
   * - distinct
     - codes whose counter in lane RAM 0 went from 0 to 1 during the run

A run is abandoned, and the RAMs are free again, when a frame of an
accumulation phase that is not valid reaches the ingress output while the run
counts, when freeze is asserted, when a lane map token issues, when the run's
channel is excluded or when ownership changes.

Table program
-------------

The table program turns a valid run of channel *c* into a table in the spare
set. With R = ``RUN_LOG2``, σ = ``SMOOTH_SHIFT``, H\ :sub:`r` the lane RAMs
and Ens the ensemble RAM:

Amplitude distributions (thesis, section 2.4.3). fY is the channel's code
density, and fU its zero-phase smoothing by a first-order filter run forward
and then backward, in units of 2^−8 counts:

.. code-block:: text

   fY[k] = Σ_{r < P} H_r[k]                                    k = 0 … 2^N − 1
   a[0]  = fY[0] · 2^8
   a[k]  = a[k−1] + rnd(fY[k] · 2^8 − a[k−1], σ)               k = 1 … 2^N − 1
   fU[2^N − 1] = a[2^N − 1]
   fU[k] = fU[k+1] + rnd(a[k] − fU[k+1], σ)                    k = 2^N − 2 … 0

Code width errors (section 2.4.4, the initial estimate of algorithm 2.2).
θ\ :sub:`k` is the relative width error of code *k* in 2^−16 LSB, forced to
zero where the excitation is low and at the two rail codes:

.. code-block:: text

   excited(k) = 0 < k < 2^N − 1  and  fU[k] ≥ EXC_MIN · 2^8  and  fU[k] > 0
                and  Ens[k] ≥ ENS_MIN
   θ_k = clamp(floor(fY[k] · 2^24 / fU[k]) − 2^16, −2^16, 2^17)  if excited(k)
   θ_k = 0                                                        otherwise

Width trend. A ratio against the smoothed distribution cannot see a width
error that changes slowly from code to code, because fU follows it. The slow
part of θ is therefore estimation bias, and it is removed before the centers
are summed. On a histogram that is not smooth at the scale of the smoothing
(a tone that aliases close to DC in every channel, or a few tones with sharp
peaks) that bias reaches several per cent, and the sum over two thousand codes
would move the centers by tens of LSB. The trend s is a smoothing of θ run
down from the top code, with a pole a quarter of that of fU, so that it leaves
the width errors that the ratio can see nearly untouched:

.. code-block:: text

   s[2^N − 1] = θ_{2^N − 1}
   s[k] = s[k+1] + rnd(θ_k − s[k+1], σ + 2)                      k = 2^N − 2 … 0
   θ'_k = θ_k − s[k]                                             k = 0 … 2^N − 1

θ' is not forced to zero where the excitation is low, so the trend of the top
and bottom excited codes dies out over a few codes beyond them.

Code centers. The center of code *k* lies above its nominal place by the
widths of the codes below it and half its own width:

.. code-block:: text

   C_0 = 0,   C_k = C_{k−1} + θ'_{k−1}
   ĉ_k = clamp(rnd(C_k + (θ'_k >>> 1), 8), −2^15, 2^15 − 1)     2^−8 LSB

Weighted mean and slope. The weighted mean and the weighted slope of the
centers over the channel's own histogram are removed, so that a table swap
moves neither the channel's mean nor its power and does not fight the offset
and gain loop. With w\ :sub:`k` = fY[k] >> (R − N − 4) and
x\ :sub:`k` = k − 2^(N−1):

.. code-block:: text

   S0 = Σ w_k,   S1 = Σ w_k · x_k,   T0 = Σ w_k · ĉ_k
   xm = divround(S1, S0),   cm = divround(T0, S0)
   x'_k = x_k − xm,   c'_k = ĉ_k − cm
   Sxx = Σ w_k · x'_k²,   Sxc = Σ w_k · x'_k · c'_k
   β   = clamp(floor(Sxc · 2^16 / Sxx), −2^31, 2^31 − 1)   (0 when Sxx = 0)

S0 is never 0 for a valid run. β is the slope in 2^−24 LSB per code.

Deltas. Quantized to 1/16 LSB, clamped to 8 bits, then raised where needed so
that the corrected transfer is monotone, which makes every solver table pass
the verify pass:

.. code-block:: text

   δ_k = clamp(rnd(c'_k · 2^16 − β · x'_k, 20), −128, 127)
   δ_k = max(δ_k, δ_{k−1} − 16)              k = 1 … 2^N − 1, in order

Entry *k* of every copy of the spare is {^δ\ :sub:`k`, δ\ :sub:`k`}. The
program writes all 2^(N−1) pairs with tag ``WRITER_SOLVER`` and then starts a
verify pass. Its widths are within 48 bits except β's dividend, which has 66.

The smoothing pole trades noise in fU against bias where the amplitude
distribution curves. The trend follows the same pole, so a smaller pole also
passes slower width errors into the centers, together with more of that bias.

The program yields to the window program at chunk boundaries no more than 512
cycles apart and keeps its state in scratch. It may use two of the histogram
RAMs as scratch once it has read them. Its total length is at most
2^(N+6) cycles of solver time, which is 2^18 at N = 12.
