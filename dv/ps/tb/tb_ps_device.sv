// ============================================================================
// tb_ps_device.sv : pass and fail of the device behind one TG
// ============================================================================

`timescale 1fs / 1fs

module tb_ps_device
  import tb_ps_pkg::*;
#(
  parameter int unsigned INSTANCE = 0
);

  // Compares seen by each status rule in the current run
  longint rule_count[$];

  function automatic void run_start();
    rule_count.delete();
    foreach (dev_status_q[INSTANCE][i]) rule_count.push_back(0);
  endfunction

  // Called once per issued vector, in vector order
  function automatic logic [PINS-1:0] fail_mask(longint number, logic [WORD_W-1:0] word);
    logic [PINS-1:0] compared;
    logic [PINS-1:0] fail;
    int              set;

    compared = compared_mask(word);
    set      = word_set(word);
    fail     = '0;

    // Status pins
    foreach (dev_status_q[INSTANCE][i]) begin
      if (compared[dev_status_q[INSTANCE][i].pin] &&
          (dev_status_q[INSTANCE][i].set < 0 || dev_status_q[INSTANCE][i].set == set)) begin
        rule_count[i]++;
        if (rule_count[i] < dev_status_q[INSTANCE][i].passes_at) begin
          fail[dev_status_q[INSTANCE][i].pin] = 1'b1;
        end
      end
    end

    // Random fails, one draw per compared pin
    if (dev_rate[INSTANCE] != 0) begin
      for (int pin = 0; pin < PINS; pin++) begin
        if (compared[pin] && random_below(INSTANCE, STREAM_FAIL, 1000) < dev_rate[INSTANCE]) begin
          fail[pin] = 1'b1;
        end
      end
    end

    // Fail table
    if (dev_fail_at[INSTANCE].exists(number)) fail |= PINS'(dev_fail_at[INSTANCE][number]);

    return fail & compared;
  endfunction

endmodule
