==============================================
Tynset-TMU Interface Specification
==============================================

1. Function
===========

Tynset-TMU measures time intervals between selected comparator edges of one
pin group (eight pins, a high and a low comparator each, 16 channels). Three
interpolating delay lines of 256 taps are digitized by Nutt interpolation: an
interval is N clock periods plus the fine time of the start edge less the fine
time of the stop edge. Fine times come from a per-line bin-center table that is
linear after reset and is replaced by code-density calibration. A coarse
counter on the main clock and a second one on a clock shifted by a quarter
period give the exact clock count N. Jobs are queued over APB4 and results
leave as records on a 64-bit AXI4-Stream, with exact per-job statistics and a
64-bin histogram.

The block ends at the timing macro, which holds the channel selectors with
invert, the clear gate of each line, the lines with their capture flops and the
calibration ring oscillator.

2. Clocks and Resets
====================

2.1 Clocks
----------

Both clocks come from one PLL and are timed as related clocks.

.. list-table:: Clocks
   :header-rows: 1

   * - Clock
     - Frequency
     - Use
   * - ``clk_i``
     - 360 MHz, period T
     - measurement, APB, stream, trigger
   * - ``clk_ps_i``
     - 360 MHz, lags ``clk_i`` by T/4
     - phase-shifted coarse counter only

Clock edge n of ``clk_i`` is at time n·T. Cycle n is the interval that follows
edge n. Phase-shifted edge j is at j·T + T/4.

2.2 Resets
----------

Each domain has an active-low asynchronous reset that is deasserted through a
reset synchronizer inside the block.

While the main domain is in reset, PREADY and TVALID are low, the trigger is ignored and every line is
held clear. A main reset discards the queue, the running job, every record not
yet sent and the calibration state, and returns every register to its reset
value. PREADY is first high after the third rising edge of ``clk_i`` that
follows the rise of ``rst_ni``, and an access phase that starts earlier is
extended by wait states. After a main reset the fine tables are linear and the calibration histograms are
cleared in the first 128 clocks before a collection can start.

A phase-shifted reset alone (``rst_ps_ni``) stops the phase-shifted counter and
its stamps. Let A be the first ``clk_i`` edge after ``rst_ps_ni`` falls, and B
the first ``clk_i`` edge after the phase-shifted reset synchronizer releases
(the second ``clk_ps_i`` edge after ``rst_ps_ni`` rises). Every measurement with
an edge whose main-domain rise is seen in a cycle from A-4 to B+8 carries a
coarse error and is left out of the statistics. Either bound can move one
cycle later through synchronizer resolution. A rise seen within 8 cycles
after the cycle in which PREADY first rises after a main reset carries the
same error, and one seen 9 or 10 cycles after that cycle can carry it. The job
continues. The phase-shifted counter is reloaded from the main counter when its
domain leaves reset, and when the main domain leaves reset.

3. Ports
========

The ports are listed in the following table. Every port except the level
inputs belongs to the ``clk_i`` domain.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - main clock, asynchronous active-low reset
   * - ``clk_ps_i``, ``rst_ps_ni``
     - in
     - 1
     - phase-shifted clock and its reset
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, not used
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 response
   * - ``tvalid_o``, ``tready_i``, ``tlast_o``
     - out, in, out
     - 1
     - result stream handshake and record end
   * - ``tdata_o``
     - out
     - 64
     - result stream data
   * - ``trigger_i``
     - in
     - 1
     - one-cycle pulse from the pattern sequencer
   * - ``irq_o``
     - out
     - 1
     - level interrupt
   * - ``line_sel_o``
     - out
     - 3 x 4
     - channel select per line, channel = 2·pin + comparator
   * - ``line_invert_o``
     - out
     - 3
     - invert the selected channel (falling edges)
   * - ``line_osc_o``
     - out
     - 3
     - select the calibration oscillator instead of a channel
   * - ``line_clear_o``
     - out
     - 3
     - hold the line clear (gate closed)
   * - ``line_word_i``
     - in
     - 3 x 256
     - captured tap states, tap 0 in bit 0
   * - ``line_level_i``
     - in
     - 3
     - selected signal after invert, before the clear gate, asynchronous

The module parameters are ``COARSE_W`` (coarse counter width, 24 when shipped,
at most 24) and ``CAL_HITS_LOG2`` (hits per calibration, 23 when shipped, at
least 16).

4. Timing Macro Contract
========================

4.1 Lines
---------

Tap i's capture flop samples the output of delay element i, so a word with k
ones (counted anywhere in the word) places the edge in element k. Bin k is the
time from the sum of the delays of elements 0 to k-1 to that sum plus the delay
of element k. An edge that has not yet passed element 0 at a clock edge gives
an all-zero word and shows in the next word with a fine time between T and T
plus the delay of element 0. This is a late capture.

The word presented in cycle n holds the taps sampled at edge n. The value of
``line_clear_o`` in cycle n controls the gate during cycle n, so a release in
cycle n is first seen in the word of cycle n+1 at the earliest. While a line is
clear its word is zero.

With ``line_osc_o`` set the macro presents, every clock, a line that it has
cleared itself and into which the oscillator has launched exactly one rising
step at the oscillator's phase. Each such word after the settling time of
section 6.2 is one calibration hit. The
block holds ``line_clear_o`` low while the oscillator is selected.

4.2 Levels
----------

``line_level_i`` is sampled by a two-stage synchronizer in each domain, the
main and the phase-shifted sampler of the line. The level sampled at main edge
n is seen by the block in cycle n+1.

The phase of a sampler is the instant at which the first stage of its
synchronizer samples the selected signal, that is the arrival of its clock
less the delay of its level path. For each line, d is the phase of the main
sampler against the sampling of tap 0, and s is the phase of the
phase-shifted sampler against the phase of the main sampler plus T/4. With w
the capture window of the synchronizer flop and e the error of the active
table's fine time near 7T/8 (section 8), every line must meet the sampler rule
at every corner:

``|d| + |s| + w + e < T/8``

The rule is divided between the block and the integrator as given in the
following table.

.. list-table:: Shares of the sampler rule
   :header-rows: 1

   * - Share
     - Terms
     - Bound at both corners
   * - block
     - its own part of s, from the ports to the two synchronizers of a line:
       the insertion delay of ``clk_ps_i`` less that of ``clk_i``, plus the
       main level path less the phase-shifted level path
     - \|part of s\| ≤ T/32 (86.8 ps)
   * - integrator
     - \|d\| plus w plus e plus the magnitude of the phase error of
       ``clk_ps_i`` against ``clk_i`` + T/4 at the ports
     - sum < T/8 - T/32 (260.4 ps)

5. Registers
============

All registers are 32 bits wide at word-aligned byte addresses. Reserved bits
read as zero and ignore writes. Every access completes with PREADY high in its
access phase (no wait states) once the main domain is out of reset. A read
returns the register value in the cycle of its access phase, and an event in
that cycle is seen by the next read. CMD actions, including the push into the
queue, take effect in the cycle after the access phase.

.. list-table:: Register map
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x544D5501
     - block identification
   * - 0x004
     - CTRL
     - RW
     - 0
     - calibration mode
   * - 0x008
     - CMD
     - WO
     - 
     - commands, write one to act, reads zero
   * - 0x00C
     - STATUS
     - RO
     - 0
     - sequencer, queue and calibration state
   * - 0x010
     - IRQ_EN
     - RW
     - 0
     - interrupt enables
   * - 0x014
     - IRQ_STATUS
     - RW1C
     - 0
     - interrupt events
   * - 0x018
     - ERR_INFO
     - RO, write clears
     - 0
     - first error since cleared
   * - 0x01C
     - ERR_FLAGS
     - RW1C
     - 0
     - one bit per error code seen
   * - 0x020
     - MISSED_TRIG
     - RO, write clears
     - 0
     - missed triggers, saturating at 65,535
   * - 0x024
     - PERIOD_FS
     - RW
     - 2,777,778
     - clock period in femtoseconds
   * - 0x028
     - TAP_NOMINAL
     - RW
     - 66,437
     - nominal tap in 2^-24 T for the linear table
   * - 0x02C
     - CAL_HITS
     - RO
     - 0
     - hits of the current collection per line
   * - 0x030
     - JOBS_DONE
     - RO
     - 0
     - jobs whose end token the statistics unit has taken since reset,
       wrapping
   * - 0x040
     - JOB_CTRL
     - RW
     - 0
     - staged descriptor, control word
   * - 0x044
     - JOB_START
     - RW
     - 0
     - staged descriptor, start edge
   * - 0x048
     - JOB_STOP
     - RW
     - 0
     - staged descriptor, stop edge
   * - 0x04C
     - JOB_REPS
     - RW
     - 0
     - staged descriptor, repetitions and stop lead
   * - 0x050
     - JOB_TIMEOUT
     - RW
     - 0
     - staged descriptor, timeout in clocks

Any other address, and any address with ``paddr_i[1:0]`` not zero, completes
with PSLVERR and records a bad-address error. Writes to read-only registers are
ignored without error. ``pstrb_i`` selects the byte lanes written in RW
registers and in CMD. PPROT is not checked. PSTRB also selects the byte lanes
of IRQ_STATUS and ERR_FLAGS, so a one in a lane that is not strobed clears
nothing. Any write to ERR_INFO or MISSED_TRIG clears it, whatever PWDATA and
PSTRB hold.

.. list-table:: Register fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - CTRL
     - 0
     - CAL_CONTINUOUS, start a new collection after every swap
   * - CTRL
     - 1
     - CAL_REPORT, stream a calibration record per line
   * - CMD
     - 0
     - PUSH, copy the staged descriptor into the queue
   * - CMD
     - 1
     - ABORT, end the running or trigger-waiting job
   * - CMD
     - 2
     - FLUSH, discard every job still in the queue
   * - CMD
     - 3
     - CAL_START, start a collection
   * - CMD
     - 4
     - CAL_STOP, abandon the collection and clear the histograms
   * - CMD
     - 5
     - CAL_SWAP, exchange active and standby tables at the next job boundary
   * - STATUS
     - 0
     - BUSY, a job has left the queue and its end token has not yet left the
       sequencer
   * - STATUS
     - 1
     - WAIT_TRIG, the running job is ready and waits for its trigger
   * - STATUS
     - 5:2
     - QUEUE_LEVEL, 0 to 8
   * - STATUS
     - 6
     - QUEUE_FULL
   * - STATUS
     - 7
     - CAL_COLLECTING, hits are being taken (fewer than 2^CAL_HITS_LOG2)
   * - STATUS
     - 8
     - CAL_PAUSED, collecting but taking no hits, while a job holds the lines
       or the lines settle on the oscillator (after a job ends and when a
       collection starts)
   * - STATUS
     - 9
     - CAL_PASS, from the last hit until the tables are finished, including
       a wait for a pending exchange
   * - STATUS
     - 10
     - CAL_SWAP_PENDING
   * - STATUS
     - 11
     - CAL_TABLE_VALID, the active tables are calibrated
   * - IRQ_EN, IRQ_STATUS
     - 0
     - JOB_DONE, a job ended
   * - IRQ_EN, IRQ_STATUS
     - 1
     - JOB_ERR, a job ended with an error code
   * - IRQ_EN, IRQ_STATUS
     - 2
     - MEAS_ERR, a measurement carried an error flag
   * - IRQ_EN, IRQ_STATUS
     - 3
     - APB_ERR, an access ended with PSLVERR
   * - IRQ_EN, IRQ_STATUS
     - 4
     - MISSED, a trigger found no waiting job
   * - IRQ_EN, IRQ_STATUS
     - 5
     - CAL_DONE, a calibration finished
   * - ERR_INFO
     - 3:0
     - CODE (section 10)
   * - ERR_INFO
     - 5:4
     - EDGE, line of a missing edge, zero for a measurement error
   * - ERR_INFO
     - 15:8
     - TAG of the job
   * - ERR_INFO
     - 31:16
     - REP, repetition of the measurement, or measurements done for a job error
   * - ERR_FLAGS
     - 11:1
     - bit c set when an error with code c occurred
   * - MISSED_TRIG
     - 15:0
     - count
   * - PERIOD_FS
     - 31:0
     - period
   * - TAP_NOMINAL
     - 17:0
     - nominal tap
   * - CAL_HITS
     - 23:0
     - hits
   * - JOBS_DONE
     - 31:0
     - count
   * - JOB_CTRL
     - 2:0
     - MODE (section 6)
   * - JOB_CTRL
     - 4
     - TRIG_WAIT, arm on the trigger
   * - JOB_CTRL
     - 5
     - REPORT, send a record for every measurement
   * - JOB_CTRL
     - 13:8
     - HIST_SHIFT, histogram bin width is 2^HIST_SHIFT result units
   * - JOB_CTRL
     - 23:16
     - TAG
   * - JOB_START, JOB_STOP
     - 2:0
     - PIN
   * - JOB_START, JOB_STOP
     - 3
     - COMPARATOR
   * - JOB_START, JOB_STOP
     - 4
     - FALLING, measure falling edges (the line inverts)
   * - JOB_START, JOB_STOP
     - 11:8
     - ORDINAL, 1 to 15
   * - JOB_REPS
     - 15:0
     - REPS, 1 to 65,535
   * - JOB_REPS
     - 31:16
     - LEAD, largest lead of a stop over its start in clocks
   * - JOB_TIMEOUT
     - 31:0
     - TIMEOUT in clocks, at least 1

IRQ_STATUS bits are set by their events and cleared by writing one. An event
in the same cycle as the clear sets the bit. ``irq_o`` is the OR of IRQ_STATUS
and IRQ_EN bit by bit. ERR_INFO holds the first error recorded after it was
last cleared (CODE zero means empty). When several errors arrive in one cycle
it keeps an APB error first, then a missed trigger, then a measurement or job
error. For a queue-full or bad-descriptor error TAG is the staged descriptor's
TAG and REP is zero. For a bad-address error and a missed trigger TAG and REP
are zero. JOB_DONE, JOB_ERR and MEAS_ERR are raised, and ERR_INFO and
ERR_FLAGS are updated, when the statistics unit takes a job's end token or a flagged measurement, in
result order. The job's records may still be on their way to the stream then.

A push is refused with PSLVERR when the queue is full (queue-full error) or
the staged descriptor is invalid (bad-descriptor error), and the whole CMD
write then has no effect. A descriptor is invalid when MODE is 7, REPS is 0,
TIMEOUT is 0, HIST_SHIFT is above 47, the start ORDINAL is 0, or the stop
ORDINAL is 0 in a mode that uses it. A push to a full queue records a
queue-full error and no bad-descriptor error, even when the staged descriptor
is also invalid.

6. Jobs
=======

6.1 Modes and line use
----------------------

A job's mode decides how its three lines are selected and armed.

.. list-table:: Modes
   :header-rows: 1

   * - MODE
     - Name
     - Line 0
     - Line 1
     - Line 2
     - Arming
     - Value
   * - 0, 1, 2
     - rise time, fall time, propagation delay
     - start edge
     - stop edge
     - unused
     - together, stop released after start
     - interval in fs
   * - 3
     - pulse width
     - start edge
     - stop edge
     - unused
     - line 1 by line 0's capture
     - interval in fs
   * - 4
     - period
     - start edge
     - stop edge
     - unused
     - line 1 by line 0's capture
     - interval in fs
   * - 5
     - duty cycle
     - start edge
     - start channel, opposite polarity, ordinal 1
     - start channel and polarity, ordinal 1
     - each line by the previous capture
     - duty Q1.16
   * - 6
     - frequency
     - as mode 5
     - as mode 5
     - as mode 5
     - as mode 5
     - frequency, Hz with 16 fraction bits

Modes 0 to 2 differ only in the mode field of their records. In modes 5 and 6
the stop fields are ignored.

6.2 Job life
------------

A job leaves the queue when it is at the head, no job is running, a statistics
bank is free, the sequencer holds an assembler slot, and no table swap is
pending. The lines are then taken from calibration, selected and inverted, and
held clear. A job that leaves the queue in cycle p shows its selection on
``line_sel_o`` and ``line_invert_o`` from cycle p+1, with ``line_osc_o`` low,
and from that cycle STATUS.BUSY is set and QUEUE_LEVEL no longer counts it. The
lines settle in cycles p+1 to p+4, and the job arms, or becomes ready with
TRIG_WAIT, in cycle p+5. A ready job waits for ``trigger_i``. A trigger seen
high in cycle t arms the job in cycle t+2, and the job is no longer ready from
cycle t+1. A trigger that finds no ready job, including one still settling or
one taken by a trigger in the cycle before, is counted in MISSED_TRIG, records
a missed-trigger error and sets IRQ MISSED.

A repetition is armed only when the sequencer holds one of the 4 assembler
slots. The next repetition is armed in the cycle after the previous one
completes. After the last repetition, or when the job ends early, an end
token follows the job's last measurement through the result path. A job that
ends in cycle E sends its end token from the sequencer by cycle E+9 when it
holds an assembler slot, or else in the first later cycle in which it holds
one. STATUS.BUSY falls in the cycle after the end token leaves the sequencer.
JOBS_DONE counts the job, and JOB_DONE is raised, when the statistics unit
takes the end token. A read in the cycle in which the first beat of the job's
summary record is first offered on the stream, or later, sees both. When the
end token has left the sequencer the lines stay clear, and while a collection
is in progress they return to calibration. With ``line_osc_o`` set from cycle x
the gates open, the words presented in cycles x to x+3 are not hits and the
word of cycle x+4 is the first hit.

6.3 Edge sequence
-----------------

Each line is controlled by its own sequencer. A rise below means a rise of the
line's synchronized level, which is the selected channel after invert.

1. Armed, the line counts ORDINAL-1 rises.
2. It then waits until its level is seen low and releases the clear in the
   next cycle (cycle R).
3. It captures the first word after R with any tap set. A word presented in
   cycle n is seen as the capture in cycle n+1. The capture's rise must be
   seen between one cycle before and one cycle after the cycle in which
   the capture is seen. Its main-domain stamp is the coarse count in that cycle.
4. It closes the clear in the cycle after the capture is seen.

A line armed directly (line 0, and line 1 in modes 0 to 2) counts rises from
its arm cycle. When it has nothing left to count and its level is low, it
releases in the next cycle. A rise seen in the cycle after a capture belongs to
that capture on every line with the same channel and polarity, and is not
counted by a new arm.

A rise seen in cycles R to R+3 gives a guard error, because the gate may have
opened on a high signal. A guard error never yields a measurement. It discards
the attempt, and the repetition is armed again (section 6.4). Order rules keep
edges paired with the right measurement:

- In modes 0 to 2 line 0 is armed first, and line 1 is released only in a
  cycle after line 0's release. When line 1 captures first and line 0 has not
  captured within LEAD clocks after line 1's capture cycle, the stop is
  discarded and line 1 arms again. A start captured within LEAD clocks after
  the stop gives a negative interval.
- In modes 3 to 6 line 1 is armed in the cycle in which line 0's capture is
  seen, and line 2 in the cycle in which line 1's capture is seen. A line with
  the same channel and polarity as the line that armed it settles in cycles c
  to c+3 (c is the arm cycle) and releases in cycle c+5 at the earliest,
  because its level may not yet show the arming edge. One rise in those cycles
  is the arming edge itself, and any other gives a guard error. On a chained
  line every rise seen before its release that is neither the arming edge nor
  counted as an ordinal edge gives a guard error, such as a rise in cycle c+4
  of a line with nothing left to count. A line with another source does not
  settle, because a stale level can only delay its release. A rise in its arm
  cycle gives a guard error, and it is not counted as an ordinal edge.
- A stop whose capture is seen in cycle c1 is discarded in cycle c1+LEAD+1 when line 0 has
  not captured in cycles c1 to c1+LEAD, also when line 0 captures in that
  cycle. Line 1 arms again in the same cycle.
- Line 0 is armed for the next repetition only after the current repetition
  has completed.

A repetition completes in the first cycle in which each line it uses has
captured, no guard error is seen in that cycle or pending from the cycle
before, and the cycle R+3 of every release of the attempt has been reached. A
repetition first armed in cycle a expires in cycle a+TIMEOUT, and a
trigger-waiting job that left the queue in cycle p expires in cycle
p+TIMEOUT. On expiry the job ends with a missing-edge error naming the lowest
line not yet captured in the current attempt (line 0 when every line has
captured), or with a missing-trigger error. A repetition that completes in the
cycle of expiry is not expired, and a trigger in that cycle arms the job. An abort in the cycle of
expiry takes precedence. Stalls for an assembler slot are not counted in the
timeout. A job that leaves the queue in cycle p therefore ends by cycle
p+4+REPS·(TIMEOUT+1), or by cycle p+TIMEOUT+1+REPS·(TIMEOUT+1) with TRIG_WAIT,
plus the cycles in which an arm waits for an assembler slot.

The following minimum times follow from these rules, with the 2-stage
synchronizer and the settling time. They hold with margin for the capture
window and the level-path offset.

.. list-table:: Minimum signal times
   :header-rows: 1

   * - Time
     - Minimum
   * - selected level low before a measured edge
     - 6 T
   * - high time in modes 3, 5 and 6, low time in modes 5 and 6
     - 6 T
   * - period between measured edges of one line, and start to stop in mode 4
       on the same channel and polarity
     - 12 T

Without a capture window the rules guarantee a low time above 5 T. Each
figure in the table adds the synchronizer margins. A duty-cycle or frequency
job takes one measurement every second period, because line 0 is armed again
only after line 2 has captured.

6.4 Retries
-----------

A guard error seen in cycle g, whether from a release window, a settling
window or a chained line before its release, is pending in cycle g+1 and discards the
current attempt of the repetition in that cycle.
Every line of the repetition is closed from cycle g+2, and every capture,
count and stamp of the attempt, including a capture in cycle g+1, is dropped.
In cycle g+1 a line is still open when its release R is g+1 or earlier and it
has not captured by cycle g. A rise seen in cycle g+2 on a line whose capture
was seen in cycle g+1, or on a line with the same channel and polarity,
belongs to that capture and is not counted. The repetition is armed again in
cycle g+2 with the same repetition number, exactly as a first attempt is
armed: line 0, and line 1 in modes 0 to 2, count rises from that cycle, and
the release order and stop lead of section 6.3 apply afresh. A stale stop is
not discarded in cycle g+1, and a stop lead that runs is stopped.

Only the first guard error of an attempt has an effect. The release and
settling windows of the attempt end with cycle g, so a rise seen in cycle g+1
gives no guard error and is not counted.

The retry keeps the assembler slot of its repetition, so it never waits for
one. Its timer is not restarted, so a repetition first armed in cycle a still
expires in cycle a+TIMEOUT however often it is retried, and the bounds of
section 6.3 hold unchanged. An abort or an expiry in cycle g, g+1 or g+2 ends
the job in place of the retry. The attempt is counted as discarded in cycle
g+1 unless the job ends in that cycle. A job that ends in cycle g or g+1 names
the lowest line that the attempt has not captured (line 0 when every line has
captured) in a missing-edge error, and one that ends in cycle g+2 names line
0.

A discarded attempt never reaches a measurement record or the statistics, and
it records no error. The summary counts the discarded attempts of the job
(section 11.2). A job that completes therefore holds exactly REPS
measurements, and only range, coarse and code errors remain among them.

6.5 Abort and flush
-------------------

ABORT ends the running or trigger-waiting job with an aborted error. Its
completed measurements are reported and summarized. An abort seen in or after
the cycle in which the job's last repetition completes does not change that
job. An abort in the cycle in which a job leaves the queue ends that job with
an aborted error and no measurement. FLUSH discards every job still in the queue. ABORT and FLUSH written
together end the running job and empty the queue.

7. Fine Time
============

7.1 Decoder
-----------

Each line's word is decoded every clock. The ones count (0 to 256, bubbles
included) selects bin k. A word is non-monotone when a zero lies more than
eight taps below a one (a zero at tap i and a one at tap j with j - i > 8).
An overrun is a word with tap 255 set. Either gives a code error flag, and the
measurement is kept. A count of 256 looks up bin 255.

7.2 Linear table
----------------

Until the first calibrated table is swapped in, the fine time of bin k is:

``center(k) = ((2k + 1) · TAP_NOMINAL + 2^8) >> 9``

in units of 2^-16 T.

7.3 Code-density calibration
----------------------------

While calibration holds the lines, every word of every line after the
settling time of section 6.2 is one hit, and
each line histograms the ones counts of its own words into 256 bins of 24
bits. After exactly 2^CAL_HITS_LOG2 hits per line the cumulative pass writes
into the standby table, for every bin k up to the highest bin with hits:

``center(k) = (2·S_k + h_k + 2^(H-16)) >> (H-15)``

where H is CAL_HITS_LOG2, h_k the hits of bin k and S_k the sum of the hits of
the bins below k. Every bin above the highest bin with hits gets 2^16 plus
center(0). The pass clears the histogram behind it.

A finished table becomes active at the next job boundary with no lookup in
flight, and at once when no job is running. CAL_SWAP requests an exchange of
the active and standby tables at the next such point, provided the standby
table has been written by a pass since the last main reset. A CAL_SWAP while
an exchange is already pending has no further effect, so a pass that finishes
during a job and a CAL_SWAP in the same job give one exchange. A CAL_SWAP
during a pass (from the last hit, while STATUS.CAL_PASS is set), or when the
standby table has not been written by a pass since the last main reset, is
ignored. A pass does not start while an exchange is
pending. A collection that has all its hits waits for the exchange, and then
its pass overwrites the new standby table. A
running job always keeps the table it started with, and the next job does not
start until the swap has happened. A measurement never reads a table that a
pass is writing.

Calibration holds the lines only while no job does. A job that leaves the
queue pauses the collection, and the collection resumes afterwards with its
hits kept. A job that leaves the queue in cycle p takes the lines in that
cycle, so the word presented in cycle p-1 is the last hit before the pause.
CAL_START starts a collection when no collection or pass is in
progress and is ignored otherwise. A CAL_START during the histogram clear is
kept, and the collection starts when the clear ends. CAL_STOP abandons a
collection, including one that has all its hits but whose pass has not
started, and clears the histograms in 128 clocks. A CAL_STOP during a pass has
no effect. CAL_START and CAL_STOP written together start a new collection
after the clear. CAL_HITS reads 0 after a main reset or CAL_STOP and keeps
2^CAL_HITS_LOG2 after a collection ends until the next one starts. With CAL_CONTINUOUS set, a new collection starts after every swap of
a finished table. With no job and the stream ready, a calibration finishes
within 2^CAL_HITS_LOG2 + 1,000 clocks of CAL_START. A calibration is finished
when its tables are ready to swap and, with CAL_REPORT, the last beat of its
records has been accepted. With CAL_REPORT the three passes run one line after
the other, each sending its record as it goes. Without it they run in
parallel.

8. Coarse Count
===============

A free-running counter of COARSE_W bits runs in each domain. The phase-shifted
counter is loaded so that its value in phase-shifted cycle j equals the main
value in main cycle j. A rise of a line's level is stamped with its domain's
counter value in the cycle the rise is seen, and the phase-shifted stamps are
retimed into the main domain. The phase-shifted stamp P paired with a main
stamp M is that of the same line's phase-shifted rise whose offset M - P is 0,
1, -1 or 2, preferred in that order. With no such rise the edge carries a
coarse error.

For a captured edge with main stamp M, phase-shifted stamp P and fine time f,
the offset is o = (M - P) mod 2^COARSE_W, which must be 0 or 1 (otherwise a
coarse error). The slip of the main synchronizer is taken as o when f < 2^15,
as o - 1 when f ≥ 7·2^13, and as 0 otherwise. With S the number of clocks from
the measurement's first stamped rise to the edge's rise, the corrected coarse
position of the edge is S - slip, and N is the difference of those positions of
stop and start. This is exact while every line meets the sampler rule of
section 4.2, because every decision bound then lies more than the capture
window from every sampling instant. It contains the four correction conditions of the
reference document (Chip delay parameter measurement based on dynamic
selection unit and anti-metastability TDCs, section 2.4) wherever they apply,
that is with d and s of section 4.2 both zero, fine times below T, and the
other edge sampled cleanly in both domains. The reference document's
conditions alone would read the phase-shifted sample of the other edge from its
fine time, which is wrong whenever that sample was metastable.

S saturates at 2^(COARSE_W+1) - 1. A saturated S or \|N\| ≥ 2^COARSE_W gives a
range error. For an edge with a coarse error or a saturated S the slip is taken
as 0.

9. Results
==========

9.1 Values
----------

For a start edge a and a stop edge b with fine times f_a and f_b, the interval
in units of 2^-16 T is ``I = N·2^16 + f_a - f_b`` (42-bit two's complement).
Its value in femtoseconds is ``round(I · PERIOD_FS / 2^16)``.

In modes 5 and 6 the high time is the femtosecond interval from line 0 to line
1 and the period the one from line 0 to line 2. The duty cycle is
``round(2^16 · high / period)`` and the frequency
``round(10^15 · 2^16 / period)``. Every rounding in this section is to the
nearest integer with ties away from zero. For a measurement with a coarse
error or a saturated span, N follows from the stamps as in section 8 and can
differ from the clock count of the captured words.

The following cases give a range error. I is taken modulo 2^42, and only a
count that already gives a range error can wrap.

- In modes 0 to 4, \|N\| ≥ 2^COARSE_W or a saturated span. The interval is still
  reported.
- A femtosecond value that does not fit in 48-bit two's complement. It is
  reported as zero. In modes 5 and 6 this applies to the high time and the
  period separately.
- In modes 5 and 6, \|N\| ≥ 2^COARSE_W in either interval (line 0 to line 1 and
  line 0 to line 2), a period of zero or less, a negative high time, or a duty
  cycle or frequency of 2^47 or more. The first payload beat is then zero,
  while the high time and the period keep their computed values.

9.2 Statistics
--------------

Every measurement without a range or coarse error is valid and enters
the job's statistics. Code errors are flagged and kept. With x0 the value of
the job's first valid measurement and d = x - x0, the statistics are the count,
the minimum and maximum of x (signed), x0, the sum of d (65 bits, signed) and
the sum of d squared (112 bits, unsigned), all exact. The histogram counts each
valid d in bin ``clamp((d >>> HIST_SHIFT) + 32, 0, 63)``, where the shift is
arithmetic (rounding toward minus infinity).

A measurement with a range or coarse flag is counted as an error, and
one with a code flag as a code error. A measurement with both is counted in
both.

10. Errors
==========

The following error codes are defined.

.. list-table:: Errors
   :header-rows: 1

   * - Code
     - Error
     - Cause
     - Effect
   * - 1
     - missing trigger
     - timeout while a trigger-waiting job waits
     - job ends, records sent
   * - 2
     - missing edge
     - timeout before a repetition completed
     - job ends, records sent
   * - 3
     - range
     - saturated span, \|N\| ≥ 2^COARSE_W, or bad ratio operands
     - measurement left out of statistics, job continues
   * - 4
     - guard
     - rise in the guard window, in a settling window or on a chained line
       before its release
     - attempt discarded and armed again (section 6.4), never in a record
   * - 5
     - code
     - non-monotone word or overrun
     - measurement flagged and kept
   * - 6
     - coarse
     - offset out of range, no rise for a capture, no phase-shifted rise
       paired with it, reset of either domain (section 2.2)
     - as range
   * - 7
     - queue full
     - push to a full queue
     - PSLVERR, nothing changes
   * - 8
     - bad descriptor
     - push of an invalid descriptor
     - PSLVERR, nothing changes
   * - 9
     - bad address
     - access to an unmapped or misaligned address
     - PSLVERR, nothing changes
   * - 10
     - missed trigger
     - trigger with no ready job
     - counted
   * - 11
     - aborted
     - ABORT
     - job ends, records sent

A measurement's record code is the first of range, coarse and code that
it carries. Every error except guard is recorded in ERR_INFO and ERR_FLAGS,
and ERR_FLAGS bit 4 always reads zero. A measurement sets only the bit of its
record code.

11. Records
===========

11.1 Header
-----------

Every record is one header beat followed by its payload beats, with
``tlast_o`` on the last beat. Records are never interleaved, and a job's
records leave in repetition order, then its summary and its histogram. A
record keeps the stream from its header to its last beat. Between records,
statistics records take priority over calibration records, so a job's
histogram directly follows its summary.

Records reach the stream through an output buffer of 32 beats, which sends
them in the order in which they entered it. A record starts in the cycle in
which its header is first offered. A statistics record enters the buffer as
soon as it is ready and there is room. A calibration record enters only an
empty buffer, so it starts only when every beat offered before it has been
accepted, and then only when no statistics record is ready or when it is due.
A statistics record that becomes ready while a stall holds earlier beats is
therefore sent before a calibration record that became ready earlier, and a
statistics record and a calibration record that become ready in the same
cycle are sent statistics record first.

A calibration record is due once 32 beats of statistics records have entered
the buffer after it became ready. From then on no statistics record enters
ahead of it, except the histogram of a summary that has entered, and it
enters as soon as the buffer is empty. This keeps a stream that never drains,
such as results at the full rate with TREADY high in one clock of nine, from
holding a calibration record off for as long as jobs run.

A statistics record becomes ready some clocks after its measurement or the
end of its job. This latency is left to the design. The first calibration
record of a pass is ready at most 12 clocks after the last hit of its
collection, or after the exchange that the pass waited for. The record of each
further line is ready 3 clocks after the last beat of the previous one has
entered the buffer. When a calibration record becomes ready, the buffer holds
at most 32 beats, and at most 57 beats of statistics records enter after it
(31 below the limit, then a summary and its histogram). The wait of a
calibration record, counted in beats of other records that the stream
accepts, is therefore bounded as in the following table.

.. list-table:: Calibration record wait
   :header-rows: 1

   * - Record
     - Counted from
     - Beats of other records, at most
   * - line 0
     - the last hit, or the exchange that the pass waited for
     - 101
   * - line 1 or 2
     - the last beat of the previous calibration record
     - 89

The bound is given in beats, because TREADY decides how many clocks the
stream takes to accept them. The pass waits with its record.
STATUS.CAL_PASS stays set, the tables are not finished and CAL_DONE is not
raised until the records have been sent. Jobs keep leaving the queue, because
a pass does not hold the lines, and no hit or pass is lost. With
CAL_CONTINUOUS the next collection starts at the exchange after the pass, so
it starts later by the time that the records waited.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
   * - 63:60
     - TYPE: 1 measurement, 2 histogram, 3 summary, 4 calibration
   * - 59:56
     - MODE, or the line for a calibration record
   * - 55:48
     - TAG
   * - 47:32
     - REP: repetition (from 1), measurements done (summary), valid count
       (histogram), zero (calibration)
   * - 31:23
     - BEATS, payload beats that follow
   * - 22:19
     - CODE: measurement error code, or the job's end code in summary and
       histogram (0, 1, 2 or 11)
   * - 18:17
     - EDGE: line of a missing edge in the summary and histogram of a job
       that ended with code 2, zero otherwise
   * - 16:13
     - FLAGS: code, guard (always zero, section 6.4), coarse, range (bit 13);
       in a summary the OR over
       every measurement of the job; zero in a histogram
   * - 12:0
     - zero

11.2 Payloads
-------------

Each record type carries the payload in the following table. Signed values
are sign-extended to 64 bits.

.. list-table:: Payloads
   :header-rows: 1

   * - Record
     - Beats
     - Content
   * - measurement, modes 0 to 4
     - 1
     - interval in fs
   * - measurement, modes 5 and 6
     - 3
     - duty or frequency, high time in fs, period in fs
   * - summary
     - 8
     - counts; min; max; x0; sum of d low, high; sum of d squared low, high
   * - histogram
     - 16
     - beat i holds bins 4i to 4i+3, 16 bits each, bin 4i in bits 15:0
   * - calibration
     - 256
     - beat k: bin k in 63:56, hits in 55:32, center in 17:0

The counts beat of a summary holds the valid count in bits 15:0, the count of
measurements with a range or coarse error in 31:16, the count with a code
error in 47:32 and the count of discarded attempts (section 6.4) in 63:48,
which saturates at 65,535. The measurements done are in the header's REP
field. With no valid
measurement the other seven beats are zero. The sum of d fills two beats as a
128-bit two's complement value, low beat first. The sum of d squared fills two
beats as a 128-bit unsigned value whose bits 127:112 are zero.

12. Concurrent Requests
=======================

Requests that meet on one resource resolve as follows.

.. list-table:: Outcomes
   :header-rows: 1

   * - Case
     - Outcome
   * - push to a full queue, also in the cycle a job leaves it
     - refused with PSLVERR
   * - trigger in the cycle a job reaches the head, or while it settles
     - missed
   * - trigger while a job runs its repetitions
     - missed
   * - abort and push
     - ordered by APB, one access at a time
   * - abort in or after the cycle the last repetition completes
     - no effect on that job
   * - abort in the cycle another repetition completes
     - that repetition is reported and summarized, and the job ends aborted
   * - abort in the cycle a job leaves the queue
     - that job ends aborted, with no measurement
   * - FLUSH in the cycle a job leaves the queue
     - that job runs, and the jobs behind it are discarded
   * - abort in the cycle a timeout expires
     - the job ends aborted
   * - swap request or finished pass during a job
     - swap after the job ends, the next job waits for it
   * - capture in the cycle the timeout expires
     - the repetition completes only if it meets the completion rule of
       section 6.3
   * - guard error and expiry or abort in one cycle, or in the cycle of the
       discard or the retry
     - the job ends as by the expiry or abort, with no retry
   * - CAL_START while a job runs
     - collection starts paused
   * - CAL_SWAP during a pass, or with an unwritten standby table
     - ignored
   * - CAL_STOP during a pass
     - no effect
   * - CAL_START during a collection or a pass
     - no effect
   * - CAL_START with CAL_STOP
     - the collection restarts after the clear
   * - IRQ_STATUS clear with an event in the same cycle
     - the bit stays set
   * - several errors in one cycle
     - ERR_INFO keeps the APB error, then the missed trigger
   * - ERR_INFO or MISSED_TRIG clear with an error in the same cycle
     - the new error is recorded, MISSED_TRIG reads 1
   * - ERR_FLAGS clear with an error in the same cycle
     - the bit stays set
   * - PUSH and FLUSH in one CMD write
     - the jobs queued before are discarded, the pushed job is kept
   * - PUSH and ABORT in one CMD write
     - the abort does not affect the pushed job
   * - statistics record and calibration record ready in the same cycle, or
       both ready while a stall holds earlier beats
     - the statistics record is sent first (section 11.1)
   * - statistics record ready while a calibration record is due
     - the calibration record is sent first, unless the statistics record is
       the histogram of a summary already sent (section 11.1)
