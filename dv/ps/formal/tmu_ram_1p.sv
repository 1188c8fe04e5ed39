// ============================================================================
// tmu_ram_1p.sv : pattern memory stand-in with free read words
// ============================================================================

module tmu_ram_1p
  import tmu_ps_pkg::*;
#(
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

`ifdef FORMAL
  // Left undriven on purpose, the proof script turns it into a free input in
  // every cycle. This covers every memory content and also a word that
  // changes between two reads of one address.
  logic [WIDTH-1:0] free_data;

  assign rdata_o = free_data;
`else
  localparam int unsigned LINES = WIDTH / LINE_W;
  localparam int unsigned CODES_W = PS_PINS * PIN_CODE_W;

  // Random program lines, mostly NEXT, with short loops and near targets
  function automatic ps_line_t random_line();
    ps_line_t    line;
    int unsigned draw;

    line         = '0;
    line.codes   = CODES_W'($urandom);
    line.set     = SET_W'($urandom);
    line.trig    = ($urandom_range(7) == 0);
    line.repeats = ($urandom_range(3) == 0) ? REPEAT_W'($urandom_range(2)) : '0;
    draw         = $urandom_range(199);
    if (draw < 124) begin
      line.op = OP_NEXT;
    end else if (draw < 144) begin
      line.op = OP_JUMP;
    end else if (draw < 160) begin
      line.op = OP_LOOP;
    end else if (draw < 169) begin
      line.op = OP_ENDLOOP;
    end else if (draw < 182) begin
      line.op = OP_CALL;
    end else if (draw < 189) begin
      line.op = OP_RETURN;
    end else if (draw < 194) begin
      line.op = OP_MATCH;
    end else if (draw < 198) begin
      line.op = OP_ENDMATCH;
    end else if (draw < 199) begin
      line.op = OP_END;
    end else begin
      line.op = ps_op_e'(OP_W'($urandom_range(15, 9)));
    end
    if ((line.op == OP_JUMP) || (line.op == OP_CALL)) begin
      line.arg = ARG_W'($urandom_range(PM_LINES - 1));
    end else begin
      line.arg = ARG_W'($urandom_range(3));
    end
    return line;
  endfunction

  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      for (int index = 0; index < LINES; index++) begin
        rdata_q[index*LINE_W+:LINE_W] <= random_line();
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

endmodule
