// ============================================================================
// tmu_therm_decoder.sv : pipelined ones count and code checks of a line word
// ============================================================================

`include "tmu_assert.svh"

module tmu_therm_decoder
  import tmu_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [NUM_TAPS-1:0] word_i,
  output logic                anyset_o,
  output logic [ COUNT_W-1:0] count_o,
  output logic                nonmono_o,
  output logic                overrun_o
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam int unsigned GROUP_BITS = 16;
  localparam int unsigned GROUPS = NUM_TAPS / GROUP_BITS;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUP_BITS);
  localparam int unsigned GROUP_COUNT_W = GROUP_IDX_W + 1;
  localparam int unsigned QUARTER_COUNT_W = GROUP_COUNT_W + 2;
  localparam int unsigned TAP_IDX_W = $clog2(NUM_TAPS);
  localparam int unsigned GAP_W = TAP_IDX_W + 1;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned GROUPS_PER_QUARTER = GROUPS / QUARTERS;

  // ==========================================================================
  // Tree helpers
  // ==========================================================================
  function automatic logic [GROUP_COUNT_W-1:0] group_ones(input logic [GROUP_BITS-1:0] bits);
    logic [7:0][1:0] level1;
    logic [3:0][2:0] level2;
    logic [1:0][3:0] level3;
    for (int i = 0; i < 8; i++) begin
      level1[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    end
    for (int i = 0; i < 4; i++) begin
      level2[i] = 3'(level1[2*i]) + 3'(level1[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      level3[i] = 4'(level2[2*i]) + 4'(level2[2*i+1]);
    end
    return GROUP_COUNT_W'(level3[0]) + GROUP_COUNT_W'(level3[1]);
  endfunction

  function automatic logic [GROUP_IDX_W-1:0] lowest_zero(input logic [GROUP_BITS-1:0] bits);
    logic [GROUP_IDX_W-1:0] index;
    index = '0;
    for (int i = GROUP_BITS - 1; i >= 0; i--) begin
      if (!bits[i]) begin
        index = GROUP_IDX_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [GROUP_IDX_W-1:0] highest_one(input logic [GROUP_BITS-1:0] bits);
    logic [GROUP_IDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < GROUP_BITS; i++) begin
      if (bits[i]) begin
        index = GROUP_IDX_W'(i);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Stage 1: per-group counts and edges
  // ==========================================================================
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_d;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_q;
  logic [GROUPS-1:0]                    group_has_zero_d;
  logic [GROUPS-1:0]                    group_has_zero_q;
  logic [GROUPS-1:0]                    group_has_one_d;
  logic [GROUPS-1:0]                    group_has_one_q;
  logic [GROUPS-1:0][  GROUP_IDX_W-1:0] group_first_zero_d;
  logic [GROUPS-1:0][  GROUP_IDX_W-1:0] group_first_zero_q;
  logic [GROUPS-1:0][  GROUP_IDX_W-1:0] group_last_one_d;
  logic [GROUPS-1:0][  GROUP_IDX_W-1:0] group_last_one_q;
  logic                                 anyset_q;
  logic                                 overrun_s1_q;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [GROUP_BITS-1:0] bits;

    assign bits                  = word_i[g*GROUP_BITS+:GROUP_BITS];
    assign group_count_d[g]      = group_ones(bits);
    assign group_has_zero_d[g]   = !(&bits);
    assign group_has_one_d[g]    = |bits;
    assign group_first_zero_d[g] = lowest_zero(bits);
    assign group_last_one_d[g]   = highest_one(bits);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anyset_q           <= 1'b0;
      overrun_s1_q       <= 1'b0;
      group_count_q      <= '0;
      group_has_zero_q   <= '0;
      group_has_one_q    <= '0;
      group_first_zero_q <= '0;
      group_last_one_q   <= '0;
    end else begin
      anyset_q           <= |word_i;
      overrun_s1_q       <= word_i[NUM_TAPS-1];
      group_count_q      <= group_count_d;
      group_has_zero_q   <= group_has_zero_d;
      group_has_one_q    <= group_has_one_d;
      group_first_zero_q <= group_first_zero_d;
      group_last_one_q   <= group_last_one_d;
    end
  end

  // ==========================================================================
  // Stage 2: quarter sums, word edges
  // ==========================================================================
  logic [ QUARTERS-1:0][QUARTER_COUNT_W-1:0] quarter_count_d;
  logic [ QUARTERS-1:0][QUARTER_COUNT_W-1:0] quarter_count_q;
  logic                                      zero_found_d;
  logic                                      zero_found_q;
  logic                                      one_found_d;
  logic                                      one_found_q;
  logic [TAP_IDX_W-1:0]                      first_zero_d;
  logic [TAP_IDX_W-1:0]                      first_zero_q;
  logic [TAP_IDX_W-1:0]                      last_one_d;
  logic [TAP_IDX_W-1:0]                      last_one_q;
  logic                                      overrun_s2_q;

  for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter
    logic [QUARTER_COUNT_W-2:0] pair_low;
    logic [QUARTER_COUNT_W-2:0] pair_high;

    assign pair_low = (QUARTER_COUNT_W - 1)'(group_count_q[GROUPS_PER_QUARTER*q])
        + (QUARTER_COUNT_W - 1)'(group_count_q[GROUPS_PER_QUARTER*q+1]);
    assign pair_high = (QUARTER_COUNT_W - 1)'(group_count_q[GROUPS_PER_QUARTER*q+2])
        + (QUARTER_COUNT_W - 1)'(group_count_q[GROUPS_PER_QUARTER*q+3]);
    assign quarter_count_d[q] = QUARTER_COUNT_W'(pair_low) + QUARTER_COUNT_W'(pair_high);
  end

  // Lowest group with a zero, highest group with a one
  always_comb begin
    zero_found_d = |group_has_zero_q;
    one_found_d  = |group_has_one_q;
    first_zero_d = '0;
    last_one_d   = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_has_zero_q[g]) begin
        first_zero_d = {(TAP_IDX_W - GROUP_IDX_W)'(g), group_first_zero_q[g]};
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (group_has_one_q[g]) begin
        last_one_d = {(TAP_IDX_W - GROUP_IDX_W)'(g), group_last_one_q[g]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quarter_count_q <= '0;
      zero_found_q    <= 1'b0;
      one_found_q     <= 1'b0;
      first_zero_q    <= '0;
      last_one_q      <= '0;
      overrun_s2_q    <= 1'b0;
    end else begin
      quarter_count_q <= quarter_count_d;
      zero_found_q    <= zero_found_d;
      one_found_q     <= one_found_d;
      first_zero_q    <= first_zero_d;
      last_one_q      <= last_one_d;
      overrun_s2_q    <= overrun_s1_q;
    end
  end

  // ==========================================================================
  // Stage 3: total count and window check
  // ==========================================================================
  logic [COUNT_W-1:0] half_low;
  logic [COUNT_W-1:0] half_high;
  logic [COUNT_W-1:0] count_d;
  logic [  GAP_W-1:0] gap;
  logic               nonmono_d;
  logic [COUNT_W-1:0] count_q;
  logic               nonmono_q;
  logic               overrun_q;

  assign half_low = COUNT_W'(quarter_count_q[0]) + COUNT_W'(quarter_count_q[1]);
  assign half_high = COUNT_W'(quarter_count_q[2]) + COUNT_W'(quarter_count_q[3]);
  assign count_d = half_low + half_high;

  // Signed distance from the lowest zero to the highest one
  assign gap = GAP_W'(last_one_q) - GAP_W'(first_zero_q);
  assign nonmono_d = zero_found_q && one_found_q && !gap[GAP_W-1] && (gap > GAP_W'(NONMONO_WINDOW));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      nonmono_q <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      count_q   <= count_d;
      nonmono_q <= nonmono_d;
      overrun_q <= overrun_s2_q;
    end
  end

  assign anyset_o  = anyset_q;
  assign count_o   = count_q;
  assign nonmono_o = nonmono_q;
  assign overrun_o = overrun_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_geometry, (GROUPS == 16) && (QUARTERS * GROUPS_PER_QUARTER == GROUPS))
  `TMU_ASSERT_INIT(a_latency, DEC_LAT == 3)
  `TMU_ASSERT(a_count_range, count_o <= COUNT_W'(NUM_TAPS), clk_i, rst_ni)
  `TMU_ASSERT(a_count_anyset, (count_o != '0) == $past(anyset_o, 2), clk_i, rst_ni)
  `TMU_ASSERT(a_overrun_count, overrun_o |-> count_o != '0, clk_i, rst_ni)
  `TMU_ASSERT(a_nonmono_count, nonmono_o |-> (count_o != '0) && (count_o != COUNT_W'(NUM_TAPS)),
              clk_i, rst_ni)

endmodule
