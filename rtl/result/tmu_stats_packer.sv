// ============================================================================
// tmu_stats_packer.sv : statistics record queue and beat serializer
// ============================================================================

`include "tmu_assert.svh"

module tmu_stats_packer
  import tmu_pkg::*;
#(
  parameter int unsigned BANK_W = 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Record entries in arrival order
  input  logic                             entry_valid_i,
  input  logic                             entry_drain_i,
  input  logic            [    BANK_W-1:0] entry_bank_i,
  input  tmu_mode_e                        entry_mode_i,
  input  logic            [     TAG_W-1:0] entry_tag_i,
  input  logic            [    REPS_W-1:0] entry_rep_i,
  input  tmu_err_e                         entry_code_i,
  input  logic            [LINE_IDX_W-1:0] entry_edge_i,
  input  tmu_meas_flags_t                  entry_flags_i,
  input  logic            [   VALUE_W-1:0] entry_value_i,
  input  logic            [      FS_W-1:0] entry_high_fs_i,
  input  logic            [      FS_W-1:0] entry_period_fs_i,
  input  logic            [    REPS_W-1:0] entry_retries_i,
  output logic                             entry_ready_o,

  // Totals of the bank named by the queue head
  output logic            [   BANK_W-1:0]                   bank_o,
  input  logic                                              bank_ready_i,
  input  logic            [   REPS_W-1:0]                   valid_count_i,
  input  logic            [   REPS_W-1:0]                   error_count_i,
  input  logic            [   REPS_W-1:0]                   code_count_i,
  input  tmu_meas_flags_t                                   flags_i,
  input  logic            [  VALUE_W-1:0]                   x0_i,
  input  logic            [  VALUE_W-1:0]                   min_i,
  input  logic            [  VALUE_W-1:0]                   max_i,
  input  logic            [    SUM_W-1:0]                   sum_dev_i,
  input  logic            [  SQSUM_W-1:0]                   sum_square_i,
  input  logic            [HIST_BINS-1:0][HIST_COUNT_W-1:0] hist_i,

  // Records to the stream
  output logic        rec_valid_o,
  output logic [63:0] rec_data_o,
  output logic        rec_last_o,
  input  logic        rec_ready_i,

  // Bank release
  output logic              release_o,
  output logic [BANK_W-1:0] release_bank_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================
  localparam int unsigned REC_QUEUE_DEPTH = 4;
  localparam int unsigned BEAT_W = 64;
  localparam int unsigned BINS_PER_BEAT = BEAT_W / HIST_COUNT_W;
  localparam int unsigned HIST_HDR_BEAT = SUM_BEATS + 1;
  localparam int unsigned DRAIN_LAST_BEAT = SUM_BEATS + HIST_BEATS + 1;
  localparam int unsigned BEAT_IDX_W = $clog2(DRAIN_LAST_BEAT + 1);
  localparam int unsigned HDR_BEATS_W = 9;
  localparam int unsigned SUM_IDX_W = $clog2(SUM_BEATS);

  typedef enum logic {
    DESC_MEAS  = 1'b0,
    DESC_DRAIN = 1'b1
  } desc_kind_e;

  // One entry per record, in arrival order. A drain entry names the bank
  // whose summary and histogram follow.
  typedef struct packed {
    desc_kind_e            kind;
    logic [BANK_W-1:0]     bank;
    logic                  ratio;
    tmu_mode_e             mode;
    logic [TAG_W-1:0]      tag;
    logic [REPS_W-1:0]     rep;
    tmu_err_e              code;
    logic [LINE_IDX_W-1:0] edge_idx;
    tmu_meas_flags_t       flags;
    logic [VALUE_W-1:0]    value;
    logic [FS_W-1:0]       high_fs;
    logic [FS_W-1:0]       period_fs;
    logic [REPS_W-1:0]     retries;
  } rec_desc_t;

  function automatic logic [BEAT_W-1:0] sign_extend(input logic [VALUE_W-1:0] value);
    return {{(BEAT_W - VALUE_W) {value[VALUE_W-1]}}, value};
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // record queue
  rec_desc_t                                          in_desc;
  logic                                               rq_out_valid;
  rec_desc_t                                          head;
  logic                                               rq_pop;

  // serializer and output register
  logic         [   BEAT_IDX_W-1:0]                   beat_q;
  logic         [   BEAT_IDX_W-1:0]                   head_last_beat;
  logic                                               ser_valid;
  logic                                               ser_last;
  logic                                               ser_record_end;
  logic         [       BEAT_W-1:0]                   ser_data;
  logic                                               load;
  logic                                               out_valid_q;
  logic         [       BEAT_W-1:0]                   out_data_q;
  logic                                               out_last_q;
  logic                                               out_release_q;
  logic         [       BANK_W-1:0]                   out_bank_q;
  logic                                               release_q;
  logic         [       BANK_W-1:0]                   release_bank_q;

  // beat contents
  tmu_rec_hdr_t                                       meas_header;
  tmu_rec_hdr_t                                       sum_header;
  tmu_rec_hdr_t                                       hist_header;
  logic         [    SUM_BEATS-1:0][      BEAT_W-1:0] sum_payload;
  logic         [    SUM_IDX_W-1:0]                   sum_index;
  logic         [   BEAT_IDX_W-1:0]                   hist_index;
  logic         [BINS_PER_BEAT-1:0][HIST_COUNT_W-1:0] hist_beat;

  // ==========================================================================
  // Record queue
  // ==========================================================================
  always_comb begin
    in_desc.kind      = entry_drain_i ? DESC_DRAIN : DESC_MEAS;
    in_desc.bank      = entry_bank_i;
    in_desc.ratio     = mode_is_ratio(entry_mode_i);
    in_desc.mode      = entry_mode_i;
    in_desc.tag       = entry_tag_i;
    in_desc.rep       = entry_rep_i;
    in_desc.code      = entry_code_i;
    in_desc.edge_idx  = entry_edge_i;
    in_desc.flags     = entry_flags_i;
    in_desc.value     = entry_value_i;
    in_desc.high_fs   = entry_high_fs_i;
    in_desc.period_fs = entry_period_fs_i;
    in_desc.retries   = entry_retries_i;
  end

  tmu_fifo #(
    .WIDTH($bits(rec_desc_t)),
    .DEPTH(REC_QUEUE_DEPTH)
  ) u_rec_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (entry_valid_i),
    .in_data_i  (in_desc),
    .in_ready_o (entry_ready_o),
    .out_valid_o(rq_out_valid),
    .out_data_o (head),
    .out_ready_i(rq_pop),
    // The level is not used, so the pin is left open.
    // verilator lint_off PINCONNECTEMPTY
    .level_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  assign bank_o = head.bank;

  // ==========================================================================
  // Serializer
  // ==========================================================================
  always_comb begin
    if (head.kind == DESC_DRAIN) begin
      head_last_beat = BEAT_IDX_W'(DRAIN_LAST_BEAT);
    end else if (head.ratio) begin
      head_last_beat = BEAT_IDX_W'(MEAS_BEATS_RATIO);
    end else begin
      head_last_beat = BEAT_IDX_W'(MEAS_BEATS_INTERVAL);
    end
  end

  assign ser_valid = rq_out_valid && ((head.kind == DESC_MEAS) || bank_ready_i);
  assign ser_last = (beat_q == head_last_beat);

  // The summary and the histogram are separate records within one drain
  assign ser_record_end = ser_last || ((head.kind == DESC_DRAIN)
                                       && (beat_q == BEAT_IDX_W'(SUM_BEATS)));
  assign load = ser_valid && (!out_valid_q || rec_ready_i);
  assign rq_pop = load && ser_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (load) begin
      beat_q <= ser_last ? '0 : beat_q + 1'b1;
    end
  end

  // ==========================================================================
  // Beat contents
  // ==========================================================================
  always_comb begin
    meas_header = '0;
    meas_header.rtype = REC_MEAS;
    meas_header.mode = {1'b0, head.mode};
    meas_header.tag = head.tag;
    meas_header.rep = head.rep;
    meas_header.beats = head.ratio ? HDR_BEATS_W'(MEAS_BEATS_RATIO)
                                   : HDR_BEATS_W'(MEAS_BEATS_INTERVAL);
    meas_header.code = head.code;
    meas_header.flags = head.flags;

    sum_header = '0;
    sum_header.rtype = REC_SUM;
    sum_header.mode = {1'b0, head.mode};
    sum_header.tag = head.tag;
    sum_header.rep = head.rep;
    sum_header.beats = HDR_BEATS_W'(SUM_BEATS);
    sum_header.code = head.code;
    sum_header.edge_idx = head.edge_idx;
    sum_header.flags = flags_i;

    hist_header = '0;
    hist_header.rtype = REC_HIST;
    hist_header.mode = {1'b0, head.mode};
    hist_header.tag = head.tag;
    hist_header.rep = valid_count_i;
    hist_header.beats = HDR_BEATS_W'(HIST_BEATS);
    hist_header.code = head.code;
    hist_header.edge_idx = head.edge_idx;
  end

  // Summary payload
  always_comb begin
    sum_payload[0] = {head.retries, code_count_i, error_count_i, valid_count_i};
    sum_payload[1] = sign_extend(min_i);
    sum_payload[2] = sign_extend(max_i);
    sum_payload[3] = sign_extend(x0_i);
    sum_payload[4] = sum_dev_i[BEAT_W-1:0];
    sum_payload[5] = {(BEAT_W) {sum_dev_i[SUM_W-1]}};
    sum_payload[6] = sum_square_i[BEAT_W-1:0];
    sum_payload[7] = BEAT_W'(sum_square_i[SQSUM_W-1:BEAT_W]);
  end

  assign sum_index  = SUM_IDX_W'(beat_q - 1'b1);
  assign hist_index = beat_q - BEAT_IDX_W'(HIST_HDR_BEAT + 1);
  assign hist_beat  = hist_i[hist_index*BINS_PER_BEAT+:BINS_PER_BEAT];

  always_comb begin
    if (head.kind == DESC_MEAS) begin
      case (beat_q)
        BEAT_IDX_W'(0): ser_data = meas_header;
        BEAT_IDX_W'(1): ser_data = sign_extend(head.value);
        BEAT_IDX_W'(2): ser_data = sign_extend(head.high_fs);
        default:        ser_data = sign_extend(head.period_fs);
      endcase
    end else if (beat_q == '0) begin
      ser_data = sum_header;
    end else if (beat_q < BEAT_IDX_W'(HIST_HDR_BEAT)) begin
      ser_data = sum_payload[sum_index];
    end else if (beat_q == BEAT_IDX_W'(HIST_HDR_BEAT)) begin
      ser_data = hist_header;
    end else begin
      ser_data = hist_beat;
    end
  end

  // ==========================================================================
  // Output register and bank release
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_data_q    <= '0;
      out_last_q    <= 1'b0;
      out_release_q <= 1'b0;
      out_bank_q    <= '0;
    end else if (load) begin
      out_valid_q   <= 1'b1;
      out_data_q    <= ser_data;
      out_last_q    <= ser_record_end;
      out_release_q <= ser_last && (head.kind == DESC_DRAIN);
      out_bank_q    <= head.bank;
    end else if (rec_ready_i) begin
      out_valid_q   <= 1'b0;
      out_release_q <= 1'b0;
    end
  end

  // The bank is released once the last histogram beat has been taken by the
  // stream side, and cleared in the same cycle for its next job.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q      <= 1'b0;
      release_bank_q <= '0;
    end else begin
      release_q      <= out_valid_q && rec_ready_i && out_release_q;
      release_bank_q <= out_bank_q;
    end
  end

  assign release_o      = release_q;
  assign release_bank_o = release_bank_q;
  assign rec_valid_o    = out_valid_q;
  assign rec_data_o     = out_data_q;
  assign rec_last_o     = out_last_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT_INIT(a_hist_beats, HIST_BEATS * BINS_PER_BEAT == HIST_BINS)

  `TMU_ASSERT(a_entry_room, entry_valid_i |-> entry_ready_o, clk_i, rst_ni)
  `TMU_ASSERT(a_rec_hold, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_data_o)
                          && $stable(rec_last_o), clk_i, rst_ni)
  `TMU_ASSERT(a_beat_idle, !rq_out_valid |-> (beat_q == '0), clk_i, rst_ni)
  `TMU_ASSERT(a_beat_in_record, rq_out_valid |-> (beat_q <= head_last_beat), clk_i, rst_ni)
  `TMU_ASSERT(a_drain_final, load && (head.kind == DESC_DRAIN) |-> bank_ready_i, clk_i, rst_ni)
  `TMU_ASSERT(a_release_on_last, release_q |-> $past(out_release_q && out_last_q), clk_i, rst_ni)

endmodule
