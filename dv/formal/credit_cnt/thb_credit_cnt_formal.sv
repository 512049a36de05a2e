// =============================================================================
// thb_credit_cnt_formal.sv
// Formal harness for thb_credit_cnt
// =============================================================================

module thb_credit_cnt_formal #(
    parameter MAX     = 5,
    parameter COUNT_W = $clog2(MAX + 1)
) (
    input wire clk,
    input wire rst_n,
    input wire consume,
    input wire credit_return
);

  localparam integer MAX_VALUE = MAX;

  wire [COUNT_W-1:0] count;
  wire               available;

  thb_credit_cnt #(
      .MAX    (MAX),
      .COUNT_W(COUNT_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .consume      (consume),
      .credit_return(credit_return),
      .count        (count),
      .available    (available)
  );

  // ===========================================================================
  // Reset and outstanding credits
  // ===========================================================================

  // The harness alone starts from a known state, to force the first reset
  reg started_reg = 1'b0;
  reg [COUNT_W:0] outstanding_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n) begin
      outstanding_reg <= {(COUNT_W + 1) {1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + consume - credit_return;
    end
  end

  // ===========================================================================
  // Channel rules
  // ===========================================================================

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n && consume) begin
      assume (available);
    end
    if (rst_n && credit_return) begin
      assume (outstanding_reg != {(COUNT_W + 1) {1'b0}});
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(*) begin
    if (started_reg && rst_n) begin
      a_count_range : assert (count <= MAX_VALUE);
      a_count_balance : assert (count + outstanding_reg == MAX_VALUE);
      a_available : assert (available == (count != {COUNT_W{1'b0}}));
    end
  end

endmodule
