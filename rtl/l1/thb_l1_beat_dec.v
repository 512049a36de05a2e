// =============================================================================
// thb_l1_beat_dec.v
// Transit beat SECDED decoder with poison bits
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_beat_dec (
    input  wire [       `THB_TB_W-1:0] code,
    output wire [     `THB_BEAT_W-1:0] data,
    output wire [`THB_TB_GRANULES-1:0] poison,
    output wire [`THB_TB_GRANULES-1:0] err_single,
    output wire [`THB_TB_GRANULES-1:0] err_double
);

  localparam GRANULES = `THB_TB_GRANULES;
  localparam DATA_W = `THB_TB_DATA_W;
  localparam CHECK_W = `THB_TB_CHECK_W;
  localparam GRANULE_W = `THB_TB_GRANULE_W;

  // Corrected check bits and syndromes are not used
  /* verilator lint_off PINCONNECTEMPTY */

  genvar g;
  generate
    for (g = 0; g < GRANULES; g = g + 1) begin : gen_granule
      wire [GRANULE_W-1:0] word = code[g*GRANULE_W+:GRANULE_W];

      thb_secded_dec #(
          .DATA_W (DATA_W + 1),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      (word[DATA_W:0]),
          .check     (word[GRANULE_W-1:DATA_W+1]),
          .data_out  ({poison[g], data[g*DATA_W+:DATA_W]}),
          .check_out (),
          .syndrome  (),
          .err_single(err_single[g]),
          .err_double(err_double[g])
      );
    end
  endgenerate

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
