// =============================================================================
// thb_l2_trk_pool_chk.sv
// Bound checker for the L2 wait-entry pool
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_trk_pool_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic [`THB_L2_WAITS-1:0] busy_reg,
    input logic [ `THB_L2_WAIT_W:0] wait_free_count
);

  localparam int WAITS = `THB_L2_WAITS;

  // ===========================================================================
  // Idle count
  // ===========================================================================

  a_idle_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_free_count) == WAITS - $countones(
      busy_reg
  ));

endmodule

bind thb_l2_trk_pool thb_l2_trk_pool_chk u_thb_l2_trk_pool_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .busy_reg       (busy_reg),
    .wait_free_count(wait_free_count)
);
