// ============================================================================
// tb_ps_stub.sv : vector source standing in for one sequencer
// ============================================================================

`timescale 1fs / 1fs

module tb_ps_stub
  import tb_ps_pkg::*;
#(
  parameter int unsigned INSTANCE = 0
) (
  output logic              vec_valid_o,
  output logic [WORD_W-1:0] vec_data_o,
  input  logic              vec_ready_i
);

  int next_index;
  bit taken;

  function automatic void init();
    next_index  = 0;
    taken       = 1'b0;
    vec_valid_o = 1'b0;
    vec_data_o  = '0;
  endfunction

  // Early in each cycle
  function automatic void drive(longint cycle);
    if (taken) begin
      vec_valid_o = 1'b0;
      vec_data_o  = '0;
      taken       = 1'b0;
    end
    if (!vec_valid_o && next_index < vec_q[INSTANCE].size() &&
        vec_q[INSTANCE][next_index].cycle <= cycle) begin
      vec_valid_o = 1'b1;
      vec_data_o  = WORD_W'(vec_q[INSTANCE][next_index].word);
    end
  endfunction

  // Late in each cycle; the vector is taken at the next edge
  function automatic void sample (longint cycle);
    if (!vec_valid_o || !vec_ready_i) return;
    next_index++;
    taken = 1'b1;
  endfunction

endmodule
