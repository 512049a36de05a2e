// =============================================================================
// thb_mif_wbeat.v
// W beat path of the write-back buffer
// =============================================================================

`include "thb_defs.vh"

module thb_mif_wbeat #(
    parameter WBB_W = `THB_L2_WBB_W,
    parameter ROW_W = 656
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // Issued entries, in AW order
    input  wire                                      s_cmd_valid,
    output wire                                      s_cmd_ready,
    input  wire [                         WBB_W-1:0] s_cmd_entry,
    input  wire [                               1:0] s_cmd_chunks,
    // Row reads of the data RAM
    output wire                                      m_read_valid,
    output wire                                      m_read_last,
    output wire [                         WBB_W-1:0] m_read_entry,
    output wire [                           WBB_W:0] m_read_row,
    input  wire [`THB_ADDR_W-`THB_ADDR_LINE_LSB-1:0] s_read_line,
    input  wire [                         ROW_W-1:0] s_row,
    // Corrected rows written back, when the buffer's own write leaves the port free
    input  wire                                      s_wr_valid,
    input  wire [                           WBB_W:0] s_wr_row,
    output wire                                      m_fix_valid,
    output wire [                           WBB_W:0] m_fix_row,
    output wire [                         ROW_W-1:0] m_fix_data,
    // AXI write data
    output wire [                   `THB_BEAT_W-1:0] m_axi_wdata,
    output wire [                   `THB_MASK_W-1:0] m_axi_wstrb,
    output wire                                      m_axi_wlast,
    output wire [                 `THB_POISON_W-1:0] m_axi_wpoison,
    output wire                                      m_axi_wvalid,
    input  wire                                      m_axi_wready,
    // ECC events
    output wire                                      ecc_evt_valid,
    output wire [                    `THB_EVT_W-1:0] ecc_evt_data,
    input  wire                                      ecc_evt_room,
    output wire                                      busy
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam ADDR_W = `THB_ADDR_W;
  localparam LINE_LSB = `THB_ADDR_LINE_LSB;
  localparam ENTRY_W = WBB_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam MASK_W = `THB_MASK_W;
  localparam POISON_W = `THB_POISON_W;
  localparam WORDS = BEAT_W / 64;
  localparam CHECK_W = `THB_ECC64_CHECK_W;
  localparam SIDE_W = MASK_W + POISON_W;
  localparam ROW_ADDR_W = ENTRY_W + 1;
  localparam WCMD_W = ENTRY_W + 3;
  localparam WCMD_DEPTH = 4;
  localparam WCMD_COUNT_W = 3;
  localparam WBEAT_W = BEAT_W + MASK_W + POISON_W + 1;
  localparam WBEAT_DEPTH = 4;
  localparam WBEAT_COUNT_W = 3;
  localparam [WBEAT_COUNT_W-1:0] WBEAT_LIMIT = 3'd3;
  localparam FIXES = 2;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  wire                     wcmd_valid;
  wire [       WCMD_W-1:0] wcmd_head;
  wire [      ENTRY_W-1:0] wcmd_entry;
  wire                     wcmd_half;
  wire                     wcmd_two;
  wire                     wcmd_empty;
  reg                      w_second_reg;
  wire                     w_read;
  wire                     w_read_last;
  wire [   ROW_ADDR_W-1:0] w_row_addr;
  reg                      w_inflight_reg;
  reg                      w_inflight_last_reg;
  reg                      w_inflight_empty_reg;
  reg  [       ADDR_W-1:0] w_inflight_addr_reg;
  wire [        ROW_W-1:0] rd_row;
  wire [WBEAT_COUNT_W-1:0] wbeat_count;
  wire [      WBEAT_W-1:0] wbeat_push;
  wire [      WBEAT_W-1:0] wbeat_head;
  wire [       BEAT_W-1:0] dec_data;
  wire [        WORDS-1:0] dec_single;
  wire [        WORDS-1:0] dec_double;
  wire [WORDS*CHECK_W-1:0] dec_syndrome;
  wire [       SIDE_W-1:0] dec_side;
  wire                     dec_side_single;
  wire                     dec_side_double;
  wire [      CHECK_W-1:0] dec_side_syndrome;
  wire [       MASK_W-1:0] w_strb;
  wire [     POISON_W-1:0] w_poison;
  wire                     ecc_any_double;
  reg  [      CHECK_W-1:0] ecc_syndrome;
  reg  [   ROW_ADDR_W-1:0] w_inflight_row_reg;
  reg                      w_inflight_stale_reg;
  wire [WORDS*CHECK_W-1:0] dec_check;
  wire [      CHECK_W-1:0] dec_side_check;
  wire [        ROW_W-1:0] fix_row;
  wire                     fix_found;
  wire                     fix_slot;
  wire                     fix_pick;
  reg  [        FIXES-1:0] fix_valid_reg;
  reg  [   ROW_ADDR_W-1:0] fix_addr_reg         [0:FIXES-1];
  reg  [        ROW_W-1:0] fix_data_reg         [0:FIXES-1];
  // The read limit uses the beat count, not the queue's ready
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ WCMD_COUNT_W-1:0] wcmd_count;
  wire                     wbeat_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar index;
  integer word;
  integer slot;

  // ===========================================================================
  // Command queue and row reads
  // ===========================================================================

  thb_fifo #(
      .WIDTH  (WCMD_W),
      .DEPTH  (WCMD_DEPTH),
      .COUNT_W(WCMD_COUNT_W)
  ) u_wcmd (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_cmd_valid),
      .s_ready(s_cmd_ready),
      .s_data({
        s_cmd_entry, (s_cmd_chunks == 2'b10), (s_cmd_chunks == 2'b11), (s_cmd_chunks == 2'b00)
      }),
      .m_valid(wcmd_valid),
      .m_ready(w_read && w_read_last),
      .m_data(wcmd_head),
      .count(wcmd_count)
  );

  assign {wcmd_entry, wcmd_half, wcmd_two, wcmd_empty} = wcmd_head;

  // Rows are read only while the beat queue and the ECC event queue can take
  // every beat in flight
  // and no corrected row waits for the write port
  assign w_read = wcmd_valid && ((wbeat_count + w_inflight_reg) < WBEAT_LIMIT + 1'b1) &&
      ecc_evt_room && !(|fix_valid_reg);
  assign w_read_last = !wcmd_two || w_second_reg;
  assign w_row_addr = {wcmd_entry, wcmd_half || w_second_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      w_second_reg   <= 1'b0;
      w_inflight_reg <= 1'b0;
    end else begin
      if (w_read) begin
        w_second_reg <= !w_read_last;
      end
      w_inflight_reg <= w_read;
    end
  end

  always @(posedge clk) begin
    if (w_read) begin
      w_inflight_last_reg  <= w_read_last;
      w_inflight_empty_reg <= wcmd_empty;
      w_inflight_addr_reg  <= {s_read_line, w_row_addr[0], {(LINE_LSB - 1) {1'b0}}};
      w_inflight_row_reg   <= w_row_addr;
      w_inflight_stale_reg <= s_wr_valid && (s_wr_row == w_row_addr);
    end
  end

  // Correction
  generate
    for (index = 0; index < WORDS; index = index + 1) begin : gen_decode
      thb_secded_dec #(
          .DATA_W (64),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      (rd_row[index*64+:64]),
          .check     (rd_row[BEAT_W+index*CHECK_W+:CHECK_W]),
          .data_out  (dec_data[index*64+:64]),
          .check_out (dec_check[index*CHECK_W+:CHECK_W]),
          .syndrome  (dec_syndrome[index*CHECK_W+:CHECK_W]),
          .err_single(dec_single[index]),
          .err_double(dec_double[index])
      );
    end
  endgenerate

  thb_secded_dec #(
      .DATA_W (SIDE_W),
      .CHECK_W(CHECK_W)
  ) u_side_dec (
      .data      (rd_row[BEAT_W+WORDS*CHECK_W+:SIDE_W]),
      .check     (rd_row[ROW_W-1-:CHECK_W]),
      .data_out  (dec_side),
      .check_out (dec_side_check),
      .syndrome  (dec_side_syndrome),
      .err_single(dec_side_single),
      .err_double(dec_side_double)
  );

  // An uncorrectable word goes out poisoned. An uncorrectable mask writes
  // the whole beat poisoned, because the bytes to keep are unknown. An entry
  // with no masked byte sends one beat with no strobes, and its row was never
  // written, so the row is not checked.
  assign w_strb = w_inflight_empty_reg ? {MASK_W{1'b0}} :
      dec_side_double ? {MASK_W{1'b1}} : dec_side[MASK_W-1:0];
  assign w_poison = w_inflight_empty_reg ? {POISON_W{1'b0}} :
      dec_side_double ? {POISON_W{1'b1}} : (dec_side[SIDE_W-1:MASK_W] | dec_double);
  assign wbeat_push = {dec_data, w_strb, w_poison, w_inflight_last_reg};

  thb_fifo #(
      .WIDTH  (WBEAT_W),
      .DEPTH  (WBEAT_DEPTH),
      .COUNT_W(WBEAT_COUNT_W)
  ) u_wbeat (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(w_inflight_reg),
      .s_ready(wbeat_s_ready),
      .s_data (wbeat_push),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data (wbeat_head),
      .count  (wbeat_count)
  );

  assign {m_axi_wdata, m_axi_wstrb, m_axi_wpoison, m_axi_wlast} = wbeat_head;

  // ECC record for the beat, first failing word's syndrome
  assign ecc_any_double = (|dec_double) || dec_side_double;
  always @(*) begin
    ecc_syndrome = dec_side_syndrome;
    for (word = WORDS - 1; word >= 0; word = word - 1) begin
      if (dec_single[word] || dec_double[word]) begin
        ecc_syndrome = dec_syndrome[word*CHECK_W+:CHECK_W];
      end
    end
  end

  assign ecc_evt_valid = w_inflight_reg && !w_inflight_empty_reg &&
      ((|dec_single) || ecc_any_double || dec_side_single);
  assign ecc_evt_data[`THB_EVT_SEV] = ecc_any_double;
  assign ecc_evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = `THB_EVT_WBB;
  assign ecc_evt_data[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] = w_inflight_addr_reg;
  assign ecc_evt_data[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = ecc_syndrome;

  // ===========================================================================
  // Corrected row write-back
  // ===========================================================================

  // A row with a corrected word is written back, so a retry reads it clean
  // and a second flip stays correctable. Uncorrectable words go back as they
  // were read. A row written by the buffer since its read is newer, so its
  // correction is dropped. Row reads stop while a correction waits, so at
  // most two wait: one of the read in flight when the first was found.
  assign fix_row = {dec_side_check, dec_side, dec_check, dec_data};
  assign fix_found = w_inflight_reg && !w_inflight_empty_reg &&
      ((|dec_single) || dec_side_single) && !w_inflight_stale_reg &&
      !(s_wr_valid && (s_wr_row == w_inflight_row_reg));
  assign fix_slot = fix_valid_reg[0];
  assign fix_pick = !fix_valid_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      fix_valid_reg <= {FIXES{1'b0}};
    end else begin
      for (slot = 0; slot < FIXES; slot = slot + 1) begin
        if (s_wr_valid && (s_wr_row == fix_addr_reg[slot])) begin
          fix_valid_reg[slot] <= 1'b0;
        end else if (!s_wr_valid && (fix_pick == slot[0])) begin
          fix_valid_reg[slot] <= 1'b0;
        end
      end
      if (fix_found) begin
        fix_valid_reg[fix_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fix_found) begin
      fix_addr_reg[fix_slot] <= w_inflight_row_reg;
      fix_data_reg[fix_slot] <= fix_row;
    end
  end

  assign m_fix_valid = !s_wr_valid && fix_valid_reg[fix_pick];
  assign m_fix_row = fix_addr_reg[fix_pick];
  assign m_fix_data = fix_data_reg[fix_pick];

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign rd_row = s_row;
  assign m_read_valid = w_read;
  assign m_read_last = w_read_last;
  assign m_read_entry = wcmd_entry;
  assign m_read_row = w_row_addr;
  assign busy = wcmd_valid || w_inflight_reg || m_axi_wvalid || (|fix_valid_reg);

endmodule
