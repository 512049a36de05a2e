// =============================================================================
// thb_zcomp_chk.sv
// Bound checker for thb_zcomp
// =============================================================================

module thb_zcomp_chk #(
    parameter int TAG_WIDTH = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_valid,
    input logic                 s_ready,
    input logic                 m_valid,
    input logic                 m_ready,
    input logic [          3:0] m_code,
    input logic [          3:0] m_sectors,
    input logic [          1:0] m_beat,
    input logic                 m_last,
    input logic [        511:0] m_data,
    input logic [          1:0] m_poison,
    input logic [TAG_WIDTH-1:0] m_tag,
    input logic [          1:0] slot_busy_reg,
    input logic [          1:0] slot_full_reg,
    input logic                 accept_first,
    input logic                 wr_slot_reg,
    input logic                 res_done_reg,
    input logic                 result_last,
    input logic                 f1_valid_reg,
    input logic                 obuf_load,
    input logic [          3:0] obuf_valid_reg,
    input logic [          1:0] obuf_tail_reg
);

  // Output handshake
  a_m_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && !m_ready) |=> (m_valid && $stable(
      {m_code, m_sectors, m_beat, m_last, m_data, m_poison, m_tag}
  )));

  a_m_beat_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && m_ready && !m_last) |=> (m_valid && m_beat == $past(
      m_beat
  ) + 2'd1));

  a_m_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && m_ready && m_last) |=> (!m_valid || m_beat == 2'd0));

  a_m_last_matches_sectors :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> (m_last == (m_beat == ((m_sectors == 4'd0) ? 2'd0 : 2'((m_sectors - 4'd1) >> 1)))));

  a_m_sectors_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> (m_sectors <= 4'd8));

  a_m_code_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> (m_code <= 4'h7));

  a_poison_is_raw :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && m_poison != 2'b00) |-> (m_code == 4'h0 && m_sectors == 4'd8));

  // Checked from the second reset edge on, once the flops have been reset
  logic reset_seen = 1'b0;

  always @(posedge clk) reset_seen <= !rst_n;

  a_m_idle_in_reset :
  assert property (@(posedge clk) (!rst_n && reset_seen) |-> (!m_valid && !s_ready));

  // Slots and stages
  a_slot_full_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_full_reg & ~slot_busy_reg) == 2'b00);

  a_first_beat_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_first |-> !slot_busy_reg[wr_slot_reg]);

  a_result_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) result_last |-> !res_done_reg);

  a_f1_always_loads :
  assert property (@(posedge clk) disable iff (!rst_n) f1_valid_reg |-> obuf_load);

  a_obuf_free_on_load :
  assert property (@(posedge clk) disable iff (!rst_n) obuf_load |-> !obuf_valid_reg[obuf_tail_reg]);

endmodule

bind thb_zcomp thb_zcomp_chk #(
    .TAG_WIDTH(TAG_WIDTH)
) u_thb_zcomp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_code        (m_code),
    .m_sectors     (m_sectors),
    .m_beat        (m_beat),
    .m_last        (m_last),
    .m_data        (m_data),
    .m_poison      (m_poison),
    .m_tag         (m_tag),
    .slot_busy_reg (slot_busy_reg),
    .slot_full_reg (slot_full_reg),
    .accept_first  (accept_first),
    .wr_slot_reg   (wr_slot_reg),
    .res_done_reg  (res_done_reg),
    .result_last   (result_last),
    .f1_valid_reg  (f1_valid_reg),
    .obuf_load     (obuf_load),
    .obuf_valid_reg(obuf_valid_reg),
    .obuf_tail_reg (obuf_tail_reg)
);
