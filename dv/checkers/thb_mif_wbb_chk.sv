// =============================================================================
// thb_mif_wbb_chk.sv
// Bound checker for the write-back buffer's line order
// =============================================================================

`include "thb_defs.vh"

module thb_mif_wbb_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_wbb_alloc_valid,
    input logic [  `THB_ADDR_W-1:0] s_wbb_alloc_addr,
    input logic [`THB_L2_WBB_W-1:0] m_wbb_alloc_id,
    input logic                     s_wbb_wr_valid,
    input logic [`THB_L2_WBB_W-1:0] s_wbb_wr_id,
    input logic                     s_wbb_wr_half,
    input logic [  `THB_BEAT_W-1:0] s_wbb_wr_data,
    input logic [  `THB_MASK_W-1:0] s_wbb_wr_mask,
    input logic [`THB_POISON_W-1:0] s_wbb_wr_poison,
    input logic                     m_wdone_valid,
    input logic [`THB_L2_WBB_W-1:0] m_wdone_id,
    input logic [  `THB_ADDR_W-1:0] m_wdone_addr,
    input logic                     s_match_valid,
    input logic [             32:0] s_match_line,
    input logic                     m_match_hit,
    input logic [`THB_L2_WBB_W-1:0] m_match_id,
    input logic                     m_issue_valid,
    input logic [`THB_L2_WBB_W-1:0] m_issue_entry,
    input logic [  `THB_ADDR_W-1:0] m_issue_addr,
    input logic                     m_issue_two,
    input logic [  `THB_BEAT_W-1:0] m_axi_wdata,
    input logic [  `THB_MASK_W-1:0] m_axi_wstrb,
    input logic                     m_axi_wlast,
    input logic [`THB_POISON_W-1:0] m_axi_wpoison,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready
);

  // ---------------------------------------------------------------------------
  // Model of the entries and their lines
  // ---------------------------------------------------------------------------

  localparam int ENTRIES = `THB_L2_WBB_ENTRIES;
  localparam int ADDR_W = `THB_ADDR_W;
  localparam int LINE_LSB = `THB_ADDR_LINE_LSB;
  localparam int LINE_W = ADDR_W - LINE_LSB;
  localparam int BEAT_W = `THB_BEAT_W;
  localparam int MASK_W = `THB_MASK_W;
  localparam int POISON_W = `THB_POISON_W;
  localparam int GRANULE_W = BEAT_W / POISON_W;
  localparam int GRANULE_BYTES = MASK_W / POISON_W;

  typedef struct packed {
    logic [BEAT_W-1:0]   data;
    logic [MASK_W-1:0]   strb;
    logic [POISON_W-1:0] poison;
    logic                last;
  } beat_t;

  // An entry is live from its allocation until its answer. Its allocation
  // number orders the live entries of one line.
  bit              [      ENTRIES-1:0] live;
  logic            [       LINE_W-1:0] line                                             [  ENTRIES];
  longint unsigned                     alloc_order                                      [  ENTRIES];
  longint unsigned                     next_order;
  logic            [       BEAT_W-1:0] row_data                                         [ENTRIES*2];
  logic            [       MASK_W-1:0] row_mask                                         [ENTRIES*2];
  logic            [     POISON_W-1:0] row_poison                                       [ENTRIES*2];
  bit              [              1:0] chunk_used                                       [  ENTRIES];
  beat_t                               beats_q                                          [        $];
  beat_t                               beat_head;
  int unsigned                         beats_size;
  bit                                  query_reg;
  bit                                  query_hit_reg;
  logic            [`THB_L2_WBB_W-1:0] query_id_reg;

  wire             [       LINE_W-1:0] alloc_line = s_wbb_alloc_addr[ADDR_W-1:LINE_LSB];
  wire             [       LINE_W-1:0] issue_line = m_issue_addr[ADDR_W-1:LINE_LSB];
  wire             [       LINE_W-1:0] done_line = m_wdone_addr[ADDR_W-1:LINE_LSB];

  // A live entry of the same line allocated earlier
  function automatic bit older_live(logic [`THB_L2_WBB_W-1:0] entry);
    for (int other = 0; other < ENTRIES; other++) begin
      if (live[other] && (other != int'(entry)) && (line[other] == line[entry]) &&
          (alloc_order[other] < alloc_order[entry])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Youngest live entry of a line that is not answered in this cycle
  function automatic int youngest_live(logic [LINE_W-1:0] query);
    int found = -1;
    for (int other = 0; other < ENTRIES; other++) begin
      if (live[other] && (line[other] == query) && !(m_wdone_valid && (int'(m_wdone_id) == other)) &&
          ((found < 0) || (alloc_order[other] > alloc_order[found]))) begin
        found = other;
      end
    end
    return found;
  endfunction

  // Copies are taken with nonblocking assignments, so the properties see the
  // state from before each edge.
  always @(posedge clk) begin
    int youngest;
    beat_t beat;
    if (!rst_n) begin
      live       <= '0;
      next_order <= 0;
      query_reg  <= 1'b0;
      beats_q.delete();
    end else begin
      if (m_wdone_valid) begin
        live[m_wdone_id] <= 1'b0;
      end
      if (s_wbb_alloc_valid) begin
        live[m_wbb_alloc_id]        <= 1'b1;
        line[m_wbb_alloc_id]        <= alloc_line;
        alloc_order[m_wbb_alloc_id] <= next_order;
        chunk_used[m_wbb_alloc_id]  <= 2'b00;
        next_order                  <= next_order + 1;
      end
      if (s_wbb_wr_valid) begin
        row_data[{s_wbb_wr_id, s_wbb_wr_half}]   <= s_wbb_wr_data;
        row_mask[{s_wbb_wr_id, s_wbb_wr_half}]   <= s_wbb_wr_mask;
        row_poison[{s_wbb_wr_id, s_wbb_wr_half}] <= s_wbb_wr_poison;
        if (s_wbb_wr_mask != '0) begin
          chunk_used[s_wbb_wr_id][s_wbb_wr_half] <= 1'b1;
        end
      end

      // Expected match answer
      query_reg <= s_match_valid;
      if (s_match_valid) begin
        youngest = youngest_live(s_match_line);
        if (s_wbb_alloc_valid && (alloc_line == s_match_line)) begin
          query_hit_reg <= 1'b1;
          query_id_reg  <= m_wbb_alloc_id;
        end else begin
          query_hit_reg <= (youngest >= 0);
          query_id_reg  <= youngest[`THB_L2_WBB_W-1:0];
        end
      end

      // Beats of issued writes in AW order
      if (m_axi_wvalid && m_axi_wready && (beats_q.size() != 0)) begin
        void'(beats_q.pop_front());
      end
      if (m_issue_valid) begin
        if (chunk_used[m_issue_entry] == 2'b00) begin
          beat = '{data: '0, strb: '0, poison: '0, last: 1'b1};
          beats_q.push_back(beat);
        end
        for (int half = 0; half < 2; half++) begin
          if (chunk_used[m_issue_entry][half]) begin
            beat.data   = row_data[{m_issue_entry, half[0]}];
            beat.strb   = row_mask[{m_issue_entry, half[0]}];
            beat.poison = row_poison[{m_issue_entry, half[0]}];
            beat.last   = (half == 1) || !chunk_used[m_issue_entry][1];
            beats_q.push_back(beat);
          end
        end
      end
    end
    beats_size <= beats_q.size();
    beat_head  <= (beats_q.size() != 0) ? beats_q[0] : '0;
  end

  // A granule sent poisoned that was not written poisoned holds an
  // uncorrectable word, and a beat with every strobe and granule set may hold
  // an uncorrectable mask, so their data and strobes are not compared.
  function automatic bit beat_matches(beat_t expected);
    bit mask_lost;
    mask_lost = (m_axi_wstrb == '1) && (m_axi_wpoison == '1) &&
        ((expected.strb != '1) || (expected.poison != '1));
    if (m_axi_wlast != expected.last) return 1'b0;
    if (mask_lost) return 1'b1;
    if (m_axi_wstrb != expected.strb) return 1'b0;
    if ((m_axi_wpoison & expected.poison) != expected.poison) return 1'b0;
    for (int granule = 0; granule < POISON_W; granule++) begin
      for (int byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
        if (!(m_axi_wpoison[granule] && !expected.poison[granule]) &&
            expected.strb[granule*GRANULE_BYTES+byte_index] &&
            (m_axi_wdata[(granule*GRANULE_BYTES+byte_index)*8+:8] !==
             expected.data[(granule*GRANULE_BYTES+byte_index)*8+:8])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // A write of a line is issued and answered only as its oldest live entry
  a_issue_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_issue_valid |-> (live[m_issue_entry] && !older_live(
      m_issue_entry
  )));

  a_issue_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_issue_valid |-> (issue_line == line[m_issue_entry]));

  a_issue_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_issue_valid |-> (m_issue_two == (chunk_used[m_issue_entry] == 2'b11)));

  a_done_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wdone_valid |-> (live[m_wdone_id] && !older_live(
      m_wdone_id
  )));

  a_done_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wdone_valid |-> (done_line == line[m_wdone_id]));

  // A match answers with the youngest live entry of the line
  a_match_hit :
  assert property (@(posedge clk) disable iff (!rst_n) query_reg |-> (m_match_hit == query_hit_reg));

  a_match_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      (query_reg && query_hit_reg) |-> (m_match_id == query_id_reg));

  // W beats follow AW order and carry the rows written to their entry
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (beats_size != 0));

  a_w_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_wvalid && m_axi_wready) |-> beat_matches(
      beat_head
  ))
  else
    $error(
        "W beat strb %h poison %h last %b, expected strb %h poison %h last %b, %0d queued",
        m_axi_wstrb,
        m_axi_wpoison,
        m_axi_wlast,
        beat_head.strb,
        beat_head.poison,
        beat_head.last,
        beats_size
    );

endmodule

bind thb_mif_wbb thb_mif_wbb_chk u_thb_mif_wbb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_wbb_alloc_valid(s_wbb_alloc_valid),
    .s_wbb_alloc_addr (s_wbb_alloc_addr),
    .m_wbb_alloc_id   (m_wbb_alloc_id),
    .s_wbb_wr_valid   (s_wbb_wr_valid),
    .s_wbb_wr_id      (s_wbb_wr_id),
    .s_wbb_wr_half    (s_wbb_wr_half),
    .s_wbb_wr_data    (s_wbb_wr_data),
    .s_wbb_wr_mask    (s_wbb_wr_mask),
    .s_wbb_wr_poison  (s_wbb_wr_poison),
    .m_wdone_valid    (m_wdone_valid),
    .m_wdone_id       (m_wdone_id),
    .m_wdone_addr     (m_wdone_addr),
    .s_match_valid    (s_match_valid),
    .s_match_line     (s_match_line),
    .m_match_hit      (m_match_hit),
    .m_match_id       (m_match_id),
    .m_issue_valid    (m_issue_valid),
    .m_issue_entry    (m_issue_entry),
    .m_issue_addr     (m_issue_addr),
    .m_issue_two      (m_issue_two),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_wpoison    (m_axi_wpoison),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready)
);
