// =============================================================================
// thb_l2_data_chk.sv
// Bound checker for the L2 data array
// =============================================================================

`include "thb_defs.vh"

module thb_l2_data_chk #(
    parameter DEST_W = 16,
    parameter BANKS  = 4,
    parameter BANK_W = 2,
    parameter ROW_W  = `THB_L2_BANK_ROW_W
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_cmd_valid,
    input wire                     s_cmd_ready,
    input wire                     s_cmd_write,
    input wire [`THB_L2_SET_W-1:0] s_cmd_set,
    input wire [`THB_L2_WAY_W-1:0] s_cmd_way,
    input wire                     s_cmd_half,
    input wire [  `THB_MASK_W-1:0] s_cmd_mask,
    input wire [  `THB_BEAT_W-1:0] s_cmd_data,
    input wire                     s_cmd_pair,
    input wire [       DEST_W-1:0] s_cmd_dest,
    input wire                     s_cmd_block,
    input wire                     s_side_write,
    input wire                     side_room,
    input wire [        BANKS-1:0] side_valid,
    input wire                     block_accept,
    input wire                     m_rd_valid,
    input wire                     m_mrg_valid,
    input wire                     busy,
    input wire                     cmd_accept,
    input wire [       BANK_W-1:0] cmd_bank,
    input wire [        ROW_W-1:0] cmd_row,
    input wire                     cmd_rmw,
    input wire                     pair_open_reg,
    input wire [        BANKS-1:0] head_valid,
    input wire [        BANKS-1:0] head_pair_first,
    input wire [        BANKS-1:0] head_pair_second,
    input wire [  BANKS*ROW_W-1:0] head_row,
    input wire [        BANKS-1:0] write_pick,
    input wire [        BANKS-1:0] read_pick,
    input wire [        BANKS-1:0] second_pick,
    input wire [        BANKS-1:0] bank_lock,
    input wire [        BANKS-1:0] d_write,
    input wire [        BANKS-1:0] rmw_done,
    input wire [        ROW_W-1:0] d_row_reg,
    input wire                     i_valid_reg,
    input wire                     i_rmw_reg
);

  // ===========================================================================
  // Command handshake
  // ===========================================================================

  // Held command keeps its payload
  property p_cmd_stable;
    @(posedge clk) disable iff (!rst_n) (s_cmd_valid && !s_cmd_ready) |=> (s_cmd_valid && $stable(
        {s_cmd_write, s_cmd_set, s_cmd_way, s_cmd_half, s_cmd_mask,
                                 s_cmd_data, s_cmd_pair, s_cmd_dest, s_cmd_block}
    ));
  endproperty
  a_cmd_stable :
  assert property (p_cmd_stable);

  // Second half of a pair is the other half of the same line, and a read
  a_pair_second_read :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (cmd_accept && pair_open_reg) |-> !s_cmd_write
  );

  logic [ ROW_W-1:0] pair_row_reg;
  logic [BANK_W-1:0] pair_bank_reg;
  always_ff @(posedge clk) begin
    if (cmd_accept) begin
      pair_row_reg  <= cmd_row;
      pair_bank_reg <= cmd_bank;
    end
  end

  a_pair_second_line :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (cmd_accept && pair_open_reg) |->
        ((cmd_row == pair_row_reg) && (cmd_bank == (pair_bank_reg ^ 2'b01)))
  );

  // ===========================================================================
  // Bank access
  // ===========================================================================

  // One read-pipeline issue a cycle
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({read_pick, second_pick}));

  // Pair halves issue on consecutive cycles, so their beats are adjacent
  a_pair_adjacent :
  assert property (
    @(posedge clk) disable iff (!rst_n) (|(read_pick & head_pair_first)) |=> (|second_pick)
  );

  // Reads leave a fixed two cycles after their RAM access
  a_read_latency :
  assert property (
    @(posedge clk) disable iff (!rst_n) (i_valid_reg && !i_rmw_reg) |-> ##2 m_rd_valid
  );

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
      // At most one access to a bank in a cycle
      a_one_access :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {d_write[bank], write_pick[bank], read_pick[bank], second_pick[bank]}
      ));

      // Nothing else enters a bank between a merge's read and its write
      a_merge_lock :
      assert property (
        @(posedge clk) disable iff (!rst_n)
          bank_lock[bank] |-> !(write_pick[bank] || read_pick[bank] || second_pick[bank])
      );

      // The forced second half is at the head of its queue
      a_second_head :
      assert property (
        @(posedge clk) disable iff (!rst_n)
          second_pick[bank] |-> (head_valid[bank] && head_pair_second[bank])
      );
    end
  endgenerate

  // ===========================================================================
  // Per-bank order
  // ===========================================================================

  // Reference queue per bank: {rmw, row}, in acceptance order
  logic [ROW_W:0] order_queue[BANKS][$];
  logic order_error_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) order_queue[b].delete();
      order_error_reg <= 1'b0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        logic [ROW_W-1:0] row;
        row = head_row[b*ROW_W+:ROW_W];
        if (write_pick[b] || read_pick[b] || second_pick[b]) begin
          if (order_queue[b].size() == 0) begin
            order_error_reg <= 1'b1;
          end else if (order_queue[b][0][ROW_W-1:0] != row) begin
            order_error_reg <= 1'b1;
          end else if (!(read_pick[b] && order_queue[b][0][ROW_W])) begin
            void'(order_queue[b].pop_front());
          end
        end
        if (rmw_done[b]) begin
          if ((order_queue[b].size() == 0) || !order_queue[b][0][ROW_W] ||
              (order_queue[b][0][ROW_W-1:0] != d_row_reg)) begin
            order_error_reg <= 1'b1;
          end else begin
            void'(order_queue[b].pop_front());
          end
        end
      end
      if (block_accept) begin
        for (int b = 0; b < BANKS; b++) order_queue[b].push_back({1'b0, cmd_row});
      end else if (cmd_accept) begin
        order_queue[cmd_bank].push_back({cmd_rmw, cmd_row});
      end
    end
  end

  // ===========================================================================
  // Block writes
  // ===========================================================================

  // A block write is a write, never part of a pair, and finds all four of
  // its halves in the side queues
  a_block_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_cmd_valid && s_cmd_block) |-> (s_cmd_write && !pair_open_reg));

  a_block_halves :
  assert property (@(posedge clk) disable iff (!rst_n) block_accept |-> (&side_valid));

  a_side_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_side_write |-> side_room);

  a_bank_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_error_reg);

  // ===========================================================================
  // Every read returns exactly once
  // ===========================================================================

  logic [31:0] outstanding_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= '0;
    end else begin
      outstanding_reg <= outstanding_reg + 32'(cmd_accept && !s_cmd_write) - 32'(m_rd_valid);
    end
  end

  a_no_extra_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd_valid |-> (outstanding_reg != 0));

  a_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> (outstanding_reg == 0));

  // ===========================================================================
  // Every merge is reported exactly once, never beside a read beat
  // ===========================================================================

  logic [31:0] merges_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merges_reg <= '0;
    end else begin
      merges_reg <= merges_reg + 32'(cmd_accept && cmd_rmw && !s_cmd_block) - 32'(m_mrg_valid);
    end
  end

  a_merge_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_mrg_valid |-> (merges_reg != 0));

  a_merge_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> (merges_reg == 0));

  a_merge_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_mrg_valid && m_rd_valid));

endmodule

bind thb_l2_data thb_l2_data_chk #(.DEST_W(DEST_W)) u_chk (.*);
