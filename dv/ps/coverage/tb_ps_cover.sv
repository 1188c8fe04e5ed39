// ============================================================================
// tb_ps_cover.sv : sequencer cover points bound into the top
// ============================================================================

`include "tmu_assert.svh"

module tb_ps_cover
  import tmu_ps_pkg::*;
(
  input logic            clk_i,
  input logic            rst_ni,
  input ps_ctrl_t        ctrl_i,
  input ps_decision_t    decision_i,
  input ps_track_entry_t track_push_i,
  input ps_error_t       pattern_err_i,
  input logic            pslverr_i
);

  // ==========================================================================
  // Pads after a decision
  // ==========================================================================
  // Set by the decision pulse and cleared by the first vector of a line, so
  // the pads counted are those between the decision and the chosen line.
  logic decided_q;
  logic decided_pass_q;
  logic pad_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q      <= 1'b0;
      decided_pass_q <= 1'b0;
    end else if (ctrl_i.start || ctrl_i.flush) begin
      decided_q <= 1'b0;
    end else if (decision_i.valid) begin
      decided_q      <= 1'b1;
      decided_pass_q <= decision_i.pass;
    end else if (track_push_i.valid && !track_push_i.pad) begin
      decided_q <= 1'b0;
    end
  end

  assign pad_taken = track_push_i.valid && track_push_i.pad && !track_push_i.last;

  `TMU_COVER(c_pad_after_pass, pad_taken && decided_q && decided_pass_q, clk_i, rst_ni)
  `TMU_COVER(c_pad_after_fail, pad_taken && decided_q && !decided_pass_q, clk_i, rst_ni)

  // ==========================================================================
  // Pattern errors by cause
  // ==========================================================================
  logic pattern_error;

  assign pattern_error = pattern_err_i.valid;

  `TMU_COVER(c_cause_reserved_op, pattern_error && (pattern_err_i.cause == CAUSE_RESERVED_OP),
             clk_i, rst_ni)
  `TMU_COVER(c_cause_loop_depth, pattern_error && (pattern_err_i.cause == CAUSE_LOOP_DEPTH), clk_i,
             rst_ni)
  `TMU_COVER(c_cause_call_depth, pattern_error && (pattern_err_i.cause == CAUSE_CALL_DEPTH), clk_i,
             rst_ni)
  `TMU_COVER(c_cause_match_nested, pattern_error && (pattern_err_i.cause == CAUSE_MATCH_NESTED),
             clk_i, rst_ni)
  `TMU_COVER(c_cause_end_in_match, pattern_error && (pattern_err_i.cause == CAUSE_END_IN_MATCH),
             clk_i, rst_ni)
  `TMU_COVER(c_cause_endloop, pattern_error && (pattern_err_i.cause == CAUSE_ENDLOOP), clk_i,
             rst_ni)
  `TMU_COVER(c_cause_return, pattern_error && (pattern_err_i.cause == CAUSE_RETURN), clk_i, rst_ni)
  `TMU_COVER(c_cause_endmatch, pattern_error && (pattern_err_i.cause == CAUSE_ENDMATCH), clk_i,
             rst_ni)

  // ==========================================================================
  // Access errors
  // ==========================================================================
  `TMU_COVER(c_access_error, pslverr_i, clk_i, rst_ni)

endmodule

bind tmu_ps_top tb_ps_cover u_cover (
  .clk_i        (clk_i),
  .rst_ni       (rst_n),
  .ctrl_i       (ctrl),
  .decision_i   (decision),
  .track_push_i (track_push),
  .pattern_err_i(pattern_err),
  .pslverr_i    (pslverr_o)
);
