// ============================================================================
// fakeram7_256x256.sv : simulation model of the ASAP7 single-port RAM macro
// ============================================================================

module fakeram7_256x256 #(
    localparam int unsigned WORDS  = 256,
    localparam int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[WORDS];

  // Write one word, or every word when the address is unknown
  task automatic store(input logic [ADDR_W-1:0] addr, input logic [WIDTH-1:0] data);
    if (^addr === 1'bx) begin
      for (int word = 0; word < WORDS; word++) mem[word] <= 'x;
    end else begin
      mem[addr] <= data;
    end
  endtask

  // The read port keeps its word through a write and an idle cycle, as the
  // wrapper's own RTL model does. The library gives no read-during-write value.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= (^addr_in === 1'bx) ? 'x : mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      store(addr_in, wd_in);
    end else if (ce_in !== 1'b0) begin
      // An unknown enable or write loses the port and the addressed word
      rd_out <= 'x;
      store(addr_in, 'x);
    end
  end

endmodule
