// =============================================================================
// thb_l2_evq_chk.sv
// Bound checker for the slice error event queue
// =============================================================================

module thb_l2_evq_chk #(
    parameter int COUNT_W  = 8,
    parameter int DEPTH    = 8,
    parameter int TRANSITS = 3
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_tag_evt_valid,
    input logic [         `THB_EVT_W-1:0] s_tag_evt_data,
    input logic                           s_data_evt_valid,
    input logic [         `THB_EVT_W-1:0] s_data_evt_data,
    input logic                           s_meta_evt_valid,
    input logic [         `THB_EVT_W-1:0] s_meta_evt_data,
    input logic                           s_mif_evt_valid,
    input logic [         `THB_EVT_W-1:0] s_mif_evt_data,
    input logic                           s_scrub_evt_valid,
    input logic [         `THB_EVT_W-1:0] s_scrub_evt_data,
    input logic                           s_quar_evt_valid,
    input logic [         `THB_EVT_W-1:0] s_quar_evt_data,
    input logic                           s_qhit_evt_valid,
    input logic [         `THB_EVT_W-1:0] s_qhit_evt_data,
    input logic                           s_decomp_evt_valid,
    input logic [         `THB_EVT_W-1:0] s_decomp_evt_data,
    input logic [           TRANSITS-1:0] s_transit_evt_valid,
    input logic [TRANSITS*`THB_EVT_W-1:0] s_transit_evt_data,
    input logic                           m_evt_valid,
    input logic [         `THB_EVT_W-1:0] m_evt_data,
    input logic                           overrun
);

  // ---------------------------------------------------------------------------
  // Event balance
  // ---------------------------------------------------------------------------

  // Events taken minus records sent. The FIFOs, the overflow lanes and the
  // output register hold the rest.
  localparam int SOURCES = 8 + TRANSITS;
  localparam int LANES = 2 * SOURCES;

  logic   [SOURCES-1:0] source_valid;
  longint               held;
  longint               stored;
  int                   taken;

  assign source_valid = {
    s_transit_evt_valid,
    s_decomp_evt_valid,
    s_qhit_evt_valid,
    s_quar_evt_valid,
    s_scrub_evt_valid,
    s_mif_evt_valid,
    s_meta_evt_valid,
    s_data_evt_valid,
    s_tag_evt_valid
  };

  assign taken = $countones(source_valid);

  always_comb begin
    stored = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      stored += longint'(64'(thb_l2_evq.lane_count_reg[lane]));
    end
    for (int s = 0; s < SOURCES; s++) begin
      stored += longint'(64'(thb_l2_evq.fifo_count[s*$clog2(DEPTH+1)+:$clog2(DEPTH+1)]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held + taken - (m_evt_valid ? 1 : 0);
    end
  end

  a_balance :
  assert property (@(posedge clk) disable iff (!rst_n) held == stored + (m_evt_valid ? 1 : 0));

  // An event reaches its overflow lane only while its FIFO is full
  logic [LANES-1:0] lane_fifo_full;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) lane_fifo_full[lane] = !thb_l2_evq.fifo_ready[lane/2];
  end

  a_lane_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (thb_l2_evq.lane_push & ~lane_fifo_full) == '0);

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

bind thb_l2_evq thb_l2_evq_chk #(
    .COUNT_W (COUNT_W),
    .DEPTH   (DEPTH),
    .TRANSITS(TRANSITS)
) u_chk (.*);
