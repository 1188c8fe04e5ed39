// ============================================================================
// tmu_line_ctrl.sv : clear gate and capture control of one line
// ============================================================================

`include "tmu_assert.svh"

module tmu_line_ctrl
  import tmu_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             cal_open_i,
  input  logic             kill_i,
  input  logic             arm_i,
  input  logic             chained_i,
  input  logic             same_source_i,
  input  logic [ORD_W-1:0] ordinal_i,
  input  logic             permit_i,
  input  logic             level_i,
  input  logic             rise_i,
  input  logic             rise_mask_i,
  input  logic             anyset_i,
  output logic             clear_o,
  output logic             open_o,
  output logic             release_o,
  output logic             capture_o,
  output logic             guard_window_o,
  output logic             guard_arm_o,
  output logic             window_open_o
);

  // ==========================================================================
  // Types and state
  // ==========================================================================
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned WINDOW_W = $clog2(GUARD_CYCLES + 2);

  typedef enum logic [1:0] {
    LINE_IDLE   = 2'd0,
    LINE_SETTLE = 2'd1,
    LINE_WAIT   = 2'd2,
    LINE_OPEN   = 2'd3
  } line_state_e;

  line_state_e                state_q;
  line_state_e                state_d;
  logic                       clear_q;
  logic                       clear_d;
  logic        [SETTLE_W-1:0] settle_q;
  logic        [SETTLE_W-1:0] settle_d;
  logic        [   ORD_W-1:0] remaining_q;
  logic        [   ORD_W-1:0] remaining_d;
  logic                       chained_q;
  logic                       chained_d;
  logic                       allow_q;
  logic                       allow_d;
  logic                       first_open_q;
  logic        [WINDOW_W-1:0] window_q;
  logic        [WINDOW_W-1:0] window_d;

  logic                       rise_counted;
  logic                       settle_arm;
  logic                       settling;
  logic                       waiting;
  logic        [   ORD_W-1:0] remaining_now;
  logic                       count_rise;

  // Rises of the previous capture are never counted again
  assign rise_counted   = rise_i && !rise_mask_i;

  // Only a chained line with the arming line's own source settles, because
  // its level may not show the arming edge yet. Any other line waits from its
  // arm cycle on, so a line that is already low releases in the next cycle.
  // A stale level of another source can only delay that release.
  assign settle_arm     = arm_i && chained_i && same_source_i;
  assign settling       = (state_q == LINE_SETTLE) || settle_arm;
  assign waiting        = (state_q == LINE_WAIT) || (arm_i && !settle_arm);
  assign remaining_now  = arm_i ? ordinal_i - 1'b1 : remaining_q;
  assign count_rise     = waiting && rise_counted && (remaining_now != '0) && !(arm_i && chained_i);

  // Outputs do not depend on kill_i, which is derived from the captures. A
  // kill in the same cycle still closes the line.
  assign release_o      = waiting && (remaining_now == '0) && !level_i && permit_i;
  assign capture_o      = (state_q == LINE_OPEN) && !first_open_q && anyset_i;

  // ==========================================================================
  // Guard checks
  // ==========================================================================

  // Release window, cycles R to R+GUARD_CYCLES
  assign guard_window_o = (window_q != '0) && rise_i;

  // Settling after a chained arm allows one rise of the arming edge itself
  always_comb begin
    guard_arm_o = 1'b0;
    allow_d     = allow_q;
    if (arm_i) begin
      allow_d = same_source_i;
    end
    if (settling && rise_counted) begin
      if (arm_i ? same_source_i : allow_q) begin
        allow_d = 1'b0;
      end else begin
        guard_arm_o = 1'b1;
      end
    end
    if (waiting && !arm_i && chained_q && rise_counted && (remaining_now == '0)) begin
      guard_arm_o = 1'b1;
    end

    // A rise in the arm cycle of a chained line may precede the arming edge
    if (arm_i && chained_i && !same_source_i && rise_counted) begin
      guard_arm_o = 1'b1;
    end
  end

  // ==========================================================================
  // Line sequence
  // ==========================================================================
  always_comb begin
    state_d     = state_q;
    settle_d    = settle_q;
    remaining_d = remaining_q;
    chained_d   = chained_q;
    window_d    = (window_q != '0) ? window_q - 1'b1 : '0;

    if (arm_i) begin
      chained_d   = chained_i;
      remaining_d = ordinal_i - 1'b1;
      settle_d    = SETTLE_W'(SETTLE_CYCLES - 2);
      state_d     = settle_arm ? LINE_SETTLE : LINE_WAIT;
    end else begin
      unique case (state_q)
        LINE_SETTLE: begin
          if (settle_q == '0) begin
            state_d = LINE_WAIT;
          end else begin
            settle_d = settle_q - 1'b1;
          end
        end
        LINE_OPEN: begin
          if (capture_o) begin
            state_d = LINE_IDLE;
          end
        end
        default: ;
      endcase
    end

    if (count_rise) begin
      remaining_d = remaining_now - 1'b1;
    end

    if (release_o) begin
      state_d  = LINE_OPEN;
      window_d = WINDOW_W'(GUARD_CYCLES + 1);
    end

    if (kill_i) begin
      state_d  = LINE_IDLE;
      window_d = '0;
    end

    // The oscillator runs with the gate open
    clear_d = !cal_open_i && (state_d != LINE_OPEN);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= LINE_IDLE;
      clear_q      <= 1'b1;
      settle_q     <= '0;
      remaining_q  <= '0;
      chained_q    <= 1'b0;
      allow_q      <= 1'b0;
      first_open_q <= 1'b0;
      window_q     <= '0;
    end else begin
      state_q      <= state_d;
      clear_q      <= clear_d;
      settle_q     <= settle_d;
      remaining_q  <= remaining_d;
      chained_q    <= chained_d;
      allow_q      <= allow_d;
      first_open_q <= release_o;
      window_q     <= window_d;
    end
  end

  assign clear_o       = clear_q;
  assign open_o        = (state_q == LINE_OPEN);

  // Release window still open in the next cycle. A window that opens with a
  // release in this cycle is left out, because the sequencer completes a
  // repetition on this output and a releasing line has not captured.
  assign window_open_o = (window_q > WINDOW_W'(1));

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic captured_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
    end else if (arm_i || kill_i) begin
      captured_q <= 1'b0;
    end else if (capture_o) begin
      captured_q <= 1'b1;
    end
  end

`endif

  `TMU_ASSERT(a_release_low, release_o |-> !level_i, clk_i, rst_ni)
  `TMU_ASSERT(a_arm_idle, arm_i |-> (state_q == LINE_IDLE), clk_i, rst_ni)
  `TMU_ASSERT(a_clear_opens_low, clear_q && !clear_d && !cal_open_i |-> !level_i, clk_i, rst_ni)
  `TMU_ASSERT(a_one_capture_per_arm, capture_o |-> !captured_q, clk_i, rst_ni)
  `TMU_ASSERT(a_capture_then_close, capture_o |=> clear_q, clk_i, rst_ni)
  `TMU_ASSERT(a_cal_only_idle, cal_open_i |-> (state_q == LINE_IDLE) && !arm_i, clk_i, rst_ni)
  `TMU_ASSERT(a_open_means_clear_low, (state_q == LINE_OPEN) |-> !clear_q, clk_i, rst_ni)
  `TMU_ASSERT(a_ordinal_nonzero, arm_i |-> (ordinal_i != '0), clk_i, rst_ni)
  `TMU_ASSERT(a_window_open, window_open_o && !kill_i |=> (window_q != '0), clk_i, rst_ni)
  `TMU_ASSERT_INIT(a_settle_cycles, SETTLE_CYCLES >= 2)

  `TMU_COVER(c_guard_settle, settling && rise_counted && !(arm_i ? same_source_i : allow_q), clk_i,
             rst_ni)
  `TMU_COVER(c_guard_window, guard_window_o, clk_i, rst_ni)

endmodule
