// =============================================================================
// thb_l2_maint_hold_chk.sv
// Checker of the fast clear hold
// =============================================================================

`include "thb_defs.vh"

module thb_l2_maint_hold_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       m_new_hold,
    input wire       hold_valid,
    input wire [2:0] hold_step_reg,
    input wire       new_inside
);

  a_hold_only_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) m_new_hold |-> hold_valid);

  // The registered range test must hold every request of the surface
  a_hold_surface :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hold_valid && (!hold_step_reg[2] || new_inside)) |-> m_new_hold);

endmodule

bind thb_l2_maint_hold thb_l2_maint_hold_chk u_thb_l2_maint_hold_chk (.*);
