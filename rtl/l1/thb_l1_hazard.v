// =============================================================================
// thb_l1_hazard.v
// L1 decide-stage hazard history and store forwarding
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_hazard #(
    parameter MSHRS       = `THB_L1_MSHRS,
    parameter WCB_ENTRIES = `THB_L1_WCB_ENTRIES
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Request in D
    input  wire [ `THB_L1_SET_W-1:0] set,
    input  wire                      chunk,
    input  wire [`THB_L1_LINE_W-1:0] line,
    input  wire [ `THB_L1_WAY_W-1:0] hit_way,
    input  wire [   `THB_BEAT_W-1:0] read_data,
    input  wire [         MSHRS-1:0] cam_mshr_match,
    input  wire [   WCB_ENTRIES-1:0] cam_wcb_match,
    input  wire [   WCB_ENTRIES-1:0] wcb_valid_vec,
    output wire                      forwarded,
    output wire [   `THB_BEAT_W-1:0] sel_data,
    output wire                      tag_hazard,
    output wire [         MSHRS-1:0] mshr_match,
    output wire [   WCB_ENTRIES-1:0] wcb_match,
    // Updates made in D
    input  wire                      tag_change,
    input  wire [ `THB_L1_SET_W-1:0] tag_set,
    input  wire                      store_hit,
    input  wire [   `THB_BEAT_W-1:0] store_data,
    input  wire                      mshr_alloc,
    input  wire [`THB_L1_MSHR_W-1:0] mshr_index,
    input  wire                      wcb_alloc,
    input  wire [ `THB_L1_WCB_W-1:0] wcb_index
);

  localparam SET_W = `THB_L1_SET_W;
  localparam WAY_W = `THB_L1_WAY_W;
  localparam LINE_W = `THB_L1_LINE_W;
  localparam BEAT_W = `THB_BEAT_W;

  // Tag or valid changes of a set: younger operations of that set replay
  reg [1:0] hist_tag_valid_reg;
  reg [SET_W-1:0] hist_tag_set_reg[0:1];
  // Store-hit writes: forwarded into the younger operation's chunk
  reg [1:0] hist_data_valid_reg;
  reg [SET_W+WAY_W:0] hist_data_addr_reg[0:1];
  reg [BEAT_W-1:0] hist_data_reg[0:1];
  // Allocations of the previous cycle, not yet seen by the compare stage
  reg prev_mshr_valid_reg;
  reg [LINE_W-1:0] prev_mshr_line_reg;
  reg [`THB_L1_MSHR_W-1:0] prev_mshr_index_reg;
  reg prev_wcb_valid_reg;
  reg [LINE_W-1:0] prev_wcb_line_reg;
  reg [`THB_L1_WCB_W-1:0] prev_wcb_index_reg;

  // ===========================================================================
  // Compares
  // ===========================================================================

  wire [SET_W+WAY_W:0] data_addr = {set, chunk, hit_way};
  wire fwd0 = hist_data_valid_reg[0] && (hist_data_addr_reg[0] == data_addr);
  wire fwd1 = hist_data_valid_reg[1] && (hist_data_addr_reg[1] == data_addr);

  assign forwarded = fwd0 || fwd1;
  assign sel_data = fwd0 ? hist_data_reg[0] : fwd1 ? hist_data_reg[1] : read_data;
  assign tag_hazard = (hist_tag_valid_reg[0] && (hist_tag_set_reg[0] == set)) ||
      (hist_tag_valid_reg[1] && (hist_tag_set_reg[1] == set));

  // MSHR and WCB matches, with the previous allocation added
  assign mshr_match = cam_mshr_match |
      ({MSHRS{prev_mshr_valid_reg && (prev_mshr_line_reg == line)}} &
       ({{(MSHRS - 1) {1'b0}}, 1'b1} << prev_mshr_index_reg));
  assign wcb_match = (cam_wcb_match |
      ({WCB_ENTRIES{prev_wcb_valid_reg && (prev_wcb_line_reg == line)}} &
       ({{(WCB_ENTRIES - 1) {1'b0}}, 1'b1} << prev_wcb_index_reg))) & wcb_valid_vec;

  // ===========================================================================
  // History
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_tag_valid_reg  <= 2'b00;
      hist_data_valid_reg <= 2'b00;
      prev_mshr_valid_reg <= 1'b0;
      prev_wcb_valid_reg  <= 1'b0;
    end else begin
      hist_tag_valid_reg  <= {hist_tag_valid_reg[0], tag_change};
      hist_data_valid_reg <= {hist_data_valid_reg[0], store_hit};
      prev_mshr_valid_reg <= mshr_alloc;
      prev_wcb_valid_reg  <= wcb_alloc;
    end
  end

  always @(posedge clk) begin
    hist_tag_set_reg[0]   <= tag_set;
    hist_tag_set_reg[1]   <= hist_tag_set_reg[0];
    hist_data_addr_reg[0] <= data_addr;
    hist_data_addr_reg[1] <= hist_data_addr_reg[0];
    hist_data_reg[0]      <= store_data;
    hist_data_reg[1]      <= hist_data_reg[0];
    prev_mshr_line_reg    <= line;
    prev_mshr_index_reg   <= mshr_index;
    prev_wcb_line_reg     <= line;
    prev_wcb_index_reg    <= wcb_index;
  end

endmodule
