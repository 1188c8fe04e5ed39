// ============================================================================
// tmu_ram_1p.sv : single-port RAM wrapper, one-cycle read
// ============================================================================

`include "tmu_assert.svh"

module tmu_ram_1p #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 18,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              en_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

`ifdef TMU_USE_MACROS
  if (DEPTH == 64) begin : g_macro_64
    // ASAP7 macro, 64 words of 256 bits
    localparam int unsigned MACRO_W = 256;

    logic [MACRO_W-1:0] macro_rdata;

    fakeram7_64x256 u_macro (
      .clk    (clk_i),
      .ce_in  (en_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (MACRO_W'(wdata_i)),
      .rd_out (macro_rdata)
    );

    assign rdata_o = macro_rdata[WIDTH-1:0];

    `TMU_ASSERT_INIT(a_macro_fit, WIDTH <= MACRO_W)
  end else if (DEPTH == 256 && WIDTH > 64) begin : g_macro_256x256
    // ASAP7 macro, 256 words of 256 bits
    localparam int unsigned MACRO_W = 256;

    logic [MACRO_W-1:0] macro_rdata;

    fakeram7_256x256 u_macro (
      .clk    (clk_i),
      .ce_in  (en_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (MACRO_W'(wdata_i)),
      .rd_out (macro_rdata)
    );

    assign rdata_o = macro_rdata[WIDTH-1:0];

    `TMU_ASSERT_INIT(a_macro_fit, WIDTH <= MACRO_W)
  end else if (DEPTH == 256 && WIDTH > 32) begin : g_macro_256x64
    // Two ASAP7 macros of 256 words of 32 bits, side by side
    localparam int unsigned MACRO_W = 32;
    localparam int unsigned PAIR_W = 2 * MACRO_W;

    logic [PAIR_W-1:0] pair_wdata;
    logic [PAIR_W-1:0] pair_rdata;

    assign pair_wdata = PAIR_W'(wdata_i);

    for (genvar half = 0; half < 2; half++) begin : g_half
      fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (en_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (pair_wdata[half*MACRO_W+:MACRO_W]),
        .rd_out (pair_rdata[half*MACRO_W+:MACRO_W])
      );
    end

    assign rdata_o = pair_rdata[WIDTH-1:0];

    `TMU_ASSERT_INIT(a_macro_fit, WIDTH <= PAIR_W)
  end else begin : g_macro_256
    // ASAP7 macro, 256 words of 32 bits
    localparam int unsigned MACRO_W = 32;

    logic [MACRO_W-1:0] macro_rdata;

    fakeram7_256x32 u_macro (
      .clk    (clk_i),
      .ce_in  (en_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (MACRO_W'(wdata_i)),
      .rd_out (macro_rdata)
    );

    assign rdata_o = macro_rdata[WIDTH-1:0];

    `TMU_ASSERT_INIT(a_macro_fit, DEPTH == 256 && WIDTH <= MACRO_W)
  end
`else
  // Simulation model
  logic [WIDTH-1:0] mem_q   [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

endmodule
