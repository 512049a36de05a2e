// =============================================================================
// thb_fifo.v
// Flop-based first-word fall-through FIFO
// =============================================================================

module thb_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST_INDEX[PTR_W-1:0];
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];

  reg  [  WIDTH-1:0] entries_reg [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire               push;
  wire               pop;
  wire [  PTR_W-1:0] wr_ptr_next;
  wire [  PTR_W-1:0] rd_ptr_next;

  // Handshake
  assign s_ready = (count_reg != FULL_COUNT);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign m_data = entries_reg[rd_ptr_reg];
  assign count = count_reg;

  // Pointer wrap
  assign wr_ptr_next = (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
  assign rd_ptr_next = (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_next;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_next;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      entries_reg[wr_ptr_reg] <= s_data;
    end
  end

endmodule
