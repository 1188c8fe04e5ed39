===================================================
Tynset-TMU Timing Generator Interface Specification
===================================================

1. Function
===========

The timing generator places the drive and compare edges of one group of eight
tester pins. It takes a stream of vectors. A vector names one of 64 timing
sets and gives each pin a code (drive 0 or 1, compare low, high or mid, mask,
keep). The timing set gives the vector period and, for each pin, a format, a
compare mode and six edge offsets. For every vector the block computes the
time of each edge of each pin, adds the deskew of that pin and channel, rounds
the sum once to the vernier step and sends the event to the timing macro as a
clock cycle and an 8-bit vernier code. Compare outcomes come back from the
macro, are checked against the expected codes and leave as one pass/fail
result per vector, in vector order. A calibration engine measures the skew of
every edge channel through the calibration fixture and writes the deskew
registers.

The block ends at the timing macro. The macro holds one 256-step vernier per
edge channel, the driver formatter, the pin driver and the window comparators
of each pin, a reference edge channel and the calibration fixture. Section 12
states what the block expects of it. The block is configured over APB4 and
runs on one clock. Its top is ``tmu_tg_top`` and its types are in
``tmu_tg_pkg``.

Each pin has six edge channels. E0 to E3 are drive channels and C0 and C1 are
compare channels. The channel number is used in registers, error records and
calibration status.

.. list-table:: Edge channels
   :header-rows: 1

   * - Number
     - Channel
     - Use
   * - 0 to 3
     - E0 to E3
     - drive edges, E3 turns the driver off
   * - 4
     - C0
     - strobe, or window opening
   * - 5
     - C1
     - window closing, or strobe during calibration

2. Clocks and Reset
===================

The block runs on ``clk_i`` at 360 MHz (period T). Clock edge n is at time
n·T and cycle n is the interval that follows edge n. All times in the block
are in units of T.

``rst_ni`` is an active-low asynchronous reset, deasserted inside the block
through a two-stage reset synchronizer. While the block is in reset, PREADY,
``vec_ready_o``, ``res_valid_o`` and ``trig_o`` are low, no event is valid,
the fixture route is normal and ``irq_o`` is low. PREADY is first high after
the third rising edge of ``clk_i`` that follows the rise of ``rst_ni``, and an
access phase that starts earlier is extended by wait states. The first access after
that completes normally.

A reset ends any run or calibration without a result. It returns every
register, the period table and the deskew registers to their reset values and
the block to IDLE with every driver state off. The timing memories are not
cleared. Their contents are undefined after power-up, so software must write
every timing set that a pattern uses.

3. Ports
========

The ports are listed in the following table. Every port belongs to the
``clk_i`` domain. Per-pin arrays are indexed by pin, then by channel or lane.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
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
   * - ``vec_valid_i``, ``vec_ready_o``
     - in, out
     - 1
     - vector stream handshake
   * - ``vec_data_i``
     - in
     - 32
     - vector word (section 5.1)
   * - ``start_i``
     - in
     - 1
     - synchronous start, one-cycle pulse shared by the instances of a chip
   * - ``res_valid_o``, ``res_last_o``
     - out
     - 1
     - result stream, no backpressure, last result of a run
   * - ``res_data_o``
     - out
     - 32
     - result word (section 9.3)
   * - ``event_o``
     - out
     - 8 x 6 x 11
     - per pin and channel: valid, 8-bit vernier code, 2-bit action
   * - ``ref_event_o``
     - out
     - 11
     - reference channel: valid, code, action
   * - ``return_i``
     - in
     - 8 x 2 x 4
     - per pin and lane: valid, high comparator, low comparator, window
       glitch
   * - ``fixture_o``
     - out
     - 2
     - fixture route: 0 normal, 1 reference fan-out, 2 loopback
   * - ``trig_o``
     - out
     - 1
     - trigger, high in the start cycle of a vector with TRIG (section 8.3)
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Every output except PREADY, PRDATA and PSLVERR, which answer the access
phase, is driven from flops through at most one gate. The vector stream follows the AXI4-Stream
handshake: a vector is taken in a cycle with ``vec_valid_i`` and
``vec_ready_o`` both high, and ``vec_ready_o`` does not depend on
``vec_valid_i``. The result stream has no ready. Results cannot wait, because
tester time cannot stop, so the vector source must keep the input FIFO from
running dry while a pattern runs.

4. Time Arithmetic
==================

4.1 Formats
-----------

Times are fixed point in units of T. The formats are listed in the following
table. A vernier step is T/256.

.. list-table:: Time formats
   :header-rows: 1

   * - Quantity
     - Format
     - Range
   * - vector period P
     - unsigned 16.16
     - T to 65,536 T - 2^-16 T
   * - next-vector time
     - unsigned 17.16
     - internal, relative to the current cycle
   * - vector start time t0
     - 20.16, modulo 2^20 T
     - internal, absolute
   * - edge offset
     - unsigned 16.8
     - 0 to P - 2^-8 T in a legal program
   * - deskew
     - signed 2.8, two's complement
     - -T to T - 2^-8 T
   * - event
     - cycle and 8-bit code
     - code in steps of T/256

4.2 Edge time
-------------

The edge of channel c of pin p for a vector with start time t0 fires at

    x = t0 + offset(set, p, c) + deskew(p, c)

rounded once to the vernier step, with ties rounded up (add 2^-9 T, then
truncate to 2^-8 T). The integer part of the rounded time is the fire cycle f
and its fraction, in steps, is the vernier code k, so the edge is placed
k·T/256 after clock edge f. A rounding carry moves the event into the next
cycle with code 0. Fire cycles are compared modulo 2^20, as signed
differences.

4.3 Vector start times and LEAD
-------------------------------

LEAD is 6 clocks. A run starts in cycle s (section 7.2) and its first vector
gets t0 = s + LEAD. Every further vector gets the t0 of the one before plus
that vector's period, exactly, in units of 2^-16 T. The block keeps the time
of the next vector relative to the current cycle as 17.16. A vector is issued
in the first cycle i in which its time is less than LEAD, so at issue

    i + LEAD - 1 ≤ t0 < i + LEAD.

The first vector is issued in cycle s + 1. At P = T one vector is issued in
every cycle. The events of a vector issued in cycle i enter their queues in
cycle i + 3 and can fire from cycle i + 4 on. The earliest legal event
(offset 0, deskew -T) has x ≥ t0 - 1 ≥ i + LEAD - 2 = i + 4, so LEAD is the
four cycles from issue to the first possible fire cycle plus one cycle for the
issue phase and one for a deskew of -T. A period of 65,535 T with LEAD 6 needs
17 integer bits in the next-vector time.

5. Vectors and Pin Codes
========================

5.1 Vector word
---------------

The vector word is laid out as in the following table.

.. list-table:: Vector word
   :header-rows: 1

   * - Bits
     - Field
   * - 3p+2:3p
     - CODE of pin p, p = 0 to 7
   * - 29:24
     - SET, timing set 0 to 63
   * - 30
     - END, last vector of the pattern
   * - 31
     - TRIG, pulse ``trig_o`` in the vector's start cycle (section 8.3)

5.2 Pin codes
-------------

The pin codes are listed in the following table.

.. list-table:: Pin codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - D0
     - drive 0
   * - 1
     - D1
     - drive 1
   * - 2
     - CL
     - compare, expect low
   * - 3
     - CH
     - compare, expect high
   * - 4
     - CM
     - compare, expect mid (neither comparator set)
   * - 5
     - MASK
     - no compare
   * - 6
     - KEEP
     - no event, driver unchanged
   * - 7
     - reserved
     - treated as KEEP

5.3 Formats and drive events
----------------------------

Each pin keeps a driver state, on or off, that follows its vectors in vector
order. A drive vector with data b places the events of the pin's format in
the following table and sets the driver state on. Actions are given as the
level driven.

.. list-table:: Drive events
   :header-rows: 1

   * - FORMAT
     - Name
     - E0
     - E1
     - E2
   * - 0
     - NRZ
     -
     - b
     -
   * - 1
     - RZ
     -
     - b
     - 0
   * - 2
     - RO
     -
     - b
     - 1
   * - 3
     - SBC
     - not b
     - b
     - not b

A compare or MASK vector places a drive-off event on E3 when the driver state
is on, and sets it off. A KEEP vector places no event. The driver state is off
after reset, after an abort and after a calibration, and a run that ends
normally leaves it as its last vector set it.

5.4 Compares
------------

A compare vector (CL, CH or CM) places a strobe on C0 when the pin's WINDOW bit
in the timing set is clear. With WINDOW set it places a window opening on C0
and a window closing on C1. The macro returns each compare on the lane of the
channel that completes it, a strobe on lane 0 (C0) and a window on lane 1
(C1). The pass rules are listed in the following table. In strobe mode the
glitch bit of the return is ignored.

.. list-table:: Pass rules
   :header-rows: 1

   * - Code
     - Passes when
   * - CL
     - low comparator set, high comparator clear
   * - CH
     - high comparator set, low comparator clear
   * - CM
     - both comparators clear
   * - any, window mode
     - as above, and no glitch

The window check is made on t0 + offset before deskew. A window whose C1 offset
is not greater than its C0 offset is a timing error (section 10). Deskew can
place the closing before the opening at the port, because it only undoes path
differences inside the macro, so the two lanes keep no order between them.

6. Registers
============

6.1 Access
----------

All registers are 32 bits wide at word-aligned byte addresses. Reserved bits
read as zero and ignore writes. ``pstrb_i`` selects the byte lanes written,
and range checks apply to the field after the merge, so a reserved bit never
makes a value out of range. A write with no strobe
to a mapped, aligned address changes nothing and completes without error,
whatever the register and the state. PPROT is not checked. Register
accesses complete without wait states. Accesses to the timing memories
complete with wait states, because they read the pin's RAM word before they
write it back. A write takes effect in the cycle after its access phase. A
read returns the value in the cycle of its access phase.

An access completes with PSLVERR and changes nothing in the following cases:

- an address that is not mapped, or ``paddr_i[1:0]`` not zero
- a write with a strobe to a read-only register
- a write with a strobe to PERIOD, DESKEW or TIMING, or a read of TIMING,
  while the block is not IDLE
- a PERIOD value below 0x0001_0000 (P < T)
- a DESKEW value outside -256 to 255 (bits 9:8 not equal)
- a CAL_PERIOD value outside 12 to 255, or a CAL_SAMPLES value above 4
- a write with a strobe to CAL_PERIOD, CAL_SAMPLES, CAL_NOM_COMPARE,
  CAL_NOM_DRIVE or CAL_CTRL while the block is CAL_ARMED or CALIBRATING
- a CTRL write with more than one command bit set, or a command refused in
  section 7.1

6.2 Register map
----------------

The register map is listed in the following table. Addresses are byte
addresses.

.. list-table:: Register map
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - RO
     - 0x54470001
     - block identification
   * - 0x0004
     - CTRL
     - WO
     -
     - commands, write one to act, reads zero
   * - 0x0008
     - STATUS
     - RO
     - 0
     - state and FIFO level
   * - 0x000C
     - IRQ_EN
     - RW
     - 0
     - interrupt enables, one per IRQ_FLAGS bit
   * - 0x0010
     - IRQ_FLAGS
     - RW1C
     - 0
     - events and errors
   * - 0x0014
     - ERR_INFO
     - RO
     - 0
     - first error since the last arm
   * - 0x0018
     - ERR_VECTOR
     - RO
     - 0
     - vector number of that error
   * - 0x001C
     - VECTOR_COUNT
     - RO
     - 0
     - vectors issued since the last arm
   * - 0x0020
     - RESULT_COUNT
     - RO
     - 0
     - results sent since the last arm
   * - 0x0024
     - FAIL_COUNT
     - RO
     - 0
     - results with a fail since the last arm
   * - 0x0028
     - FIRST_FAIL
     - RO
     - 0
     - first failing result since the last arm
   * - 0x002C
     - FIRST_FAIL_VECTOR
     - RO
     - 0
     - its vector number
   * - 0x0030
     - CAL_PERIOD
     - RW
     - 16
     - calibration vector period in clocks
   * - 0x0034
     - CAL_SAMPLES
     - RW
     - 2
     - samples per search step, 16·2^CAL_SAMPLES
   * - 0x0038
     - CAL_NOM_COMPARE
     - RW
     - 0x000400
     - nominal compare time, 16.8 (4 T)
   * - 0x003C
     - CAL_NOM_DRIVE
     - RW
     - 0x000600
     - nominal drive time, 16.8 (6 T)
   * - 0x0040
     - CAL_CTRL
     - RW
     - 0
     - bit 0 REF_ENABLE, drive the reference channel
   * - 0x0060 + 4·p
     - CAL_STATUS[p]
     - RO
     - 0
     - calibration status of pin p
   * - 0x0400 + 4·s
     - PERIOD[s]
     - RW
     - 0x00010000
     - period of timing set s, 16.16
   * - 0x0800 + 0x20·p + 4·c
     - DESKEW[p][c]
     - RW
     - 0
     - deskew of pin p, channel c (c = 0 to 5), signed 2.8 in bits 9:0,
       read sign-extended to 32 bits
   * - 0x1000 + 0x800·p + 0x20·s + 4·w
     - TIMING[p][s][w]
     - RW
     - undefined
     - timing set s of pin p, word w = 0 to 6

DESKEW words 6 and 7 of a pin and TIMING word 7 of a set are not mapped. The
register fields are listed in the following table.

.. list-table:: Register fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - CTRL
     - 0
     - ARM, take vectors for a run
   * - CTRL
     - 1
     - START, start the armed run or calibration
   * - CTRL
     - 2
     - ABORT, end the run or calibration, or disarm
   * - CTRL
     - 3
     - CAL_ARM, arm a calibration
   * - STATUS
     - 2:0
     - STATE: 0 IDLE, 1 ARMED, 2 RUNNING, 3 DRAINING, 4 CAL_ARMED,
       5 CALIBRATING
   * - STATUS
     - 8:4
     - LEVEL, vectors taken and not yet issued, 0 to 16
   * - STATUS
     - 9
     - END_TAKEN, the END vector has been taken since the last arm
   * - IRQ_FLAGS
     - 0
     - DONE, a run ended after its END vector
   * - IRQ_FLAGS
     - 1 to 4
     - an error with code 1 to 4 ended a run or calibration
   * - IRQ_FLAGS
     - 5
     - CAL_DONE, a calibration completed
   * - IRQ_FLAGS
     - 6, 7
     - an error with code 5 or 6 was recorded in a calibration
   * - ERR_INFO
     - 3:0
     - CODE (section 10), 0 when no error was recorded
   * - ERR_INFO
     - 7:4
     - CAUSE (section 10)
   * - ERR_INFO
     - 10:8
     - PIN
   * - ERR_INFO
     - 14:12
     - CHANNEL
   * - FIRST_FAIL
     - 7:0
     - fail mask of the first failing result
   * - FIRST_FAIL
     - 31
     - VALID, a failing result was sent
   * - CAL_STATUS[p]
     - 2c+1:2c
     - channel c: 0 not run, 1 written, 2 not found, 3 out of range
   * - TIMING word 0 to 5
     - 23:0
     - offset of channel E0, E1, E2, E3, C0, C1, unsigned 16.8
   * - TIMING word 6
     - 1:0
     - FORMAT (section 5.3)
   * - TIMING word 6
     - 2
     - WINDOW, window compare on C0 and C1

The vector number of a vector is its position in the run, counting from 0.
VECTOR_COUNT, RESULT_COUNT and FAIL_COUNT wrap at 2^32. ERR_INFO, ERR_VECTOR,
the counts, FIRST_FAIL and FIRST_FAIL_VECTOR are cleared by ARM and CAL_ARM.
CAL_STATUS is cleared by CAL_ARM. ``irq_o`` is high in the cycle after a bit
of IRQ_FLAGS and its enable are both set, until the cycle after no such pair
is left.

7. Run Control
==============

7.1 States and commands
-----------------------

The block is in one of the states of STATUS.STATE. The commands of CTRL act as
listed in the following table. A command refused in a state completes with
PSLVERR and changes nothing.

.. list-table:: Commands
   :header-rows: 1

   * - Command
     - Accepted in
     - Effect
   * - ARM
     - IDLE
     - clears the counts and the error record, enters ARMED
   * - CAL_ARM
     - IDLE, with the calibration registers in range (section 11.1)
     - clears the counts, the error record and CAL_STATUS, enters CAL_ARMED
   * - START
     - ARMED, CAL_ARMED
     - starts the run or the calibration, with s the access cycle
   * - ABORT
     - any state
     - ARMED or CAL_ARMED: flushes the FIFO and enters IDLE with no error,
       and the drivers keep their state.
       RUNNING or CALIBRATING: abort error (section 10.2). IDLE, DRAINING:
       no effect

``start_i`` high in a cycle s in ARMED or CAL_ARMED starts the run or the
calibration like START. In any other state it is ignored. A START write in the
cycle of ``start_i`` gives one start.

7.2 Vectors and issue
---------------------

In ARMED and RUNNING the block takes vectors while fewer than 16 vectors are
taken and not yet issued and the END vector has not been taken since the
arm. The period of the vector's timing set is looked up when it is taken. A
vector taken in cycle c can be issued in cycle c + 3 or later.

A run starts in cycle s and is RUNNING from cycle s + 1. In each cycle i in
RUNNING before the END vector has been issued, the head vector is issued when
the next-vector time is less than LEAD (section 4.3). If no vector can be
issued in that cycle, the run ends with an underrun error in cycle i.

After the END vector is issued, no vector is issued until the next arm and
the block takes no vector. The run ends normally when its last result has
left, every event has fired and every trigger pulse (section 8.3) has
appeared. The block is IDLE from the cycle after the last of these.
IRQ_FLAGS.DONE reads as set from that first IDLE cycle on, and ``irq_o`` can
follow in the next cycle. The drivers keep their state.

The FIFO is flushed when a run ends, normally or by an abort, and by ABORT in
ARMED. Vectors offered after the END vector stay with the source, so a change
of the tables between two runs never meets a vector taken under the old
tables.

8. Events
=========

8.1 Event port
--------------

Each cycle, ``event_o[p][c]`` carries at most one event of channel c of pin p:
valid, the 8-bit vernier code and a 2-bit action. An event appears in its fire
cycle. The actions are listed in the following table.

.. list-table:: Actions
   :header-rows: 1

   * - Channel
     - Action
     - Meaning
   * - E0 to E3
     - 0, 1, 2
     - drive low, drive high, driver off
   * - C0, C1
     - 0, 1, 2
     - strobe, window opening (C0), window closing (C1)
   * - reference
     - 0, 1
     - low, high

8.2 Event queues
----------------

Each channel of each pin has a queue of 4 events. The events of a vector
issued in cycle i are offered to their queues in cycle i + 3 (the entry
cycle). An event is pending from the cycle after its entry cycle through its
fire cycle. An event offered in entry cycle e is checked in the following
order, and the first check that fails gives a timing error with its cause:

1. past: its fire cycle is not later than e
2. order: the last event taken by the channel's queue in this run is still
   pending and its fire cycle is not earlier than the offered one
3. full: 4 events of the channel would still be pending in cycle e + 1

An event that fails a check is not taken. Every other event offered in that
cycle is taken.

With offsets below P and deskew within ±T, a legal program never fails the
past check, and a channel never has more than 4 events pending. The events
pending in cycle n are those of vectors with t0 in (n - 1, n + 2), at most
three at a spacing of T or more, and at most one older vector whose successor
has t0 above n - 1. A legal program can still fail the order check, for example
with P = 1.5 T and offsets 1.4 T and 0 T on one channel in two consecutive
vectors, which places both events in one cycle.

8.3 Trigger output
------------------

For every vector with TRIG set that is issued in a run (state RUNNING),
``trig_o`` is high for exactly one cycle, the cycle n = floor(t0), where t0 is
the vector's start time of section 4.3. The integer part of t0 is taken as it
is, with no rounding to the vernier step, no offset and no deskew. ``trig_o``
is low in every other cycle.

By the issue rule of section 4.3, n = i + LEAD - 1 for a vector issued in
cycle i. Consecutive vectors are at least T apart, so every TRIG vector has
its own pulse cycle, and TRIG on consecutive vectors at P = T gives
consecutive high cycles.

Calibration vectors never pulse, and a vector that is not issued (flushed
when a run ends or by an abort) does not pulse. After an abort with abort
cycle a (section 10.2), a pulse in cycle a or earlier appears and a later one
does not. A run that ends normally is not IDLE before its last pulse has
appeared (section 7.2). A result leaves at least LEAD cycles after its issue,
so the last pulse always comes before the last result. A reset clears every
pending pulse.

9. Compare Returns and Results
==============================

9.1 Returns
-----------

The macro returns each compare RETURN_LAT = 8 cycles after the fire cycle of
the event that completes it, on ``return_i[p][lane]`` (lane 0 for a C0 strobe,
lane 1 for a C1 strobe or a window closing). A return in cycle r is due when a
strobe or window closing of that pin and lane fired in cycle r - 8 of the run.
A return in a cycle where none is due, and a due return that does not arrive,
is a macro error (section 10). Returns outside a run or a calibration are
ignored.

9.2 Reorder and result
----------------------

Every issued vector gets exactly one result, in vector order, also when it
compared nothing. A vector's compared mask has bit p set when pin p's code is
CL, CH or CM. Its fail mask has bit p set when pin p's compare failed the
rules of section 5.4. A vector is complete in cycle c_v: the cycle of its last
return, or the cycle i + 3 for a vector issued in cycle i with an empty
compared mask. Its result leaves in cycle

    R_v = max(c_v + 3, R_(v-1) + 1).

At most 32 vectors can be issued and without their result. A vector issued
while 32 earlier vectors of the run have not left as results is a timing error
in its issue cycle. The result of the END vector carries the last flag.

If no older vector delays it, the result of a vector with compares leaves in
cycle f + 11, where f is the latest fire cycle of its completing events (C0 in
strobe mode, C1 in window mode). With x the largest offset plus deskew of
those events, f is at most t0 + x rounded up to the next cycle, so the result
leaves at most x + 12 cycles after t0. A vector without compares leaves 6
cycles after its issue. A result can be delayed further only by the results
ahead of it.

9.3 Result word
---------------

The result word is laid out as in the following table.

.. list-table:: Result word
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - FAIL, fail mask
   * - 15:8
     - COMPARED, compared mask
   * - 30:16
     - SEQ, vector number modulo 2^15
   * - 31
     - ERROR, the run ended with an error

A result with a nonzero fail mask counts in FAIL_COUNT, and the first one of a
run is kept in FIRST_FAIL and FIRST_FAIL_VECTOR. RESULT_COUNT counts every
result, the error result included.

10. Errors
==========

10.1 Error codes
----------------

The errors are listed in the following table. Causes are numbered in the
order in which they are checked.

.. list-table:: Errors
   :header-rows: 1

   * - Code
     - Error
     - Cause
     - Detected in
     - Effect
   * - 1
     - underrun
     - 0
     - the cycle a vector must issue with none taken in time
     - run aborted
   * - 2
     - timing
     - 0 past, 1 order, 2 queue full (section 8.2), 3 window closing not
       after its opening (channel C1), 4 reorder buffer full (section 9.2)
     - entry cycle, issue cycle for cause 4
     - run or calibration aborted
   * - 3
     - macro
     - 0 return when none is due, 1 due return missing
     - return cycle, or the cycle the return was due
     - run or calibration aborted
   * - 4
     - abort
     - 0
     - the ABORT access cycle
     - run or calibration aborted
   * - 5
     - calibration not found
     - 0
     - the decision of the search
     - channel keeps its deskew, calibration continues
   * - 6
     - calibration range
     - 0
     - the decision of the search
     - as not found

ERR_INFO and ERR_VECTOR hold the first error recorded since the last arm.
Where errors are detected in one cycle, the one recorded is the first by code,
then pin, then channel. The PIN and CHANNEL fields are 0 for codes 1 and 4 and
for cause 4 of code 2. ERR_VECTOR holds the vector number of the vector that
was due (underrun), of the event's vector (timing), of the due compare (macro
cause 1), 0xFFFFFFFF for macro cause 0, VECTOR_COUNT for an abort and 0 for
calibration errors. Every error sets its IRQ_FLAGS bit.

10.2 Abort
----------

Let e be the cycle in which the error is detected or the ABORT access phase
completes, and a = e + 1 the abort cycle. No error is detected and no vector
is issued from cycle a on. The run or calibration ends as follows:

- Events with a fire cycle up to a appear, and so do trigger pulses in cycles
  up to a (section 8.3). In cycle a + 1 every pin's E3 carries a driver-off
  event with code 0, and no other event or trigger pulse follows.
- Results leave by the rule of section 9.2 through cycle a. In cycle a + 1 an
  error result leaves with the last flag, SEQ set to RESULT_COUNT modulo
  2^15, both masks zero and ERROR set, unless the last result of the run has
  already left. A calibration sends no result.
- Returns from cycle a on are discarded. STATE is DRAINING from cycle a + 1
  through a + 8, because compares fired up to cycle a return up to cycle
  a + 8, and the block is IDLE from cycle a + 9.
- The FIFO is flushed, and the block takes no vector from cycle a + 1.
- The error record and IRQ_FLAGS show the error from cycle a + 1.
- The driver state of every pin is off.

11. Calibration
===============

11.1 Sequence
-------------

Calibration runs from CAL_ARMED, started by START or ``start_i``, so that the
instances of a chip step in lockstep on one time base. Their CAL_PERIOD,
CAL_SAMPLES and nominal times must then be equal. CAL_ARM is refused unless
the following hold, with n_c = CAL_NOM_COMPARE, n_d = CAL_NOM_DRIVE and
P_c = CAL_PERIOD·T:

- 2 T ≤ n_c and n_c + 2 T ≤ P_c
- 4 T ≤ n_d and n_d + 4 T ≤ P_c

The engine takes the place of the vector stream. The period generator issues
a calibration vector every P_c, the first with t0 = s + LEAD, and the pin
slices compute their events from the calibration controls instead of the
timing sets. Six phases run in this order: C0, C1, E0, E1, E2, E3. Each phase
is 11 search steps, and each step is N = 16·2^CAL_SAMPLES sample vectors
followed by 2 gap vectors without pin events. A calibration therefore takes
6·11·(N + 2) vectors. At N = 64 and CAL_PERIOD = 12 the block is IDLE again
52,274 clocks after the start cycle. The engine takes the calibration
registers at the start, and writes to them are refused with PSLVERR while the
block is CAL_ARMED or CALIBRATING.

``fixture_o`` is 1 (reference fan-out) from cycle s + 1 through the compare
phases, 2 (loopback) from the issue cycle of the first vector of phase E0
(also when that cycle is an abort cycle and the vector does not issue), and 0
when the block is IDLE again. In the cycle after s every pin's E3 carries a driver-off event
with code 0. The calibration ends in cycle i + P_c, where i is the issue cycle of its last
vector (the cycle in which a further vector would issue). By then every
return of the last step has arrived. The block is IDLE from the next cycle
and IRQ_FLAGS.CAL_DONE reads as set from that cycle on.

11.2 Calibration vectors
------------------------

In a sample vector, pin p places the events of the following table, where b
is the pin's current search time, 16.8 relative to t0. Edges marked as fixed
use deskew 0. A pin whose C0 search did not write its deskew places no event
in the drive phases.

.. list-table:: Sample vector events
   :header-rows: 1

   * - Phase
     - Events
   * - C0
     - C0 strobe at b, deskew 0
   * - C1
     - C1 strobe at b, deskew 0
   * - E0
     - E1 drive low at 0, E0 drive high at n_d, both fixed, C0 strobe at b
       with the C0 deskew
   * - E1, E2
     - E0 drive low at 0, E1 or E2 drive high at n_d, both fixed, C0 strobe
       at b with the C0 deskew
   * - E3
     - E1 drive high at 0, E3 driver off at n_d, both fixed, C0 strobe at b
       with the C0 deskew

When REF_ENABLE is set, the reference channel rises at t0 + n_c and falls at
t0 + n_c + P_c/2 in every vector of the compare phases, gap vectors included,
rounded as in section 4.2 without deskew. The other instances of the chip leave
it alone and strobe the same reference through the fixture.

11.3 Search
-----------

Every pin searches in parallel with its own bounds. A phase searches the
window of 1,024 steps around its nominal time n (n_c in the compare phases,
n_d in the drive phases). A step counts the sample returns whose high
comparator is set. The step sees the change when that count is at least N/2,
and in phase E3, which looks for the fall, when it is at most N/2.

1. Step 0 strobes at b = n - 512 steps. A change seen there ends the pin's
   search as not found.
2. Otherwise lo = n - 512 and hi = n + 512. Steps 1 to 10 strobe at
   b = (lo + hi)/2 and set hi = b when they see the change, else lo = b.
3. After step 10, hi = n + 512 means not found. Otherwise the found time is
   t = hi.

The deskew is d = t - n for C0 and C1 and d = n - t for E0 to E3, because a
compare deskew moves the strobe onto the reference and a drive deskew moves
the edge onto the calibrated strobe. A deskew outside -256 to 255 is a range
error. The deskew register is written only when the search finds a time in
range, at the decision of step 10, and CAL_STATUS records the outcome. A pin
whose C0 search was not written leaves its drive channels not run. A pin
whose search ended early keeps strobing at its last b until the phase ends,
and its returns are ignored.

A step decides in cycle g + P_c - 4, where g is the issue cycle of its second
gap vector. Its returns arrive at most LEAD + P_c + 9 cycles after its last
sample vector is issued, which is before the decision for CAL_PERIOD of 12 or
more, and the next step's first vector is issued 3·P_c after that sample
vector, with the new search time. A decision in or after the abort cycle of an
aborted calibration is not taken.

12. Timing Macro Contract
=========================

The timing macro, the pin electronics, the fixture and the device are outside
the block. The testbench models them with the behavior below.

- An event of channel c of pin p in cycle f with code k produces an edge at
  the device plane at f·T + k·T/256 + D + skew(p, c) + jitter, where D is a
  fixed macro delay common to every channel. The reference channel has no
  skew and defines the time origin of the device plane.
- Drive actions set the pin driver's level (low or high) and turn it on. The
  driver-off action turns it off. The driver follows its edges in
  device-plane order.
- Fixture route 0 connects the pin to the device, which drives its own
  programmed waveform (low, high or mid) whenever the pin driver is off. Route
  1 shows every pin's comparators the reference level with matched delay.
  Route 2 shows each pin's comparators its own driver, or the termination
  level (mid) when the driver is off.
- The high comparator is set when the pin level is high and the low
  comparator when it is low. Neither is set at mid.
- A strobe samples both comparators at its device-plane time. A window
  samples them at its closing and sets glitch when either comparator changed
  after the opening. The return appears 8 cycles after the fire cycle of the
  strobe or closing event, on that channel's lane.

13. Concurrent Requests
=======================

Requests that meet on one resource resolve as listed in the following table.

.. list-table:: Outcomes
   :header-rows: 1

   * - Case
     - Outcome
   * - several errors in one cycle
     - the first by code, pin and channel is recorded, every IRQ_FLAGS bit
       is set, and the run ends once
   * - error in the cycle of an ABORT access phase
     - the error with the lower code is recorded
   * - error after the last result has left, before the last cycle of the
       run
     - recorded, drivers turned off and drained, no further result
   * - error detected in the last cycle of a run or calibration (the cycle
       before IDLE)
     - recorded in ERR_INFO and IRQ_FLAGS, no abort, the block stays IDLE
       and the drivers keep their state
   * - START write and ``start_i`` in one cycle
     - one start
   * - ABORT in ARMED or CAL_ARMED in the cycle of ``start_i``
     - the abort wins, the block returns to IDLE and nothing starts
   * - IRQ_FLAGS clear with an event in the same cycle
     - the bit stays set
   * - table write in DRAINING
     - refused with PSLVERR
   * - vector offered after the END vector
     - not taken until the next arm
