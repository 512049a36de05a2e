// =============================================================================
// thb_l2_tag_chk.sv
// Bound checker for the L2 tag pipeline
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              init_done,
    input logic                              ram_read_fire,
    input logic [         `THB_L2_SET_W-1:0] ram_read_set,
    input logic [          `THB_L2_WAYS-1:0] ram_wr_way_en,
    input logic [         `THB_L2_SET_W-1:0] ram_wr_set,
    input logic                              a_grant,
    input logic                              kill,
    input logic                              d_valid_reg,
    input logic                              c_valid_reg,
    input logic                              r_valid_reg,
    input logic [                       1:0] kb_count_reg,
    input logic                              m_mac_valid,
    input logic [              `THB_MAC_W-1:0] m_mac_data,
    input logic                              respin_now,
    input logic                              split_now,
    input logic                              pair_busy,
    input logic [        `THB_L2_MACQ_W-1:0] mac_count,
    input logic [`THB_L2_WAYS*`THB_TE_W-1:0] d_row,
    input logic                              decided,
    input logic                              d_read,
    input logic [          `THB_L2_WAYS-1:0] dec_row_we,
    input logic [`THB_L2_WAYS*`THB_TE_W-1:0] dec_row_new,
    input logic                              cur_gen_reg,
    input logic                              s_in_valid,
    input logic                              s_in_ready,
    input logic                              m_wbb_alloc_valid,
    input logic                              flip,
    input logic                              sweep_active_reg,
    input logic [                       2:0] d_kind,
    input logic                              d_set_parked,
    input logic                              cmd_join,
    input logic                              cmd_park,
    input logic                              cmd_park_move
);

  localparam int WAYS = `THB_L2_WAYS;
  localparam int TE_W = `THB_TE_W;

  function automatic logic [1:0] bank_of(logic [8:0] set);
    return set[1:0] ^ set[3:2] ^ set[5:4] ^ set[7:6] ^ {1'b0, set[8]};
  endfunction

  // A line sits in at most one way of its set
  function automatic bit lines_unique(logic [WAYS*TE_W-1:0] row, logic gen);
    logic [TE_W-1:0] a;
    logic [TE_W-1:0] b;
    bit pa;
    bit pb;
    for (int i = 0; i < WAYS; i++) begin
      a = row[i*TE_W+:TE_W];
      pa = (a[`THB_TE_PENDING] || (|a[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB])) &&
          !(a[`THB_TE_SYSCOH] && !a[`THB_TE_PENDING] && a[`THB_TE_SYSGEN] != gen);
      for (int j = i + 1; j < WAYS; j++) begin
        b = row[j*TE_W+:TE_W];
        pb = (b[`THB_TE_PENDING] || (|b[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB])) &&
            !(b[`THB_TE_SYSCOH] && !b[`THB_TE_PENDING] && b[`THB_TE_SYSGEN] != gen);
        if (pa && pb && a[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB] == b[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Both lines of a managed block sit in one aligned way pair, line 0 in the
  // even way, and are pending together on one tracker. Only a managed line
  // carries a written mark.
  function automatic bit pairs_whole(logic [WAYS*TE_W-1:0] row);
    logic [TE_W-1:0] a;
    logic [TE_W-1:0] b;
    bit ma;
    bit mb;
    for (int k = 0; k < WAYS / 2; k++) begin
      a  = row[2*k*TE_W+:TE_W];
      b  = row[(2*k+1)*TE_W+:TE_W];
      ma = a[`THB_TE_MANAGED] && (a[`THB_TE_PENDING] || (|a[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB]));
      mb = b[`THB_TE_MANAGED] && (b[`THB_TE_PENDING] || (|b[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB]));
      if (ma != mb) return 1'b0;
      if ((a[`THB_TE_WRITTEN] && !ma) || (b[`THB_TE_WRITTEN] && !mb)) return 1'b0;
      if (ma) begin
        if (a[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB+1] != b[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB+1])
          return 1'b0;
        if (a[`THB_TE_TAG_LSB] || !b[`THB_TE_TAG_LSB]) return 1'b0;
        if (a[`THB_TE_PENDING] != b[`THB_TE_PENDING]) return 1'b0;
        if (a[`THB_TE_PENDING] && (a[`THB_TE_TRK_MSB:`THB_TE_TRK_LSB] !=
                                   b[`THB_TE_TRK_MSB:`THB_TE_TRK_LSB]))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic [WAYS*TE_W-1:0] row_after;

  always_comb begin
    row_after = d_row;
    for (int w = 0; w < WAYS; w++) begin
      if (dec_row_we[w]) row_after[w*TE_W+:TE_W] = dec_row_new[w*TE_W+:TE_W];
    end
  end

  logic unique_ok;

  always_comb unique_ok = lines_unique(row_after, cur_gen_reg);

  logic pairs_ok;

  always_comb pairs_ok = pairs_whole(row_after);

  always @(negedge clk) begin
    if (rst_n && decided && d_read && !unique_ok) begin
      for (int w = 0; w < WAYS; w++) begin
        $display("%0t way %0d before %h after %h we %0d", $time, w, d_row[w*TE_W+:TE_W],
                 row_after[w*TE_W+:TE_W], dec_row_we[w]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_single_port_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done)
      (ram_read_fire && ram_wr_way_en != '0) |-> bank_of(
      ram_read_set
  ) != bank_of(
      ram_wr_set
  ));

  a_no_grant_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !a_grant);

  a_no_grant_in_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill |-> !a_grant);

  a_kill_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill |-> (32'(kb_count_reg) + 1 + 32'(c_valid_reg) + 32'(r_valid_reg)) <= 3);

  a_macro_room :
  assert property (@(posedge clk) disable iff (!rst_n) m_mac_valid |-> mac_count < `THB_L2_MAC_DEPTH);

  a_line_in_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) (decided && d_read) |-> unique_ok);

  a_managed_pairs_whole :
  assert property (@(posedge clk) disable iff (!rst_n) (decided && d_read) |-> pairs_ok);

  // The compressor side pairs managed eviction beats by their order, so the
  // line 0 written back by a respin or a pair split must be followed by line
  // 1 of the same block before any other managed eviction of the slice
  logic                     managed_ev;
  logic                     half_open_reg;
  logic [`THB_L2_SET_W-1:0] half_set_reg;
  logic [              2:0] half_pair_reg;

  always_comb managed_ev = m_mac_valid && m_mac_data[`THB_MAC_EV] && m_mac_data[`THB_MAC_EV_MANAGED];

  always @(posedge clk) begin
    if (!rst_n) begin
      half_open_reg <= 1'b0;
    end else if (managed_ev) begin
      half_open_reg <= respin_now || split_now;
      half_set_reg  <= m_mac_data[`THB_MAC_SET_MSB:`THB_MAC_SET_LSB];
      half_pair_reg <= m_mac_data[`THB_MAC_EV_WAY_MSB:`THB_MAC_EV_WAY_LSB+1];
    end
  end

  a_respin_line0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (managed_ev && (respin_now || split_now)) |-> !m_mac_data[`THB_MAC_EV_WAY_LSB]);

  // The odd line of a split leaves alone in the next cycle with its WBB entry
  a_split_even_now :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_now |-> (m_mac_valid && m_mac_data[`THB_MAC_EV] && !m_mac_data[`THB_MAC_EV_WAY_LSB] &&
                     m_wbb_alloc_valid && kill));

  a_split_odd_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_busy |-> (!d_valid_reg && m_mac_valid && m_mac_data[`THB_MAC_EV] &&
                     m_mac_data[`THB_MAC_EV_WAY_LSB] && m_wbb_alloc_valid));

  c_split :
  cover property (@(posedge clk) disable iff (!rst_n) split_now);

  a_respin_completed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (managed_ev && half_open_reg) |->
      (!respin_now && m_mac_data[`THB_MAC_SET_MSB:`THB_MAC_SET_LSB] == half_set_reg &&
       m_mac_data[`THB_MAC_EV_WAY_MSB:`THB_MAC_EV_WAY_LSB] == {half_pair_reg, 1'b1}));

  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (s_in_valid && !s_in_ready) |=> s_in_valid);

  a_flip_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) flip |-> !sweep_active_reg);

  // Line order between a set's park list and a tracker's list
  localparam logic [2:0] KIND_NEW = 3'd0;
  localparam logic [2:0] KIND_LINE = 3'd3;

  a_parked_set_new_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decided && d_kind == KIND_NEW && d_set_parked) |-> !cmd_join);

  a_list_replay_never_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decided && d_kind == KIND_LINE) |-> !(cmd_park || cmd_park_move));

  c_kill :
  cover property (@(posedge clk) disable iff (!rst_n) kill);

  c_wbb_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) m_wbb_alloc_valid);

endmodule

bind thb_l2_tag thb_l2_tag_chk u_thb_l2_tag_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .ram_read_fire    (ram_read_fire),
    .ram_read_set     (ram_read_set),
    .ram_wr_way_en    (ram_wr_way_en),
    .ram_wr_set       (ram_wr_set),
    .a_grant          (a_grant),
    .kill             (kill),
    .d_valid_reg      (d_valid_reg),
    .c_valid_reg      (c_valid_reg),
    .r_valid_reg      (r_valid_reg),
    .kb_count_reg     (kb_count_reg),
    .m_mac_valid      (m_mac_valid),
    .m_mac_data       (m_mac_data),
    .respin_now       (respin_now),
    .split_now        (split_now),
    .pair_busy        (pair_busy),
    .mac_count        (mac_count),
    .d_row            (d_row),
    .decided          (decided),
    .d_read           (d_op_reg[3]),
    .dec_row_we       (dec_row_we),
    .dec_row_new      (dec_row_new),
    .cur_gen_reg      (cur_gen_reg),
    .s_in_valid       (s_in_valid),
    .s_in_ready       (s_in_ready),
    .m_wbb_alloc_valid(m_wbb_alloc_valid),
    .flip             (flip),
    .sweep_active_reg (sweep_active_reg),
    .d_kind           (d_op_reg[2:0]),
    .d_set_parked     (d_word[`THB_L2_LRU_W]),
    .cmd_join         (cmd_join),
    .cmd_park         (cmd_park),
    .cmd_park_move    (cmd_park_move)
);
