// ============================================================================
// tmu_tg_period.sv : run control, input FIFO and vector issue
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_period
  import tmu_tg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Commands
  input tg_cmd_t cmd_i,
  input logic    start_i,

  // Vector stream
  input  logic       vec_valid_i,
  output logic       vec_ready_o,
  input  tg_vector_t vec_data_i,

  // Period table access
  input  tg_period_wr_t                period_wr_i,
  input  logic          [   SET_W-1:0] period_rd_set_i,
  output logic          [PERIOD_W-1:0] period_rd_data_o,

  // Calibration source
  input tg_cal_cfg_t    cal_cfg_i,
  input tg_cal_vector_t cal_vector_i,

  // Run end and errors
  input logic pins_idle_i,
  input logic trig_idle_i,
  input logic last_result_i,
  input logic fatal_i,

  // Issue and control
  output tg_issue_t                    issue_o,
  output logic                         issue_trig_o,
  output logic      [     CYCLE_W-1:0] now_o,
  output tg_state_e                    state_o,
  output logic      [FIFO_LEVEL_W-1:0] fifo_level_o,
  output logic                         end_taken_o,
  output logic                         abort_o,
  output logic                         drivers_off_o,
  output logic                         run_done_o,
  output logic                         cal_start_o,
  output logic                         cal_done_o,
  output tg_error_t                    underrun_err_o,
  output tg_error_t                    abort_err_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================
  localparam int unsigned NextIntW = NEXT_W - FRAC_W;
  localparam int unsigned DrainW = $clog2(RETURN_LAT);

  localparam logic [NEXT_W-1:0] NextLead = NEXT_W'(LEAD) << FRAC_W;
  localparam logic [NEXT_W-1:0] NextOne = NEXT_W'(1) << FRAC_W;
  localparam logic [NextIntW-1:0] DueLimit = NextIntW'(LEAD);
  localparam logic [DrainW-1:0] DrainLast = DrainW'(RETURN_LAT - 1);

  // Vector as held in the FIFO, with its period less one clock
  typedef struct packed {
    logic                    trig;
    logic                    last;
    logic [SET_W-1:0]        set;
    pin_code_e [TG_PINS-1:0] codes;
    logic [PERIOD_W-1:0]     period_less_one;
  } fifo_entry_t;

  localparam int unsigned FifoW = $bits(fifo_entry_t);

  // ==========================================================================
  // Cycle counter
  // ==========================================================================
  logic [CYCLE_W-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  assign now_o = now_q;

  // ==========================================================================
  // Period table
  // ==========================================================================
  logic [TG_SETS-1:0][PERIOD_W-1:0] period_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= {TG_SETS{PERIOD_RESET}};
    end else if (period_wr_i.valid) begin
      period_q[period_wr_i.set] <= period_wr_i.value;
    end
  end

  assign period_rd_data_o = period_q[period_rd_set_i];

  // ==========================================================================
  // Commands and run events
  // ==========================================================================
  tg_state_e state_q;
  tg_state_e state_d;
  logic      end_issued_q;
  logic      last_seen_q;
  logic      cal_end_q;

  logic      running;
  logic      calibrating;
  logic      active;
  logic      start;
  logic      abort_cmd;
  logic      run_start;
  logic      cal_start;
  logic      abort;
  logic      run_done;
  logic      cal_done;

  assign running = (state_q == ST_RUNNING);
  assign calibrating = (state_q == ST_CALIBRATING);
  assign active = running || calibrating;

  assign start = cmd_i.start || start_i;
  assign abort_cmd = cmd_i.abort_req;
  assign run_start = (state_q == ST_ARMED) && start && !abort_cmd;
  assign cal_start = (state_q == ST_CAL_ARMED) && start && !abort_cmd;

  // Error reports are registered, so the report cycle is the abort cycle
  assign abort = active && fatal_i;

  // An ABORT access in the last cycle is reported in the first IDLE cycle,
  // where it is recorded without an abort.
  assign run_done    = running && end_issued_q && (last_result_i || last_seen_q)
                       && pins_idle_i && trig_idle_i && !fatal_i;
  assign cal_done = calibrating && cal_end_q && !fatal_i;

  // ==========================================================================
  // State machine
  // ==========================================================================
  logic [DrainW-1:0] drain_q;
  logic              active_next;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (cmd_i.arm) begin
          state_d = ST_ARMED;
        end else if (cmd_i.cal_arm) begin
          state_d = ST_CAL_ARMED;
        end
      end
      ST_ARMED: begin
        if (abort_cmd) begin
          state_d = ST_IDLE;
        end else if (start) begin
          state_d = ST_RUNNING;
        end
      end
      ST_CAL_ARMED: begin
        if (abort_cmd) begin
          state_d = ST_IDLE;
        end else if (start) begin
          state_d = ST_CALIBRATING;
        end
      end
      ST_RUNNING: begin
        if (abort) begin
          state_d = ST_DRAINING;
        end else if (run_done) begin
          state_d = ST_IDLE;
        end
      end
      ST_CALIBRATING: begin
        if (abort) begin
          state_d = ST_DRAINING;
        end else if (cal_done) begin
          state_d = ST_IDLE;
        end
      end
      ST_DRAINING: begin
        if (drain_q == '0) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  assign active_next = (state_d == ST_RUNNING) || (state_d == ST_CALIBRATING);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      drain_q <= '0;
    end else begin
      state_q <= state_d;
      if (abort) begin
        drain_q <= DrainLast;
      end else if (state_q == ST_DRAINING) begin
        drain_q <= drain_q - 1'b1;
      end
    end
  end

  assign state_o = state_q;

  // ==========================================================================
  // Vector input
  // ==========================================================================
  logic                           ready_q;
  logic                           end_taken_q;
  logic                           end_taken_d;
  logic        [FIFO_LEVEL_W-1:0] level_q;
  logic        [FIFO_LEVEL_W-1:0] level_d;
  logic                           stage_valid_q;
  tg_vector_t                     stage_vector_q;
  tg_issue_t                      issue_q;

  logic                           take;
  logic                           flush;
  logic                           taking_allowed;
  logic                           vector_issued;
  fifo_entry_t                    stage_entry;
  logic                           fifo_in_ready;
  logic                           fifo_out_valid;
  fifo_entry_t                    fifo_out_data;
  logic                           fifo_pop;
  logic        [FIFO_LEVEL_W-1:0] fifo_level;

  assign take  = vec_valid_i && ready_q;

  // Drop whatever was taken once the next state can no longer issue it
  assign flush = !((state_d == ST_ARMED) || (state_d == ST_RUNNING));

  // Input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_vector_q <= '0;
    end else begin
      stage_valid_q <= take && !flush;
      if (take) begin
        stage_vector_q <= vec_data_i;
      end
    end
  end

  // Period lookup
  always_comb begin
    stage_entry.trig            = stage_vector_q.trig;
    stage_entry.last            = stage_vector_q.last;
    stage_entry.set             = stage_vector_q.set;
    stage_entry.codes           = stage_vector_q.codes;
    stage_entry.period_less_one = period_q[stage_vector_q.set] - PERIOD_MIN;
  end

  tmu_fifo #(
    .WIDTH(FifoW),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (stage_valid_q),
    .in_data_i  (stage_entry),
    .in_ready_o (fifo_in_ready),
    .out_valid_o(fifo_out_valid),
    .out_data_o (fifo_out_data),
    .out_ready_i(fifo_pop),
    .level_o    (fifo_level)
  );

  // Level over the input register, the FIFO and the issue register
  assign vector_issued = issue_q.valid && !issue_q.cal;

  always_comb begin
    if (flush) begin
      level_d = '0;
    end else begin
      level_d = level_q + FIFO_LEVEL_W'(take) - FIFO_LEVEL_W'(vector_issued);
    end
  end

  always_comb begin
    if (cmd_i.arm || cmd_i.cal_arm) begin
      end_taken_d = 1'b0;
    end else begin
      end_taken_d = end_taken_q || (take && vec_data_i.last);
    end
  end

  assign taking_allowed = !flush && !end_taken_d && (level_d < FIFO_LEVEL_W'(FIFO_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q     <= '0;
      ready_q     <= 1'b0;
      end_taken_q <= 1'b0;
    end else begin
      level_q     <= level_d;
      ready_q     <= taking_allowed;
      end_taken_q <= end_taken_d;
    end
  end

  assign vec_ready_o  = ready_q;
  assign fifo_level_o = level_q;
  assign end_taken_o  = end_taken_q;

  // ==========================================================================
  // Next-vector time and issue
  // ==========================================================================
  logic      [      NEXT_W-1:0] next_q;
  logic      [      NEXT_W-1:0] next_d;
  logic      [       SEQ_W-1:0] seq_q;
  logic                         stall_q;
  logic                         missing_q;
  logic                         issue_trig_q;
  logic                         cal_last_issued_q;
  logic      [CAL_PERIOD_W-1:0] cal_period_q;
  tg_issue_t                    issue_d;

  logic      [    NextIntW-1:0] next_int;
  logic                         due;
  logic                         run_issue_allowed;
  logic                         cal_issue_allowed;
  logic                         issue_run;
  logic                         issue_cal;
  logic                         run_missing;
  logic      [CAL_PERIOD_W-1:0] cal_period;
  logic      [      NEXT_W-1:0] cal_period_less_one;
  logic      [      NEXT_W-1:0] period_less_one;

  // The next vector is issued in the coming cycle when its time will be
  // below LEAD there, so the test here is against LEAD + 1.
  assign next_int = next_q[NEXT_W-1:FRAC_W];
  assign due = (next_int <= DueLimit);

  assign run_issue_allowed = run_start || (running && !end_issued_q && !stall_q && !fatal_i);
  assign cal_issue_allowed = cal_start || (calibrating && !cal_last_issued_q && !fatal_i);

  assign issue_run = run_issue_allowed && due && fifo_out_valid;
  assign run_missing = run_issue_allowed && due && !fifo_out_valid;
  assign issue_cal = cal_issue_allowed && due;
  assign fifo_pop = issue_run;

  assign cal_period = cal_start ? cal_cfg_i.period : cal_period_q;
  assign cal_period_less_one = NEXT_W'(cal_period - 1'b1) << FRAC_W;
  assign period_less_one = issue_cal ? cal_period_less_one : NEXT_W'(fifo_out_data.period_less_one);

  // Next-vector time. This add and the due compare form the only
  // single-cycle loop of the block. A due vector that does not issue holds
  // the time, which therefore never falls below LEAD while a run is active.
  always_comb begin
    if (!active_next) begin
      next_d = NextLead;
    end else if (issue_run || issue_cal) begin
      next_d = next_q + period_less_one;
    end else if (due) begin
      next_d = next_q;
    end else begin
      next_d = next_q - NextOne;
    end
  end

  // Issued vector
  always_comb begin
    issue_d          = '0;
    issue_d.valid    = issue_run || issue_cal;
    issue_d.cal      = issue_cal;
    issue_d.seq      = seq_q;
    issue_d.t0_cycle = now_q + CYCLE_W'(next_int);
    issue_d.t0_frac  = next_q[FRAC_W-1:0];
    if (issue_cal) begin
      // The engine loads its position in the start cycle and describes the
      // first vector only from the next one. That vector always opens the
      // first search step, so it is issued as a sample vector here.
      issue_d.sample = cal_start || cal_vector_i.sample;
      issue_d.last   = !cal_start && cal_vector_i.last;
      issue_d.codes  = {TG_PINS{PIN_KEEP}};
    end else begin
      issue_d.last  = fifo_out_data.last;
      issue_d.set   = fifo_out_data.set;
      issue_d.codes = fifo_out_data.codes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q       <= NextLead;
      issue_q      <= '0;
      issue_trig_q <= 1'b0;
      missing_q    <= 1'b0;
    end else begin
      next_q       <= next_d;
      issue_q      <= issue_d;
      issue_trig_q <= issue_run && fifo_out_data.trig;
      missing_q    <= run_missing;
    end
  end

  // No vector is issued in the abort cycle. Errors of other units are known
  // only in that cycle, so the registered issue is masked at the output.
  always_comb begin
    issue_o       = issue_q;
    issue_o.valid = issue_q.valid && !abort;
  end

  assign issue_trig_o = issue_trig_q && !abort;

  // Vector number, counted from the arm
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (state_q == ST_IDLE) begin
      seq_q <= '0;
    end else if (issue_d.valid) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // Calibration period, held for the whole calibration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_period_q <= CAL_PERIOD_RESET;
    end else if (cal_start) begin
      cal_period_q <= cal_cfg_i.period;
    end
  end

  // Run and calibration progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_issued_q      <= 1'b0;
      last_seen_q       <= 1'b0;
      stall_q           <= 1'b0;
      cal_last_issued_q <= 1'b0;
      cal_end_q         <= 1'b0;
    end else if (!active_next) begin
      end_issued_q      <= 1'b0;
      last_seen_q       <= 1'b0;
      stall_q           <= 1'b0;
      cal_last_issued_q <= 1'b0;
      cal_end_q         <= 1'b0;
    end else begin
      if (issue_run && fifo_out_data.last) begin
        end_issued_q <= 1'b1;
      end
      if (running && end_issued_q && last_result_i) begin
        last_seen_q <= 1'b1;
      end
      if (run_missing) begin
        stall_q <= 1'b1;
      end
      if (issue_cal && issue_d.last) begin
        cal_last_issued_q <= 1'b1;
      end
      if (calibrating && cal_last_issued_q && due) begin
        cal_end_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Error reports
  // ==========================================================================
  tg_error_t underrun_err_q;
  tg_error_t underrun_err_d;
  tg_error_t abort_err_q;
  tg_error_t abort_err_d;

  always_comb begin
    underrun_err_d        = '0;
    underrun_err_d.valid  = running && missing_q && !fatal_i;
    underrun_err_d.code   = ERR_UNDERRUN;
    underrun_err_d.vector = seq_q;

    abort_err_d           = '0;
    abort_err_d.valid     = active && abort_cmd && !fatal_i;
    abort_err_d.code      = ERR_ABORT;
    abort_err_d.vector    = seq_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      underrun_err_q <= '0;
      abort_err_q    <= '0;
    end else begin
      underrun_err_q <= underrun_err_d;
      abort_err_q    <= abort_err_d;
    end
  end

  assign underrun_err_o = underrun_err_q;
  assign abort_err_o    = abort_err_q;

  // ==========================================================================
  // Control pulses
  // ==========================================================================

  // The done pulses mark the last active cycle, so the registered interrupt
  // flags show them from the first IDLE cycle on.
  assign abort_o        = abort;
  assign cal_start_o    = cal_start;
  assign drivers_off_o  = abort || cal_start;
  assign run_done_o     = run_done;
  assign cal_done_o     = cal_done;

  // Fields read by other units only
  logic unused_inputs;
  assign unused_inputs = ^{cal_cfg_i.samples, cal_cfg_i.nom_compare, cal_cfg_i.nom_drive,
                           cal_cfg_i.ref_enable};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic [CYCLE_W-1:0] issue_lead;

  assign issue_lead = issue_q.t0_cycle - now_q;

  // FIFO and vector handshake
  `TMU_ASSERT(a_level_bound, level_q <= FIFO_LEVEL_W'(FIFO_DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_level_count,
              level_q == FIFO_LEVEL_W'(stage_valid_q) + fifo_level + FIFO_LEVEL_W'(vector_issued),
              clk_i, rst_ni)
  `TMU_ASSERT(a_take_room, take |-> level_q < FIFO_LEVEL_W'(FIFO_DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_push_room, stage_valid_q |-> fifo_in_ready, clk_i, rst_ni)
  `TMU_ASSERT(a_ready_states, vec_ready_o |-> (state_q == ST_ARMED) || running, clk_i, rst_ni)
  `TMU_ASSERT(a_nothing_after_end, end_taken_q |-> !vec_ready_o, clk_i, rst_ni)

  // Issue
  `TMU_ASSERT(a_issue_states, issue_o.valid |-> active, clk_i, rst_ni)
  `TMU_ASSERT(a_issue_one_source, !(issue_run && issue_cal), clk_i, rst_ni)
  `TMU_ASSERT(a_issue_window, issue_o.valid |-> issue_lead == CYCLE_W'(LEAD - 1), clk_i, rst_ni)
  `TMU_ASSERT(a_issue_trig, issue_trig_o |-> issue_o.valid && !issue_o.cal, clk_i, rst_ni)
  `TMU_ASSERT(a_issue_seq, issue_o.valid |=> !issue_o.valid || issue_o.seq == $past(issue_o.seq)
                           + 1'b1, clk_i, rst_ni)
  `TMU_ASSERT(a_next_floor, active |-> next_int >= NextIntW'(LEAD), clk_i, rst_ni)

  // Run end
  `TMU_ASSERT(a_drain_start, abort |=> state_q == ST_DRAINING, clk_i, rst_ni)
  `TMU_ASSERT(a_drain_end, abort |-> ##(RETURN_LAT+1) state_q == ST_IDLE, clk_i, rst_ni)
  `TMU_ASSERT(a_single_pulse, !(run_done_o && cal_done_o), clk_i, rst_ni)

  // Corner cases
  `TMU_COVER(c_level_full, level_q == FIFO_LEVEL_W'(FIFO_DEPTH), clk_i, rst_ni)
  `TMU_COVER(c_issue_every_cycle, issue_o.valid && !issue_o.cal ##1 issue_o.valid, clk_i, rst_ni)
  `TMU_COVER(c_underrun, underrun_err_d.valid, clk_i, rst_ni)
  `TMU_COVER(c_start_with_abort, (state_q == ST_ARMED) && start && abort_cmd, clk_i, rst_ni)
  `TMU_COVER(c_abort_at_run_end,
             running && end_issued_q && (last_result_i || last_seen_q) && pins_idle_i && abort_cmd,
             clk_i, rst_ni)
  `TMU_COVER(c_abort_after_last, abort && last_seen_q, clk_i, rst_ni)
  `TMU_COVER(c_cal_done, cal_done, clk_i, rst_ni)


  // Starts, aborts and run ends
  `TMU_COVER(
      c_period_longest,
      issue_run && (fifo_out_data.period_less_one == PERIOD_W'({PERIOD_W{1'b1}} - PERIOD_MIN)),
      clk_i, rst_ni)
  `TMU_COVER(c_start_input_run, (state_q == ST_ARMED) && start_i && !cmd_i.start && !abort_cmd,
             clk_i, rst_ni)
  `TMU_COVER(c_start_input_cal, (state_q == ST_CAL_ARMED) && start_i && !cmd_i.start && !abort_cmd,
             clk_i, rst_ni)
  `TMU_COVER(c_start_both, (run_start || cal_start) && cmd_i.start && start_i, clk_i, rst_ni)
  `TMU_COVER(c_start_in_drain, (state_q == ST_DRAINING) && start_i, clk_i, rst_ni)
  `TMU_COVER(c_abort_idle, abort_cmd && (state_q == ST_IDLE), clk_i, rst_ni)
  `TMU_COVER(c_abort_armed, abort_cmd && (state_q == ST_ARMED), clk_i, rst_ni)
  `TMU_COVER(c_abort_running, abort_cmd && running, clk_i, rst_ni)
  `TMU_COVER(c_abort_draining, abort_cmd && (state_q == ST_DRAINING), clk_i, rst_ni)
  `TMU_COVER(c_abort_cal_armed, abort_cmd && (state_q == ST_CAL_ARMED), clk_i, rst_ni)
  `TMU_COVER(c_abort_calibrating, abort_cmd && calibrating, clk_i, rst_ni)
  `TMU_COVER(c_abort_err_run, abort_err_d.valid && running, clk_i, rst_ni)
  `TMU_COVER(c_abort_err_cal, abort_err_d.valid && calibrating, clk_i, rst_ni)
  `TMU_COVER(c_error_after_end, (state_q == ST_IDLE) && fatal_i, clk_i, rst_ni)
  `TMU_COVER(c_offer_after_end, running && end_taken_q && vec_valid_i, clk_i, rst_ni)

endmodule
