// =============================================================================
// thb_l2_scrub_chk.sv
// Bound checker for the L2 data scrubber
// =============================================================================

`include "thb_defs.vh"

module thb_l2_scrub_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       m_query_valid,
    input wire                       m_query_ready,
    input wire [  `THB_L2_SET_W-1:0] m_query_set,
    input wire [  `THB_L2_WAY_W-1:0] m_query_way,
    input wire                       m_cmd_valid,
    input wire                       m_cmd_ready,
    input wire [  `THB_L2_SET_W-1:0] m_cmd_set,
    input wire [  `THB_L2_WAY_W-1:0] m_cmd_way,
    input wire                       m_cmd_half,
    input wire                       m_cmd_pair,
    input wire                       m_result_valid,
    input wire                       m_result_ready,
    input wire [  `THB_L2_SET_W-1:0] m_result_set,
    input wire [  `THB_L2_WAY_W-1:0] m_result_way,
    input wire                       m_result_single,
    input wire [`THB_L2_SECTORS-1:0] m_result_double
);

  // Held requests keep their payload
  a_query_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_query_valid && !m_query_ready) |=>
        (m_query_valid && $stable(
      {m_query_set, m_query_way}
  )));

  a_cmd_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_cmd_valid && !m_cmd_ready) |=>
        (m_cmd_valid && $stable(
      {m_cmd_set, m_cmd_way, m_cmd_half, m_cmd_pair}
  )));

  a_result_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_result_valid && !m_result_ready) |=>
        (m_result_valid && $stable(
      {m_result_set, m_result_way, m_result_single, m_result_double}
  )));

  // The first half of a line is followed by its second half
  a_pair_follows :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_cmd_valid && m_cmd_ready && m_cmd_pair) |=>
        (m_cmd_valid && !m_cmd_pair && m_cmd_half && $stable(
      {m_cmd_set, m_cmd_way}
  )));

  // A result reports an error
  a_result_error :
  assert property (
    @(posedge clk) disable iff (!rst_n) m_result_valid |-> (m_result_single || (|m_result_double))
  );

endmodule

bind thb_l2_scrub thb_l2_scrub_chk u_chk (.*);
