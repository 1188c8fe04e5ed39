# Tynset-TMU

Tynset-TMU is the time-measurement unit of a 64-pin ATE pin-electronics ASIC.
The chip carries eight identical instances, one per group of eight pins. Each
instance selects comparator edges, digitizes them with three 256-tap
interpolating delay lines by Nutt interpolation, corrects the coarse clock
count with a phase-shifted arbiter, and keeps exact per-job statistics. It is
configured over APB4 and sends its results as records on a 64-bit AXI4-Stream.

## Block diagram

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

## Features

- 16 comparator channels, three 256-tap interpolating delay lines
- Seven modes: rise time, fall time, propagation delay, pulse width, period,
  duty cycle and frequency, with edge polarity and ordinal per edge
- Eight-deep job queue over APB4, up to 65,535 repetitions per job, a timeout
  per job, a trigger input that arms a job at a vector cycle, and abort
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

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | ports, registers, job descriptor, edge sequence, records, errors |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/verification.rst` | test plan, reference model, testbench, cases |
| `sw/tmu_regs.h` | register header for software |

## Running

The EDA tools of the rtl-flow machine are used as installed (Verilator 5.052,
slang, Yosys with read_slang, SymbiYosys, the OpenROAD flow scripts), with
Python 3 and NumPy.

| Command | What it does |
| --- | --- |
| `make ci` | the test command: `lint`, `elab`, `test`, `formal` and `mutants` |
| `make lint` | Verilator `-Wall` and slang on `rtl/tmu.f` |
| `make elab` | Yosys elaboration, fails on latches, loops and driver faults |
| `make test` | unit tests and every top-level case against the reference model |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | deliberate one-line faults, each run against its test |
