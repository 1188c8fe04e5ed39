// ============================================================================
// tmu_ps_emit.sv : vector emitter with repeats, pads and END
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_emit
  import tmu_ps_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Run control
  input ps_ctrl_t             ctrl_i,
  input logic     [SET_W-1:0] pad_set_i,

  // Line queue
  input  logic         lq_valid_i,
  input  ps_lq_entry_t lq_entry_i,
  output logic         lq_pop_o,

  // Stop, registered pulse from the tracker
  input logic stop_take_i,

  // Vector stream, from the output register
  output logic       vec_valid_o,
  input  logic       vec_ready_i,
  output ps_vector_t vec_data_o,

  // Tracker entry, valid in the cycle its vector is taken. No vector is
  // loaded while track_full_i is high.
  output ps_track_entry_t track_push_o,
  input  logic            track_full_i,

  // Status
  output logic      [VNUM_W-1:0] vector_count_o,
  output logic                   wrap_o,
  output logic                   end_sent_o,
  output logic                   stopped_o,
  output ps_error_t              pattern_err_o
);

endmodule
