// ============================================================================
// tb_ps_track_formal.sv : random run of the tracker proof harness
// ============================================================================

`timescale 1ns / 1ps

module tb_ps_track_formal;
  import tmu_ps_pkg::*;

  localparam int unsigned CYCLES = 400_000;

  logic               clk;
  logic               rst_n;
  logic               start_cmd;
  logic               abort_cmd;
  logic               local_mode;
  logic               stop_on_fail;
  logic               load;
  ps_track_entry_t    load_entry;
  logic               vec_ready;
  logic               res_valid;
  logic               res_error;
  logic [PS_PINS-1:0] res_fail;
  logic [PS_PINS-1:0] res_compared;
  logic               decision_valid;
  logic               decision_pass;
  logic               stop;
  logic               watch;

  tmu_ps_track_formal u_harness (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .start_cmd_i      (start_cmd),
    .abort_cmd_i      (abort_cmd),
    .local_mode_i     (local_mode),
    .stop_on_fail_i   (stop_on_fail),
    .load_i           (load),
    .load_entry_i     (load_entry),
    .vec_ready_i      (vec_ready),
    .res_valid_i      (res_valid),
    .res_error_i      (res_error),
    .res_fail_i       (res_fail),
    .res_compared_i   (res_compared),
    .decision_valid_i (decision_valid),
    .decision_pass_i  (decision_pass),
    .stop_i           (stop),
    .watch_i          (watch)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Each run draws its own rates. A slow result stream fills the tracker, a
  // long run length leaves room for several match loops.
  int unsigned seed;
  int unsigned load_rate;
  int unsigned ready_rate;
  int unsigned result_rate;
  int unsigned decision_rate;
  int unsigned run_length;
  int unsigned loaded;
  int unsigned idle_left;
  logic        in_body;

  // Cases that must be reached
  int unsigned watched;
  int unsigned full_cycles;
  int unsigned max_flight;
  int unsigned sync_decisions;
  int unsigned local_decisions;
  int unsigned stops_in_wait;
  int unsigned iter_after_stop;
  int unsigned restarts_after_wait;
  int unsigned normal_ends;
  int unsigned error_ends;
  int unsigned aborts;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    watched             = 0;
    full_cycles         = 0;
    max_flight          = 0;
    sync_decisions      = 0;
    local_decisions     = 0;
    stops_in_wait       = 0;
    iter_after_stop     = 0;
    restarts_after_wait = 0;
    normal_ends         = 0;
    error_ends          = 0;
    aborts              = 0;

    rst_n          = 1'b0;
    start_cmd      = 1'b0;
    abort_cmd      = 1'b0;
    local_mode     = 1'b0;
    stop_on_fail   = 1'b0;
    load           = 1'b0;
    load_entry     = '0;
    vec_ready      = 1'b0;
    res_valid      = 1'b0;
    res_error      = 1'b0;
    res_fail       = '0;
    res_compared   = '0;
    decision_valid = 1'b0;
    decision_pass  = 1'b0;
    stop           = 1'b0;
    watch          = 1'b0;
    load_rate      = 100;
    ready_rate     = 100;
    result_rate    = 100;
    decision_rate  = 50;
    run_length     = 100;
    loaded         = 0;
    idle_left      = 2;
    in_body        = 1'b0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Rare resets
      rst_n = (cycle >= 3) && ($urandom_range(49_999) != 0);

      // Configuration and START while idle
      start_cmd = 1'b0;
      if (!u_harness.running_q) begin
        local_mode   = ($urandom_range(1) == 0);
        stop_on_fail = ($urandom_range(3) == 0);
        if (idle_left != 0) begin
          idle_left--;
        end else begin
          start_cmd     = 1'b1;
          idle_left     = $urandom_range(4);
          load_rate     = ($urandom_range(1) == 0) ? 100 : $urandom_range(100, 40);
          ready_rate    = ($urandom_range(1) == 0) ? 100 : $urandom_range(100, 50);
          result_rate   = ($urandom_range(2) == 0) ? $urandom_range(60, 20) : 100;
          decision_rate = $urandom_range(100, 10);
          run_length    = $urandom_range(400, 1);
          loaded        = 0;
          in_body       = 1'b0;
        end
      end
      abort_cmd = ($urandom_range(2_999) == 0);

      // Vector loads with the emitter's marks
      load       = ($urandom_range(99) < load_rate);
      load_entry = '0;
      load_entry.addr = LINE_ADDR_W'($urandom);
      if (u_harness.iter_open_q) begin
        // Match wait, pads until the decision
        load_entry.pad  = 1'b1;
        load_entry.last = u_harness.stop_seen;
      end else if (u_harness.stop_seen) begin
        load_entry.pad  = 1'b1;
        load_entry.last = 1'b1;
      end else if (loaded >= run_length) begin
        load_entry.pad  = ($urandom_range(1) == 0);
        load_entry.last = 1'b1;
      end else if ($urandom_range(9) == 0) begin
        load_entry.pad = 1'b1;
      end else begin
        if (!in_body && ($urandom_range(7) == 0)) begin
          in_body = 1'b1;
        end
        load_entry.body = in_body;
        if (in_body && ($urandom_range(5) == 0)) begin
          load_entry.iter_end   = 1'b1;
          load_entry.match_last = ($urandom_range(3) == 0);
          in_body               = 1'b0;
        end
      end
      vec_ready = ($urandom_range(99) < ready_rate);

      // Results in order behind the harness
      res_valid    = ($urandom_range(99) < result_rate);
      res_error    = ($urandom_range(19_999) == 0);
      res_compared = PS_PINS'($urandom);
      res_fail     = ($urandom_range(3) == 0) ? (PS_PINS'($urandom) & res_compared) : '0;

      // Chip decision and stop
      decision_valid = ($urandom_range(99) < decision_rate);
      decision_pass  = ($urandom_range(2) == 0);
      stop           = ($urandom_range(799) == 0);

      // Watch a pushed entry now and then
      #0.25;
      watch = u_harness.taken && !u_harness.watch_live_q && ($urandom_range(4) == 0);

      // Events of this cycle, once the inputs have settled
      #0.1;
      if (u_harness.load) begin
        loaded++;
      end
      if (rst_n) begin
        if (u_harness.watch_pop) begin
          watched++;
        end
        if (u_harness.track_full) begin
          full_cycles++;
        end
        if (u_harness.in_flight > max_flight) begin
          max_flight = u_harness.in_flight;
        end
        if (u_harness.decision.valid && !u_harness.local_q) begin
          sync_decisions++;
        end
        if (u_harness.decision.valid && u_harness.local_q) begin
          local_decisions++;
        end
        if (u_harness.stop_take && u_harness.owed_q) begin
          stops_in_wait++;
        end
        if (u_harness.iter_result && u_harness.stop_seen) begin
          iter_after_stop++;
        end
        if (u_harness.start_q && u_harness.abandoned_q) begin
          restarts_after_wait++;
        end
        if (u_harness.run_done) begin
          normal_ends++;
        end
        if (u_harness.result_err.valid) begin
          error_ends++;
        end
        if (u_harness.abort_cmd) begin
          aborts++;
        end
      end
    end

    $display("tracker: %0d watched, %0d cycles full, at most %0d in flight", watched,
             full_cycles, max_flight);
    $display("tracker: %0d sync and %0d local decisions, %0d stops in a wait", sync_decisions,
             local_decisions, stops_in_wait);
    $display("tracker: %0d iteration ends after a stop, %0d restarts after a waiting verdict",
             iter_after_stop, restarts_after_wait);
    $display("tracker: %0d normal ends, %0d error ends, %0d aborts", normal_ends, error_ends,
             aborts);
    if ((watched == 0) || (full_cycles == 0) || (max_flight != TRACK_DEPTH)
        || (sync_decisions == 0) || (local_decisions == 0) || (stops_in_wait == 0)
        || (iter_after_stop == 0) || (restarts_after_wait == 0) || (normal_ends == 0)
        || (error_ends == 0) || (aborts == 0)) begin
      $display("FAIL ps-track-formal: a case was not reached");
      $fatal(1);
    end
    $display("PASS ps-track-formal");
    $finish;
  end

endmodule
