// =============================================================================
// thb_ras_chk.sv
// Bound checker for thb_ras
// =============================================================================

`include "thb_defs.vh"

module thb_ras_chk #(
    parameter int SLICES = `THB_NUM_SLICES,
    parameter int SURF_W = `THB_SURF_W
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_apb_psel,
    input logic              s_apb_penable,
    input logic              s_apb_pready,
    input logic [      31:0] s_apb_prdata,
    input logic              s_apb_pslverr,
    input logic              irq,
    input logic              m_surf_wr_valid,
    input logic [       3:0] m_surf_wr_index,
    input logic [SURF_W-1:0] m_surf_wr_data,
    input logic [SLICES-1:0] m_maint_valid,
    input logic [SLICES-1:0] s_maint_ready,
    input logic [       2:0] m_maint_op,
    input logic [      39:0] m_maint_start,
    input logic [      39:0] m_maint_end,
    input logic [       3:0] m_maint_surface,
    input logic [SLICES-1:0] m_quar_clear_valid
);

  logic setup_phase;
  logic access_done;

  assign setup_phase = s_apb_psel && !(s_apb_penable && s_apb_pready);
  assign access_done = s_apb_psel && s_apb_penable && s_apb_pready;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> s_apb_pready);

  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready);

  a_slverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pslverr |-> (s_apb_psel && s_apb_penable));

  // Read data may only change after a setup phase, so it holds through the
  // access phase and between transfers
  a_rdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !setup_phase |=> $stable(s_apb_prdata));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |-> !$isunknown(
      {s_apb_prdata, s_apb_pslverr}
  ));

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({irq, s_apb_pready}));

  // ---------------------------------------------------------------------------
  // Broadcasts and maintenance handshake
  // ---------------------------------------------------------------------------

  a_surf_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_surf_wr_valid |=> !m_surf_wr_valid);

  a_surf_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_surf_wr_valid |-> !$isunknown(
      {m_surf_wr_index, m_surf_wr_data}
  ));

  a_quar_clear_one_slice :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_quar_clear_valid));

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    a_maint_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (m_maint_valid[s] && !s_maint_ready[s]) |=> m_maint_valid[s]);
  end

  a_maint_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((m_maint_valid & ~s_maint_ready) != '0) |=>
      $stable(
      {m_maint_op, m_maint_start, m_maint_end, m_maint_surface}
  ));

  a_maint_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) (m_maint_valid != '0) |-> !$isunknown(
      {m_maint_op, m_maint_start, m_maint_end, m_maint_surface}
  ));

endmodule

bind thb_ras thb_ras_chk u_thb_ras_chk (.*);
