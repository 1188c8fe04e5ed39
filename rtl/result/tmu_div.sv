// ============================================================================
// tmu_div.sv : radix-4 unsigned divider with rounded quotient
// ============================================================================

`include "tmu_assert.svh"

module tmu_div #(
  parameter int unsigned NUM_W = 66,
  parameter int unsigned DEN_W = 48,
  parameter int unsigned QUO_W = 48
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [NUM_W-1:0] num_i,
  input  logic [DEN_W-1:0] den_i,
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [QUO_W-1:0] quot_o,
  output logic             overflow_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // The divider computes floor(2 num / den) with one quotient bit more than
  // QUO_W and rounds it with a final increment.
  localparam int unsigned DBL_W = NUM_W + 1;
  localparam int unsigned MAX_STEPS = (QUO_W + 2) / 2;
  localparam int unsigned RAW_W = 2 * MAX_STEPS;
  localparam int unsigned STEP_W = $clog2(MAX_STEPS + 1);
  localparam int unsigned LEN_W = $clog2(DBL_W + 1) + 1;
  localparam int unsigned TRIAL_W = DEN_W + 3;
  localparam int unsigned SPREAD_W = DEN_W + RAW_W;

  typedef enum logic [2:0] {
    S_IDLE  = 3'd0,
    S_PREP  = 3'd1,
    S_NORM  = 3'd2,
    S_ITER  = 3'd3,
    S_ROUND = 3'd4,
    S_DONE  = 3'd5
  } state_e;

  function automatic logic [LEN_W-1:0] bit_length(input logic [DBL_W-1:0] value);
    logic [LEN_W-1:0] length;
    length = '0;
    for (int unsigned i = 0; i < DBL_W; i++) begin
      if (value[i]) begin
        length = LEN_W'(i + 1);
      end
    end
    return length;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  state_e                     state_q;
  logic        [   NUM_W-1:0] num_q;
  logic        [   DEN_W-1:0] den_q;
  logic        [   DEN_W+1:0] den3_q;
  logic        [  STEP_W-1:0] steps_q;
  logic        [   DEN_W-1:0] rem_q;
  logic        [   RAW_W-1:0] bits_q;
  logic        [   RAW_W-1:0] raw_q;
  logic                       overflow_q;
  logic        [   QUO_W-1:0] quot_q;
  logic                       quot_overflow_q;

  logic        [   DBL_W-1:0] dividend;
  logic        [   LEN_W-1:0] dividend_len;
  logic        [   LEN_W-1:0] divisor_len;
  logic signed [     LEN_W:0] needed_bits;
  logic signed [     LEN_W:0] needed_pairs;
  logic        [  STEP_W-1:0] steps;
  logic        [SPREAD_W-1:0] spread;
  logic                       early_overflow;

  assign dividend = {num_q, 1'b0};

  // ==========================================================================
  // Normalization
  // ==========================================================================
  // Only as many radix-4 steps are run as the operand lengths can need, so
  // small ratios finish early. The first partial remainder is the dividend
  // shifted right by twice the step count, which is below the divisor.
  assign dividend_len = bit_length(dividend);
  assign divisor_len = bit_length(DBL_W'(den_q));
  assign needed_bits = $signed(
      {1'b0, dividend_len}
  ) - $signed(
      {1'b0, divisor_len}
  ) + (LEN_W + 1)'(1);
  assign needed_pairs = needed_bits + (LEN_W + 1)'(1);

  always_comb begin
    if (needed_bits <= 0) begin
      steps = '0;
    end else if (needed_bits >= $signed((LEN_W + 1)'(RAW_W))) begin
      steps = STEP_W'(MAX_STEPS);
    end else begin
      steps = STEP_W'(needed_pairs >>> 1);
    end
  end

  assign spread         = SPREAD_W'({dividend, RAW_W'(0)} >> {steps_q, 1'b0});
  assign early_overflow = (den_q == '0) || ((dividend >> RAW_W) >= DBL_W'(den_q));

  // ==========================================================================
  // Radix-4 step
  // ==========================================================================
  // Three trial subtractions run in parallel against den, 2 den and 3 den.
  logic [TRIAL_W-1:0] trial;
  logic [TRIAL_W-1:0] diff1;
  logic [TRIAL_W-1:0] diff2;
  logic [TRIAL_W-1:0] diff3;
  logic [        1:0] digit;
  logic [  DEN_W-1:0] rem_next;

  assign trial = TRIAL_W'({rem_q, bits_q[RAW_W-1-:2]});
  assign diff1 = trial - TRIAL_W'(den_q);
  assign diff2 = trial - TRIAL_W'({den_q, 1'b0});
  assign diff3 = trial - TRIAL_W'(den3_q);

  always_comb begin
    if (!diff3[TRIAL_W-1]) begin
      digit    = 2'd3;
      rem_next = diff3[DEN_W-1:0];
    end else if (!diff2[TRIAL_W-1]) begin
      digit    = 2'd2;
      rem_next = diff2[DEN_W-1:0];
    end else if (!diff1[TRIAL_W-1]) begin
      digit    = 2'd1;
      rem_next = diff1[DEN_W-1:0];
    end else begin
      digit    = 2'd0;
      rem_next = trial[DEN_W-1:0];
    end
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================
  logic [RAW_W-1:0] rounded;
  logic             round_overflow;

  assign rounded        = RAW_W'(raw_q[RAW_W-1:1]) + RAW_W'(raw_q[0]);
  assign round_overflow = overflow_q || (rounded[RAW_W-1:QUO_W] != '0);

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (in_valid_i) begin
            state_q <= S_PREP;
          end
        end
        S_PREP: begin
          state_q <= S_NORM;
        end
        S_NORM: begin
          if (early_overflow || (steps_q == '0)) begin
            state_q <= S_ROUND;
          end else begin
            state_q <= S_ITER;
          end
        end
        S_ITER: begin
          if (steps_q == STEP_W'(1)) begin
            state_q <= S_ROUND;
          end
        end
        S_ROUND: begin
          state_q <= S_DONE;
        end
        S_DONE: begin
          if (out_ready_i) begin
            state_q <= S_IDLE;
          end
        end
        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  // Datapath
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      S_IDLE: begin
        num_q <= num_i;
        den_q <= den_i;
      end
      S_PREP: begin
        steps_q <= steps;
        den3_q  <= (DEN_W + 2)'(den_q) + (DEN_W + 2)'({den_q, 1'b0});
      end
      S_NORM: begin
        rem_q      <= spread[RAW_W+:DEN_W];
        bits_q     <= spread[RAW_W-1:0];
        raw_q      <= '0;
        overflow_q <= early_overflow;
      end
      S_ITER: begin
        rem_q   <= rem_next;
        bits_q  <= {bits_q[RAW_W-3:0], 2'b00};
        raw_q   <= {raw_q[RAW_W-3:0], digit};
        steps_q <= steps_q - 1'b1;
      end
      S_ROUND: begin
        quot_q          <= round_overflow ? '0 : rounded[QUO_W-1:0];
        quot_overflow_q <= round_overflow;
      end
      default: begin
      end
    endcase
  end

  assign in_ready_o  = (state_q == S_IDLE);
  assign out_valid_o = (state_q == S_DONE);
  assign quot_o      = quot_q;
  assign overflow_o  = quot_overflow_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_params, (DBL_W >= DEN_W) && (QUO_W >= 2) && (RAW_W > QUO_W))
  `TMU_ASSERT(a_in_hold, in_valid_i && !in_ready_o |=> in_valid_i, clk_i, rst_ni)
  `TMU_ASSERT(a_out_hold, out_valid_o && !out_ready_i |=> out_valid_o && $stable(quot_o) && $stable
                          (overflow_o), clk_i, rst_ni)
  `TMU_ASSERT(a_rem_below_den, (state_q == S_ITER) |-> (rem_q < den_q), clk_i, rst_ni)
  `TMU_ASSERT(a_steps_live, (state_q == S_ITER) |-> (steps_q != '0), clk_i, rst_ni)
  `TMU_COVER(c_overflow, out_valid_o && overflow_o, clk_i, rst_ni)
  `TMU_COVER(c_out_stall, out_valid_o && !out_ready_i, clk_i, rst_ni)

endmodule
