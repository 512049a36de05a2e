// =============================================================================
// thb_zdecomp_code.v
// Block code to sector count and beats
// =============================================================================

`include "thb_defs.vh"

module thb_zdecomp_code (
    input  wire [`THB_ZCODE_W-1:0] code,
    input  wire [ `THB_ZFMT_W-1:0] format,
    output reg                     valid,
    output reg  [             3:0] sectors,
    output wire [             1:0] last_beat
);

  localparam FMT_NONE = 2'd3;

  always @(*) begin
    valid   = 1'b1;
    sectors = 4'd0;
    case (code)
      `THB_ZCODE_RAW: begin
        sectors = 4'd8;
      end
      `THB_ZCODE_CLEAR: begin
        valid = (format != FMT_NONE);
      end
      `THB_ZCODE_P1_8X8: begin
        valid   = (format == `THB_ZFMT_D16) || (format == `THB_ZFMT_D24);
        sectors = 4'd1;
      end
      `THB_ZCODE_P2_8X8: begin
        valid   = (format == `THB_ZFMT_D16) || (format == `THB_ZFMT_D24);
        sectors = (format == `THB_ZFMT_D16) ? 4'd2 : 4'd1;
      end
      `THB_ZCODE_P1_4X4: begin
        valid   = (format == `THB_ZFMT_D16) || (format == `THB_ZFMT_D24);
        sectors = (format == `THB_ZFMT_D16) ? 4'd2 : 4'd1;
      end
      `THB_ZCODE_PX_4X4: begin
        valid   = (format == `THB_ZFMT_D16) || (format == `THB_ZFMT_D24);
        sectors = (format == `THB_ZFMT_D16) ? 4'd4 : 4'd2;
      end
      `THB_ZCODE_OFS12: begin
        valid   = (format != FMT_NONE);
        sectors = (format == `THB_ZFMT_D16) ? 4'd7 : 4'd4;
      end
      `THB_ZCODE_OFS16: begin
        valid   = (format == `THB_ZFMT_D24) || (format == `THB_ZFMT_D32F);
        sectors = 4'd5;
      end
      default: begin
        // POISON and the reserved codes carry no payload
        valid = 1'b0;
      end
    endcase

    if (!valid) begin
      sectors = 4'd0;
    end
  end

  // One beat per two sectors, and one beat for an empty payload
  assign last_beat = (sectors > 4'd6) ? 2'd3 : (sectors > 4'd4) ? 2'd2 : (sectors > 4'd2) ? 2'd1 : 2'd0;

endmodule
