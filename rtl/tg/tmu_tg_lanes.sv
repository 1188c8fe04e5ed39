// ============================================================================
// tmu_tg_lanes.sv : compare lanes, outcomes and macro errors
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_lanes
  import tmu_tg_pkg::*;
  import tmu_tg_pin_pkg::*;
#(
  parameter int unsigned PIN = 0
) (
  input logic      clk_i,
  input logic      rst_ni,
  input tg_state_e state_i,
  input logic      abort_i,

  // Compare events leaving the C0 and C1 queues
  input tg_event_t [TG_LANES-1:0]            compare_event_i,
  input logic      [TG_LANES-1:0][TAG_W-1:0] lane_tag_i,
  input logic      [   SEQ_W-1:0]            latest_seq_i,

  // Timing macro
  input tg_return_t [TG_LANES-1:0] return_i,

  // Outcomes, samples and errors
  output tg_outcome_t [TG_LANES-1:0] outcome_o,
  output tg_sample_t                 sample_o,
  output tg_error_t                  macro_err_o
);

  localparam logic [PIN_W-1:0] PIN_ID = PIN_W'(PIN);

  typedef struct packed {
    logic         valid;
    compare_tag_t tag;
  } lane_record_t;

  // ==========================================================================
  // Compare lanes
  // ==========================================================================
  lane_record_t [TG_LANES-1:0][RETURN_LAT-1:0] record_q;
  logic         [TG_LANES-1:0][     SEQ_W-1:0] due_vector_q;
  logic         [TG_LANES-1:0]                 fired;
  logic         [TG_LANES-1:0]                 due;
  logic         [TG_LANES-1:0]                 pass;
  logic                                        checking;
  compare_tag_t [TG_LANES-1:0]                 fired_tag;
  compare_tag_t [TG_LANES-1:0]                 due_tag;

  assign fired[LANE_C0] = compare_event_i[LANE_C0].valid
                          && (compare_event_i[LANE_C0].action == ACT_STROBE);
  assign fired[LANE_C1] = compare_event_i[LANE_C1].valid
                          && (compare_event_i[LANE_C1].action != ACT_OPEN);

  assign checking = ((state_i == ST_RUNNING) || (state_i == ST_CALIBRATING)) && !abort_i;

  always_comb begin
    for (int lane = 0; lane < TG_LANES; lane++) begin
      fired_tag[lane] = compare_tag_t'(lane_tag_i[lane]);
      due[lane]       = record_q[lane][RETURN_LAT-1].valid;
      due_tag[lane]   = record_q[lane][RETURN_LAT-1].tag;
      unique case (due_tag[lane].expected)
        EXPECT_HIGH: pass[lane] = return_i[lane].high && !return_i[lane].low;
        EXPECT_MID:  pass[lane] = !return_i[lane].high && !return_i[lane].low;
        default:     pass[lane] = return_i[lane].low && !return_i[lane].high;
      endcase
      if (due_tag[lane].window && return_i[lane].glitch) begin
        pass[lane] = 1'b0;
      end
    end
  end

  // Fired compares, due RETURN_LAT cycles later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
    end else if (abort_i) begin
      record_q <= '0;
    end else begin
      for (int lane = 0; lane < TG_LANES; lane++) begin
        record_q[lane][0] <= '{valid: fired[lane], tag: fired_tag[lane]};
        for (int stage = 1; stage < RETURN_LAT; stage++) begin
          record_q[lane][stage] <= record_q[lane][stage-1];
        end
      end
    end
  end

  // Vector number of the compare due next cycle. At most ROB_DEPTH vectors
  // are outstanding, so the reorder index and the latest issue give it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_vector_q <= '0;
    end else begin
      for (int lane = 0; lane < TG_LANES; lane++) begin
        due_vector_q[lane] <= latest_seq_i
                              - SEQ_W'(ROB_W'(latest_seq_i[ROB_W-1:0]
                                              - record_q[lane][RETURN_LAT-2].tag.index));
      end
    end
  end

  // ==========================================================================
  // Outcomes, samples and macro errors
  // ==========================================================================
  tg_outcome_t [TG_LANES-1:0] outcome_q;
  tg_sample_t                 sample_q;
  tg_error_t                  macro_err_q;
  tg_error_t                  macro_err_d;
  tg_sample_t                 sample_d;

  always_comb begin
    macro_err_d = '0;
    sample_d    = '0;
    for (int lane = TG_LANES - 1; lane >= 0; lane--) begin
      if (checking && due[lane] && return_i[lane].valid && due_tag[lane].cal) begin
        sample_d.valid = 1'b1;
        sample_d.high  = return_i[lane].high;
      end
      if (checking && (due[lane] != return_i[lane].valid)) begin
        macro_err_d.valid  = 1'b1;
        macro_err_d.code   = ERR_MACRO;
        macro_err_d.cause  = due[lane] ? CAUSE_MISSING : CAUSE_UNEXPECTED;
        macro_err_d.pin    = PIN_ID;
        macro_err_d.chan   = (lane == LANE_C0) ? CHAN_W'(CH_C0) : CHAN_W'(CH_C1);
        macro_err_d.vector = due[lane] ? due_vector_q[lane] : '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_q   <= '0;
      sample_q    <= '0;
      macro_err_q <= '0;
    end else begin
      for (int lane = 0; lane < TG_LANES; lane++) begin
        outcome_q[lane].valid <= checking && due[lane] && return_i[lane].valid && !due_tag[lane].cal;
        outcome_q[lane].index <= due_tag[lane].index;
        outcome_q[lane].fail <= !pass[lane];
      end
      sample_q    <= sample_d;
      macro_err_q <= macro_err_d;
    end
  end

  assign outcome_o   = outcome_q;
  assign sample_o    = sample_q;
  assign macro_err_o = macro_err_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic any_record;

  always_comb begin
    any_record = 1'b0;
    for (int lane = 0; lane < TG_LANES; lane++) begin
      for (int stage = 0; stage < RETURN_LAT; stage++) begin
        any_record |= record_q[lane][stage].valid;
      end
    end
  end

  `TMU_ASSERT(a_abort_records, abort_i |=> !any_record, clk_i, rst_ni)
  `TMU_ASSERT(a_record_strobe, record_q[LANE_C0][0].valid |-> !record_q[LANE_C0][0].tag.window,
              clk_i, rst_ni)
  `TMU_ASSERT(
      a_lane_outcome,
      checking && due[LANE_C0] && return_i[LANE_C0].valid |=> outcome_o[LANE_C0].valid || sample_o.valid,
      clk_i, rst_ni)
  `TMU_ASSERT(
      a_one_sample_lane,
      !(checking && due[LANE_C0] && due[LANE_C1] && due_tag[LANE_C0].cal && due_tag[LANE_C1].cal),
      clk_i, rst_ni)

  // Compare modes
  `TMU_COVER(
      c_strobe_low,
      checking && due[LANE_C0] && return_i[LANE_C0].valid && !due_tag[LANE_C0].cal && (due_tag[LANE_C0].expected == EXPECT_LOW),
      clk_i, rst_ni)
  `TMU_COVER(
      c_strobe_high,
      checking && due[LANE_C0] && return_i[LANE_C0].valid && !due_tag[LANE_C0].cal && (due_tag[LANE_C0].expected == EXPECT_HIGH),
      clk_i, rst_ni)
  `TMU_COVER(
      c_strobe_mid,
      checking && due[LANE_C0] && return_i[LANE_C0].valid && !due_tag[LANE_C0].cal && (due_tag[LANE_C0].expected == EXPECT_MID),
      clk_i, rst_ni)
  `TMU_COVER(c_strobe_fail, outcome_q[LANE_C0].valid && outcome_q[LANE_C0].fail, clk_i, rst_ni)
  `TMU_COVER(
      c_window_low,
      checking && due[LANE_C1] && return_i[LANE_C1].valid && due_tag[LANE_C1].window && (due_tag[LANE_C1].expected == EXPECT_LOW),
      clk_i, rst_ni)
  `TMU_COVER(
      c_window_high,
      checking && due[LANE_C1] && return_i[LANE_C1].valid && due_tag[LANE_C1].window && (due_tag[LANE_C1].expected == EXPECT_HIGH),
      clk_i, rst_ni)
  `TMU_COVER(
      c_window_mid,
      checking && due[LANE_C1] && return_i[LANE_C1].valid && due_tag[LANE_C1].window && (due_tag[LANE_C1].expected == EXPECT_MID),
      clk_i, rst_ni)
  `TMU_COVER(
      c_window_glitch,
      checking && due[LANE_C1] && return_i[LANE_C1].valid && due_tag[LANE_C1].window && return_i[LANE_C1].glitch,
      clk_i, rst_ni)

  // Macro error causes
  `TMU_COVER(c_unexpected_c0, checking && !due[LANE_C0] && return_i[LANE_C0].valid, clk_i, rst_ni)
  `TMU_COVER(c_unexpected_c1, checking && !due[LANE_C1] && return_i[LANE_C1].valid, clk_i, rst_ni)
  `TMU_COVER(c_missing_c0, checking && due[LANE_C0] && !return_i[LANE_C0].valid, clk_i, rst_ni)
  `TMU_COVER(c_missing_c1, checking && due[LANE_C1] && !return_i[LANE_C1].valid, clk_i, rst_ni)

endmodule
