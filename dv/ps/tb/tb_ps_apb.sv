// ============================================================================
// tb_ps_apb.sv : APB4 master of one sequencer
// ============================================================================

`timescale 1fs / 1fs

module tb_ps_apb
  import tb_ps_pkg::*;
#(
  parameter int unsigned INSTANCE = 0
) (
  output logic                    psel_o,
  output logic                    penable_o,
  output logic                    pwrite_o,
  output logic [  APB_ADDR_W-1:0] paddr_o,
  output logic [  APB_DATA_W-1:0] pwdata_o,
  output logic [APB_DATA_W/8-1:0] pstrb_o,
  output logic [             2:0] pprot_o,
  input  logic                    pready_i,
  input  logic [  APB_DATA_W-1:0] prdata_i,
  input  logic                    pslverr_i
);

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS,
    APB_DONE
  } apb_state_e;

  apb_state_e state;
  apb_cmd_t   current;
  int         next_index;
  bit         repeat_poll;

  function automatic void init();
    state       = APB_IDLE;
    next_index  = 0;
    repeat_poll = 1'b0;
    psel_o      = 1'b0;
    penable_o   = 1'b0;
    pwrite_o    = 1'b0;
    paddr_o     = '0;
    pwdata_o    = '0;
    pstrb_o     = '0;
    pprot_o     = '0;
  endfunction

  // A transfer still open, a poll not yet satisfied, or one not yet started
  function automatic bit pending();
    return state == APB_SETUP || state == APB_ACCESS || repeat_poll ||
        next_index < apb_q[INSTANCE].size();
  endfunction

  function automatic int pending_line();
    if (state != APB_IDLE || repeat_poll) return current.line_no;
    return apb_q[INSTANCE][next_index].line_no;
  endfunction

  // Early in each cycle
  function automatic void drive(longint cycle);
    case (state)
      APB_SETUP: begin
        penable_o = 1'b1;
        state     = APB_ACCESS;
      end
      APB_DONE: begin
        psel_o    = 1'b0;
        penable_o = 1'b0;
        pwrite_o  = 1'b0;
        pwdata_o  = '0;
        pstrb_o   = '0;
        state     = APB_IDLE;
      end
      default: ;
    endcase

    // Setup phase of the next transfer, or of the same poll again
    if (state == APB_IDLE && (repeat_poll || next_index < apb_q[INSTANCE].size() &&
                              apb_q[INSTANCE][next_index].cycle <= cycle)) begin
      if (!repeat_poll) begin
        current = apb_q[INSTANCE][next_index];
        next_index++;
      end
      repeat_poll = 1'b0;
      state       = APB_SETUP;
      psel_o      = 1'b1;
      penable_o   = 1'b0;
      pwrite_o    = current.kind == APB_WRITE;
      paddr_o     = APB_ADDR_W'(current.addr);
      pwdata_o    = current.kind == APB_WRITE ? APB_DATA_W'(current.data) : '0;
      pstrb_o     = (APB_DATA_W / 8)'(current.strb);
    end
  endfunction

  // Late in each cycle; the transfer completes at the next edge
  function automatic void sample (longint cycle);
    if (state != APB_ACCESS || !pready_i) return;
    state = APB_DONE;
    log_line($sformatf(
             "apb %0d %0d %s 0x%04x 0x%08x %0d 0x%08x %0d",
             INSTANCE,
             cycle,
             pwrite_o ? "W" : "R",
             paddr_o,
             pwdata_o,
             pstrb_o,
             prdata_i,
             pslverr_i
             ));
    if (current.kind == APB_POLL) begin
      repeat_poll = (longint'(prdata_i) & current.mask) != current.data;
    end
  endfunction

endmodule
