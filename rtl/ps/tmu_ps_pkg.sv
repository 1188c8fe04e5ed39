// ============================================================================
// tmu_ps_pkg.sv : shared types and constants of the pattern sequencer
// ============================================================================

package tmu_ps_pkg;

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam int unsigned PS_PINS = 8;
  localparam int unsigned PIN_CODE_W = 3;
  localparam int unsigned SET_W = 6;

  // Pattern memory, four lines per word, four 256 x 256 macros
  localparam int unsigned PM_LINES = 4096;
  localparam int unsigned LINE_ADDR_W = 12;
  localparam int unsigned LINE_W = 64;
  localparam int unsigned LINES_PER_WORD = 4;
  localparam int unsigned POS_W = 2;
  localparam int unsigned PM_WORDS = 1024;
  localparam int unsigned PM_WORD_ADDR_W = 10;
  localparam int unsigned PM_WORD_W = LINE_W * LINES_PER_WORD;
  localparam int unsigned PM_BANKS = 4;
  localparam int unsigned PM_BANK_DEPTH = 256;

  // Program line fields
  localparam int unsigned OP_W = 4;
  localparam int unsigned REPEAT_W = 12;
  localparam int unsigned ARG_W = 16;
  localparam int unsigned ITER_W = 16;  // loop and match iterations, ARG + 1

  // Line queue and stacks
  localparam int unsigned LQ_DEPTH = 8;
  localparam int unsigned LQ_LEVEL_W = 4;
  localparam int unsigned LQ_PUSH_MAX = 4;
  localparam int unsigned LOOP_DEPTH = 4;
  localparam int unsigned CALL_DEPTH = 4;
  localparam int unsigned NEST_DEPTH = LOOP_DEPTH + CALL_DEPTH + 1;

  // Tracker, vector numbers and capture
  localparam int unsigned TRACK_DEPTH = 64;
  localparam int unsigned TRACK_LEVEL_W = 7;
  localparam int unsigned TRACK_FULL_LEVEL = TRACK_DEPTH - 1;
  localparam int unsigned VNUM_W = 40;
  localparam int unsigned RES_SEQ_W = 15;
  localparam int unsigned CAP_DEPTH = 256;
  localparam int unsigned CAP_ADDR_W = 8;
  localparam int unsigned CAP_COUNT_W = 9;  // 0..256
  localparam int unsigned CAP_W = 64;
  localparam int unsigned FAIL_COUNT_W = 32;
  localparam int unsigned PIN_COUNT_W = 16;

  // --------------------------------------------------------------------------
  // Latencies, in clocks
  // --------------------------------------------------------------------------
  localparam int unsigned START_LAT = 4;  // START access cycle to first vector valid
  localparam int unsigned DECISION_LAT = 4;  // decision cycle to next line's vector valid
  localparam int unsigned STOP_LAT = 2;  // stop cycle to END pad valid
  localparam int unsigned FLUSH_LAT = 2;  // ABORT or error cycle to IDLE

  // --------------------------------------------------------------------------
  // Register map, byte addresses
  // --------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_START_ADDR = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PAD_SET = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_EN = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_FLAGS = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_INFO = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_VECTOR_LO = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_VECTOR_HI = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] ADDR_VECTOR_COUNT_LO = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] ADDR_VECTOR_COUNT_HI = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_COUNT_LO = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_COUNT_HI = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAIL_COUNT = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAPTURE_COUNT = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_PIN_FAIL = 16'h0060;  // + 4 * pin
  localparam logic [APB_ADDR_W-1:0] ADDR_CAPTURE = 16'h4000;  // + 8 * entry + 4 * half
  localparam logic [APB_ADDR_W-1:0] ADDR_PATTERN = 16'h8000;  // + 8 * line + 4 * half

  localparam logic [APB_DATA_W-1:0] PS_ID = 32'h5053_0001;

  // CTRL bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;

  // CONFIG bits
  localparam int unsigned CONFIG_STOP_ON_FAIL = 0;
  localparam int unsigned CONFIG_LOCAL = 1;
  localparam logic CONFIG_LOCAL_RESET = 1'b1;

  // IRQ_FLAGS bits
  localparam int unsigned IRQ_W = 7;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_PATTERN = 1;
  localparam int unsigned IRQ_SEQUENCE = 2;
  localparam int unsigned IRQ_TG_ERROR = 3;
  localparam int unsigned IRQ_MATCH_TIMEOUT = 4;
  localparam int unsigned IRQ_OVERFLOW = 5;
  localparam int unsigned IRQ_STOP = 6;

  // --------------------------------------------------------------------------
  // Operations, codes and states
  // --------------------------------------------------------------------------
  typedef enum logic [OP_W-1:0] {
    OP_NEXT     = 4'd0,
    OP_LOOP     = 4'd1,
    OP_ENDLOOP  = 4'd2,
    OP_JUMP     = 4'd3,
    OP_CALL     = 4'd4,
    OP_RETURN   = 4'd5,
    OP_MATCH    = 4'd6,
    OP_ENDMATCH = 4'd7,
    OP_END      = 4'd8
  } ps_op_e;

  // Pin code of a pad, the timing generator's KEEP
  localparam logic [PIN_CODE_W-1:0] PAD_CODE = 3'd6;

  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_PATTERN       = 4'd1,
    ERR_SEQUENCE      = 4'd2,
    ERR_TG            = 4'd3,
    ERR_MATCH_TIMEOUT = 4'd4
  } ps_err_e;

  // Causes of a pattern error
  localparam int unsigned CAUSE_W = 4;
  localparam logic [CAUSE_W-1:0] CAUSE_RESERVED_OP = 4'd0;
  localparam logic [CAUSE_W-1:0] CAUSE_LOOP_DEPTH = 4'd1;
  localparam logic [CAUSE_W-1:0] CAUSE_CALL_DEPTH = 4'd2;
  localparam logic [CAUSE_W-1:0] CAUSE_MATCH_NESTED = 4'd3;
  localparam logic [CAUSE_W-1:0] CAUSE_END_IN_MATCH = 4'd4;
  localparam logic [CAUSE_W-1:0] CAUSE_ENDLOOP = 4'd5;
  localparam logic [CAUSE_W-1:0] CAUSE_RETURN = 4'd6;
  localparam logic [CAUSE_W-1:0] CAUSE_ENDMATCH = 4'd7;

  // Causes of a result sequence error, numbered in checking order
  localparam logic [CAUSE_W-1:0] CAUSE_NO_ENTRY = 4'd0;
  localparam logic [CAUSE_W-1:0] CAUSE_SEQ = 4'd1;
  localparam logic [CAUSE_W-1:0] CAUSE_LAST = 4'd2;

  typedef enum logic [1:0] {
    KIND_FAIL          = 2'd0,
    KIND_MATCH_TIMEOUT = 2'd1
  } ps_kind_e;

  // How the last run ended
  typedef enum logic [1:0] {
    END_NONE   = 2'd0,
    END_NORMAL = 2'd1,
    END_ERROR  = 2'd2,
    END_ABORT  = 2'd3
  } ps_end_e;

  // --------------------------------------------------------------------------
  // Program line and port words
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [ARG_W-1:0]                   arg;
    logic [REPEAT_W-1:0]                repeats;
    ps_op_e                             op;
    logic                               trig;
    logic                               reserved;
    logic [SET_W-1:0]                   set;
    logic [PS_PINS-1:0][PIN_CODE_W-1:0] codes;
  } ps_line_t;

  // Timing generator vector word
  typedef struct packed {
    logic                               trig;
    logic                               last;
    logic [SET_W-1:0]                   set;
    logic [PS_PINS-1:0][PIN_CODE_W-1:0] codes;
  } ps_vector_t;

  // Timing generator result word
  typedef struct packed {
    logic                 error;
    logic [RES_SEQ_W-1:0] seq;
    logic [PS_PINS-1:0]   compared;
    logic [PS_PINS-1:0]   fail;
  } ps_result_t;

  // Capture memory entry
  typedef struct packed {
    logic [1:0]             reserved;
    ps_kind_e               kind;
    logic [PS_PINS-1:0]     fail;
    logic [LINE_ADDR_W-1:0] addr;
    logic [VNUM_W-1:0]      vnum;
  } ps_capture_t;

  // --------------------------------------------------------------------------
  // Interfaces between units
  // --------------------------------------------------------------------------
  // Run control, register file to every unit. START and flush are one-cycle
  // pulses in the cycle after the access or error that causes them.
  typedef struct packed {
    logic running;
    logic start;
    logic flush;
  } ps_ctrl_t;

  // Configuration, written only while idle
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] start_addr;
    logic [SET_W-1:0]       pad_set;
    logic                   stop_on_fail;
    logic                   local_mode;
  } ps_cfg_t;

  // Line queue entry, fetch to emitter
  typedef struct packed {
    ps_line_t               line;
    logic [LINE_ADDR_W-1:0] addr;
    logic                   body;        // inside a match body
    logic                   match_last;  // ENDMATCH of the last iteration
    logic                   error;       // pattern error, sent as an END pad
    logic [CAUSE_W-1:0]     cause;
  } ps_lq_entry_t;

  // Tracker entry, emitter to tracker in the cycle its vector is taken
  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] addr;
    logic                   pad;
    logic                   body;
    logic                   iter_end;    // last vector of an ENDMATCH line
    logic                   match_last;
    logic                   last;        // END vector or END pad
  } ps_track_entry_t;

  // Match decision, tracker to fetch, one-cycle pulse
  typedef struct packed {
    logic valid;
    logic pass;
  } ps_decision_t;

  // Failing vector or match timeout, tracker to capture
  typedef struct packed {
    logic                   valid;
    ps_kind_e               kind;
    logic [VNUM_W-1:0]      vnum;
    logic [LINE_ADDR_W-1:0] addr;
    logic [PS_PINS-1:0]     mask;
  } ps_fail_t;

  // Error report to the register file, one-cycle pulse
  typedef struct packed {
    logic                   valid;
    ps_err_e                code;
    logic [CAUSE_W-1:0]     cause;
    logic [LINE_ADDR_W-1:0] addr;
    logic [VNUM_W-1:0]      vnum;
  } ps_error_t;

  // Pattern memory access, register file to fetch, held until ready
  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [LINE_ADDR_W-1:0]  line;
    logic                    high;   // bits 63:32 of the line
    logic [APB_DATA_W/8-1:0] strb;
    logic [APB_DATA_W-1:0]   wdata;
  } ps_pm_req_t;

  // Capture memory read, register file to capture, held until ready
  typedef struct packed {
    logic                  valid;
    logic [CAP_ADDR_W-1:0] entry;
    logic                  high;
  } ps_cap_req_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic ps_vector_t pad_vector(logic [SET_W-1:0] set, logic last);
    ps_vector_t pad;
    pad.trig  = 1'b0;
    pad.last  = last;
    pad.set   = set;
    pad.codes = {PS_PINS{PAD_CODE}};
    return pad;
  endfunction

  function automatic logic is_reserved_op(logic [OP_W-1:0] op);
    return op > OP_END;
  endfunction

endpackage
