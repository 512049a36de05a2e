// =============================================================================
// thb_l2_quar_chk.sv
// Bound checker for the slice quarantine table
// =============================================================================

module thb_l2_quar_chk #(
    parameter int ENTRIES = 16,
    parameter int ENTRY_W = 35
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_wdone_valid,
    input logic                       s_wdone_err,
    input logic                       s_set_valid,
    input logic                       s_lost_valid,
    input logic                       s_lost_ready,
    input logic [               39:0] s_lost_addr,
    input logic                       lost_valid_reg,
    input logic [               39:0] lost_addr_reg,
    input logic                       lost_turn,
    input logic [               39:0] look_addr,
    input logic                       look_hit,
    input logic [        ENTRIES-1:0] m_quar_valid,
    input logic                       m_quar_whole,
    input logic [ENTRIES*ENTRY_W-1:0] m_quar_entry,
    input logic                       s_clear_valid,
    input logic                       s_clear_whole,
    input logic                       m_evt_valid
);

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------

  a_whole_hits :
  assert property (@(posedge clk) disable iff (!rst_n) m_quar_whole |-> look_hit);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({m_quar_valid, m_quar_whole, m_evt_valid}));

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_entry_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_quar_valid[e] |-> !$isunknown(m_quar_entry[e*ENTRY_W+:ENTRY_W]));

    a_entry_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_quar_valid[e] |-> !(m_quar_entry[e*ENTRY_W] && m_quar_entry[e*ENTRY_W+1]));

    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_other
      a_no_duplicate :
      assert property (@(posedge clk) disable iff (!rst_n)
          (m_quar_valid[e] && m_quar_valid[f]) |->
          (m_quar_entry[e*ENTRY_W+:ENTRY_W] != m_quar_entry[f*ENTRY_W+:ENTRY_W]));
    end
  end

  // ---------------------------------------------------------------------------
  // Lost lines
  // ---------------------------------------------------------------------------

  function automatic bit table_covers(logic [32:0] line);
    logic [ENTRY_W-1:0] entry;
    for (int e = 0; e < ENTRIES; e++) begin
      entry = m_quar_entry[e*ENTRY_W+:ENTRY_W];
      if (m_quar_valid[e] && !entry[0] &&
          (entry[1] ? (entry[ENTRY_W-1:3] == line[32:1]) : (entry[ENTRY_W-1:2] == line))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A source holds its line until the register takes it
  a_lost_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_lost_valid && !s_lost_ready) |=> (s_lost_valid && $stable(s_lost_addr)));

  a_lost_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_lost_valid && s_lost_ready) |=> (lost_valid_reg && (lost_addr_reg == $past(s_lost_addr))));

  a_lost_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lost_valid_reg && !lost_turn) |=> (lost_valid_reg && $stable(lost_addr_reg)));

  // A line taken by the register is quarantined without a gap
  a_lost_looked_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lost_valid_reg && (look_addr[39:7] == lost_addr_reg[39:7])) |-> look_hit);

  a_lost_entered :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost_turn |=> (m_quar_whole || table_covers($past(lost_addr_reg[39:7]))));

  c_lost_entered :
  cover property (@(posedge clk) disable iff (!rst_n) lost_turn);

  // ---------------------------------------------------------------------------
  // Whole state and its event
  // ---------------------------------------------------------------------------

  // The table is full before it overflows, or is filled by the other port
  a_whole_after_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!m_quar_whole ##1 m_quar_whole) |-> ($past(&m_quar_valid) || (&m_quar_valid)));

  a_event_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_evt_valid |-> (m_quar_whole && !$past(m_quar_whole)));

  a_rise_has_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!m_quar_whole ##1 m_quar_whole) |-> m_evt_valid);

  a_whole_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_quar_whole && !(s_clear_valid && s_clear_whole)) |=> m_quar_whole);

  a_unused_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_wdone_valid, s_wdone_err, s_set_valid}));

endmodule

bind thb_l2_quar thb_l2_quar_chk #(
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W)
) u_chk (.*);
