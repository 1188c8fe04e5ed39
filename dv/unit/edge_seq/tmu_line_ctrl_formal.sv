// ============================================================================
// tmu_line_ctrl_formal.sv : proof harness for the line controller
// ============================================================================

module tmu_line_ctrl_formal
  import tmu_pkg::*;
(
  input logic             clk_i,
  input logic             rst_ni,
  input logic             cal_open_i,
  input logic             kill_i,
  input logic             arm_i,
  input logic             chained_i,
  input logic             same_source_i,
  input logic [ORD_W-1:0] ordinal_i,
  input logic             permit_i,
  input logic             level_i,
  input logic             rise_i,
  input logic             rise_mask_i,
  input logic             anyset_i
);

  logic clear;
  logic open;
  logic release_now;
  logic capture;
  logic guard_window;
  logic guard_arm;
  logic window_open;

  tmu_line_ctrl u_line_ctrl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cal_open_i    (cal_open_i),
    .kill_i        (kill_i),
    .arm_i         (arm_i),
    .chained_i     (chained_i),
    .same_source_i (same_source_i),
    .ordinal_i     (ordinal_i),
    .permit_i      (permit_i),
    .level_i       (level_i),
    .rise_i        (rise_i),
    .rise_mask_i   (rise_mask_i),
    .anyset_i      (anyset_i),
    .clear_o       (clear),
    .open_o        (open),
    .release_o     (release_now),
    .capture_o     (capture),
    .guard_window_o(guard_window),
    .guard_arm_o   (guard_arm),
    .window_open_o (window_open)
  );

  // ==========================================================================
  // Environment of the sequencer
  // ==========================================================================
  logic init_q = 1'b1;
  logic active_q;
  logic captured_q;
  logic clear_q;
  logic level_q;
  logic cal_q;
  logic run_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Armed and not yet captured or killed
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      captured_q <= 1'b0;
    end else begin
      if (arm_i) active_q <= 1'b1;
      else if (capture || kill_i) active_q <= 1'b0;
      if (arm_i || kill_i) captured_q <= 1'b0;
      else if (capture) captured_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    clear_q <= clear;
    level_q <= level_i;
    cal_q   <= cal_open_i;
    run_q   <= rst_ni;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (arm_i) assume ((ordinal_i != '0) && !active_q && !open);
    if (cal_open_i) assume (!active_q && !arm_i && !open);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (!init_q && run_q && rst_ni) begin
      // The gate opens only on a low synchronized level or for the oscillator
      assert (!(clear_q && !clear && !cal_q && level_q));
      // One capture per arm
      assert (!(capture && captured_q));
      // A capture closes an open gate
      assert (!capture || !clear);
    end
  end

endmodule
