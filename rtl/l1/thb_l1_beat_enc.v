// =============================================================================
// thb_l1_beat_enc.v
// Transit beat SECDED encoder with poison bits
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_beat_enc (
    input  wire [     `THB_BEAT_W-1:0] data,
    input  wire [`THB_TB_GRANULES-1:0] poison,
    output wire [       `THB_TB_W-1:0] code
);

  localparam GRANULES = `THB_TB_GRANULES;
  localparam DATA_W = `THB_TB_DATA_W;
  localparam CHECK_W = `THB_TB_CHECK_W;
  localparam GRANULE_W = `THB_TB_GRANULE_W;

  genvar g;
  generate
    for (g = 0; g < GRANULES; g = g + 1) begin : gen_granule
      wire [CHECK_W-1:0] check;

      thb_secded_enc #(
          .DATA_W (DATA_W + 1),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data ({poison[g], data[g*DATA_W+:DATA_W]}),
          .check(check)
      );

      assign code[g*GRANULE_W+:GRANULE_W] = {check, poison[g], data[g*DATA_W+:DATA_W]};
    end
  endgenerate

endmodule
