// =============================================================================
// thb_l2_scrub.v
// Background scrubber for the L2 data array
// =============================================================================

`include "thb_defs.vh"

module thb_l2_scrub (
    input  wire                        clk,
    input  wire                        rst_n,
    // Configuration
    input  wire                        cfg_enable,
    input  wire [`THB_CFG_SCRUB_W-1:0] cfg_interval,
    // Line query to the tag pipeline
    output wire                        m_query_valid,
    input  wire                        m_query_ready,
    output wire [   `THB_L2_SET_W-1:0] m_query_set,
    output wire [   `THB_L2_WAY_W-1:0] m_query_way,
    input  wire                        s_answer_valid,
    input  wire [ `THB_L2_SECTORS-1:0] s_answer_sectors,
    // Reads to the data array
    output wire                        m_cmd_valid,
    input  wire                        m_cmd_ready,
    output wire [   `THB_L2_SET_W-1:0] m_cmd_set,
    output wire [   `THB_L2_WAY_W-1:0] m_cmd_way,
    output wire                        m_cmd_half,
    output wire                        m_cmd_pair,
    // Read beats of the scrubber's own reads
    input  wire                        s_rd_valid,
    input  wire                        s_rd_half,
    input  wire [   `THB_POISON_W-1:0] s_rd_word_single,
    input  wire [   `THB_POISON_W-1:0] s_rd_word_double,
    // Result to the tag pipeline
    output wire                        m_result_valid,
    input  wire                        m_result_ready,
    output wire [   `THB_L2_SET_W-1:0] m_result_set,
    output wire [   `THB_L2_WAY_W-1:0] m_result_way,
    output wire                        m_result_single,
    output wire [ `THB_L2_SECTORS-1:0] m_result_double,
    output wire                        busy
);

  // ===========================================================================
  // Fields and states
  // ===========================================================================

  localparam SET_W = `THB_L2_SET_W;
  localparam WAY_W = `THB_L2_WAY_W;
  localparam LINE_W = SET_W + WAY_W;
  localparam SECTORS = `THB_L2_SECTORS;
  localparam WORDS = `THB_POISON_W;
  localparam SECTOR_WORDS = WORDS / 2;
  localparam INTERVAL_W = `THB_CFG_SCRUB_W;
  localparam BEATS_W = 2;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] S_WAIT = 3'd0;
  localparam [STATE_W-1:0] S_QUERY = 3'd1;
  localparam [STATE_W-1:0] S_ANSWER = 3'd2;
  localparam [STATE_W-1:0] S_READ_FIRST = 3'd3;
  localparam [STATE_W-1:0] S_READ_SECOND = 3'd4;
  localparam [STATE_W-1:0] S_BEATS = 3'd5;
  localparam [STATE_W-1:0] S_RESULT = 3'd6;

  localparam [BEATS_W-1:0] LINE_BEATS = 2'd2;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  reg  [   STATE_W-1:0] state_reg;
  reg  [   STATE_W-1:0] state_next;
  reg  [INTERVAL_W-1:0] interval_reg;
  reg  [    LINE_W-1:0] line_reg;
  reg  [   SECTORS-1:0] sectors_reg;
  reg  [   BEATS_W-1:0] beats_reg;
  reg                   single_reg;
  reg  [   SECTORS-1:0] double_reg;

  wire                  line_done;
  wire [           1:0] beat_sector_single;
  wire [           1:0] beat_sector_double;
  wire                  beat_single;
  wire [   SECTORS-1:0] beat_double;

  // ===========================================================================
  // Beat results
  // ===========================================================================

  // Words 0 to 3 of a beat are the lower sector of its half, words 4 to 7 the
  // upper one. Only sectors that the tag holds valid count, because the
  // others may never have been written and fail their check.
  assign beat_sector_single = {
    |s_rd_word_single[SECTOR_WORDS+:SECTOR_WORDS], |s_rd_word_single[0+:SECTOR_WORDS]
  };
  assign beat_sector_double = {
    |s_rd_word_double[SECTOR_WORDS+:SECTOR_WORDS], |s_rd_word_double[0+:SECTOR_WORDS]
  };
  assign beat_single = |(sectors_reg &
      (s_rd_half ? {beat_sector_single, 2'b00} : {2'b00, beat_sector_single}));
  assign beat_double = sectors_reg &
      (s_rd_half ? {beat_sector_double, 2'b00} : {2'b00, beat_sector_double});

  assign line_done = (state_reg == S_BEATS) && (beats_reg == LINE_BEATS);

  // ===========================================================================
  // Walk
  // ===========================================================================

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_WAIT: begin
        if (cfg_enable && (interval_reg == {INTERVAL_W{1'b0}})) begin
          state_next = S_QUERY;
        end
      end
      S_QUERY: begin
        if (m_query_ready) begin
          state_next = S_ANSWER;
        end
      end
      S_ANSWER: begin
        if (s_answer_valid) begin
          state_next = (s_answer_sectors != {SECTORS{1'b0}}) ? S_READ_FIRST : S_WAIT;
        end
      end
      S_READ_FIRST: begin
        if (m_cmd_ready) begin
          state_next = S_READ_SECOND;
        end
      end
      S_READ_SECOND: begin
        if (m_cmd_ready) begin
          state_next = S_BEATS;
        end
      end
      S_BEATS: begin
        if (line_done) begin
          state_next = (single_reg || (double_reg != {SECTORS{1'b0}})) ? S_RESULT : S_WAIT;
        end
      end
      S_RESULT: begin
        if (m_result_ready) begin
          state_next = S_WAIT;
        end
      end
      default: state_next = S_WAIT;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= S_WAIT;
      interval_reg <= {INTERVAL_W{1'b0}};
      line_reg     <= {LINE_W{1'b0}};
    end else begin
      state_reg <= state_next;
      if ((state_reg != S_WAIT) && (state_next == S_WAIT)) begin
        line_reg     <= line_reg + 1'b1;
        interval_reg <= cfg_interval;
      end else if ((state_reg == S_WAIT) && cfg_enable &&
                   (interval_reg != {INTERVAL_W{1'b0}})) begin
        interval_reg <= interval_reg - 1'b1;
      end
    end
  end

  // Line results
  always @(posedge clk) begin
    if (!rst_n) begin
      beats_reg <= {BEATS_W{1'b0}};
    end else if (state_reg == S_READ_FIRST) begin
      beats_reg <= {BEATS_W{1'b0}};
    end else if (s_rd_valid) begin
      beats_reg <= beats_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if ((state_reg == S_ANSWER) && s_answer_valid) begin
      sectors_reg <= s_answer_sectors;
    end
    if (state_reg == S_READ_FIRST) begin
      single_reg <= 1'b0;
      double_reg <= {SECTORS{1'b0}};
    end else if (s_rd_valid) begin
      single_reg <= single_reg || beat_single;
      double_reg <= double_reg | beat_double;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign m_query_valid = (state_reg == S_QUERY);
  assign m_query_set = line_reg[LINE_W-1:WAY_W];
  assign m_query_way = line_reg[WAY_W-1:0];

  assign m_cmd_valid = (state_reg == S_READ_FIRST) || (state_reg == S_READ_SECOND);
  assign m_cmd_set = line_reg[LINE_W-1:WAY_W];
  assign m_cmd_way = line_reg[WAY_W-1:0];
  assign m_cmd_half = (state_reg == S_READ_SECOND);
  assign m_cmd_pair = (state_reg == S_READ_FIRST);

  assign m_result_valid = (state_reg == S_RESULT);
  assign m_result_set = line_reg[LINE_W-1:WAY_W];
  assign m_result_way = line_reg[WAY_W-1:0];
  assign m_result_single = single_reg;
  assign m_result_double = double_reg;

  assign busy = (state_reg != S_WAIT);

endmodule
