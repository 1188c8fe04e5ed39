// ============================================================================
// tmu_ps_regs.sv : APB4 register file of the pattern sequencer
// ============================================================================

`include "tmu_assert.svh"

module tmu_ps_regs
  import tmu_ps_pkg::*;
(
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

  // Run control and configuration. ctrl_o.running rises in the cycle after
  // the START access phase and falls in the cycle after run_done_i or flush.
  output ps_ctrl_t ctrl_o,
  output ps_cfg_t  cfg_o,

  // Pattern memory access, held until ready, only while idle
  output ps_pm_req_t                  pm_req_o,
  input  logic                        pm_ready_i,
  input  logic       [APB_DATA_W-1:0] pm_rdata_i,

  // Capture memory read, held until ready, only while idle
  output ps_cap_req_t                  cap_req_o,
  input  logic                         cap_ready_i,
  input  logic        [APB_DATA_W-1:0] cap_rdata_i,

  // Emitter status. The set pulses of STOPPED and OVERFLOW come in the cycle
  // before the status bits rise, so each IRQ flag rises with its status bit.
  input logic      [VNUM_W-1:0] vector_count_i,
  input logic                   wrap_i,
  input logic                   end_sent_i,
  input logic                   stopped_i,
  input logic                   stopped_set_i,
  input ps_error_t              pattern_err_i,

  // Tracker status, run_done_i is a pulse in the cycle after the END result
  input logic      [VNUM_W-1:0] result_count_i,
  input logic                   match_wait_i,
  input logic                   run_done_i,
  input ps_error_t              result_err_i,
  input ps_error_t              timeout_err_i,

  // Capture counts
  input logic [FAIL_COUNT_W-1:0]                  fail_count_i,
  input logic [     PS_PINS-1:0][PIN_COUNT_W-1:0] pin_fail_count_i,
  input logic [ CAP_COUNT_W-1:0]                  capture_count_i,
  input logic                                     overflow_i,
  input logic                                     overflow_set_i,

  // Interrupt
  output logic irq_o
);

  // ==========================================================================
  // Address decode
  // ==========================================================================
  localparam int unsigned HighW = VNUM_W - APB_DATA_W;

  localparam logic [APB_ADDR_W-1:0] RegEnd = ADDR_CAPTURE_COUNT;
  localparam logic [APB_ADDR_W-1:0] PinFailEnd = ADDR_PIN_FAIL + APB_ADDR_W'(4 * (PS_PINS - 1));
  localparam logic [APB_ADDR_W-1:0] CaptureEnd = ADDR_CAPTURE + APB_ADDR_W'(8 * CAP_DEPTH - 4);

  logic running_q;
  logic pready_q;
  logic access;
  logic first_q;  // the next access-phase cycle is the first of its access
  logic running_at_access;
  logic running_first_q;

  logic aligned;
  logic is_reg;
  logic is_pin_fail;
  logic is_capture;
  logic is_pattern;
  logic mapped;
  logic writable;
  logic strobed;
  logic memory_access;

  assign access            = psel_i && penable_i && pready_q;
  assign running_at_access = first_q ? running_q : running_first_q;

  assign aligned           = (paddr_i[1:0] == 2'b00);
  assign is_reg            = (paddr_i <= RegEnd);
  assign is_pin_fail       = (paddr_i >= ADDR_PIN_FAIL) && (paddr_i <= PinFailEnd);
  assign is_capture        = (paddr_i >= ADDR_CAPTURE) && (paddr_i <= CaptureEnd);
  assign is_pattern        = paddr_i[APB_ADDR_W-1];
  assign mapped            = aligned && (is_reg || is_pin_fail || is_capture || is_pattern);
  assign strobed           = (pstrb_i != '0);

  always_comb begin
    case (paddr_i)
      ADDR_CTRL, ADDR_CONFIG, ADDR_START_ADDR, ADDR_PAD_SET, ADDR_IRQ_EN, ADDR_IRQ_FLAGS:
      writable = 1'b1;
      default: writable = is_pattern;
    endcase
  end

  // Configuration and memories belong to software only while idle
  logic idle_only;
  logic cmd_bad;
  logic access_error;

  assign idle_only = (paddr_i == ADDR_CONFIG) || (paddr_i == ADDR_START_ADDR)
                     || (paddr_i == ADDR_PAD_SET) || is_pattern;
  assign cmd_bad   = (paddr_i == ADDR_CTRL) && pstrb_i[0]
                     && ((pwdata_i[CTRL_START] && pwdata_i[CTRL_ABORT])
                         || (pwdata_i[CTRL_START] && running_at_access));

  always_comb begin
    access_error = 1'b0;
    if (!mapped) begin
      access_error = 1'b1;
    end else if (pwrite_i && strobed) begin
      access_error = !writable || (idle_only && running_at_access) || cmd_bad;
    end else if (!pwrite_i) begin
      access_error = (is_pattern || is_capture) && running_at_access;
    end
  end

  // Memory accesses wait for the unit that owns the memory
  logic pattern_go;
  logic capture_go;
  logic memory_ready;

  assign pattern_go    = psel_i && penable_i && pready_q && aligned && is_pattern
                         && !running_at_access && (!pwrite_i || strobed);
  assign capture_go    = psel_i && penable_i && pready_q && aligned && is_capture
                         && !running_at_access && !pwrite_i;
  assign memory_access = pattern_go || capture_go;
  assign memory_ready = pattern_go ? pm_ready_i : cap_ready_i;

  always_comb begin
    pm_req_o        = '0;
    pm_req_o.valid  = pattern_go;
    pm_req_o.write  = pwrite_i;
    pm_req_o.line   = paddr_i[LINE_ADDR_W+2:3];
    pm_req_o.high   = paddr_i[2];
    pm_req_o.strb   = pstrb_i;
    pm_req_o.wdata  = pwdata_i;

    cap_req_o       = '0;
    cap_req_o.valid = capture_go;
    cap_req_o.entry = paddr_i[CAP_ADDR_W+2:3];
    cap_req_o.high  = paddr_i[2];
  end

  logic done;  // the access phase completes in this cycle
  logic write_ok;
  logic read_ok;

  assign done     = access && (!memory_access || memory_ready);
  assign write_ok = done && pwrite_i && strobed && !access_error;
  assign read_ok  = done && !pwrite_i && !access_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q        <= 1'b0;
      first_q         <= 1'b1;
      running_first_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
      if (psel_i && penable_i && pready_q) begin
        first_q <= done;
        if (first_q) begin
          running_first_q <= running_q;
        end
      end
    end
  end

  // ==========================================================================
  // Byte lanes
  // ==========================================================================
  logic [APB_DATA_W-1:0] write_mask;

  for (genvar lane = 0; lane < APB_DATA_W / 8; lane++) begin : g_lane
    assign write_mask[8*lane+:8] = {8{pstrb_i[lane]}};
  end

  // ==========================================================================
  // Configuration
  // ==========================================================================
  logic [APB_DATA_W-1:0] config_q;
  logic [APB_DATA_W-1:0] start_addr_q;
  logic [APB_DATA_W-1:0] pad_set_q;
  logic [APB_DATA_W-1:0] irq_en_q;

  localparam logic [APB_DATA_W-1:0] ConfigMask = 32'h0000_0003;
  localparam logic [APB_DATA_W-1:0] ConfigReset = {30'b0, CONFIG_LOCAL_RESET, 1'b0};
  localparam logic [APB_DATA_W-1:0] StartAddrMask = APB_DATA_W'((1 << LINE_ADDR_W) - 1);
  localparam logic [APB_DATA_W-1:0] PadSetMask = APB_DATA_W'((1 << SET_W) - 1);
  localparam logic [APB_DATA_W-1:0] IrqMask = APB_DATA_W'((1 << IRQ_W) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q     <= ConfigReset;
      start_addr_q <= '0;
      pad_set_q    <= '0;
      irq_en_q     <= '0;
    end else if (write_ok) begin
      case (paddr_i)
        ADDR_CONFIG: config_q <= ((config_q & ~write_mask) | (pwdata_i & write_mask)) & ConfigMask;
        ADDR_START_ADDR:
        start_addr_q <= ((start_addr_q & ~write_mask) | (pwdata_i & write_mask)) & StartAddrMask;
        ADDR_PAD_SET:
        pad_set_q <= ((pad_set_q & ~write_mask) | (pwdata_i & write_mask)) & PadSetMask;
        ADDR_IRQ_EN: irq_en_q <= ((irq_en_q & ~write_mask) | (pwdata_i & write_mask)) & IrqMask;
        default: ;
      endcase
    end
  end

  assign cfg_o.start_addr   = start_addr_q[LINE_ADDR_W-1:0];
  assign cfg_o.pad_set      = pad_set_q[SET_W-1:0];
  assign cfg_o.stop_on_fail = config_q[CONFIG_STOP_ON_FAIL];
  assign cfg_o.local_mode   = config_q[CONFIG_LOCAL];

  // ==========================================================================
  // Run control
  // ==========================================================================
  logic    start_cmd;
  logic    abort_cmd;
  logic    start_q;
  logic    abort_q;
  logic    flush;
  logic    normal_end;
  ps_end_e end_cause_q;

  assign start_cmd = write_ok && (paddr_i == ADDR_CTRL) && pstrb_i[0] && pwdata_i[CTRL_START];
  assign abort_cmd  = write_ok && (paddr_i == ADDR_CTRL) && pstrb_i[0] && pwdata_i[CTRL_ABORT]
                      && running_q;

  // An END result in the cycle of the ABORT access ends the run normally
  assign normal_end = running_q && run_done_i;
  assign flush = running_q && ((abort_q && !run_done_i) || result_err_i.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      start_q     <= 1'b0;
      abort_q     <= 1'b0;
      end_cause_q <= END_NONE;
    end else begin
      start_q <= start_cmd;
      abort_q <= abort_cmd;

      if (start_cmd) begin
        running_q   <= 1'b1;
        end_cause_q <= END_NONE;
      end else if (flush) begin
        running_q   <= 1'b0;
        end_cause_q <= result_err_i.valid ? END_ERROR : END_ABORT;
      end else if (normal_end) begin
        running_q   <= 1'b0;
        end_cause_q <= END_NORMAL;
      end
    end
  end

  // The units clear their counts and flags on ctrl_o.start, one cycle after
  // the START access, so they read as cleared in that cycle here.
  logic cleared;

  assign cleared        = start_q;

  assign ctrl_o.running = running_q;
  assign ctrl_o.start   = start_q;
  assign ctrl_o.flush   = flush;

  // ==========================================================================
  // Error record
  // ==========================================================================
  logic                        err_valid_q;
  ps_err_e                     err_code_q;
  logic      [    CAUSE_W-1:0] err_cause_q;
  logic      [LINE_ADDR_W-1:0] err_addr_q;
  logic      [     VNUM_W-1:0] err_vnum_q;
  ps_error_t                   reported;

  // The lowest code wins where several are reported together
  always_comb begin
    if (pattern_err_i.valid) begin
      reported = pattern_err_i;
    end else if (result_err_i.valid) begin
      reported = result_err_i;
    end else begin
      reported = timeout_err_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_code_q  <= ERR_NONE;
      err_cause_q <= '0;
      err_addr_q  <= '0;
      err_vnum_q  <= '0;
    end else if (start_cmd) begin
      err_valid_q <= 1'b0;
      err_code_q  <= ERR_NONE;
      err_cause_q <= '0;
      err_addr_q  <= '0;
      err_vnum_q  <= '0;
    end else if (reported.valid && !err_valid_q) begin
      err_valid_q <= 1'b1;
      err_code_q  <= reported.code;
      err_cause_q <= reported.cause;
      err_addr_q  <= reported.addr;
      err_vnum_q  <= reported.vnum;
    end
  end

  // ==========================================================================
  // Interrupt flags
  // ==========================================================================
  logic [IRQ_W-1:0] flags_q;
  logic [IRQ_W-1:0] flag_set;
  logic [IRQ_W-1:0] flag_clear;
  logic             irq_q;

  always_comb begin
    flag_set                    = '0;
    flag_set[IRQ_DONE]          = normal_end && !flush;
    flag_set[IRQ_PATTERN]       = pattern_err_i.valid;
    flag_set[IRQ_SEQUENCE]      = result_err_i.valid && (result_err_i.code == ERR_SEQUENCE);
    flag_set[IRQ_TG_ERROR]      = result_err_i.valid && (result_err_i.code == ERR_TG);
    flag_set[IRQ_MATCH_TIMEOUT] = timeout_err_i.valid;
    flag_set[IRQ_OVERFLOW]      = overflow_set_i;
    flag_set[IRQ_STOP]          = stopped_set_i;
  end

  assign flag_clear = write_ok && (paddr_i == ADDR_IRQ_FLAGS)
                      ? (pwdata_i[IRQ_W-1:0] & write_mask[IRQ_W-1:0]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      flags_q <= (flags_q & ~flag_clear) | flag_set;
      irq_q   <= (flags_q & irq_en_q[IRQ_W-1:0]) != '0;
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Count latches
  // ==========================================================================
  logic [HighW-1:0] vector_high_q;
  logic [HighW-1:0] result_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_high_q <= '0;
      result_high_q <= '0;
    end else if (start_cmd) begin
      vector_high_q <= '0;
      result_high_q <= '0;
    end else if (read_ok) begin
      if (paddr_i == ADDR_VECTOR_COUNT_LO) begin
        vector_high_q <= cleared ? '0 : vector_count_i[VNUM_W-1:APB_DATA_W];
      end
      if (paddr_i == ADDR_RESULT_COUNT_LO) begin
        result_high_q <= cleared ? '0 : result_count_i[VNUM_W-1:APB_DATA_W];
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [APB_DATA_W-1:0] status;
  logic [APB_DATA_W-1:0] read_data;
  logic                  is_count;

  assign is_count = is_pin_fail || (paddr_i == ADDR_VECTOR_COUNT_LO)
                    || (paddr_i == ADDR_RESULT_COUNT_LO) || (paddr_i == ADDR_FAIL_COUNT)
                    || (paddr_i == ADDR_CAPTURE_COUNT);

  always_comb begin
    status      = '0;
    status[0]   = running_q;
    status[1]   = match_wait_i && !cleared;
    status[2]   = end_sent_i && !cleared;
    status[3]   = stopped_i && !cleared;
    status[5:4] = end_cause_q;
    status[8]   = overflow_i && !cleared;
    status[9]   = wrap_i && !cleared;
  end

  always_comb begin
    read_data = '0;
    if (cleared && is_count) begin
      read_data = '0;
    end else if (is_pattern) begin
      read_data = pm_rdata_i;
    end else if (is_capture) begin
      read_data = cap_rdata_i;
    end else if (is_pin_fail) begin
      read_data = APB_DATA_W'(pin_fail_count_i[paddr_i[4:2]]);
    end else begin
      case (paddr_i)
        ADDR_ID:              read_data = PS_ID;
        ADDR_CONFIG:          read_data = config_q;
        ADDR_START_ADDR:      read_data = start_addr_q;
        ADDR_PAD_SET:         read_data = pad_set_q;
        ADDR_STATUS:          read_data = status;
        ADDR_IRQ_EN:          read_data = irq_en_q;
        ADDR_IRQ_FLAGS:       read_data = APB_DATA_W'(flags_q);
        ADDR_ERR_INFO:        read_data = {4'b0, err_addr_q, 8'b0, err_cause_q, err_code_q};
        ADDR_ERR_VECTOR_LO:   read_data = err_vnum_q[APB_DATA_W-1:0];
        ADDR_ERR_VECTOR_HI:   read_data = APB_DATA_W'(err_vnum_q[VNUM_W-1:APB_DATA_W]);
        ADDR_VECTOR_COUNT_LO: read_data = vector_count_i[APB_DATA_W-1:0];
        ADDR_VECTOR_COUNT_HI: read_data = APB_DATA_W'(vector_high_q);
        ADDR_RESULT_COUNT_LO: read_data = result_count_i[APB_DATA_W-1:0];
        ADDR_RESULT_COUNT_HI: read_data = APB_DATA_W'(result_high_q);
        ADDR_FAIL_COUNT:      read_data = fail_count_i;
        ADDR_CAPTURE_COUNT:   read_data = APB_DATA_W'(capture_count_i);
        default:              read_data = '0;
      endcase
    end
  end

  assign pready_o  = pready_q && (!memory_access || memory_ready);
  assign prdata_o  = read_ok ? read_data : '0;
  assign pslverr_o = done && access_error;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `TMU_ASSERT(a_wait_hold, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                           (paddr_i), clk_i, rst_ni)
  `TMU_ASSERT(a_pready_low_in_reset, !rst_ni |-> !pready_o, clk_i, 1'b1)
  `TMU_ASSERT(a_slverr_in_access, pslverr_o |-> psel_i && penable_i && pready_o, clk_i, rst_ni)
  `TMU_ASSERT(a_memory_idle, (pm_req_o.valid || cap_req_o.valid) |-> !running_q, clk_i, rst_ni)
  `TMU_ASSERT(a_start_idle, start_cmd |-> !running_q, clk_i, rst_ni)
  `TMU_ASSERT(a_flush_running, flush |-> running_q && !start_q, clk_i, rst_ni)

  // Corner cases
  `TMU_COVER(c_abort_meets_end, abort_q && run_done_i, clk_i, rst_ni)
  `TMU_COVER(c_two_errors, pattern_err_i.valid && (result_err_i.valid || timeout_err_i.valid),
             clk_i, rst_ni)
  `TMU_COVER(c_flag_clear_meets_set, (flag_clear & flag_set) != '0, clk_i, rst_ni)
  `TMU_COVER(c_memory_wait, memory_access && !memory_ready, clk_i, rst_ni)
  `TMU_COVER(c_access_after_reset, access && !$past(pready_q), clk_i, rst_ni)

endmodule
