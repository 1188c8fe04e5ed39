// ============================================================================
// tmu_tg_pin_pkg.sv : compare tag types of the pin slice
// ============================================================================

package tmu_tg_pin_pkg;

  import tmu_tg_pkg::*;

  typedef enum logic [1:0] {
    EXPECT_LOW  = 2'd0,
    EXPECT_HIGH = 2'd1,
    EXPECT_MID  = 2'd2
  } expect_e;

  // Carried by a compare event from entry to its return
  typedef struct packed {
    logic             cal;
    logic             window;
    expect_e          expected;
    logic [ROB_W-1:0] index;
  } compare_tag_t;

  localparam int unsigned TAG_W = $bits(compare_tag_t);

endpackage
