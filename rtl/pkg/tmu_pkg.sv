// ============================================================================
// tmu_pkg.sv : shared types and constants of the time-measurement unit
// ============================================================================

package tmu_pkg;

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_LINES = 3;
  localparam int unsigned NUM_TAPS = 256;
  localparam int unsigned COUNT_W = 9;  // ones count 0..256
  localparam int unsigned BIN_W = 8;
  localparam int unsigned CHAN_W = 4;  // {pin, comparator}
  localparam int unsigned PIN_W = 3;
  localparam int unsigned ORD_W = 4;
  localparam int unsigned LINE_IDX_W = 2;

  // --------------------------------------------------------------------------
  // Time formats
  // --------------------------------------------------------------------------
  localparam int unsigned FINE_W = 18;  // table entry, 2^-16 clock units
  localparam int unsigned FRAC_W = 16;  // fine units per clock, log2
  localparam int unsigned TAP_NOM_W = 18;  // nominal tap, 2^-24 clock units
  localparam int unsigned STAMP_W = 24;  // largest coarse counter width
  localparam int unsigned SPAN_W = STAMP_W + 1;
  localparam int unsigned COARSE_OUT_W = SPAN_W + 1;  // signed corrected count
  localparam int unsigned INTERVAL_W = 42;  // signed, fine units
  localparam int unsigned FS_W = 48;  // signed, femtoseconds
  localparam int unsigned PERIOD_FS_W = 32;
  localparam int unsigned VALUE_W = 48;  // statistics operand
  localparam int unsigned DEV_W = VALUE_W + 1;
  localparam int unsigned SUM_W = DEV_W + 16;
  localparam int unsigned SQSUM_W = 112;
  localparam int unsigned HITS_W = 24;

  localparam logic [PERIOD_FS_W-1:0] PERIOD_FS_RESET = 32'd2_777_778;
  localparam logic [TAP_NOM_W-1:0] TAP_NOMINAL_RESET = 18'd66_437;

  // --------------------------------------------------------------------------
  // Job control
  // --------------------------------------------------------------------------
  localparam int unsigned REPS_W = 16;
  localparam int unsigned LEAD_W = 16;
  localparam int unsigned TIMEOUT_W = 32;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned HIST_SHIFT_W = 6;
  localparam int unsigned HIST_BINS = 64;
  localparam int unsigned HIST_COUNT_W = 16;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_LEVEL_W = 4;
  localparam int unsigned ASM_SLOTS = 4;

  // --------------------------------------------------------------------------
  // Fixed latencies and windows, in clocks
  // --------------------------------------------------------------------------
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned DEC_LAT = 3;  // word to ones count
  localparam int unsigned SETTLE_CYCLES = SYNC_STAGES + 2;
  localparam int unsigned GUARD_CYCLES = SYNC_STAGES + 1;
  localparam int unsigned TRIG_TO_ARM = 2;
  localparam int unsigned PAIR_LAT = 6;  // main rise to stamp pair
  localparam int unsigned LOOKUP_LAT = 2;  // count to fine time
  localparam int unsigned NONMONO_WINDOW = 8;

  // --------------------------------------------------------------------------
  // APB register map (byte addresses)
  // --------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_EN = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_FLAGS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_MISSED_TRIG = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_PERIOD_FS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_TAP_NOMINAL = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_HITS = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_JOBS_DONE = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_CTRL = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_START = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_STOP = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_REPS = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_TIMEOUT = 12'h050;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h544D_5501;

  // CMD bits, write one to act
  localparam int unsigned CMD_PUSH = 0;
  localparam int unsigned CMD_ABORT = 1;
  localparam int unsigned CMD_FLUSH = 2;
  localparam int unsigned CMD_CAL_START = 3;
  localparam int unsigned CMD_CAL_STOP = 4;
  localparam int unsigned CMD_CAL_SWAP = 5;

  // CTRL bits
  localparam int unsigned CTRL_CAL_CONT = 0;
  localparam int unsigned CTRL_CAL_REPORT = 1;

  // IRQ bits
  localparam int unsigned IRQ_JOB_DONE = 0;
  localparam int unsigned IRQ_JOB_ERR = 1;
  localparam int unsigned IRQ_MEAS_ERR = 2;
  localparam int unsigned IRQ_APB_ERR = 3;
  localparam int unsigned IRQ_MISSED = 4;
  localparam int unsigned IRQ_CAL_DONE = 5;
  localparam int unsigned IRQ_W = 6;

  // --------------------------------------------------------------------------
  // Modes
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MODE_RISE   = 3'd0,
    MODE_FALL   = 3'd1,
    MODE_PROP   = 3'd2,
    MODE_WIDTH  = 3'd3,
    MODE_PERIOD = 3'd4,
    MODE_DUTY   = 3'd5,
    MODE_FREQ   = 3'd6
  } tmu_mode_e;

  // --------------------------------------------------------------------------
  // Error codes
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ERR_NONE            = 4'd0,
    ERR_MISSING_TRIGGER = 4'd1,
    ERR_MISSING_EDGE    = 4'd2,
    ERR_RANGE           = 4'd3,
    ERR_GUARD           = 4'd4,
    ERR_CODE            = 4'd5,
    ERR_COARSE          = 4'd6,
    ERR_QUEUE_FULL      = 4'd7,
    ERR_BAD_DESC        = 4'd8,
    ERR_BAD_ADDR        = 4'd9,
    ERR_MISSED_TRIGGER  = 4'd10,
    ERR_ABORTED         = 4'd11
  } tmu_err_e;

  // Measurement error flags, also the order of priority for the code
  typedef struct packed {
    logic code;
    logic guard;
    logic coarse;
    logic range;
  } tmu_meas_flags_t;

  typedef struct packed {
    tmu_err_e              code;
    logic [LINE_IDX_W-1:0] edge_idx;
    logic [TAG_W-1:0]      tag;
    logic [REPS_W-1:0]     rep;
  } tmu_err_info_t;

  // --------------------------------------------------------------------------
  // Job descriptor
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [PIN_W-1:0] pin;
    logic             comparator;
    logic             falling;
    logic [ORD_W-1:0] ordinal;
  } tmu_edge_sel_t;

  typedef struct packed {
    tmu_mode_e               mode;
    logic                    trig_wait;
    logic                    report;
    logic [HIST_SHIFT_W-1:0] hist_shift;
    logic [TAG_W-1:0]        tag;
    tmu_edge_sel_t           start;
    tmu_edge_sel_t           stop;
    logic [REPS_W-1:0]       reps;
    logic [LEAD_W-1:0]       lead;
    logic [TIMEOUT_W-1:0]    timeout;
  } tmu_job_t;

  // --------------------------------------------------------------------------
  // Sequencer to assembler: one captured edge and one measurement
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic               nonmono;
    logic               overrun;
    logic [SPAN_W-1:0]  span;
    logic [STAMP_W-1:0] stamp_main;
    logic [STAMP_W-1:0] stamp_ps;
    logic               pair_ok;
  } tmu_edge_t;

  typedef struct packed {
    logic                      end_of_job;
    tmu_mode_e                 mode;
    logic                      report;
    logic [HIST_SHIFT_W-1:0]   hist_shift;
    logic [TAG_W-1:0]          tag;
    logic [REPS_W-1:0]         rep;
    logic [NUM_LINES-1:0]      edge_valid;
    tmu_edge_t [NUM_LINES-1:0] edges;
    tmu_meas_flags_t           flags;
    tmu_err_e                  end_code;
    logic [LINE_IDX_W-1:0]     end_edge;
    logic [REPS_W-1:0]         retries;
  } tmu_meas_t;

  // --------------------------------------------------------------------------
  // Assembler to statistics
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                    end_of_job;
    tmu_mode_e               mode;
    logic                    report;
    logic [HIST_SHIFT_W-1:0] hist_shift;
    logic [TAG_W-1:0]        tag;
    logic [REPS_W-1:0]       rep;
    tmu_meas_flags_t         flags;
    logic [VALUE_W-1:0]      value;
    logic [FS_W-1:0]         high_fs;
    logic [FS_W-1:0]         period_fs;
    tmu_err_e                end_code;
    logic [LINE_IDX_W-1:0]   end_edge;
    logic [REPS_W-1:0]       retries;
  } tmu_result_t;

  // --------------------------------------------------------------------------
  // Records on the stream
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    REC_MEAS = 4'd1,
    REC_HIST = 4'd2,
    REC_SUM  = 4'd3,
    REC_CAL  = 4'd4
  } tmu_rec_e;

  typedef struct packed {
    tmu_rec_e              rtype;     // 63:60
    logic [3:0]            mode;      // 59:56, line for calibration
    logic [TAG_W-1:0]      tag;       // 55:48
    logic [REPS_W-1:0]     rep;       // 47:32
    logic [8:0]            beats;     // 31:23
    tmu_err_e              code;      // 22:19
    logic [LINE_IDX_W-1:0] edge_idx;  // 18:17
    tmu_meas_flags_t       flags;     // 16:13
    logic [12:0]           reserved;  // 12:0
  } tmu_rec_hdr_t;

  localparam int unsigned MEAS_BEATS_INTERVAL = 1;
  localparam int unsigned MEAS_BEATS_RATIO = 3;
  localparam int unsigned SUM_BEATS = 8;
  localparam int unsigned HIST_BEATS = HIST_BINS * HIST_COUNT_W / 64;
  localparam int unsigned CAL_BEATS = NUM_TAPS;
  localparam int unsigned OUT_FIFO_DEPTH = 32;
  localparam int unsigned CAL_WAIT_BEATS = 32;

  // --------------------------------------------------------------------------
  // Calibration status
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic collecting;
    logic paused;
    logic pass;
    logic swap_pending;
    logic table_valid;
  } tmu_cal_status_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [CHAN_W-1:0] edge_channel(input tmu_edge_sel_t sel);
    return {sel.pin, sel.comparator};
  endfunction

  function automatic logic mode_is_ratio(input tmu_mode_e mode);
    return (mode == MODE_DUTY) || (mode == MODE_FREQ);
  endfunction

  function automatic logic mode_is_together(input tmu_mode_e mode);
    return (mode == MODE_RISE) || (mode == MODE_FALL) || (mode == MODE_PROP);
  endfunction

endpackage
