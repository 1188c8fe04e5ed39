// ============================================================================
// tb_macro.sv : behavioural timing macro with lines and oscillator
// ============================================================================

`timescale 1fs / 1fs

module tb_macro
  import tmu_pkg::*;
  import tb_pkg::*;
(
    input  logic [NUM_LINES-1:0][  CHAN_W-1:0] line_sel_i,
    input  logic [NUM_LINES-1:0]               line_invert_i,
    input  logic [NUM_LINES-1:0]               line_osc_i,
    input  logic [NUM_LINES-1:0]               line_clear_i,
    output logic [NUM_LINES-1:0][NUM_TAPS-1:0] line_word_o,
    output logic [NUM_LINES-1:0]               line_level_o
);

  typedef logic [NUM_TAPS-1:0] word_t;

  // Control history, one entry per cycle, indexed by cycle modulo the depth
  localparam int unsigned HIST_DEPTH = 64;

  logic        [CHAN_W-1:0] hist_sel        [NUM_LINES][HIST_DEPTH];
  logic                     hist_invert     [NUM_LINES][HIST_DEPTH];
  logic                     hist_osc        [NUM_LINES][HIST_DEPTH];
  logic                     hist_clear      [NUM_LINES][HIST_DEPTH];

  bit                       trace_enable;
  bit                       depth_reported;

  // Random resolutions by value, read back from the line coverage
  int unsigned              tap_zeros;
  int unsigned              tap_ones;
  int unsigned              main_sync_zeros;
  int unsigned              main_sync_ones;
  int unsigned              ps_sync_zeros;
  int unsigned              ps_sync_ones;
  int unsigned              bubble_words;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic longint floor_div(longint numerator, longint denominator);
    longint quotient;
    quotient = numerator / denominator;
    if ((numerator % denominator != 0) && (numerator < 0)) quotient = quotient - 1;
    return quotient;
  endfunction

  function automatic int slot(longint cycle);
    return int'(cycle % HIST_DEPTH);
  endfunction

  // Taps whose cumulative delay is at most the limit
  function automatic int taps_upto(int line, longint limit);
    int low;
    int high;
    int middle;
    low  = 0;
    high = NUM_TAPS;
    while (low < high) begin
      middle = (low + high) / 2;
      if (tap_sum[line][middle] <= limit) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // Taps whose cumulative delay is below the limit
  function automatic int taps_below(int line, longint limit);
    return taps_upto(line, limit - 1);
  endfunction

  function automatic word_t low_mask(int count);
    word_t ones;
    ones = '1;
    if (count >= NUM_TAPS) return ones;
    if (count <= 0) return '0;
    return ~(ones << count);
  endfunction

  function automatic bit line_closed(int line, longint cycle);
    if (cycle < 0) return 1'b1;
    return hist_clear[line][slot(cycle)] || hist_osc[line][slot(cycle)];
  endfunction

  // Level of the selected channel in a cycle. A cycle's selects hold from
  // one fs after its edge up to and including the next edge.
  function automatic bit cycle_level(int line, longint cycle, longint time_fs);
    return tb_pins::level_at(int'(hist_sel[line][slot(cycle)]), time_fs) ^
        hist_invert[line][slot(cycle)];
  endfunction

  // Oscillator phase at a clock edge, exact for any edge index. With
  // n*num = q*den + r the phase step is floor(r*T/den), which stays within
  // 64 bits for denominators below 2^31.
  longint phase_edge;
  longint phase_value;

  function automatic longint oscillator_phase(longint edge_index);
    logic   [127:0] product;
    longint         remainder;
    longint         steps;
    longint         phase;
    if (edge_index == phase_edge) return phase_value;
    if (osc_den < (64'sd1 <<< 31) && period_fs < (64'sd1 <<< 32)) begin
      remainder = ((edge_index % osc_den) * (osc_num % osc_den)) % osc_den;
      steps     = (remainder * period_fs) / osc_den;
    end else begin
      product = 128'(edge_index) * 128'(period_fs) * 128'(osc_num);
      steps   = longint'((product / 128'(osc_den)) % 128'(period_fs));
    end
    phase = osc_phase0 % period_fs;
    if (phase < 0) phase += period_fs;
    phase_edge  = edge_index;
    phase_value = (phase + steps) % period_fs;
    return phase_value;
  endfunction

  // Square wave that rises phi_n before edge n and stays high for T/2
  function automatic bit oscillator_level(longint time_fs);
    longint edge_index;
    longint rise;
    edge_index = floor_div(time_fs, period_fs) + 1;
    for (longint index = edge_index; index >= edge_index - 1; index--) begin
      rise = index * period_fs - oscillator_phase(index);
      if (rise <= time_fs) return (time_fs - rise) < period_fs / 2;
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Control capture
  // --------------------------------------------------------------------------
  function automatic void init(bit trace);
    trace_enable    = trace;
    tap_zeros       = 0;
    tap_ones        = 0;
    main_sync_zeros = 0;
    main_sync_ones  = 0;
    ps_sync_zeros   = 0;
    ps_sync_ones    = 0;
    bubble_words    = 0;
    phase_edge      = -1;
    phase_value     = 0;
    depth_reported  = 1'b0;
    line_word_o     = '0;
    line_level_o    = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      for (int index = 0; index < HIST_DEPTH; index++) begin
        hist_sel[line][index]    = '0;
        hist_invert[line][index] = 1'b0;
        hist_osc[line][index]    = 1'b0;
        hist_clear[line][index]  = 1'b1;
      end
    end
  endfunction

  function automatic void record_controls(longint cycle);
    for (int line = 0; line < NUM_LINES; line++) begin
      hist_sel[line][slot(cycle)]    = line_sel_i[line];
      hist_invert[line][slot(cycle)] = line_invert_i[line];
      hist_osc[line][slot(cycle)]    = line_osc_i[line];
      hist_clear[line][slot(cycle)]  = line_clear_i[line];
      if (trace_enable) begin
        out_line($sformatf(
                 "trace control %0d %0d %0d %0d %0d %0d",
                 line,
                 cycle,
                 line_sel_i[line],
                 line_invert_i[line],
                 line_osc_i[line],
                 line_clear_i[line]
                 ));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Captured word
  // --------------------------------------------------------------------------
  // Tap i samples the gated line input at edge_time - tap_sum[i]. The input
  // is rebuilt as a list of transitions over the span the taps and their
  // capture windows can see, and each transition sets the taps below it.
  function automatic word_t line_word(int line, longint edge_index);
    longint edge_time;
    longint half_window;
    longint span_first;
    longint span_last;
    longint span_prior;
    longint first_cycle;
    longint open_cycle;
    longint segment_start;
    longint segment_end;
    longint low;
    longint high;
    longint change_time   [$];
    bit     change_value  [$];
    bit     value;
    bit     start_value;
    int     channel;
    int     index_low;
    int     index_high;
    int     count;
    word_t  word;
    word_t  resolved;
    bit     random_value;
    int     lowest_zero;
    int     highest_one;

    edge_time   = edge_index * period_fs;
    half_window = window_fs / 2;

    if (edge_index > 0 && hist_osc[line][slot(edge_index-1)]) begin
      return low_mask(taps_upto(line, oscillator_phase(edge_index)));
    end
    if (line_closed(line, edge_index - 1)) return '0;

    span_first = edge_time - tap_sum[line][NUM_TAPS-1] - half_window;
    span_last  = edge_time - tap_sum[line][0] + half_window;
    if (span_last > edge_time) span_last = edge_time;
    span_prior  = span_first - 1;

    // Start of the open run of the gate
    first_cycle = floor_div(span_prior - 1, period_fs);
    if (edge_index - first_cycle >= HIST_DEPTH - 1) begin
      if (!depth_reported) log_error("macro model history too short for the tap delays");
      depth_reported = 1'b1;
      first_cycle = edge_index - HIST_DEPTH + 2;
    end
    open_cycle = first_cycle;
    for (longint cycle = edge_index - 1; cycle >= first_cycle; cycle--) begin
      if (line_closed(line, cycle)) begin
        open_cycle = cycle + 1;
        break;
      end
    end

    // Transitions of the gated input within (span_prior, span_last]
    value = (open_cycle > first_cycle) ? 1'b0 : cycle_level(line, first_cycle, span_prior);
    start_value = value;
    for (longint cycle = open_cycle; cycle < edge_index; cycle++) begin
      segment_start = cycle * period_fs + 1;
      segment_end   = (cycle + 1) * period_fs;
      if (segment_start > span_last) break;
      low = span_prior;
      if (segment_start > span_prior) begin
        if (cycle_level(line, cycle, segment_start) != value) begin
          value = !value;
          change_time.push_back(segment_start);
          change_value.push_back(value);
        end
        low = segment_start;
      end
      high       = (segment_end < span_last) ? segment_end : span_last;
      channel    = int'(hist_sel[line][slot(cycle)]);
      index_low  = tb_pins::count_upto(channel, low);
      index_high = tb_pins::count_upto(channel, high);
      for (int index = index_low; index < index_high; index++) begin
        value = !value;
        change_time.push_back(tb_pins::transition_time(channel, index));
        change_value.push_back(value);
      end
    end

    // Deterministic taps
    word = start_value ? '1 : '0;
    foreach (change_time[index]) begin
      count = taps_upto(line, edge_time - change_time[index]);
      if (change_value[index]) word = word | low_mask(count);
      else word = word & ~low_mask(count);
    end

    // Taps inside a capture window resolve at random
    if (window_fs > 0) begin
      resolved    = '0;
      lowest_zero = NUM_TAPS;
      highest_one = -1;
      foreach (change_time[index]) begin
        index_low  = taps_below(line, edge_time - change_time[index] - half_window);
        index_high = taps_upto(line, edge_time - change_time[index] + half_window);
        for (int tap = index_low; tap < index_high; tap++) begin
          if (!resolved[tap]) begin
            resolved[tap] = 1'b1;
            random_value  = rng_bit(RNG_TAP);
            word[tap]     = random_value;
            out_line($sformatf("meta tap %0d %0d %0d %0d", line, edge_index, tap, random_value));
            if (random_value) begin
              tap_ones++;
              if (tap > highest_one) highest_one = tap;
            end else begin
              tap_zeros++;
              if (tap < lowest_zero) lowest_zero = tap;
            end
          end
        end
      end

      // Random zero below a random one
      if (lowest_zero < highest_one) begin
        bubble_words++;
      end
    end
    return word;
  endfunction

  // Word sampled at an edge, presented during the cycle that follows it
  function automatic void present_words(longint edge_index);
    word_t word;
    for (int line = 0; line < NUM_LINES; line++) begin
      word = line_word(line, edge_index);
      line_word_o[line] = word;
      if (trace_enable) begin
        out_line($sformatf("trace word %0d %0d %064x", line, edge_index, word));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Synchronizer inputs
  // --------------------------------------------------------------------------
  // The level port carries what the synchronizer flop at the next sampling
  // edge resolves to, because the offset and the capture window cannot be
  // expressed on a single wire shared by both domains.
  function automatic void present_level(bit phase_shifted, longint edge_index);
    longint sample_time;
    longint seen_time;
    longint half_window;
    longint cycle;
    int     channel;
    bit     value;

    half_window = window_fs / 2;
    sample_time = edge_index * period_fs + (phase_shifted ? period_fs / 4 + skew_fs : 0);
    cycle       = phase_shifted ? edge_index : edge_index - 1;

    for (int line = 0; line < NUM_LINES; line++) begin
      if (cycle < 0) begin
        value = 1'b0;
      end else if (hist_osc[line][slot(cycle)]) begin
        value = oscillator_level(sample_time - offset_fs) ^ hist_invert[line][slot(cycle)];
      end else begin
        channel   = int'(hist_sel[line][slot(cycle)]);
        seen_time = sample_time - offset_fs;
        value     = cycle_level(line, cycle, seen_time);
        if (window_fs > 0 && tb_pins::changes_within(
                channel, seen_time - half_window, seen_time + half_window
            )) begin
          value = rng_bit(RNG_SYNC);
          case ({
            phase_shifted, value
          })
            2'b00: begin
              main_sync_zeros++;
            end
            2'b01: begin
              main_sync_ones++;
            end
            2'b10: begin
              ps_sync_zeros++;
            end
            default: begin
              ps_sync_ones++;
            end
          endcase
          out_line(
              $sformatf(
              "meta sync %s %0d %0d %0d", phase_shifted ? "ps" : "main", line, edge_index, value));
        end
      end
      line_level_o[line] = value;
      if (trace_enable) begin
        out_line(
            $sformatf(
            "trace level %s %0d %0d %0d", phase_shifted ? "ps" : "main", line, edge_index, value));
      end
    end
  endfunction

endmodule
