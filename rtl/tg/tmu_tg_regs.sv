// ============================================================================
// tmu_tg_regs.sv : APB4 register file of the timing generator
// ============================================================================

`include "tmu_assert.svh"

module tmu_tg_regs
  import tmu_tg_pkg::*;
#(
  parameter int unsigned ERR_SOURCES = 27
) (
  input logic clk_i,
  input logic rst_ni,

  // APB4 slave
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [  APB_ADDR_W-1:0] paddr_i,
  input  logic [  APB_DATA_W-1:0] pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  output logic                    pready_o,
  output logic [  APB_DATA_W-1:0] prdata_o,
  output logic                    pslverr_o,

  // Run state
  input  tg_state_e                    state_i,
  input  logic      [FIFO_LEVEL_W-1:0] fifo_level_i,
  input  logic                         end_taken_i,
  output tg_cmd_t                      cmd_o,

  // Period table
  output tg_period_wr_t                period_wr_o,
  output logic          [   SET_W-1:0] period_rd_set_o,
  input  logic          [PERIOD_W-1:0] period_rd_data_i,

  // Timing memories and deskew registers of the pin slices
  output tg_table_req_t                                             table_req_o,
  input  logic          [TG_PINS-1:0]                               table_ready_i,
  input  logic          [TG_PINS-1:0][APB_DATA_W-1:0]               table_rdata_i,
  output tg_deskew_wr_t [TG_PINS-1:0]                               deskew_wr_o,
  input  logic          [TG_PINS-1:0][  TG_CHANS-1:0][DESKEW_W-1:0] deskew_i,

  // Calibration
  output tg_cal_cfg_t                             cal_cfg_o,
  input  cal_status_e [TG_PINS-1:0][TG_CHANS-1:0] cal_status_i,

  // Counts, errors and interrupt
  input  logic                         issue_valid_i,
  input  logic                         res_valid_i,
  input  tg_result_t                   res_data_i,
  input  tg_error_t  [ERR_SOURCES-1:0] errors_i,
  input  logic                         run_done_i,
  input  logic                         cal_done_i,
  output logic                         irq_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - WORD_LSB;

  // Targets of the address decode, single registers first
  typedef enum logic [4:0] {
    SEL_ID           = 5'd0,
    SEL_CTRL         = 5'd1,
    SEL_STATUS       = 5'd2,
    SEL_IRQ_EN       = 5'd3,
    SEL_IRQ_FLAGS    = 5'd4,
    SEL_ERR_INFO     = 5'd5,
    SEL_ERR_VECTOR   = 5'd6,
    SEL_VECTOR_COUNT = 5'd7,
    SEL_RESULT_COUNT = 5'd8,
    SEL_FAIL_COUNT   = 5'd9,
    SEL_FIRST_FAIL   = 5'd10,
    SEL_FIRST_FAIL_V = 5'd11,
    SEL_CAL_PERIOD   = 5'd12,
    SEL_CAL_SAMPLES  = 5'd13,
    SEL_CAL_NOM_CMP  = 5'd14,
    SEL_CAL_NOM_DRV  = 5'd15,
    SEL_CAL_CTRL     = 5'd16,
    SEL_CAL_STATUS   = 5'd17,
    SEL_PERIOD       = 5'd18,
    SEL_DESKEW       = 5'd19,
    SEL_TIMING       = 5'd20
  } sel_e;

  localparam int unsigned SINGLE_REGS = int'(SEL_CAL_CTRL) + 1;
  localparam int unsigned SEL_W = int'(SEL_TIMING) + 1;
  localparam int unsigned SEL_INDEX_W = $bits(sel_e);

  localparam logic [SEL_W-1:0] READ_ONLY = SEL_W'(
      (1 << SEL_ID) | (1 << SEL_STATUS) | (1 << SEL_ERR_INFO) | (1 << SEL_ERR_VECTOR) |
      (1 << SEL_VECTOR_COUNT) | (1 << SEL_RESULT_COUNT) | (1 << SEL_FAIL_COUNT) |
      (1 << SEL_FIRST_FAIL) | (1 << SEL_FIRST_FAIL_V) | (1 << SEL_CAL_STATUS));
  localparam logic [SEL_W-1:0] TABLES = SEL_W'(
      (1 << SEL_PERIOD) | (1 << SEL_DESKEW) | (1 << SEL_TIMING));
  localparam logic [SEL_W-1:0] CAL_REGS = SEL_W'(
      (1 << SEL_CAL_PERIOD) | (1 << SEL_CAL_SAMPLES) | (1 << SEL_CAL_NOM_CMP) |
      (1 << SEL_CAL_NOM_DRV) | (1 << SEL_CAL_CTRL));

  // Address regions
  localparam int unsigned DESKEW_PIN_STRIDE = 32;
  localparam int unsigned TIMING_SET_STRIDE = 32;
  localparam int unsigned TIMING_PIN_STRIDE = TIMING_SET_STRIDE * TG_SETS;

  localparam logic [APB_ADDR_W-1:0] CAL_STATUS_END = ADDR_CAL_STATUS + APB_ADDR_W'(4 * TG_PINS);
  localparam logic [APB_ADDR_W-1:0] PERIOD_END = ADDR_PERIOD + APB_ADDR_W'(4 * TG_SETS);
  localparam logic [APB_ADDR_W-1:0] DESKEW_END =
      ADDR_DESKEW + APB_ADDR_W'(DESKEW_PIN_STRIDE * TG_PINS);
  localparam logic [APB_ADDR_W-1:0] TIMING_END =
      ADDR_TIMING + APB_ADDR_W'(TIMING_PIN_STRIDE * TG_PINS);

  // Index fields of the address
  localparam int unsigned DESKEW_PIN_LSB = $clog2(DESKEW_PIN_STRIDE);
  localparam int unsigned TIMING_SET_LSB = $clog2(TIMING_SET_STRIDE);
  localparam int unsigned TIMING_PIN_LSB = $clog2(TIMING_PIN_STRIDE);

  // The TIMING base lies on a pin boundary, so the pin is the address field
  // less the field of the base
  localparam logic [PIN_W-1:0] TIMING_FIRST_PIN = PIN_W'(ADDR_TIMING >> TIMING_PIN_LSB);

  // CTRL command bits
  localparam int unsigned CMD_ARM = 0;
  localparam int unsigned CMD_START = 1;
  localparam int unsigned CMD_ABORT = 2;
  localparam int unsigned CMD_CAL_ARM = 3;
  localparam int unsigned CMD_W = 4;

  // Calibration limits in 16.8 clock units
  localparam int unsigned CAL_TIME_W = OFFSET_W + 1;
  localparam logic [CAL_TIME_W-1:0] CMP_MARGIN = CAL_TIME_W'(2 << STEP_W);
  localparam logic [CAL_TIME_W-1:0] DRV_MARGIN = CAL_TIME_W'(4 << STEP_W);

  // TIMING words and their used bits
  localparam int unsigned CONFIG_WORD = TABLE_WORDS - 1;
  localparam int unsigned CONFIG_BITS = 3;

  // IRQ_FLAGS bits of the error codes
  localparam int unsigned IRQ_UNDERRUN = 1;
  localparam int unsigned IRQ_TIMING = 2;
  localparam int unsigned IRQ_MACRO = 3;
  localparam int unsigned IRQ_ABORT = 4;
  localparam int unsigned IRQ_CAL_NOT_FOUND = 6;
  localparam int unsigned IRQ_CAL_RANGE = 7;

  // ==========================================================================
  // Register layouts
  // ==========================================================================
  typedef struct packed {
    logic [21:0]             reserved_31_10;
    logic                    end_taken;
    logic [FIFO_LEVEL_W-1:0] level;
    logic                    reserved_3;
    tg_state_e               state;
  } status_reg_t;

  typedef struct packed {
    logic [16:0]       reserved_31_15;
    logic [CHAN_W-1:0] chan;
    logic              reserved_11;
    logic [PIN_W-1:0]  pin;
    logic [3:0]        cause;
    err_code_e         code;
  } err_info_reg_t;

  typedef struct packed {
    logic               valid;
    logic [22:0]        reserved_30_8;
    logic [TG_PINS-1:0] mask;
  } first_fail_reg_t;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic            [        SEL_W-1:0]                 sel_d;
  logic            [        SEL_W-1:0]                 sel_q;
  logic                                                pready_q;

  logic            [   APB_ADDR_W-1:0]                 addr_q;
  logic            [        SET_W-1:0]                 period_set;
  logic            [        PIN_W-1:0]                 timing_pin;
  logic            [        SET_W-1:0]                 timing_set;
  logic            [   WORD_SEL_W-1:0]                 timing_word;
  logic            [        PIN_W-1:0]                 deskew_pin;
  logic            [       CHAN_W-1:0]                 deskew_chan;
  logic            [        PIN_W-1:0]                 cal_status_pin;

  logic                                                access;
  logic                                                strobed_write;
  logic            [   APB_DATA_W-1:0]                 lanes;
  logic                                                idle;
  logic                                                cal_busy;
  logic                                                address_error;
  logic                                                read_only_error;
  logic                                                busy_error;
  logic                                                value_error;
  logic                                                access_error;
  logic                                                read_error;
  logic                                                write_ok;
  logic            [        SEL_W-1:0]                 write_sel;
  logic                                                table_access;

  logic            [        CMD_W-1:0]                 cmd_bits;
  logic                                                cmd_refused;
  logic                                                cal_window_ok_q;

  logic            [   APB_DATA_W-1:0]                 period_merged;
  logic            [   APB_DATA_W-1:0]                 deskew_current;
  logic            [   APB_DATA_W-1:0]                 deskew_merged;
  logic            [ CAL_PERIOD_W-1:0]                 cal_period_merged;
  logic            [CAL_SAMPLES_W-1:0]                 cal_samples_merged;
  logic            [     OFFSET_W-1:0]                 cal_nom_cmp_merged;
  logic            [     OFFSET_W-1:0]                 cal_nom_drv_merged;
  logic            [      TG_PINS-1:0]                 deskew_valid;
  logic                                                period_error;
  logic                                                deskew_error;
  logic                                                cal_period_error;
  logic                                                cal_samples_error;

  logic            [ CAL_PERIOD_W-1:0]                 cal_period_d;
  logic            [ CAL_PERIOD_W-1:0]                 cal_period_q;
  logic            [CAL_SAMPLES_W-1:0]                 cal_samples_d;
  logic            [CAL_SAMPLES_W-1:0]                 cal_samples_q;
  logic            [     OFFSET_W-1:0]                 cal_nom_cmp_d;
  logic            [     OFFSET_W-1:0]                 cal_nom_cmp_q;
  logic            [     OFFSET_W-1:0]                 cal_nom_drv_d;
  logic            [     OFFSET_W-1:0]                 cal_nom_drv_q;
  logic                                                ref_enable_d;
  logic                                                ref_enable_q;

  logic                                                counts_clear;
  logic            [        SEQ_W-1:0]                 vector_count;
  logic            [        SEQ_W-1:0]                 result_count;
  logic            [        SEQ_W-1:0]                 fail_count;
  logic                                                first_fail_valid;
  logic            [      TG_PINS-1:0]                 first_fail_mask;
  logic            [        SEQ_W-1:0]                 first_fail_vector;
  err_code_e                                           err_code;
  logic            [              3:0]                 err_cause;
  logic            [        PIN_W-1:0]                 err_pin;
  logic            [       CHAN_W-1:0]                 err_chan;
  logic            [        SEQ_W-1:0]                 err_vector;

  logic            [        IRQ_W-1:0]                 irq_event;
  logic            [        IRQ_W-1:0]                 irq_en_d;
  logic            [        IRQ_W-1:0]                 irq_en_q;
  logic            [        IRQ_W-1:0]                 irq_flags_d;
  logic            [        IRQ_W-1:0]                 irq_flags_q;
  logic                                                irq_q;

  status_reg_t                                         status_value;
  err_info_reg_t                                       err_info_value;
  first_fail_reg_t                                     first_fail_value;
  logic            [   APB_DATA_W-1:0]                 timing_mask;
  logic            [  SINGLE_REGS-1:0][APB_DATA_W-1:0] single_value;
  logic            [        SEL_W-1:0][APB_DATA_W-1:0] read_value;
  logic            [   APB_DATA_W-1:0]                 read_data;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  always_comb begin
    sel_d = '0;
    if (paddr_i[WORD_LSB-1:0] == '0) begin
      if (paddr_i < ADDR_CAL_STATUS) begin
        if (paddr_i[APB_ADDR_W-1:WORD_LSB] < WORD_ADDR_W'(SINGLE_REGS)) begin
          sel_d[paddr_i[WORD_LSB+:SEL_INDEX_W]] = 1'b1;
        end
      end else if (paddr_i < CAL_STATUS_END) begin
        sel_d[SEL_CAL_STATUS] = 1'b1;
      end else if ((paddr_i >= ADDR_PERIOD) && (paddr_i < PERIOD_END)) begin
        sel_d[SEL_PERIOD] = 1'b1;
      end else if ((paddr_i >= ADDR_DESKEW) && (paddr_i < DESKEW_END)) begin
        sel_d[SEL_DESKEW] = (paddr_i[WORD_LSB+:CHAN_W] < CHAN_W'(TG_CHANS));
      end else if ((paddr_i >= ADDR_TIMING) && (paddr_i < TIMING_END)) begin
        sel_d[SEL_TIMING] = (paddr_i[WORD_LSB+:WORD_SEL_W] < WORD_SEL_W'(TABLE_WORDS));
      end
    end
  end

  // The decode and the address are registered and used in the access phase,
  // because PADDR is held from the setup phase on. This keeps the read muxes
  // off the paths from the bus inputs. PREADY stays low in reset and in the
  // first clock after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      sel_q    <= '0;
      addr_q   <= '0;
    end else begin
      pready_q <= 1'b1;
      sel_q    <= sel_d;
      addr_q   <= paddr_i;
    end
  end

  // Indices within the regions
  assign timing_pin     = addr_q[TIMING_PIN_LSB+:PIN_W] - TIMING_FIRST_PIN;
  assign timing_set     = addr_q[TIMING_SET_LSB+:SET_W];
  assign timing_word    = addr_q[WORD_LSB+:WORD_SEL_W];
  assign deskew_pin     = addr_q[DESKEW_PIN_LSB+:PIN_W];
  assign deskew_chan    = addr_q[WORD_LSB+:CHAN_W];
  assign cal_status_pin = addr_q[WORD_LSB+:PIN_W];
  assign period_set     = addr_q[WORD_LSB+:SET_W];

  // ==========================================================================
  // Access checks
  // ==========================================================================
  assign access         = psel_i && penable_i && pready_q;
  assign strobed_write  = pwrite_i && (pstrb_i != '0);
  assign idle           = (state_i == ST_IDLE);
  assign cal_busy       = (state_i == ST_CAL_ARMED) || (state_i == ST_CALIBRATING);

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      lanes[8*lane+:8] = {8{pstrb_i[lane]}};
    end
  end

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] current,
                                                  input logic [APB_DATA_W-1:0] written,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (current & ~mask) | (written & mask);
  endfunction

  // Current deskew, sign-extended
  always_comb begin
    deskew_current = '0;
    for (int pin = 0; pin < TG_PINS; pin++) begin
      for (int chan = 0; chan < TG_CHANS; chan++) begin
        if ((deskew_pin == PIN_W'(pin)) && (deskew_chan == CHAN_W'(chan))) begin
          deskew_current = APB_DATA_W'($signed(deskew_i[pin][chan]));
        end
      end
    end
  end

  // Merged write values
  assign period_merged      = merge(period_rd_data_i, pwdata_i, lanes);
  assign deskew_merged      = merge(deskew_current, pwdata_i, lanes);
  assign cal_period_merged  = CAL_PERIOD_W'(merge(APB_DATA_W'(cal_period_q), pwdata_i, lanes));
  assign cal_samples_merged = CAL_SAMPLES_W'(merge(APB_DATA_W'(cal_samples_q), pwdata_i, lanes));
  assign cal_nom_cmp_merged = OFFSET_W'(merge(APB_DATA_W'(cal_nom_cmp_q), pwdata_i, lanes));
  assign cal_nom_drv_merged = OFFSET_W'(merge(APB_DATA_W'(cal_nom_drv_q), pwdata_i, lanes));

  // Range checks
  assign period_error       = (period_merged < PERIOD_MIN);
  assign deskew_error       = (deskew_merged[DESKEW_W-1] != deskew_merged[DESKEW_W-2]);
  assign cal_period_error   = (cal_period_merged < CAL_PERIOD_W'(CAL_PERIOD_MIN));
  assign cal_samples_error  = (cal_samples_merged > CAL_SAMPLES_W'(CAL_SAMPLES_MAX));

  // Commands
  assign cmd_bits           = pwdata_i[CMD_W-1:0] & {CMD_W{pstrb_i[0]}};

  always_comb begin
    cmd_refused = 1'b0;
    if ((cmd_bits & (cmd_bits - 1'b1)) != '0) begin
      cmd_refused = 1'b1;
    end else if (cmd_bits[CMD_ARM]) begin
      cmd_refused = !idle;
    end else if (cmd_bits[CMD_CAL_ARM]) begin
      cmd_refused = !idle || !cal_window_ok_q;
    end else if (cmd_bits[CMD_START]) begin
      cmd_refused = (state_i != ST_ARMED) && (state_i != ST_CAL_ARMED);
    end
  end

  // A write with no strobe to a mapped address changes nothing and never
  // fails, whatever the register and the state.
  assign address_error = (sel_q == '0);
  assign read_only_error = strobed_write && ((sel_q & READ_ONLY) != '0);
  assign busy_error      = (!idle && ((strobed_write && ((sel_q & TABLES) != '0)) ||
                                      (!pwrite_i && sel_q[SEL_TIMING]))) ||
                           (cal_busy && strobed_write && ((sel_q & CAL_REGS) != '0));

  always_comb begin
    value_error = 1'b0;
    if (pwrite_i) begin
      value_error = (sel_q[SEL_PERIOD] && period_error) ||
                    (sel_q[SEL_DESKEW] && deskew_error) ||
                    (sel_q[SEL_CAL_PERIOD] && cal_period_error) ||
                    (sel_q[SEL_CAL_SAMPLES] && cal_samples_error) ||
                    (sel_q[SEL_CTRL] && cmd_refused);
    end
  end

  assign access_error = address_error || read_only_error || busy_error || value_error;
  assign read_error   = address_error || (!idle && sel_q[SEL_TIMING]);

  // TIMING accesses wait for the pin slice, every other access completes at once
  assign table_access = access && sel_q[SEL_TIMING] && idle && (!pwrite_i || strobed_write);
  assign write_ok     = access && pwrite_i && !access_error;
  assign write_sel    = write_ok ? sel_q : '0;

  // ==========================================================================
  // APB response
  // ==========================================================================
  assign pready_o     = pready_q && (!table_access || table_ready_i[timing_pin]);
  assign pslverr_o    = access && access_error;

  always_comb begin
    prdata_o = '0;
    if (access && !pwrite_i && !read_error) begin
      prdata_o = read_data;
    end
  end

  // ==========================================================================
  // Commands and table writes
  // ==========================================================================
  always_comb begin
    cmd_o = '0;
    if (write_sel[SEL_CTRL]) begin
      cmd_o.arm       = cmd_bits[CMD_ARM];
      cmd_o.start     = cmd_bits[CMD_START];
      cmd_o.abort_req = cmd_bits[CMD_ABORT];
      cmd_o.cal_arm   = cmd_bits[CMD_CAL_ARM];
    end
  end

  assign period_rd_set_o = period_set;

  always_comb begin
    period_wr_o       = '0;
    period_wr_o.valid = write_sel[SEL_PERIOD] && strobed_write;
    period_wr_o.set   = period_set;
    period_wr_o.value = period_merged;
  end

  // Deskew writes, all fields zero without a write
  always_comb begin
    deskew_wr_o = '0;
    for (int pin = 0; pin < TG_PINS; pin++) begin
      deskew_valid[pin] = write_sel[SEL_DESKEW] && strobed_write && (deskew_pin == PIN_W'(pin));
      if (deskew_valid[pin]) begin
        deskew_wr_o[pin].valid = 1'b1;
        deskew_wr_o[pin].chan  = deskew_chan;
        deskew_wr_o[pin].value = deskew_merged[DESKEW_W-1:0];
      end
    end
  end

  // Held by the APB wait states until the pin slice is ready
  always_comb begin
    table_req_o       = '0;
    table_req_o.valid = table_access;
    table_req_o.write = pwrite_i;
    table_req_o.pin   = timing_pin;
    table_req_o.set   = timing_set;
    table_req_o.word  = timing_word;
    table_req_o.strb  = pwrite_i ? pstrb_i : '0;
    table_req_o.wdata = pwdata_i;
  end

  // ==========================================================================
  // Calibration registers
  // ==========================================================================
  always_comb begin
    cal_period_d  = cal_period_q;
    cal_samples_d = cal_samples_q;
    cal_nom_cmp_d = cal_nom_cmp_q;
    cal_nom_drv_d = cal_nom_drv_q;
    ref_enable_d  = ref_enable_q;
    if (write_sel[SEL_CAL_PERIOD]) begin
      cal_period_d = cal_period_merged;
    end
    if (write_sel[SEL_CAL_SAMPLES]) begin
      cal_samples_d = cal_samples_merged;
    end
    if (write_sel[SEL_CAL_NOM_CMP]) begin
      cal_nom_cmp_d = cal_nom_cmp_merged;
    end
    if (write_sel[SEL_CAL_NOM_DRV]) begin
      cal_nom_drv_d = cal_nom_drv_merged;
    end
    if (write_sel[SEL_CAL_CTRL] && pstrb_i[0]) begin
      ref_enable_d = pwdata_i[0];
    end
  end

  // Window of a calibration, nominal times against CAL_PERIOD
  function automatic logic cal_window(input logic [CAL_PERIOD_W-1:0] period,
                                      input logic [OFFSET_W-1:0] nom_compare,
                                      input logic [OFFSET_W-1:0] nom_drive);
    logic [CAL_TIME_W-1:0] period_time;
    period_time = CAL_TIME_W'({period, STEP_W'(0)});
    return (CAL_TIME_W'(nom_compare) >= CMP_MARGIN) &&
           (CAL_TIME_W'(nom_compare) + CMP_MARGIN <= period_time) &&
           (CAL_TIME_W'(nom_drive) >= DRV_MARGIN) &&
           (CAL_TIME_W'(nom_drive) + DRV_MARGIN <= period_time);
  endfunction

  // The window check is kept in a flop, off the path from the bus to PSLVERR.
  // It follows every write, so a CAL_ARM always sees the current registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_period_q    <= CAL_PERIOD_RESET;
      cal_samples_q   <= CAL_SAMPLES_RESET;
      cal_nom_cmp_q   <= CAL_NOM_CMP_RESET;
      cal_nom_drv_q   <= CAL_NOM_DRV_RESET;
      ref_enable_q    <= 1'b0;
      cal_window_ok_q <= cal_window(CAL_PERIOD_RESET, CAL_NOM_CMP_RESET, CAL_NOM_DRV_RESET);
    end else begin
      cal_period_q    <= cal_period_d;
      cal_samples_q   <= cal_samples_d;
      cal_nom_cmp_q   <= cal_nom_cmp_d;
      cal_nom_drv_q   <= cal_nom_drv_d;
      ref_enable_q    <= ref_enable_d;
      cal_window_ok_q <= cal_window(cal_period_d, cal_nom_cmp_d, cal_nom_drv_d);
    end
  end

  always_comb begin
    cal_cfg_o             = '0;
    cal_cfg_o.period      = cal_period_q;
    cal_cfg_o.samples     = cal_samples_q;
    cal_cfg_o.nom_compare = cal_nom_cmp_q;
    cal_cfg_o.nom_drive   = cal_nom_drv_q;
    cal_cfg_o.ref_enable  = ref_enable_q;
  end

  // ==========================================================================
  // Counts, first fail and error record
  // ==========================================================================

  // Cleared by an accepted ARM or CAL_ARM, then counted
  assign counts_clear = cmd_o.arm || cmd_o.cal_arm;

  tmu_tg_record #(
    .ERR_SOURCES(ERR_SOURCES)
  ) u_record (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .counts_clear_i     (counts_clear),
    .issue_valid_i      (issue_valid_i),
    .res_valid_i        (res_valid_i),
    .res_data_i         (res_data_i),
    .errors_i           (errors_i),
    .vector_count_o     (vector_count),
    .result_count_o     (result_count),
    .fail_count_o       (fail_count),
    .first_fail_valid_o (first_fail_valid),
    .first_fail_mask_o  (first_fail_mask),
    .first_fail_vector_o(first_fail_vector),
    .err_code_o         (err_code),
    .err_cause_o        (err_cause),
    .err_pin_o          (err_pin),
    .err_chan_o         (err_chan),
    .err_vector_o       (err_vector)
  );

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  // Every valid report sets the bit of its code
  always_comb begin
    irq_event               = '0;
    irq_event[IRQ_DONE]     = run_done_i;
    irq_event[IRQ_CAL_DONE] = cal_done_i;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (errors_i[source].valid) begin
        case (errors_i[source].code)
          ERR_UNDERRUN:      irq_event[IRQ_UNDERRUN] = 1'b1;
          ERR_TIMING:        irq_event[IRQ_TIMING] = 1'b1;
          ERR_MACRO:         irq_event[IRQ_MACRO] = 1'b1;
          ERR_ABORT:         irq_event[IRQ_ABORT] = 1'b1;
          ERR_CAL_NOT_FOUND: irq_event[IRQ_CAL_NOT_FOUND] = 1'b1;
          ERR_CAL_RANGE:     irq_event[IRQ_CAL_RANGE] = 1'b1;
          default:           ;
        endcase
      end
    end
  end

  // Clear, then set, so an event in the cycle of the clear keeps its bit
  always_comb begin
    irq_en_d    = irq_en_q;
    irq_flags_d = irq_flags_q;
    if (write_sel[SEL_IRQ_EN]) begin
      irq_en_d = IRQ_W'(merge(APB_DATA_W'(irq_en_q), pwdata_i, lanes));
    end
    if (write_sel[SEL_IRQ_FLAGS]) begin
      irq_flags_d = irq_flags_q & ~IRQ_W'(pwdata_i & lanes);
    end
    irq_flags_d = irq_flags_d | irq_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_en_q    <= '0;
      irq_flags_q <= '0;
      irq_q       <= 1'b0;
    end else begin
      irq_en_q    <= irq_en_d;
      irq_flags_q <= irq_flags_d;
      irq_q       <= (irq_flags_q & irq_en_q) != '0;
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Read data
  // ==========================================================================
  always_comb begin
    status_value           = '0;
    status_value.state     = state_i;
    status_value.level     = fifo_level_i;
    status_value.end_taken = end_taken_i;

    err_info_value         = '0;
    err_info_value.code    = err_code;
    err_info_value.cause   = err_cause;
    err_info_value.pin     = err_pin;
    err_info_value.chan    = err_chan;

    first_fail_value       = '0;
    first_fail_value.valid = first_fail_valid;
    first_fail_value.mask  = first_fail_mask;
  end

  always_comb begin
    single_value                   = '0;
    single_value[SEL_ID]           = TG_ID;
    single_value[SEL_STATUS]       = status_value;
    single_value[SEL_IRQ_EN]       = APB_DATA_W'(irq_en_q);
    single_value[SEL_IRQ_FLAGS]    = APB_DATA_W'(irq_flags_q);
    single_value[SEL_ERR_INFO]     = err_info_value;
    single_value[SEL_ERR_VECTOR]   = err_vector;
    single_value[SEL_VECTOR_COUNT] = vector_count;
    single_value[SEL_RESULT_COUNT] = result_count;
    single_value[SEL_FAIL_COUNT]   = fail_count;
    single_value[SEL_FIRST_FAIL]   = first_fail_value;
    single_value[SEL_FIRST_FAIL_V] = first_fail_vector;
    single_value[SEL_CAL_PERIOD]   = APB_DATA_W'(cal_period_q);
    single_value[SEL_CAL_SAMPLES]  = APB_DATA_W'(cal_samples_q);
    single_value[SEL_CAL_NOM_CMP]  = APB_DATA_W'(cal_nom_cmp_q);
    single_value[SEL_CAL_NOM_DRV]  = APB_DATA_W'(cal_nom_drv_q);
    single_value[SEL_CAL_CTRL]     = APB_DATA_W'(ref_enable_q);
  end

  // Reserved bits of a timing word read as zero whatever the RAM holds
  assign timing_mask = (timing_word == WORD_SEL_W'(CONFIG_WORD)) ?
                       APB_DATA_W'((1 << CONFIG_BITS) - 1) : APB_DATA_W'((1 << OFFSET_W) - 1);

  always_comb begin
    read_value                  = '0;
    read_value[SINGLE_REGS-1:0] = single_value;
    read_value[SEL_CAL_STATUS]  = APB_DATA_W'(cal_status_i[cal_status_pin]);
    read_value[SEL_PERIOD]      = period_rd_data_i;
    read_value[SEL_DESKEW]      = deskew_current;
    read_value[SEL_TIMING]      = table_rdata_i[timing_pin] & timing_mask;
  end

  // One-hot AND-OR from the registered decode
  always_comb begin
    read_data = '0;
    for (int sel = 0; sel < SEL_W; sel++) begin
      read_data = read_data | (read_value[sel] & {APB_DATA_W{sel_q[sel]}});
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // APB protocol
  `TMU_ASSERT(a_penable_needs_psel, penable_i |-> psel_i, clk_i, rst_ni)
  `TMU_ASSERT(a_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `TMU_ASSERT(a_setup_hold, psel_i && !penable_i |=> $stable({pwrite_i, paddr_i}), clk_i, rst_ni)
  `TMU_ASSERT(a_wait_hold, psel_i && penable_i && !pready_o |=> psel_i && penable_i, clk_i, rst_ni)
  `TMU_ASSERT(a_wait_hold_request, psel_i && penable_i && !pready_o |=> $stable
                                   ({pwrite_i, paddr_i, pstrb_i, pwdata_i}), clk_i, rst_ni)
  `TMU_ASSERT(a_pready_low_in_reset, !rst_ni |-> !pready_o, clk_i, 1'b1)
  `TMU_ASSERT(a_slverr_in_access, pslverr_o |-> psel_i && penable_i && pready_o, clk_i, rst_ni)
  `TMU_ASSERT(a_rdata_in_access, (prdata_o != '0) |-> psel_i && penable_i && !pwrite_i, clk_i,
              rst_ni)

  // Table handshake
  `TMU_ASSERT(a_table_hold,
              table_req_o.valid && !table_ready_i[table_req_o.pin] |=> table_req_o.valid && $stable
              (table_req_o), clk_i, rst_ni)
  `TMU_ASSERT(a_table_idle, table_req_o.valid |-> idle, clk_i, rst_ni)
  `TMU_ASSERT(a_table_no_error, table_req_o.valid |-> !pslverr_o, clk_i, rst_ni)
  `TMU_ASSERT(a_address_held, access |-> (paddr_i == addr_q), clk_i, rst_ni)

  // Outputs of one write
  `TMU_ASSERT(a_cmd_one_hot, $onehot0(cmd_o), clk_i, rst_ni)
  `TMU_ASSERT(a_cmd_on_write, (cmd_o != '0) |-> write_ok && pready_o, clk_i, rst_ni)
  `TMU_ASSERT(a_period_in_range, period_wr_o.valid |-> (period_wr_o.value >= PERIOD_MIN) && idle,
              clk_i, rst_ni)
  `TMU_ASSERT(a_deskew_one_pin, $onehot0(deskew_valid), clk_i, rst_ni)
  `TMU_ASSERT(a_deskew_idle, (write_sel[SEL_DESKEW] && strobed_write) |-> idle, clk_i, rst_ni)

  // Register invariants
  `TMU_ASSERT(a_cal_regs_held, cal_busy |=> $stable(cal_cfg_o), clk_i, rst_ni)
  `TMU_ASSERT(a_cal_period_range, cal_period_q >= CAL_PERIOD_W'(CAL_PERIOD_MIN), clk_i, rst_ni)
  `TMU_ASSERT(a_cal_samples_range, cal_samples_q <= CAL_SAMPLES_W'(CAL_SAMPLES_MAX), clk_i, rst_ni)
  `TMU_ASSERT(a_irq_follows_flags, irq_o == $past((irq_flags_q & irq_en_q) != '0), clk_i, rst_ni)

  `TMU_COVER(c_table_wait, table_req_o.valid && !pready_o, clk_i, rst_ni)
  `TMU_COVER(c_irq_clear_and_set, write_sel[SEL_IRQ_FLAGS] && (irq_event != '0), clk_i, rst_ni)
  `TMU_COVER(c_access_after_reset, access && !$past(pready_q), clk_i, rst_ni)
  `TMU_COVER(c_write_no_strobe, access && pwrite_i && (pstrb_i == '0), clk_i, rst_ni)
  `TMU_COVER(c_drain_table_refused, access && busy_error && (state_i == ST_DRAINING), clk_i, rst_ni)
  `TMU_COVER(
      c_drain_arm_refused,
      access && pwrite_i && sel_q[SEL_CTRL] && cmd_bits[CMD_ARM] && cmd_refused && (state_i == ST_DRAINING),
      clk_i, rst_ni)

endmodule
