// ============================================================================
// tmu_stats_acc.sv : wide accumulator with segment carries
// ============================================================================

`include "tmu_assert.svh"

module tmu_stats_acc #(
  parameter  int unsigned WIDTH    = 112,
  parameter  int unsigned SEG_W    = 28,
  localparam int unsigned NUM_SEGS = (WIDTH + SEG_W - 1) / SEG_W
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             clear_i,
  input  logic             add_i,
  input  logic [WIDTH-1:0] addend_i,
  output logic [WIDTH-1:0] sum_o,
  output logic             settled_o
);

  localparam int unsigned PAD_W = NUM_SEGS * SEG_W;

  // Each segment adds its slice of the addend and the carry that the segment
  // below produced in the previous cycle, so no carry crosses a segment within
  // one clock. The stored value equals the sum once every carry is zero.
  logic [NUM_SEGS-1:0][SEG_W-1:0] seg_q;
  logic [NUM_SEGS-1:0]            carry_q;
  logic [NUM_SEGS-1:0][SEG_W-1:0] seg_d;
  logic [NUM_SEGS-1:0]            carry_d;
  logic [   PAD_W-1:0]            addend;
  // The top segment's bits above WIDTH are padding and are never read.
  // verilator lint_off UNUSEDSIGNAL
  logic [   PAD_W-1:0]            total_flat;
  // verilator lint_on UNUSEDSIGNAL

  assign addend = add_i ? PAD_W'(addend_i) : '0;

  // Segment adders
  always_comb begin
    carry_d = '0;
    for (int unsigned seg = 0; seg < NUM_SEGS; seg++) begin
      logic [SEG_W:0] total;
      total = {1'b0, seg_q[seg]} + {1'b0, addend[seg*SEG_W+:SEG_W]} + (SEG_W + 1)'(carry_q[seg]);
      seg_d[seg] = total[SEG_W-1:0];
      if (seg + 1 < NUM_SEGS) begin
        carry_d[seg+1] = total[SEG_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q   <= '0;
      carry_q <= '0;
    end else if (clear_i) begin
      seg_q   <= '0;
      carry_q <= '0;
    end else begin
      seg_q   <= seg_d;
      carry_q <= carry_d;
    end
  end

  assign total_flat = seg_q;
  assign sum_o      = total_flat[WIDTH-1:0];
  assign settled_o  = (carry_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_segments, NUM_SEGS >= 1)
  `TMU_ASSERT(a_no_add_on_clear, clear_i |-> !add_i, clk_i, rst_ni)
  `TMU_ASSERT(a_bottom_carry, carry_q[0] == 1'b0, clk_i, rst_ni)

endmodule
