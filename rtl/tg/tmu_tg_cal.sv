// ============================================================================
// tmu_tg_cal.sv : deskew calibration engine and reference channel
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_cal
  import tmu_tg_pkg::*;
(
  input logic                      clk_i,
  input logic                      rst_ni,
  input tg_state_e                 state_i,
  input logic        [CYCLE_W-1:0] now_i,
  input logic                      cal_start_i,
  input logic                      abort_i,
  input tg_cal_cfg_t               cal_cfg_i,
  input tg_issue_t                 issue_i,

  // Vector source and pin controls
  output tg_cal_vector_t                             cal_vector_o,
  output tg_cal_ctrl_t                               cal_ctrl_o,
  output logic           [TG_PINS-1:0][OFFSET_W-1:0] cal_time_o,
  output logic           [TG_PINS-1:0]               cal_active_o,

  // Samples and results
  input  tg_sample_t    [TG_PINS-1:0]               sample_i,
  output tg_deskew_wr_t [TG_PINS-1:0]               deskew_wr_o,
  output cal_status_e   [TG_PINS-1:0][TG_CHANS-1:0] cal_status_o,
  output tg_error_t     [TG_PINS-1:0]               cal_err_o,

  // Reference channel and fixture
  output tg_event_t ref_event_o,
  output fixture_e  fixture_o
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned WINDOW        = 2 * CAL_HALF_WIN;
  localparam int unsigned WINDOW_W      = $clog2(WINDOW + 1);
  localparam int unsigned DESKEW_WIDE_W = WINDOW_W + 1;
  localparam int unsigned STEP_IDX_W    = $clog2(CAL_STEPS);
  localparam int unsigned DRAIN_W       = $clog2(RETURN_LAT + 1);
  localparam int unsigned TIME_W        = CYCLE_W + STEP_W;
  localparam int unsigned SAMPLES_MIN   = 16;
  localparam int unsigned DECIDE_LEAD   = 4;

  localparam logic [WINDOW_W-1:0]             WINDOW_LO  = '0;
  localparam logic [WINDOW_W-1:0]             WINDOW_HI  = WINDOW_W'(WINDOW);
  localparam logic signed [DESKEW_WIDE_W-1:0] HALF_WIN   = DESKEW_WIDE_W'(CAL_HALF_WIN);
  localparam logic signed [DESKEW_WIDE_W-1:0] DESKEW_LOW = DESKEW_WIDE_W'(DESKEW_MIN);
  localparam logic signed [DESKEW_WIDE_W-1:0] DESKEW_TOP = DESKEW_WIDE_W'(DESKEW_MAX);
  localparam logic [STEP_IDX_W-1:0]           STEP_FIRST = '0;
  localparam logic [STEP_IDX_W-1:0]           STEP_LAST  = STEP_IDX_W'(CAL_STEPS - 1);
  localparam logic [OFFSET_W-1:0]             BASE_SHIFT = OFFSET_W'(CAL_HALF_WIN);
  localparam logic [T0_W-1:0]                 ROUND_HALF = T0_W'(1) << (FRAC_W - STEP_W - 1);
  // verilog_format: on

  typedef enum logic [1:0] {
    ENGINE_IDLE  = 2'd0,
    ENGINE_ISSUE = 2'd1,
    ENGINE_TAIL  = 2'd2
  } engine_state_e;

  function automatic logic is_compare_phase(cal_phase_e phase);
    return (phase == PH_C0) || (phase == PH_C1);
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================
  engine_state_e                    engine_q;
  engine_state_e                    engine_d;

  // settings held for the whole calibration
  logic          [CAL_PERIOD_W-1:0] period_q;
  logic          [CAL_PERIOD_W-1:0] decide_at_q;
  logic          [CAL_PERIOD_W-1:0] switch_at_q;
  logic          [ CAL_COUNT_W-1:0] sample_count_q;
  logic          [ CAL_COUNT_W-1:0] half_count_q;
  logic          [ CAL_COUNT_W-1:0] last_index_q;
  logic          [    OFFSET_W-1:0] compare_base_q;
  logic          [    OFFSET_W-1:0] drive_base_q;
  logic          [    OFFSET_W-1:0] nom_drive_q;
  logic          [    OFFSET_W-1:0] nom_compare_q;
  logic                             ref_enable_q;

  // position of the next vector
  cal_phase_e                       phase_q;
  cal_phase_e                       phase_next;
  logic          [  STEP_IDX_W-1:0] step_q;
  logic          [ CAL_COUNT_W-1:0] vector_q;

  // step that waits for its decision
  cal_phase_e                       decide_phase_q;
  logic          [  STEP_IDX_W-1:0] decide_step_q;
  logic                             timer_q;
  logic          [CAL_PERIOD_W-1:0] elapsed_q;
  logic                             update_q;

  // fixture
  fixture_e                         fixture_q;
  fixture_e                         fixture_d;
  logic                             draining_q;
  logic          [     DRAIN_W-1:0] drain_q;

  logic                             cal_issue;
  logic                             step_end;
  logic                             final_vector;
  logic                             decide;
  logic                             cal_end;
  logic                             loopback_due;
  logic                             drain_end;
  logic                             status_clear;
  logic          [    OFFSET_W-1:0] phase_base;

  logic          [     TG_PINS-1:0] c0_written;
  logic          [     TG_PINS-1:0] sample_valid;
  logic          [     TG_PINS-1:0] range_report;

  // ==========================================================================
  // Settings
  // ==========================================================================
  logic          [ CAL_COUNT_W-1:0] start_samples;

  assign start_samples = CAL_COUNT_W'(SAMPLES_MIN) << cal_cfg_i.samples;

  // The registers can be rewritten while calibrating, so every value the
  // engine uses is taken once at the start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q       <= CAL_PERIOD_RESET;
      decide_at_q    <= '0;
      switch_at_q    <= '0;
      sample_count_q <= '0;
      half_count_q   <= '0;
      last_index_q   <= '0;
      compare_base_q <= '0;
      drive_base_q   <= '0;
      nom_drive_q    <= '0;
      nom_compare_q  <= '0;
      ref_enable_q   <= 1'b0;
    end else if (cal_start_i) begin
      period_q       <= cal_cfg_i.period;
      decide_at_q    <= cal_cfg_i.period - CAL_PERIOD_W'(DECIDE_LEAD);
      switch_at_q    <= cal_cfg_i.period - 1'b1;
      sample_count_q <= start_samples;
      half_count_q   <= start_samples >> 1;
      last_index_q   <= start_samples + CAL_COUNT_W'(CAL_GAP - 1);
      compare_base_q <= cal_cfg_i.nom_compare - BASE_SHIFT;
      drive_base_q   <= cal_cfg_i.nom_drive - BASE_SHIFT;
      nom_drive_q    <= cal_cfg_i.nom_drive;
      nom_compare_q  <= cal_cfg_i.nom_compare;
      ref_enable_q   <= cal_cfg_i.ref_enable;
    end
  end

  // ==========================================================================
  // Engine state
  // ==========================================================================
  assign cal_issue    = issue_i.valid && issue_i.cal && (engine_q == ENGINE_ISSUE);
  assign final_vector = (phase_q == PH_E3) && (step_q == STEP_LAST) && (vector_q == last_index_q);
  assign step_end     = cal_issue && (vector_q == last_index_q);

  always_comb begin
    engine_d = engine_q;
    if (abort_i) begin
      engine_d = ENGINE_IDLE;
    end else if (cal_start_i) begin
      engine_d = ENGINE_ISSUE;
    end else if (state_i == ST_IDLE) begin
      engine_d = ENGINE_IDLE;
    end else begin
      unique case (engine_q)
        ENGINE_ISSUE: begin
          if (step_end && final_vector) begin
            engine_d = ENGINE_TAIL;
          end
        end
        ENGINE_TAIL: begin
          if (cal_end) begin
            engine_d = ENGINE_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q <= ENGINE_IDLE;
    end else begin
      engine_q <= engine_d;
    end
  end

  // ==========================================================================
  // Vector position
  // ==========================================================================
  always_comb begin
    unique case (phase_q)
      PH_C0:   phase_next = PH_C1;
      PH_C1:   phase_next = PH_E0;
      PH_E0:   phase_next = PH_E1;
      PH_E1:   phase_next = PH_E2;
      default: phase_next = PH_E3;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= PH_C0;
      step_q   <= STEP_FIRST;
      vector_q <= '0;
    end else if (cal_start_i) begin
      phase_q  <= PH_C0;
      step_q   <= STEP_FIRST;
      vector_q <= '0;
    end else if (cal_issue && !final_vector) begin
      if (step_end) begin
        vector_q <= '0;
        if (step_q == STEP_LAST) begin
          step_q  <= STEP_FIRST;
          phase_q <= phase_next;
        end else begin
          step_q <= step_q + 1'b1;
        end
      end else begin
        vector_q <= vector_q + 1'b1;
      end
    end
  end

  // The start cycle shows the first vector directly, because the position is
  // only reset at its end.
  always_comb begin
    if (cal_start_i) begin
      cal_vector_o.sample = 1'b1;
      cal_vector_o.last   = 1'b0;
    end else begin
      cal_vector_o.sample = (vector_q < sample_count_q);
      cal_vector_o.last   = final_vector;
    end
  end

  assign cal_ctrl_o.phase     = phase_q;
  assign cal_ctrl_o.nom_drive = nom_drive_q;
  assign phase_base           = is_compare_phase(phase_q) ? compare_base_q : drive_base_q;

  // ==========================================================================
  // Step timer
  // ==========================================================================
  // The timer runs from the issue of the second gap vector (cycle g) and
  // places the decision, the fixture switch to loopback and the end of the
  // calibration at fixed distances from g.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q        <= 1'b0;
      elapsed_q      <= '0;
      decide_phase_q <= PH_C0;
      decide_step_q  <= STEP_FIRST;
    end else if (abort_i || cal_start_i) begin
      timer_q   <= 1'b0;
      elapsed_q <= '0;
    end else if (step_end) begin
      timer_q        <= 1'b1;
      elapsed_q      <= CAL_PERIOD_W'(1);
      decide_phase_q <= phase_q;
      decide_step_q  <= step_q;
    end else if (timer_q) begin
      elapsed_q <= elapsed_q + 1'b1;
      if (elapsed_q == period_q) begin
        timer_q <= 1'b0;
      end
    end
  end

  assign decide = timer_q && (elapsed_q == decide_at_q) && (engine_q != ENGINE_IDLE) && !abort_i;
  assign cal_end = timer_q && (elapsed_q == period_q) && (engine_q == ENGINE_TAIL);
  assign loopback_due = timer_q && (elapsed_q == switch_at_q) && (engine_q == ENGINE_ISSUE)
                     && (phase_q == PH_E0) && (step_q == STEP_FIRST) && (vector_q == '0);

  // Search times follow one cycle after the decision
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= 1'b0;
    end else begin
      update_q <= decide && (engine_q == ENGINE_ISSUE);
    end
  end

  // ==========================================================================
  // Per-pin search
  // ==========================================================================
  // Status reads as cleared from the first CAL_ARMED cycle on, and the held
  // status is cleared in every CAL_ARMED cycle.
  assign status_clear = (state_i == ST_CAL_ARMED);

  for (genvar pin = 0; pin < TG_PINS; pin++) begin : g_pin
    logic        [  CAL_COUNT_W-1:0] count_q;
    logic        [     WINDOW_W-1:0] lo_q;
    logic        [     WINDOW_W-1:0] hi_q;
    logic        [     WINDOW_W-1:0] mid_q;
    logic        [     WINDOW_W-1:0] mid_next;
    logic                            searching_q;
    logic        [     OFFSET_W-1:0] time_q;
    cal_status_e [     TG_CHANS-1:0] status_q;
    tg_error_t                       error_q;

    logic                            seen;
    logic        [     WINDOW_W-1:0] lo_next;
    logic        [     WINDOW_W-1:0] hi_next;
    logic signed [DESKEW_WIDE_W-1:0] deskew_wide;
    logic                            found;
    logic                            in_range;
    logic                            outcome_valid;
    cal_status_e                     outcome;

    // Sample count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (cal_start_i || decide) begin
        count_q <= '0;
      end else if (searching_q && (engine_q != ENGINE_IDLE) && sample_i[pin].valid
                   && sample_i[pin].high) begin
        count_q <= count_q + 1'b1;
      end
    end

    // Decision
    always_comb begin
      seen    = (decide_phase_q == PH_E3) ? (count_q <= half_count_q) : (count_q >= half_count_q);
      hi_next = seen ? mid_q : hi_q;
      lo_next = seen ? lo_q : mid_q;

      if (is_compare_phase(decide_phase_q)) begin
        deskew_wide = $signed({1'b0, hi_next}) - HALF_WIN;
      end else begin
        deskew_wide = HALF_WIN - $signed({1'b0, hi_next});
      end
      found         = (hi_next != WINDOW_HI);
      in_range      = (deskew_wide >= DESKEW_LOW) && (deskew_wide <= DESKEW_TOP);

      outcome_valid = 1'b0;
      outcome       = CAL_NOT_RUN;
      if (decide && searching_q) begin
        if (decide_step_q == STEP_FIRST) begin
          outcome_valid = seen;
          outcome       = CAL_NOT_FOUND;
        end else if (decide_step_q == STEP_LAST) begin
          outcome_valid = 1'b1;
          if (!found) begin
            outcome = CAL_NOT_FOUND;
          end else if (!in_range) begin
            outcome = CAL_RANGE;
          end else begin
            outcome = CAL_WRITTEN;
          end
        end
      end
    end

    // Bounds
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lo_q        <= WINDOW_LO;
        hi_q        <= WINDOW_HI;
        searching_q <= 1'b0;
      end else if (cal_start_i) begin
        lo_q        <= WINDOW_LO;
        hi_q        <= WINDOW_HI;
        searching_q <= 1'b1;
      end else if (decide) begin
        if (decide_step_q == STEP_LAST) begin
          lo_q        <= WINDOW_LO;
          hi_q        <= WINDOW_HI;
          searching_q <= is_compare_phase(phase_q) || c0_written[pin];
        end else if (searching_q) begin
          if (decide_step_q == STEP_FIRST) begin
            searching_q <= !seen;
          end else begin
            lo_q <= lo_next;
            hi_q <= hi_next;
          end
        end
      end
    end

    // Search time
    assign mid_next = WINDOW_W'(({1'b0, lo_q} + {1'b0, hi_q}) >> 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mid_q  <= '0;
        time_q <= '0;
      end else if (cal_start_i) begin
        mid_q  <= '0;
        time_q <= cal_cfg_i.nom_compare - BASE_SHIFT;
      end else if (update_q) begin
        if (step_q == STEP_FIRST) begin
          mid_q  <= '0;
          time_q <= phase_base;
        end else if (searching_q) begin
          mid_q  <= mid_next;
          time_q <= phase_base + OFFSET_W'(mid_next);
        end
      end
    end

    // Status and error report
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q <= {TG_CHANS{CAL_NOT_RUN}};
      end else if (status_clear) begin
        status_q <= {TG_CHANS{CAL_NOT_RUN}};
      end else if (outcome_valid) begin
        status_q[decide_phase_q] <= outcome;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        error_q <= '0;
      end else begin
        error_q.valid  <= outcome_valid && (outcome != CAL_WRITTEN);
        error_q.code   <= (outcome == CAL_RANGE) ? ERR_CAL_RANGE : ERR_CAL_NOT_FOUND;
        error_q.cause  <= '0;
        error_q.pin    <= PIN_W'(pin);
        error_q.chan   <= CHAN_W'(decide_phase_q);
        error_q.vector <= '0;
      end
    end

    assign c0_written[pin]   = (status_q[CH_C0] == CAL_WRITTEN);
    assign sample_valid[pin] = sample_i[pin].valid;
    assign range_report[pin] = error_q.valid && (error_q.code == ERR_CAL_RANGE);
    assign cal_status_o[pin] = status_clear ? {TG_CHANS{CAL_NOT_RUN}} : status_q;
    assign cal_err_o[pin]    = error_q;
    assign cal_time_o[pin]   = time_q;
    assign cal_active_o[pin] = is_compare_phase(phase_q) || c0_written[pin];

    // Fields are zero without a write, so the slice can merge both sources
    always_comb begin
      deskew_wr_o[pin] = '0;
      if (outcome_valid && (outcome == CAL_WRITTEN)) begin
        deskew_wr_o[pin].valid = 1'b1;
        deskew_wr_o[pin].chan  = CHAN_W'(decide_phase_q);
        deskew_wr_o[pin].value = deskew_wide[DESKEW_W-1:0];
      end
    end

`ifndef SYNTHESIS
    logic [TG_CHANS-1:0] written_q;
    logic [WINDOW_W-1:0] bound_gap;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= '0;
      end else if (cal_start_i) begin
        written_q <= '0;
      end else if (deskew_wr_o[pin].valid) begin
        written_q[decide_phase_q] <= 1'b1;
      end
    end

    assign bound_gap = hi_q - lo_q;

    `TMU_ASSERT(a_bounds_order, lo_q < hi_q, clk_i, rst_ni)
    `TMU_ASSERT(a_bounds_power, $onehot(bound_gap), clk_i, rst_ni)
    `TMU_ASSERT(a_count_within, count_q <= sample_count_q, clk_i, rst_ni)
    `TMU_ASSERT(a_one_write_per_phase, deskew_wr_o[pin].valid |-> !written_q[decide_phase_q], clk_i,
                rst_ni)
    `TMU_ASSERT(a_drive_needs_c0,
                outcome_valid && !is_compare_phase(decide_phase_q) |-> c0_written[pin], clk_i,
                rst_ni)
`endif

    // Outcome of each phase
    `TMU_COVER(c_c0_written, outcome_valid && (outcome == CAL_WRITTEN) && (decide_phase_q == PH_C0),
               clk_i, rst_ni)
    `TMU_COVER(c_c0_not_found,
               outcome_valid && (outcome == CAL_NOT_FOUND) && (decide_phase_q == PH_C0), clk_i,
               rst_ni)
    `TMU_COVER(c_c0_range, outcome_valid && (outcome == CAL_RANGE) && (decide_phase_q == PH_C0),
               clk_i, rst_ni)
    `TMU_COVER(c_c1_written, outcome_valid && (outcome == CAL_WRITTEN) && (decide_phase_q == PH_C1),
               clk_i, rst_ni)
    `TMU_COVER(c_c1_not_found,
               outcome_valid && (outcome == CAL_NOT_FOUND) && (decide_phase_q == PH_C1), clk_i,
               rst_ni)
    `TMU_COVER(c_c1_range, outcome_valid && (outcome == CAL_RANGE) && (decide_phase_q == PH_C1),
               clk_i, rst_ni)
    `TMU_COVER(c_e0_written, outcome_valid && (outcome == CAL_WRITTEN) && (decide_phase_q == PH_E0),
               clk_i, rst_ni)
    `TMU_COVER(c_e0_not_found,
               outcome_valid && (outcome == CAL_NOT_FOUND) && (decide_phase_q == PH_E0), clk_i,
               rst_ni)
    `TMU_COVER(c_e0_range, outcome_valid && (outcome == CAL_RANGE) && (decide_phase_q == PH_E0),
               clk_i, rst_ni)
    `TMU_COVER(c_e1_written, outcome_valid && (outcome == CAL_WRITTEN) && (decide_phase_q == PH_E1),
               clk_i, rst_ni)
    `TMU_COVER(c_e1_not_found,
               outcome_valid && (outcome == CAL_NOT_FOUND) && (decide_phase_q == PH_E1), clk_i,
               rst_ni)
    `TMU_COVER(c_e1_range, outcome_valid && (outcome == CAL_RANGE) && (decide_phase_q == PH_E1),
               clk_i, rst_ni)
    `TMU_COVER(c_e2_written, outcome_valid && (outcome == CAL_WRITTEN) && (decide_phase_q == PH_E2),
               clk_i, rst_ni)
    `TMU_COVER(c_e2_not_found,
               outcome_valid && (outcome == CAL_NOT_FOUND) && (decide_phase_q == PH_E2), clk_i,
               rst_ni)
    `TMU_COVER(c_e2_range, outcome_valid && (outcome == CAL_RANGE) && (decide_phase_q == PH_E2),
               clk_i, rst_ni)
    `TMU_COVER(c_e3_written, outcome_valid && (outcome == CAL_WRITTEN) && (decide_phase_q == PH_E3),
               clk_i, rst_ni)
    `TMU_COVER(c_e3_not_found,
               outcome_valid && (outcome == CAL_NOT_FOUND) && (decide_phase_q == PH_E3), clk_i,
               rst_ni)
    `TMU_COVER(c_e3_range, outcome_valid && (outcome == CAL_RANGE) && (decide_phase_q == PH_E3),
               clk_i, rst_ni)
    `TMU_COVER(c_not_found_early, outcome_valid && (decide_step_q == STEP_FIRST), clk_i, rst_ni)
    `TMU_COVER(c_not_found_late, outcome_valid && (decide_step_q == STEP_LAST) && !found, clk_i,
               rst_ni)
  end

  // ==========================================================================
  // Reference channel
  // ==========================================================================
  // Rise and fall of a vector enter one queue in consecutive cycles, the rise
  // at i + 3 like the pin events and the fall at i + 4. The fall lies half a
  // calibration period after the rise, so the order check always holds.
  localparam int unsigned REF_RISE_STAGE = ENTRY_LAT - 1;
  localparam int unsigned REF_FALL_STAGE = ENTRY_LAT;
  localparam int unsigned REF_STAGES = ENTRY_LAT + 1;

  logic [REF_STAGES-1:0] ref_valid_q;
  logic [      T0_W-1:0] ref_t0_q;
  logic [      T0_W-1:0] issue_t0;
  logic [      T0_W-1:0] ref_rise_sum;
  logic [    TIME_W-1:0] ref_rise_q;
  logic [    TIME_W-1:0] ref_rise_entry_q;
  logic [    TIME_W-1:0] ref_fall_entry_q;
  logic [    TIME_W-1:0] ref_half_period;
  logic                  ref_take;
  logic                  ref_flush;
  logic                  ref_offer_valid;
  logic [    TIME_W-1:0] ref_offer_time;
  logic [  ACTION_W-1:0] ref_offer_action;
  logic                  ref_offer_error;
  logic [           3:0] ref_offer_cause;
  logic                  ref_tag;
  logic                  ref_empty;

  assign ref_take        = cal_issue && ref_enable_q && is_compare_phase(phase_q) && !abort_i;
  assign ref_flush       = abort_i || cal_start_i;
  assign issue_t0        = {issue_i.t0_cycle, issue_i.t0_frac};
  assign ref_half_period = TIME_W'(period_q) << (STEP_W - 1);
  assign ref_rise_sum    = ref_t0_q + (T0_W'(nom_compare_q) << (FRAC_W - STEP_W)) + ROUND_HALF;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= '0;
    end else if (ref_flush) begin
      ref_valid_q <= '0;
    end else begin
      ref_valid_q <= {ref_valid_q[REF_STAGES-2:0], ref_take};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_t0_q         <= '0;
      ref_rise_q       <= '0;
      ref_rise_entry_q <= '0;
      ref_fall_entry_q <= '0;
    end else begin
      ref_t0_q         <= issue_t0;
      ref_rise_q       <= TIME_W'(ref_rise_sum >> (FRAC_W - STEP_W));
      ref_rise_entry_q <= ref_rise_q;
      ref_fall_entry_q <= ref_rise_entry_q + ref_half_period;
    end
  end

  assign ref_offer_valid = (ref_valid_q[REF_RISE_STAGE] || ref_valid_q[REF_FALL_STAGE]) && !abort_i;
  assign ref_offer_time = ref_valid_q[REF_RISE_STAGE] ? ref_rise_entry_q : ref_fall_entry_q;
  assign ref_offer_action = ref_valid_q[REF_RISE_STAGE] ? ACT_HIGH : ACT_LOW;

  tmu_tg_event_queue #(
    .DEPTH(EVQ_DEPTH),
    .TAG_W(1)
  ) u_ref_queue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (ref_flush),
    .now_i         (now_i),
    .offer_valid_i (ref_offer_valid),
    .offer_cycle_i (ref_offer_time[TIME_W-1:STEP_W]),
    .offer_code_i  (ref_offer_time[STEP_W-1:0]),
    .offer_action_i(ref_offer_action),
    .offer_tag_i   (1'b0),
    .offer_error_o (ref_offer_error),
    .offer_cause_o (ref_offer_cause),
    .event_o       (ref_event_o),
    .event_tag_o   (ref_tag),
    .empty_o       (ref_empty)
  );

  // ==========================================================================
  // Fixture route
  // ==========================================================================
  // The route is a flop output, so each switch is set one cycle ahead: the
  // loopback in the cycle before the first E0 vector issues, the normal route
  // in the last cycle before IDLE. An aborted calibration drains for
  // RETURN_LAT cycles after the abort cycle before the block is IDLE.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q <= 1'b0;
      drain_q    <= '0;
    end else if (abort_i) begin
      draining_q <= 1'b1;
      drain_q    <= DRAIN_W'(1);
    end else if (draining_q) begin
      drain_q <= drain_q + 1'b1;
      if (drain_q == DRAIN_W'(RETURN_LAT)) begin
        draining_q <= 1'b0;
      end
    end
  end

  assign drain_end = draining_q && (drain_q == DRAIN_W'(RETURN_LAT));

  always_comb begin
    fixture_d = fixture_q;
    if (cal_start_i && !abort_i) begin
      fixture_d = FIX_REFERENCE;
    end else if (loopback_due && !abort_i) begin
      fixture_d = FIX_LOOPBACK;
    end else if ((cal_end && !abort_i) || drain_end || (state_i == ST_IDLE)) begin
      fixture_d = FIX_NORMAL;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixture_q <= FIX_NORMAL;
    end else begin
      fixture_q <= fixture_d;
    end
  end

  assign fixture_o = fixture_q;

  // ==========================================================================
  // Unused inputs and queue outputs
  // ==========================================================================
  logic unused_inputs;
  assign unused_inputs = ^{issue_i.seq, issue_i.set, issue_i.codes, issue_i.last,
                           issue_i.sample, ref_offer_cause, ref_tag, ref_empty};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_decide_lead, CAL_PERIOD_MIN > DECIDE_LEAD)

  // Start and sequence
  `TMU_ASSERT(a_start_period, cal_start_i |-> cal_cfg_i.period >= CAL_PERIOD_W'(CAL_PERIOD_MIN),
              clk_i, rst_ni)
  `TMU_ASSERT(a_start_samples,
              cal_start_i |-> cal_cfg_i.samples <= CAL_SAMPLES_W'(CAL_SAMPLES_MAX), clk_i, rst_ni)
  `TMU_ASSERT(a_issue_in_sequence, issue_i.valid && issue_i.cal |-> engine_q == ENGINE_ISSUE,
              clk_i, rst_ni)
  `TMU_ASSERT(a_issue_kind, cal_issue |-> issue_i.sample == cal_vector_o.sample, clk_i, rst_ni)
  `TMU_ASSERT(a_vector_in_step, vector_q <= last_index_q, clk_i, rst_ni)
  `TMU_ASSERT(a_step_in_phase, step_q <= STEP_LAST, clk_i, rst_ni)

  // Decisions fall between steps, after the last return
  `TMU_ASSERT(a_decide_between_steps, decide |-> !cal_issue, clk_i, rst_ni)
  `TMU_ASSERT(a_update_between_steps, update_q |-> !cal_issue, clk_i, rst_ni)
  `TMU_ASSERT(a_no_late_sample, decide |-> sample_valid == '0, clk_i, rst_ni)

  // Reference channel
  `TMU_ASSERT(a_ref_one_offer, !(ref_valid_q[REF_RISE_STAGE] && ref_valid_q[REF_FALL_STAGE]),
              clk_i, rst_ni)
  `TMU_ASSERT(a_ref_offer_taken, ref_offer_valid |-> !ref_offer_error, clk_i, rst_ni)

  // Fixture
  `TMU_ASSERT(a_fixture_idle, state_i == ST_IDLE |-> fixture_o == FIX_NORMAL, clk_i, rst_ni)
  `TMU_ASSERT(a_loopback_at_issue, fixture_o == FIX_LOOPBACK && $past(fixture_o)
                                   != FIX_LOOPBACK |-> cal_issue || abort_i, clk_i, rst_ni)

  `TMU_COVER(c_range, range_report != '0, clk_i, rst_ni)
  `TMU_COVER(c_abort_in_search, abort_i && engine_q == ENGINE_ISSUE, clk_i, rst_ni)

  `TMU_COVER(c_ref_rise, ref_event_o.valid && (ref_event_o.action == ACT_HIGH), clk_i, rst_ni)
  `TMU_COVER(c_ref_fall, ref_event_o.valid && (ref_event_o.action == ACT_LOW), clk_i, rst_ni)

endmodule
