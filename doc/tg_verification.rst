==================================================
Tynset-TMU Timing Generator Verification Plan
==================================================

1. Method
=========

The timing generator is verified at its top, ``tmu_tg_top``, against one
transaction-level reference model written in Python from the Tynset-TMU
Timing Generator Interface Specification alone, without reference to the
RTL. A case file describes the stimulus of a run: APB transactions, vectors,
starts, resets, path skews, device waveforms and the faults that the macro
model injects. The SystemVerilog testbench runs the case on two instances of
the block and writes a log of everything seen at their ports. The checker
feeds the model with the case and with the stimulus as it was applied, and
compares every DUT output in the log with the prediction, exactly and cycle
by cycle.

Expected values come only from the model. Where the specification leaves a
point open, the reading taken is listed in section 5, and the specification
decides any disagreement between model and RTL.

2. Reference Model
==================

2.1 Files
---------

The model and its tools are in ``dv/tg/model``, as listed in the following
table. They need Python 3 and its standard library only.

.. list-table:: Model files
   :header-rows: 1

   * - File
     - Content
   * - ``tg_case.py``
     - readers of case and log files, writer of case files
   * - ``tg_model.py``
     - cycle-accurate model of one instance
   * - ``check.py``
     - comparison of a log with the model
   * - ``selftest.py``
     - self-tests of the model and the checker

2.2 Structure
-------------

One model object stands for one instance. Two instances are two objects fed
the same start cycles and their own APB, vector, reset and return stimulus.
The model steps through every cycle of the log. In each cycle it reads the
state held during that cycle and schedules every change for a later cycle,
so the order in which the units act within a cycle does not matter. Event
fire cycles, return due cycles, result cycles and state changes are kept in
tables keyed by cycle.

The model takes from the log what the environment did: the completion cycle,
address and write data of every APB access, the ``start`` cycles, the ``rst``
changes and the returns presented by the macro model. From these it
predicts the DUT outputs listed in the following table.

.. list-table:: Predicted outputs
   :header-rows: 1

   * - Output
     - Rule
   * - take cycles
     - ``vec_ready_o`` high in cycle c in ARMED or RUNNING, with LEVEL below 16
       and END_TAKEN clear in that cycle
   * - ``ev`` lines
     - fire cycle, vernier code and action of every event taken by its
       queue, the driver-off events after an abort and at the start of a
       calibration
   * - ``ref`` lines
     - reference rise and fall of every calibration vector of the compare
       phases when REF_ENABLE is set
   * - ``res`` lines
     - result word, last flag and cycle R_v of every issued vector, and the
       error result of an aborted run
   * - ``trig`` lines
     - the cycle floor(t0) of every vector with TRIG issued in a run, except
       a cycle after the abort cycle or in reset
   * - ``fix`` and ``irq`` lines
     - value in cycle 0 and every change
   * - ``apb`` lines
     - PSLVERR, PRDATA of reads, and the completion cycle of register
       accesses

The vector source is modelled from the case. Vector k is offered from the
first cycle at or after its case cycle that follows the take of vector k - 1,
and is taken in the first cycle in which the predicted ready is high. After a
first difference the model keeps its own take cycles, so later differences
follow from the first one.

2.3 Reset
---------

An ``rst`` line gives the level of ``rst_ni`` from its cycle on. Every state
of the model returns to reset in a cycle with ``rst_ni`` low. After a rise in
cycle r the synchronized reset holds the block through cycle r + 2, the first
state change is taken at edge r + 3, and PREADY is first high in cycle r + 3.
Cycles before the first ``rst`` line count as reset. The timing memories keep
their contents through a reset.

2.4 Calibration
---------------

The model runs the search of every pin on the sample returns found in the
log. It counts the high comparator bits of the returns due for the sample
vectors of a step, takes the decision in the decision cycle of that step and
places the next step's strobe at the new search time. The deskew values
written, CAL_STATUS, the calibration errors and the drive-phase events of
each pin all follow from these decisions. The model does not compute what
the fixture shows the comparators, because that is the testbench's macro
model. It checks only that every due return arrived and that no other
return did.

2.5 Unpredictable Cases
-----------------------

The model stops with an error, and the check fails, when a case makes an
output undefined by the specification: a vector that uses a timing memory
word that was never written, or a change of a calibration register while a
calibration is armed or running. A read of a timing memory word compares
only the bytes that have been written.

3. Testbench
============

The testbench ``tb_tg_top`` in ``dv/tg/tb`` drives two instances of
``tmu_tg_top`` on one clock from a case file. It holds per instance an APB4
master, a vector source, a reset driver and a model of the timing macro, the
pin electronics, the fixture and the device, and writes the log of section 4.
``dv/tg/run_cases.py`` builds it with Verilator, runs each case and calls
the checker.

3.1 Testbench Details
---------------------

One loop in ``tb_tg_top`` calls the models of both instances at fixed
offsets within every clock period, so the order of all testbench actions and
of the log lines is deterministic. The testbench is built by Verilator with
``--timing``, a time precision of 1 fs, random initial state and assertions
enabled. Its files are listed in the following table.

.. list-table:: Testbench files
   :header-rows: 1

   * - File
     - Content
   * - ``dv/tg/tb/tb_tg_top.sv``
     - clock, instances, ``start_i``, cycle loop, watchdog
   * - ``dv/tg/tb/tb_tg_pkg.sv``
     - case reader, log writer, jitter stream, waveform lists
   * - ``dv/tg/tb/tb_tg_reset.sv``
     - reset driver of one instance
   * - ``dv/tg/tb/tb_tg_apb.sv``
     - APB4 master of one instance
   * - ``dv/tg/tb/tb_tg_source.sv``
     - vector source of one instance
   * - ``dv/tg/tb/tb_tg_macro.sv``
     - verniers, drivers, device, fixture and comparators of one instance
   * - ``dv/tg/tb/tb_tg_monitor.sv``
     - result, trigger, fixture and interrupt log of one instance
   * - ``dv/tg/tb/tb_tg.f``
     - file list of the testbench
   * - ``dv/tg/run_cases.py``
     - builds, runs and checks the cases
   * - ``dv/tg/targets.py``
     - figures of the three target runs
   * - ``dv/tg/tg.mk``
     - the ``test-tg`` and ``target-tg-*`` make targets
   * - ``dv/tg/known_issues.txt``
     - cases known to fail, a name and a reason each

Rising edge n of ``clk_i`` is placed at T/2 + n·T in simulation time. The
actions within cycle n are listed in the following table.

.. list-table:: Actions within one cycle
   :header-rows: 1

   * - Offset from edge n
     - Action
   * - 0
     - rising edge of ``clk_i``
   * - T/8
     - ``rst_ni``, ``start_i``, APB phase, vector offer and ``return_i`` of
       cycle n driven
   * - 7T/8
     - APB completion, vector take, events, results, ``trig_o``,
       ``fixture_o`` and ``irq_o`` of cycle n sampled

Both ``rst_ni`` inputs are high at time 0 and low from 1 fs, so the
asynchronous reset sees a falling edge whatever the random initial state.
A flop whose reset net started low saw no such edge and is cleared only by
edge 0, so assertions are checked from cycle 0 on. A ``reset`` line holds
``rst_ni`` low for its cycles and merges with a reset in progress. The log lists the inputs of a cycle first, then for each
instance in turn its APB completion, take, events with their ``edge`` lines,
results, trigger pulse, fixture route and interrupt.

The run ends after the cycle of the case's ``cycles`` line. An APB transfer
of the case that has not completed by then gives a ``fail`` line of the
watchdog, so a design that hangs fails within the simulated cycles and not
by a wall-clock time-out. Vectors that were never taken are not a failure,
because vectors offered after the END vector stay with the source.

3.2 Timing Macro Model
----------------------

The device plane is computed from cycle numbers, not from simulation time.
The term k·T/256 of an edge time is rounded to the nearest femtosecond. Every
edge, the reference channel included, takes its own draw of Gaussian jitter
from one splitmix64 stream seeded by the case and drawn in log order. Each
pin keeps time-ordered lists of its driver edges and its device waveform,
each instance a list of its fixture routes, and both instances share one list
for the reference line. An edge at the same time as an earlier one is applied
after it. A drive edge sets the driver on at its level, and a driver-off edge
sets it off. Action 3 on a drive channel is taken as driver off.

The route is the value of ``fixture_o`` in cycle c, applied from c·T + D on
so that it switches with the same delay as the events. The level that the
comparators of a pin see is given in the following table.

.. list-table:: Comparator input by fixture route
   :header-rows: 1

   * - Route
     - Driver on
     - Driver off
   * - 0, normal
     - driver level
     - device waveform
   * - 1, reference fan-out
     - reference line
     - reference line
   * - 2, loopback
     - driver level
     - mid (termination)
   * - 3
     - mid
     - mid

The reference line is low before its first edge. A strobe (action 0 on C0 or
C1) samples the level at its device time, jitter included. A window closing
(action 2 on C1) samples it at its own time and sets glitch when the level
changes at any change point of the pin's lists after the opening, up to and
including the closing. A closing is paired with the latest opening of its pin
at or before it in device time, and older openings are dropped, so an opening
left over from an aborted run is never paired. A closing placed before every
remaining opening takes the oldest one and reports no glitch.

A return is computed in its presentation cycle f + 8, when every edge that
can precede the sampled time has fired as long as the skews stay within about
3 T. A ``spurious`` line replaces the bits of a real return due in the same
slot and cycle. The macro model does not see the reset of the design, so
driver states and returns in flight are kept through it.

3.3 Running the Cases
---------------------

``make test-tg`` runs ``dv/tg/run_cases.py`` on every case in
``dv/tg/tests/cases``, or on the names in ``TG_CASES``, with ``TG_JOBS``
simulations in parallel (4 by default). The runner builds one simulator from
``rtl/tg.f`` and ``dv/tg/tb/tb_tg.f`` into ``build/tg/sim`` with two compile
jobs and writes each case's log, simulator output and checker output to
``build/tg/cases``. The seed of the random initial state comes from ``SEED``.

A case passes when the simulator exits normally with no assertion failure,
the log has no ``fail`` line and ends with ``end``, and the checker exits
with 0. A failed build, a missing log or checker, a checker exit status of 1
or 2 and a wall-clock time-out of 600 s are failures. A case listed in
``dv/tg/known_issues.txt`` that fails is reported as XFAIL and one that
passes as XPASS. The last line gives the number of passed and failed cases,
where XPASS counts as passed and XFAIL as neither, and the runner exits with
1 when any case failed.

3.4 Target Runs
---------------

Each target run simulates its cases through the runner and passes each log to
``dv/tg/targets.py``, which prints one ``TARGET`` line with the figure and
PASS or FAIL. The target fails when either the run or the figure fails. The
targets are listed in the following table.

.. list-table:: Target runs
   :header-rows: 1

   * - Make target
     - Case (variable)
     - Figure and limit
   * - ``target-tg-rate``
     - ``tg_rate`` (``TG_RATE_CASE``)
     - results per clock from the first to the last result, exactly 1, with
       one result per vector taken, SEQ in order, the last flag on the last
       result only and no error result
   * - ``target-tg-events``
     - ``tg_events`` (``TG_EVENTS_CASE``)
     - the checker's verdict and the number of ``ev`` and ``ref`` lines it
       compared, bit-exact required
   * - ``target-tg-cal``
     - ``tg_cal_target_1`` to ``tg_cal_target_3``, three seeds of skew and
       jitter (``TG_CAL_CASES``)
     - spread of the edge times after calibration, at most 2.5 vernier steps
       (27.1 ps), and calibration time, at most 65,536 clocks

The calibration time runs from the start cycle (``start`` line or accepted
CTRL START write) to the cycle in which ``fixture_o`` returns to 0. The
spread is taken over the ``edge`` times of every drive edge, strobe and
window closing of the calibrated instances after the last calibration.
Window openings and reference edges are left out. The case must program all
of these edges to the same fraction of T, because the residuals are taken
modulo T around the circular mean of (time - D) mod T. Every one of the 48
channels of each calibrated instance must appear.

3.5 Unit Test of the Pin Slice
------------------------------

The pin slice is the one unit with a testbench of its own (``make
test-tg-pin``, ``dv/tg/unit/pin``). Its expected events come from an
independent implementation in the testbench, written from the specification
in unwrapped absolute time while the cycle counter fed to the design wraps
past 2^20. It drives random timing sets, codes, formats, compare modes and
deskews at P = T and longer periods, all six calibration phases, table reads
and writes with random strobes and a reset in mid-run, checks every event and
every outcome of returns fed back after 8 cycles, and provokes the order,
queue-full and window errors and missing and unexpected returns. One event
queue is also tested alone, because inside the pin slice its past check can
never fail.

4. Case and Log Files
=====================

4.1 Conventions
---------------

Both files are text with whitespace-separated fields, one item per line. A
``#`` starts a comment. Numbers are decimal unless written ``0x``, and the
log fields marked hexadecimal below are read as hexadecimal with or without
``0x``. Cycle c counts rising edges of ``clk_i`` from the start of
simulation and is the interval after edge c. An input applied for cycle c is
set up before edge c + 1, and an output in cycle c is the value driven during
cycle c. Instances are numbered 0 and 1, pins 0 to 7 and channels 0 to 5 (E0
to E3, C0, C1).

4.2 Case File
-------------

Case files are ``dv/tg/tests/cases/NAME.case``. Their lines are listed in the
following table. Every case starts with both instances in reset for cycles 0
to 3.

.. list-table:: Case file lines
   :header-rows: 1

   * - Line
     - Meaning
   * - ``cycles N``
     - the testbench ends after cycle N
   * - ``seed S``
     - seed of the macro model's jitter
   * - ``jitter FS``
     - RMS jitter of every edge in fs, 0 for none
   * - ``skew I P C FS``
     - signed path skew of instance I, pin P, channel C in fs (default 0)
   * - ``device I P FS LEVEL``
     - the device drives pin P of instance I to LEVEL (0 low, 1 high, 2 mid)
       from device-plane time FS on, in time order, mid before the first
   * - ``reset I C N``
     - ``rst_ni`` of instance I low from cycle C for N cycles
   * - ``apb I C W ADDR DATA STRB``
     - APB write of instance I, set up in the first cycle at or after C that
       follows the completion of the previous transaction of I
   * - ``apb I C R ADDR``
     - APB read, likewise
   * - ``vec I C WORD``
     - vector word offered by the source of instance I from the first cycle
       at or after C that follows the take of the previous vector
   * - ``start C``
     - ``start_i`` high in cycle C
   * - ``drop I P L C``
     - the macro model withholds the return of instance I, pin P, lane L due
       in cycle C
   * - ``spurious I P L C H LO G``
     - the macro model presents an extra return in cycle C with the bits H,
       LO and G

4.3 Log File
------------

The testbench writes one log line per item as listed in the following table.
The ``apb``, ``take``, ``start``, ``rst`` and ``ret`` lines are stimulus as
applied. The others are DUT outputs, except ``edge`` and ``fail``, which
report on the testbench itself.

.. list-table:: Log file lines
   :header-rows: 1

   * - Line
     - Meaning
   * - ``apb I C W|R ADDR WDATA STRB RDATA ERR``
     - an access of instance I whose access phase had PREADY high in cycle C,
       with ADDR, WDATA and RDATA hexadecimal
   * - ``take I C WORD``
     - a vector taken in cycle C, WORD hexadecimal
   * - ``start C``
     - ``start_i`` high in cycle C
   * - ``rst I C V``
     - ``rst_ni`` of instance I at V from cycle C on
   * - ``ret I C P L H LO G``
     - a return presented on pin P, lane L in cycle C
   * - ``ev I C P CH CODE ACT``
     - an event on ``event_o[P][CH]`` in cycle C
   * - ``ref I C CODE ACT``
     - an event on ``ref_event_o`` in cycle C
   * - ``res I C WORD LAST``
     - ``res_valid_o`` high in cycle C, WORD hexadecimal
   * - ``trig I C``
     - ``trig_o`` high in cycle C
   * - ``fix I C V``
     - ``fixture_o`` at V from cycle C, also in cycle 0
   * - ``irq I C V``
     - ``irq_o`` at V from cycle C, also in cycle 0
   * - ``edge I P CH FS``
     - device-plane time without jitter of the edge of an event, in the order
       of the ``ev`` lines of that channel, pin -1 for the reference channel
   * - ``fail TEXT``
     - an error found by the testbench
   * - ``end C``
     - the last simulated cycle

4.4 Macro Model Figures
-----------------------

The macro model follows the Timing Macro Contract of the specification
(section 12) with the figures of the following table. An event of channel c
of pin p in cycle f with code k gives an edge at device time
f·T + k·T/256 + D + skew(p, c) + jitter, where the reference channel has no
skew. Every return is presented 8 cycles after the fire cycle of the event
that completes it.

.. list-table:: Macro model figures
   :header-rows: 1

   * - Figure
     - Value
   * - clock period T
     - 2,777,778 fs
   * - macro delay D
     - 1,000,000 fs
   * - return latency
     - 8 cycles

5. Readings Taken
=================

The specification leaves the points of the following table open or
ambiguous. The model takes the reading given, and a case that depends on one
of them tests that reading.

.. list-table:: Readings of the specification
   :header-rows: 1

   * - Point
     - Reading taken
   * - write with no strobe
     - changes nothing, and completes with PSLVERR only at an unmapped or
       unaligned address
   * - PRDATA of a write or of an access with PSLVERR
     - not defined, not checked
   * - DESKEW read
     - the signed value sign-extended to 32 bits, because the register holds
       a value of -256 to 255 and lists no reserved field. Bits 31:10 of a
       write are ignored
   * - completion of timing memory accesses
     - only the lower bound, the cycle after the setup phase, is checked
   * - vector issue in the abort cycle a
     - no vector is issued from cycle a on, vectors are still taken in cycle a
       and flushed
   * - ERR_VECTOR of an abort
     - VECTOR_COUNT after the issue of cycle e, which is its final value
   * - result that has left, reorder limit
     - a result leaving in cycle i has left when a vector is issued in cycle
       i
   * - window closing not after its opening (code 2 cause 3)
     - reported on channel C1 after the past, order and full checks of C1.
       The closing is not taken, the opening is taken if its own checks pass
   * - CHANNEL of a macro error
     - C0 (4) for lane 0, C1 (5) for lane 1
   * - errors with equal code, pin and channel in one cycle
     - the lower cause is recorded
   * - record and IRQ_FLAGS of an error detected in cycle e
     - shown from cycle e + 2, for every error including calibration errors
   * - IRQ_FLAGS.DONE and CAL_DONE
     - readable from the first IDLE cycle on, and ``irq_o`` rises in the
       cycle after
   * - error detected in the last cycle of a run or calibration
     - recorded with its IRQ_FLAGS bit, no abort, DONE or CAL_DONE as usual
   * - ABORT access in the abort cycle a
     - no effect and no PSLVERR
   * - returns in the start cycle s
     - ignored, as the block is still ARMED or CAL_ARMED
   * - VECTOR_COUNT in a calibration
     - counts calibration vectors, gap vectors included, numbered from 0.
       ERR_VECTOR of a missing return in a calibration is that number
   * - reference events
     - placed in every vector of the compare phases, gap vectors included
   * - fixture route
     - 2 from the issue cycle of the first vector of phase E0, kept through
       DRAINING, 0 from the first IDLE cycle
   * - search ended at step 0
     - CAL_STATUS and the error are taken at the decision of step 0
   * - deskew and CAL_STATUS written by a decision in cycle D
     - readable from cycle D + 1
   * - calibration registers
     - taken at CAL_ARM. A change while CAL_ARMED or CALIBRATING is not
       predicted
   * - END_TAKEN
     - cleared by ARM and by CAL_ARM, kept after the run ends
   * - ABORT in ARMED or CAL_ARMED
     - the driver state of the pins is kept
   * - end of a calibration
     - no driver-off event, the driver state is off
   * - fire cycle comparisons
     - kept as absolute cycles in the model. The order check is made only
       against an event still pending, so a channel left unused for 2^19
       cycles or more takes its next event

6. Checker
==========

``python3 dv/tg/model/check.py CASE LOG`` runs the model for both instances
and compares every predicted output with the log. It prints ``PASS name`` or
``FAIL name`` followed by the number of differences and the first 20 in
cycle order, each with its cycle, instance, kind, expected and seen value.
Its exit status is listed in the following table.

.. list-table:: Checker exit status
   :header-rows: 1

   * - Status
     - Meaning
   * - 0
     - every output matches
   * - 1
     - at least one difference, a ``fail`` line of the testbench, an APB
       transaction of the case without completion, or an applied APB
       transaction that differs from the case
   * - 2
     - the case or log cannot be read (an unparsed line, no ``end`` line, an
       ``end`` before the case's last cycle), or the model cannot predict the
       case (section 2.5)

Trigger pulses are compared by cycle, so a missing, extra or moved pulse is
a difference in every case, including those whose vectors set TRIG only at
random.

The checker also compares every ``edge`` line with the time computed from
its own ``ev`` or ``ref`` line and the case skew, to within 1 fs, which
checks the macro model's timing.

7. Self-Tests
=============

``python3 dv/tg/model/selftest.py`` runs the self-tests of the following
table and exits with status 1 if any fails. They check the model against
values worked out by hand from the specification.

.. list-table:: Self-tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_rounding``
     - rounding to the vernier step, ties up, carry into the next cycle
   * - ``test_issue_rule``
     - issue cycles at P = T and P = 1.1 T
   * - ``test_results_rule``
     - result cycle rule of the reorder buffer
   * - ``test_queue``
     - past, order and full checks
   * - ``test_lead_and_issue``
     - first issue in cycle s + 1, events at t0 + offset, deskew -0.3 T at
       P = 1.1 T without a timing error
   * - ``test_order_error``
     - two events of one channel in one cycle at P = 1.5 T, error record,
       driver-off events and error result of the abort
   * - ``test_underrun_and_drain``
     - underrun at s + 1, STATE through DRAINING to IDLE
   * - ``test_result_cycles``
     - result f + 11, a vector without compares behind it, fail and
       compared masks
   * - ``test_window_and_glitch``
     - window events and the glitch rule
   * - ``test_trigger``
     - trigger pulses at P = 1.5 T, at 2 T - 2^-16 T where t0 is truncated
       and not rounded, and cut by an ABORT at P = T
   * - ``test_reset``
     - PREADY from the third edge after the release, a reset in mid-run,
       timing memory kept
   * - ``test_search``
     - search on synthetic samples, found, not found, falling edge of E3
   * - ``test_calibration``
     - a whole calibration with a synthetic fixture, fixture route, deskew
       values, CAL_STATUS, reference events
   * - ``test_round_trip``
     - case writer and readers, a passing log, a failing log, a log without
       an end line and one with an unparsed line

8. Cases
========

The cases are in ``dv/tg/tests/cases``. Every case except ``smoke``, the
stress cases of section 8.1 and the probe cases of section 8.2 is written by
``dv/tg/tests/gen_cases.py`` from fixed seeds and committed with it, and
``gen_cases.py --check`` fails when a committed file differs from the
generator's output. A case holds stimulus only.

The generator keeps its own copy of the time rules of the specification
(start times, rounding, queue and reorder limits) and of the search of
section 11.3. It uses them only to shape the stimulus. Random programs are
kept free of unintended timing errors, each error case is checked to hit the
error it names first, each calibration case to end its searches as named
without jitter, and device transitions are placed more than 3 ns from every
strobe and window that samples them. Cases that only need fixed device levels
set them at time 0. A timed stimulus (``start_i``, an ABORT in a chosen
cycle, a withheld return) is placed after an upper bound of the APB traffic
ahead of it, 2 cycles for a register access and 6 for a timing memory access.

The cases are listed in the following table with what each covers. Section
numbers refer to the Timing Generator Interface Specification.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Covers
   * - ``smoke``
     - arm, five vectors on pins 0 to 3, software start, CL, CH and CM
       against a device held high
   * - ``tg_smoke_formats``
     - NRZ, RZ, RO and SBC with drive 0 and 1, mixed formats in one set, MASK
       after drive vectors places the driver-off edge on E3 (section 5.3)
   * - ``tg_smoke_strobe``
     - edge strobes with CL, CH and CM passing and failing, device levels
       changing between vectors (sections 5.4, 12)
   * - ``tg_smoke_window``
     - window compares passing, failing on level and failing on a glitch placed
       in the middle of the window (sections 5.4, 12)
   * - ``tg_mask_keep``
     - MASK and KEEP with the driver on and off, the reserved code 7 (sections
       5.2, 5.3)
   * - ``tg_set_switch``
     - 16 timing sets at P = T, the set changing on every vector (sections 4.3,
       8.2)
   * - ``tg_random_1``, ``tg_random_2``
     - random programs over all 64 sets on both instances, random periods from
       T to 6 T with fractions, offsets below P, random deskews (sections 4, 5,
       8)
   * - ``tg_random_pt_1``, ``tg_random_pt_2``
     - as above with every period T (sections 4, 5, 8)
   * - ``tg_period_extremes``
     - P = T, periods with rounding ties (T + 2^-9 T, T + 2^-16 T), the largest
       period on the END vector (sections 4.1, 4.2)
   * - ``tg_period_wrap``
     - seventeen vectors at the largest period, so start and fire cycles pass
       2^20, then shorter vectors (sections 4.1, 4.2)
   * - ``tg_offset_max``
     - every offset one step below P at P = T, 3.5 T and just above 1.5 T
       (sections 4.1, 8.2)
   * - ``tg_deskew_extremes``
     - deskew -256 on every channel of instance 0 and +255 on every channel of
       instance 1 (sections 4.2, 8.2)
   * - ``tg_underrun``
     - the source stops at P = T, and at P = 4 T one vector arrives just in
       time and the next one cycle late (sections 7.2, 10)
   * - ``tg_underrun_first``
     - a start with an empty FIFO, a first vector taken one cycle too late, a
       run of one END vector and a first vector taken just in time (section
       7.2)
   * - ``tg_abort``
     - ABORT with strobe returns in flight, reads and a refused table write
       while DRAINING, then a second run (section 10.2)
   * - ``tg_table_busy``
     - table writes and a timing read refused in ARMED, RUNNING and CAL_ARMED,
       tables read back unchanged (section 6.1)
   * - ``tg_reset_midrun``
     - reset of instance 0 in mid-run while instance 1 runs on, reset of
       instance 1 while ARMED, an access in the first cycle after each reset,
       runs on the kept timing memories (section 2)
   * - ``tg_reset_calibration``
     - reset in the middle of a calibration, ABORT in CAL_ARMED in the cycle
       of ``start_i``, reset while DRAINING, an access in the first cycle
       after each reset (sections 2, 13)
   * - ``tg_registers``
     - unmapped and unaligned addresses, read-only registers, range checks of
       PERIOD, DESKEW and the calibration registers, CAL_ARM preconditions,
       refused commands, byte strobes (sections 6, 7.1, 11.1)
   * - ``tg_registers_reserved``
     - writes with reserved bits set above a range-checked field (CAL_PERIOD,
       CAL_SAMPLES, DESKEW) (section 6.1)
   * - ``tg_irq``
     - interrupt from DONE and from an abort, enables, write-one-to-clear
       (section 6.2)
   * - ``tg_irq_race``
     - a write clearing IRQ_FLAGS.DONE that takes effect in the cycle DONE is
       set, and one a cycle later (section 13)
   * - ``tg_start_both``
     - START write in the cycle of ``start_i``, ABORT in ARMED in the cycle of
       ``start_i``, START refused in IDLE (sections 7.1, 13)
   * - ``tg_two_instances``
     - two instances with different programs started together by ``start_i``
       (section 7.1)
   * - ``tg_review_1``
     - C0 and C1 deskews of +102 and -102 steps with a window from 0.30 T to
       0.80 T at P = T, and a strobe whose return meets a window closing of the
       next vector on the other lane (sections 5.4, 9.1)
   * - ``tg_review_2``
     - P = 1.1 T, E0 offset 0 and deskew -0.30 T, so a late issue meets an
       early edge (section 4.3)
   * - ``tg_review_5``
     - ABORT with window compares in flight at P = T, ARM refused while
       DRAINING and then accepted, ``start_i`` ignored in the drain (section
       10.2)
   * - ``tg_review_6``
     - the largest period followed by shorter ones (sections 4.1, 4.3)
   * - ``tg_review_8``
     - vectors offered past the END vector, tables rewritten before the next
       arm (section 7.2)
   * - ``tg_err_order``
     - P = 1.5 T with E1 offsets 1.4 T and 0 on consecutive vectors (section
       8.2)
   * - ``tg_err_multi``
     - an order error and a window error in one entry cycle on two pins
       (sections 10.1, 13)
   * - ``tg_err_full``
     - E1 offset 10 T at P = T, a fifth event pending on one channel (section
       8.2)
   * - ``tg_err_window``
     - window closing equal to its opening, and a closing below the opening
       that deskew moves after it at the port (sections 5.4, 10)
   * - ``tg_err_rob``
     - a strobe 40 T after its vector followed by vectors without compares
       (section 9.2)
   * - ``tg_err_macro_missing``
     - a due strobe return withheld on lane 0 (sections 9.1, 10)
   * - ``tg_err_macro_window``
     - a due window return withheld on lane 1 (sections 9.1, 10)
   * - ``tg_err_macro_spurious``
     - a return on a lane with none due, and returns before the start (sections
       9.1, 10)
   * - ``tg_err_after_last``
     - a spurious return after the last result has left while a drive edge is
       still pending (section 13)
   * - ``tg_err_abort_same_cycle``
     - an ABORT access phase in the cycle an underrun is detected (section 13)
   * - ``tg_cal_found``
     - skews over ±1.5 ns, 2 ps RMS jitter, 64 samples, CAL_PERIOD 12, every
       channel found (section 11)
   * - ``tg_cal_not_found``
     - C1 and drive skews of ±6 ns, outside the search window (section 11.3)
   * - ``tg_cal_no_reference``
     - REF_ENABLE clear, every compare search not found and every drive search
       not run (section 11.3)
   * - ``tg_cal_range``
     - skews of ±3.3 ns on C1, E1 and E3, found past the deskew range (section
       11.3)
   * - ``tg_cal_c0_fail``
     - C0 not found on one pin and out of range on another, their drive
       searches not run (section 11.3)
   * - ``tg_cal_jitter_edge``
     - every skew 0.3 ps beside a step boundary, 2 ps RMS jitter (section 11.3)
   * - ``tg_cal_two_instances``
     - two instances calibrated together, the reference driven by instance 0
       only, started by ``start_i`` (section 11.1)
   * - ``tg_cal_registers_busy``
     - calibration register writes refused in CAL_ARMED and CALIBRATING, a
       write without strobes accepted (sections 6.1, 11.1)
   * - ``tg_cal_abort``
     - calibration aborted in the C1 search, then a run (sections 10.2, 11.3)
   * - ``tg_cal_run``
     - a run right after calibration with the new deskews (section 11)
   * - ``tg_cal_drive_outcomes``
     - each drive phase not found on one pin and out of range on another, 16
       samples (section 11.3)
   * - ``tg_channel_idle_long``
     - E0, E2 and C0 used by the first and the tenth vector of a run at the
       largest period, more than 2^19 cycles apart (sections 4.2, 8.2)
   * - ``tg_trig_period_t``
     - TRIG on the first vector, on a block of consecutive vectors, on every
       other vector and on every vector of a run at P = T (section 8.3)
   * - ``tg_trig_period_1_5t``
     - TRIG on every vector at P = 1.5 T, so the issue phase alternates, and
       at random over sets at 1.5 T, 1.25 T and T + 2^-16 T (section 8.3)
   * - ``tg_trig_first_last``
     - TRIG on the first vector and on an END vector without events, a run
       of one END vector with TRIG, and an END vector with a compare (sections
       7.2, 8.3)
   * - ``tg_trig_period_max``
     - TRIG on fifteen vectors at the largest period, where t0 lies less
       than half a vernier step below a cycle boundary, then on twelve
       vectors at P = T whose pulses cross cycle 2^20, some issued before it,
       then at 1.25 T (sections 4.1, 8.3)
   * - ``tg_trig_abort_before_t0``
     - abort cycles one cycle after the issue and one cycle before the pulse
       of a TRIG vector, and an underrun that cuts the pulses of the three
       vectors issued last (sections 8.3, 10.2)
   * - ``tg_trig_abort_after_pulse``
     - abort cycle equal to a pulse cycle at 8 T, one cycle after a pulse,
       and in mid-run with TRIG on every vector at P = T (sections 8.3, 10.2)
   * - ``tg_trig_reset``
     - reset between the issue and the pulse of a TRIG vector and in a pulse
       cycle, an access in the first cycle after each reset, then a run with
       TRIG (sections 2, 8.3)
   * - ``tg_trig_calibration``
     - a calibration of both instances with TRIG vectors waiting at the
       source, one instance aborted and running with TRIG while the other
       calibrates, then a run with TRIG (sections 8.3, 11.1)
   * - ``tg_trig_random``
     - random TRIG bits on random programs over all 64 sets, random periods
       from T to 6 T on one instance and P = T on the other (section 8.3)
   * - ``tg_rate``
     - 2,400 vectors at P = T, pins 0 to 3 in SBC format, pins 4 to 7 in window
       compare, the source always valid. Measured by
       ``target-tg-rate``
   * - ``tg_events``
     - 3,000 random vectors over all 64 sets with random periods, offsets and
       deskews. Measured by ``target-tg-events``
   * - ``tg_cal_target_1`` to ``tg_cal_target_3``
     - skews over ±1.5 ns, 2 ps RMS jitter, N = 64, CAL_PERIOD 12, then a run
       at P = T with every edge programmed to 0.5 T after its vector start,
       except the C0 window openings. Measured by ``target-tg-cal``
   * - ``tg_gate``
     - every format with edge strobes and windows on one instance while the
       other calibrates with 16 samples and then runs on its new deskews,
       with TRIG on some vectors of both runs. Run on the netlist by
       ``gate-sim-tg`` (section 12.1)

8.1 Random Stress
-----------------

The stress cases ``tg_stress_<n>`` are written by ``dv/tg/tests/gen_stress.py``
from seed n. Each case drives both instances for 30,000 to 60,000 cycles with
random episodes, generated in turn for the instance that is furthest behind.
The stress covers the following stimulus:

- runs of 4 to 400 vectors over 3 to 12 random timing sets, with periods of
  T, just above T, up to 8 T, up to 120 T and, on END vectors only, up to the
  largest period
- offsets below P, at 0 and P - 1 step, and a few beyond P, random formats,
  window or strobe mode per pin and deskews with -256 and 255 drawn often
- TRIG set on one run vector in five
- starts by CTRL, by ``start_i`` and by both in one cycle, a run or a
  calibration of one instance started by the pulse of the other, and
  ``start_i`` pulses while no instance is armed
- source stalls, one vector offered in its last cycle in time or up to five
  cycles later, runs without an END vector and vectors offered after the END
  vector
- ABORT in ARMED, in the cycle of ``start_i``, in RUNNING, from the issue of
  the last vector to four cycles after the run, and again in the first
  DRAINING cycle
- resets in mid-run and mid-calibration, each followed by an access set up
  between one cycle before and two cycles after the rise of ``rst_ni``
- dropped and spurious returns, including spurious returns in place of a due
  one
- calibrations with random CAL_PERIOD, CAL_SAMPLES, nominal times, skews and
  REF_ENABLE, aborts around a search decision and in the last cycles, each
  usually followed by a run on the new deskews
- register traffic at random times: reads of every register, writes with
  random strobes to read-only, unmapped and unaligned addresses, range
  errors, refused commands and table writes outside IDLE

The generator steers its runs with its own copy of the timing rules. A clean
run has no intended timing error, a one-wild run has one vector drawn without
the check and a wild run has none checked, so timing errors fall at random
points. The model decides every outcome. Every timing set that a vector can
name is written in full before the first arm, and later writes keep it
defined, so the model can predict every vector. Every run is followed by ARM
and ABORT pairs that flush what the run left with the source, so the next run
starts on its own vectors. The stress places no timing memory access across a
reset, and it does not cover runs long enough to wrap the fire cycle
comparison.

``python3 dv/tg/tests/gen_stress.py`` writes the committed cases and
``--check`` compares them with the generator. ``--seed S --count N`` writes
seeds S to S + N - 1 into ``build/tg/stress``, and ``--run`` passes them to
``dv/tg/run_cases.py`` with ``-j`` simulations in parallel.

The committed cases are listed in the following table with the stimulus that
the generator planned. Aborts count those of runs and calibrations, and faults
count dropped and spurious returns.

.. list-table:: Stress cases
   :header-rows: 1

   * - Case
     - Cycles
     - Runs (wild)
     - Calibrations
     - Aborts
     - Resets
     - Faults
   * - ``tg_stress_1``
     - 50,770
     - 120 (53)
     - 2
     - 37
     - 10
     - 34
   * - ``tg_stress_2``
     - 44,834
     - 72 (25)
     - 2
     - 31
     - 7
     - 24
   * - ``tg_stress_3``
     - 58,114
     - 110 (45)
     - 2
     - 38
     - 13
     - 28
   * - ``tg_stress_4``
     - 32,210
     - 51 (19)
     - 2
     - 24
     - 4
     - 12
   * - ``tg_stress_5``
     - 57,229
     - 167 (72)
     - 2
     - 61
     - 13
     - 41
   * - ``tg_stress_6``
     - 47,064
     - 62 (15)
     - 2
     - 19
     - 7
     - 20
   * - ``tg_stress_7``
     - 39,446
     - 27 (11)
     - 2
     - 9
     - 3
     - 4
   * - ``tg_stress_8``
     - 46,450
     - 144 (59)
     - 2
     - 42
     - 18
     - 39
   * - ``tg_stress_9``
     - 47,518
     - 117 (45)
     - 2
     - 33
     - 14
     - 29
   * - ``tg_stress_10``
     - 60,321
     - 73 (25)
     - 2
     - 16
     - 10
     - 20

8.2 Probe Cases
---------------

The probe cases ``tg_probe_*`` are written by
``dv/tg/tests/gen_review_cases.py`` from a reading of the RTL against the
specification by a reviewer who had no part in the RTL. Each probes a cycle
boundary, a limit or a meeting of requests, and each is kept as a regression
case whether it found a fault or not. They are listed in the following table.

.. list-table:: Probe cases
   :header-rows: 1

   * - Case
     - Covers
   * - ``tg_probe_cal_reg_busy``
     - calibration register writes in CAL_ARMED and CALIBRATING refused
   * - ``tg_probe_nostrobe_unmapped``
     - writes without a strobe, PSLVERR only at unmapped or unaligned
       addresses
   * - ``tg_probe_abort_last_cycle``, ``tg_probe_abort_cal_last_cycle``
     - ABORT in the last cycle of a run and of a calibration, recorded with
       no abort
   * - ``tg_probe_err_last_cycle``, ``tg_probe_cal_err_last_cycle``
     - a spurious return in the last cycle of a run and of a calibration
   * - ``tg_probe_fixture_abort_e0``
     - abort cycle on the issue cycle of the first E0 vector, fixture route
   * - ``tg_probe_abort_states``
     - ABORT in the first RUNNING cycle, in DRAINING and with returns in the
       abort cycle
   * - ``tg_probe_rob_exact``, ``tg_probe_rob_timing_tie``
     - reorder buffer at exactly 31 and 32 outstanding vectors, and its error
       in the cycle of an order error of pin 0
   * - ``tg_probe_queue_exact``
     - event queue with 3 and 4 events pending at an entry
   * - ``tg_probe_errors_one_cycle``
     - several timing errors in one entry cycle and the record priority
   * - ``tg_probe_round_carry``
     - rounding of t0 with a carry into the next cycle and code 0
   * - ``tg_probe_cycle_wrap``, ``tg_probe_seq_wrap``
     - fire cycles past 2^20 at the largest period, and the 15-bit SEQ and
       32-bit vector numbers past their wrap
   * - ``tg_probe_cal_decide_abort``
     - calibration aborted around the decision of a step
   * - ``tg_probe_cal_range_limits``
     - found deskews exactly at -256 and 255, and at -257 and 256, not found
       at step 0 and at step 10
   * - ``tg_probe_cal_noref_both``
     - two instances calibrated with REF_ENABLE clear on both
   * - ``tg_probe_cal_reset``
     - reset of one instance in mid-calibration while the other drives the
       reference
   * - ``tg_probe_cal_macro``
     - macro errors in a calibration
   * - ``tg_probe_cal_ties``
     - search steps with exactly N/2 high returns

9. Coverage
===========

9.1 Measurement
---------------

``make coverage-tg`` measures line, branch and cover-point coverage of the
timing generator, and ``make ci`` runs it. It builds the cases of section 8
and the pin slice unit test of section 3.5 with Verilator line and user
coverage into ``build/cov_tg``, runs them with the seed ``SEED`` and writes
one coverage file per case and per unit test. ``scripts/coverage_report.py``
merges them and reports on the sources of ``rtl/tg.f``, so the shared cells
are counted as the timing generator uses them. The report fails below 90% of
lines or of branches, on a cover point of section 9.2 that is not hit, on a
case without coverage data that is not a known issue, and on any failed run.
A failing case listed in ``dv/tg/known_issues.txt`` does not fail the run.
The unit test is built and run beside the cases, each build with two compile
jobs, and the cases run four at a time. The longest cases are
``tg_period_wrap`` and ``tg_probe_cycle_wrap``, which pass cycle 2^20 and
take about 90 s each.

Exclusions are listed with their reasons in
``dv/tg/coverage/exclusions.txt``. Because every simulation starts from
random initial state, the combinational logic is evaluated once at time 0 on
random register values. A branch reached only in this way is counted as hit,
which is why the recovery branch of the run state register is excluded
rather than left in the totals.

Each cover point is mapped in ``dv/tg/coverage/cover_points.txt`` to
``TMU_COVER`` statements of the RTL, counted over every instance, and each of
them must be hit. The statements of the reset cover point take no disable
condition, because the reset is what they observe.

Timing error cause 0 (past) has no cover point. A vector issued in cycle i
has t0 ≥ i + 5 (section 4.3 of the specification), and with offsets of 0 or more and deskew of -T or more its
earliest edge fires in cycle i + 4, after the entry cycle i + 3. The past
check therefore cannot fail at the top, and the pin slice unit test does not
produce it either.

9.2 Cover Points
----------------

The cover points are given in the following table with cases that reach
them.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Cases
   * - drive vectors in NRZ, RZ, RO and SBC
     - ``tg_smoke_formats``, ``tg_set_switch``
   * - strobe compares expecting low, high and mid, and a failing strobe
     - ``tg_smoke_strobe``, ``tg_events``
   * - window compares expecting low, high and mid, and a glitch
     - ``tg_smoke_window``, ``tg_rate``
   * - driver turned off by MASK and by a compare, KEEP and the reserved code
     - ``tg_mask_keep``
   * - vectors issued in consecutive cycles with a result in every cycle
     - ``tg_rate``
   * - longest vector period
     - ``tg_period_extremes``, ``tg_review_6``, ``tg_period_wrap``
   * - deskew of -256 and 255 on drive and compare edges
     - ``tg_deskew_extremes``
   * - event that fires in the cycle after its entry
     - ``tg_deskew_extremes``, ``tg_review_2``
   * - fire cycle past the wrap of the cycle counter
     - ``tg_probe_cycle_wrap``, ``test-tg-pin``
   * - input FIFO at its depth of 16
     - ``tg_random_1``, ``tg_review_6``
   * - event queue at its depth of 4
     - ``tg_err_full``, ``tg_probe_queue_exact``
   * - reorder buffer with 31 and 32 vectors outstanding
     - ``tg_err_rob``, ``tg_probe_rob_exact``
   * - vector without compares
     - ``tg_smoke_formats``, ``tg_mask_keep``
   * - timing memory access with wait states
     - ``smoke`` and every case that programs a timing set
   * - run and calibration started by ``start_i``
     - ``tg_two_instances``, ``tg_cal_two_instances``
   * - START write in the cycle of ``start_i``
     - ``tg_start_both``
   * - ABORT in ARMED in the cycle of ``start_i``
     - ``tg_start_both``
   * - ABORT in each state
     - ``tg_probe_abort_states``, ``tg_registers``, ``tg_abort``,
       ``tg_cal_abort``
   * - ABORT in the last cycle of a run
     - ``tg_probe_abort_last_cycle``
   * - table access and ARM refused and ``start_i`` ignored while DRAINING
     - ``tg_abort``, ``tg_review_5``
   * - vector offered after the END vector
     - ``tg_review_8``
   * - write with no strobe
     - ``tg_registers``, ``tg_probe_nostrobe_unmapped``
   * - access in the first cycle after reset
     - ``tg_reset_midrun``, ``tg_reset_calibration``
   * - reset in ARMED, RUNNING and CALIBRATING
     - ``tg_reset_midrun``, ``tg_reset_calibration``
   * - interrupt flag cleared in the cycle it is set
     - ``tg_irq_race``
   * - underrun
     - ``tg_underrun``, ``tg_underrun_first``
   * - timing error by order, queue full, window and reorder buffer (causes 1
       to 4)
     - ``tg_err_order``, ``tg_err_full``, ``tg_err_window``, ``tg_err_rob``
   * - macro error by an unexpected and a missing return on each lane
     - ``tg_err_macro_missing``, ``tg_err_macro_window``,
       ``tg_err_macro_spurious``, ``tg_err_after_last``
   * - abort error in a run and in a calibration
     - ``tg_abort``, ``tg_cal_abort``
   * - error result of an aborted run
     - ``tg_abort``, ``tg_underrun``
   * - errors of several sources in one cycle, a timing error ranked before
       the reorder buffer
     - ``tg_err_abort_same_cycle``, ``tg_probe_rob_timing_tie``
   * - error in the cycle of an ABORT access
     - ``tg_err_abort_same_cycle``
   * - error after the last result has left
     - ``tg_err_after_last``
   * - error detected in the last cycle of a run
     - ``tg_probe_err_last_cycle``, ``tg_probe_cal_err_last_cycle``
   * - every phase written
     - ``tg_cal_found``
   * - every phase not found
     - ``tg_cal_no_reference``, ``tg_cal_not_found``,
       ``tg_cal_drive_outcomes``
   * - every phase out of range
     - ``tg_cal_c0_fail``, ``tg_cal_range``, ``tg_cal_drive_outcomes``
   * - search ended at step 0, and not found after step 10
     - ``tg_cal_not_found``, ``tg_cal_drive_outcomes``
   * - drive phases skipped after a failed C0 search
     - ``tg_cal_c0_fail``, ``tg_cal_no_reference``
   * - reference rise and fall
     - ``tg_cal_found``
   * - calibration completed, and aborted in its search
     - ``tg_cal_found``, ``tg_cal_abort``

9.3 Results
-----------

``make coverage-tg`` with ``SEED`` 1 gave the results of the following
table on a shared 8-core machine. No line or branch is left uncovered.

.. list-table:: Coverage results
   :header-rows: 1

   * - Measure
     - Result
   * - lines
     - 1,173 of 1,173 (100%)
   * - branches
     - 429 of 429 (100%)
   * - cover points
     - 41 of 41, with 95 cover statements
   * - excluded
     - the package, and 5 lines of the period generator, the pin slice and
       the register file
   * - run time
     - 2 min 53 s from an empty build folder, 79 cases (one a known issue)
       and 1 unit test

10. Proofs
==========

10.1 Method
-----------

``make formal`` runs three SymbiYosys proofs of timing generator units next
to those of the time-measurement unit. Each harness in ``dv/tg/formal``
holds one unit at its shipped size, constrains the unit's inputs to what the
rest of the block presents, and checks the outputs against reference
bookkeeping of its own. Ordering and the absence of lost or duplicated items
are proved on one watched item, which the solver may pick anywhere in a
trace, so the property holds for every item.

Yosys takes only clocked assertions of one expression, so every property is
written a second time as concurrent SVA. The ``test-tg-*-formal`` targets
drive the same harness with random stimulus in Verilator, with these SVA,
the environment constraints as assertions and the unit's own assertions all
enabled. Each simulation also counts the corner cases it must reach and
fails if one is missing.

The proofs are unbounded, by k-induction. Lemmas that tie the unit's
internal state to the reference bookkeeping make the properties inductive.
Every lemma is asserted too, so a wrong lemma fails the proof rather than
weakening it. The cover task of each target shows that the constrained
environment reaches the cases that matter.

10.2 Properties
---------------

The proofs are listed in the following table.

.. list-table:: Timing generator proofs
   :header-rows: 1

   * - Target
     - Unit and size
     - Properties
   * - ``formal-tg-event-queue``
     - ``tmu_tg_event_queue``, 4 entries, 20-bit fire cycles
     - The past, order and full checks and their cause are exactly those of
       section 8.2 of the specification, so an offer that fails a check is
       never taken. At most 4 events are pending. The watched event leaves
       once, in its fire cycle, with its code and action, and no event leaves
       unless one is pending. An event is taken only with a fire cycle after
       that of every pending event, so events leave in strictly increasing
       fire cycles. A flush empties the queue, and no flushed event leaves.
       ``empty_o`` is high exactly when nothing is pending after the cycle.
   * - ``formal-tg-result``
     - ``tmu_tg_result``, 32 entries, 8 pins, 2 lanes
     - Results leave in vector order with SEQ equal to the number of earlier
       results, and never ahead of the issue. The watched vector leaves
       exactly in cycle R_v = max(c_v + 3, R_(v-1) + 1) with its compared
       mask, fail mask and last flag. The error result of an abort leaves
       exactly when section 10.2 of the specification requires it, with its
       word. The reorder buffer error is reported exactly when a vector is
       issued with 32 earlier vectors of the run outstanding, with that
       vector's number.
   * - ``formal-tg-period``
     - ``tmu_tg_period``, 64 sets, 16-entry FIFO
     - A vector is issued only by the source of the current state and never
       in the abort cycle. Every vector of a run or calibration has the exact
       t0 of section 4.3 of the specification (s + LEAD, then the sum of the
       periods) and is issued in the cycle i with i + LEAD - 1 ≤ t0 <
       i + LEAD. Vector numbers count up by one from the arm. Nothing is
       issued after the END vector or the last calibration vector. STATE is
       DRAINING for exactly RETURN_LAT cycles after the abort cycle and IDLE
       in the next.

The result unit sees an outcome one cycle after its return, because the pin
slice registers it. The harness therefore takes c_v as the cycle of the last
outcome less one, or the issue cycle plus 3 for a vector without compares.

10.3 Environment
----------------

The constraints of each harness are listed in the following table. Inputs
not named are free in every cycle.

.. list-table:: Proof environments
   :header-rows: 1

   * - Target
     - Constraints
   * - ``formal-tg-event-queue``
     - reset in the first cycle, ``now_i`` advances by one per cycle from any
       start value, one watched event at a time. Offers, fire cycles, codes,
       flushes and later resets are free.
   * - ``formal-tg-result``
     - reset in the first cycle. A run leaves RUNNING in the cycle after an
       abort, and a reorder error report is met by an abort. No vector is
       issued in the abort cycle or after the END vector, and SEQ counts the
       issues of the run. The watched vector gets one outcome per compared
       pin, on either lane, after its issue cycle. Other outcomes are free,
       except onto the entry allocated in the same cycle.
   * - ``formal-tg-period``
     - reset in the first cycle. One command at a time, ARM and CAL_ARM only
       in IDLE, START only in ARMED and CAL_ARMED. Period table writes only in
       IDLE with P ≥ T, CAL_PERIOD of 12 or more. An underrun or abort report
       comes back as ``fatal_i`` in the next cycle. Vectors, ``start_i``,
       ABORT, the other errors and the run end inputs are free.

10.4 Results
------------

The targets gave the results of the following table on a shared 8-core
machine. Every proof is unbounded, so no depth limits its claim. The depth
given is the induction length.

.. list-table:: Proof results
   :header-rows: 1

   * - Target
     - Engine
     - Proof
     - Covers
     - Simulation
   * - ``formal-tg-event-queue``
     - smtbmc bitwuzla, k-induction depth 2
     - pass, 12 s
     - 4 of 4 by depth 12, 1 s
     - ``test-tg-event-queue-formal``, 1,000,000 cycles, pass
   * - ``formal-tg-result``
     - smtbmc bitwuzla, k-induction depth 2
     - pass, 4 s
     - 3 of 3 by depth 16, 3 s
     - ``test-tg-result-formal``, 400,000 cycles, pass
   * - ``formal-tg-period``
     - smtbmc bitwuzla, k-induction depth 3
     - pass, 98 s
     - 3 of 3 by depth 24, 4 s
     - ``test-tg-period-formal``, 400,000 cycles, pass

The covers of the result unit stop at depth 16, so the reorder buffer error
with its 32 outstanding vectors is reached only by the simulation, 245 times
in a run with ``SEED`` 1. The proofs check the units alone. The fire cycles
that the pin slice computes and the wiring of the top are covered by the
cases of section 8.

11. Mutants
===========

11.1 Table
----------

``dv/tg/mutants/mutants.tsv`` holds 30 deliberate test bugs in the timing
generator RTL. Each row is one line of one unit with its old text, its new
text, the operator that made it and the make target that must fail on it. A
row is only ever applied to a copy of the tree. ``scripts/mutants_draw.py
--split`` drew the lines with ``shuf`` from a fixed random source and took
each fault from the script's fixed list of operators. The
draws were spread over the units by size and split evenly between control
and data logic, as given in the following table.

.. list-table:: Draws
   :header-rows: 1

   * - Unit
     - Control
     - Data
     - Target
   * - ``tmu_tg_pin``
     - 3
     - 3
     - ``test-tg-pin``
   * - ``tmu_tg_event_queue``
     - 1
     - 1
     - ``test-tg-pin``
   * - ``tmu_tg_edge_calc``
     - 0
     - 1
     - ``test-tg-pin``
   * - ``tmu_tg_regs``
     - 3
     - 4
     - ``test-tg-regs-cases``
   * - ``tmu_tg_period``
     - 3
     - 2
     - ``test-tg-run-cases``
   * - ``tmu_tg_result``
     - 3
     - 0
     - ``test-tg-run-cases``
   * - ``tmu_tg_cal``
     - 2
     - 4
     - ``test-tg-cal-cases``

A line counts as control when it branches (``if``, ``case`` or a
conditional operator), assigns a one-bit constant, or names a control
signal such as a valid, state, flush, pointer, error, step or phase (the
``CONTROL`` pattern of the draw script). Every other line counts as data.
Loop headers and declarations are not drawn. The result unit has no data
line that an operator can change apart from two counters, so its three rows
are control.

A row follows its line by text, and its line number is the current one. A
row whose line no longer exists, or whose mutated tree does not elaborate,
leaves the table for ``dv/tg/mutants/removed.tsv``, and further draws only
add rows. No row has left so far.

After the draw, the compare lanes, outcomes and macro errors of the pin slice
were moved into ``tmu_tg_lanes``, and the counts, first fail and error record
of the register file into ``tmu_tg_record``. Rows M02 and M06 moved with
their lines to the first and M13 to the second, and they are counted above
under the unit they were drawn from. eqy proved ``tmu_tg_pin`` and
``tmu_tg_regs``, each flattened, equal to the same unit before the move, with
the moved signals matched to their old names (2,693 and 1,706 partitions, no
failure), and the same check failed on the register file with M13 applied.

11.2 Targets
------------

Each row names the cheapest target expected to fail on it, chosen before the
first run. The targets are listed in the following table.

.. list-table:: Mutant targets
   :header-rows: 1

   * - Target
     - Content
   * - ``test-tg-pin``
     - pin slice unit test (section 3.5)
   * - ``test-tg-regs-cases``
     - 10 cases of registers, commands, interrupts and access checks
   * - ``test-tg-run-cases``
     - 29 cases of runs, issue, results and run errors
   * - ``test-tg-cal-cases``
     - 8 cases of calibration outcomes, aborts and resets

The case lists are in ``dv/tg/mutants/mutants.mk``. Row M21 sets the period
of the calibration vectors in the period generator. Its target was changed
from ``test-tg-run-cases`` to ``test-tg-cal-cases`` after the first run,
because no run case issues a calibration vector.

A row is killed when its target fails on a check: a checker difference, an
assertion, a ``FAIL`` line of the unit test or the cycle watchdog of a
testbench. A failed build and a wall-clock time-out of a case are not kills.

11.3 Results
------------

``make mutants-tg`` applies every row to its own copy of the tree under
``build/mutants_tg``, checks that slang elaborates the copy with
``tmu_tg_top`` as top, and runs the row's target there, ``JOBS`` rows at a
time. Every target is also run on an unmutated copy, and the run fails when
one of them fails there, so a broken target cannot count as a kill. A
survivor listed in ``dv/tg/mutants/equivalent.tsv`` passes only when
eqy proves the mutated unit equal to the original in the same run. Each
partition is first given to yosys ``sat`` for up to 30 s and then to sby.
A survivor listed in ``dv/tg/mutants/waivers.tsv`` passes with the reason
given there. The results are given in the following table.

.. list-table:: Mutant results
   :header-rows: 1

   * - Measure
     - Result
   * - rows
     - 30 (15 control, 15 data)
   * - killed
     - 26
   * - proved equal by eqy
     - 2 (M09 and M14, a slice widened past the field it is assigned to)
   * - waived
     - 2 (M05, the tag of a drive queue that nothing reads, and M23, a reset
       value cleared before the flag can be read)
   * - survivors
     - 0
   * - run time
     - 3 min 11 s with ``JOBS=4`` at a load of about 5, on a shared 8-core
       machine. An earlier run without the unmutated copy took 6 min 39 s
       with ``JOBS=6`` at a load of about 12.

eqy cannot prove M05 because it matches the tied tag inputs of the four
drive queues by name. It proves 2,888 of the 2,896 partitions of
``tmu_tg_pin`` equal, and the eight left are those inputs. M23 is equal only
in the context of the block, because the result unit alone takes its state
as a free input.

12. Gate-Level Checks
=====================

Two checks run on the netlist that ``make synth-tg`` writes
(``build/syn_tg/results/asap7/tg/base/1_2_yosys.v``). ``make gate-tg`` runs
both, and neither runs synthesis. The netlist is flat and holds one module,
``tmu_tg_top``, with the same port list as the RTL. Both checks use only
that module name and the ports, so they do not depend on the names of the
units inside the block. The standard cells are simulated as in section 9 of
the Tynset-TMU Verification Plan, with the RVT models and ``empty.v`` of the
ASAP7 platform's ``verilog/stdcell`` folder. The netlist contains the same
two flop cells as the measurement unit (``DFFHQx4_ASAP7_75t_R`` and
``DFFASRHQNx1_ASAP7_75t_R``) and eight ``fakeram7_64x256`` macros, one timing
memory per pin. The macro has a model of its own in ``dv/gate``, written from
the pin list and timing arcs of the platform's LEF and Liberty files and
given in the following table.

.. list-table:: Macro model
   :header-rows: 1

   * - Macro
     - Ports
     - Behaviour at a rising clock edge
   * - ``fakeram7_64x256``
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in`` (6), ``wd_in`` (256),
       ``rd_out`` (256)
     - with ``ce_in`` high, a write stores ``wd_in`` and a read loads
       ``rd_out``. ``rd_out`` holds through writes and idle cycles.

In four-state simulation an unknown enable, write enable or address makes the
read data and the addressed word (every word, for an unknown address)
unknown.

A target fails when ``FLOW_HOME`` does not hold the ASAP7 platform, when the
netlist is missing, empty or holds no module ``tmu_tg_top``, when Icarus or
Verilator is missing or the simulator does not build, and when the
simulation ends with an error or runs past its time limit.

12.1 Case on the Netlist
------------------------

``make gate-sim-tg`` runs the case ``tg_gate`` through the testbench of
section 3 with ``run_cases.py``. Both instances of the testbench are copies of
the netlist. The case is written by ``gen_cases.py`` like the cases of
section 8 and also runs on the RTL in ``make test-tg``. It contains the
following runs:

- Instance 1 runs 33 vectors at P = 8 T over eight timing sets. Sets 0 to 3
  use edge strobes and sets 4 to 7 window compares, and the format of pin p
  in set s is (p + s) mod 4, so that every pin drives and compares in NRZ,
  RZ, RO and SBC. The device levels change between compares, so CL, CH and
  CM each pass and fail, and about one window in five sees a glitch.
- At the same time instance 0, with path skews over ±1.5 ns and 2 ps RMS
  jitter, calibrates with CAL_SAMPLES 0 (16 samples) and CAL_PERIOD 12,
  which takes 14,256 clocks. It then runs 48 random vectors over the same
  sets on the deskews that the calibration wrote.
- Every third vector of instance 1 and every fifth vector of instance 0 has
  TRIG set, which gives 21 pulses on ``trig_o``.
- Both instances read back their status and counters, and instance 0 reads
  every CAL_STATUS and deskew register.

The simulator is built from the file list ``build/gate_tg/gate.f`` in place
of ``rtl/tg.f``. The list holds the package ``tmu_tg_pkg``, the
combinational cell models, the two-state flop models and macro model of
``dv/gate`` and the netlist. The netlist's ``tmu_tg_top`` is instantiated
directly, because the block has no parameters. As for the measurement unit,
the platform's sequential cell file is left out for speed, a netlist with
any other sequential cell does not build, and ``make gate-flops`` runs first
to compare the flop models with the platform's cells. The netlist has no
assertions, so the case passes on the rules of section 3.3 alone, with the
checker's agreement on every logged output. The list of known issues is not
read. After a pass the target prints the number of cycles and of log lines
of each kind that the checker compared. The simulation and the check are
each allowed ``GATE_TG_TIMEOUT`` seconds (3,600 by default).

12.2 Reset from Unknown State
-----------------------------

``make gate-reset-tg`` simulates the netlist in Icarus with the platform's
cell models, its flops included, so every flop and macro word starts
unknown. The testbench ``dv/gate/tb_gate_reset_tg.sv`` drives ``clk_i`` at
360 MHz. ``rst_ni`` is low from time 0 and rises at 8T + T/3. The APB, the
vector stream, ``start_i`` and every return are held at zero.

The outputs in the following table are sampled at 15T/16 of every cycle from
the first clock edge, which gives 7 cycles in reset and 257 cycles from the
release. A bit that is X or Z in any of these cycles fails the check, and
the log names it with its first cycle and the number of cycles in which it
was unknown. ``prdata_o``, ``res_data_o`` and the code and action fields of
the events are data and are not checked.

.. list-table:: Control outputs checked after a reset from X
   :header-rows: 1

   * - Output
     - Bits
   * - ``pready_o``, ``pslverr_o``
     - 2
   * - ``vec_ready_o``
     - 1
   * - ``res_valid_o``, ``res_last_o``
     - 2
   * - ``irq_o``
     - 1
   * - ``trig_o``
     - 1
   * - ``fixture_o``
     - 2
   * - valid bit of ``ref_event_o``
     - 1
   * - valid bit of every ``event_o[p][c]``
     - 48
   * - total
     - 58

The run passes only on a log line that starts with ``gate-reset-tg: PASS``.
It is allowed ``GATE_RESET_TIMEOUT`` seconds (1,800 by default).

12.3 Results
------------

The ``gate-sim-tg`` result in the following table was taken on the netlist of
130,588 cells and eight macros that ``make synth-tg`` wrote before the pin
slice and the register file were split, and the ``gate-reset-tg`` result on
the netlist of 129,516 cells that it writes from this tree.

.. list-table:: Gate-level results
   :header-rows: 1

   * - Target
     - Result
     - Run time
   * - ``gate-flops``
     - pass, 20,000 steps with no difference
     - under 1 s
   * - ``gate-sim-tg``
     - pass, 1,026 APB accesses, 81 vectors taken, 20,712 events, 792
       reference events, 81 results, 21 trigger pulses and 5 fixture and 4
       interrupt values, as predicted by the model over 17,777 cycles
     - 46 min to build with ``GATE_SIM_JOBS=2`` at a load of about 45 on a
       shared 8-core machine, and 31 s to simulate (18 s of CPU time for the
       two netlist copies)
   * - ``gate-reset-tg``
     - pass, all 58 control output bits known in 7 cycles in reset and 257
       from the release
     - about 1.5 min, Icarus build included
