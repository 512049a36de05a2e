// =============================================================================
// thb_zb_port_chk.sv
// Back-end port rules kept by the driver
// =============================================================================

`timescale 1ns / 1ps

module thb_zb_port_chk #(
    parameter int CLUSTER = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_zb_valid,
    input logic         s_zb_ready,
    input logic         s_zb_write,
    input logic [  1:0] s_zb_size,
    input logic [ 39:0] s_zb_addr,
    input logic [  5:0] s_zb_tag,
    input logic         s_zb_wvalid,
    input logic         s_zb_wready,
    input logic [511:0] s_zb_wdata,
    input logic [ 63:0] s_zb_wstrb,
    input logic         s_zb_wlast,
    input logic         s_zb_rsp_valid,
    input logic         s_zb_rsp_ready,
    input logic [  5:0] s_zb_rsp_tag,
    input logic         s_zb_rsp_last
);

  localparam int TAGS = 64;
  localparam int RSP_READY_GAP = 64;

  // ===========================================================================
  // Request and write beat held until accepted
  // ===========================================================================

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_zb_valid && !s_zb_ready |=> s_zb_valid && $stable({s_zb_write, s_zb_size, s_zb_addr, s_zb_tag}))
  else $error("back end %0d: request dropped or changed before it was accepted", CLUSTER);

  a_wvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_zb_wvalid && !s_zb_wready |=> s_zb_wvalid && $stable({s_zb_wdata, s_zb_wstrb, s_zb_wlast}))
  else $error("back end %0d: write beat dropped or changed before it was accepted", CLUSTER);

  // ===========================================================================
  // Tags, alignment and response back-pressure
  // ===========================================================================

  bit tag_out  [TAGS];
  int ready_low;
  int violations;

  function automatic int size_bytes(logic [1:0] size);
    case (size)
      2'd0: return 32;
      2'd1: return 64;
      2'd2: return 128;
      default: return 256;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (tag_out[t]) tag_out[t] = 1'b0;
      ready_low = 0;
    end else begin
      if (s_zb_rsp_valid && s_zb_rsp_ready && s_zb_rsp_last) tag_out[s_zb_rsp_tag] = 1'b0;
      if (s_zb_valid && s_zb_ready) begin
        if (tag_out[s_zb_tag]) begin
          violations++;
          $error("back end %0d: tag %0d reused while outstanding", CLUSTER, s_zb_tag);
        end
        if ((int'(s_zb_addr[7:0]) % size_bytes(s_zb_size)) != 0) begin
          violations++;
          $error("back end %0d: address %010h not aligned to size %0d", CLUSTER, s_zb_addr,
                 s_zb_size);
        end
        tag_out[s_zb_tag] = 1'b1;
      end
      ready_low = (s_zb_rsp_valid && !s_zb_rsp_ready) ? ready_low + 1 : 0;
      if (ready_low > RSP_READY_GAP) begin
        violations++;
        $error("back end %0d: response ready low for %0d cycles", CLUSTER, ready_low);
        ready_low = 0;
      end
    end
  end

endmodule
