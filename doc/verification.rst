==============================================
Tynset-TMU Verification Plan
==============================================

1. Method
=========

The top level is verified against a transaction-level reference model written
in Python from the interface specification. A case file describes the pin
edges, tap delays, oscillator, APB accesses, triggers, resets and stream
backpressure of one run. The SystemVerilog testbench executes the case against
``tmu_top`` with behavioural models of the timing macro and the pin comparators
and writes every accepted stream beat to an output file, together with every
capture or synchronizer sample that it resolved at random inside the capture
window. The model reads the same case and those resolutions and predicts every
record bit for bit. The checker passes a run only when the output holds no
testbench error, reaches its end, carries exactly the predicted record
sequence and completes every APB read in the predicted cycle.

Expected values never come from the design. APB read expectations in the cases
are computed by the model when the cases are generated. The figures of the
full-size targets are measured against the line truth of the testbench model
(the tap delays), not against values that the design reports.

2. Reference Model
==================

2.1 Structure
-------------

The model is split into the modules in the following table.

.. list-table:: Model files
   :header-rows: 1

   * - File
     - Content
   * - ``dv/model/tmu_case.py``
     - case and output file readers
   * - ``dv/model/tmu_macro.py``
     - pin levels, gated lines, captured words, synchronizer samples in both
       domains, oscillator phases and calibration histograms
   * - ``dv/model/tmu_model.py``
     - registers, queue, job life, per-line edge sequence, coarse stamps,
       table swap and calibration, run cycle by cycle with idle stretches
       skipped
   * - ``dv/model/tmu_records.py``
     - fine tables, interval and ratio rounding with fractions, statistics,
       histogram and record packing
   * - ``dv/model/check.py``
     - comparison of a run with the prediction, target figures
   * - ``dv/model/check_invariants.py``
     - rules that hold for any input, for cases whose values the
       specification leaves free (section 2.6)
   * - ``dv/model/gen_cases.py``
     - tap profile and case generator

2.2 Measurement Rules
---------------------

A line's word in cycle n is computed from the gated line input: the selected
level after invert, zero before the release of the clear and zero again after
it closes. Tap i reads the input as it was the sum of delays 0 to i earlier,
and a tap listed as randomly resolved takes the recorded value. The capture is
the first word after the release with any tap set, and its cycle K is the
capture clock. The fine time is the active table's center of the ones count.

For a measurement without a coarse error the coarse count is the difference
of the capture clocks of stop and start. This is the true count, which the
arbiter must reconstruct. The model also applies the stamp, pairing and slip
rules of section 8 of the specification to the synchronizer samples and
reports a warning when they give another count. A measurement with a coarse
error takes its count from those rules instead, because its level rise need
not belong to the captured edge. An edge whose span from the first stamped
rise reaches 2^(COARSE_W+1) - 1 is placed at that saturated span, so its
count also differs from the capture clocks. An edge with a coarse error or a
saturated span has a slip of zero.

A guard error discards the attempt and arms the repetition again, with the
timing of section 6.4 of the specification. The model watches cycles R to R+3
of every release of the attempt, also after the line has captured, and counts
the discarded attempts for the summary. A guard error seen in cycle g closes
every window of the attempt with cycle g. The outcomes where a retry meets an
abort, an expiry or a further rise are given in the following table.

.. list-table:: Retry outcomes
   :header-rows: 1

   * - Case
     - Outcome
     - Rule
   * - abort or expiry in cycle g
     - the job ends, the attempt is not counted, a missing-edge error names
       the lowest line not captured by cycle g
     - 6.4
   * - abort or expiry in the discard cycle g+1
     - the job ends, the attempt is not counted, a missing-edge error names
       the lowest line not captured by cycle g+1 (line 0 when every line has
       captured)
     - 6.4
   * - abort or expiry in the retry cycle g+2
     - the job ends, the attempt is counted, a missing-edge error names line 0
     - 6.4
   * - rise in cycle g+1 inside a window of the attempt
     - no guard error, and the rise is not counted
     - 6.4
   * - capture in the cycle of expiry
     - the repetition completes only when each line has captured, no guard
       error is seen or pending and R+3 of every release is reached
     - 6.3
   * - abort in the cycle in which a repetition other than the last completes
     - the measurement is kept and the job ends aborted
     - 12

The model still gives a warning for the last row, so a case relies on it only
where it declares it.

A measurement carries a coarse error when a line's main-domain rise is seen in
a cycle from A-4 to B+8 of a phase-shifted reset (A is the cycle after the
assertion, B the third cycle after the release), or within 10 cycles after
PREADY first rises after a main reset. The specification leaves the last two
of those cycles open, and no line can capture an edge outside its guard
window that early. The range rules of section 9.1 are
applied as written: the interval is taken modulo 2^42, a femtosecond value
that does not fit 48 bits is reported as zero, and in modes 5 and 6 the high
time and the period keep their values when the ratio is out of range.

Each table is marked as linear or as written by a pass. CAL_SWAP is ignored
when the standby table is linear, an exchange is already pending or a pass
is in progress, as section 7.3 of the specification requires. The pass
length is left to the design, so the model warns when a job leaves the queue
or a CAL_SWAP arrives close to the end of a collection or of its pass.

2.3 Timing Choices
------------------

The specification leaves some latencies to the design. The model uses the
values in the following table, and every case keeps its edges several clocks
away from them so the records do not depend on the choice. The model reports a
warning when an edge comes within two clocks of one, and the generator exits
with an error when a case has a warning that it does not declare as intended.

.. list-table:: Latencies chosen by the model
   :header-rows: 1

   * - Step
     - Model value
   * - CMD access phase to the job leaving the queue
     - 2 clocks
   * - end of a job to the next job leaving the queue
     - 2 clocks
   * - end of a job to the lines returning to calibration
     - 8 clocks
   * - end of collection to a finished calibration
     - 300 clocks, 800 with CAL_REPORT
   * - end of a job in cycle E to STATUS.BUSY reading zero
     - E+2 in the cases, either value in the window
   * - result in cycle E to JOBS_DONE, JOB_DONE, JOB_ERR, MEAS_ERR,
       ERR_INFO and the ERR_FLAGS bit of its error
     - seen from E+2 in the cases, either value in the window

The last two rows are bounded by the specification only through the stream,
so reads are checked against a window. A job that ends in cycle E, or a
flagged measurement completed in cycle E, reaches the statistics unit in a
later cycle and in result order, and a read from the cycle in which the first
beat of its record is offered must see the change. The record is the
measurement record of a flagged measurement with REPORT, and the job's summary
otherwise. The model keeps every register state that some order of the pending
events and the other register actions can give, and drops the states that a
read or ``irq_o`` sample of the run rules out. A clear written before an event
lands thus does not clear it, and ERR_INFO keeps the first error in the order
taken. STATUS.BUSY reads one in E+1 and zero from the cycle of the summary's
first beat. When the stream was always ready and held no other record between
the job leaving the queue and E+10, the job holds an assembler slot, and BUSY
also reads zero from E+10. The case files hold the values of the earliest
events, and the checker accepts another value that a state in the window
gives. The testbench logs the cycle in which a beat is accepted, so under
backpressure a window closes at acceptance instead of at the first offer.
ERR_FLAGS bits of job and measurement errors are set in cycle E.

The model does not model the statistics banks or the assembler slots, and it
follows the stream only as far as the record order of section 11.1 of the
specification needs. A job that waits for a free bank, and a repetition that waits
for a slot, start at a cycle that the model cannot know. Cases therefore give
every job that may wait a quiet stretch on its channels before its first edge,
and a case that stalls a reporting job keeps its channels quiet from before
the stall until long after the stream is ready again, so that a repetition
armed late cannot meet a guard window.

For the record order, the model takes a statistics record as ready in the
cycle of its measurement or job end, and the calibration records of a pass as
ready in the cycle of the last hit. A record starts when it is ready and the
stream has accepted every earlier beat, with TREADY taken from the case, one
beat accepted in each cycle with TREADY high. A waiting calibration record
starts only when no statistics record is ready, so a statistics record that
is ready before the stream is free goes first. Random TREADY bounds the cycle
in which the stream is free from both sides. The latencies to the stream are
the design's, so the model warns when a statistics record and a calibration
record meet at the stream within 64 clocks, and cases keep them apart or
hold both behind a stall.

The model counts the beats of statistics records sent while a calibration
record waits. It counts every record sent after the previous calibration
record of the pass, less the 3 beats that can enter before the next header is
ready, and for the first record of a pass the records that come ready more
than 76 clocks after the last hit. A record that comes ready closer to it, or
that may have entered the buffer after it, may count. Once 32 beats surely
count, the calibration record goes ahead of the next statistics record other
than a histogram, and when that depends on the beats that only may count, the
model warns.

A pass with records finishes 800 clocks after the last hit with the stream
ready, and every clock of a stall that begins before then moves the finish one
clock later, because a calibration is finished only when the last beat of its
records has been accepted. A hold (section 3.3) on one of the pass's records
drops TREADY with beats of that record still to be sent, wherever the model's
own finish lies. The model therefore does not finish the pass while such a
hold is set and has not dropped, and after the release it finishes no earlier
than the held beats allow. The drop cycle is taken from the ``hold`` line of
the run. When the cases are generated there is no run, and the drop is placed
where the model's stream leaves the record with the given beats, which is up
to about 30 clocks earlier than in the design, so reads keep 100 clocks from
the drop.

APB timing follows the specification exactly: an access phase completes in
the cycle it starts, except after a main reset, where PREADY first rises in the
third cycle after the release of ``rst_ni``. An abort acts in the cycle after
its access phase.

2.4 Calibration Prediction
--------------------------

The oscillator step is ``m / 2^H`` of a period with m odd and H equal to
CAL_HITS_LOG2 (m is 40,503 at H = 16). The phase sequence then repeats every
2^H clocks and visits every point ``floor(r·T / 2^H)`` once, so the histogram of
any 2^H consecutive words does not depend on the cycle in which collection
starts. Calibrations that are paused by a job are checked by invariants
instead: 2^H hits in total, centers that follow from the reported hits by the
formula of the specification, and centers that never decrease.

2.5 Checker Options
-------------------

A case can ask the checker for extra rules through comment lines that start
with ``#!``. The testbench ignores them. The options are listed in the
following table.

.. list-table:: Checker options
   :header-rows: 1

   * - Option
     - Rule
   * - ``meta-both``
     - tap, main synchronizer and phase-shifted synchronizer samples must each
       resolve to both values over the run
   * - ``meta-bubble``
     - at least one word must hold a randomly resolved zero below a randomly
       resolved one
   * - ``invariants``
     - the run is checked by the rules of section 2.6 instead of the record
       sequence of the model
   * - ``exact-tags=<t>,<t>``
     - with ``invariants``, the records of the jobs with these tags (in
       hexadecimal) must equal the prediction bit for bit
   * - ``exact-cal``
     - with ``invariants``, every complete calibration record must carry the
       hits of an undisturbed collection
   * - ``cal-wait``
     - with ``invariants``, the beats of other records accepted while each
       calibration record waits stay within the bounds of section 11.1 of the
       specification, counted from the last hit of the model's collection for
       line 0 and from the last beat of the previous calibration record
       otherwise, and every STATUS read from the last hit to the header of the
       line 2 record shows CAL_PASS set and CAL_COLLECTING clear. The checker
       prints the wait of every calibration record in beats and clocks. The
       case must have no main reset.

Any other option fails the run.

2.6 Invariant Checks
--------------------

Some stimulus has outcomes that the specification leaves free, yet it will
occur on a tester: comparator signals faster than the minimum signal times of
section 6.3 of the specification, CAL_SWAP close to the end of a pass, random
TREADY during a pass with records, a job that leaves the queue on the last hit
of a collection, a main reset while a calibration record is sent, and register
reads that a metastable resolution can change. Cases with such stimulus carry
the ``invariants`` option. Their measurement values may be anything that the
specification allows, but the block must not hang, lose, duplicate or
malform a record, or fire an assertion. Every pushed job must have a tag of its
own. The jobs whose values the model predicts are named in ``exact-tags`` and
compared bit for bit, and APB read cycles and the readback of read-write
registers stay exact.

The beats are grouped into records at TLAST. A record that a main reset cuts
off is accepted when its beats so far are a proper prefix of a well-formed
record. The rules are listed in the following table.

.. list-table:: Invariant rules
   :header-rows: 1

   * - Rule
     - Check
   * - record form
     - header bits 12:0 zero, BEATS and the payload beats as in section 11 of
       the specification for the type and mode, TLAST on the last beat only
   * - order
     - from one main reset to the next, the records of the jobs come in push
       order, each job's measurement records numbered 1, 2, 3 and so on, then
       its summary and directly its histogram. Calibration records may come
       between records of a job, but not between a summary and its
       histogram, and their lines run 0, 1, 2 from each main reset.
   * - completeness
     - every job pushed since the last main reset ends with a summary and a
       histogram, unless a FLUSH may have found it in the queue
   * - measurement
     - MODE and TAG of the job, REP at most REPS, REPORT set, guard flag
       clear, CODE the first of its flags, EDGE zero, values sign-extended
       from 48 bits. In modes 5 and 6 a ratio without a range error equals the
       rounded ratio of the reported high time and period, and one with a
       range error is zero.
   * - summary
     - end code 0, 1, 2 or 11, code 0 exactly when REP equals REPS, code 1
       only for a trigger-wait job without measurements, code 11 only after
       an ABORT, EDGE only with code 2 and below the number of lines, valid
       and excluded counts adding up to REP, minimum, x0 and maximum in order,
       and sums that the count and the spread allow
   * - statistics
     - with REPORT, the summary and histogram equal the statistics of the
       job's own measurement records. Without it, the histogram holds the
       valid count and has the bins of the minimum, x0 and maximum set.
   * - calibration
     - header, bin numbers, zero reserved bits, 2^CAL_HITS_LOG2 hits in all,
       and centers that follow from the hits by section 7.3 of the
       specification
   * - priority
     - no calibration record starts more than 64 clocks after a read that
       shows a job's end token taken (JOB_DONE set after a clear that
       followed every earlier summary) and before that job's summary
   * - end bound
     - the summary header is accepted within the bound given below
   * - registers
     - ID, CMD reads zero, read-write registers as last written since the
       last main reset, reserved bits zero, STATUS fields consistent with each
       other, ERR_INFO fields legal for its code and naming a job pushed
       since the last main reset, JOBS_DONE between the summaries sent and
       the jobs pushed before the read and never falling
   * - drain
     - the last STATUS read comes after the last push and the last beat and
       shows no running, waiting or queued job, no pass and no pending
       exchange, and no beat follows the last complete record

Section 6.3 of the specification bounds a job from the cycle in which it
leaves the queue to its end. Neither cycle is seen at the ports, so the
checker starts from the later of the push and the last beat of the previous
job's histogram, which precedes the leave by no more than the leave latency.
It adds TIMEOUT+1 for a trigger-wait job, 4 + REPS·(TIMEOUT+1), and
allowances for the latencies that the specification leaves to the design: 32
clocks for the job to leave the queue, 64 clocks per measurement for arms
that wait for an assembler slot, 256 clocks from the end token to the summary
header, and every beat accepted and every cycle with TREADY low or random in
the span. The allowances are wide, but a hang still breaks the bound.

3. Top-Level Testbench
======================

3.1 Structure
-------------

The top-level testbench ``tb_top`` instantiates ``tmu_top`` with the
parameters of one build and drives it from a case file. One loop in
``tb_top`` generates both clocks and calls the models at fixed offsets within
every period, so the order of all testbench actions is deterministic. The
testbench is built by Verilator with a time precision of 1 fs, random initial
state and assertions enabled.

The files in ``dv/tb`` are listed in the following table.

.. list-table:: Testbench files
   :header-rows: 1

   * - File
     - Content
   * - ``tb_top.sv``
     - clocks, resets, command execution, watchdog, instance of ``tmu_top``
   * - ``tb_pkg.sv``
     - case parser, seeded random streams, output log
   * - ``tb_pins.sv``
     - comparator channel waveforms
   * - ``tb_macro.sv``
     - timing macro: selectors, clear gates, lines, oscillator, level ports
   * - ``tb_apb.sv``
     - APB4 master
   * - ``tb_stream.sv``
     - stream sink with backpressure and a check of the hold rule
   * - ``tb.f``
     - file list of the testbench
   * - ``run_cases.py``
     - builds, runs and checks the cases
   * - ``top.mk``
     - the ``test-top`` target

Clock edge n of ``clk_i`` is placed at n·T and phase-shifted edge n at
n·T + floor(T/4) + s, where s is the phase error of the case (section 3.3).
The actions within cycle n are given in the following table.

.. list-table:: Actions within one cycle
   :header-rows: 1

   * - Offset
     - Action
   * - 0
     - rising edge of ``clk_i``
   * - T/16
     - next case commands, APB and trigger inputs, ``tready_i``
   * - T/8
     - macro controls of cycle n recorded, word of edge n and level for
       phase-shifted edge n presented
   * - T/4 + s
     - rising edge of ``clk_ps_i``
   * - T/3
     - reset assertion and release
   * - 7T/8
     - level for main edge n+1 presented
   * - 15T/16
     - APB response, stream beat and hold rule sampled

3.2 Timing Macro Model
----------------------

The macro model records ``line_sel_o``, ``line_invert_o``, ``line_osc_o`` and
``line_clear_o`` every cycle. The values of cycle k hold from k·T + 1 fs to
(k+1)·T, so a change made by edge k is not seen at edge k itself. A line is
open from the first cycle of its current run of cycles with clear and
oscillator select both low, and its input is zero before that time. Tap i of
the word of edge m is the gated input at m·T minus the sum of the delays of
taps 0 to i. The word is built from the transitions of the gated input, found
by binary search in the cumulative tap delays and the channel waveforms, so
the cost per clock does not grow with the number of taps. A tap whose output
changes within half the capture window of the edge is resolved from a seeded
random stream and logged.

With the oscillator selected in cycle m-1, tap i of the word of edge m is one
when the phase of edge m is at least the sum of the delays of taps 0 to i.
Oscillator words have no capture window.

The level port of each line carries the value to which the next synchronizer
flop resolves, because the level-path offset and the capture window cannot be
shown on one wire that both domains sample. Before main edge n it carries the
selected channel of cycle n-1 at n·T less the offset, and before
phase-shifted edge n the channel of cycle n at n·T + floor(T/4) + s less the
offset. A phase error s of ``clk_ps_i`` thus moves every phase-shifted sampler
of the block by s, which is the phase s of the specification (section 4.2). A
channel change within half the capture window of that time gives a random
value, which is logged.

3.3 Case Files
--------------

A case file holds one command a line. A ``#`` starts a comment, and numbers
are decimal unless prefixed with ``0x``. Header commands set up the run and
are listed in the following table.

.. list-table:: Header commands
   :header-rows: 1

   * - Command
     - Meaning
   * - ``build <COARSE_W> <CAL_HITS_LOG2>``
     - parameters of the simulator the case needs
   * - ``seed <n>``
     - seed of the metastable resolutions and the backpressure
   * - ``period <fs>``
     - clock period T (default 2,777,778)
   * - ``window <fs>``
     - capture window of tap and synchronizer flops (default 0)
   * - ``offset <fs>``
     - level-path offset, by which the level reaches both synchronizers later
       than tap 0 (phase d = -offset), may be negative (default 0)
   * - ``skew <fs>``
     - phase error s of ``clk_ps_i`` against ``clk_i`` + T/4, below T/12 in
       magnitude so that the edge stays between the actions at T/8 and T/3
       (default 0)
   * - ``tap <line> <d0> ... <d255>``
     - delay of every tap of a line in fs, required for all three lines
   * - ``osc <phase0> <num> <den>``
     - oscillator phase at edge n, (phase0 + floor(n·T·num/den)) mod T
   * - ``pin <channel> <time> <level>``
     - channel change at an absolute time (every channel starts low)

Timed commands run in file order. Each waits until the current cycle reaches
its cycle number. APB transfers run back to back, each with a setup and an
access phase. The timed commands are listed in the following table.

.. list-table:: Timed commands
   :header-rows: 1

   * - Command
     - Meaning
   * - ``at <c> write <addr> <data>``
     - write with all strobes, PSLVERR must be low
   * - ``at <c> write_err <addr> <data>``
     - write, PSLVERR must be high
   * - ``at <c> write_strb <addr> <data> <strb>``
     - write with strobes, PSLVERR must be low
   * - ``at <c> read <addr> <expect> <mask>``
     - read, masked data must match and PSLVERR must be low
   * - ``at <c> read_err <addr>``
     - read, PSLVERR must be high
   * - ``at <c> trigger``
     - ``trigger_i`` high for one cycle
   * - ``at <c> tready <1|0|rand> [<p>]``
     - sink always ready, never ready, or ready with probability p/256
   * - ``at <c> tready hold <type> <mode> <n>``
     - sink ready until the first record with this TYPE and MODE field whose
       header is accepted from cycle c on has n beats not yet accepted, then
       never ready
   * - ``at <c> reset main|ps <n>``
     - reset of one domain for n cycles, extending one in progress
   * - ``at <c> irq <0|1>``
     - ``irq_o`` must have this value
   * - ``end <c>``
     - the run stops in this cycle

Both resets are low from time 0 and released at 8T + T/3. Every reset is
asserted and released at T/3 after a clock edge. The sink starts ready.

3.4 Output Files
----------------

The testbench writes one line for each event in the following table.

.. list-table:: Output lines
   :header-rows: 1

   * - Line
     - Event
   * - ``beat <cycle> <tdata> <tlast>``
     - beat accepted in the cycle, data as 16 hexadecimal digits
   * - ``read <cycle> <addr> <data> <slverr>``
     - APB read response, address and data in hexadecimal
   * - ``meta tap <line> <cycle> <tap> <value>``
     - tap capture resolved at random
   * - ``meta sync <main|ps> <line> <edge> <value>``
     - synchronizer sample resolved at random
   * - ``hold <cycle>``
     - first cycle with ``tready_i`` low after a hold
   * - ``error <text>``
     - failed testbench check
   * - ``done <cycle>``
     - the run reached its end command, always the last line

The testbench reports an error for a wrong APB response or ``irq_o`` value, a
wait state from the fourth full cycle after a main reset release, a beat that is
dropped or changed before it is accepted, a case line that is not understood
and a build that does not match the case. A watchdog error ends the run when
the clock passes the end cycle by 1,000 cycles. A read value or ``irq_o``
value that differs from the case is judged again by the checker, which accepts
it when the window of a statistics event allows it (section 2.3).

3.5 Running the Cases
---------------------

``make top`` runs ``dv/tb/run_cases.py`` on every case in ``dv/tests/cases``.
The runner builds one simulator for each pair of build parameters into
``build/top_<COARSE_W>_<HITS>``, runs the cases in parallel with the seed of
the random initial state taken from ``SEED``, and compares every output with
``dv/model/check.py``. A case passes when the simulator exits without an
assertion failure, the output has no error line other than a read or ``irq_o``
value and ends with ``done``, and the checker accepts the records, the read
values and the ``irq_o`` samples. The checker also gives the number of reads
and samples that fell in a statistics event window. A timeout of 300 s, a
missing output and a missing checker are failures. A case listed in
``dv/tests/known_issues.txt`` that fails is reported as XFAIL, and one that
passes as XPASS. The last line gives the number of passed and failed cases,
and the runner exits with 1 when any case failed.

4. Line Profile and Accuracy Budget
===================================

The tap delays are drawn once from the seed ``tynset-taps-1`` and stored in
``dv/tests/cases/tap_profile.txt``. Each line has its own draw. Ordinary taps
lie within 0.3 LSB of the 11 ps nominal, eight taps per line are outliers at
-0.8, -0.7, +1.5, +2.2, +2.8, +3.4, +4.0 and +4.7 LSB, and tap 0 lies within
0.05 LSB of nominal. Every line is 2,816 ps long.

Quantization gives a mean square error per edge of ``sum(w^3) / (12·T)``, where
w runs over the bin widths below T. The budget of the profile is given in the
following table.

.. list-table:: Quantization budget
   :header-rows: 1

   * - Quantity
     - Value
   * - line 0, 1 and 2, per edge
     - 5.33, 5.33 and 5.32 ps rms
   * - interval from line 0 to line 1
     - 7.54 ps rms
   * - interval from line 0 to line 2
     - 7.53 ps rms
   * - target, 10,000 random intervals from 0 to 10 µs
     - 10 ps rms
   * - target, calibrated bin center at 2^23 hits
     - 1.5 ps

5. Cases
========

5.1 Functional Cases
--------------------

The cases are generated by ``dv/model/gen_cases.py`` and committed with it.
The robustness cases (``robust_*``) are checked by the invariants of section
2.6. They run for 107,000 to 575,000 clocks, much of it waiting out the end
bound of the jobs on fast signals before an exact job starts.
All run at COARSE_W 8 and CAL_HITS_LOG2 16 except ``random_linear``, which runs
at COARSE_W 10, and ``probe_regs_value_limit``, which runs at COARSE_W 16. Most
take less than 90,000 clocks. ``probe_regs_missed_sat`` takes about 131,000 and
``probe_regs_value_limit`` about 529,000 and ``probe_cal_stall_order`` about
552,000. ``probe_cal_stream_rate`` takes about 114,000 and
``cal_record_backpressure`` about 281,000. The four cases with two
collections of 2^16 hits (``cal_continuous``, ``cal_reset_pass``,
``cal_swap_requests`` and ``probe_cal_drain_continuous``) take about 135,000
to 138,000. The cases are listed in the following table with the specification
sections and design-review findings that they show.

.. list-table:: Functional cases
   :header-rows: 1

   * - Case
     - Covers
     - Source
   * - ``mode0_rise``
     - rise time on the linear table
     - 6.1, 7.2, 9.1
   * - ``mode1_fall``
     - fall time, inverted lines
     - 6.1
   * - ``mode2_prop``
     - propagation delay up to 40 ns
     - 6.1, 9.1
   * - ``mode3_width``
     - pulse width, stop line armed by the start capture
     - 6.1, 6.3
   * - ``mode4_period``
     - period of an irregular clock, arming edge exempt while settling
     - 6.3
   * - ``mode5_duty``
     - duty cycle with three lines
     - 6.1, 9.1
   * - ``mode6_freq``
     - frequency with three lines
     - 6.1, 9.1
   * - ``ordinal_2_3``
     - start ordinal 2 and stop ordinal 3
     - 6.3
   * - ``negative_rise``
     - stop before start within LEAD, negative rise times
     - 6.3
   * - ``stale_stop``
     - stop discarded when LEAD is exceeded, line 1 re-armed
     - 6.3
   * - ``missing_edge``
     - stop that never arrives, summary with code 2, ERR_INFO, interrupt
     - 6.3, 10
   * - ``trigger_missed_timeout``
     - trigger before any job, then a missing trigger, the queue continues
     - 6.2, 10, review 9
   * - ``trigger_armed``
     - trigger-wait job ignores an earlier edge pair, a trigger during the
       repetitions is missed
     - 6.2, 12
   * - ``abort_waiting``
     - abort of a trigger-waiting job
     - 6.5
   * - ``abort_flush``
     - abort and flush in one write, completed measurements kept
     - 6.5
   * - ``dr1_prop_armed_mid``
     - propagation delay at 20 MHz, armed between a start and its stop
     - 6.3, review 1
   * - ``dr6_period_window``
     - period start 8 ps before a clock edge with a 20 ps window
     - 6.3, 8, review 6
   * - ``dr5_ordinal_after_select``
     - ordinal 2 on a trigger-wait job that takes the lines from calibration
     - 6.2, review 5
   * - ``both_near_edge``
     - start and stop within 20 ps of clock edges, 10 ps window
     - 8
   * - ``period_ordinal3``
     - period over three cycles, start line held until the stop captures
     - 6.3
   * - ``guard_short_pulse``
     - pulse ending in the stop guard window, attempt retried on the next
       pulse, ERR_INFO and ERR_FLAGS empty
     - 6.3, 10
   * - ``queue_full``
     - ninth queued push refused while a job runs, then nine jobs
     - 5, 12
   * - ``bad_descriptor``
     - every invalid descriptor refused, stop ordinal 0 accepted in mode 5
     - 5
   * - ``bad_address``
     - unmapped and misaligned accesses, strobes, reserved bits, W1C,
       interrupt
     - 5
   * - ``backpressure_long``
     - stream held off for 2,600 clocks during a reporting job, one retry
       before the stall, exact counts
     - 6.2, review 3
   * - ``backpressure_random``
     - stream ready 40 cycles in 256
     - 6.2
   * - ``main_reset_mid``
     - main reset with records queued, access in the first cycle after it
     - 2.2
   * - ``ps_reset_mid``
     - phase-shifted reset alone, one coarse error, job continues
     - 2.2, review 10
   * - ``reports_on_off``
     - repeated jobs with and without measurement records
     - 9.2, review 4
   * - ``hist_saturate``
     - histogram end bins at HIST_SHIFT 14 and 0
     - 9.2
   * - ``duty_freq_b2b``
     - duty cycle and frequency jobs back to back at 15 MHz
     - 6.1, review 2
   * - ``coarse_full_range``
     - 2^COARSE_W - 1 clocks accepted, 2^COARSE_W and a saturated span
       give range errors
     - 8, review 8
   * - ``cal_report``
     - calibration with records, then jobs on the calibrated table
     - 7.3, review 14
   * - ``cal_swap_midjob``
     - CAL_SWAP during a job, the job keeps its table
     - 7.3, 12
   * - ``cal_pause``
     - collection paused by a job, invariant checks
     - 7.3
   * - ``random_linear``
     - 300 random intervals at random phases, eight above 255 clocks
     - 7.2, 8, 9.1
   * - ``offset_pos_limit``
     - level-path offset of +300 ps with a 40 ps window, phases at the
       arbiter bounds
     - 4.2, 8, review 7
   * - ``offset_neg_limit``
     - level-path offset of -330 ps, phases at the arbiter bounds
     - 4.2, 8, review 7
   * - ``bubble_narrow_tap``
     - clock edge inside a 2.2 ps tap with a 6 ps window
     - 7.1
   * - ``duty_freq_20mhz``
     - duty cycle and frequency at 20 MHz and 50 % back to back, pulse
       width of 6.5 T
     - 6.3
   * - ``near_edge_main_ps``
     - start and stop within 20 ps of main and phase-shifted clock edges with
       a 40 ps window, both resolutions seen
     - 8
   * - ``late_capture``
     - edges less than one tap-0 width before a clock edge, on the linear and
       the calibrated table
     - 4.1, 7.3, review 12
   * - ``ps_reset_alone``
     - phase-shifted reset over a stop and between a start and its stop,
       access in the first cycle after it
     - 2.2, review 10
   * - ``main_reset_alone``
     - main reset while a stop is awaited, access completing as PREADY first
       rises, a new job afterwards
     - 2.2
   * - ``freq_fastest``
     - frequency at 6 T high and 6 T low with reports off and on
     - 6.3, review 3
   * - ``b2b_tready_low``
     - three jobs back to back with the stream held off for 1,000 clocks
     - 9.2, review 4
   * - ``hist_ends``
     - end bins on both sides at HIST_SHIFT 0 and 20, HIST_SHIFT 47
     - 9.2
   * - ``cal_trigger_resume``
     - trigger-wait job and plain job taking the lines from a collection,
       invariant checks
     - 7.3, review 5
   * - ``cal_continuous``
     - CAL_CONTINUOUS with records, two calibrations in a row
     - 7.3
   * - ``cal_reset_collect``
     - main reset in mid-collection, fresh calibration
     - 2.2, 7.3
   * - ``cal_reset_pass``
     - main reset in mid-pass, job on the linear table, fresh calibration
     - 2.2, 7.3
   * - ``cal_swap_requests``
     - CAL_SWAP ignored while the standby table is linear, CAL_SWAP during
       a job after a second calibration pending until the job ends
     - 7.3, 12
   * - ``bubble_1ps_tap``
     - bubble inside a 1 ps tap with a 6 ps window
     - 7.1
   * - ``prop_stale_lead0``
     - armed between a start and its stop, start one word after a stale stop,
       start in the stop's word, all with LEAD 0
     - 6.3, review 1
   * - ``guard_retry_window``
     - start rise seen in each of cycles R to R+3 after a triggered release,
       one retry and REPS results each, R+4 measured without a retry
     - 6.3, 6.4, 11.2
   * - ``guard_retry_first_rep``
     - 30 single-repetition jobs released from 20 clocks before a start rise
       to 9 clocks into its pulse, 100 ns start period, one result each
     - 6.4, 11.2
   * - ``guard_retry_chained``
     - pulse width retried from a settling window, duty cycle retried from the
       period line's guard window, both in repetition 2
     - 6.3, 6.4
   * - ``guard_retry_timeout``
     - retry whose repetition expires on the timer of its first arm, expiry
       in the cycle of a retry
     - 6.3, 6.4, 12
   * - ``guard_retry_abort``
     - abort in the retry cycle g+2, the discarded attempt counted
     - 6.4, 6.5, 12
   * - ``guard_retry_abort_discard``
     - abort in the discard cycle g+1, no discarded attempt counted
     - 6.4, 6.5, 12
   * - ``guard_retry_expiry_g1``
     - start guard error in R+3 and expiry in g+1, stop seen in g+1 (line 0
       named) and in g+2 (line 1 named), no discarded attempt, relies on a
       capture being seen one clock after its word
     - 6.3, 6.4, 10
   * - ``review_ratio_count_range``
     - duty cycle and frequency with periods of about 300 clocks, beyond the
       coarse range, each with a range error and a zero first payload beat
     - 9.1
   * - ``review_ratio_small_period``
     - a frequency of 2^47 or more from a small PERIOD_FS, and a period of
       zero, both with a range error and a zero first payload beat
     - 9.1
   * - ``review_abort_stalled_stream``
     - ABORT and FLUSH while TREADY is low and the stream holds the records
       of the running job, then a new job
     - 6.5, 11
   * - ``random_mix_1``, ``random_mix_2``, ``random_mix_3``
     - 160 to 240 random jobs each over 130,000 to 270,000 clocks on the
       linear table, all modes, polarities and ordinals 1 to 3, expiries and
       missing edges, retries, aborts, triggers, a full queue with a refused
       push, combined CMD writes, and stream stalls that hold repetitions
       for an assembler slot
     - 5, 6, 7.2, 9, 12
   * - ``reset_random_1``, ``reset_random_2``, ``reset_random_3``
     - mixed jobs with records and random TREADY, twelve or more resets of
       either domain at random cycles and lengths (records held on the stream
       with TREADY raised in reset, a job's arm, queued jobs, a trigger wait,
       one or several measurements, twice in a row), a trigger in a main
       reset, an access and a trigger in the first cycle after each reset, and
       a job after each reset
     - 2.2, 5, 6.2, 12
   * - ``cal_random_1``
     - phase-shifted reset in a calibration or its pass, a job started in the
       pass keeps the linear table, requests in the pass and while the
       exchange is pending, continuous recalibration paused by jobs, exchanges
       with a table from a paused collection (two or four requests in one
       job), main reset in a later collection or pass, CAL_START in the clear
       while a job holds the lines
     - 2.2, 7.3, 12
   * - ``cal_random_2``
     - two main resets in a calibration and in the following clear, CAL_START
       in the clear, phase-shifted reset in the next calibration, CAL_START
       while an exchange is pending, a request in a pass with a calibrated
       standby table, CAL_STOP alone, with CAL_START and in a pass
     - 2.2, 7.3, 12
   * - ``random_window_1``, ``random_window_2``, ``random_window_3``
     - calibration of 2^16 hits, then about 300 random measurements each on
       the calibrated table over about 110,000 clocks, with capture windows
       of 40, 30 and 20 ps and level-path offsets of +280, -300 and -120 ps,
       all modes, polarities and ordinals 1 to 3, edges within 8 ps of main
       and phase-shifted clock edges, of both synchronizer samples and of the
       slip bounds, intervals from negative through zero to 2^COARSE_W + 1
       clocks, bubbles from the window, missing edges, random TREADY and
       measurement records on every job
     - 4.1, 4.2, 6.3, 7.3, 8, 9.1
   * - ``arm_rise_after_capture``
     - frequency, duty cycle and period jobs with start ordinal 2 and a
       level-path offset of +280 ps, where the rise of the last capture of
       each repetition is seen in the arm cycle of the next and is skipped
     - 4.2, 6.3
   * - ``probe_meas_count_limits``
     - 2^COARSE_W - 1 clocks with fine times adding almost a clock, exact,
       and 2^COARSE_W clocks with fine times taking almost a clock off, range
       error, in every mode, rising and falling, negative in mode 2, range
       error as the first measurement of a job
     - 8, 9.1, 9.2
   * - ``probe_meas_span_saturated``
     - spans of 2^(COARSE_W+1) - 1 clocks and more with measurement records
       in modes 2, 4 and 5, negative in mode 2, reported with the saturated
       span, then an ordinary job
     - 8, 9.1
   * - ``probe_meas_round_ties``
     - TAP_NOMINAL of 2^16 and PERIOD_FS of 128, 2^31 + 1 and 2^32 - 1, so
       that interval, high time and period values end in exactly one half on
       both sides of zero, duty cycle and frequency from them
     - 5, 7.2, 9.1
   * - ``probe_meas_expiry_abort``
     - repetitions completing in the cycle of their expiry, a stop seen one
       cycle late, aborts one cycle before, in and after an expiry and the
       last completion, in the completion of a repetition other than the
       last, after a trigger and in its arm cycle, missing lines 1 and 2 of a
       duty cycle, TIMEOUT of 1 and 2
     - 6.3, 6.5, 10, 12
   * - ``probe_meas_trigger_leave``
     - triggers in the cycles around the one in which a job leaves the queue,
       idle and behind a plain job, a job reaching the queue in the cycle the
       previous one ends, all missed, each job then armed by a later trigger
     - 6.2, 12
   * - ``probe_meas_ordinal_high``
     - ordinals 8, 9, 12 and 15 in modes 0 to 6, rising and falling, with
       stop fields that modes 5 and 6 must ignore
     - 5, 6.1, 6.3
   * - ``probe_meas_same_edge``
     - start and stop on one channel and polarity capturing one edge, near
       main and phase-shifted clock edges and the slip bounds, a late capture
       on line 0 only (N of -1), the same with LEAD 0 where the stop is
       discarded and the next pulse measured
     - 4.1, 6.3, 8
   * - ``probe_meas_same_edge_window``
     - one edge on both lines within 12 ps of clock edges and slip bounds
       with a 30 ps window, rising and falling, both resolutions seen
     - 4.1, 8
   * - ``probe_meas_cal_offset_pos``, ``probe_meas_cal_offset_neg``
     - calibration of 2^16 hits, then measurements with a 40 ps window and
       level-path offsets of +305 and -305 ps, edges near both clocks, both
       synchronizer samples and the slip bounds, one edge on both lines, duty
       cycle
     - 4.2, 7.3, 8
   * - ``probe_meas_lead_limits``
     - start seen exactly LEAD and LEAD + 1 clocks after the stop capture
       with LEAD of 5, 300, 600, 2^15 and 65,535, about 134,000 clocks
     - 6.3, 8
   * - ``probe_meas_code_flags``
     - non-monotone words from a start pulse that has fallen by the clock
       edge, overruns on a 2.56 ns line (bin 255), gaps 8 and 9 taps below
       the highest one, a code and a range error in one measurement, rising
       and falling, counts, ERR_INFO and interrupt
     - 7.1, 9.2, 10
   * - ``probe_regs_strobes``
     - every register read while the first access waits for PREADY and after
       a main reset, byte strobes on every RW register and on CMD, writes to
       read-only registers, W1C lanes of ERR_FLAGS and IRQ_STATUS, clears of
       ERR_INFO and MISSED_TRIG with no strobe, ``irq_o`` for each enable
     - 2.2, 5
   * - ``probe_regs_bad_access``
     - unmapped, aliased (high address bits set) and misaligned reads and
       writes, none of which changes CMD, PERIOD_FS, JOB_CTRL, MISSED_TRIG,
       ERR_FLAGS, IRQ_STATUS or IRQ_EN
     - 5
   * - ``probe_regs_refused_cmd``
     - pushes refused by a full queue or an invalid descriptor together with
       ABORT, FLUSH, CAL_START and CAL_STOP, none of which acts, STATUS read
       in the access after each push and flush
     - 5, 12
   * - ``probe_regs_missed_sat``
     - 65,538 missed triggers, MISSED_TRIG holding 65,535, then cleared
     - 5, 10
   * - ``probe_regs_stats_wide``
     - PERIOD_FS at 2^32 - 1, values near ±2^40, sums that need their upper
       beats, an out-of-range first measurement, a job with no valid
       measurement, a negative x0, a single repetition, end bins at
       HIST_SHIFT 0 and 20
     - 9.1, 9.2, 11.2
   * - ``probe_regs_value_limit``
     - COARSE_W 16 and PERIOD_FS at 2^32 - 1, values on both sides of the
       48-bit limit (too large ones reported as zero with a range error),
       HIST_SHIFT 47 and 1
     - 9.1, 9.2
   * - ``probe_regs_hist_shifts``
     - one job for every HIST_SHIFT from 0 to 47, PERIOD_FS scaled to each,
       small negative deviations
     - 9.2
   * - ``probe_regs_fs_ties``
     - PERIOD_FS of 2^15 and 13·2^15, so that femtosecond values tie on both
       signs, in modes 0, 5 and 6
     - 9.1
   * - ``probe_regs_record_codes``
     - missing edges on line 2 (duty cycle) and line 1 (falling frequency),
       a range error in a job that ends with code 0, a missing trigger, an
       abort after two measurements without records, ERR_INFO fields, IRQ
       bits and ``irq_o``
     - 5, 10, 11
   * - ``probe_regs_code_flags``
     - lines of 2,560 ps, so that early edges overrun and carry a code error,
       a code-flagged x0, code and range together, code errors in the duty
       cycle and without records
     - 7.1, 9.2, 10, 11
   * - ``probe_regs_field_limits``
     - channel 15, ordinal 15 on start and stop, TAG 0xFF, LEAD 65,535 and
       TIMEOUT 2^31, 2^31 + 1 and 2^32 - 1
     - 5, 6.3
   * - ``probe_regs_tap_nominal``
     - TAP_NOMINAL at 2^17 and 2^18 - 1, linear centers of 18 bits
     - 7.2, 9.1
   * - ``probe_regs_rep_fields``
     - a range error in repetition 290 and an abort after 360 measurements,
       REP fields above 255
     - 5, 11
   * - ``probe_regs_err_order``
     - an abort and an expiry a few clocks after a range error, which
       ERR_INFO keeps as the first error
     - 5, 10
   * - ``probe_regs_busy_end``
     - STATUS and JOBS_DONE read in the access that follows the end of a job,
       after a completion and after ABORT with FLUSH
     - 5, 6.2
   * - ``trigger_double``
     - a trigger one cycle after the trigger that takes a trigger-waiting
       job, and one in the job's arm cycle, each missed and counted
     - 6.2
   * - ``robust_fast_ready``
     - every mode on signals faster than the minimum signal times (periodic
       pulses of 6.2 to 11 T with lows just over 5 T, trains of 0.3 to 11 T,
       a toggle in every cycle, bursts, glitches and dropouts of 30 to 900
       ps in the release and settling windows), 30 to 300 repetitions, four
       exact jobs, TREADY high
     - 6.3, 6.4, 9, 11
   * - ``robust_fast_random``
     - as ``robust_fast_ready`` with a 30 ps capture window, a level-path
       offset of -300 ps and random TREADY while the fast signals run
     - 4.2, 6.2, 6.3, 8, 11
   * - ``robust_fast_abort``
     - as ``robust_fast_random`` with trigger-wait jobs, random triggers,
       aborts, a flush of two queued jobs, a main reset and a phase-shifted
       reset under the fast signals
     - 2.2, 6.2, 6.5, 12
   * - ``robust_cal_reset``
     - two calibrations with random TREADY in their passes and five
       CAL_SWAP requests around each end, exact jobs on the calibrated
       tables, then a main reset with TREADY high while a calibration record
       is sent and a fresh calibration, all complete records exact
     - 2.2, 7.3, 11
   * - ``robust_cal_race``
     - two calibrations as in ``robust_cal_reset``, then three jobs that
       leave the queue close to the last hit with CAL_SWAP during them: a few
       hits before it with JOB_DONE cleared and the stream held off for 3,000
       clocks, in the pass with random TREADY, and with one hit left and
       CAL_SWAP acting in the cycle after the job leaves
     - 7.3, 12
   * - ``robust_window``
     - 40 jobs with edges within 8 ps of the clock edges, synchronizer
       samples and slip bounds, 40 ps window and +280 ps offset, aborts and
       expiries at captures and at retries, triggers at the end of settling,
       reads of STATUS, ERR_INFO, ERR_FLAGS, IRQ_STATUS and MISSED_TRIG
       around captures
     - 4.2, 6.3, 6.4, 12
   * - ``probe_cal_pass_table``
     - a pass that finishes during a job which left the queue in it: the job
       keeps the linear table, a job queued behind it waits for the exchange
       and measures on the calibrated table, CAL_SWAP in the pass, while the
       exchange is pending, with a linear standby table and together with
       PUSH, FLUSH, ABORT and PUSH with CAL_SWAP in one write, CAL_START
       while a job runs (no hits, CAL_PAUSED), STATUS, CAL_HITS and CAL_DONE
       around each step, three calibrations with main resets between them
     - 5, 6.2, 6.5, 7.3, 12
   * - ``probe_cal_stop_start``
     - CAL_STOP while idle with a CAL_START in its clear, in a collection,
       in a pass and after a calibration (CAL_HITS back to zero), CAL_START
       with CAL_STOP in a collection, CAL_START in a collection and in a
       pass, CAL_SWAP in a pass with a calibrated standby table and while
       idle, CAL_DONE and ``irq_o``, exact records of both calibrations
     - 5, 7.3, 12
   * - ``probe_cal_stream_drops``
     - calibration records behind a stall of 4,500 clocks (CAL_PASS set,
       CAL_DONE and CAL_TABLE_VALID clear until the records leave), then
       TREADY alternating and low for single cycles every 3, 5 and 7 clocks
       over the records and over a reporting job
     - 7.3, 11
   * - ``probe_cal_summary_held``
     - summaries and histograms of two jobs held by a stalled stream while
       an undisturbed calibration runs its pass, sent ahead of its records
     - 7.3, 11.1
   * - ``probe_cal_continuous_job``
     - CAL_CONTINUOUS with the exchange held by a job that left the queue in
       the pass, the next collection starting after the exchange with
       CAL_HITS restarted, CAL_CONTINUOUS cleared before its end
     - 7.3
   * - ``probe_cal_paused_exact``
     - oscillator at one phase, so that every hit of a paused collection
       falls in one bin: collections paused by plain, duty-cycle, triggered,
       expired and aborted jobs, by back-to-back jobs and by pushes written
       with CAL_START, FLUSH, ABORT and CAL_STOP, each record checked
       against an undisturbed collection (invariant checks)
     - 6.5, 7.3, 12
   * - ``probe_cal_stop_paused``
     - CAL_STOP, and CAL_STOP with CAL_START, while a job pauses the
       collection, the restarted collection exact after the job
     - 7.3, 12
   * - ``probe_cal_stall_order``
     - eight rounds of a reporting job and a calibration with records, each
       after a main reset, with the stream held from the job's first
       measurement record until 1,500 clocks after its last. In seven rounds
       the job leaves 4 to 10 hits before the end of the collection, so that
       the first calibration header becomes ready in the design from three
       clocks before the job's summary to three clocks after it. The
       summary and histogram go first in every round. In the last round the
       job leaves in the pass, the first calibration record has started
       before the stall, and the job's records go ahead of the other two.
     - 11.1, 12
   * - ``probe_cal_stream_rate``
     - the waveform of ``target-throughput`` with reports on, CAL_CONTINUOUS
       and CAL_REPORT, the job leaving in the pass and TREADY high one clock
       in eight, 2,000 repetitions, STATUS and CAL_HITS every 1,000 clocks
       (``cal-wait``)
     - 7.3, 11.1
   * - ``cal_record_backpressure``
     - three calibrations with records against results at the full rate:
       TREADY high one clock in nine with a job of 1,500 repetitions, one in
       twelve with eight jobs whose summaries and histograms meet the limit,
       and a stall of 3,000 clocks inside the first record, each wait checked
       against the bounds (``cal-wait``)
     - 11.1, 12
   * - ``probe_cal_pass_drain``
     - STATUS, IRQ_STATUS and ``irq_o`` while TREADY is held low over the last
       beats of the line 2 record (CAL_PASS set, CAL_DONE clear, no exchange),
       and after the stream has accepted them
     - 5, 7.3
   * - ``coarse_sampler_skew_early``, ``coarse_sampler_skew_late``
     - calibration of 2^16 hits, then 63 measurements with a 20 ps window and
       ``clk_ps_i`` 227 ps early with an offset of +100 ps, or 227 ps late
       with -100 ps, which add up to 347 ps with the window, just below T/8.
       Edges lie near fine times of 7T/8 and T/2, in late captures, and at
       both sampling instants, both resolutions seen
     - 4.2, 8, review 7
   * - ``coarse_sampler_skew_random``
     - as ``coarse_sampler_skew_early`` with a window, an offset and a phase
       error drawn from the case's seed within the sampler rule (29 ps,
       -83 ps and +122 ps)
     - 4.2, 8
   * - ``probe_cal_drain_last1``, ``probe_cal_drain_last20``,
       ``probe_cal_drain_last32``
     - TREADY held with 1, 20 and 32 beats of the line 2 record to go, for
       about 1,000, 2,000 and 4,000 clocks: STATUS, IRQ_STATUS, CAL_HITS and
       ``irq_o`` show the pass and the linear table throughout the hold and
       the finished table after it, then a job on that table
     - 7.3, 11.1
   * - ``probe_cal_drain_job_start``
     - a job that leaves and ends while 20 beats of the line 2 record are
       held, on the linear table with its records behind the held beats and
       no exchange at its end, the table active at once after the release
     - 6.2, 7.3, 11.1
   * - ``probe_cal_drain_job_end``
     - a job that leaves while the line 2 record is sent and ends while its
       last 32 beats are held, no exchange pending or made at its end
     - 6.2, 7.3, 11.1
   * - ``probe_cal_drain_continuous``
     - CAL_CONTINUOUS with the last beat of a pass held for 3,000 clocks (no
       collection in the hold, the next one still taking hits 1,500 clocks
       before its end), then a pass held with 32 beats to go while a job
       leaves, released during the job so that the exchange and the third
       collection wait for its end
     - 7.3, 11.1
   * - ``probe_cal_drain_mid``
     - holds with 128 beats of the line 0 record and the last beat of the
       line 1 record to go, the pass finishing after the line 2 record only
     - 7.3, 11.1

5.2 Full-Size Runs
------------------

``gen_cases.py --full --out <folder>`` writes the full-size runs, which are
kept out of the functional set and run at COARSE_W 24 and CAL_HITS_LOG2 23.
``gen_cases.py --reps-max`` writes ``reps_max``, one job of 65,535
repetitions at COARSE_W 8, which takes about 80 s of simulation and as long
again in the model, so it runs as its own make target. The runs are listed
in the following table.

.. list-table:: Full-size runs
   :header-rows: 1

   * - Run
     - Content
     - Make target
   * - ``full_cal_h23``
     - calibration at 2^23 hits with records and the stream ready
     - ``target-cal``
   * - ``full_rms``
     - calibration, then 10,000 random intervals from 0 to 10 µs at random
       phases on the calibrated table
     - ``target-rms``
   * - ``full_coarse_w24``, ``full_coarse_w24_over``
     - one interval of 2^24 - 1 clocks and one of 2^24 clocks
     - ``target-coarse``
   * - ``full_throughput``
     - 250 repetitions of a two-channel interval, 50 ns period, stop 19 ns
       after start, reports on
     - ``target-throughput``
   * - ``reps_max``
     - 65,535 repetitions, reports off
     - ``test-reps-max``

Each target prints one line with its figure against the requirement and fails
when the figure misses it or when the records differ from the model. The
figures are defined as follows.

.. list-table:: Target figures
   :header-rows: 1

   * - Target
     - Figure
     - Requirement
   * - ``target-cal``
     - largest error of a calibrated center against the true center, over
       every bin with hits below T, and the clocks from the CAL_START access
       phase to the acceptance of the last calibration beat
     - 1.5 ps, 2^23 + 1,000 clocks
   * - ``target-rms``
     - rms error of the valid intervals against the true edge times
     - 10 ps over 10,000 intervals
   * - ``target-coarse``
     - the 2^24 - 1 clock interval bit-exact with no flag and within half a
       clock of the truth, range error at 2^24 clocks
     - exact count, range error
   * - ``target-throughput``
     - mean clocks between the headers of consecutive measurement records
     - 18 clocks (20 M/s) over at least 200 records

The results of the last run are given in the following table.

.. list-table:: Target results
   :header-rows: 1

   * - Target
     - Result
   * - ``target-cal``
     - largest bin-center error 0.021 ps, last calibration beat accepted
       8,389,408 clocks after the CAL_START access (2^23 + 800), pass
   * - ``target-rms``
     - 7.602 ps rms over 10,000 valid intervals on the calibrated tables,
       pass
   * - ``target-coarse``
     - 2^24 - 1 clocks bit-exact with no flag, 32 ps from the truth on the
       linear table, 2^24 clocks give a range error, pass
   * - ``target-throughput``
     - 18.000 clocks per record (20.00 M/s) over 250 records, pass
   * - ``test-reps-max``
     - 65,535 repetitions, summary and histogram as predicted, pass

6. Cover Points
===============

The cover points of the top level are given in the following table with the
cases that reach them.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Cases
   * - each mode 0 to 6 completes a job
     - ``mode0_rise`` to ``mode6_freq``
   * - ordinal above 1 on start and on stop
     - ``ordinal_2_3``, ``period_ordinal3``, ``dr5_ordinal_after_select``
   * - negative interval, stop discarded after LEAD
     - ``negative_rise``, ``stale_stop``, ``prop_stale_lead0``
   * - start captured in the cycle a stale stop is discarded
     - ``prop_stale_lead0``
   * - minimum high and low times (6 T) in modes 3, 5 and 6
     - ``duty_freq_20mhz``, ``freq_fastest``
   * - late capture (fine time at or above T)
     - ``late_capture``, ``dr6_period_window``, ``both_near_edge``
   * - randomly resolved tap and synchronizer samples, both values
     - ``near_edge_main_ps``, ``dr6_period_window``, ``offset_pos_limit``
   * - phase error of ``clk_ps_i`` of either sign at the sampler rule's limit
     - ``coarse_sampler_skew_early``, ``coarse_sampler_skew_late``
   * - bubble in a resolved word
     - ``bubble_1ps_tap``, ``bubble_narrow_tap``
   * - guard error in a guard window
     - ``guard_short_pulse``, ``backpressure_long``, ``guard_retry_window``,
       ``guard_retry_first_rep``, ``guard_retry_chained``
   * - range error by count and by saturated span
     - ``coarse_full_range``, ``full_coarse_w24_over``
   * - coarse error from a phase-shifted reset, and a reset between two
       edges without one
     - ``ps_reset_mid``, ``ps_reset_alone``
   * - job end codes 0, 1, 2 and 11
     - ``mode2_prop``, ``trigger_missed_timeout``, ``missing_edge``,
       ``abort_waiting``
   * - APB errors 7, 8 and 9
     - ``queue_full``, ``bad_descriptor``, ``bad_address``
   * - missed trigger while idle and while a job runs
     - ``trigger_missed_timeout``, ``trigger_armed``
   * - flush of queued jobs
     - ``abort_flush``
   * - assembler slots exhausted by backpressure
     - ``backpressure_long``
   * - job waiting for a statistics bank
     - ``b2b_tready_low``
   * - histogram bins 0 and 63 reached, HIST_SHIFT 0 and 47
     - ``hist_saturate``, ``hist_ends``
   * - calibration finished, paused, swapped at a job boundary, CAL_SWAP
     - ``cal_report``, ``cal_pause``, ``cal_swap_midjob``,
       ``cal_swap_requests``
   * - calibration record due behind a stream that does not drain,
       histogram let through
     - ``cal_record_backpressure``, ``probe_cal_stream_rate``
   * - collection paused by a trigger-wait job, continuous recalibration
     - ``cal_trigger_resume``, ``cal_continuous``
   * - main reset with records outstanding, in mid-measurement, in
       mid-collection and in mid-pass
     - ``main_reset_mid``, ``main_reset_alone``, ``cal_reset_collect``,
       ``cal_reset_pass``
   * - access in the first cycle after each reset
     - ``main_reset_alone``, ``ps_reset_alone``
   * - largest repetition count
     - ``reps_max``

A code error (non-monotone word or overrun) is produced at the top level by
``probe_meas_code_flags`` from words that the line model forms without a
capture window, and by the decoder's unit tests.

7. Running
==========

The cases are regenerated by ``python3 dv/model/gen_cases.py`` and checked
without writing by ``python3 dv/model/gen_cases.py --check``. One run is
checked by ``python3 dv/model/check.py <case> <out>``, which exits with zero on
a pass. On a failure it prints the first record that differs, with the
stimulus that produced it and the expected and seen values field by field.
The option ``--warnings`` prints the model's timing warnings for the run,
``--metrics`` its accuracy against the line truth, and ``--target <name>`` the
figure of a full-size target. Cases that are expected to fail are listed in
``dv/tests/known_issues.txt`` with a reason.

The full-size runs are make targets in ``dv/tests/targets.mk``, which the top
Makefile includes. ``make targets`` runs ``target-cal``, ``target-rms``,
``target-coarse`` and ``target-throughput``, which can run in parallel
(``make -j 4 targets``). They share one simulator, built once into
``$(BUILD)/targets`` by ``run_cases.py --build-only`` and used through
``--no-build``. ``dv/tests/run_target.sh`` generates a run's case, runs it
through ``run_cases.py`` and prints the ``TARGET`` line. ``make test-reps-max``
builds its own simulator into ``$(BUILD)/reps_max``.

8. Unit Tests, Proofs, Mutants and Coverage
===========================================

8.1 Unit Tests
--------------

The hardest units have testbenches of their own. Each is self-checking, with
expected values from a model written in the testbench or from Python vectors,
and each runs from random initial state with assertions on. They are listed
in the following table.

.. list-table:: Unit tests
   :header-rows: 1

   * - Target
     - Unit
     - Content
   * - ``test-regfile``
     - register file, job queue
     - every register and access type, strobes, bad addresses, full queue,
       error priority, clears racing events, resets in traffic
   * - ``test-edge-seq``, ``test-edge-seq-order``
     - sequencer, line controllers
     - every mode, ordinals, guard and settling rules, stale stops,
       timeouts, triggers, aborts, credits, minimum times, throughput of one
       measurement per 18 clocks, repetitions every 6 and 7 clocks that reuse
       each slot at the arm limit, with the progress and order checkers bound
   * - ``test-decoder``
     - thermometer decoder
     - random words with bubbles, zero and full words, overrun, window 8 and 9
   * - ``test-coarse``, ``test-arbiter``
     - coarse counters, arbiter
     - two related clocks, edges near both clock edges, resets of each domain,
       the arbiter rule against true edge times
   * - ``test-cal``
     - calibration
     - histograms and centers against a model, back-to-back hits, pause and
       resume, swaps at job boundaries, reset in a collection and a pass, the
       pass held until a model of the output buffer has sent its last record
       beat
   * - ``test-assembler``, ``test-mul``, ``test-div``
     - assembler, multiplier, divider
     - every mode with exact rounding, credit stalls, operand corners against
       Python fractions
   * - ``test-stats``
     - statistics, stream output
     - several jobs with long stalls, extreme deviations, record order,
       calibration records behind results at one in 18 clocks with TREADY
       high one clock in ten, the statistics beats taken past a waiting
       calibration header, at most 57, and the flag of calibration beats held
       in the output FIFO against the beats taken and sent

``test-coarse`` drives random levels on the three lines with both clocks
running and checks every stamp pair against a model of the synchronizers of
both domains. The reset windows of section 2.2 of the specification are
written in the testbench. After a phase-shifted reset, the rises seen from A-3
to B+8 must carry a coarse error and those seen in A-4 and B+9 may carry one.
After a main reset, PREADY first rises in the cycle after ``tmu_coarse``
leaves reset, so the rises seen up to 9 cycles after that release must carry
a coarse error and those seen 10 and 11 cycles after it may carry one. Every
other rise must be paired with the phase-shifted stamp
of its own edge.

The random traffic is then held, and each reset is placed while a stamp is in
one stage of its crossing into the main domain. Before the reset is asserted,
the testbench reads the stage from the design hierarchy and fails if the stamp
is not there. The stages and the expected outcome of the rise that owns the
stamp are given in the following table (A as above, T the clock period).

.. list-table:: Resets placed in the stamp crossing of test-coarse
   :header-rows: 1

   * - Stage
     - Reset placed
     - Phase-shifted reset
     - Main reset
   * - phase-shifted stamp flop, before the main edge that samples it
     - 10, 30 and 60 ps and T/2 before that edge
     - coarse error (rise in A-2 or A-1)
     - pair dropped
   * - capture flop, arrival seen
     - 10 ps and T/2 before the next main edge
     - coarse error (A-3 or A-2)
     - pair dropped
   * - arrival history, before the match
     - 10 and 30 ps before the edge that starts the match cycle
     - coarse error (A-3)
     - pair dropped
   * - arrival history, in the match cycle
     - T/2 before the next main edge
     - either (A-4)
     - not run
   * - matched pipeline, waiting for the reset flag
     - 10 and 60 ps and T/2 before the next main edge
     - delivered with its stamp (A-5 or A-6)
     - pair dropped

Each case also places rises on the other lines at the end of the window and
after it. For a phase-shifted reset these are seen in B+8, which must carry a
coarse error, and in B+10, which must be delivered. For a main reset a level
that rises during the reset is seen two cycles after the release, and rises
are placed 9, 11 and 12 cycles after the release. The first two must carry a
coarse error, the third may carry one, and the last must be delivered with its
own stamp, not with the stamp that was crossing when the reset was asserted.
A rise that is delivered anywhere in the optional windows must carry the stamp
of its own edge. After the directed
cases the random traffic resumes. The two counters are compared in every
cycle from 10 cycles after the release of either reset.

Each unit test builds its own simulator, and nearly all of its time is the C++
compile of the model and of the Verilator runtime library, which every build
compiles again. With ``JOBS=2`` on a shared machine at a load of 7 to 16, a
unit test takes from 13 s (``test-arbiter``) to 40 to 51 s
(``test-assembler``), and ``test-stats``, ``test-div`` (two builds) and
``test-cal`` take 28 to 37 s. ``test-cal`` has the longest simulation, about
3 s.

Lighter optimization of the C++ compile was measured on ``test-assembler``
and ``test-cal``. Each setting was passed to the model build through
Verilator's ``-MAKEFLAGS`` option, added to ``VSIM_FLAGS`` on the make command
line, and the settings were run back to back twice in reversed order. The
build time is the one that Verilator reports, and the simulation time is the
wall time of the run. The results are given in the following table.

.. list-table:: Unit test build and simulation times with JOBS=2
   :header-rows: 1

   * - Setting
     - ``test-assembler`` build
     - ``test-cal`` build
     - ``test-cal`` simulation
   * - shipped (``OPT_FAST`` and ``OPT_GLOBAL`` at -Os)
     - 37.5 to 43.4 s
     - 23.4 to 26.8 s
     - 2.7 to 3.2 s
   * - ``OPT_GLOBAL=-O0``
     - 38.3, 41.4 s
     - 24.9, 26.9 s
     - 8.8, 9.1 s
   * - ``OPT_FAST=-O1 OPT_GLOBAL=-O0``
     - 38.1, 42.2 s
     - 24.0, 24.4 s
     - 7.6, 8.1 s
   * - ``OPT_FAST=-O0 OPT_GLOBAL=-O0``
     - 29.9, 31.3 s
     - 18.0, 19.5 s
     - 14.7, 15.4 s
   * - ``OPT_FAST=-O1``
     - 38.8, 43.0 s
     - 23.5, 25.5 s
     - 2.5, 3.3 s
   * - ``OPT_FAST=-O0``
     - 32.4, 34.7 s
     - 21.4, 22.7 s
     - 7.9, 8.7 s
   * - ``OPT_GLOBAL=-O1``
     - 40.2, 41.3 s
     - 23.9, 26.2 s
     - 1.7, 2.8 s
   * - ``OPT_FAST=-O1 OPT_GLOBAL=-O1``
     - 36.0, 40.6 s
     - 23.9, 26.6 s
     - 2.3, 2.4 s
   * - ``VM_PARALLEL_BUILDS=0`` (one compile unit, no precompiled header)
     - 39.5, 43.5 s
     - 22.4, 24.3 s
     - 2.6, 3.0 s

No setting was kept. Only model code at -O0 shortens the build by more than
the spread of the runs, by 6 to 13 s on ``test-assembler``, and it makes the
``test-cal`` simulation 3 to 5 times slower, so that ``test-cal`` as a whole
takes longer. The runtime library at -O0 alone triples that simulation. The
settings at -O1 use as much compile time as -Os. The models are already
built for one thread.

8.2 Proofs
----------

``make formal`` runs the SymbiYosys proofs in the following table. Each
property is also written as concurrent SVA that runs in the unit tests.

.. list-table:: Proofs
   :header-rows: 1

   * - Target
     - Size
     - Property
     - Result
   * - ``formal-arbiter``
     - 8-bit counters, T of 64 steps
     - with symbolic edge times, fine values, capture window, phases d and s
       of both samplers in either sign under the sampler rule, and either
       resolution of both synchronizers, the corrected count equals the true
       count
     - unbounded, k-induction
   * - ``formal-line-ctrl``
     - one line controller
     - the gate opens only on a low level, one capture per arm, a capture
       only with the gate open
     - unbounded, PDR
   * - ``formal-edge-seq``
     - TIMEOUT up to 255, REPS up to 15, 4-bit coarse counter
     - a repetition completes or ends the job within TIMEOUT, a trigger wait
       ends within TIMEOUT, a job ends within its budget, the end token
       follows within 9 cycles when a slot is held, a repetition is armed
       only into a free slot
     - unbounded, k-induction at depth 11
   * - ``formal-edge-seq-order``
     - sequencer
     - in modes 0 to 2 the stop line is released only after the start line
     - unbounded, PDR
   * - ``formal-cal``
     - calibration control with free RAM data
     - no lookup reads a table that a pass is writing
     - unbounded, k-induction

The harness of ``formal-arbiter`` places the main sampler of a line at phase d
and the phase-shifted one at T/4 + d + s (later is positive), with d, s and
the capture window w as symbolic constants in steps of T/64. A level change
within w of a sampling instant, on either side, resolves either way. A window
of width w placed anywhere around the instant lies within that reach, so the
proof covers the rule for any placement, and the rule is tight for a window on
one side of the instant. The harness assumes the sampler rule of the
specification (section 4.2) as a clocked assumption for Yosys and as
concurrent SVA in ``test-arbiter``, which draws d and s at random within the
rule. Run with other assumptions, the proof fails once \|d\| + \|s\| + w
reaches T/8 (both samplers early), so the rule is the tightest bound on the
magnitudes. For signed d and s within ±T/4 it passes while d + w ≤ T/8,
w - d - s < T/8 and d + s + w ≤ T/4, and fails one step past any of these
bounds. The harness takes the fine values as exact, and the proof takes about
37 s.

The top-level cases model s as the phase error of ``clk_ps_i``. Their window
of width W is centred on the sampling instant and reaches W/2 on each side, so
the cases meet the rule with W/2 to spare. The cases at the limit of the rule
run on a calibrated table, because the error of the linear table near 7T/8
(about 20 ps on line 1 of the tap profile) adds to the sum of the rule.

The block's own part of s is measured on the layout of ``tmu_coarse`` alone
(``make pnr-tmu_coarse``), whose clock trees drive only the unit's flops. For
every level port, at both corners and both delay kinds,
``syn/pnr_corners.tcl`` takes the phase of each synchronizer's first stage as
its clock arrival less its data arrival and writes the phase-shifted phase
less the main one, and ``scripts/pnr_report.py`` fails the run above T/32 or
on a missing line. No run builds the clock trees of the whole block, so the
insertion delays that set this part of s in ``tmu_top`` are not measured.

The induction of ``formal-edge-seq`` closes at depth 11 for TIMEOUT up to 15
as well as up to 255, because its lemmas tie every captured edge of a busy
slot, open or done, to its count and stamp pair in flight. The covers of the
same target run at TIMEOUT up to 15 and REPS up to 3.

8.3 Mutants
-----------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, one line each, as
old text, new text and the test that must catch it. ``scripts/mutants_draw.py``
drew the lines with ``shuf`` from a fixed random source across the units and
took each fault from a fixed list of operators, half of the rows in control
logic. ``make mutants`` applies each row to a copy of the tree and runs its
test. A row whose mutated line does not elaborate in slang left the table and
is recorded in ``dv/mutants/removed.tsv``. Survivors listed in
``dv/mutants/equivalent.tsv`` pass only when eqy proves them equal to the
design in the same run. Two rows are proved equal this way (a truncated slice
and an assertion line of a formal checker), and no row is waived.

8.4 Coverage
------------

``make coverage`` builds every unit test, every case and the largest
repetition run with Verilator line and user coverage into ``build/cov``,
merges the results and runs ``scripts/coverage_report.py``. The report gives
line and branch coverage of each RTL file and in total and lists the lines
not reached. It fails below 90% of lines or branches, on a cover point of
section 6 that is not hit, and on any failed run. Exclusions are listed with
their reasons in ``dv/coverage/exclusions.txt``.

9. Gate-Level Checks
====================

Two checks run on the netlist that ``make synth-tmu`` writes
(``build/syn/results/asap7/tmu/base/1_2_yosys.v``), which is synthesized at
the shipped sizes (COARSE_W 24, CAL_HITS_LOG2 23). ``make gate`` runs both,
and neither runs synthesis. The standard cells are simulated with the RVT
models and ``empty.v`` of the ASAP7 platform's ``verilog/stdcell`` folder. The
two macros are simulated with models of their own in ``dv/gate``, written from
the pin lists and timing arcs of the platform's LEF and Liberty files and given
in the following table.

.. list-table:: Macro models
   :header-rows: 1

   * - Macro
     - Ports
     - Behaviour at a rising clock edge
   * - ``fakeram7_256x32``
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in`` (8), ``wd_in`` (32),
       ``rd_out`` (32)
     - with ``ce_in`` high, a write stores ``wd_in`` and a read loads
       ``rd_out``. ``rd_out`` holds through writes and idle cycles.
   * - ``fakeregfile_128x64``
     - ``wclk``, ``wen_in``, ``waddr_in`` (7), ``wdata_in`` (64),
       ``wmask_in`` (64), ``rclk``, ``ren_in``, ``raddr_in`` (7),
       ``rdata_out`` (64)
     - a write stores the bits selected by ``wmask_in``. A read loads
       ``rdata_out`` and returns the old word when both ports meet on one
       address at a shared edge. ``rdata_out`` holds while ``ren_in`` is low.

In four-state simulation an unknown enable, write enable or address makes the
read data unknown and the addressed word (every word, for an unknown address)
unknown.

A gate-level target passes only on its pass line. ``gate-flops`` and
``gate-reset`` need a log line that starts with ``gate-flops: PASS`` or
``gate-reset: PASS``. ``gate-sim`` needs ``run_cases.py`` to pass its case,
which takes a clean exit of the simulator, a ``done`` line in its output and
the agreement of ``check.py``, and the list of known issues is not read for
it. Each target also fails when:

- ``FLOW_HOME`` does not hold the ASAP7 platform,
- the netlist is missing or empty, or holds no module ``tmu_top``,
- Icarus or Verilator is missing, or the simulator does not build,
- the simulation ends with an error or runs past its time limit.

9.1 Case on the Netlist
-----------------------

``make gate-sim`` runs one case through the top-level testbench of section 3
on the netlist. No functional case is built at the shipped sizes, so
``dv/gate/gate_case.py`` writes ``gate_cal_prop`` with the case builder of
``gen_cases.py`` into ``build/gate/cases``. The case runs a calibration of
2^23 hits per line with CAL_REPORT set, reads STATUS, and then runs one
propagation-delay job (mode 2) of 16 repetitions on the calibrated tables.
The start phases lie within 0.02 T of the arbiter decision bounds at 0, T/2,
3T/4 and 7T/8. The run passes through the sequencer, the decoders, the coarse
counters and arbiter, calibration and the table lookup, the multiplier,
statistics and the stream, and it is checked by ``check.py`` like every case.

``run_cases.py`` builds the simulator with the file list
``build/gate/gate.f`` in place of ``rtl/tmu.f``. The list holds the cell
models, the macro models, the netlist with its module renamed to
``tmu_top_netlist``, and ``dv/gate/tmu_top.sv``, which stands in for the
parameterized top that ``tb_top`` instantiates and stops the build when the
case asks for other parameters. The stamp-pair signals that ``tb_top`` reads
for a coverage count are tied low in it, because the netlist keeps no named
net for them.

Verilator evaluates the platform's table-based flop models (user-defined
primitives) at about 50 clocks a second on this netlist, so a calibration
would take about two days. The run therefore leaves out the platform's
sequential cell file and uses two-state models in ``dv/gate`` of the two flop
cells that the netlist contains (``DFFHQx4_ASAP7_75t_R`` and
``DFFASRHQNx1_ASAP7_75t_R``). A netlist with any other sequential cell does not
build. Every combinational cell is the platform's own model. ``make
gate-flops``, which ``gate-sim`` runs first, loads both the models and the
platform's cells in Icarus and fails unless they give the same outputs over
20,000 random clock, data, reset and set steps. The first five steps are not
compared, and SETN rises only while RESETN is high, because the model leaves
that case out. The simulator starts from random state
(``+verilator+rand+reset+2``), which stands in for unknown values in a
two-state simulator. The simulation is allowed ``GATE_SIM_TIMEOUT`` seconds
(14,400 by default), and its check as long again. The Verilator build has no
time limit.

9.2 Reset from Unknown State
----------------------------

``make gate-reset`` simulates the netlist in Icarus with the platform's cell
models, its flops included, so every flop and macro word starts unknown. The
testbench ``dv/gate/tb_gate_reset.sv`` drives ``clk_i`` at 360 MHz and
``clk_ps_i`` a quarter period later. Both resets are low from time 0 and rise
at 8T + T/3, as in the top-level testbench. The APB is idle, ``tready_i`` is
high, ``trigger_i`` is low, and the line words and levels are zero.

From the release on, the following outputs are sampled at 15T/16 of every
cycle for 257 cycles, which covers the first PREADY and the histogram clear of
section 2.2 of the specification: ``pready_o``, ``pslverr_o``,
``tvalid_o``, ``tlast_o``, ``irq_o`` and every bit of ``line_sel_o``,
``line_invert_o``, ``line_osc_o`` and ``line_clear_o`` (26 bits). A bit that
is X or Z in any cycle fails the check, and the log names it with its first
cycle and the number of cycles in which it was unknown. ``prdata_o`` and
``tdata_o`` are data and are not checked. The simulation is allowed
``GATE_RESET_TIMEOUT`` seconds (1,800 by default).

9.3 Results
-----------

The results in the following table were taken on the netlist of 117,202 cells
and nine macros that ``make synth-tmu`` wrote from this tree.

.. list-table:: Gate-level results
   :header-rows: 1

   * - Target
     - Result
     - Run time
   * - ``gate-flops``
     - pass, 20,000 steps with no difference
     - under 1 s
   * - ``gate-sim``
     - pass, 21 records (829 beats) and both APB reads as predicted by the
       model over 8,390,958 clocks
     - about 50 min to build with ``GATE_SIM_JOBS=3`` and 38 min to
       simulate (about 3,700 clocks a second), both beside layouts and the CI
       steps at a load average of about 25
   * - ``gate-reset``
     - pass, all 26 control output bits known in the 257 cycles from the
       release
     - about 1 min, Icarus build included
