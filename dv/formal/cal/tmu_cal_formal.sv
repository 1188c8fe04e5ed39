// ============================================================================
// tmu_cal_formal.sv : proof harness of the calibration table swap
// ============================================================================

module tmu_cal_formal
  import tmu_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              start_i,
    input logic                              stop_i,
    input logic                              swap_i,
    input logic                              continuous_i,
    input logic                              report_i,
    input logic [TAP_NOM_W-1:0]              tap_nominal_i,
    input logic                              grant_i,
    input logic [NUM_LINES-1:0][COUNT_W-1:0] dec_count_i,
    input logic                              job_boundary_i,
    input logic                              lookup_idle_i,
    input logic                              lookup_valid_i,
    input logic [NUM_LINES-1:0][COUNT_W-1:0] lookup_count_i,
    input logic                              rec_ready_i,
    input logic                              rec_held_i
);

  localparam int unsigned HITS_LOG2 = 16;

  tmu_cal_status_t                             status;
  logic            [   HITS_W-1:0]             hits;
  logic                                        done;
  logic                                        want;
  logic                                        swap_pending;
  logic            [NUM_LINES-1:0][FINE_W-1:0] lookup_fine;
  logic                                        rec_valid;
  logic            [         63:0]             rec_data;
  logic                                        rec_last;

  tmu_cal #(
      .HITS_LOG2(HITS_LOG2)
  ) u_cal (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .stop_i        (stop_i),
      .swap_i        (swap_i),
      .continuous_i  (continuous_i),
      .report_i      (report_i),
      .tap_nominal_i (tap_nominal_i),
      .status_o      (status),
      .hits_o        (hits),
      .done_o        (done),
      .want_o        (want),
      .grant_i       (grant_i),
      .dec_count_i   (dec_count_i),
      .swap_pending_o(swap_pending),
      .job_boundary_i(job_boundary_i),
      .lookup_idle_i (lookup_idle_i),
      .lookup_valid_i(lookup_valid_i),
      .lookup_count_i(lookup_count_i),
      .lookup_fine_o (lookup_fine),
      .rec_valid_o   (rec_valid),
      .rec_data_o    (rec_data),
      .rec_last_o    (rec_last),
      .rec_ready_i   (rec_ready_i),
      .rec_held_i    (rec_held_i)
  );

  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

endmodule
