// =============================================================================
// thb_l2_zevict.v : L2 slice compressor on the eviction path
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_zevict (
    input  wire                     clk,
    input  wire                     rst_n,
    // Eviction beats of managed blocks, line 0 then line 1
    input  wire                     s_beat_valid,
    input  wire [`THB_L2_WBB_W-1:0] s_beat_wbb,
    input  wire [  `THB_BEAT_W-1:0] s_beat_data,
    input  wire [`THB_POISON_W-1:0] s_beat_poison,
    // Surface of each evicted block, in eviction order
    input  wire                     s_surf_valid,
    input  wire                     s_surf_compress,
    input  wire [  `THB_ZFMT_W-1:0] s_surf_format,
    input  wire [             31:0] s_surf_clear,
    // Code of each evicted block, in eviction order
    output wire                     m_code_valid,
    input  wire                     m_code_ready,
    output wire [ `THB_ZCODE_W-1:0] m_code_value,
    // Write-back buffer writes
    output wire                     m_wbb_valid,
    input  wire                     m_wbb_ready,
    output wire [`THB_L2_WBB_W-1:0] m_wbb_id,
    output wire                     m_wbb_half,
    output wire [  `THB_BEAT_W-1:0] m_wbb_data,
    output wire [  `THB_MASK_W-1:0] m_wbb_mask,
    output wire [`THB_POISON_W-1:0] m_wbb_poison,
    output wire                     m_wbb_last
);

  localparam WBB_W = `THB_L2_WBB_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam BEAT_ROW_W = WBB_W + `THB_POISON_W + BEAT_W;
  localparam SURF_W = 1 + `THB_ZFMT_W + 32;
  localparam SECTOR_BYTES = `THB_SECTOR_BYTES;

  localparam ST_IDLE = 3'd0;
  localparam ST_FEED = 3'd1;
  localparam ST_PACK = 3'd2;
  localparam ST_CLOSE = 3'd3;
  localparam ST_RAW = 3'd4;
  localparam ST_CODE = 3'd5;

  // ===========================================================================
  // Queues
  // ===========================================================================

  // At most eight blocks sit between the decide stage and their code write,
  // because the code queue holds eight entries, and the first line of a ninth
  // block can arrive before its entry is queued
  wire                  beat_valid;
  wire [BEAT_ROW_W-1:0] beat_row;
  wire                  beat_pop;
  wire [           6:0] beat_count;
  wire                  surf_valid;
  wire [    SURF_W-1:0] surf_row;
  wire                  surf_pop;
  wire                  code_push;
  wire [           3:0] code_value;

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo_ram #(
      .WIDTH(BEAT_ROW_W),
      .DEPTH(64)
  ) u_beats (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_beat_valid),
      .s_ready(),
      .s_data ({s_beat_wbb, s_beat_poison, s_beat_data}),
      .m_valid(beat_valid),
      .m_ready(beat_pop),
      .m_data (beat_row),
      .count  (beat_count)
  );

  thb_fifo #(
      .WIDTH(SURF_W),
      .DEPTH(8)
  ) u_surfaces (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_surf_valid),
      .s_ready(),
      .s_data ({s_surf_compress, s_surf_format, s_surf_clear}),
      .m_valid(surf_valid),
      .m_ready(surf_pop),
      .m_data (surf_row),
      .count  ()
  );

  thb_fifo #(
      .WIDTH(`THB_ZCODE_W),
      .DEPTH(8)
  ) u_codes (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(code_push),
      .s_ready(),
      .s_data (code_value),
      .m_valid(m_code_valid),
      .m_ready(m_code_ready),
      .m_data (m_code_value),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [ WBB_W-1:0] beat_wbb;
  wire [       7:0] beat_poison;
  wire [BEAT_W-1:0] beat_data;

  assign {beat_wbb, beat_poison, beat_data} = beat_row;

  // ===========================================================================
  // Block sequence
  // ===========================================================================

  reg  [       2:0] state_reg;
  reg  [       1:0] index_reg;
  reg  [ WBB_W-1:0] entry0_reg;
  reg  [ WBB_W-1:0] entry1_reg;
  wire              start;
  wire              comp_ready;
  wire              comp_valid;
  wire [       3:0] comp_code;
  wire [       3:0] comp_sectors;
  wire [       1:0] comp_beat;
  wire              comp_last;
  wire [BEAT_W-1:0] comp_data;
  wire [       1:0] comp_poison;
  wire              comp_take;
  wire [       2:0] comp_beats;

  assign start = (state_reg == ST_IDLE) && surf_valid && (beat_count >= 7'd4);
  assign beat_pop = beat_valid && (((state_reg == ST_FEED) && comp_ready) ||
      ((state_reg == ST_RAW) && m_wbb_ready));
  assign surf_pop = code_push;
  assign comp_take = (state_reg == ST_PACK) && comp_valid && m_wbb_ready;
  assign comp_beats = (comp_sectors <= 4'd2) ? 3'd1 : (comp_sectors[3:1] + {2'd0, comp_sectors[0]});

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      index_reg <= 2'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= surf_row[SURF_W-1] ? ST_FEED : ST_RAW;
            index_reg <= 2'd0;
          end
        end
        ST_FEED: begin
          if (beat_pop) begin
            index_reg <= index_reg + 2'd1;
            if (index_reg == 2'd3) begin
              state_reg <= ST_PACK;
            end
          end
        end
        ST_PACK: begin
          if (comp_take && comp_last) begin
            state_reg <= (comp_beats <= 3'd2) ? ST_CLOSE : ST_CODE;
          end
        end
        ST_CLOSE: begin
          if (m_wbb_ready) begin
            state_reg <= ST_CODE;
          end
        end
        ST_RAW: begin
          if (beat_pop) begin
            index_reg <= index_reg + 2'd1;
            if (index_reg == 2'd3) begin
              state_reg <= ST_CODE;
            end
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (beat_pop && (index_reg == 2'd0)) begin
      entry0_reg <= beat_wbb;
    end
    if (beat_pop && (index_reg == 2'd2)) begin
      entry1_reg <= beat_wbb;
    end
  end

  // The code of a compressed block is kept until the block is written
  reg [3:0] code_reg;

  always @(posedge clk) begin
    if (comp_take && comp_last) begin
      code_reg <= comp_code;
    end else if ((state_reg == ST_RAW) && (index_reg == 2'd0)) begin
      code_reg <= `THB_ZCODE_RAW;
    end
  end

  assign code_push  = (state_reg == ST_CODE);
  assign code_value = code_reg;

  // ===========================================================================
  // Compressor
  // ===========================================================================

  /* verilator lint_off PINCONNECTEMPTY */
  thb_zcomp #(
      .TAG_WIDTH(1)
  ) u_zcomp (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  ((state_reg == ST_FEED) && beat_valid),
      .s_ready  (comp_ready),
      .s_data   (beat_data),
      .s_poison ({|beat_poison[7:4], |beat_poison[3:0]}),
      .s_format (surf_row[32+:`THB_ZFMT_W]),
      .s_clear  (surf_row[31:0]),
      .s_tag    (1'b0),
      .m_valid  (comp_valid),
      .m_ready  ((state_reg == ST_PACK) && m_wbb_ready),
      .m_code   (comp_code),
      .m_sectors(comp_sectors),
      .m_beat   (comp_beat),
      .m_last   (comp_last),
      .m_data   (comp_data),
      .m_poison (comp_poison),
      .m_tag    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Write-back buffer writes
  // ===========================================================================

  // Payload beat b goes to half b[0] of the entry of line b[1]. Sectors past
  // the payload are not written, and an entry with no payload is closed with
  // an empty write.
  wire [1:0] comp_valid_sectors;
  wire       comp_entry_last;

  assign comp_valid_sectors = {
    ({1'b0, comp_beat, 1'b1} < comp_sectors), ({1'b0, comp_beat, 1'b0} < comp_sectors)
  };
  assign comp_entry_last = (comp_beat == 2'd1) || ((comp_beat == 2'd0) && (comp_beats == 3'd1)) ||
      ((comp_beat[1]) && comp_last);

  assign m_wbb_valid = ((state_reg == ST_PACK) && comp_valid) || (state_reg == ST_CLOSE) ||
      ((state_reg == ST_RAW) && beat_valid);
  assign m_wbb_id = (state_reg == ST_PACK) ? (comp_beat[1] ? entry1_reg : entry0_reg) :
      (state_reg == ST_CLOSE) ? entry1_reg : beat_wbb;
  assign m_wbb_half = (state_reg == ST_PACK) ? comp_beat[0] :
      (state_reg == ST_CLOSE) ? 1'b0 : index_reg[0];
  assign m_wbb_data = (state_reg == ST_PACK) ? comp_data : beat_data;
  assign m_wbb_mask = (state_reg == ST_PACK) ?
      {{SECTOR_BYTES{comp_valid_sectors[1]}}, {SECTOR_BYTES{comp_valid_sectors[0]}}} :
      (state_reg == ST_CLOSE) ? {`THB_MASK_W{1'b0}} : {`THB_MASK_W{1'b1}};
  assign m_wbb_poison = (state_reg == ST_PACK) ?
      ({{4{comp_poison[1]}}, {4{comp_poison[0]}}} &
       {{4{comp_valid_sectors[1]}}, {4{comp_valid_sectors[0]}}}) :
      (state_reg == ST_CLOSE) ? {`THB_POISON_W{1'b0}} : beat_poison;
  assign m_wbb_last = (state_reg == ST_PACK) ? comp_entry_last :
      (state_reg == ST_CLOSE) ? 1'b1 : index_reg[0];

endmodule
