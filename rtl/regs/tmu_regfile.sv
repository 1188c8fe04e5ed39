// ============================================================================
// tmu_regfile.sv : APB4 registers, commands and error record
// ============================================================================

`include "tmu_assert.svh"

module tmu_regfile
  import tmu_pkg::*;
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
  // PPROT is not checked by this slave
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [             2:0] pprot_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                    pready_o,
  output logic [  APB_DATA_W-1:0] prdata_o,
  output logic                    pslverr_o,

  // Job queue
  output logic                         push_valid_o,
  output tmu_job_t                     push_job_o,
  input  logic                         queue_full_i,
  input  logic     [QUEUE_LEVEL_W-1:0] queue_level_i,

  // Commands and settings
  output logic                   abort_o,
  output logic                   flush_o,
  output logic                   cal_start_o,
  output logic                   cal_stop_o,
  output logic                   cal_swap_o,
  output logic                   cal_continuous_o,
  output logic                   cal_report_o,
  output logic [PERIOD_FS_W-1:0] period_fs_o,
  output logic [  TAP_NOM_W-1:0] tap_nominal_o,

  // Status and events
  input  logic                         seq_busy_i,
  input  logic                         seq_wait_trig_i,
  input  logic                         missed_trig_i,
  input  tmu_cal_status_t              cal_status_i,
  input  logic            [HITS_W-1:0] cal_hits_i,
  input  logic                         cal_done_i,
  input  logic                         err_valid_i,
  input  tmu_err_info_t                err_info_i,
  input  logic                         meas_err_i,
  input  logic                         job_done_i,
  input  logic                         job_err_i,
  output logic                         irq_o
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  typedef enum logic [4:0] {
    IDX_ID          = 5'd0,
    IDX_CTRL        = 5'd1,
    IDX_CMD         = 5'd2,
    IDX_STATUS      = 5'd3,
    IDX_IRQ_EN      = 5'd4,
    IDX_IRQ_STATUS  = 5'd5,
    IDX_ERR_INFO    = 5'd6,
    IDX_ERR_FLAGS   = 5'd7,
    IDX_MISSED_TRIG = 5'd8,
    IDX_PERIOD_FS   = 5'd9,
    IDX_TAP_NOMINAL = 5'd10,
    IDX_CAL_HITS    = 5'd11,
    IDX_JOBS_DONE   = 5'd12,
    IDX_JOB_CTRL    = 5'd13,
    IDX_JOB_START   = 5'd14,
    IDX_JOB_STOP    = 5'd15,
    IDX_JOB_REPS    = 5'd16,
    IDX_JOB_TIMEOUT = 5'd17
  } reg_idx_e;

  localparam int unsigned NUM_REGS = 18;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned CMD_W = CMD_CAL_SWAP + 1;
  localparam int unsigned MISSED_W = 16;
  localparam int unsigned JOBS_DONE_W = APB_DATA_W;
  localparam int unsigned ERR_CODES = 16;
  localparam int unsigned ERR_LAST = int'(ERR_ABORTED);
  localparam int unsigned HIST_SHIFT_MAX = 47;
  localparam logic [2:0] MODE_RESERVED = 3'd7;

  // ==========================================================================
  // Register layouts
  // ==========================================================================
  typedef struct packed {
    logic [7:0]              reserved_31_24;
    logic [TAG_W-1:0]        tag;
    logic [1:0]              reserved_15_14;
    logic [HIST_SHIFT_W-1:0] hist_shift;
    logic [1:0]              reserved_7_6;
    logic                    report;
    logic                    trig_wait;
    logic                    reserved_3;
    logic [2:0]              mode;
  } job_ctrl_reg_t;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [HIST_SHIFT_W-1:0] hist_shift;
    logic                    report;
    logic                    trig_wait;
    logic [2:0]              mode;
  } job_ctrl_t;

  typedef struct packed {
    logic [19:0]      reserved_31_12;
    logic [ORD_W-1:0] ordinal;
    logic [2:0]       reserved_7_5;
    logic             falling;
    logic             comparator;
    logic [PIN_W-1:0] pin;
  } job_edge_reg_t;

  typedef struct packed {
    logic [LEAD_W-1:0] lead;
    logic [REPS_W-1:0] reps;
  } job_reps_reg_t;

  typedef struct packed {
    logic [19:0]              reserved_31_12;
    logic                     cal_table_valid;
    logic                     cal_swap_pending;
    logic                     cal_pass;
    logic                     cal_paused;
    logic                     cal_collecting;
    logic                     queue_full;
    logic [QUEUE_LEVEL_W-1:0] queue_level;
    logic                     wait_trig;
    logic                     busy;
  } status_reg_t;

  typedef struct packed {
    logic [REPS_W-1:0]     rep;
    logic [TAG_W-1:0]      tag;
    logic [1:0]            reserved_7_6;
    logic [LINE_IDX_W-1:0] edge_idx;
    tmu_err_e              code;
  } err_info_reg_t;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic          [   NUM_REGS-1:0]                 sel_d;
  logic          [   NUM_REGS-1:0]                 sel_q;
  logic                                            addr_bad_q;
  logic                                            pready_q;
  logic                                            access;
  logic                                            write_access;
  // Read-only registers leave their write strobes unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [   NUM_REGS-1:0]                 reg_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [ APB_DATA_W-1:0]                 write_bits;

  logic          [      CMD_W-1:0]                 cmd_bits;
  logic                                            push_request;
  logic                                            push_refused;
  logic          [      CMD_W-1:0]                 cmd_fire;
  logic          [      CMD_W-1:0]                 cmd_q;
  logic                                            desc_invalid;
  logic                                            stop_used;
  logic                                            apb_error;
  tmu_err_e                                        apb_code;

  logic          [            1:0]                 ctrl_q;
  logic          [      IRQ_W-1:0]                 irq_en_q;
  logic          [      IRQ_W-1:0]                 irq_en_d;
  logic          [      IRQ_W-1:0]                 irq_status_q;
  logic          [      IRQ_W-1:0]                 irq_status_d;
  logic          [      IRQ_W-1:0]                 irq_event;
  logic                                            irq_q;
  tmu_err_info_t                                   err_info_q;
  tmu_err_info_t                                   err_info_d;
  tmu_err_info_t                                   err_new;
  logic                                            err_new_valid;
  logic          [  ERR_CODES-1:0]                 err_flags_q;
  logic          [  ERR_CODES-1:0]                 err_flags_d;
  logic          [  ERR_CODES-1:0]                 err_flags_set;
  logic          [   MISSED_W-1:0]                 missed_q;
  logic          [   MISSED_W-1:0]                 missed_d;
  logic          [JOBS_DONE_W-1:0]                 jobs_done_q;
  logic          [PERIOD_FS_W-1:0]                 period_fs_q;
  logic          [  TAP_NOM_W-1:0]                 tap_nominal_q;
  job_ctrl_t                                       job_ctrl_q;
  tmu_edge_sel_t                                   job_start_q;
  tmu_edge_sel_t                                   job_stop_q;
  job_ctrl_reg_t                                   job_ctrl_value;
  job_edge_reg_t                                   job_start_value;
  job_edge_reg_t                                   job_stop_value;
  // Reserved bits of a written image are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  job_ctrl_reg_t                                   job_ctrl_written;
  job_edge_reg_t                                   job_start_written;
  job_edge_reg_t                                   job_stop_written;
  /* verilator lint_on UNUSEDSIGNAL */
  job_reps_reg_t                                   job_reps_q;
  logic          [  TIMEOUT_W-1:0]                 job_timeout_q;

  status_reg_t                                     status_value;
  err_info_reg_t                                   err_info_value;
  logic          [   NUM_REGS-1:0][APB_DATA_W-1:0] read_value;
  logic          [ APB_DATA_W-1:0]                 read_data;

  // ==========================================================================
  // APB access
  // ==========================================================================

  // Address decode
  always_comb begin
    sel_d = '0;
    case (paddr_i)
      REG_ID:          sel_d[IDX_ID] = 1'b1;
      REG_CTRL:        sel_d[IDX_CTRL] = 1'b1;
      REG_CMD:         sel_d[IDX_CMD] = 1'b1;
      REG_STATUS:      sel_d[IDX_STATUS] = 1'b1;
      REG_IRQ_EN:      sel_d[IDX_IRQ_EN] = 1'b1;
      REG_IRQ_STATUS:  sel_d[IDX_IRQ_STATUS] = 1'b1;
      REG_ERR_INFO:    sel_d[IDX_ERR_INFO] = 1'b1;
      REG_ERR_FLAGS:   sel_d[IDX_ERR_FLAGS] = 1'b1;
      REG_MISSED_TRIG: sel_d[IDX_MISSED_TRIG] = 1'b1;
      REG_PERIOD_FS:   sel_d[IDX_PERIOD_FS] = 1'b1;
      REG_TAP_NOMINAL: sel_d[IDX_TAP_NOMINAL] = 1'b1;
      REG_CAL_HITS:    sel_d[IDX_CAL_HITS] = 1'b1;
      REG_JOBS_DONE:   sel_d[IDX_JOBS_DONE] = 1'b1;
      REG_JOB_CTRL:    sel_d[IDX_JOB_CTRL] = 1'b1;
      REG_JOB_START:   sel_d[IDX_JOB_START] = 1'b1;
      REG_JOB_STOP:    sel_d[IDX_JOB_STOP] = 1'b1;
      REG_JOB_REPS:    sel_d[IDX_JOB_REPS] = 1'b1;
      REG_JOB_TIMEOUT: sel_d[IDX_JOB_TIMEOUT] = 1'b1;
      default:         sel_d = '0;
    endcase
  end

  // The decode is registered in every cycle and used in the access phase,
  // because APB holds PADDR from the setup phase on. PREADY is a flop so that
  // it stays low in reset and in the first clock after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q   <= 1'b0;
      sel_q      <= '0;
      addr_bad_q <= 1'b0;
    end else begin
      pready_q   <= 1'b1;
      sel_q      <= sel_d;
      addr_bad_q <= (sel_d == '0);
    end
  end

  assign access       = psel_i && penable_i && pready_q;
  assign write_access = access && pwrite_i;
  assign reg_write    = write_access ? sel_q : '0;

  // Byte lanes
  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      write_bits[8*lane+:8] = {8{pstrb_i[lane]}};
    end
  end

  function automatic logic [APB_DATA_W-1:0] merge_lanes(input logic [APB_DATA_W-1:0] old_value,
                                                        input logic [APB_DATA_W-1:0] new_value,
                                                        input logic [APB_DATA_W-1:0] lanes);
    return (old_value & ~lanes) | (new_value & lanes);
  endfunction

  // ==========================================================================
  // Commands and push
  // ==========================================================================
  assign stop_used = !mode_is_ratio(tmu_mode_e'(job_ctrl_q.mode));

  // Descriptor checks
  always_comb begin
    desc_invalid = 1'b0;
    desc_invalid |= (job_ctrl_q.mode == MODE_RESERVED);
    desc_invalid |= (job_reps_q.reps == '0);
    desc_invalid |= (job_timeout_q == '0);
    desc_invalid |= (job_ctrl_q.hist_shift > HIST_SHIFT_W'(HIST_SHIFT_MAX));
    desc_invalid |= (job_start_q.ordinal == '0);
    desc_invalid |= (job_stop_q.ordinal == '0) && stop_used;
  end

  assign cmd_bits     = pwdata_i[CMD_W-1:0] & {CMD_W{pstrb_i[0]}};
  assign push_request = reg_write[IDX_CMD] && cmd_bits[CMD_PUSH];
  assign push_refused = push_request && (queue_full_i || desc_invalid);
  assign cmd_fire     = (reg_write[IDX_CMD] && !push_refused) ? cmd_bits : '0;

  // Command pulses leave one cycle after the access. A push is checked against
  // the queue in the access cycle and written in the next, when a pop can only
  // have made more room.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_fire;
    end
  end

  assign push_valid_o = cmd_q[CMD_PUSH];
  assign abort_o      = cmd_q[CMD_ABORT];
  assign flush_o      = cmd_q[CMD_FLUSH];
  assign cal_start_o  = cmd_q[CMD_CAL_START];
  assign cal_stop_o   = cmd_q[CMD_CAL_STOP];
  assign cal_swap_o   = cmd_q[CMD_CAL_SWAP];

  // The staged registers cannot change in the cycle after the CMD access,
  // because the next access phase is at least two cycles away.
  always_comb begin
    push_job_o            = '0;
    push_job_o.mode       = tmu_mode_e'(job_ctrl_q.mode);
    push_job_o.trig_wait  = job_ctrl_q.trig_wait;
    push_job_o.report     = job_ctrl_q.report;
    push_job_o.hist_shift = job_ctrl_q.hist_shift;
    push_job_o.tag        = job_ctrl_q.tag;
    push_job_o.start      = job_start_q;
    push_job_o.stop       = job_stop_q;
    push_job_o.reps       = job_reps_q.reps;
    push_job_o.lead       = job_reps_q.lead;
    push_job_o.timeout    = job_timeout_q;
  end

  // ==========================================================================
  // APB response
  // ==========================================================================
  assign apb_error = access && (addr_bad_q || push_refused);

  always_comb begin
    if (addr_bad_q) begin
      apb_code = ERR_BAD_ADDR;
    end else if (queue_full_i) begin
      apb_code = ERR_QUEUE_FULL;
    end else begin
      apb_code = ERR_BAD_DESC;
    end
  end

  // Gated by the reset itself, so no transfer completes while the reset is
  // asserted and before the flop has cleared.
  assign pready_o  = pready_q && rst_ni;
  assign pslverr_o = apb_error;
  assign prdata_o  = read_data;

  // ==========================================================================
  // Settings and staged descriptor
  // ==========================================================================

  // Register images, reserved bits zero
  always_comb begin
    job_ctrl_value             = '0;
    job_ctrl_value.mode        = job_ctrl_q.mode;
    job_ctrl_value.trig_wait   = job_ctrl_q.trig_wait;
    job_ctrl_value.report      = job_ctrl_q.report;
    job_ctrl_value.hist_shift  = job_ctrl_q.hist_shift;
    job_ctrl_value.tag         = job_ctrl_q.tag;
    job_start_value            = '0;
    job_start_value.pin        = job_start_q.pin;
    job_start_value.comparator = job_start_q.comparator;
    job_start_value.falling    = job_start_q.falling;
    job_start_value.ordinal    = job_start_q.ordinal;
    job_stop_value             = '0;
    job_stop_value.pin         = job_stop_q.pin;
    job_stop_value.comparator  = job_stop_q.comparator;
    job_stop_value.falling     = job_stop_q.falling;
    job_stop_value.ordinal     = job_stop_q.ordinal;
  end

  assign job_ctrl_written  = merge_lanes(job_ctrl_value, pwdata_i, write_bits);
  assign job_start_written = merge_lanes(job_start_value, pwdata_i, write_bits);
  assign job_stop_written  = merge_lanes(job_stop_value, pwdata_i, write_bits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q        <= '0;
      period_fs_q   <= PERIOD_FS_RESET;
      tap_nominal_q <= TAP_NOMINAL_RESET;
      job_ctrl_q    <= '0;
      job_start_q   <= '0;
      job_stop_q    <= '0;
      job_reps_q    <= '0;
      job_timeout_q <= '0;
    end else begin
      if (reg_write[IDX_CTRL]) begin
        ctrl_q <= 2'(merge_lanes(APB_DATA_W'(ctrl_q), pwdata_i, write_bits));
      end
      if (reg_write[IDX_PERIOD_FS]) begin
        period_fs_q <= merge_lanes(period_fs_q, pwdata_i, write_bits);
      end
      if (reg_write[IDX_TAP_NOMINAL]) begin
        tap_nominal_q <= TAP_NOM_W'(merge_lanes(APB_DATA_W'(tap_nominal_q), pwdata_i, write_bits));
      end
      if (reg_write[IDX_JOB_CTRL]) begin
        job_ctrl_q.mode       <= job_ctrl_written.mode;
        job_ctrl_q.trig_wait  <= job_ctrl_written.trig_wait;
        job_ctrl_q.report     <= job_ctrl_written.report;
        job_ctrl_q.hist_shift <= job_ctrl_written.hist_shift;
        job_ctrl_q.tag        <= job_ctrl_written.tag;
      end
      if (reg_write[IDX_JOB_START]) begin
        job_start_q.pin        <= job_start_written.pin;
        job_start_q.comparator <= job_start_written.comparator;
        job_start_q.falling    <= job_start_written.falling;
        job_start_q.ordinal    <= job_start_written.ordinal;
      end
      if (reg_write[IDX_JOB_STOP]) begin
        job_stop_q.pin        <= job_stop_written.pin;
        job_stop_q.comparator <= job_stop_written.comparator;
        job_stop_q.falling    <= job_stop_written.falling;
        job_stop_q.ordinal    <= job_stop_written.ordinal;
      end
      if (reg_write[IDX_JOB_REPS]) begin
        job_reps_q <= merge_lanes(job_reps_q, pwdata_i, write_bits);
      end
      if (reg_write[IDX_JOB_TIMEOUT]) begin
        job_timeout_q <= merge_lanes(job_timeout_q, pwdata_i, write_bits);
      end
    end
  end

  assign cal_continuous_o = ctrl_q[CTRL_CAL_CONT];
  assign cal_report_o     = ctrl_q[CTRL_CAL_REPORT];
  assign period_fs_o      = period_fs_q;
  assign tap_nominal_o    = tap_nominal_q;

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  always_comb begin
    irq_event               = '0;
    irq_event[IRQ_JOB_DONE] = job_done_i;
    irq_event[IRQ_JOB_ERR]  = job_err_i;
    irq_event[IRQ_MEAS_ERR] = meas_err_i;
    irq_event[IRQ_APB_ERR]  = apb_error;
    irq_event[IRQ_MISSED]   = missed_trig_i;
    irq_event[IRQ_CAL_DONE] = cal_done_i;
  end

  // Clear then set, so an event in the cycle of the clear keeps its bit
  always_comb begin
    irq_en_d     = irq_en_q;
    irq_status_d = irq_status_q;
    if (reg_write[IDX_IRQ_EN]) begin
      irq_en_d = IRQ_W'(merge_lanes(APB_DATA_W'(irq_en_q), pwdata_i, write_bits));
    end
    if (reg_write[IDX_IRQ_STATUS]) begin
      irq_status_d = irq_status_q & ~IRQ_W'(pwdata_i & write_bits);
    end
    irq_status_d = irq_status_d | irq_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_en_q     <= '0;
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_en_q     <= irq_en_d;
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_d & irq_en_d);
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Error record
  // ==========================================================================

  // New error by priority
  always_comb begin
    err_new       = '0;
    err_new_valid = 1'b1;
    if (apb_error) begin
      err_new.code = apb_code;
      err_new.tag  = addr_bad_q ? '0 : job_ctrl_q.tag;
    end else if (missed_trig_i) begin
      err_new.code = ERR_MISSED_TRIGGER;
    end else if (err_valid_i && (err_info_i.code != ERR_NONE)) begin
      err_new = err_info_i;
    end else begin
      err_new_valid = 1'b0;
    end
  end

  // Every error of the cycle sets its flag
  always_comb begin
    err_flags_set = '0;
    if (apb_error) begin
      err_flags_set[apb_code] = 1'b1;
    end
    if (missed_trig_i) begin
      err_flags_set[ERR_MISSED_TRIGGER] = 1'b1;
    end
    if (err_valid_i) begin
      err_flags_set[err_info_i.code] = 1'b1;
    end
    err_flags_set[ERR_NONE] = 1'b0;
  end

  always_comb begin
    err_info_d  = err_info_q;
    err_flags_d = err_flags_q;
    if (reg_write[IDX_ERR_INFO]) begin
      err_info_d = '0;
    end
    if (err_new_valid && (err_info_d.code == ERR_NONE)) begin
      err_info_d = err_new;
    end
    if (reg_write[IDX_ERR_FLAGS]) begin
      err_flags_d = err_flags_q & ~ERR_CODES'(pwdata_i & write_bits);
    end
    err_flags_d = err_flags_d | err_flags_set;
  end

  // Missed triggers, saturating
  always_comb begin
    missed_d = reg_write[IDX_MISSED_TRIG] ? '0 : missed_q;
    if (missed_trig_i && (missed_d != '1)) begin
      missed_d = missed_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_info_q  <= '0;
      err_flags_q <= '0;
      missed_q    <= '0;
      jobs_done_q <= '0;
    end else begin
      err_info_q  <= err_info_d;
      err_flags_q <= err_flags_d;
      missed_q    <= missed_d;
      if (job_done_i) begin
        jobs_done_q <= jobs_done_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  always_comb begin
    status_value                  = '0;
    status_value.busy             = seq_busy_i;
    status_value.wait_trig        = seq_wait_trig_i;
    status_value.queue_level      = queue_level_i;
    status_value.queue_full       = queue_full_i;
    status_value.cal_collecting   = cal_status_i.collecting;
    status_value.cal_paused       = cal_status_i.paused;
    status_value.cal_pass         = cal_status_i.pass;
    status_value.cal_swap_pending = cal_status_i.swap_pending;
    status_value.cal_table_valid  = cal_status_i.table_valid;
  end

  always_comb begin
    err_info_value          = '0;
    err_info_value.code     = err_info_q.code;
    err_info_value.edge_idx = err_info_q.edge_idx;
    err_info_value.tag      = err_info_q.tag;
    err_info_value.rep      = err_info_q.rep;
  end

  always_comb begin
    read_value                  = '0;
    read_value[IDX_ID]          = ID_VALUE;
    read_value[IDX_CTRL]        = APB_DATA_W'(ctrl_q);
    read_value[IDX_STATUS]      = status_value;
    read_value[IDX_IRQ_EN]      = APB_DATA_W'(irq_en_q);
    read_value[IDX_IRQ_STATUS]  = APB_DATA_W'(irq_status_q);
    read_value[IDX_ERR_INFO]    = err_info_value;
    read_value[IDX_ERR_FLAGS]   = APB_DATA_W'(err_flags_q);
    read_value[IDX_MISSED_TRIG] = APB_DATA_W'(missed_q);
    read_value[IDX_PERIOD_FS]   = period_fs_q;
    read_value[IDX_TAP_NOMINAL] = APB_DATA_W'(tap_nominal_q);
    read_value[IDX_CAL_HITS]    = APB_DATA_W'(cal_hits_i);
    read_value[IDX_JOBS_DONE]   = jobs_done_q;
    read_value[IDX_JOB_CTRL]    = job_ctrl_value;
    read_value[IDX_JOB_START]   = job_start_value;
    read_value[IDX_JOB_STOP]    = job_stop_value;
    read_value[IDX_JOB_REPS]    = job_reps_q;
    read_value[IDX_JOB_TIMEOUT] = job_timeout_q;
  end

  // One-hot AND-OR from the registered decode
  always_comb begin
    read_data = '0;
    for (int idx = 0; idx < NUM_REGS; idx++) begin
      read_data = read_data | (read_value[idx] & {APB_DATA_W{sel_q[idx]}});
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // APB protocol
  `TMU_ASSERT(a_penable_needs_psel, penable_i |-> psel_i, clk_i, rst_ni)
  `TMU_ASSERT(a_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `TMU_ASSERT(a_access_after_setup, psel_i && penable_i |-> $past(psel_i), clk_i, rst_ni)
  `TMU_ASSERT(a_setup_hold, psel_i && !penable_i |=> $stable(paddr_i) && $stable(pwrite_i), clk_i,
              rst_ni)
  `TMU_ASSERT(a_wait_hold, psel_i && penable_i && !pready_o |=> psel_i && penable_i, clk_i, rst_ni)
  `TMU_ASSERT(a_wait_hold_addr, psel_i && penable_i && !pready_o |=> $stable({pwrite_i, paddr_i}),
              clk_i, rst_ni)
  `TMU_ASSERT(a_wait_hold_data, psel_i && penable_i && !pready_o |=> $stable({pstrb_i, pwdata_i}),
              clk_i, rst_ni)
  `TMU_ASSERT(a_pready_low_in_reset, !rst_ni |-> !pready_o, clk_i, 1'b1)
  `TMU_ASSERT(a_slverr_in_access, pslverr_o |-> psel_i && penable_i && pready_o, clk_i, rst_ni)

  // Queue and record invariants
  `TMU_ASSERT(a_push_not_full, push_valid_o |-> !queue_full_i, clk_i, rst_ni)
  `TMU_ASSERT(a_irq_matches, irq_o == |(irq_status_q & irq_en_q), clk_i, rst_ni)
  `TMU_ASSERT(a_err_code_known, err_info_q.code <= tmu_err_e'(ERR_LAST), clk_i, rst_ni)
  `TMU_ASSERT(a_err_flags_known,
              err_flags_q[ERR_CODES-1:ERR_LAST+1] == '0 && !err_flags_q[ERR_NONE], clk_i, rst_ni)
  `TMU_ASSERT(a_err_input_code, err_valid_i |-> err_info_i.code != ERR_NONE, clk_i, rst_ni)

  `TMU_COVER(c_push_refused_full, push_refused && queue_full_i, clk_i, rst_ni)
  `TMU_COVER(c_irq_clear_and_set, reg_write[IDX_IRQ_STATUS] && (irq_event != '0), clk_i, rst_ni)
  `TMU_COVER(c_err_clear_and_new, reg_write[IDX_ERR_INFO] && err_new_valid, clk_i, rst_ni)

  `TMU_COVER(c_apb_bad_desc, apb_error && (apb_code == ERR_BAD_DESC), clk_i, rst_ni)
  `TMU_COVER(c_apb_bad_addr, apb_error && (apb_code == ERR_BAD_ADDR), clk_i, rst_ni)
  `TMU_COVER(c_missed_idle, missed_trig_i && !seq_busy_i, clk_i, rst_ni)
  `TMU_COVER(c_missed_busy, missed_trig_i && seq_busy_i, clk_i, rst_ni)

endmodule
