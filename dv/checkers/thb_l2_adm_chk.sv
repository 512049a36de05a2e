// =============================================================================
// thb_l2_adm_chk.sv
// Bound checker for the L2 slice response room
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_adm_chk (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [`THB_NUM_CLUSTERS*`THB_XRSP_CREDIT_W-1:0] rsp_credit_reg,
    input logic                                            fwd_claim,
    input logic                                            fwd_room,
    input logic [                   `THB_NUM_CLUSTERS-1:0] replay_wait,
    input logic [                   `THB_NUM_CLUSTERS-1:0] m_req_admit
);

  localparam int CLUSTERS = `THB_NUM_CLUSTERS;
  localparam int CREDIT_W = `THB_XRSP_CREDIT_W;
  localparam int SLOTS = `THB_XRSP_QDEPTH;

  // ===========================================================================
  // Room
  // ===========================================================================

  // A release or credit never returns more room than the queue has slots
  for (genvar c = 0; c < CLUSTERS; c++) begin : g_room
    a_room_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(rsp_credit_reg[c*CREDIT_W+:CREDIT_W]) <= SLOTS);

    // A cluster with a replay waiting for room admits nothing new
    a_replay_first :
    assert property (@(posedge clk) disable iff (!rst_n) replay_wait[c] |-> !m_req_admit[c]);
  end

  a_fwd_room_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_room |-> fwd_claim);

  c_replay_wait :
  cover property (@(posedge clk) disable iff (!rst_n) replay_wait != '0);

endmodule

bind thb_l2_adm thb_l2_adm_chk u_thb_l2_adm_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rsp_credit_reg(rsp_credit_reg),
    .fwd_claim     (fwd_claim),
    .fwd_room      (fwd_room),
    .replay_wait   (replay_wait),
    .m_req_admit   (m_req_admit)
);
