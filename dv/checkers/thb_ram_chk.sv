// =============================================================================
// thb_ram_chk.sv
// Bound checkers for thb_ram_sp and thb_ram_1r1w
// =============================================================================

// The RAMs have no reset, so checks start on the second edge. The caller's
// synchronous reset has not yet taken effect on the first.
module thb_ram_sp_chk #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  bit armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  a_enable_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(en));

  a_access_known :
  assert property (@(posedge clk) disable iff (!armed) en |-> !$isunknown({we, addr}));

  a_address_range :
  assert property (@(posedge clk) disable iff (!armed) en |-> (32'(addr) < DEPTH));

endmodule

module thb_ram_1r1w_chk #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  bit armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  a_enable_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({wr_en, rd_en}));

  a_write_known :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> !$isunknown(wr_addr));

  a_read_known :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> !$isunknown(rd_addr));

  a_write_range :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> (32'(wr_addr) < DEPTH));

  a_read_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> (32'(rd_addr) < DEPTH));

endmodule

bind thb_ram_sp thb_ram_sp_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_thb_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind thb_ram_1r1w thb_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_thb_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
