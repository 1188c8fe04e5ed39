// ============================================================================
// tb_tg_result_formal.sv : random run of the result unit proof harness
// ============================================================================

`timescale 1ns / 1ps

module tb_tg_result_formal;
  import tmu_tg_pkg::*;

  localparam int unsigned CYCLES    = 400_000;
  localparam int unsigned SLOTS     = 64;
  localparam int unsigned DELAY_MAX = 60;

  logic                                   clk;
  logic                                   rst_n;
  tg_state_e                              state;
  logic                                   issue_valid;
  logic                                   issue_cal;
  logic                                   issue_last;
  pin_code_e [TG_PINS-1:0]                issue_codes;
  logic                                   abort;
  tg_outcome_t [TG_PINS-1:0][TG_LANES-1:0] outcome;
  logic                                   watch;

  tmu_tg_result_formal u_harness (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .state_i       (state),
    .issue_valid_i (issue_valid),
    .issue_cal_i   (issue_cal),
    .issue_last_i  (issue_last),
    .issue_codes_i (issue_codes),
    .abort_i       (abort),
    .outcome_i     (outcome),
    .watch_i       (watch)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Outcome schedule
  // ==========================================================================
  // Slot c mod SLOTS holds the outcomes presented in cycle c. An outcome that
  // finds its lane taken moves to the next free cycle.
  logic [SLOTS-1:0][TG_PINS-1:0][TG_LANES-1:0] sched_valid;
  logic [SLOTS-1:0][TG_PINS-1:0][TG_LANES-1:0] sched_fail;
  logic [SLOTS-1:0][TG_PINS-1:0][TG_LANES-1:0][ROB_W-1:0] sched_index;

  task automatic schedule(int unsigned cycle, int unsigned pin, logic [ROB_W-1:0] index,
                          int unsigned delay_max);
    int unsigned lane;
    int unsigned slot;
    lane = $urandom_range(1);
    slot = (cycle + $urandom_range(delay_max, 2)) % SLOTS;
    while (sched_valid[slot][pin][lane]) begin
      slot = (slot + 1) % SLOTS;
    end
    sched_valid[slot][pin][lane] = 1'b1;
    sched_fail[slot][pin][lane]  = ($urandom_range(3) == 0);
    sched_index[slot][pin][lane] = index;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  typedef enum int {
    PHASE_IDLE,
    PHASE_ARMED,
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_CAL
  } phase_e;

  phase_e      phase;
  int unsigned phase_left;
  int unsigned issue_rate;
  int unsigned delay_max;
  int unsigned run_length;
  int unsigned issued;
  logic        end_issued;
  logic        end_left;
  int unsigned seed;
  int unsigned watched;
  int unsigned delayed;
  int unsigned rob_errors;
  int unsigned error_results;
  int unsigned normal_ends;
  int unsigned late_aborts;
  int unsigned tail_left;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    watched       = 0;
    delayed       = 0;
    rob_errors    = 0;
    error_results = 0;
    normal_ends   = 0;
    late_aborts   = 0;
    tail_left     = 0;
    sched_valid   = '0;
    sched_fail    = '0;
    sched_index   = '0;

    rst_n       = 1'b0;
    state       = ST_IDLE;
    issue_valid = 1'b0;
    issue_cal   = 1'b0;
    issue_last  = 1'b0;
    issue_codes = {TG_PINS{PIN_KEEP}};
    abort       = 1'b0;
    outcome     = '0;
    watch       = 1'b0;
    phase       = PHASE_IDLE;
    phase_left  = 4;
    issue_rate  = 1;
    delay_max   = 20;
    run_length  = 10;
    issued      = 0;
    end_issued  = 1'b0;
    end_left    = 1'b0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Results and errors of the cycle that ended
      if (rst_n) begin
        if (u_harness.res_valid && u_harness.res_data.error) begin
          error_results++;
        end
        if (u_harness.res_valid && u_harness.res_last && !u_harness.res_data.error) begin
          end_left = 1'b1;
        end
        if (u_harness.watch_leaves) begin
          watched++;
          if (u_harness.watch_delayed_q && (u_harness.watch_compared_q != '0)) begin
            delayed++;
          end
        end
      end

      // Rare resets clear the schedule
      rst_n = (cycle >= 3) && ($urandom_range(19_999) != 0);
      if (!rst_n) begin
        phase       = PHASE_IDLE;
        phase_left  = 4;
        sched_valid = '0;
      end

      // Run phases
      abort = 1'b0;
      unique case (phase)
        PHASE_DRAIN: begin
          if (phase_left != 0) begin
            phase_left--;
          end else begin
            phase      = PHASE_IDLE;
            phase_left = $urandom_range(2);
          end
        end
        PHASE_IDLE: begin
          if (phase_left != 0) begin
            phase_left--;
          end else if ($urandom_range(4) == 0) begin
            phase      = PHASE_CAL;
            phase_left = $urandom_range(40, 5);
          end else begin
            phase      = PHASE_ARMED;
            phase_left = $urandom_range(2);
          end
        end
        PHASE_ARMED: begin
          if (phase_left != 0) begin
            phase_left--;
          end else begin
            phase      = PHASE_RUN;
            issue_rate = $urandom_range(4, 1);
            delay_max  = (issue_rate == 1) ? $urandom_range(DELAY_MAX, 10) : 30;
            run_length = $urandom_range(120, 1);
            issued     = 0;
            end_issued = 1'b0;
            end_left   = 1'b0;
            tail_left  = $urandom_range(3);
          end
        end
        PHASE_CAL: begin
          if (phase_left != 0) begin
            phase_left--;
          end else begin
            phase      = PHASE_IDLE;
            phase_left = $urandom_range(3);
          end
        end
        default: begin
        end
      endcase

      if (phase == PHASE_RUN) begin
        if (rst_n && u_harness.rob_err.valid && (state == ST_RUNNING)) begin
          rob_errors++;
          abort = 1'b1;
        end else if ($urandom_range(999) == 0) begin
          abort = 1'b1;
        end else if (end_left && ($urandom_range(3) == 0)) begin
          abort = 1'b1;
          late_aborts++;
        end
      end

      unique case (phase)
        PHASE_ARMED: state = ST_ARMED;
        PHASE_RUN:   state = ST_RUNNING;
        PHASE_CAL:   state = ST_CALIBRATING;
        PHASE_DRAIN: state = ST_DRAINING;
        default:     state = ST_IDLE;
      endcase

      // Vector issue
      issue_valid = 1'b0;
      issue_cal   = 1'b0;
      issue_last  = 1'b0;
      issue_codes = {TG_PINS{PIN_KEEP}};
      if ((phase == PHASE_RUN) && !end_issued && !abort && ($urandom_range(issue_rate - 1) == 0)) begin
        issue_valid = 1'b1;
        issue_last  = (issued + 1 >= run_length);
        for (int pin = 0; pin < TG_PINS; pin++) begin
          issue_codes[pin] = pin_code_e'($urandom_range(7));
        end
        if ($urandom_range(3) == 0) begin
          issue_codes = {TG_PINS{PIN_MASK}};
        end
      end else if ((phase == PHASE_CAL) && ($urandom_range(3) == 0)) begin
        issue_valid = 1'b1;
        issue_cal   = 1'b1;
        issue_codes = {TG_PINS{pin_code_e'($urandom_range(7))}};
      end

      // Outcomes of this cycle
      outcome = '0;
      for (int pin = 0; pin < TG_PINS; pin++) begin
        for (int lane = 0; lane < TG_LANES; lane++) begin
          outcome[pin][lane].valid = sched_valid[cycle%SLOTS][pin][lane];
          outcome[pin][lane].index = sched_index[cycle%SLOTS][pin][lane];
          outcome[pin][lane].fail  = sched_fail[cycle%SLOTS][pin][lane];
        end
      end
      sched_valid[cycle%SLOTS] = '0;

      // Watch an allocated vector now and then
      #0.25;
      watch = u_harness.alloc_ref && !u_harness.watch_live_q && ($urandom_range(5) == 0);

      // Schedule the outcomes of an allocated vector
      if (u_harness.alloc_ref) begin
        for (int pin = 0; pin < TG_PINS; pin++) begin
          if (is_compare(issue_codes[pin])) begin
            schedule(cycle, pin, u_harness.seq_q[ROB_W-1:0], delay_max);
          end
        end
        issued++;
        if (issue_last) begin
          end_issued = 1'b1;
        end
      end

      // An abort or the departure of the END result ends the run
      if ((phase == PHASE_RUN) && !abort && end_issued && end_left && (tail_left != 0)) begin
        tail_left--;
      end else if ((phase == PHASE_RUN) && (abort || (end_issued && end_left))) begin
        if (!abort) begin
          normal_ends++;
        end
        phase       = abort ? PHASE_DRAIN : PHASE_IDLE;
        phase_left  = abort ? RETURN_LAT : $urandom_range(3);
        sched_valid = '0;
      end
    end

    $display("result unit: %0d watched, %0d behind an older vector, %0d reorder errors",
             watched, delayed, rob_errors);
    $display("result unit: %0d error results, %0d normal ends, %0d aborts after the last result",
             error_results, normal_ends, late_aborts);
    if ((watched == 0) || (delayed == 0) || (rob_errors == 0) || (error_results == 0)
        || (normal_ends == 0) || (late_aborts == 0)) begin
      $display("FAIL tg-result-formal: a case was not reached");
      $fatal(1);
    end
    $display("PASS tg-result-formal");
    $finish;
  end

endmodule
