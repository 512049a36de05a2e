// =============================================================================
// thb_formal_tag.sv
// Queue position of one tagged word in a proof
// =============================================================================

module thb_formal_tag #(
    parameter COUNT_W = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push_tag,
    input  wire               pop,
    input  wire [COUNT_W-1:0] occupancy,
    output wire               is_out,
    output wire               is_in,
    output wire               is_gone,
    output wire               at_head,
    output reg  [COUNT_W-1:0] ahead_reg
);

  localparam [1:0] TAG_OUT = 2'd0;
  localparam [1:0] TAG_IN = 2'd1;
  localparam [1:0] TAG_GONE = 2'd2;

  reg [1:0] state_reg;

  assign is_out  = (state_reg == TAG_OUT);
  assign is_in   = (state_reg == TAG_IN);
  assign is_gone = (state_reg == TAG_GONE);
  assign at_head = is_in && (ahead_reg == {COUNT_W{1'b0}});

  // Words ahead of the tagged word, counted down as the queue pops
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= TAG_OUT;
      ahead_reg <= {COUNT_W{1'b0}};
    end else if (push_tag) begin
      state_reg <= TAG_IN;
      ahead_reg <= occupancy - pop;
    end else if (pop && at_head) begin
      state_reg <= TAG_GONE;
    end else if (pop && is_in) begin
      ahead_reg <= ahead_reg - 1'b1;
    end
  end

endmodule
