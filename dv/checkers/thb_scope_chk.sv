// =============================================================================
// thb_scope_chk.sv
// Bound checker for thb_scope
// =============================================================================

`include "thb_defs.vh"

module thb_scope_chk #(
    parameter int WAVES = `THB_WAVES
) (
    input logic             clk,
    input logic             rst_n,
    input logic             epoch_reg,
    input logic [      5:0] wr_count_reg   [    2],
    input logic [      9:0] ld_count_reg   [    2],
    input logic [      4:0] wave_wr_reg    [WAVES],
    input logic [      9:0] wave_ld_reg    [WAVES],
    input logic             item_inc_en,
    input logic             item_inc_epoch,
    input logic             ld_inc_en,
    input logic             ld_inc_epoch,
    input logic [      1:0] batch_state_reg,
    input logic             flip,
    input logic             flip_allowed,
    input logic             rsp_valid,
    input logic             rsp_ready,
    input logic [      5:0] rsp_wave_reg,
    input logic [      2:0] state_reg      [WAVES],
    input logic             pkt_valid,
    input logic             pkt_take,
    input logic             rsp_check_reg,
    input logic             evt_valid,
    input logic             evt_room,
    input logic             start_en,
    input logic [      1:0] start_kind,
    input logic [      5:0] start_wave,
    input logic [WAVES-1:0] rel_done_reg,
    input logic [WAVES-1:0] rel_err_reg
);

  localparam logic [1:0] B_IDLE = 2'd0;
  localparam logic [2:0] W_RSP = 3'd5;
  localparam logic [1:0] KIND_FAIL = 2'd3;

  // Counters never wrap below zero or past their bounds
  bit wave_bad;
  always @(posedge clk) begin
    bit bad;
    bad = 1'b0;
    for (int w = 0; w < WAVES; w++) begin
      if (wave_wr_reg[w] > 5'd24 || wave_ld_reg[w] > 10'd520) bad = 1'b1;
    end
    wave_bad <= bad;
  end

  a_epoch_counts_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_count_reg[0] <= 6'd24 && wr_count_reg[1] <= 6'd24 && ld_count_reg[0] <= 10'd520 &&
      ld_count_reg[1] <= 10'd520);

  a_wave_counts_range :
  assert property (@(posedge clk) disable iff (!rst_n) !wave_bad);

  // Nothing new is counted into the epoch being drained
  a_no_item_in_drain_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      batch_state_reg != B_IDLE && item_inc_en |-> item_inc_epoch == epoch_reg);

  a_no_load_in_drain_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      batch_state_reg != B_IDLE && ld_inc_en |-> ld_inc_epoch == epoch_reg);

  // A generation flips only after the sweep and the old MSHRs are gone
  a_flip_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) flip |-> flip_allowed);

  a_flip_single :
  assert property (@(posedge clk) disable iff (!rst_n) flip |=> !flip);

  // Responses only for wavefronts that finished their action
  a_rsp_state :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> state_reg[rsp_wave_reg] == W_RSP);

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_wave_reg
  ));

  a_pkt_take :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_take |-> pkt_valid);

  // An acquire data record comes only in the cycle after its read, which
  // starts only with room for it
  a_record_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> rsp_check_reg && rsp_valid);

  a_read_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_check_reg |-> $past(evt_room));

  // An access is answered as failed only after its own release failed
  a_fail_after_release_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_en && start_kind == KIND_FAIL |-> rel_done_reg[start_wave] && rel_err_reg[start_wave]);

endmodule

bind thb_scope thb_scope_chk u_thb_scope_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .epoch_reg      (epoch_reg),
    .wr_count_reg   (wr_count_reg),
    .ld_count_reg   (ld_count_reg),
    .wave_wr_reg    (wave_wr_reg),
    .wave_ld_reg    (wave_ld_reg),
    .item_inc_en    (item_inc_en),
    .item_inc_epoch (item_inc_epoch),
    .ld_inc_en      (ld_inc_en),
    .ld_inc_epoch   (ld_inc_epoch),
    .batch_state_reg(batch_state_reg),
    .flip           (flip),
    .flip_allowed   (flip_allowed),
    .rsp_valid      (rsp_valid),
    .rsp_ready      (rsp_ready),
    .rsp_wave_reg   (rsp_wave_reg),
    .state_reg      (state_reg),
    .pkt_valid      (pkt_valid),
    .pkt_take       (pkt_take),
    .rsp_check_reg  (rsp_check_reg),
    .evt_valid      (evt_valid),
    .evt_room       (evt_room),
    .start_en       (start_en),
    .start_kind     (start_kind),
    .start_wave     (start_wave),
    .rel_done_reg   (rel_done_reg),
    .rel_err_reg    (rel_err_reg)
);
