// ============================================================================
// tmu_tg_pin.sv : pin slice, edge times, formatter and event queues
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_pin
  import tmu_tg_pkg::*;
  import tmu_tg_pin_pkg::*;
#(
  parameter int unsigned PIN = 0
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input tg_state_e               state_i,
  input logic      [CYCLE_W-1:0] now_i,

  // Issued vectors and run control
  input tg_issue_t issue_i,
  input logic      abort_i,
  input logic      drivers_off_i,

  // Timing memory and deskew registers
  input  tg_table_req_t                                table_req_i,
  output logic                                         table_ready_o,
  output logic          [APB_DATA_W-1:0]               table_rdata_o,
  input  tg_deskew_wr_t                                reg_deskew_wr_i,
  input  tg_deskew_wr_t                                cal_deskew_wr_i,
  output logic          [  TG_CHANS-1:0][DESKEW_W-1:0] deskew_o,

  // Calibration controls
  input tg_cal_ctrl_t                cal_ctrl_i,
  input logic         [OFFSET_W-1:0] cal_time_i,
  input logic                        cal_active_i,

  // Timing macro
  output tg_event_t  [TG_CHANS-1:0] event_o,
  input  tg_return_t [TG_LANES-1:0] return_i,

  // Outcomes, samples and errors
  output tg_outcome_t [TG_LANES-1:0] outcome_o,
  output tg_sample_t                 sample_o,
  output tg_error_t                  timing_err_o,
  output tg_error_t                  macro_err_o,
  output logic                       idle_o
);

  // ==========================================================================
  // Types
  // ==========================================================================
  localparam logic [PIN_W-1:0] PIN_ID = PIN_W'(PIN);
  localparam int unsigned FORMAT_W = $bits(format_e);
  localparam int unsigned CONFIG_W = FORMAT_W + 1;
  localparam int unsigned WORD_FIELD_W = OFFSET_W;
  localparam int unsigned CONFIG_WORD = TG_CHANS;

  // One timing set of the pin, word s of the timing memory
  typedef struct packed {
    logic                              window;
    format_e                           format;
    logic [TG_CHANS-1:0][OFFSET_W-1:0] offset;
  } timing_word_t;

  localparam int unsigned TIMING_W = $bits(timing_word_t);

  typedef enum logic [1:0] {
    TABLE_IDLE  = 2'd0,
    TABLE_READ  = 2'd1,
    TABLE_MERGE = 2'd2,
    TABLE_DONE  = 2'd3
  } table_state_e;

  // Issued vector, one cycle after issue
  typedef struct packed {
    logic                valid;
    logic                cal;
    logic sample;
    logic [SEQ_W-1:0]    seq;
    pin_code_e           code;
    cal_phase_e          phase;
    logic [OFFSET_W-1:0] nom_drive;
    logic [OFFSET_W-1:0] search_time;
    logic                active;
  } vector_stage_t;

  // Placed events of one vector, two and three cycles after issue
  typedef struct packed {
    logic                              valid;
    logic [SEQ_W-1:0]                  seq;
    logic [TG_CHANS-1:0]               place;
    logic [TG_CHANS-1:0][ACTION_W-1:0] action;
    compare_tag_t                      tag;
    logic                              window_bad;
  } event_stage_t;

  // ==========================================================================
  // Timing memory
  // ==========================================================================
  table_state_e                   table_state_q;
  tg_table_req_t                  table_req_q;
  logic          [APB_DATA_W-1:0] table_rdata_q;
  logic                           table_take;
  logic                           table_store;
  logic          [APB_DATA_W-1:0] old_field;
  logic          [APB_DATA_W-1:0] byte_mask;
  logic          [APB_DATA_W-1:0] new_field;
  timing_word_t                   old_word;
  timing_word_t                   new_word;

  logic                           ram_en;
  logic                           ram_we;
  logic          [     SET_W-1:0] ram_addr;
  logic          [  TIMING_W-1:0] ram_rdata;
  logic                           run_read;

  assign table_take = table_req_i.valid && (table_req_i.pin == PIN_ID)
                      && (table_state_q == TABLE_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_state_q <= TABLE_IDLE;
      table_req_q   <= '0;
      table_rdata_q <= '0;
    end else begin
      unique case (table_state_q)
        TABLE_IDLE: begin
          if (table_take) begin
            table_req_q   <= table_req_i;
            table_state_q <= TABLE_READ;
          end
        end
        TABLE_READ: begin
          table_state_q <= TABLE_MERGE;
        end
        TABLE_MERGE: begin
          table_rdata_q <= old_field;
          table_state_q <= TABLE_DONE;
        end
        default: begin
          table_state_q <= TABLE_IDLE;
        end
      endcase
    end
  end

  // Read, merge with the strobes, write back
  assign old_word = timing_word_t'(ram_rdata);

  always_comb begin
    old_field = '0;
    if (table_req_q.word < WORD_SEL_W'(TG_CHANS)) begin
      old_field = APB_DATA_W'(old_word.offset[table_req_q.word]);
    end else if (table_req_q.word == WORD_SEL_W'(CONFIG_WORD)) begin
      old_field = APB_DATA_W'({old_word.window, old_word.format});
    end
  end

  always_comb begin
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      byte_mask[8*lane+:8] = {8{table_req_q.strb[lane]}};
    end
  end

  assign new_field = (old_field & ~byte_mask) | (table_req_q.wdata & byte_mask);

  always_comb begin
    new_word = old_word;
    if (table_req_q.word < WORD_SEL_W'(TG_CHANS)) begin
      new_word.offset[table_req_q.word] = new_field[WORD_FIELD_W-1:0];
    end else if (table_req_q.word == WORD_SEL_W'(CONFIG_WORD)) begin
      {new_word.window, new_word.format} = new_field[CONFIG_W-1:0];
    end
  end

  assign table_store = (table_state_q == TABLE_MERGE) && table_req_q.write
                       && (table_req_q.strb != '0) && (table_req_q.word <= WORD_SEL_W'(CONFIG_WORD));

  // The run path owns the port from issue on, table accesses only in IDLE
  assign run_read = issue_i.valid && !issue_i.cal;
  assign ram_en = run_read || (table_state_q == TABLE_READ) || table_store;
  assign ram_we = table_store;
  assign ram_addr = (table_state_q == TABLE_IDLE) ? issue_i.set : table_req_q.set;

  tmu_ram_1p #(
    .DEPTH(TG_SETS),
    .WIDTH(TIMING_W)
  ) u_timing_ram (
    .clk_i  (clk_i),
    .en_i   (ram_en),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(new_word),
    .rdata_o(ram_rdata)
  );

  assign table_ready_o = (table_state_q == TABLE_DONE);
  assign table_rdata_o = table_rdata_q;

  // Request fields consumed at the take, and bits above the widest field
  logic unused_table;
  assign unused_table = table_req_q.valid ^ (^table_req_q.pin) ^ (^new_field[APB_DATA_W-1:WORD_FIELD_W]);

  // ==========================================================================
  // Deskew registers
  // ==========================================================================
  logic [TG_CHANS-1:0][DESKEW_W-1:0] deskew_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deskew_q <= '0;
    end else begin
      for (int chan = 0; chan < TG_CHANS; chan++) begin
        if (cal_deskew_wr_i.valid && (cal_deskew_wr_i.chan == CHAN_W'(chan))) begin
          deskew_q[chan] <= cal_deskew_wr_i.value;
        end else if (reg_deskew_wr_i.valid && (reg_deskew_wr_i.chan == CHAN_W'(chan))) begin
          deskew_q[chan] <= reg_deskew_wr_i.value;
        end
      end
    end
  end

  assign deskew_o = deskew_q;

  // ==========================================================================
  // Issue stage
  // ==========================================================================
  vector_stage_t             vector_q;
  logic          [SEQ_W-1:0] latest_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_q     <= '0;
      latest_seq_q <= '0;
    end else begin
      vector_q.valid <= issue_i.valid && !abort_i;
      if (issue_i.valid) begin
        vector_q.cal         <= issue_i.cal;
        vector_q.sample      <= issue_i.sample;
        vector_q.seq         <= issue_i.seq;
        vector_q.code        <= issue_i.codes[PIN];
        vector_q.phase       <= cal_ctrl_i.phase;
        vector_q.nom_drive   <= cal_ctrl_i.nom_drive;
        vector_q.search_time <= cal_time_i;
        vector_q.active      <= cal_active_i;
        latest_seq_q         <= issue_i.seq;
      end
    end
  end

  // ==========================================================================
  // Formatter
  // ==========================================================================
  logic                                      drive_on_q;
  logic                                      drive_on_d;
  logic         [TG_CHANS-1:0]               place;
  logic         [TG_CHANS-1:0][ACTION_W-1:0] action;
  logic         [TG_CHANS-1:0][OFFSET_W-1:0] edge_offset;
  logic         [TG_CHANS-1:0][DESKEW_W-1:0] edge_deskew;
  compare_tag_t                              tag;
  logic                                      window_bad;
  logic                                      level;

  assign level = vector_q.code[0];

  // The END flag matters to the period generator and result unit only
  logic unused_last;
  assign unused_last = issue_i.last;

  always_comb begin
    place       = '0;
    action      = '0;
    edge_offset = old_word.offset;
    edge_deskew = deskew_q;
    window_bad  = 1'b0;
    drive_on_d  = drive_on_q;

    tag         = '0;
    tag.cal     = vector_q.cal;
    tag.window  = old_word.window && !vector_q.cal;
    tag.index   = vector_q.seq[ROB_W-1:0];
    unique case (vector_q.code)
      PIN_CH:  tag.expected = EXPECT_HIGH;
      PIN_CM:  tag.expected = EXPECT_MID;
      default: tag.expected = EXPECT_LOW;
    endcase

    if (!vector_q.cal) begin
      // Pattern vector
      unique case (vector_q.code)
        PIN_D0, PIN_D1: begin
          drive_on_d    = 1'b1;
          place[CH_E1]  = 1'b1;
          action[CH_E1] = {1'b0, level};
          unique case (old_word.format)
            FMT_RZ: begin
              place[CH_E2]  = 1'b1;
              action[CH_E2] = ACT_LOW;
            end
            FMT_RO: begin
              place[CH_E2]  = 1'b1;
              action[CH_E2] = ACT_HIGH;
            end
            FMT_SBC: begin
              place[CH_E0]  = 1'b1;
              action[CH_E0] = {1'b0, !level};
              place[CH_E2]  = 1'b1;
              action[CH_E2] = {1'b0, !level};
            end
            default: begin
            end
          endcase
        end
        PIN_CL, PIN_CH, PIN_CM: begin
          drive_on_d    = 1'b0;
          place[CH_E3]  = drive_on_q;
          action[CH_E3] = ACT_OFF;
          place[CH_C0]  = 1'b1;
          if (old_word.window) begin
            action[CH_C0] = ACT_OPEN;
            place[CH_C1]  = 1'b1;
            action[CH_C1] = ACT_CLOSE;
            window_bad    = (old_word.offset[CH_C1] <= old_word.offset[CH_C0]);
          end else begin
            action[CH_C0] = ACT_STROBE;
          end
        end
        PIN_MASK: begin
          drive_on_d    = 1'b0;
          place[CH_E3]  = drive_on_q;
          action[CH_E3] = ACT_OFF;
        end
        default: begin
        end
      endcase
    end else begin
      // Calibration vector, fixed edges without deskew
      edge_offset = '0;
      edge_deskew = '0;
      if (vector_q.sample) begin
        unique case (vector_q.phase)
          PH_C0: begin
            place[CH_C0]       = 1'b1;
            action[CH_C0]      = ACT_STROBE;
            edge_offset[CH_C0] = vector_q.search_time;
          end
          PH_C1: begin
            place[CH_C1]       = 1'b1;
            action[CH_C1]      = ACT_STROBE;
            edge_offset[CH_C1] = vector_q.search_time;
          end
          default: begin
            if (vector_q.active) begin
              place[CH_C0]       = 1'b1;
              action[CH_C0]      = ACT_STROBE;
              edge_offset[CH_C0] = vector_q.search_time;
              edge_deskew[CH_C0] = deskew_q[CH_C0];
              unique case (vector_q.phase)
                PH_E0: begin
                  place[CH_E1]       = 1'b1;
                  action[CH_E1]      = ACT_LOW;
                  place[CH_E0]       = 1'b1;
                  action[CH_E0]      = ACT_HIGH;
                  edge_offset[CH_E0] = vector_q.nom_drive;
                end
                PH_E1: begin
                  place[CH_E0]       = 1'b1;
                  action[CH_E0]      = ACT_LOW;
                  place[CH_E1]       = 1'b1;
                  action[CH_E1]      = ACT_HIGH;
                  edge_offset[CH_E1] = vector_q.nom_drive;
                end
                PH_E2: begin
                  place[CH_E0]       = 1'b1;
                  action[CH_E0]      = ACT_LOW;
                  place[CH_E2]       = 1'b1;
                  action[CH_E2]      = ACT_HIGH;
                  edge_offset[CH_E2] = vector_q.nom_drive;
                end
                default: begin
                  place[CH_E1]       = 1'b1;
                  action[CH_E1]      = ACT_HIGH;
                  place[CH_E3]       = 1'b1;
                  action[CH_E3]      = ACT_OFF;
                  edge_offset[CH_E3] = vector_q.nom_drive;
                end
              endcase
            end
          end
        endcase
      end
    end

    if (!vector_q.valid) begin
      place      = '0;
      window_bad = 1'b0;
    end
  end

  // Driver state in vector order, calibration vectors leave it alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_on_q <= 1'b0;
    end else if (drivers_off_i || abort_i) begin
      drive_on_q <= 1'b0;
    end else if (vector_q.valid && !vector_q.cal) begin
      drive_on_q <= drive_on_d;
    end
  end

  // ==========================================================================
  // Edge times
  // ==========================================================================
  logic         [TG_CHANS-1:0][CYCLE_W-1:0] fire_cycle;
  logic         [TG_CHANS-1:0][ CODE_W-1:0] fire_code;
  event_stage_t                             sum_q;
  event_stage_t                             entry_q;

  tmu_tg_edge_calc u_edge_calc (
    .clk_i       (clk_i),
    .t0_cycle_i  (issue_i.t0_cycle),
    .t0_frac_i   (issue_i.t0_frac),
    .offset_i    (edge_offset),
    .deskew_i    (edge_deskew),
    .fire_cycle_o(fire_cycle),
    .code_o      (fire_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q   <= '0;
      entry_q <= '0;
    end else begin
      sum_q.valid      <= vector_q.valid && !abort_i;
      sum_q.seq        <= vector_q.seq;
      sum_q.place      <= place;
      sum_q.action     <= action;
      sum_q.tag        <= tag;
      sum_q.window_bad <= window_bad;
      entry_q          <= sum_q;
      entry_q.valid    <= sum_q.valid && !abort_i;
    end
  end

  // ==========================================================================
  // Event queues
  // ==========================================================================
  logic      [TG_CHANS-1:0]            offer_valid;
  logic      [TG_CHANS-1:0]            offer_error;
  logic      [TG_CHANS-1:0][      3:0] offer_cause;
  tg_event_t [TG_CHANS-1:0]            queue_event;
  logic      [TG_CHANS-1:0]            queue_empty;
  logic      [TG_LANES-1:0][TAG_W-1:0] lane_tag;
  logic      [TG_CHANS-1:0]            queue_flush;
  logic                                drivers_off_q;

  // A bad window keeps its closing out of the queue
  always_comb begin
    for (int chan = 0; chan < TG_CHANS; chan++) begin
      offer_valid[chan] = entry_q.valid && entry_q.place[chan] && !abort_i;
      queue_flush[chan] = abort_i;
    end
    offer_valid[CH_C1] = offer_valid[CH_C1] && !entry_q.window_bad;
    queue_flush[CH_E3] = abort_i || drivers_off_i;
  end

  for (genvar chan = 0; chan < TG_CHANS; chan++) begin : g_queue
    if (chan < CH_C0) begin : g_drive
      logic unused_tag;

      tmu_tg_event_queue #(
        .DEPTH(EVQ_DEPTH),
        .TAG_W(1)
      ) u_queue (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .flush_i       (queue_flush[chan]),
        .now_i         (now_i),
        .offer_valid_i (offer_valid[chan]),
        .offer_cycle_i (fire_cycle[chan]),
        .offer_code_i  (fire_code[chan]),
        .offer_action_i(entry_q.action[chan]),
        .offer_tag_i   (1'b0),
        .offer_error_o (offer_error[chan]),
        .offer_cause_o (offer_cause[chan]),
        .event_o       (queue_event[chan]),
        .event_tag_o   (unused_tag),
        .empty_o       (queue_empty[chan])
      );
    end else begin : g_compare
      tmu_tg_event_queue #(
        .DEPTH(EVQ_DEPTH),
        .TAG_W(TAG_W)
      ) u_queue (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .flush_i       (queue_flush[chan]),
        .now_i         (now_i),
        .offer_valid_i (offer_valid[chan]),
        .offer_cycle_i (fire_cycle[chan]),
        .offer_code_i  (fire_code[chan]),
        .offer_action_i(entry_q.action[chan]),
        .offer_tag_i   (entry_q.tag),
        .offer_error_o (offer_error[chan]),
        .offer_cause_o (offer_cause[chan]),
        .event_o       (queue_event[chan]),
        .event_tag_o   (lane_tag[chan-CH_C0]),
        .empty_o       (queue_empty[chan])
      );
    end
  end

  // Driver-off of E3 in the cycle after drivers_off_i
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drivers_off_q <= 1'b0;
    end else begin
      drivers_off_q <= drivers_off_i;
    end
  end

  // The E3 queue is flushed with drivers_off_i and its output reads all zero
  // in the next cycle, so one OR gate after the flops adds the driver-off event.
  always_comb begin
    event_o               = queue_event;
    event_o[CH_E3].valid  = queue_event[CH_E3].valid || drivers_off_q;
    event_o[CH_E3].action = queue_event[CH_E3].action | (drivers_off_q ? ACT_OFF : '0);
  end

  assign idle_o = !vector_q.valid && !sum_q.valid && !entry_q.valid && (&queue_empty);

  // ==========================================================================
  // Timing errors
  // ==========================================================================
  tg_error_t timing_err_q;
  tg_error_t timing_err_d;

  // First failing channel, one cause per channel. A closing that passes the
  // queue checks reads CAUSE_WINDOW from its queue.
  always_comb begin
    timing_err_d = '0;
    for (int chan = TG_CHANS - 1; chan >= 0; chan--) begin
      if (entry_q.valid && entry_q.place[chan] && !abort_i
          && (offer_error[chan] || ((chan == CH_C1) && entry_q.window_bad))) begin
        timing_err_d.valid  = 1'b1;
        timing_err_d.code   = ERR_TIMING;
        timing_err_d.cause  = offer_cause[chan];
        timing_err_d.pin    = PIN_ID;
        timing_err_d.chan   = CHAN_W'(chan);
        timing_err_d.vector = entry_q.seq;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_err_q <= '0;
    end else begin
      timing_err_q <= timing_err_d;
    end
  end

  assign timing_err_o = timing_err_q;

  // ==========================================================================
  // Compare lanes and outcomes
  // ==========================================================================
  tmu_tg_lanes #(
    .PIN(PIN)
  ) u_lanes (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .state_i        (state_i),
    .abort_i        (abort_i),
    .compare_event_i(queue_event[CH_C1:CH_C0]),
    .lane_tag_i     (lane_tag),
    .latest_seq_i   (latest_seq_q),
    .return_i       (return_i),
    .outcome_o      (outcome_o),
    .sample_o       (sample_o),
    .macro_err_o    (macro_err_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic any_event;
  logic other_event;

  always_comb begin
    any_event   = 1'b0;
    other_event = 1'b0;
    for (int chan = 0; chan < TG_CHANS; chan++) begin
      any_event |= event_o[chan].valid;
      if (chan != CH_E3) begin
        other_event |= event_o[chan].valid;
      end
    end
  end

  `TMU_ASSERT(a_ram_one_user, run_read |-> table_state_q == TABLE_IDLE, clk_i, rst_ni)
  `TMU_ASSERT(a_table_in_idle, table_take |-> state_i == ST_IDLE, clk_i, rst_ni)
  `TMU_ASSERT(a_deskew_one_source, !(reg_deskew_wr_i.valid && cal_deskew_wr_i.valid), clk_i, rst_ni)
  `TMU_ASSERT(a_deskew_chan_reg,
              reg_deskew_wr_i.valid |-> reg_deskew_wr_i.chan < CHAN_W'(TG_CHANS), clk_i, rst_ni)
  `TMU_ASSERT(a_deskew_chan_cal,
              cal_deskew_wr_i.valid |-> cal_deskew_wr_i.chan < CHAN_W'(TG_CHANS), clk_i, rst_ni)
  `TMU_ASSERT(a_off_alone, drivers_off_q |-> !queue_event[CH_E3].valid, clk_i, rst_ni)
  `TMU_ASSERT(a_abort_off_only, abort_i |=> !other_event && !queue_event[CH_E3].valid, clk_i,
              rst_ni)
  `TMU_ASSERT(a_abort_quiet, abort_i |-> ##2 !any_event, clk_i, rst_ni)
  `TMU_ASSERT(a_abort_no_error, abort_i |=> !timing_err_o.valid && !macro_err_o.valid, clk_i,
              rst_ni)

  // Formats and pin codes
  `TMU_COVER(c_format_nrz, vector_q.valid && !vector_q.cal && is_drive(vector_q.code
             ) && (old_word.format == FMT_NRZ), clk_i, rst_ni)
  `TMU_COVER(c_format_rz, vector_q.valid && !vector_q.cal && is_drive(vector_q.code
             ) && (old_word.format == FMT_RZ), clk_i, rst_ni)
  `TMU_COVER(c_format_ro, vector_q.valid && !vector_q.cal && is_drive(vector_q.code
             ) && (old_word.format == FMT_RO), clk_i, rst_ni)
  `TMU_COVER(c_format_sbc, vector_q.valid && !vector_q.cal && is_drive(vector_q.code
             ) && (old_word.format == FMT_SBC), clk_i, rst_ni)
  `TMU_COVER(c_mask_off,
             vector_q.valid && !vector_q.cal && (vector_q.code == PIN_MASK) && drive_on_q, clk_i,
             rst_ni)
  `TMU_COVER(c_compare_off, vector_q.valid && !vector_q.cal && is_compare(vector_q.code
             ) && drive_on_q, clk_i, rst_ni)
  `TMU_COVER(c_keep, vector_q.valid && !vector_q.cal && (vector_q.code == PIN_KEEP), clk_i, rst_ni)
  `TMU_COVER(c_reserved_code, vector_q.valid && !vector_q.cal && (vector_q.code == PIN_RSVD),
             clk_i, rst_ni)

  // Deskew at the ends of its range
  `TMU_COVER(
      c_deskew_drive_min,
      vector_q.valid && !vector_q.cal && place[CH_E1] && (deskew_q[CH_E1] == DESKEW_W'(DESKEW_MIN)),
      clk_i, rst_ni)
  `TMU_COVER(
      c_deskew_drive_max,
      vector_q.valid && !vector_q.cal && place[CH_E1] && (deskew_q[CH_E1] == DESKEW_W'(DESKEW_MAX)),
      clk_i, rst_ni)
  `TMU_COVER(
      c_deskew_compare_min,
      vector_q.valid && !vector_q.cal && place[CH_C0] && (deskew_q[CH_C0] == DESKEW_W'(DESKEW_MIN)),
      clk_i, rst_ni)
  `TMU_COVER(
      c_deskew_compare_max,
      vector_q.valid && !vector_q.cal && place[CH_C0] && (deskew_q[CH_C0] == DESKEW_W'(DESKEW_MAX)),
      clk_i, rst_ni)

  // Timing error causes
  `TMU_COVER(c_timing_order, timing_err_d.valid && (timing_err_d.cause == CAUSE_ORDER), clk_i,
             rst_ni)
  `TMU_COVER(c_timing_full, timing_err_d.valid && (timing_err_d.cause == CAUSE_FULL), clk_i, rst_ni)
  `TMU_COVER(c_timing_window, timing_err_d.valid && (timing_err_d.cause == CAUSE_WINDOW), clk_i,
             rst_ni)

  // Calibration sample vector of a pin whose C0 search was not written
  `TMU_COVER(
      c_cal_drive_skipped,
      vector_q.valid && vector_q.cal && vector_q.sample && !vector_q.active && (vector_q.phase != PH_C0) && (vector_q.phase != PH_C1),
      clk_i, rst_ni)

endmodule
