// =============================================================================
// thb_wbb_order_formal.sv
// Formal harness for the write-back buffer's line order
// =============================================================================

`include "thb_defs.vh"

module thb_wbb_order_formal #(
    parameter TAG_W  = 2,
    parameter FREE_W = 2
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
    input wire                     ecc_evt_room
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

  reg [  ENTRIES-1:0] open_reg;
  reg [  ENTRIES-1:0] half_written_reg[          0:1];
  reg [  ENTRIES-1:0] half_used_reg   [          0:1];
  reg [    TAG_W-1:0] tag_reg         [0:ENTRIES*2-1];
  reg [          1:0] quarters_reg    [0:ENTRIES*2-1];
  reg [ENTRIES*2-1:0] poison_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg            <= {ENTRIES{1'b0}};
      half_written_reg[0] <= {ENTRIES{1'b0}};
      half_written_reg[1] <= {ENTRIES{1'b0}};
      half_used_reg[0]    <= {ENTRIES{1'b0}};
      half_used_reg[1]    <= {ENTRIES{1'b0}};
    end else begin
      if (s_wbb_wr_valid) begin
        half_written_reg[s_wbb_wr_half][s_wbb_wr_id] <= 1'b1;
        half_used_reg[s_wbb_wr_half][s_wbb_wr_id] <= (s_wbb_wr_quarters != 2'b00);
        if (s_wbb_wr_last) begin
          open_reg[s_wbb_wr_id] <= 1'b0;
        end
      end
      if (s_wbb_alloc_valid) begin
        open_reg[m_wbb_alloc_id]            <= 1'b1;
        half_written_reg[0][m_wbb_alloc_id] <= 1'b0;
        half_written_reg[1][m_wbb_alloc_id] <= 1'b0;
        half_used_reg[0][m_wbb_alloc_id]    <= 1'b0;
        half_used_reg[1][m_wbb_alloc_id]    <= 1'b0;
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
  // Writes in AW order and their responses
  // ===========================================================================

  // Each entry has at most one attempt whose W beats are unsent, so the
  // queue holds at most one write per entry. A write records the contents of
  // the halves it sends when it is issued.
  reg [ENTRIES-1:0] attempt_live_reg;
  reg [ENTRIES-1:0] w_done_reg;
  reg [ENTRY_W-1:0] aw_entry_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] aw_two_reg;
  reg [ENTRIES-1:0] aw_upper_reg;
  reg [ENTRIES-1:0] aw_empty_reg;
  reg [TAG_W-1:0] aw_tag_reg[0:ENTRIES*2-1];
  reg [1:0] aw_quarters_reg[0:ENTRIES*2-1];
  reg [ENTRIES*2-1:0] aw_poison_reg;
  reg [COUNT_W-1:0] aw_count_reg;
  reg w_second_reg;

  wire [1:0] issue_used = {half_used_reg[1][m_issue_entry], half_used_reg[0][m_issue_entry]};
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire w_take_last = w_take && m_axi_wlast;
  wire [ENTRY_W-1:0] w_entry = aw_entry_reg[0];
  wire w_half = aw_two_reg[0] ? w_second_reg : aw_upper_reg[0];
  wire [TAG_W-1:0] w_tag = aw_tag_reg[{1'b0, w_half}];
  wire [1:0] w_quarters = aw_quarters_reg[{1'b0, w_half}];
  wire [  MASK_W-1:0] w_strb_expected = aw_empty_reg[0] ? {MASK_W{1'b0}} : {
    {(MASK_W - QUARTER_W * 2) {w_quarters[1]}}, {(QUARTER_W * 2) {w_quarters[0]}}
  };
  wire [POISON_W-1:0] w_poison_expected = aw_empty_reg[0] ? {POISON_W{1'b0}} :
      aw_poison_reg[{1'b0, w_half}];
  wire aw_pop = w_take_last;
  wire [COUNT_W-1:0] aw_slot = aw_count_reg - aw_pop;
  wire resp_take = s_resp_valid && s_resp_ready;

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      attempt_live_reg <= {ENTRIES{1'b0}};
      w_done_reg       <= {ENTRIES{1'b0}};
      aw_count_reg     <= {COUNT_W{1'b0}};
      w_second_reg     <= 1'b0;
    end else begin
      if (w_take) begin
        w_second_reg <= !m_axi_wlast;
      end
      if (w_take_last) begin
        w_done_reg[w_entry] <= 1'b1;
      end
      if (resp_take) begin
        attempt_live_reg[s_resp_entry] <= 1'b0;
      end
      if (m_abandon_valid) begin
        attempt_live_reg[m_abandon_entry] <= 1'b0;
      end
      if (m_issue_valid) begin
        attempt_live_reg[m_issue_entry] <= 1'b1;
        w_done_reg[m_issue_entry]       <= 1'b0;
      end

      // Queue of issued writes
      if (aw_pop) begin
        for (k = 0; k < ENTRIES - 1; k = k + 1) begin
          aw_entry_reg[k]        <= aw_entry_reg[k+1];
          aw_two_reg[k]          <= aw_two_reg[k+1];
          aw_upper_reg[k]        <= aw_upper_reg[k+1];
          aw_empty_reg[k]        <= aw_empty_reg[k+1];
          aw_tag_reg[2*k]        <= aw_tag_reg[2*k+2];
          aw_tag_reg[2*k+1]      <= aw_tag_reg[2*k+3];
          aw_quarters_reg[2*k]   <= aw_quarters_reg[2*k+2];
          aw_quarters_reg[2*k+1] <= aw_quarters_reg[2*k+3];
          aw_poison_reg[2*k+:2]  <= aw_poison_reg[2*k+2+:2];
        end
      end
      if (m_issue_valid) begin
        aw_entry_reg[aw_slot]        <= m_issue_entry;
        aw_two_reg[aw_slot]          <= (issue_used == 2'b11);
        aw_upper_reg[aw_slot]        <= (issue_used == 2'b10);
        aw_empty_reg[aw_slot]        <= (issue_used == 2'b00);
        aw_tag_reg[2*aw_slot]        <= tag_reg[{m_issue_entry, 1'b0}];
        aw_tag_reg[2*aw_slot+1]      <= tag_reg[{m_issue_entry, 1'b1}];
        aw_quarters_reg[2*aw_slot]   <= quarters_reg[{m_issue_entry, 1'b0}];
        aw_quarters_reg[2*aw_slot+1] <= quarters_reg[{m_issue_entry, 1'b1}];
        aw_poison_reg[2*aw_slot+:2]  <= poison_reg[{m_issue_entry, 1'b0}+:2];
      end
      aw_count_reg <= aw_count_reg + m_issue_valid - aw_pop;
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
  // open entry once. A response comes only for a live attempt whose W beats
  // have all been sent.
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
        assume (open_reg[s_wbb_wr_id] && !half_written_reg[s_wbb_wr_half][s_wbb_wr_id]);
      end
      if (s_resp_valid) begin
        assume (s_resp_entry < ENTRIES);
        assume (attempt_live_reg[s_resp_entry] && w_done_reg[s_resp_entry]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(*) begin
    if (started_reg && rst_n) begin
      // The chain lists exactly the unanswered entries of the line
      a_chain_count : assert (chain_count_reg <= FULL_COUNT);
      a_alloc_fresh : assert (!s_wbb_alloc_valid || !open_reg[m_wbb_alloc_id]);

      // A write of the line is issued only as the oldest unanswered entry
      a_issue_oldest : assert (!issue_chosen || (!chain_empty && (m_issue_entry == chain_head)));
      a_issue_line : assert (!issue_chosen || (m_issue_addr[ADDR_W-1:LINE_LSB] == chosen_line));
      a_issue_complete : assert (!m_issue_valid || !open_reg[m_issue_entry]);

      // Entries of the line are answered oldest first
      a_done_oldest : assert (!done_chosen || (!chain_empty && (m_wdone_id == chain_head)));
      a_done_line : assert (!done_chosen || (m_wdone_addr[ADDR_W-1:LINE_LSB] == chosen_line));

      // A match answers with the youngest unanswered entry of the line
      a_match_hit : assert (!query_reg || (m_match_hit == query_hit_reg));
      a_match_id : assert (!query_reg || !query_hit_reg || (m_match_id == query_id_reg));

      // W beats follow AW order and carry the halves written to their entry
      a_aw_room : assert (aw_count_reg < FULL_COUNT || !m_issue_valid || aw_pop);
      a_w_after_aw : assert (!m_axi_wvalid || (aw_count_reg != {COUNT_W{1'b0}}));
      a_w_last : assert (!w_take || (m_axi_wlast == (!aw_two_reg[0] || w_second_reg)));
      a_w_strb : assert (!w_take || (m_axi_wstrb == w_strb_expected));
      a_w_poison : assert (!w_take || (m_axi_wpoison == w_poison_expected));
      a_w_data : assert (!w_take || aw_empty_reg[0] || (m_axi_wdata[TAG_W-1:0] == w_tag));

    end
  end

endmodule
