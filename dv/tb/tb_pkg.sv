// ============================================================================
// tb_pkg.sv : case file, random streams and result log
// ============================================================================

`timescale 1fs / 1fs

package tb_pkg;

  localparam int unsigned TB_LINES = 3;
  localparam int unsigned TB_TAPS = 256;

  // --------------------------------------------------------------------------
  // Timed commands
  // --------------------------------------------------------------------------
  typedef enum int {
    OP_WRITE,
    OP_WRITE_ERR,
    OP_WRITE_STRB,
    OP_READ,
    OP_READ_ERR,
    OP_TRIGGER,
    OP_TREADY,
    OP_RESET_MAIN,
    OP_RESET_PS,
    OP_IRQ,
    OP_END
  } op_e;

  typedef enum int {
    READY_NEVER  = 0,
    READY_ALWAYS = 1,
    READY_RANDOM = 2,
    READY_HOLD   = 3
  } ready_mode_e;

  typedef struct {
    op_e    op;
    longint cycle;
    longint addr;
    longint data;
    longint strb;
    longint mask;
    longint value;
    int     line_no;
  } case_cmd_t;

  // --------------------------------------------------------------------------
  // Case settings
  // --------------------------------------------------------------------------
  localparam longint DEFAULT_PERIOD_FS = 2_777_778;

  longint period_fs = DEFAULT_PERIOD_FS;
  longint window_fs = 0;
  longint offset_fs = 0;
  longint skew_fs = 0;
  longint case_seed = 1;
  int build_coarse_w = -1;
  int build_hits_log2 = -1;
  longint osc_phase0 = 0;
  longint osc_num = 0;
  longint osc_den = 1;
  longint tap_delay[TB_LINES][TB_TAPS];
  longint tap_sum[TB_LINES][TB_TAPS];
  bit tap_given[TB_LINES];
  case_cmd_t commands[$];
  longint end_cycle = -1;

  // --------------------------------------------------------------------------
  // Result log
  // --------------------------------------------------------------------------
  int out_fd = 0;
  int error_count = 0;

  function automatic void out_line(string text);
    if (out_fd != 0) $fdisplay(out_fd, "%s", text);
  endfunction

  function automatic void log_error(string text);
    error_count++;
    $display("tb_top: error %s", text);
    out_line({"error ", text});
  endfunction

  // --------------------------------------------------------------------------
  // Random streams
  // --------------------------------------------------------------------------
  // Each purpose draws from its own splitmix64 stream, so a change in the
  // backpressure pattern does not move the metastable resolutions.
  typedef enum int {
    RNG_TAP   = 0,
    RNG_SYNC  = 1,
    RNG_READY = 2
  } rng_stream_e;

  longint unsigned rng_state[3];

  function automatic void rng_seed(longint seed);
    for (int stream = 0; stream < 3; stream++) begin
      rng_state[stream] = longint'(seed) * 64'hD1B5_4A32_D192_ED03 + 64'(stream + 1);
    end
  endfunction

  function automatic longint unsigned rng_next(rng_stream_e stream);
    longint unsigned mixed;
    rng_state[stream] += 64'h9E37_79B9_7F4A_7C15;
    mixed = rng_state[stream];
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic bit rng_bit(rng_stream_e stream);
    return rng_next(stream) [40];
  endfunction

  // --------------------------------------------------------------------------
  // Parsing
  // --------------------------------------------------------------------------
  string tokens[$];

  function automatic void tokenize(string text);
    string word;
    byte   c;
    tokens.delete();
    word = "";
    for (int i = 0; i < text.len(); i++) begin
      c = text[i];
      if (c == "#") break;
      if (c == " " || c == "\t" || c == "\n" || c == 8'h0D) begin
        if (word.len() > 0) tokens.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) tokens.push_back(word);
  endfunction

  // Decimal, or hexadecimal with 0x, optionally negative
  function automatic bit parse_number(string text, output longint value);
    int     i;
    int     base;
    int     digit;
    bit     negative;
    byte    c;
    longint result;
    value    = 0;
    i        = 0;
    base     = 10;
    negative = 1'b0;
    result   = 0;
    if (text.len() == 0) return 1'b0;
    if (text[0] == "-") begin
      negative = 1'b1;
      i = 1;
    end
    if (text.len() > i + 1 && text[i] == "0" && (text[i+1] == "x" || text[i+1] == "X")) begin
      base = 16;
      i += 2;
    end
    if (i >= text.len()) return 1'b0;
    for (; i < text.len(); i++) begin
      c = text[i];
      if (c >= "0" && c <= "9") digit = c - "0";
      else if (base == 16 && c >= "a" && c <= "f") digit = c - "a" + 10;
      else if (base == 16 && c >= "A" && c <= "F") digit = c - "A" + 10;
      else return 1'b0;
      result = result * base + digit;
    end
    value = negative ? -result : result;
    return 1'b1;
  endfunction

  function automatic bit token_number(int index, output longint value);
    value = 0;
    if (index >= tokens.size()) return 1'b0;
    return parse_number(tokens[index], value);
  endfunction

  // Reads numbers from tokens[first] onwards into a small array
  function automatic bit token_numbers(int first, int count, output longint values[8]);
    values = '{default: 0};
    if (tokens.size() != first + count) return 1'b0;
    for (int i = 0; i < count; i++) begin
      if (!token_number(first + i, values[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit parse_timed(int line_no);
    case_cmd_t command;
    longint    values  [8];
    string     op;

    command = '{
        op: OP_END,
        cycle: 0,
        addr: 0,
        data: 0,
        strb: 'hF,
        mask: 0,
        value: 0,
        line_no: line_no
    };
    if (tokens.size() < 3 || !token_number(1, command.cycle)) return 1'b0;
    op = tokens[2];

    case (op)
      "write", "write_err": begin
        if (!token_numbers(3, 2, values)) return 1'b0;
        command.op   = (op == "write") ? OP_WRITE : OP_WRITE_ERR;
        command.addr = values[0];
        command.data = values[1];
      end
      "write_strb": begin
        if (!token_numbers(3, 3, values)) return 1'b0;
        command.op   = OP_WRITE_STRB;
        command.addr = values[0];
        command.data = values[1];
        command.strb = values[2];
      end
      "read": begin
        if (!token_numbers(3, 3, values)) return 1'b0;
        command.op   = OP_READ;
        command.addr = values[0];
        command.data = values[1];
        command.mask = values[2];
      end
      "read_err": begin
        if (!token_numbers(3, 1, values)) return 1'b0;
        command.op   = OP_READ_ERR;
        command.addr = values[0];
      end
      "trigger": begin
        if (tokens.size() != 3) return 1'b0;
        command.op = OP_TRIGGER;
      end
      "tready": begin
        command.op = OP_TREADY;
        if (tokens.size() == 4 && tokens[3] == "1") command.value = READY_ALWAYS;
        else if (tokens.size() == 4 && tokens[3] == "0") command.value = READY_NEVER;
        else if (tokens.size() == 5 && tokens[3] == "rand") begin
          command.value = READY_RANDOM;
          if (!token_number(4, command.data)) return 1'b0;
          if (command.data < 0 || command.data > 256) return 1'b0;
        end else if (tokens.size() == 7 && tokens[3] == "hold") begin
          // hold <type> <field> <left>
          if (!token_numbers(4, 3, values)) return 1'b0;
          if (values[0] < 0 || values[0] > 15 || values[1] < 0 || values[1] > 15) return 1'b0;
          if (values[2] < 1) return 1'b0;
          command.value = READY_HOLD;
          command.addr  = values[0];
          command.strb  = values[1];
          command.data  = values[2];
        end else return 1'b0;
      end
      "reset": begin
        if (tokens.size() != 5) return 1'b0;
        if (tokens[3] == "main") command.op = OP_RESET_MAIN;
        else if (tokens[3] == "ps") command.op = OP_RESET_PS;
        else return 1'b0;
        if (!token_number(4, command.value) || command.value < 1) return 1'b0;
      end
      "irq": begin
        if (!token_numbers(3, 1, values) || values[0] > 1 || values[0] < 0) return 1'b0;
        command.op    = OP_IRQ;
        command.value = values[0];
      end
      default: return 1'b0;
    endcase

    commands.push_back(command);
    return 1'b1;
  endfunction

  function automatic bit parse_header(int line_no);
    longint values  [8];
    longint line;
    longint channel;
    longint time_fs;
    longint level;
    longint delay;

    case (tokens[0])
      "build": begin
        if (!token_numbers(1, 2, values)) return 1'b0;
        build_coarse_w  = int'(values[0]);
        build_hits_log2 = int'(values[1]);
      end
      "seed": begin
        if (!token_numbers(1, 1, values)) return 1'b0;
        case_seed = values[0];
      end
      "period": begin
        if (!token_numbers(1, 1, values) || values[0] < 64) return 1'b0;
        period_fs = values[0];
      end
      "window": begin
        if (!token_numbers(1, 1, values) || values[0] < 0) return 1'b0;
        window_fs = values[0];
      end
      "offset": begin
        if (!token_numbers(1, 1, values)) return 1'b0;
        offset_fs = values[0];
      end
      "skew": begin
        if (!token_numbers(1, 1, values)) return 1'b0;
        skew_fs = values[0];
      end
      "osc": begin
        if (!token_numbers(1, 3, values) || values[2] <= 0 || values[1] < 0) return 1'b0;
        osc_phase0 = values[0];
        osc_num    = values[1];
        osc_den    = values[2];
      end
      "tap": begin
        if (tokens.size() != TB_TAPS + 2) return 1'b0;
        if (!token_number(1, line) || line < 0 || line >= TB_LINES) return 1'b0;
        for (int tap = 0; tap < TB_TAPS; tap++) begin
          if (!token_number(tap + 2, delay) || delay < 0) return 1'b0;
          tap_delay[line][tap] = delay;
        end
        tap_given[line] = 1'b1;
      end
      "pin": begin
        if (!token_numbers(1, 3, values)) return 1'b0;
        channel = values[0];
        time_fs = values[1];
        level   = values[2];
        if (channel < 0 || channel >= tb_pins::NUM_CHANNELS || level < 0 || level > 1) begin
          return 1'b0;
        end
        tb_pins::add_event(int'(channel), time_fs, bit'(level));
      end
      "end": begin
        if (!token_numbers(1, 1, values)) return 1'b0;
        end_cycle = values[0];
        commands.push_back('{op: OP_END, cycle: values[0], addr: 0, data: 0, strb: 0, mask: 0,
                           value: 0, line_no: line_no});
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit load_case(string path);
    int    fd;
    int    line_no;
    string text;
    bit    ok;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      log_error($sformatf("cannot open case %s", path));
      return 1'b0;
    end

    foreach (tap_given[line]) tap_given[line] = 1'b0;
    line_no = 0;
    ok      = 1'b1;
    while ($fgets(
        text, fd
    ) > 0) begin
      line_no++;
      tokenize(text);
      if (tokens.size() == 0) continue;
      if (tokens[0] == "at") begin
        if (!parse_timed(line_no)) begin
          log_error($sformatf("case line %0d not understood", line_no));
          ok = 1'b0;
        end
      end else if (!parse_header(line_no)) begin
        log_error($sformatf("case line %0d not understood", line_no));
        ok = 1'b0;
      end
    end
    $fclose(fd);

    // Cumulative tap delays
    for (int line = 0; line < TB_LINES; line++) begin
      if (!tap_given[line]) begin
        log_error($sformatf("case gives no tap delays for line %0d", line));
        ok = 1'b0;
      end
      for (int tap = 0; tap < TB_TAPS; tap++) begin
        tap_sum[line][tap] = tap_delay[line][tap] + ((tap > 0) ? tap_sum[line][tap-1] : 0);
      end
    end

    if (end_cycle < 0) begin
      log_error("case has no end command");
      ok = 1'b0;
    end

    tb_pins::finalize();
    rng_seed(case_seed);
    return ok;
  endfunction

endpackage
