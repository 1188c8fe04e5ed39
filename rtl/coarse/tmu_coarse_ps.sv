// ============================================================================
// tmu_coarse_ps.sv : phase-shifted counter, level synchronizers and stamps
// ============================================================================

`include "tmu_assert.svh"

module tmu_coarse_ps
  import tmu_pkg::*;
#(
  parameter int unsigned COARSE_W = 24
) (
  input  logic                               clk_ps_i,
  input  logic                               rst_ps_ni,
  input  logic                               main_running_i,
  input  logic [ COARSE_W-1:0]               main_count_i,
  input  logic [NUM_LINES-1:0]               level_i,
  output logic [NUM_LINES-1:0]               stamp_toggle_o,
  output logic [NUM_LINES-1:0][COARSE_W-1:0] stamp_o
);

  // Loads after either domain leaves reset. The copy of the main counter is
  // valid from the second clock, so two loads are the minimum.
  localparam int unsigned LOAD_CYCLES = 3;
  localparam int unsigned LOAD_W = $clog2(LOAD_CYCLES + 1);

  // ==========================================================================
  // Main-domain state seen here
  // ==========================================================================
  logic                main_running;
  logic [COARSE_W-1:0] main_copy_q;

  tmu_sync #(
    .STAGES   (SYNC_STAGES),
    .RESET_VAL(1'b0)
  ) u_sync_main_reset (
    .clk_i (clk_ps_i),
    .rst_ni(rst_ps_ni),
    .d_i   (main_running_i),
    .q_o   (main_running)
  );

  // Timed main to phase-shifted path of a quarter period, flop to flop
  always_ff @(posedge clk_ps_i or negedge rst_ps_ni) begin
    if (!rst_ps_ni) begin
      main_copy_q <= '0;
    end else begin
      main_copy_q <= main_count_i;
    end
  end

  // ==========================================================================
  // Counter
  // ==========================================================================
  logic [  LOAD_W-1:0] load_count_q;
  logic                load;
  logic [COARSE_W-1:0] count_q;

  assign load = (load_count_q != '0);

  always_ff @(posedge clk_ps_i or negedge rst_ps_ni) begin
    if (!rst_ps_ni) begin
      load_count_q <= LOAD_W'(LOAD_CYCLES);
    end else if (!main_running) begin
      load_count_q <= LOAD_W'(LOAD_CYCLES);
    end else if (load) begin
      load_count_q <= load_count_q - 1'b1;
    end
  end

  // The copy lags one clock, so the loaded value is the copy plus one
  always_ff @(posedge clk_ps_i or negedge rst_ps_ni) begin
    if (!rst_ps_ni) begin
      count_q <= '0;
    end else if (load) begin
      count_q <= main_copy_q + 1'b1;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  // ==========================================================================
  // Per-line synchronizer and stamp
  // ==========================================================================
  logic [NUM_LINES-1:0]               level;
  logic [NUM_LINES-1:0]               level_prev_q;
  logic [NUM_LINES-1:0]               rise;
  logic [NUM_LINES-1:0]               toggle_q;
  logic [NUM_LINES-1:0][COARSE_W-1:0] stamp_q;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    tmu_sync #(
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b0)
    ) u_sync_level (
      .clk_i (clk_ps_i),
      .rst_ni(rst_ps_ni),
      .d_i   (level_i[line]),
      .q_o   (level[line])
    );

    // Stamp and toggle change together and then hold, so the main domain
    // can sample them on every edge.
    always_ff @(posedge clk_ps_i or negedge rst_ps_ni) begin
      if (!rst_ps_ni) begin
        toggle_q[line] <= 1'b0;
        stamp_q[line]  <= '0;
      end else if (rise[line]) begin
        toggle_q[line] <= !toggle_q[line];
        stamp_q[line]  <= count_q;
      end
    end

    `TMU_ASSERT(a_rise_spacing, rise[line] |=> !rise[line], clk_ps_i, rst_ps_ni)
    `TMU_ASSERT(a_stamp_hold, !rise[line] |=> $stable(stamp_q[line]) && $stable(toggle_q[line]),
                clk_ps_i, rst_ps_ni)
  end

  always_ff @(posedge clk_ps_i or negedge rst_ps_ni) begin
    if (!rst_ps_ni) begin
      level_prev_q <= '0;
    end else begin
      level_prev_q <= level;
    end
  end

  assign rise           = level & ~level_prev_q;
  assign stamp_toggle_o = toggle_q;
  assign stamp_o        = stamp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_width, (COARSE_W >= 4) && (COARSE_W <= STAMP_W))
  `TMU_ASSERT(a_free_run, !load |=> count_q == $past(count_q) + 1'b1, clk_ps_i, rst_ps_ni)
  `TMU_ASSERT(a_load_after_release, !main_running |=> load, clk_ps_i, rst_ps_ni)

endmodule
