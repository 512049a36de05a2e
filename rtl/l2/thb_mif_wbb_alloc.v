// =============================================================================
// thb_mif_wbb_alloc.v
// Write-back entry pools and line match
// =============================================================================

`include "thb_defs.vh"

module thb_mif_wbb_alloc #(
    parameter WBB_ENTRIES = `THB_L2_WBB_ENTRIES,
    parameter WBB_W = `THB_L2_WBB_W
) (
    input wire clk,
    input wire rst_n,
    // Allocation
    input wire s_wbb_alloc_valid,
    input wire s_wbb_alloc_meta,
    output wire [WBB_W-1:0] m_wbb_alloc_id,
    output wire [7:0] m_wbb_room_data,
    output wire [2:0] m_wbb_room_meta,
    output wire [$clog2(WBB_ENTRIES-`THB_L2_WBB_META+1)-1:0] data_free_count,
    output wire [$clog2(`THB_L2_WBB_META+1)-1:0] meta_free_count,
    input wire physical_free,
    input wire [WBB_W-1:0] free_entry,
    // Line match
    input wire [`THB_ADDR_W-`THB_ADDR_LINE_LSB-1:0] alloc_line,
    input wire s_match_valid,
    input wire [32:0] s_match_line,
    input wire [WBB_ENTRIES-1:0] query_match,
    output wire m_match_hit,
    output wire [WBB_W-1:0] m_match_id
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam ENTRIES = WBB_ENTRIES;
  localparam ENTRY_W = WBB_W;
  localparam META_ENTRIES = `THB_L2_WBB_META;
  localparam DATA_ENTRIES = ENTRIES - META_ENTRIES;
  localparam DATA_COUNT_W = $clog2(DATA_ENTRIES + 1);
  localparam META_COUNT_W = $clog2(META_ENTRIES + 1);
  localparam integer DATA_ENTRIES_VALUE = DATA_ENTRIES;
  localparam [ENTRY_W-1:0] FIRST_META_ENTRY = DATA_ENTRIES_VALUE[ENTRY_W-1:0];

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Allocation
  wire                  alloc_data;
  wire                  alloc_meta;
  wire    [ENTRY_W-1:0] data_alloc_entry;
  wire    [ENTRY_W-1:0] meta_alloc_entry;
  wire                  physical_free_meta;
  // The caller checks room before it allocates
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  data_avail;
  wire                  meta_avail;
  /* verilator lint_on UNUSEDSIGNAL */

  // Match
  reg                   match_hit_reg;
  reg     [ENTRY_W-1:0] match_id_reg;
  reg     [ENTRY_W-1:0] query_index;
  wire                  query_bypass;

  integer               position;

  // ===========================================================================
  // Allocation
  // ===========================================================================

  assign alloc_data = s_wbb_alloc_valid && !s_wbb_alloc_meta;
  assign alloc_meta = s_wbb_alloc_valid && s_wbb_alloc_meta;
  assign m_wbb_alloc_id = s_wbb_alloc_meta ? meta_alloc_entry : data_alloc_entry;
  assign m_wbb_room_data = {{(8 - DATA_COUNT_W) {1'b0}}, data_free_count};
  assign m_wbb_room_meta = meta_free_count;
  assign physical_free_meta = (free_entry >= FIRST_META_ENTRY);

  thb_mif_free_list #(
      .COUNT  (DATA_ENTRIES),
      .BASE   (0),
      .INDEX_W(ENTRY_W),
      .COUNT_W(DATA_COUNT_W)
  ) u_data_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (alloc_data),
      .alloc_index  (data_alloc_entry),
      .available    (data_avail),
      .release_valid(physical_free && !physical_free_meta),
      .release_index(free_entry),
      .free_count   (data_free_count)
  );

  thb_mif_free_list #(
      .COUNT  (META_ENTRIES),
      .BASE   (DATA_ENTRIES),
      .INDEX_W(ENTRY_W),
      .COUNT_W(META_COUNT_W)
  ) u_meta_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (alloc_meta),
      .alloc_index  (meta_alloc_entry),
      .available    (meta_avail),
      .release_valid(physical_free && physical_free_meta),
      .release_index(free_entry),
      .free_count   (meta_free_count)
  );

  // ===========================================================================
  // Line match
  // ===========================================================================

  // An allocation in the query's own cycle is the youngest entry of its line
  assign query_bypass = s_wbb_alloc_valid && (alloc_line == s_match_line);

  always @(*) begin
    query_index = {ENTRY_W{1'b0}};
    for (position = 0; position < ENTRIES; position = position + 1) begin
      query_index = query_index | (query_match[position] ? position[ENTRY_W-1:0] : {ENTRY_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      match_hit_reg <= 1'b0;
    end else begin
      match_hit_reg <= s_match_valid && (query_bypass || (|query_match));
    end
  end

  always @(posedge clk) begin
    if (s_match_valid) begin
      match_id_reg <= query_bypass ? m_wbb_alloc_id : query_index;
    end
  end

  assign m_match_hit = match_hit_reg;
  assign m_match_id  = match_id_reg;

endmodule
