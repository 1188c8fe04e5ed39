// ============================================================================
// tmu_coarse.sv : level synchronizers, coarse counters and stamp pairs
// ============================================================================

`include "tmu_assert.svh"

module tmu_coarse
  import tmu_pkg::*;
#(
  parameter int unsigned COARSE_W = 24
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              clk_ps_i,
  input  logic                              rst_ps_ni,
  input  logic [NUM_LINES-1:0]              level_i,
  output logic [NUM_LINES-1:0]              level_o,
  output logic [NUM_LINES-1:0]              rise_o,
  output logic [  STAMP_W-1:0]              count_o,
  output logic [NUM_LINES-1:0]              pair_valid_o,
  output logic [NUM_LINES-1:0][STAMP_W-1:0] pair_main_o,
  output logic [NUM_LINES-1:0][STAMP_W-1:0] pair_ps_o,
  output logic [NUM_LINES-1:0]              pair_ok_o
);

  // ==========================================================================
  // Pairing schedule, in main cycles after the rise
  // ==========================================================================
  // A phase-shifted rise reaches this domain two cycles after its own rise
  // cycle, so the rise with offset M - P = o arrives in cycle r + 2 - o.
  // Offsets -1 to 2 are searched, the last arrival being in cycle r + 3.
  localparam int unsigned MATCH_STAGE = 3;

  // A reset of the phase-shifted domain can corrupt a stamp sampled at the
  // edge that starts cycle r + 3, and its flag shows here up to two cycles
  // later. The pair is held until that flag has been seen.
  localparam int unsigned PAIR_DELAY = MATCH_STAGE + SYNC_STAGES + 1;
  localparam int unsigned HISTORY = MATCH_STAGE;
  localparam int unsigned SETTLE_CLOCKS = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CLOCKS + 1);

  // ==========================================================================
  // Main counter
  // ==========================================================================
  logic [COARSE_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  assign count_o = STAMP_W'(count_q);

  // The phase-shifted domain sees the main reset through this flop. Its
  // synchronizer input then hangs on a data net with a quarter period of
  // setup, never on the main reset tree.
  logic main_running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_running_q <= 1'b0;
    end else begin
      main_running_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Level synchronizers and rises
  // ==========================================================================
  logic [NUM_LINES-1:0] level;
  logic [NUM_LINES-1:0] level_prev_q;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_sync
    tmu_sync #(
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b0)
    ) u_sync_level (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (level_i[line]),
      .q_o   (level[line])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_prev_q <= '0;
    end else begin
      level_prev_q <= level;
    end
  end

  assign level_o = level;
  assign rise_o  = level & ~level_prev_q;

  // ==========================================================================
  // Phase-shifted domain
  // ==========================================================================
  logic [NUM_LINES-1:0]               ps_toggle;
  logic [NUM_LINES-1:0][COARSE_W-1:0] ps_stamp;

  tmu_coarse_ps #(
    .COARSE_W(COARSE_W)
  ) u_coarse_ps (
    .clk_ps_i      (clk_ps_i),
    .rst_ps_ni     (rst_ps_ni),
    .main_running_i(main_running_q),
    .main_count_i  (count_q),
    .level_i       (level_i),
    .stamp_toggle_o(ps_toggle),
    .stamp_o       (ps_stamp)
  );

  // ==========================================================================
  // Phase-shifted reset window
  // ==========================================================================
  logic                ps_running;
  logic [SETTLE_W-1:0] settle_q;
  logic                ps_unsafe;

  tmu_sync #(
    .STAGES   (SYNC_STAGES),
    .RESET_VAL(1'b0)
  ) u_sync_ps_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (rst_ps_ni),
    .q_o   (ps_running)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SETTLE_W'(SETTLE_CLOCKS);
    end else if (!ps_running) begin
      settle_q <= SETTLE_W'(SETTLE_CLOCKS);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign ps_unsafe = !ps_running || (settle_q != '0);

  // ==========================================================================
  // Per-line stamp retiming and pairing
  // ==========================================================================
  logic [COARSE_W-1:0] pair_main_d;

  // The counter has advanced PAIR_DELAY - 1 since the rise
  assign pair_main_d = count_q - COARSE_W'(PAIR_DELAY - 1);

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_pair
    // Timed phase-shifted to main path of three quarters, flop to flop
    logic                                            toggle_capture_q;
    logic [              COARSE_W-1:0]               stamp_capture_q;
    logic                                            toggle_seen_q;
    logic                                            arrival;

    // Arrivals of the last HISTORY cycles, most recent first
    logic [               HISTORY-1:0]               history_valid_q;
    logic [               HISTORY-1:0][COARSE_W-1:0] history_stamp_q;

    // Rise pipeline, stage s holds the rise of cycle now - s
    logic [            PAIR_DELAY-1:1]               stage_valid_q;
    logic [            PAIR_DELAY-1:1]               stage_unsafe_q;
    logic [PAIR_DELAY-1:MATCH_STAGE+1]               stage_found_q;
    logic [PAIR_DELAY-1:MATCH_STAGE+1][COARSE_W-1:0] stage_stamp_q;

    logic                                            match_found;
    logic [              COARSE_W-1:0]               match_stamp;

    logic                                            pair_valid_q;
    logic                                            pair_ok_q;
    logic [              COARSE_W-1:0]               pair_main_q;
    logic [              COARSE_W-1:0]               pair_ps_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        toggle_capture_q <= 1'b0;
        stamp_capture_q  <= '0;
        toggle_seen_q    <= 1'b0;
      end else begin
        toggle_capture_q <= ps_toggle[line];
        stamp_capture_q  <= ps_stamp[line];
        toggle_seen_q    <= toggle_capture_q;
      end
    end

    assign arrival = toggle_capture_q ^ toggle_seen_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        history_valid_q <= '0;
        history_stamp_q <= '0;
      end else begin
        history_valid_q <= {history_valid_q[HISTORY-2:0], arrival};
        history_stamp_q <= {history_stamp_q[HISTORY-2:0], stamp_capture_q};
      end
    end

    // Nearest offset first: 0, 1, -1, 2
    always_comb begin
      match_found = 1'b1;
      if (history_valid_q[0]) begin
        match_stamp = history_stamp_q[0];
      end else if (history_valid_q[1]) begin
        match_stamp = history_stamp_q[1];
      end else if (arrival) begin
        match_stamp = stamp_capture_q;
      end else if (history_valid_q[2]) begin
        match_stamp = history_stamp_q[2];
      end else begin
        match_found = 1'b0;
        match_stamp = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q  <= '0;
        stage_unsafe_q <= '0;
        stage_found_q  <= '0;
        stage_stamp_q  <= '0;
      end else begin
        stage_valid_q[1]  <= rise_o[line];
        stage_unsafe_q[1] <= ps_unsafe;
        for (int s = 2; s < PAIR_DELAY; s++) begin
          stage_valid_q[s]  <= stage_valid_q[s-1];
          stage_unsafe_q[s] <= stage_unsafe_q[s-1] || ps_unsafe;
        end
        stage_found_q[MATCH_STAGE+1] <= match_found;
        stage_stamp_q[MATCH_STAGE+1] <= match_stamp;
        for (int s = MATCH_STAGE + 2; s < PAIR_DELAY; s++) begin
          stage_found_q[s] <= stage_found_q[s-1];
          stage_stamp_q[s] <= stage_stamp_q[s-1];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pair_valid_q <= 1'b0;
        pair_ok_q    <= 1'b0;
        pair_main_q  <= '0;
        pair_ps_q    <= '0;
      end else begin
        pair_valid_q <= stage_valid_q[PAIR_DELAY-1];
        pair_ok_q    <= stage_valid_q[PAIR_DELAY-1] && stage_found_q[PAIR_DELAY-1]
            && !stage_unsafe_q[PAIR_DELAY-1] && !ps_unsafe;
        if (stage_valid_q[PAIR_DELAY-1]) begin
          pair_main_q <= pair_main_d;
          pair_ps_q   <= stage_stamp_q[PAIR_DELAY-1];
        end
      end
    end

    assign pair_valid_o[line] = pair_valid_q;
    assign pair_ok_o[line]    = pair_ok_q;
    assign pair_main_o[line]  = STAMP_W'(pair_main_q);
    assign pair_ps_o[line]    = STAMP_W'(pair_ps_q);

    `TMU_ASSERT(a_rise_spacing, rise_o[line] |=> !rise_o[line], clk_i, rst_ni)
    `TMU_ASSERT(a_rise_pairs, rise_o[line] |-> ##PAIR_DELAY pair_valid_o[line], clk_i, rst_ni)
    `TMU_ASSERT(a_pair_from_rise, pair_valid_o[line] |-> $past(rise_o[line], PAIR_DELAY), clk_i,
                rst_ni)
    `TMU_COVER(c_pair_unsafe,
               stage_valid_q[PAIR_DELAY-1] && (stage_unsafe_q[PAIR_DELAY-1] || ps_unsafe), clk_i,
               rst_ni)
    `TMU_ASSERT(a_ok_valid, pair_ok_o[line] |-> pair_valid_o[line], clk_i, rst_ni)
    `TMU_ASSERT(a_pair_main_stamp,
                pair_valid_o[line] |-> pair_main_o[line] == STAMP_W'($past(count_q, PAIR_DELAY)),
                clk_i, rst_ni)
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_width, (COARSE_W >= 4) && (COARSE_W <= STAMP_W))
  `TMU_ASSERT_INIT(a_pair_latency, PAIR_LAT == PAIR_DELAY)
  `TMU_ASSERT(a_count_runs, $past(rst_ni) |-> count_q == $past(count_q) + 1'b1, clk_i, rst_ni)
  `TMU_ASSERT(a_settle_after_ps_reset, !ps_running |=> ps_unsafe [* SETTLE_CLOCKS], clk_i, rst_ni)

endmodule
