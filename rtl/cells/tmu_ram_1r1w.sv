// ============================================================================
// tmu_ram_1r1w.sv : one-read one-write RAM wrapper, one-cycle read
// ============================================================================

`include "tmu_assert.svh"

module tmu_ram_1r1w #(
  parameter  int unsigned DEPTH  = 128,
  parameter  int unsigned WIDTH  = 48,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [ WIDTH-1:0] rdata_o
);

  // A read of the address written in the same cycle returns the old word.
  // Callers forward the new value themselves.

`ifdef TMU_USE_MACROS
  // ASAP7 register-file macro, 128 words of 64 bits
  localparam int unsigned MACRO_W = 64;

  logic [MACRO_W-1:0] macro_rdata;

  fakeregfile_128x64 u_macro (
    .wclk     (clk_i),
    .wen_in   (we_i),
    .waddr_in (waddr_i),
    .wdata_in (MACRO_W'(wdata_i)),
    .wmask_in ({MACRO_W{1'b1}}),
    .rclk     (clk_i),
    .ren_in   (re_i),
    .raddr_in (raddr_i),
    .rdata_out(macro_rdata)
  );

  assign rdata_o = macro_rdata[WIDTH-1:0];

  `TMU_ASSERT_INIT(a_macro_fit, DEPTH == 128 && WIDTH <= MACRO_W)
`else
  // Simulation model
  logic [WIDTH-1:0] mem_q   [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;
`endif

endmodule
