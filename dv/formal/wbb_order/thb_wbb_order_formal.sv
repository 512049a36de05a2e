// =============================================================================
// thb_wbb_order_formal.sv
// Formal harness for the write-back buffer's line order
// =============================================================================

`include "thb_defs.vh"

module thb_wbb_order_formal #(
    parameter TAG_W  = 2,
    parameter FREE_W = 2,
    parameter LINES  = 1,
    parameter BEATS  = 1
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [              1:0] cfg_retry_low,
    input wire                     cfg_timeout_on,
    input wire                     age_bit,
    input wire                     s_wbb_alloc_valid,
    input wire                     s_wbb_alloc_meta,
    input wire [       FREE_W-1:0] s_wbb_alloc_line,
    input wire                     s_wbb_wr_valid,
    input wire [`THB_L2_WBB_W-1:0] s_wbb_wr_id,
    input wire                     s_wbb_wr_half,
    input wire [        TAG_W-1:0] s_wbb_wr_tag,
    input wire [              1:0] s_wbb_wr_quarters,
    input wire                     s_wbb_wr_poison,
    input wire                     s_wbb_wr_last,
    input wire                     s_match_valid,
    input wire [       FREE_W-1:0] s_match_low,
    input wire                     s_bar_valid,
    input wire                     s_aw_can_load,
    input wire                     s_id_avail_data,
    input wire                     s_id_avail_meta,
    input wire                     m_axi_wready,
    input wire                     s_resp_valid,
    input wire [`THB_L2_WBB_W-1:0] s_resp_entry,
    input wire [              1:0] s_resp_code,
    input wire                     evt_ready,
    input wire                     ecc_evt_room,
    input wire                     s_watch
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam ADDR_W = `THB_ADDR_W;
  localparam LINE_LSB = `THB_ADDR_LINE_LSB;
  localparam LINE_W = ADDR_W - LINE_LSB;
  localparam ENTRIES = `THB_L2_WBB_ENTRIES;
  localparam ENTRY_W = `THB_L2_WBB_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam MASK_W = `THB_MASK_W;
  localparam POISON_W = `THB_POISON_W;
  localparam AGE_W = `THB_CFG_TIMEOUT_W;
  localparam RETRY_W = `THB_CFG_RETRY_W;
  localparam QUARTER_W = MASK_W / 4;
  localparam COUNT_W = $clog2(ENTRIES + 1);
  localparam integer ENTRIES_VALUE = ENTRIES;
  localparam [COUNT_W-1:0] FULL_COUNT = ENTRIES_VALUE[COUNT_W-1:0];

  // ===========================================================================
  // Unit
  // ===========================================================================

  wire [ENTRY_W-1:0] m_wbb_alloc_id;
  wire [7:0] m_wbb_room_data;
  wire [2:0] m_wbb_room_meta;
  wire m_wdone_valid;
  wire [ENTRY_W-1:0] m_wdone_id;
  wire [ADDR_W-1:0] m_wdone_addr;
  wire m_wdone_err;
  wire m_match_hit;
  wire [ENTRY_W-1:0] m_match_id;
  wire s_bar_ready;
  wire m_bar_done;
  wire m_bar_err;
  wire m_issue_valid;
  wire [ENTRY_W-1:0] m_issue_entry;
  wire [ADDR_W-1:0] m_issue_addr;
  wire m_issue_two;
  wire m_issue_meta;
  wire [BEAT_W-1:0] m_axi_wdata;
  wire [MASK_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire [POISON_W-1:0] m_axi_wpoison;
  wire m_axi_wvalid;
  wire s_resp_ready;
  wire m_abandon_valid;
  wire [ENTRY_W-1:0] m_abandon_entry;
  wire evt_valid;
  wire [`THB_EVT_W-1:0] evt_data;
  wire ecc_evt_valid;
  wire [`THB_EVT_W-1:0] ecc_evt_data;
  wire busy;

  wire [RETRY_W-1:0] cfg_retry = {{(RETRY_W - 2) {1'b0}}, cfg_retry_low};
  wire [AGE_W-1:0] cfg_timeout = {{(AGE_W - 1) {1'b0}}, cfg_timeout_on};
  wire [AGE_W-1:0] age_now = {{(AGE_W - 1) {1'b0}}, age_bit};
  wire [MASK_W-1:0] s_wbb_wr_mask = {
    {(MASK_W - QUARTER_W * 2) {s_wbb_wr_quarters[1]}}, {(QUARTER_W * 2) {s_wbb_wr_quarters[0]}}
  };
  wire [BEAT_W-1:0] s_wbb_wr_data = {{(BEAT_W - TAG_W) {1'b0}}, s_wbb_wr_tag};

  // Lines differ in their low bits only, the other line bits are zero
  wire [ADDR_W-1:0] s_wbb_alloc_addr = {
    {(LINE_W - FREE_W) {1'b0}}, s_wbb_alloc_line, {LINE_LSB{1'b0}}
  };
  wire [LINE_W-1:0] s_match_line = {{(LINE_W - FREE_W) {1'b0}}, s_match_low};

  thb_mif_wbb u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_retry        (cfg_retry),
      .cfg_timeout      (cfg_timeout),
      .age_now          (age_now),
      .s_wbb_alloc_valid(s_wbb_alloc_valid),
      .s_wbb_alloc_meta (s_wbb_alloc_meta),
      .s_wbb_alloc_addr (s_wbb_alloc_addr),
      .m_wbb_alloc_id   (m_wbb_alloc_id),
      .m_wbb_room_data  (m_wbb_room_data),
      .m_wbb_room_meta  (m_wbb_room_meta),
      .s_wbb_wr_valid   (s_wbb_wr_valid),
      .s_wbb_wr_id      (s_wbb_wr_id),
      .s_wbb_wr_half    (s_wbb_wr_half),
      .s_wbb_wr_data    (s_wbb_wr_data),
      .s_wbb_wr_mask    (s_wbb_wr_mask),
      .s_wbb_wr_poison  (s_wbb_wr_poison),
      .s_wbb_wr_last    (s_wbb_wr_last),
      .m_wdone_valid    (m_wdone_valid),
      .m_wdone_id       (m_wdone_id),
      .m_wdone_addr     (m_wdone_addr),
      .m_wdone_err      (m_wdone_err),
      .s_match_valid    (s_match_valid),
      .s_match_line     (s_match_line),
      .m_match_hit      (m_match_hit),
      .m_match_id       (m_match_id),
      .s_bar_valid      (s_bar_valid),
      .s_bar_ready      (s_bar_ready),
      .m_bar_done       (m_bar_done),
      .m_bar_err        (m_bar_err),
      .s_aw_can_load    (s_aw_can_load),
      .s_id_avail_data  (s_id_avail_data),
      .s_id_avail_meta  (s_id_avail_meta),
      .m_issue_valid    (m_issue_valid),
      .m_issue_entry    (m_issue_entry),
      .m_issue_addr     (m_issue_addr),
      .m_issue_two      (m_issue_two),
      .m_issue_meta     (m_issue_meta),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wpoison    (m_axi_wpoison),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .s_resp_valid     (s_resp_valid),
      .s_resp_ready     (s_resp_ready),
      .s_resp_entry     (s_resp_entry),
      .s_resp_code      (s_resp_code),
      .m_abandon_valid  (m_abandon_valid),
      .m_abandon_entry  (m_abandon_entry),
      .evt_valid        (evt_valid),
      .evt_data         (evt_data),
      .evt_ready        (evt_ready),
      .ecc_evt_valid    (ecc_evt_valid),
      .ecc_evt_data     (ecc_evt_data),
      .ecc_evt_room     (ecc_evt_room),
      .busy             (busy)
  );

  // ===========================================================================
  // Chosen line and its chain
  // ===========================================================================

  // The chain lists the unanswered entries of the chosen line in allocation
  // order, oldest at position 0
  (* anyconst *) reg [FREE_W-1:0] chosen_low;
  wire [LINE_W-1:0] chosen_line = {{(LINE_W - FREE_W) {1'b0}}, chosen_low};

  reg started_reg = 1'b0;
  reg [ENTRIES-1:0] member_reg;
  reg [ENTRY_W-1:0] chain_reg[0:ENTRIES-1];
  reg [COUNT_W-1:0] chain_count_reg;

  wire alloc_chosen = s_wbb_alloc_valid && (s_wbb_alloc_addr[ADDR_W-1:LINE_LSB] == chosen_line);
  wire done_chosen = m_wdone_valid && member_reg[m_wdone_id];
  wire issue_chosen = m_issue_valid && member_reg[m_issue_entry];
  wire [ENTRY_W-1:0] chain_head = chain_reg[0];
  wire [ENTRY_W-1:0] chain_tail = chain_reg[chain_count_reg-1'b1];
  wire chain_empty = (chain_count_reg == {COUNT_W{1'b0}});

  integer i;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n) begin
      member_reg      <= {ENTRIES{1'b0}};
      chain_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (done_chosen) begin
        member_reg[m_wdone_id] <= 1'b0;
      end
      if (alloc_chosen) begin
        member_reg[m_wbb_alloc_id] <= 1'b1;
      end

      // Pop the head, then append the allocation
      if (done_chosen) begin
        for (i = 0; i < ENTRIES - 1; i = i + 1) begin
          chain_reg[i] <= chain_reg[i+1];
        end
      end
      if (alloc_chosen) begin
        chain_reg[chain_count_reg-done_chosen] <= m_wbb_alloc_id;
      end
      chain_count_reg <= chain_count_reg + alloc_chosen - done_chosen;
    end
  end

  // ===========================================================================
  // Entry contents as written
  // ===========================================================================

  // A write may come in the allocation cycle of its entry
  reg [ENTRIES-1:0] open_reg;
  reg [ENTRIES-1:0] half_written_reg[0:1];
  reg [ENTRIES-1:0] half_used_reg[0:1];
  reg [TAG_W-1:0] tag_reg[0:ENTRIES*2-1];
  reg [1:0] quarters_reg[0:ENTRIES*2-1];
  reg [ENTRIES*2-1:0] poison_reg;

  wire wr_fresh = s_wbb_alloc_valid && (m_wbb_alloc_id == s_wbb_wr_id);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg            <= {ENTRIES{1'b0}};
      half_written_reg[0] <= {ENTRIES{1'b0}};
      half_written_reg[1] <= {ENTRIES{1'b0}};
      half_used_reg[0]    <= {ENTRIES{1'b0}};
      half_used_reg[1]    <= {ENTRIES{1'b0}};
    end else begin
      if (s_wbb_alloc_valid) begin
        open_reg[m_wbb_alloc_id]            <= 1'b1;
        half_written_reg[0][m_wbb_alloc_id] <= 1'b0;
        half_written_reg[1][m_wbb_alloc_id] <= 1'b0;
        half_used_reg[0][m_wbb_alloc_id]    <= 1'b0;
        half_used_reg[1][m_wbb_alloc_id]    <= 1'b0;
      end
      if (s_wbb_wr_valid) begin
        half_written_reg[s_wbb_wr_half][s_wbb_wr_id] <= 1'b1;
        half_used_reg[s_wbb_wr_half][s_wbb_wr_id] <= (s_wbb_wr_quarters != 2'b00);
        if (s_wbb_wr_last) begin
          open_reg[s_wbb_wr_id] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_wbb_wr_valid) begin
      tag_reg[{s_wbb_wr_id, s_wbb_wr_half}]      <= s_wbb_wr_tag;
      quarters_reg[{s_wbb_wr_id, s_wbb_wr_half}] <= s_wbb_wr_quarters;
      poison_reg[{s_wbb_wr_id, s_wbb_wr_half}]   <= s_wbb_wr_poison;
    end
  end

  // ===========================================================================
  // W beats owed and one watched write
  // ===========================================================================

  // A timed-out entry is freed once its rows are read, so it can be issued
  // again while beats of its old attempt still wait for wready. The harness
  // therefore counts beats, not entries. Beats owed are those of issued
  // writes not yet taken, and each entry keeps the number of beats to be
  // taken before its latest attempt has sent its last one.
  // At most four commands of two beats, four queued beats and one read in
  // flight, the depths of thb_mif_wbeat
  localparam OWED_W = 5;
  localparam [OWED_W-1:0] OWED_MAX = 5'd13;

  reg [ENTRIES-1:0] attempt_live_reg;
  reg [OWED_W-1:0] owed_reg;
  reg [OWED_W-1:0] entry_owed_reg[0:ENTRIES-1];

  wire [1:0] issue_used = {half_used_reg[1][m_issue_entry], half_used_reg[0][m_issue_entry]};
  wire issue_two = (issue_used == 2'b11);
  wire [OWED_W-1:0] issue_beats = issue_two ? 5'd2 : 5'd1;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire [OWED_W-1:0] owed_left = owed_reg - w_take;
  wire resp_take = s_resp_valid && s_resp_ready;

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      attempt_live_reg <= {ENTRIES{1'b0}};
      owed_reg         <= {OWED_W{1'b0}};
      for (k = 0; k < ENTRIES; k = k + 1) begin
        entry_owed_reg[k] <= {OWED_W{1'b0}};
      end
    end else begin
      if (resp_take) begin
        attempt_live_reg[s_resp_entry] <= 1'b0;
      end
      if (m_abandon_valid) begin
        attempt_live_reg[m_abandon_entry] <= 1'b0;
      end
      if (m_issue_valid) begin
        attempt_live_reg[m_issue_entry] <= 1'b1;
      end

      owed_reg <= owed_left + (m_issue_valid ? issue_beats : {OWED_W{1'b0}});
      for (k = 0; k < ENTRIES; k = k + 1) begin
        if (m_issue_valid && (m_issue_entry == k)) begin
          entry_owed_reg[k] <= owed_left + issue_beats;
        end else if (w_take && (entry_owed_reg[k] != {OWED_W{1'b0}})) begin
          entry_owed_reg[k] <= entry_owed_reg[k] - 1'b1;
        end
      end
    end
  end

  // The watched write is any one issue chosen by a free input while no
  // other is watched. It records the halves it sends and the beats ahead of
  // it, so every write's beats are checked in some trace.
  reg watch_reg;
  reg [OWED_W-1:0] watch_ahead_reg;
  reg watch_two_reg;
  reg watch_upper_reg;
  reg watch_empty_reg;
  reg watch_second_reg;
  reg [TAG_W-1:0] watch_tag_reg[0:1];
  reg [1:0] watch_quarters_reg[0:1];
  reg [1:0] watch_poison_reg;

  wire watch_start = m_issue_valid && s_watch && !watch_reg;
  wire watch_beat = watch_reg && (watch_ahead_reg == {OWED_W{1'b0}}) && w_take;
  wire watch_half = watch_two_reg ? watch_second_reg : watch_upper_reg;
  wire watch_last = !watch_two_reg || watch_second_reg;
  wire [1:0] watch_quarters = watch_quarters_reg[watch_half];
  wire [MASK_W-1:0] watch_strb = watch_empty_reg ? {MASK_W{1'b0}} : {
    {(MASK_W - QUARTER_W * 2) {watch_quarters[1]}}, {(QUARTER_W * 2) {watch_quarters[0]}}
  };
  wire [POISON_W-1:0] watch_poison = watch_empty_reg ? {POISON_W{1'b0}} :
      watch_poison_reg[watch_half];

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_reg        <= 1'b0;
      watch_second_reg <= 1'b0;
    end else begin
      if (watch_start) begin
        watch_reg        <= 1'b1;
        watch_ahead_reg  <= owed_left;
        watch_second_reg <= 1'b0;
      end else if (watch_beat) begin
        watch_reg        <= !watch_last;
        watch_second_reg <= 1'b1;
      end else if (watch_reg && w_take) begin
        watch_ahead_reg <= watch_ahead_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (watch_start) begin
      watch_two_reg         <= issue_two;
      watch_upper_reg       <= (issue_used == 2'b10);
      watch_empty_reg       <= (issue_used == 2'b00);
      watch_tag_reg[0]      <= tag_reg[{m_issue_entry, 1'b0}];
      watch_tag_reg[1]      <= tag_reg[{m_issue_entry, 1'b1}];
      watch_quarters_reg[0] <= quarters_reg[{m_issue_entry, 1'b0}];
      watch_quarters_reg[1] <= quarters_reg[{m_issue_entry, 1'b1}];
      watch_poison_reg      <= poison_reg[{m_issue_entry, 1'b0}+:2];
    end
  end

  // ===========================================================================
  // Match queries of the chosen line
  // ===========================================================================

  // An allocation in the query cycle is the youngest entry. An entry answered
  // in that cycle does not match, and it can only be the youngest when it is
  // the last of its chain.
  reg                query_reg;
  reg                query_hit_reg;
  reg  [ENTRY_W-1:0] query_id_reg;

  wire               query_chosen = s_match_valid && (s_match_line == chosen_line);
  wire               tail_answered = m_wdone_valid && (m_wdone_id == chain_tail);

  always @(posedge clk) begin
    if (!rst_n) begin
      query_reg <= 1'b0;
    end else begin
      query_reg <= query_chosen;
    end
  end

  always @(posedge clk) begin
    if (alloc_chosen) begin
      query_hit_reg <= 1'b1;
      query_id_reg  <= m_wbb_alloc_id;
    end else begin
      query_hit_reg <= !chain_empty && !tail_answered;
      query_id_reg  <= chain_tail;
    end
  end

  // ===========================================================================
  // Slice and memory rules
  // ===========================================================================

  // The slice allocates against the room counts and writes each half of an
  // entry once, from its allocation cycle until its last write. A response
  // comes only for a live attempt, after its own last W beat.
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      if (s_wbb_alloc_valid) begin
        assume (s_wbb_alloc_meta ? (m_wbb_room_meta != 3'd0) : (m_wbb_room_data != 8'd0));
      end
      if (s_wbb_wr_valid) begin
        assume (s_wbb_wr_id < ENTRIES);
        assume (wr_fresh || (open_reg[s_wbb_wr_id] && !half_written_reg[s_wbb_wr_half][s_wbb_wr_id]));
      end
      if (s_resp_valid) begin
        assume (s_resp_entry < ENTRIES);
        assume (attempt_live_reg[s_resp_entry] && (entry_owed_reg[s_resp_entry] == {OWED_W{1'b0}}));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The line properties and the beat properties are proved apart
  generate
    if (LINES) begin : gen_lines
      always @(*) begin
        if (started_reg && rst_n) begin
          // The chain lists exactly the unanswered entries of the line
          a_chain_count : assert (chain_count_reg <= FULL_COUNT);
          a_alloc_fresh : assert (!s_wbb_alloc_valid || !open_reg[m_wbb_alloc_id]);

          // A write of the line is issued only as the oldest unanswered entry
          a_issue_oldest :
          assert (!issue_chosen || (!chain_empty && (m_issue_entry == chain_head)));
          a_issue_line : assert (!issue_chosen || (m_issue_addr[ADDR_W-1:LINE_LSB] == chosen_line));
          a_issue_complete : assert (!m_issue_valid || !open_reg[m_issue_entry]);

          // Entries of the line are answered oldest first
          a_done_oldest : assert (!done_chosen || (!chain_empty && (m_wdone_id == chain_head)));
          a_done_line : assert (!done_chosen || (m_wdone_addr[ADDR_W-1:LINE_LSB] == chosen_line));

          // A match answers with the youngest unanswered entry of the line
          a_match_hit : assert (!query_reg || (m_match_hit == query_hit_reg));
          a_match_id : assert (!query_reg || !query_hit_reg || (m_match_id == query_id_reg));
        end
      end
    end

    if (BEATS) begin : gen_beats
      always @(*) begin
        if (started_reg && rst_n) begin
          // W beats follow AW order and carry the halves written to their entry
          a_owed_range : assert (owed_reg <= OWED_MAX);
          a_w_after_aw : assert (!m_axi_wvalid || (owed_reg != {OWED_W{1'b0}}));
          a_w_last : assert (!watch_beat || (m_axi_wlast == watch_last));
          a_w_strb : assert (!watch_beat || (m_axi_wstrb == watch_strb));
          a_w_poison : assert (!watch_beat || (m_axi_wpoison == watch_poison));
          a_w_data :
          assert (!watch_beat || watch_empty_reg ||
                  (m_axi_wdata[TAG_W-1:0] == watch_tag_reg[watch_half]));
        end
      end
    end
  endgenerate

endmodule
