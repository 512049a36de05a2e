// =============================================================================
// thb_meta_surf.v
// Slice copy of the surface table and lookup
// =============================================================================

`include "thb_defs.vh"

module thb_meta_surf #(
    parameter SLICE_ID = 0,
    parameter SURFACES = `THB_SURFACES,
    parameter INDEX_W  = `THB_SURF_INDEX_W
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Surface entry broadcast
    input  wire                          s_surf_wr_valid,
    input  wire [           INDEX_W-1:0] s_surf_wr_index,
    input  wire [       `THB_SURF_W-1:0] s_surf_wr_data,
    // Lookup
    input  wire                          s_look_valid,
    input  wire [       `THB_ADDR_W-1:0] s_look_addr,
    output wire                          m_look_valid,
    output wire                          m_look_managed,
    output wire                          m_look_compress,
    output wire [           INDEX_W-1:0] m_look_surface,
    output wire [       `THB_ZFMT_W-1:0] m_look_format,
    output wire [                  31:0] m_look_clear,
    output wire [       `THB_ADDR_W-1:0] m_look_meta_line,
    output wire [`THB_META_NIBBLE_W-1:0] m_look_nibble
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam FMT_W = `THB_ZFMT_W;
  localparam BASE_W = `THB_SURF_BASE_MSB - `THB_SURF_BASE_LSB + 1;
  localparam DIM_W = `THB_SURF_DIM_W;
  localparam COUNT_W = 2 * DIM_W;
  localparam CLEAR_W = `THB_SURF_CLEAR_MSB - `THB_SURF_CLEAR_LSB + 1;
  localparam META_W = `THB_SURF_META_MSB - `THB_SURF_META_LSB + 1;
  localparam BLOCK_W = `THB_ADDR_W - `THB_ADDR_BLOCK_LSB;
  localparam END_W = BLOCK_W + 1;
  localparam PAIR_W = `THB_ADDR_W - 17;
  localparam HIGH_W = META_W - PAIR_W;
  localparam LOW_W = 12;
  localparam MIDDLE_W = PAIR_W - LOW_W;
  localparam NIBBLE_W = `THB_META_NIBBLE_W;
  localparam [1:0] SLICE_BITS = SLICE_ID;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  integer                   index;

  // Write stages
  reg                       in_valid_reg;
  reg     [    INDEX_W-1:0] in_index_reg;
  reg     [`THB_SURF_W-1:0] in_data_reg;
  reg                       wr_valid_reg;
  reg     [    INDEX_W-1:0] wr_index_reg;
  reg                       wr_enable_reg;
  reg                       wr_compress_reg;
  reg     [      FMT_W-1:0] wr_format_reg;
  reg     [     BASE_W-1:0] wr_base_reg;
  reg     [    COUNT_W-1:0] wr_count_reg;
  reg     [    CLEAR_W-1:0] wr_clear_reg;
  reg     [     META_W-1:0] wr_bias_reg;

  wire    [     BASE_W-1:0] wr_base;
  wire    [     META_W-1:0] wr_meta;
  wire    [      DIM_W-1:0] wr_pitch;
  wire    [      DIM_W-1:0] wr_height;
  wire    [      FMT_W-1:0] wr_format;

  // Table
  reg     [   SURFACES-1:0] enable_reg;
  reg     [   SURFACES-1:0] compress_reg;
  reg     [      FMT_W-1:0] format_reg        [0:SURFACES-1];
  reg     [     BASE_W-1:0] base_reg          [0:SURFACES-1];
  reg     [      END_W-1:0] end_reg           [0:SURFACES-1];
  reg     [    CLEAR_W-1:0] clear_reg         [0:SURFACES-1];
  reg     [     META_W-1:0] bias_reg          [0:SURFACES-1];
  reg     [     HIGH_W-1:0] bias_up_reg       [0:SURFACES-1];

  // Lookup
  wire    [   SURFACES-1:0] match;
  wire    [   SURFACES-1:0] first;
  wire    [     META_W-1:0] meta_sum          [0:SURFACES-1];
  reg                       managed;
  reg                       compress;
  reg     [    INDEX_W-1:0] surface;
  reg     [      FMT_W-1:0] format;
  reg     [    CLEAR_W-1:0] clear;
  reg     [     META_W-1:0] meta_block;
  reg     [   NIBBLE_W-1:0] nibble;

  reg                       look_valid_reg;
  reg                       look_managed_reg;
  reg                       look_compress_reg;
  reg     [    INDEX_W-1:0] look_surface_reg;
  reg     [      FMT_W-1:0] look_format_reg;
  reg     [    CLEAR_W-1:0] look_clear_reg;
  reg     [     META_W-1:0] look_meta_reg;
  reg     [   NIBBLE_W-1:0] look_nibble_reg;

  // ===========================================================================
  // Entry write, three stages
  // ===========================================================================

  // The broadcast is registered first. The block count and the metadata bias
  // are formed in the second stage, the end address and the incremented upper
  // bias in the third, so the lookup path holds no multiply and no subtract.
  // The bias drops base[16] through the carry-in of its one subtract, which
  // keeps the third stage to increments. The new entry is visible three
  // cycles after the broadcast.
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_index_reg <= {INDEX_W{1'b0}};
      in_data_reg  <= {`THB_SURF_W{1'b0}};
    end else begin
      in_valid_reg <= s_surf_wr_valid;
      if (s_surf_wr_valid) begin
        in_index_reg <= s_surf_wr_index;
        in_data_reg  <= s_surf_wr_data;
      end
    end
  end

  assign wr_base   = in_data_reg[`THB_SURF_BASE_MSB:`THB_SURF_BASE_LSB];
  assign wr_meta   = in_data_reg[`THB_SURF_META_MSB:`THB_SURF_META_LSB];
  assign wr_pitch  = in_data_reg[`THB_SURF_PITCH_MSB:`THB_SURF_PITCH_LSB];
  assign wr_height = in_data_reg[`THB_SURF_HEIGHT_MSB:`THB_SURF_HEIGHT_LSB];
  assign wr_format = in_data_reg[`THB_SURF_FMT_MSB:`THB_SURF_FMT_LSB];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg    <= 1'b0;
      wr_index_reg    <= {INDEX_W{1'b0}};
      wr_enable_reg   <= 1'b0;
      wr_compress_reg <= 1'b0;
      wr_format_reg   <= {FMT_W{1'b0}};
      wr_base_reg     <= {BASE_W{1'b0}};
      wr_count_reg    <= {COUNT_W{1'b0}};
      wr_clear_reg    <= {CLEAR_W{1'b0}};
      wr_bias_reg     <= {META_W{1'b0}};
    end else begin
      wr_valid_reg <= in_valid_reg;
      if (in_valid_reg) begin
        wr_index_reg <= in_index_reg;
        wr_enable_reg <= in_data_reg[`THB_SURF_ENABLE] && (wr_format != 2'd3);
        wr_compress_reg <= in_data_reg[`THB_SURF_COMPRESS];
        wr_format_reg <= wr_format;
        wr_base_reg <= wr_base;
        wr_count_reg <= wr_pitch * wr_height;
        wr_clear_reg <= in_data_reg[`THB_SURF_CLEAR_MSB:`THB_SURF_CLEAR_LSB];
        wr_bias_reg     <= wr_meta + ~{{(META_W - BASE_W + 1) {1'b0}}, wr_base[BASE_W-1:1]} +
            {{(META_W - 1) {1'b0}}, !wr_base[0]};
      end
    end
  end

  // ===========================================================================
  // Table
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg   <= {SURFACES{1'b0}};
      compress_reg <= {SURFACES{1'b0}};
      for (index = 0; index < SURFACES; index = index + 1) begin
        format_reg[index] <= {FMT_W{1'b0}};
        base_reg[index]   <= {BASE_W{1'b0}};
        end_reg[index]    <= {END_W{1'b0}};
        clear_reg[index]  <= {CLEAR_W{1'b0}};
        bias_reg[index]   <= {META_W{1'b0}};
        bias_up_reg[index] <= {HIGH_W{1'b0}};
      end
    end else if (wr_valid_reg) begin
      enable_reg[wr_index_reg] <= wr_enable_reg;
      compress_reg[wr_index_reg] <= wr_compress_reg;
      format_reg[wr_index_reg] <= wr_format_reg;
      base_reg[wr_index_reg] <= wr_base_reg;
      end_reg[wr_index_reg]       <= {1'b0, wr_base_reg, 8'd0} + {{(END_W - COUNT_W) {1'b0}}, wr_count_reg};
      clear_reg[wr_index_reg] <= wr_clear_reg;
      bias_reg[wr_index_reg] <= wr_bias_reg;
      bias_up_reg[wr_index_reg] <= wr_bias_reg[META_W-1:PAIR_W] + 1'b1;
    end
  end

  // ===========================================================================
  // Lookup
  // ===========================================================================

  // Range compares and metadata sums, one per entry
  genvar entry;
  generate
    for (entry = 0; entry < SURFACES; entry = entry + 1) begin : gen_entry
      assign match[entry] = enable_reg[entry] &&
          (s_look_addr[`THB_ADDR_W-1:16] >= base_reg[entry]) &&
          ({1'b0, s_look_addr[`THB_ADDR_W-1:`THB_ADDR_BLOCK_LSB]} < end_reg[entry]);
      wire [   LOW_W:0] low_part;
      wire [MIDDLE_W:0] middle_sum;
      wire [MIDDLE_W:0] middle_sum_carry;
      wire [  PAIR_W:0] low_sum;

      // The bias is stored less base[16], and A[16] adds it back as carry-in.
      // The sum is split into carry-select parts to shorten the lookup path.
      // The top nine bits use the incremented copy made when the entry was
      // written.
      assign low_part = {1'b0, s_look_addr[17+LOW_W-1:17]} + {1'b0, bias_reg[entry][LOW_W-1:0]} +
          {{LOW_W{1'b0}}, s_look_addr[16] && base_reg[entry][0]};
      assign middle_sum = {1'b0, s_look_addr[`THB_ADDR_W-1:17+LOW_W]} +
          {1'b0, bias_reg[entry][PAIR_W-1:LOW_W]};
      assign middle_sum_carry = middle_sum + 1'b1;
      assign low_sum = {low_part[LOW_W] ? middle_sum_carry : middle_sum, low_part[LOW_W-1:0]};
      assign meta_sum[entry] = {
        low_sum[PAIR_W] ? bias_up_reg[entry] : bias_reg[entry][META_W-1:PAIR_W], low_sum[PAIR_W-1:0]
      };
      if (entry == 0) begin : gen_lowest
        assign first[entry] = match[entry];
      end else begin : gen_upper
        assign first[entry] = match[entry] && !(|match[entry-1:0]);
      end
    end
  endgenerate

  // Winner select
  always @(*) begin
    managed    = |match;
    compress   = 1'b0;
    surface    = {INDEX_W{1'b0}};
    format     = {FMT_W{1'b0}};
    clear      = {CLEAR_W{1'b0}};
    meta_block = {META_W{1'b0}};
    nibble     = {NIBBLE_W{1'b0}};
    for (index = 0; index < SURFACES; index = index + 1) begin
      compress = compress | (first[index] & compress_reg[index]);
      surface = surface | ({INDEX_W{first[index]}} & index[INDEX_W-1:0]);
      format = format | ({FMT_W{first[index]}} & format_reg[index]);
      clear = clear | ({CLEAR_W{first[index]}} & clear_reg[index]);
      meta_block = meta_block | ({META_W{first[index]}} & meta_sum[index]);
      nibble = nibble | ({NIBBLE_W{first[index]}} &
                         {s_look_addr[16] ^ base_reg[index][0], s_look_addr[15:10]});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      look_valid_reg    <= 1'b0;
      look_managed_reg  <= 1'b0;
      look_compress_reg <= 1'b0;
      look_surface_reg  <= {INDEX_W{1'b0}};
      look_format_reg   <= {FMT_W{1'b0}};
      look_clear_reg    <= {CLEAR_W{1'b0}};
      look_meta_reg     <= {META_W{1'b0}};
      look_nibble_reg   <= {NIBBLE_W{1'b0}};
    end else begin
      look_valid_reg <= s_look_valid;
      if (s_look_valid) begin
        look_managed_reg  <= managed;
        look_compress_reg <= compress;
        look_surface_reg  <= surface;
        look_format_reg   <= format;
        look_clear_reg    <= clear;
        look_meta_reg     <= meta_block;
        look_nibble_reg   <= nibble;
      end
    end
  end

  // Outputs
  assign m_look_valid = look_valid_reg;
  assign m_look_managed = look_managed_reg;
  assign m_look_compress = look_compress_reg;
  assign m_look_surface = look_surface_reg;
  assign m_look_format = look_format_reg;
  assign m_look_clear = look_clear_reg;
  assign m_look_meta_line = {look_meta_reg, SLICE_BITS, 6'd0};
  assign m_look_nibble = look_nibble_reg;

  wire unused_ok;
  assign unused_ok = &{1'b0, s_look_addr[`THB_ADDR_BLOCK_LSB-1:0]};

endmodule
