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
testbench error, reaches its end, and carries exactly the predicted record
sequence.

Expected values never come from the design. APB read expectations in the cases
are computed by the model when the cases are generated.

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
     - pin levels, gated lines, captured words, synchronizer samples,
       oscillator phases and calibration histograms
   * - ``dv/model/tmu_model.py``
     - registers, queue, job life, per-line edge sequence, table swap and
       calibration, run cycle by cycle with idle stretches skipped
   * - ``dv/model/tmu_records.py``
     - fine tables, interval and ratio rounding with fractions, statistics,
       histogram and record packing
   * - ``dv/model/check.py``
     - comparison of a run with the prediction
   * - ``dv/model/gen_cases.py``
     - tap profile and case generator

2.2 Measurement Rules
---------------------

A line's word in cycle n is computed from the gated line input: the selected
level after invert, zero before the release of the clear and zero again after
it closes. Tap i reads the input as it was the sum of delays 0 to i earlier,
and a tap listed as randomly resolved takes the recorded value. The capture is
the first word after the release with any tap set, and its cycle K is the
capture clock. The coarse count of a measurement is the difference of the
capture clocks of stop and start, which is the value the arbiter must
reconstruct. The fine time is the active table's center of the ones count.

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
   * - PUSH access to the job leaving the queue
     - 2 clocks
   * - word of a capture to the capture being seen
     - 1 clock
   * - phase-shifted reset release to the end of its coarse-error window
     - 12 clocks
   * - end of a job to the next job leaving the queue
     - 2 clocks
   * - end of collection to a finished calibration
     - 300 clocks, 800 with CAL_REPORT

2.4 Calibration Prediction
--------------------------

The oscillator step is ``m / 2^H`` of a period with m odd and H equal to
CAL_HITS_LOG2 (m is 40,503 at H = 16). The phase sequence then repeats every
2^H clocks and visits every point ``floor(r·T / 2^H)`` once, so the histogram of
any 2^H consecutive words does not depend on the cycle in which collection
starts. Calibrations that are paused by a job are checked by invariants
instead: 2^H hits in total, centers that follow from the reported hits by the
formula of the specification, and centers that never decrease.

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
n·T + floor(T/4). The actions within cycle n are given in the following table.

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
   * - T/4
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
phase-shifted edge n the channel of cycle n at n·T + floor(T/4) less the
offset. A channel change within half the capture window of that time gives a
random value, which is logged.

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
     - level-path offset d, may be negative (default 0)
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
   * - ``error <text>``
     - failed testbench check
   * - ``done <cycle>``
     - the run reached its end command, always the last line

The testbench reports an error for a wrong APB response or ``irq_o`` value, a
wait state from the fourth full cycle after a main reset release, a beat that is
dropped or changed before it is accepted, a case line that is not understood
and a build that does not match the case. A watchdog error ends the run when
the clock passes the end cycle by 1,000 cycles.

3.5 Running the Cases
---------------------

``make top`` runs ``dv/tb/run_cases.py`` on every case in ``dv/tests/cases``.
The runner builds one simulator for each pair of build parameters into
``build/top_<COARSE_W>_<HITS>``, runs the cases in parallel with the seed of
the random initial state taken from ``SEED``, and compares every output with
``dv/model/check.py``. A case passes when the simulator exits without an
assertion failure, the output has no error line and ends with ``done``, and
the checker accepts the records. A timeout of 300 s, a missing output and a
missing checker are failures. A case listed in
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

The model's own prediction of the full-size runs gives 7.60 ps rms over
10,000 intervals and a largest bin-center error of 0.021 ps. These figures
come from the model alone. The full-size runs have not been run against the
design.

5. Cases
========

5.1 Functional Cases
--------------------

The cases are generated by ``dv/model/gen_cases.py`` and committed with it.
All run at COARSE_W 8 and CAL_HITS_LOG2 16 except ``random_linear``, which runs
at COARSE_W 10. Each takes at most 90,000 clocks. The cases are listed in the
following table with the specification sections and design-review findings
that they show.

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
     - 6.4
   * - ``abort_flush``
     - abort and flush in one write, completed measurements kept
     - 6.4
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
     - pulse ending in the settling window, guard error and its ERR_INFO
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
     - stream held off for 2,600 clocks during a reporting job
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

5.2 Full-Size Runs
------------------

``gen_cases.py --full --out <folder>`` writes the three full-size runs, which
are kept out of the functional set. ``full_cal_h23`` calibrates at 2^23 hits
with records, ``full_rms`` calibrates and then measures 10,000 random
intervals from 0 to 10 µs (about 27 million clocks), and ``full_coarse_w24``
measures 2^24 - 1 clocks. ``check.py --metrics`` prints the rms interval error
and the largest bin-center error of a run against the line truth.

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
     - ``negative_rise``, ``stale_stop``
   * - late capture (fine time at or above T)
     - ``dr6_period_window``, ``both_near_edge``
   * - randomly resolved tap and synchronizer samples
     - ``dr6_period_window``, ``both_near_edge``, ``offset_pos_limit``,
       ``bubble_narrow_tap``
   * - guard error in a settling window
     - ``guard_short_pulse``
   * - range error by count and by saturated span
     - ``coarse_full_range``
   * - coarse error from a phase-shifted reset
     - ``ps_reset_mid``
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
   * - histogram bins 0 and 63 reached
     - ``hist_saturate``
   * - calibration finished, paused, swapped at a job boundary, CAL_SWAP
     - ``cal_report``, ``cal_pause``, ``cal_swap_midjob``
   * - main reset with records outstanding
     - ``main_reset_mid``

A code error (non-monotone word or overrun) cannot be produced at the top level
by the line model without a metastable pattern that the testbench draws at
random, so it is covered by the decoder's unit tests only.

7. Running
==========

The cases are regenerated by ``python3 dv/model/gen_cases.py`` and checked
without writing by ``python3 dv/model/gen_cases.py --check``. One run is
checked by ``python3 dv/model/check.py <case> <out>``, which exits with zero on
a pass. On a failure it prints the first record that differs, with the
stimulus that produced it and the expected and seen values field by field.
The option ``--warnings`` prints the model's timing warnings for the run.
Cases that are expected to fail are listed in ``dv/tests/known_issues.txt``
with a reason.
