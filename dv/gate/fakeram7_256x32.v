// =============================================================================
// fakeram7_256x32.v
// Behavioural model of the fakeram7_256x32 macro
// =============================================================================

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  localparam WIDTH = 32;
  localparam DEPTH = 256;

  reg     [WIDTH-1:0] mem_reg    [0:DEPTH-1];
  reg     [WIDTH-1:0] rd_reg;
  integer             word;
  wire                addr_known;

  assign addr_known = (^addr_in === 1'b0) || (^addr_in === 1'b1);

  assign rd_out = rd_reg;

  // Read data is defined only in the cycle after a read. An unknown enable,
  // write enable or write address spoils every word it could have written.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_reg <= mem_reg[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && addr_known) begin
      mem_reg[addr_in] <= wd_in;
      rd_reg <= {WIDTH{1'bx}};
    end else if (ce_in !== 1'b0) begin
      rd_reg <= {WIDTH{1'bx}};
      if (we_in !== 1'b0) begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          mem_reg[word] <= {WIDTH{1'bx}};
        end
      end
    end
  end

endmodule
