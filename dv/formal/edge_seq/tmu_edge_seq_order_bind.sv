// ============================================================================
// tmu_edge_seq_order_bind.sv : binds the release order check
// ============================================================================

bind tmu_edge_seq tmu_edge_seq_order u_order (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .together_i(together),
  .rep_arm_i (line_arm[0]),
  .release_i (line_release)
);
