// ============================================================================
// tmu_tg_edge_calc.sv : pipelined edge-time adders of one pin
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_edge_calc
  import tmu_tg_pkg::*;
(
  input logic clk_i,

  // Issue cycle
  input logic [CYCLE_W-1:0] t0_cycle_i,
  input logic [ FRAC_W-1:0] t0_frac_i,

  // One cycle after issue
  input logic [TG_CHANS-1:0][OFFSET_W-1:0] offset_i,
  input logic [TG_CHANS-1:0][DESKEW_W-1:0] deskew_i,

  // Entry cycle, three cycles after issue
  output logic [TG_CHANS-1:0][CYCLE_W-1:0] fire_cycle_o,
  output logic [TG_CHANS-1:0][ CODE_W-1:0] code_o
);

  // Edge times in vernier steps, 20.8 modulo 2^20 T
  localparam int unsigned TIME_W = CYCLE_W + STEP_W;
  localparam int unsigned SUM_W = OFFSET_W + 2;
  localparam int unsigned DROP_W = FRAC_W - STEP_W;

  logic [  TIME_W-1:0]             t0_step_q;
  logic [  TIME_W-1:0]             t0_step_hold_q;
  logic [TG_CHANS-1:0][ SUM_W-1:0] edge_offset_q;
  logic [TG_CHANS-1:0][TIME_W-1:0] edge_time_q;

  // ==========================================================================
  // Stage 1, rounding of t0
  // ==========================================================================
  // Offsets and deskews are whole vernier steps, so the single rounding of
  // the edge time reduces to the first dropped bit of t0 (ties up).
  always_ff @(posedge clk_i) begin
    t0_step_q <= {t0_cycle_i, t0_frac_i[FRAC_W-1:DROP_W]} + TIME_W'(t0_frac_i[DROP_W-1]);
  end

  // ==========================================================================
  // Stage 2, offset plus deskew
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    t0_step_hold_q <= t0_step_q;
    for (int chan = 0; chan < TG_CHANS; chan++) begin
      edge_offset_q[chan] <= {2'b00, offset_i[chan]} + {{(SUM_W - DESKEW_W) {deskew_i[chan][DESKEW_W-1]}},
                                                        deskew_i[chan]};
    end
  end

  // ==========================================================================
  // Stage 3, edge time
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    for (int chan = 0; chan < TG_CHANS; chan++) begin
      edge_time_q[chan] <= t0_step_hold_q + {{(TIME_W - SUM_W) {edge_offset_q[chan][SUM_W-1]}},
                                             edge_offset_q[chan]};
    end
  end

  always_comb begin
    for (int chan = 0; chan < TG_CHANS; chan++) begin
      fire_cycle_o[chan] = edge_time_q[chan][TIME_W-1:STEP_W];
      code_o[chan]       = edge_time_q[chan][STEP_W-1:0];
    end
  end

  // The sum of offset and deskew is sign-extended into the edge time
  `TMU_ASSERT_INIT(a_sum_fits, SUM_W > OFFSET_W && SUM_W > DESKEW_W && TIME_W > SUM_W)

endmodule
