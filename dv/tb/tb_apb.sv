// ============================================================================
// tb_apb.sv : APB4 master executing case transfers
// ============================================================================

`timescale 1fs / 1fs

module tb_apb
  import tmu_pkg::*;
  import tb_pkg::*;
(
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
  case_cmd_t  current;
  bit         wait_reported;

  function automatic void init();
    state         = APB_IDLE;
    wait_reported = 1'b0;
    psel_o        = 1'b0;
    penable_o     = 1'b0;
    pwrite_o      = 1'b0;
    paddr_o       = '0;
    pwdata_o      = '0;
    pstrb_o       = '0;
    pprot_o       = '0;
  endfunction

  function automatic bit busy();
    return (state == APB_SETUP) || (state == APB_ACCESS);
  endfunction

  function automatic bit is_write(op_e op);
    return (op == OP_WRITE) || (op == OP_WRITE_ERR) || (op == OP_WRITE_STRB);
  endfunction

  // Setup phase in the current cycle
  function automatic void start(case_cmd_t command);
    current       = command;
    state         = APB_SETUP;
    wait_reported = 1'b0;
    psel_o        = 1'b1;
    penable_o     = 1'b0;
    pwrite_o      = is_write(command.op);
    paddr_o       = APB_ADDR_W'(command.addr);
    pwdata_o      = is_write(command.op) ? APB_DATA_W'(command.data) : '0;
    pstrb_o       = is_write(command.op) ? (APB_DATA_W / 8)'(command.strb) : '0;
    pprot_o       = '0;
  endfunction

  // Called after each clock edge, before new commands are taken
  function automatic void advance();
    case (state)
      APB_SETUP: begin
        penable_o = 1'b1;
        state     = APB_ACCESS;
      end
      APB_DONE: begin
        psel_o    = 1'b0;
        penable_o = 1'b0;
        pwrite_o  = 1'b0;
        pstrb_o   = '0;
        state     = APB_IDLE;
      end
      default: ;
    endcase
  endfunction

  // Called late in each cycle. The transfer completes at the next edge when
  // PREADY is high in its access phase.
  function automatic void sample (longint cycle, bit ready_expected);
    bit    slverr_expected;
    string name;

    if (state != APB_ACCESS) return;
    if (!pready_i) begin
      if (ready_expected && !wait_reported) begin
        log_error($sformatf("apb wait state at address 0x%03x in cycle %0d", current.addr, cycle));
        wait_reported = 1'b1;
      end
      return;
    end

    state = APB_DONE;
    slverr_expected = (current.op == OP_WRITE_ERR) || (current.op == OP_READ_ERR);
    case (current.op)
      OP_WRITE:      name = "write";
      OP_WRITE_ERR:  name = "write_err";
      OP_WRITE_STRB: name = "write_strb";
      OP_READ:       name = "read";
      default:       name = "read_err";
    endcase

    if (!is_write(current.op)) begin
      out_line($sformatf("read %0d %03x %08x %0d", cycle, paddr_o, prdata_i, pslverr_i));
    end
    if (pslverr_i != slverr_expected) begin
      log_error($sformatf(
                "apb %s 0x%03x in cycle %0d: pslverr %0d, expected %0d (case line %0d)",
                name,
                current.addr,
                cycle,
                pslverr_i,
                slverr_expected,
                current.line_no
                ));
    end
    if (current.op == OP_READ &&
        ((prdata_i & APB_DATA_W'(current.mask)) != APB_DATA_W'(current.data))) begin
      log_error($sformatf(
                "apb read 0x%03x in cycle %0d: data 0x%08x mask 0x%08x, expected 0x%08x (line %0d)",
                current.addr,
                cycle,
                prdata_i,
                APB_DATA_W'(current.mask),
                APB_DATA_W'(current.data),
                current.line_no
                ));
    end
  endfunction

endmodule
