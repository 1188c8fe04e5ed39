// ============================================================================
// tb_tg_pkg.sv : case file, log and jitter of the TG testbench
// ============================================================================

`timescale 1fs / 1fs

package tb_tg_pkg;

  import tmu_tg_pkg::*;

  // --------------------------------------------------------------------------
  // Clock and device plane
  // --------------------------------------------------------------------------
  localparam longint PERIOD_FS = 2_777_778;
  localparam longint MACRO_DELAY_FS = 1_000_000;
  localparam longint VERNIER_STEPS = 256;
  localparam int unsigned INSTANCES = 2;
  localparam longint RESET_CYCLES = 4;

  // Pin levels, numbered as in the case file
  localparam int LEVEL_LOW = 0;
  localparam int LEVEL_HIGH = 1;
  localparam int LEVEL_MID = 2;

  // --------------------------------------------------------------------------
  // Case contents
  // --------------------------------------------------------------------------
  typedef struct {
    longint cycle;
    bit     write;
    longint addr;
    longint data;
    longint strb;
    int     line_no;
  } apb_cmd_t;

  typedef struct {
    longint cycle;
    longint word;
  } vec_cmd_t;

  typedef struct {
    longint cycle;
    longint length;
  } reset_cmd_t;

  // One step of a waveform: value from time_fs on
  typedef struct {
    longint time_fs;
    int     value;
  } change_t;

  longint case_cycles;
  longint case_seed;
  longint case_jitter_fs;
  longint skew_fs[INSTANCES][TG_PINS][TG_CHANS];
  change_t device_q[INSTANCES][TG_PINS][$];
  reset_cmd_t reset_q[INSTANCES][$];
  apb_cmd_t apb_q[INSTANCES][$];
  vec_cmd_t vec_q[INSTANCES][$];
  bit start_at[longint];
  bit drop_at[longint];
  int spurious_at[longint];

  // Shared reference line, driven by the ref events of every instance
  change_t reference_q[$];

  // Key of one return slot: instance, pin, lane and cycle
  function automatic longint return_key(int instance_id, int pin, int lane, longint cycle);
    return ((cycle * INSTANCES + longint'(instance_id)) * TG_PINS + longint'(pin)) * TG_LANES +
        longint'(lane);
  endfunction

  // --------------------------------------------------------------------------
  // Log
  // --------------------------------------------------------------------------
  int log_fd = 0;
  int fail_count = 0;

  function automatic void log_line(string text);
    if (log_fd != 0) $fdisplay(log_fd, "%s", text);
  endfunction

  function automatic void log_fail(string text);
    fail_count++;
    $display("tb_tg_top: fail %s", text);
    log_line({"fail ", text});
  endfunction

  // --------------------------------------------------------------------------
  // Jitter
  // --------------------------------------------------------------------------
  longint unsigned jitter_state;

  function automatic void jitter_seed(longint seed);
    jitter_state = longint'(seed) ^ 64'h5447_0001_0000_0000;
  endfunction

  // splitmix64
  function automatic longint unsigned jitter_next();
    longint unsigned z;
    jitter_state += 64'h9E37_79B9_7F4A_7C15;
    z = jitter_state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Open interval (0, 1), so the logarithm below stays finite
  function automatic real jitter_uniform();
    return (real'(jitter_next() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  // Box-Muller, one draw per edge
  function automatic longint jitter_fs();
    real radius;
    real angle;
    if (case_jitter_fs == 0) return 0;
    radius = $sqrt(-2.0 * $ln(jitter_uniform()));
    angle  = 6.283185307179586 * jitter_uniform();
    return longint'(real'(case_jitter_fs) * radius * $cos(angle));
  endfunction

  // Device-plane time of an event before skew and jitter
  function automatic longint event_time_fs(longint cycle, int code);
    return cycle * PERIOD_FS + (longint'(code) * PERIOD_FS + VERNIER_STEPS / 2) / VERNIER_STEPS +
        MACRO_DELAY_FS;
  endfunction

  // --------------------------------------------------------------------------
  // Waveform lists, sorted by time
  // --------------------------------------------------------------------------
  // A change at the same time as an earlier one is placed after it.
  function automatic void insert_change(ref change_t waveform[$], input longint time_fs,
                                        input int value);
    int index;
    change_t change;
    change.time_fs = time_fs;
    change.value   = value;
    index          = waveform.size();
    while (index > 0 && waveform[index-1].time_fs > time_fs) index--;
    waveform.insert(index, change);
  endfunction

  // Number of changes at or before time_fs
  function automatic int changes_until(ref change_t waveform[$], input longint time_fs);
    int low;
    int high;
    int middle;
    low  = 0;
    high = waveform.size();
    while (low < high) begin
      middle = (low + high) / 2;
      if (waveform[middle].time_fs <= time_fs) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  function automatic int value_at(ref change_t waveform[$], input longint time_fs,
                                  input int initial_value);
    int count;
    count = changes_until(waveform, time_fs);
    return (count == 0) ? initial_value : waveform[count-1].value;
  endfunction

  // Appends the change times in (after_fs, until_fs]
  function automatic void changes_between(ref change_t waveform[$], input longint after_fs,
                                          input longint until_fs, ref longint times[$]);
    for (int i = changes_until(waveform, after_fs); i < waveform.size(); i++) begin
      if (waveform[i].time_fs > until_fs) break;
      times.push_back(waveform[i].time_fs);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Case file
  // --------------------------------------------------------------------------
  string words[$];

  function automatic void split_words(string text);
    int  first;
    byte character;
    words.delete();
    first = -1;
    for (int i = 0; i <= text.len(); i++) begin
      character = (i < text.len()) ? text[i] : 8'h20;
      if (character == "#") character = 8'h20;
      if (character == " " || character == "\t" || character == "\n" || character == 8'h0D) begin
        if (first >= 0) words.push_back(text.substr(first, i - 1));
        first = -1;
      end else if (first < 0) begin
        first = i;
      end
      if (i < text.len() && text[i] == "#") break;
    end
  endfunction

  // Decimal, optionally negative, or hexadecimal written 0x...
  function automatic bit parse_number(string text, output longint value);
    longint result;
    int     index;
    int     base;
    int     digit;
    bit     negative;
    byte    character;
    value    = 0;
    result   = 0;
    index    = 0;
    base     = 10;
    negative = 1'b0;
    if (text.len() == 0) return 1'b0;
    if (text[0] == "-") begin
      negative = 1'b1;
      index    = 1;
    end
    if (text.len() > index + 1 && text[index] == "0" &&
        (text[index+1] == "x" || text[index+1] == "X")) begin
      base  = 16;
      index = index + 2;
    end
    if (index >= text.len()) return 1'b0;
    for (; index < text.len(); index++) begin
      character = text[index];
      if (character >= "0" && character <= "9") digit = int'(character - "0");
      else if (base == 16 && character >= "a" && character <= "f")
        digit = int'(character - "a") + 10;
      else if (base == 16 && character >= "A" && character <= "F")
        digit = int'(character - "A") + 10;
      else return 1'b0;
      result = result * base + longint'(digit);
    end
    value = negative ? -result : result;
    return 1'b1;
  endfunction

  // Reads words[1..count] as numbers, after checking the word count
  function automatic bit read_numbers(int count, output longint values[8]);
    values = '{default: 0};
    if (words.size() != count + 1) return 1'b0;
    for (int i = 0; i < count; i++) begin
      if (!parse_number(words[i+1], values[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit in_range(longint value, longint low, longint high);
    return value >= low && value <= high;
  endfunction

  // One case line, already split; returns an error text or ""
  function automatic string parse_line(int line_no);
    longint     values   [8];
    apb_cmd_t   transfer;
    vec_cmd_t   vector;
    reset_cmd_t reset;
    change_t    change;
    longint     last_fs;
    string      kind;

    kind = words[0];
    case (kind)
      "cycles", "seed", "jitter": begin
        if (!read_numbers(1, values) || values[0] < 0) return "expects one number of zero or more";
        if (kind == "cycles") case_cycles = values[0];
        else if (kind == "seed") case_seed = values[0];
        else case_jitter_fs = values[0];
      end

      "skew": begin
        if (!read_numbers(4, values)) return "expects I P C FS";
        if (!in_range(
                values[0], 0, INSTANCES - 1
            ) || !in_range(
                values[1], 0, TG_PINS - 1
            ) || !in_range(
                values[2], 0, TG_CHANS - 1
            ))
          return "instance, pin or channel out of range";
        skew_fs[values[0]][values[1]][values[2]] = values[3];
      end

      "device": begin
        if (!read_numbers(4, values)) return "expects I P FS LEVEL";
        if (!in_range(
                values[0], 0, INSTANCES - 1
            ) || !in_range(
                values[1], 0, TG_PINS - 1
            ) || !in_range(
                values[3], LEVEL_LOW, LEVEL_MID
            ))
          return "instance, pin or level out of range";
        last_fs = (device_q[values[0]][values[1]].size() == 0) ? values[2] :
            device_q[values[0]][values[1]][$].time_fs;
        if (values[2] < last_fs) return "device lines of one pin out of time order";
        change.time_fs = values[2];
        change.value   = int'(values[3]);
        device_q[values[0]][values[1]].push_back(change);
      end

      "reset": begin
        if (!read_numbers(3, values)) return "expects I C N";
        if (!in_range(values[0], 0, INSTANCES - 1) || values[1] < 0 || values[2] < 1)
          return "instance, cycle or length out of range";
        reset.cycle  = values[1];
        reset.length = values[2];
        reset_q[values[0]].push_back(reset);
      end

      "apb": begin
        if (words.size() == 7 && words[3] == "W") begin
          words.delete(3);
          if (!read_numbers(5, values)) return "expects I C W ADDR DATA STRB";
          transfer.write = 1'b1;
          transfer.data  = values[3];
          transfer.strb  = values[4];
        end else if (words.size() == 5 && words[3] == "R") begin
          words.delete(3);
          if (!read_numbers(3, values)) return "expects I C R ADDR";
          transfer.write = 1'b0;
          transfer.data  = 0;
          transfer.strb  = 0;
        end else begin
          return "expects I C W ADDR DATA STRB or I C R ADDR";
        end
        if (!in_range(
                values[0], 0, INSTANCES - 1
            ) || values[1] < 0 || !in_range(
                values[2], 0, 16'hFFFF
            ) || !in_range(
                transfer.data, 0, 32'hFFFF_FFFF
            ) || !in_range(
                transfer.strb, 0, 15
            ))
          return "field out of range";
        transfer.cycle   = values[1];
        transfer.addr    = values[2];
        transfer.line_no = line_no;
        apb_q[values[0]].push_back(transfer);
      end

      "vec": begin
        if (!read_numbers(3, values)) return "expects I C WORD";
        if (!in_range(
                values[0], 0, INSTANCES - 1
            ) || values[1] < 0 || !in_range(
                values[2], 0, 32'hFFFF_FFFF
            ))
          return "field out of range";
        vector.cycle = values[1];
        vector.word  = values[2];
        vec_q[values[0]].push_back(vector);
      end

      "start": begin
        if (!read_numbers(1, values) || values[0] < 0) return "expects C";
        start_at[values[0]] = 1'b1;
      end

      "drop": begin
        if (!read_numbers(4, values)) return "expects I P L C";
        if (!in_range(
                values[0], 0, INSTANCES - 1
            ) || !in_range(
                values[1], 0, TG_PINS - 1
            ) || !in_range(
                values[2], 0, TG_LANES - 1
            ) || values[3] < 0)
          return "field out of range";
        drop_at[return_key(int'(values[0]), int'(values[1]), int'(values[2]), values[3])] = 1'b1;
      end

      "spurious": begin
        if (!read_numbers(7, values)) return "expects I P L C H LO G";
        if (!in_range(
                values[0], 0, INSTANCES - 1
            ) || !in_range(
                values[1], 0, TG_PINS - 1
            ) || !in_range(
                values[2], 0, TG_LANES - 1
            ) || values[3] < 0 || !in_range(
                values[4], 0, 1
            ) || !in_range(
                values[5], 0, 1
            ) || !in_range(
                values[6], 0, 1
            ))
          return "field out of range";
        spurious_at[return_key(int'(values[0]), int'(values[1]), int'(values[2]), values[3])] =
            int'(values[4] * 4 + values[5] * 2 + values[6]);
      end

      default: return {"unknown keyword ", kind};
    endcase
    return "";
  endfunction

  function automatic bit load_case(string path);
    int    fd;
    int    line_no;
    string text;
    string problem;
    bit    cycles_given;

    case_cycles    = 0;
    case_seed      = 1;
    case_jitter_fs = 0;
    cycles_given   = 1'b0;
    fd             = $fopen(path, "r");
    if (fd == 0) begin
      log_fail({"cannot open case ", path});
      return 1'b0;
    end
    line_no = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      line_no++;
      split_words(text);
      if (words.size() == 0) continue;
      if (words[0] == "cycles") cycles_given = 1'b1;
      problem = parse_line(line_no);
      if (problem != "") begin
        log_fail($sformatf("case line %0d: %s", line_no, problem));
        $fclose(fd);
        return 1'b0;
      end
    end
    $fclose(fd);
    if (!cycles_given) begin
      log_fail("case has no cycles line");
      return 1'b0;
    end
    return 1'b1;
  endfunction

endpackage
