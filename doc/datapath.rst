Datapath
========

The datapath corrects every sample of the converter while traffic runs. A
frame of 32 samples enters every cycle of the 400 MHz frame clock, passes
five units in a fixed pipeline and leaves on the AXI4-Stream port a fixed
number of cycles later. The pipeline never stalls. Its coefficients, tables
and maps change only when a generation token passes, so every stage applies
one generation to a whole frame.

.. code-block:: text

   adc ──► sco_ingress ──► sco_lutpool ──► sco_ogain ──► sco_skew ──► sco_egress ──► m_axis
              │  code frame     ▲ spare port                 │ sample frame
              ▼                 │                            ▼
          histograms        solver, APB                  statistics

Parameters and builds
---------------------

All parameters are in ``sco_pkg``. The number of channels and the code width
are set at compile time by the macros ``SCO_NUM_CHANNELS`` and
``SCO_CODE_WIDTH``. ``SCO_NUM_LANES`` exists only for the formal proofs, which
run at reduced sizes (L = 8, M = 4).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Tested values
     - Meaning
   * - ``NUM_LANES`` (L)
     - 32
     - 32
     - samples per frame
   * - ``NUM_CHANNELS`` (M)
     - 16
     - 4, 8, 16
     - sub-ADCs (interleave factor)
   * - ``CODE_WIDTH`` (N)
     - 12
     - 10, 12, 14
     - converter resolution in bits
   * - ``LANES_PER_CHANNEL`` (P)
     - 2
     - 8, 4, 2
     - L / M, the lanes of one channel in a frame

The builds used by a target or a test are (M, N) = (16, 12), (8, 12),
(4, 12), (16, 10), (16, 14) and (4, 10). The default build is (16, 12).

Stream, slots and channels
--------------------------

Lane *l* of frame *n* carries stream sample *m* = 32 *n* + *l*, so lane 0 is
the earliest sample of a frame. The neighbor before lane 0 is lane 31 of the
previous frame, and the neighbor after lane 31 is lane 0 of the next frame.
The time slot of lane *l* is *s* = *l* mod M.

The lane map gives the channel (sub-ADC) that produced each slot. It holds M
entries, and lane *l* belongs to channel ``lanemap[l mod M]``. A legal map is
a permutation of 0 to M − 1, so each channel owns exactly P lanes of a frame.
The reset map is the identity. Statistics belong to slots, and coefficients
and tables belong to channels, so they follow a sub-ADC when the map changes.

Sample formats
--------------

.. list-table::
   :header-rows: 1

   * - Point
     - Format
     - Range
   * - converter code
     - N-bit offset binary, ``code``
     - 0 to 2^N − 1
   * - table delta
     - 8-bit two's complement, 1/16 LSB, even parity bit
     - −128 to 127
   * - fine sample (lutpool output)
     - N + 5 bits two's complement, 1/16 LSB
     - exact, never saturates
   * - offset
     - N + 5 bits two's complement, 1/16 LSB
     - full range
   * - gain
     - 18 bits unsigned, 17 fraction bits (1.0 is 131072)
     - 0 to 2 − 2^−17
   * - skew
     - 16 bits two's complement, units of Ts / 65536
     - ±0.5 Ts
   * - output sample
     - 16 bits two's complement, full scale ±32768
     - −32768 to 32767

Ts is the period of the interleaved stream (78.125 ps in the default build at
12.8 GS/s), so one skew unit is 1.19 fs and ±4 ps is ±3355. One code LSB is
2^(16 − N) output LSB.

Every rounding in the datapath adds one half and shifts right arithmetically
(round half up), written here as ``rnd(v, k) = (v + 2^(k−1)) >>> k``.
``sat16(v)`` clamps to −32768 and 32767.

Latency
-------

A frame presented at the converter port in cycle *c* is presented at the
AXI4-Stream port in cycle *c* + 29, whatever the coefficients, tokens, bypass
bits, gaps, parity errors or faults. The stages are split as follows.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cycles
     - Work
   * - ``sco_ingress``
     - 2
     - input register, lane map, stuck and over-range counters
   * - ``sco_lutpool``
     - 4
     - address crossbar, table read, data crossbar and parity check, add delta
   * - ``sco_ogain``
     - 4
     - subtract offset, multiply by gain (two cycles), round and saturate
   * - ``sco_skew``
     - 18
     - two correction passes of nine cycles, each with one frame of look-ahead
   * - ``sco_egress``
     - 1
     - output register, overrun detection
   * - total
     - 29
     - ``DATAPATH_LATENCY``

The requirement's limit is 32 cycles. The skew unit takes two passes (see
below), which is why the latency is 29 and not the 20 of a single pass.

Generation token
----------------

A generation is the set of values that a token loads: the lane map, the table
map (set of each channel, spare set and set valid bits), the coefficients of
every channel and the bypass bits (``generation_t``). The calibration logic
drives the pending generation and asserts the token for one cycle together
with the first frame of the new generation. The token travels with that frame,
and each stage loads the pending values when the token frame enters it. The
token frame and every later frame are processed with the new generation in
every stage. A token may travel on a frame that is not valid.

The pending generation must not change from the cycle the token is asserted
until the token frame has left the datapath, so tokens are at least 30 cycles
apart. Both rules are checked by assertions.

Bypass bits are part of the generation. ``bypass.lut`` forces delta 0 and
disables the parity check, ``bypass.ogain`` forces offset 0 and gain 1.0, and
``bypass.skew`` forces skew 0 in both passes. Bypass never changes the
latency.

Ingress (sco_ingress)
---------------------

The first stage registers the frame valid bit, the codes, the over-range bits
and the token. The second stage attaches the channel of every lane from the
active lane map, which the token frame loads from the pending generation.
The code is passed on unchanged. The ingress output (``code_frame_o``) is the
raw-code tap used by the histograms.

Every lane has a run-length counter of 16 bits. On a valid frame, the counter
increments (saturating at 65535) when the lane's code equals its code in the
previous valid frame and clears otherwise. The first valid frame after reset
clears it. Frames that are not valid leave it unchanged. ``stuck_o[l]`` is
high while the threshold is not zero and the counter is at least the
threshold.

Every lane also has a 32-bit saturating over-range counter that counts valid
frames with the lane's over-range bit set. ``overrange_clear_i`` clears every
counter, and a clear wins over an increment in the same cycle.

Both counters of a frame presented in cycle *c* are updated at the end of
cycle *c* + 1, so ``stuck_o`` and ``overrange_count_o`` include that frame
from cycle *c* + 2 on. ``stuck_o`` follows a change of ``stuck_threshold_i``
in the same cycle. A clear asserted in cycle *c* + 1 removes the frame of
cycle *c* from the count.

Tables (sco_lutpool)
--------------------

There are L + P tables of 2^N entries. Tables are grouped in M + 1 sets of
P. Table *t* belongs to set *t* div P and is copy *t* mod P of that set. Each
entry is 9 bits, an 8-bit delta and a parity bit equal to the XOR of the
delta bits (even parity).

For lane *l* of channel *c*, the set is ``s = tblmap.set_of[c]`` and the copy
is *l* div M, so the lane reads entry ``code`` of table s·P + (l div M). The
set map is a permutation of 0 to M over the channels and the spare, so no two
lanes ever read the same table. The lane's delta is:

* 0, when ``bypass.lut`` is set or ``tblmap.valid[s]`` is clear. There is no
  parity check, because the set has never been written since reset.
* 0, with the lane's parity error flag set, when the entry's parity is wrong.
* the entry's delta otherwise.

The fine sample is ``fine = (code − 2^(N−1)) · 16 + delta``, also for a frame
that is not valid. Parity errors are flagged for valid frames only. They go
to TUSER, and ``parity_chan_o[c]`` is high for one cycle, aligned with the
frame at the lutpool output, when any lane of channel *c* in that frame has a
parity error.

Spare set
~~~~~~~~~

No lane reads the spare set, so it can be written while traffic runs. It is
reached through one request port (``tbl_req_t``) shared by writes, reads and
the verify pass. A request is taken in a cycle in which ``tbl_ready_o`` is
high, which is every cycle except during a verify pass.

* A write carries a pair address *p* and two entries. Entry 2p takes
  ``data[0]`` and entry 2p + 1 takes ``data[1]``, in every copy of the spare
  set at once. A write taken while ``spare_lock_i`` is high is refused. It
  changes nothing, and ``tbl_refused_o`` is high in the next cycle.
* A read carries a copy and a pair address. ``tbl_rsp_o`` returns the two
  entries exactly two cycles after the request is taken.

The spare carries a writer tag. It is ``WRITER_NONE`` after reset, after
``spare_clear_i`` and whenever a token changes the spare set. An accepted
write sets it to the writer's tag when it was ``WRITER_NONE`` or already that
writer's, and to ``WRITER_MIXED`` otherwise. A write accepted in the same
cycle as a clear lands in the table, and the tag ends as ``WRITER_NONE``.
Every request reaches the macros one cycle after it is taken, and only in the
set that is the spare in that cycle, so a write accepted in the same cycle as
a change of the spare set is dropped, and the tag ends as ``WRITER_NONE``.
``spare_lock_i`` locks the spare against every writer, and
``spare_status_o.locked`` follows it in the same cycle.

A token that moves the spare set changes the target of the port while the
token frame passes the table read stage, so a request in the 32 cycles after
such a token has no defined target. The coefficient unit asserts
``spare_lock_i`` in the cycle in which it issues the token of a table swap, or
earlier for a software commit of the spare, and holds it until the swap is
confirmed. After a rollback token, which moves the spare back, it holds the
lock in the token's cycle and the 31 cycles after it, until that token has
passed the table read stage. A swap that is confirmed in the cycle of its own
token is held locked for the same 32 cycles. The lock therefore covers every
span in which the spare set moves. A write in that span is refused like any
other write to a locked spare, and neither the calibration logic nor the
register file starts a read or a verify pass while the spare is locked. No
request therefore meets a moving spare set.

``verify_start_i`` starts a verify pass when ``tbl_ready_o`` is high. A pass
with tag ``WRITER_NONE`` or ``WRITER_MIXED`` reports ``VERIFY_WRITER`` in the
next cycle. Otherwise the pass reads every entry of every copy and reports,
in this priority, ``VERIFY_PARITY`` when any entry has a parity error,
``VERIFY_MISMATCH`` when the copies differ anywhere, ``VERIFY_MONOTONE`` when
``delta[e] − delta[e−1] < −16`` for any entry *e* of copy 0, and
``VERIFY_PASS`` otherwise. A full pass ends exactly 2^(N−1) + 3 cycles after
it starts, and ``tbl_ready_o`` is low in between. At its end
``spare_status_o.done`` is high for one cycle with the result, and
``verified`` is set in that same cycle when the result is ``VERIFY_PASS`` and
cleared otherwise. Any accepted write, ``spare_clear_i`` or change of the
spare set clears ``verified``. A clear, a change of the spare set or a second
writer during a pass does not shorten it, and the pass then ends with
``VERIFY_WRITER``. After reset ``result`` reads ``VERIFY_PASS`` with
``verified`` and ``done`` low.

A set becomes valid only when the calibration logic commits it, and the token
that maps a channel to a set also carries that set's valid bit. A channel's
table is retired by a token that clears the valid bit of its set.

Offset and gain (sco_ogain)
---------------------------

For a lane of channel *c*::

   d = fine − offset[c]
   y = sat16(rnd(d · gain[c], N + 5))

With offset 0 and gain 1.0 the output is the code in output units, so at
N = 12 code 0 gives −32768 and code 4095 gives 32752.

Skew (sco_skew)
---------------

The differentiator has 15 antisymmetric taps, ``h[−k] = −h[k]`` and
``h[0] = 0``. The seven free taps, in units of 2^−14, are a least-squares fit
of an ideal differentiator over the band up to 0.3 fs.

.. list-table::
   :header-rows: 1

   * - k
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - h[k]
     - 15133
     - −5938
     - 2606
     - −1052
     - 353
     - −87
     - 12

They are in the generated package ``sco_taps_pkg``. For a stream *u*::

   D(u)[m]      = Σ_{k=1..7} h[k] · (u[m+k] − u[m−k])
   C(τ, u)[m]   = rnd(τ · rnd(D(u)[m], 10), 20)
   E(u)[m]      = u[m−1] − 2 · u[m] + u[m+1]
   Q(σ, u)[m]   = rnd(σ · E(u)[m], 18)

The square term of a channel is
σ = rnd(τ · τ, 15), which is τ²/2 in units of Ts² · 2^−18 and lies between 0
and 32,768. It is formed from the skew of the same generation, so
``bypass.skew`` gives σ = 0 as well.

The correction runs in two passes over the ogain output *y*. Samples of a
frame that is not valid are taken as zero (*v*), so a gap contributes zero
neighbors. A sample of a channel that the health unit has excluded is
replaced by an interpolation of its eight nearest neighbors in the stream
(*w*) before the first pass, because a stuck channel's code would otherwise
enter the derivative of every sample within seven places of it::

   v[m]    = y[m] when its frame is valid, 0 otherwise
   F(v)[m] = sat16(rnd(Σ_{k=1..4} g[k] · (v[m−k] + v[m+k]), 8))
   w[m]    = F(v)[m] when the channel of m is excluded and its frame is
             valid, v[m] otherwise
   z1[m]   = w[m] − C(τ_m, w)[m]   when its frame is valid, 0 otherwise
   w1[m]   = F1(z1)[m] when the channel of m is excluded and its frame is
             valid, z1[m] otherwise
   x[m]    = w[m] when the channel of m is excluded and its frame is
             valid, y[m] otherwise
   z[m]    = sat16(x[m] − C(τ_m, w1)[m] − Q(σ_m, w1)[m])

The weights g[k] are the Lagrange midpoint weights of degree seven in units
of 2^−8 (205, −102, 29 and −4, which sum to one half). The interpolation
error stays below 0.6 % up to 0.156 fs (2 GHz at 12.8 GS/s), where the mean
of the two nearest neighbors would be 44 % off. F1 is the same
interpolation, saturated to the range of *z1* (−83,129 to 83,128) in place of
``sat16``.

τ_m and σ_m are the skew and the square term of the channel of sample *m* in
the generation of the frame that holds *m*. The channel of a sample is taken from the lane map of its
frame, and the exclusion mask is ``excluded_i`` registered once in the skew
unit, so a frame presented at the converter port in cycle *c* is filled with
the mask that ``excluded_i`` holds in cycle *c* + 9. A window in which the
mask changes is already invalid (reason 5), so the mask needs no token. The
second pass fills the same samples again from the once-corrected neighbors
and differentiates *w1*, which never holds the excluded sample. The
excluded channel itself leaves as its filled value corrected by the second
pass (*x*), which enters no estimate and needs no base register of its own.

The first pass is held in 18 bits and never overflows, because *w* stays in
the sample range. The second pass takes the derivative of the once-corrected
stream, which removes the images that the skewed neighbors put into the
derivative. With skews alternating between +4 and −4 ps on half of the
channels and exact skew coefficients, a single pass leaves an interleaving
spur near −56 dBFS for a tone at 1.8 GHz, and two first-order passes about
−70 dBFS. What two first-order passes leave is the second-order term of the
sample's own skew, τ²ω²/2, a gain error of the skewed channels that grows with
frequency. The gain loop would absorb it only at the frequency it adapts on,
so the second pass also subtracts σ times the second difference of the
once-corrected stream. The second difference is 6 % short of the second
derivative at 0.14 fs (1.8 GHz), which leaves the term about 24 dB lower, and
the same pattern with exact coefficients then reads near −80 dBFS at 1.8 GHz.
The second difference of *w1* lies within ±332,516 (20 bits) and Q within
±41,565 (17 bits).

Each pass needs the seven samples after *m*, so lanes 25 to 31 wait for the
next frame and each pass costs one frame of look-ahead. When a token passes,
a sample near the frame boundary is corrected with its own frame's skew but
reads neighbors that were corrected by the other generation. This follows
from the rules above and needs no special case, and the reference model
reproduces it.

A pass takes nine cycles. The arithmetic needs fewer, and the spare cycles
shorten the longest paths at the slow corner. The tap differences are
registered ahead of the carry-save tree, because the valid gate, the
differences and the tree in one cycle are the latest path of the datapath in
synthesis. Saturation has a cycle of its own after the subtraction. The fill
of excluded samples uses the two registers that have no other logic ahead
of them. The weighted sums over the previous and the current frame are
formed ahead of the look-ahead register, and the terms of the next frame,
the rounding, the saturation and the select ahead of the current-frame
register.

The square terms are formed once per channel from the pending skews, in a
squarer register one cycle behind them, and the second pass loads them into
its active set with the skews at the token. A lane reads τ and σ of its
channel in the same stage, so both always come from the generation of the
frame. The second difference is taken from the same gated window as the tap
differences and travels beside the derivative. The first pass has no square
term.

.. list-table::
   :header-rows: 1

   * - Stage
     - Register
     - Logic ahead of the register
   * - 0
     - look-ahead frame
     - fill sums over the previous and current frame
   * - 1
     - current frame, last seven samples of the previous frame
     - fill terms of the next frame, ``rnd``, saturation, select of *w* (first
       pass) or *w1* (second pass)
   * - 2
     - tap differences, outer pair and center (second pass)
     - zero for samples of frames that are not valid, u[m+k] − u[m−k],
       u[m−1] + u[m+1]
   * - 3
     - sum and carry rows, second difference
     - partial products of the canonical signed digits of h[k], carry-save
       tree, pair minus twice the center
   * - 4
     - derivative, skew and square term of the lane's channel, second
       difference
     - final add, ``rnd(·, 10)``, skew and square look-up
   * - 5
     - partial products
     - τ times the low and the high half of the derivative, and in the
       second pass σ times the low and the high half of the second difference
   * - 6
     - correction, square term Q
     - sums of the partial products, ``rnd(·, 20)`` and ``rnd(·, 18)``
   * - 7
     - difference
     - base sample minus correction minus Q
   * - 8
     - pass output
     - ``sat16`` in the second pass, none in the first

Fill sums
~~~~~~~~~

A pass forms the fill of each lane in one signed word, whose width is derived
from the pass's data width W by ``fill_range`` in ``sco_skew_pkg``. The first
pass takes W = 16 and the second W = 18. The bound holds for every input
word, whatever the range of the stream that the pass reads.

The two neighbors of a pair are W-bit words, so their sum
v[m−k] + v[m+k] lies in [−2^W, 2^W − 2]. A weighted pair lies between the
products of its weight with these two ends. The total adds the four weighted
pairs and the rounding half 2^7, and lies between the sums of their lower and
upper ends::

   hi = (205 + 29) · (2^W − 2) + (102 + 4) · 2^W + 2^7 =  340 · (2^W − 1)
   lo = −(205 + 29) · 2^W − (102 + 4) · (2^W − 2) + 2^7 = −340 · (2^W − 1)

Because 256 < 340 < 512, the total needs exactly W + 10 bits. Every weighted
pair spans zero, so each partial sum on the way lies within the bound of the
total as well. This covers the sum over the previous and the current frame
that the look-ahead register holds, and every adder output before and after
it. No adder of the fill can wrap, and the rounded and saturated value is
the same as that of an unbounded sum.

.. list-table::
   :header-rows: 1

   * - Sum
     - Range, W = 16
     - Bits
     - Range, W = 18
     - Bits
   * - v[m−k] + v[m+k]
     - −65,536 to 65,534
     - 17
     - −262,144 to 262,142
     - 19
   * - 205 · (v[m−1] + v[m+1])
     - −13,434,880 to 13,434,470
     - 25
     - −53,739,520 to 53,739,110
     - 27
   * - −102 · (v[m−2] + v[m+2])
     - −6,684,468 to 6,684,672
     - 24
     - −26,738,484 to 26,738,688
     - 26
   * - 29 · (v[m−3] + v[m+3])
     - −1,900,544 to 1,900,486
     - 22
     - −7,602,176 to 7,602,118
     - 24
   * - −4 · (v[m−4] + v[m+4])
     - −262,136 to 262,144
     - 20
     - −1,048,568 to 1,048,576
     - 22
   * - total with 2^7, and every partial sum
     - −22,281,900 to 22,281,900
     - 26
     - −89,128,620 to 89,128,620
     - 28
   * - total >>> 8, ahead of the saturation
     - −87,039 to 87,038
     - 18
     - −348,159 to 348,158
     - 20

``make skew-equivalence`` proves the unit equal to a copy of its own sources
in which the fill word has W + 12 bits, so the narrower word never changes an
output (:doc:`verification`, "Formal proofs").

Egress (sco_egress)
-------------------

TVALID is the frame valid bit. Lane *l* of a valid frame is placed in
TDATA[16l + 15 : 16l], its over-range flag in TUSER[l] and its parity error
flag in TUSER[32 + l]. TDATA and TUSER are zero while TVALID is low. There is
no backpressure. A cycle with TVALID high and TREADY low is an overrun, the
frame is lost, and ``overrun_o`` is high in that same cycle.

Reset
-----

``rst_ni`` asserts asynchronously and is released through a two-flop
synchronizer, so the internal reset ends at the second rising edge at which
``rst_ni`` is high. Frames sampled at those two edges are ignored, and the
frame sampled at the next edge is the first one processed. While the internal
reset is asserted, TVALID is low, input frames are ignored, the active
generation returns to its reset value (identity map and coefficients, every
set invalid, spare set M, bypass off), the spare state clears and every
counter clears. Table contents are kept but never trusted, because every set
is invalid. The internal reset asserts as soon as ``rst_ni`` falls, so a reset
in mid-traffic drops the frames in the pipeline and TVALID falls at once.

Internal interface of sco_datapath
----------------------------------

``sco_datapath`` holds the five units. Its ports are driven by the
calibration units and the register file in the full design, and by the
testbench in the datapath tests.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - logic
     - frame clock
   * - ``rst_ni``
     - in
     - logic
     - internal reset, already synchronized
   * - ``adc_valid_i``
     - in
     - logic
     - frame valid
   * - ``adc_code_i``
     - in
     - ``code_t [L]``
     - codes, lane l in element l
   * - ``adc_ovr_i``
     - in
     - ``logic [L]``
     - over-range bits
   * - ``token_i``
     - in
     - logic
     - the frame presented in this cycle starts ``pending_i``
   * - ``pending_i``
     - in
     - ``generation_t``
     - pending generation
   * - ``stuck_threshold_i``
     - in
     - ``logic [16]``
     - run length that marks a lane stuck, 0 disables
   * - ``overrange_clear_i``
     - in
     - logic
     - clear the over-range counters
   * - ``excluded_i``
     - in
     - ``logic [M]``
     - channels excluded by the health unit, bit c is channel c
   * - ``stuck_o``
     - out
     - ``logic [L]``
     - lane stuck
   * - ``overrange_count_o``
     - out
     - ``logic [L][32]``
     - over-range counters
   * - ``code_frame_o``
     - out
     - ``code_frame_t``
     - ingress output, cycle c + 2
   * - ``parity_chan_o``
     - out
     - ``logic [M]``
     - channel had a parity error, cycle c + 6
   * - ``sample_frame_o``
     - out
     - ``sample_frame_t``
     - skew output, cycle c + 28
   * - ``tbl_req_i``
     - in
     - ``tbl_req_t``
     - spare set request
   * - ``tbl_ready_o``
     - out
     - logic
     - request port free
   * - ``tbl_rsp_o``
     - out
     - ``tbl_rsp_t``
     - read data
   * - ``tbl_refused_o``
     - out
     - logic
     - a write was refused
   * - ``spare_lock_i``
     - in
     - logic
     - lock the spare against writes
   * - ``spare_clear_i``
     - in
     - logic
     - mark the spare unwritten
   * - ``verify_start_i``
     - in
     - logic
     - start a verify pass
   * - ``spare_status_o``
     - out
     - ``spare_status_t``
     - lock, busy, tag, verified, done and result
   * - ``m_axis_tvalid_o``
     - out
     - logic
     - TVALID
   * - ``m_axis_tready_i``
     - in
     - logic
     - TREADY
   * - ``m_axis_tdata_o``
     - out
     - ``logic [512]``
     - TDATA
   * - ``m_axis_tuser_o``
     - out
     - ``logic [64]``
     - TUSER
   * - ``overrun_o``
     - out
     - logic
     - TVALID high with TREADY low
