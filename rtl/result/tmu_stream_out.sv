// ============================================================================
// tmu_stream_out.sv : record arbiter and AXI4-Stream output FIFO
// ============================================================================

`include "tmu_assert.svh"

module tmu_stream_out
  import tmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Statistics records
  input  logic        a_valid_i,
  input  logic [63:0] a_data_i,
  input  logic        a_last_i,
  output logic        a_ready_o,

  // Calibration records
  input  logic        b_valid_i,
  input  logic [63:0] b_data_i,
  input  logic        b_last_i,
  output logic        b_ready_o,
  output logic        b_held_o,

  // AXI4-Stream master
  output logic        tvalid_o,
  input  logic        tready_i,
  output logic [63:0] tdata_o,
  output logic        tlast_o
);

  localparam int unsigned BEAT_W = 64;
  localparam int unsigned LAST_BIT = BEAT_W;
  localparam int unsigned SOURCE_BIT = BEAT_W + 1;
  localparam int unsigned ENTRY_W = BEAT_W + 2;
  localparam int unsigned LEVEL_W = $clog2(OUT_FIFO_DEPTH + 1);
  localparam int unsigned PASSED_W = $clog2(CAL_WAIT_BEATS + 1);
  localparam logic [PASSED_W-1:0] PASSED_LIMIT = PASSED_W'(CAL_WAIT_BEATS);

  typedef enum logic {
    SRC_STATS = 1'b0,
    SRC_CAL   = 1'b1
  } source_e;

  logic                        run_q;
  logic                        locked_q;
  source_e                     owner_q;
  source_e                     grant;
  logic                        sel_valid;
  logic         [  BEAT_W-1:0] sel_data;
  logic                        sel_last;
  logic                        fifo_in_ready;
  logic                        push;
  logic                        cal_waiting;
  logic                        cal_due;
  logic                        stats_held;
  logic                        a_is_hist;
  logic         [PASSED_W-1:0] passed_q;
  // Only the record type of a statistics header is read.
  // verilator lint_off UNUSEDSIGNAL
  tmu_rec_hdr_t                a_header;
  // verilator lint_on UNUSEDSIGNAL
  logic         [ ENTRY_W-1:0] fifo_out;
  logic                        fifo_out_valid;
  logic         [ LEVEL_W-1:0] fifo_level;
  logic                        pop;
  logic                        cal_push;
  logic                        cal_pop;
  logic         [ LEVEL_W-1:0] cal_held_d;
  logic         [ LEVEL_W-1:0] cal_held_q;
  logic                        b_held_q;

  // ==========================================================================
  // Record arbitration
  // ==========================================================================
  // A source keeps the grant from the first beat of a record to its last.
  // Between records the statistics source wins, and a calibration record
  // starts only into an empty FIFO. The order is thus decided at the port,
  // where a summary that comes ready behind stalled beats still goes first.
  // A stream that never drains would hold a calibration record off for good,
  // so once CAL_WAIT_BEATS statistics beats have entered past a waiting
  // calibration record, no further statistics record starts before it. A
  // histogram is let through, because it must follow its summary.
  assign a_header    = tmu_rec_hdr_t'(a_data_i);
  assign a_is_hist   = (a_header.rtype == REC_HIST);
  assign cal_waiting = b_valid_i && !(locked_q && (owner_q == SRC_CAL));
  assign cal_due     = cal_waiting && (passed_q == PASSED_LIMIT);
  assign stats_held  = !locked_q && cal_due && !a_is_hist;

  always_comb begin
    if (locked_q) begin
      grant = owner_q;
    end else if ((!a_valid_i || stats_held) && b_valid_i && !fifo_out_valid) begin
      grant = SRC_CAL;
    end else begin
      grant = SRC_STATS;
    end
  end

  assign sel_valid = (grant == SRC_CAL) ? b_valid_i : (a_valid_i && !stats_held);
  assign sel_data  = (grant == SRC_CAL) ? b_data_i : a_data_i;
  assign sel_last  = (grant == SRC_CAL) ? b_last_i : a_last_i;

  assign push      = run_q && sel_valid && fifo_in_ready;
  assign a_ready_o = run_q && fifo_in_ready && (grant == SRC_STATS) && !stats_held;
  assign b_ready_o = run_q && fifo_in_ready && (grant == SRC_CAL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q    <= 1'b0;
      locked_q <= 1'b0;
      owner_q  <= SRC_STATS;
    end else begin
      run_q <= 1'b1;
      if (push) begin
        locked_q <= !sel_last;
        owner_q  <= grant;
      end
    end
  end

  // Statistics beats past a waiting calibration record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (!cal_waiting) begin
      passed_q <= '0;
    end else if (push && (grant == SRC_STATS) && !cal_due) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  tmu_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(OUT_FIFO_DEPTH)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (push),
    .in_data_i  ({grant, sel_last, sel_data}),
    .in_ready_o (fifo_in_ready),
    .out_valid_o(fifo_out_valid),
    .out_data_o (fifo_out),
    .out_ready_i(tready_i && rst_ni),
    .level_o    (fifo_level)
  );

  // Gated by the reset itself, so TVALID is low from the instant a reset is
  // asserted and not only from the next clock edge.
  assign tvalid_o   = fifo_out_valid && rst_ni;
  assign tdata_o    = fifo_out[BEAT_W-1:0];
  assign tlast_o    = tvalid_o && fifo_out[LAST_BIT];
  assign pop        = tvalid_o && tready_i;

  // ==========================================================================
  // Calibration beats held
  // ==========================================================================
  // The calibration unit ends its pass only when none of its beats is left
  // here, so each entry carries its source and the flag is registered.
  assign cal_push   = push && (grant == SRC_CAL);
  assign cal_pop    = pop && (source_e'(fifo_out[SOURCE_BIT]) == SRC_CAL);
  assign cal_held_d = cal_held_q + LEVEL_W'(cal_push) - LEVEL_W'(cal_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_held_q <= '0;
      b_held_q   <= 1'b0;
    end else begin
      cal_held_q <= cal_held_d;
      b_held_q   <= (cal_held_d != '0);
    end
  end

  assign b_held_o = b_held_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT(a_a_hold, a_valid_i && !a_ready_o |=> a_valid_i && $stable(a_data_i) && $stable
                        (a_last_i), clk_i, rst_ni)
  `TMU_ASSERT(a_b_hold, b_valid_i && !b_ready_o |=> b_valid_i && $stable(b_data_i) && $stable
                        (b_last_i), clk_i, rst_ni)
  `TMU_ASSERT(a_t_hold, tvalid_o && !tready_i |=> tvalid_o && $stable(tdata_o) && $stable(tlast_o),
              clk_i, rst_ni)
  `TMU_ASSERT(a_record_kept, push && !sel_last |=> locked_q && (owner_q == $past(grant)), clk_i,
              rst_ni)
  `TMU_ASSERT(a_one_ready, !(a_ready_o && b_ready_o), clk_i, rst_ni)
  `TMU_ASSERT(a_stats_first, !locked_q && a_valid_i && !cal_due |-> (grant == SRC_STATS), clk_i,
              rst_ni)
  `TMU_ASSERT(a_cal_at_port, push && !locked_q && (grant == SRC_CAL) |-> !tvalid_o, clk_i, rst_ni)
  `TMU_ASSERT(a_passed_range, passed_q <= PASSED_LIMIT, clk_i, rst_ni)
  `TMU_ASSERT(a_due_holds_stats, stats_held |-> !a_ready_o, clk_i, rst_ni)
  `TMU_ASSERT(a_due_hist_only, cal_due && !locked_q && a_ready_o |-> a_is_hist, clk_i, rst_ni)

  // Calibration beats held, all of them ahead of any statistics beat
  `TMU_ASSERT(a_held_depth, cal_held_q <= LEVEL_W'(OUT_FIFO_DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_held_level, cal_held_q <= fifo_level, clk_i, rst_ni)
  `TMU_ASSERT(a_held_flag, b_held_o == (cal_held_q != '0), clk_i, rst_ni)
  `TMU_ASSERT(a_held_at_head,
              (cal_held_q != '0) |-> fifo_out_valid && (source_e'(fifo_out[SOURCE_BIT]) == SRC_CAL),
              clk_i, rst_ni)
  `TMU_ASSERT(a_held_pop, cal_pop |-> (cal_held_q != '0), clk_i, rst_ni)

  `TMU_COVER(c_both_waiting, !locked_q && a_valid_i && b_valid_i && fifo_in_ready, clk_i, rst_ni)
  `TMU_COVER(c_fifo_full, run_q && !fifo_in_ready, clk_i, rst_ni)
  `TMU_COVER(c_gap_in_record, locked_q && !sel_valid, clk_i, rst_ni)
  `TMU_COVER(c_cal_behind_beats, !locked_q && !a_valid_i && b_valid_i && fifo_out_valid, clk_i,
             rst_ni)
  `TMU_COVER(c_stats_behind_beats, !locked_q && a_valid_i && b_valid_i && fifo_out_valid, clk_i,
             rst_ni)
  `TMU_COVER(c_cal_due_held, stats_held && a_valid_i && fifo_out_valid, clk_i, rst_ni)
  `TMU_COVER(c_cal_due_hist, cal_due && !locked_q && a_valid_i && a_is_hist, clk_i, rst_ni)
  `TMU_COVER(c_cal_held_stall, b_held_o && !b_valid_i && !tready_i, clk_i, rst_ni)

endmodule
