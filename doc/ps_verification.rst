====================================================
Tynset-TMU Pattern Sequencer Verification Plan
====================================================

1. Method
=========

The pattern sequencer is verified at its top, ``tmu_ps_top``, against one
transaction-level reference model written in Python from the Tynset-TMU
Pattern Sequencer Interface Specification alone. A case file describes the
stimulus of a run: APB transactions, resets, the behavior of the timing
generator and of the device behind each instance, and the wiring of the
chip-level match and stop gates. The SystemVerilog testbench runs the case on
two instances of the block, each in front of its own behavioral model of the
timing generator, and writes a log of everything seen at their ports. The
checker feeds the model with the case and with the stimulus as it was
applied, and compares the sequencer's outputs in the log with the
prediction.

The timing generator model is part of the testbench. It follows the Tynset-TMU
Timing Generator Interface Specification where the sequencer can see the
difference (vector port, FIFO, issue, underrun, results and abort), and its
own rules are checked in every case by ``check_tg.py`` (section 4).

2. Testbench
============

2.1 Files
---------

The testbench ``tb_ps_top`` in ``dv/ps/tb`` drives two instances of
``tmu_ps_top`` on one clock. Each instance has an APB4 master, a reset driver,
a timing generator model with its device model, a stub vector source and a
port monitor. The files are listed in the following table.

.. list-table:: Testbench files
   :header-rows: 1

   * - File
     - Content
   * - ``dv/ps/tb/tb_ps_top.sv``
     - clock, instances, match and stop gates, cycle loop, watchdog
   * - ``dv/ps/tb/tb_ps_pkg.sv``
     - case reader, log writer, random streams, word fields
   * - ``dv/ps/tb/tb_ps_reset.sv``
     - reset driver of one sequencer
   * - ``dv/ps/tb/tb_ps_apb.sv``
     - APB4 master of one sequencer, with polling reads
   * - ``dv/ps/tb/tb_ps_tg.sv``
     - timing generator model of one instance
   * - ``dv/ps/tb/tb_ps_device.sv``
     - pass and fail of the device behind one timing generator
   * - ``dv/ps/tb/tb_ps_stub.sv``
     - vector source that replaces the sequencer in cases of the TG model
   * - ``dv/ps/tb/tb_ps_monitor.sv``
     - port log of one instance
   * - ``dv/ps/tb/tb_ps.f``
     - file list of the testbench
   * - ``dv/ps/tb/check_tg.py``
     - check of the TG model's rules in a log
   * - ``dv/ps/run_cases.py``
     - builds, runs and checks the cases
   * - ``dv/ps/ps.mk``
     - the ``test-ps`` make target
   * - ``dv/ps/known_issues.txt``
     - cases known to fail, a name and a reason each
   * - ``dv/ps/model/ps_model.py``
     - reference model of the sequencer (section 5)
   * - ``dv/ps/model/check.py``
     - check of a log against the model, and the target figures (section 6)
   * - ``dv/ps/tests/gen_cases.py``
     - generator of the sequencer cases (section 7)

2.2 Cycle Timing
----------------

Rising edge n of ``clk_i`` is placed at T/2 + n·T in simulation time, with
T = 2,777,778 fs. One loop in ``tb_ps_top`` calls the models of both
instances at fixed offsets within every clock period, instance 0 first, so
the order of all testbench actions and of the log lines is deterministic. The
actions within cycle n are listed in the following table.

.. list-table:: Actions within one cycle
   :header-rows: 1

   * - Offset from edge n
     - Action
   * - 0
     - rising edge of ``clk_i``
   * - T/8
     - ``rst_ni``, APB phase, stub vector, and the TG model's ready, result
       and ``trig`` of cycle n driven, then the TG model's issue and error
       detection of cycle n
   * - 7T/8
     - APB completion, vector take, results, verdict, decision, stop and
       ``irq_o`` of cycle n sampled, then the TG model's commands and next
       state

Both ``rst_ni`` inputs are high at time 0 and low from 1 fs, and held low for
cycles 0 to 3. Assertions are checked from cycle 0 on. The testbench is built
by Verilator with ``--timing``, a time precision of 1 fs, random initial
state and assertions enabled.

2.3 Match and Stop Gates
------------------------

The decision and stop inputs of both instances come from plain combinational
gates in ``tb_ps_top``, selected by the case's ``sync`` line as listed in the
following table.

.. list-table:: Gate modes
   :header-rows: 1

   * - Mode
     - ``decision_valid_i``
     - ``decision_pass_i``
     - ``stop_i``
   * - ``and`` (default)
     - AND of both ``verdict_ready_o``
     - AND of both ``verdict_pass_o``
     - OR of both ``stop_req_o``
   * - ``loop``
     - own ``verdict_ready_o``
     - own ``verdict_pass_o``
     - own ``stop_req_o``
   * - ``low``
     - 0
     - 0
     - 0

Mode ``and`` is the chip connection. An instance in local mode ignores these
inputs, and an idle or local instance drives its verdict neutral, so a case
that runs only instance 0 in mode ``and`` also checks that the idle instance
holds nothing up.

2.4 Timing Generator Model
--------------------------

The model keeps the states IDLE, ARMED, RUNNING and DRAINING. It takes a
vector in a cycle in which it drives ready and the vector port is valid.
Ready is high in ARMED and RUNNING while fewer than 16 vectors are taken and
not issued at the start of the cycle, the END vector has not been taken, no
``tg_hold`` covers the cycle and, with ``tg_ready`` below 100, a random draw
allows it. The period of a vector is looked up from its timing set when it is
taken.

A start in cycle s makes the model RUNNING from s + 1 and gives the first
vector the start time t0 = s + 6 (LEAD). Every further vector gets the t0 of
the one before plus that vector's period, in units of 2^-16 T, and a vector is
issued in cycle floor(t0) - 5. A vector taken in cycle c can be issued from
c + 3 on. When the vector due has not been taken by then, the model detects
an underrun in the issue cycle. A vector issued while 32 earlier vectors have
no result is a flight error in its issue cycle. The results leave in vector
order, the result of vector v in cycle

    R_v = max(i_v + L_v, R_(v-1) + 1)

where i_v is its issue cycle and L_v is the PLAIN or COMPARE latency of the
case (the latter when the vector compares a pin) plus a uniform draw of 0 to
SPREAD. The result word holds the fail mask from the device model, the
compared mask of pins coded CL, CH or CM, SEQ as the vector number modulo
2^15 and ERROR clear. The result of the END vector carries the last flag, and
the model is IDLE from the cycle after it. ``trig`` is high in cycle
floor(t0) of every issued vector with TRIG set.

Let e be the cycle in which an error is detected and a = e + 1. No vector is
issued from a on, results and triggers leave through cycle a, and in cycle
a + 1 an error result leaves with the last flag, both masks zero, ERROR set
and SEQ equal to the number of results sent, unless the END vector's result
has already left. The FIFO is flushed at the end of cycle a, the model is
DRAINING from a + 1 and IDLE from a + 9. Only the first error of a run is
detected. The figures of the model are listed in the following table.

.. list-table:: Timing generator model figures
   :header-rows: 1

   * - Figure
     - Value
   * - LEAD, start to first t0
     - 6 clocks
   * - input FIFO
     - 16 vectors
   * - take to earliest issue
     - 3 clocks
   * - vectors issued without a result
     - 32
   * - PLAIN and COMPARE latency, default
     - 6 and 18 clocks
   * - SPREAD, default
     - 0 clocks
   * - injected error, issue to detection
     - 3 clocks
   * - DRAINING
     - 8 clocks

Case commands act at the first cycle at or after their case cycle in which
the model can take them. An arm is taken in IDLE and a start in ARMED, each
with effect from the next cycle. An abort in ARMED flushes the FIFO and
returns to IDLE, an abort in RUNNING is an error detected in its cycle, and an
abort in another state has no effect. A model reset returns the model to IDLE
at once without a result. With ``tg_auto`` the model arms itself in every
IDLE cycle and starts once its FIFO holds the given number of vectors or the
END vector. In gate mode ``and``, two auto-started models start only together,
as instances on a shared ``start_i`` do.

The model differs from the timing generator where the sequencer cannot see
it, as listed in the following table.

.. list-table:: Differences from the timing generator
   :header-rows: 1

   * - Point
     - Model
   * - result latency
     - fixed per case with a random spread, instead of following edge offsets
       and compare returns
   * - events, returns, calibration, registers
     - not modelled
   * - refused commands
     - a command waits for a state that takes it instead of being refused
   * - injected error
     - ``tg_error`` stands for a timing or macro error of the vector
   * - trigger after an abort
     - dropped after cycle a

2.5 Device Model
----------------

At the issue of each vector, the device model decides the fail mask from the
pins that compare. The mask is the OR of three sources, masked by the
compared pins: the ``dev_fail`` table entry of the vector number, the status
rules, and random fails. A status rule names a pin, a timing set (or any set)
and a count k. The compares of that pin in vectors of that set are counted
from the start of the run, and the first k - 1 of them fail. Random fails
are drawn once per compared pin with the probability of ``dev_rate``.

Each instance has three random streams (ready, latency and fail), each a
splitmix64 sequence seeded from the case's ``seed`` line, so a change in one
does not move the others.

2.6 Running the Cases
---------------------

``make test-ps`` runs ``dv/ps/run_cases.py`` on every case in
``dv/ps/tests/cases``, or on the names in ``PS_CASES``, with ``PS_JOBS``
simulations in parallel (4 by default). The runner builds one simulator from
``rtl/ps.f`` and ``dv/ps/tb/tb_ps.f`` into ``build/ps/sim`` with two compile
jobs and writes each case's log, simulator output and checker output to
``build/ps/cases``. The seed of the random initial state comes from ``SEED``.
The target is not part of ``make test`` yet.

A case passes when the simulator exits normally with no assertion failure,
the log has no ``fail`` line and ends with ``end``, ``check_tg.py`` exits
with 0 and, unless the case uses the stub, the sequencer's checker
``dv/ps/model/check.py`` exits with 0. A failed build, a missing log or
checker, a checker exit status other than 0 and a wall-clock time-out of
600 s are failures. A case listed in ``dv/ps/known_issues.txt`` that fails is
reported as XFAIL and one that passes as XPASS. The runner exits with 1 when
any other case failed.

3. Case and Log Files
=====================

3.1 Conventions
---------------

Both files are text with whitespace-separated fields, one item per line. A
``#`` starts a comment. Numbers are decimal unless written ``0x``, and may
contain ``_``. Cycle c counts rising edges of ``clk_i`` from the start of
simulation and is the interval after edge c. Instances are numbered 0 and 1,
and pins 0 to 7. A vector number counts the vectors issued by a timing
generator model since its last arm, from 0. Every log line except ``fail``
and ``end`` starts with its kind, the instance and the cycle.

3.2 Case File
-------------

Case files are ``dv/ps/tests/cases/NAME.case``. Their lines are listed in the
following table. A missing line takes the default given.

.. list-table:: Case file lines
   :header-rows: 1

   * - Line
     - Meaning
   * - ``cycles N``
     - the testbench ends after cycle N, required
   * - ``seed S``
     - seed of the random streams, 1 by default
   * - ``sync and|loop|low``
     - gate mode (section 2.3), ``and`` by default
   * - ``source ps|stub``
     - vector source of the TG models. With ``stub`` both sequencers are
       held in reset and the ``vec`` lines drive the models. ``ps`` by
       default
   * - ``reset I C N``
     - ``rst_ni`` of sequencer I low from cycle C for N cycles
   * - ``apb I C W ADDR DATA STRB``
     - APB write of instance I, set up in the first cycle at or after C that
       follows the completion of the previous transaction of I
   * - ``apb I C R ADDR``
     - APB read, likewise
   * - ``poll I C ADDR MASK VALUE``
     - APB read, likewise, repeated until the read data ANDed with MASK
       equals VALUE
   * - ``vec I C WORD``
     - stub vector offered from the first cycle at or after C that follows
       the take of the previous one
   * - ``vecs I C N WORD``
     - N such vectors
   * - ``tg_period I SET P``
     - period of timing set SET in units of 2^-16 T, 0x10000 (T) to
       0xFFFFFFFF, 0x10000 by default
   * - ``tg_arm I C``, ``tg_start I C``
     - arm or start of TG model I, at or after cycle C
   * - ``tg_abort I C``, ``tg_reset I C``
     - abort or reset of TG model I, at or after cycle C
   * - ``tg_auto I LEVEL``
     - TG model I arms itself and starts at a FIFO level of LEVEL (1 to 16)
       or at the END vector, 0 (off) by default
   * - ``tg_ready I PERCENT``
     - ready in PERCENT of the cycles in which the FIFO has room, 100 by
       default
   * - ``tg_hold I C N``
     - ready low from cycle C for N cycles
   * - ``tg_latency I PLAIN COMPARE SPREAD``
     - result latency (section 2.4), 6 18 0 by default
   * - ``tg_error I V``
     - an error of vector V, detected 3 cycles after its issue and used up
       by the first run that detects it. Repeated lines act in as many runs
   * - ``tg_underrun I ALLOW``
     - 1 when an underrun of TG model I is expected. Otherwise an underrun
       writes a ``fail`` line. 0 by default
   * - ``dev_fail I V MASK``
     - pins of MASK fail at vector V of every run, where they compare
   * - ``dev_rate I PERMILLE``
     - probability of a random fail of each compared pin, 0 to 1,000, 0 by
       default
   * - ``dev_status I PIN SET K``
     - status rule (section 2.5), SET -1 for any set
   * - ``#check aligned``
     - a comment to the testbench. The checker requires both instances to
       take the same vectors in the same cycles

3.3 Log File
------------

The testbench writes one log line per item as listed in the following table.
The ``rst``, ``apb``, ``res``, ``decision``, ``stop`` and ``tg*`` lines are
stimulus of the sequencers as applied, ``issue`` and ``trig`` show the TG
model, and ``vec``, ``port``, ``verdict``, ``stopreq`` and ``irq`` are
sequencer outputs. Lines are written in the order of section 2.2, so a
``tgstate`` line, which gives the first cycle of the new state, can follow
lines of the cycle before it.

.. list-table:: Log file lines
   :header-rows: 1

   * - Line
     - Meaning
   * - ``rst I C V``
     - ``rst_ni`` of sequencer I at V from cycle C on, also in cycle 0
   * - ``apb I C W|R ADDR WDATA STRB RDATA ERR``
     - an access whose access phase had PREADY high in cycle C, with ADDR,
       WDATA and RDATA hexadecimal, one line for every read of a poll
   * - ``vec I C WORD``
     - a vector taken at the TG model's port in cycle C, WORD hexadecimal
   * - ``port I C VALID READY``
     - valid and ready of that port from cycle C on, also in cycle 0
   * - ``res I C WORD LAST``
     - a result presented in cycle C, WORD hexadecimal
   * - ``trig I C``
     - ``trig`` of the TG model high in cycle C
   * - ``verdict I C READY PASS``
     - ``verdict_ready_o`` and ``verdict_pass_o`` from cycle C on, also in
       cycle 0
   * - ``decision I C VALID PASS``
     - ``decision_valid_i`` and ``decision_pass_i`` from cycle C on, also in
       cycle 0
   * - ``stopreq I C V``, ``stop I C V``
     - ``stop_req_o`` and ``stop_i`` from cycle C on, also in cycle 0
   * - ``irq I C V``
     - ``irq_o`` from cycle C on, also in cycle 0
   * - ``tgstate I C STATE``
     - TG model state (IDLE, ARMED, RUNNING, DRAINING) from cycle C on, also
       in cycle 0
   * - ``tgarm I C``, ``tgstart I C``
     - arm or start taken in cycle C
   * - ``tgabort I C``, ``tgreset I C``
     - abort or model reset taken in cycle C
   * - ``issue I C N WORD T0``
     - vector N issued in cycle C, WORD and T0 hexadecimal, T0 in units of
       2^-16 T
   * - ``tgerr I C KIND N``
     - an error detected in cycle C, KIND ``underrun``, ``flight``,
       ``inject`` or ``abort``, N the vector due, the vector issued, the
       injected vector or the vectors issued
   * - ``fail TEXT``
     - an error found by the testbench
   * - ``end C``
     - the last simulated cycle

4. Timing Generator Model Check
===============================

``python3 dv/ps/tb/check_tg.py CASE LOG`` recomputes the rules of section
2.4 from the case and the ``vec``, ``tgarm``, ``tgstart``, ``tgabort`` and
``tgreset`` lines, and compares them with the ``issue``, ``tgerr``, ``res``,
``trig``, ``tgstate`` and ``port`` lines. It checks every issue cycle, vector
number, word and t0, the first error of each run, the order, SEQ, masks, last
flag and cycle bounds of every result, the error result and the states after
an abort or an end, the trigger cycles, and that ready follows the level and
the state. Fail masks are checked exactly when ``dev_rate`` is 0 and
otherwise must hold the table and status fails and no pin that does not
compare. It prints ``PASS name`` or ``FAIL name`` with the first 20
differences, and exits with 0, with 1 for a difference or a ``fail`` line,
and with 2 when the case or log cannot be read.

The directed cases of the model use the stub and are listed in the following
table.

.. list-table:: Timing generator model cases
   :header-rows: 1

   * - Case
     - Covers
   * - ``tgmodel_stream``
     - P = T, FIFO filled while armed, one vector per clock without underrun,
       results of plain vectors behind compares, fail table, a status rule,
       TRIG, vectors offered after END not taken
   * - ``tgmodel_gap``
     - P = T, the stream stops and the model underruns with an error result.
       Twelve one-cycle gaps, the most the FIFO absorbs, without underrun
   * - ``tgmodel_period``
     - P = 1.5 T and T mixed, triggers at LEAD - 1 and LEAD clocks after
       issue, random ready, a ready hold, latency spread, random fails
   * - ``tgmodel_error``
     - injected error and abort in mid-run, error result, DRAINING, a second
       run after each
   * - ``tgmodel_flight``
     - a flight error at the 33rd vector without a result, and 30 in flight
       without error
   * - ``tgmodel_auto``
     - two auto-started models starting together, status pins, a model
       reset in mid-run

5. Reference Model
==================

5.1 Structure
-------------

``dv/ps/model/ps_model.py`` is written from the Tynset-TMU Pattern Sequencer
Interface Specification alone. It has two parts. The executor runs a program
line by line as sections 4 and 5 describe it and yields the vectors in order,
each with its line address and its marks (pad, match body, iteration end,
last iteration, END). It checks the nesting rules when a line is reached and
yields an END pad with the cause in place of a line that breaks one. After the
last vector of an ENDMATCH line it waits for a decision.

The instance model steps through the cycles of one instance from the log. In
each cycle it takes the stimulus as it was applied (reset, the completed APB
transfer, the vector taken, the result, and the decision and stop inputs) in
that order, and keeps the register state as timelines of values with the
cycle from which each value shows. Decisions in sync mode and stops come from
the logged ``decision_valid_i``, ``decision_pass_i`` and ``stop_i``. Decisions
in local mode and every verdict come from the model's own pairing of the
logged results with its tracker. After the last cycle it derives the expected
output levels and the expected value of every register read, and compares
them with the log.

The access phase of each logged transfer is reconstructed from the case
file, because the APB master sets up a transfer in the first cycle at or
after its case cycle that follows the completion of the one before. This
gives the first cycle of the access phase, which decides whether the block
is running for the access (section 10.1 of the specification) and how many
wait states it had.

5.2 Checks
----------

The model compares the items in the following table.

.. list-table:: Checks of the model
   :header-rows: 1

   * - Item
     - Rule
   * - vector words
     - every taken vector bit-exact against the executor, pads only in a
       match wait and in place of a line with a pattern error or after a stop
   * - pads of a match wait
     - loaded in every cycle in which the output register is free until the
       first such cycle at or after d + 3, and the chosen line's first vector
       valid in the cycle after it (d + 4 with the port ready)
   * - END pad after a stop
     - valid in the cycle after the first cycle at or after t + 1 in which
       the register is free, and the first vector valid from t + 2 on
   * - ``vec_valid_o``
     - low in a + 1 to a + 3 and high from a + 4 (from a + 3 after a stop in
       a + 1) until the vector with END is taken, low while idle and from
       e + 2, not checked in e + 1
   * - ``verdict_ready_o``, ``verdict_pass_o``
     - high and neutral while idle, in reset, in local mode and from t + 1.
       In sync mode low while running, and high with the iteration's pass bit
       from r + 1 through the decision cycle
   * - ``stop_req_o``
     - in sync mode high from f + 1 or d + 1 of the first failing vector or
       timeout through the cycle the stop is taken, low otherwise
   * - ``irq_o``
     - high in a cycle exactly when a flag of IRQ_FLAGS and its enable were
       both set in the cycle before, low in reset
   * - APB completion
     - registers in the first cycle of the access phase and memories within
       4 wait states, never in reset, and PREADY first three cycles after the
       rise of ``rst_ni``
   * - PSLVERR
     - every case of section 10.1, with the running state of the first
       cycle of the access phase
   * - register reads
     - every register and field, counts, the error record, IRQ_FLAGS,
       PATTERN lines with their strobes and CAPTURE entries, where the
       contents are defined
   * - alignment
     - with ``#check aligned``, the same vectors in the same cycles on both
       instances

5.3 Readings of the Specification
---------------------------------

Where the specification leaves a cycle or a value open, the model takes the
readings in the following table. A value that can show in more than one cycle
is accepted in any of them, and a field that the specification leaves open is
not checked.

.. list-table:: Readings
   :header-rows: 1

   * - Point
     - Reading
   * - VECTOR_COUNT and RESULT_COUNT
     - a vector taken or a result taken in cycle c shows from c + 1 or c + 2
   * - error record and IRQ_FLAGS bits of errors
     - from two cycles after the cycle of detection. A result error of cycle
       e and DONE show from e + 2 and r + 2 as specified, a timeout from
       d + 2 and a pattern error two cycles after its END pad is loaded
   * - STATUS.OVERFLOW and IRQ_FLAGS.OVERFLOW
     - from f + 2, with the counts
   * - STATUS.END_SENT
     - one or two cycles after the vector with END is taken
   * - STATUS.MATCH_WAIT
     - set from r + 1 and clear from d + 1. A verdict that waits when a stop
       is taken is not checked until its run ends, and MATCH_WAIT is clear
       once RUNNING is clear
   * - decisions and stops after an end at once
     - taken through cycle e and never from e + 1, like results
   * - ``stop_req_o`` after a stop
     - low from t + 1, so section 6.4's "until the run ends" applies when no
       stop is taken
   * - END pad of a stop in a + 1
     - valid in t + 2 = a + 3 by the stop rule, ahead of the a + 4 of the
       first vector of a run
   * - CTRL commands
     - only bits of byte lane 0 with ``pstrb_i[0]`` set act or cause PSLVERR
   * - read data with PSLVERR
     - not checked
   * - wait states of unmapped and misaligned addresses
     - up to 4 accepted, because the specification gives none for them
   * - VECTOR_COUNT_HI and RESULT_COUNT_HI
     - bits 39:32 of the last LO read, zero in every run simulated
   * - tracker full
     - ``vec_valid_o`` is not checked in the two cycles after a cycle with 63
       or more entries, a state the TG model never causes

6. Checker
==========

``python3 dv/ps/model/check.py CASE LOG`` runs the model on one case and
prints ``PASS name``, or ``FAIL name`` with the number of differences and the
first 20 of them in cycle order. It exits with 0 for a pass, with 1 for a
difference and with 2 when the case or the log cannot be used, for example
when the program reaches a line that the case never wrote. With ``--runs`` it
also prints one line per run with its start, how and when it ended, its
vectors, results and decisions, its stop and its errors, so that a case can
be seen to reach what it was written for.

With ``--target NAME`` the checker takes several case and log pairs, checks
each, and prints the figure of the target (section 8). It exits with 1 when a
case fails or the figure misses its target.

7. Top-Level Cases
==================

7.1 Generator
-------------

``python3 dv/ps/tests/gen_cases.py`` writes the generated sequencer case
files from fixed seeds, and ``--check`` reports the files that differ from
what it would write. Each generated file starts with a line that names the
generator. ``ps_smoke``, ``ps_sync_match``, ``ps_capture_overflow``,
``ps_start_result``, ``ps_stop_after_start`` and ``ps_stop_match_wait`` are
written by hand. A case loads its programs and configuration over APB, starts a
run, polls STATUS until RUNNING is clear and reads back STATUS, IRQ_FLAGS,
the error record, the counts, PIN_FAIL and the first capture entries, then
clears IRQ_FLAGS. Commands that must meet a run at a given cycle are placed
from an upper bound of the APB time, so they start exactly there.

In gate mode ``and`` the TG models start together, so where one instance
runs alone or apart from the other a case either uses gate mode ``loop``,
in which each instance is its own chip, or arms and starts the TG models
from its own ``tg_arm`` and ``tg_start`` lines. TG latencies stay below 32
clocks at P = T, the model's in-flight limit.

7.2 Case List
-------------

The cases of the sequencer are listed in the following table. The random
programs have legal nesting, forward jumps over lines that must not run, and
calls and jumps to every word position.

.. list-table:: Sequencer cases
   :header-rows: 1

   * - Case
     - Covers
   * - ``ps_smoke``, ``ps_sync_match``
     - a first local run, and a two-instance match in sync mode
   * - ``ps_op_positions``
     - every operation at every word position, jumps from each position to
       every position
   * - ``ps_one_line_bodies``
     - loop, subroutine and match bodies of one line, a one-line loop body
       across a word boundary
   * - ``ps_nested_loops``
     - four nested loops ending on consecutive lines, in one word and across
       a word boundary
   * - ``ps_call_return``
     - calls four deep with RETURN on the line after CALL, CALL of the next
       line ending in a RETURN error
   * - ``ps_endloop_endmatch``
     - ENDLOOP on the line before ENDMATCH, MATCH at every position
   * - ``ps_repeat_trig``
     - repeats and TRIG on every control line, bit 30 stored and never sent
   * - ``ps_perr_cause0`` to ``ps_perr_cause7``
     - each pattern error cause at every word position, in local and sync
       mode
   * - ``ps_review_1``, ``ps_review_2``, ``ps_review_4`` to ``ps_review_7``
     - the findings of the pattern sequencer review (Tynset-TMU Design
       Review, section 8)
   * - ``ps_match_found``, ``ps_match_timeout``
     - a match in the first, a middle and the last iteration, 65,536
       iterations, timeouts with and without STOP_ON_FAIL, a stop before the
       first iteration end
   * - ``ps_sync_latency``, ``ps_sync_ready``
     - sync mode with results in different cycles, aligned vector for vector,
       and with random ready and latency spread
   * - ``ps_sync_stop``, ``ps_sync_stop_wait``, ``ps_stop_after_start``
     - the chip stop in a repeat of both instances, in a match wait, and in
       the cycle after START
   * - ``ps_stop_match_wait``
     - an iteration end result after a stop, which forms no verdict
   * - ``ps_stop_local``
     - stops in a repeat, on the END vector, after a timeout, with a stalled
       port, and ahead of a line with a pattern error
   * - ``ps_abort``
     - ABORT in mid-run, while idle, with START, and in a match wait in sync
       mode
   * - ``ps_tg_error_restart``, ``ps_review_5``
     - TG error results with vectors in flight, at P = T and 1.5 T, then a
       restart
   * - ``ps_capture_entries``, ``ps_capture_overflow``
     - 300 fails, all 256 entries read, older entries kept above
       CAPTURE_COUNT, the overflow flags and ``irq_o``
   * - ``ps_idle_results``
     - TG results and an error result while idle
   * - ``ps_reset_midrun``
     - resets in mid-run, in a match wait and while idle, the first access
       after each, a run from the kept pattern memory
   * - ``ps_apb_access``
     - every PSLVERR case, byte strobes, writes to counts while they change,
       count reads while running, IRQ_FLAGS and ``irq_o``
   * - ``ps_irq_race``
     - a DONE clear swept across the cycle DONE is set, and ABORT swept
       across the END result
   * - ``ps_start_results``, ``ps_start_result``
     - START across the results of an aborted run, the three result sequence
       causes, a result in a + 1
   * - ``ps_random_1`` to ``ps_random_4``
     - random programs with random ready at P = 1.5 T to 3 T and random fails
   * - ``ps_count_after_start``
     - count reads set up in the cycle of the START pulse, one count first in
       each run
   * - ``ps_error_meet``
     - START swept over the results of an aborted run at P = 8 T into a
       pattern error at the first line, so a sequence error and the pattern
       error are reported in one cycle
   * - ``ps_pad_tg_error``
     - TG errors swept across the END pad of a pattern error, one of them
       while the pad is loaded but not taken
   * - ``ps_reset_match_wait``
     - a reset of one instance in its match wait in sync mode, the other
       instance deciding alone afterwards
   * - ``ps_target_rate_1`` to ``ps_target_rate_4``, ``ps_target_latency``,
       ``ps_target_fail``
     - the targets of section 8

Finding 3 of the review, the trigger placed from t0, is a change to the
timing generator and is covered by its ``tg_trig_*`` cases. The vector number
wrap of finding 7 needs 2^40 vectors and is not reached. ``ps_review_7``
instead reads VECTOR_COUNT and RESULT_COUNT in the middle of a run of two
nested 65,536-iteration loops, past 2^16 vectors and two wraps of SEQ, and
then runs a loop of 65,536 iterations to its end.

A full tracker, and a decision and a stop in one cycle, cannot be reached
behind the TG model and the chip gates, and have no case.

8. Targets
==========

The targets are make targets in ``dv/ps/ps.mk``. Each runs its cases, prints
its figure from their logs and fails when a case fails or the figure misses.
They are listed in the following table with the figures of the last run.

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Cases
     - Figure
     - Required
     - Measured
   * - ``target-ps-rate``
     - ``ps_target_rate_1`` to ``ps_target_rate_4``, random programs into an
       always-ready port at P = T
     - cycles from the first vector to END with the port ready and no
       vector
     - 0
     - 0 over 35,754 cycles and 35,722 vectors
   * - ``target-ps-latency``
     - ``ps_target_latency``, ``ps_review_1``, ``ps_match_found``,
       ``ps_sync_latency``
     - clocks from a decision to the chosen line's first vector, where the
       output register is free in d + 3
     - at most 4
     - 4 over 241 decisions
   * - ``target-ps-fail``
     - ``ps_target_fail``, 69,651 vectors compared on every pin and failing
     - results per clock, FAIL_COUNT, capture entries bit-exact
     - one per clock, every fail counted, 256 entries
     - 69,651 results in consecutive cycles, FAIL_COUNT 69,651, all 512
       capture halves bit-exact

9. System Test
==============

9.1 Testbench
-------------

The system test runs one ``tmu_ps_top`` in front of one ``tmu_tg_top``,
connected as on the chip. The vector stream and the result stream join the
two blocks directly, and the timing generator is started by ``start_i``.
The sequencer runs in local mode, with its decision and stop inputs looped
back from its own verdict and stop outputs. Behind the timing generator sit
the timing macro, fixture and device model of its own testbench
(``tb_tg_macro``), so every result comes from compares of placed edges
against the device's programmed waveform. Each block has the APB4 master,
reset driver and monitor of its own testbench. The cycle timing is that of
section 2.2. The files are listed in the following table.

.. list-table:: System test files
   :header-rows: 1

   * - File
     - Content
   * - ``dv/ps/system/tb_ps_tg_top.sv``
     - clock, both blocks, case reader, cycle loop, watchdog
   * - ``dv/ps/system/tb_ps_tg.f``
     - testbench file list, taken from ``dv/tg/tb`` and ``dv/ps/tb``
   * - ``dv/ps/system/run_system.py``
     - builds, runs and checks the cases
   * - ``dv/ps/system/check_system.py``
     - checker of both logs against both reference models
   * - ``dv/ps/system/system.mk``
     - the ``test-ps-tg`` make target
   * - ``dv/ps/system/tests/cases``
     - the system cases

``make test-ps-tg`` builds one simulator from ``rtl/tg.f`` and ``rtl/ps.f``,
with each shared cell once, into ``build/ps_tg/sim`` and runs every case, or
the names in ``PS_TG_CASES``, with ``PS_TG_JOBS`` simulations in parallel (2
by default). It is not part of ``make test`` yet. A case passes under the
rules of section 2.6, applied to both logs and to ``check_system.py``.
Failures listed in ``dv/ps/known_issues.txt`` are reported as XFAIL.

9.2 Case and Log Files
----------------------

A system case holds the sequencer lines ``cycles``, ``seed``, ``reset``,
``apb`` and ``poll`` of section 3.2, and lines of the timing generator's case
file (Tynset-TMU Timing Generator Verification Plan, section 4.2) behind the
word ``tg``: ``skew``, ``device``, ``jitter``, ``reset``, ``apb``, ``start``,
``drop`` and ``spurious``. Lines of the TG model, the device model and the
stub of section 3.2 are refused. Lines that begin with ``#expect`` hold
values worked out by hand from the program, the device waveform and the two
specifications. They are listed in the following table.

.. list-table:: Expectation lines
   :header-rows: 1

   * - Line
     - Check
   * - ``#expect pad WORD``
     - the pad word, skipped by ``after``
   * - ``#expect taken WORD N``
     - WORD is taken N times, for example the ENDMATCH vector once per
       iteration
   * - ``#expect after WORD W...``
     - after the last WORD taken, and any pads, exactly the vectors W are
       taken
   * - ``#expect trigs N``
     - ``trig_o`` is high in N cycles
   * - ``#expect read ADDR VALUE``
     - the last sequencer read of ADDR without PSLVERR returns VALUE
   * - ``#expect tgread ADDR VALUE``
     - the same for the timing generator
   * - ``#expect capture E VECTOR LINE FAIL KIND``
     - the last reads of CAPTURE[E] hold these fields, VECTOR ``-`` when the
       model alone gives it

The testbench writes two logs. ``NAME.ps.log`` has the format of section 3.3
and ``NAME.tg.log`` that of the timing generator's log, with a ``take`` line
for every vector that the timing generator takes from the sequencer.

9.3 Checks
----------

``check_system.py`` makes the following checks, and every difference fails
the case:

- The timing generator's reference model in ``dv/tg/model`` is given a vector
  source made of the vectors that the sequencer sent. Each vector is offered
  from the first cycle after the take before it in which ``vec_valid_o`` is
  high, because the sequencer holds a vector until it is taken. Its takes,
  events, edge times, results, fixture route, interrupt and register reads
  are compared with the TG log as the timing generator's checker does.
- Expected trigger pulses are the cycles floor(t0) of every issued vector
  with TRIG, with t0 from the model's issue record. ``trig_o`` must be high in
  exactly these cycles.
- The pattern sequencer's reference model in ``dv/ps/model`` is given the
  sequencer log. It checks every vector sent, the verdicts and decisions, the
  port levels, the counts, the capture entries and every register read.
- The ``#expect`` lines are checked against the logs.

The derived TG case is written to ``build/ps_tg/cases/NAME.tg.case``.

9.4 Cases
---------

Both cases run one program on timing set 1 (P = T) and set 2 (P = 1.5 T)
with the same device: pin 1 reads high, pin 2 low and pin 0 is the status
pin. A failing vector outside a match body is made by comparing pin 1 low or
pin 2 high. The three 1.5 T vectors before the match leave every later t0
half way between two clock edges, so the trigger pulses test the rounding
down of t0. The cases are listed in the following table.

.. list-table:: System cases
   :header-rows: 1

   * - Case
     - Covers
   * - ``ps_tg_match``
     - a match loop of at most 10 iterations on status pin 0, which reads
       high from the fourth iteration on. The loop closes after 4 iterations,
       and the vectors after it follow. Six failing vectors outside the body
       are counted and captured, the three failing iterations are not, and
       the timing generator counts all nine. Nine trigger pulses
   * - ``ps_tg_timeout``
     - the same program with at most 3 iterations and a status pin that
       never reads high. The match timeout is captured with kind 1, sets
       ERR_INFO and IRQ_FLAGS.MATCH_TIMEOUT, and adds nothing to PIN_FAIL.
       Eight trigger pulses

The device change of ``ps_tg_match`` is placed half way between the strobes
of iterations 3 and 4, 19 cycles from each. The case file gives the
arithmetic.

10. Proofs
==========

10.1 Method
-----------

``make formal`` runs two SymbiYosys proofs of pattern sequencer units next to
those of the other blocks. Each harness in ``dv/ps/formal`` holds one unit,
constrains its inputs to what the rest of the block presents, and checks its
outputs against reference bookkeeping of its own. The tracker proof follows
one watched entry, which the solver may pick anywhere in a trace, so what is
proved for it holds for every entry.

Yosys takes only clocked assertions of one expression, so every property is
written a second time as concurrent SVA. The ``test-ps-*-formal`` targets
drive the same harness with random stimulus in Verilator, with these SVA, the
environment constraints as assertions and the unit's own assertions all
enabled. Each simulation counts the corner cases it must reach and fails if
one is missing.

Both proofs are unbounded, by k-induction. Lemmas that tie the unit's state
to the reference bookkeeping make the properties inductive. Every lemma is
asserted too, so a wrong lemma fails the proof rather than weakening it. The
cover task of each target shows that the constrained environment reaches the
cases that matter.

10.2 Properties
---------------

The proofs are listed in the following table.

.. list-table:: Pattern sequencer proofs
   :header-rows: 1

   * - Target
     - Unit and size
     - Properties
   * - ``formal-ps-track``
     - ``tmu_ps_track`` at its shipped size, 64 entries and 40-bit counts
     - Every result taken removes exactly one entry, and the watched entry is
       the head exactly when the result with its vector number is taken, so
       results and entries pair one to one and in order. RESULT_COUNT counts
       every result taken. Behind results in order no result sequence error
       is reported, only the timing generator error, and ``run_done`` follows
       exactly the END result. The tracker never holds more than 64 entries
       and never takes an entry while it holds 64. ``track_full`` is high
       exactly while 63 or more vectors are in flight, so behind the 52 of
       section 6.2 of the specification it never rises.
   * - ``formal-ps-track``
     - the same harness
     - A decision pulse comes only in the cycle after a cycle in which a
       verdict waited, and a verdict waits only from the cycle after an
       iteration end result of the run taken before any stop. The pulse ends
       the wait, so each iteration end gets at most one decision. START and
       every run end clear the wait, so no decision follows START until a new
       iteration end. A waiting verdict is decided in the first cycle with
       ``decision_valid_i`` in sync mode, or at once in local mode, unless a
       stop is taken in that cycle. MATCH_WAIT and ``verdict_ready_o`` follow
       the waiting verdict exactly and are neutral while idle, in local mode
       and after a stop. In sync mode the decision's pass bit is
       ``decision_pass_i``.
   * - ``formal-ps-fetch``
     - ``tmu_ps_fetch``, 8-line queue, pattern memory replaced by a free word
       (section 5.4)
     - The flow of a run starts in the cycle after a line is first at the
       head, after START or after a decision, and ends when the line that
       halts the fetch (END, ENDMATCH or a pattern error) leaves the head, or
       on a stop, flush, START or run end. The head is valid in every cycle
       of the flow. A line is at the head two cycles after the start pulse or
       a decision pulse unless a stop, flush or run end comes between. In the
       flow, every cycle with at least 4 free places and no halting line in
       the queue pushes at least one line, and so does every cycle with a
       read in flight and 4 free places. No push exceeds the free places.

With the emitter taking one line per clock, a valid head in every cycle of the
flow is the vector rate of section 5.5 of the specification seen from the
fetch side.

10.3 Environment
----------------

The constraints of each harness are listed in the following table. Inputs
not named are free in every cycle.

.. list-table:: Proof environments
   :header-rows: 1

   * - Target
     - Constraints
   * - ``formal-ps-track``
     - reset in the first cycle. Run control follows the register file: START
       only while idle, CONFIG written only while idle, flush in the cycle
       after an ABORT access or a failing check, and a normal end in the cycle
       after ``run_done``. Vectors pass through a model of the emitter's output
       register, loaded only while the tracker is not full and not after the
       END vector, and pushed when the port takes them. A pad carries no body
       or iteration mark, an iteration end is a body vector, and only an
       iteration end carries the last-iteration mark. From the load of an
       iteration end to its decision only pads are loaded, and an END pad only
       after a stop. Results come one per vector in order, only for vectors
       taken in earlier cycles and not after the END result or a failing one,
       with SEQ equal to the vector number and the last flag on the END
       vector. ERROR, fail masks, port ready, ABORT, decisions, the stop input,
       the watch choice and later resets are free. No result delay is bounded,
       so 64 vectors can be in flight.
   * - ``formal-ps-fetch``
     - reset in the first cycle. START only while idle, flush and normal end
       in any running cycle but that of the start pulse, no pattern memory
       access. The emitter pops only a valid head. A stop pulse comes in any
       running cycle but that of the start pulse. A decision pulse comes only
       after the ENDMATCH line of a match wait has left the queue, once per
       wait and never with a stop. START_ADDR, the pass bit, pops and later
       resets are free.

10.4 Pattern Memory Abstraction
-------------------------------

The fetch proof replaces the RAM wrapper by the stand-in
``dv/ps/formal/tmu_ram_1p.sv``. Its read word is a free input in every cycle,
so it covers every content of the 4,096-line memory and also a word that
changes between two reads of one address. The delivery properties therefore
hold for every program. The proof does not check which word is read. Read
addresses, bank selection and the lines that enter the queue are checked by
``test-ps-fetch`` against its next-line model. In simulation the stand-in
returns four random lines on every read, most of them NEXT, with short loops
and random targets.

10.5 Results
------------

The targets gave the results of the following table on a shared 8-core
machine under heavy load. Both proofs are unbounded, so no depth limits their
claims. The depth given is the induction length.

.. list-table:: Proof results
   :header-rows: 1

   * - Target
     - Engine
     - Proof
     - Covers
     - Simulation
   * - ``formal-ps-track``
     - smtbmc bitwuzla, k-induction depth 4
     - pass, 98 s
     - 6 of 6 by depth 14, 10 s
     - ``test-ps-track-formal``, 400,000 cycles, pass
   * - ``formal-ps-fetch``
     - smtbmc bitwuzla, k-induction depth 3
     - pass, 38 s
     - 4 of 4 by depth 12, 22 s
     - ``test-ps-fetch-formal``, 400,000 cycles, pass

The covers of the tracker stop at depth 14, so a full tracker is reached only
by the simulation, which holds 64 entries in flight in a run with ``SEED`` 1.
The proofs found no fault in the RTL. To show that they are not vacuous, each
was also run on copies of its unit with one deliberate fault: a waiting
verdict kept while idle and ``track_full`` one entry late in the tracker, and
a fetch that stops after a JUMP and a head flag one cycle late in the fetch
unit. Every copy failed its proof, and the JUMP fault gave a trace from reset
in which the head runs empty in the flow. The proofs check the units alone.
The emitter, the register file and the wiring of the top are covered by the
cases of section 2.

11. Coverage
============

11.1 Measurement
----------------

``make coverage-ps`` measures line, branch and cover-point coverage of the
pattern sequencer. It builds the cases of section 7 and the TG model cases
with Verilator line and user coverage into ``build/cov_ps``, builds the fetch
unit test ``test-ps-fetch`` the same way beside them, runs everything with
the seed ``SEED`` and writes one coverage file per case and per unit test.
``scripts/coverage_report.py`` merges them and reports on the sources of
``rtl/ps.f``. The report fails below 90% of lines or of branches, on a cover
point of section 11.2 that is not hit, on a case without coverage data that
is not a known issue, and on any failed run. The random runs of the proof
harnesses (section 10) drive the units without the rest of the block and are
not counted.

The builds use ``--coverage-per-instance``, so a cover statement inside a
generate loop keeps its index. The fetch unit's covers of operations and
errors sit in a loop over the four word positions, and the cover-point map
names them by position, for example ``tmu_ps_fetch.g_cover[2].c_loop``.

Three groups of cover points have no statement in the RTL: pads after a
decision, pattern errors by cause, and access errors. They are written in
the module ``tb_ps_cover`` (``dv/ps/coverage/tb_ps_cover.sv``), which is
bound into every instance of ``tmu_ps_top`` and reads its internal nets. The
cases are built for coverage from ``dv/ps/coverage/ps_cover.f``, which adds
this module after the RTL, so the ordinary test build is unchanged. A pad
after a decision is a pad taken at the port after the decision pulse and
before the first vector of a line.

Exclusions are listed with their reasons in
``dv/ps/coverage/exclusions.txt``. They are the package, the shared FIFO,
which the sequencer does not instantiate, the top level, which holds only
instances and wiring, and the cleared arm of the two count latches of the
register file. APB puts a setup phase between two access phases, so a read
completes no earlier than two cycles after the START access, while the
latches see the clear only in the cycle after it.

The tracker covers ``c_full`` and the emitter's ``c_full_hold`` are not in
the plan. Behind a timing generator the tracker holds at most 48 entries
(16 vectors in the input FIFO and 32 issued without a result), below the 63
at which it reports full.

11.2 Cover Points
-----------------

The cover points are given in the following table with cases that reach
them. Each point is mapped to its cover statements in
``dv/ps/coverage/cover_points.txt``.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Cases
   * - every operation ending a segment at word position 0
     - ``ps_op_positions``, ``ps_endloop_endmatch``, ``ps_random_1`` to
       ``ps_random_4``
   * - every operation ending a segment at word position 1
     - ``ps_op_positions``, ``ps_endloop_endmatch``, ``ps_random_1`` to
       ``ps_random_4``
   * - every operation ending a segment at word position 2
     - ``ps_op_positions``, ``ps_endloop_endmatch``, ``ps_random_1`` to
       ``ps_random_4``
   * - every operation ending a segment at word position 3
     - ``ps_op_positions``, ``ps_endloop_endmatch``, ``ps_random_1`` to
       ``ps_random_4``
   * - segment entered at every word position
     - ``ps_op_positions``, ``ps_one_line_bodies``, ``ps_call_return``
   * - segment running to the end of its word
     - ``ps_nested_loops``, ``ps_op_positions``
   * - fetch held by the line queue, and the line queue at its depth of 8
     - ``ps_call_return``, ``ps_nested_loops``, ``test-ps-fetch``
   * - loop and call stacks at their depth of 4
     - ``ps_nested_loops``, ``ps_call_return``, ``ps_perr_cause1``,
       ``ps_perr_cause2``
   * - pattern memory written while idle, and an access with wait states
     - every sequencer case
   * - TRIG on a line with repeats
     - ``ps_repeat_trig``, ``ps_review_4``
   * - pads in a match wait
     - ``ps_match_found``, ``ps_match_timeout``
   * - pads after a passing and after a failing decision
     - ``ps_match_found``, ``ps_endloop_endmatch``
   * - match passed, repeated after a failing iteration, and timed out
     - ``ps_match_found``, ``ps_match_timeout``
   * - stop in a match wait, and an iteration end whose result follows a stop
     - ``ps_sync_stop_wait``, ``ps_stop_match_wait``, ``ps_match_timeout``
   * - stop pad loaded, also when the output register is busy
     - ``ps_stop_local``, ``ps_random_1``
   * - stop while the fetch is held by the line queue
     - ``ps_random_2``, ``ps_random_3``, ``test-ps-fetch``
   * - stop taken in the cycle of the START pulse
     - ``ps_stop_after_start``
   * - pattern error at every word position
     - ``ps_perr_cause0`` to ``ps_perr_cause7``
   * - pattern error of each cause 0 to 7
     - ``ps_perr_cause0`` to ``ps_perr_cause7``
   * - pattern error after the repeats of the line before it
     - ``ps_perr_cause0`` to ``ps_perr_cause7``, ``ps_review_4``
   * - result sequence error of each cause (no entry, SEQ, last flag)
     - ``ps_start_results``
   * - timing generator error result
     - ``ps_tg_error_restart``, ``ps_review_5``
   * - match timeout captured
     - ``ps_match_timeout``, ``ps_stop_local``
   * - errors of two codes in one cycle
     - ``ps_error_meet``
   * - access error
     - ``ps_apb_access``, ``ps_abort``
   * - capture overflow
     - ``ps_capture_overflow``, ``ps_capture_entries``
   * - pin count saturated at 65,535
     - ``ps_target_fail``
   * - failing vectors captured in consecutive cycles
     - ``ps_capture_overflow``, ``ps_target_fail``
   * - result in the cycle of the START pulse
     - ``ps_start_result``, ``ps_start_results``
   * - ABORT in the cycle of the END result
     - ``ps_irq_race``
   * - interrupt flag cleared in the cycle it is set
     - ``ps_irq_race``
   * - access in the first cycle after reset
     - ``ps_reset_midrun``, ``ps_reset_match_wait``, and most cases at their
       first access
   * - reset in a run and in a match wait
     - ``ps_reset_midrun``, ``ps_reset_match_wait``

The wrap of the 40-bit vector number is not a cover point of this plan,
because it needs 2^40 vectors, about 1.1 * 10^12 clocks, far beyond what a
simulation can run. It is not verified by simulation, and the README lists
it among the known issues.

11.3 Results
------------

``make coverage-ps PS_JOBS=3`` with ``SEED`` 1 gave the results of the
following table on a shared 8-core machine at a load of about 40.

.. list-table:: Coverage results
   :header-rows: 1

   * - Measure
     - Result
   * - lines
     - 587 of 589 (99.7%)
   * - branches
     - 269 of 272 (98.9%)
   * - cover points
     - 33 of 33, with 93 cover statements (the wrap is not a point, section
       11.2)
   * - excluded
     - the package, the shared FIFO, the top level, and 2 lines of the
       register file
   * - run time
     - 2 min 33 s from an empty build folder, 61 cases (one a known issue)
       and 1 unit test

The run leaves the code of the vector-number wrap uncovered: the carry and WRAP updates of the
emitter's vector count (two lines and two branches). The third branch not
taken is the saturation of FAIL_COUNT, which needs 2^32 - 1 failing vectors.

12. Mutants
===========

12.1 Table
----------

``dv/ps/mutants/mutants.tsv`` holds 30 deliberate test bugs in the pattern
sequencer RTL. Each row is one line of one unit with its old text, its new
text, the operator that made it and the make target that must fail on it. A
row is only ever applied to a copy of the tree. ``scripts/mutants_draw.py
--split`` drew the lines with ``shuf`` from a fixed random source and took
each fault from the script's fixed list of operators. The draws were spread
over the units by size and split evenly between control and data logic, as
given in the following table, which counts the rows now in the table.

.. list-table:: Draws
   :header-rows: 1

   * - Unit
     - Control
     - Data
     - Target
   * - ``tmu_ps_fetch``
     - 4
     - 6
     - ``test-ps-fetch``
   * - ``tmu_ps_regs``
     - 4
     - 4
     - ``test-ps-regs-cases``
   * - ``tmu_ps_emit``
     - 3
     - 2
     - ``test-ps-run-cases``
   * - ``tmu_ps_track``
     - 3
     - 2
     - ``test-ps-run-cases``
   * - ``tmu_ps_capture``
     - 1
     - 1
     - ``test-ps-capture-cases``

A line counts as control when it branches, assigns a one-bit constant or
names a control signal (the ``CONTROL`` pattern of the draw script), and as
data otherwise. Loop headers and declarations are not drawn, and the top
level and the package hold no line that an operator can change.

The first draw gave rows M01 to M30. Three of them widened a constant slice
past its vector, which slang refuses, so they left the table for
``dv/ps/mutants/removed.tsv``: M03 and M07 of the fetch unit and M14 of the
register file. A second draw with another seed added M31 and M32 to the fetch
unit and M33 to the register file, one of the same class for each row
removed.

12.2 Targets
------------

Each row names the cheapest target expected to fail on it, chosen before the
first run. The targets are listed in the following table.

.. list-table:: Mutant targets
   :header-rows: 1

   * - Target
     - Content
   * - ``test-ps-fetch``
     - fetch unit test
   * - ``test-ps-regs-cases``
     - 14 cases of registers, run control, the error record, interrupts and
       resets
   * - ``test-ps-run-cases``
     - 27 cases of repeats, pads, verdicts, stops and result checks
   * - ``test-ps-capture-cases``
     - 9 cases of fail counts, pin counts, capture entries and overflow

The case lists are in ``dv/ps/mutants/mutants.mk``, and each target runs its
cases two at a time (``PS_MUTANT_JOBS``). Five cases were added to the
lists after the first run: ``ps_stop_after_start``, ``ps_capture_overflow``
and ``ps_target_fail``, which had failed on the unmutated tree before,
``ps_capture_entries``, which was new, and ``ps_stop_match_wait``.

A row is killed when its target fails on a check: a checker difference, an
assertion, a ``FAIL`` line of the unit test or the cycle watchdog of a
testbench. A failed build and a wall-clock time-out of a case are not kills.
The case runner names the checker that failed ahead of its reason, which
``scripts/mutants_run.py`` strips before it reads the reason.

12.3 Results
------------

``make mutants-ps`` applies every row to its own copy of the tree under
``build/mutants_ps``, checks that slang elaborates the copy with
``tmu_ps_top`` as top, and runs the row's target there, ``JOBS`` rows at a
time. Every target is also run on an unmutated copy, and the run fails when
one of them fails there. A survivor listed in
``dv/ps/mutants/equivalent.tsv`` passes only when eqy proves the mutated unit
equal to the original in the same run, each partition first given to yosys
``sat`` for up to 30 s. The fetch unit splits into about 4,000 partitions,
so the target allows 2,400 s for each target run and each proof. A survivor listed in ``dv/ps/mutants/waivers.tsv`` passes with the
reason given there. The results are given in the following table.

.. list-table:: Mutant results
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Proved equal by eqy
     - Waived
     - Survived
   * - ``tmu_ps_fetch``
     - 10
     - 8
     - 2 (M09, M32)
     - 0
     - 0
   * - ``tmu_ps_regs``
     - 8
     - 6
     - 1 (M15)
     - 1 (M13)
     - 0
   * - ``tmu_ps_emit``
     - 5
     - 4
     - 0
     - 1 (M21)
     - 0
   * - ``tmu_ps_track``
     - 5
     - 5
     - 0
     - 0
     - 0
   * - ``tmu_ps_capture``
     - 2
     - 2
     - 0
     - 0
     - 0
   * - total
     - 30
     - 25
     - 3
     - 2
     - 0

The run took 39 min with ``JOBS=3`` at a load of about 40 on a shared 8-core
machine, of which the eqy proofs of M09 and M32 took about 20 min.

M09 and M32 widen a slice or an index of the line queue's slot select past
the bits that are used, and M15 widens the slice of RESULT_COUNT_LO past the
32 bits of the read data. M13 and M21 change a reset value that is
overwritten before it is read: the running flag of an access's first cycle
is written in the cycle that makes it readable, and the START pulse clears
the vector count's carry before any vector is taken. eqy cannot prove either,
because it takes the unit's state as a free input.

M26 sets the tracker's full flag for one cycle after START. It survived the
first run, because no case in the run subset then took a stop in the cycle
of the START pulse, and ``ps_stop_after_start`` kills it since it joined the
subset.

13. Results and Known Issues
============================

``make test-ps PS_JOBS=3`` runs the 55 sequencer cases and the 6 cases of
the TG model in about one minute. A case that fails stays in the suite and is
listed in ``dv/ps/known_issues.txt``. One case is listed there,
``ps_pad_tg_error``, which meets a point that the specification leaves open.
The END pad of a pattern error is loaded into the output register, and a TG
error result ends the run before the pad is taken. The RTL records the
pattern error (code 1, with the pad's vector number) and sets both
IRQ_FLAGS.PATTERN and IRQ_FLAGS.TG_ERROR. The model reports a pattern error
only when its END pad is taken, so it expects code 3 and TG_ERROR alone. The
specification must say which is meant. Every other case passes with random
initial state seeds 1 and 7. The cases found the design faults in the
following table, both since fixed.

.. list-table:: Design faults found
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
     - Seen before the fix
   * - ``ps_start_results``
     - START in cycle a while an aborted run's results still arrive, one of
       them in a + 1
     - sequence error of cause 0, ERR_VECTOR 0, RESULT_COUNT 1
     - ERR_VECTOR holds the number of results of the run before and
       RESULT_COUNT reads 0
   * - ``ps_match_timeout``
     - STOP_ON_FAIL, a failing vector before a match, stop taken while the
       first iteration end is in flight, its result arriving after the stop
     - STATUS.MATCH_WAIT clear once the run has ended (STATUS 0x1C)
     - MATCH_WAIT stays set after RUNNING falls (STATUS 0x1E)

Not run: the wrap of the 40-bit vector number and the saturation of
FAIL_COUNT.

14. Gate-Level Checks
=====================

Two checks run on the netlist that ``make synth-ps`` writes
(``build/syn_ps/results/asap7/ps/base/1_2_yosys.v``). ``make gate-ps`` runs
both, and neither runs synthesis. The netlist is flat and holds one module,
``tmu_ps_top``, with the same port list as the RTL. The standard cells are
simulated as for the timing generator, with the RVT models and ``empty.v`` of
the ASAP7 platform's ``verilog/stdcell`` folder. The netlist contains the two
flop cells that ``dv/gate`` has two-state models of (``DFFHQx4_ASAP7_75t_R``
and ``DFFASRHQNx1_ASAP7_75t_R``), four ``fakeram7_256x256`` macros of the
pattern memory and two ``fakeram7_256x32`` macros of the capture memory. The
macros use the models of ``dv/gate``.

A target fails when ``FLOW_HOME`` does not hold the ASAP7 platform, when the
netlist is missing, empty or holds no module ``tmu_ps_top``, when Icarus or
Verilator is missing or the simulator does not build, and when the
simulation ends with an error or runs past its time limit.

14.1 Case on the Netlist
------------------------

``make gate-sim-ps`` runs the case ``ps_match_timeout`` (section 7.2)
through the testbench of section 2 with ``run_cases.py``. The case runs match
loops of four iterations that never pass, with and without STOP_ON_FAIL. The
timeouts and a failing vector ahead of a match are counted and captured, and
every run ends with reads of the status registers, the counters and the
first eight words of the capture memory. The model compares the words of
entries that were written and leaves those of entries never written free.

The simulator is built from the file list ``build/gate_ps/gate.f`` in place
of ``rtl/ps.f``. The list holds the package ``tmu_ps_pkg``, the
combinational cell models, the two-state flop models and macro models of
``dv/gate`` and the netlist. Both instances of the testbench are the
netlist's ``tmu_ps_top``, which has no parameters. The platform's sequential
cell file is left out for speed, so a netlist with any other sequential cell
does not build, and ``make gate-flops`` runs first to compare the flop models
with the platform's cells. The netlist has no assertions, so the case passes
on the testbench's own checks, ``check_tg.py`` and the reference model's
agreement with every logged output. The list of known issues is not read.
After a pass the target prints the number of cycles and of log lines of each
kind that the checker compared. The simulation and the check are each
allowed ``GATE_PS_TIMEOUT`` seconds (3,600 by default).

14.2 Reset from Unknown State
-----------------------------

``make gate-reset-ps`` simulates the netlist in Icarus with the platform's
cell models, its flops included, so every flop and macro word starts
unknown. The testbench ``dv/gate/tb_gate_reset_ps.sv`` drives ``clk_i`` at
360 MHz. ``rst_ni`` is low from time 0 and rises at 8T + T/3. The APB, the
result stream, ``vec_ready_i``, the decision inputs and ``stop_i`` are held
at zero.

The outputs in the following table are sampled at 15T/16 of every cycle from
the first clock edge, which gives 7 cycles in reset and 257 cycles from the
release. A bit that is X or Z in any of these cycles fails the check, and
the log names it with its first cycle and the number of cycles in which it
was unknown. ``prdata_o`` is data, and ``vec_data_o`` is defined only while
``vec_valid_o`` is high, so neither is checked.

.. list-table:: Control outputs checked after a reset from X
   :header-rows: 1

   * - Output
     - Bits
   * - ``pready_o``, ``pslverr_o``
     - 2
   * - ``vec_valid_o``
     - 1
   * - ``verdict_ready_o``, ``verdict_pass_o``
     - 2
   * - ``stop_req_o``
     - 1
   * - ``irq_o``
     - 1
   * - total
     - 7

The run passes only on a log line that starts with ``gate-reset-ps: PASS``.
It is allowed ``GATE_RESET_TIMEOUT`` seconds (1,800 by default). With
``rst_ni`` held high from time 0 instead, the same testbench leaves six of
the seven bits unknown in every cycle, which shows that the simulation does
start the netlist from unknown values.

14.3 Results
------------

The results in the following table were taken on the netlist of 18,168 cells
and six macros that ``make synth-ps`` wrote from this tree in 4.6 min. The
run times were measured at a load of about 40 on a shared 8-core machine.

.. list-table:: Gate-level results
   :header-rows: 1

   * - Target
     - Result
     - Run time
   * - ``gate-flops``
     - pass, 20,000 steps with no difference
     - under 1 s
   * - ``gate-sim-ps``
     - pass, 426 APB accesses (24 of them to the capture memory), 377
       vectors, 377 results, 18 vector port and 8 interrupt values, as
       predicted by the model over 3,099 cycles
     - 3.9 min to build with ``GATE_SIM_JOBS=2``, and 0.25 s to simulate
   * - ``gate-reset-ps``
     - pass, all 7 control output bits known in 7 cycles in reset and 257
       from the release
     - 15 s, Icarus build included

The log of ``gate-sim-ps`` is the same as that of the RTL run of
``ps_match_timeout`` with ``SEED`` 1, line for line, except for the 12 reads
of capture entries that were never written, which return the random initial
contents of the memory.
