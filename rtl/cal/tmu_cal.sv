// ============================================================================
// tmu_cal.sv : code-density calibration control and record output
// ============================================================================

`include "tmu_assert.svh"

module tmu_cal
  import tmu_pkg::*;
#(
  parameter int unsigned HITS_LOG2 = 23
) (
  input logic clk_i,
  input logic rst_ni,

  // Commands and configuration
  input  logic                            start_i,
  input  logic                            stop_i,
  input  logic                            swap_i,
  input  logic                            continuous_i,
  input  logic                            report_i,
  input  logic            [TAP_NOM_W-1:0] tap_nominal_i,
  output tmu_cal_status_t                 status_o,
  output logic            [   HITS_W-1:0] hits_o,
  output logic                            done_o,

  // Line ownership and hits
  output logic                              want_o,
  input  logic                              grant_i,
  input  logic [NUM_LINES-1:0][COUNT_W-1:0] dec_count_i,

  // Table swap
  output logic swap_pending_o,
  input  logic job_boundary_i,
  input  logic lookup_idle_i,

  // Fine lookup
  input  logic                              lookup_valid_i,
  input  logic [NUM_LINES-1:0][COUNT_W-1:0] lookup_count_i,
  output logic [NUM_LINES-1:0][ FINE_W-1:0] lookup_fine_o,

  // Calibration records
  output logic        rec_valid_o,
  output logic [63:0] rec_data_o,
  output logic        rec_last_o,
  input  logic        rec_ready_i,
  input  logic        rec_held_i
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned HIST_ADDR_W = BIN_W - 1;
  localparam int unsigned HIT_CNT_W   = HITS_LOG2 + 1;
  localparam int unsigned BEAT_PAD_W  = 64 - BIN_W - HITS_W - FINE_W;
  localparam int unsigned NUM_BANKS   = 2;

  localparam logic [HIT_CNT_W-1:0]   HITS_FULL  = HIT_CNT_W'(1) << HITS_LOG2;
  localparam logic [HIST_ADDR_W-1:0] CLEAR_LAST = '1;
  localparam logic [BIN_W-1:0]       LAST_BIN   = '1;
  localparam logic [LINE_IDX_W-1:0]  LAST_LINE  = LINE_IDX_W'(NUM_LINES - 1);
  // verilog_format: on

  typedef enum logic [2:0] {
    CAL_CLEAR   = 3'd0,
    CAL_IDLE    = 3'd1,
    CAL_COLLECT = 3'd2,
    CAL_DRAIN   = 3'd3,
    CAL_PASS    = 3'd4
  } cal_state_e;

  typedef enum logic {
    PHASE_HEADER = 1'b0,
    PHASE_BEATS  = 1'b1
  } rec_phase_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  cal_state_e                               state_q;
  cal_state_e                               state_d;
  logic       [HIST_ADDR_W-1:0]             clear_word_q;
  logic                                     start_pending_q;
  logic       [  HIT_CNT_W-1:0]             hits_q;
  logic       [    DEC_LAT-1:0]             hit_delay_q;
  logic                                     report_q;
  logic                                     active_q;
  logic       [  NUM_BANKS-1:0]             bank_valid_q;
  logic                                     swap_pending_q;
  logic                                     done_q;
  rec_phase_e                               phase_q;
  logic       [ LINE_IDX_W-1:0]             rec_line_q;
  logic       [  NUM_LINES-1:0]             line_done_q;
  logic       [  NUM_LINES-1:0]             pass_start_q;

  logic                                     start_req;
  logic                                     hit_take;
  logic                                     hit_flush;
  logic                                     hits_busy;
  logic                                     pass_begin;
  logic                                     pass_end;
  logic                                     swap_fire;
  logic                                     standby_valid;
  logic                                     clearing;
  logic                                     header_take;

  logic       [  NUM_LINES-1:0]             line_hit_busy;
  logic       [  NUM_LINES-1:0]             line_pass_busy;
  logic       [  NUM_LINES-1:0]             line_valid;
  logic       [  NUM_LINES-1:0]             line_ready;
  logic       [  NUM_LINES-1:0][ BIN_W-1:0] line_bin;
  logic       [  NUM_LINES-1:0][HITS_W-1:0] line_hits;
  logic       [  NUM_LINES-1:0][FINE_W-1:0] line_center;
  logic       [  NUM_LINES-1:0]             line_done;

  // ==========================================================================
  // Collection state
  // ==========================================================================
  assign start_req     = start_i || (swap_fire && continuous_i);
  assign standby_valid = bank_valid_q[!active_q];
  assign clearing      = (state_q == CAL_CLEAR);
  assign hit_take      = grant_i && (state_q == CAL_COLLECT);
  assign hits_busy     = (hit_delay_q != '0) || (line_hit_busy != '0);
  assign pass_begin    = (state_q == CAL_DRAIN) && !hits_busy && !swap_pending_q && !stop_i;

  // With records the pass also waits until the output FIFO holds none of its
  // beats, because a calibration ends only when the stream has accepted them.
  assign pass_end      = (state_q == CAL_PASS) && (line_done_q == '1) && !rec_held_i;

  // A stop drops the hits still in the decoder delay and the line pipelines
  // so that none of them reaches a histogram during the clear.
  assign hit_flush     = stop_i && (state_q != CAL_PASS);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CAL_CLEAR: begin
        if (clear_word_q == CLEAR_LAST) begin
          state_d = (start_pending_q || start_req) ? CAL_COLLECT : CAL_IDLE;
        end
      end
      CAL_IDLE: begin
        if (stop_i) begin
          state_d = CAL_CLEAR;
        end else if (start_req) begin
          state_d = CAL_COLLECT;
        end
      end
      CAL_COLLECT: begin
        if (stop_i) begin
          state_d = CAL_CLEAR;
        end else if (hit_take && (hits_q == HITS_FULL - 1'b1)) begin
          state_d = CAL_DRAIN;
        end
      end
      CAL_DRAIN: begin
        if (stop_i) begin
          state_d = CAL_CLEAR;
        end else if (pass_begin) begin
          state_d = CAL_PASS;
        end
      end
      CAL_PASS: begin
        if (pass_end) begin
          state_d = CAL_IDLE;
        end
      end
      default: state_d = CAL_CLEAR;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= CAL_CLEAR;
      clear_word_q    <= '0;
      start_pending_q <= 1'b0;
      hits_q          <= '0;
      hit_delay_q     <= '0;
    end else begin
      state_q <= state_d;

      // Clear sweep
      if (state_d == CAL_CLEAR && state_q != CAL_CLEAR) begin
        clear_word_q <= '0;
      end else if (clearing) begin
        clear_word_q <= clear_word_q + 1'b1;
      end

      // A start that arrives during the clear is kept for its end
      if (state_d != CAL_CLEAR) begin
        start_pending_q <= 1'b0;
      end else if (stop_i) begin
        start_pending_q <= start_i;
      end else if (start_req) begin
        start_pending_q <= 1'b1;
      end

      // Hit count
      if (state_d == CAL_COLLECT && state_q != CAL_COLLECT) begin
        hits_q <= '0;
      end else if (state_d == CAL_CLEAR) begin
        hits_q <= '0;
      end else if (hit_take) begin
        hits_q <= hits_q + 1'b1;
      end

      // Decoder latency
      if (hit_flush) begin
        hit_delay_q <= '0;
      end else begin
        hit_delay_q <= {hit_delay_q[DEC_LAT-2:0], hit_take};
      end
    end
  end

  assign want_o = (state_q == CAL_COLLECT);
  assign hits_o = HITS_W'(hits_q);

  // ==========================================================================
  // Pass sequence
  // ==========================================================================
  assign header_take = (state_q == CAL_PASS) && report_q && (phase_q == PHASE_HEADER)
      && rec_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q     <= 1'b0;
      phase_q      <= PHASE_HEADER;
      rec_line_q   <= '0;
      line_done_q  <= '0;
      pass_start_q <= '0;
      done_q       <= 1'b0;
    end else begin
      pass_start_q <= '0;
      done_q       <= pass_end;

      if (pass_begin) begin
        report_q    <= report_i;
        phase_q     <= PHASE_HEADER;
        rec_line_q  <= '0;
        line_done_q <= '0;
        if (report_i) begin
          pass_start_q <= NUM_LINES'(1);
        end else begin
          pass_start_q <= '1;
        end
      end else begin
        line_done_q <= line_done_q | line_done;

        if (header_take) begin
          phase_q <= PHASE_BEATS;
        end

        // With reporting the next line starts when the previous one is done
        if (report_q && (state_q == CAL_PASS) && line_done[rec_line_q]
            && (rec_line_q != LAST_LINE)) begin
          rec_line_q                 <= rec_line_q + 1'b1;
          phase_q                    <= PHASE_HEADER;
          pass_start_q[rec_line_q+1] <= 1'b1;
        end
      end
    end
  end

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_ready
    assign line_ready[line] = !report_q
        || ((phase_q == PHASE_BEATS) && (rec_line_q == LINE_IDX_W'(line)) && rec_ready_i);
  end

  assign done_o    = done_q;

  // ==========================================================================
  // Tables and swap
  // ==========================================================================
  assign swap_fire = swap_pending_q && job_boundary_i && lookup_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      bank_valid_q   <= '0;
      swap_pending_q <= 1'b0;
    end else begin
      if (swap_fire) begin
        active_q <= !active_q;
      end

      // The standby table is invalid from the start of a pass until its end
      if (pass_begin) begin
        bank_valid_q[!active_q] <= 1'b0;
      end else if (pass_end) begin
        bank_valid_q[!active_q] <= 1'b1;
      end

      // A request in the cycle of a swap is taken by that swap. A request
      // from the last hit on is dropped, because STATUS already shows the
      // pass and the standby table it names is about to be overwritten.
      if (swap_fire) begin
        swap_pending_q <= 1'b0;
      end else if (pass_end || (swap_i && standby_valid && (state_q != CAL_DRAIN))) begin
        swap_pending_q <= 1'b1;
      end
    end
  end

  assign swap_pending_o = swap_pending_q;

  // ==========================================================================
  // Lines
  // ==========================================================================
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    tmu_cal_line #(
      .HITS_LOG2(HITS_LOG2)
    ) u_cal_line (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hit_valid_i   (hit_delay_q[DEC_LAT-1]),
      .hit_count_i   (dec_count_i[line]),
      .flush_i       (hit_flush),
      .hit_busy_o    (line_hit_busy[line]),
      .clear_valid_i (clearing),
      .clear_word_i  (clear_word_q),
      .pass_start_i  (pass_start_q[line]),
      .pass_busy_o   (line_pass_busy[line]),
      .pass_valid_o  (line_valid[line]),
      .pass_ready_i  (line_ready[line]),
      .pass_bin_o    (line_bin[line]),
      .pass_hits_o   (line_hits[line]),
      .pass_center_o (line_center[line]),
      .pass_done_o   (line_done[line]),
      .active_i      (active_q),
      .table_valid_i (bank_valid_q[active_q]),
      .tap_nominal_i (tap_nominal_i),
      .lookup_valid_i(lookup_valid_i),
      .lookup_count_i(lookup_count_i[line]),
      .lookup_fine_o (lookup_fine_o[line])
    );
  end

  // ==========================================================================
  // Record output
  // ==========================================================================
  tmu_rec_hdr_t header;

  always_comb begin
    header       = '0;
    header.rtype = REC_CAL;
    header.mode  = 4'(rec_line_q);
    header.beats = 9'(CAL_BEATS);
    header.code  = ERR_NONE;
  end

  assign rec_valid_o = (state_q == CAL_PASS) && report_q
      && ((phase_q == PHASE_HEADER) || line_valid[rec_line_q]);
  assign rec_data_o = (phase_q == PHASE_HEADER) ? header
      : {line_bin[rec_line_q], line_hits[rec_line_q], BEAT_PAD_W'(0), line_center[rec_line_q]};
  assign rec_last_o = (phase_q == PHASE_BEATS) && (line_bin[rec_line_q] == LAST_BIN);

  // ==========================================================================
  // Status
  // ==========================================================================
  always_comb begin
    status_o              = '0;
    status_o.collecting   = (state_q == CAL_COLLECT);
    status_o.paused       = (state_q == CAL_COLLECT) && !grant_i;
    status_o.pass         = (state_q == CAL_DRAIN) || (state_q == CAL_PASS);
    status_o.swap_pending = swap_pending_q;
    status_o.table_valid  = bank_valid_q[active_q];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Checker state is kept for simulation and for the Yosys proof, which
  // reads the design with SYNTHESIS defined.
`ifndef SYNTHESIS
  `define TMU_CAL_CHECKER
`endif
`ifdef FORMAL
  `define TMU_CAL_CHECKER
`endif

`ifdef TMU_CAL_CHECKER
  logic [NUM_LINES-1:0] line_active;
  logic                 report_order;

  assign line_active = line_pass_busy | pass_start_q | line_done;

  // With reporting, lines below the current one have finished and lines
  // above it have not started
  always_comb begin
    report_order = 1'b1;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (LINE_IDX_W'(line) > rec_line_q) begin
        if (line_active[line] || line_done_q[line]) begin
          report_order = 1'b0;
        end
      end else if (LINE_IDX_W'(line) < rec_line_q) begin
        if (line_active[line] || !line_done_q[line]) begin
          report_order = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      f_lines_in_pass : assert ((line_active == '0) || (state_q == CAL_PASS));
      f_pass_no_pending : assert (!((state_q == CAL_PASS) && (swap_pending_q || standby_valid)));
      f_done_lines_idle : assert ((line_done_q & line_active) == '0);
      f_start_idle : assert ((pass_start_q & (line_pass_busy | line_done)) == '0);
      f_rec_line : assert (rec_line_q <= LAST_LINE);
      f_report_order : assert (!(report_q && (state_q == CAL_PASS)) || report_order);
    end
  end
`endif
  `undef TMU_CAL_CHECKER
`endif

  `TMU_ASSERT_INIT(a_dec_lat, DEC_LAT >= 2)
  `TMU_ASSERT_INIT(a_beat_fits, BEAT_PAD_W == 14)

  // Collection
  `TMU_ASSERT(a_hits_range, hits_q <= HITS_FULL, clk_i, rst_ni)
  `TMU_ASSERT(a_collect_below_full, state_q == CAL_COLLECT |-> hits_q < HITS_FULL, clk_i, rst_ni)
  `TMU_ASSERT(a_drain_full, state_q == CAL_DRAIN |-> hits_q == HITS_FULL, clk_i, rst_ni)
  `TMU_ASSERT(a_no_hits_in_pass, state_q == CAL_PASS |-> !hits_busy, clk_i, rst_ni)

  // Tables
  `TMU_ASSERT(a_no_swap_in_pass, !(swap_pending_q && (state_q == CAL_PASS)), clk_i, rst_ni)
  `TMU_ASSERT(a_lines_in_pass, (line_active == '0) || (state_q == CAL_PASS), clk_i, rst_ni)
  `TMU_ASSERT(a_done_lines_idle, (line_done_q & line_active) == '0, clk_i, rst_ni)
  `TMU_ASSERT(a_start_idle, (pass_start_q & (line_pass_busy | line_done)) == '0, clk_i, rst_ni)
  `TMU_ASSERT(a_report_order, report_q && (state_q == CAL_PASS) |-> report_order, clk_i, rst_ni)
  `TMU_ASSERT(a_pending_finished, swap_pending_q |-> standby_valid, clk_i, rst_ni)
  `TMU_ASSERT(a_pass_standby, (line_pass_busy != '0) |-> !standby_valid, clk_i, rst_ni)
  `TMU_ASSERT(a_pass_in_state, (line_pass_busy != '0) |-> state_q == CAL_PASS, clk_i, rst_ni)

  // Records
  `TMU_ASSERT(a_rec_hold, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_data_o)
                          && $stable(rec_last_o), clk_i, rst_ni)
  `TMU_ASSERT(a_rec_one_line, report_q && (state_q == CAL_PASS) |-> $onehot0(line_pass_busy),
              clk_i, rst_ni)
  `TMU_ASSERT(a_done_pulse, done_o |=> !done_o, clk_i, rst_ni)
  `TMU_ASSERT(a_held_in_pass, rec_held_i |-> (state_q == CAL_PASS) && report_q, clk_i, rst_ni)
  `TMU_ASSERT(a_end_drained, pass_end |-> !rec_held_i, clk_i, rst_ni)

  `TMU_COVER(c_paused, status_o.paused, clk_i, rst_ni)
  `TMU_COVER(c_swap_wait, swap_pending_q && !job_boundary_i, clk_i, rst_ni)
  `TMU_COVER(c_rec_stall, rec_valid_o && !rec_ready_i, clk_i, rst_ni)
  `TMU_COVER(c_end_held, (state_q == CAL_PASS) && (line_done_q == '1) && rec_held_i, clk_i, rst_ni)
  `TMU_COVER(c_start_in_clear, clearing && start_i && (clear_word_q != '0), clk_i, rst_ni)
  `TMU_COVER(c_stop_collect, stop_i && (state_q == CAL_COLLECT), clk_i, rst_ni)

  `TMU_COVER(c_done, pass_end, clk_i, rst_ni)
  `TMU_COVER(c_swap, swap_fire, clk_i, rst_ni)
  `TMU_COVER(c_swap_command, swap_i && standby_valid, clk_i, rst_ni)
  `TMU_COVER(c_continuous, swap_fire && continuous_i, clk_i, rst_ni)
  `TMU_COVER(c_reset_in_collect, !rst_ni && $past(rst_ni) && $past(state_q == CAL_COLLECT), clk_i,
             1'b1)
  `TMU_COVER(c_reset_in_pass, !rst_ni && $past(rst_ni) && $past(state_q == CAL_PASS), clk_i, 1'b1)

endmodule
