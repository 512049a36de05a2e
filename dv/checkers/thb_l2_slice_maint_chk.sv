// =============================================================================
// thb_l2_slice_maint_chk.sv
// Checker of the slice maintenance glue
// =============================================================================

`include "thb_defs.vh"

module thb_l2_slice_maint_chk (
    input wire clk,
    input wire rst_n,
    input wire s_tag_grant,
    input wire ops_ready,
    input wire ops_valid,
    input wire s_rsp_valid,
    input wire m_tag_valid,
    input wire walk_valid,
    input wire query_valid,
    input wire report_ask,
    input wire result_valid,
    input wire result_ready,
    input wire scrub_sel,
    input wire scrub_cmd_valid,
    input wire scrub_cmd_pair,
    input wire m_cmd_valid,
    input wire m_cmd_ready,
    input wire s_cmd_valid,
    input wire s_cmd_pair
);

  // ===========================================================================
  // Operation queue
  // ===========================================================================

  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_tag_grant |-> (m_tag_valid && ops_ready));

  a_result_owned :
  assert property (@(posedge clk) disable iff (!rst_n) s_rsp_valid |-> ops_valid);

  a_candidate_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tag_valid |-> (walk_valid || query_valid || report_ask));

  // ===========================================================================
  // Scrubber reports
  // ===========================================================================

  a_report_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(report_ask && query_valid));

  a_report_has_result :
  assert property (@(posedge clk) disable iff (!rst_n) report_ask |-> result_valid);

  a_result_ready_once :
  assert property (@(posedge clk) disable iff (!rst_n) result_ready |-> result_valid);

  // ===========================================================================
  // Data array port
  // ===========================================================================

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_cmd_valid && !m_cmd_ready) |=> (m_cmd_valid && $stable(
      scrub_sel
  )));

  a_scrub_pair_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scrub_sel && m_cmd_valid && m_cmd_ready && scrub_cmd_pair) |=> scrub_sel);

  a_engine_pair_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!scrub_sel && m_cmd_valid && m_cmd_ready && s_cmd_pair) |=> !scrub_sel);

endmodule

bind thb_l2_slice_maint thb_l2_slice_maint_chk u_thb_l2_slice_maint_chk (.*);
