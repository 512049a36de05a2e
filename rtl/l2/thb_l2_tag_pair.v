// =============================================================================
// thb_l2_tag_pair.v
// Odd-line eviction of a dirty pair
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_pair (
    input  wire                     clk,
    input  wire                     rst_n,
    // Decide stage
    input  wire                     split_now,
    input  wire [   `THB_MAC_W-1:0] split_mac,
    input  wire [  `THB_ADDR_W-1:0] split_addr,
    input  wire                     dec_mac_valid,
    input  wire [   `THB_MAC_W-1:0] dec_mac,
    input  wire                     dec_wbb_alloc,
    input  wire [  `THB_ADDR_W-1:0] dec_wbb_addr,
    input  wire                     dec_release,
    output wire                     busy,
    // Data engine and WBB
    output wire                     m_mac_valid,
    output wire [   `THB_MAC_W-1:0] m_mac_data,
    output wire                     m_wbb_alloc_valid,
    output wire [  `THB_ADDR_W-1:0] m_wbb_alloc_addr,
    input  wire [`THB_L2_WBB_W-1:0] wbb_alloc_id,
    output wire                     res_release
);

  // ===========================================================================
  // Held macro
  // ===========================================================================

  reg                   busy_reg;
  reg                   release_reg;
  reg [ `THB_MAC_W-1:0] mac_reg;
  reg [`THB_ADDR_W-1:0] addr_reg;
  reg [ `THB_MAC_W-1:0] pair_mac;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg    <= 1'b0;
      release_reg <= 1'b0;
    end else begin
      busy_reg    <= split_now;
      release_reg <= split_now && dec_release;
    end
  end

  always @(posedge clk) begin
    if (split_now) begin
      mac_reg  <= split_mac;
      addr_reg <= split_addr;
    end
  end

  // The odd line takes its WBB entry in the cycle its macro leaves
  always @(*) begin
    pair_mac = mac_reg;
    pair_mac[`THB_MAC_EV_WBB_MSB:`THB_MAC_EV_WBB_LSB] = wbb_alloc_id;
  end

  // ===========================================================================
  // Ports
  // ===========================================================================

  // The split kills the operations in R and C, so no decide shares this
  // cycle with the held macro. The reservation is released with the second
  // WBB entry, so admission never counts that entry as free.
  assign busy              = busy_reg;
  assign m_mac_valid       = busy_reg || dec_mac_valid;
  assign m_mac_data        = busy_reg ? pair_mac : dec_mac;
  assign m_wbb_alloc_valid = busy_reg || dec_wbb_alloc;
  assign m_wbb_alloc_addr  = busy_reg ? addr_reg : dec_wbb_addr;
  assign res_release       = (dec_release && !split_now) || release_reg;

endmodule
