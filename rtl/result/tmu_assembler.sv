// ============================================================================
// tmu_assembler.sv : interval, femtosecond and ratio result pipeline
// ============================================================================

`include "tmu_assert.svh"

module tmu_assembler
  import tmu_pkg::*;
#(
  parameter int unsigned COARSE_W = 24
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                                       meas_valid_i,
  input  tmu_meas_t                                  meas_i,
  output logic                                       credit_return_o,
  input  logic        [PERIOD_FS_W-1:0]              period_fs_i,
  output logic                                       lookup_valid_o,
  output logic        [  NUM_LINES-1:0][COUNT_W-1:0] lookup_count_o,
  input  logic        [  NUM_LINES-1:0][ FINE_W-1:0] lookup_fine_i,
  output logic                                       lookup_idle_o,
  output logic                                       result_valid_o,
  output tmu_result_t                                result_o,
  input  logic                                       result_ready_i
);

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  localparam int unsigned MID_DEPTH = 2;
  localparam int unsigned INFLIGHT_W = $clog2(MID_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned N_W = COARSE_OUT_W + 1;
  localparam int unsigned DFINE_W = FINE_W + 1;
  localparam int unsigned PROD_W = INTERVAL_W + PERIOD_FS_W;
  localparam int unsigned FS_WIDE_W = PROD_W - FRAC_W;
  localparam int unsigned DIV_NUM_W = 66;
  localparam int unsigned DIV_DEN_W = FS_W;
  localparam int unsigned DIV_QUO_W = VALUE_W - 1;
  localparam int unsigned LINE_HIGH = 1;
  localparam int unsigned LINE_PERIOD = 2;

  localparam logic [SPAN_W-1:0] SPAN_SATURATED = SPAN_W'((1 << (COARSE_W + 1)) - 1);
  localparam logic signed [N_W-1:0] N_LIMIT = N_W'(1) << COARSE_W;
  localparam logic [DIV_NUM_W-1:0] FREQ_NUM = DIV_NUM_W'(64'd1_000_000_000_000_000) << FRAC_W;

  typedef struct packed {
    logic                    end_of_job;
    tmu_mode_e               mode;
    logic                    report;
    logic [HIST_SHIFT_W-1:0] hist_shift;
    logic [TAG_W-1:0]        tag;
    logic [REPS_W-1:0]       rep;
    tmu_meas_flags_t         flags;
    tmu_err_e                end_code;
    logic [LINE_IDX_W-1:0]   end_edge;
    logic [REPS_W-1:0]       retries;
  } meta_t;

  typedef struct packed {
    logic        need_div;
    tmu_result_t result;
  } mid_t;

  function automatic logic [NUM_LINES-1:0] used_lines(input tmu_mode_e mode);
    return mode_is_ratio(mode) ? 3'b111 : 3'b011;
  endfunction

  function automatic logic count_out_of_range(input logic signed [N_W-1:0] count);
    return (count >= N_LIMIT) || (count <= -N_LIMIT);
  endfunction

  // ==========================================================================
  // Input buffer and credit return
  // ==========================================================================
  logic                                in_ready;
  logic                                head_valid;
  tmu_meas_t                           head;
  logic                                issue;
  logic      [         INFLIGHT_W-1:0] inflight_q;
  logic                                mid_pop;
  logic      [$clog2(ASM_SLOTS+1)-1:0] in_level;

  tmu_fifo #(
    .WIDTH($bits(tmu_meas_t)),
    .DEPTH(ASM_SLOTS)
  ) u_in_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (meas_valid_i),
    .in_data_i  (meas_i),
    .in_ready_o (in_ready),
    .out_valid_o(head_valid),
    .out_data_o (head),
    .out_ready_i(issue),
    .level_o    (in_level)
  );

  // A token leaves the buffer only when the middle buffer is sure to have room
  // for it, because nothing between the two can stall.
  assign issue = head_valid && (inflight_q < INFLIGHT_W'(MID_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q      <= '0;
      credit_return_o <= 1'b0;
    end else begin
      inflight_q      <= inflight_q + INFLIGHT_W'(issue) - INFLIGHT_W'(mid_pop);
      credit_return_o <= issue;
    end
  end

  // ==========================================================================
  // Fine lookup
  // ==========================================================================
  logic      s1_valid_q;
  logic      s1_lookup_q;
  tmu_meas_t s1_token_q;
  logic      s2_valid_q;
  logic      s2_lookup_q;
  tmu_meas_t s2_token_q;

  assign lookup_valid_o = issue && !head.end_of_job;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_lookup
    assign lookup_count_o[line] = head.edges[line].count;
  end

  assign lookup_idle_o = (in_level == '0) && !meas_valid_i && !s1_lookup_q && !s2_lookup_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_lookup_q <= 1'b0;
      s2_valid_q  <= 1'b0;
      s2_lookup_q <= 1'b0;
    end else begin
      s1_valid_q  <= issue;
      s1_lookup_q <= lookup_valid_o;
      s2_valid_q  <= s1_valid_q;
      s2_lookup_q <= s1_lookup_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_token_q <= head;
    s2_token_q <= s1_token_q;
  end

  // ==========================================================================
  // Coarse correction
  // ==========================================================================
  logic        [NUM_LINES-1:0]                   s2_used;
  logic        [NUM_LINES-1:0]                   arb_valid;
  logic signed [NUM_LINES-1:0][COARSE_OUT_W-1:0] arb_coarse;
  logic        [NUM_LINES-1:0]                   arb_err;
  logic        [NUM_LINES-1:0]                   s2_saturated;
  logic        [NUM_LINES-1:0]                   s2_bad_code;

  assign s2_used = used_lines(s2_token_q.mode);

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_arbiter
    tmu_arbiter #(
      .COARSE_W(COARSE_W)
    ) u_arbiter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (s2_lookup_q && s2_token_q.edge_valid[line]),
      .span_i      (s2_token_q.edges[line].span),
      .stamp_main_i(s2_token_q.edges[line].stamp_main),
      .stamp_ps_i  (s2_token_q.edges[line].stamp_ps),
      .pair_ok_i   (s2_token_q.edges[line].pair_ok),
      .fine_i      (lookup_fine_i[line]),
      .valid_o     (arb_valid[line]),
      .coarse_o    (arb_coarse[line]),
      .coarse_err_o(arb_err[line])
    );

    assign s2_saturated[line] = (s2_token_q.edges[line].span == SPAN_SATURATED);
    assign s2_bad_code[line]  = s2_token_q.edges[line].nonmono || s2_token_q.edges[line].overrun;
  end

  logic                              s3_valid_q;
  logic                              s3_lookup_q;
  meta_t                             s3_meta_q;
  logic  [NUM_LINES-1:0]             s3_used_q;
  logic  [NUM_LINES-1:0][FINE_W-1:0] s3_fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q  <= 1'b0;
      s3_lookup_q <= 1'b0;
    end else begin
      s3_valid_q  <= s2_valid_q;
      s3_lookup_q <= s2_lookup_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_meta_q.end_of_job   <= s2_token_q.end_of_job;
    s3_meta_q.mode         <= s2_token_q.mode;
    s3_meta_q.report       <= s2_token_q.report;
    s3_meta_q.hist_shift   <= s2_token_q.hist_shift;
    s3_meta_q.tag          <= s2_token_q.tag;
    s3_meta_q.rep          <= s2_token_q.rep;
    s3_meta_q.flags.guard  <= s2_token_q.flags.guard;
    s3_meta_q.flags.coarse <= s2_token_q.flags.coarse;
    s3_meta_q.flags.range  <= s2_token_q.flags.range || (s2_lookup_q && |(s2_used & s2_saturated));
    s3_meta_q.flags.code   <= s2_token_q.flags.code || (s2_lookup_q && |(s2_used & s2_bad_code));
    s3_meta_q.end_code     <= s2_token_q.end_code;
    s3_meta_q.end_edge     <= s2_token_q.end_edge;
    s3_meta_q.retries      <= s2_token_q.retries;
    s3_used_q              <= s2_used;
    s3_fine_q              <= lookup_fine_i;
  end

  // ==========================================================================
  // Clock counts and fine differences
  // ==========================================================================
  logic signed [    N_W-1:0] count_high;
  logic signed [    N_W-1:0] count_period;
  logic signed [DFINE_W-1:0] fine_high;
  logic signed [DFINE_W-1:0] fine_period;

  assign count_high   = N_W'($signed(arb_coarse[LINE_HIGH])) - N_W'($signed(arb_coarse[0]));
  assign count_period = N_W'($signed(arb_coarse[LINE_PERIOD])) - N_W'($signed(arb_coarse[0]));
  assign fine_high    = DFINE_W'(s3_fine_q[0]) - DFINE_W'(s3_fine_q[LINE_HIGH]);
  assign fine_period  = DFINE_W'(s3_fine_q[0]) - DFINE_W'(s3_fine_q[LINE_PERIOD]);

  logic                      s4_valid_q;
  meta_t                     s4_meta_q;
  logic signed [    N_W-1:0] s4_count_high_q;
  logic signed [    N_W-1:0] s4_count_period_q;
  logic signed [DFINE_W-1:0] s4_fine_high_q;
  logic signed [DFINE_W-1:0] s4_fine_period_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_meta_q              <= s3_meta_q;
    s4_meta_q.flags.coarse <= s3_meta_q.flags.coarse || (s3_lookup_q && |(s3_used_q & arb_err));
    s4_count_high_q        <= count_high;
    s4_count_period_q      <= count_period;
    s4_fine_high_q         <= fine_high;
    s4_fine_period_q       <= fine_period;
  end

  // ==========================================================================
  // Intervals and femtosecond products
  // ==========================================================================
  logic  [INTERVAL_W-1:0] interval_high;
  logic  [INTERVAL_W-1:0] interval_period;
  logic                   s4_ratio;
  logic                   s4_count_range;
  meta_t                  mul_meta_in;

  // Intervals wrap modulo 2^INTERVAL_W. Only counts already flagged as out of
  // range can reach the wrap.
  assign interval_high = {s4_count_high_q[INTERVAL_W-FRAC_W-1:0], FRAC_W'(0)}
      + INTERVAL_W'(s4_fine_high_q);
  assign interval_period = {s4_count_period_q[INTERVAL_W-FRAC_W-1:0], FRAC_W'(0)}
      + INTERVAL_W'(s4_fine_period_q);

  assign s4_ratio = mode_is_ratio(s4_meta_q.mode);
  assign s4_count_range = count_out_of_range(
      s4_count_high_q
  ) || (s4_ratio && count_out_of_range(
      s4_count_period_q
  ));

  always_comb begin
    mul_meta_in             = s4_meta_q;
    mul_meta_in.flags.range = s4_meta_q.flags.range || (!s4_meta_q.end_of_job && s4_count_range);
  end

  logic               mul_valid;
  logic               mul_period_valid;
  logic               mul_period_ratio;
  logic  [PROD_W-1:0] prod_high;
  logic  [PROD_W-1:0] prod_period;
  meta_t              mul_meta;

  tmu_mul #(
    .A_W       (INTERVAL_W),
    .B_W       (PERIOD_FS_W),
    .A_SIGNED  (1'b1),
    .B_SIGNED  (1'b0),
    .ADD_STAGES(2),
    .SIDE_W    ($bits(meta_t))
  ) u_mul_high (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(s4_valid_q),
    .a_i    (interval_high),
    .b_i    (period_fs_i),
    .side_i (mul_meta_in),
    .valid_o(mul_valid),
    .p_o    (prod_high),
    .side_o (mul_meta)
  );

  tmu_mul #(
    .A_W       (INTERVAL_W),
    .B_W       (PERIOD_FS_W),
    .A_SIGNED  (1'b1),
    .B_SIGNED  (1'b0),
    .ADD_STAGES(2),
    .SIDE_W    (1)
  ) u_mul_period (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(s4_valid_q && s4_ratio),
    .a_i    (interval_period),
    .b_i    (period_fs_i),
    .side_i (s4_ratio),
    .valid_o(mul_period_valid),
    .p_o    (prod_period),
    .side_o (mul_period_ratio)
  );

  // ==========================================================================
  // Rounding to femtoseconds
  // ==========================================================================
  // The floor of the product is rounded up when its fraction is above one
  // half, or exactly one half on a positive product, so ties go away from zero.
  logic                        round_up_high;
  logic                        round_up_period;
  logic signed [FS_WIDE_W-1:0] fs_wide_high;
  logic signed [FS_WIDE_W-1:0] fs_wide_period;
  logic                        fs_overflow_high;
  logic                        fs_overflow_period;

  assign round_up_high = prod_high[FRAC_W-1] && ((|prod_high[FRAC_W-2:0]) || !prod_high[PROD_W-1]);
  assign round_up_period = prod_period[FRAC_W-1]
      && ((|prod_period[FRAC_W-2:0]) || !prod_period[PROD_W-1]);
  assign fs_wide_high = prod_high[PROD_W-1:FRAC_W] + FS_WIDE_W'(round_up_high);
  assign fs_wide_period = prod_period[PROD_W-1:FRAC_W] + FS_WIDE_W'(round_up_period);

  assign fs_overflow_high = !((&fs_wide_high[FS_WIDE_W-1:FS_W-1])
      || (~|fs_wide_high[FS_WIDE_W-1:FS_W-1]));
  assign fs_overflow_period = !((&fs_wide_period[FS_WIDE_W-1:FS_W-1])
      || (~|fs_wide_period[FS_WIDE_W-1:FS_W-1]));

  logic                   s5_valid_q;
  meta_t                  s5_meta_q;
  logic signed [FS_W-1:0] s5_high_q;
  logic signed [FS_W-1:0] s5_period_q;
  logic                   s5_overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= mul_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_meta_q     <= mul_meta;
    s5_high_q     <= fs_overflow_high ? '0 : fs_wide_high[FS_W-1:0];
    s5_period_q   <= fs_overflow_period ? '0 : fs_wide_period[FS_W-1:0];
    s5_overflow_q <= fs_overflow_high || (mode_is_ratio(mul_meta.mode) && fs_overflow_period);
  end

  // ==========================================================================
  // Result forming
  // ==========================================================================
  logic s5_ratio;
  logic s5_bad_ratio;
  mid_t mid_in;

  assign s5_ratio     = mode_is_ratio(s5_meta_q.mode);
  assign s5_bad_ratio = (s5_period_q <= 0) || (s5_high_q < 0);

  always_comb begin
    mid_in.need_div          = 1'b0;
    mid_in.result.end_of_job = s5_meta_q.end_of_job;
    mid_in.result.mode       = s5_meta_q.mode;
    mid_in.result.report     = s5_meta_q.report;
    mid_in.result.hist_shift = s5_meta_q.hist_shift;
    mid_in.result.tag        = s5_meta_q.tag;
    mid_in.result.rep        = s5_meta_q.rep;
    mid_in.result.flags      = s5_meta_q.flags;
    mid_in.result.value      = '0;
    mid_in.result.high_fs    = '0;
    mid_in.result.period_fs  = '0;
    mid_in.result.end_code   = s5_meta_q.end_code;
    mid_in.result.end_edge   = s5_meta_q.end_edge;
    mid_in.result.retries    = s5_meta_q.retries;

    if (!s5_meta_q.end_of_job) begin
      mid_in.result.flags.range = s5_meta_q.flags.range || s5_overflow_q
          || (s5_ratio && s5_bad_ratio);
      if (s5_ratio) begin
        mid_in.need_div         = !mid_in.result.flags.range;
        mid_in.result.high_fs   = s5_high_q;
        mid_in.result.period_fs = s5_period_q;
      end else begin
        mid_in.result.value = s5_high_q;
      end
    end
  end

  // ==========================================================================
  // Middle buffer and divider dispatch
  // ==========================================================================
  logic                          mid_in_ready;
  logic        [ INFLIGHT_W-1:0] mid_level;
  logic        [OUT_LEVEL_W-1:0] out_level;
  logic                          mid_valid;
  mid_t                          mid_head;
  logic                          out_in_ready;
  logic                          out_push;
  tmu_result_t                   out_data;
  logic                          direct;
  logic                          div_in_valid;
  logic                          div_in_ready;
  logic                          div_out_valid;
  logic        [  DIV_QUO_W-1:0] div_quot;
  logic                          div_overflow;
  logic                          div_busy_q;
  tmu_result_t                   div_result_q;
  logic        [  DIV_NUM_W-1:0] div_num;

  tmu_fifo #(
    .WIDTH($bits(mid_t)),
    .DEPTH(MID_DEPTH)
  ) u_mid_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (s5_valid_q),
    .in_data_i  (mid_in),
    .in_ready_o (mid_in_ready),
    .out_valid_o(mid_valid),
    .out_data_o (mid_head),
    .out_ready_i(mid_pop),
    .level_o    (mid_level)
  );

  // A result that needs no divide still waits while an earlier one is in the
  // divider, so results keep their order.
  assign direct = mid_valid && !mid_head.need_div && !div_busy_q;
  assign div_in_valid = mid_valid && mid_head.need_div && !div_busy_q;
  assign mid_pop = (direct && out_in_ready) || (div_in_valid && div_in_ready);

  assign div_num = (mid_head.result.mode == MODE_FREQ) ? FREQ_NUM
      : DIV_NUM_W'({mid_head.result.high_fs, FRAC_W'(0)});

  tmu_div #(
    .NUM_W(DIV_NUM_W),
    .DEN_W(DIV_DEN_W),
    .QUO_W(DIV_QUO_W)
  ) u_div (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (div_in_valid),
    .in_ready_o (div_in_ready),
    .num_i      (div_num),
    .den_i      (mid_head.result.period_fs),
    .out_valid_o(div_out_valid),
    .out_ready_i(out_in_ready),
    .quot_o     (div_quot),
    .overflow_o (div_overflow)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_busy_q <= 1'b0;
    end else if (div_in_valid && div_in_ready) begin
      div_busy_q <= 1'b1;
    end else if (div_out_valid && out_in_ready) begin
      div_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_in_valid && div_in_ready) begin
      div_result_q <= mid_head.result;
    end
  end

  always_comb begin
    if (div_busy_q) begin
      out_push             = div_out_valid;
      out_data             = div_result_q;
      out_data.value       = div_overflow ? '0 : VALUE_W'(div_quot);
      out_data.flags.range = div_result_q.flags.range || div_overflow;
    end else begin
      out_push = direct;
      out_data = mid_head.result;
    end
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  tmu_fifo #(
    .WIDTH($bits(tmu_result_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (out_push),
    .in_data_i  (out_data),
    .in_ready_o (out_in_ready),
    .out_valid_o(result_valid_o),
    .out_data_o (result_o),
    .out_ready_i(result_ready_i),
    .level_o    (out_level)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT(a_credit_respected, meas_valid_i |-> in_ready, clk_i, rst_ni)
  `TMU_ASSERT(a_edges_present,
              meas_valid_i && !meas_i.end_of_job |-> ((meas_i.edge_valid & used_lines(meas_i.mode
              )) == used_lines(meas_i.mode)), clk_i, rst_ni)
  `TMU_ASSERT(a_inflight_range, inflight_q <= INFLIGHT_W'(MID_DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_mid_room, s5_valid_q |-> mid_in_ready, clk_i, rst_ni)
  `TMU_ASSERT(a_div_owned, div_out_valid |-> div_busy_q, clk_i, rst_ni)
  `TMU_ASSERT(a_arbiter_aligned, s3_lookup_q |-> ((arb_valid & s3_used_q) == s3_used_q), clk_i,
              rst_ni)
  `TMU_ASSERT(a_mul_aligned, mul_period_valid |-> mul_valid && mul_period_ratio && mode_is_ratio(
                             mul_meta.mode), clk_i, rst_ni)
  `TMU_ASSERT(a_mid_level, mid_level <= inflight_q, clk_i, rst_ni)
  `TMU_ASSERT(a_out_level, out_level <= OUT_LEVEL_W'(OUT_DEPTH), clk_i, rst_ni)
  `TMU_ASSERT(a_idle_no_lookup, lookup_idle_o |-> !lookup_valid_o, clk_i, rst_ni)
  `TMU_ASSERT(a_div_single, div_busy_q == !div_in_ready, clk_i, rst_ni)
  `TMU_ASSERT(a_result_hold, result_valid_o && !result_ready_i |=> result_valid_o && $stable
                             (result_o), clk_i, rst_ni)
  `TMU_COVER(c_wait_for_div, div_busy_q && mid_valid, clk_i, rst_ni)
  `TMU_COVER(c_bad_ratio, s5_valid_q && s5_ratio && s5_bad_ratio, clk_i, rst_ni)
  `TMU_COVER(c_credit_stall, head_valid && !issue, clk_i, rst_ni)

  `TMU_COVER(c_negative_interval,
             s4_valid_q && !s4_meta_q.end_of_job && !s4_ratio && interval_high[INTERVAL_W-1],
             clk_i, rst_ni)
  `TMU_COVER(
      c_late_capture,
      s3_lookup_q && |(s3_used_q &{(|s3_fine_q[2][FINE_W-1:FRAC_W]), (|s3_fine_q[1][FINE_W-1:FRAC_W]), (|s3_fine_q[0][FINE_W-1:FRAC_W])}),
      clk_i, rst_ni)
  `TMU_COVER(c_range_count, s4_valid_q && !s4_meta_q.end_of_job && s4_count_range, clk_i, rst_ni)
  `TMU_COVER(c_range_span, s2_lookup_q && |(s2_used & s2_saturated), clk_i, rst_ni)
  `TMU_COVER(
      c_min_high_width,
      s4_valid_q && !s4_meta_q.end_of_job && (s4_meta_q.mode == MODE_WIDTH) && (interval_high < INTERVAL_W'(7 << FRAC_W)),
      clk_i, rst_ni)
  `TMU_COVER(
      c_min_high_duty,
      s4_valid_q && !s4_meta_q.end_of_job && (s4_meta_q.mode == MODE_DUTY) && (interval_high < INTERVAL_W'(7 << FRAC_W)),
      clk_i, rst_ni)
  `TMU_COVER(
      c_min_high_freq,
      s4_valid_q && !s4_meta_q.end_of_job && (s4_meta_q.mode == MODE_FREQ) && (interval_high < INTERVAL_W'(7 << FRAC_W)),
      clk_i, rst_ni)
  `TMU_COVER(
      c_min_low_duty,
      s4_valid_q && !s4_meta_q.end_of_job && (s4_meta_q.mode == MODE_DUTY) && ((interval_period - interval_high) < INTERVAL_W'(7 << FRAC_W)),
      clk_i, rst_ni)
  `TMU_COVER(
      c_min_low_freq,
      s4_valid_q && !s4_meta_q.end_of_job && (s4_meta_q.mode == MODE_FREQ) && ((interval_period - interval_high) < INTERVAL_W'(7 << FRAC_W)),
      clk_i, rst_ni)

endmodule
