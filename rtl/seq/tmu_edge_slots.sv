// ============================================================================
// tmu_edge_slots.sv : repetition slots, stamp pipes and token forming
// ============================================================================

`include "tmu_assert.svh"

module tmu_edge_slots
  import tmu_pkg::*;
#(
  parameter int unsigned COARSE_W  = 24,
  parameter int unsigned NUM_SLOTS = 3,
  parameter int unsigned SLOT_W    = 2
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  tmu_mode_e                                 mode_i,
  input  logic                                      report_i,
  input  logic      [HIST_SHIFT_W-1:0]              hist_shift_i,
  input  logic      [       TAG_W-1:0]              tag_i,
  input  logic      [   NUM_LINES-1:0]              used_i,
  input  logic      [      REPS_W-1:0]              reps_done_i,
  input  tmu_err_e                                  end_code_i,
  input  logic      [  LINE_IDX_W-1:0]              end_edge_i,
  input  logic      [      REPS_W-1:0]              retries_i,
  input  logic      [      SLOT_W-1:0]              cur_slot_i,
  input  logic      [      SLOT_W-1:0]              alloc_slot_i,
  input  logic                                      rep_arm_i,
  input  logic                                      complete_i,
  input  logic                                      kill_i,
  input  logic                                      retry_i,
  input  logic                                      stale_discard_i,
  input  logic                                      end_emit_i,
  input  logic      [   NUM_LINES-1:0]              capture_i,
  input  logic      [   NUM_LINES-1:0]              rise_i,
  input  logic      [   NUM_LINES-1:0][COUNT_W-1:0] dec_count_i,
  input  logic      [   NUM_LINES-1:0]              dec_nonmono_i,
  input  logic      [   NUM_LINES-1:0]              dec_overrun_i,
  input  logic      [     STAMP_W-1:0]              coarse_count_i,
  input  logic      [   NUM_LINES-1:0]              pair_valid_i,
  input  logic      [   NUM_LINES-1:0][STAMP_W-1:0] pair_main_i,
  input  logic      [   NUM_LINES-1:0][STAMP_W-1:0] pair_ps_i,
  input  logic      [   NUM_LINES-1:0]              pair_ok_i,
  output logic      [   NUM_LINES-1:0]              captured_o,
  output logic      [   NUM_LINES-1:0]              rise_mask_o,
  output logic                                      idle_o,
  output logic                                      meas_valid_o,
  output tmu_meas_t                                 meas_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================
  localparam int unsigned CLOCK_W = SPAN_W + 1;
  localparam int unsigned CNT_STAGES = DEC_LAT - 1;
  localparam int unsigned PAIR_IDX_W = $clog2(PAIR_LAT);

  localparam logic [SPAN_W-1:0] SPAN_MAX = SPAN_W'((64'd1 << (COARSE_W + 1)) - 1);
  localparam logic [CLOCK_W-1:0] CLOCK_SAT = CLOCK_W'(SPAN_MAX) + 1'b1;

  typedef struct packed {
    logic               captured;
    logic               count_done;
    logic               pair_done;
    logic               rise_ok;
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
  logic       [   SLOT_W-1:0]                             emit_slot_q;
  logic                                                   meas_valid_q;
  tmu_meas_t                                              meas_q;

  // Slots
  logic       [NUM_SLOTS-1:0]                             slot_busy_q;
  logic       [NUM_SLOTS-1:0]                             slot_busy_d;
  logic       [NUM_SLOTS-1:0]                             slot_done_q;
  logic       [NUM_SLOTS-1:0]                             slot_done_d;
  logic       [NUM_SLOTS-1:0]                             slot_first_q;
  logic       [NUM_SLOTS-1:0]                             slot_first_d;
  logic       [NUM_SLOTS-1:0][   CLOCK_W-1:0]             slot_clock_q;
  logic       [NUM_SLOTS-1:0][   CLOCK_W-1:0]             slot_clock_d;
  logic       [NUM_SLOTS-1:0][    REPS_W-1:0]             slot_rep_q;
  logic       [NUM_SLOTS-1:0][    REPS_W-1:0]             slot_rep_d;
  slot_edge_t [NUM_SLOTS-1:0][ NUM_LINES-1:0]             edge_q;
  slot_edge_t [NUM_SLOTS-1:0][ NUM_LINES-1:0]             edge_d;

  // Per line capture bookkeeping
  logic       [NUM_LINES-1:0]                             rise_prev_q;
  logic       [NUM_LINES-1:0]                             match_pend_q;
  logic       [NUM_LINES-1:0]                             match_pend_d;
  logic       [NUM_LINES-1:0]                             retry_mask_q;
  logic       [NUM_LINES-1:0][    SLOT_W-1:0]             match_slot_q;
  logic       [NUM_LINES-1:0][    SLOT_W-1:0]             match_slot_d;
  logic       [NUM_LINES-1:0][CNT_STAGES-1:0]             cnt_valid_q;
  logic       [NUM_LINES-1:0][CNT_STAGES-1:0]             cnt_valid_d;
  logic       [NUM_LINES-1:0][CNT_STAGES-1:0][SLOT_W-1:0] cnt_slot_q;
  logic       [NUM_LINES-1:0][CNT_STAGES-1:0][SLOT_W-1:0] cnt_slot_d;
  logic       [NUM_LINES-1:0][  PAIR_LAT-1:0]             pair_pipe_valid_q;
  logic       [NUM_LINES-1:0][  PAIR_LAT-1:0]             pair_pipe_valid_d;
  logic       [NUM_LINES-1:0][  PAIR_LAT-1:0][SLOT_W-1:0] pair_pipe_slot_q;
  logic       [NUM_LINES-1:0][  PAIR_LAT-1:0][SLOT_W-1:0] pair_pipe_slot_d;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_captured
    assign captured_o[line] = edge_q[cur_slot_i][line].captured;
  end

  // A capture dropped by a retry still owns the rise of the next cycle, which
  // is the arm cycle of the retry.
  assign rise_mask_o = match_pend_q | retry_mask_q;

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
    return (slot == cur_slot_i) && (kill_i || retry_i || (stale_discard_i && (line == 1)));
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
      if (capture_i[line]) begin
        match_slot[line] = cur_slot_i;
        if (rise_prev_q[line]) begin
          match_now[line]  = 1'b1;
          match_late[line] = 1'b1;
        end else if (rise_i[line]) begin
          match_now[line] = 1'b1;
        end else begin
          match_pend_d[line] = !dropped(line, cur_slot_i);
          match_slot_d[line] = cur_slot_i;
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
      cnt_valid_d[line][0] = capture_i[line] && !dropped(line, cur_slot_i);
      cnt_slot_d[line][0]  = cur_slot_i;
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
      retry_mask_q      <= '0;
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
      retry_mask_q      <= retry_i ? capture_i : '0;
    end
  end

  // ==========================================================================
  // Slot update
  // ==========================================================================
  logic [   SLOT_W-1:0]              emit_slot_next;
  logic [NUM_SLOTS-1:0]              slot_ready;
  logic [NUM_SLOTS-1:0][CLOCK_W-1:0] clock_inc;
  logic                              slot_emit;

  assign emit_slot_next = (emit_slot_q == SLOT_W'(NUM_SLOTS - 1)) ? '0 : emit_slot_q + 1'b1;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_ready
    logic [NUM_LINES-1:0] line_ready;
    for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_ready
      assign line_ready[line] = !used_i[line]
                              || (edge_q[slot][line].count_done && edge_q[slot][line].pair_done);
    end
    assign slot_ready[slot] = slot_busy_q[slot] && slot_done_q[slot] && (&line_ready);
    assign clock_inc[slot]  = (slot_clock_q[slot] == CLOCK_SAT) ? CLOCK_SAT
                            : slot_clock_q[slot] + 1'b1;
  end

  assign slot_emit = slot_ready[emit_slot_q];
  assign idle_o    = (slot_busy_q == '0);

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
      first_keep[s] = slot_first_q[s] && !(stale_discard_i && (slot_id == cur_slot_i));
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
        if (capture_i[line] && (cur_slot_i == slot_id)) begin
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

      end

      // Stale stop
      if (stale_discard_i && (cur_slot_i == slot_id)) begin
        edge_d[s][1] = '0;
      end

      // Repetition completes or ends early
      if (complete_i && (cur_slot_i == slot_id)) begin
        slot_done_d[s] = 1'b1;
      end
      if (kill_i && (cur_slot_i == slot_id)) begin
        slot_busy_d[s]  = 1'b0;
        slot_first_d[s] = 1'b0;
        edge_d[s]       = '0;
      end

      // Discarded attempt, the slot keeps its repetition
      if (retry_i && (cur_slot_i == slot_id)) begin
        slot_first_d[s] = 1'b0;
        slot_clock_d[s] = '0;
        edge_d[s]       = '0;
      end

      // Emission frees the slot
      if (slot_emit && (emit_slot_q == slot_id)) begin
        slot_busy_d[s] = 1'b0;
      end

      // New repetition
      if (rep_arm_i && (alloc_slot_i == slot_id)) begin
        slot_busy_d[s]  = 1'b1;
        slot_done_d[s]  = 1'b0;
        slot_first_d[s] = 1'b0;
        slot_clock_d[s] = '0;
        slot_rep_d[s]   = reps_done_i + 1'b1;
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
    token.mode       = mode_i;
    token.report     = report_i;
    token.hist_shift = hist_shift_i;
    token.tag        = tag_i;
    if (slot_emit) begin
      token.rep        = slot_rep_q[emit_slot_q];
      token.edge_valid = used_i;
      for (int line = 0; line < NUM_LINES; line++) begin
        if (used_i[line]) begin
          token.edges[line].count = edge_q[emit_slot_q][line].count;
          token.edges[line].nonmono = edge_q[emit_slot_q][line].nonmono;
          token.edges[line].overrun = edge_q[emit_slot_q][line].overrun;
          token.edges[line].span = edge_q[emit_slot_q][line].span;
          token.edges[line].stamp_main = edge_q[emit_slot_q][line].stamp_main;
          token.edges[line].stamp_ps = edge_q[emit_slot_q][line].stamp_ps;
          token.edges[line].pair_ok = edge_q[emit_slot_q][line].pair_ok;
          token.flags.coarse = token.flags.coarse | !edge_q[emit_slot_q][line].rise_ok;
          token.flags.range = token.flags.range | (edge_q[emit_slot_q][line].span == SPAN_MAX);
        end
      end
    end else begin
      token.end_of_job = 1'b1;
      token.rep        = reps_done_i;
      token.end_code   = end_code_i;
      token.end_edge   = end_edge_i;
      token.retries    = retries_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_valid_q <= 1'b0;
      meas_q       <= '0;
    end else begin
      meas_valid_q <= slot_emit || end_emit_i;
      if (slot_emit || end_emit_i) begin
        meas_q <= token;
      end
    end
  end

  assign meas_valid_o = meas_valid_q;
  assign meas_o       = meas_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [REPS_W-1:0] last_rep_q;
  logic              retry_q;
  logic [SLOT_W-1:0] retry_slot_q;
  logic [REPS_W-1:0] retry_rep_q;

  // Slot and repetition of the last discarded attempt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q      <= 1'b0;
      retry_slot_q <= '0;
      retry_rep_q  <= '0;
    end else begin
      retry_q <= retry_i;
      if (retry_i) begin
        retry_slot_q <= cur_slot_i;
        retry_rep_q  <= slot_rep_q[cur_slot_i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_rep_q <= '0;
    end else if (meas_valid_q) begin
      last_rep_q <= meas_q.end_of_job ? '0 : meas_q.rep;
    end
  end

`endif

  `TMU_ASSERT(a_arm_free_slot, rep_arm_i |-> !slot_busy_q[alloc_slot_i], clk_i, rst_ni)
  `TMU_ASSERT(a_match_single, |(capture_i & match_pend_q) == 1'b0, clk_i, rst_ni)
  `TMU_ASSERT(a_pair_expected, |(pair_out & ~pair_valid_i) == 1'b0, clk_i, rst_ni)
  `TMU_ASSERT(a_rep_order, meas_valid_q && !meas_q.end_of_job |-> meas_q.rep == last_rep_q + 1'b1,
              clk_i, rst_ni)
  `TMU_ASSERT(a_end_after_slots, end_emit_i |-> (slot_busy_q == '0), clk_i, rst_ni)
  `TMU_ASSERT(a_retry_open_slot, retry_i |-> slot_busy_q[cur_slot_i] && !slot_done_q[cur_slot_i],
              clk_i, rst_ni)
  `TMU_ASSERT(a_retry_same_rep,
              retry_q |-> slot_busy_q[retry_slot_q] && (slot_rep_q[retry_slot_q] == retry_rep_q),
              clk_i, rst_ni)
  `TMU_ASSERT(a_meas_no_guard, meas_valid_q && !meas_q.end_of_job |-> !meas_q.flags.guard, clk_i,
              rst_ni)
  `TMU_ASSERT_INIT(a_pair_lat, PAIR_LAT >= 2)
  `TMU_ASSERT_INIT(a_dec_lat, DEC_LAT >= 2)
  `TMU_ASSERT_INIT(a_coarse_w, COARSE_W <= STAMP_W)

endmodule
