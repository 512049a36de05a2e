// =============================================================================
// thb_l2_out_chk.sv
// Bound checker for the L2 slice response port
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_out_chk #(
    parameter int WAIT_W = `THB_L2_WAIT_W
) (
    input logic            clk,
    input logic            rst_n,
    input logic            beat_valid,
    input logic            refetch_beat,
    input logic            refetch_room,
    input logic [WAIT_W-1:0] rsp_entry,
    input logic [WAIT_W:0] hold_wr_addr,
    input logic            item_valid,
    input logic            item_push,
    input logic            item_room,
    input logic [WAIT_W:0] hold_rd_addr,
    input logic            m_rsp_valid,
    input logic            send_reg,
    input logic            hold_lost,
    input logic            rsp_valid_reg
);

  localparam int ROWS = 2 << WAIT_W;

  // Rows that hold a beat not yet read out
  logic [ROWS-1:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= '0;
    end else begin
      if (item_valid) held_reg[hold_rd_addr] <= 1'b0;
      // A refetched part drops the half it holds and starts again
      if (refetch_beat) begin
        held_reg[{rsp_entry, 1'b0}] <= 1'b0;
        held_reg[{rsp_entry, 1'b1}] <= 1'b0;
      end
      if (beat_valid) held_reg[hold_wr_addr] <= 1'b1;
    end
  end

  a_row_free :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> !held_reg[hold_wr_addr]);

  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> held_reg[hold_rd_addr]);

  a_item_room :
  assert property (@(posedge clk) disable iff (!rst_n) item_push |-> item_room);

  // Each wait entry is queued at most once, so the queue never fills
  a_refetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) refetch_beat |-> refetch_room);

  // A beat whose control field was lost in the hold RAM is not sent
  a_send_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid |=> send_reg ##1 (rsp_valid_reg || $past(hold_lost)));

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_rsp_valid));

endmodule

bind thb_l2_out thb_l2_out_chk u_thb_l2_out_chk (.*);
