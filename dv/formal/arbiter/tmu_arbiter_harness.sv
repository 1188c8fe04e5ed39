// ============================================================================
// tmu_arbiter_harness.sv : arbiter checked against symbolic edge times
// ============================================================================

`include "tmu_assert.svh"

module tmu_arbiter_harness
  import tmu_pkg::*;
#(
  parameter  int unsigned COARSE_W = 8,
  localparam int unsigned TIME_W   = 15,
  localparam int unsigned OFFSET_W = 5,
  localparam int unsigned SKEW_W   = 5,
  localparam int unsigned WINDOW_W = 4,
  localparam int unsigned TAP_W    = 3,
  localparam int unsigned CHOICES  = 4
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic        [  TIME_W-1:0] start_time_i,
  input  logic        [  TIME_W-1:0] stop_time_i,
  input  logic signed [OFFSET_W-1:0] offset_i,
  input  logic signed [  SKEW_W-1:0] skew_i,
  input  logic        [WINDOW_W-1:0] window_i,
  input  logic        [   TAP_W-1:0] tap0_i,
  input  logic        [COARSE_W-1:0] base_i,
  input  logic        [ CHOICES-1:0] resolve_i,
  output logic                       legal_o,
  output logic                       checked_o,
  output logic                       exact_o,
  output logic        [         3:0] condition_hit_o
);

  // ==========================================================================
  // Time base
  // ==========================================================================
  // Times are in sub-steps of T/64. The fine value of one sub-step is
  // 2^(FRAC_W - 6) fine units.
  localparam int STEPS_LOG2 = 6;
  localparam int STEPS = 1 << STEPS_LOG2;
  localparam int PS_PHASE = STEPS / 4;
  localparam int EIGHTH = STEPS / 8;
  localparam int TIME_MIN = 2 * STEPS;
  localparam int TIME_MAX = (1 << TIME_W) - 4 * STEPS;
  localparam int TAP0_MAX = 4;

  // Narrow arithmetic keeps the solver fast
  localparam int unsigned WIDE_W = TIME_W + 3;
  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef struct packed {
    wide_t index;
    logic  clean;
  } sample_t;

  // First sampling edge (phase + n * STEPS) that sees a change at `change`.
  // A change within `window` of an edge may be seen there or one edge later.
  function automatic sample_t first_seen(input wide_t change, input wide_t phase,
                                         input wide_t window, input logic late);
    sample_t result;
    wide_t   last_missed;
    wide_t   edge_time;
    last_missed  = (change + window - phase) >>> STEPS_LOG2;
    edge_time    = (last_missed <<< STEPS_LOG2) + phase;
    result.clean = change > edge_time + window;
    result.index = (!result.clean && !late) ? last_missed : last_missed + 1;
    return result;
  endfunction

  function automatic wide_t magnitude(input wide_t value);
    return (value < 0) ? -value : value;
  endfunction

  // ==========================================================================
  // One edge as the hardware sees it
  // ==========================================================================
  typedef struct packed {
    wide_t capture;
    wide_t fine_steps;
    wide_t main_rise;
    wide_t ps_rise;
    logic  main_clean;
    logic  ps_clean;
  } edge_t;

  function automatic edge_t observe(input wide_t when, input wide_t offset, input wide_t skew,
                                    input wide_t window, input wide_t tap0, input logic main_late,
                                    input logic ps_late);
    edge_t   result;
    sample_t main_sample;
    sample_t ps_sample;

    // The word captures at the first edge after the step has left tap 0
    result.capture    = (when + tap0 + wide_t'(STEPS - 1)) >>> STEPS_LOG2;
    result.fine_steps = (result.capture <<< STEPS_LOG2) - when;

    // The main synchronizer samples at phase d and the phase-shifted one at
    // T/4 + d + s. Each shows the level one cycle later, where it is stamped.
    main_sample       = first_seen(when, offset, window, main_late);
    ps_sample         = first_seen(when, offset + skew + wide_t'(PS_PHASE), window, ps_late);
    result.main_rise  = main_sample.index + 1;
    result.ps_rise    = ps_sample.index + 1;
    result.main_clean = main_sample.clean;
    result.ps_clean   = ps_sample.clean;
    return result;
  endfunction

  // ==========================================================================
  // Both edges and the arbiter inputs
  // ==========================================================================
  edge_t                start_edge;
  edge_t                stop_edge;
  wide_t                offset;
  wide_t                skew;
  wide_t                window;
  wide_t                tap0;
  wide_t                start_time;
  wide_t                stop_time;
  wide_t                first_rise;
  logic  [  SPAN_W-1:0] start_span;
  logic  [  SPAN_W-1:0] stop_span;
  logic  [COARSE_W-1:0] start_main;
  logic  [COARSE_W-1:0] start_ps;
  logic  [COARSE_W-1:0] stop_main;
  logic  [COARSE_W-1:0] stop_ps;
  logic  [  FINE_W-1:0] start_fine;
  logic  [  FINE_W-1:0] stop_fine;
  logic                 in_range;
  logic                 sampler_ok;
  wide_t                true_count;
  wide_t                main_count;
  wide_t                ps_count;

  assign offset = wide_t'(offset_i);
  assign skew = wide_t'(skew_i);
  assign window = wide_t'({1'b0, window_i});
  assign tap0 = wide_t'({1'b0, tap0_i});
  assign start_time = wide_t'({1'b0, start_time_i});
  assign stop_time = wide_t'({1'b0, stop_time_i});

  assign in_range = (start_time >= wide_t'(TIME_MIN)) && (start_time <= wide_t'(TIME_MAX))
      && (stop_time >= wide_t'(TIME_MIN)) && (stop_time <= wide_t'(TIME_MAX))
      && (tap0 >= 1) && (tap0 <= wide_t'(TAP0_MAX));

  // Sampler rule |d| + |s| + window < T/8
  assign sampler_ok = magnitude(offset) + magnitude(skew) + window < wide_t'(EIGHTH);
  assign legal_o = in_range && sampler_ok;

  assign start_edge = observe(start_time, offset, skew, window, tap0, resolve_i[0], resolve_i[1]);
  assign stop_edge = observe(stop_time, offset, skew, window, tap0, resolve_i[2], resolve_i[3]);

  assign first_rise = (start_edge.main_rise < stop_edge.main_rise) ? start_edge.main_rise
      : stop_edge.main_rise;
  assign start_span = SPAN_W'(start_edge.main_rise - first_rise);
  assign stop_span = SPAN_W'(stop_edge.main_rise - first_rise);

  // Both counters hold base + cycle in their own cycle of that number
  assign start_main = base_i + COARSE_W'(start_edge.main_rise);
  assign start_ps = base_i + COARSE_W'(start_edge.ps_rise);
  assign stop_main = base_i + COARSE_W'(stop_edge.main_rise);
  assign stop_ps = base_i + COARSE_W'(stop_edge.ps_rise);

  assign start_fine = FINE_W'(start_edge.fine_steps << (FRAC_W - STEPS_LOG2));
  assign stop_fine = FINE_W'(stop_edge.fine_steps << (FRAC_W - STEPS_LOG2));

  assign true_count = stop_edge.capture - start_edge.capture;
  assign main_count = stop_edge.main_rise - start_edge.main_rise;
  assign ps_count = stop_edge.ps_rise - start_edge.ps_rise;

  // ==========================================================================
  // Devices, one per edge
  // ==========================================================================
  logic                           start_valid;
  logic signed [COARSE_OUT_W-1:0] start_coarse;
  logic                           start_error;
  logic                           stop_valid;
  logic signed [COARSE_OUT_W-1:0] stop_coarse;
  logic                           stop_error;

  tmu_arbiter #(
    .COARSE_W(COARSE_W)
  ) u_start (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (1'b1),
    .span_i      (start_span),
    .stamp_main_i(STAMP_W'(start_main)),
    .stamp_ps_i  (STAMP_W'(start_ps)),
    .pair_ok_i   (1'b1),
    .fine_i      (start_fine),
    .valid_o     (start_valid),
    .coarse_o    (start_coarse),
    .coarse_err_o(start_error)
  );

  tmu_arbiter #(
    .COARSE_W(COARSE_W)
  ) u_stop (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (1'b1),
    .span_i      (stop_span),
    .stamp_main_i(STAMP_W'(stop_main)),
    .stamp_ps_i  (STAMP_W'(stop_ps)),
    .pair_ok_i   (1'b1),
    .fine_i      (stop_fine),
    .valid_o     (stop_valid),
    .coarse_o    (stop_coarse),
    .coarse_err_o(stop_error)
  );

  // ==========================================================================
  // Reference conditions of the phase-shifted arbiter
  // ==========================================================================
  logic  start_quiet;
  logic  stop_quiet;
  logic  start_in_period;
  logic  stop_in_period;
  logic  start_near;
  logic  stop_near;
  logic  start_between;
  logic  stop_between;
  logic  aligned;
  logic  condition_start;
  logic  condition_stop;
  logic  condition_equal_start;
  logic  condition_equal_stop;
  wide_t corrected;

  assign start_quiet = start_edge.main_clean && start_edge.ps_clean;
  assign stop_quiet = stop_edge.main_clean && stop_edge.ps_clean;
  assign start_in_period = start_edge.fine_steps < wide_t'(STEPS);
  assign stop_in_period = stop_edge.fine_steps < wide_t'(STEPS);
  assign start_near = start_edge.fine_steps < wide_t'(PS_PHASE);
  assign stop_near = stop_edge.fine_steps < wide_t'(PS_PHASE);
  assign start_between = start_edge.fine_steps > wide_t'(STEPS - PS_PHASE);
  assign stop_between = stop_edge.fine_steps > wide_t'(STEPS - PS_PHASE);

  // The reference reads the sample position from the fine value, which is
  // only right when the level and the line are sampled together and the
  // phase-shifted sampler lies exactly T/4 later
  assign aligned = legal_o && (offset == '0) && (skew == '0) && start_in_period && stop_in_period;

  assign condition_start = aligned && start_near
      && start_edge.ps_clean && stop_quiet && (ps_count > main_count);
  assign condition_stop = aligned && stop_near
      && stop_edge.ps_clean && start_quiet && (ps_count < main_count);
  assign condition_equal_start = aligned && start_near
      && start_edge.ps_clean && stop_between && stop_quiet && (ps_count == main_count);
  assign condition_equal_stop = aligned && stop_near
      && stop_edge.ps_clean && start_between && start_quiet && (ps_count == main_count);

  assign corrected = wide_t'(stop_coarse - start_coarse);

  // ==========================================================================
  // Registered expectations
  // ==========================================================================
  logic        check_q;
  wide_t       true_count_q;
  wide_t       main_count_q;
  wide_t       ps_count_q;
  logic  [3:0] condition_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q      <= 1'b0;
      true_count_q <= '0;
      main_count_q <= '0;
      ps_count_q   <= '0;
      condition_q  <= '0;
    end else begin
      check_q <= legal_o;
      true_count_q <= true_count;
      main_count_q <= main_count;
      ps_count_q <= ps_count;
      condition_q <= {condition_equal_stop, condition_equal_start, condition_stop, condition_start};
    end
  end

  assign checked_o       = check_q && start_valid && stop_valid;
  assign exact_o         = checked_o && !start_error && !stop_error && (corrected == true_count_q);
  assign condition_hit_o = checked_o ? condition_q : '0;

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      m_sampler_rule_f : assume (sampler_ok);
    end
    if (rst_ni && check_q) begin
      a_no_error_f : assert (!start_error && !stop_error);
      a_count_exact_f : assert (corrected == true_count_q);
    end
    if (rst_ni && check_q && condition_q[0]) begin
      a_condition_start_f : assert (corrected == ps_count_q);
    end
    if (rst_ni && check_q && condition_q[1]) begin
      a_condition_stop_f : assert (corrected == ps_count_q);
    end
    if (rst_ni && check_q && condition_q[2]) begin
      a_condition_equal_start_f : assert (corrected == main_count_q + 1);
    end
    if (rst_ni && check_q && condition_q[3]) begin
      a_condition_equal_stop_f : assert (corrected == main_count_q - 1);
    end
    if (rst_ni && check_q) begin
      c_late_capture_f : cover (start_edge.fine_steps >= STEPS);
      c_slip_plus_f : cover (start_coarse != $signed(COARSE_OUT_W'(start_span)));
      c_condition_equal_stop_f : cover (condition_q[3]);
      c_skew_late_fine_f : cover ((skew < 0) && (start_edge.fine_steps >= STEPS - EIGHTH));
    end
  end
`else
  m_sampler_rule :
  assume property (@(posedge clk_i) disable iff (!rst_ni) sampler_ok)
  else $error("%m: assumption m_sampler_rule failed");

  `TMU_ASSERT(a_no_error, legal_o |=> !start_error && !stop_error, clk_i, rst_ni)
  `TMU_ASSERT(a_count_exact, legal_o |=> corrected == $past(true_count), clk_i, rst_ni)
  `TMU_ASSERT(a_condition_start, condition_start |=> corrected == $past(ps_count), clk_i, rst_ni)
  `TMU_ASSERT(a_condition_stop, condition_stop |=> corrected == $past(ps_count), clk_i, rst_ni)
  `TMU_ASSERT(a_condition_equal_start,
              condition_equal_start |=> corrected == $past(main_count) + 1, clk_i, rst_ni)
  `TMU_ASSERT(a_condition_equal_stop, condition_equal_stop |=> corrected == $past(main_count) - 1,
              clk_i, rst_ni)
`endif

endmodule
