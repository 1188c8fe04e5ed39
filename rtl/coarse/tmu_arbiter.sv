// ============================================================================
// tmu_arbiter.sv : per-edge synchronizer slip removal from stamp pairs
// ============================================================================

`include "tmu_assert.svh"

module tmu_arbiter
  import tmu_pkg::*;
#(
  parameter int unsigned COARSE_W = 24
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           valid_i,
  input  logic        [      SPAN_W-1:0] span_i,
  input  logic        [     STAMP_W-1:0] stamp_main_i,
  input  logic        [     STAMP_W-1:0] stamp_ps_i,
  input  logic                           pair_ok_i,
  input  logic        [      FINE_W-1:0] fine_i,
  output logic                           valid_o,
  output logic signed [COARSE_OUT_W-1:0] coarse_o,
  output logic                           coarse_err_o
);

  // ==========================================================================
  // Decision bounds in fine units
  // ==========================================================================
  localparam logic [FINE_W-1:0] HALF_PERIOD = FINE_W'(1) << (FRAC_W - 1);
  localparam logic [FINE_W-1:0] SEVEN_EIGHTHS = FINE_W'(7) << (FRAC_W - 3);
  localparam logic [SPAN_W-1:0] SPAN_SATURATED = SPAN_W'((64'd1 << (COARSE_W + 1)) - 1);

  // ==========================================================================
  // Offset and slip
  // ==========================================================================
  logic        [    COARSE_W-1:0] offset;
  logic                           offset_zero;
  logic                           offset_one;
  logic                           fine_early;
  logic                           fine_late;
  logic                           slip_plus;
  logic                           slip_minus;
  logic                           error;
  logic                           correct;
  logic signed [COARSE_OUT_W-1:0] span_value;
  logic signed [COARSE_OUT_W-1:0] span_less;
  logic signed [COARSE_OUT_W-1:0] span_more;
  logic signed [COARSE_OUT_W-1:0] coarse_d;

  assign offset      = stamp_main_i[COARSE_W-1:0] - stamp_ps_i[COARSE_W-1:0];
  assign offset_zero = (offset == '0);
  assign offset_one  = (offset == COARSE_W'(1));
  assign fine_early  = (fine_i < HALF_PERIOD);
  assign fine_late   = (fine_i >= SEVEN_EIGHTHS);
  assign error       = !pair_ok_i || !(offset_zero || offset_one);

  // Slip +1 only from offset 1 below T/2, slip -1 only from offset 0 at or
  // above 7T/8. An erroneous pair or a saturated span is passed unchanged,
  // which also keeps the largest span from overflowing the signed output.
  assign correct     = !error && (span_i != SPAN_SATURATED);
  assign slip_plus   = correct && fine_early && offset_one;
  assign slip_minus  = correct && fine_late && offset_zero;

  // Both neighbors of the span are formed beside the offset compare
  assign span_value  = COARSE_OUT_W'(span_i);
  assign span_less   = span_value - COARSE_OUT_W'(1);
  assign span_more   = span_value + COARSE_OUT_W'(1);

  always_comb begin
    if (slip_plus) begin
      coarse_d = span_less;
    end else if (slip_minus) begin
      coarse_d = span_more;
    end else begin
      coarse_d = span_value;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  logic                           valid_q;
  logic signed [COARSE_OUT_W-1:0] coarse_q;
  logic                           coarse_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      coarse_q     <= '0;
      coarse_err_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        coarse_q     <= coarse_d;
        coarse_err_q <= error;
      end
    end
  end

  assign valid_o      = valid_q;
  assign coarse_o     = coarse_q;
  assign coarse_err_o = coarse_err_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_width, (COARSE_W >= 4) && (COARSE_W <= STAMP_W))
  `TMU_ASSERT(a_valid_follows, valid_i |=> valid_o, clk_i, rst_ni)
  `TMU_ASSERT(a_idle_follows, !valid_i |=> !valid_o, clk_i, rst_ni)
  `TMU_ASSERT(a_bad_pair, valid_i && !pair_ok_i |=> coarse_err_o, clk_i, rst_ni)
  `TMU_ASSERT(a_slip_range, valid_i |=> (coarse_o == $past(span_value)) || (coarse_o == $past
                            (span_less)) || (coarse_o == $past(span_more)), clk_i, rst_ni)
  `TMU_ASSERT(a_error_no_slip, valid_i && !correct |=> coarse_o == $past(span_value), clk_i, rst_ni)

endmodule
