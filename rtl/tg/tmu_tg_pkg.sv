// ============================================================================
// tmu_tg_pkg.sv : shared types and constants of the timing generator
// ============================================================================

package tmu_tg_pkg;

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam int unsigned TG_PINS = 8;
  localparam int unsigned TG_CHANS = 6;
  localparam int unsigned TG_LANES = 2;
  localparam int unsigned TG_SETS = 64;
  localparam int unsigned PIN_W = 3;
  localparam int unsigned CHAN_W = 3;
  localparam int unsigned SET_W = 6;
  localparam int unsigned PIN_CODE_W = 3;
  localparam int unsigned TABLE_WORDS = 7;  // offsets E0..C1, config
  localparam int unsigned WORD_SEL_W = 3;

  // Channel and lane numbers
  localparam int unsigned CH_E0 = 0;
  localparam int unsigned CH_E1 = 1;
  localparam int unsigned CH_E2 = 2;
  localparam int unsigned CH_E3 = 3;
  localparam int unsigned CH_C0 = 4;
  localparam int unsigned CH_C1 = 5;
  localparam int unsigned LANE_C0 = 0;
  localparam int unsigned LANE_C1 = 1;

  // --------------------------------------------------------------------------
  // Time formats
  // --------------------------------------------------------------------------
  localparam int unsigned FRAC_W = 16;  // fraction of t0 and P
  localparam int unsigned STEP_W = 8;  // vernier fraction
  localparam int unsigned CYCLE_W = 20;  // fire cycles, modulo 2^20
  localparam int unsigned T0_W = CYCLE_W + FRAC_W;
  localparam int unsigned PERIOD_W = 32;  // 16.16
  localparam int unsigned NEXT_W = 33;  // 17.16
  localparam int unsigned OFFSET_W = 24;  // 16.8
  localparam int unsigned DESKEW_W = 10;  // signed 2.8
  localparam int unsigned CODE_W = 8;
  localparam int unsigned ACTION_W = 2;

  localparam logic [PERIOD_W-1:0] PERIOD_MIN = 32'h0001_0000;
  localparam logic [PERIOD_W-1:0] PERIOD_RESET = 32'h0001_0000;
  localparam int DESKEW_MIN = -256;
  localparam int DESKEW_MAX = 255;

  // --------------------------------------------------------------------------
  // Pipeline and sizes
  // --------------------------------------------------------------------------
  localparam int unsigned LEAD = 6;  // clocks from issue to t0, upper bound
  localparam int unsigned ENTRY_LAT = 3;  // issue to queue entry
  localparam int unsigned RETURN_LAT = 8;  // fire to compare return
  localparam int unsigned RESULT_LAT = 3;  // completion to result
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned FIFO_LEVEL_W = 5;
  localparam int unsigned EVQ_DEPTH = 4;
  localparam int unsigned ROB_DEPTH = 32;
  localparam int unsigned ROB_W = 5;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned RES_SEQ_W = 15;

  // --------------------------------------------------------------------------
  // Calibration
  // --------------------------------------------------------------------------
  localparam int unsigned CAL_PHASES = 6;
  localparam int unsigned CAL_STEPS = 11;
  localparam int unsigned CAL_GAP = 2;  // gap vectors after each step
  localparam int unsigned CAL_HALF_WIN = 512;  // steps either side of nominal
  localparam int unsigned CAL_PERIOD_W = 8;
  localparam int unsigned CAL_PERIOD_MIN = 12;
  localparam int unsigned CAL_SAMPLES_W = 3;
  localparam int unsigned CAL_SAMPLES_MAX = 4;  // N = 16 << CAL_SAMPLES
  localparam int unsigned CAL_COUNT_W = 9;  // 0..256
  localparam int unsigned CAL_STATUS_W = 2;

  // --------------------------------------------------------------------------
  // Register map, byte addresses
  // --------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_EN = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_FLAGS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_INFO = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_VECTOR = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_VECTOR_COUNT = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_COUNT = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAIL_COUNT = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_FIRST_FAIL = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] ADDR_FIRST_FAIL_V = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_PERIOD = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_SAMPLES = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_NOM_CMP = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_NOM_DRV = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_CTRL = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_STATUS = 16'h0060;  // + 4 * pin
  localparam logic [APB_ADDR_W-1:0] ADDR_PERIOD = 16'h0400;  // + 4 * set
  localparam logic [APB_ADDR_W-1:0] ADDR_DESKEW = 16'h0800;  // + 0x20 * pin + 4 * chan
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING        = 16'h1000;  // + 0x800 * pin + 0x20 * set + 4 * word

  localparam logic [APB_DATA_W-1:0] TG_ID = 32'h5447_0001;

  localparam logic [CAL_PERIOD_W-1:0] CAL_PERIOD_RESET = 8'd16;
  localparam logic [CAL_SAMPLES_W-1:0] CAL_SAMPLES_RESET = 3'd2;
  localparam logic [OFFSET_W-1:0] CAL_NOM_CMP_RESET = 24'h00_0400;
  localparam logic [OFFSET_W-1:0] CAL_NOM_DRV_RESET = 24'h00_0600;

  // IRQ_FLAGS bits
  localparam int unsigned IRQ_W = 8;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_CAL_DONE = 5;

  // --------------------------------------------------------------------------
  // Codes and states
  // --------------------------------------------------------------------------
  typedef enum logic [PIN_CODE_W-1:0] {
    PIN_D0   = 3'd0,
    PIN_D1   = 3'd1,
    PIN_CL   = 3'd2,
    PIN_CH   = 3'd3,
    PIN_CM   = 3'd4,
    PIN_MASK = 3'd5,
    PIN_KEEP = 3'd6,
    PIN_RSVD = 3'd7
  } pin_code_e;

  typedef enum logic [1:0] {
    FMT_NRZ = 2'd0,
    FMT_RZ  = 2'd1,
    FMT_RO  = 2'd2,
    FMT_SBC = 2'd3
  } format_e;

  // Drive channel actions
  localparam logic [ACTION_W-1:0] ACT_LOW = 2'd0;
  localparam logic [ACTION_W-1:0] ACT_HIGH = 2'd1;
  localparam logic [ACTION_W-1:0] ACT_OFF = 2'd2;

  // Compare channel actions
  localparam logic [ACTION_W-1:0] ACT_STROBE = 2'd0;
  localparam logic [ACTION_W-1:0] ACT_OPEN = 2'd1;
  localparam logic [ACTION_W-1:0] ACT_CLOSE = 2'd2;

  typedef enum logic [1:0] {
    FIX_NORMAL    = 2'd0,
    FIX_REFERENCE = 2'd1,
    FIX_LOOPBACK  = 2'd2
  } fixture_e;

  typedef enum logic [2:0] {
    ST_IDLE        = 3'd0,
    ST_ARMED       = 3'd1,
    ST_RUNNING     = 3'd2,
    ST_DRAINING    = 3'd3,
    ST_CAL_ARMED   = 3'd4,
    ST_CALIBRATING = 3'd5
  } tg_state_e;

  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_UNDERRUN      = 4'd1,
    ERR_TIMING        = 4'd2,
    ERR_MACRO         = 4'd3,
    ERR_ABORT         = 4'd4,
    ERR_CAL_NOT_FOUND = 4'd5,
    ERR_CAL_RANGE     = 4'd6
  } err_code_e;

  // Causes, numbered in checking order
  localparam logic [3:0] CAUSE_PAST = 4'd0;
  localparam logic [3:0] CAUSE_ORDER = 4'd1;
  localparam logic [3:0] CAUSE_FULL = 4'd2;
  localparam logic [3:0] CAUSE_WINDOW = 4'd3;
  localparam logic [3:0] CAUSE_ROB_FULL = 4'd4;
  localparam logic [3:0] CAUSE_UNEXPECTED = 4'd0;
  localparam logic [3:0] CAUSE_MISSING = 4'd1;

  // Calibration phase, numbered as the channel under search
  typedef enum logic [CHAN_W-1:0] {
    PH_E0 = 3'd0,
    PH_E1 = 3'd1,
    PH_E2 = 3'd2,
    PH_E3 = 3'd3,
    PH_C0 = 3'd4,
    PH_C1 = 3'd5
  } cal_phase_e;

  typedef enum logic [CAL_STATUS_W-1:0] {
    CAL_NOT_RUN   = 2'd0,
    CAL_WRITTEN   = 2'd1,
    CAL_NOT_FOUND = 2'd2,
    CAL_RANGE     = 2'd3
  } cal_status_e;

  // --------------------------------------------------------------------------
  // Port words
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                    trig;
    logic                    last;
    logic [SET_W-1:0]        set;
    pin_code_e [TG_PINS-1:0] codes;
  } tg_vector_t;

  typedef struct packed {
    logic                 error;
    logic [RES_SEQ_W-1:0] seq;
    logic [TG_PINS-1:0]   compared;
    logic [TG_PINS-1:0]   fail;
  } tg_result_t;

  typedef struct packed {
    logic                valid;
    logic [CODE_W-1:0]   code;
    logic [ACTION_W-1:0] action;
  } tg_event_t;

  typedef struct packed {
    logic valid;
    logic high;
    logic low;
    logic glitch;
  } tg_return_t;

  // --------------------------------------------------------------------------
  // Interfaces between units
  // --------------------------------------------------------------------------
  // Issued vector, valid in its issue cycle
  typedef struct packed {
    logic                    valid;
    logic                    cal;       // calibration vector
    logic sample;                       // calibration sample vector, else gap
    logic                    last;      // END vector of a run
    logic [SEQ_W-1:0]        seq;
    logic [CYCLE_W-1:0]      t0_cycle;
    logic [FRAC_W-1:0]       t0_frac;
    logic [SET_W-1:0]        set;
    pin_code_e [TG_PINS-1:0] codes;
  } tg_issue_t;

  // Accepted CTRL command, valid in the APB access cycle
  typedef struct packed {
    logic arm;
    logic start;
    logic abort_req;
    logic cal_arm;
  } tg_cmd_t;

  // Error report, valid in the cycle after detection
  typedef struct packed {
    logic              valid;
    err_code_e         code;
    logic [3:0]        cause;
    logic [PIN_W-1:0]  pin;
    logic [CHAN_W-1:0] chan;
    logic [SEQ_W-1:0]  vector;
  } tg_error_t;

  // Compare outcome of one lane, pin slice to result unit
  typedef struct packed {
    logic             valid;
    logic [ROB_W-1:0] index;
    logic             fail;
  } tg_outcome_t;

  // Calibration sample of one pin, pin slice to calibration engine
  typedef struct packed {
    logic valid;
    logic high;
  } tg_sample_t;

  // Timing memory access, register file to the pin slice of one pin
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [PIN_W-1:0]      pin;
    logic [SET_W-1:0]      set;
    logic [WORD_SEL_W-1:0] word;
    logic [3:0]            strb;
    logic [APB_DATA_W-1:0] wdata;
  } tg_table_req_t;

  // Deskew register write of one pin and channel
  typedef struct packed {
    logic                valid;
    logic [CHAN_W-1:0]   chan;
    logic [DESKEW_W-1:0] value;
  } tg_deskew_wr_t;

  // Period table write, register file to period generator
  typedef struct packed {
    logic                valid;
    logic [SET_W-1:0]    set;
    logic [PERIOD_W-1:0] value;
  } tg_period_wr_t;

  // Calibration registers
  typedef struct packed {
    logic [CAL_PERIOD_W-1:0]  period;
    logic [CAL_SAMPLES_W-1:0] samples;
    logic [OFFSET_W-1:0]      nom_compare;
    logic [OFFSET_W-1:0]      nom_drive;
    logic                     ref_enable;
  } tg_cal_cfg_t;

  // Next calibration vector, calibration engine to period generator
  typedef struct packed {
    logic sample;
    logic         last;
  } tg_cal_vector_t;

  // Calibration controls common to every pin
  typedef struct packed {
    cal_phase_e          phase;
    logic [OFFSET_W-1:0] nom_drive;
  } tg_cal_ctrl_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic is_compare(pin_code_e code);
    return (code == PIN_CL) || (code == PIN_CH) || (code == PIN_CM);
  endfunction

  function automatic logic is_drive(pin_code_e code);
    return (code == PIN_D0) || (code == PIN_D1);
  endfunction

endpackage
