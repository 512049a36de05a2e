// =============================================================================
// thb_credit_cnt.v
// Credit counter for a credited channel
// =============================================================================

module thb_credit_cnt #(
    parameter MAX     = 4,
    parameter COUNT_W = $clog2(MAX + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               consume,
    input  wire               credit_return,
    output wire [COUNT_W-1:0] count,
    output wire               available
);

  localparam integer MAX_VALUE = MAX;
  localparam [COUNT_W-1:0] MAX_COUNT = MAX_VALUE[COUNT_W-1:0];

  reg [COUNT_W-1:0] count_reg;

  assign count = count_reg;
  assign available = (count_reg != {COUNT_W{1'b0}});

  // Consume and return in one cycle cancel
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= MAX_COUNT;
    end else if (consume && !credit_return) begin
      count_reg <= count_reg - 1'b1;
    end else if (credit_return && !consume) begin
      count_reg <= count_reg + 1'b1;
    end
  end

endmodule
