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
  localparam int unsigned STATS_BANKS = 2;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned CREDIT_W = $clog2(ASM_SLOTS + 1);
  localparam int unsigned DELAY_W = 3;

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

  // ==========================================================================
  // Registers
  // ==========================================================================
  job_state_e                              state_q;
  job_state_e                              state_d;
  tmu_job_t                                job_q;
  logic       [   DELAY_W-1:0]             delay_q;
  logic       [   DELAY_W-1:0]             delay_d;
  logic       [ TIMEOUT_W-1:0]             timer_q;
  logic       [ TIMEOUT_W-1:0]             timer_d;
  logic                                    timer_run_q;
  logic                                    timer_run_d;
  logic       [    REPS_W-1:0]             reps_done_q;
  logic       [    REPS_W-1:0]             reps_done_d;
  logic                                    arm_pend_q;
  logic                                    arm_pend_d;
  logic                                    rep_active_q;
  logic                                    rep_active_d;
  logic                                    lead_run_q;
  logic                                    lead_run_d;
  logic       [    LEAD_W-1:0]             lead_left_q;
  logic       [    LEAD_W-1:0]             lead_left_d;
  tmu_err_e                                end_code_q;
  tmu_err_e                                end_code_d;
  logic       [LINE_IDX_W-1:0]             end_edge_q;
  logic       [LINE_IDX_W-1:0]             end_edge_d;
  logic                                    end_credit_q;
  logic                                    end_credit_d;
  logic                                    guard_q;
  logic                                    guard_d;
  logic                                    retry_pend_q;
  logic       [    REPS_W-1:0]             retries_q;
  logic       [    REPS_W-1:0]             retries_d;
  logic       [  CREDIT_W-1:0]             credit_q;
  logic       [    BANK_W-1:0]             bank_q;
  logic       [    SLOT_W-1:0]             cur_slot_q;
  logic       [    SLOT_W-1:0]             cur_slot_d;
  logic       [    SLOT_W-1:0]             alloc_slot_q;
  logic       [    SLOT_W-1:0]             alloc_slot_d;
  cal_state_e                              cal_state_q;
  cal_state_e                              cal_state_d;
  logic       [   DELAY_W-1:0]             cal_delay_q;
  logic       [   DELAY_W-1:0]             cal_delay_d;
  logic                                    missed_q;
  logic       [ NUM_LINES-1:0][CHAN_W-1:0] sel_q;
  logic       [ NUM_LINES-1:0]             invert_q;
  logic       [ NUM_LINES-1:0]             osc_q;

  // ==========================================================================
  // Job configuration
  // ==========================================================================
  logic                                    together;
  logic                                    ratio;
  logic       [ NUM_LINES-1:0]             used;
  logic       [ NUM_LINES-1:0]             chained;
  logic       [ NUM_LINES-1:0]             same_source;
  logic       [ NUM_LINES-1:0][ ORD_W-1:0] ordinal;
  logic                                    head_ratio;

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
  // Only line 0 gates a release, and only the checks read the releases
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LINES-1:0] line_open;
  logic [NUM_LINES-1:0] line_release;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_LINES-1:0] capture;
  logic [NUM_LINES-1:0] guard_window;
  logic [NUM_LINES-1:0] guard_arm;
  logic [NUM_LINES-1:0] window_open;
  logic                 cal_open;
  logic                 line_kill;
  logic [NUM_LINES-1:0] slot_rise_mask;
  logic [NUM_LINES-1:0] arm_rise_mask;
  logic [NUM_LINES-1:0] rise_mask;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    tmu_line_ctrl u_line_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cal_open_i    (cal_open),
      .kill_i        (line_kill),
      .arm_i         (line_arm[line]),
      .chained_i     (chained[line]),
      .same_source_i (same_source[line]),
      .ordinal_i     (ordinal[line]),
      .permit_i      (line_permit[line]),
      .level_i       (level_i[line]),
      .rise_i        (rise_i[line]),
      .rise_mask_i   (rise_mask[line]),
      .anyset_i      (dec_anyset_i[line]),
      .clear_o       (line_clear[line]),
      .open_o        (line_open[line]),
      .release_o     (line_release[line]),
      .capture_o     (capture[line]),
      .guard_window_o(guard_window[line]),
      .guard_arm_o   (guard_arm[line]),
      .window_open_o (window_open[line])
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
  logic                  end_now;
  logic                  guard_seen;
  logic                  retry_now;
  logic                  retry_arm;
  logic                  rep_arm;
  logic                  trigger_take;
  logic                  end_emit;
  logic                  slots_idle;
  logic                  pop;
  logic [LINE_IDX_W-1:0] missing_line;

  assign guard_seen = |(guard_window | guard_arm);
  assign discard_now = together && rep_active_q && lead_run_q && (lead_left_q == '0) && !guard_q;
  assign captured_all = (captured_cur | capture) & ~{1'b0, discard_now, 1'b0};

  // A line that raises a settling or arm-cycle guard has not captured yet, so
  // only the release windows are checked here. That keeps the arm path, which
  // depends on the end of the job, out of the completion.
  assign complete_now = rep_active_q && (&(captured_all | ~used)) && !discard_now && !guard_q
                      && !(|guard_window) && !(|window_open);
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

  // Guard retry, discard in the cycle after the guard and arm in the next
  assign guard_d = rep_active_q && guard_seen && !guard_q && !end_now;
  assign retry_now = rep_active_q && guard_q && !end_now;
  assign retry_arm = retry_pend_q && !end_now;
  assign line_kill = end_now || retry_now;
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
  assign line_arm[0] = rep_arm || retry_arm;
  assign line_arm[1] = !end_now && ((together && (rep_arm || discard_now))
                                    || (together && retry_pend_q)
                                    || (!together && capture[0] && !guard_q));
  assign line_arm[2] = !end_now && ratio && capture[1] && !guard_q;

  // A rise seen in the cycle after a capture belongs to that capture. A line
  // armed directly in that cycle on the capturing line's source skips it,
  // because its own synchronizer can show that rise a cycle later.
  logic [NUM_LINES-1:0] capture_q;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_arm_mask
    logic [NUM_LINES-1:0] shared;

    for (genvar other = 0; other < NUM_LINES; other++) begin : g_shared
      assign shared[other] = (sel_q[other] == sel_q[line]) && (invert_q[other] == invert_q[line]);
    end

    assign arm_rise_mask[line] = line_arm[line] && !chained[line] && |(capture_q & shared);
  end

  assign rise_mask = slot_rise_mask | arm_rise_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
    end else begin
      capture_q <= capture;
    end
  end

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
    retries_d    = retries_q;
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

    // Discarded attempt, the summary count saturates
    if (retry_now) begin
      lead_run_d = 1'b0;
      if (retries_q != '1) begin
        retries_d = retries_q + 1'b1;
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
          retries_d    = '0;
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
      guard_q      <= 1'b0;
      retry_pend_q <= 1'b0;
      retries_q    <= '0;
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
      guard_q      <= guard_d;
      retry_pend_q <= retry_now;
      retries_q    <= retries_d;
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
  // Repetition slots
  // ==========================================================================
  tmu_edge_slots #(
    .COARSE_W (COARSE_W),
    .NUM_SLOTS(NUM_SLOTS),
    .SLOT_W   (SLOT_W)
  ) u_slots (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .mode_i         (job_q.mode),
    .report_i       (job_q.report),
    .hist_shift_i   (job_q.hist_shift),
    .tag_i          (job_q.tag),
    .used_i         (used),
    .reps_done_i    (reps_done_q),
    .end_code_i     (end_code_q),
    .end_edge_i     (end_edge_q),
    .retries_i      (retries_q),
    .cur_slot_i     (cur_slot_q),
    .alloc_slot_i   (alloc_slot_q),
    .rep_arm_i      (rep_arm),
    .complete_i     (complete_now),
    .kill_i         (kill_slot),
    .retry_i        (retry_now),
    .stale_discard_i(discard_now),
    .end_emit_i     (end_emit),
    .capture_i      (capture),
    .rise_i         (rise_i),
    .dec_count_i    (dec_count_i),
    .dec_nonmono_i  (dec_nonmono_i),
    .dec_overrun_i  (dec_overrun_i),
    .coarse_count_i (coarse_count_i),
    .pair_valid_i   (pair_valid_i),
    .pair_main_i    (pair_main_i),
    .pair_ps_i      (pair_ps_i),
    .pair_ok_i      (pair_ok_i),
    .captured_o     (captured_cur),
    .rise_mask_o    (slot_rise_mask),
    .idle_o         (slots_idle),
    .meas_valid_o   (meas_valid_o),
    .meas_o         (meas_o)
  );

  assign end_emit = (state_q == JOB_DRAIN) && slots_idle && (end_credit_q || (credit_q != '0));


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
  `TMU_ASSERT(a_credit_range, credit_q <= CREDIT_W'(ASM_SLOTS), clk_i, rst_ni)
  `TMU_ASSERT(a_credit_not_negative, credit_take |-> (credit_q != '0), clk_i, rst_ni)
  `TMU_ASSERT(a_credit_no_overflow,
              credit_return_i |-> (credit_q != CREDIT_W'(ASM_SLOTS)) || credit_take, clk_i, rst_ni)
  `TMU_ASSERT(a_bank_range, bank_q <= BANK_W'(STATS_BANKS), clk_i, rst_ni)
  `TMU_ASSERT(a_bank_no_overflow, bank_release_i |-> (bank_q != BANK_W'(STATS_BANKS)) || pop,
              clk_i, rst_ni)
  `TMU_ASSERT(a_release_order, together && line_release[1] |-> line_open[0] || captured_cur[0],
              clk_i, rst_ni)
  `TMU_ASSERT(a_capture_in_rep, |capture |-> rep_active_q, clk_i, rst_ni)
  `TMU_ASSERT(a_retry_no_credit, retry_now || retry_arm |-> !credit_take, clk_i, rst_ni)
  `TMU_ASSERT(a_retry_same_rep, retry_now |=> (reps_done_q == $past(reps_done_q)) && rep_active_q,
              clk_i, rst_ni)
  `TMU_ASSERT(a_retry_arm_no_capture, retry_pend_q |-> (capture == '0), clk_i, rst_ni)
  `TMU_ASSERT(a_retry_in_rep, guard_q || retry_pend_q |-> rep_active_q && (state_q == JOB_RUN),
              clk_i, rst_ni)
  `TMU_ASSERT(a_guard_arm_uncaptured, |guard_arm |-> !(&(captured_all | ~used)), clk_i, rst_ni)
  `TMU_ASSERT(a_grant_idle, cal_grant_o |-> (state_q == JOB_IDLE) && (&osc_q) && (line_clear == '0),
              clk_i, rst_ni)
  `TMU_ASSERT(a_lines_clear_in_job, (state_q != JOB_IDLE) |-> (osc_q == '0), clk_i, rst_ni)
  `TMU_COVER(c_stale_stop, discard_now, clk_i, rst_ni)
  `TMU_COVER(c_credit_stall, (state_q == JOB_RUN) && arm_pend_q && (credit_q == '0), clk_i, rst_ni)
  `TMU_COVER(c_missing_edge, expire_edge, clk_i, rst_ni)
  `TMU_COVER(c_missing_trigger, expire_trig, clk_i, rst_ni)
  `TMU_COVER(c_guard, |(guard_window | guard_arm), clk_i, rst_ni)
  `TMU_COVER(c_retry, retry_arm, clk_i, rst_ni)
  `TMU_COVER(c_retry_expire, retry_pend_q && expire_edge, clk_i, rst_ni)
  `TMU_COVER(c_retry_abort, (guard_q || retry_pend_q) && abort_eff, clk_i, rst_ni)
  `TMU_COVER(c_retry_credit_stall, retry_arm && (credit_q == '0), clk_i, rst_ni)
  `TMU_COVER(c_stale_stop_start, discard_now && capture[0], clk_i, rst_ni)
  `TMU_COVER(c_bank_wait, head_valid_i && (state_q == JOB_IDLE) && (bank_q == '0), clk_i, rst_ni)
  `TMU_COVER(c_cal_trigger_wait, cal_want_i && (state_q == JOB_WAIT_TRIG), clk_i, rst_ni)
  `TMU_COVER(c_reset_in_rep, !rst_ni && $past(rst_ni) && $past(rep_active_q), clk_i, 1'b1)
  `TMU_ASSERT_INIT(a_trig_to_arm, TRIG_TO_ARM >= 2)

  `TMU_COVER(c_done_rise, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_RISE), clk_i,
             rst_ni)
  `TMU_COVER(c_done_fall, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_FALL), clk_i,
             rst_ni)
  `TMU_COVER(c_done_prop, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_PROP), clk_i,
             rst_ni)
  `TMU_COVER(c_done_width, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_WIDTH),
             clk_i, rst_ni)
  `TMU_COVER(c_done_period, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_PERIOD),
             clk_i, rst_ni)
  `TMU_COVER(c_done_duty, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_DUTY), clk_i,
             rst_ni)
  `TMU_COVER(c_done_freq, end_emit && (end_code_q == ERR_NONE) && (job_q.mode == MODE_FREQ), clk_i,
             rst_ni)
  `TMU_COVER(c_ordinal_start, capture[0] && (ordinal[0] > ORD_W'(1)), clk_i, rst_ni)
  `TMU_COVER(c_ordinal_stop, capture[1] && (ordinal[1] > ORD_W'(1)), clk_i, rst_ni)
  `TMU_COVER(c_end_done, end_emit && (end_code_q == ERR_NONE), clk_i, rst_ni)
  `TMU_COVER(c_end_aborted, end_emit && (end_code_q == ERR_ABORTED), clk_i, rst_ni)
  `TMU_COVER(c_done_reps_max, end_emit && (end_code_q == ERR_NONE) && (job_q.reps == '1), clk_i,
             rst_ni)

endmodule
