// ============================================================================
// tb_stats.sv : unit testbench of statistics and stream output
// ============================================================================

module tb_stats;
  import tmu_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int HALF_PERIOD = 1389;
  localparam int MAX_REPORTED = 20;
  localparam int TYPE_MEAS = 1;
  localparam int TYPE_HIST = 2;
  localparam int TYPE_SUM = 3;
  localparam int TYPE_CAL = 4;
  localparam longint VALUE_MIN = -(64'sd1 <<< 47);
  localparam longint VALUE_MAX = (64'sd1 <<< 47) - 1;

  typedef struct packed {
    logic [63:0] data;
    logic        last;
  } beat_t;

  typedef struct {
    tmu_result_t token;
    int          gap;
    bit          job_start;
  } item_t;

  typedef struct {
    longint     value;
    longint     high_fs;
    longint     period_fs;
    logic [3:0] flags;
    int         gap;
  } meas_t;

  typedef struct {
    tmu_mode_e   mode;
    logic [7:0]  tag;
    logic [5:0]  shift;
    bit          report;
    tmu_err_e    end_code;
    logic [1:0]  end_edge;
    logic [15:0] retries;
    int          end_gap;
  } job_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                 clk;
  logic                 rst_n;
  logic                 res_valid;
  tmu_result_t          res_data;
  logic                 res_ready;
  logic                 bank_release;
  logic                 rec_valid;
  logic          [63:0] rec_data;
  logic                 rec_last;
  logic                 rec_ready;
  logic                 err_valid;
  tmu_err_info_t        err_info;
  logic                 meas_err;
  logic                 job_done;
  logic                 job_err;
  logic                 cal_valid;
  logic          [63:0] cal_data;
  logic                 cal_last;
  logic                 cal_ready;
  logic                 cal_held;
  logic                 tvalid;
  logic                 tready;
  logic          [63:0] tdata;
  logic                 tlast;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  tmu_stats u_stats (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .result_valid_i(res_valid),
    .result_i      (res_data),
    .result_ready_o(res_ready),
    .bank_release_o(bank_release),
    .rec_valid_o   (rec_valid),
    .rec_data_o    (rec_data),
    .rec_last_o    (rec_last),
    .rec_ready_i   (rec_ready),
    .err_valid_o   (err_valid),
    .err_info_o    (err_info),
    .meas_err_o    (meas_err),
    .job_done_o    (job_done),
    .job_err_o     (job_err)
  );

  tmu_stream_out u_stream_out (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .a_valid_i(rec_valid),
    .a_data_i (rec_data),
    .a_last_i (rec_last),
    .a_ready_o(rec_ready),
    .b_valid_i(cal_valid),
    .b_data_i (cal_data),
    .b_last_i (cal_last),
    .b_ready_o(cal_ready),
    .b_held_o (cal_held),
    .tvalid_o (tvalid),
    .tready_i (tready),
    .tdata_o  (tdata),
    .tlast_o  (tlast)
  );

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  longint unsigned rng_state;

  function automatic longint unsigned rnd64();
    longint unsigned x;
    x = rng_state;
    x = x ^ (x >> 12);
    x = x ^ (x << 25);
    x = x ^ (x >> 27);
    rng_state = x;
    return x * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rnd(input int unsigned n);
    return int'(rnd64() % longint'(n));
  endfunction

  function automatic longint rnd_between(input longint lo, input longint hi);
    longint unsigned span;
    span = longint'(hi - lo) + 1;
    if (span == 0) begin
      return longint'(rnd64());
    end
    return lo + longint'(rnd64() % span);
  endfunction

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  item_t         items              [$];
  beat_t         exp_stats          [$];
  beat_t         exp_cal            [$];
  beat_t         cal_send           [$];
  tmu_err_info_t exp_err            [$];
  meas_t         meas_q             [$];
  int            exp_meas_err;
  int            exp_job_done;
  int            exp_job_err;
  int            seen_meas_err;
  int            seen_job_done;
  int            seen_job_err;
  int            errors;
  longint        cycle;
  longint        input_stall_cycles;
  longint        beats_seen;
  int            records_seen;

  // knobs written by the sequence
  int     tready_prob;
  int     tready_every;
  longint stall_until;
  int     cal_gap_prob;
  int     flush_req;
  int     flush_to;
  bit     ignore_credits;

  // owned by the result driver
  int drv_idx;
  int drv_gap;
  bit drv_gap_loaded;
  int free_banks;
  int flush_ack;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTED) begin
      $display("FAIL cycle %0d: %s", cycle, msg);
    end
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic logic [63:0] header(input int rtype, input int mode, input int tag,
                                         input int rep, input int beats, input int code,
                                         input int edge_idx, input logic [3:0] flags);
    logic [63:0] word;
    word        = '0;
    word[63:60] = 4'(rtype);
    word[59:56] = 4'(mode);
    word[55:48] = 8'(tag);
    word[47:32] = 16'(rep);
    word[31:23] = 9'(beats);
    word[22:19] = 4'(code);
    word[18:17] = 2'(edge_idx);
    word[16:13] = flags;
    return word;
  endfunction

  // flags[0] range, [1] coarse, [2] guard, [3] code. A guard error discards
  // the attempt before the result path, so results never carry flag 2.
  function automatic int first_code(input logic [3:0] flags);
    if (flags[0]) return 3;
    if (flags[1]) return 6;
    if (flags[3]) return 5;
    return 0;
  endfunction

  function automatic logic [63:0] sext48(input longint value);
    return 64'(value);
  endfunction

  function automatic void push_stats(input logic [63:0] data, input bit last);
    beat_t beat;
    beat.data = data;
    beat.last = last;
    exp_stats.push_back(beat);
  endfunction

  function automatic void push_item(input tmu_result_t token, input int gap, input bit job_start);
    item_t item;
    item.token     = token;
    item.gap       = gap;
    item.job_start = job_start;
    items.push_back(item);
  endfunction

  function automatic void push_err(input int code, input int edge_idx, input int tag,
                                   input int rep);
    tmu_err_info_t info;
    info.code     = tmu_err_e'(code);
    info.edge_idx = 2'(edge_idx);
    info.tag      = 8'(tag);
    info.rep      = 16'(rep);
    exp_err.push_back(info);
  endfunction

  // Consumes meas_q and appends the job's tokens and expected outputs
  function automatic void add_job(input job_t job);
    int                  count;
    int                  valid_count;
    int                  error_count;
    int                  code_count;
    logic        [  3:0] flags_or;
    bit                  have_origin;
    longint              origin;
    longint              minimum;
    longint              maximum;
    logic signed [127:0] sum_dev;
    logic        [127:0] sum_square;
    int                  hist        [HIST_BINS];
    tmu_result_t         token;
    bit                  ratio;

    count       = meas_q.size();
    valid_count = 0;
    error_count = 0;
    code_count  = 0;
    flags_or    = '0;
    have_origin = 0;
    origin      = 0;
    minimum     = 0;
    maximum     = 0;
    sum_dev     = '0;
    sum_square  = '0;
    ratio       = (job.mode == MODE_DUTY) || (job.mode == MODE_FREQ);
    foreach (hist[bin]) hist[bin] = 0;

    for (int index = 0; index < count; index++) begin
      meas_t  meas;
      longint dev;
      longint scaled;
      longint magnitude;
      int     bin;

      meas             = meas_q[index];
      token            = '0;
      token.mode       = job.mode;
      token.report     = job.report;
      token.hist_shift = job.shift;
      token.tag        = job.tag;
      token.rep        = 16'(index + 1);
      token.flags      = meas.flags;
      token.value      = 48'(meas.value);
      token.high_fs    = 48'(meas.high_fs);
      token.period_fs  = 48'(meas.period_fs);
      push_item(token, meas.gap, index == 0);

      if (meas.flags != 0) begin
        push_err(first_code(meas.flags), 0, job.tag, index + 1);
        exp_meas_err++;
      end

      if (job.report) begin
        push_stats(header(
                   TYPE_MEAS,
                   int'(job.mode),
                   job.tag,
                   index + 1,
                   ratio ? 3 : 1,
                   first_code(
                       meas.flags
                   ),
                   0,
                   meas.flags
                   ), 0);
        if (ratio) begin
          push_stats(sext48(meas.value), 0);
          push_stats(sext48(meas.high_fs), 0);
          push_stats(sext48(meas.period_fs), 1);
        end else begin
          push_stats(sext48(meas.value), 1);
        end
      end

      flags_or = flags_or | meas.flags;
      if (meas.flags[3]) code_count++;
      if (meas.flags[1:0] != 0) begin
        error_count++;
      end else begin
        valid_count++;
        if (!have_origin) begin
          have_origin = 1;
          origin      = meas.value;
          minimum     = meas.value;
          maximum     = meas.value;
        end
        if (meas.value < minimum) minimum = meas.value;
        if (meas.value > maximum) maximum = meas.value;
        dev        = meas.value - origin;
        magnitude  = (dev < 0) ? -dev : dev;
        sum_dev    = sum_dev + {{64{dev[63]}}, dev};
        sum_square = sum_square + (128'(magnitude) * 128'(magnitude));
        scaled     = dev >>> job.shift;
        if (scaled < -32) begin
          bin = 0;
        end else if (scaled > 31) begin
          bin = 63;
        end else begin
          bin = int'(scaled) + 32;
        end
        hist[bin]++;
      end
    end

    token            = '0;
    token.end_of_job = 1'b1;
    token.mode       = job.mode;
    token.report     = job.report;
    token.hist_shift = job.shift;
    token.tag        = job.tag;
    token.rep        = 16'(count);
    token.end_code   = job.end_code;
    token.end_edge   = job.end_edge;
    token.retries    = job.retries;
    push_item(token, job.end_gap, count == 0);

    exp_job_done++;
    if (job.end_code != ERR_NONE) begin
      exp_job_err++;
      push_err(int'(job.end_code), int'(job.end_edge), job.tag, count);
    end

    push_stats(header(
               TYPE_SUM,
               int'(job.mode),
               job.tag,
               count,
               SUM_BEATS,
               int'(job.end_code),
               int'(job.end_edge),
               flags_or
               ), 0);
    push_stats({job.retries, 16'(code_count), 16'(error_count), 16'(valid_count)}, 0);
    push_stats(sext48(minimum), 0);
    push_stats(sext48(maximum), 0);
    push_stats(sext48(origin), 0);
    push_stats(sum_dev[63:0], 0);
    push_stats(sum_dev[127:64], 0);
    push_stats(sum_square[63:0], 0);
    push_stats(sum_square[127:64], 1);

    push_stats(header(
               TYPE_HIST,
               int'(job.mode),
               job.tag,
               valid_count,
               HIST_BEATS,
               int'(job.end_code),
               int'(job.end_edge),
               4'b0
               ), 0);
    for (int beat = 0; beat < HIST_BEATS; beat++) begin
      push_stats({16'(hist[4*beat+3]), 16'(hist[4*beat+2]), 16'(hist[4*beat+1]), 16'(hist[4*beat])},
                 beat == HIST_BEATS - 1);
    end

    meas_q.delete();
  endfunction

  // ==========================================================================
  // Stimulus generators
  // ==========================================================================
  function automatic job_t random_job(input bit allow_report);
    job_t job;
    int   pick;
    job.mode   = tmu_mode_e'(rnd(7));
    job.tag    = 8'(rnd(256));
    job.shift  = 6'(rnd(48));
    job.report = allow_report && (rnd(2) == 1);
    pick       = int'(rnd(10));
    if (pick < 6) begin
      job.end_code = ERR_NONE;
    end else if (pick < 7) begin
      job.end_code = ERR_MISSING_TRIGGER;
    end else if (pick < 9) begin
      job.end_code = ERR_MISSING_EDGE;
    end else begin
      job.end_code = ERR_ABORTED;
    end
    job.end_edge = (job.end_code == ERR_MISSING_EDGE) ? 2'(rnd(3)) : 2'd0;
    job.end_gap  = int'(rnd(4));
    pick         = int'(rnd(8));
    if (pick < 3) begin
      job.retries = '0;
    end else if (pick < 6) begin
      job.retries = 16'(1 + rnd(20));
    end else if (pick < 7) begin
      job.retries = 16'(rnd(65536));
    end else begin
      job.retries = 16'hFFFF;
    end
    return job;
  endfunction

  // Any nonzero mix of range, coarse and code
  function automatic logic [3:0] random_flags(input int percent);
    logic [2:0] mix;
    if (int'(rnd(100)) < percent) begin
      mix = 3'(1 + rnd(7));
      return {mix[2], 1'b0, mix[1:0]};
    end
    return 4'd0;
  endfunction

  function automatic longint clamp_value(input longint value);
    if (value < VALUE_MIN) return VALUE_MIN;
    if (value > VALUE_MAX) return VALUE_MAX;
    return value;
  endfunction

  // Values clustered around a random centre, with the job's shift picked to
  // spread them over the bins and into the saturating end bins
  function automatic void random_meas(inout job_t job, input int count, input int gap_style,
                                      input int flag_percent);
    longint centre;
    int     spread_log2;
    centre      = rnd_between(VALUE_MIN >>> 4, VALUE_MAX >>> 4);
    spread_log2 = int'(rnd(40));
    job.shift   = 6'((spread_log2 > 5) ? spread_log2 - 5 + int'(rnd(3)) : rnd(3));
    if (job.shift > 47) job.shift = 47;
    for (int index = 0; index < count; index++) begin
      meas_t meas;
      meas.value =
          clamp_value(centre + rnd_between(-(64'sd1 <<< spread_log2), 64'sd1 <<< spread_log2));
      meas.high_fs = rnd_between(VALUE_MIN, VALUE_MAX);
      meas.period_fs = rnd_between(VALUE_MIN, VALUE_MAX);
      meas.flags = random_flags(flag_percent);
      case (gap_style)
        0:       meas.gap = 0;
        1:       meas.gap = 17;
        default: meas.gap = (rnd(3) == 0) ? int'(rnd(25)) : 0;
      endcase
      meas_q.push_back(meas);
    end
  endfunction

  function automatic longint extreme_value();
    case (rnd(
        6
    ))
      0:       return VALUE_MIN;
      1:       return VALUE_MAX;
      2:       return VALUE_MIN + rnd_between(0, 1000);
      3:       return VALUE_MAX - rnd_between(0, 1000);
      4:       return 0;
      default: return rnd_between(VALUE_MIN, VALUE_MAX);
    endcase
  endfunction

  function automatic void random_cal_records(input int count);
    for (int record = 0; record < count; record++) begin
      int    length;
      beat_t beat;
      length    = 1 + int'(rnd(20));
      beat.data = header(TYPE_CAL, int'(rnd(3)), 0, 0, length, 0, 0, 4'b0);
      beat.last = 1'b0;
      cal_send.push_back(beat);
      exp_cal.push_back(beat);
      for (int index = 0; index < length; index++) begin
        beat.data = rnd64();
        beat.last = (index == length - 1);
        cal_send.push_back(beat);
        exp_cal.push_back(beat);
      end
    end
  endfunction

  // ==========================================================================
  // Result driver and bank credits
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (flush_req != flush_ack) begin
      flush_ack      = flush_req;
      drv_idx        = flush_to;
      drv_gap_loaded = 0;
      free_banks     = 2;
      res_valid <= 1'b0;
    end else begin
      if (bank_release) begin
        free_banks++;
        if (free_banks > 2) fail("bank released that was not taken");
      end
      if (res_valid && !res_ready) begin
        input_stall_cycles++;
      end else begin
        if (res_valid && res_ready) begin
          drv_idx++;
          drv_gap_loaded = 0;
        end
        res_valid <= 1'b0;
        if (drv_idx < items.size()) begin
          if (!drv_gap_loaded) begin
            drv_gap        = items[drv_idx].gap;
            drv_gap_loaded = 1;
          end
          if (drv_gap > 0) begin
            drv_gap--;
          end else if (!items[drv_idx].job_start || (free_banks > 0) || ignore_credits) begin
            if (items[drv_idx].job_start) free_banks--;
            items[drv_idx].job_start = 0;
            res_valid <= 1'b1;
            res_data  <= items[drv_idx].token;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Calibration source and stream sink
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cal_valid <= 1'b0;
    end else begin
      if (cal_valid && cal_ready) begin
        void'(cal_send.pop_front());
      end
      if (!cal_valid || cal_ready) begin
        cal_valid <= 1'b0;
        if ((cal_send.size() > 0) && (int'(rnd(256)) >= cal_gap_prob)) begin
          cal_valid <= 1'b1;
          cal_data  <= cal_send[0].data;
          cal_last  <= cal_send[0].last;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cycle < stall_until) begin
      tready <= 1'b0;
    end else if (tready_every != 0) begin
      tready <= (cycle % tready_every == 0);
    end else begin
      tready <= (int'(rnd(256)) < tready_prob);
    end
  end

  // ==========================================================================
  // Calibration wait
  // ==========================================================================
  // Statistics beats taken while a calibration header waits. The unit stops
  // new statistics records at CAL_WAIT_BEATS, and a summary started just
  // below it and its histogram can still pass.
  localparam int CAL_PASSED_MAX = CAL_WAIT_BEATS - 1 + (1 + SUM_BEATS) + (1 + HIST_BEATS);

  bit cal_at_header;
  int cal_passed;
  int cal_passed_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      cal_at_header = 1'b1;
      cal_passed    = 0;
    end else begin
      if (cal_valid && cal_at_header && !cal_ready) begin
        if (rec_valid && rec_ready) cal_passed++;
        if (cal_passed > cal_passed_max) cal_passed_max = cal_passed;
        if (cal_passed > CAL_PASSED_MAX) begin
          fail($sformatf("%0d statistics beats taken past a waiting calibration header", cal_passed));
        end
      end else begin
        cal_passed = 0;
      end
      if (cal_valid && cal_ready) cal_at_header = cal_last;
    end
  end

  // ==========================================================================
  // Stream checker
  // ==========================================================================
  bit          in_record;
  int          remaining;
  int          cal_buffered;
  bit          from_cal;
  bit          want_hist;
  logic [ 7:0] want_hist_tag;
  logic        held_valid;
  logic [63:0] held_data;
  logic        held_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_record    = 0;
      want_hist    = 0;
      held_valid   = 0;
      cal_buffered = 0;
      if (tvalid) fail("tvalid high in reset");
      if (res_ready) fail("result_ready high in reset");
      if (cal_ready || rec_ready) fail("record ready high in reset");
    end else begin
      if (held_valid && (!tvalid || (tdata != held_data) || (tlast != held_last))) begin
        fail("stream beat changed while stalled");
      end
      held_valid = tvalid && !tready;
      held_data  = tdata;
      held_last  = tlast;

      // The held flag covers every calibration beat taken up to the last edge
      // and not yet accepted by the stream
      if (cal_held != (cal_buffered != 0)) begin
        fail($sformatf("calibration held flag %0b with %0d beats buffered", cal_held, cal_buffered));
      end
      if (cal_valid && cal_ready) cal_buffered++;

      if (tvalid && tready) begin
        beat_t expected;
        bit    last_expected;
        beats_seen++;
        if (!in_record) begin
          from_cal  = (tdata[63:60] == 4'(TYPE_CAL));
          remaining = int'(tdata[31:23]);
          in_record = 1;
          if (want_hist && !((tdata[63:60] == 4'(TYPE_HIST)) && (tdata[55:48] == want_hist_tag)))
          begin
            fail($sformatf("record %h does not follow its summary", tdata));
          end
          want_hist = (tdata[63:60] == 4'(TYPE_SUM));
          want_hist_tag = tdata[55:48];
        end else begin
          remaining--;
        end
        last_expected = (remaining == 0);
        if (tlast != last_expected) begin
          fail($sformatf("tlast %0b where the header gives %0b", tlast, last_expected));
        end
        if (last_expected) begin
          in_record = 0;
          records_seen++;
        end
        if (from_cal) begin
          cal_buffered--;
          if (exp_cal.size() == 0) begin
            fail($sformatf("unexpected calibration beat %h", tdata));
          end else begin
            expected = exp_cal.pop_front();
            if ((expected.data != tdata) || (expected.last != tlast)) begin
              fail($sformatf(
                   "calibration beat %h/%0b, expected %h/%0b",
                   tdata,
                   tlast,
                   expected.data,
                   expected.last
                   ));
            end
          end
        end else begin
          if (exp_stats.size() == 0) begin
            fail($sformatf("unexpected statistics beat %h", tdata));
          end else begin
            expected = exp_stats.pop_front();
            if ((expected.data != tdata) || (expected.last != tlast)) begin
              fail($sformatf(
                   "statistics beat %h/%0b, expected %h/%0b",
                   tdata,
                   tlast,
                   expected.data,
                   expected.last
                   ));
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Event checker
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (err_valid) begin
        if (exp_err.size() == 0) begin
          fail($sformatf("unexpected error event %h", err_info));
        end else begin
          tmu_err_info_t expected;
          expected = exp_err.pop_front();
          if (expected != err_info) begin
            fail($sformatf("error event %h, expected %h", err_info, expected));
          end
        end
      end
      if (meas_err) seen_meas_err++;
      if (job_done) seen_job_done++;
      if (job_err) seen_job_err++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  function automatic void clear_counts();
    exp_meas_err  = 0;
    exp_job_done  = 0;
    exp_job_err   = 0;
    seen_meas_err = 0;
    seen_job_done = 0;
    seen_job_err  = 0;
  endfunction

  task automatic wait_done(input string name, input longint limit);
    longint start;
    start = cycle;
    forever begin
      @(negedge clk);
      if ((drv_idx >= items.size()) && !res_valid && (exp_stats.size() == 0)
          && (exp_cal.size() == 0) && (exp_err.size() == 0) && (cal_send.size() == 0)) begin
        break;
      end
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: timed out, %0d statistics and %0d calibration beats missing",
             name,
             exp_stats.size(),
             exp_cal.size()
             ));
        exp_stats.delete();
        exp_cal.delete();
        exp_err.delete();
        break;
      end
    end
    repeat (20) @(negedge clk);
    if (free_banks != 2) fail($sformatf("%s: %0d banks free at the end", name, free_banks));
    if (seen_meas_err != exp_meas_err) begin
      fail($sformatf(
           "%s: %0d measurement error pulses, expected %0d", name, seen_meas_err, exp_meas_err));
    end
    if (seen_job_done != exp_job_done) begin
      fail($sformatf("%s: %0d job done pulses, expected %0d", name, seen_job_done, exp_job_done));
    end
    if (seen_job_err != exp_job_err) begin
      fail($sformatf("%s: %0d job error pulses, expected %0d", name, seen_job_err, exp_job_err));
    end
    $display("%s %s: %0d cycles, %0d beats, %0d records, %0d input stall cycles",
             (errors == 0) ? "PASS" : "FAIL", name, cycle - start, beats_seen, records_seen,
             input_stall_cycles);
    clear_counts();
  endtask

  task automatic segment_start();
    @(negedge clk);
    beats_seen         = 0;
    records_seen       = 0;
    input_stall_cycles = 0;
  endtask

  initial begin
    job_t   job;
    longint seed;
    longint stall_cycles;

    seed = 1;
    void'($value$plusargs("tb_seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ seed;

    cycle          = 0;
    errors         = 0;
    tready_prob    = 256;
    tready_every   = 0;
    stall_until    = 0;
    cal_gap_prob   = 0;
    flush_req      = 0;
    flush_to       = 0;
    flush_ack      = 0;
    ignore_credits = 0;
    drv_idx        = 0;
    drv_gap        = 0;
    drv_gap_loaded = 0;
    free_banks     = 2;
    res_valid      = 1'b0;
    res_data       = '0;
    cal_valid      = 1'b0;
    cal_data       = '0;
    cal_last       = 1'b0;
    tready         = 1'b0;
    clear_counts();

    // Start high and fall, so the asynchronous resets see an edge
    rst_n = 1'b1;
    #(HALF_PERIOD / 2) rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #(HALF_PERIOD / 3) rst_n = 1'b1;

    // ------------------------------------------------------------------------
    // Random jobs, every mode, random backpressure
    // ------------------------------------------------------------------------
    segment_start();
    tready_prob  = 150;
    cal_gap_prob = 64;
    for (int index = 0; index < 30; index++) begin
      job = random_job(1);
      random_meas(job, int'(rnd(40)), 2, 15);
      add_job(job);
    end
    random_cal_records(12);
    wait_done("random_jobs", 200000);

    // ------------------------------------------------------------------------
    // Three back-to-back jobs behind a long stall
    // ------------------------------------------------------------------------
    segment_start();
    stall_cycles = 1500;
    stall_until  = cycle + stall_cycles;
    tready_prob  = 256;
    for (int index = 0; index < 3; index++) begin
      job         = random_job(1);
      job.report  = 1;
      job.end_gap = 0;
      random_meas(job, 24 + int'(rnd(16)), 0, 10);
      add_job(job);
    end
    random_cal_records(4);
    wait_done("stalled_back_to_back", 20000);
    if (input_stall_cycles < stall_cycles / 2) begin
      fail($sformatf("input stalled only %0d cycles behind the stream stall", input_stall_cycles));
    end

    // Stall with reports off, so only the bank credits hold the jobs back
    segment_start();
    stall_until = cycle + 1200;
    for (int index = 0; index < 3; index++) begin
      job         = random_job(0);
      job.end_gap = 0;
      random_meas(job, 30, 0, 10);
      add_job(job);
    end
    wait_done("stalled_no_report", 20000);

    // Jobs offered without bank credits, so the unit itself must hold them
    segment_start();
    ignore_credits = 1;
    stall_until    = cycle + 1000;
    for (int index = 0; index < 4; index++) begin
      job         = random_job(0);
      job.end_gap = 0;
      random_meas(job, 20, 0, 10);
      add_job(job);
    end
    wait_done("no_credit_hold", 20000);
    ignore_credits = 0;
    if (input_stall_cycles < 500) begin
      fail($sformatf("input held only %0d cycles with both banks draining", input_stall_cycles));
    end

    // ------------------------------------------------------------------------
    // Bursts at one result per clock with no reports: no input stall allowed
    // ------------------------------------------------------------------------
    segment_start();
    tready_prob = 256;
    for (int index = 0; index < 16; index++) begin
      job         = random_job(0);
      job.end_gap = 0;
      random_meas(job, 1 + int'(rnd(60)), 0, 20);
      add_job(job);
    end
    wait_done("burst_throughput", 20000);
    if (input_stall_cycles != 0) begin
      fail($sformatf("burst input stalled %0d cycles", input_stall_cycles));
    end

    // Sustained rate, one result every 18 clocks with reports
    segment_start();
    tready_prob = 200;
    for (int index = 0; index < 3; index++) begin
      job        = random_job(1);
      job.report = 1;
      random_meas(job, 40, 1, 10);
      add_job(job);
    end
    random_cal_records(6);
    wait_done("sustained_rate", 20000);

    // Results at one every 18 clocks against a stream that takes one beat in
    // ten, so the FIFO never drains and the calibration records must be let
    // in by the wait limit. Jobs without reports put summary and histogram
    // pairs at the limit.
    segment_start();
    cal_gap_prob   = 0;
    tready_every   = 10;
    cal_passed_max = 0;
    for (int index = 0; index < 6; index++) begin
      job        = random_job(index % 2);
      job.report = index % 2;
      random_meas(job, 60, 1, 10);
      add_job(job);
    end
    repeat (1500) @(negedge clk);
    random_cal_records(8);
    wait_done("calibration_due", 80000);
    if (cal_passed_max < CAL_WAIT_BEATS) begin
      fail($sformatf("calibration headers waited past only %0d statistics beats", cal_passed_max));
    end
    $display("calibration_due: up to %0d statistics beats past a waiting calibration header",
             cal_passed_max);
    tready_every = 0;
    cal_gap_prob = 64;

    // ------------------------------------------------------------------------
    // Extremes: sums and squares at their full widths
    // ------------------------------------------------------------------------
    segment_start();
    tready_prob  = 256;
    job          = random_job(0);
    job.end_code = ERR_NONE;
    job.end_edge = 0;
    job.shift    = 47;
    job.retries  = 16'hFFFF;
    for (int index = 0; index < 65535; index++) begin
      meas_t meas;
      meas.value     = (index == 0) ? VALUE_MIN : VALUE_MAX;
      meas.high_fs   = 0;
      meas.period_fs = 0;
      meas.flags     = 4'd0;
      meas.gap       = 0;
      meas_q.push_back(meas);
    end
    add_job(job);
    job          = random_job(0);
    job.end_code = ERR_ABORTED;
    job.end_edge = 0;
    job.shift    = 0;
    job.retries  = 16'd1;
    for (int index = 0; index < 65535; index++) begin
      meas_t meas;
      meas.value     = (index == 0) ? VALUE_MAX : VALUE_MIN;
      meas.high_fs   = VALUE_MIN;
      meas.period_fs = VALUE_MAX;
      meas.flags     = (index == 7) ? 4'b1000 : 4'd0;
      meas.gap       = 0;
      meas_q.push_back(meas);
    end
    add_job(job);
    for (int index = 0; index < 6; index++) begin
      job = random_job(1);
      for (int count = 0; count < 200; count++) begin
        meas_t meas;
        meas.value     = extreme_value();
        meas.high_fs   = extreme_value();
        meas.period_fs = extreme_value();
        meas.flags     = random_flags(10);
        meas.gap       = int'(rnd(2));
        meas_q.push_back(meas);
      end
      add_job(job);
    end
    // no measurement at all, and only excluded measurements
    job          = random_job(1);
    job.end_code = ERR_MISSING_TRIGGER;
    add_job(job);
    job          = random_job(1);
    job.end_code = ERR_MISSING_EDGE;
    job.end_edge = 2;
    for (int count = 0; count < 5; count++) begin
      meas_t meas;
      meas.value     = extreme_value();
      meas.high_fs   = 0;
      meas.period_fs = 0;
      meas.flags     = {1'(rnd(2)), 1'b0, 2'(1 + rnd(3))};
      meas.gap       = 0;
      meas_q.push_back(meas);
    end
    add_job(job);
    wait_done("extremes", 400000);

    // ------------------------------------------------------------------------
    // Main reset in mid-traffic, then a result in the first cycle after it
    // ------------------------------------------------------------------------
    segment_start();
    tready_prob = 100;
    stall_until = cycle + 300;
    for (int index = 0; index < 4; index++) begin
      job        = random_job(1);
      job.report = 1;
      random_meas(job, 30, 2, 10);
      add_job(job);
    end
    random_cal_records(10);
    repeat (250) @(negedge clk);
    #(HALF_PERIOD / 2) rst_n = 1'b0;
    @(negedge clk);
    exp_stats.delete();
    exp_cal.delete();
    exp_err.delete();
    cal_send.delete();
    clear_counts();
    flush_to = items.size();
    for (int index = 0; index < 4; index++) begin
      job        = random_job(1);
      job.report = (index != 1);
      random_meas(job, 20, 2, 15);
      add_job(job);
    end
    items[flush_to].gap = 0;
    random_cal_records(5);
    flush_req++;
    repeat (4) @(negedge clk);
    if (!res_valid) fail("no result offered across the reset release");
    @(posedge clk);
    #(HALF_PERIOD / 3) rst_n = 1'b1;
    wait_done("reset_mid_traffic", 40000);

    if (errors == 0) begin
      $display("PASS tb_stats");
      $finish;
    end else begin
      $display("FAIL tb_stats: %0d errors", errors);
      $fatal(1, "tb_stats failed");
    end
  end

endmodule
