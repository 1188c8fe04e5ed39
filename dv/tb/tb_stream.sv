// ============================================================================
// tb_stream.sv : result stream sink with seeded backpressure
// ============================================================================

`timescale 1fs / 1fs

module tb_stream
  import tb_pkg::*;
(
    input  logic        tvalid_i,
    output logic        tready_o,
    input  logic [63:0] tdata_i,
    input  logic        tlast_i
);

  ready_mode_e        mode;
  int                 probability;
  bit                 stalled_q;
  logic        [63:0] data_q;
  logic               last_q;
  longint             beats;

  // Hold target, and the beats of the followed record not yet accepted
  // (negative while no record is followed)
  logic        [ 3:0] hold_type;
  logic        [ 3:0] hold_field;
  longint             hold_left;
  longint             hold_remaining;
  bit                 header_next;

  function automatic void init();
    mode           = READY_ALWAYS;
    probability    = 256;
    stalled_q      = 1'b0;
    data_q         = '0;
    last_q         = 1'b0;
    beats          = 0;
    tready_o       = 1'b1;
    hold_type      = '0;
    hold_field     = '0;
    hold_left      = 0;
    hold_remaining = -1;
    header_next    = 1'b1;
  endfunction

  function automatic void set_policy(longint mode_value, longint amount, longint kind,
                                     longint field);
    mode           = ready_mode_e'(mode_value);
    probability    = int'(amount);
    hold_type      = 4'(kind);
    hold_field     = 4'(field);
    hold_left      = amount;
    hold_remaining = -1;
  endfunction

  // The first record whose header is accepted after the hold command is
  // followed. TREADY falls in the cycle after it is left with hold_left beats.
  function automatic void follow_hold(longint cycle);
    if (header_next && hold_remaining < 0) begin
      if (tdata_i[63:60] == hold_type && tdata_i[59:56] == hold_field) begin
        hold_remaining = longint'(tdata_i[31:23]);
      end
    end else if (hold_remaining > 0) begin
      hold_remaining--;
    end
    if (hold_remaining >= 0 && hold_remaining <= hold_left) begin
      mode = READY_NEVER;
      out_line($sformatf("hold %0d", cycle + 1));
    end
  endfunction

  // Called after each clock edge
  function automatic void drive();
    case (mode)
      READY_NEVER:  tready_o = 1'b0;
      READY_RANDOM: tready_o = (rng_next(RNG_READY) % 256) < longint'(probability);
      READY_HOLD:   tready_o = 1'b1;
      default:      tready_o = 1'b1;
    endcase
  endfunction

  // Called late in each cycle. A beat offered and not taken must stay
  // unchanged until taken, unless a main reset intervened.
  function automatic void sample (longint cycle, bit reset_seen);
    if (stalled_q && !reset_seen) begin
      if (!tvalid_i) begin
        log_error($sformatf("stream tvalid dropped before acceptance in cycle %0d", cycle));
      end else if (tdata_i != data_q || tlast_i != last_q) begin
        log_error($sformatf("stream beat changed before acceptance in cycle %0d", cycle));
      end
    end

    // A main reset cuts the record in flight, so the next beat is a header
    if (reset_seen) begin
      header_next    = 1'b1;
      hold_remaining = -1;
    end

    if (tvalid_i && tready_o) begin
      out_line($sformatf("beat %0d %016x %0d", cycle, tdata_i, tlast_i));
      beats++;
      if (mode == READY_HOLD) follow_hold(cycle);
      header_next = tlast_i;
    end

    stalled_q = tvalid_i && !tready_o;
    data_q    = tdata_i;
    last_q    = tlast_i;
  endfunction

endmodule
