====================================================
Tynset-TMU Pattern Sequencer Interface Specification
====================================================

1. Function
===========

The pattern sequencer runs the pattern program of one group of eight tester
pins and feeds that group's timing generator. A program is held in an on-chip
pattern memory of 4,096 lines. Each line is one tester vector (a code for each
pin, a timing set and a trigger flag) with a repeat count and one control
operation. The sequencer executes the program at one vector per clock through
repeats, nested loops, subroutine calls, jumps and match loops, and sends the
vectors on the vector stream. Per-vector results come back on the result
stream in vector order. They decide match loops, and failing vectors are
counted per pin and recorded in a fail capture memory of 256 entries.

The vector and result words are those of the timing generator, so the two
blocks connect directly. The eight instances of a chip can be kept in
lockstep through match loops and stop on fail by plain gates between their
verdict and stop ports (section 3.2). The block is configured over APB4 and
runs on one clock. Its top is ``tmu_ps_top`` and its types are in
``tmu_ps_pkg``.

2. Clock and Reset
==================

The block runs on ``clk_i`` at 360 MHz. Cycle n is the interval that follows
rising edge n of ``clk_i``. An APB access phase completes in the cycle in which
PSEL, PENABLE and PREADY are high, and cycle numbers below refer to that cycle.

``rst_ni`` is an active-low asynchronous reset, deasserted inside the block
through a two-stage reset synchronizer. While the block is in reset, PREADY,
``vec_valid_o``, ``stop_req_o`` and ``irq_o`` are low, ``verdict_ready_o`` and
``verdict_pass_o`` are high, and results, decisions and the stop input are
ignored. PREADY is first high after the third rising edge of ``clk_i`` that
follows the rise of ``rst_ni``, and an access phase that starts earlier is
extended by wait states. The first access after that completes normally.

A reset ends any run without a result. It returns every register, count and
flag to its reset value and empties the line queue and the tracker. The
pattern memory and the capture memory are not cleared. Their contents are
undefined after power-up, so software must write every line that a program
reaches.

3. Ports
========

3.1 Port list
-------------

The ports are listed in the following table. Every port belongs to the
``clk_i`` domain.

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
   * - ``vec_valid_o``, ``vec_ready_i``
     - out, in
     - 1
     - vector stream handshake
   * - ``vec_data_o``
     - out
     - 32
     - vector word (section 5.1)
   * - ``res_valid_i``, ``res_last_i``
     - in
     - 1
     - result stream, no backpressure, last result of a run
   * - ``res_data_i``
     - in
     - 32
     - result word (section 6.1)
   * - ``verdict_ready_o``, ``verdict_pass_o``
     - out
     - 1
     - match verdict waiting for its decision, and its pass bit
   * - ``decision_valid_i``, ``decision_pass_i``
     - in
     - 1
     - chip match decision and its pass bit
   * - ``stop_req_o``
     - out
     - 1
     - stop request, level
   * - ``stop_i``
     - in
     - 1
     - chip stop, level
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Every output except PREADY, PRDATA and PSLVERR, which answer the access
phase, is driven from flops through at most one gate. The vector stream
follows the AXI4-Stream handshake. A vector is taken in a cycle with
``vec_valid_o`` and ``vec_ready_i`` both high, and once ``vec_valid_o`` is
high the vector word holds until it is taken or the run ends at once (section
8.3). ``vec_valid_o`` does not depend on ``vec_ready_i``. The result stream has
no ready, and a result is taken in every cycle in which ``res_valid_i`` is
high.

3.2 Chip connection
-------------------

The eight instances of a chip share one match decision and one stop. Outside
the blocks, ``decision_valid_i`` of every instance is the AND of every
instance's ``verdict_ready_o``, ``decision_pass_i`` the AND of every
``verdict_pass_o``, and ``stop_i`` the OR of every ``stop_req_o``. These are
plain gates with no register, so an instance sees the decision in the cycle
in which the last verdict becomes ready.

CONFIG.LOCAL selects local mode, in which the instance decides from its own
verdict and stops on its own request, and ignores ``decision_valid_i``,
``decision_pass_i`` and ``stop_i``. Otherwise the instance is in sync mode.
An instance that is idle, in reset or in local mode drives
``verdict_ready_o`` and ``verdict_pass_o`` high and ``stop_req_o`` low, so
that it never holds up or stops the others. The same holds for an instance
from the cycle after it takes a stop (section 6.4).

Instances in sync mode must be started together and must run programs with
the same control flow. Because every instance takes each decision in the same
cycle and fills the wait with pads (section 5.3), instances that run the same
program on the same timing sets send the same number of vectors, so the pin
groups stay aligned through match loops whose results arrive in different
cycles in different groups.

4. Program
==========

4.1 Program line
----------------

A line is 64 bits. Its low word is the vector word of the timing generator,
except that bit 30 is not stored, because END is set by the sequencer. The
fields are listed in the following table.

.. list-table:: Program line
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 23:0
     - CODES
     - pin codes, bits 3p+2:3p for pin p, passed to the timing generator
       unchanged
   * - 29:24
     - SET
     - timing set
   * - 30
     - reserved
     - write zero, ignored
   * - 31
     - TRIG
     - trigger on the first vector of the line
   * - 35:32
     - OP
     - control operation (section 4.2)
   * - 47:36
     - REPEAT
     - the vector is sent REPEAT + 1 times
   * - 63:48
     - ARG
     - iterations - 1 for LOOP and MATCH, target line in bits 11:0 for JUMP
       and CALL, ignored otherwise

Line addresses are 12 bits, and the line after line 4095 is line 0. Bits 15:12
of ARG are ignored for JUMP and CALL.

4.2 Operations
--------------

Every line sends its vector REPEAT + 1 times, and its operation then decides
which line comes next. In the table below, L is the line's address and L + 1
the next line modulo 4,096. The operations are listed in the following
table.

.. list-table:: Operations
   :header-rows: 1

   * - OP
     - Name
     - Next line
   * - 0
     - NEXT
     - L + 1
   * - 1
     - LOOP
     - L + 1, and a loop of ARG + 1 iterations opens with body start L + 1
   * - 2
     - ENDLOOP
     - the body start of the innermost loop while iterations are left, else
       L + 1 and the loop closes
   * - 3
     - JUMP
     - ARG
   * - 4
     - CALL
     - ARG, and a call opens with return address L + 1
   * - 5
     - RETURN
     - the return address of the innermost call, which closes
   * - 6
     - MATCH
     - L + 1, and a match loop of at most ARG + 1 iterations opens with body
       start L + 1
   * - 7
     - ENDMATCH
     - after the iteration's decision (section 6.3), L + 1 and the match loop
       closes on a pass or after its last iteration, else the body start
   * - 8
     - END
     - none, the last vector of the line carries END and the pattern ends
   * - 9 to 15
     - reserved
     - pattern error

An ENDLOOP line belongs to the loop body, so a loop body runs from its body
start through the ENDLOOP line once per iteration, and a LOOP line is sent
once per pass. Likewise a match body runs from the line after MATCH through
the ENDMATCH line, once per iteration. A loop or match body can be one line,
and a subroutine can be one RETURN line. Loop counters count iterations, so a
loop with ARG = 0 runs its body once.

A match body is every vector sent from its body start through the last vector
of its ENDMATCH line, in every iteration, including the lines of loops and
subroutines inside it. The MATCH line and the pads of the match wait are not
part of it.

4.3 Nesting and pattern errors
------------------------------

Open loops, open calls and the open match loop form one nesting order. A
closing operation (ENDLOOP, RETURN, ENDMATCH) must close the innermost open
structure, and that structure must be of its own kind. At most 4 loops, 4
calls and 1 match loop are open at a time. JUMP is not checked and can leave
structures open.

A line that breaks a rule is a pattern error. The rules are checked when the
line is reached in program order and are listed in the following table with
their causes.

.. list-table:: Pattern errors
   :header-rows: 1

   * - Cause
     - Line
     - Rule broken
   * - 0
     - any
     - OP is reserved (9 to 15)
   * - 1
     - LOOP
     - 4 loops are already open
   * - 2
     - CALL
     - 4 calls are already open
   * - 3
     - MATCH
     - a match loop is already open
   * - 4
     - END
     - a match loop is open
   * - 5
     - ENDLOOP
     - the innermost open structure is not a loop, or nothing is open
   * - 6
     - RETURN
     - the innermost open structure is not a call, or nothing is open
   * - 7
     - ENDMATCH
     - the innermost open structure is not the match loop, or nothing is
       open

A loop opened inside a subroutine must therefore close before its RETURN, and
a loop or call opened inside a match body must close before its ENDMATCH.

The fetch unit detects the error when it decodes the line and marks the line in
the line queue. Fetching ends there. The line sends no vector. When the emitter
reaches it, every vector of the lines before it has been sent, including all
their repeats, and an END pad (section 5.3) is sent in its place as the last
vector of the run. The error is reported when the END pad is loaded into the
output register, whether or not the port takes it before the run ends. ERR_INFO
and IRQ_FLAGS show it from cycle L + 2, where L is the cycle in which the END
pad is loaded. ERR_INFO records code 1 with the cause and the line address,
ERR_VECTOR holds the END pad's vector number, and the run ends normally after
the END pad's result. A stop taken before the emitter reaches the line replaces
it (section 6.4) and no pattern error is recorded.

5. Vectors
==========

5.1 Vector word
---------------

The vector word is the timing generator's, and its layout is given in the
following table.

.. list-table:: Vector word
   :header-rows: 1

   * - Bits
     - Field
   * - 3p+2:3p
     - CODE of pin p, p = 0 to 7
   * - 29:24
     - SET, timing set
   * - 30
     - END, last vector of the run
   * - 31
     - TRIG, trigger at this vector

The timing generator pulses ``trig_o`` in the clock cycle that holds the
vector's start time t0, placed from t0 like an event rather than by a fixed
delay from issue (Timing Generator Interface Specification, section 8.3).

5.2 Repeats, TRIG and END
-------------------------

A line sends REPEAT + 1 vectors with its CODES and SET. TRIG is set on the
first of them when the line's TRIG bit is set, and clear on the others. A
line sent again by a loop, a call or a match iteration sets TRIG again on its
first vector. END is clear on every vector except the last vector of an END
line and an END pad. Exactly one vector of a run carries END, and nothing is
sent after it.

5.3 Pads
--------

A pad is a vector with every pin code 6 (KEEP), SET from PAD_SET, and TRIG
and END clear. An END pad is a pad with END set. Pads are sent in exactly
three places:

- in a match wait, from the last vector of an ENDMATCH line until the first
  vector of the line that follows the decision (section 6.3)
- in place of a line with a pattern error, as an END pad (section 4.3)
- after a stop, as an END pad (section 6.4)

In a match wait, a pad is loaded into the output register in every cycle in
which the register is free (empty, or its vector is taken in that cycle), the
tracker is not full (section 6.2) and no line after the decision is at the
head of the line queue. The number of pads in a wait therefore depends on
when the decision comes, and is not fixed by the program.

The timing generator loses one place of its input FIFO for the rest of the
run in every cycle without a vector at P = T, and it underruns when the FIFO
runs dry. Pads keep its input full through a match wait, and the rule of
section 5.5 keeps it full elsewhere.

Results of pads are checked for their sequence number and last flag, and are
otherwise ignored. They are never counted as fails, never captured and never
part of a match verdict.

5.4 Vector numbers
------------------

Every vector taken at the port gets the next vector number, counting from 0
at the start of the run, pads included. Vector numbers are 40 bits and wrap
modulo 2^40. STATUS.WRAP is set when a vector is taken after the one numbered
2^40 - 1, and stays set until the next START. VECTOR_COUNT holds the number
of vectors taken in the run, modulo 2^40. The timing generator's result
carries the vector number modulo 2^15 (section 6.1).

5.5 Vector rate
---------------

The pattern memory holds four consecutive lines in each 256-bit word, so a
line address is a 10-bit word address and a 2-bit position. Every clock the
fetch unit reads one word. Execution enters the word at a position, which is
0 after a step into the following word and the target's position after a
transfer. The segment of that clock is the run of lines from the entry up to
and including the first line whose operation is not NEXT, or up to the end of
the word. The whole segment enters the line queue in that clock, and its last
line alone decides the next line address. That address is one of the
following:

- the line after the segment, which is the next position of the same word
  or position 0 of the following word
- the target in ARG of a JUMP or CALL
- the body start of the innermost loop
- the body start of the match loop
- the return address of the innermost call
- START_ADDR at the start of a run
- the current address while the fetch holds

At most one loop, call or match structure opens or closes in a clock. Every
segment holds at least one line, so the fetch delivers at least one line per
clock while it runs. The line queue holds 8 lines and takes up to 4 per
clock, and the fetch holds while fewer than 4 places are free. No control
operation costs a clock, including loops whose body is one line, calls of
one-line subroutines and transfers to any position of a word.

The emitter sends one vector per clock while the port takes them. From the
first vector of a run until the vector with END is taken, ``vec_valid_o`` is
high in every cycle, except in a cycle after a cycle in which the tracker was
full. Behind the timing generator the tracker is never full (section 6.2), so
the port is never without a vector in this span.

6. Results
==========

6.1 Result word
---------------

The result word is the timing generator's, and its layout is given in the
following table.

.. list-table:: Result word
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - FAIL, fail mask
   * - 15:8
     - COMPARED, compared mask, not used
   * - 30:16
     - SEQ, vector number modulo 2^15
   * - 31
     - ERROR, the timing generator ended its run with an error

6.2 Tracker and result checks
-----------------------------

Every vector taken at the port enters the in-flight tracker in the cycle it is
taken. An entry holds the vector's line address and its marks (pad, match
body, iteration end, last iteration, END). A pad holds the line of the last
line whose vector was loaded before it in the run, or 0 when there is none,
and the END pad of a pattern error holds the line with the error. These lines
are seen only in the error record (section 9). The tracker holds 64 entries.
The emitter loads no vector while the tracker holds 63 or more entries, so the
vector in the output register always has a place. Behind the timing generator
about 52 vectors at most are in flight (16 in its input FIFO, a few in its
issue pipeline and up to 32 issued without a result), so this never happens.

Results are taken at most one per clock, from the cycle after the START access
through the cycle of the END result (section 8.2), and never from cycle e + 1
of section 8.3 on. A result in the cycle after the START access is the first
of the new run. Each result is paired with the oldest entry, whose vector
number is the number of results taken before it in the run. A result pairs
only with vectors taken in earlier cycles. Its checks are made in the
following order, and the first one that fails decides the error.

.. list-table:: Result checks
   :header-rows: 1

   * - Order
     - Check
     - Error on failure
   * - 1
     - ERROR is clear
     - timing generator error (code 3)
   * - 2
     - the tracker holds an entry
     - result sequence error, cause 0
   * - 3
     - SEQ equals the entry's vector number modulo 2^15
     - result sequence error, cause 1
   * - 4
     - ``res_last_i`` is set exactly when the entry is the END vector or an
       END pad
     - result sequence error, cause 2

A result that fails a check ends the run at once (section 8.3) and is not
used further. A result that passes removes its entry and is used by its
marks. A pad's result is used for nothing more. A result of a match body
vector adds its fail mask to the iteration's mask (section 6.3). Any other
result with a nonzero fail mask is a failing vector (section 7). The result
of the END vector or END pad ends the run normally (section 8.2).

6.3 Match verdicts and decisions
--------------------------------

An iteration passes when the fail masks of all the results of its match body
OR to zero. Its verdict is formed when the result of its iteration end (the
last vector of its ENDMATCH line) arrives, in cycle r. The instance then
waits for a decision from cycle r + 1, and STATUS.MATCH_WAIT is set. In sync
mode, ``verdict_ready_o`` is high from cycle r + 1 with the iteration's pass
bit on ``verdict_pass_o``, and both hold until the decision is taken.

The decision is taken in the first cycle d at or after r + 1 in which the
instance waits and, in sync mode, ``decision_valid_i`` is high. Its pass bit
is ``decision_pass_i`` in sync mode and the instance's own verdict in local
mode, so in local mode d = r + 1. ``verdict_ready_o`` is low from cycle d + 1
until the next verdict, and ``decision_valid_i`` in a cycle without a waiting
verdict is ignored.

The fetch unit writes the ENDMATCH line into the line queue and fetches
nothing more until the decision. A pass, or the last iteration, continues at
the line after ENDMATCH and closes the match loop. A fail with iterations left
continues at the body start. The first vector of that line is loaded into the
output register in the first cycle at or after d + 3 in which the register is
free and the tracker is not full, so with the port ready it is valid at the
port in cycle d + 4. Pads fill the cycles before it (section 5.3).

A match loop whose last iteration gets a failing decision ends with a match
timeout. It counts as one failing vector and is captured with kind 1, the
address of the ENDMATCH line, the vector number of the last iteration end and
the fail mask of that iteration (section 7.2). ERR_INFO records code 4 when it
is the first error of the run. The run goes on at the line after ENDMATCH.

The waiting verdict is cleared on START and whenever a run ends. In sync
mode, an instance whose run ends, normally, by an error or by ABORT, becomes
neutral (section 3.2) from the cycle its STATUS.RUNNING falls, so the others
decide without it.

6.4 Stop on fail
----------------

With CONFIG.STOP_ON_FAIL set, the instance requests a stop from cycle f + 1 for
a failing vector whose result arrives in cycle f, and from cycle d + 1 for a
match timeout decided in cycle d (section 7.1). In sync mode ``stop_req_o`` is
high from that cycle until the run ends or the instance takes a stop. The stop
is taken in the first cycle t in which the block is RUNNING, no stop has been
taken in the run, and ``stop_i`` is high in sync mode or the instance's own
request is set in local mode. A stop is also taken in sync mode when only
another instance requested it.

The first vector loaded into the output register in cycle t + 1 or later is
an END pad, and it is the last vector of the run. A vector already in the
register is sent before it. The END pad is loaded in the first cycle at or
after t + 1 in which the register is free and the tracker is not full, so it
is valid at the port in cycle t + 2 when the port took the vector before it.
The rest of the pattern, including the remaining repeats of the current line,
is not sent, fetching ends and the line queue is emptied. STATUS.STOPPED and
IRQ_FLAGS.STOP are set from the cycle after the END pad is loaded, and the run
ends normally after the END pad's result.

When the stop is taken after the vector with END has been loaded, nothing
changes, and STOPPED and IRQ_FLAGS.STOP stay clear. From cycle t + 1 on the
instance takes no match decision and is neutral on the verdict ports. An
iteration whose end result arrives after cycle t forms no verdict, so
MATCH_WAIT stays clear. A stop can be taken in the cycle after the START
access, and the run then sends only the END pad.

7. Fail Capture
===============

7.1 Counts
----------

A failing vector is the passing result of a vector outside every match body
and not a pad, with a nonzero fail mask. Each failing vector adds one to
FAIL_COUNT and one to PIN_FAIL[p] for every pin p set in its fail mask. A
match timeout adds one to FAIL_COUNT and nothing to PIN_FAIL. FAIL_COUNT
saturates at 2^32 - 1 and PIN_FAIL at 65,535. A failing vector of result cycle
f is counted and captured in cycle f + 1, and a match timeout of decision
cycle d in cycle d + 1. The new counts are seen by an access from cycle f + 2
(d + 2). Only pads are in flight between an iteration end and its decision, so
a match timeout never meets a failing vector in one cycle.

7.2 Capture entries
-------------------

Failing vectors and match timeouts are written to the capture memory in the
order they are counted, one 64-bit entry each, from entry 0 on. CAPTURE_COUNT
holds the number of entries written in the run. The entry layout is given in
the following table.

.. list-table:: Capture entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 39:0
     - VECTOR
     - vector number (of the last iteration end for a match timeout)
   * - 51:40
     - LINE
     - line address of the vector (of the ENDMATCH line for a match timeout)
   * - 59:52
     - FAIL
     - fail mask (OR over the last iteration for a match timeout)
   * - 61:60
     - KIND
     - 0 failing vector, 1 match timeout
   * - 63:62
     - reserved
     - zero

7.3 Overflow
------------

A failing vector or match timeout counted when 256 entries are already
written is not written. It still counts, CAPTURE_COUNT stays 256, and
STATUS.OVERFLOW and IRQ_FLAGS.OVERFLOW are set. Entries at or above
CAPTURE_COUNT hold data of earlier runs or undefined data.

8. Run Control
==============

8.1 Start
---------

Software loads the pattern memory while the block is idle, sets START_ADDR,
PAD_SET and CONFIG, and writes CTRL.START. A START access completing in cycle
a clears the error record, the counts, CAPTURE_COUNT and the STATUS flags, and
the block is RUNNING from cycle a + 1. Fetching begins at START_ADDR in cycle
a + 1, and the first vector is valid at the port in cycle a + 4. Results are
taken from cycle a + 1. The sequencer does not wait for the timing generator,
whose input FIFO fills while that block is armed and waiting for its own
start.

8.2 Normal end
--------------

A run ends normally when the result of its END vector or END pad arrives in
cycle r and passes its checks. The tracker is then empty. STATUS.RUNNING is
clear and END_CAUSE reads 1 from cycle r + 2, IRQ_FLAGS.DONE reads as set from
that cycle, and ``irq_o`` can follow in the next cycle. A run stopped on fail
or ended by a pattern error ends this way too.

8.3 Ending at once
------------------

ABORT, a timing generator error and a result sequence error end a run at
once. Let e be the cycle in which the ABORT access completes or the failing
result arrives. Then:

- results from cycle e + 1 on are ignored
- vectors taken at the port in cycles e and e + 1 count in VECTOR_COUNT and
  expect no result
- in cycle e + 1 the output register is cleared, fetching stops, and the line
  queue and the tracker are emptied
- from cycle e + 2, ``vec_valid_o`` is low, the verdict and stop ports are
  neutral, STATUS.RUNNING is clear and END_CAUSE reads 2 for an error or 3
  for ABORT
- an error is shown in ERR_INFO and IRQ_FLAGS from cycle e + 2

ABORT while the block is idle has no effect. Results that arrive while the
block is idle are ignored. Software must also abort the timing generator,
and start both again only after that block is idle, because results of an old
run fail the sequence check of the new one.

8.4 Restart
-----------

START is accepted only while the block is idle, whatever ended the last run.
The output register is empty at every start, because a run that ends
normally has sent its END vector and every other end clears the register,
and START clears it as well.
No vector, verdict or stop request carries from one run into the next. The
pattern memory, START_ADDR, PAD_SET, CONFIG, IRQ_EN, IRQ_FLAGS and the capture
memory keep their contents.

9. Errors
=========

The errors are listed in the following table.

.. list-table:: Errors
   :header-rows: 1

   * - Code
     - Error
     - Cause
     - Detected in
     - Effect
   * - 1
     - pattern
     - 0 to 7 (section 4.3)
     - the fetch decode of the line, reported when the emitter loads its END
       pad
     - the line is not sent, an END pad takes its place, the run ends
       normally after its result
   * - 2
     - result sequence
     - 0 no entry, 1 SEQ, 2 last flag (section 6.2)
     - the result cycle
     - the run ends at once
   * - 3
     - timing generator
     - 0
     - the result cycle
     - the run ends at once
   * - 4
     - match timeout
     - 0
     - the decision cycle
     - captured as a failing vector, the run goes on
   * -
     - capture overflow
     -
     - the cycle a fail is counted
     - STATUS.OVERFLOW and IRQ_FLAGS.OVERFLOW set, counting goes on
   * -
     - access
     -
     - the access phase
     - PSLVERR, nothing changes (section 10.1)

ERR_INFO, ERR_VECTOR_LO and ERR_VECTOR_HI hold the first error of codes 1 to 4
since the last START. Where errors are reported in one cycle, the one with the
lower code is recorded. Every error sets its IRQ_FLAGS bit. The recorded line
and vector number are those of the following table.

.. list-table:: Error record
   :header-rows: 1

   * - Code
     - LINE
     - VECTOR
   * - 1
     - the line with the error
     - the END pad sent in its place
   * - 2, 3
     - the oldest entry's line, 0 when the tracker is empty
     - the number of results taken before the failing one
   * - 4
     - the ENDMATCH line
     - the last iteration end

10. Registers
=============

10.1 Access
-----------

All registers are 32 bits wide at word-aligned byte addresses. Reserved bits
read as zero and ignore writes. ``pstrb_i`` selects the byte lanes written. A
write with no strobe to a mapped, aligned address changes nothing and
completes without error, whatever the register and the state. PPROT is not
checked. Register accesses complete without wait states. Accesses to the
pattern and capture memories complete with wait states, at most 4, and a
testbench must wait for PREADY. A write takes effect in the cycle after its
access phase. A read returns the value in the cycle of its access phase.

The block is running for an access when STATUS.RUNNING is set in the first
cycle of its access phase. An access completes with PSLVERR and changes
nothing in the following cases:

- an address that is not mapped, or ``paddr_i[1:0]`` not zero
- a write with a strobe to a read-only register or to CAPTURE
- a write with a strobe to CONFIG, START_ADDR, PAD_SET or PATTERN while the
  block is running
- a read of PATTERN or CAPTURE while the block is running
- a CTRL write with both command bits set, or with START while the block is
  running

10.2 Register map
-----------------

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
     - 0x50530001
     - block identification
   * - 0x0004
     - CTRL
     - WO
     -
     - commands, write one to act, reads zero
   * - 0x0008
     - CONFIG
     - RW
     - 0x2
     - stop on fail and local mode
   * - 0x000C
     - START_ADDR
     - RW
     - 0
     - first line of a run
   * - 0x0010
     - PAD_SET
     - RW
     - 0
     - timing set of pads
   * - 0x0014
     - STATUS
     - RO
     - 0
     - run state and flags
   * - 0x0018
     - IRQ_EN
     - RW
     - 0
     - interrupt enables, one per IRQ_FLAGS bit
   * - 0x001C
     - IRQ_FLAGS
     - RW1C
     - 0
     - events and errors
   * - 0x0020
     - ERR_INFO
     - RO
     - 0
     - first error since the last START
   * - 0x0024
     - ERR_VECTOR_LO
     - RO
     - 0
     - its vector number, bits 31:0
   * - 0x0028
     - ERR_VECTOR_HI
     - RO
     - 0
     - its vector number, bits 39:32
   * - 0x002C
     - VECTOR_COUNT_LO
     - RO
     - 0
     - vectors taken in the run, bits 31:0
   * - 0x0030
     - VECTOR_COUNT_HI
     - RO
     - 0
     - bits 39:32, as latched by the last VECTOR_COUNT_LO read
   * - 0x0034
     - RESULT_COUNT_LO
     - RO
     - 0
     - results taken in the run, bits 31:0
   * - 0x0038
     - RESULT_COUNT_HI
     - RO
     - 0
     - bits 39:32, as latched by the last RESULT_COUNT_LO read
   * - 0x003C
     - FAIL_COUNT
     - RO
     - 0
     - failing vectors and match timeouts, saturating
   * - 0x0040
     - CAPTURE_COUNT
     - RO
     - 0
     - capture entries written, 0 to 256
   * - 0x0060 + 4·p
     - PIN_FAIL[p]
     - RO
     - 0
     - failing vectors of pin p, saturating
   * - 0x4000 + 8·e + 4·h
     - CAPTURE[e]
     - RO
     - undefined
     - capture entry e = 0 to 255, half h, only while idle
   * - 0x8000 + 8·l + 4·h
     - PATTERN[l]
     - RW
     - undefined
     - program line l = 0 to 4,095, half h, only while idle

Addresses 0x0044 to 0x005C, 0x0080 to 0x3FFC and 0x4800 to 0x7FFC are not
mapped. Half 0 of a CAPTURE or PATTERN address holds bits 31:0 and half 1
bits 63:32. The register fields are listed in the following table.

.. list-table:: Register fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - CTRL
     - 0
     - START, start a run (section 8.1)
   * - CTRL
     - 1
     - ABORT, end the run at once (section 8.3)
   * - CONFIG
     - 0
     - STOP_ON_FAIL, request a stop at the first failing vector
   * - CONFIG
     - 1
     - LOCAL, local mode (1) or sync mode (0)
   * - START_ADDR
     - 11:0
     - line address
   * - PAD_SET
     - 5:0
     - timing set
   * - STATUS
     - 0
     - RUNNING
   * - STATUS
     - 1
     - MATCH_WAIT, a match verdict waits for its decision
   * - STATUS
     - 2
     - END_SENT, the vector with END has been taken
   * - STATUS
     - 3
     - STOPPED, a stop replaced the rest of the pattern by an END pad
   * - STATUS
     - 5:4
     - END_CAUSE of the last run: 0 none or running, 1 END, 2 error,
       3 ABORT
   * - STATUS
     - 8
     - OVERFLOW, the capture memory overflowed
   * - STATUS
     - 9
     - WRAP, the vector number wrapped
   * - IRQ_FLAGS
     - 0
     - DONE, a run ended normally
   * - IRQ_FLAGS
     - 1
     - PATTERN, pattern error
   * - IRQ_FLAGS
     - 2
     - SEQUENCE, result sequence error
   * - IRQ_FLAGS
     - 3
     - TG_ERROR, timing generator error
   * - IRQ_FLAGS
     - 4
     - MATCH_TIMEOUT, a match loop ended without a match
   * - IRQ_FLAGS
     - 5
     - OVERFLOW, the capture memory overflowed
   * - IRQ_FLAGS
     - 6
     - STOP, a run was stopped on fail
   * - ERR_INFO
     - 3:0
     - CODE (section 9), 0 when no error was recorded
   * - ERR_INFO
     - 7:4
     - CAUSE (sections 4.3 and 6.2)
   * - ERR_INFO
     - 27:16
     - LINE
   * - ERR_VECTOR_HI, VECTOR_COUNT_HI, RESULT_COUNT_HI
     - 7:0
     - bits 39:32
   * - CAPTURE_COUNT
     - 8:0
     - entries written
   * - PIN_FAIL[p]
     - 15:0
     - count

STATUS flags other than RUNNING and MATCH_WAIT, the error record and every
count are cleared by START and keep their values after the run. A read of
VECTOR_COUNT_LO or RESULT_COUNT_LO latches bits 39:32 of the same count, and
the HI register returns the latched value, so a LO read followed by a HI read
gives one consistent 40-bit value. START clears the latched bits as well.
RESULT_COUNT counts every result taken (section 6.2), the one that fails a
check included. ``irq_o`` is high in the cycle after a bit of IRQ_FLAGS and its
enable are both set, until the cycle after no such pair is left.

10.3 Memory access
------------------

A PATTERN write replaces the bytes of one half line selected by ``pstrb_i``.
The block reads the 256-bit word that holds the line, merges the bytes and
writes the word back, so the other three lines of the word are unchanged. A
PATTERN read returns one half of the line, and a CAPTURE read one half of the
entry. Bit 30 of a line is stored and read back as written, and ignored when
the line is sent.

11. Cycle Rules
===============

The cycle rules that a testbench checks are listed in the following table,
with the port ready and the tracker below 63 entries unless stated.

.. list-table:: Cycle rules
   :header-rows: 1

   * - Event, cycle
     - Rule
   * - START access, a
     - RUNNING from a + 1, first vector valid at the port in a + 4
   * - first vector to END
     - ``vec_valid_o`` high in every cycle (section 5.5)
   * - iteration-end result, r
     - MATCH_WAIT and, in sync mode, ``verdict_ready_o`` from r + 1
   * - decision, d
     - ``verdict_ready_o`` low from d + 1, pads valid through d + 3, the
       chosen line's first vector valid in d + 4
   * - failing result, f
     - counts and capture entry from f + 2, stop request from f + 1 with
       STOP_ON_FAIL
   * - stop taken, t
     - END pad valid in t + 2 when the register is free in t + 1, verdict
       ports neutral from t + 1
   * - END result, r
     - RUNNING clear and DONE set from r + 2
   * - ABORT access or failing check, e
     - ``vec_valid_o`` low and RUNNING clear from e + 2

From a match or stop decision to the first vector after it, the latency is at
most 4 clocks. With a stalled port, the vector after a decision or the END pad
after a stop waits in the emitter until the output register is free, and the
vector in the register is sent first.

12. Concurrent Requests
=======================

Requests that meet on one resource resolve as listed in the following table.

.. list-table:: Outcomes
   :header-rows: 1

   * - Case
     - Outcome
   * - result in the cycle of the START access
     - ignored, results are taken from the next cycle
   * - result in the cycle after START with no vector sent yet
     - result sequence error, cause 0, at vector 0, and RESULT_COUNT is 1
   * - result in the cycle in which its vector is taken
     - paired with the oldest entry taken before that cycle, so a result
       sequence error when there is none
   * - result in the cycle after the END result
     - ignored, the run has ended
   * - END result in the cycle of an ABORT access, or earlier
     - the run ends normally and the ABORT has no effect
   * - END result in the cycle after an ABORT access
     - ignored, the run ends by ABORT
   * - failing check in the cycle of an ABORT access
     - the error is recorded and END_CAUSE is 2
   * - several errors reported in one cycle
     - the lowest code is recorded, every IRQ_FLAGS bit is set, the run ends
       once
   * - decision and stop taken in one cycle
     - the stop wins, the decision is not taken and no match timeout is
       recorded
   * - stop in the cycle after the START access
     - taken, the run sends only the END pad
   * - stop after the vector with END has been loaded
     - no effect
   * - stop and a pattern error line at the head of the queue
     - the stop's END pad is sent, no pattern error is recorded
   * - decision input with no verdict waiting, stop input while idle
     - ignored
   * - APB write to a count or any read-only register in the cycle it
       changes
     - PSLVERR, the register changes as if no write was made
   * - APB read of a count in the cycle it changes
     - returns the value before the change
   * - IRQ_FLAGS clear in the cycle its event sets it
     - the bit stays set
   * - START, CONFIG, START_ADDR, PAD_SET or memory access while running
     - PSLVERR, nothing changes
   * - tracker full when a decision or stop is taken
     - the vector after it waits until the tracker has room

13. Unit Interfaces
===================

The block is built from five units. The signals between them and their
timing are listed in the following table, where a registered signal changes
only at a clock edge.

.. list-table:: Unit interfaces
   :header-rows: 1

   * - Signal
     - From, to
     - Timing
   * - ``ctrl`` (running, start, flush)
     - regs to every unit
     - START access in a gives start in a + 1 and running from a + 1. An
       ABORT access or a failing check in e gives flush in e + 1 and running
       low from e + 2. A normal end gives running low in the cycle after
       ``run_done``.
   * - ``cfg`` (START_ADDR, PAD_SET, STOP_ON_FAIL, LOCAL)
     - regs to fetch, emitter and tracker
     - stable while running
   * - ``pm_req``, ``pm_ready``, ``pm_rdata``
     - regs and fetch
     - request held until ready, only while idle
   * - ``lq_valid``, ``lq_entry``, ``lq_pop``
     - fetch and emitter
     - queue head read from flops, pop removes it at the end of the cycle,
       lines pushed in cycle c are at the head from c + 1
   * - ``track_push``
     - emitter to tracker
     - entry of the vector taken in this cycle
   * - ``track_full``
     - tracker to emitter
     - registered level, 63 or 64 entries held
   * - ``decision``
     - tracker to fetch
     - registered pulse in d + 1 for a decision taken in d
   * - ``stop_take``
     - tracker to fetch and emitter
     - registered pulse in t + 1 for a stop taken in t
   * - ``fail``
     - tracker to capture
     - registered, in f + 1 for a failing result in f and in d + 1 for a
       match timeout decided in d
   * - ``pattern_err``, ``result_err``, ``timeout_err``
     - emitter and tracker to regs
     - registered pulses, the cycle after the END pad is loaded, the failing
       result arrives or the decision is taken
   * - ``run_done``
     - tracker to regs
     - registered pulse in r + 1 for the END result in r
   * - counts and flags
     - emitter, tracker and capture to regs
     - registered, cleared by start
   * - ``stopped_set``, ``overflow_set``
     - emitter and capture to regs
     - pulses in the cycle before STOPPED and OVERFLOW rise, so each IRQ_FLAGS
       bit rises with its STATUS bit

The 4-clock latency after a decision is the decision register in the
tracker, the pattern memory read, the line queue write and the emitter's
output register, one clock each. The fetch loop from the memory output
through the segment decode and the next-address choice back to the memory
address is the block's one single-cycle loop. The pattern memory is four
``fakeram7_256x256`` macros and the capture memory two ``fakeram7_256x32``
macros, each behind the single-port RAM wrapper.
