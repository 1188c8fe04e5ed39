// ============================================================================
// tb_arbiter.sv : arbiter from edge times and against the stated rule
// ============================================================================

`timescale 1ps / 1ps

module tb_arbiter;
  import tmu_pkg::*;

  localparam int unsigned PERIOD = 2778;
  localparam int unsigned EDGE_CYCLES = 200_000;
  localparam int unsigned RULE_CYCLES = 100_000;
  localparam int unsigned SMALL_W = 8;
  localparam int unsigned FULL_W = 24;
  localparam int STEPS = 64;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  int unsigned        errors;

  // ==========================================================================
  // Part 1: symbolic-edge harness at 8-bit counters, random edge times
  // ==========================================================================
  logic        [14:0] start_time;
  logic        [14:0] stop_time;
  logic signed [ 4:0] offset;
  logic signed [ 4:0] skew;
  logic        [ 3:0] window;
  logic        [ 2:0] tap0;
  logic        [ 7:0] base;
  logic        [ 3:0] resolve;
  logic               legal;
  logic               checked;
  logic               exact;
  logic        [ 3:0] condition_hit;

  tmu_arbiter_harness #(
    .COARSE_W(SMALL_W)
  ) u_harness (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .start_time_i   (start_time),
    .stop_time_i    (stop_time),
    .offset_i       (offset),
    .skew_i         (skew),
    .window_i       (window),
    .tap0_i         (tap0),
    .base_i         (base),
    .resolve_i      (resolve),
    .legal_o        (legal),
    .checked_o      (checked),
    .exact_o        (exact),
    .condition_hit_o(condition_hit)
  );

  // Phases near the sampling edges and the decision bounds come up often
  localparam int SPECIAL_PHASES[12] = '{0, 1, 63, 16, 15, 17, 32, 31, 48, 47, 56, 55};

  function automatic logic [14:0] draw_time();
    int cycle;
    int phase;
    cycle = 2 + $urandom_range(500);
    if ($urandom_range(99) < 50) begin
      phase = SPECIAL_PHASES[$urandom_range(11)] + $urandom_range(8) - 4;
    end else begin
      phase = $urandom_range(STEPS - 1);
    end
    return 15'(cycle * STEPS + phase);
  endfunction

  // Offset d and skew s share what the window leaves of T/8
  task automatic draw_edges();
    int reach;
    start_time = draw_time();
    stop_time = ($urandom_range(9) == 0) ? start_time + 15'($urandom_range(3 * STEPS)) :
      draw_time();
    window = 4'($urandom_range(7));
    reach = 7 - int'(window);
    offset = ($urandom_range(3) == 0) ? '0 : 5'($urandom_range(2 * reach) - reach);
    reach = reach - ((offset < 0) ? -int'(offset) : int'(offset));
    skew = ($urandom_range(3) == 0) ? '0 : 5'($urandom_range(2 * reach) - reach);
    tap0 = 3'(1 + $urandom_range(3));
    base = 8'($urandom);
    resolve = 4'($urandom);
  endtask

  int unsigned edge_checks;
  int unsigned condition_count[4];

  task automatic run_edges();
    edge_checks     = 0;
    condition_count = '{0, 0, 0, 0};
    for (int i = 0; i < int'(EDGE_CYCLES); i++) begin
      draw_edges();
      @(posedge clk);
      #1;
      if (checked) begin
        edge_checks++;
        if (!exact) begin
          errors++;
          if (errors <= 10) begin
            $display("FAIL arbiter edges: corrected count differs from the true count, cycle %0d",
                     i);
          end
        end
        for (int c = 0; c < 4; c++) begin
          condition_count[c] += int'(condition_hit[c]);
        end
      end
    end
    if (edge_checks < EDGE_CYCLES / 2) begin
      errors++;
      $display("FAIL arbiter edges: only %0d legal draws", edge_checks);
    end
    for (int c = 0; c < 4; c++) begin
      if (condition_count[c] == 0) begin
        errors++;
        $display("FAIL arbiter edges: reference condition %0d never met", c);
      end
    end
    $display("arbiter edges: %0d checks, reference conditions met %0d %0d %0d %0d", edge_checks,
             condition_count[0], condition_count[1], condition_count[2], condition_count[3]);
  endtask

  // ==========================================================================
  // Part 2: full-width arbiter against the stated rule
  // ==========================================================================
  logic                           rule_valid_in;
  logic        [      SPAN_W-1:0] rule_span;
  logic        [     STAMP_W-1:0] rule_main;
  logic        [     STAMP_W-1:0] rule_ps;
  logic                           rule_ok;
  logic        [      FINE_W-1:0] rule_fine;
  logic                           rule_valid;
  logic signed [COARSE_OUT_W-1:0] rule_coarse;
  logic                           rule_error;

  tmu_arbiter #(
    .COARSE_W(FULL_W)
  ) u_full (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .valid_i     (rule_valid_in),
    .span_i      (rule_span),
    .stamp_main_i(rule_main),
    .stamp_ps_i  (rule_ps),
    .pair_ok_i   (rule_ok),
    .fine_i      (rule_fine),
    .valid_o     (rule_valid),
    .coarse_o    (rule_coarse),
    .coarse_err_o(rule_error)
  );

  localparam int FINE_BOUNDS[6] = '{0, 32767, 32768, 57343, 57344, 65536};

  // Offset o = (M - P) mod 2^W, legal 0 or 1. Slip is o below 2^15, o - 1
  // from 7 * 2^13 on, and 0 between. An erroneous pair or a saturated span
  // (2^(W+1) - 1) is not corrected.
  function automatic void rule_model(
    input logic [SPAN_W-1:0] span, input logic [STAMP_W-1:0] main_stamp,
    input logic [STAMP_W-1:0] ps_stamp, input logic ok, input logic [FINE_W-1:0] fine,
    output longint coarse, output logic error);
    longint difference;
    longint slip;
    difference = (longint'(main_stamp) - longint'(ps_stamp)) & ((64'd1 << FULL_W) - 1);
    error      = !ok || (difference > 1);
    if (error || span == SPAN_W'((64'd1 << (FULL_W + 1)) - 1)) begin
      slip = 0;
    end else if (fine < 32768) begin
      slip = difference;
    end else if (fine >= 57344) begin
      slip = difference - 1;
    end else begin
      slip = 0;
    end
    coarse = longint'(span) - slip;
  endfunction

  task automatic draw_rule();
    int choice;
    rule_valid_in = ($urandom_range(9) != 0);
    choice        = $urandom_range(9);
    case (choice)
      0:       rule_span = '0;
      1:       rule_span = '1;
      default: rule_span = SPAN_W'({$urandom, $urandom});
    endcase
    rule_main = STAMP_W'($urandom);
    choice    = $urandom_range(9);
    case (choice)
      0, 1, 2: rule_ps = rule_main;
      3, 4, 5: rule_ps = rule_main - 1'b1;
      6:       rule_ps = rule_main + 1'b1;
      7:       rule_ps = rule_main - 2'd2;
      default: rule_ps = STAMP_W'($urandom);
    endcase
    rule_ok = ($urandom_range(9) != 0);
    if ($urandom_range(1) != 0) begin
      rule_fine = FINE_W'(FINE_BOUNDS[$urandom_range(5)] + $urandom_range(2) - 1);
    end else begin
      rule_fine = FINE_W'($urandom);
    end
  endtask

  int unsigned rule_checks;
  int unsigned slip_count  [3];

  task automatic run_rule();
    logic                want_valid;
    longint              want_coarse;
    logic                want_error;
    logic   [SPAN_W-1:0] span_q;
    rule_checks = 0;
    slip_count  = '{0, 0, 0};
    want_valid  = 1'b0;
    for (int i = 0; i < int'(RULE_CYCLES); i++) begin
      draw_rule();
      span_q = rule_span;
      @(posedge clk);
      want_valid = rule_valid_in;
      rule_model(rule_span, rule_main, rule_ps, rule_ok, rule_fine, want_coarse, want_error);
      #1;
      if (rule_valid !== want_valid) begin
        errors++;
        $display("FAIL arbiter rule: valid %b, want %b", rule_valid, want_valid);
      end else if (want_valid) begin
        rule_checks++;
        if (rule_error !== want_error || longint'(rule_coarse) != want_coarse) begin
          errors++;
          if (errors <= 10) begin
            $display("FAIL arbiter rule: coarse %0d err %b, want %0d %b", rule_coarse, rule_error,
                     want_coarse, want_error);
          end
        end
        if (!want_error) begin
          slip_count[int'(longint'(span_q)-want_coarse)+1]++;
        end
      end
    end
    if (slip_count[0] == 0 || slip_count[1] == 0 || slip_count[2] == 0) begin
      errors++;
      $display("FAIL arbiter rule: a slip value was never produced");
    end
    $display("arbiter rule: %0d checks, slips -1/0/+1 = %0d/%0d/%0d", rule_checks, slip_count[0],
             slip_count[1], slip_count[2]);
  endtask

  // ==========================================================================
  // Reset in mid-traffic, then a request in the first cycle after it
  // ==========================================================================
  task automatic run_reset();
    rule_valid_in = 1'b1;
    @(posedge clk);
    #(PERIOD / 4);
    rst_n = 1'b0;
    #1;
    if (rule_valid !== 1'b0 || rule_error !== 1'b0) begin
      errors++;
      $display("FAIL arbiter reset: outputs not cleared");
    end
    repeat (2) @(posedge clk);
    #(PERIOD / 10);
    rst_n     = 1'b1;
    rule_span = SPAN_W'(100);
    rule_main = STAMP_W'(7);
    rule_ps   = STAMP_W'(6);
    rule_ok   = 1'b1;
    rule_fine = FINE_W'(10);
    @(posedge clk);
    #1;
    if (rule_valid !== 1'b1 || rule_coarse !== COARSE_OUT_W'(99) || rule_error !== 1'b0) begin
      errors++;
      $display("FAIL arbiter reset: first request after reset gave %b %0d %b", rule_valid,
               rule_coarse, rule_error);
    end
  endtask

  initial begin
    errors        = 0;
    rst_n         = 1'b0;
    rule_valid_in = 1'b0;
    draw_edges();
    draw_rule();
    repeat (3) @(posedge clk);
    #(PERIOD / 10);
    rst_n = 1'b1;

    run_edges();
    run_rule();
    run_reset();

    if (errors != 0) begin
      $fatal(1, "FAIL arbiter: %0d errors", errors);
    end
    $display("PASS arbiter: %0d edge-time checks, %0d rule checks", edge_checks, rule_checks);
    $finish;
  end

endmodule
