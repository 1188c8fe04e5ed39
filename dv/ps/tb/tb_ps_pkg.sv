// ============================================================================
// tb_ps_pkg.sv : case file, log and random streams of the PS testbench
// ============================================================================

`timescale 1fs / 1fs

package tb_ps_pkg;

  // --------------------------------------------------------------------------
  // Clock and geometry
  // --------------------------------------------------------------------------
  localparam longint PERIOD_FS = 2_777_778;
  localparam int unsigned INSTANCES = 2;
  localparam longint RESET_CYCLES = 4;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned PINS = 8;
  localparam int unsigned SETS = 64;

  // --------------------------------------------------------------------------
  // Vector and result words of the timing generator
  // --------------------------------------------------------------------------
  localparam int unsigned PIN_CODE_W = 3;
  localparam int unsigned SET_LSB = 24;
  localparam int unsigned SET_W = 6;
  localparam int unsigned END_BIT = 30;
  localparam int unsigned TRIG_BIT = 31;
  localparam int unsigned FAIL_LSB = 0;
  localparam int unsigned COMPARED_LSB = 8;
  localparam int unsigned SEQ_LSB = 16;
  localparam int unsigned SEQ_W = 15;
  localparam int unsigned ERROR_BIT = 31;

  localparam int CODE_CL = 2;
  localparam int CODE_CH = 3;
  localparam int CODE_CM = 4;

  // --------------------------------------------------------------------------
  // Timing generator model figures
  // --------------------------------------------------------------------------
  localparam int unsigned FRAC_W = 16;
  localparam longint PERIOD_T = 64'h1_0000;
  localparam longint PERIOD_LIMIT = 64'hFFFF_FFFF;
  localparam longint TG_LEAD = 6;
  localparam int unsigned TG_FIFO_DEPTH = 16;
  localparam longint TG_ISSUE_DELAY = 3;  // take to earliest issue
  localparam int unsigned TG_FLIGHT_DEPTH = 32;
  localparam longint TG_DRAIN_CYCLES = 8;
  localparam longint TG_INJECT_DELAY = 3;  // issue to detection of an injected error
  localparam int TG_LATENCY_PLAIN = 6;
  localparam int TG_LATENCY_COMPARE = 18;

  // Random streams of each instance
  localparam int unsigned STREAM_READY = 0;
  localparam int unsigned STREAM_LATENCY = 1;
  localparam int unsigned STREAM_FAIL = 2;
  localparam int unsigned STREAMS = 3;

  // --------------------------------------------------------------------------
  // Case contents
  // --------------------------------------------------------------------------
  typedef enum int {
    APB_WRITE,
    APB_READ,
    APB_POLL
  } apb_kind_e;

  typedef struct {
    longint    cycle;
    apb_kind_e kind;
    longint    addr;
    longint    data;
    longint    strb;
    longint    mask;
    int        line_no;
  } apb_cmd_t;

  typedef struct {
    longint cycle;
    longint word;
  } vec_cmd_t;

  typedef struct {
    longint cycle;
    longint length;
  } span_t;

  // The k-th compare of a pin in a timing set and every later one pass
  typedef struct {
    int     pin;
    int     set;
    longint passes_at;
  } status_rule_t;

  typedef enum int {
    SYNC_AND,
    SYNC_LOOP,
    SYNC_LOW
  } sync_e;

  longint case_cycles;
  longint case_seed;
  sync_e sync_mode;
  bit source_stub;
  span_t reset_q[INSTANCES][$];
  apb_cmd_t apb_q[INSTANCES][$];
  vec_cmd_t vec_q[INSTANCES][$];

  // Timing generator model
  longint tg_period[INSTANCES][SETS];
  longint tg_arm_q[INSTANCES][$];
  longint tg_start_q[INSTANCES][$];
  longint tg_abort_q[INSTANCES][$];
  longint tg_reset_q[INSTANCES][$];
  span_t tg_hold_q[INSTANCES][$];
  int tg_auto_level[INSTANCES];
  int tg_ready_percent[INSTANCES];
  int tg_latency_plain[INSTANCES];
  int tg_latency_cmp[INSTANCES];
  int tg_latency_spread[INSTANCES];
  bit tg_underrun_ok[INSTANCES];
  int tg_error_at[INSTANCES][longint];

  // Device model
  longint dev_fail_at[INSTANCES][longint];
  int dev_rate[INSTANCES];
  status_rule_t dev_status_q[INSTANCES][$];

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
    $display("tb_ps_top: fail %s", text);
    log_line({"fail ", text});
  endfunction

  // --------------------------------------------------------------------------
  // Random streams, splitmix64
  // --------------------------------------------------------------------------
  longint unsigned random_state[INSTANCES][STREAMS];

  function automatic void random_seed(longint seed);
    for (int id = 0; id < INSTANCES; id++) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        random_state[id][stream] = longint'(seed) ^ 64'h5053_0001_0000_0000 ^
            (longint'(id * STREAMS + stream) << 40);
      end
    end
  endfunction

  function automatic longint unsigned random_next(int id, int stream);
    longint unsigned z;
    random_state[id][stream] += 64'h9E37_79B9_7F4A_7C15;
    z = random_state[id][stream];
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Uniform in 0 to bound - 1
  function automatic int random_below(int id, int stream, int bound);
    if (bound <= 1) return 0;
    return int'((random_next(id, stream) >> 33) % longint'(bound));
  endfunction

  // --------------------------------------------------------------------------
  // Word fields
  // --------------------------------------------------------------------------
  function automatic int pin_code(logic [WORD_W-1:0] word, int pin);
    return int'(word[pin*PIN_CODE_W+:PIN_CODE_W]);
  endfunction

  function automatic int word_set(logic [WORD_W-1:0] word);
    return int'(word[SET_LSB+:SET_W]);
  endfunction

  function automatic logic [PINS-1:0] compared_mask(logic [WORD_W-1:0] word);
    logic [PINS-1:0] mask;
    int              code;
    mask = '0;
    for (int pin = 0; pin < PINS; pin++) begin
      code      = pin_code(word, pin);
      mask[pin] = code == CODE_CL || code == CODE_CH || code == CODE_CM;
    end
    return mask;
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
      if (character == "_") continue;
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

  // Reads words[first..first+count-1] as numbers, after checking the word count
  function automatic bit read_numbers(int count, output longint values[8], input int first = 1);
    values = '{default: 0};
    if (words.size() != first + count) return 1'b0;
    for (int i = 0; i < count; i++) begin
      if (!parse_number(words[first+i], values[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit in_range(longint value, longint low, longint high);
    return value >= low && value <= high;
  endfunction

  function automatic bit bad_instance(longint value);
    return !in_range(value, 0, INSTANCES - 1);
  endfunction

  // One case line, already split; returns an error text or ""
  function automatic string parse_line(int line_no);
    longint       values   [8];
    apb_cmd_t     transfer;
    vec_cmd_t     vector;
    span_t        span;
    status_rule_t rule;
    int           id;
    string        kind;

    kind = words[0];
    case (kind)
      // Run
      "cycles", "seed": begin
        if (!read_numbers(1, values) || values[0] < 0) return "expects one number of zero or more";
        if (kind == "cycles") case_cycles = values[0];
        else case_seed = values[0];
      end

      "sync": begin
        if (words.size() != 2) return "expects and, loop or low";
        if (words[1] == "and") sync_mode = SYNC_AND;
        else if (words[1] == "loop") sync_mode = SYNC_LOOP;
        else if (words[1] == "low") sync_mode = SYNC_LOW;
        else return "expects and, loop or low";
      end

      "source": begin
        if (words.size() != 2 || (words[1] != "ps" && words[1] != "stub"))
          return "expects ps or stub";
        source_stub = words[1] == "stub";
      end

      "reset": begin
        if (!read_numbers(3, values)) return "expects I C N";
        if (bad_instance(values[0]) || values[1] < 0 || values[2] < 1)
          return "instance, cycle or length out of range";
        span.cycle  = values[1];
        span.length = values[2];
        reset_q[values[0]].push_back(span);
      end

      // APB
      "apb": begin
        if (words.size() == 7 && words[3] == "W") begin
          words.delete(3);
          if (!read_numbers(5, values)) return "expects I C W ADDR DATA STRB";
          transfer.kind = APB_WRITE;
          transfer.data = values[3];
          transfer.strb = values[4];
        end else if (words.size() == 5 && words[3] == "R") begin
          words.delete(3);
          if (!read_numbers(3, values)) return "expects I C R ADDR";
          transfer.kind = APB_READ;
          transfer.data = 0;
          transfer.strb = 0;
        end else begin
          return "expects I C W ADDR DATA STRB or I C R ADDR";
        end
        transfer.mask = 0;
        if (bad_instance(
                values[0]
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

      "poll": begin
        if (!read_numbers(5, values)) return "expects I C ADDR MASK VALUE";
        if (bad_instance(
                values[0]
            ) || values[1] < 0 || !in_range(
                values[2], 0, 16'hFFFF
            ) || !in_range(
                values[3], 0, 32'hFFFF_FFFF
            ) || !in_range(
                values[4], 0, 32'hFFFF_FFFF
            ))
          return "field out of range";
        transfer.kind    = APB_POLL;
        transfer.cycle   = values[1];
        transfer.addr    = values[2];
        transfer.mask    = values[3];
        transfer.data    = values[4];
        transfer.strb    = 0;
        transfer.line_no = line_no;
        apb_q[values[0]].push_back(transfer);
      end

      // Stub vector source
      "vec", "vecs": begin
        if (kind == "vec") begin
          if (!read_numbers(3, values)) return "expects I C WORD";
          values[3] = values[2];
          values[2] = 1;
        end else if (!read_numbers(4, values)) begin
          return "expects I C N WORD";
        end
        if (bad_instance(
                values[0]
            ) || values[1] < 0 || values[2] < 1 || !in_range(
                values[3], 0, 32'hFFFF_FFFF
            ))
          return "field out of range";
        vector.cycle = values[1];
        vector.word  = values[3];
        for (longint i = 0; i < values[2]; i++) vec_q[values[0]].push_back(vector);
      end

      // Timing generator model
      "tg_period": begin
        if (!read_numbers(3, values)) return "expects I SET P";
        if (bad_instance(
                values[0]
            ) || !in_range(
                values[1], 0, SETS - 1
            ) || !in_range(
                values[2], PERIOD_T, PERIOD_LIMIT
            ))
          return "instance, set or period out of range";
        tg_period[values[0]][values[1]] = values[2];
      end

      "tg_arm", "tg_start", "tg_abort", "tg_reset": begin
        if (!read_numbers(2, values)) return "expects I C";
        if (bad_instance(values[0]) || values[1] < 0) return "instance or cycle out of range";
        id = int'(values[0]);
        if (kind == "tg_arm") tg_arm_q[id].push_back(values[1]);
        else if (kind == "tg_start") tg_start_q[id].push_back(values[1]);
        else if (kind == "tg_abort") tg_abort_q[id].push_back(values[1]);
        else tg_reset_q[id].push_back(values[1]);
      end

      "tg_auto": begin
        if (!read_numbers(2, values)) return "expects I LEVEL";
        if (bad_instance(values[0]) || !in_range(values[1], 0, TG_FIFO_DEPTH))
          return "instance or level out of range";
        tg_auto_level[values[0]] = int'(values[1]);
      end

      "tg_ready": begin
        if (!read_numbers(2, values)) return "expects I PERCENT";
        if (bad_instance(values[0]) || !in_range(values[1], 1, 100))
          return "instance or percentage out of range";
        tg_ready_percent[values[0]] = int'(values[1]);
      end

      "tg_hold": begin
        if (!read_numbers(3, values)) return "expects I C N";
        if (bad_instance(values[0]) || values[1] < 0 || values[2] < 1)
          return "instance, cycle or length out of range";
        span.cycle  = values[1];
        span.length = values[2];
        tg_hold_q[values[0]].push_back(span);
      end

      "tg_latency": begin
        if (!read_numbers(4, values)) return "expects I PLAIN COMPARE SPREAD";
        if (bad_instance(
                values[0]
            ) || !in_range(
                values[1], 1, 1000
            ) || !in_range(
                values[2], 1, 1000
            ) || !in_range(
                values[3], 0, 1000
            ))
          return "instance or latency out of range";
        tg_latency_plain[values[0]]  = int'(values[1]);
        tg_latency_cmp[values[0]]    = int'(values[2]);
        tg_latency_spread[values[0]] = int'(values[3]);
      end

      "tg_error": begin
        if (!read_numbers(2, values)) return "expects I V";
        if (bad_instance(values[0]) || values[1] < 0) return "instance or vector out of range";
        if (tg_error_at[values[0]].exists(values[1])) tg_error_at[values[0]][values[1]]++;
        else tg_error_at[values[0]][values[1]] = 1;
      end

      "tg_underrun": begin
        if (!read_numbers(2, values)) return "expects I ALLOW";
        if (bad_instance(values[0]) || !in_range(values[1], 0, 1))
          return "instance or flag out of range";
        tg_underrun_ok[values[0]] = values[1] != 0;
      end

      // Device model
      "dev_fail": begin
        if (!read_numbers(3, values)) return "expects I V MASK";
        if (bad_instance(values[0]) || values[1] < 0 || !in_range(values[2], 0, 255))
          return "instance, vector or mask out of range";
        dev_fail_at[values[0]][values[1]] = values[2];
      end

      "dev_rate": begin
        if (!read_numbers(2, values)) return "expects I PERMILLE";
        if (bad_instance(values[0]) || !in_range(values[1], 0, 1000))
          return "instance or rate out of range";
        dev_rate[values[0]] = int'(values[1]);
      end

      "dev_status": begin
        if (!read_numbers(4, values)) return "expects I PIN SET K";
        if (bad_instance(
                values[0]
            ) || !in_range(
                values[1], 0, PINS - 1
            ) || !in_range(
                values[2], -1, SETS - 1
            ) || values[3] < 1)
          return "instance, pin, set or count out of range";
        rule.pin       = int'(values[1]);
        rule.set       = int'(values[2]);
        rule.passes_at = values[3];
        dev_status_q[values[0]].push_back(rule);
      end

      default: return {"unknown keyword ", kind};
    endcase
    return "";
  endfunction

  function automatic void clear_case();
    case_cycles = 0;
    case_seed   = 1;
    sync_mode   = SYNC_AND;
    source_stub = 1'b0;
    for (int id = 0; id < INSTANCES; id++) begin
      reset_q[id].delete();
      apb_q[id].delete();
      vec_q[id].delete();
      for (int set = 0; set < SETS; set++) tg_period[id][set] = PERIOD_T;
      tg_arm_q[id].delete();
      tg_start_q[id].delete();
      tg_abort_q[id].delete();
      tg_reset_q[id].delete();
      tg_hold_q[id].delete();
      tg_auto_level[id]     = 0;
      tg_ready_percent[id]  = 100;
      tg_latency_plain[id]  = TG_LATENCY_PLAIN;
      tg_latency_cmp[id]    = TG_LATENCY_COMPARE;
      tg_latency_spread[id] = 0;
      tg_underrun_ok[id]    = 1'b0;
      tg_error_at[id].delete();
      dev_fail_at[id].delete();
      dev_rate[id] = 0;
      dev_status_q[id].delete();
    end
  endfunction

  function automatic bit load_case(string path);
    int    fd;
    int    line_no;
    string text;
    string problem;
    bit    cycles_given;

    clear_case();
    cycles_given = 1'b0;
    fd           = $fopen(path, "r");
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
