// =============================================================================
// thb_l2_slice_amo_chk.sv
// Bound checker of the slice atomic paths
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_slice_amo_chk #(
    parameter RESULT_DEPTH = 16,
    parameter CREDIT_W     = 5,
    parameter PENDING_W    = 8
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      result_valid,
    input wire                      unused_result_ready,
    input wire [      CREDIT_W-1:0] credit_reg,
    input wire [     PENDING_W-1:0] pending0_reg,
    input wire [     PENDING_W-1:0] pending1_reg,
    input wire                      enter,
    input wire                      leave,
    input wire                      cmd_epoch,
    input wire                      rd_epoch,
    input wire                      m_amo_valid,
    input wire                      m_amo_ready,
    input wire [   `THB_ADDR_W-1:0] m_amo_addr,
    input wire [               7:0] m_amo_tag,
    input wire                      stage_valid,
    input wire                      stage_pop,
    input wire                      m_cmd_valid,
    input wire                      m_cmd_ready,
    input wire                      m_cmd_write,
    input wire [ `THB_L2_SET_W-1:0] m_cmd_set,
    input wire [ `THB_L2_WAY_W-1:0] m_cmd_way,
    input wire                      m_cmd_half,
    input wire [   `THB_MASK_W-1:0] m_cmd_mask,
    input wire [   `THB_BEAT_W-1:0] m_cmd_data,
    input wire [`THB_L2_DEST_W-1:0] m_cmd_dest,
    input wire                      write_turn,
    input wire                      pair_open_reg,
    input wire                      m_fill_valid,
    input wire                      m_fill_ready,
    input wire                      s_fill_valid,
    input wire                      s_fill_ready
);

  // ===========================================================================
  // Result queue and credits
  // ===========================================================================

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> unused_result_ready);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_reg <= RESULT_DEPTH);

  // ===========================================================================
  // Atomics on their way to memory
  // ===========================================================================

  // Each epoch's count covers the atomics that leave in it
  a_pending0_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave && !rd_epoch) |-> ((pending0_reg != 0) || (enter && !cmd_epoch)));

  a_pending1_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave && rd_epoch) |-> ((pending1_reg != 0) || (enter && cmd_epoch)));

  a_amo_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_amo_valid && !m_amo_ready) |=> (m_amo_valid && $stable(
      m_amo_addr
  ) && $stable(
      m_amo_tag
  )));

  // ===========================================================================
  // Array command gate
  // ===========================================================================

  // The unit's write never splits an eviction pair
  a_pair_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pair_open_reg |-> !write_turn);

  a_gate_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_pop |-> (stage_valid && m_cmd_valid && m_cmd_ready && !write_turn));

  // An offered command stays on the port until the array takes it
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_cmd_valid && !m_cmd_ready) |=> (m_cmd_valid && $stable(
      {m_cmd_write, m_cmd_set, m_cmd_way, m_cmd_half, m_cmd_mask, m_cmd_data, m_cmd_dest}
  )));

  // A fill from the memory interface is never held for an atomic result
  a_fill_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fill_valid |-> (m_fill_valid && (s_fill_ready == m_fill_ready)));

endmodule

bind thb_l2_slice_amo thb_l2_slice_amo_chk #(
    .RESULT_DEPTH(RESULT_DEPTH),
    .CREDIT_W    (CREDIT_W),
    .PENDING_W   (PENDING_W)
) u_chk (.*);
