// =============================================================================
// thb_zcomp.v
// Depth block compressor
// =============================================================================

`include "thb_defs.vh"

module thb_zcomp #(
    parameter TAG_WIDTH   = 8,
    parameter INPUT_SLOTS = 2,
    parameter OBUF_DEPTH  = 4,
    parameter PLANE_LANES = 2,
    parameter SUBTILES    = 4
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_valid,
    output wire                 s_ready,
    input  wire [        511:0] s_data,
    input  wire [          1:0] s_poison,
    input  wire [          1:0] s_format,
    input  wire [         31:0] s_clear,
    input  wire [TAG_WIDTH-1:0] s_tag,
    output wire                 m_valid,
    input  wire                 m_ready,
    output wire [          3:0] m_code,
    output wire [          3:0] m_sectors,
    output wire [          1:0] m_beat,
    output wire                 m_last,
    output wire [        511:0] m_data,
    output wire [          1:0] m_poison,
    output wire [TAG_WIDTH-1:0] m_tag
);

  localparam BEAT_W = 512;
  localparam BLOCK_W = 2048;
  localparam LANE0_W = 24;
  localparam LANE1_W = 16;

  // Output buffers, one per block between the read stage and the output. Four
  // (OBUF_DEPTH, a power of two) cover the 13-cycle loop from taking a credit
  // to returning it, so blocks still leave every four cycles while m_ready is
  // high.
  localparam OBUF_W = $clog2(OBUF_DEPTH);
  localparam CREDIT_W = $clog2(OBUF_DEPTH + 1);

  // One input slot (INPUT_SLOTS 1) keeps slot 0 only, and one plane lane
  // (PLANE_LANES 1) or fewer subtiles per lane (SUBTILES) hand the packer
  // copies of the built ones in place of the others
  localparam SLOT_TOGGLE = (INPUT_SLOTS > 1);

  // Block facts that travel with the block after its slot is released
  localparam INFO_FORMAT = 0;
  localparam INFO_CLEAR_MATCH = 2;
  localparam INFO_UPPER_ZERO = 3;
  localparam INFO_POISON = 4;
  localparam INFO_MIN = 12;
  localparam INFO_MAX = 44;
  localparam INFO_TAG = 76;
  localparam INFO_W = 76 + TAG_WIDTH;

  // ===========================================================================
  // Input slots
  // ===========================================================================

  reg  [          1:0] wr_beat_reg;
  reg                  wr_slot_reg;
  reg  [          1:0] slot_busy_reg;
  reg  [          1:0] slot_full_reg;
  reg  [  BLOCK_W-1:0] slot_data_reg                                                          [0:1];
  reg  [          1:0] slot_format_reg                                                        [0:1];
  reg  [         31:0] slot_clear_reg                                                         [0:1];
  reg  [          7:0] slot_poison_reg                                                        [0:1];
  reg  [TAG_WIDTH-1:0] slot_tag_reg                                                           [0:1];

  wire                 accept = s_valid & s_ready;
  wire                 accept_first = accept & (wr_beat_reg == 2'd0);
  wire                 accept_last = accept & (wr_beat_reg == 2'd3);
  wire [          1:0] accept_format = accept_first ? s_format : slot_format_reg[wr_slot_reg];
  wire [         31:0] accept_clear = accept_first ? s_clear : slot_clear_reg[wr_slot_reg];

  // Input held off until the cycle after reset
  reg                  running_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
    end else begin
      running_reg <= 1'b1;
    end
  end

  assign s_ready = running_reg & ((wr_beat_reg != 2'd0) | ~slot_busy_reg[wr_slot_reg]);

  // Read side
  reg        rd_slot_reg;
  reg  [1:0] rd_next_beat_reg;
  wire       credit_available;
  wire       rd_start = (rd_next_beat_reg == 2'd0);
  wire       rd_issue = slot_full_reg[rd_slot_reg] & (~rd_start | credit_available);
  wire       rd_block_start = rd_issue & rd_start;
  wire       rd_release = rd_issue & (rd_next_beat_reg == 2'd3);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_beat_reg   <= 2'd0;
      wr_slot_reg   <= 1'b0;
      slot_busy_reg <= 2'b00;
      slot_full_reg <= 2'b00;
    end else begin
      if (accept) begin
        wr_beat_reg <= wr_beat_reg + 2'd1;
      end
      if (accept_last) begin
        wr_slot_reg <= SLOT_TOGGLE ? ~wr_slot_reg : 1'b0;
      end
      if (accept_first) begin
        slot_busy_reg[wr_slot_reg] <= 1'b1;
      end
      if (accept_last) begin
        slot_full_reg[wr_slot_reg] <= 1'b1;
      end
      if (rd_release) begin
        slot_busy_reg[rd_slot_reg] <= 1'b0;
        slot_full_reg[rd_slot_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      slot_data_reg[wr_slot_reg][wr_beat_reg*BEAT_W+:BEAT_W] <= s_data;
      slot_poison_reg[wr_slot_reg][wr_beat_reg*2+:2] <= s_poison;
    end
    if (accept_first) begin
      slot_format_reg[wr_slot_reg] <= s_format;
      slot_clear_reg[wr_slot_reg]  <= s_clear;
      slot_tag_reg[wr_slot_reg]    <= s_tag;
    end
  end

  // ===========================================================================
  // Block statistics
  // ===========================================================================

  wire [2*32-1:0] slot_min;
  wire [2*32-1:0] slot_max;
  wire [     1:0] slot_clear_match;
  wire [     1:0] slot_upper_zero;

  thb_zcomp_stats u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_valid      (accept),
      .beat_slot       (wr_slot_reg),
      .beat_index      (wr_beat_reg),
      .beat_format     (accept_format),
      .beat_clear      (accept_clear),
      .beat_data       (s_data),
      .slot_min        (slot_min),
      .slot_max        (slot_max),
      .slot_clear_match(slot_clear_match),
      .slot_upper_zero (slot_upper_zero)
  );

  // ===========================================================================
  // Read stage
  // ===========================================================================

  reg              rd_valid_reg;
  reg [       1:0] rd_beat_reg;
  reg              rd_src_slot_reg;
  reg [       1:0] rd_format_reg;
  reg [BEAT_W-1:0] rd_data_reg;
  reg [     255:0] rd_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg     <= 1'b0;
      rd_slot_reg      <= 1'b0;
      rd_next_beat_reg <= 2'd0;
    end else begin
      rd_valid_reg <= rd_issue;
      if (rd_issue) begin
        rd_next_beat_reg <= rd_next_beat_reg + 2'd1;
      end
      if (rd_release) begin
        rd_slot_reg <= SLOT_TOGGLE ? ~rd_slot_reg : 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_issue) begin
      rd_beat_reg     <= rd_next_beat_reg;
      rd_src_slot_reg <= rd_slot_reg;
      rd_format_reg   <= slot_format_reg[rd_slot_reg];
      rd_data_reg     <= slot_data_reg[rd_slot_reg][rd_next_beat_reg*BEAT_W+:BEAT_W];
      rd_prev_reg     <= rd_data_reg[BEAT_W-1:256];
    end
  end

  // Lane values: lane 0 is the tile of D24 or the left half of D16
  wire               rd_d16 = (rd_format_reg == `THB_ZFMT_D16);
  wire [BLOCK_W-1:0] rd_block = slot_data_reg[rd_src_slot_reg];

  function [LANE0_W-1:0] lane0_value;
    input is_d16;
    input [255:0] row;
    input integer x;
    begin
      lane0_value = is_d16 ? {8'd0, row[16*x+:16]} : row[32*x+:24];
    end
  endfunction

  wire [16*LANE0_W-1:0] lane0_rows;
  wire [ 8*LANE0_W-1:0] lane0_prev;
  wire [64*LANE0_W-1:0] lane0_block;
  wire [16*LANE1_W-1:0] lane1_rows;
  wire [ 8*LANE1_W-1:0] lane1_prev;
  wire [64*LANE1_W-1:0] lane1_block;

  genvar gx;
  genvar gy;

  generate
    for (gy = 0; gy < 8; gy = gy + 1) begin : g_block_row
      for (gx = 0; gx < 8; gx = gx + 1) begin : g_block_col
        assign lane0_block[(8*gy+gx)*LANE0_W+:LANE0_W] = lane0_value(
            rd_d16, rd_block[gy*256+:256], gx
        );
        assign lane1_block[(8*gy+gx)*LANE1_W+:LANE1_W] = rd_block[gy*256+16*(gx+8)+:16];
      end
    end
    for (gx = 0; gx < 8; gx = gx + 1) begin : g_row_col
      assign lane0_rows[gx*LANE0_W+:LANE0_W] = lane0_value(rd_d16, rd_data_reg[255:0], gx);
      assign lane0_rows[(8+gx)*LANE0_W+:LANE0_W] = lane0_value(rd_d16, rd_data_reg[511:256], gx);
      assign lane0_prev[gx*LANE0_W+:LANE0_W] = lane0_value(rd_d16, rd_prev_reg, gx);
      assign lane1_rows[gx*LANE1_W+:LANE1_W] = rd_data_reg[16*(gx+8)+:16];
      assign lane1_rows[(8+gx)*LANE1_W+:LANE1_W] = rd_data_reg[256+16*(gx+8)+:16];
      assign lane1_prev[gx*LANE1_W+:LANE1_W] = rd_prev_reg[16*(gx+8)+:16];
    end
  endgenerate

  // ===========================================================================
  // Step and class stages
  // ===========================================================================

  reg              step_valid_reg;
  reg [       1:0] step_beat_reg;
  reg              step_slot_reg;
  reg [BEAT_W-1:0] step_data_reg;

  reg              class_valid_reg;
  reg [       1:0] class_beat_reg;
  reg [BEAT_W-1:0] class_data_reg;
  reg [INFO_W-1:0] class_info_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_valid_reg  <= 1'b0;
      class_valid_reg <= 1'b0;
    end else begin
      step_valid_reg  <= rd_valid_reg;
      class_valid_reg <= step_valid_reg;
    end
  end

  // Statistics of a slot are complete two cycles after its last beat, which is
  // never later than this stage sees the block's first beat.
  wire [INFO_W-1:0] slot_info = {
    slot_tag_reg[step_slot_reg],
    slot_max[step_slot_reg*32+:32],
    slot_min[step_slot_reg*32+:32],
    slot_poison_reg[step_slot_reg],
    slot_upper_zero[step_slot_reg],
    slot_clear_match[step_slot_reg],
    slot_format_reg[step_slot_reg]
  };

  // Stage data moves every cycle and is qualified by the stage valid
  always @(posedge clk) begin
    step_beat_reg  <= rd_beat_reg;
    step_slot_reg  <= rd_src_slot_reg;
    step_data_reg  <= rd_data_reg;
    class_beat_reg <= step_beat_reg;
    class_data_reg <= step_data_reg;
    if (step_valid_reg && step_beat_reg == 2'd0) begin
      class_info_reg <= slot_info;
    end
  end

  // ===========================================================================
  // Depth offset and result arrays
  // ===========================================================================

  wire [32*12-1:0] beat_code12;
  wire [16*16-1:0] beat_code16;
  wire             beat_fit12;
  wire             beat_fit16;

  thb_zcomp_ofs u_ofs (
      .beat_data(class_data_reg),
      .format   (class_info_reg[INFO_FORMAT+:2]),
      .block_min(class_info_reg[INFO_MIN+:32]),
      .block_max(class_info_reg[INFO_MAX+:32]),
      .code12   (beat_code12),
      .code16   (beat_code16),
      .fit12    (beat_fit12),
      .fit16    (beat_fit16)
  );

  wire               result_write = class_valid_reg;
  wire               result_last = result_write & (class_beat_reg == 2'd3);

  reg                res_done_reg;
  reg  [ INFO_W-1:0] res_info_reg;
  reg  [BLOCK_W-1:0] res_raw_reg;
  reg  [  4*384-1:0] res_ofs12_reg;
  reg  [  4*256-1:0] res_ofs16_reg;
  reg  [        3:0] res_fit12_reg;
  reg  [        3:0] res_fit16_reg;

  wire               f1_load = res_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_done_reg <= 1'b0;
    end else begin
      res_done_reg <= result_last;
    end
  end

  always @(posedge clk) begin
    if (result_write) begin
      res_raw_reg[class_beat_reg*BEAT_W+:BEAT_W] <= class_data_reg;
      res_ofs12_reg[class_beat_reg*384+:384]     <= beat_code12;
      res_ofs16_reg[class_beat_reg*256+:256]     <= beat_code16;
      res_fit12_reg[class_beat_reg]              <= beat_fit12;
      res_fit16_reg[class_beat_reg]              <= beat_fit16;
      if (class_beat_reg == 2'd0) begin
        res_info_reg <= class_info_reg;
      end
    end
  end

  // ===========================================================================
  // Plane lanes
  // ===========================================================================

  wire          res_implied = (res_info_reg[INFO_FORMAT+:2] == `THB_ZFMT_D24);

  wire [   1:0] tile_p1_ok;
  wire [ 253:0] tile_p1_record;
  wire [   1:0] tile_p2_ok;
  wire [ 383:0] tile_p2_record;
  wire [   7:0] sub_p1_ok;
  wire [ 511:0] sub_p1_record;
  wire [   7:0] sub_p2_ok;
  wire [1023:0] sub_p2_record;

  thb_zcomp_lane #(
      .VAL_W   (LANE0_W),
      .SUBTILES(SUBTILES)
  ) u_lane0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid      (rd_valid_reg),
      .rd_beat       (rd_beat_reg),
      .rd_rows       (lane0_rows),
      .rd_prev_row   (lane0_prev),
      .block_value   (lane0_block),
      .f1_load       (f1_load),
      .implied_ones  (res_implied),
      .tile_p1_ok    (tile_p1_ok[0]),
      .tile_p1_record(tile_p1_record[0+:127]),
      .tile_p2_ok    (tile_p2_ok[0]),
      .tile_p2_record(tile_p2_record[0+:192]),
      .sub_p1_ok     (sub_p1_ok[3:0]),
      .sub_p1_record (sub_p1_record[0+:256]),
      .sub_p2_ok     (sub_p2_ok[3:0]),
      .sub_p2_record (sub_p2_record[0+:512])
  );

  generate
    if (PLANE_LANES > 1) begin : g_lane1
      // Lane 1 carries 16-bit values only, its differences are still exact
      thb_zcomp_lane #(
          .VAL_W   (LANE1_W),
          .SUBTILES(SUBTILES)
      ) u_lane1 (
          .clk           (clk),
          .rst_n         (rst_n),
          .rd_valid      (rd_valid_reg),
          .rd_beat       (rd_beat_reg),
          .rd_rows       (lane1_rows),
          .rd_prev_row   (lane1_prev),
          .block_value   (lane1_block),
          .f1_load       (f1_load),
          .implied_ones  (1'b0),
          .tile_p1_ok    (tile_p1_ok[1]),
          .tile_p1_record(tile_p1_record[127+:127]),
          .tile_p2_ok    (tile_p2_ok[1]),
          .tile_p2_record(tile_p2_record[192+:192]),
          .sub_p1_ok     (sub_p1_ok[7:4]),
          .sub_p1_record (sub_p1_record[256+:256]),
          .sub_p2_ok     (sub_p2_ok[7:4]),
          .sub_p2_record (sub_p2_record[512+:512])
      );
    end else begin : g_lane1_copy
      wire unused_lane1;
      assign unused_lane1 = &{1'b0, lane1_rows, lane1_prev, lane1_block};
      assign tile_p1_ok[1] = tile_p1_ok[0];
      assign tile_p1_record[127+:127] = tile_p1_record[0+:127];
      assign tile_p2_ok[1] = tile_p2_ok[0];
      assign tile_p2_record[192+:192] = tile_p2_record[0+:192];
      assign sub_p1_ok[7:4] = sub_p1_ok[3:0];
      assign sub_p1_record[256+:256] = sub_p1_record[0+:256];
      assign sub_p2_ok[7:4] = sub_p2_ok[3:0];
      assign sub_p2_record[512+:512] = sub_p2_record[0+:512];
    end
  endgenerate

  // ===========================================================================
  // Final stage
  // ===========================================================================

  // Only beat 0 of the results is copied. The next block writes beat 0 in
  // the cycle the copy is loaded at the earliest, and beat 1 no earlier than
  // the cycle the output buffer takes the packed block, so the packer reads
  // beats 1 to 3 straight from the result registers.
  reg                  f1_valid_reg;
  reg [    INFO_W-1:0] f1_info_reg;
  reg [    BEAT_W-1:0] f1_raw_reg;
  reg [         383:0] f1_ofs12_reg;
  reg [         255:0] f1_ofs16_reg;
  reg                  f1_fit12_reg;
  reg                  f1_fit16_reg;

  reg [OBUF_DEPTH-1:0] obuf_valid_reg;
  reg [    OBUF_W-1:0] obuf_head_reg;
  reg [    OBUF_W-1:0] obuf_tail_reg;
  reg [           1:0] out_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= res_done_reg;
    end
  end

  always @(posedge clk) begin
    if (f1_load) begin
      f1_info_reg  <= res_info_reg;
      f1_raw_reg   <= res_raw_reg[0+:BEAT_W];
      f1_ofs12_reg <= res_ofs12_reg[0+:384];
      f1_ofs16_reg <= res_ofs16_reg[0+:256];
      f1_fit12_reg <= &res_fit12_reg;
      f1_fit16_reg <= &res_fit16_reg;
    end
  end

  wire [        3:0] pack_code;
  wire [        3:0] pack_sectors;
  wire [BLOCK_W-1:0] pack_payload;

  thb_zcomp_pack u_pack (
      .format        (f1_info_reg[INFO_FORMAT+:2]),
      .poisoned      (|f1_info_reg[INFO_POISON+:8]),
      .clear_match   (f1_info_reg[INFO_CLEAR_MATCH]),
      .upper_zero    (f1_info_reg[INFO_UPPER_ZERO]),
      .block_min     (f1_info_reg[INFO_MIN+:32]),
      .block_max     (f1_info_reg[INFO_MAX+:32]),
      .raw           ({res_raw_reg[BLOCK_W-1:BEAT_W], f1_raw_reg}),
      .ofs12         ({res_ofs12_reg[4*384-1:384], f1_ofs12_reg}),
      .ofs16         ({res_ofs16_reg[4*256-1:256], f1_ofs16_reg}),
      .fit12         (f1_fit12_reg),
      .fit16         (f1_fit16_reg),
      .tile_p1_ok    (tile_p1_ok),
      .tile_p1_record(tile_p1_record),
      .tile_p2_ok    (tile_p2_ok),
      .tile_p2_record(tile_p2_record),
      .sub_p1_ok     (sub_p1_ok),
      .sub_p1_record (sub_p1_record),
      .sub_p2_ok     (sub_p2_ok),
      .sub_p2_record (sub_p2_record),
      .code          (pack_code),
      .sectors       (pack_sectors),
      .payload       (pack_payload)
  );

  // ===========================================================================
  // Output
  // ===========================================================================

  reg [3:0] obuf_code_reg[0:OBUF_DEPTH-1];
  reg [3:0] obuf_sectors_reg[0:OBUF_DEPTH-1];
  reg [1:0] obuf_last_beat_reg[0:OBUF_DEPTH-1];
  reg [BLOCK_W-1:0] obuf_payload_reg[0:OBUF_DEPTH-1];
  reg [7:0] obuf_poison_reg[0:OBUF_DEPTH-1];
  reg [TAG_WIDTH-1:0] obuf_tag_reg[0:OBUF_DEPTH-1];

  // A credit taken at the read stage reserves a buffer, so a block never waits
  wire obuf_load = f1_valid_reg;
  wire [          1:0] pack_last_beat = (pack_sectors > 4'd6) ? 2'd3 :
      (pack_sectors > 4'd4) ? 2'd2 : (pack_sectors > 4'd2) ? 2'd1 : 2'd0;
  wire out_last = (out_beat_reg == obuf_last_beat_reg[obuf_head_reg]);
  wire out_done = obuf_valid_reg[obuf_head_reg] & m_ready & out_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      obuf_valid_reg <= {OBUF_DEPTH{1'b0}};
      obuf_head_reg  <= {OBUF_W{1'b0}};
      obuf_tail_reg  <= {OBUF_W{1'b0}};
      out_beat_reg   <= 2'd0;
    end else begin
      if (obuf_load) begin
        obuf_valid_reg[obuf_tail_reg] <= 1'b1;
        obuf_tail_reg <= obuf_tail_reg + 1'b1;
      end
      if (out_done) begin
        obuf_valid_reg[obuf_head_reg] <= 1'b0;
        obuf_head_reg <= obuf_head_reg + 1'b1;
        out_beat_reg <= 2'd0;
      end else if (obuf_valid_reg[obuf_head_reg] && m_ready) begin
        out_beat_reg <= out_beat_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (obuf_load) begin
      obuf_code_reg[obuf_tail_reg]      <= pack_code;
      obuf_sectors_reg[obuf_tail_reg]   <= pack_sectors;
      obuf_last_beat_reg[obuf_tail_reg] <= pack_last_beat;
      obuf_payload_reg[obuf_tail_reg]   <= pack_payload;
      obuf_poison_reg[obuf_tail_reg]    <= f1_info_reg[INFO_POISON+:8];
      obuf_tag_reg[obuf_tail_reg]       <= f1_info_reg[INFO_TAG+:TAG_WIDTH];
    end
  end

  // ===========================================================================
  // Output credits
  // ===========================================================================

  // Back-pressure is taken only here, at the start of a block in the read
  // stage, so no stage after it ever holds.
  wire [CREDIT_W-1:0] unused_credit_count;

  thb_credit_cnt #(
      .MAX(OBUF_DEPTH)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .consume      (rd_block_start),
      .credit_return(out_done),
      .count        (unused_credit_count),
      .available    (credit_available)
  );

  assign m_valid   = obuf_valid_reg[obuf_head_reg];
  assign m_code    = obuf_code_reg[obuf_head_reg];
  assign m_sectors = obuf_sectors_reg[obuf_head_reg];
  assign m_beat    = out_beat_reg;
  assign m_last    = out_last;
  assign m_data    = obuf_payload_reg[obuf_head_reg][out_beat_reg*BEAT_W+:BEAT_W];
  assign m_poison  = obuf_poison_reg[obuf_head_reg][out_beat_reg*2+:2];
  assign m_tag     = obuf_tag_reg[obuf_head_reg];

endmodule
