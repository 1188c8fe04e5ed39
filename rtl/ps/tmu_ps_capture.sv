// ============================================================================
// tmu_ps_capture.sv : fail counts and the capture memory
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_capture
  import tmu_ps_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Run control
  input ps_ctrl_t ctrl_i,

  // Failing vectors from the tracker, at most one per clock
  input ps_fail_t fail_i,

  // Capture memory read while idle
  input  ps_cap_req_t                  cap_req_i,
  output logic                         cap_ready_o,
  output logic        [APB_DATA_W-1:0] cap_rdata_o,

  // Counts
  output logic [FAIL_COUNT_W-1:0]                  fail_count_o,
  output logic [     PS_PINS-1:0][PIN_COUNT_W-1:0] pin_fail_count_o,
  output logic [ CAP_COUNT_W-1:0]                  capture_count_o,
  output logic                                     overflow_o,
  output logic                                     overflow_set_o
);

  // ==========================================================================
  // Counts
  // ==========================================================================
  logic [FAIL_COUNT_W-1:0]                  fail_count_q;
  logic [     PS_PINS-1:0][PIN_COUNT_W-1:0] pin_count_q;
  logic [ CAP_COUNT_W-1:0]                  capture_count_q;
  logic                                     overflow_q;
  logic                                     capture_full;
  logic                                     write;

  assign capture_full = (capture_count_q == CAP_COUNT_W'(CAP_DEPTH));
  assign write        = fail_i.valid && !capture_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q    <= '0;
      pin_count_q     <= '0;
      capture_count_q <= '0;
      overflow_q      <= 1'b0;
    end else if (ctrl_i.start) begin
      fail_count_q    <= '0;
      pin_count_q     <= '0;
      capture_count_q <= '0;
      overflow_q      <= 1'b0;
    end else if (fail_i.valid) begin
      if (fail_count_q != '1) begin
        fail_count_q <= fail_count_q + 1'b1;
      end

      // A match timeout counts once in total and not per pin
      if (fail_i.kind == KIND_FAIL) begin
        for (int pin = 0; pin < PS_PINS; pin++) begin
          if (fail_i.mask[pin] && (pin_count_q[pin] != '1)) begin
            pin_count_q[pin] <= pin_count_q[pin] + 1'b1;
          end
        end
      end

      if (capture_full) begin
        overflow_q <= 1'b1;
      end else begin
        capture_count_q <= capture_count_q + 1'b1;
      end
    end
  end

  assign fail_count_o     = fail_count_q;
  assign pin_fail_count_o = pin_count_q;
  assign capture_count_o  = capture_count_q;
  assign overflow_o       = overflow_q;
  assign overflow_set_o   = fail_i.valid && capture_full && !ctrl_i.start;

  // ==========================================================================
  // Capture memory
  // ==========================================================================
  ps_capture_t                  entry;
  logic                         read_pending_q;
  logic                         read;
  logic                         ram_en;
  logic        [CAP_ADDR_W-1:0] ram_addr;
  logic        [     CAP_W-1:0] ram_rdata;
  logic                         high_q;

  always_comb begin
    entry      = '0;
    entry.kind = fail_i.kind;
    entry.fail = fail_i.mask;
    entry.addr = fail_i.addr;
    entry.vnum = fail_i.vnum;
  end

  assign read     = cap_req_i.valid && !read_pending_q && !ctrl_i.running;
  assign ram_en   = write || read;
  assign ram_addr = write ? capture_count_q[CAP_ADDR_W-1:0] : cap_req_i.entry;

  tmu_ram_1p #(
    .DEPTH(CAP_DEPTH),
    .WIDTH(CAP_W)
  ) u_ram (
    .clk_i  (clk_i),
    .en_i   (ram_en),
    .we_i   (write),
    .addr_i (ram_addr),
    .wdata_i(entry),
    .rdata_o(ram_rdata)
  );

  // Reads take one clock, ready comes with the data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      high_q         <= 1'b0;
    end else begin
      read_pending_q <= read;
      if (read) begin
        high_q <= cap_req_i.high;
      end
    end
  end

  assign cap_ready_o = read_pending_q;
  assign cap_rdata_o = high_q ? ram_rdata[CAP_W-1:APB_DATA_W] : ram_rdata[APB_DATA_W-1:0];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT(a_no_write_idle, fail_i.valid |-> ctrl_i.running, clk_i, rst_ni)
  `TMU_ASSERT(a_no_read_running, cap_req_i.valid |-> !ctrl_i.running, clk_i, rst_ni)
  `TMU_ASSERT(a_count_bound, capture_count_q <= CAP_COUNT_W'(CAP_DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_request_held, cap_req_i.valid && !cap_ready_o |=> cap_req_i.valid, clk_i, rst_ni)

  // Corner cases
  `TMU_COVER(c_overflow, fail_i.valid && capture_full, clk_i, rst_ni)
  `TMU_COVER(c_timeout_entry, write && (fail_i.kind == KIND_MATCH_TIMEOUT), clk_i, rst_ni)
  `TMU_COVER(c_pin_saturate, fail_i.valid && (pin_count_q[0] == '1), clk_i, rst_ni)
  `TMU_COVER(c_back_to_back, write && $past(write), clk_i, rst_ni)

endmodule
