// ============================================================================
// tmu_top.sv : parameterized shell around the synthesized netlist
// ============================================================================

module tmu_top
  import tmu_pkg::*;
#(
    parameter int unsigned COARSE_W      = 24,
    parameter int unsigned CAL_HITS_LOG2 = 23
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clk_ps_i,
    input  logic                                  rst_ps_ni,
    input  logic                                  psel_i,
    input  logic                                  penable_i,
    input  logic                                  pwrite_i,
    input  logic [  APB_ADDR_W-1:0]               paddr_i,
    input  logic [  APB_DATA_W-1:0]               pwdata_i,
    input  logic [APB_DATA_W/8-1:0]               pstrb_i,
    input  logic [             2:0]               pprot_i,
    output logic                                  pready_o,
    output logic [  APB_DATA_W-1:0]               prdata_o,
    output logic                                  pslverr_o,
    output logic                                  tvalid_o,
    input  logic                                  tready_i,
    output logic [            63:0]               tdata_o,
    output logic                                  tlast_o,
    input  logic                                  trigger_i,
    output logic                                  irq_o,
    output logic [   NUM_LINES-1:0][  CHAN_W-1:0] line_sel_o,
    output logic [   NUM_LINES-1:0]               line_invert_o,
    output logic [   NUM_LINES-1:0]               line_osc_o,
    output logic [   NUM_LINES-1:0]               line_clear_o,
    input  logic [   NUM_LINES-1:0][NUM_TAPS-1:0] line_word_i,
    input  logic [   NUM_LINES-1:0]               line_level_i
);

  // make synth-tmu keeps the parameter defaults of the RTL top
  localparam int unsigned NETLIST_COARSE_W = 24;
  localparam int unsigned NETLIST_CAL_HITS_LOG2 = 23;

  if (COARSE_W != NETLIST_COARSE_W || CAL_HITS_LOG2 != NETLIST_CAL_HITS_LOG2) begin : g_build_check
    $fatal(
        1,
        "tmu_top: the netlist is built for COARSE_W %0d and CAL_HITS_LOG2 %0d, not %0d and %0d",
        NETLIST_COARSE_W,
        NETLIST_CAL_HITS_LOG2,
        COARSE_W,
        CAL_HITS_LOG2
    );
  end

  // ==========================================================================
  // Netlist
  // ==========================================================================
  tmu_top_netlist u_netlist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clk_ps_i     (clk_ps_i),
      .rst_ps_ni    (rst_ps_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .pready_o     (pready_o),
      .prdata_o     (prdata_o),
      .pslverr_o    (pslverr_o),
      .tvalid_o     (tvalid_o),
      .tready_i     (tready_i),
      .tdata_o      (tdata_o),
      .tlast_o      (tlast_o),
      .trigger_i    (trigger_i),
      .irq_o        (irq_o),
      .line_sel_o   (line_sel_o),
      .line_invert_o(line_invert_o),
      .line_osc_o   (line_osc_o),
      .line_clear_o (line_clear_o),
      .line_word_i  (line_word_i),
      .line_level_i (line_level_i)
  );

  // ==========================================================================
  // Stamp pairs for the testbench
  // ==========================================================================
  // The top-level testbench counts clean stamp pairs for coverage through
  // these two signals. The netlist keeps no named net for them, so they are
  // tied low and that count reads zero. No check depends on it.
  logic [NUM_LINES-1:0] pair_valid;
  logic [NUM_LINES-1:0] pair_ok;

  assign pair_valid = '0;
  assign pair_ok    = '0;

endmodule
