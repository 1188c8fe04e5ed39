// ============================================================================
// tb_tg_macro.sv : timing macro, fixture and device of one instance
// ============================================================================

`timescale 1fs / 1fs

module tb_tg_macro
  import tmu_tg_pkg::*;
  import tb_tg_pkg::*;
#(
    parameter int unsigned INSTANCE = 0
) (
    input  tg_event_t  [TG_PINS-1:0][TG_CHANS-1:0] event_i,
    input  tg_event_t                              ref_event_i,
    input  fixture_e                               fixture_i,
    output tg_return_t [TG_PINS-1:0][TG_LANES-1:0] return_o
);

  // A compare waiting for its return cycle
  typedef struct {
    longint due;
    int     pin;
    int     lane;
    bit     window;
    longint time_fs;
  } compare_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  change_t  driver_q   [TG_PINS][$];
  change_t  device_wave[TG_PINS][$];
  change_t  route_q[$];
  longint   opening_q  [TG_PINS][$];
  compare_t compare_q[$];
  fixture_e route_last;

  function automatic void init();
    for (int pin = 0; pin < TG_PINS; pin++) begin
      driver_q[pin].delete();
      opening_q[pin].delete();
      device_wave[pin] = device_q[INSTANCE][pin];
    end
    route_q.delete();
    compare_q.delete();
    route_last = FIX_NORMAL;
    return_o   = '0;
  endfunction

  // --------------------------------------------------------------------------
  // Pin level at the device plane
  // --------------------------------------------------------------------------
  function automatic int driven_level(int action, int released_level);
    if (action == int'(ACT_LOW)) return LEVEL_LOW;
    if (action == int'(ACT_HIGH)) return LEVEL_HIGH;
    return released_level;
  endfunction

  // Level seen by the comparators of a pin
  function automatic int level_at(int pin, longint time_fs);
    int route;
    int action;
    route  = value_at(route_q, time_fs, int'(FIX_NORMAL));
    action = value_at(driver_q[pin], time_fs, int'(ACT_OFF));
    if (route == int'(FIX_REFERENCE)) return value_at(reference_q, time_fs, LEVEL_LOW);
    if (route == int'(FIX_LOOPBACK)) return driven_level(action, LEVEL_MID);
    if (route == int'(FIX_NORMAL)) begin
      return driven_level(action, value_at(device_wave[pin], time_fs, LEVEL_MID));
    end
    return LEVEL_MID;
  endfunction

  // Any comparator change in (open_fs, close_fs]
  function automatic bit glitch_between(int pin, longint open_fs, longint close_fs);
    longint times    [$];
    int     level;
    int     previous;
    changes_between(driver_q[pin], open_fs, close_fs, times);
    changes_between(device_wave[pin], open_fs, close_fs, times);
    changes_between(route_q, open_fs, close_fs, times);
    changes_between(reference_q, open_fs, close_fs, times);
    times.sort();
    previous = level_at(pin, open_fs);
    foreach (times[i]) begin
      level = level_at(pin, times[i]);
      if (level != previous) return 1'b1;
      previous = level;
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Events, late in each cycle
  // --------------------------------------------------------------------------
  function automatic void add_compare(longint cycle, int pin, int lane, bit window,
                                      longint time_fs);
    compare_t compare;
    compare.due     = cycle + RETURN_LAT;
    compare.pin     = pin;
    compare.lane    = lane;
    compare.window  = window;
    compare.time_fs = time_fs;
    compare_q.push_back(compare);
  endfunction

  function automatic void add_opening(int pin, longint time_fs);
    int index;
    index = opening_q[pin].size();
    while (index > 0 && opening_q[pin][index-1] > time_fs) index--;
    opening_q[pin].insert(index, time_fs);
  endfunction

  function automatic void sample (longint cycle);
    tg_event_t event_word;
    longint    nominal_fs;
    longint    actual_fs;

    // Fixture route, switched with the macro delay of the events
    if (fixture_i != route_last) begin
      route_last = fixture_i;
      insert_change(route_q, cycle * PERIOD_FS + MACRO_DELAY_FS, int'(fixture_i));
    end

    // Pin channels
    for (int pin = 0; pin < TG_PINS; pin++) begin
      for (int chan = 0; chan < TG_CHANS; chan++) begin
        event_word = event_i[pin][chan];
        if (!event_word.valid) continue;
        nominal_fs = event_time_fs(cycle, int'(event_word.code)) + skew_fs[INSTANCE][pin][chan];
        actual_fs  = nominal_fs + jitter_fs();
        log_line($sformatf(
                 "ev %0d %0d %0d %0d %0d %0d",
                 INSTANCE,
                 cycle,
                 pin,
                 chan,
                 event_word.code,
                 event_word.action
                 ));
        log_line($sformatf("edge %0d %0d %0d %0d", INSTANCE, pin, chan, nominal_fs));

        if (chan <= int'(CH_E3)) begin
          insert_change(driver_q[pin], actual_fs, int'(event_word.action));
        end else if (event_word.action == ACT_STROBE) begin
          add_compare(cycle, pin, (chan == int'(CH_C0)) ? int'(LANE_C0) : int'(LANE_C1), 1'b0,
                      actual_fs);
        end else if (chan == int'(CH_C0) && event_word.action == ACT_OPEN) begin
          add_opening(pin, actual_fs);
        end else if (chan == int'(CH_C1) && event_word.action == ACT_CLOSE) begin
          add_compare(cycle, pin, int'(LANE_C1), 1'b1, actual_fs);
        end
      end
    end

    // Reference channel, no skew
    if (ref_event_i.valid) begin
      nominal_fs = event_time_fs(cycle, int'(ref_event_i.code));
      actual_fs  = nominal_fs + jitter_fs();
      log_line($sformatf(
               "ref %0d %0d %0d %0d", INSTANCE, cycle, ref_event_i.code, ref_event_i.action));
      log_line($sformatf("edge %0d -1 0 %0d", INSTANCE, nominal_fs));
      insert_change(reference_q, actual_fs,
                    (ref_event_i.action == ACT_HIGH) ? LEVEL_HIGH : LEVEL_LOW);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Returns, early in each cycle
  // --------------------------------------------------------------------------
  // A closing takes the latest opening at or before it and drops older ones,
  // so an opening left over from an aborted run is never paired. A closing
  // placed before its opening takes the oldest opening and sees no glitch.
  function automatic tg_return_t window_return(int pin, longint close_fs);
    tg_return_t result;
    longint     open_fs;
    int         taken;
    int         level;
    taken = -1;
    foreach (opening_q[pin][i]) begin
      if (opening_q[pin][i] <= close_fs) taken = i;
    end
    result = '0;
    if (taken >= 0) begin
      open_fs = opening_q[pin][taken];
      for (int i = 0; i <= taken; i++) void'(opening_q[pin].pop_front());
      result.glitch = glitch_between(pin, open_fs, close_fs);
    end else if (opening_q[pin].size() > 0) begin
      void'(opening_q[pin].pop_front());
    end
    level       = level_at(pin, close_fs);
    result.high = (level == LEVEL_HIGH);
    result.low  = (level == LEVEL_LOW);
    return result;
  endfunction

  function automatic void drive(longint cycle);
    tg_return_t result;
    compare_t   compare;
    longint     key;
    int         bits;

    return_o = '0;

    // Compares due in this cycle
    while (compare_q.size() > 0 && compare_q[0].due <= cycle) begin
      compare = compare_q.pop_front();
      key     = return_key(INSTANCE, compare.pin, compare.lane, cycle);
      if (compare.window) begin
        result = window_return(compare.pin, compare.time_fs);
      end else begin
        result      = '0;
        result.high = (level_at(compare.pin, compare.time_fs) == LEVEL_HIGH);
        result.low  = (level_at(compare.pin, compare.time_fs) == LEVEL_LOW);
      end
      result.valid = 1'b1;
      if (!drop_at.exists(key)) return_o[compare.pin][compare.lane] = result;
    end

    // Injected returns replace the bits of a real one
    for (int pin = 0; pin < TG_PINS; pin++) begin
      for (int lane = 0; lane < TG_LANES; lane++) begin
        key = return_key(INSTANCE, pin, lane, cycle);
        if (spurious_at.exists(key)) begin
          bits                = spurious_at[key];
          result.valid        = 1'b1;
          result.high         = bits[2];
          result.low          = bits[1];
          result.glitch       = bits[0];
          return_o[pin][lane] = result;
        end
        if (return_o[pin][lane].valid) begin
          log_line($sformatf(
                   "ret %0d %0d %0d %0d %0d %0d %0d",
                   INSTANCE,
                   cycle,
                   pin,
                   lane,
                   return_o[pin][lane].high,
                   return_o[pin][lane].low,
                   return_o[pin][lane].glitch
                   ));
        end
      end
    end
  endfunction

endmodule
