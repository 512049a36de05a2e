// =============================================================================
// thb_core_port_chk.sv
// Cluster port rules kept by the driver
// =============================================================================

`timescale 1ns / 1ps

module thb_core_port_chk #(
    parameter int CLUSTER = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_core_valid,
    input logic         s_core_ready,
    input logic [  1:0] s_core_op,
    input logic [  1:0] s_core_scope,
    input logic [  1:0] s_core_sem,
    input logic [  1:0] s_core_mtype,
    input logic [  5:0] s_core_wave,
    input logic [  8:0] s_core_tag,
    input logic [ 39:0] s_core_addr,
    input logic [ 63:0] s_core_mask,
    input logic [511:0] s_core_wdata,
    input logic [  3:0] s_core_amo_op,
    input logic         s_core_amo_size,
    input logic [ 63:0] s_core_amo_cmp,
    input logic         s_core_rsp_valid,
    input logic         s_core_rsp_ready,
    input logic [  8:0] s_core_rsp_tag
);

  localparam int TAGS = 512;
  localparam int RSP_READY_GAP = 64;

  // ===========================================================================
  // Request held until accepted
  // ===========================================================================

  logic [707:0] payload;

  assign payload = {
    s_core_op,
    s_core_scope,
    s_core_sem,
    s_core_mtype,
    s_core_wave,
    s_core_tag,
    s_core_addr,
    s_core_mask,
    s_core_wdata,
    s_core_amo_op,
    s_core_amo_size,
    s_core_amo_cmp
  };

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_core_valid && !s_core_ready |=> s_core_valid && $stable(payload))
  else $error("cluster %0d: request dropped or changed before it was accepted", CLUSTER);

  // ===========================================================================
  // Tags and response back-pressure
  // ===========================================================================

  bit     tag_out      [TAGS];
  int     ready_low;
  longint stalled_ready;
  int     violations;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (tag_out[t]) tag_out[t] = 1'b0;
      ready_low = 0;
    end else begin
      if (s_core_rsp_valid && s_core_rsp_ready) tag_out[s_core_rsp_tag] = 1'b0;
      if (s_core_valid && s_core_ready && ((s_core_op != 2'd1) || s_core_sem[1])) begin
        if (tag_out[s_core_tag]) begin
          violations++;
          $error("cluster %0d: tag %0d reused before its response", CLUSTER, s_core_tag);
        end
        tag_out[s_core_tag] = 1'b1;
      end

      // Response ready never waits for a request to be accepted
      if (s_core_valid && !s_core_ready && s_core_rsp_ready) stalled_ready++;
      ready_low = (s_core_rsp_valid && !s_core_rsp_ready) ? ready_low + 1 : 0;
      if (ready_low > RSP_READY_GAP) begin
        violations++;
        $error("cluster %0d: response ready low for %0d cycles", CLUSTER, ready_low);
        ready_low = 0;
      end
    end
  end

endmodule
