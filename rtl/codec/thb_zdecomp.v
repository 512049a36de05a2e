// =============================================================================
// thb_zdecomp.v
// Depth block decompressor with consistency check
// =============================================================================

`include "thb_defs.vh"

module thb_zdecomp #(
    parameter        TAG_WIDTH     = 8,
    parameter        WHOLE_VERDICT = 0,
    parameter [15:0] LANE_COLUMNS  = 16'hffff
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_valid,
    output wire                 s_ready,
    input  wire [          3:0] s_code,
    input  wire [          1:0] s_format,
    input  wire [         31:0] s_clear,
    input  wire                 s_line,
    input  wire [TAG_WIDTH-1:0] s_tag,
    input  wire [       2047:0] s_data,
    input  wire [          7:0] s_poison,
    output wire                 m_valid,
    input  wire                 m_ready,
    output wire [          1:0] m_beat,
    output wire                 m_last,
    output wire [        511:0] m_data,
    output wire                 m_poison,
    output wire                 m_check_fail,
    output wire [TAG_WIDTH-1:0] m_tag
);

  localparam BEAT_W = 512;
  localparam BLOCK_W = 2048;
  localparam SECTORS = 8;
  localparam LANES = 32;
  localparam SLOTS = 8;
  localparam PIXELS = 128;
  localparam VALUE_W = 24;
  localparam DIFF_W = 20;
  localparam SUM_W = 4;
  localparam WORD_W = 32;
  localparam OFFSET_W = 16;

  // Eight beats keep one block per four cycles while the next block's beats
  // wait for its verdict.
  localparam OUT_DEPTH = 8;
  localparam OUT_COUNT_W = 4;
  localparam VERDICT_DEPTH = 4;
  localparam VERDICT_COUNT_W = 3;

  // Lane mode fields
  localparam MODE_RAW = 0;
  localparam MODE_WORD = 1;
  localparam MODE_PLANE = 2;
  localparam MODE_SUBTILES = 3;
  localparam MODE_OFFSET = 4;
  localparam MODE_LONG = 5;
  localparam MODE_NARROW = 6;
  localparam MODE_D24 = 7;
  localparam MODE_PACK = 8;
  localparam MODE_W = 9;

  // Output beat slices, with the tag, beat index and last flag above slice 0
  localparam OUT_SLICES = 16;
  localparam SLICE_W = BEAT_W / OUT_SLICES;
  localparam OUT_LAST = 2;
  localparam OUT_SIDE_W = TAG_WIDTH + 3;

  // Verdict entry
  localparam VERDICT_W = 2;
  localparam VERDICT_BAD = 0;
  localparam VERDICT_POISONED = 1;

  // ===========================================================================
  // Built lanes
  // ===========================================================================

  // LANE_COLUMNS holds one bit per pixel column of a beat. A column without
  // its bit gets no lanes, and the subtile decoders and beat FIFO slices that
  // only such lanes read are left out too. Every column is built by default.
  function [SLOTS-1:0] subtiles_used;
    input [15:0] columns;
    integer x;
    begin
      subtiles_used = {SLOTS{1'b0}};
      for (x = 0; x < 16; x = x + 1) begin
        if (columns[x]) begin
          subtiles_used[4*(x/8)+(x%8)/4]   = 1'b1;
          subtiles_used[4*(x/8)+(x%8)/4+2] = 1'b1;
        end
      end
    end
  endfunction

  function chunk_used;
    input [15:0] columns;
    input integer chunk;
    begin
      chunk_used = columns[chunk%16] | columns[(chunk%16)/2];
    end
  endfunction

  localparam [SLOTS-1:0] SUBTILES = subtiles_used(LANE_COLUMNS);

  // ===========================================================================
  // Reset release
  // ===========================================================================

  reg running_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
    end else begin
      running_reg <= 1'b1;
    end
  end

  // ===========================================================================
  // Input assembly
  // ===========================================================================

  reg  [     BLOCK_W-1:0] asm_payload_reg;
  reg  [     SECTORS-1:0] asm_poison_reg;
  reg  [`THB_ZCODE_W-1:0] asm_code_reg;
  reg  [ `THB_ZFMT_W-1:0] asm_format_reg;
  reg  [            31:0] asm_clear_reg;
  reg                     asm_line_reg;
  reg  [   TAG_WIDTH-1:0] asm_tag_reg;
  reg                     asm_code_valid_reg;
  reg  [             3:0] asm_sectors_reg;
  reg                     asm_full_reg;

  wire                    in_code_valid;
  wire [             3:0] in_sectors;
  wire [             1:0] unused_last;
  wire                    d_load;
  wire                    accept;

  thb_zdecomp_code u_code (
      .code     (s_code),
      .format   (s_format),
      .valid    (in_code_valid),
      .sectors  (in_sectors),
      .last_beat(unused_last)
  );

  // A whole block is taken in one cycle. It waits here until the decode
  // register takes it.
  assign s_ready = running_reg & (~asm_full_reg | d_load);
  assign accept  = s_valid & s_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      asm_full_reg <= 1'b0;
    end else if (accept) begin
      asm_full_reg <= 1'b1;
    end else if (d_load) begin
      asm_full_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      asm_payload_reg    <= s_data;
      asm_poison_reg     <= s_poison;
      asm_code_reg       <= s_code;
      asm_format_reg     <= s_format;
      asm_clear_reg      <= s_clear;
      asm_line_reg       <= s_line;
      asm_tag_reg        <= s_tag;
      asm_code_valid_reg <= in_code_valid;
      asm_sectors_reg    <= in_sectors;
    end
  end

  // ===========================================================================
  // Block decode
  // ===========================================================================

  wire                     dec_bad;
  wire                     dec_poisoned;
  wire [SLOTS*VALUE_W-1:0] dec_ref_a;
  wire [SLOTS*VALUE_W-1:0] dec_ref_b;
  wire [ SLOTS*DIFF_W-1:0] dec_dx_a;
  wire [ SLOTS*DIFF_W-1:0] dec_dy_a;
  wire [ SLOTS*DIFF_W-1:0] dec_dx_b;
  wire [ SLOTS*DIFF_W-1:0] dec_dy_b;
  wire [        SLOTS-1:0] dec_diagonal;
  wire [       PIXELS-1:0] dec_plane_b;
  wire [ PIXELS*SUM_W-1:0] dec_count;
  wire [       WORD_W-1:0] dec_zmin;
  wire [       WORD_W-1:0] dec_zmax;
  wire [       WORD_W-1:0] dec_span;

  thb_zdecomp_decode #(
      .SUBTILES(SUBTILES)
  ) u_decode (
      .payload   (asm_payload_reg),
      .code      (asm_code_reg),
      .format    (asm_format_reg),
      .code_valid(asm_code_valid_reg),
      .sectors   (asm_sectors_reg),
      .poison    (asm_poison_reg),
      .bad       (dec_bad),
      .poisoned  (dec_poisoned),
      .ref_a     (dec_ref_a),
      .ref_b     (dec_ref_b),
      .dx_a      (dec_dx_a),
      .dy_a      (dec_dy_a),
      .dx_b      (dec_dx_b),
      .dy_b      (dec_dy_b),
      .diagonal  (dec_diagonal),
      .plane_b   (dec_plane_b),
      .count     (dec_count),
      .zmin      (dec_zmin),
      .zmax      (dec_zmax),
      .span      (dec_span)
  );

  // ===========================================================================
  // Decoded block
  // ===========================================================================

  reg                      d_valid_reg;
  reg  [              1:0] d_beat_reg;
  reg  [      BLOCK_W-1:0] d_payload_reg;
  reg  [             31:0] d_clear_reg;
  reg                      d_line_reg;
  reg  [    TAG_WIDTH-1:0] d_tag_reg;
  reg                      d_bad_reg;
  reg                      d_poisoned_reg;
  reg  [SLOTS*VALUE_W-1:0] d_ref_a_reg;
  reg  [SLOTS*VALUE_W-1:0] d_ref_b_reg;
  reg  [ SLOTS*DIFF_W-1:0] d_dx_a_reg;
  reg  [ SLOTS*DIFF_W-1:0] d_dy_a_reg;
  reg  [ SLOTS*DIFF_W-1:0] d_dx_b_reg;
  reg  [ SLOTS*DIFF_W-1:0] d_dy_b_reg;
  reg  [        SLOTS-1:0] d_diagonal_reg;
  reg  [       PIXELS-1:0] d_plane_b_reg;
  reg  [ PIXELS*SUM_W-1:0] d_count_reg;
  reg  [       WORD_W-1:0] d_zmin_reg;
  reg  [       WORD_W-1:0] d_zmax_reg;
  reg  [       WORD_W-1:0] d_span_reg;

  reg                      e1_valid_reg;
  reg                      e2_valid_reg;
  wire [  OUT_COUNT_W-1:0] out_count;

  // A beat issues only when the output FIFO has room for it and for every
  // beat already in the lanes, so the lanes never stall.
  wire [  OUT_COUNT_W-1:0] committed = out_count + {3'd0, e1_valid_reg} + {3'd0, e2_valid_reg};
  wire                     issue = d_valid_reg & (committed < OUT_DEPTH);
  wire                     d_done = issue & (d_beat_reg == 2'd3);

  assign d_load = asm_full_reg & (~d_valid_reg | d_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
      d_beat_reg  <= 2'd0;
    end else begin
      if (d_load) begin
        d_valid_reg <= 1'b1;
      end else if (d_done) begin
        d_valid_reg <= 1'b0;
      end
      if (issue) begin
        d_beat_reg <= d_beat_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (d_load) begin
      d_payload_reg  <= asm_payload_reg;
      d_clear_reg    <= asm_clear_reg;
      d_line_reg     <= asm_line_reg;
      d_tag_reg      <= asm_tag_reg;
      d_bad_reg      <= dec_bad;
      d_poisoned_reg <= dec_poisoned;
      d_ref_a_reg    <= dec_ref_a;
      d_ref_b_reg    <= dec_ref_b;
      d_dx_a_reg     <= dec_dx_a;
      d_dy_a_reg     <= dec_dy_a;
      d_dx_b_reg     <= dec_dx_b;
      d_dy_b_reg     <= dec_dy_b;
      d_diagonal_reg <= dec_diagonal;
      d_plane_b_reg  <= dec_plane_b;
      d_count_reg    <= dec_count;
      d_zmin_reg     <= dec_zmin;
      d_zmax_reg     <= dec_zmax;
      d_span_reg     <= dec_span;
    end
  end

  // ===========================================================================
  // Lane controls
  // ===========================================================================

  // Beats issue in output order, the requested line first
  wire [1:0] issue_beat = {d_beat_reg[1] ^ d_line_reg, d_beat_reg[0]};
  wire [1:0] beat_next = issue ? d_beat_reg + 2'd1 : d_beat_reg;
  wire line_next = d_load ? asm_line_reg : d_line_reg;
  wire [1:0] issue_beat_next = {beat_next[1] ^ line_next, beat_next[0]};

  // Block mode
  wire load_narrow = (asm_format_reg == `THB_ZFMT_D16);
  wire load_tiles = (asm_code_reg == `THB_ZCODE_P1_8X8) | (asm_code_reg == `THB_ZCODE_P2_8X8);
  wire load_subtiles = (asm_code_reg == `THB_ZCODE_P1_4X4) | (asm_code_reg == `THB_ZCODE_PX_4X4);
  wire load_offset = (asm_code_reg == `THB_ZCODE_OFS12) | (asm_code_reg == `THB_ZCODE_OFS16);
  wire load_plane = load_tiles | load_subtiles;

  wire [MODE_W-1:0] load_mode;

  assign load_mode[MODE_RAW] = (asm_code_reg == `THB_ZCODE_RAW);
  assign load_mode[MODE_WORD] = (asm_code_reg == `THB_ZCODE_RAW) | (asm_code_reg == `THB_ZCODE_CLEAR);
  assign load_mode[MODE_PLANE] = load_plane;
  assign load_mode[MODE_SUBTILES] = load_subtiles;
  assign load_mode[MODE_OFFSET] = load_offset;
  assign load_mode[MODE_LONG] = (asm_code_reg == `THB_ZCODE_OFS16);
  assign load_mode[MODE_NARROW] = load_narrow;
  assign load_mode[MODE_D24] = (asm_format_reg == `THB_ZFMT_D24);

  // D16 plane and offset beats carry 16-bit pixels, the rest 32-bit words
  assign load_mode[MODE_PACK] = load_narrow & (load_plane | load_offset);

  // The lane copies load the next mode on every cycle, so that the decode
  // load only drives this one register.
  reg  [MODE_W-1:0] mode_reg;
  wire [MODE_W-1:0] mode_next = d_load ? load_mode : mode_reg;

  always @(posedge clk) begin
    mode_reg <= mode_next;
  end

  // Right-half lanes only ever return 16-bit D16 pixels
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES*WORD_W-1:0] lane_value;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       LANES-1:0] lane_bad;
  wire [       LANES-1:0] lane_narrow;

  genvar l;
  genvar b;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      localparam X = l % 16;
      localparam R = l / 16;
      localparam SLOT_UPPER = 4 * (X / 8) + ((X % 8) / 4);
      localparam SLOT_LOWER = SLOT_UPPER + 2;
      localparam [2:0] COLUMN_TILE = X[2:0];
      localparam [2:0] COLUMN_SUB = {1'b0, X[1:0]};

      // Every lane keeps its own copy of the beat select and the block mode.
      // One shared register would drive several thousand mux selects, so the
      // copies sit in their own instances, which synthesis keeps apart.
      wire [       1:0] beat;
      wire [MODE_W-1:0] mode;

      thb_zdecomp_lane_ctl #(
          .MODE_W   (MODE_W),
          .MODE_PACK(MODE_PACK)
      ) u_control (
          .clk        (clk),
          .beat_next  (issue_beat_next),
          .mode_next  (mode_next),
          .beat       (beat),
          .mode       (mode),
          .pack_narrow(lane_narrow[l])
      );
      if (LANE_COLUMNS[X]) begin : g_built
        wire              narrow = mode[MODE_NARROW];
        wire              subtiles = mode[MODE_SUBTILES];
        wire              long_offset = mode[MODE_LONG];
        wire [WORD_W-1:0] clear_word = narrow ? {2{d_clear_reg[15:0]}} : d_clear_reg;

        wire [WORD_W-1:0] raw_word                                                   [0:3];
        wire [ SUM_W-1:0] counts                                                     [0:3];
        wire [      15:0] offsets                                                    [0:3];

        // Candidates per output beat
        for (b = 0; b < 4; b = b + 1) begin : g_beat
          localparam PIXEL = 32 * b + l;
          localparam NARROW_PIXEL = 32 * b + 16 * R + X;
          localparam WIDE_PIXEL = 16 * b + 8 * R + X;

          assign counts[b] = d_count_reg[SUM_W*PIXEL+:SUM_W];

          if (X < 8) begin : g_wide
            wire [OFFSET_W-1:0] d16_12 = {4'd0, d_payload_reg[32+12*NARROW_PIXEL+:12]};
            wire [OFFSET_W-1:0] d24_12 = {4'd0, d_payload_reg[48+12*WIDE_PIXEL+:12]};
            wire [OFFSET_W-1:0] d24_16 = d_payload_reg[48+16*WIDE_PIXEL+:16];
            wire [OFFSET_W-1:0] d32_12 = {4'd0, d_payload_reg[64+12*WIDE_PIXEL+:12]};
            wire [OFFSET_W-1:0] d32_16 = d_payload_reg[64+16*WIDE_PIXEL+:16];

            assign raw_word[b] = d_payload_reg[BEAT_W*b+256*R+WORD_W*X+:WORD_W];
            assign offsets[b] = narrow ? d16_12
                              : mode[MODE_D24] ? (long_offset ? d24_16 : d24_12)
                              : (long_offset ? d32_16 : d32_12);
          end else begin : g_narrow
            assign raw_word[b] = {WORD_W{1'b0}};
            assign offsets[b]  = {4'd0, d_payload_reg[32+12*NARROW_PIXEL+:12]};
          end
        end

        // Lanes of the right half only carry D16 pixels
        wire       active = (X < 8) | mode[MODE_PACK];
        wire       upper = ~beat[1];
        wire [2:0] row = subtiles ? {1'b0, beat[0], R[0]} : {beat, R[0]};

        thb_zdecomp_lane u_lane (
            .clk(clk),
            .use_word(mode[MODE_WORD]),
            .word(mode[MODE_RAW] ? raw_word[beat] : clear_word),
            .use_plane(mode[MODE_PLANE] & active),
            .narrow(narrow),
            .subtiles(subtiles),
            .plane_b(d_plane_b_reg[32*beat+l]),
            .diagonal(upper ? d_diagonal_reg[SLOT_UPPER] : d_diagonal_reg[SLOT_LOWER]),
            .column(subtiles ? COLUMN_SUB : COLUMN_TILE),
            .row(row),
            .ref_a      (upper ? d_ref_a_reg[VALUE_W*SLOT_UPPER+:VALUE_W] : d_ref_a_reg[VALUE_W*SLOT_LOWER+:VALUE_W]),
            .ref_b      (upper ? d_ref_b_reg[VALUE_W*SLOT_UPPER+:VALUE_W] : d_ref_b_reg[VALUE_W*SLOT_LOWER+:VALUE_W]),
            .dx_a       (upper ? d_dx_a_reg[DIFF_W*SLOT_UPPER+:DIFF_W] : d_dx_a_reg[DIFF_W*SLOT_LOWER+:DIFF_W]),
            .dy_a       (upper ? d_dy_a_reg[DIFF_W*SLOT_UPPER+:DIFF_W] : d_dy_a_reg[DIFF_W*SLOT_LOWER+:DIFF_W]),
            .dx_b       (upper ? d_dx_b_reg[DIFF_W*SLOT_UPPER+:DIFF_W] : d_dx_b_reg[DIFF_W*SLOT_LOWER+:DIFF_W]),
            .dy_b       (upper ? d_dy_b_reg[DIFF_W*SLOT_UPPER+:DIFF_W] : d_dy_b_reg[DIFF_W*SLOT_LOWER+:DIFF_W]),
            .count(counts[beat]),
            .use_offset(mode[MODE_OFFSET] & active),
            .long_offset(long_offset),
            .offset(offsets[beat]),
            .zmin(d_zmin_reg),
            .zmax(d_zmax_reg),
            .span(d_span_reg),
            .value(lane_value[WORD_W*l+:WORD_W]),
            .bad(lane_bad[l])
        );
      end else begin : g_absent
        wire unused_lane;
        assign unused_lane = &{1'b0, beat, mode};
        assign lane_value[WORD_W*l+:WORD_W] = {WORD_W{1'b0}};
        assign lane_bad[l] = 1'b0;
      end
    end
  endgenerate

  // Fields that only the lanes left out by LANE_COLUMNS would read
  wire unused_fields;
  assign unused_fields = &{
    1'b0,
    d_payload_reg,
    d_ref_a_reg,
    d_ref_b_reg,
    d_dx_a_reg,
    d_dy_a_reg,
    d_dx_b_reg,
    d_dy_b_reg,
    d_count_reg
  };

  // ===========================================================================
  // Beat tracking
  // ===========================================================================

  reg [          1:0] e1_beat_reg;
  reg                 e1_last_reg;
  reg                 e1_bad_reg;
  reg                 e1_poisoned_reg;
  reg [TAG_WIDTH-1:0] e1_tag_reg;
  reg [          1:0] e2_beat_reg;
  reg                 e2_last_reg;
  reg                 e2_bad_reg;
  reg                 e2_poisoned_reg;
  reg [TAG_WIDTH-1:0] e2_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
      e2_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= issue;
      e2_valid_reg <= e1_valid_reg;
    end
  end

  always @(posedge clk) begin
    e1_beat_reg     <= issue_beat;
    e1_last_reg     <= (d_beat_reg == 2'd3);
    e1_bad_reg      <= d_bad_reg;
    e1_poisoned_reg <= d_poisoned_reg;
    e1_tag_reg      <= d_tag_reg;
    e2_beat_reg     <= e1_beat_reg;
    e2_last_reg     <= e1_last_reg;
    e2_bad_reg      <= e1_bad_reg;
    e2_poisoned_reg <= e1_poisoned_reg;
    e2_tag_reg      <= e1_tag_reg;
  end

  // ===========================================================================
  // Beat packing and verdict
  // ===========================================================================

  // Chunk c is lane c in D16 pixels, or half of a 32-bit word otherwise
  wire [BEAT_W-1:0] packed_beat;

  genvar c;
  generate
    for (c = 0; c < LANES; c = c + 1) begin : g_pack
      localparam WIDE_LANE = 16 * (c / 16) + (c % 16) / 2;
      localparam HALF = c % 2;

      assign packed_beat[16*c+:16] = lane_narrow[c] ? lane_value[WORD_W*c+:16]
                                                    : lane_value[WORD_W*WIDE_LANE+16*HALF+:16];
    end
  endgenerate

  reg  block_bad_reg;
  wire block_bad = block_bad_reg | (|lane_bad) | e2_bad_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      block_bad_reg <= 1'b0;
    end else if (e2_valid_reg) begin
      block_bad_reg <= e2_last_reg ? 1'b0 : block_bad;
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  wire                       out_valid;
  wire                       out_pop;
  wire                       verdict_valid;
  wire                       verdict_pop;
  wire [      VERDICT_W-1:0] verdict_entry;

  // Issue credits keep both FIFOs from filling, so their ready outputs are
  // only watched by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       out_ready;
  wire                       verdict_ready;
  wire [VERDICT_COUNT_W-1:0] verdict_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The beat FIFO is sliced so that no read pointer selects more than a few
  // hundred bits. Every slice sees the same pushes and pops, and slice 0
  // carries the beat index, the last flag and the count.
  wire [         BEAT_W-1:0] out_data;
  wire [     OUT_SIDE_W-1:0] out_side;

  generate
    for (c = 0; c < OUT_SLICES; c = c + 1) begin : g_out
      if (c == 0) begin : g_lead
        thb_fifo #(
            .WIDTH(SLICE_W + OUT_SIDE_W),
            .DEPTH(OUT_DEPTH)
        ) u_fifo (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(e2_valid_reg),
            .s_ready(out_ready),
            .s_data ({e2_tag_reg, e2_last_reg, e2_beat_reg, packed_beat[SLICE_W-1:0]}),
            .m_valid(out_valid),
            .m_ready(out_pop),
            .m_data ({out_side, out_data[SLICE_W-1:0]}),
            .count  (out_count)
        );
      end else if (chunk_used(
              LANE_COLUMNS, 2 * c
          ) || chunk_used(
              LANE_COLUMNS, 2 * c + 1
          )) begin : g_follow
        // Same state as the lead slice
        /* verilator lint_off UNUSEDSIGNAL */
        wire                   slice_ready;
        wire                   slice_valid;
        wire [OUT_COUNT_W-1:0] slice_count;
        /* verilator lint_on UNUSEDSIGNAL */

        thb_fifo #(
            .WIDTH(SLICE_W),
            .DEPTH(OUT_DEPTH)
        ) u_fifo (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(e2_valid_reg),
            .s_ready(slice_ready),
            .s_data (packed_beat[SLICE_W*c+:SLICE_W]),
            .m_valid(slice_valid),
            .m_ready(out_pop),
            .m_data (out_data[SLICE_W*c+:SLICE_W]),
            .count  (slice_count)
        );
      end else begin : g_absent
        wire unused_slice;
        assign unused_slice = &{1'b0, packed_beat[SLICE_W*c+:SLICE_W]};
        assign out_data[SLICE_W*c+:SLICE_W] = {SLICE_W{1'b0}};
      end
    end
  endgenerate

  thb_fifo #(
      .WIDTH(VERDICT_W),
      .DEPTH(VERDICT_DEPTH)
  ) u_verdict_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(e2_valid_reg & e2_last_reg),
      .s_ready(verdict_ready),
      .s_data ({e2_poisoned_reg, block_bad}),
      .m_valid(verdict_valid),
      .m_ready(verdict_pop),
      .m_data (verdict_entry),
      .count  (verdict_count)
  );

  // The first three beats of a block leave as soon as they are packed, and
  // the last beat waits until the verdict has been written to the verdict
  // FIFO. This saves three cycles of fill latency. Taking the verdict from
  // the FIFO, never from the lane checks of the same cycle, keeps the
  // 34-input check OR out of the output path. With WHOLE_VERDICT set, every
  // beat waits for the verdict and carries it, so a user can forward the
  // first beats of a block before the last one leaves.
  wire hold_beat = (WHOLE_VERDICT != 0) | out_side[OUT_LAST];
  wire head_poison = verdict_entry[VERDICT_BAD] & hold_beat;

  assign m_valid = running_reg & out_valid & (verdict_valid | ~hold_beat);
  assign out_pop = m_valid & m_ready;
  assign verdict_pop = out_pop & out_side[OUT_LAST];

  assign m_beat = out_side[1:0];
  assign m_last = out_side[OUT_LAST];
  assign m_poison = head_poison;

  // A block whose payload came poisoned was logged when memory returned it,
  // so only a failed check of a clean payload is reported as a new error
  assign m_check_fail = head_poison & out_side[OUT_LAST] & ~verdict_entry[VERDICT_POISONED];
  assign m_data = head_poison ? {BEAT_W{1'b0}} : out_data;
  assign m_tag = out_side[OUT_SIDE_W-1:3];

endmodule
