// ============================================================================
// tmu_edge_seq.sv : job execution and edge selection sequencer
// ============================================================================

`include "tmu_assert.svh"

module tmu_edge_seq
  import tmu_pkg::*;
#(
  parameter int unsigned COARSE_W = 24
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   head_valid_i,
  input  tmu_job_t                               head_job_i,
  output logic                                   pop_o,
  input  logic                                   abort_i,
  input  logic                                   trigger_i,
  output logic                                   busy_o,
  output logic                                   wait_trig_o,
  output logic                                   missed_trig_o,
  output logic      [NUM_LINES-1:0][ CHAN_W-1:0] line_sel_o,
  output logic      [NUM_LINES-1:0]              line_invert_o,
  output logic      [NUM_LINES-1:0]              line_osc_o,
  output logic      [NUM_LINES-1:0]              line_clear_o,
  input  logic      [NUM_LINES-1:0]              dec_anyset_i,
  input  logic      [NUM_LINES-1:0][COUNT_W-1:0] dec_count_i,
  input  logic      [NUM_LINES-1:0]              dec_nonmono_i,
  input  logic      [NUM_LINES-1:0]              dec_overrun_i,
  input  logic      [NUM_LINES-1:0]              level_i,
  input  logic      [NUM_LINES-1:0]              rise_i,
  input  logic      [  STAMP_W-1:0]              coarse_count_i,
  input  logic      [NUM_LINES-1:0]              pair_valid_i,
  input  logic      [NUM_LINES-1:0][STAMP_W-1:0] pair_main_i,
  input  logic      [NUM_LINES-1:0][STAMP_W-1:0] pair_ps_i,
  input  logic      [NUM_LINES-1:0]              pair_ok_i,
  input  logic                                   cal_want_i,
  output logic                                   cal_grant_o,
  input  logic                                   swap_pending_i,
  output logic                                   job_boundary_o,
  input  logic                                   credit_return_i,
  input  logic                                   bank_release_i,
  output logic                                   meas_valid_o,
  output tmu_meas_t                              meas_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // Three slots cover a repetition that is still collecting counts and stamps
  // while the next two run, which is the fastest the lines can capture.
  localparam int unsigned NUM_SLOTS = 3;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned CLOCK_W = SPAN_W + 1;
  localparam int unsigned STATS_BANKS = 2;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned CREDIT_W = $clog2(ASM_SLOTS + 1);
  localparam int unsigned DELAY_W = 3;
  localparam int unsigned CNT_STAGES = DEC_LAT - 1;
  localparam int unsigned PAIR_IDX_W = $clog2(PAIR_LAT);

  localparam logic [SPAN_W-1:0] SPAN_MAX = SPAN_W'((64'd1 << (COARSE_W + 1)) - 1);
  localparam logic [CLOCK_W-1:0] CLOCK_SAT = CLOCK_W'(SPAN_MAX) + 1'b1;

  typedef enum logic [2:0] {
    JOB_IDLE       = 3'd0,
    JOB_SETTLE     = 3'd1,
    JOB_WAIT_TRIG  = 3'd2,
    JOB_TRIG_DELAY = 3'd3,
    JOB_RUN        = 3'd4,
    JOB_DRAIN      = 3'd5
  } job_state_e;

  typedef enum logic [1:0] {
    CAL_OFF    = 2'd0,
    CAL_SETTLE = 2'd1,
    CAL_ON     = 2'd2
  } cal_state_e;

  typedef struct packed {
    logic               captured;
    logic               count_done;
    logic               pair_done;
    logic               rise_ok;
    logic               guard;
    logic [COUNT_W-1:0] count;
    logic               nonmono;
    logic               overrun;
    logic [SPAN_W-1:0]  span;
    logic [STAMP_W-1:0] stamp_main;
    logic [STAMP_W-1:0] stamp_ps;
    logic               pair_ok;
  } slot_edge_t;

  // ==========================================================================
  // Registers
  // ==========================================================================
  job_state_e                                              state_q;
  job_state_e                                              state_d;
  tmu_job_t                                                job_q;
  logic       [   DELAY_W-1:0]                             delay_q;
  logic       [   DELAY_W-1:0]                             delay_d;
  logic       [ TIMEOUT_W-1:0]                             timer_q;
  logic       [ TIMEOUT_W-1:0]                             timer_d;
  logic                                                    timer_run_q;
  logic                                                    timer_run_d;
  logic       [    REPS_W-1:0]                             reps_done_q;
  logic       [    REPS_W-1:0]                             reps_done_d;
  logic                                                    arm_pend_q;
  logic                                                    arm_pend_d;
  logic                                                    rep_active_q;
  logic                                                    rep_active_d;
  logic                                                    lead_run_q;
  logic                                                    lead_run_d;
  logic       [    LEAD_W-1:0]                             lead_left_q;
  logic       [    LEAD_W-1:0]                             lead_left_d;
  tmu_err_e                                                end_code_q;
  tmu_err_e                                                end_code_d;
  logic       [LINE_IDX_W-1:0]                             end_edge_q;
  logic       [LINE_IDX_W-1:0]                             end_edge_d;
  logic                                                    end_credit_q;
  logic                                                    end_credit_d;
  logic       [  CREDIT_W-1:0]                             credit_q;
  logic       [    BANK_W-1:0]                             bank_q;
  logic       [    SLOT_W-1:0]                             cur_slot_q;
  logic       [    SLOT_W-1:0]                             cur_slot_d;
  logic       [    SLOT_W-1:0]                             alloc_slot_q;
  logic       [    SLOT_W-1:0]                             alloc_slot_d;
  logic       [    SLOT_W-1:0]                             emit_slot_q;
  cal_state_e                                              cal_state_q;
  cal_state_e                                              cal_state_d;
  logic       [   DELAY_W-1:0]                             cal_delay_q;
  logic       [   DELAY_W-1:0]                             cal_delay_d;
  logic                                                    missed_q;
  logic       [ NUM_LINES-1:0][    CHAN_W-1:0]             sel_q;
  logic       [ NUM_LINES-1:0]                             invert_q;
  logic       [ NUM_LINES-1:0]                             osc_q;
  logic                                                    meas_valid_q;
  tmu_meas_t                                               meas_q;

  // Slots
  logic       [ NUM_SLOTS-1:0]                             slot_busy_q;
  logic       [ NUM_SLOTS-1:0]                             slot_busy_d;
  logic       [ NUM_SLOTS-1:0]                             slot_done_q;
  logic       [ NUM_SLOTS-1:0]                             slot_done_d;
  logic       [ NUM_SLOTS-1:0]                             slot_first_q;
  logic       [ NUM_SLOTS-1:0]                             slot_first_d;
  logic       [ NUM_SLOTS-1:0][   CLOCK_W-1:0]             slot_clock_q;
  logic       [ NUM_SLOTS-1:0][   CLOCK_W-1:0]             slot_clock_d;
  logic       [ NUM_SLOTS-1:0][    REPS_W-1:0]             slot_rep_q;
  logic       [ NUM_SLOTS-1:0][    REPS_W-1:0]             slot_rep_d;
  slot_edge_t [ NUM_SLOTS-1:0][ NUM_LINES-1:0]             edge_q;
  slot_edge_t [ NUM_SLOTS-1:0][ NUM_LINES-1:0]             edge_d;

  // Per line capture bookkeeping
  logic       [ NUM_LINES-1:0]                             rise_prev_q;
  logic       [ NUM_LINES-1:0]                             match_pend_q;
  logic       [ NUM_LINES-1:0]                             match_pend_d;
  logic       [ NUM_LINES-1:0][    SLOT_W-1:0]             match_slot_q;
  logic       [ NUM_LINES-1:0][    SLOT_W-1:0]             match_slot_d;
  logic       [ NUM_LINES-1:0][    SLOT_W-1:0]             window_slot_q;
  logic       [ NUM_LINES-1:0][CNT_STAGES-1:0]             cnt_valid_q;
  logic       [ NUM_LINES-1:0][CNT_STAGES-1:0]             cnt_valid_d;
  logic       [ NUM_LINES-1:0][CNT_STAGES-1:0][SLOT_W-1:0] cnt_slot_q;
  logic       [ NUM_LINES-1:0][CNT_STAGES-1:0][SLOT_W-1:0] cnt_slot_d;
  logic       [ NUM_LINES-1:0][  PAIR_LAT-1:0]             pair_pipe_valid_q;
  logic       [ NUM_LINES-1:0][  PAIR_LAT-1:0]             pair_pipe_valid_d;
  logic       [ NUM_LINES-1:0][  PAIR_LAT-1:0][SLOT_W-1:0] pair_pipe_slot_q;
  logic       [ NUM_LINES-1:0][  PAIR_LAT-1:0][SLOT_W-1:0] pair_pipe_slot_d;

  // ==========================================================================
  // Job configuration
  // ==========================================================================
  logic                                                    together;
  logic                                                    ratio;
  logic       [ NUM_LINES-1:0]                             used;
  logic       [ NUM_LINES-1:0]                             chained;
  logic       [ NUM_LINES-1:0]                             same_source;
  logic       [ NUM_LINES-1:0][     ORD_W-1:0]             ordinal;
  logic                                                    head_ratio;

  assign together       = mode_is_together(job_q.mode);
  assign ratio          = mode_is_ratio(job_q.mode);
  assign used           = ratio ? 3'b111 : 3'b011;
  assign chained        = {ratio, !together, 1'b0};

  assign ordinal[0]     = job_q.start.ordinal;
  assign ordinal[1]     = ratio ? ORD_W'(1) : job_q.stop.ordinal;
  assign ordinal[2]     = ORD_W'(1);

  assign same_source[0] = 1'b0;
  for (genvar line = 1; line < NUM_LINES; line++) begin : g_same
    assign same_source[line] = (sel_q[line] == sel_q[line-1])
                             && (invert_q[line] == invert_q[line-1]);
  end

  assign head_ratio = mode_is_ratio(head_job_i.mode);

  // ==========================================================================
  // Line controllers
  // ==========================================================================
  logic [NUM_LINES-1:0] line_arm;
  logic [NUM_LINES-1:0] line_permit;
  logic [NUM_LINES-1:0] line_clear;
  // Only line 0 gates a release, the other open flags stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LINES-1:0] line_open;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_LINES-1:0] line_release;
  logic [NUM_LINES-1:0] capture;
  logic [NUM_LINES-1:0] guard_window;
  logic [NUM_LINES-1:0] guard_arm;
  logic                 cal_open;
  logic                 end_now;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    tmu_line_ctrl u_line_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cal_open_i    (cal_open),
      .kill_i        (end_now),
      .arm_i         (line_arm[line]),
      .chained_i     (chained[line]),
      .same_source_i (same_source[line]),
      .ordinal_i     (ordinal[line]),
      .permit_i      (line_permit[line]),
      .level_i       (level_i[line]),
      .rise_i        (rise_i[line]),
      .rise_mask_i   (match_pend_q[line]),
      .anyset_i      (dec_anyset_i[line]),
      .clear_o       (line_clear[line]),
      .open_o        (line_open[line]),
      .release_o     (line_release[line]),
      .capture_o     (capture[line]),
      .guard_window_o(guard_window[line]),
      .guard_arm_o   (guard_arm[line])
    );
  end

  // ==========================================================================
  // Repetition control
  // ==========================================================================
  logic [ NUM_LINES-1:0] captured_cur;
  logic [ NUM_LINES-1:0] captured_all;
  logic                  discard_now;
  logic                  complete_now;
  logic                  last_rep;
  logic                  expire;
  logic                  expire_edge;
  logic                  expire_trig;
  logic                  abort_eff;
  logic                  kill_slot;
  logic                  rep_arm;
  logic                  trigger_take;
  logic                  end_emit;
  logic                  slot_emit;
  logic                  pop;
  logic [LINE_IDX_W-1:0] missing_line;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_captured
    assign captured_cur[line] = edge_q[cur_slot_q][line].captured;
  end

  assign discard_now = together && rep_active_q && lead_run_q && (lead_left_q == '0);
  assign captured_all = (captured_cur | capture) & ~{1'b0, discard_now, 1'b0};
  assign complete_now = rep_active_q && (&(captured_all | ~used)) && !discard_now;
  assign last_rep = (reps_done_q + 1'b1) == job_q.reps;

  assign expire = timer_run_q && (timer_q == '0);
  assign trigger_take = (state_q == JOB_WAIT_TRIG) && trigger_i;
  assign expire_edge = expire && (state_q == JOB_RUN) && rep_active_q && !complete_now;
  assign expire_trig  = expire && job_q.trig_wait && !trigger_take
                      && ((state_q == JOB_SETTLE) || (state_q == JOB_WAIT_TRIG));

  // An abort in the cycle the last repetition completes leaves the job alone
  assign abort_eff = abort_i && !(complete_now && last_rep)
                   && (state_q inside {JOB_SETTLE, JOB_WAIT_TRIG, JOB_TRIG_DELAY, JOB_RUN});

  assign end_now = abort_eff || expire_edge || expire_trig;
  assign kill_slot = end_now && rep_active_q && !complete_now;
  assign rep_arm = (state_q == JOB_RUN) && arm_pend_q && (credit_q != '0) && !abort_i;

  always_comb begin
    missing_line = '0;
    for (int line = NUM_LINES - 1; line >= 0; line--) begin
      if (used[line] && !captured_all[line]) begin
        missing_line = LINE_IDX_W'(line);
      end
    end
  end

  // Arms and release order
  assign line_arm[0] = rep_arm;
  assign line_arm[1] = !end_now && ((together && (rep_arm || discard_now))
                                    || (!together && capture[0]));
  assign line_arm[2] = !end_now && ratio && capture[1];

  assign line_permit[0] = 1'b1;
  // In the arm cycle the current slot is still the previous repetition's,
  // whose start was captured, so that bit must not release the stop line.
  assign line_permit[1] = !together || line_open[0] || (captured_cur[0] && !rep_arm);
  assign line_permit[2] = 1'b1;

  // Queue head
  assign pop = head_valid_i && (state_q == JOB_IDLE) && (bank_q != '0)
             && (credit_q != '0) && !swap_pending_i;

  // ==========================================================================
  // Job state
  // ==========================================================================
  always_comb begin
    state_d      = state_q;
    delay_d      = delay_q;
    timer_d      = timer_q;
    timer_run_d  = timer_run_q;
    reps_done_d  = reps_done_q;
    arm_pend_d   = arm_pend_q;
    rep_active_d = rep_active_q;
    lead_run_d   = lead_run_q;
    lead_left_d  = lead_left_q;
    end_code_d   = end_code_q;
    end_edge_d   = end_edge_q;
    end_credit_d = end_credit_q;
    cur_slot_d   = cur_slot_q;
    alloc_slot_d = alloc_slot_q;

    // Timer
    if (timer_run_q && (timer_q != '0)) begin
      timer_d = timer_q - 1'b1;
    end

    // Stop lead after a stop captured first
    if (lead_run_q) begin
      if (lead_left_q == '0 || capture[0]) begin
        lead_run_d = 1'b0;
      end else begin
        lead_left_d = lead_left_q - 1'b1;
      end
    end
    if (together && rep_active_q && capture[1] && !captured_cur[0] && !capture[0]) begin
      lead_run_d  = 1'b1;
      lead_left_d = job_q.lead;
    end

    // Repetitions
    if (rep_arm) begin
      arm_pend_d   = 1'b0;
      rep_active_d = 1'b1;
      cur_slot_d   = alloc_slot_q;
      alloc_slot_d = (alloc_slot_q == SLOT_W'(NUM_SLOTS - 1)) ? '0 : alloc_slot_q + 1'b1;
      timer_d      = job_q.timeout - 1'b1;
      timer_run_d  = 1'b1;
      lead_run_d   = 1'b0;
    end

    if (complete_now) begin
      rep_active_d = 1'b0;
      reps_done_d  = reps_done_q + 1'b1;
      timer_run_d  = 1'b0;
      lead_run_d   = 1'b0;
      if (last_rep) begin
        state_d    = JOB_DRAIN;
        end_code_d = ERR_NONE;
        end_edge_d = '0;
      end else begin
        arm_pend_d = 1'b1;
      end
    end

    unique case (state_q)
      JOB_IDLE: begin
        if (pop) begin
          reps_done_d  = '0;
          arm_pend_d   = 1'b0;
          rep_active_d = 1'b0;
          end_credit_d = 1'b0;
          end_edge_d   = '0;
          delay_d      = DELAY_W'(SETTLE_CYCLES);
          timer_d      = head_job_i.timeout - 1'b1;
          timer_run_d  = head_job_i.trig_wait;
          if (abort_i) begin
            state_d     = JOB_DRAIN;
            end_code_d  = ERR_ABORTED;
            timer_run_d = 1'b0;
          end else begin
            state_d = JOB_SETTLE;
          end
        end
      end
      JOB_SETTLE: begin
        if (delay_q == DELAY_W'(1)) begin
          if (job_q.trig_wait) begin
            state_d = JOB_WAIT_TRIG;
          end else begin
            state_d    = JOB_RUN;
            arm_pend_d = 1'b1;
          end
        end else begin
          delay_d = delay_q - 1'b1;
        end
      end
      JOB_WAIT_TRIG: begin
        if (trigger_i) begin
          state_d     = JOB_TRIG_DELAY;
          delay_d     = DELAY_W'(TRIG_TO_ARM - 1);
          timer_run_d = 1'b0;
        end
      end
      JOB_TRIG_DELAY: begin
        if (delay_q == DELAY_W'(1)) begin
          state_d    = JOB_RUN;
          arm_pend_d = 1'b1;
        end else begin
          delay_d = delay_q - 1'b1;
        end
      end
      JOB_DRAIN: begin
        if (end_emit) begin
          state_d = JOB_IDLE;
        end
      end
      default: ;
    endcase

    // Early end
    if (end_now) begin
      state_d      = JOB_DRAIN;
      timer_run_d  = 1'b0;
      arm_pend_d   = 1'b0;
      rep_active_d = 1'b0;
      lead_run_d   = 1'b0;
      end_credit_d = kill_slot;
      if (abort_eff) begin
        end_code_d = ERR_ABORTED;
        end_edge_d = '0;
      end else if (expire_edge) begin
        end_code_d = ERR_MISSING_EDGE;
        end_edge_d = missing_line;
      end else begin
        end_code_d = ERR_MISSING_TRIGGER;
        end_edge_d = '0;
      end
      if (kill_slot) begin
        alloc_slot_d = cur_slot_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= JOB_IDLE;
      job_q        <= '0;
      delay_q      <= '0;
      timer_q      <= '0;
      timer_run_q  <= 1'b0;
      reps_done_q  <= '0;
      arm_pend_q   <= 1'b0;
      rep_active_q <= 1'b0;
      lead_run_q   <= 1'b0;
      lead_left_q  <= '0;
      end_code_q   <= ERR_NONE;
      end_edge_q   <= '0;
      end_credit_q <= 1'b0;
      cur_slot_q   <= '0;
      alloc_slot_q <= '0;
    end else begin
      state_q      <= state_d;
      delay_q      <= delay_d;
      timer_q      <= timer_d;
      timer_run_q  <= timer_run_d;
      reps_done_q  <= reps_done_d;
      arm_pend_q   <= arm_pend_d;
      rep_active_q <= rep_active_d;
      lead_run_q   <= lead_run_d;
      lead_left_q  <= lead_left_d;
      end_code_q   <= end_code_d;
      end_edge_q   <= end_edge_d;
      end_credit_q <= end_credit_d;
      cur_slot_q   <= cur_slot_d;
      alloc_slot_q <= alloc_slot_d;
      if (pop) begin
        job_q <= head_job_i;
      end
    end
  end

  // ==========================================================================
  // Credits and statistics banks
  // ==========================================================================
  logic credit_take;

  assign credit_take = rep_arm || (end_emit && !end_credit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CREDIT_W'(ASM_SLOTS);
      bank_q   <= BANK_W'(STATS_BANKS);
    end else begin
      credit_q <= credit_q + CREDIT_W'(credit_return_i) - CREDIT_W'(credit_take);
      bank_q   <= bank_q + BANK_W'(bank_release_i) - BANK_W'(pop);
    end
  end

  // ==========================================================================
  // Rise matching and stamp pipes
  // ==========================================================================
  logic [NUM_LINES-1:0]             match_now;
  logic [NUM_LINES-1:0]             match_late;
  logic [NUM_LINES-1:0][SLOT_W-1:0] match_slot;
  logic [NUM_LINES-1:0]             no_rise;
  logic [NUM_LINES-1:0]             cnt_out;
  logic [NUM_LINES-1:0]             pair_out;

  function automatic logic dropped(input int unsigned line, input logic [SLOT_W-1:0] slot);
    return (slot == cur_slot_q) && (kill_slot || (discard_now && (line == 1)));
  endfunction

  always_comb begin
    match_pend_d      = '0;
    match_slot_d      = match_slot_q;
    match_now         = '0;
    match_late        = '0;
    match_slot        = '0;
    no_rise           = '0;
    cnt_valid_d       = '0;
    cnt_slot_d        = cnt_slot_q;
    pair_pipe_valid_d = '0;
    pair_pipe_slot_d  = pair_pipe_slot_q;
    cnt_out           = '0;
    pair_out          = '0;

    for (int line = 0; line < NUM_LINES; line++) begin
      // Rise of a capture, one cycle before to one cycle after it
      if (capture[line]) begin
        match_slot[line] = cur_slot_q;
        if (rise_prev_q[line]) begin
          match_now[line]  = 1'b1;
          match_late[line] = 1'b1;
        end else if (rise_i[line]) begin
          match_now[line] = 1'b1;
        end else begin
          match_pend_d[line] = !dropped(line, cur_slot_q);
          match_slot_d[line] = cur_slot_q;
        end
      end else if (match_pend_q[line]) begin
        match_slot[line] = match_slot_q[line];
        if (rise_i[line]) begin
          match_now[line] = 1'b1;
        end else begin
          no_rise[line] = 1'b1;
        end
      end
      if (dropped(line, match_slot[line])) begin
        match_now[line] = 1'b0;
        no_rise[line]   = 1'b0;
      end

      // Count of the captured word arrives DEC_LAT after the word
      cnt_valid_d[line][0] = capture[line] && !dropped(line, cur_slot_q);
      cnt_slot_d[line][0]  = cur_slot_q;
      for (int stage = 1; stage < CNT_STAGES; stage++) begin
        cnt_valid_d[line][stage] = cnt_valid_q[line][stage-1] &&
          !dropped(line, cnt_slot_q[line][stage-1]);
        cnt_slot_d[line][stage] = cnt_slot_q[line][stage-1];
      end
      cnt_out[line] = cnt_valid_q[line][CNT_STAGES-1] &&
        !dropped(line, cnt_slot_q[line][CNT_STAGES-1]);

      // Stage i holds the rise of i+1 cycles ago
      for (int stage = 1; stage < PAIR_LAT; stage++) begin
        pair_pipe_valid_d[line][stage] = pair_pipe_valid_q[line][stage-1] &&
          !dropped(line, pair_pipe_slot_q[line][stage-1]);
        pair_pipe_slot_d[line][stage] = pair_pipe_slot_q[line][stage-1];
      end
      if (match_now[line]) begin
        pair_pipe_valid_d[line][PAIR_IDX_W'(match_late[line])] = 1'b1;
        pair_pipe_slot_d[line][PAIR_IDX_W'(match_late[line])]  = match_slot[line];
      end
      pair_out[line] = pair_pipe_valid_q[line][PAIR_LAT-1] &&
        !dropped(line, pair_pipe_slot_q[line][PAIR_LAT-1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_prev_q       <= '0;
      match_pend_q      <= '0;
      match_slot_q      <= '0;
      window_slot_q     <= '0;
      cnt_valid_q       <= '0;
      cnt_slot_q        <= '0;
      pair_pipe_valid_q <= '0;
      pair_pipe_slot_q  <= '0;
    end else begin
      rise_prev_q       <= rise_i;
      match_pend_q      <= match_pend_d;
      match_slot_q      <= match_slot_d;
      cnt_valid_q       <= cnt_valid_d;
      cnt_slot_q        <= cnt_slot_d;
      pair_pipe_valid_q <= pair_pipe_valid_d;
      pair_pipe_slot_q  <= pair_pipe_slot_d;
      for (int line = 0; line < NUM_LINES; line++) begin
        if (line_release[line]) begin
          window_slot_q[line] <= cur_slot_d;
        end
      end
    end
  end

  // ==========================================================================
  // Slot update
  // ==========================================================================
  logic [   SLOT_W-1:0]              emit_slot_next;
  logic [NUM_SLOTS-1:0]              slot_ready;
  logic [NUM_SLOTS-1:0][CLOCK_W-1:0] clock_inc;

  assign emit_slot_next = (emit_slot_q == SLOT_W'(NUM_SLOTS - 1)) ? '0 : emit_slot_q + 1'b1;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_ready
    logic [NUM_LINES-1:0] line_ready;
    for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_ready
      assign line_ready[line] = !used[line]
                              || (edge_q[slot][line].count_done && edge_q[slot][line].pair_done);
    end
    assign slot_ready[slot] = slot_busy_q[slot] && slot_done_q[slot] && (&line_ready);
    assign clock_inc[slot]  = (slot_clock_q[slot] == CLOCK_SAT) ? CLOCK_SAT
                            : slot_clock_q[slot] + 1'b1;
  end

  assign slot_emit = slot_ready[emit_slot_q];
  assign end_emit  = (state_q == JOB_DRAIN) && (slot_busy_q == '0)
                   && (end_credit_q || (credit_q != '0));

  always_comb begin
    logic [NUM_SLOTS-1:0] first_keep;
    logic [NUM_SLOTS-1:0] late_any;
    logic [NUM_SLOTS-1:0] match_any;
    logic [  CLOCK_W-1:0] span_raw;
    logic [   SLOT_W-1:0] slot_id;

    span_raw     = '0;
    slot_busy_d  = slot_busy_q;
    slot_done_d  = slot_done_q;
    slot_first_d = slot_first_q;
    slot_clock_d = slot_clock_q;
    slot_rep_d   = slot_rep_q;
    edge_d       = edge_q;

    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_id       = SLOT_W'(s);

      // Span origin is the earliest matched rise of the slot
      first_keep[s] = slot_first_q[s] && !(discard_now && (slot_id == cur_slot_q));
      late_any[s]   = 1'b0;
      match_any[s]  = 1'b0;
      for (int line = 0; line < NUM_LINES; line++) begin
        if (match_now[line] && (match_slot[line] == slot_id)) begin
          match_any[s] = 1'b1;
          late_any[s]  = late_any[s] | match_late[line];
        end
      end
      slot_first_d[s] = first_keep[s] || match_any[s];
      if (first_keep[s]) begin
        slot_clock_d[s] = clock_inc[s];
      end else if (match_any[s]) begin
        slot_clock_d[s] = CLOCK_W'(late_any[s]) + 1'b1;
      end

      for (int line = 0; line < NUM_LINES; line++) begin
        // Capture
        if (capture[line] && (cur_slot_q == slot_id)) begin
          edge_d[s][line].captured   = 1'b1;
          edge_d[s][line].count_done = 1'b0;
          edge_d[s][line].pair_done  = 1'b0;
          edge_d[s][line].rise_ok    = 1'b0;
        end

        // Matched rise
        if (match_now[line] && (match_slot[line] == slot_id)) begin
          if (first_keep[s]) begin
            span_raw = slot_clock_q[s] - CLOCK_W'(match_late[line]);
          end else begin
            span_raw = CLOCK_W'(late_any[s] && !match_late[line]);
          end
          edge_d[s][line].rise_ok = 1'b1;
          edge_d[s][line].span = (span_raw > CLOCK_W'(SPAN_MAX)) ? SPAN_MAX : span_raw[SPAN_W-1:0];
        end

        // No rise near the capture
        if (no_rise[line] && (match_slot[line] == slot_id)) begin
          edge_d[s][line].pair_done  = 1'b1;
          edge_d[s][line].pair_ok    = 1'b0;
          edge_d[s][line].span       = '0;
          edge_d[s][line].stamp_main = coarse_count_i;
          edge_d[s][line].stamp_ps   = '0;
        end

        // Decoded word
        if (cnt_out[line] && (cnt_slot_q[line][CNT_STAGES-1] == slot_id)) begin
          edge_d[s][line].count_done = 1'b1;
          edge_d[s][line].count      = dec_count_i[line];
          edge_d[s][line].nonmono    = dec_nonmono_i[line];
          edge_d[s][line].overrun    = dec_overrun_i[line];
        end

        // Stamp pair
        if (pair_out[line] && (pair_pipe_slot_q[line][PAIR_LAT-1] == slot_id)) begin
          edge_d[s][line].pair_done  = 1'b1;
          edge_d[s][line].stamp_main = pair_main_i[line];
          edge_d[s][line].stamp_ps   = pair_ps_i[line];
          edge_d[s][line].pair_ok    = pair_valid_i[line] && pair_ok_i[line];
        end

        // Guard errors
        if ((guard_window[line] && (window_slot_q[line] == slot_id))
            || (guard_arm[line] && (cur_slot_q == slot_id))) begin
          edge_d[s][line].guard = 1'b1;
        end
      end

      // Stale stop
      if (discard_now && (cur_slot_q == slot_id)) begin
        edge_d[s][1] = '0;
      end

      // Repetition completes or ends early
      if (complete_now && (cur_slot_q == slot_id)) begin
        slot_done_d[s] = 1'b1;
      end
      if (kill_slot && (cur_slot_q == slot_id)) begin
        slot_busy_d[s]  = 1'b0;
        slot_first_d[s] = 1'b0;
        edge_d[s]       = '0;
      end

      // Emission frees the slot
      if (slot_emit && (emit_slot_q == slot_id)) begin
        slot_busy_d[s] = 1'b0;
      end

      // New repetition
      if (rep_arm && (alloc_slot_q == slot_id)) begin
        slot_busy_d[s]  = 1'b1;
        slot_done_d[s]  = 1'b0;
        slot_first_d[s] = 1'b0;
        slot_clock_d[s] = '0;
        slot_rep_d[s]   = reps_done_q + 1'b1;
        edge_d[s]       = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q  <= '0;
      slot_done_q  <= '0;
      slot_first_q <= '0;
      slot_clock_q <= '0;
      slot_rep_q   <= '0;
      edge_q       <= '0;
      emit_slot_q  <= '0;
    end else begin
      slot_busy_q  <= slot_busy_d;
      slot_done_q  <= slot_done_d;
      slot_first_q <= slot_first_d;
      slot_clock_q <= slot_clock_d;
      slot_rep_q   <= slot_rep_d;
      edge_q       <= edge_d;
      if (slot_emit) begin
        emit_slot_q <= emit_slot_next;
      end
    end
  end

  // ==========================================================================
  // Measurement and end tokens
  // ==========================================================================
  tmu_meas_t token;

  always_comb begin
    token            = '0;
    token.mode       = job_q.mode;
    token.report     = job_q.report;
    token.hist_shift = job_q.hist_shift;
    token.tag        = job_q.tag;
    if (slot_emit) begin
      token.rep        = slot_rep_q[emit_slot_q];
      token.edge_valid = used;
      for (int line = 0; line < NUM_LINES; line++) begin
        if (used[line]) begin
          token.edges[line].count = edge_q[emit_slot_q][line].count;
          token.edges[line].nonmono = edge_q[emit_slot_q][line].nonmono;
          token.edges[line].overrun = edge_q[emit_slot_q][line].overrun;
          token.edges[line].span = edge_q[emit_slot_q][line].span;
          token.edges[line].stamp_main = edge_q[emit_slot_q][line].stamp_main;
          token.edges[line].stamp_ps = edge_q[emit_slot_q][line].stamp_ps;
          token.edges[line].pair_ok = edge_q[emit_slot_q][line].pair_ok;
          token.flags.guard = token.flags.guard | edge_q[emit_slot_q][line].guard;
          token.flags.coarse = token.flags.coarse | !edge_q[emit_slot_q][line].rise_ok;
          token.flags.range = token.flags.range | (edge_q[emit_slot_q][line].span == SPAN_MAX);
        end
      end
    end else begin
      token.end_of_job = 1'b1;
      token.rep        = reps_done_q;
      token.end_code   = end_code_q;
      token.end_edge   = end_edge_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_valid_q <= 1'b0;
      meas_q       <= '0;
    end else begin
      meas_valid_q <= slot_emit || end_emit;
      if (slot_emit || end_emit) begin
        meas_q <= token;
      end
    end
  end

  assign meas_valid_o = meas_valid_q;
  assign meas_o       = meas_q;

  // ==========================================================================
  // Line selection and calibration hand-over
  // ==========================================================================
  always_comb begin
    cal_state_d = cal_state_q;
    cal_delay_d = cal_delay_q;
    if ((state_q != JOB_IDLE) || pop || !cal_want_i) begin
      cal_state_d = CAL_OFF;
    end else begin
      unique case (cal_state_q)
        CAL_OFF: begin
          cal_state_d = CAL_SETTLE;
          cal_delay_d = DELAY_W'(SETTLE_CYCLES);
        end
        CAL_SETTLE: begin
          if (cal_delay_q == DELAY_W'(1)) begin
            cal_state_d = CAL_ON;
          end else begin
            cal_delay_d = cal_delay_q - 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  assign cal_open = (cal_state_d != CAL_OFF);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_state_q <= CAL_OFF;
      cal_delay_q <= '0;
      sel_q       <= '0;
      invert_q    <= '0;
      osc_q       <= '0;
      missed_q    <= 1'b0;
    end else begin
      cal_state_q <= cal_state_d;
      cal_delay_q <= cal_delay_d;
      osc_q       <= {NUM_LINES{cal_open}};
      missed_q    <= trigger_i && (state_q != JOB_WAIT_TRIG);
      if (pop) begin
        sel_q[0]    <= edge_channel(head_job_i.start);
        invert_q[0] <= head_job_i.start.falling;
        if (head_ratio) begin
          sel_q[1]    <= edge_channel(head_job_i.start);
          invert_q[1] <= !head_job_i.start.falling;
          sel_q[2]    <= edge_channel(head_job_i.start);
          invert_q[2] <= head_job_i.start.falling;
        end else begin
          sel_q[1]    <= edge_channel(head_job_i.stop);
          invert_q[1] <= head_job_i.stop.falling;
          sel_q[2]    <= '0;
          invert_q[2] <= 1'b0;
        end
      end else if (cal_open && (cal_state_q == CAL_OFF)) begin
        invert_q <= '0;
      end
    end
  end

  assign line_sel_o     = sel_q;
  assign line_invert_o  = invert_q;
  assign line_osc_o     = osc_q;
  assign line_clear_o   = line_clear;
  assign pop_o          = pop;
  assign busy_o         = (state_q != JOB_IDLE);
  assign wait_trig_o    = (state_q == JOB_WAIT_TRIG);
  assign missed_trig_o  = missed_q;
  assign cal_grant_o    = (cal_state_q == CAL_ON) && cal_want_i && !pop;
  assign job_boundary_o = (state_q == JOB_IDLE) && !pop;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [REPS_W-1:0] last_rep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_rep_q <= '0;
    end else if (meas_valid_q) begin
      last_rep_q <= meas_q.end_of_job ? '0 : meas_q.rep;
    end
  end

`endif

  `TMU_ASSERT(a_credit_range, credit_q <= CREDIT_W'(ASM_SLOTS), clk_i, rst_ni)
  `TMU_ASSERT(a_credit_not_negative, credit_take |-> (credit_q != '0), clk_i, rst_ni)
  `TMU_ASSERT(a_credit_no_overflow,
              credit_return_i |-> (credit_q != CREDIT_W'(ASM_SLOTS)) || credit_take, clk_i, rst_ni)
  `TMU_ASSERT(a_bank_range, bank_q <= BANK_W'(STATS_BANKS), clk_i, rst_ni)
  `TMU_ASSERT(a_bank_no_overflow, bank_release_i |-> (bank_q != BANK_W'(STATS_BANKS)) || pop,
              clk_i, rst_ni)
  `TMU_ASSERT(a_release_order, together && line_release[1] |-> line_open[0] || captured_cur[0],
              clk_i, rst_ni)
  `TMU_ASSERT(a_arm_free_slot, rep_arm |-> !slot_busy_q[alloc_slot_q], clk_i, rst_ni)
  `TMU_ASSERT(a_capture_in_rep, |capture |-> rep_active_q, clk_i, rst_ni)
  `TMU_ASSERT(a_match_single, |(capture & match_pend_q) == 1'b0, clk_i, rst_ni)
  `TMU_ASSERT(a_pair_expected, |(pair_out & ~pair_valid_i) == 1'b0, clk_i, rst_ni)
  `TMU_ASSERT(a_rep_order, meas_valid_q && !meas_q.end_of_job |-> meas_q.rep == last_rep_q + 1'b1,
              clk_i, rst_ni)
  `TMU_ASSERT(a_grant_idle, cal_grant_o |-> (state_q == JOB_IDLE) && (&osc_q) && (line_clear == '0),
              clk_i, rst_ni)
  `TMU_ASSERT(a_lines_clear_in_job, (state_q != JOB_IDLE) |-> (osc_q == '0), clk_i, rst_ni)
  `TMU_ASSERT(a_end_after_slots, end_emit |-> (slot_busy_q == '0), clk_i, rst_ni)
  `TMU_COVER(c_stale_stop, discard_now, clk_i, rst_ni)
  `TMU_COVER(c_credit_stall, (state_q == JOB_RUN) && arm_pend_q && (credit_q == '0), clk_i, rst_ni)
  `TMU_COVER(c_missing_edge, expire_edge, clk_i, rst_ni)
  `TMU_COVER(c_missing_trigger, expire_trig, clk_i, rst_ni)
  `TMU_COVER(c_guard, |(guard_window | guard_arm), clk_i, rst_ni)
  `TMU_COVER(c_stale_stop_start, discard_now && capture[0], clk_i, rst_ni)
  `TMU_COVER(c_bank_wait, head_valid_i && (state_q == JOB_IDLE) && (bank_q == '0), clk_i, rst_ni)
  `TMU_COVER(c_cal_trigger_wait, cal_want_i && (state_q == JOB_WAIT_TRIG), clk_i, rst_ni)
  `TMU_COVER(c_reset_in_rep, !rst_ni && $past(rst_ni) && $past(rep_active_q), clk_i, 1'b1)
  `TMU_ASSERT_INIT(a_trig_to_arm, TRIG_TO_ARM >= 2)
  `TMU_ASSERT_INIT(a_pair_lat, PAIR_LAT >= 2)
  `TMU_ASSERT_INIT(a_dec_lat, DEC_LAT >= 2)
  `TMU_ASSERT_INIT(a_coarse_w, COARSE_W <= STAMP_W)

  `TMU_COVER(c_done_rise, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_RISE), clk_i, rst_ni)
  `TMU_COVER(c_done_fall, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_FALL), clk_i, rst_ni)
  `TMU_COVER(c_done_prop, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_PROP), clk_i, rst_ni)
  `TMU_COVER(c_done_width, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_WIDTH), clk_i, rst_ni)
  `TMU_COVER(c_done_period, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_PERIOD), clk_i, rst_ni)
  `TMU_COVER(c_done_duty, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_DUTY), clk_i, rst_ni)
  `TMU_COVER(c_done_freq, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_FREQ), clk_i, rst_ni)
  `TMU_COVER(c_ordinal_start, capture[0] && (ordinal[0] > ORD_W'(1)), clk_i, rst_ni)
  `TMU_COVER(c_ordinal_stop, capture[1] && (ordinal[1] > ORD_W'(1)), clk_i, rst_ni)
  `TMU_COVER(c_end_done, end_emit && (end_code_q == ERR_NONE), clk_i, rst_ni)
  `TMU_COVER(c_end_aborted, end_emit && (end_code_q == ERR_ABORTED), clk_i, rst_ni)
  `TMU_COVER(c_done_reps_max, end_emit && (end_code_q == ERR_NONE) && (job_q.reps == '1), clk_i, rst_ni)

endmodule
