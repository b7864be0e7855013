Interface
=========

``sco_top`` takes a frame of 32 converter codes in every cycle of the frame
clock and delivers the corrected frame on an AXI4-Stream master port a fixed
number of cycles later. Software reaches the block through an APB4 slave port
and one level interrupt. This document is normative for everything seen at
these ports and in the registers. The arithmetic applied to the samples is
given in :doc:`datapath`, and the calibration behind the registers in
:doc:`calibration`, :doc:`estimators` and :doc:`health`.

Ports
-----

Widths are given for the default build (L = 32 lanes, M = 16 channels,
N = 12 bits), with the general form in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 22 6 14 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - frame clock, 400 MHz, also the APB clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``adc_valid_i``
     - in
     - 1
     - frame valid
   * - ``adc_code_i``
     - in
     - 384 (L·N)
     - codes, offset binary, lane *l* in bits [N·l + N − 1 : N·l]
   * - ``adc_ovr_i``
     - in
     - 32 (L)
     - over-range bits, lane *l* in bit *l*
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - TVALID
   * - ``m_axis_tready_i``
     - in
     - 1
     - TREADY
   * - ``m_axis_tdata_o``
     - out
     - 512 (16·L)
     - TDATA, corrected samples
   * - ``m_axis_tuser_o``
     - out
     - 64 (2·L)
     - TUSER, over-range and parity flags
   * - ``psel_i``
     - in
     - 1
     - PSEL
   * - ``penable_i``
     - in
     - 1
     - PENABLE
   * - ``pwrite_i``
     - in
     - 1
     - PWRITE
   * - ``paddr_i``
     - in
     - 16
     - PADDR, byte address
   * - ``pwdata_i``
     - in
     - 32
     - PWDATA
   * - ``pstrb_i``
     - in
     - 4
     - PSTRB
   * - ``pprot_i``
     - in
     - 3
     - PPROT, ignored
   * - ``pready_o``
     - out
     - 1
     - PREADY
   * - ``prdata_o``
     - out
     - 32
     - PRDATA
   * - ``pslverr_o``
     - out
     - 1
     - PSLVERR
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, active high

Every input is sampled at the rising edge of ``clk_i``. Every output is driven
by a flip-flop, with no combinational path from an input, and changes only
after a rising edge of ``clk_i`` or when ``rst_ni`` falls.

A cycle is the clock period ending at a rising edge. A value presented in
cycle *c* is sampled at the edge that ends cycle *c*, and a register updated
at that edge shows its new value from cycle *c* + 1.

Port timing
~~~~~~~~~~~

Every port but ``rst_ni`` is timed against the register clock, which is
``clk_i`` as it arrives at the block's registers through the block's clock
tree. The converter, the stream sink and the APB master must launch and
capture on the register clock, which the integrator derives from the clock
that drives ``clk_i``. The ports are timed with the register clock anywhere
from 200 to 580 ps after ``clk_i`` at both corners, so an input may be
launched and an output captured at any point of that range. The block's
clock tree must reach every register within that range at both corners.
The clock uncertainty is 50 ps.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Ports
     - Maximum delay
     - Minimum delay
   * - ``adc_valid_i``, ``adc_code_i``, ``adc_ovr_i``, ``m_axis_tready_i``,
       ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``,
       ``pstrb_i``, ``pprot_i``
     - 600 ps
     - 50 ps
   * - ``m_axis_tvalid_o``, ``m_axis_tdata_o``, ``m_axis_tuser_o``,
       ``pready_o``, ``prdata_o``, ``pslverr_o``, ``irq_o``
     - 600 ps
     - 50 ps
   * - ``rst_ni``
     - not timed
     - not timed

An input delay is the time from the edge of the register clock to the input
at the block's pin. A source must therefore change an input no sooner than
50 ps and settle it no later than 600 ps after the edge at which it launches.
An output delay is the time that the receiver needs after the block's pin,
measured from the edge of the register clock at which it captures. The
maximum is its setup time, and the minimum is its hold time taken negative,
so a sink may need up to 600 ps of setup and a hold time of at most
-50 ps. The release of ``rst_ni`` is synchronized inside the block
(`Reset`_).

Converter input
---------------

A frame is presented in one cycle. ``adc_valid_i`` high marks the frame as
valid, and the codes and over-range bits of that cycle belong to it. When
``adc_valid_i`` is low the codes and over-range bits are ignored. There is no
handshake and the block never refuses a frame outside reset.

Lane *l* of a frame is stream sample 32 *n* + *l* of frame *n*, so lane 0 is
the earliest. Lane *l* is produced by the sub-ADC that the active lane map
gives for slot *l* mod M (see `Lane map`_). Over-range bits are passed to
TUSER and counted, and the code of an over-range lane is corrected like any
other.

Stream output
-------------

A frame presented at the converter port in cycle *c* is presented at the
stream port in cycle *c* + 29, and ``m_axis_tvalid_o`` in cycle *c* + 29
equals ``adc_valid_i`` in cycle *c*. The latency is ``DATAPATH_LATENCY`` and
is readable in ``BUILD.LATENCY``. It never changes with commits, rollbacks,
table swaps, lane map changes, bypass, gaps, parity errors, overruns, freeze
or faults. The only exception is a reset, after which the frames that were in
flight never appear.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Bits
     - Content of a valid frame
   * - TDATA[16 l + 15 : 16 l]
     - corrected sample of lane *l*, 16-bit two's complement, full scale
       ±32768
   * - TUSER[l]
     - over-range bit of lane *l*, as presented with the frame
   * - TUSER[32 + l]
     - parity error in the table entry read for lane *l*, whose delta was
       replaced by zero

TDATA and TUSER are zero in every cycle in which TVALID is low. With the
reset generation (identity map and coefficients, no valid table, no bypass),
the sample of code *x* is ``sat16(rnd((x − 2^(N−1)) · 16 · 2^17, N + 5))``,
which is the code in output units. :doc:`datapath` gives the general formula.

The port has no backpressure. Each frame is offered in exactly one cycle, so
the port departs from the AXI4-Stream rule that TVALID stays high until the
transfer completes. TREADY is looked at only when TVALID is high. A cycle
with TVALID and TREADY high transfers the frame. A cycle with TVALID high and
TREADY low is an overrun:

* the frame is lost to the sink, and the next frame follows in the next
  cycle as usual,
* ``OVERRUN_COUNT`` increments and ``IRQ_RAW.OVERRUN`` is set,
* the overrun fault is raised (``FAULT.OVERRUN``) when the cycle before was
  not an overrun, which freezes calibration and logs ``LOG_FAULT_OVERRUN``.

The statistics tap the stream ahead of the output register, so a lost frame
still counts in the current window. The port has no TLAST, TKEEP, TSTRB, TID,
TDEST or TWAKEUP. Every transfer is a whole frame.

APB slave
---------

The APB4 slave has 32-bit data and a 16-bit byte address. Every register is
32 bits wide at a word-aligned address. Bits that a register does not define
read as zero, and writes to them are ignored.

Access timing
~~~~~~~~~~~~~

The slave takes an access at the first rising edge at which ``psel_i`` is
high and it has no access in progress. In normal traffic this is the edge
that ends the setup phase. An access takes effect at the edge that takes it:

* a write changes the register at that edge, so the new value is seen from
  the first access cycle on,
* a read returns the value the register held in the cycle before that edge,
* every check that can refuse the access uses the state in the cycle before
  that edge.

Register accesses complete in their first access cycle, with no wait state.
The accesses below hold ``pready_o`` low while their resource answers. Each
request is issued at the edge that takes the access. An access that is
refused at that edge issues no request and completes in its first access
cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Access
     - Wait states
     - Reason
   * - ``SPARE_WDATA`` write
     - 1 to 2^(N−1) + 8
     - table port, held by a verify pass (2^(N−1) + 3 cycles)
   * - ``SPARE_RDATA`` read
     - 3 to 2^(N−1) + 10
     - as for a write, plus the two-cycle read
   * - ``HIST_DATA`` read
     - 3 to 4
     - histogram RAM read
   * - ``SNAP_LO`` read
     - 3 to 4096
     - snapshot read port, where the APB has the lowest priority until it
       has waited 4093 cycles

``prdata_o`` is zero in every cycle that does not complete a read, and
``pslverr_o`` is low in every cycle that does not complete an access.

Errors
~~~~~~

An access that ends with PSLVERR has no effect, and a read that ends with
PSLVERR returns zero. PSLVERR is given for:

* an address that is not in the register map, or is not word aligned,
* a write with ``pstrb_i`` other than ``4'b1111``,
* a write to a register that has no writable field,
* a write of an illegal value to a field whose description names the legal
  range,
* an access to a resource that the solver owns (see `Ownership`_),
* a request that its register refuses, as described with that register.

A read of a write-only register returns zero without error, unless the
solver owns the register. ``pstrb_i`` is not looked at on a read, and
``pprot_i`` is ignored.

Interrupt
---------

``irq_o`` is high in cycle *c* + 1 when any bit of
``IRQ_RAW & IRQ_ENABLE`` is set in cycle *c*. It is a level and stays high
until software clears the raw bits or their enables. Every raw bit is set by
the hardware event named in `Interrupt registers`_ and cleared only by
writing 1 to it. A raw bit whose event is the rise of a ``FAULT`` or
``EXCLUDE`` bit is set in the cycle after that bit rises.

Reset
-----

``rst_ni`` asserts asynchronously. Its release is synchronized by two
flip-flops, so the internal reset ends at the second rising edge at which
``rst_ni`` is high. The first cycle after reset is the cycle that follows
that edge. While the internal reset is asserted no port accepts a transfer:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Port
     - In reset
   * - converter
     - frames are ignored and counted nowhere
   * - stream
     - TVALID is low and TDATA and TUSER are zero, from the moment
       ``rst_ni`` falls. TREADY is ignored, so no overrun is counted
   * - APB
     - ``pready_o`` and ``pslverr_o`` are low and ``prdata_o`` is zero, from
       the moment ``rst_ni`` falls. No access is taken
   * - interrupt
     - ``irq_o`` is low from the moment ``rst_ni`` falls

Reset returns every register to its reset value and empties the fault log.
The period sequencer loads the configuration at the first edge after reset,
before any access can complete, so the first period after reset runs with the
reset configuration and a written ``WINDOW_LOG2`` takes effect at the next
decision point.
The datapath returns to the reset generation. The correction tables keep
their contents, but every set is invalid, so no lane reads them until a table
is committed. The contents of the histogram RAMs are undefined after reset,
and the snapshot reads zero until a window has ended.

A reset in mid-traffic has this effect at each port:

* converter: frames presented in the cycle in which ``rst_ni`` falls, and
  later until the internal reset ends, are ignored.
* stream: every frame in flight is dropped and never appears. TVALID stays
  low until the first frame presented after reset reaches the output.
* APB: an access in progress never completes while the internal reset is
  asserted, and if it was a write, its effect is undone by the reset. If the
  master keeps ``psel_i`` high, the access is taken again at the first edge
  after reset and completes as a new access on the reset state.
* interrupt: ``irq_o`` falls and stays low, since every raw bit and enable
  resets to zero.

In the first cycle after reset:

* a valid frame presented at the converter port is processed with the reset
  generation and leaves in cycle *c* + 29 as usual. Its skew neighbors in
  earlier frames are taken as zero, as for a frame after a gap.
* an APB access with ``psel_i`` high is taken at the edge that ends this
  cycle, sees every register at its reset value and completes with
  ``pready_o`` high in the next cycle. This holds whether the master is in
  its setup or its access phase.

Ownership
---------

Adaptation runs while ``CTRL.ADAPT_EN`` is set, no ``CTRL`` bypass bit is set
and the block is not frozen. While adaptation runs, the solver owns the
shadow coefficient bank, the spare table set and the histogram RAMs. Every
APB access to them (``COEF_OFFSET``, ``COEF_GAIN`` and ``COEF_SKEW`` with the
shadow bank selected, ``SPARE_WDATA``, ``SPARE_RDATA``, the ``VERIFY``,
``CLEAR`` and ``COMMIT`` bits of ``SPARE_CMD``, ``HIST_CTRL.START`` and
``HIST_DATA``) then completes with PSLVERR. Otherwise software owns them and
the solver does not touch them.

Ownership is judged on the state in the cycle before the edge that takes the
access, and it changes only at an APB write or at a fault. A fault can only
pass ownership from the solver to software, so an access that has been
taken keeps its resource until it completes.

A change of ownership aborts the window program and the table program,
abandons the histogram run and marks the spare unwritten (writer tag none,
not verified). The solver drops a table write that the table port has not
taken when ownership changes. The solver's requests and the APB's pass
through one table port in the order they are issued, so a solver write that
the port has taken is written before the first APB write.

A locked spare refuses every writer, whoever owns it. The lock is asserted in
the cycle in which the token of a table swap issues, or earlier when an
accepted ``SPARE_CMD.COMMIT`` requested the swap, and it is held until the
swap is confirmed. After a rollback token, and after a swap that is confirmed
when its token issues, it is held in the token's cycle and the 31 cycles after
it, because the table port has no defined target until that token has passed
the table read stage (see :doc:`datapath`). An access to the spare therefore
never meets a moving spare set and never waits for one.

Generation tokens from software
-------------------------------

Four software changes reach the datapath through a generation token: a lane
map apply, a change of a ``CTRL`` bypass bit, a software commit of the shadow
bank and a software commit of the spare set. Each waits until a token can
issue. A token can issue in a cycle in which no token is in flight (none was
issued in the previous 29 cycles) and no decision point falls in that cycle
or the 29 cycles after it. One token carries every software change that is
waiting when it issues, and it carries the ``CTRL`` bypass bits as they are
in that cycle. The token issues at most 90 cycles after the write that
requested it, and ``IRQ_RAW.APPLIED`` is set when it issues. The limits of a
shadow commit run first (see :doc:`core`), and the commit and every change
that waits while they run issue together, at most 22M + 445 cycles after the
``CMD.COMMIT`` write. A shadow commit takes the limiters from the solver, so
the decision point of a solve slot in which a ``CMD.COMMIT`` request waited
at or after cycle 3584 commits no proposal, even when adaptation runs again by
then.

A commit request (``CMD.COMMIT`` or ``SPARE_CMD.COMMIT``) that still waits
for its token is cancelled when adaptation starts to run or freeze is
asserted. Its bit then clears without a token, and a spare that the request
locked is unlocked.

Decision points never move for a software token, so a software change that
arrives shortly before a decision point waits for it. A window is invalid
when a software token frame reaches the statistics tap between its settle 0
and its decision point (see :doc:`calibration`).

Register map
------------

Access types:

* RW: read and write.
* RO: read only. A write to a register whose fields are all RO ends with
  PSLVERR.
* WO: write only, reads as zero. Writing 1 starts an action and writing 0
  does nothing.
* W1C: reads the state, writing 1 clears the bit and writing 0 leaves it.
* RW1S: writing 1 requests an action, the bit reads 1 until the hardware has
  carried it out, and writing 0 leaves it.

Reset values are given for the default build. Fields sized by the build are
given with their general width. A register that a hardware event changes
shows the change from the cycle after the event, with the event cycles of
:doc:`core`, unless its own text says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Addresses
     - Group
   * - 0x0000 to 0x002F
     - identification, control and status
   * - 0x0040 to 0x004B
     - interrupt
   * - 0x0060 to 0x0073
     - lane map
   * - 0x0080 to 0x00F7
     - calibration configuration
   * - 0x0100 to 0x011F
     - event counters
   * - 0x0120 to 0x0133
     - calibration configuration, step schedule and check
   * - 0x0180 to 0x01FF
     - over-range counters, one per lane
   * - 0x0200 to 0x020F
     - coefficient banks, indirect
   * - 0x0220 to 0x022F
     - statistics snapshot, indirect
   * - 0x0240 to 0x0253
     - spare table set
   * - 0x0280 to 0x02A3
     - histogram
   * - 0x02C0 to 0x02CB
     - fault log

Every other address ends with PSLVERR.

Identification, control and status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 14 7 10 37

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``ID``
     - 31:0
     - ``ID``
     - RO
     - 0x53434F52
     - block identifier
   * - 0x004
     - ``VERSION``
     - 15:8
     - ``MAJOR``
     - RO
     - 0x01
     - register map version, major
   * -
     -
     - 7:0
     - ``MINOR``
     - RO
     - 0x01
     - register map version, minor
   * - 0x008
     - ``BUILD``
     - 31:24
     - ``LATENCY``
     - RO
     - 29
     - input-to-output latency in cycles
   * -
     -
     - 23:16
     - ``CODE_WIDTH``
     - RO
     - 12
     - N
   * -
     -
     - 15:8
     - ``CHANNELS``
     - RO
     - 16
     - M
   * -
     -
     - 7:0
     - ``LANES``
     - RO
     - 32
     - L
   * - 0x010
     - ``CTRL``
     - 6
     - ``BYPASS_SKEW``
     - RW
     - 0
     - skew 0 in both skew passes
   * -
     -
     - 5
     - ``BYPASS_OGAIN``
     - RW
     - 0
     - offset 0 and gain 1.0
   * -
     -
     - 4
     - ``BYPASS_LUT``
     - RW
     - 0
     - table delta 0 and no parity check
   * -
     -
     - 0
     - ``ADAPT_EN``
     - RW
     - 0
     - enable adaptation
   * - 0x014
     - ``CMD``
     - 3
     - ``OVR_CLEAR``
     - WO
     - 0
     - clear every ``OVR_COUNT``
   * -
     -
     - 2
     - ``COUNT_CLEAR``
     - WO
     - 0
     - clear every event counter
   * -
     -
     - 1
     - ``FAULT_CLEAR``
     - WO
     - 0
     - clear every ``FAULT`` bit
   * -
     -
     - 0
     - ``COMMIT``
     - RW1S
     - 0
     - commit the shadow bank
   * - 0x018
     - ``STATUS``
     - 14:12
     - ``BYPASS``
     - RO
     - 0
     - bypass bits of the newest token (skew, ogain, lut)
   * -
     -
     - 11
     - ``DEGRADED``
     - RO
     - 0
     - gain and skew held, a channel excluded in the 4-way build
   * -
     -
     - 10:8
     - ``PHASE``
     - RO
     - 1
     - period phase: 0 transit, 1 waiting for a valid frame at settle 0,
       2 settle, 3 accumulation, 4 solve slot
   * -
     -
     - 7
     - ``HIST_BUSY``
     - RO
     - 0
     - a histogram run or capture is in progress
   * -
     -
     - 6
     - ``TABLE_BUSY``
     - RO
     - 0
     - the table program is running or waiting
   * -
     -
     - 5
     - ``SOLVER_BUSY``
     - RO
     - 0
     - the window program is running
   * -
     -
     - 4
     - ``TOKEN_FLIGHT``
     - RO
     - 0
     - a token is in the datapath
   * -
     -
     - 3
     - ``TOKEN_WAIT``
     - RO
     - 0
     - a software change waits for its token
   * -
     -
     - 2
     - ``CHECK_PENDING``
     - RO
     - 0
     - a commit waits for its check
   * -
     -
     - 1
     - ``FROZEN``
     - RO
     - 0
     - freeze, any ``FAULT`` bit set
   * -
     -
     - 0
     - ``RUNNING``
     - RO
     - 0
     - adaptation runs and the solver owns its resources
   * - 0x01C
     - ``FAULT``
     - 5:0
     - see below
     - W1C
     - 0
     - active faults
   * - 0x020
     - ``EXCLUDE``
     - M−1:0
     - ``CHAN``
     - W1C
     - 0
     - channel excluded, one bit per channel
   * - 0x024
     - ``STUCK``
     - 31:0
     - ``LANE``
     - RO
     - 0
     - lane stuck now, one bit per lane
   * - 0x028
     - ``PARITY``
     - M−1:0
     - ``CHAN``
     - W1C
     - 0
     - channel had a parity error on a valid frame
   * - 0x02C
     - ``TABLE_VALID``
     - M−1:0
     - ``CHAN``
     - RO
     - 0
     - the channel's table set is valid in the newest token

Writing ``CTRL`` with a bypass bit changed requests a token (see
`Generation tokens from software`_). ``STATUS.BYPASS`` shows the bits once
their token has issued.

``STATUS.PHASE`` is the phase of the calibration period (see
:doc:`calibration`) to which the frame at the statistics tap belongs. Value 1
covers every cycle in which settle 0 waits for a valid frame, which is where
the first period after reset starts, and value 2 covers the settle 0 and
settle 1 frames.

``CMD.COMMIT`` requests a token that makes the shadow bank active. It is
refused with PSLVERR while adaptation runs, while the block is frozen, while a
commit waits for its check, or while ``CMD.COMMIT`` or ``SPARE_CMD.COMMIT``
is set. While ``CMD.COMMIT`` is set, writes to the shadow bank end with
PSLVERR, so the bank that is committed is the one software last wrote. The
bit clears when the token issues. The commit passes through the same limits
as a proposal of the solver, so the committed values can differ from the
shadow bank (the mean update over the included channels is removed, for one),
and it is then checked like any other commit (see :doc:`calibration`).

``FAULT`` holds one bit per fault. Freeze is asserted while any bit is set.
Software clears one bit by writing 1 to it, or every bit with
``CMD.FAULT_CLEAR``, and freeze ends in the cycle after the last bit clears.
A fault raised at the same edge as the clear stays set. The conditions of the
faults are given in :doc:`health`.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Field
     - Fault (log code)
   * - 0
     - ``ROLLBACKS``
     - consecutive rollbacks for a worse metric (``LOG_FAULT_ROLLBACKS``)
   * - 1
     - ``BOUND``
     - a kind held at its bound (``LOG_FAULT_BOUND``)
   * - 2
     - ``ARITHMETIC``
     - solver arithmetic exception (``LOG_FAULT_ARITHMETIC``)
   * - 3
     - ``VERIFY``
     - verify failure of a solver table (``LOG_FAULT_VERIFY``)
   * - 4
     - ``EXCLUSION``
     - a second channel excluded (``LOG_FAULT_EXCLUSION``)
   * - 5
     - ``OVERRUN``
     - stream overrun (``LOG_FAULT_OVERRUN``)

``EXCLUDE`` is set by the health unit when it excludes a channel and stays set
until software clears it. Clearing a bit includes the channel again as
:doc:`health` describes. ``STUCK`` is the live output of the ingress run-length
counters and follows ``STUCK_THRESHOLD``.

Interrupt registers
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 14 7 10 37

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x040
     - ``IRQ_RAW``
     - 12:0
     - see below
     - W1C
     - 0
     - raw events
   * - 0x044
     - ``IRQ_ENABLE``
     - 12:0
     - see below
     - RW
     - 0
     - enables, same layout
   * - 0x048
     - ``IRQ_STATUS``
     - 12:0
     - see below
     - RO
     - 0
     - ``IRQ_RAW & IRQ_ENABLE``

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Bit
     - Field
     - Set when
   * - 0
     - ``FAULT``
     - a ``FAULT`` bit goes from 0 to 1
   * - 1
     - ``LOG``
     - an entry is written to the fault log
   * - 2
     - ``LOG_OVERFLOW``
     - an entry is lost because the log is full
   * - 3
     - ``WINDOW``
     - the verdict of a window is ready, valid or not
   * - 4
     - ``COMMIT``
     - a token commits coefficients or a table set
   * - 5
     - ``ROLLBACK``
     - a token rolls a commit back
   * - 6
     - ``CONFIRM``
     - a check confirms a commit, which becomes last-good
   * - 7
     - ``EXCLUDE``
     - an ``EXCLUDE`` bit goes from 0 to 1
   * - 8
     - ``PARITY``
     - a valid frame has a parity error in any lane
   * - 9
     - ``VERIFY_DONE``
     - a verify pass started from ``SPARE_CMD`` ends
   * - 10
     - ``HIST_DONE``
     - a capture started from ``HIST_CTRL`` ends or is abandoned
   * - 11
     - ``APPLIED``
     - a software token issues
   * - 12
     - ``OVERRUN``
     - a stream overrun

Lane map
~~~~~~~~

The lane map gives the channel of each of the M slots. Software writes it to
shadow registers and makes it active with ``MAP_APPLY``, so the datapath
never runs on a half-written map. Each slot has a 4-bit field at bits
[4 (s mod 8) + 3 : 4 (s mod 8)] of ``MAP_SHADOW0`` (slots 0 to 7) or
``MAP_SHADOW1`` (slots 8 to 15). Fields of slots M and above read as zero and
ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 14 7 12 35

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x060
     - ``MAP_SHADOW0``
     - 31:0
     - ``SLOT0`` to ``SLOT7``
     - RW
     - 0x76543210
     - shadow map, slots 0 to 7
   * - 0x064
     - ``MAP_SHADOW1``
     - 31:0
     - ``SLOT8`` to ``SLOT15``
     - RW
     - 0xFEDCBA98
     - shadow map, slots 8 to 15
   * - 0x068
     - ``MAP_ACTIVE0``
     - 31:0
     - ``SLOT0`` to ``SLOT7``
     - RO
     - 0x76543210
     - map of the newest token, slots 0 to 7
   * - 0x06C
     - ``MAP_ACTIVE1``
     - 31:0
     - ``SLOT8`` to ``SLOT15``
     - RO
     - 0xFEDCBA98
     - map of the newest token, slots 8 to 15
   * - 0x070
     - ``MAP_APPLY``
     - 0
     - ``APPLY``
     - WO
     - 0
     - check the shadow map and apply it

The reset map is the identity (0x00003210 and 0 in the 4-way build,
0x76543210 and 0 in the 8-way build). An apply is refused with PSLVERR when
any of the fields of slots 0 to M − 1 is M or more, when two of them are
equal, or when an earlier apply still waits for its token. An accepted apply
copies the shadow map, so the shadow registers can be written again at once,
and the copy takes effect with the next software token. That token abandons
the histogram run and invalidates the window. Coefficients and tables belong
to channels, so they follow each sub-ADC to its new slots.

Calibration configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

Every value of the configuration table in :doc:`calibration` other than the
``CTRL`` bits has a register of its own, with the value in the low bits. The
names, units and meanings are those of that table, which also states when a
written value takes effect. Every register is RW. A write of a value outside the legal
range given here ends with PSLVERR, and a value without a stated range may take
any value of its width.

.. list-table::
   :header-rows: 1
   :widths: 10 26 10 18 18

   * - Offset
     - Register
     - Bits
     - Reset
     - Legal values
   * - 0x080
     - ``KIND_EN``
     - 3:0
     - 0xF
     - any
   * - 0x084
     - ``WINDOW_LOG2``
     - 4:0
     - 16
     - 10 to 18
   * - 0x088
     - ``MU_SHIFT_MAX``
     - 11:0
     - 0xAA7
     - any
   * - 0x08C
     - ``OFFSET_LIMIT``
     - 15:0
     - 512
     - any
   * - 0x090
     - ``OFFSET_STEP``
     - 15:0
     - 256
     - any
   * - 0x094
     - ``GAIN_LIMIT``
     - 15:0
     - 8192
     - any
   * - 0x098
     - ``GAIN_STEP``
     - 15:0
     - 4096
     - any
   * - 0x09C
     - ``SKEW_LIMIT``
     - 14:0
     - 8192
     - any
   * - 0x0A0
     - ``SKEW_STEP``
     - 14:0
     - 4096
     - any
   * - 0x0A4
     - ``PLAUS_OFFSET``
     - 15:0
     - 256
     - any
   * - 0x0A8
     - ``PLAUS_GAIN``
     - 15:0
     - 8192
     - any
   * - 0x0AC
     - ``PLAUS_SKEW``
     - 15:0
     - 6554
     - any
   * - 0x0B0
     - ``HALF_K``
     - 7:0
     - 48
     - any
   * - 0x0B4
     - ``VAR_K``
     - 7:0
     - 8
     - any
   * - 0x0B8
     - ``NOISE_CAP``
     - 15:0
     - 1024
     - any
   * - 0x0BC
     - ``OOB_RATIO``
     - 9:0
     - 256
     - any
   * - 0x0C0
     - ``CLIP_SHIFT``
     - 4:0
     - 12
     - any
   * - 0x0C4
     - ``SILENT_LIMIT``
     - 15:0
     - 4096
     - any
   * - 0x0C8
     - ``STUCK_THRESHOLD``
     - 15:0
     - 1024
     - any
   * - 0x0CC
     - ``DEAD_SHIFT``
     - 3:0
     - 6
     - any
   * - 0x0D0
     - ``METRIC_MARGIN``
     - 3:0
     - 3
     - any
   * - 0x0D4
     - ``METRIC_FLOOR``
     - 15:0
     - 256
     - any
   * - 0x0D8
     - ``FAULT_ROLLBACKS``
     - 3:0
     - 4
     - 1 to 15
   * - 0x0DC
     - ``FAULT_BOUNDS``
     - 3:0
     - 4
     - 1 to 15
   * - 0x0E0
     - ``RUN_LOG2``
     - 4:0
     - 20 (N + 8)
     - N + 4 to 22
   * - 0x0E4
     - ``EXC_MIN``
     - 15:0
     - 64
     - any
   * - 0x0E8
     - ``ENS_MIN``
     - 15:0
     - 8
     - any
   * - 0x0EC
     - ``SMOOTH_SHIFT``
     - 2:0
     - 2
     - 1 to 7
   * - 0x0F0
     - ``DISTINCT_MIN``
     - 14:0
     - 2048 (2^(N−1))
     - any
   * - 0x0F4
     - ``RAIL_SHIFT``
     - 4:0
     - 6
     - any
   * - 0x120
     - ``CHECK_SHIFT``
     - 3:0
     - 5
     - any
   * - 0x124
     - ``RESTART_SHIFT``
     - 2:0
     - 4
     - any
   * - 0x128
     - ``RESTART_OFFSET``
     - 14:0
     - 0
     - any
   * - 0x12C
     - ``RESTART_GAIN``
     - 14:0
     - 512
     - any
   * - 0x130
     - ``RESTART_SKEW``
     - 14:0
     - 512
     - any

``MU_SHIFT_MAX`` holds one field per kind: bits 3:0 the offsets (reset 7),
bits 7:4 the gains (reset 10) and bits 11:8 the skews (reset 10). In register
map version 1.0 the register held one 3-bit shift for every kind, so software
written for that version must write the three fields.

Event counters
~~~~~~~~~~~~~~

Every event counter is 32 bits, saturates at 2^32 − 1 and is cleared by
``CMD.COUNT_CLEAR``. A clear at the same edge as an increment leaves the
counter at zero. A read returns the count as it was before the edge that
takes the read, so it never shows a partly updated value.

.. list-table::
   :header-rows: 1
   :widths: 8 22 8 7 55

   * - Offset
     - Register
     - Bits
     - Access
     - Counts
   * - 0x100
     - ``WINDOW_COUNT``
     - 31:0
     - RO
     - windows judged, valid or not, counted when the verdict is ready
   * - 0x104
     - ``INVALID_COUNT``
     - 31:0
     - RO
     - windows whose verdict is invalid when it is presented; a window that a
       later token makes invalid is not counted
   * - 0x108
     - ``COMMIT_COUNT``
     - 31:0
     - RO
     - coefficient commits, from the solver or from software
   * - 0x10C
     - ``TABLE_COUNT``
     - 31:0
     - RO
     - table swaps committed
   * - 0x110
     - ``ROLLBACK_COUNT``
     - 31:0
     - RO
     - rollbacks, for any reason
   * - 0x114
     - ``TOKEN_COUNT``
     - 31:0
     - RO
     - generation tokens issued
   * - 0x118
     - ``OVERRUN_COUNT``
     - 31:0
     - RO
     - stream overruns
   * - 0x11C
     - ``PARITY_COUNT``
     - 31:0
     - RO
     - valid frames with a parity error in any lane

``OVR_COUNT`` at 0x180 + 4 *l* counts the valid frames whose over-range bit of
lane *l* is set, for *l* from 0 to 31. It is 32 bits, saturates, resets to
zero and is RO. ``CMD.OVR_CLEAR`` clears all 32 counters at once, and a clear
wins over an increment at the same edge. ``CMD.COUNT_CLEAR`` does not clear
them.

Coefficient banks
~~~~~~~~~~~~~~~~~

The coefficient banks are reached through a select register and three data
registers. The shadow bank holds proposals, the active bank holds the
coefficients of the newest token, and the last-good bank holds the
coefficients that a rollback returns to. All three reset to identity (offset
0, gain 1.0, skew 0). Only the shadow bank can be written, and only while
software owns it.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 12 9 10 37

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x200
     - ``COEF_SEL``
     - 9:8
     - ``BANK``
     - RW
     - 0
     - 0 shadow, 1 active, 2 last-good, 3 illegal
   * -
     -
     - 3:0
     - ``CHAN``
     - RW
     - 0
     - channel, below M
   * - 0x204
     - ``COEF_OFFSET``
     - N+4:0
     - ``OFFSET``
     - RW
     - 0
     - offset, two's complement, 1/16 LSB
   * - 0x208
     - ``COEF_GAIN``
     - 17:0
     - ``GAIN``
     - RW
     - 0x20000
     - gain, 17 fraction bits
   * - 0x20C
     - ``COEF_SKEW``
     - 15:0
     - ``SKEW``
     - RW
     - 0
     - skew, two's complement, Ts / 65536

A read of a data register returns the selected entry, with the offset and
skew sign-extended to 32 bits. A write goes to the selected shadow entry and
ignores the bits above the field. A write with the active or last-good bank
selected ends with PSLVERR. Reads of the active and last-good banks are
always allowed. Each read returns the entry as it was before the edge that
takes it, so a commit between two reads can mix generations across the three
registers. Software that needs a consistent set reads ``TOKEN_COUNT`` before
and after them.

Statistics snapshot
~~~~~~~~~~~~~~~~~~~

The snapshot holds the seven 48-bit sums of every slot for the full window
and for the first half, and a flags entry for the full window. It is reached
through a select register and a two-part data register.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 12 7 8 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x220
     - ``SNAP_SEL``
     - 12
     - ``HALF``
     - RW
     - 0
     - 0 full window, 1 half window
   * -
     -
     - 11:8
     - ``STAT``
     - RW
     - 0
     - entry, ``stat_e``, 0 to 7
   * -
     -
     - 3:0
     - ``SLOT``
     - RW
     - 0
     - slot, below M
   * - 0x224
     - ``SNAP_LO``
     - 31:0
     - ``DATA``
     - RO
     - 0
     - bits 31:0 of the selected sum
   * - 0x228
     - ``SNAP_HI``
     - 31:0
     - ``DATA``
     - RO
     - 0
     - bits 47:32 of the sum last read through ``SNAP_LO``, sign-extended
   * - 0x22C
     - ``SNAP_WINDOW``
     - 31
     - ``FULL_VALID``
     - RO
     - 0
     - a full snapshot has been taken since reset
   * -
     -
     - 30
     - ``HALF_VALID``
     - RO
     - 0
     - a half snapshot has been taken since reset
   * -
     -
     - 15:0
     - ``INDEX``
     - RO
     - 0
     - window index of the full snapshot, which counts the snapshot's own
       window

``SNAP_SEL.STAT`` selects one entry of the slot. The sums are tapered and
their products scaled as :doc:`estimators` states.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Value
     - ``stat_e``
     - Entry
   * - 0
     - ``STAT_SUM``
     - sum of samples
   * - 1
     - ``STAT_SQUARE``
     - sum of squares
   * - 2
     - ``STAT_DIFF``
     - adjacent-difference energy of the pair ending in the slot
   * - 3
     - ``STAT_LAG1``
     - lag-1 products
   * - 4
     - ``STAT_LAG2``
     - lag-2 products
   * - 5
     - ``STAT_DIFF2``
     - second-difference energy
   * - 6
     - ``STAT_OVERRANGE``
     - over-range samples
   * - 7
     - ``STAT_FLAGS``
     - mean flag in bit 0, power flag in bit 1, saturation in bit 2, full
       window only

A write of ``SNAP_SEL`` with ``STAT`` above 7, with ``STAT`` = 7 and ``HALF``
set, or with ``SLOT`` of M or more is refused with PSLVERR.

A read of ``SNAP_LO`` reads the selected sum through the snapshot read port,
which serves the health unit, the coefficient unit and the solver first. It
returns the low word and keeps the high word for ``SNAP_HI``, so the two
halves always belong to one value. A snapshot that has not been taken since
reset reads zero. A snapshot copy at the edge that grants the read is seen by
later reads only. Software that reads several sums compares ``INDEX`` before
and after.

Spare table set
~~~~~~~~~~~~~~~

The spare set is preloaded in entry pairs, read back, verified and then
committed to a channel. A write goes to every copy of the spare set at once.
Each entry is 9 bits, the parity bit above the 8-bit delta. The parity bit is
written as given, so a wrong parity can be planted on purpose.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 12 9 8 39

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x240
     - ``SPARE_ADDR``
     - 18:16
     - ``COPY``
     - RW
     - 0
     - copy read by ``SPARE_RDATA``, below P
   * -
     -
     - N−2:0
     - ``PAIR``
     - RW
     - 0
     - pair address, entries 2p and 2p + 1
   * - 0x244
     - ``SPARE_WDATA``
     - 24:16
     - ``ENTRY1``
     - WO
     - 0
     - entry 2p + 1, parity in bit 24
   * -
     -
     - 8:0
     - ``ENTRY0``
     - WO
     - 0
     - entry 2p, parity in bit 8
   * - 0x248
     - ``SPARE_RDATA``
     - 24:16
     - ``ENTRY1``
     - RO
     - 0
     - entry 2p + 1 of copy ``COPY``
   * -
     -
     - 8:0
     - ``ENTRY0``
     - RO
     - 0
     - entry 2p of copy ``COPY``
   * - 0x24C
     - ``SPARE_CMD``
     - 11:8
     - ``CHAN``
     - RW
     - 0
     - channel for ``COMMIT``, below M
   * -
     -
     - 2
     - ``COMMIT``
     - RW1S
     - 0
     - commit the spare set to channel ``CHAN``
   * -
     -
     - 1
     - ``CLEAR``
     - WO
     - 0
     - mark the spare unwritten
   * -
     -
     - 0
     - ``VERIFY``
     - WO
     - 0
     - start a verify pass
   * - 0x250
     - ``SPARE_STATUS``
     - 10:8
     - ``RESULT``
     - RO
     - 0
     - result of the last verify pass, ``verify_e``
   * -
     -
     - 4
     - ``VERIFIED``
     - RO
     - 0
     - the last pass passed and nothing was written since
   * -
     -
     - 3:2
     - ``TAG``
     - RO
     - 0
     - writer tag, ``writer_e``
   * -
     -
     - 1
     - ``BUSY``
     - RO
     - 0
     - a verify pass runs
   * -
     -
     - 0
     - ``LOCKED``
     - RO
     - 0
     - the spare is locked, see `Ownership`_

Each ``SPARE_WDATA`` write and each ``SPARE_RDATA`` read increments
``SPARE_ADDR.PAIR``, which wraps from 2^(N−1) − 1 to 0, so a whole table is
written or read in 2^(N−1) accesses. While the spare is locked (see
`Ownership`_), a ``SPARE_WDATA`` write, a ``SPARE_RDATA`` read and a
``SPARE_CMD`` write with ``VERIFY`` or ``CLEAR`` end with PSLVERR, change
nothing and leave ``PAIR`` as it was. The lock covers the cycle of every token
that moves the spare set and the 31 cycles after it, so no access waits for
one. An access that arrives during a verify pass waits for the pass to end. A
pair that has not been written since power-up reads back an undefined value.

The rules of the writer tag and of the verify pass are those of
:doc:`datapath`. ``TAG`` reads 0 for no writer (``WRITER_NONE``), 1 for the
solver, 2 for the APB and 3 for more than one writer (``WRITER_MIXED``).
``RESULT`` reads 0 for a pass (``VERIFY_PASS``), 1 for a spare with no single
writer, 2 for a parity error, 3 for copies that differ and 4 for a transfer
that is not monotone. ``RESULT`` keeps the result of the last pass, and
``VERIFIED`` tells whether it still stands. ``BUSY``, ``RESULT`` and
``VERIFIED`` change in the cycle of the pass's done pulse, one cycle before
``IRQ_RAW.VERIFY_DONE``. A verify pass started from ``SPARE_CMD`` never
raises a fault.

A verify pass checks the contents of the spare, not which pairs were written,
so software must write every pair after the spare was last cleared or changed
hands. A ``SPARE_CMD`` write with more than one of ``VERIFY``, ``CLEAR`` and
``COMMIT`` set is refused with PSLVERR. ``VERIFY`` is refused while a pass
runs. A ``CLEAR`` during a pass takes effect at once, and the pass runs to its
usual end with result 1.

``SPARE_CMD.COMMIT`` requests a token that gives the spare set to channel
``CHAN`` and makes the channel's old set the spare. It is refused with
PSLVERR unless software owns the spare, the block is not frozen, the spare is
verified and not locked, no commit waits for its check, and neither
``CMD.COMMIT`` nor ``SPARE_CMD.COMMIT`` is set. A ``CHAN`` of M or more is
refused as well. An accepted request locks the spare at once, and the lock
ends as `Ownership`_ states. The bit clears when the token issues.

Histogram
~~~~~~~~~

The histogram RAMs are read through an address register and a data register.
RAM *r* for *r* below P counts lane copy *r* of the selected channel, and RAM
P is the ensemble. While software owns the RAMs it can start a capture, which
clears every RAM and then counts 2^RUN_LOG2 samples of channel
``HIST_CTRL.CHAN`` under the rules of a run of the table loop (see
:doc:`estimators`). A capture is abandoned for the same reasons as a run.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 13 7 8 40

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x280
     - ``HIST_CTRL``
     - 11:8
     - ``CHAN``
     - RW
     - 0
     - channel of the next capture, below M
   * -
     -
     - 0
     - ``START``
     - WO
     - 0
     - start a capture
   * - 0x284
     - ``HIST_STATUS``
     - 16
     - ``SOURCE``
     - RO
     - 0
     - last run: 0 capture, 1 table loop
   * -
     -
     - 11:8
     - ``CHAN``
     - RO
     - 0
     - channel of the last run
   * -
     -
     - 2
     - ``ABANDONED``
     - RO
     - 0
     - the last run was abandoned
   * -
     -
     - 1
     - ``DONE``
     - RO
     - 0
     - the last run ended with all its samples
   * -
     -
     - 0
     - ``BUSY``
     - RO
     - 0
     - a capture is in progress. It falls with the update of ``DONE`` and
       ``ABANDONED``, in the cycle after the capture's done pulse
   * - 0x288
     - ``HIST_ADDR``
     - 19:16
     - ``RAM``
     - RW
     - 0
     - RAM, at most P
   * -
     -
     - N−1:0
     - ``CODE``
     - RW
     - 0
     - code
   * - 0x28C
     - ``HIST_DATA``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - count of the code in the RAM
   * - 0x290
     - ``HIST_TOTAL``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - samples counted by the last run
   * - 0x294
     - ``HIST_RAIL_LOW``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - samples at code 0
   * - 0x298
     - ``HIST_RAIL_HIGH``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - samples at code 2^N − 1
   * - 0x29C
     - ``HIST_OVR``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - over-range samples
   * - 0x2A0
     - ``HIST_DISTINCT``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - distinct codes hit

The five records at 0x290 to 0x2A0 describe the last run or capture that
ended, over the lanes of its channel. They take their new values in the cycle
of the done pulse, one cycle before ``HIST_STATUS``. Each ``HIST_DATA`` read
increments ``HIST_ADDR.CODE``, which wraps to 0. ``START`` is refused with
PSLVERR while the solver owns the RAMs, while ``STATUS.HIST_BUSY`` is set, or
with a ``CHAN`` of M or more. ``HIST_DATA`` is refused while the solver owns the RAMs
or ``STATUS.HIST_BUSY`` is set, since the counting pipeline then uses the read
port. This includes the cycle after a run that a change of ownership
abandoned, in which software already owns the RAMs. After a run of the table loop
the solver has used RAMs as scratch, and their contents are not the counts.
A capture that is abandoned while it clears the RAMs leaves their contents
undefined, as after reset.

Fault log
~~~~~~~~~

The fault log is a FIFO of 32 entries. Each entry holds a log code, a channel
and the index of the window in which the event occurred (the number of
windows ended since reset, modulo 2^16). The log takes at most one entry per
cycle. The events that write entries, the channel field of each and their
order when several occur together are given in :doc:`health`.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 12 7 8 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x2C0
     - ``LOG_HEAD``
     - 31
     - ``VALID``
     - RO
     - 0
     - the log is not empty and the fields hold its oldest entry
   * -
     -
     - 29:24
     - ``CODE``
     - RO
     - 0
     - log code, ``log_code_e``
   * -
     -
     - 19:16
     - ``CHAN``
     - RO
     - 0
     - channel, zero where the event has none
   * -
     -
     - 15:0
     - ``WINDOW``
     - RO
     - 0
     - window index
   * - 0x2C4
     - ``LOG_STATUS``
     - 8
     - ``OVERFLOW``
     - W1C
     - 0
     - an entry was lost because the log was full
   * -
     -
     - 5:0
     - ``COUNT``
     - RO
     - 0
     - entries in the log, 0 to 32
   * - 0x2C8
     - ``LOG_POP``
     - 0
     - ``POP``
     - WO
     - 0
     - remove the oldest entry

The log codes are those of ``log_code_e``.

.. list-table::
   :header-rows: 1
   :widths: 10 34 56

   * - Code
     - Name
     - Event
   * - 0x01
     - ``LOG_WINDOW_OUT_OF_BAND``
     - window invalid, out-of-band energy
   * - 0x02
     - ``LOG_WINDOW_CLIP``
     - window invalid, clipping
   * - 0x03
     - ``LOG_WINDOW_SILENT``
     - window invalid, silent input
   * - 0x04
     - ``LOG_WINDOW_DC``
     - window invalid, DC input
   * - 0x05
     - ``LOG_WINDOW_SATURATION``
     - window invalid, a sum saturated
   * - 0x06
     - ``LOG_WINDOW_PARITY``
     - window invalid, parity error
   * - 0x07
     - ``LOG_WINDOW_GAP``
     - window invalid, frame-valid gap
   * - 0x08
     - ``LOG_WINDOW_BYPASS``
     - window invalid, bypass
   * - 0x09
     - ``LOG_WINDOW_TOKEN``
     - window invalid, software token
   * - 0x0A
     - ``LOG_WINDOW_EXCLUSION``
     - window invalid, exclusion change
   * - 0x0B
     - ``LOG_WINDOW_SPREAD``
     - window invalid, dead candidate with disagreeing slots
   * - 0x10
     - ``LOG_RUN_FEW_CODES``
     - histogram run discarded, too few distinct codes
   * - 0x11
     - ``LOG_RUN_RAIL``
     - histogram run discarded, too many rail counts
   * - 0x12
     - ``LOG_RUN_EXCLUSION``
     - histogram run abandoned, its channel excluded
   * - 0x13
     - ``LOG_RUN_GAP``
     - histogram run abandoned, gap
   * - 0x14
     - ``LOG_RUN_ABANDONED``
     - histogram run abandoned, freeze, lane map token or change of
       ownership
   * - 0x18
     - ``LOG_EXCLUDE_STUCK``
     - channel excluded, stuck
   * - 0x19
     - ``LOG_EXCLUDE_DEAD``
     - channel excluded, dead
   * - 0x1A
     - ``LOG_KIND_HOLD``
     - a kind held for the window
   * - 0x1B
     - ``LOG_KIND_BOUND``
     - a kind's update did not fit its limits
   * - 0x1C
     - ``LOG_KIND_DEGRADED``
     - gain or skew held, a channel excluded in the 4-way build
   * - 0x1D
     - ``LOG_RESTART``
     - a kind restarts its acquisition
   * - 0x20
     - ``LOG_ROLLBACK_METRIC``
     - rollback, worse metric
   * - 0x21
     - ``LOG_ROLLBACK_TIMEOUT``
     - rollback, check pending too long
   * - 0x22
     - ``LOG_ROLLBACK_CANCEL``
     - rollback, check cancelled
   * - 0x23
     - ``LOG_TABLE_RETIRE``
     - table retired after a parity error
   * - 0x24
     - ``LOG_CHECK_REPEAT``
     - the check of a fine commit failed once and is repeated
   * - 0x30 to 0x35
     - ``LOG_FAULT_ROLLBACKS`` to ``LOG_FAULT_OVERRUN``
     - fault, in the order of the ``FAULT`` bits

Reading ``LOG_HEAD`` does not remove the entry. A pop of an empty log does
nothing and completes without error. An entry that arrives while the log holds
32 entries is dropped, so the log keeps the oldest events, and
``LOG_STATUS.OVERFLOW`` and ``IRQ_RAW.LOG_OVERFLOW`` are set.

Concurrent requests
-------------------

The APB port carries one access at a time, so two software requests never
meet. The table lists every place where a software request and a hardware
event can meet on one register or resource, with the outcome. An APB access
meets a hardware event when both act at the same edge.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - APB and solver on the shadow bank, the spare set or the histogram RAMs
     - Never both. The owner is decided by `Ownership`_, and the other side
       is refused (APB with PSLVERR) or idle (solver).
   * - APB write or solver write to a locked spare
     - Refused. The APB write ends with PSLVERR. The solver's table program
       waits for the lock to clear.
   * - APB access to the spare and a verify pass
     - The access waits for the pass to end.
   * - APB access to the spare and a token that moves the spare set
     - The spare is locked from that token, or earlier, through at least the
       31 cycles after it, so a write, a read, ``VERIFY`` and ``CLEAR`` end with
       PSLVERR (see `Spare table set`_).
   * - ``SPARE_CMD.CLEAR`` and a verify pass
     - The clear takes effect at once, and the pass ends at its usual time
       with result 1 (``VERIFY_WRITER``).
   * - W1C write and a hardware set of the same bit
     - The bit is set after the edge. This holds for ``IRQ_RAW``,
       ``FAULT``, ``EXCLUDE``, ``PARITY`` and ``LOG_STATUS.OVERFLOW``.
   * - ``CMD.FAULT_CLEAR`` and a new fault
     - The new fault stays set, so freeze continues.
   * - Fault log pop and push
     - Both happen. A push into a full log at the same edge as a pop is
       kept and sets no overflow.
   * - Fault log pop of an empty log and a push
     - The pop does nothing and the pushed entry is kept.
   * - ``MAP_APPLY`` and a token in flight
     - The apply is accepted if the map is legal, and the map waits for the
       next software token.
   * - ``MAP_APPLY``, bypass change or software commit and a decision point
     - The decision point keeps its frame and its token. The software token
       waits as stated in `Generation tokens from software`_.
   * - ``CMD.COMMIT`` or ``SPARE_CMD.COMMIT`` and a decision point that
       confirms or rolls back a check
     - The request is judged on the state before the edge. A check still
       pending then makes it end with PSLVERR.
   * - ``CMD.OVR_CLEAR`` and an over-range increment
     - The counter is zero after the edge.
   * - ``CMD.COUNT_CLEAR`` and an event count
     - The counter is zero after the edge.
   * - Read of a counter at the edge where it increments
     - The read returns the value before the increment.
   * - Read of a coefficient bank at the edge of a commit or rollback
     - The read returns the entry before the change.
   * - ``SNAP_LO`` read and a snapshot copy
     - The read returns the value held in the cycle it is granted.
   * - A commit request waiting for its token and a fault
     - The request is cancelled and its bit clears without a token.
   * - ``CTRL`` write and a fault at the same edge
     - Both take effect. Adaptation does not run while the fault is set,
       whatever ``ADAPT_EN`` holds.
   * - ``EXCLUDE`` clear and a new exclusion of the same channel
     - The channel stays excluded.

Register header
---------------

The C header ``sw/sco_regs.h`` is derived from the register map in this
document. It gives every register offset, and the position, width and reset
value of every field, under the names used here with the prefix ``SCO_``.
