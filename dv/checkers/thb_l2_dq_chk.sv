// =============================================================================
// thb_l2_dq_chk.sv
// Bound checker of the slice data command engine
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_dq_chk #(
    parameter DEST_W = `THB_L2_DEST_W
) (
    input wire                                         clk,
    input wire                                         rst_n,
    input wire                                         s_mac_valid,
    input wire [                       `THB_MAC_W-1:0] s_mac_data,
    input wire                                         m_cmd_valid,
    input wire                                         m_cmd_write,
    input wire [                           DEST_W-1:0] m_cmd_dest,
    input wire                                         s_rd_valid,
    input wire [                           DEST_W-1:0] s_rd_dest,
    input wire                                         slot_take,
    input wire                                         slot_free,
    input wire [`THB_DEST_SLOT_MSB:`THB_DEST_SLOT_LSB] slot_next_reg,
    input wire [`THB_DEST_SLOT_MSB:`THB_DEST_SLOT_LSB] slot_done,
    input wire [              `THB_L2_MERGE_SLOTS-1:0] slot_busy_reg
);

  // ===========================================================================
  // Victim sectors
  // ===========================================================================

  // The error path logs the valid sectors of an eviction beat and the
  // write-back takes its dirty ones, so a dirty sector must be valid
  logic mac_evict;
  logic cmd_evict;
  logic beat_evict;

  assign mac_evict  = s_mac_valid && s_mac_data[`THB_MAC_EV];
  assign cmd_evict  = m_cmd_valid && !m_cmd_write && m_cmd_dest[`THB_DEST_EVICT];
  assign beat_evict = s_rd_valid && s_rd_dest[`THB_DEST_EVICT];

  a_mac_dirty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mac_evict |->
      ((s_mac_data[`THB_MAC_EV_DIRTY_MSB:`THB_MAC_EV_DIRTY_LSB] &
        ~s_mac_data[`THB_MAC_EV_VALID_MSB:`THB_MAC_EV_VALID_LSB]) == 4'd0));

  a_cmd_dirty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_evict |->
      ((m_cmd_dest[`THB_DEST_DIRTY_MSB:`THB_DEST_DIRTY_LSB] &
        ~m_cmd_dest[`THB_DEST_VALID_MSB:`THB_DEST_VALID_LSB]) == 2'd0));

  a_beat_dirty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) beat_evict |->
      ((s_rd_dest[`THB_DEST_DIRTY_MSB:`THB_DEST_DIRTY_LSB] &
        ~s_rd_dest[`THB_DEST_VALID_MSB:`THB_DEST_VALID_LSB]) == 2'd0));

  // ===========================================================================
  // Merge table
  // ===========================================================================

  // A slot is taken only when free, and every merge report of the engine
  // frees a slot that it holds, so no merge line is overwritten or lost
  a_slot_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) slot_take |-> !slot_busy_reg[slot_next_reg]);

  a_slot_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free |-> slot_busy_reg[slot_done]);

endmodule

bind thb_l2_dq thb_l2_dq_chk #(.DEST_W(DEST_W)) u_chk (.*);
