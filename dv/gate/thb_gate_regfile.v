// =============================================================================
// thb_gate_regfile.v
// One-read one-write macro model from unknown values
// =============================================================================

module thb_gate_regfile #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output wire [ WIDTH-1:0] rdata_out
);

  reg     [WIDTH-1:0] mem_reg     [0:DEPTH-1];
  reg     [WIDTH-1:0] rdata_reg;
  integer             word;
  wire                waddr_known;

  assign waddr_known = (^waddr_in === 1'b0) || (^waddr_in === 1'b1);

  assign rdata_out   = rdata_reg;

  // Write port, masked by bit. An unknown enable or address spoils every
  // word it could have written.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && waddr_known) begin
      mem_reg[waddr_in] <= (wdata_in & wmask_in) | (mem_reg[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem_reg[word] <= {WIDTH{1'bx}};
      end
    end
  end

  // Read port, old data on a same-address write
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_reg <= mem_reg[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_reg <= {WIDTH{1'bx}};
    end
  end

endmodule
