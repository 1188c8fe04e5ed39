// ============================================================================
// tb_ps_fetch_formal.sv : random run of the fetch proof harness
// ============================================================================

`timescale 1ns / 1ps

module tb_ps_fetch_formal;
  import tmu_ps_pkg::*;

  localparam int unsigned CYCLES = 400_000;

  logic                   clk;
  logic                   rst_n;
  logic                   start_cmd;
  logic                   flush;
  logic                   run_end;
  logic [LINE_ADDR_W-1:0] start_addr;
  logic                   decision_valid;
  logic                   decision_pass;
  logic                   stop_take;
  logic                   pop;

  tmu_ps_fetch_formal u_harness (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .start_cmd_i      (start_cmd),
    .flush_i          (flush),
    .end_i            (run_end),
    .start_addr_i     (start_addr),
    .decision_valid_i (decision_valid),
    .decision_pass_i  (decision_pass),
    .stop_take_i      (stop_take),
    .pop_i            (pop)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // The stand-in RAM draws a random word on every read. A run ends normally
  // some cycles after its END line, error line or stop.
  int unsigned seed;
  int unsigned pop_rate;
  int unsigned decision_rate;
  int unsigned idle_left;
  int unsigned end_left;
  logic        ending;

  // Cases that must be reached
  int unsigned flow_cycles;
  int unsigned flow_pops;
  int unsigned full_pop_cycles;
  int unsigned queue_full;
  int unsigned end_halts;
  int unsigned error_halts;
  int unsigned match_waits;
  int unsigned resumes;
  int unsigned stops;
  int unsigned flushes;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    flow_cycles     = 0;
    flow_pops       = 0;
    full_pop_cycles = 0;
    queue_full      = 0;
    end_halts       = 0;
    error_halts     = 0;
    match_waits     = 0;
    resumes         = 0;
    stops           = 0;
    flushes         = 0;

    rst_n          = 1'b0;
    start_cmd      = 1'b0;
    flush          = 1'b0;
    run_end        = 1'b0;
    start_addr     = '0;
    decision_valid = 1'b0;
    decision_pass  = 1'b0;
    stop_take      = 1'b0;
    pop            = 1'b0;
    pop_rate       = 100;
    decision_rate  = 50;
    idle_left      = 2;
    end_left       = 0;
    ending         = 1'b0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Rare resets
      rst_n = (cycle >= 3) && ($urandom_range(49_999) != 0);
      if (!rst_n) begin
        ending = 1'b0;
      end

      // START while idle
      start_cmd = 1'b0;
      if (!u_harness.running_q) begin
        ending = 1'b0;
        if (idle_left != 0) begin
          idle_left--;
        end else begin
          start_cmd     = 1'b1;
          start_addr    = LINE_ADDR_W'($urandom);
          idle_left     = $urandom_range(3);
          pop_rate      = ($urandom_range(1) == 0) ? 100 : $urandom_range(100, 30);
          decision_rate = $urandom_range(100, 10);
        end
      end

      // Run end after the halting line, a stop, or rarely a flush
      run_end = 1'b0;
      if (ending) begin
        if (end_left != 0) begin
          end_left--;
        end else begin
          run_end = 1'b1;
        end
      end
      flush     = ($urandom_range(1_999) == 0);
      stop_take = !ending && ($urandom_range(999) == 0);

      // Emitter pops and chip decisions
      pop            = ($urandom_range(99) < pop_rate);
      decision_valid = ($urandom_range(99) < decision_rate);
      decision_pass  = ($urandom_range(2) == 0);

      // Events of this cycle, once the inputs have settled
      #0.25;
      if (rst_n) begin
        if (u_harness.flowing_q) begin
          flow_cycles++;
          if (u_harness.lq_pop) begin
            flow_pops++;
          end
          if (pop_rate == 100) begin
            full_pop_cycles++;
          end
        end
        if (u_harness.u_fetch.lq_level_q == LQ_LEVEL_W'(LQ_DEPTH)) begin
          queue_full++;
        end
        if (u_harness.lq_pop && u_harness.halt_head && !u_harness.cut) begin
          if (u_harness.wait_head) begin
            match_waits++;
          end else begin
            ending   = 1'b1;
            end_left = $urandom_range(8);
            if (u_harness.lq_entry.error) begin
              error_halts++;
            end else begin
              end_halts++;
            end
          end
        end
        if (u_harness.resume_due_q) begin
          resumes++;
        end
        if (u_harness.stop_take) begin
          stops++;
          ending   = 1'b1;
          end_left = $urandom_range(8);
        end
        if (u_harness.flush) begin
          flushes++;
        end
      end
    end

    $display("fetch: %0d cycles in flow, %0d lines taken in them, %0d at one pop per clock",
             flow_cycles, flow_pops, full_pop_cycles);
    $display("fetch: queue full in %0d cycles, %0d END and %0d error halts, %0d match waits",
             queue_full, end_halts, error_halts, match_waits);
    $display("fetch: %0d resumes, %0d stops, %0d flushes", resumes, stops, flushes);
    if ((flow_cycles == 0) || (full_pop_cycles == 0) || (queue_full == 0) || (end_halts == 0)
        || (error_halts == 0) || (match_waits == 0) || (resumes == 0) || (stops == 0)
        || (flushes == 0)) begin
      $display("FAIL ps-fetch-formal: a case was not reached");
      $fatal(1);
    end
    $display("PASS ps-fetch-formal");
    $finish;
  end

endmodule
