// =============================================================================
// thb_ras_surf.v
// Surface table registers and slice broadcast
// =============================================================================

`include "thb_defs.vh"

module thb_ras_surf (
    input  wire                         clk,
    input  wire                         rst_n,
    // Register writes
    input  wire                         wr_valid,
    input  wire [`THB_SURF_INDEX_W-1:0] wr_index,
    input  wire [                  2:0] wr_select,
    input  wire [  `THB_APB_DATA_W-1:0] wr_data,
    input  wire [                  3:0] wr_strb,
    // Register reads
    input  wire [`THB_SURF_INDEX_W-1:0] rd_index,
    input  wire [                  2:0] rd_select,
    output reg  [  `THB_APB_DATA_W-1:0] rd_data,
    // Broadcast to the slices
    output wire                         m_surf_wr_valid,
    output wire [`THB_SURF_INDEX_W-1:0] m_surf_wr_index,
    output wire [      `THB_SURF_W-1:0] m_surf_wr_data
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam SURFACES = `THB_SURFACES;
  localparam INDEX_W = `THB_SURF_INDEX_W;
  localparam SURF_W = `THB_SURF_W;
  localparam DATA_W = `THB_APB_DATA_W;
  localparam FMT_W = `THB_ZFMT_W;
  localparam DIM_W = `THB_SURF_DIM_W;
  localparam BASE_W = `THB_SURF_BASE_MSB - `THB_SURF_BASE_LSB + 1;
  localparam CLEAR_W = `THB_SURF_CLEAR_MSB - `THB_SURF_CLEAR_LSB + 1;
  localparam META_W = `THB_SURF_META_MSB - `THB_SURF_META_LSB + 1;
  localparam BASE_LO_W = 32 - `THB_SURF_BASE_ALIGN;
  localparam BASE_HI_W = BASE_W - BASE_LO_W;
  localparam META_LO_W = 32 - `THB_SURF_META_ALIGN;
  localparam META_HI_W = META_W - META_LO_W;

  // Register within an entry
  localparam [2:0] SEL_CTRL = 3'd0;
  localparam [2:0] SEL_BASE_LO = 3'd1;
  localparam [2:0] SEL_BASE_HI = 3'd2;
  localparam [2:0] SEL_SIZE = 3'd3;
  localparam [2:0] SEL_CLEAR = 3'd4;
  localparam [2:0] SEL_META_LO = 3'd5;
  localparam [2:0] SEL_META_HI = 3'd6;

  // SURF_CTRL and SURF_SIZE bit positions
  localparam CTRL_ENABLE = 0;
  localparam CTRL_COMPRESS = 1;
  localparam CTRL_FMT_LSB = 4;
  localparam SIZE_HEIGHT_LSB = 16;

  localparam [FMT_W-1:0] FMT_RESERVED = 2'd3;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  reg     [ SURF_W-1:0] entry_reg       [0:SURFACES-1];
  reg                   bcast_valid_reg;
  reg     [INDEX_W-1:0] bcast_index_reg;
  reg     [ SURF_W-1:0] bcast_data_reg;

  wire    [ SURF_W-1:0] write_old;
  wire    [ DATA_W-1:0] write_image_old;
  wire    [ DATA_W-1:0] write_image_new;
  wire    [ DATA_W-1:0] byte_mask;
  reg     [ SURF_W-1:0] write_new;
  wire    [  FMT_W-1:0] new_format;
  wire    [ SURF_W-1:0] bcast_next;

  integer               entry;

  // ===========================================================================
  // Register images
  // ===========================================================================

  function automatic [DATA_W-1:0] image;
    input [SURF_W-1:0] value;
    input [2:0] select;
    begin
      image = {DATA_W{1'b0}};
      case (select)
        SEL_CTRL: begin
          image[CTRL_ENABLE] = value[`THB_SURF_ENABLE];
          image[CTRL_COMPRESS] = value[`THB_SURF_COMPRESS];
          image[CTRL_FMT_LSB+:FMT_W] = value[`THB_SURF_FMT_MSB:`THB_SURF_FMT_LSB];
        end
        SEL_BASE_LO: begin
          image[`THB_SURF_BASE_ALIGN+:BASE_LO_W] = value[`THB_SURF_BASE_LSB+:BASE_LO_W];
        end
        SEL_BASE_HI: begin
          image[0+:BASE_HI_W] = value[`THB_SURF_BASE_LSB+BASE_LO_W+:BASE_HI_W];
        end
        SEL_SIZE: begin
          image[0+:DIM_W] = value[`THB_SURF_PITCH_MSB:`THB_SURF_PITCH_LSB];
          image[SIZE_HEIGHT_LSB+:DIM_W] = value[`THB_SURF_HEIGHT_MSB:`THB_SURF_HEIGHT_LSB];
        end
        SEL_CLEAR: begin
          image[0+:CLEAR_W] = value[`THB_SURF_CLEAR_MSB:`THB_SURF_CLEAR_LSB];
        end
        SEL_META_LO: begin
          image[`THB_SURF_META_ALIGN+:META_LO_W] = value[`THB_SURF_META_LSB+:META_LO_W];
        end
        SEL_META_HI: begin
          image[0+:META_HI_W] = value[`THB_SURF_META_LSB+META_LO_W+:META_HI_W];
        end
        default: image = {DATA_W{1'b0}};
      endcase
    end
  endfunction

  // ===========================================================================
  // Write merge
  // ===========================================================================

  assign byte_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  assign write_old = entry_reg[wr_index];
  assign write_image_old = image(write_old, wr_select);
  assign write_image_new = (write_image_old & ~byte_mask) | (wr_data & byte_mask);

  // Reserved bits fall away because only the fields are copied back
  always @(*) begin
    write_new = write_old;
    case (wr_select)
      SEL_CTRL: begin
        write_new[`THB_SURF_ENABLE] = write_image_new[CTRL_ENABLE];
        write_new[`THB_SURF_COMPRESS] = write_image_new[CTRL_COMPRESS];
        write_new[`THB_SURF_FMT_MSB:`THB_SURF_FMT_LSB] = write_image_new[CTRL_FMT_LSB+:FMT_W];
      end
      SEL_BASE_LO: begin
        write_new[`THB_SURF_BASE_LSB+:BASE_LO_W] = write_image_new[`THB_SURF_BASE_ALIGN+:BASE_LO_W];
      end
      SEL_BASE_HI: begin
        write_new[`THB_SURF_BASE_LSB+BASE_LO_W+:BASE_HI_W] = write_image_new[0+:BASE_HI_W];
      end
      SEL_SIZE: begin
        write_new[`THB_SURF_PITCH_MSB:`THB_SURF_PITCH_LSB] = write_image_new[0+:DIM_W];
        write_new[`THB_SURF_HEIGHT_MSB:`THB_SURF_HEIGHT_LSB] = write_image_new[SIZE_HEIGHT_LSB+:DIM_W];
      end
      SEL_CLEAR: begin
        write_new[`THB_SURF_CLEAR_MSB:`THB_SURF_CLEAR_LSB] = write_image_new[0+:CLEAR_W];
      end
      SEL_META_LO: begin
        write_new[`THB_SURF_META_LSB+:META_LO_W] = write_image_new[`THB_SURF_META_ALIGN+:META_LO_W];
      end
      SEL_META_HI: begin
        write_new[`THB_SURF_META_LSB+META_LO_W+:META_HI_W] = write_image_new[0+:META_HI_W];
      end
      default: write_new = write_old;
    endcase
  end

  // ===========================================================================
  // Table
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < SURFACES; entry = entry + 1) begin
        entry_reg[entry] <= {SURF_W{1'b0}};
      end
    end else if (wr_valid) begin
      entry_reg[wr_index] <= write_new;
    end
  end

  always @(*) begin
    rd_data = image(entry_reg[rd_index], rd_select);
  end

  // ===========================================================================
  // Broadcast
  // ===========================================================================

  // The slices never see the reserved format as enabled, while the register
  // keeps the enable bit as written.
  assign new_format = write_new[`THB_SURF_FMT_MSB:`THB_SURF_FMT_LSB];
  assign bcast_next = {
    write_new[SURF_W-1:`THB_SURF_ENABLE+1],
    write_new[`THB_SURF_ENABLE] && (new_format != FMT_RESERVED)
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      bcast_valid_reg <= 1'b0;
    end else begin
      bcast_valid_reg <= wr_valid;
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      bcast_index_reg <= wr_index;
      bcast_data_reg  <= bcast_next;
    end
  end

  assign m_surf_wr_valid = bcast_valid_reg;
  assign m_surf_wr_index = bcast_index_reg;
  assign m_surf_wr_data  = bcast_data_reg;

endmodule
