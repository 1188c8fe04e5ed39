// ============================================================================
// tmu_stats.sv : per-job statistics banks and bank ownership
// ============================================================================

`include "tmu_assert.svh"

module tmu_stats
  import tmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Results from the assembler
  input  logic        result_valid_i,
  input  tmu_result_t result_i,
  output logic        result_ready_o,

  // Bank credit to the sequencer
  output logic bank_release_o,

  // Records to the stream
  output logic        rec_valid_o,
  output logic [63:0] rec_data_o,
  output logic        rec_last_o,
  input  logic        rec_ready_i,

  // Events to the register file
  output logic          err_valid_o,
  output tmu_err_info_t err_info_o,
  output logic          meas_err_o,
  output logic          job_done_o,
  output logic          job_err_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_W = 1;
  localparam int unsigned STAT_COUNT_W = REPS_W;
  localparam int unsigned MAG_W = VALUE_W;
  localparam int unsigned SQUARE_W = 2 * MAG_W;
  localparam int unsigned SQUARE_LAT = 6;
  localparam int unsigned SQUARE_ADD_STAGES = 3;
  localparam int unsigned SUM_SEG_W = 33;
  localparam int unsigned SQSUM_SEG_W = 28;
  localparam int unsigned HIST_IDX_W = $clog2(HIST_BINS);

  function automatic tmu_err_e flag_code(input tmu_meas_flags_t flags);
    if (flags.range) begin
      return ERR_RANGE;
    end else if (flags.coarse) begin
      return ERR_COARSE;
    end else if (flags.guard) begin
      return ERR_GUARD;
    end else if (flags.code) begin
      return ERR_CODE;
    end
    return ERR_NONE;
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // input and bank ownership
  logic                                                   run_q;
  logic            [        BANK_W-1:0]                   acc_bank_q;
  logic            [     NUM_BANKS-1:0]                   draining_q;
  logic            [     NUM_BANKS-1:0]                   bank_clear;
  logic                                                   accept;
  logic                                                   in_end;
  logic                                                   in_flagged;
  logic                                                   in_end_err;
  tmu_err_e                                               in_code;
  logic            [    LINE_IDX_W-1:0]                   in_edge;

  // record packer
  logic                                                   entry_valid;
  logic                                                   entry_ready;
  logic            [        BANK_W-1:0]                   read_bank;
  logic                                                   release_valid;
  logic            [        BANK_W-1:0]                   release_bank;

  // stage A: registered result
  logic                                                   a_valid_q;
  logic                                                   a_end_q;
  logic            [        BANK_W-1:0]                   a_bank_q;
  tmu_meas_flags_t                                        a_flags_q;
  logic            [       VALUE_W-1:0]                   a_value_q;
  logic            [  HIST_SHIFT_W-1:0]                   a_shift_q;
  logic                                                   a_meas;
  logic                                                   a_good;
  logic                                                   a_excluded;
  logic                                                   a_coded;
  logic                                                   a_first;
  logic            [       VALUE_W-1:0]                   a_origin;
  logic            [         DEV_W-1:0]                   a_dev_raw;
  logic            [         DEV_W-1:0]                   a_dev;
  logic                                                   a_below_min;
  logic                                                   a_above_max;

  // stage B: deviation
  logic                                                   b_good_q;
  logic                                                   b_end_q;
  logic            [        BANK_W-1:0]                   b_bank_q;
  logic            [         DEV_W-1:0]                   b_dev_q;
  logic            [  HIST_SHIFT_W-1:0]                   b_shift_q;
  logic            [         DEV_W-1:0]                   b_mag;
  logic            [         DEV_W-1:0]                   b_scaled;
  logic            [DEV_W-HIST_IDX_W:0]                   b_upper;
  logic            [    HIST_IDX_W-1:0]                   b_bin;

  // stage C: histogram and square
  logic                                                   c_good_q;
  logic                                                   c_end_q;
  logic            [        BANK_W-1:0]                   c_bank_q;
  logic            [    HIST_IDX_W-1:0]                   c_bin_q;
  logic            [         MAG_W-1:0]                   c_mag_q;

  // tail: square sum and bank closing
  logic            [    SQUARE_LAT-1:0]                   tail_good_q;
  logic            [    SQUARE_LAT-1:0]                   tail_end_q;
  logic            [    SQUARE_LAT-1:0][      BANK_W-1:0] tail_bank_q;
  logic                                                   t_good;
  logic                                                   t_end;
  logic            [        BANK_W-1:0]                   t_bank;
  logic                                                   square_valid;
  logic            [      SQUARE_W-1:0]                   square;
  logic            [        BANK_W-1:0]                   square_bank;

  // bank contents
  logic            [  STAT_COUNT_W-1:0]                   valid_count_q  [NUM_BANKS];
  logic            [  STAT_COUNT_W-1:0]                   error_count_q  [NUM_BANKS];
  logic            [  STAT_COUNT_W-1:0]                   code_count_q   [NUM_BANKS];
  tmu_meas_flags_t                                        flags_q        [NUM_BANKS];
  logic            [       VALUE_W-1:0]                   x0_q           [NUM_BANKS];
  logic            [       VALUE_W-1:0]                   min_q          [NUM_BANKS];
  logic            [       VALUE_W-1:0]                   max_q          [NUM_BANKS];
  logic            [     HIST_BINS-1:0][HIST_COUNT_W-1:0] hist_q         [NUM_BANKS];
  logic            [         SUM_W-1:0]                   sum_dev        [NUM_BANKS];
  logic            [       SQSUM_W-1:0]                   sum_square     [NUM_BANKS];
  logic            [     NUM_BANKS-1:0]                   sum_settled;
  logic            [     NUM_BANKS-1:0]                   square_settled;
  logic            [     NUM_BANKS-1:0]                   closed_q;
  logic            [     NUM_BANKS-1:0]                   drain_ready;

  // events
  logic                                                   err_valid_q;
  tmu_err_info_t                                          err_info_q;
  logic                                                   meas_err_q;
  logic                                                   job_done_q;
  logic                                                   job_err_q;

  // ==========================================================================
  // Input and bank ownership
  // ==========================================================================
  // A result is taken only when the record queue has room, whether or not it
  // needs an entry, so that the ready does not depend on the data.
  assign result_ready_o = run_q && entry_ready && !draining_q[acc_bank_q];
  assign accept         = result_valid_i && result_ready_o;

  assign in_end         = result_i.end_of_job;
  assign in_flagged     = !in_end && (result_i.flags != '0);
  assign in_end_err     = in_end && (result_i.end_code != ERR_NONE);
  assign in_code        = in_end ? result_i.end_code : flag_code(result_i.flags);
  assign in_edge        = in_end ? result_i.end_edge : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_bank_q <= '0;
      draining_q <= '0;
    end else begin
      if (accept && in_end) begin
        acc_bank_q <= acc_bank_q + 1'b1;
      end
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_clear[bank]) begin
          draining_q[bank] <= 1'b0;
        end else if (accept && in_end && (acc_bank_q == BANK_W'(bank))) begin
          draining_q[bank] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_info_q  <= '0;
      meas_err_q  <= 1'b0;
      job_done_q  <= 1'b0;
      job_err_q   <= 1'b0;
    end else begin
      err_valid_q <= accept && (in_flagged || in_end_err);
      meas_err_q  <= accept && in_flagged;
      job_done_q  <= accept && in_end;
      job_err_q   <= accept && in_end_err;
      if (accept) begin
        err_info_q.code     <= in_code;
        err_info_q.edge_idx <= in_edge;
        err_info_q.tag      <= result_i.tag;
        err_info_q.rep      <= result_i.rep;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_info_o  = err_info_q;
  assign meas_err_o  = meas_err_q;
  assign job_done_o  = job_done_q;
  assign job_err_o   = job_err_q;

  // ==========================================================================
  // Stage A: counts, first value, min and max
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      a_end_q   <= in_end;
      a_bank_q  <= acc_bank_q;
      a_flags_q <= result_i.flags;
      a_value_q <= result_i.value;
      a_shift_q <= result_i.hist_shift;
    end
  end

  assign a_meas      = a_valid_q && !a_end_q;
  assign a_excluded  = a_meas && (a_flags_q.range || a_flags_q.guard || a_flags_q.coarse);
  assign a_good      = a_meas && !a_excluded;
  assign a_coded     = a_meas && a_flags_q.code;
  assign a_first     = (valid_count_q[a_bank_q] == '0);
  assign a_origin    = x0_q[a_bank_q];

  // The subtraction starts from the stored origin and the first result is
  // forced to zero after it, to keep the zero test off the adder path.
  assign a_dev_raw   = {a_value_q[VALUE_W-1], a_value_q} - {a_origin[VALUE_W-1], a_origin};
  assign a_dev       = a_first ? '0 : a_dev_raw;

  assign a_below_min = $signed(a_value_q) < $signed(min_q[a_bank_q]);
  assign a_above_max = $signed(a_value_q) > $signed(max_q[a_bank_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        valid_count_q[bank] <= '0;
        error_count_q[bank] <= '0;
        code_count_q[bank]  <= '0;
        flags_q[bank]       <= '0;
        x0_q[bank]          <= '0;
        min_q[bank]         <= '0;
        max_q[bank]         <= '0;
      end
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_clear[bank]) begin
          valid_count_q[bank] <= '0;
          error_count_q[bank] <= '0;
          code_count_q[bank]  <= '0;
          flags_q[bank]       <= '0;
          x0_q[bank]          <= '0;
          min_q[bank]         <= '0;
          max_q[bank]         <= '0;
        end else if (a_meas && (a_bank_q == BANK_W'(bank))) begin
          flags_q[bank] <= tmu_meas_flags_t'(flags_q[bank] | a_flags_q);
          if (a_excluded) begin
            error_count_q[bank] <= error_count_q[bank] + 1'b1;
          end
          if (a_coded) begin
            code_count_q[bank] <= code_count_q[bank] + 1'b1;
          end
          if (a_good) begin
            valid_count_q[bank] <= valid_count_q[bank] + 1'b1;
            if (a_first) begin
              x0_q[bank]  <= a_value_q;
              min_q[bank] <= a_value_q;
              max_q[bank] <= a_value_q;
            end else begin
              if (a_below_min) begin
                min_q[bank] <= a_value_q;
              end
              if (a_above_max) begin
                max_q[bank] <= a_value_q;
              end
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stage B: magnitude, histogram bin, sum of deviations
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_good_q <= 1'b0;
      b_end_q  <= 1'b0;
    end else begin
      b_good_q <= a_good;
      b_end_q  <= a_valid_q && a_end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_bank_q  <= a_bank_q;
    b_dev_q   <= a_dev;
    b_shift_q <= a_shift_q;
  end

  assign b_mag    = b_dev_q[DEV_W-1] ? (~b_dev_q + 1'b1) : b_dev_q;
  assign b_scaled = $signed(b_dev_q) >>> b_shift_q;

  // Bin index is the scaled deviation plus the centre, clamped at both ends.
  // The scaled value is in range when every bit above the six-bit field
  // matches its sign.
  assign b_upper  = b_scaled[DEV_W-1:HIST_IDX_W-1];

  always_comb begin
    if ((b_upper == '0) || (b_upper == '1)) begin
      b_bin = {~b_scaled[HIST_IDX_W-1], b_scaled[HIST_IDX_W-2:0]};
    end else if (b_scaled[DEV_W-1]) begin
      b_bin = '0;
    end else begin
      b_bin = '1;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_sum_dev
    tmu_stats_acc #(
      .WIDTH(SUM_W),
      .SEG_W(SUM_SEG_W)
    ) u_sum_dev (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (bank_clear[bank]),
      .add_i    (b_good_q && (b_bank_q == BANK_W'(bank))),
      .addend_i ({{(SUM_W - DEV_W) {b_dev_q[DEV_W-1]}}, b_dev_q}),
      .sum_o    (sum_dev[bank]),
      .settled_o(sum_settled[bank])
    );
  end

  // ==========================================================================
  // Stage C: histogram update and square
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_good_q <= 1'b0;
      c_end_q  <= 1'b0;
    end else begin
      c_good_q <= b_good_q;
      c_end_q  <= b_end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c_bank_q <= b_bank_q;
    c_bin_q  <= b_bin;
    c_mag_q  <= b_mag[MAG_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        hist_q[bank] <= '0;
      end
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_clear[bank]) begin
          hist_q[bank] <= '0;
        end else if (c_good_q && (c_bank_q == BANK_W'(bank))) begin
          hist_q[bank][c_bin_q] <= hist_q[bank][c_bin_q] + 1'b1;
        end
      end
    end
  end

  // The square runs on the magnitude of d, which fits 48 unsigned bits
  tmu_mul #(
    .A_W       (MAG_W),
    .B_W       (MAG_W),
    .A_SIGNED  (1'b0),
    .B_SIGNED  (1'b0),
    .ADD_STAGES(SQUARE_ADD_STAGES),
    .SIDE_W    (BANK_W)
  ) u_square (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(c_good_q),
    .a_i    (c_mag_q),
    .b_i    (c_mag_q),
    .side_i (c_bank_q),
    .valid_o(square_valid),
    .p_o    (square),
    .side_o (square_bank)
  );

  // ==========================================================================
  // Tail: sum of squares and bank closing
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_good_q <= '0;
      tail_end_q  <= '0;
    end else begin
      tail_good_q <= {tail_good_q[SQUARE_LAT-2:0], c_good_q};
      tail_end_q  <= {tail_end_q[SQUARE_LAT-2:0], c_end_q};
    end
  end

  always_ff @(posedge clk_i) begin
    tail_bank_q <= {tail_bank_q[SQUARE_LAT-2:0], c_bank_q};
  end

  assign t_good = tail_good_q[SQUARE_LAT-1];
  assign t_end  = tail_end_q[SQUARE_LAT-1];
  assign t_bank = tail_bank_q[SQUARE_LAT-1];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_sum_square
    tmu_stats_acc #(
      .WIDTH(SQSUM_W),
      .SEG_W(SQSUM_SEG_W)
    ) u_sum_square (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (bank_clear[bank]),
      .add_i    (square_valid && (square_bank == BANK_W'(bank))),
      .addend_i (SQSUM_W'(square)),
      .sum_o    (sum_square[bank]),
      .settled_o(square_settled[bank])
    );
  end

  // A bank is closed when its end token leaves the tail. Its totals are final
  // once the segment carries of both sums have run out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_clear[bank]) begin
          closed_q[bank] <= 1'b0;
        end else if (t_end && (t_bank == BANK_W'(bank))) begin
          closed_q[bank] <= 1'b1;
        end
      end
    end
  end

  assign drain_ready = closed_q & sum_settled & square_settled;

  // ==========================================================================
  // Record packer and bank release
  // ==========================================================================
  assign entry_valid = accept && (in_end || result_i.report);

  tmu_stats_packer #(
    .BANK_W(BANK_W)
  ) u_packer (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .entry_valid_i    (entry_valid),
    .entry_drain_i    (in_end),
    .entry_bank_i     (acc_bank_q),
    .entry_mode_i     (result_i.mode),
    .entry_tag_i      (result_i.tag),
    .entry_rep_i      (result_i.rep),
    .entry_code_i     (in_code),
    .entry_edge_i     (in_edge),
    .entry_flags_i    (result_i.flags),
    .entry_value_i    (result_i.value),
    .entry_high_fs_i  (result_i.high_fs),
    .entry_period_fs_i(result_i.period_fs),
    .entry_retries_i  (result_i.retries),
    .entry_ready_o    (entry_ready),
    .bank_o           (read_bank),
    .bank_ready_i     (drain_ready[read_bank]),
    .valid_count_i    (valid_count_q[read_bank]),
    .error_count_i    (error_count_q[read_bank]),
    .code_count_i     (code_count_q[read_bank]),
    .flags_i          (flags_q[read_bank]),
    .x0_i             (x0_q[read_bank]),
    .min_i            (min_q[read_bank]),
    .max_i            (max_q[read_bank]),
    .sum_dev_i        (sum_dev[read_bank]),
    .sum_square_i     (sum_square[read_bank]),
    .hist_i           (hist_q[read_bank]),
    .rec_valid_o      (rec_valid_o),
    .rec_data_o       (rec_data_o),
    .rec_last_o       (rec_last_o),
    .rec_ready_i      (rec_ready_i),
    .release_o        (release_valid),
    .release_bank_o   (release_bank)
  );

  // The bank is cleared in the cycle of its release, ready for its next job
  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      bank_clear[bank] = release_valid && (release_bank == BANK_W'(bank));
    end
  end

  assign bank_release_o = release_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_bank_width, NUM_BANKS == (1 << BANK_W))

  `TMU_ASSERT(a_result_hold, result_valid_i && !result_ready_o |=> result_valid_i && $stable
                             (result_i), clk_i, rst_ni)
  `TMU_ASSERT(a_release_draining,
              release_valid |-> draining_q[release_bank] && closed_q[release_bank], clk_i, rst_ni)
  `TMU_ASSERT(a_no_update_on_clear, a_valid_q |-> !bank_clear[a_bank_q], clk_i, rst_ni)
  `TMU_ASSERT(a_no_hist_on_clear, c_good_q |-> !bank_clear[c_bank_q], clk_i, rst_ni)
  `TMU_ASSERT(a_no_square_on_clear, t_good |-> !bank_clear[t_bank], clk_i, rst_ni)
  `TMU_ASSERT(a_no_result_after_close, a_valid_q |-> !closed_q[a_bank_q], clk_i, rst_ni)
  `TMU_ASSERT(a_magnitude_fits, b_good_q |-> !b_mag[DEV_W-1], clk_i, rst_ni)
  `TMU_ASSERT(a_square_aligned, square_valid == t_good, clk_i, rst_ni)
  `TMU_ASSERT(a_square_bank, square_valid |-> square_bank == t_bank, clk_i, rst_ni)
  `TMU_ASSERT(a_hist_no_wrap, c_good_q |-> (hist_q[c_bank_q][c_bin_q] != '1), clk_i, rst_ni)
  `TMU_ASSERT(a_count_no_wrap, a_good |-> (valid_count_q[a_bank_q] != '1), clk_i, rst_ni)
  `TMU_ASSERT(a_one_event, $onehot0({meas_err_o, job_done_o}), clk_i, rst_ni)

  `TMU_COVER(c_both_draining, draining_q == '1, clk_i, rst_ni)
  `TMU_COVER(c_bank_stall, result_valid_i && run_q && entry_ready && draining_q[acc_bank_q], clk_i,
             rst_ni)
  `TMU_COVER(c_queue_stall, result_valid_i && !entry_ready, clk_i, rst_ni)
  `TMU_COVER(c_burst, accept && a_valid_q && b_good_q && c_good_q, clk_i, rst_ni)

  `TMU_COVER(c_hist_bin_first, c_good_q && (c_bin_q == '0), clk_i, rst_ni)
  `TMU_COVER(c_hist_bin_last, c_good_q && (c_bin_q == '1), clk_i, rst_ni)
  `TMU_COVER(c_hist_shift_min, a_good && (a_shift_q == '0), clk_i, rst_ni)
  `TMU_COVER(c_hist_shift_max, a_good && (a_shift_q == HIST_SHIFT_W'(47)), clk_i, rst_ni)

endmodule
