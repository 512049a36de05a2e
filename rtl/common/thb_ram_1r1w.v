// -----------------------------------------------------------------------------
// thb_ram_1r1w.v
// One-read one-write RAM wrapper, behavioural model
// -----------------------------------------------------------------------------

module thb_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  assign rd_data = rd_data_reg;

  // Write port
  always @(posedge clk) begin
    if (wr_en) begin
      mem_reg[wr_addr] <= wr_data;
    end
  end

  // Read port, old data on a same-address write
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem_reg[rd_addr];
    end
  end

endmodule
