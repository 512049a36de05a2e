// =============================================================================
// thb_l2_trk_chk.sv
// Bound checker for the L2 trackers and wait lists
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_trk_chk (
    input logic                          clk,
    input logic                          rst_n,
    input logic [  `THB_L2_TRACKERS-1:0] is_free,
    input logic [  `THB_L2_TRACKERS-1:0] holds_line,
    input logic [       `THB_L2_TRK_W:0] trk_free_count,
    input logic [      `THB_L2_WAIT_W:0] wait_free_count,
    input logic [    `THB_L2_WAIT_W-1:0] wait_free0,
    input logic [    `THB_L2_WAIT_W-1:0] wait_free1,
    input logic                          alloc0,
    input logic                          alloc1,
    input logic                          cmd_alloc,
    input logic [         `THB_TA_W-1:0] cmd_alloc_info,
    input logic [     `THB_L2_TRK_W-1:0] free_trk,
    input logic                          cmd_join,
    input logic                          cmd_park,
    input logic                          cmd_park_pop,
    input logic                          cmd_park_move,
    input logic                          cmd_hold,
    input logic [     `THB_L2_TRK_W-1:0] cmd_trk,
    input logic [     `THB_L2_TRK_W-1:0] cmd_trk2,
    input logic [    `THB_L2_WAIT_W-1:0] cmd_entry,
    input logic                          grant_fill,
    input logic                          grant_line,
    input logic [     `THB_L2_TRK_W-1:0] grant_trk,
    input logic [    `THB_L2_WAIT_W-1:0] fill_cand_entry,
    input logic                          fill_cand_none,
    input logic [    `THB_L2_WAIT_W-1:0] line_cand_entry,
    input logic [    `THB_L2_WAIT_W-1:0] park_cand_entry,
    input logic [     `THB_L2_TRK_W-1:0] park_cand_trk,
    input logic                          park_cand_valid,
    input logic                          fill_cand_valid,
    input logic                          line_cand_valid,
    input logic [    `THB_L2_WAIT_W-1:0] fill_head_primary,
    input logic [    `THB_L2_WAIT_W-1:0] line_head_primary,
    input logic [    `THB_L2_WAIT_W-1:0] park_head_primary,
    input logic [    `THB_L2_WAIT_W-1:0] fill_desc_primary,
    input logic [    `THB_L2_WAIT_W-1:0] line_desc_primary,
    input logic [    `THB_L2_WAIT_W-1:0] park_desc_primary,
    input logic                          m_rd_valid,
    input logic                          m_rd_ready,
    input logic [       `THB_ADDR_W-1:0] m_rd_addr,
    input logic [                   7:0] m_rd_tag,
    input logic                          s_fill_valid,
    input logic                          s_fill_ready,
    input logic                          m_fw_valid,
    input logic                          m_fw_ready,
    input logic [         `THB_FW_W-1:0] m_fw_data,
    input logic                          m_fw_block,
    input logic [                   1:0] s_dec_index,
    input logic [                  32:0] dec_line,
    input logic                          m_fwd_valid,
    input logic                          s_dec_valid,
    input logic                          s_dec_ready,
    input logic [     `THB_L2_TRK_W-1:0] s_dec_trk,
    input logic                          fwd_taken,
    input logic                          m_fwd_second,
    input logic [    `THB_L2_WAIT_W-1:0] m_fwd_entry,
    input logic [                   3:0] cmd_clean_poison,
    input logic                          fill_take,
    input logic [     `THB_L2_TRK_W-1:0] fill_trk,
    input logic                          m_na_valid,
    input logic                          m_na_ready,
    input logic [  `THB_L2_TRACKERS-1:0] code_ok,
    input logic [  `THB_L2_TRACKERS-1:0] code_err,
    input logic [  `THB_L2_TRACKERS-1:0] err_reg,
    input logic [`THB_L2_TRACKERS*4-1:0] state_flat,
    input logic                          m_block_valid,
    input logic                          m_block_ready,
    input logic [         `THB_ZB_W-1:0] m_block_data
);

  localparam int TRKS = `THB_L2_TRACKERS;
  localparam int WAITS = `THB_L2_WAITS;

  // ===========================================================================
  // Conservation
  // ===========================================================================

  // The count takes a free one cycle late, so it never exceeds the free trackers
  a_tracker_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(trk_free_count) <= $countones(is_free));

  a_alloc_free_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_alloc |-> is_free[free_trk]);

  a_wait_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc0 |-> wait_free_count != '0) and (alloc1 |-> (wait_free_count > 1 && wait_free1 != wait_free0)));

  // ===========================================================================
  // Head primaries
  // ===========================================================================

  // The primary kept beside each list head is the one in the head's descriptor
  a_fill_head_primary :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_cand_valid && !fill_cand_none) |-> (fill_head_primary == fill_desc_primary));

  a_line_head_primary :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_cand_valid |-> (line_head_primary == line_desc_primary));

  a_park_head_primary :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_cand_valid |-> (park_head_primary == park_desc_primary));

  // ===========================================================================
  // Shadow lists: order, no lost entry, one cached tracker per line
  // ===========================================================================

  int unsigned        line_q           [ TRKS] [$];
  int unsigned        park_q           [ TRKS] [$];
  logic        [32:0] line_of          [ TRKS];
  bit                 cached           [ TRKS];
  bit                 pop_order_ok;
  bit                 park_order_ok;
  bit                 line_unique_ok;
  bit                 entry_unique_ok;
  bit                 second_listed_ok;
  int unsigned        listed           [WAITS];

  always @(posedge clk) begin
    pop_order_ok     <= 1'b1;
    park_order_ok    <= 1'b1;
    line_unique_ok   <= 1'b1;
    entry_unique_ok  <= 1'b1;
    second_listed_ok <= 1'b1;
    if (!rst_n) begin
      for (int t = 0; t < TRKS; t++) begin
        line_q[t].delete();
        park_q[t].delete();
        cached[t] = 1'b0;
      end
      for (int e = 0; e < WAITS; e++) listed[e] = 0;
    end else begin
      // A second part takes beats of the other line only from the tracker
      // whose wait list holds it
      if (fwd_taken && m_fwd_second) begin
        bit found;
        found = 1'b0;
        foreach (line_q[s_dec_trk][k]) begin
          if (line_q[s_dec_trk][k] == m_fwd_entry) found = 1'b1;
        end
        if (!found) second_listed_ok <= 1'b0;
      end
      // Pops at arbitration
      if ((grant_fill && !fill_cand_none) || grant_line) begin
        if (line_q[grant_trk].size() == 0 ||
            line_q[grant_trk][0] != (grant_fill ? fill_cand_entry : line_cand_entry)) begin
          pop_order_ok <= 1'b0;
        end else begin
          listed[line_q[grant_trk][0]]--;
          void'(line_q[grant_trk].pop_front());
        end
      end
      // Park list changes at decide
      if (cmd_park_pop) begin
        if (park_q[cmd_trk].size() == 0) begin
          park_order_ok <= 1'b0;
        end else begin
          listed[park_q[cmd_trk][0]]--;
          void'(park_q[cmd_trk].pop_front());
        end
      end
      if (cmd_park_move) begin
        park_q[cmd_trk2] = park_q[cmd_trk];
        park_q[cmd_trk].delete();
      end
      if (cmd_park) begin
        if (listed[cmd_entry] != 0) entry_unique_ok <= 1'b0;
        listed[cmd_entry]++;
        park_q[cmd_trk2].push_back(cmd_entry);
      end
      if (cmd_join) begin
        if (listed[cmd_entry] != 0) entry_unique_ok <= 1'b0;
        listed[cmd_entry]++;
        line_q[cmd_trk2].push_back(cmd_entry);
      end
      if (cmd_hold) begin
        if (listed[cmd_entry] != 0) entry_unique_ok <= 1'b0;
        listed[cmd_entry]++;
        line_q[cmd_trk].push_front(cmd_entry);
      end
      // Allocation: a cached tracker owns its line alone
      if (cmd_alloc) begin
        if (!cmd_alloc_info[`THB_TA_NA]) begin
          for (int t = 0; t < TRKS; t++) begin
            if (cached[t] && holds_line[t] &&
                line_of[t] == cmd_alloc_info[`THB_TA_LINE_MSB:`THB_TA_LINE_LSB]) begin
              line_unique_ok <= 1'b0;
            end
          end
          line_q[free_trk].delete();
          if (!cmd_alloc_info[`THB_TA_BLOCK]) begin
            line_q[free_trk].push_back(cmd_alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB]);
            listed[cmd_alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB]]++;
          end
        end
        cached[free_trk]  = !cmd_alloc_info[`THB_TA_NA];
        line_of[free_trk] = cmd_alloc_info[`THB_TA_LINE_MSB:`THB_TA_LINE_LSB];
      end
      // A free tracker holds no list
      for (int t = 0; t < TRKS; t++) begin
        if (is_free[t] && !(cmd_alloc && free_trk == t)) begin
          if (line_q[t].size() != 0 || park_q[t].size() != 0) pop_order_ok <= 1'b0;
          cached[t] = 1'b0;
        end
      end
      if (park_cand_valid && (park_q[park_cand_trk].size() == 0 ||
                              park_q[park_cand_trk][0] != park_cand_entry)) begin
        park_order_ok <= 1'b0;
      end
    end
  end

  a_wait_list_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_order_ok);

  a_park_list_order :
  assert property (@(posedge clk) disable iff (!rst_n) park_order_ok);

  a_line_in_one_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) line_unique_ok);

  a_entry_in_one_list :
  assert property (@(posedge clk) disable iff (!rst_n) entry_unique_ok);

  a_second_part_listed :
  assert property (@(posedge clk) disable iff (!rst_n) second_listed_ok);

  c_second_part_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) fwd_taken && m_fwd_second);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_rd_valid && !m_rd_ready) |=> (m_rd_valid && $stable(
      m_rd_addr
  ) && $stable(
      m_rd_tag
  )));

  a_fill_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_fill_valid && s_fill_ready && m_fw_valid && !s_dec_valid) |-> m_fw_ready);

  a_na_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_fill_valid && s_fill_ready && m_na_valid) |-> m_na_ready);

  // A whole-sector poison clear and a decoded beat's poison never reach one
  // tracker in one cycle, because the line is written only after its fill
  a_clean_apart_from_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_clean_poison != 4'd0) |-> !(s_dec_valid && s_dec_ready && (s_dec_trk == cmd_trk)));

  // Nor does a raw fill beat, which is taken only before the tracker's FILL
  a_clean_apart_from_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_clean_poison != 4'd0) |-> !(fill_take && (fill_trk == cmd_trk)));

  c_clean_poison :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_clean_poison != 4'd0);

  // ===========================================================================
  // Refetch of one line of a pair
  // ===========================================================================

  // Its decoded beats are written one at a time, and those of the line it
  // keeps write no byte and answer no request
  logic dec_kept;

  always_comb dec_kept = s_dec_valid && !m_fw_block && (s_dec_index[1] != dec_line[0]);

  a_refetch_keeps_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_kept && m_fw_valid) |-> (m_fw_data[`THB_FW_MASK_MSB:`THB_FW_MASK_LSB] == '0));

  a_refetch_no_second :
  assert property (@(posedge clk) disable iff (!rst_n) dec_kept |-> !m_fwd_valid);

  c_refetch_one :
  cover property (@(posedge clk) disable iff (!rst_n) dec_kept && m_fw_valid && m_fw_ready);

  // ===========================================================================
  // Code lost with its metadata line
  // ===========================================================================

  `include "l2/thb_l2_trk_states.vh"

  // Such a block is neither read nor decoded, and its fill fails
  a_lost_code_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_rd_valid && m_rd_ready) |-> !code_err[m_rd_tag[`THB_L2_TRK_W-1:0]]);

  a_lost_code_no_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_block_valid && m_block_ready) |->
      !code_err[m_block_data[`THB_ZB_TRK_MSB:`THB_ZB_TRK_LSB]]);

  for (genvar t = 0; t < TRKS; t++) begin : g_lost_code
    a_lost_code_fails :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((state_flat[t*4+:4] == ST_FILLED) && code_ok[t] && code_err[t]) |-> err_reg[t]);
  end

  c_lost_code :
  cover property (@(posedge clk) disable iff (!rst_n) |(code_ok & code_err));

endmodule

bind thb_l2_trk thb_l2_trk_chk u_thb_l2_trk_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .is_free         (is_free),
    .holds_line      (holds_line),
    .trk_free_count  (trk_free_count),
    .wait_free_count (wait_free_count),
    .wait_free0      (wait_free0),
    .wait_free1      (wait_free1),
    .alloc0          (alloc0),
    .alloc1          (alloc1),
    .cmd_alloc       (cmd_alloc),
    .cmd_alloc_info  (cmd_alloc_info),
    .free_trk        (free_trk),
    .cmd_join        (cmd_join),
    .cmd_park        (cmd_park),
    .cmd_park_pop    (cmd_park_pop),
    .cmd_park_move   (cmd_park_move),
    .cmd_hold        (cmd_hold),
    .cmd_trk         (cmd_trk),
    .cmd_trk2        (cmd_trk2),
    .cmd_entry       (cmd_entry),
    .grant_fill      (grant_fill),
    .grant_line      (grant_line),
    .grant_trk       (grant_trk),
    .fill_cand_entry (fill_cand_entry),
    .fill_cand_none  (fill_cand_none),
    .line_cand_entry (line_cand_entry),
    .park_cand_entry (park_cand_entry),
    .park_cand_trk   (park_cand_trk),
    .park_cand_valid (park_cand_valid),
    .fill_cand_valid (fill_cand_valid),
    .line_cand_valid (line_cand_valid),
    .fill_head_primary(lhead_primary_reg[fill_cand_trk]),
    .line_head_primary(lhead_primary_reg[line_cand_trk]),
    .park_head_primary(phead_primary_reg[park_cand_trk]),
    .fill_desc_primary(u_pool.fill_room_desc[`THB_WD_PRIMARY_MSB:`THB_WD_PRIMARY_LSB]),
    .line_desc_primary(u_pool.line_room_desc[`THB_WD_PRIMARY_MSB:`THB_WD_PRIMARY_LSB]),
    .park_desc_primary(u_pool.park_room_desc[`THB_WD_PRIMARY_MSB:`THB_WD_PRIMARY_LSB]),
    .m_rd_valid      (m_rd_valid),
    .m_rd_ready      (m_rd_ready),
    .m_rd_addr       (m_rd_addr),
    .m_rd_tag        (m_rd_tag),
    .s_fill_valid    (s_fill_valid),
    .s_fill_ready    (s_fill_ready),
    .m_fw_valid      (m_fw_valid),
    .m_fw_ready      (m_fw_ready),
    .m_fw_data       (m_fw_data),
    .m_fw_block      (m_fw_block),
    .s_dec_index     (s_dec_index),
    .dec_line        (dec_line),
    .m_fwd_valid     (m_fwd_valid),
    .s_dec_valid     (s_dec_valid),
    .s_dec_ready     (s_dec_ready),
    .s_dec_trk       (s_dec_trk),
    .fwd_taken       (fwd_taken),
    .m_fwd_second    (m_fwd_second),
    .m_fwd_entry     (m_fwd_entry),
    .cmd_clean_poison(cmd_clean_poison),
    .fill_take       (fill_take),
    .fill_trk        (fill_trk),
    .m_na_valid      (m_na_valid),
    .m_na_ready      (m_na_ready),
    .code_ok         (code_ok),
    .code_err        (code_err),
    .err_reg         (err_reg),
    .state_flat      (state_flat),
    .m_block_valid   (m_block_valid),
    .m_block_ready   (m_block_ready),
    .m_block_data    (m_block_data)
);
