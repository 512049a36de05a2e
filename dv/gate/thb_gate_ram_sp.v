// =============================================================================
// thb_gate_ram_sp.v
// Single-port macro model from unknown values
// =============================================================================

module thb_gate_ram_sp #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output wire [ WIDTH-1:0] rd_out
);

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
