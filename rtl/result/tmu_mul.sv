// ============================================================================
// tmu_mul.sv : pipelined multiplier with carry-save reduction
// ============================================================================

`include "tmu_assert.svh"

module tmu_mul #(
  parameter  int unsigned A_W        = 42,
  parameter  int unsigned B_W        = 32,
  parameter  bit          A_SIGNED   = 1'b1,
  parameter  bit          B_SIGNED   = 1'b0,
  parameter  int unsigned ADD_STAGES = 2,
  parameter  int unsigned SIDE_W     = 1,
  localparam int unsigned P_W        = A_W + B_W,
  localparam int unsigned LATENCY    = 3 + ADD_STAGES
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              valid_i,
  input  logic [   A_W-1:0] a_i,
  input  logic [   B_W-1:0] b_i,
  input  logic [SIDE_W-1:0] side_i,
  output logic              valid_o,
  output logic [   P_W-1:0] p_o,
  output logic [SIDE_W-1:0] side_o
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam int unsigned DIGIT_W = 16;
  localparam int unsigned A_DIGITS = (A_W + DIGIT_W - 1) / DIGIT_W;
  localparam int unsigned B_DIGITS = (B_W + DIGIT_W - 1) / DIGIT_W;
  localparam int unsigned A_PAD_W = A_DIGITS * DIGIT_W;
  localparam int unsigned B_PAD_W = B_DIGITS * DIGIT_W;
  localparam int unsigned PP_W = 2 * (DIGIT_W + 1);
  localparam int unsigned NUM_PP = A_DIGITS * B_DIGITS;
  localparam int unsigned SLICE_W = (P_W + ADD_STAGES - 1) / ADD_STAGES;
  localparam int unsigned SUM_W = SLICE_W * ADD_STAGES;

  function automatic int unsigned rows_after(input int unsigned rows, input int unsigned levels);
    int unsigned remaining;
    remaining = rows;
    for (int unsigned level = 0; level < levels; level++) begin
      if (remaining > 2) begin
        remaining = (remaining / 3) * 2 + (remaining % 3);
      end
    end
    return remaining;
  endfunction

  function automatic int unsigned csa_levels(input int unsigned rows);
    int unsigned remaining;
    int unsigned levels;
    remaining = rows;
    levels    = 0;
    while (remaining > 2) begin
      remaining = (remaining / 3) * 2 + (remaining % 3);
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = csa_levels(NUM_PP);

  // ==========================================================================
  // Stage 1: operands
  // ==========================================================================
  logic [A_PAD_W-1:0] a_q;
  logic [B_PAD_W-1:0] b_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      a_q <= A_SIGNED ? A_PAD_W'($signed(a_i)) : A_PAD_W'(a_i);
      b_q <= B_SIGNED ? B_PAD_W'($signed(b_i)) : B_PAD_W'(b_i);
    end
  end

  // ==========================================================================
  // Stage 2: digit partial products
  // ==========================================================================
  // Every digit is widened to a signed DIGIT_W+1 bit value. Only the top digit
  // of a signed operand carries its sign, the others are zero-extended.
  logic signed [PP_W-1:0] pp_q[NUM_PP];

  for (genvar i = 0; i < A_DIGITS; i++) begin : g_pp_a
    for (genvar j = 0; j < B_DIGITS; j++) begin : g_pp_b
      logic                    a_ext;
      logic                    b_ext;
      logic signed [DIGIT_W:0] a_digit;
      logic signed [DIGIT_W:0] b_digit;

      assign a_ext   = (A_SIGNED && (i == A_DIGITS - 1)) ? a_q[A_PAD_W-1] : 1'b0;
      assign b_ext   = (B_SIGNED && (j == B_DIGITS - 1)) ? b_q[B_PAD_W-1] : 1'b0;
      assign a_digit = {a_ext, a_q[i*DIGIT_W+:DIGIT_W]};
      assign b_digit = {b_ext, b_q[j*DIGIT_W+:DIGIT_W]};

      always_ff @(posedge clk_i) begin
        pp_q[i*B_DIGITS+j] <= a_digit * b_digit;
      end
    end
  end

  // ==========================================================================
  // Stage 3: carry-save reduction to two rows
  // ==========================================================================
  logic [P_W-1:0] pp_rows   [NUM_PP];
  logic [P_W-1:0] final_rows[NUM_PP];

  for (genvar i = 0; i < A_DIGITS; i++) begin : g_row_a
    for (genvar j = 0; j < B_DIGITS; j++) begin : g_row_b
      localparam int unsigned OFFSET = (i + j) * DIGIT_W;
      assign pp_rows[i*B_DIGITS+j] = P_W'({{P_W{pp_q[i*B_DIGITS+j][PP_W-1]}}, pp_q[i*B_DIGITS+j]}
                                          << OFFSET);
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned ROWS_IN = rows_after(NUM_PP, level);
    localparam int unsigned GROUPS = ROWS_IN / 3;
    localparam int unsigned ROWS_OUT = rows_after(NUM_PP, level + 1);

    logic [P_W-1:0] rows_in [NUM_PP];
    logic [P_W-1:0] rows_out[NUM_PP];

    if (level == 0) begin : g_first
      assign rows_in = pp_rows;
    end else begin : g_next
      assign rows_in = g_level[level-1].rows_out;
    end

    for (genvar row = 0; row < NUM_PP; row++) begin : g_out
      if (row < 2 * GROUPS) begin : g_csa
        localparam int unsigned BASE = 3 * (row / 2);
        if (row % 2 == 0) begin : g_sum
          assign rows_out[row] = rows_in[BASE] ^ rows_in[BASE+1] ^ rows_in[BASE+2];
        end else begin : g_carry
          assign rows_out[row] = P_W'({
            (rows_in[BASE] & rows_in[BASE+1])
              | (rows_in[BASE] & rows_in[BASE+2]) | (rows_in[BASE+1] & rows_in[BASE+2]),
            1'b0
          });
        end
      end else if (row < ROWS_OUT) begin : g_pass
        assign rows_out[row] = rows_in[row+GROUPS];
      end else begin : g_unused
        assign rows_out[row] = '0;
      end
    end
  end

  if (LEVELS == 0) begin : g_no_csa
    assign final_rows = pp_rows;
  end else begin : g_csa_out
    assign final_rows = g_level[LEVELS-1].rows_out;
  end

  logic [SUM_W-1:0] sum_row_q;
  logic [SUM_W-1:0] carry_row_q;

  always_ff @(posedge clk_i) begin
    sum_row_q <= SUM_W'(final_rows[0]);
  end

  if (NUM_PP > 1) begin : g_two_rows
    always_ff @(posedge clk_i) begin
      carry_row_q <= SUM_W'(final_rows[1]);
    end
  end else begin : g_one_row
    assign carry_row_q = '0;
  end

  // ==========================================================================
  // Stages 4 on: carry-propagate add in slices
  // ==========================================================================
  // Each stage adds the lowest slice of both rows, shifts the rows down by one
  // slice and shifts the slice sum into the top of the result.
  logic [ADD_STAGES-1:0][SUM_W-1:0] stage_sum;
  logic [ADD_STAGES-1:0][SUM_W-1:0] stage_carry;
  logic [ADD_STAGES-1:0]            stage_cin;
  logic [  ADD_STAGES:0][SUM_W-1:0] stage_result;

  assign stage_sum[0]    = sum_row_q;
  assign stage_carry[0]  = carry_row_q;
  assign stage_cin[0]    = 1'b0;
  assign stage_result[0] = '0;

  for (genvar stage = 0; stage < ADD_STAGES; stage++) begin : g_add
    logic [SUM_W-1:0] result_q;

    if (stage < ADD_STAGES - 1) begin : g_middle
      logic [SLICE_W:0] slice;
      logic [SUM_W-1:0] sum_q;
      logic [SUM_W-1:0] carry_q;
      logic             cin_q;

      assign slice = {1'b0, stage_sum[stage][SLICE_W-1:0]}
          + {1'b0, stage_carry[stage][SLICE_W-1:0]} + (SLICE_W + 1)'(stage_cin[stage]);

      always_ff @(posedge clk_i) begin
        sum_q    <= {SLICE_W'(0), stage_sum[stage][SUM_W-1:SLICE_W]};
        carry_q  <= {SLICE_W'(0), stage_carry[stage][SUM_W-1:SLICE_W]};
        cin_q    <= slice[SLICE_W];
        result_q <= {slice[SLICE_W-1:0], stage_result[stage][SUM_W-1:SLICE_W]};
      end

      assign stage_sum[stage+1]   = sum_q;
      assign stage_carry[stage+1] = carry_q;
      assign stage_cin[stage+1]   = cin_q;
    end else begin : g_last
      logic [SLICE_W-1:0] slice;

      assign slice = stage_sum[stage][SLICE_W-1:0] + stage_carry[stage][SLICE_W-1:0]
          + SLICE_W'(stage_cin[stage]);

      always_ff @(posedge clk_i) begin
        result_q <= {slice, stage_result[stage][SUM_W-1:SLICE_W]};
      end
    end

    assign stage_result[stage+1] = result_q;
  end

  assign p_o = stage_result[ADD_STAGES][P_W-1:0];

  // ==========================================================================
  // Valid and side band
  // ==========================================================================
  logic [LATENCY-1:0] valid_q;
  logic [ SIDE_W-1:0] side_q  [LATENCY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q[0] <= side_i;
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
  end

  assign valid_o = valid_q[LATENCY-1];
  assign side_o  = side_q[LATENCY-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_params, (A_W >= 2) && (B_W >= 2) && (ADD_STAGES >= 1))
  `TMU_ASSERT(a_latency, valid_i |-> ##LATENCY valid_o, clk_i, rst_ni)

endmodule
