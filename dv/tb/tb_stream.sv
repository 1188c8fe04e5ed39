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

  function automatic void init();
    mode        = READY_ALWAYS;
    probability = 256;
    stalled_q   = 1'b0;
    data_q      = '0;
    last_q      = 1'b0;
    beats       = 0;
    tready_o    = 1'b1;
  endfunction

  function automatic void set_policy(longint mode_value, longint probability_value);
    mode        = ready_mode_e'(mode_value);
    probability = int'(probability_value);
  endfunction

  // Called after each clock edge
  function automatic void drive();
    case (mode)
      READY_NEVER:  tready_o = 1'b0;
      READY_RANDOM: tready_o = (rng_next(RNG_READY) % 256) < longint'(probability);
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

    if (tvalid_i && tready_o) begin
      out_line($sformatf("beat %0d %016x %0d", cycle, tdata_i, tlast_i));
      beats++;
    end

    stalled_q = tvalid_i && !tready_o;
    data_q    = tdata_i;
    last_q    = tlast_i;
  endfunction

endmodule
