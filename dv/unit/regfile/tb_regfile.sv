// ============================================================================
// tb_regfile.sv : register file and job queue unit testbench
// ============================================================================

module tb_regfile;
  import tmu_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned RANDOM_TRANSFERS = 8000;
  localparam int unsigned MAX_FAIL_LINES = 30;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned NUM_EVENTS = 6;

  // Event vector bits
  localparam int unsigned EV_JOB_DONE = 0;
  localparam int unsigned EV_JOB_ERR = 1;
  localparam int unsigned EV_MEAS_ERR = 2;
  localparam int unsigned EV_MISSED = 3;
  localparam int unsigned EV_CAL_DONE = 4;
  localparam int unsigned EV_ERR = 5;

  // Register map as written in the specification
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_CMD = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_EN = 12'h010;
  localparam logic [11:0] A_IRQ_STATUS = 12'h014;
  localparam logic [11:0] A_ERR_INFO = 12'h018;
  localparam logic [11:0] A_ERR_FLAGS = 12'h01C;
  localparam logic [11:0] A_MISSED_TRIG = 12'h020;
  localparam logic [11:0] A_PERIOD_FS = 12'h024;
  localparam logic [11:0] A_TAP_NOMINAL = 12'h028;
  localparam logic [11:0] A_CAL_HITS = 12'h02C;
  localparam logic [11:0] A_JOBS_DONE = 12'h030;
  localparam logic [11:0] A_JOB_CTRL = 12'h040;
  localparam logic [11:0] A_JOB_START = 12'h044;
  localparam logic [11:0] A_JOB_STOP = 12'h048;
  localparam logic [11:0] A_JOB_REPS = 12'h04C;
  localparam logic [11:0] A_JOB_TIMEOUT = 12'h050;

  localparam logic [11:0] ALL_ADDRS[18] = '{
      A_ID,
      A_CTRL,
      A_CMD,
      A_STATUS,
      A_IRQ_EN,
      A_IRQ_STATUS,
      A_ERR_INFO,
      A_ERR_FLAGS,
      A_MISSED_TRIG,
      A_PERIOD_FS,
      A_TAP_NOMINAL,
      A_CAL_HITS,
      A_JOBS_DONE,
      A_JOB_CTRL,
      A_JOB_START,
      A_JOB_STOP,
      A_JOB_REPS,
      A_JOB_TIMEOUT
  };

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                   clk;
  logic                   rst_async_n;
  logic                   rst_n;
  logic                   rst_sync_n;
  logic                   power_up;

  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic            [11:0] paddr;
  logic            [31:0] pwdata;
  logic            [ 3:0] pstrb;
  logic            [ 2:0] pprot;
  logic                   pready_o;
  logic            [31:0] prdata_o;
  logic                   pslverr_o;

  logic                   push_valid;
  tmu_job_t               push_job;
  logic                   queue_full;
  logic            [ 3:0] queue_level;
  logic                   head_valid;
  tmu_job_t               head_job;
  logic                   pop;
  logic                   abort_o;
  logic                   flush_o;
  logic                   cal_start_o;
  logic                   cal_stop_o;
  logic                   cal_swap_o;
  logic                   cal_continuous_o;
  logic                   cal_report_o;
  logic            [31:0] period_fs_o;
  logic            [17:0] tap_nominal_o;
  logic                   irq_o;

  logic                   seq_busy;
  logic                   seq_wait_trig;
  logic                   missed_trig;
  tmu_cal_status_t        cal_status;
  logic            [23:0] cal_hits;
  logic                   cal_done;
  logic                   err_valid;
  tmu_err_info_t          err_info_in;
  logic                   meas_err;
  logic                   job_done;
  logic                   job_err;

  initial clk = 1'b0;
  initial power_up = 1'b1;
  always #5 clk = ~clk;

  tmu_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_async_n),
      .rst_no(rst_sync_n)
  );

  // With random initial state the synchronized reset can start low and never
  // fall, which leaves the asynchronous clears untriggered. Holding it high
  // until the first reset gives every flop a real falling edge.
  assign rst_n = rst_sync_n || power_up;

  tmu_regfile u_regfile (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .push_valid_o    (push_valid),
      .push_job_o      (push_job),
      .queue_full_i    (queue_full),
      .queue_level_i   (queue_level),
      .abort_o         (abort_o),
      .flush_o         (flush_o),
      .cal_start_o     (cal_start_o),
      .cal_stop_o      (cal_stop_o),
      .cal_swap_o      (cal_swap_o),
      .cal_continuous_o(cal_continuous_o),
      .cal_report_o    (cal_report_o),
      .period_fs_o     (period_fs_o),
      .tap_nominal_o   (tap_nominal_o),
      .seq_busy_i      (seq_busy),
      .seq_wait_trig_i (seq_wait_trig),
      .missed_trig_i   (missed_trig),
      .cal_status_i    (cal_status),
      .cal_hits_i      (cal_hits),
      .cal_done_i      (cal_done),
      .err_valid_i     (err_valid),
      .err_info_i      (err_info_in),
      .meas_err_i      (meas_err),
      .job_done_i      (job_done),
      .job_err_i       (job_err),
      .irq_o           (irq_o)
  );

  tmu_job_queue u_job_queue (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_job_i  (push_job),
      .full_o      (queue_full),
      .level_o     (queue_level),
      .head_valid_o(head_valid),
      .head_job_o  (head_job),
      .pop_i       (pop),
      .flush_i     (flush_o)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int unsigned fail_count;
  int unsigned check_count;
  int unsigned transfer_count;
  int unsigned refused_full_count;
  int unsigned refused_full_pop_count;
  int unsigned refused_desc_count;
  int unsigned bad_addr_count;
  int unsigned irq_race_count;
  int unsigned err_race_count;
  int unsigned flush_push_count;
  int unsigned reset_mid_count;
  int unsigned wait_state_count;
  int unsigned priority_count;

  function automatic void fail(input string message);
    fail_count++;
    if (fail_count <= MAX_FAIL_LINES) begin
      $display("FAIL: %s (time %0t)", message, $time);
    end
  endfunction

  function automatic void expect_equal(input string what, input logic [127:0] actual,
                                       input logic [127:0] expected);
    check_count++;
    if (actual !== expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endfunction

  // ==========================================================================
  // Reference model, written from the register specification
  // ==========================================================================
  logic     [31:0] model_ctrl;
  logic     [31:0] model_irq_en;
  logic     [31:0] model_irq_status;
  logic     [31:0] model_err_info;
  logic     [31:0] model_err_flags;
  logic     [31:0] model_missed;
  logic     [31:0] model_period;
  logic     [31:0] model_tap;
  logic     [31:0] model_jobs_done;
  logic     [31:0] model_job_ctrl;
  logic     [31:0] model_job_start;
  logic     [31:0] model_job_stop;
  logic     [31:0] model_job_reps;
  logic     [31:0] model_job_timeout;
  logic            model_pready;
  logic     [ 5:0] model_pulse;
  tmu_job_t        model_push_job;
  tmu_job_t        model_queue       [$];

  function automatic logic [31:0] lanes(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe, input logic [31:0] writable);
    logic [31:0] bits;
    bits = lanes(strobe) & writable;
    return (old_value & ~bits) | (data & bits);
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    foreach (ALL_ADDRS[i]) begin
      if (ALL_ADDRS[i] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic tmu_job_t model_job();
    tmu_job_t job;
    job                  = '0;
    job.mode             = tmu_mode_e'(model_job_ctrl[2:0]);
    job.trig_wait        = model_job_ctrl[4];
    job.report           = model_job_ctrl[5];
    job.hist_shift       = model_job_ctrl[13:8];
    job.tag              = model_job_ctrl[23:16];
    job.start.pin        = model_job_start[2:0];
    job.start.comparator = model_job_start[3];
    job.start.falling    = model_job_start[4];
    job.start.ordinal    = model_job_start[11:8];
    job.stop.pin         = model_job_stop[2:0];
    job.stop.comparator  = model_job_stop[3];
    job.stop.falling     = model_job_stop[4];
    job.stop.ordinal     = model_job_stop[11:8];
    job.reps             = model_job_reps[15:0];
    job.lead             = model_job_reps[31:16];
    job.timeout          = model_job_timeout;
    return job;
  endfunction

  function automatic bit model_desc_valid();
    int mode;
    mode = int'(model_job_ctrl[2:0]);
    if (mode == 7) return 1'b0;
    if (model_job_reps[15:0] == 0) return 1'b0;
    if (model_job_timeout == 0) return 1'b0;
    if (model_job_ctrl[13:8] > 47) return 1'b0;
    if (model_job_start[11:8] == 0) return 1'b0;
    if ((mode <= 4) && (model_job_stop[11:8] == 0)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] addr);
    logic [31:0] status;
    status = '0;
    status[0] = seq_busy;
    status[1] = seq_wait_trig;
    status[5:2] = 4'(model_queue.size());
    status[6] = (model_queue.size() == DEPTH);
    status[7] = cal_status.collecting;
    status[8] = cal_status.paused;
    status[9] = cal_status.pass;
    status[10] = cal_status.swap_pending;
    status[11] = cal_status.table_valid;
    case (addr)
      A_ID:          return 32'h544D_5501;
      A_CTRL:        return model_ctrl;
      A_CMD:         return 32'h0;
      A_STATUS:      return status;
      A_IRQ_EN:      return model_irq_en;
      A_IRQ_STATUS:  return model_irq_status;
      A_ERR_INFO:    return model_err_info;
      A_ERR_FLAGS:   return model_err_flags;
      A_MISSED_TRIG: return model_missed;
      A_PERIOD_FS:   return model_period;
      A_TAP_NOMINAL: return model_tap;
      A_CAL_HITS:    return {8'h0, cal_hits};
      A_JOBS_DONE:   return model_jobs_done;
      A_JOB_CTRL:    return model_job_ctrl;
      A_JOB_START:   return model_job_start;
      A_JOB_STOP:    return model_job_stop;
      A_JOB_REPS:    return model_job_reps;
      A_JOB_TIMEOUT: return model_job_timeout;
      default:       return 32'h0;
    endcase
  endfunction

  function automatic void model_reset();
    model_ctrl        = 32'h0;
    model_irq_en      = 32'h0;
    model_irq_status  = 32'h0;
    model_err_info    = 32'h0;
    model_err_flags   = 32'h0;
    model_missed      = 32'h0;
    model_period      = 32'd2_777_778;
    model_tap         = 32'd66_437;
    model_jobs_done   = 32'h0;
    model_job_ctrl    = 32'h0;
    model_job_start   = 32'h0;
    model_job_stop    = 32'h0;
    model_job_reps    = 32'h0;
    model_job_timeout = 32'h0;
    model_pready      = 1'b0;
    model_pulse       = '0;
    model_push_job    = '0;
    model_queue.delete();
  endfunction

  // Outputs of the cycle that ends at this edge
  function automatic void model_check();
    bit          transfer;
    bit          error;
    logic [ 5:0] bits;
    logic [31:0] pulses;

    expect_equal("PREADY", pready_o, model_pready);
    transfer = psel && penable && model_pready;
    if (transfer) begin
      error = !is_mapped(paddr);
      if (!error && pwrite && (paddr == A_CMD)) begin
        bits = pstrb[0] ? pwdata[5:0] : 6'h0;
        if (bits[0] && ((model_queue.size() == DEPTH) || !model_desc_valid())) begin
          error = 1'b1;
        end
      end
      expect_equal($sformatf("PSLVERR at 0x%03h", paddr), pslverr_o, error);
      if (!pwrite && !error) begin
        expect_equal($sformatf("PRDATA at 0x%03h", paddr), prdata_o, model_read(paddr));
      end
    end else begin
      expect_equal("PSLVERR outside access", pslverr_o, 1'b0);
    end

    pulses = {abort_o, flush_o, cal_start_o, cal_stop_o, cal_swap_o, push_valid};
    expect_equal("command pulses {abort, flush, cal_start, cal_stop, cal_swap, push}", pulses, {
                 model_pulse[1],
                 model_pulse[2],
                 model_pulse[3],
                 model_pulse[4],
                 model_pulse[5],
                 model_pulse[0]
                 });
    if (model_pulse[0]) begin
      expect_equal("pushed descriptor", push_job, model_push_job);
    end
    expect_equal("cal_continuous_o", cal_continuous_o, model_ctrl[0]);
    expect_equal("cal_report_o", cal_report_o, model_ctrl[1]);
    expect_equal("period_fs_o", period_fs_o, model_period);
    expect_equal("tap_nominal_o", tap_nominal_o, model_tap);
    expect_equal("irq_o", irq_o, |(model_irq_status & model_irq_en));

    expect_equal("queue level", queue_level, model_queue.size());
    expect_equal("queue full", queue_full, model_queue.size() == DEPTH);
    expect_equal("head valid", head_valid, model_queue.size() != 0);
    if (model_queue.size() != 0) begin
      expect_equal("head descriptor", head_job, model_queue[0]);
    end
  endfunction

  // State update from the inputs of the cycle that ends at this edge
  function automatic void model_step();
    bit              transfer;
    bit              apb_error;
    int              apb_code;
    logic     [ 7:0] apb_tag;
    logic     [ 5:0] bits;
    logic     [ 5:0] next_pulse;
    tmu_job_t        next_job;
    logic     [31:0] irq_clear;
    logic     [31:0] flags_clear;
    bit              info_clear;
    bit              missed_clear;
    logic     [31:0] events;
    logic     [31:0] candidate;
    bit              candidate_valid;

    transfer     = psel && penable && model_pready;
    apb_error    = 1'b0;
    apb_code     = 0;
    apb_tag      = 8'h0;
    next_pulse   = '0;
    next_job     = '0;
    irq_clear    = '0;
    flags_clear  = '0;
    info_clear   = 1'b0;
    missed_clear = 1'b0;

    // APB access
    if (transfer) begin
      transfer_count++;
      if (!is_mapped(paddr)) begin
        apb_error = 1'b1;
        apb_code  = 9;
        bad_addr_count++;
      end else if (pwrite) begin
        case (paddr)
          A_CTRL: model_ctrl = merge(model_ctrl, pwdata, pstrb, 32'h3);
          A_IRQ_EN: model_irq_en = merge(model_irq_en, pwdata, pstrb, 32'h3F);
          A_PERIOD_FS: model_period = merge(model_period, pwdata, pstrb, 32'hFFFF_FFFF);
          A_TAP_NOMINAL: model_tap = merge(model_tap, pwdata, pstrb, 32'h0003_FFFF);
          A_JOB_CTRL: model_job_ctrl = merge(model_job_ctrl, pwdata, pstrb, 32'h00FF_3F37);
          A_JOB_START: model_job_start = merge(model_job_start, pwdata, pstrb, 32'h0000_0F1F);
          A_JOB_STOP: model_job_stop = merge(model_job_stop, pwdata, pstrb, 32'h0000_0F1F);
          A_JOB_REPS: model_job_reps = merge(model_job_reps, pwdata, pstrb, 32'hFFFF_FFFF);
          A_JOB_TIMEOUT: model_job_timeout = merge(model_job_timeout, pwdata, pstrb, 32'hFFFF_FFFF);
          A_IRQ_STATUS: irq_clear = pwdata & lanes(pstrb) & 32'h3F;
          A_ERR_FLAGS: flags_clear = pwdata & lanes(pstrb) & 32'hFFE;
          A_ERR_INFO: info_clear = 1'b1;
          A_MISSED_TRIG: missed_clear = 1'b1;
          A_CMD: begin
            bits = pstrb[0] ? pwdata[5:0] : 6'h0;
            if (bits[0] && (model_queue.size() == DEPTH)) begin
              apb_error = 1'b1;
              apb_code  = 7;
              apb_tag   = model_job_ctrl[23:16];
              refused_full_count++;
              if (pop) refused_full_pop_count++;
            end else if (bits[0] && !model_desc_valid()) begin
              apb_error = 1'b1;
              apb_code  = 8;
              apb_tag   = model_job_ctrl[23:16];
              refused_desc_count++;
            end else begin
              next_pulse = bits;
              next_job   = model_job();
              if (bits[0] && bits[2]) flush_push_count++;
            end
          end
          default: ;
        endcase
      end
    end

    // Events of this cycle
    events    = '0;
    events[0] = job_done;
    events[1] = job_err;
    events[2] = meas_err;
    events[3] = apb_error;
    events[4] = missed_trig;
    events[5] = cal_done;
    if ((irq_clear & events) != 0) irq_race_count++;
    model_irq_status = (model_irq_status & ~irq_clear) | events;

    // First error since cleared
    candidate_valid  = 1'b1;
    if (apb_error) begin
      candidate = {16'h0, apb_tag, 4'h0, 4'(apb_code)};
      if (missed_trig || err_valid) priority_count++;
    end else if (missed_trig) begin
      candidate = 32'd10;
      if (err_valid) priority_count++;
    end else if (err_valid) begin
      candidate = {
        err_info_in.rep, err_info_in.tag, 2'b00, err_info_in.edge_idx, 4'(err_info_in.code)
      };
    end else begin
      candidate       = '0;
      candidate_valid = 1'b0;
    end
    if (info_clear) begin
      model_err_info = '0;
      if (candidate_valid) err_race_count++;
    end
    if (candidate_valid && (model_err_info[3:0] == 0)) model_err_info = candidate;

    // Flags of every error of this cycle
    model_err_flags = model_err_flags & ~flags_clear;
    if (apb_error) model_err_flags[apb_code] = 1'b1;
    if (missed_trig) model_err_flags[10] = 1'b1;
    if (err_valid) model_err_flags[int'(err_info_in.code)] = 1'b1;

    // Counters
    if (missed_clear) model_missed = '0;
    if (missed_trig && (model_missed != 32'hFFFF)) model_missed++;
    if (job_done) model_jobs_done++;

    // Queue, with the pulses of this cycle
    if (model_pulse[2]) begin
      model_queue.delete();
    end else if (pop) begin
      if (model_queue.size() == 0) fail("testbench popped an empty queue");
      else void'(model_queue.pop_front());
    end
    if (model_pulse[0]) model_queue.push_back(model_push_job);

    model_pulse    = next_pulse;
    model_push_job = next_job;
    model_pready   = 1'b1;
  endfunction

  always @(posedge clk) begin : monitor
    if (!rst_n) begin
      if (pready_o !== 1'b0) fail("PREADY high in reset");
      model_reset();
    end else begin
      model_check();
      model_step();
    end
  end

  // Flops hold random values until the first reset is applied
  bit reset_applied = 1'b0;

  always @(negedge clk) begin : reset_watch
    if (reset_applied && !rst_n) begin
      expect_equal("PREADY in reset", pready_o, 1'b0);
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  bit                           random_events;
  bit                           random_status;
  bit                           random_pops;
  bit                           hold_missed;
  int unsigned                  event_rate;
  int unsigned                  pop_rate;
  logic        [NUM_EVENTS-1:0] access_events;
  bit                           access_pop;
  bit                           in_reset_mid;

  // Side inputs change in the middle of the cycle, after the APB driver
  always @(negedge clk) begin : drive_side
    logic        [NUM_EVENTS-1:0] draw;
    int unsigned                  code_pick;
    #1;
    draw = '0;
    if (random_events) begin
      for (int i = 0; i < NUM_EVENTS; i++) begin
        draw[i] = ($urandom_range(99) < event_rate);
      end
    end
    draw        = draw | access_events;
    job_done    = draw[EV_JOB_DONE];
    job_err     = draw[EV_JOB_ERR];
    meas_err    = draw[EV_MEAS_ERR];
    missed_trig = draw[EV_MISSED] || hold_missed;
    cal_done    = draw[EV_CAL_DONE];
    err_valid   = draw[EV_ERR];
    err_info_in = '0;
    if (err_valid) begin
      code_pick = $urandom_range(6);
      case (code_pick)
        0:       err_info_in.code = ERR_MISSING_TRIGGER;
        1:       err_info_in.code = ERR_MISSING_EDGE;
        2:       err_info_in.code = ERR_RANGE;
        3:       err_info_in.code = ERR_GUARD;
        4:       err_info_in.code = ERR_CODE;
        5:       err_info_in.code = ERR_COARSE;
        default: err_info_in.code = ERR_ABORTED;
      endcase
      err_info_in.edge_idx = 2'($urandom_range(2));
      err_info_in.tag      = 8'($urandom);
      err_info_in.rep      = 16'($urandom);
    end
    if (random_status) begin
      seq_busy      = 1'($urandom);
      seq_wait_trig = 1'($urandom);
      cal_status    = 5'($urandom);
      cal_hits      = 24'($urandom);
    end
    pop = 1'b0;
    if (rst_n && (model_queue.size() != 0)) begin
      pop = access_pop || (random_pops && ($urandom_range(99) < pop_rate));
    end
  end

  // One APB transfer, started at a falling edge and ended at the next falling
  // edge after the access phase completes
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe, input logic [NUM_EVENTS-1:0] events,
                              input bit pop_in_access, output logic [31:0] read_data,
                              output logic error);
    int unsigned access_cycles;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'($urandom);
    pstrb   = write ? strobe : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable       = 1'b1;
    access_events = events;
    access_pop    = pop_in_access;
    access_cycles = 0;
    forever begin
      @(posedge clk);
      access_cycles++;
      if (pready_o === 1'b1) break;
    end
    if (access_cycles > 1) wait_state_count++;
    read_data     = prdata_o;
    error         = pslverr_o;
    access_events = '0;
    access_pop    = 1'b0;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    logic        error;
    apb_transfer(1'b1, addr, data, strobe, '0, 1'b0, unused, error);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, '0, 1'b0, data, error);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    apb_read(addr, data);
    expect_equal($sformatf("directed read 0x%03h", addr), data & mask, expected & mask);
  endtask

  task automatic expect_write_error(input logic [11:0] addr, input logic [31:0] data,
                                    input bit expected);
    logic [31:0] unused;
    logic        error;
    apb_transfer(1'b1, addr, data, 4'hF, '0, 1'b0, unused, error);
    expect_equal($sformatf("directed PSLVERR at 0x%03h", addr), error, expected);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic stage_job(input logic [2:0] mode, input logic [7:0] tag,
                           input logic [3:0] start_ordinal, input logic [3:0] stop_ordinal,
                           input logic [15:0] reps, input logic [31:0] timeout,
                           input logic [5:0] hist_shift);
    apb_write(A_JOB_CTRL, {8'h0, tag, 2'b00, hist_shift, 2'b00, 1'b1, 1'b0, 1'b0, mode});
    apb_write(A_JOB_START, {20'h0, start_ordinal, 3'b000, 5'($urandom)});
    apb_write(A_JOB_STOP, {20'h0, stop_ordinal, 3'b000, 5'($urandom)});
    apb_write(A_JOB_REPS, {16'($urandom), reps});
    apb_write(A_JOB_TIMEOUT, timeout);
  endtask

  task automatic stage_valid_job();
    logic [ 2:0] mode;
    logic [ 3:0] start_ordinal;
    logic [ 3:0] stop_ordinal;
    logic [15:0] reps;
    logic [31:0] timeout;
    logic [ 5:0] hist_shift;
    mode          = 3'($urandom_range(6));
    start_ordinal = 4'($urandom_range(15, 1));
    stop_ordinal  = 4'($urandom_range(15, 1));
    reps          = 16'($urandom_range(65535, 1));
    timeout       = $urandom_range(1000, 1);
    hist_shift    = 6'($urandom_range(47));
    stage_job(mode, 8'($urandom), start_ordinal, stop_ordinal, reps, timeout, hist_shift);
  endtask

  // Reset asserted asynchronously, away from the clock edges
  task automatic pulse_reset(input int unsigned cycles);
    #3.3;
    rst_async_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #2.7;
    rst_async_n = 1'b1;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  logic [31:0] data;
  logic        error;

  initial begin : watchdog
    #50ms;
    $fatal(1, "FAIL: watchdog expired");
  end

  initial begin : tests
    void'($urandom(32'd20261));
    rst_async_n   = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    random_events = 1'b0;
    random_status = 1'b0;
    random_pops   = 1'b0;
    hold_missed   = 1'b0;
    event_rate    = 0;
    pop_rate      = 0;
    access_events = '0;
    access_pop    = 1'b0;
    in_reset_mid  = 1'b0;
    seq_busy      = 1'b0;
    seq_wait_trig = 1'b0;
    cal_status    = '0;
    cal_hits      = '0;
    model_reset();
    #1;
    rst_async_n   = 1'b0;
    power_up      = 1'b0;
    reset_applied = 1'b1;

    // ------------------------------------------------------------------------
    // Transfer held across the reset release
    // ------------------------------------------------------------------------
    idle(3);
    fork
      apb_write(A_CTRL, 32'h3);
      begin
        idle(4);
        #2.1;
        rst_async_n = 1'b1;
      end
    join
    expect_read(A_CTRL, 32'h3);
    $display("INFO: transfer across reset release done");

    // ------------------------------------------------------------------------
    // Access in the first cycle after reset
    // ------------------------------------------------------------------------
    pulse_reset(3);
    @(posedge rst_n);
    @(negedge clk);
    expect_read(A_CTRL, 32'h0);
    expect_read(A_PERIOD_FS, 32'd2_777_778);

    // Setup phase in the last reset cycle, access phase in the first after it
    pulse_reset(3);
    @(negedge clk);
    @(negedge clk);
    expect_equal("synchronized reset before the setup phase", rst_n, 1'b0);
    apb_write(A_IRQ_EN, 32'h2A);
    expect_read(A_IRQ_EN, 32'h2A);
    $display("INFO: first-cycle accesses done");

    // ------------------------------------------------------------------------
    // Reset values of every register
    // ------------------------------------------------------------------------
    pulse_reset(2);
    @(posedge rst_n);
    @(negedge clk);
    expect_read(A_ID, 32'h544D_5501);
    expect_read(A_CTRL, 32'h0);
    expect_read(A_CMD, 32'h0);
    expect_read(A_STATUS, 32'h0);
    expect_read(A_IRQ_EN, 32'h0);
    expect_read(A_IRQ_STATUS, 32'h0);
    expect_read(A_ERR_INFO, 32'h0);
    expect_read(A_ERR_FLAGS, 32'h0);
    expect_read(A_MISSED_TRIG, 32'h0);
    expect_read(A_PERIOD_FS, 32'd2_777_778);
    expect_read(A_TAP_NOMINAL, 32'd66_437);
    expect_read(A_CAL_HITS, 32'h0);
    expect_read(A_JOBS_DONE, 32'h0);
    expect_read(A_JOB_CTRL, 32'h0);
    expect_read(A_JOB_START, 32'h0);
    expect_read(A_JOB_STOP, 32'h0);
    expect_read(A_JOB_REPS, 32'h0);
    expect_read(A_JOB_TIMEOUT, 32'h0);
    $display("INFO: reset values done");

    // ------------------------------------------------------------------------
    // Access types: ones, zeros and random data on every register
    // ------------------------------------------------------------------------
    foreach (ALL_ADDRS[i]) begin
      apb_write(ALL_ADDRS[i], 32'hFFFF_FFFF);
      apb_read(ALL_ADDRS[i], data);
      apb_write(ALL_ADDRS[i], 32'h0);
      apb_read(ALL_ADDRS[i], data);
      apb_write(ALL_ADDRS[i], $urandom);
      apb_read(ALL_ADDRS[i], data);
    end

    // Read-only registers ignore writes without error
    seq_busy   = 1'b1;
    cal_hits   = 24'hABCDEF;
    cal_status = 5'b10101;
    expect_write_error(A_ID, 32'h0, 1'b0);
    expect_write_error(A_STATUS, 32'hFFFF_FFFF, 1'b0);
    expect_write_error(A_CAL_HITS, 32'h0, 1'b0);
    expect_write_error(A_JOBS_DONE, 32'h1234, 1'b0);
    expect_read(A_ID, 32'h544D_5501);
    expect_read(A_CAL_HITS, 32'h00AB_CDEF);
    expect_read(A_STATUS, 32'h0000_0A81);
    seq_busy   = 1'b0;
    cal_status = '0;
    $display("INFO: access types done");

    // ------------------------------------------------------------------------
    // Byte strobes
    // ------------------------------------------------------------------------
    for (int strobe = 0; strobe < 16; strobe++) begin
      foreach (ALL_ADDRS[i]) begin
        if (ALL_ADDRS[i] != A_CMD) begin
          apb_write(ALL_ADDRS[i], $urandom, 4'(strobe));
          apb_read(ALL_ADDRS[i], data);
        end
      end
    end
    apb_write(A_JOB_CTRL, 32'h0011_0000);
    expect_read(A_JOB_CTRL, 32'h0011_0000);
    apb_write(A_JOB_CTRL, 32'hFFFF_FFFF, 4'b0100);
    expect_read(A_JOB_CTRL, 32'h00FF_0000);
    $display("INFO: strobes done");

    // ------------------------------------------------------------------------
    // Bad and misaligned addresses
    // ------------------------------------------------------------------------
    apb_write(A_IRQ_STATUS, 32'hFFFF_FFFF);
    apb_write(A_ERR_INFO, 32'h0);
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (!is_mapped(12'(addr))) begin
        apb_transfer(1'b1, 12'(addr), $urandom, 4'hF, '0, 1'b0, data, error);
        expect_equal("bad address write PSLVERR", error, 1'b1);
        apb_transfer(1'b0, 12'(addr), 32'h0, 4'h0, '0, 1'b0, data, error);
        expect_equal("bad address read PSLVERR", error, 1'b1);
      end
    end
    foreach (ALL_ADDRS[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        apb_transfer(1'b1, ALL_ADDRS[i] + 12'(offset), $urandom, 4'hF, '0, 1'b0, data, error);
        expect_equal("misaligned write PSLVERR", error, 1'b1);
        apb_transfer(1'b0, ALL_ADDRS[i] + 12'(offset), 32'h0, 4'h0, '0, 1'b0, data, error);
        expect_equal("misaligned read PSLVERR", error, 1'b1);
      end
    end
    expect_read(A_ERR_INFO, 32'h9, 32'hF);
    expect_read(A_ERR_FLAGS, 32'h200, 32'h200);
    expect_read(A_IRQ_STATUS, 32'h8, 32'h8);
    $display("INFO: bad addresses done");

    // ------------------------------------------------------------------------
    // Push until full, refused ninth push, pop, flush
    // ------------------------------------------------------------------------
    pulse_reset(2);
    @(posedge rst_n);
    @(negedge clk);
    for (int n = 0; n < DEPTH; n++) begin
      stage_valid_job();
      expect_write_error(A_CMD, 32'h1, 1'b0);
    end
    expect_read(A_STATUS, 32'h60, 32'h7C);
    stage_job(3'd1, 8'h5A, 4'd1, 4'd1, 16'd3, 32'd100, 6'd0);
    expect_write_error(A_CMD, 32'h1, 1'b1);
    expect_read(A_ERR_INFO, 32'h0000_5A07);
    expect_read(A_ERR_FLAGS, 32'h80);
    expect_read(A_STATUS, 32'h60, 32'h7C);

    // Refused while a job leaves in the access cycle, with FLUSH also set
    apb_transfer(1'b1, A_CMD, 32'h5, 4'hF, '0, 1'b1, data, error);
    expect_equal("push refused while a job leaves", error, 1'b1);
    expect_read(A_STATUS, 32'h1C, 32'h7C);
    stage_valid_job();
    expect_write_error(A_CMD, 32'h1, 1'b0);
    expect_read(A_STATUS, 32'h60, 32'h7C);

    // Pops drain the queue
    random_pops = 1'b1;
    pop_rate    = 50;
    idle(40);
    random_pops = 1'b0;
    expect_read(A_STATUS, 32'h0, 32'h7C);

    // Flush alone, flush with push, abort with flush
    for (int n = 0; n < 5; n++) begin
      stage_valid_job();
      expect_write_error(A_CMD, 32'h1, 1'b0);
    end
    apb_write(A_CMD, 32'h4);
    expect_read(A_STATUS, 32'h0, 32'h7C);
    for (int n = 0; n < 3; n++) begin
      stage_valid_job();
      expect_write_error(A_CMD, 32'h1, 1'b0);
    end
    stage_valid_job();
    expect_write_error(A_CMD, 32'h5, 1'b0);
    expect_read(A_STATUS, 32'h4, 32'h7C);
    apb_write(A_CMD, 32'h6);
    expect_read(A_STATUS, 32'h0, 32'h7C);
    apb_write(A_CMD, 32'h38);
    apb_write(A_CMD, 32'h3F, 4'h0);
    $display("INFO: queue push, full, pop and flush done");

    // ------------------------------------------------------------------------
    // Invalid descriptors
    // ------------------------------------------------------------------------
    apb_write(A_ERR_INFO, 32'h0);
    stage_job(3'd7, 8'h11, 4'd1, 4'd1, 16'd1, 32'd1, 6'd0);
    expect_write_error(A_CMD, 32'h1, 1'b1);
    expect_read(A_ERR_INFO, 32'h0000_1108);
    stage_job(3'd0, 8'h12, 4'd1, 4'd1, 16'd0, 32'd1, 6'd0);
    expect_write_error(A_CMD, 32'h1, 1'b1);
    stage_job(3'd0, 8'h13, 4'd1, 4'd1, 16'd1, 32'd0, 6'd0);
    expect_write_error(A_CMD, 32'h1, 1'b1);
    stage_job(3'd4, 8'h14, 4'd1, 4'd1, 16'd1, 32'd1, 6'd48);
    expect_write_error(A_CMD, 32'h1, 1'b1);
    stage_job(3'd4, 8'h15, 4'd1, 4'd1, 16'd1, 32'd1, 6'd47);
    expect_write_error(A_CMD, 32'h1, 1'b0);
    stage_job(3'd5, 8'h16, 4'd0, 4'd1, 16'd1, 32'd1, 6'd0);
    expect_write_error(A_CMD, 32'h1, 1'b1);
    stage_job(3'd3, 8'h17, 4'd1, 4'd0, 16'd1, 32'd1, 6'd0);
    expect_write_error(A_CMD, 32'h1, 1'b1);
    stage_job(3'd6, 8'h18, 4'd1, 4'd0, 16'd1, 32'd1, 6'd0);
    expect_write_error(A_CMD, 32'h1, 1'b0);
    stage_job(3'd5, 8'h19, 4'd2, 4'd0, 16'd65535, 32'hFFFF_FFFF, 6'd0);
    expect_write_error(A_CMD, 32'h1, 1'b0);

    // A refused push takes the other command bits with it
    stage_job(3'd7, 8'h20, 4'd1, 4'd1, 16'd1, 32'd1, 6'd0);
    expect_write_error(A_CMD, 32'h3F, 1'b1);
    expect_read(A_STATUS, 32'hC, 32'h7C);
    apb_write(A_CMD, 32'h4);
    $display("INFO: invalid descriptors done");

    // ------------------------------------------------------------------------
    // W1C and write-clear with an event in the same cycle
    // ------------------------------------------------------------------------
    apb_write(A_IRQ_EN, 32'h3F);
    apb_write(A_IRQ_STATUS, 32'h3F);
    apb_write(A_ERR_FLAGS, 32'hFFF);
    apb_write(A_ERR_INFO, 32'h0);
    for (int ev = 0; ev < NUM_EVENTS; ev++) begin
      apb_transfer(1'b1, A_IRQ_STATUS, 32'h3F, 4'hF, NUM_EVENTS'(1 << ev), 1'b0, data, error);
      apb_read(A_IRQ_STATUS, data);
      apb_transfer(1'b1, A_IRQ_STATUS, 32'h3F, 4'hF, '0, 1'b0, data, error);
      apb_read(A_IRQ_STATUS, data);
    end
    apb_transfer(1'b1, A_ERR_FLAGS, 32'hFFF, 4'hF, NUM_EVENTS'(1 << EV_ERR), 1'b0, data, error);
    apb_read(A_ERR_FLAGS, data);
    apb_transfer(1'b1, A_ERR_INFO, 32'h0, 4'hF, NUM_EVENTS'(1 << EV_ERR), 1'b0, data, error);
    apb_read(A_ERR_INFO, data);
    expect_equal("ERR_INFO after clear with new error", data[3:0] != 0, 1'b1);
    apb_transfer(1'b1, A_ERR_INFO, 32'h0, 4'hF, '0, 1'b0, data, error);
    apb_transfer(1'b1, A_MISSED_TRIG, 32'h0, 4'hF, NUM_EVENTS'(1 << EV_MISSED), 1'b0, data, error);
    expect_read(A_MISSED_TRIG, 32'h1);
    $display("INFO: clear races done");

    // ------------------------------------------------------------------------
    // Error priority in one cycle
    // ------------------------------------------------------------------------
    apb_write(A_ERR_INFO, 32'h0);
    apb_transfer(1'b0, 12'h100, 32'h0, 4'h0, NUM_EVENTS'((1 << EV_MISSED) | (1 << EV_ERR)), 1'b0,
                 data, error);
    expect_read(A_ERR_INFO, 32'h9);
    apb_write(A_ERR_INFO, 32'h0);
    apb_transfer(1'b0, A_ID, 32'h0, 4'h0, NUM_EVENTS'((1 << EV_MISSED) | (1 << EV_ERR)), 1'b0, data,
                 error);
    expect_read(A_ERR_INFO, 32'hA);
    apb_write(A_ERR_INFO, 32'h0);
    apb_transfer(1'b0, A_ID, 32'h0, 4'h0, NUM_EVENTS'(1 << EV_ERR), 1'b0, data, error);
    apb_read(A_ERR_INFO, data);
    apb_transfer(1'b0, A_ID, 32'h0, 4'h0, NUM_EVENTS'(1 << EV_ERR), 1'b0, data, error);
    apb_read(A_ERR_INFO, data);
    stage_job(3'd7, 8'h33, 4'd1, 4'd1, 16'd1, 32'd1, 6'd0);
    apb_write(A_ERR_INFO, 32'h0);
    apb_transfer(1'b1, A_CMD, 32'h1, 4'hF, NUM_EVENTS'((1 << EV_MISSED) | (1 << EV_ERR)), 1'b0,
                 data, error);
    expect_read(A_ERR_INFO, 32'h0000_3308);
    $display("INFO: error priority done");

    // ------------------------------------------------------------------------
    // Interrupt enables
    // ------------------------------------------------------------------------
    apb_write(A_IRQ_STATUS, 32'h3F);
    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      apb_write(A_IRQ_EN, 32'(1 << bit_index));
      random_events = 1'b1;
      event_rate    = 10;
      idle(20);
      random_events = 1'b0;
      apb_write(A_IRQ_STATUS, 32'h3F);
      idle(2);
    end
    $display("INFO: interrupts done");

    // ------------------------------------------------------------------------
    // MISSED_TRIG saturation
    // ------------------------------------------------------------------------
    apb_write(A_MISSED_TRIG, 32'h0);
    hold_missed = 1'b1;
    idle(65540);
    hold_missed = 1'b0;
    idle(1);
    expect_read(A_MISSED_TRIG, 32'hFFFF);
    apb_write(A_MISSED_TRIG, 32'h0);
    expect_read(A_MISSED_TRIG, 32'h0);
    $display("INFO: saturation done");

    // ------------------------------------------------------------------------
    // Random traffic with resets in the middle
    // ------------------------------------------------------------------------
    random_events = 1'b1;
    random_status = 1'b1;
    random_pops   = 1'b1;
    event_rate    = 5;
    pop_rate      = 15;
    fork
      begin : traffic
        for (int n = 0; n < RANDOM_TRANSFERS; n++) begin
          logic [11:0] addr;
          logic [31:0] value;
          int          pick;
          pick = $urandom_range(99);
          if (pick < 3) begin
            addr = 12'($urandom);
          end else if (pick < 6) begin
            addr = ALL_ADDRS[$urandom_range(17)] + 12'($urandom_range(3, 1));
          end else if (pick < 30) begin
            addr = A_CMD;
          end else begin
            addr = ALL_ADDRS[$urandom_range(17)];
          end
          value = $urandom;
          if (addr == A_CMD) begin
            value = (($urandom_range(9) < 7) ? 32'h1 : 32'h0) |
                32'($urandom_range(63) & (($urandom_range(9) < 2) ? 32'h3E : 32'h0));
          end else if (addr == A_JOB_REPS && ($urandom_range(9) < 8)) begin
            value[15:0] = 16'($urandom_range(65535, 1));
          end else if (addr == A_JOB_TIMEOUT && ($urandom_range(9) < 8)) begin
            value = $urandom_range(10000, 1);
          end else if (addr == A_JOB_CTRL && ($urandom_range(9) < 8)) begin
            value[2:0]  = 3'($urandom_range(6));
            value[13:8] = 6'($urandom_range(47));
          end else if ((addr == A_JOB_START || addr == A_JOB_STOP) && ($urandom_range(9) < 8)) begin
            value[11:8] = 4'($urandom_range(15, 1));
          end
          apb_transfer($urandom_range(1) == 1, addr, value, 4'($urandom), '0, 1'b0, data, error);
          if ($urandom_range(3) == 0) idle($urandom_range(3));
        end
      end
      begin : resets
        for (int n = 0; n < 12; n++) begin
          idle($urandom_range(2500, 800));
          if (n % 2 == 0) #3.7;
          else #1.2;
          rst_async_n = 1'b0;
          reset_mid_count++;
          idle($urandom_range(5, 1));
          if (n % 3 == 0) #4.4;
          else #2.3;
          rst_async_n = 1'b1;
        end
      end
    join
    random_events = 1'b0;
    random_pops   = 1'b0;
    idle(10);
    $display("INFO: random traffic done");

    // ------------------------------------------------------------------------
    // Summary
    // ------------------------------------------------------------------------
    $display(
        "INFO: %0d checks, %0d transfers, %0d bad addresses, %0d full refusals (%0d with pop)",
        check_count, transfer_count, bad_addr_count, refused_full_count, refused_full_pop_count);
    $display("INFO: %0d descriptor refusals, %0d flush with push, %0d IRQ clear races",
             refused_desc_count, flush_push_count, irq_race_count);
    $display("INFO: %0d ERR_INFO clear races, %0d priority cases, %0d resets in traffic, %0d waits",
             err_race_count, priority_count, reset_mid_count, wait_state_count);
    if (refused_full_count == 0 || refused_full_pop_count == 0 || refused_desc_count == 0
        || flush_push_count == 0 || irq_race_count == 0 || err_race_count == 0
        || priority_count == 0 || reset_mid_count == 0 || wait_state_count == 0
        || bad_addr_count == 0) begin
      fail("a directed case was not reached");
    end
    if (fail_count != 0) begin
      $fatal(1, "FAIL: tb_regfile, %0d failures", fail_count);
    end
    $display("PASS: tb_regfile");
    $finish;
  end

endmodule
