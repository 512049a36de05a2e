// =============================================================================
// thb_l2_evq_chk.sv
// Bound checker for the slice error event queue
// =============================================================================

module thb_l2_evq_chk #(
    parameter int COUNT_W = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_tag_evt_valid,
    input logic [`THB_EVT_W-1:0] s_tag_evt_data,
    input logic                  s_data_evt_valid,
    input logic [`THB_EVT_W-1:0] s_data_evt_data,
    input logic                  s_meta_evt_valid,
    input logic [`THB_EVT_W-1:0] s_meta_evt_data,
    input logic                  s_mif_evt_valid,
    input logic [`THB_EVT_W-1:0] s_mif_evt_data,
    input logic                  s_scrub_evt_valid,
    input logic [`THB_EVT_W-1:0] s_scrub_evt_data,
    input logic                  s_quar_evt_valid,
    input logic [`THB_EVT_W-1:0] s_quar_evt_data,
    input logic                  s_qhit_evt_valid,
    input logic [`THB_EVT_W-1:0] s_qhit_evt_data,
    input logic                  m_evt_valid,
    input logic [`THB_EVT_W-1:0] m_evt_data,
    input logic                  overrun
);

  // ---------------------------------------------------------------------------
  // Event balance
  // ---------------------------------------------------------------------------

  // Events taken minus records sent, per severity. The lanes hold the rest.
  logic [6:0] source_valid;
  logic [6:0] source_sev;
  longint     held       [2];
  longint     lane_total [2];
  int         taken      [2];

  assign source_valid = {
    s_qhit_evt_valid,
    s_quar_evt_valid,
    s_scrub_evt_valid,
    s_mif_evt_valid,
    s_meta_evt_valid,
    s_data_evt_valid,
    s_tag_evt_valid
  };
  assign source_sev = {
    s_qhit_evt_data[`THB_EVT_SEV],
    s_quar_evt_data[`THB_EVT_SEV],
    s_scrub_evt_data[`THB_EVT_SEV],
    s_mif_evt_data[`THB_EVT_SEV],
    s_meta_evt_data[`THB_EVT_SEV],
    s_data_evt_data[`THB_EVT_SEV],
    s_tag_evt_data[`THB_EVT_SEV]
  };

  always_comb begin
    taken[0] = 0;
    taken[1] = 0;
    for (int s = 0; s < 7; s++) begin
      if (source_valid[s]) taken[source_sev[s]]++;
    end
  end

  always_comb begin
    lane_total[0] = 0;
    lane_total[1] = 0;
    for (int lane = 0; lane < 14; lane++) begin
      lane_total[lane%2] += longint'(64'(thb_l2_evq.lane_count_reg[lane]));
    end
  end

  // The output register holds one record between the lanes and the port
  always @(posedge clk) begin
    if (!rst_n) begin
      held[0] <= 0;
      held[1] <= 0;
    end else begin
      held[0] <= held[0] + taken[0] - ((m_evt_valid && !m_evt_data[`THB_EVT_SEV]) ? 1 : 0);
      held[1] <= held[1] + taken[1] - ((m_evt_valid && m_evt_data[`THB_EVT_SEV]) ? 1 : 0);
    end
  end

  a_balance_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      held[0] == lane_total[0] + ((m_evt_valid && !m_evt_data[`THB_EVT_SEV]) ? 1 : 0));

  a_balance_uncorrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      held[1] == lane_total[1] + ((m_evt_valid && m_evt_data[`THB_EVT_SEV]) ? 1 : 0));

  // ---------------------------------------------------------------------------
  // Loss and known values
  // ---------------------------------------------------------------------------

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !overrun);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_evt_valid));

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_evt_valid |-> !$isunknown(m_evt_data));

endmodule

bind thb_l2_evq thb_l2_evq_chk #(.COUNT_W(COUNT_W)) u_chk (.*);
