// =============================================================================
// thb_l2_trk_pick_chk.sv
// Bound checker for the L2 tracker picks
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_trk_pick_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic [`THB_L2_TRACKERS-1:0] is_free,
    input logic [     `THB_L2_TRK_W:0] free_count,
    input logic                        alloc,
    input logic [`THB_L2_TRACKERS-1:0] is_filled,
    input logic [   `THB_L2_TRK_W-1:0] fill_trk,
    input logic                        fill_found,
    input logic                        fill_grant,
    input logic [`THB_L2_TRACKERS-1:0] can_line,
    input logic [   `THB_L2_TRK_W-1:0] line_trk,
    input logic                        line_found,
    input logic                        line_grant,
    input logic [`THB_L2_TRACKERS-1:0] can_park,
    input logic [   `THB_L2_TRK_W-1:0] park_trk,
    input logic                        park_found,
    input logic                        park_grant,
    input logic [   `THB_L2_TRK_W-1:0] grant_trk
);

  localparam int TRKS = `THB_L2_TRACKERS;

  // ===========================================================================
  // Free count
  // ===========================================================================

  // The count is the free trackers of the previous cycle less its allocation
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (32'(free_count) == $countones(
      $past(is_free)
  ) - 32'($past(
      alloc
  ))));

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> (is_free != '0));

  // ===========================================================================
  // Picks
  // ===========================================================================

  a_fill_pick :
  assert property (@(posedge clk) disable iff (!rst_n) fill_found |-> is_filled[fill_trk]);

  a_line_pick :
  assert property (@(posedge clk) disable iff (!rst_n) line_found |-> can_line[line_trk]);

  a_park_pick :
  assert property (@(posedge clk) disable iff (!rst_n) park_found |-> can_park[park_trk]);

  a_fill_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_grant |-> (fill_found && (grant_trk == fill_trk)));

  a_line_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_grant |-> (line_found && (grant_trk == line_trk)));

  a_park_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_grant |-> (park_found && (grant_trk == park_trk)));

endmodule

bind thb_l2_trk_pick thb_l2_trk_pick_chk u_thb_l2_trk_pick_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .is_free   (is_free),
    .free_count(free_count),
    .alloc     (alloc),
    .is_filled (is_filled),
    .fill_trk  (fill_trk),
    .fill_found(fill_found),
    .fill_grant(fill_grant),
    .can_line  (can_line),
    .line_trk  (line_trk),
    .line_found(line_found),
    .line_grant(line_grant),
    .can_park  (can_park),
    .park_trk  (park_trk),
    .park_found(park_found),
    .park_grant(park_grant),
    .grant_trk (grant_trk)
);
