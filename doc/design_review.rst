==============================
Tynset-TMU Design Review
==============================

1. Scope
========

The plan of the block was reviewed before design work by reviewers who had no
part in it and who were given only the requirements and the plan. Each
finding below was shown with a concrete failing case. The plan was then fixed,
and the fix is part of the specification. A second reading of the plan and the
requirements added the cases of section 3. A case named in the last column is
a top-level case in ``dv/tests/cases`` unless it names a unit test (``make
test-<unit>``), a proof (``make formal-<unit>``), a full-size target run
(``make target-<name>``), or a synthesis, layout or gate-level run (``make
synth-<block>``, ``make pnr-<unit>``, ``make gate-<check>``).

2. Findings of the First Review
===============================

Every finding of the first review was rated serious. The findings are listed
in the following table.

.. list-table:: First review
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Propagation delay at 20 MHz, stop 19 ns after start, job armed at 5 ns.
       The stop line is released at once and captures the stop of the
       previous cycle, so every repetition reports -31 ns.
     - serious
     - The stop line is released only in a cycle after the start line's
       release in the same repetition.
     - ``dr1_prop_armed_mid``, ``test-edge-seq`` (assertion
       ``a_release_order``), ``test-edge-seq-order``,
       ``formal-edge-seq-order``
   * - 2
     - Duty cycle at 20 MHz. Restarting the coarse counters per measurement
       moves the origin while lines re-arm one by one, and the period comes
       out as 4 clocks.
     - serious
     - Free-running counters in both domains, aligned at reset, and a stamp
       per edge. Line 0 re-arms only after every line of the repetition has
       captured.
     - ``duty_freq_20mhz``, ``duty_freq_b2b``, ``mode5_duty``, ``mode6_freq``,
       ``test-coarse``
   * - 3
     - Frequency at 40 MHz with per-measurement reports off. The iterative
       divider needs more clocks than a measurement, its holding slot
       overflows and a result is lost.
     - serious
     - A repetition is armed only with one of 4 assembler slots, returned
       when the result pipeline takes the token. Downstream units use
       valid/ready.
     - ``test-assembler`` (frequency tokens back to back, output stalled for
       400 clocks), ``freq_fastest`` (reports off at the fastest legal
       rate), ``reports_on_off``, ``backpressure_long``
   * - 4
     - Jobs A, B and C with TREADY low. B's totals cannot drain, and C's first
       result is added to them or dropped.
     - serious
     - Two statistics banks. A job starts only when a bank is free.
     - ``b2b_tready_low``, ``backpressure_long``, ``test-stats`` (three jobs
       behind a 1,500-clock stall)
   * - 5
     - Trigger-wait job with ordinal 2. For the synchronizer latency after the
       select change the level still shows the oscillator, a phantom rise is
       counted, and the wrong edge is measured.
     - serious
     - The lines are taken when a job leaves the queue, a settling time of 4
       clocks follows every select change, and the trigger arms after a fixed
       delay.
     - ``dr5_ordinal_after_select``, ``trigger_armed``
   * - 6
     - Period mode, start edge within 20 ps before a clock edge. The stop line
       is armed by the start capture while its own synchronizer still reads
       low, and the gate opens on a high level.
     - serious
     - A chained line of the same source settles for 4 cycles, and every
       rise before its release that is not counted gives a guard error.
     - ``dr6_period_window``, ``near_edge_main_ps``, ``test-edge-seq``,
       ``formal-line-ctrl``
   * - 7
     - An offset of +400 ps between the level path and tap 0. An edge with
       f = 2,450 ps gets a slip of -1 although it did not slip, a one-clock
       error for about 2% of edges.
     - serious
     - Minimum and maximum delays on the level paths in the SDC. The
       specification requires the offset plus the capture window to stay
       below T/8. The proof and the testbench model the offset.
     - ``formal-arbiter`` (phases d and s of both samplers under the sampler
       rule), ``offset_pos_limit``, ``offset_neg_limit``,
       ``coarse_sampler_skew_early``, ``coarse_sampler_skew_late``
   * - 8
     - A stop 2^24 clocks after its start gives equal stamps and N = 0 with no
       error.
     - serious
     - A saturating span counter from the measurement's first rise and a
       range check on the corrected count.
     - ``coarse_full_range`` (8-bit counters), ``test-edge-seq``
       (``span_saturated_range``), ``target-coarse`` (24-bit counters)
   * - 9
     - A trigger-wait job whose trigger came early waits forever, because its
       timeout starts only at an arm.
     - serious
     - The timeout also bounds the trigger wait from the cycle the job leaves
       the queue. A missing-trigger error ends the job, and abort covers a
       waiting job.
     - ``trigger_missed_timeout``, ``abort_waiting``, ``test-edge-seq``
       (``trigger_early_missed_then_missing``, ``abort_waiting_job``)
   * - 10
     - ``rst_ps_ni`` asserts 30 ps before the main edge that retimes a
       phase-shifted stamp. A wrong offset reaches the statistics before the
       main domain sees the reset.
     - serious
     - Pairs are held for 6 cycles so that the synchronized reset flag covers
       the last stamp. Edges near a reset of either domain carry a coarse
       error, and the counters are realigned when a domain leaves reset.
     - ``ps_reset_mid``, ``ps_reset_alone``, ``main_reset_mid``,
       ``main_reset_alone``, ``test-coarse`` (see below)
   * - 11
     - With re-arm taking up to 8 clocks, a 50 ns waveform at 50% duty needs
       22 to 24 clocks per measurement.
     - serious
     - Each line re-arms on its own and releases in the cycle after its level
       is seen low. The minimum times are stated in the specification.
     - ``test-edge-seq`` (one measurement per 18 clocks),
       ``target-throughput``
   * - 12
     - Bins 253 to 255 get no hits and calibrate to T, although late captures
       land there. Errors reach 33 ps, and the linear table overflows 16 bits.
     - serious
     - Bins above the highest hit bin get 2^16 plus center(0). Table entries
       are 18 bits and intervals 42 bits.
     - ``cal_report``, ``late_capture``, ``test-cal``
   * - 13
     - The RMS target depends on an unstated tap profile. Six taps at +4.7 LSB
       already exceed 10 ps.
     - serious
     - The profile is drawn once from the seed ``tynset-taps-1`` with at most
       three taps above +3 LSB, and the budget is published in the test plan.
     - ``dv/tests/cases/tap_profile.txt``, ``target-rms``
   * - 14
     - A calibration record with one value per beat needs 1,539 beats and
       misses 2^23 + 1,000 clocks.
     - serious
     - One header and 256 beats of bin, hits and center per line, 771 beats
       in all. A calibration is finished when its last beat is accepted.
     - ``cal_report``, ``target-cal``
   * - 15
     - Full-size calibration, RMS and full-range runs take about 100 million
       clocks, beyond the CI budget.
     - serious
     - The hit count and the counter width are parameters. Functional cases
       run small, and the full-size runs are separate make targets.
     - ``make test`` (small builds), ``make targets``

The 40 MHz signal of finding 3 is faster than the minimum high and low times
allow, so the divider-limited case is run in the assembler unit test, where
frequency tokens arrive back to back.

For finding 10, the top-level cases assert ``rst_ps_ni`` T/3 after a main
clock edge. ``test-coarse`` asserts it at random phases and also 10, 30 and
60 ps before a main edge, with rises on all three lines, and checks every
pair against its own reference. It also places each reset of either domain
while a stamp is in each stage of its crossing into the main domain, reads the
stage from the design before the reset to confirm it, and checks the outcome
of the rise that owns the stamp.

3. Cases of the Second Reading
==============================

The cases of the second reading are listed in the following table. Each held
for the plan.

.. list-table:: Second reading
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Period mode, 100 ns signal, stop ordinal 3. The start line re-arms on
       its own and captures the next period while the stop line still counts,
       so later repetitions report 500 ns and 700 ns instead of 300 ns.
     - serious
     - Line 0 is armed for the next repetition only after every line of the
       current one has captured.
     - ``period_ordinal3``, ``test-edge-seq``
       (``period_stop_ordinal3_start_waits``)
   * - 2
     - Propagation delay, job armed between a stop edge and the next start.
       The stop of the previous cycle is captured first and every repetition
       reports -60 ns.
     - serious
     - A stop captured first is discarded, and its line armed again, when no
       start is captured within LEAD clocks of the descriptor. Negative
       intervals within LEAD stay measurable.
     - ``stale_stop``, ``prop_stale_lead0``, ``negative_rise``,
       ``test-edge-seq`` (``stale_stop_discarded``)
   * - 3
     - Pulse width of 18 ns every 100 ns. The end of the pulse falls in the
       settling window of the stop line and is ignored, so the next pulse's
       end is measured and the result is 118 ns with no error.
     - serious
     - A chained line watches its rises from its arm cycle. A line of another
       source does not settle at all, and any rise before its release that is
       not counted gives a guard error. The 18 ns pulse is now measured.
     - ``guard_short_pulse``, ``duty_freq_20mhz`` (a pulse of 6.5 T),
       ``test-edge-seq`` (``min_high_6T_mode3``, ``settle_guard_other_channel``,
       ``chained_arm_cycle_rise_guard``)
   * - 4
     - A free-running oscillator of 50% duty fills the whole line with about
       one period, so every word counts near 128 and the calibration is
       useless. The testbench's single-step model hid this.
     - serious
     - In oscillator mode the macro presents a freshly cleared line with one
       rising step per clock at the oscillator's phase (specification section
       4.1). The testbench's macro model follows that contract.
     - ``cal_report``, ``test-cal``

4. Faults Found in Verification
===============================

The following faults were found by the proofs after the units were written
and were fixed in the RTL. They are listed because each shows a rule of the
plan that the first implementation missed.

.. list-table:: Faults found by proofs
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A CAL_SWAP in the cycle the cumulative pass starts set the exchange
       pending during the pass, so a half-written table could become active.
     - serious
     - Such a request is dropped. The end of the pass makes the exchange
       pending, so the outcome is one exchange.
     - ``formal-cal``
   * - 2
     - Modes 0 to 2, second repetition or first repetition of a later job. In
       the arm cycle the stop line read the previous repetition's start
       capture as permission and was released before the start line.
     - serious
     - The permission ignores the previous repetition's capture in the arm
       cycle.
     - ``formal-edge-seq-order``, ``test-edge-seq-order``

5. Cases of the Code Review
===========================

A review of the landed RTL, testbench and scripts found the cases below. The
retry rule that fixes the first case changed the architecture, so it was
reviewed on its own from the requirements and the specification alone. Those
cases are in section 6. Cases 6 and 7 come from a later reading
of every RTL file against the specification, which looked for hangs and data
corruption and found no hang. Case 8 was found by the random capture-window
cases. Cases 9 to 11 come from directed corner cases written from the
specification alone and from a proof, and none of them changed the RTL. Case
12 was found by a robustness case. Case 13 was found by the reset
cases of ``test-coarse``. Cases 14 and 15 were found by a probe of calibration
records against results at the full rate. Case 16 comes from a reading of the
SDC and the arbiter proof against the specification.

.. list-table:: Code review
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Propagation delay, REPS = 1, start pin with a 100 ns period. The start
       line is released in the 4 clocks before a start rise in about one job
       in nine, and that job returns no valid result though the signal is
       clean. A 1,000-repetition job behind a long stream stall returned fewer
       than 1,000 valid results.
     - serious
     - A guard error discards the attempt and arms the repetition again,
       within the timer of its first arm and in the assembler slot it holds.
       The summary counts the discarded attempts (specification sections 6.4
       and 11.2).
     - ``guard_retry_window``, ``guard_retry_first_rep``,
       ``backpressure_long`` (exact counts), ``test-edge-seq``
       (``retry_*`` cases), ``formal-edge-seq``
   * - 2
     - The edge sequencer was 961 lines in one module, past the house limit
       of about 600 lines of logic. The statistics unit was 746 lines.
     - minor
     - The repetition slots, rise matching, pipes and token forming moved to
       ``tmu_edge_slots``, and the record packer of the statistics unit to
       ``tmu_stats_packer``. The register file holds 338 lines of logic and
       stays whole.
     - ``test-edge-seq``, ``test-stats``, unchanged proofs, mutants M04, M06
       and M25 on their moved lines
   * - 3
     - The coverage and synthesis report scripts were 691 and 355 lines,
       against the requirement of a few short scripts that call the tools.
     - minor
     - Both were cut to short readers of the tools' own reports that keep
       every failure they had.
     - ``make coverage``, ``make synth-tmu``
   * - 4
     - The phase-shifted domain synchronized the main reset from the main
       reset tree itself. After clock-tree and reset buffering, the tree's
       insertion delay counts against a quarter period of setup.
     - moderate
     - The synchronizer takes a main-domain data flop that is reset with the
       domain and set in the first cycle after it.
     - ``make pnr-tmu_coarse``, ``main_reset_alone``,
       ``main_reset_mid``, ``test-coarse``
   * - 5
     - The synthesized netlist started from unknown state kept ``tlast_o``
       unknown after reset, because it was read from the unreset storage of
       the stream output FIFO.
     - moderate
     - ``tlast_o`` is gated by ``tvalid_o``.
     - ``make gate-reset``, every top-level case
   * - 6
     - A duty-cycle or frequency job whose period reaches 2^COARSE_W clocks
       (above about 46 ms when shipped). The record carried the range error
       but kept the divided value in its first beat, where the specification
       (section 9.1) requires zero.
     - moderate
     - Every measurement with a range error skips the divider, so its first
       beat is zero.
     - ``review_ratio_count_range``, ``test-assembler``
   * - 7
     - A CAL_SWAP in the few clocks between the last hit and the start of the
       pass, while STATUS.CAL_PASS already reads 1, was taken, so the pass
       waited for an exchange that the specification (section 7.3) says is
       ignored.
     - minor
     - The calibration unit drops a CAL_SWAP from the last hit on. The
       reference model also ignores it and keeps CAL_HITS at 2^CAL_HITS_LOG2
       after a collection, as the specification states.
     - ``test-cal`` (swap request between the last hit and the pass)
   * - 8
     - Frequency job, start ordinal 2, level path 280 ps later than tap 0.
       The rise of a line 2 capture is seen in the cycle after the capture,
       which is the arm cycle of the next repetition, and line 0 counted it as
       its first ordinal edge. The period came out as 32 T instead of 20 T
       with no error flag.
     - serious
     - A line armed directly skips a rise in its arm cycle when a line on the
       same source captured in the cycle before, as the specification
       (section 6.3) states.
     - ``random_window_1`` (three jobs failed before the fix),
       ``arm_rise_after_capture`` (fails on the design before the fix)
   * - 9
     - The sequencer holds three repetition slots against four assembler
       credits, so an arm into a busy slot looked possible with signals
       faster than the minimum times.
     - none
     - No change. Arms are at least 6 clocks apart and a slot is free 9
       clocks after its repetition completes, so the fourth credit never
       reaches a busy slot. The assertion ``a_arm_free_slot`` is now part of
       the job-progress proof.
     - ``formal-edge-seq``, ``test-edge-seq`` (repetitions every 6 and 7
       clocks)
   * - 10
     - STATUS and JOBS_DONE read right after a job ends. The design keeps
       BUSY until the end token leaves the sequencer and counts the job when
       the statistics unit takes it, while the specification said only that
       the job had ended.
     - minor
     - The specification (sections 5 and 6.2) states both points and bounds
       them by the first beat of the job's summary. ERR_FLAGS follows
       ERR_INFO. The checker accepts either value inside that window.
     - ``probe_regs_busy_end``, every register read of the cases
   * - 11
     - Saturated spans, a second trigger one cycle after the first, and a
       push to a full queue with an invalid descriptor. The specification
       left each open to two readings, and the reference model took the
       other reading for the saturated span.
     - minor
     - The specification (sections 5, 6.2 and 9.1) names the design's
       reading. The model places a saturated edge at the saturated span.
     - ``probe_meas_span_saturated``, ``trigger_double``,
       ``probe_regs_refused_cmd``
   * - 12
     - Calibration report running while a job's records wait behind a stream
       stall. When the stream resumes, the calibration record of the next
       line is sent between the job's last measurement record and its
       summary, although the statistics unit took the end token about 3,000
       clocks before and the specification (section 11.1) gives statistics
       records priority between records.
     - minor
     - The record arbiter of ``tmu_stream_out`` chose where beats enter its
       output FIFO, so a calibration record that was ready first entered
       behind the job's held measurement records and kept the stream ahead
       of the summary. It now grants a calibration record only while the
       FIFO is empty. Section 11.1 states the order cycle by cycle, also
       for records that become ready in the same cycle, and the model
       follows it.
     - ``robust_cal_race``, ``probe_cal_stall_order``, ``test-stats``
       (assertions ``a_stats_first`` and ``a_cal_at_port``)
   * - 13
     - Main reset, rises seen 9 and 10 cycles after the cycle in which PREADY
       first rises. The specification required a coarse error on them, and
       ``tmu_coarse`` flags only the rises up to 8 cycles after that cycle.
     - none
     - The rises it does not flag carry the stamps of their own edges, which
       ``test-coarse`` checks, and no line can capture an edge outside its
       guard window that soon after a reset (section 6.3). The
       specification (section 2.2) now lets those two cycles carry the error
       or not, and the RTL is unchanged.
     - ``test-coarse`` (rises 9, 11 and 12 cycles after the release of
       ``tmu_coarse``)
   * - 14
     - Calibration with records, a job leaving in the pass at one result
       every 18 clocks with reports, TREADY high one clock in nine. The
       output FIFO never empties, so the records of lines 1 and 2 wait until
       the job ends (27,243 clocks for 1,500 repetitions), and back-to-back
       jobs would hold them off for good. The pass, the exchange and the next
       continuous collection wait with them. At one clock in eight a record
       still waited 3,352 clocks behind 418 beats.
     - moderate
     - ``tmu_stream_out`` counts the statistics beats that enter past a
       waiting calibration record. At 32 it holds new statistics records
       except a histogram, and the calibration record enters when the FIFO
       is empty. Section 11.1 gives the rule and the bound of 89 beats of
       other records (101 for line 0), and the model follows it.
     - ``cal_record_backpressure``, ``probe_cal_stream_rate``,
       ``test-stats`` (``calibration_due`` and assertion
       ``a_due_holds_stats``)
   * - 15
     - Calibration with records and TREADY held low in the last ten beats of
       the line 2 record. The pass ends when its last beat enters the output
       FIFO, so STATUS.CAL_PASS clears and CAL_DONE is raised while up to 32
       beats are still held, although section 7.3 finishes a calibration only
       when its last beat has been accepted.
     - minor
     - Each entry of the output FIFO of ``tmu_stream_out`` carries its source,
       and the unit counts the calibration beats that it holds. A registered
       flag of that count goes to ``tmu_cal``, which ends the pass only when
       the last line is done and no calibration beat is held. The
       calibration time and the wait bounds of section 11.1 are unchanged.
     - ``probe_cal_pass_drain``, the ``probe_cal_drain_*`` cases,
       ``test-cal``, ``test-stats`` (assertions ``a_end_drained``,
       ``a_held_depth`` and ``a_held_at_head``)
   * - 16
     - ``clk_ps_i`` 43 ps early at the phase-shifted synchronizers, a
       level-path offset of 260 ps and a 43 ps capture window (304 ps, below
       the T/8 that section 4.2 gave the offset and the window). An edge with
       a fine time of 7T/8 whose phase-shifted sample resolves late gets a
       coarse count one clock short with no coarse error, and the value
       enters the statistics. Nothing bounded the phase of the phase-shifted
       sampler, and the SDC times the level paths without clock latency.
     - serious
     - Section 4.2 defines the phase of each sampler and the sampler rule
       \|d\| + \|s\| + w + e < T/8 (e the fine-table error near 7T/8), with
       T/32 of s left to the block and 3T/32 to the integrator. The layout
       report of ``tmu_coarse`` measures s on every line at both corners,
       with the unit's own clock trees, and fails above T/32. The clock
       trees of the whole block are not laid out, so the block's part of s
       in ``tmu_top`` is not measured. The proof and the testbench model s
       in both signs.
     - ``formal-arbiter`` (fails with s of one step under the old bound),
       ``make pnr-tmu_coarse`` (sampler skew),
       ``test-arbiter``, ``coarse_sampler_skew_early``,
       ``coarse_sampler_skew_late``, ``coarse_sampler_skew_random``

6. Cases of the Retry Review
============================

The retry rule was worked through cycle by cycle against guard errors in each
window cycle, stale stops, the stop lead, expiry, abort, credit stalls, trigger
waits, table swaps and resets. No hang or lost measurement was found. The
following cases showed gaps in the text. Each was closed in the specification,
and the model and the RTL follow the closed text.

.. list-table:: Retry review
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Mode 0, stop released in cycle R, timeout in R+1, stop captured in R+1
       with its rise in R+2. One sentence completed the repetition at the
       capture, the other needed cycle R+3, so the outcome was a measurement
       or a missing-edge error.
     - moderate
     - A repetition that completes in the cycle of expiry is not expired, and
       completion needs cycle R+3 of every release. The missing-edge cause
       reads "timeout before a repetition completed".
     - ``test-edge-seq`` (``retry_expiry_with_capture_in_g1``),
       ``guard_retry_timeout``
   * - 2
     - Start guard in cycle g, stop captured in g with its rise in g+1 inside
       its own window. The text left open whether the second rise discards
       the new attempt as well.
     - moderate
     - Only the first guard error of an attempt counts, and the attempt's
       windows end with cycle g.
     - ``test-edge-seq`` (``retry_rise_in_last_window_cycle``),
       ``guard_retry_window``
   * - 3
     - Expiry or abort in cycle g, g+1 or g+2. The line named by the
       missing-edge error and the discarded count were not stated.
     - moderate
     - The attempt counts as discarded in g+1 unless the job ends then. A job
       that ends in g or g+1 names the lowest line the attempt has not
       captured, and one that ends in g+2 names line 0.
     - ``test-edge-seq`` (``retry_keeps_timer``,
       ``retry_expiry_with_capture_in_g1``), ``guard_retry_abort``,
       ``guard_retry_timeout``
   * - 4
     - One guard error in a job that completes. Section 10 recorded every
       error in ERR_FLAGS, the retry rule recorded none.
     - moderate
     - Guard errors are not recorded, and ERR_FLAGS bit 4 reads zero.
     - ``guard_short_pulse``
   * - 5
     - The record code and a coarse-error example still named guard-flagged
       measurements, which can no longer occur.
     - minor
     - Both were removed.
     - (text only)
   * - 6
     - A rise in a chained line's arm cycle is a guard error, but the retry
       rule named only release and settling windows.
     - minor
     - The arm cycle is named in the retry rule and the error table.
     - ``guard_retry_chained``, ``test-edge-seq``
       (``chained_arm_cycle_rise_guard``)
   * - 7
     - "A repetition armed in cycle a expires in cycle a+TIMEOUT" read with a
       retry armed in g+2 gave a second expiry cycle.
     - minor
     - The rule names the cycle of the first arm.
     - ``test-edge-seq`` (``retry_keeps_timer``)
   * - 8
     - The letter R named both a line's release cycle and the release of the
       phase-shifted reset.
     - minor
     - The reset's edge is named B.
     - (text only)

7. Timing Generator Review
==========================

The plan of the timing generator was reviewed before its design work by a
reviewer who had no part in it and who was given only the requirements and
the plan. The concrete cases below were worked through the plan, and each fix
is part of the Timing Generator Interface Specification. A case named in the
last column is a top-level case in ``dv/tg/tests/cases`` unless it names a
make target.

.. list-table:: Timing generator review
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - P = T, window from 0.30 T to 0.80 T, C0 deskew +0.40 T and C1 deskew
       -0.40 T on one pin. The opening fires at t0 + 0.70 T and the closing
       at t0 + 0.40 T, so a legal window aborted the run, and a strobe at
       0.9 T followed by a closing at 1.5 T was called out of order.
     - serious
     - Each compare returns on the lane of its completing channel (strobe on
       C0, window on C1) a fixed latency after that event, each lane is
       paired in order with its own pending record and checked against its
       expected return cycle, and the window order is checked on t0 + offset
       before deskew (sections 5.4 and 9.1).
     - ``tg_review_1``
   * - 2
     - Pipeline 4, LEAD 5, P = 1.1 T, E0 offset 0, deskew -0.30 T. Vector 1
       issues at s+2 with t0 = s+6.1, its event fires in cycle s+5 but enters
       the queue at s+6, and a legal program aborts with "fire cycle already
       past".
     - serious
     - A vector's t0 lies between LEAD - 1 and LEAD ahead at issue, so LEAD
       is the issue-to-fire pipeline plus two. LEAD is 6 with events entering
       three cycles after issue (section 4.3).
     - ``tg_review_2``, every case (the past check never fires in a legal
       program)
   * - 3
     - Instance 0 drives the reference and software starts instance 1 two
       clocks later. Instance 1's strobes lag by 2 T, every search lands at
       the window edge, and with a one-clock lag every channel is written one
       clock wrong with no error.
     - serious
     - Calibration is armed over APB and starts on a software start or
       ``start_i``, with equal periods, sample counts and nominal times in
       every instance (section 11.1).
     - ``tg_cal_two_instances``
   * - 4
     - A two-step accuracy target below the method's own budget. A strobe
       keeps 0 to 1 step from its search and a drive edge measured through it
       -1 to +1 step, and with 2 ps RMS jitter a step 0.3 ps from a crossing
       flips a 64-sample majority about one time in four, giving 2.12 steps.
     - serious
     - The target spread is 2.5 steps (27.1 ps) at 64 samples per step.
     - ``make target-tg-cal`` (``tg_cal_target_1`` to ``_3``),
       ``tg_cal_jitter_edge``
   * - 5
     - Macro latency 10, window compares at P = T, abort at cycle a, re-arm
       at a+3, start at a+4. The stale return at a+8 pairs with the new run's
       first compare, and every later result shifts by one.
     - serious
     - After an abort the block drains for the return latency, discarding
       returns and refusing ARM and START, and returns are matched by their
       expected cycle (sections 9.1 and 10.2).
     - ``tg_review_5``, ``tg_abort``
   * - 6
     - P = 65,535 T with LEAD 6. 6 - 1 + 65,535 wraps a 16.16 register to 4
       and the next vector issues 65,535 cycles early.
     - minor
     - The next-vector time is kept as 17.16 (section 4.3).
     - ``tg_review_6``, ``tg_period_extremes``
   * - 7
     - A pin's C0 search fails and keeps deskew 0 while its true skew is
       +1.2 ns. Its four drive deskews are then written about 110 steps
       wrong and reported as found.
     - minor
     - A pin whose C0 search was not written skips its drive searches, which
       stay not run (section 11.3).
     - ``tg_cal_c0_fail``
   * - 8
     - Pattern B's first vectors enter the FIFO behind pattern A's END
       vector, software rewrites their timing set while idle, and B issues
       them with the old period and new offsets.
     - minor
     - No vector is taken after the END vector until the next arm, and the
       FIFO is flushed at every end and abort (section 7.2).
     - ``tg_review_8``

7.1 Readings Settled in Verification
------------------------------------

The reference model was written from the specification without the RTL.
Where it and the design first disagreed, the specification was made exact and
the side that did not follow it was changed. The cases are listed in the
following table.

.. list-table:: Readings settled
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Settled reading
     - Covered by
   * - A channel idle for 2^19 cycles or more, then an event. Fire cycles
       compared modulo 2^20 against the last event taken called it out of
       order.
     - The order check compares only with a last event that is still pending
       (section 8.2).
     - ``tg_period_extremes``, model self-test
   * - A write with no strobe to an unmapped address, or to a read-only
       register.
     - PSLVERR for an unmapped or unaligned address, none otherwise (section
       6.1).
     - ``tg_registers_reserved``
   * - IRQ_FLAGS.DONE read in the first IDLE cycle.
     - Reads as set, with ``irq_o`` in the next cycle (section 7.2).
     - ``tg_irq``, ``tg_cal_found``
   * - A spurious return detected in the last cycle of a run.
     - Recorded, with no abort (section 13).
     - ``tg_probe_err_last_cycle``, ``tg_probe_cal_err_last_cycle``
   * - A reserved bit set in a CAL_PERIOD or CAL_SAMPLES write.
     - Range checks apply to the field, and reserved bits are ignored
       (section 6.1).
     - ``tg_registers_reserved``

7.2 Faults Found in Verification and Review of the RTL
------------------------------------------------------

The top-level cases, a reading of the RTL against the specification by a
reviewer who had no part in it, the probe cases written from that reading and
the random stress cases found the following faults. Each was fixed, and its case passes.

.. list-table:: Faults found
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A deskew register write while the calibration engine's write port
       held a channel number with its valid bit low stopped the simulation
       on the pin slice's channel assertion, which combined the channel
       fields of both write ports.
     - minor
     - The assertion checks each port on its own, and the calibration engine
       drives its write fields to zero when idle.
     - ``tg_deskew_extremes``, ``tg_random_1``, ``tg_two_instances``
   * - Writes to the calibration registers while a calibration was armed or
       running were taken, so a nominal time could leave the range checked
       by CAL_ARM before the start.
     - serious
     - Such writes are refused with PSLVERR (section 6.1).
     - ``tg_cal_registers_busy``, ``tg_probe_cal_reg_busy``
   * - A write with no strobe to an unmapped or unaligned address completed
       without PSLVERR.
     - minor
     - PSLVERR, as for any access to such an address.
     - ``tg_probe_nostrobe_unmapped``
   * - ABORT accessed in the last cycle of a run or a calibration aborted it,
       so DONE or CAL_DONE was lost and the drivers were turned off.
     - moderate
     - The run or calibration ends normally and the abort is recorded
       (section 13).
     - ``tg_probe_abort_last_cycle``, ``tg_probe_abort_cal_last_cycle``,
       ``tg_stress_1``, ``tg_stress_7``
   * - An abort in the issue cycle of the first vector of phase E0 left the
       fixture in loopback, and an assertion of the calibration engine
       stopped the simulation.
     - minor
     - The specification keeps the loopback route set from that cycle also
       when it is the abort cycle, and the assertion allows it (section
       11.1).
     - ``tg_probe_fixture_abort_e0``
   * - The pin slice held 685 lines of logic and the register file 713, past
       the house limit of about 600.
     - minor
     - The compare lanes, outcomes and macro errors moved to
       ``tmu_tg_lanes``, and the counts, first fail and error record to
       ``tmu_tg_record``. The pin slice holds 542 lines of logic and the
       register file 555.
     - eqy of both units against their form before the move,
       ``test-tg-pin``, mutants M02, M06 and M13 on their moved lines

8. Pattern Sequencer Review
===========================

The plan of the pattern sequencer was reviewed before its design work by a
reviewer who had no part in it and who was given only the requirements, the
plan and the parts of the timing generator's plan that it depends on. The
concrete cases below were worked through the plan, and each fix is part of
the Pattern Sequencer Interface Specification. The one-line-per-clock fetch
through transfers into the last position of a word and back-to-back
transfers, the 64-entry tracker against the timing generator's in-flight
bound of about 52 vectors, the 4-clock decision latency and the single-port
capture memory were also worked through and hold. A case named in the last
column is a top-level case in ``dv/ps/tests/cases``.

.. list-table:: Pattern sequencer review
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Every timing set at P = T, MATCH of 100 iterations around a one-line
       ENDMATCH body, the device passing at iteration 30. Pads were sent only
       while the fetch waited, so the port had no vector in the clocks
       between the decision and the first new line reaching the emitter.
       Each such clock costs the timing generator one FIFO place for the
       rest of the run, and it underruns after 8 to 16 iterations.
     - serious
     - From the last vector of an ENDMATCH line until the first line after
       the decision reaches the emitter, a pad is sent in every clock in
       which the queue is empty, and the port is never without a vector
       between the first vector and END (sections 5.3 and 5.5).
     - ``ps_review_1``
   * - 2
     - Groups 0 to 3 run and groups 4 to 7 are idle. The idle instances held
       verdict ready low and the others sent pads forever with no error.
       Likewise when one running instance ended by a timing generator
       error, ABORT or reset in a match body.
     - serious
     - An instance that is idle, in reset or in local mode drives verdict
       ready and pass high and its stop request low. The verdict is cleared
       on START and at every run end, and an instance that ends by an error
       or ABORT goes idle and neutral (sections 3.2 and 6.3).
     - ``ps_review_2``
   * - 3
     - P = 1.5 T. Vector 0 issues LEAD clocks before its t0 cycle and vector
       1 LEAD - 1 clocks before, because a vector issues as soon as its t0 is
       within LEAD. A trigger pulse by a fixed delay from issue put every
       other trigger one clock off, and the measurement unit armed a clock
       early or late.
     - serious
     - The timing generator pulses ``trig_o`` in the integer cycle of the
       vector's t0, placed from t0 like an event (section 5.1, and section
       8.3 of the Timing Generator Interface Specification).
     - the timing generator's ``tg_trig_*`` cases, ``tg_trig_period_1_5t``
       for this one, because the fix is in that block
   * - 4
     - Line 0 NEXT with REPEAT 4095, line 1 a reserved operation. The fetch
       sees the error while one repeat has been sent, and making the next
       vector an END pad dropped the other 4095.
     - minor
     - The error mark travels with the line through the queue, and the
       emitter sends the END pad in that line's place and records its vector
       number (section 4.3).
     - ``ps_review_4``
   * - 5
     - At P > T the output register usually holds an untaken vector. After a
       timing generator error it stayed valid, became vector 0 of the next
       run, and every later result paired with the wrong entry.
     - minor
     - The output register is cleared on START and at every run end other
       than END (sections 8.3 and 8.4).
     - ``ps_review_5``
   * - 6
     - Word 0 holds LOOP, NEXT, ENDLOOP, NEXT. After the LOOP segment the
       next fetch went to the following word and skipped the body.
     - minor
     - The next address is the line after the segment (in the same word or
       the next), a target, a body start, a return address, START_ADDR or
       the held address (section 5.5).
     - ``ps_review_6``
   * - 7
     - Two nested 65,536-iteration loops around a line with REPEAT 4095 send
       2^44 vectors, and 2^32 vectors take 11.9 s, so a 32-bit vector number
       wrapped within a legal run.
     - minor
     - Vector numbers are 40 bits, modulo 2^40, with a sticky wrap flag
       (section 5.4).
     - ``ps_review_7``, which reads the counts of this program in mid-run
       past 2^16 vectors and runs a loop of 65,536 iterations to its end.
       The 2^40 wrap is not reached in simulation
