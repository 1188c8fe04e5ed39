// ============================================================================
// tmu_ps_track.sv : in-flight tracker, result checks, match and stop
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_track
  import tmu_ps_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Run control
  input ps_ctrl_t ctrl_i,
  input logic     local_mode_i,
  input logic     stop_on_fail_i,

  // Entries from the emitter. track_full_o is high while 63 or 64 entries
  // are held, so the vector in the emitter's output register always has room.
  input  ps_track_entry_t track_push_i,
  output logic            track_full_o,

  // Result stream, no backpressure
  input logic       res_valid_i,
  input ps_result_t res_data_i,
  input logic       res_last_i,

  // Match verdict out, chip decision in
  output logic verdict_ready_o,
  output logic verdict_pass_o,
  input  logic decision_valid_i,
  input  logic decision_pass_i,

  // Stop request out, chip stop in
  output logic stop_req_o,
  input  logic stop_i,

  // Decisions taken, registered one-cycle pulses to fetch and emitter
  output ps_decision_t decision_o,
  output logic         stop_take_o,

  // Failing vectors and match timeouts, registered
  output ps_fail_t fail_o,

  // Status
  output logic      [VNUM_W-1:0] result_count_o,
  output logic                   match_wait_o,
  output logic                   run_done_o,
  output ps_error_t              result_err_o,
  output ps_error_t              timeout_err_o
);

endmodule
