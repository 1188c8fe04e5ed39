// ============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 register-file macro
// ============================================================================

module fakeregfile_128x64 #(
    localparam int unsigned WORDS  = 128,
    localparam int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = 7
) (
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[WORDS];

  // Write port
  // Words are written with nonblocking assignments, so a read at the same
  // edge of a shared clock returns the old word.
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (int word = 0; word < WORDS; word++) mem[word] <= 'x;
      end else if (wen_in === 1'b1) begin
        mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
      end else begin
        mem[waddr_in] <= 'x;
      end
    end
  end

  // Read port, holds its word while not enabled
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= (^raddr_in === 1'bx) ? 'x : mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule
