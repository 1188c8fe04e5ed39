// ============================================================================
// tmu_arbiter_formal.sv : symbolic constants and reset for the arbiter proof
// ============================================================================

module tmu_arbiter_formal
  import tmu_pkg::*;
(
  input logic clk_i
);

  localparam int unsigned COARSE_W = 8;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  // Formal-only initial value, the solver starts every run from it
  logic rst_nq = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_nq <= 1'b1;
  end

  // ==========================================================================
  // Symbolic constants
  // ==========================================================================
  // Registers with no initial value that hold themselves take an arbitrary
  // value at the first step and keep it.
  logic        [14:0] start_time_q;
  logic        [14:0] stop_time_q;
  logic signed [ 4:0] offset_q;
  logic signed [ 4:0] skew_q;
  logic        [ 3:0] window_q;
  logic        [ 2:0] tap0_q;
  logic        [ 7:0] base_q;
  logic        [ 3:0] resolve_q;

  always_ff @(posedge clk_i) begin
    start_time_q <= start_time_q;
    stop_time_q  <= stop_time_q;
    offset_q     <= offset_q;
    skew_q       <= skew_q;
    window_q     <= window_q;
    tap0_q       <= tap0_q;
    base_q       <= base_q;
    resolve_q    <= resolve_q;
  end

  // ==========================================================================
  // Harness
  // ==========================================================================
  logic       legal;
  logic       checked;
  logic       exact;
  logic [3:0] condition_hit;

  tmu_arbiter_harness #(
    .COARSE_W(COARSE_W)
  ) u_harness (
    .clk_i          (clk_i),
    .rst_ni         (rst_nq),
    .start_time_i   (start_time_q),
    .stop_time_i    (stop_time_q),
    .offset_i       (offset_q),
    .skew_i         (skew_q),
    .window_i       (window_q),
    .tap0_i         (tap0_q),
    .base_i         (base_q),
    .resolve_i      (resolve_q),
    .legal_o        (legal),
    .checked_o      (checked),
    .exact_o        (exact),
    .condition_hit_o(condition_hit)
  );

  always_ff @(posedge clk_i) begin
    assume (legal);
  end

endmodule
