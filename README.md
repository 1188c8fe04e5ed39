# Tynset-TMU

This repository holds the blocks of a 64-pin ATE pin-electronics ASIC, each
usable alone with its own top, package, specification, reference model and
testbench. The chip carries eight identical instances of each, one per group
of eight pins.

- The time-measurement unit (`tmu_top`) selects comparator edges, digitizes
  them with three 256-tap interpolating delay lines by Nutt interpolation,
  corrects the coarse clock count with a phase-shifted arbiter, and keeps
  exact per-job statistics. It is configured over APB4 and sends its results
  as records on a 64-bit AXI4-Stream.
- The edge-placement timing generator (`tmu_tg_top`) turns a stream of test
  vectors into drive and compare edges of eight pins with a resolution of
  T/256, checks the compare outcomes and returns one pass/fail result per
  vector. Its calibration engine measures the skew of all 48 edge channels
  through the calibration fixture and writes the deskew registers.
- The pattern sequencer (`tmu_ps_top`) runs a program of 4,096 vector lines
  with loops, calls and match loops, sends one vector per clock to the
  timing generator, pairs its pass/fail results with the vectors and
  captures the failing ones.

All three run on one 360 MHz clock domain (the measurement unit also on a
quarter-period shifted copy) and share the cells of `rtl/cells`.

## Time-measurement unit

### Block diagram

```
             APB4                    trigger                 AXI4-Stream
               |                        |                         ^
        +------v-------+   jobs   +-----v------+  tokens  +--------+--------+
        | tmu_regfile  |--------->| tmu_edge_  |--------->| tmu_assembler   |
        | tmu_job_queue|          | seq (x3    |          | arbiter, mul,   |
        +------+-------+          | line_ctrl) |          | div             |
               | irq              +--+----^--^-+          +---+--------^----+
                                     |    |  |    lookup      |        |
            sel/invert/osc/clear     |    |  |  +-------------+        |
   +--------------------------+      |    |  |  |                      |
   | timing macro (testbench) |<-----+    |  |  v                +-----+------+
   | selectors, 3 x 256 taps, |  words    |  | +-----------+     | tmu_stats  |
   | capture flops, ring osc  |---------->+  | | tmu_cal   |     | 2 banks,   |
   +-------------+------------+  decoders    | | histograms|     | histogram  |
                 | levels                    | | ping-pong |     +-----+------+
                 v                           | +-----+-----+           |
        +--------+---------+  stamps, pairs  |       | records   +-----v------+
        | tmu_coarse       |-----------------+       +---------->| tmu_stream |
        | clk and clk_ps   |                                     | _out, FIFO |
        +------------------+                                     +------------+
```

The timing macro (channel selectors with invert, clear gates, the three lines
with their capture flops and the ring oscillator) is outside the block. The
testbench models it.

### Features

- 16 comparator channels, three 256-tap interpolating delay lines
- Seven modes: rise time, fall time, propagation delay, pulse width, period,
  duty cycle and frequency, with edge polarity and ordinal per edge
- Eight-deep job queue over APB4, up to 65,535 repetitions per job, a timeout
  per job, a trigger input that arms a job at a vector cycle, and abort
- An attempt whose gate may have opened on a high level (a guard error) is
  discarded and armed again within the repetition's own timeout, so a job
  that completes returns exactly its repetitions, and the summary counts the
  discarded attempts
- Nutt interpolation with a linear table after reset and code-density
  calibration of 2^23 hits per line, ping-pong tables swapped only at job
  boundaries, and background recalibration
- Coarse count from 24-bit counters on the main and the quarter-period
  shifted clock, corrected exactly by the phase-shifted arbiter
- Results in femtoseconds through a pipelined multiplier, duty cycle and
  frequency from one radix-4 divider with exact rounding
- Exact per-job statistics in two banks (count, minimum, maximum, sum of
  deviations and of their squares) and a 64-bin histogram
- Records on a 64-bit AXI4-Stream with full backpressure, and a level
  interrupt with a sticky error record

### Release 1.0

This tree holds release 1.0 of the time-measurement unit with later
changes: the bound on the wait of a calibration record, a calibration that
finishes only when the stream has accepted the last beat of its records, a
bound on the phase of the phase-shifted level samplers, and a driving cell on
every input and a load on every output in the SDC. Every feature above is in
the RTL and tested at the top level, and `make ci` passes. The synthesis,
the gate-level runs and the layouts of every unit were repeated on this
tree. The known issues at the end remain. None of them loses or corrupts data or
hangs the block.

### Measured results

Every figure below was measured by the make target named beside it, on the
RTL of this tree unless the row says otherwise. The target runs use the
shipped sizes (24-bit coarse counters, 2^23 hits) and the tap profile fixed in
`dv/tests/cases/tap_profile.txt`.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| largest calibrated bin-center error | 1.5 ps | 0.021 ps | `make target-cal` |
| calibration time with reports on | 2^23 + 1,000 clocks | 2^23 + 800 clocks | `make target-cal` |
| beats of other records accepted while a calibration record waits, results at the full rate and TREADY high one clock in 8 to 12 | 89 (interface specification, section 11.1) | 32 to 52 | `make test` (`cal_record_backpressure`) |
| RMS interval error, 10,000 intervals of 0 to 10 us | 10 ps | 7.602 ps | `make target-rms` |
| coarse count of 2^24 - 1 clocks | exact | exact (32 ps total error on the linear table) | `make target-coarse` |
| coarse count of 2^24 clocks | range error | range error | `make target-coarse` |
| two-channel interval, 50 ns period, reports on | 20 M/s | 20.0 M/s (18.000 clocks per record) | `make target-throughput` |
| 65,535 repetitions in one job | exact sums | exact | `make test-reps-max` |
| cells after synthesis | | 117,202 and 9 macros, 19,491 um^2 | `make synth-tmu` |
| worst setup slack before layout, slow and fast corner | 0 ps or more | +161.8 ps and +183.3 ps, both on the level window | `make synth-tmu` |
| skew of the phase-shifted level sampler against the main one, every line, slow and fast corner, on the layout of `tmu_coarse` alone with the unit's own clock trees | T/32, 86.8 ps (interface specification, section 4.2) | -31.6 ps and -17.0 ps | `make pnr-tmu_coarse` |
| top-level cases against the reference model | | 131 of 131 pass | `make test` |
| line and branch coverage | 90% | 99.9% of lines, 99.7% of branches | `make coverage` |
| mutants killed or proved equivalent | 30 | 30 (28 killed, 2 proved equal by eqy) | `make mutants` |
| calibrated case on the synthesized netlist | passes | passes (`gate_cal_prop`, 21 records over 8,390,958 clocks) | `make gate-sim` |
| control outputs known after a reset from X | 26 of 26 bits | 26 of 26 bits | `make gate-reset` |

The synthesis figures are for the whole block before placement, with ideal
clocks and no wires. Hold is left to layout there.

The whole block (117,202 cells after synthesis) is too large for the stock
flow in one piece, so every unit of `tmu_top` is laid out on its own at full
size by `make pnr-<unit>`, from `syn/config.mk` and `syn/tmu.sdc`, at 360 MHz
on `clk_i` and on the quarter-period `clk_ps_i` at the slow (WC) and fast (BC)
corners, with a BUFx2 driving every input and 3.9 fF on every output.
`scripts/pnr_report.py` fails a run on any negative slack, router DRC
violation or unrouted net, on a missing report, a missing or repeated section
or a line it cannot read, and on a run of `tmu_coarse` whose phase-shifted
sampler skew passes T/32 on any line. The two reset synchronizers of `tmu_top`
get no run of their own, because they are the same two-flop chain as the
synchronizers laid out in `tmu_coarse`.

`make pnr` lays out the nine units of `tmu_top`, the six units of `tmu_tg_top`
and the whole `tmu_ps_top`, three runs at a time (`PNR_JOBS`). Detailed
routing takes 7.3 to 13.8 GiB in the six largest runs (13.8 GiB in
`tmu_ps_top`, 12.9 GiB in `tmu_stats`, 12.5 GiB in `tmu_assembler`, 8.8 GiB in
`tmu_tg_period`, 7.7 GiB in `tmu_cal` and 7.3 GiB in `tmu_tg_pin`) and 5.8 GiB
at most in the others, and every other stage stays below 2 GiB, so one large
and one other run route at a time, each behind a lock, while the other stages
go on. A failed run does not stop the others. `make pnr` then checks the build
folders of all three blocks with `scripts/pnr_report.py` and fails if any run
or report failed. Every run records its commit in `src/commit.txt`, together
with any change under `rtl` or `syn` that was not committed, and the report
marks the commit of such a run with "+".

The layout tables of the three blocks are from one `make pnr` of a clean clone
on 8 cores and 23 GiB, which passed in 4 h 25 min. In that run `tmu_cal` still
routed behind the lock of the smaller runs, and its 7.7 GiB then moved it to
the large ones. The lock decides only when a run routes, not what it routes,
so the figures stand for this tree.

The following units were laid out by `make pnr-<unit>` and checked by
`scripts/pnr_report.py`. Every run is of this tree, and has every net routed
and no router DRC violation. Slacks are in ps.

| Unit | Cells | WC setup | WC hold | BC setup | BC hold | Result |
| --- | --- | --- | --- | --- | --- | --- |
| `tmu_stats` | 38,853 | +938.5 | +30.6 | +1421.3 | +6.7 | pass |
| `tmu_assembler` | 37,423 | +937.2 | +38.4 | +1017.7 | +5.9 | pass |
| `tmu_cal` (nine macros) | 12,029 | +709.7 | +32.7 | +1009.7 | +8.6 | pass |
| `tmu_edge_seq` | 11,733 | +727.3 | +29.9 | +929.8 | +7.1 | pass |
| `tmu_stream_out` | 12,398 | +677.5 | +51.0 | +901.0 | +17.9 | pass |
| `tmu_job_queue` | 4,759 | +1111.1 | +21.5 | +1539.1 | +7.0 | pass |
| `tmu_coarse` | 4,179 | +23.3 | +23.3 | +114.7 | +1.0 | pass |
| `tmu_therm_decoder` | 4,097 | +1282.4 | +29.0 | +1626.0 | +7.4 | pass |
| `tmu_regfile` | 2,307 | +631.3 | +32.0 | +880.5 | +9.6 | pass |

In `tmu_coarse` the main-reset synchronizer of the phase-shifted domain takes a
main-domain data flop, and that path has +491.7 ps of setup slack at WC in
the unit's layout. The hold slack between the two stages of the phase-shifted
synchronizer is +17.4 ps at BC. The level-port paths of `tmu_coarse` are held
between 60 ps and 200 ps by the level window of the SDC, with the BUFx2
driver counted, and the +23.3 ps WC setup and +1.0 ps BC hold slacks are on
that window. The main and the phase-shifted synchronizer of each line take
the same level net, so the sampler skew of -31.6 ps at WC (-17.0 ps at BC) is
the clk_ps tree's earlier arrival at its synchronizers.

### Known issues

- Duty cycle and frequency need a high and a low time of at least 6 T, so the
  fastest signal they measure is about 30 MHz, and they take one measurement
  every second period. A frequency measurement at 40 MHz is therefore not
  possible, and the divider-limited credit case is tested at the fastest legal
  rate (`freq_fastest`) and in the assembler unit test.
- The job-progress proof (`make formal-edge-seq`) is unbounded at TIMEOUT up
  to 255 and REPS up to 15, not at the full 32-bit TIMEOUT and 16-bit REPS.
  Its induction step at those widths, and at 16-bit TIMEOUT with 8-bit REPS,
  was stopped undecided after 10 minutes.
- The cases compared exactly with the reference model leave out stimulus
  whose outcome it cannot predict: a main reset with TREADY high during a
  calibration record, a CAL_SWAP close to the end of a pass or random TREADY
  during a pass with records (the pass length is left to the design), and,
  with a capture window, the register reads that a metastable resolution can
  change and retries, aborts or expiries at a capture. The `robust_*` cases
  run that stimulus, and signals faster than the minimum times, and check
  only what the specification guarantees for any input (no hang, no lost,
  duplicated or malformed record). A pass waiting for a pending exchange
  could not be produced from the ports and is not run, and neither is a
  second job queued behind one that ends while the last beats of a
  calibration record are held, because which table it takes depends on when
  a statistics bank frees, which the model does not predict.
- The unit tests (`make unit`) take 13 to 51 s each with `JOBS=2` on a loaded
  machine, almost all of it Verilator's C++ compile, and `test-assembler`,
  `test-stats` and `test-div` stay above the 30 s aimed at. Lighter C++
  optimization was measured and not kept. Model code at -O0 saves 6 to 13 s
  of the `test-assembler` build but makes the `test-cal` simulation 3 to 5
  times slower, and -O1 saves nothing (section 8.1 of the verification plan).
- The full-size calibration, RMS, coarse-range and throughput runs take about
  30 minutes together, so they are separate make targets (`make targets`) and
  not part of `make ci`.
- The sampler skew in the measured results is that of `tmu_coarse` laid out
  alone, with the unit's own clock trees. There `clk_i` drives 663 flops and
  `clk_ps_i` 136. In `tmu_top`, `clk_i` drives 17,480 flops and the nine
  macros, and `clk_ps_i` drives 138 flops (netlists of the synthesis step of
  `make pnr-tmu_coarse` and of `make synth-tmu`). The block's part of s
  (interface specification, section 4.2) depends on the insertion delays of
  the block's own two trees, so it is not measured. Only a layout of the
  whole `tmu_top` through clock tree synthesis would measure it, and none has
  been run.
- Paths between the units of `tmu_top` are timed after synthesis only. Each
  unit run gives its ports an input and an output delay of 0.30 T from a flop
  taken to sit at the unit's own clock insertion delay (`syn/tmu.sdc`), so a
  path from a flop of one unit to a flop of another can take up to about
  1.4 T across the two runs, while the block allows it T. A path that also
  crosses a third unit from an input to an output port can take more (from
  `tmu_job_queue` through `tmu_edge_seq` and back, 1.8 T). The only logic of
  `tmu_top` outside its units is the two reset synchronizers, and their trees
  (6,759 and 136 flops) are laid out in no run. `make synth-tmu` times these
  paths on the whole block with ideal clocks and no wires. There no path
  between two `clk_i` flops has less than +1,098.9 ps of setup slack at WC
  and +1,965.4 ps at BC, and the worst from a flop of one unit to a flop of
  another is +1,136.8 ps at WC (from `tmu_regfile` to `tmu_cal`). The wire
  delay and clock skew between units, the hold slack of these paths, and
  recovery and removal on the reset trees are not measured.
- In the netlist of `make synth-tmu`, synthesis merges the main-domain flop
  that starts the main-reset crossing into the phase-shifted domain with the
  equal `run_q` flop of `tmu_stats`, so in the block that crossing starts in
  the statistics unit, with +504.6 ps of setup slack at WC and +596.0 ps at
  BC before layout. The layout figure of the crossing is of `tmu_coarse`
  alone, with its own flop.

## Timing generator

### Block diagram

```
  vectors      APB4            start_i                               results
     |           |                |                                     ^
+----v-----------v--+  commands  +v-------------------+  issue   +-------+--------+
| tmu_tg_regs        |---------->| tmu_tg_period       |--------->| tmu_tg_result  |
| tables, errors,    |           | FIFO, period table, |    |     | reorder buffer |
| counts, irq        |           | 17.16 issue loop,   |    |     | pass/fail      |
+---------+----------+           | run control         |    |     +-------^--------+
          | timing memory,       +----------^----------+    |             | outcomes
          | deskew                          | cal vectors   v             |
          |                      +----------+----------+  +-+-------------+--------+
          |                      | tmu_tg_cal          |  | tmu_tg_pin (x8)         |
          +--------------------->| search per pin,     |->| timing RAM, deskew,     |
                                 | reference channel,  |  | edge adders, formatter, |
                                 | fixture route       |  | 6 event queues, lanes   |
                                 +----+----------+-----+  +-----+---------------^---+
                                      | ref      | fixture      | events        | returns
                                 +----v----------v--------------v---------------+---+
                                 | timing macro (testbench): 48 verniers, reference |
                                 | channel, drivers, window comparators, fixture    |
                                 +--------------------------------------------------+
```

The timing macro (verniers, driver formatter, pin driver, window comparators,
reference channel and calibration fixture) is outside the block. The
testbench models it together with the device.

### Features

- Eight pins with four drive channels (E0 to E3) and two compare channels
  (C0, C1) each, events as a clock cycle and an 8-bit vernier code (T/256,
  10.85 ps)
- 64 timing sets: a 16.16 period from T to 65,536 T per set, and per pin a
  format (NRZ, RZ, RO, SBC), an edge-strobe or window compare mode and six
  16.8 offsets, in one 64-word RAM per pin
- One vector per clock at P = T, start times accumulated exactly in 2^-16 T,
  one rounding of t0 + offset + deskew to the vernier step
- Signed 2.8 deskew per channel, from -T to T - T/256
- Per-channel event queues with order, past and full checks, two compare lanes
  per pin paired by their expected return cycle, results in vector order with
  compared and fail masks, fail count and first failing vector
- Input FIFO of 16 vectors with prefill while armed, start by APB or by
  `start_i` for all instances of a chip in one clock, underrun, end-of-pattern
  and abort with a drain of the return latency
- Trigger output `trig_o`, high for one clock in the start cycle of every
  vector with its TRIG bit set
- Deskew calibration of every channel by binary search over 1,024 steps with
  a majority of 16 to 256 samples per step, all pins in parallel, with the
  reference channel in one instance and a common start for all instances
- Sticky error record with vector, pin and channel, and a level interrupt

### Measured results

Every figure below was measured by the make target named beside it, on the
RTL of this tree.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| vectors at P = T, every pin in SBC format or window compare | one per clock, one result per vector | 1.000 results per clock, 2,400 results for 2,400 vectors, no underrun | `make target-tg-rate` |
| events against the reference model, random programs over all 64 sets | bit-exact | bit-exact, 28,653 events | `make target-tg-events` |
| spread of device-plane times after calibration, 48 channels, 64 samples, 2 ps RMS jitter, skews over +-1.5 ns | 2.5 steps (27.1 ps) | 1.81, 1.68 and 2.07 steps (19.7, 18.2 and 22.5 ps) on three seeds | `make target-tg-cal` |
| calibration time, 64 samples, CAL_PERIOD 12 | 65,536 clocks | 52,274 clocks | `make target-tg-cal` |
| top-level cases against the reference model | | 99 of 99 pass | `make test-tg` |
| trigger pulses against the model, in every case with TRIG vectors | the t0 cycle of every TRIG vector | exact in every case, 9 `tg_trig_*` cases among them | `make test-tg` |
| line and branch coverage, cover points | 90%, every point | 100% of lines and branches, 41 of 41 cover points | `make coverage-tg` |
| proofs of the event queue, result unit and issue loop | | 3 of 3 pass, unbounded (k-induction) | `make formal` (`formal-tg-*`) |
| mutants killed or proved equivalent | 30 | 30 (26 killed, 2 proved equal by eqy, 2 waived with reasons) | `make mutants-tg` |
| cells after synthesis | | 129,516 and 8 macros, 30,265 um^2 | `make synth-tg` |
| worst setup slack before layout, slow and fast corner | 0 ps or more | +612.8 ps and +856.9 ps | `make synth-tg` |
| case `tg_gate` (every format, both compare modes, a 16-sample calibration, TRIG) on the synthesized netlist | passes | passes, 17,777 cycles, 81 results, 20,712 events and 21 trigger pulses checked | `make gate-sim-tg` |
| control outputs known after a reset from X | every bit | 58 of 58 bits | `make gate-reset-tg` |

The synthesis and gate-level figures are of this tree. The synthesis figures
are for the whole block before placement, with ideal clocks and no wires.
Hold is left to layout there. Most of the cells are in the 48 event queues
with their checks and in the per-pin pipelines.

Each unit of `tmu_tg_top` is laid out on its own by `make pnr-tg-<unit>`
from `syn/tg_config.mk` and `syn/tg.sdc`, at 360 MHz at the slow (WC) and
fast (BC) corners, and checked by `scripts/pnr_report.py`. `make pnr` runs
all six units (`tmu_tg_period`, `tmu_tg_pin`, `tmu_tg_cal`, `tmu_tg_result`,
`tmu_tg_regs` and `tmu_tg_trig`) among its runs. The event queues and edge
adders are laid out inside `tmu_tg_pin`. Every run below is of this tree,
and has every net routed and no router DRC violation. Slacks are in ps.

| Unit | Cells | WC setup | WC hold | BC setup | BC hold | Result |
| --- | --- | --- | --- | --- | --- | --- |
| `tmu_tg_period` | 26,388 | +298.4 | +55.1 | +669.9 | +22.2 | pass |
| `tmu_tg_pin` (one pin, one macro, with `tmu_tg_lanes`) | 16,771 | +613.9 | +44.8 | +910.0 | +18.4 | pass |
| `tmu_tg_cal` | 10,737 | +361.4 | +73.7 | +762.1 | +25.4 | pass |
| `tmu_tg_result` | 9,002 | +955.7 | +70.6 | +1482.2 | +27.2 | pass |
| `tmu_tg_regs` (with `tmu_tg_record`) | 8,163 | +204.8 | +35.4 | +686.9 | +17.9 | pass |
| `tmu_tg_trig` | 459 | +514.8 | +71.7 | +821.3 | +30.3 | pass |

The whole block was also run through the flow by `make pnr-tg-block` to see
the wires of the top level, above all the abort of a run (the OR of the
registered error reports, used in the same cycle by about 2,500 loads in the
eight pin slices, the reorder buffer and the period generator).
Synthesis merges the abort into the clear and enable logic of every unit,
so no single net keeps those loads. `syn/tg_grt_corners.tcl` therefore times
the abort as the paths from the valid flops of two of the error reports that
it ORs (the ABORT command's and the reorder buffer's) through that logic to
every endpoint.

The run reached synthesis, floorplan and placement. With the flow's
timing- and routability-driven global placement it had not converged after
about 2,000 iterations in more than an hour, so it was continued from its
floorplan by `make pnr-tg-block-resume`, with placement neither timing- nor
routability-driven and without the flow's timing repair after placement.
`make pnr-tg-block-place` timed the placed block (152,300 cells, 8 macros)
with placement parasitics and ideal clocks:

| Figure | WC | BC |
| --- | --- | --- |
| abort paths, setup slack | +688.9 ps | +1,712.3 ps |
| abort paths, hold slack | +224.2 ps | +85.7 ps |
| worst setup slack of the block | -594.9 ps (783 endpoints) | +669.8 ps |
| worst hold slack of the block, before hold repair | -12.2 ps | -11.4 ps |

The abort keeps more than the 300 ps of setup slack below which it would be
distributed from registered copies, so it is left as it is. The worst
abort path runs from the ABORT command's report to an event queue of pin 4
in 2,027 ps. The run is of the RTL before the trigger output and the module
splits. Clock tree synthesis and global route were started from the placed
block but had not finished when this tree was released, so no figure of the
block with its clock tree or its global routes is given.

### Release 1.0

This tree holds release 1.0 of the timing generator. Every feature above is
in the RTL and tested at the top level against the reference model, `make ci`
passes, every unit of `tmu_tg_top` passes its layout at 360 MHz at both
corners (`make pnr`), the whole
block has been placed with the abort paths above 300 ps of setup slack, and
the synthesized netlist passes `make gate-sim-tg` and `make gate-reset-tg`.
The known issues below remain. None of them loses or corrupts data or hangs
the block.

### Known issues

- The whole block has been placed, but without the flow's timing repair
  after placement, and its clock tree and global route have not been run to
  the end, so its whole-block setup and hold figures are not a sign-off. It
  misses setup at WC by 594.9 ps on 783 endpoints after placement. The paths behind those endpoints were not
  examined, and every unit passes its own layout with timing repair.
- The top-level cases cannot show that a normal run waits for its last
  trigger pulse, because every result leaves at least LEAD cycles after its
  issue, so the pulse always comes first. The proof of the issue loop covers
  that wait.
- Paths between the units of `tmu_tg_top` are timed after synthesis only.
  Each unit run gives its ports an input and an output delay of 0.30 T from
  a flop taken to sit at the unit's own clock insertion delay (`syn/tg.sdc`),
  so a path between two units can take up to about 1.4 T across the two
  runs, while the block allows it T. The abort also crosses `tmu_tg_period`,
  whose run allows about 0.4 T from `fatal_i` to `abort_o`. The logic of
  `tmu_tg_top` outside its units is the OR of the 19 error reports other than
  calibration's into the fatal input of the period generator, the AND of the
  eight pin-idle flags, and the reset synchronizer with its tree to 10,584
  flops. No unit run contains it, and its only layout is the placement of the
  earlier RTL by `make pnr-tg-block` described above, without clock tree,
  routing or timing repair. `make synth-tg` times these paths on the whole
  block with ideal clocks and no wires. There the worst setup slack from a
  flop of one unit to a flop of another is +1,272.9 ps at WC and +2,048.7 ps
  at BC (from `tmu_tg_period` to the event queues of the pin slices), and no
  path between two flops of the block has less. The wire delay and clock
  skew between units, the hold slack of these paths, and recovery and
  removal on the reset tree are not measured.

## Pattern sequencer

### Block diagram

```
   APB4                  vectors to the          results from the   decision, stop
     |                   timing generator        timing generator   in; verdict,
     |                         ^                       |            stop request out
+----v-----------+     +-------+--------+  entries  +---v----------------+---+
| tmu_ps_regs    |     | tmu_ps_emit    |---------->| tmu_ps_track           |
| control, error |     | repeats, pads, |           | 64 in-flight entries,  |
| record, counts,|     | END pads,      |<----------| result checks, match   |
| irq            |     | output register|  stop     | verdicts, decisions,   |
+--+----------+--+     +-------^--------+           | stop                   |
   |          |                | lines              +---+--------------+-----+
   | capture  | pattern+-------+--------+  decisions    |              | fails
   | reads    +------->| tmu_ps_fetch   |<--------------+              |
   |                   | 4 x 256 x 256  |                              |
   |                   | RAM, segment   |       +----------------+     |
   |                   | decode, stacks,|       | tmu_ps_capture |<----+
   +------------------------------------------->| counts, 256 x  |
                       +----------------+       | 64 capture RAM |
                                                +----------------+
```

The pattern memory holds 4,096 lines of 64 bits, four to a 256-bit word. The
fetch unit reads one word per clock and passes the segment of lines that ends
at the first control operation to the line queue, so every operation,
including one-line loop and subroutine bodies, keeps the rate of one vector
per clock. Results come back from the timing generator in vector order and
are paired with the tracker's entries.

### Features

- 4,096 program lines of a vector word (eight 3-bit pin codes, a timing set
  and TRIG), a repeat count of 1 to 4,096 and one control operation: NEXT,
  LOOP, ENDLOOP, JUMP, CALL, RETURN, MATCH, ENDMATCH and END
- One vector per clock from the first vector to END through every operation,
  with 4 nested loops, 4 nested calls and one match loop of up to 65,536
  iterations
- Pattern errors detected in program order, with an END pad in place of the
  erroneous line after every earlier vector has been sent
- Match loops decided from the pass/fail results of each iteration, in local
  mode or in sync mode across the instances of a chip, with pads from the
  iteration end until the decision, and the next line 4 clocks after it
- 64-entry in-flight tracker with sequence, last-flag and error checks of
  every result, and stop on fail across instances
- Fail capture of 256 entries of 64 bits (vector number, line, fail mask,
  kind), a saturating 32-bit fail count and 16-bit counts per pin, match
  timeouts captured as fails, and an overflow flag
- 40-bit vector numbers with a sticky wrap flag, sticky error record with
  line address and vector number, and a level interrupt

### Measured results

Every figure below was measured by the make target named beside it, on the
RTL of this tree.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| one vector per clock from the first vector to END into an always-ready port, random programs | no cycle without a vector | 0 cycles without a vector in 35,754 cycles (35,722 vectors) | `make target-ps-rate` |
| decision to the first vector of the chosen line | 4 clocks at most | 4 clocks, over 241 decisions | `make target-ps-latency` |
| one result per clock, every result failing | every fail counted, the first 256 captured bit-exact | 69,651 of 69,651 counted, 256 entries bit-exact | `make target-ps-fail` |
| 100 failing match iterations at P = T behind the timing generator model | no underrun, no cycle without a vector | no underrun, no cycle without a vector | `make test-ps PS_CASES=ps_review_1` |
| top-level cases against the reference model | | 60 of 61 pass, the other a listed known issue | `make test-ps` |
| fetch unit against an independent next-line model, random programs | no bubble | 2,032 programs, 165,290 lines, 0 bubbles | `make test-ps-fetch` |
| with the timing generator: match on a device status pin, captured fails, `trig_o` in the t0 cycle of every TRIG vector | passes | 2 of 2 cases pass | `make test-ps-tg` |
| proofs of tracker pairing, occupancy and decisions, and of the fetch delivering a line per clock | | 2 of 2 pass, unbounded (k-induction) | `make formal` (`formal-ps-*`) |
| line and branch coverage, cover points | 90%, every point | 99.7% of lines, 98.9% of branches, 33 of 33 points | `make coverage-ps` |
| mutants killed or proved equivalent | 30 | 30 (25 killed, 3 proved equal by eqy, 2 waived with reasons) | `make mutants-ps` |
| cells after synthesis | | 18,168 and 6 macros, 14,083 um^2 | `make synth-ps` |
| worst setup slack before layout, slow and fast corner | 0 ps or more | +546.4 ps and +823.4 ps (register to register +1,841.8 ps and +2,206.3 ps) | `make synth-ps` |
| case `ps_match_timeout` on the synthesized netlist | passes | passes, 3,099 cycles, 377 vectors and results checked | `make gate-sim-ps` |
| control outputs known after a reset from X | every bit | 7 of 7 bits | `make gate-reset-ps` |

The whole block, below 40,000 cells, is laid out in one piece by `make pnr-ps`
(also run by `make pnr`) from `syn/ps_config.mk` and `syn/ps.sdc`, at 360 MHz
at the slow (WC) and fast (BC) corners with a BUFx2 driving every input and
3.9 fF on every output, and checked by `scripts/pnr_report.py`. The run of
this tree has every net routed and no router DRC violation. Slacks are in ps.

| Block | Cells | Area (um^2) | Die (um^2) | WC setup | WC hold | BC setup | BC hold | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tmu_ps_top` (six macros) | 26,060 | 14,779.1 | 37,179.9 | +70.8 | +60.6 | +624.4 | +24.3 | pass |

The cell count is taken at global route and includes the tap cells and the
buffers that the flow adds. The worst setup path at WC is the APB read from
`paddr_i` to `prdata_o`, which passes through the block from input to output,
so it has the clock period less both port delays, and hold repair has put
buffers on `paddr_i`.

### Known issues

- The wrap of the 40-bit vector number needs 2^40 vectors, about 1.1·10^12
  clocks, and is not reached in simulation, so the wrap logic and STATUS.WRAP
  are not verified by simulation, and the wrap is not a cover point. The
  saturation of FAIL_COUNT (2^32 - 1 fails) is not reached either.
- `ps_pad_tg_error` fails against the reference model: when a timing
  generator error ends a run while a pattern error's END pad is loaded but
  not yet taken, the design reports the pattern error as the specification
  says (section 4.3), and the model reports it only once the pad is taken.
  The model is to be corrected.
- The tracker never fills behind the timing generator (at most 48 entries
  seen against 63), so its full flag and the emitter's hold are covered by
  the tracker proof and not by a top-level case, and so are a decision and a
  stop taken in one cycle.

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | measurement unit: ports, registers, job descriptor, edge sequence, records, errors |
| `doc/design_review.rst` | review findings of the three blocks, fixes and the tests that cover them |
| `doc/verification.rst` | measurement unit: test plan, reference model, testbench, cases |
| `sw/tmu_regs.h` | register header for software |
| `doc/tg_interface.rst` | timing generator: ports, registers, time arithmetic, events, results, errors, calibration |
| `doc/tg_verification.rst` | timing generator: reference model, testbench, cases, targets, coverage |
| `sw/tmu_tg_regs.h` | timing generator register header for software |
| `doc/ps_interface.rst` | pattern sequencer: ports, program lines, operations, vectors, results, match loops, fail capture, registers |
| `doc/ps_verification.rst` | pattern sequencer: testbench, reference model, cases, targets, proofs, coverage, mutants |
| `sw/tmu_ps_regs.h` | pattern sequencer register header for software |

## Running

The EDA tools of the rtl-flow machine are used as installed (Verilator 5.052,
slang, Yosys with read_slang, SymbiYosys, Icarus Verilog 13, the OpenROAD flow
scripts), with Python 3 and NumPy.

| Command | What it does |
| --- | --- |
| `make ci` | the test command: `lint`, `elab` and `formal`, then the coverage and mutant runs of each block and the pattern sequencer's system test and proof-harness runs, side by side (`scripts/ci.sh`), each with its own build folder and log under `build/ci`. The coverage runs run every unit test and top-level case of `make test` once |
| `make lint` | Verilator `-Wall`, slang and the Verible format check on `rtl/tmu.f`, `rtl/tg.f` and `rtl/ps.f` |
| `make elab` | Yosys elaboration, fails on latches, loops and driver faults |
| `make test` | unit tests and every top-level case of the three blocks against their reference models |
| `make test-tg` | the timing generator's top-level cases (`TG_CASES=` names a subset) |
| `make test-ps` | the pattern sequencer's top-level cases (`PS_CASES=` names a subset) |
| `make test-ps-tg` | the pattern sequencer in front of `tmu_tg_top` with its macro and device models |
| `make target-ps-rate`, `target-ps-latency`, `target-ps-fail` | the pattern sequencer's rate, decision latency and fail capture targets |
| `make synth-ps` | synthesis of `tmu_ps_top` on ASAP7 and timing at both corners |
| `make pnr-ps` | layout of the whole pattern sequencer |
| `make coverage-ps`, `make mutants-ps` | coverage and mutants of the pattern sequencer |
| `make pnr-tg-block` | the whole timing generator through the flow to global route, with the slack of the abort |
| `make pnr-tg-block-place`, `make pnr-tg-block-resume` | the same report from placement parasitics, and the continuation of a stopped block run |
| `make target-tg-rate`, `target-tg-events`, `target-tg-cal` | the timing generator's rate, event and calibration targets |
| `make synth-tg` | synthesis of `tmu_tg_top` on ASAP7 and timing at both corners |
| `make pnr-tg-<unit>` | layout of one timing generator unit, for example `make pnr-tg-tmu_tg_pin` |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants`, `make mutants-tg` | deliberate one-line faults of each block, each run against its test |
| `make coverage` | line, branch and cover-point coverage of the measurement unit, over its unit tests and cases |
| `make coverage-tg` | the same for the timing generator, over its cases and its unit test |
| `make targets` | the full-size calibration, RMS, coarse-range and throughput runs |
| `make synth` | `synth-tmu`, `synth-tg` and `synth-ps` in turn, fails once all three have run if any of them failed |
| `make synth-tmu` | OpenROAD flow synthesis of `tmu_top` on ASAP7 and timing at both corners, fails on negative setup slack |
| `make pnr` | layout of every unit of `tmu_top` and `tmu_tg_top` and of the whole `tmu_ps_top` on ASAP7, three runs at a time, and the report check of all three blocks |
| `make pnr-<unit>` | layout of one unit of `tmu_top`, for example `make pnr-tmu_cal` |
| `make gate` | `gate-sim` and `gate-reset` |
| `make gate-sim` | one calibrated case on the netlist of `make synth-tmu`, through the top-level testbench |
| `make gate-flops` | the two-state flop models of `gate-sim` against the ASAP7 cells, in Icarus |
| `make gate-reset` | the netlist of `make synth-tmu` from unknown state in Icarus, control outputs known after reset |
| `make gate-sim-tg` | the timing generator case `tg_gate` on the netlist of `make synth-tg`, through its testbench |
| `make gate-reset-tg` | the netlist of `make synth-tg` from unknown state in Icarus, control outputs known after reset |
| `make gate-sim-ps` | the sequencer case `ps_match_timeout` on the netlist of `make synth-ps`, through its testbench |
| `make gate-reset-ps` | the netlist of `make synth-ps` from unknown state in Icarus, control outputs known after reset |

`.ci/run` on a clean clone of this tree with an empty HOME passed in 63
minutes on 8 cores (290 cases passed and the listed known issue of the
sequencer failed as expected), measured while two layout runs and a
gate-level simulation shared the machine at a load average of about 25. No
run on an unloaded machine was made, so the aim of 40 minutes on 8 cores is
not shown. The longest steps were the timing generator's coverage run
(63 minutes with one job), the mutant runs (49 to 52 minutes), because most
of their mutants rebuild a whole testbench, and the proofs (49 minutes with
one job).

