// =============================================================================
// thb_zdecomp_chk.sv
// Bound checker for thb_zdecomp
// =============================================================================

module thb_zdecomp_chk #(
    parameter int TAG_WIDTH     = 8,
    parameter int WHOLE_VERDICT = 0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_valid,
    input logic                 s_ready,
    input logic [          3:0] s_code,
    input logic [          1:0] s_format,
    input logic [         31:0] s_clear,
    input logic                 s_line,
    input logic [TAG_WIDTH-1:0] s_tag,
    input logic                 m_valid,
    input logic                 m_ready,
    input logic [          1:0] m_beat,
    input logic                 m_last,
    input logic [        511:0] m_data,
    input logic                 m_poison,
    input logic [TAG_WIDTH-1:0] m_tag,
    input logic                 first_beat,
    input logic                 e2_valid_reg,
    input logic                 e2_last_reg,
    input logic                 out_ready,
    input logic                 verdict_ready,
    input logic                 d_valid_reg,
    input logic [          1:0] issue_beat,
    input logic [          1:0] first_lane_beat,
    input logic [          1:0] last_lane_beat
);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_m_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && !m_ready) |=> (m_valid && $stable(
      {m_beat, m_last, m_data, m_poison, m_tag}
  )));

  // Input protocol, kept by the source
  a_s_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_valid && !s_ready) |=> (s_valid && $stable(
      {s_code, s_format, s_clear, s_line, s_tag}
  )));

  // Checked from the second reset edge on, once the flops have been reset
  logic reset_seen = 1'b0;

  always @(posedge clk) reset_seen <= !rst_n;

  a_idle_in_reset :
  assert property (@(posedge clk) (!rst_n && reset_seen) |-> (!m_valid && !s_ready));

  // ===========================================================================
  // Output blocks
  // ===========================================================================

  // Accepted beats of the block now leaving, and its first beat's fields
  logic [1:0] out_index;
  logic [1:0] block_first;

  logic       block_poison;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_index <= 2'd0;
    end else if (m_valid && m_ready) begin
      out_index <= out_index + 2'd1;
      if (out_index == 2'd0) begin
        block_first  <= m_beat;
        block_poison <= m_poison;
      end
    end
  end

  a_four_beats :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> (m_last == (out_index == 2'd3)));

  a_first_beat_starts_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && out_index == 2'd0) |-> (m_beat[0] == 1'b0));

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && out_index != 2'd0) |-> (m_beat == block_first + out_index));

  a_poison_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && !m_last && (WHOLE_VERDICT == 0)) |-> !m_poison);

  // With the whole-block verdict every beat of a block carries its verdict
  a_poison_whole_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && out_index != 2'd0 && (WHOLE_VERDICT != 0)) |-> (m_poison == block_poison));

  a_poison_zero_data :
  assert property (@(posedge clk) disable iff (!rst_n) (m_valid && m_poison) |-> (m_data == '0));

  // ===========================================================================
  // Block order
  // ===========================================================================

  // Line and tag of every accepted block, in arrival order
  logic [TAG_WIDTH:0] pending  [$];
  logic [TAG_WIDTH:0] expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (m_valid && m_ready && out_index == 2'd0 && pending.size() != 0) begin
        void'(pending.pop_front());
      end
      if (s_valid && s_ready && first_beat) begin
        pending.push_back({s_line, s_tag});
      end
    end
  end

  assign expected = (pending.size() != 0) ? pending[0] : '0;

  a_block_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && out_index == 2'd0) |-> (pending.size() != 0));

  a_block_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && out_index == 2'd0) |-> ({m_beat[1], m_tag} == expected));

  a_tag_every_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && out_index != 2'd0) |-> (m_tag == $past(
      m_tag
  )));

  // ===========================================================================
  // Internal
  // ===========================================================================

  // Issue credits must keep both FIFOs from overflowing
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) e2_valid_reg |-> out_ready);

  // Lane copies of the beat select follow the shared one
  a_lane_beat_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid_reg |-> (first_lane_beat == issue_beat && last_lane_beat == issue_beat));

  a_verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n) (e2_valid_reg && e2_last_reg) |-> verdict_ready);

endmodule

bind thb_zdecomp thb_zdecomp_chk #(
    .TAG_WIDTH    (TAG_WIDTH),
    .WHOLE_VERDICT(WHOLE_VERDICT)
) u_thb_zdecomp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_valid        (s_valid),
    .s_ready        (s_ready),
    .s_code         (s_code),
    .s_format       (s_format),
    .s_clear        (s_clear),
    .s_line         (s_line),
    .s_tag          (s_tag),
    .m_valid        (m_valid),
    .m_ready        (m_ready),
    .m_beat         (m_beat),
    .m_last         (m_last),
    .m_data         (m_data),
    .m_poison       (m_poison),
    .m_tag          (m_tag),
    .first_beat     (1'b1),
    .e2_valid_reg   (e2_valid_reg),
    .e2_last_reg    (e2_last_reg),
    .out_ready      (out_ready),
    .verdict_ready  (verdict_ready),
    .d_valid_reg    (d_valid_reg),
    .issue_beat     (issue_beat),
    .first_lane_beat(g_lane[0].beat),
    .last_lane_beat (g_lane[31].beat)
);
