// =============================================================================
// thb_l2_zfill_chk.sv
// Staging slot and feeder checks
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_zfill_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic [ `THB_L2_ZSLOTS-1:0] busy,
    input logic                       slot_grant,
    input logic [`THB_L2_ZSLOT_W-1:0] grant_slot,
    input logic                       free_valid,
    input logic [`THB_L2_ZSLOT_W-1:0] free_slot,
    input logic [                1:0] wr_valid,
    input logic [`THB_L2_ZSLOT_W-1:0] wr_slot,
    input logic [                1:0] wr_beat,
    input logic                       pres,
    input logic                       pres_raw,
    input logic [                1:0] raw_beat,
    input logic                       raw_turn,
    input logic                       direct,
    input logic                       dec_ready
);

  // Slots
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) slot_grant |-> !busy[grant_slot]);

  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> busy[free_slot]);

  a_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid != 2'b00) |-> busy[wr_slot]);

  // Feeder
  a_direct_alone :
  assert property (@(posedge clk) disable iff (!rst_n) direct |-> (!pres && dec_ready));

  // A raw block leaves whole once started
  a_raw_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pres && pres_raw && (raw_beat != 2'd0)) |-> raw_turn);

endmodule

bind thb_l2_zfill thb_l2_zfill_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .busy      (busy_reg),
    .slot_grant(s_slot_grant),
    .grant_slot(s_slot_id),
    .free_valid(s_free_valid),
    .free_slot (s_free_slot),
    .wr_valid  (s_wr_valid),
    .wr_slot   (s_wr_slot),
    .wr_beat   (s_wr_beat),
    .pres      (pres_reg),
    .pres_raw  (pres_raw_reg),
    .raw_beat  (raw_beat_reg),
    .raw_turn  (raw_turn),
    .direct    (direct),
    .dec_ready (dec_ready)
);
