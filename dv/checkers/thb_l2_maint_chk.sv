// =============================================================================
// thb_l2_maint_chk.sv
// Bound checker for the slice maintenance engine
// =============================================================================

`include "thb_defs.vh"

module thb_l2_maint_chk (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         s_maint_valid,
    input wire                         s_maint_ready,
    input wire                         m_maint_done,
    input wire                         m_maint_err,
    input wire                         m_walk_valid,
    input wire                         m_walk_ready,
    input wire [                  1:0] m_walk_kind,
    input wire [    `THB_L2_SET_W-1:0] m_walk_set,
    input wire [    `THB_L2_WAY_W-1:0] m_walk_way,
    input wire [    `THB_L2_TAG_W-1:0] m_walk_tag,
    input wire [                  2:0] m_walk_action,
    input wire [      `THB_ADDR_W-1:0] m_walk_addr,
    input wire                         m_hold_valid,
    input wire [`THB_SURF_INDEX_W-1:0] m_hold_surface,
    input wire                         m_meta_valid,
    input wire                         m_meta_ready,
    input wire [                  1:0] m_meta_op,
    input wire                         m_code_valid,
    input wire                         m_code_ready,
    input wire [      `THB_ADDR_W-1:0] m_code_addr,
    input wire                         busy,
    input wire [                  4:0] retry_count_reg,
    input wire                         retry_push,
    input wire                         retry_pop,
    input wire [                  2:0] work_count_reg,
    input wire [                  2:0] reserved_reg,
    input wire                         work_push,
    input wire [                  3:0] inflight_reg,
    input wire                         slot_valid_reg
);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_walk_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_walk_valid && !m_walk_ready) |=>
        (m_walk_valid && $stable(
      {m_walk_kind, m_walk_set, m_walk_way, m_walk_tag, m_walk_action, m_walk_addr}
  )));

  a_meta_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_meta_valid && !m_meta_ready) |=> (m_meta_valid && $stable(
      m_meta_op
  )));

  a_code_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_code_valid && !m_code_ready) |=> (m_code_valid && $stable(
      m_code_addr
  )));

  a_walk_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_walk_valid |-> !$isunknown(
      {m_walk_kind, m_walk_set, m_walk_action, m_walk_addr}
  ));

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) s_maint_ready == !busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_maint_done |=> !m_maint_done);

  a_err_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) m_maint_err |-> m_maint_done);

  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> !(m_walk_valid || m_meta_valid || m_code_valid || m_hold_valid));

  a_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (m_hold_valid && $past(
      m_hold_valid
  )) |-> $stable(
      m_hold_surface
  ));

  a_codes_under_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_code_valid |-> m_hold_valid);

  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !(m_walk_valid || m_code_valid || m_meta_valid || m_maint_done));

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  a_retry_bound :
  assert property (@(posedge clk) disable iff (!rst_n) retry_count_reg <= 5'd16);

  a_retry_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (retry_push && !retry_pop) |-> (retry_count_reg < 5'd16));

  a_retry_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) retry_pop |-> (retry_count_reg != 5'd0));

  a_work_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (work_count_reg <= reserved_reg) && (reserved_reg <= 3'd4));

  a_work_room :
  assert property (@(posedge clk) disable iff (!rst_n) work_push |-> (work_count_reg < 3'd4));

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inflight_reg <= 4'd8) && (slot_valid_reg -> (inflight_reg != 4'd0)));

endmodule

bind thb_l2_maint thb_l2_maint_chk u_thb_l2_maint_chk (.*);
