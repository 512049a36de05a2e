// =============================================================================
// thb_mif_free_list.v
// Index pool with fresh counter and return FIFO
// =============================================================================

module thb_mif_free_list #(
    parameter COUNT   = 128,
    parameter BASE    = 0,
    parameter INDEX_W = 8,
    parameter COUNT_W = $clog2(COUNT + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               alloc,
    output wire [INDEX_W-1:0] alloc_index,
    output wire               available,
    input  wire               release_valid,
    input  wire [INDEX_W-1:0] release_index,
    output wire [COUNT_W-1:0] free_count
);

  localparam integer COUNT_VALUE = COUNT;
  localparam [COUNT_W-1:0] FULL_COUNT = COUNT_VALUE[COUNT_W-1:0];
  localparam integer BASE_VALUE = BASE;
  localparam [INDEX_W-1:0] BASE_INDEX = BASE_VALUE[INDEX_W-1:0];

  // Indices never handed out since reset come from a counter, so the pool is
  // usable in the first cycle after reset without an initialization pass.
  reg  [        COUNT_W-1:0] fresh_reg;
  reg  [        COUNT_W-1:0] free_count_reg;

  // Widened so any pool size fits the index width
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INDEX_W+COUNT_W-1:0] fresh_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       fresh_left;
  wire                       returned_valid;
  wire [        INDEX_W-1:0] returned_index;
  wire                       returned_pop;
  // The return FIFO holds every index, so it is never full
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       returned_ready;
  wire [        COUNT_W-1:0] returned_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       take;

  assign fresh_left = (fresh_reg != FULL_COUNT);
  assign available = fresh_left || returned_valid;
  assign fresh_wide = {{INDEX_W{1'b0}}, fresh_reg};
  assign alloc_index = fresh_left ? (BASE_INDEX + fresh_wide[INDEX_W-1:0]) : returned_index;
  assign take = alloc && available;
  assign returned_pop = take && !fresh_left;
  assign free_count = free_count_reg;

  // Returned indices
  thb_fifo #(
      .WIDTH  (INDEX_W),
      .DEPTH  (COUNT),
      .COUNT_W(COUNT_W)
  ) u_returned (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(release_valid),
      .s_ready(returned_ready),
      .s_data (release_index),
      .m_valid(returned_valid),
      .m_ready(returned_pop),
      .m_data (returned_index),
      .count  (returned_count)
  );

  // Counters
  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg      <= {COUNT_W{1'b0}};
      free_count_reg <= FULL_COUNT;
    end else begin
      if (take && fresh_left) begin
        fresh_reg <= fresh_reg + 1'b1;
      end
      if (take && !release_valid) begin
        free_count_reg <= free_count_reg - 1'b1;
      end else if (release_valid && !take) begin
        free_count_reg <= free_count_reg + 1'b1;
      end
    end
  end

endmodule
