// ============================================================================
// tb_tg_period_formal.sv : random run of the issue loop proof harness
// ============================================================================

`timescale 1ns / 1ps

module tb_tg_period_formal;
  import tmu_tg_pkg::*;

  localparam int unsigned CYCLES = 400_000;

  logic           clk;
  logic           rst_n;
  tg_cmd_t        cmd;
  logic           start;
  logic           vec_valid;
  tg_vector_t     vec_data;
  tg_period_wr_t  period_wr;
  tg_cal_cfg_t    cal_cfg;
  tg_cal_vector_t cal_vector;
  logic           pins_idle;
  logic           trig_idle;
  logic           last_result;
  logic           fatal;

  tmu_tg_period_formal u_harness (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .cmd_i         (cmd),
    .start_i       (start),
    .vec_valid_i   (vec_valid),
    .vec_data_i    (vec_data),
    .period_wr_i   (period_wr),
    .cal_cfg_i     (cal_cfg),
    .cal_vector_i  (cal_vector),
    .pins_idle_i   (pins_idle),
    .trig_idle_i   (trig_idle),
    .last_result_i (last_result),
    .fatal_i       (fatal)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Periods of exactly T, fractions of up to 2 T, and a few long ones
  function automatic logic [PERIOD_W-1:0] draw_period();
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick < 3) begin
      return PERIOD_MIN;
    end else if (pick < 9) begin
      return PERIOD_MIN + PERIOD_W'($urandom_range(32'h0001_0000));
    end else begin
      return PERIOD_W'($urandom_range(32'h0008_0000, 32'h0002_0000));
    end
  endfunction

  tg_state_e   state;
  int unsigned seed;
  int unsigned wait_cycles;
  int unsigned run_vectors;
  int unsigned offered;
  int unsigned cal_vectors;
  int unsigned cal_issued;
  int unsigned starved;
  int unsigned run_issues;
  int unsigned cal_issues;
  int unsigned drains;
  int unsigned run_ends;
  int unsigned underruns;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    run_issues  = 0;
    cal_issues  = 0;
    drains      = 0;
    run_ends    = 0;
    underruns   = 0;
    wait_cycles = 0;
    run_vectors = 1;
    offered     = 0;
    cal_vectors = 1;
    cal_issued  = 0;
    starved     = 0;

    rst_n       = 1'b0;
    cmd         = '0;
    start       = 1'b0;
    vec_valid   = 1'b0;
    vec_data    = '0;
    period_wr   = '0;
    cal_cfg     = '0;
    cal_vector  = '0;
    pins_idle   = 1'b1;
    trig_idle   = 1'b1;
    last_result = 1'b0;
    fatal       = 1'b0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      state = u_harness.state;

      rst_n     = (cycle >= 3) && ($urandom_range(49_999) != 0);
      cmd       = '0;
      start     = 1'b0;
      period_wr = '0;
      cal_cfg.period = CAL_PERIOD_W'($urandom_range(20, CAL_PERIOD_MIN));

      // Commands and table writes
      unique case (state)
        ST_IDLE: begin
          if (wait_cycles != 0) begin
            wait_cycles--;
            if ($urandom_range(1) == 0) begin
              period_wr.valid = 1'b1;
              period_wr.set   = SET_W'($urandom_range(3));
              period_wr.value = draw_period();
            end
          end else if ($urandom_range(5) == 0) begin
            cmd.cal_arm = 1'b1;
            cal_vectors = $urandom_range(30, 1);
            cal_issued  = 0;
            wait_cycles = $urandom_range(4);
          end else begin
            cmd.arm     = 1'b1;
            run_vectors = $urandom_range(60, 1);
            offered     = 0;
            starved     = ($urandom_range(7) == 0) ? $urandom_range(30, 1) : 0;
            wait_cycles = $urandom_range(20);
          end
        end
        ST_ARMED, ST_CAL_ARMED: begin
          if (wait_cycles != 0) begin
            wait_cycles--;
          end else if ($urandom_range(19) == 0) begin
            cmd.abort_req = 1'b1;
            wait_cycles   = $urandom_range(6);
          end else if ($urandom_range(1) == 0) begin
            cmd.start = 1'b1;
          end else begin
            start = 1'b1;
          end
        end
        ST_RUNNING, ST_CALIBRATING: begin
          if ($urandom_range(299) == 0) begin
            cmd.abort_req = 1'b1;
          end
          wait_cycles = $urandom_range(6);
        end
        default: begin
        end
      endcase

      // Vector source, starved for a while in some runs
      if (starved != 0) begin
        starved--;
      end
      vec_valid      = (offered < run_vectors) && (starved == 0) && ($urandom_range(63) != 0);
      vec_data.codes = '0;
      vec_data.set   = SET_W'($urandom_range(3));
      vec_data.last  = (offered + 1 == run_vectors);
      vec_data.trig  = ($urandom_range(3) == 0);

      // Calibration engine and the rest of the block
      cal_vector.sample = ($urandom_range(3) != 0);
      cal_vector.last   = (cal_issued + 2 >= cal_vectors);
      pins_idle         = ($urandom_range(3) != 0);
      trig_idle         = ($urandom_range(3) != 0);
      last_result       = u_harness.end_issued_q && ($urandom_range(7) == 0);
      fatal             = u_harness.underrun_err.valid || u_harness.abort_err.valid
                          || (((state == ST_RUNNING) || (state == ST_CALIBRATING))
                          && ($urandom_range(999) == 0));

      // Take and counts, half a cycle later with every input settled
      #0.5;
      if (vec_valid && u_harness.vec_ready) begin
        offered++;
      end
      if (rst_n) begin
        if (u_harness.run_issue && !u_harness.first_q) begin
          run_issues++;
        end
        if (u_harness.cal_issue) begin
          cal_issued++;
          if (!u_harness.first_q) begin
            cal_issues++;
          end
        end
        if (u_harness.drain_age_q == RETURN_LAT + 1) begin
          drains++;
        end
        if (u_harness.run_done) begin
          run_ends++;
        end
        if (u_harness.underrun_err.valid) begin
          underruns++;
        end
      end
    end

    $display("issue loop: %0d run issues, %0d calibration issues, %0d drains", run_issues,
             cal_issues, drains);
    $display("issue loop: %0d runs ended normally, %0d underruns", run_ends, underruns);
    if ((run_issues == 0) || (cal_issues == 0) || (drains == 0) || (run_ends == 0)
        || (underruns == 0)) begin
      $display("FAIL tg-period-formal: a case was not reached");
      $fatal(1);
    end
    $display("PASS tg-period-formal");
    $finish;
  end

endmodule
