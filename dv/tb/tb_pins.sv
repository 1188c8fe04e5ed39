// ============================================================================
// tb_pins.sv : comparator channel waveforms of the testbench
// ============================================================================

`timescale 1fs / 1fs

package tb_pins;

  localparam int unsigned NUM_CHANNELS = 16;

  typedef struct {
    longint time_fs;
    bit     level;
  } pin_event_t;

  // Raw events in file order, then sorted transition times per channel
  pin_event_t raw_events[NUM_CHANNELS][$];
  longint transitions[NUM_CHANNELS][$];

  function automatic void add_event(int channel, longint time_fs, bit level);
    pin_event_t item;
    item.time_fs = time_fs;
    item.level   = level;
    raw_events[channel].push_back(item);
  endfunction

  // Stable merge sort by time, so events at one time keep their file order
  function automatic void sort_events(int channel);
    pin_event_t work   [$];
    pin_event_t merged [$];
    int         count;
    int         width;
    int         left;
    int         middle;
    int         right;
    int         i;
    int         j;

    work  = raw_events[channel];
    count = work.size();
    width = 1;
    while (width < count) begin
      merged.delete();
      left = 0;
      while (left < count) begin
        middle = (left + width < count) ? left + width : count;
        right  = (left + 2 * width < count) ? left + 2 * width : count;
        i      = left;
        j      = middle;
        while (i < middle || j < right) begin
          if (j >= right || (i < middle && work[i].time_fs <= work[j].time_fs)) begin
            merged.push_back(work[i]);
            i++;
          end else begin
            merged.push_back(work[j]);
            j++;
          end
        end
        left = right;
      end
      work  = merged;
      width = width * 2;
    end
    raw_events[channel] = work;
  endfunction

  // Every channel starts low. Events that do not change the level are
  // dropped, and two changes at one time cancel, so levels alternate.
  function automatic void finalize();
    bit level;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      sort_events(channel);
      transitions[channel].delete();
      level = 1'b0;
      foreach (raw_events[channel][index]) begin
        if (raw_events[channel][index].level != level) begin
          if (transitions[channel].size() > 0 &&
              transitions[channel][$] == raw_events[channel][index].time_fs) begin
            void'(transitions[channel].pop_back());
          end else begin
            transitions[channel].push_back(raw_events[channel][index].time_fs);
          end
          level = raw_events[channel][index].level;
        end
      end
      raw_events[channel].delete();
    end
  endfunction

  // Number of transitions at or before a time
  function automatic int count_upto(int channel, longint time_fs);
    int low;
    int high;
    int middle;
    low  = 0;
    high = transitions[channel].size();
    while (low < high) begin
      middle = (low + high) / 2;
      if (transitions[channel][middle] <= time_fs) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  function automatic bit level_at(int channel, longint time_fs);
    return bit'(count_upto(channel, time_fs) & 1);
  endfunction

  function automatic longint transition_time(int channel, int index);
    return transitions[channel][index];
  endfunction

  // True when the channel changes within [first, last]
  function automatic bit changes_within(int channel, longint first, longint last);
    return count_upto(channel, last) != count_upto(channel, first - 1);
  endfunction

endpackage
