// =============================================================================
// thb_l2_zevict_chk.sv
// Eviction compressor side checks
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_zevict_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_beat_valid,
    input logic                     s_beat_line,
    input logic [              1:0] line_queue_ready,
    input logic                     s_surf_valid,
    input logic                     surf_queue_ready,
    input logic                     code_push,
    input logic                     code_queue_ready,
    input logic                     m_wbb_valid,
    input logic                     m_wbb_ready,
    input logic [`THB_L2_WBB_W-1:0] m_wbb_id,
    input logic                     m_wbb_last
);

  // Queues have no back-pressure, so they must never overflow
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_beat_valid |-> line_queue_ready[s_beat_line]);

  a_surf_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_surf_valid |-> surf_queue_ready);

  a_code_room :
  assert property (@(posedge clk) disable iff (!rst_n) code_push |-> code_queue_ready);

  // WBB write payload holds until taken
  a_wbb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_wbb_valid && !m_wbb_ready) |=> (m_wbb_valid && $stable(m_wbb_id) && $stable(m_wbb_last)));

endmodule

bind thb_l2_zevict thb_l2_zevict_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_beat_valid    (s_beat_valid),
    .s_beat_line     (s_beat_line),
    .line_queue_ready(line_ready),
    .s_surf_valid    (s_surf_valid),
    .surf_queue_ready(u_surfaces.s_ready),
    .code_push       (code_push),
    .code_queue_ready(u_codes.s_ready),
    .m_wbb_valid     (m_wbb_valid),
    .m_wbb_ready     (m_wbb_ready),
    .m_wbb_id        (m_wbb_id),
    .m_wbb_last      (m_wbb_last)
);
