// =============================================================================
// thb_l2_slice_err.v
// L2 slice quarantine and error events
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_slice_err (
    input  wire                            clk,
    input  wire                            rst_n,
    output wire                            m_evt_valid,
    output wire [          `THB_EVT_W-1:0] m_evt_data,
    output wire [`THB_L2_QUAR_ENTRIES-1:0] m_quar_valid,
    output wire                            m_quar_whole,
    output wire [`THB_L2_QUAR_TABLE_W-1:0] m_quar_entry,
    input  wire                            s_quar_clear_valid,
    input  wire [`THB_L2_QUAR_ENTRIES-1:0] s_quar_clear_entries,
    input  wire                            s_quar_clear_whole,
    input  wire [       `THB_POISON_W-1:0] rd_word_single,
    input  wire [       `THB_POISON_W-1:0] rd_word_double,
    input  wire [         `THB_ADDR_W-1:0] quar_req_addr,
    output wire                            quar_req_hit,
    output wire                            quar_req_set_hit,
    input  wire                            lost_valid,
    output wire                            lost_ready,
    input  wire [         `THB_ADDR_W-1:0] lost_addr,
    input  wire                            rd_req_valid,
    output wire                            rd_req_ready,
    input  wire [         `THB_ADDR_W-1:0] rd_req_addr,
    input  wire [                     3:0] rd_req_sectors,
    input  wire [                     7:0] rd_req_tag,
    output wire                            fill_valid,
    input  wire                            fill_ready,
    output wire [         `THB_BEAT_W-1:0] fill_data,
    output wire [                     1:0] fill_chunk,
    output wire [                     1:0] fill_sector_valid,
    output wire [       `THB_POISON_W-1:0] fill_poison,
    output wire [                     7:0] fill_tag,
    output wire                            fill_meta,
    output wire                            fill_last,
    output wire                            fill_err,
    output wire                            mif_rd_valid,
    input  wire                            mif_rd_ready,
    output wire [         `THB_ADDR_W-1:0] mif_rd_addr,
    output wire [                     3:0] mif_rd_sectors,
    output wire [                     7:0] mif_rd_tag,
    output wire                            mif_rd_meta,
    input  wire                            mif_fill_valid,
    output wire                            mif_fill_ready,
    input  wire [         `THB_BEAT_W-1:0] mif_fill_data,
    input  wire [                     1:0] mif_fill_chunk,
    input  wire [                     1:0] mif_fill_sector_valid,
    input  wire [       `THB_POISON_W-1:0] mif_fill_poison,
    input  wire [                     7:0] mif_fill_tag,
    input  wire                            mif_fill_meta,
    input  wire                            mif_fill_last,
    input  wire                            mif_fill_err,
    input  wire                            wbb_alloc_valid,
    input  wire [       `THB_L2_WBB_W-1:0] wbb_alloc_id,
    input  wire [         `THB_ADDR_W-1:0] wbb_alloc_addr,
    input  wire                            wbb_wr_valid,
    input  wire [       `THB_L2_WBB_W-1:0] wbb_wr_id,
    input  wire                            wdone_mem_valid,
    input  wire [       `THB_L2_WBB_W-1:0] wdone_mem_id,
    input  wire [         `THB_ADDR_W-1:0] wdone_mem_addr,
    input  wire                            wdone_mem_err,
    input  wire                            mif_evt_valid,
    input  wire [          `THB_EVT_W-1:0] mif_evt_data,
    input  wire                            tag_evt_valid,
    input  wire [          `THB_EVT_W-1:0] tag_evt_data,
    input  wire                            meta_evt_valid,
    input  wire [          `THB_EVT_W-1:0] meta_evt_data,
    input  wire                            rd_req_meta,
    input  wire                            zev_wbb_valid,
    input  wire                            dq_wbb_take,
    input  wire                            rd_client_valid,
    input  wire                            rd_dropped,
    input  wire [      `THB_L2_DEST_W-1:0] rd_dest,
    input  wire                            rd_half,
    input  wire                            mrg_valid,
    input  wire [         `THB_MASK_W-1:0] mrg_mask,
    input  wire [      `THB_L2_LINE_W-1:0] mrg_line,
    input  wire                            wait_evt_valid,
    input  wire [          `THB_EVT_W-1:0] wait_evt_data,
    input  wire [         `THB_ADDR_W-1:0] rsp_addr,
    input  wire [         `THB_SIZE_W-1:0] rsp_size,
    input  wire                            scrub_evt_valid,
    input  wire [          `THB_EVT_W-1:0] scrub_evt_data,
    input  wire                            dec_valid,
    input  wire                            dec_ready,
    input  wire                            dec_last,
    input  wire                            dec_check_fail,
    input  wire [                    32:0] dec_line,
    input  wire                            zev_evt_valid,
    input  wire                            zev_evt_double,
    input  wire                            zev_evt_fatal,
    input  wire [       `THB_L2_WBB_W-1:0] zev_evt_wbb,
    input  wire [                     5:0] zev_evt_row,
    input  wire                            dec_transit,
    input  wire [                     1:0] out_evt_valid,
    input  wire [        2*`THB_EVT_W-1:0] out_evt_data
);

  wire [`THB_ADDR_W-1:0] quar_look_addr;
  wire                   quar_look_hit;
  wire                   quar_set_valid;
  wire [`THB_ADDR_W-1:0] quar_set_addr;
  wire                   quar_over_evt_valid;
  wire [ `THB_EVT_W-1:0] quar_over_evt_data;
  wire                   quar_hit_evt_valid;
  wire [ `THB_EVT_W-1:0] quar_hit_evt_data;

  // An uncorrected tag event names the set to quarantine
  assign quar_set_valid = tag_evt_valid && (tag_evt_data[`THB_EVT_SEV] == `THB_EVT_SEV_UNCORRECTED);
  assign quar_set_addr = tag_evt_data[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB];

  thb_l2_quar #(
      .ENTRIES(`THB_L2_QUAR_ENTRIES),
      .ENTRY_W(`THB_L2_QUAR_ENTRY_W)
  ) u_quar (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_wbb_wr_valid  (wbb_wr_valid),
      .s_wbb_wr_id     (wbb_wr_id),
      .s_wbb_wr_managed(!dq_wbb_take && zev_wbb_valid),
      .s_wdone_valid   (wdone_mem_valid),
      .s_wdone_id      (wdone_mem_id),
      .s_wdone_addr    (wdone_mem_addr),
      .s_wdone_err     (wdone_mem_err),
      .s_set_valid     (quar_set_valid),
      .s_set_addr      (quar_set_addr),
      .s_lost_valid    (lost_valid),
      .s_lost_ready    (lost_ready),
      .s_lost_addr     (lost_addr),
      .look_addr       (quar_look_addr),
      .look_hit        (quar_look_hit),
      .look_req_addr   (quar_req_addr),
      .look_req_hit    (quar_req_hit),
      .look_req_set_hit(quar_req_set_hit),
      .m_quar_valid    (m_quar_valid),
      .m_quar_whole    (m_quar_whole),
      .m_quar_entry    (m_quar_entry),
      .s_clear_valid   (s_quar_clear_valid),
      .s_clear_entries (s_quar_clear_entries),
      .s_clear_whole   (s_quar_clear_whole),
      .m_evt_valid     (quar_over_evt_valid),
      .m_evt_data      (quar_over_evt_data)
  );

  thb_l2_qgate u_qgate (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_rd_valid         (rd_req_valid),
      .s_rd_ready         (rd_req_ready),
      .s_rd_addr          (rd_req_addr),
      .s_rd_sectors       (rd_req_sectors),
      .s_rd_tag           (rd_req_tag),
      .s_rd_meta          (rd_req_meta),
      .m_rd_valid         (mif_rd_valid),
      .m_rd_ready         (mif_rd_ready),
      .m_rd_addr          (mif_rd_addr),
      .m_rd_sectors       (mif_rd_sectors),
      .m_rd_tag           (mif_rd_tag),
      .m_rd_meta          (mif_rd_meta),
      .look_addr          (quar_look_addr),
      .look_hit           (quar_look_hit),
      .s_fill_valid       (mif_fill_valid),
      .s_fill_ready       (mif_fill_ready),
      .s_fill_data        (mif_fill_data),
      .s_fill_chunk       (mif_fill_chunk),
      .s_fill_sector_valid(mif_fill_sector_valid),
      .s_fill_poison      (mif_fill_poison),
      .s_fill_tag         (mif_fill_tag),
      .s_fill_meta        (mif_fill_meta),
      .s_fill_last        (mif_fill_last),
      .s_fill_err         (mif_fill_err),
      .m_fill_valid       (fill_valid),
      .m_fill_ready       (fill_ready),
      .m_fill_data        (fill_data),
      .m_fill_chunk       (fill_chunk),
      .m_fill_sector_valid(fill_sector_valid),
      .m_fill_poison      (fill_poison),
      .m_fill_tag         (fill_tag),
      .m_fill_meta        (fill_meta),
      .m_fill_last        (fill_last),
      .m_fill_err         (fill_err),
      .m_evt_valid        (quar_hit_evt_valid),
      .m_evt_data         (quar_hit_evt_data)
  );

  // ===========================================================================
  // Write-back line table
  // ===========================================================================

  localparam LINE_W = `THB_ADDR_W - `THB_ADDR_LINE_LSB;
  localparam LINE_CHECK_W = 7;
  localparam LINE_CODED_W = LINE_W + LINE_CHECK_W;
  localparam SYN_W = `THB_EVT_SYN_MSB - `THB_EVT_SYN_LSB + 1;
  localparam ROW_W = `THB_L2_WBB_W;

  wire                    evict_beat;
  wire                    evict_managed;
  wire [      LINE_W-1:0] evict_table_line;
  wire [LINE_CHECK_W-1:0] alloc_line_check;
  wire [LINE_CODED_W-1:0] table_rd_data;
  wire                    table_single;
  wire                    table_double;
  reg                     table_read_reg;
  reg  [       ROW_W-1:0] table_row_reg;

  // The array reports no address, so an eviction beat finds its line from
  // the WBB entry it carries. The table row is written when the entry is
  // allocated, long before the beat is read.
  thb_secded_enc #(
      .DATA_W (LINE_W),
      .CHECK_W(LINE_CHECK_W)
  ) u_line_enc (
      .data (wbb_alloc_addr[`THB_ADDR_W-1:`THB_ADDR_LINE_LSB]),
      .check(alloc_line_check)
  );

  thb_ram_1r1w #(
      .WIDTH(LINE_CODED_W),
      .DEPTH(`THB_L2_WBB_ENTRIES)
  ) u_wbb_line (
      .clk    (clk),
      .wr_en  (wbb_alloc_valid),
      .wr_addr(wbb_alloc_id),
      .wr_data({alloc_line_check, wbb_alloc_addr[`THB_ADDR_W-1:`THB_ADDR_LINE_LSB]}),
      .rd_en  (evict_beat),
      .rd_addr(rd_dest[`THB_DEST_WBB_MSB:`THB_DEST_WBB_LSB]),
      .rd_data(table_rd_data)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  thb_secded_dec #(
      .DATA_W (LINE_W),
      .CHECK_W(LINE_CHECK_W)
  ) u_line_dec (
      .data      (table_rd_data[LINE_W-1:0]),
      .check     (table_rd_data[LINE_CODED_W-1:LINE_W]),
      .data_out  (evict_table_line),
      .check_out (),
      .syndrome  (),
      .err_single(table_single),
      .err_double(table_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (!rst_n) begin
      table_read_reg <= 1'b0;
    end else begin
      table_read_reg <= evict_beat;
    end
  end

  always @(posedge clk) begin
    if (evict_beat) begin
      table_row_reg <= rd_dest[`THB_DEST_WBB_MSB:`THB_DEST_WBB_LSB];
    end
  end

  // Line table records
  // The line is a control field, so a double-bit row is a fatal error logged
  // with its row. Every read of a failing row logs it, because a corrected
  // row is not written back and stays until the entry is allocated again.
  wire                  table_evt_valid;
  wire [`THB_EVT_W-1:0] table_evt_data;

  assign table_evt_valid = table_read_reg && (table_single || table_double);
  assign table_evt_data = {
    `THB_TRAM_L2_OTHER,
    table_double ? {{(`THB_ADDR_W - 16) {1'b0}}, {(16 - ROW_W) {1'b0}}, table_row_reg} :
        {evict_table_line, {`THB_ADDR_LINE_LSB{1'b0}}},
    table_double ? `THB_EVT_FATAL : `THB_EVT_TRANSIT,
    table_double ? `THB_EVT_SEV_UNCORRECTED : `THB_EVT_SEV_CORRECTED
  };

  // ===========================================================================
  // Eviction beat queue records
  // ===========================================================================

  // A beat that leaves the compressor's queue with a failing word is logged
  // under the line of its WBB entry. The beat is long past the line table's
  // eviction read by then, so a second copy of the table answers it.
  reg                     zev_valid_reg;
  reg                     zev_double_reg;
  reg                     zev_fatal_reg;
  reg  [       ROW_W-1:0] zev_wbb_reg;
  reg  [             5:0] zev_row_reg;
  reg                     zev_look_reg;
  reg                     zev_look_double_reg;
  reg                     zev_look_fatal_reg;
  reg  [       ROW_W-1:0] zev_look_wbb_reg;
  reg  [             5:0] zev_look_row_reg;
  wire [LINE_CODED_W-1:0] copy_rd_data;
  wire [      LINE_W-1:0] copy_line;
  wire                    copy_single;
  wire                    copy_double;

  always @(posedge clk) begin
    if (!rst_n) begin
      zev_valid_reg <= 1'b0;
      zev_look_reg  <= 1'b0;
    end else begin
      zev_valid_reg <= zev_evt_valid;
      zev_look_reg  <= zev_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (zev_evt_valid) begin
      zev_double_reg <= zev_evt_double;
      zev_fatal_reg  <= zev_evt_fatal;
      zev_wbb_reg    <= zev_evt_wbb;
      zev_row_reg    <= zev_evt_row;
    end
    if (zev_valid_reg) begin
      zev_look_double_reg <= zev_double_reg;
      zev_look_fatal_reg  <= zev_fatal_reg;
      zev_look_wbb_reg    <= zev_wbb_reg;
      zev_look_row_reg    <= zev_row_reg;
    end
  end

  thb_ram_1r1w #(
      .WIDTH(LINE_CODED_W),
      .DEPTH(`THB_L2_WBB_ENTRIES)
  ) u_wbb_line_copy (
      .clk    (clk),
      .wr_en  (wbb_alloc_valid),
      .wr_addr(wbb_alloc_id),
      .wr_data({alloc_line_check, wbb_alloc_addr[`THB_ADDR_W-1:`THB_ADDR_LINE_LSB]}),
      .rd_en  (zev_valid_reg),
      .rd_addr(zev_wbb_reg),
      .rd_data(copy_rd_data)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  thb_secded_dec #(
      .DATA_W (LINE_W),
      .CHECK_W(LINE_CHECK_W)
  ) u_copy_dec (
      .data      (copy_rd_data[LINE_W-1:0]),
      .check     (copy_rd_data[LINE_CODED_W-1:LINE_W]),
      .data_out  (copy_line),
      .check_out (),
      .syndrome  (),
      .err_single(copy_single),
      .err_double(copy_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The record names the queue position when the beat's own entry field was
  // lost, and the table row when the copy's line was lost
  wire                   zev_record_valid;
  wire [ `THB_EVT_W-1:0] zev_record_data;
  wire                   copy_record_valid;
  wire [ `THB_EVT_W-1:0] copy_record_data;
  wire [`THB_ADDR_W-1:0] zev_record_addr;

  assign zev_record_addr = zev_look_fatal_reg ? {{(`THB_ADDR_W - 6) {1'b0}}, zev_look_row_reg} :
      copy_double ? {`THB_ADDR_W{1'b0}} : {copy_line, {`THB_ADDR_LINE_LSB{1'b0}}};
  assign zev_record_valid = zev_look_reg;
  assign zev_record_data = {
    `THB_TRAM_L2_EVICT_QUEUE,
    zev_record_addr,
    zev_look_fatal_reg ? `THB_EVT_FATAL : `THB_EVT_TRANSIT,
    (zev_look_fatal_reg || zev_look_double_reg) ? `THB_EVT_SEV_UNCORRECTED : `THB_EVT_SEV_CORRECTED
  };

  assign copy_record_valid = zev_look_reg && !zev_look_fatal_reg && (copy_single || copy_double);
  assign copy_record_data = {
    `THB_TRAM_L2_OTHER,
    copy_double ? {{(`THB_ADDR_W - ROW_W) {1'b0}}, zev_look_wbb_reg} :
        {copy_line, {`THB_ADDR_LINE_LSB{1'b0}}},
    copy_double ? `THB_EVT_FATAL : `THB_EVT_TRANSIT,
    copy_double ? `THB_EVT_SEV_UNCORRECTED : `THB_EVT_SEV_CORRECTED
  };

  // ===========================================================================
  // Data array events
  // ===========================================================================

  wire                   data_rsp_beat;
  wire [`THB_ADDR_W-1:0] data_rsp_addr;
  wire [            7:0] evict_valid_words;
  wire [            7:0] evict_dirty_words;
  wire [            7:0] evict_poison_words;
  wire [            7:0] rsp_asked_words;
  wire [            7:0] atomic_words;
  wire [            7:0] beat_words;
  wire [            7:0] beat_single;
  wire [            7:0] beat_double;
  wire                   evict_new_double;
  wire                   evict_dirty_double;
  wire                   evict_logged;
  wire                   data_logged;
  wire                   data_uncorrected;
  wire [            7:0] merge_sector_words;
  wire [            7:0] merge_full_words;
  wire [            7:0] merge_words;
  wire [            7:0] merge_single;
  wire [            7:0] merge_double;
  wire                   merge_logged;
  wire                   merge_uncorrected;
  wire [`THB_ADDR_W-1:0] merge_addr;
  reg                    data_valid_reg;
  reg                    data_uncorrected_reg;
  reg                    data_evict_reg;
  reg                    data_managed_reg;
  reg                    data_line_bit_reg;
  reg  [`THB_ADDR_W-1:0] data_rsp_addr_reg;
  wire [     LINE_W-1:0] evict_line;
  wire [`THB_ADDR_W-1:0] data_evt_addr;
  wire                   data_evt_valid;
  wire [ `THB_EVT_W-1:0] data_evt_data;

  // A beat dropped for a refetch reaches no client, so its uncorrectable
  // word counts as corrected. An error-only read of a failed access reads a
  // row that holds none of its line, so its check is not logged. Atomic and
  // scrub beats carry no line and are logged with address zero.
  assign data_rsp_beat = !rd_dest[`THB_DEST_EVICT] && !rd_dest[`THB_DEST_ATOMIC] &&
      !rd_dest[`THB_DEST_SCRUB];
  assign evict_beat = rd_client_valid && rd_dest[`THB_DEST_EVICT];
  assign evict_managed = rd_dest[`THB_DEST_ZCOMP];

  // Words of the beat that hold written data
  // The array checks every word of a half, and a sector that was never
  // written fails its check with whatever the RAM held. Only the words of
  // sectors known to be valid are logged: the valid sectors of an eviction,
  // the asked sectors of a response, and the sector of an atomic's word.
  assign evict_valid_words = {
    {4{rd_dest[`THB_DEST_VALID_LSB+1]}}, {4{rd_dest[`THB_DEST_VALID_LSB]}}
  };
  assign evict_dirty_words = {
    {4{rd_dest[`THB_DEST_DIRTY_LSB+1]}}, {4{rd_dest[`THB_DEST_DIRTY_LSB]}}
  };
  assign evict_poison_words = {
    {4{rd_dest[`THB_DEST_POIS_LSB+1]}}, {4{rd_dest[`THB_DEST_POIS_LSB]}}
  };
  assign rsp_asked_words = (rsp_size != `THB_SIZE_32) ? 8'hFF :
      (rsp_addr[5] ? 8'hF0 : 8'h0F);
  assign atomic_words = rd_dest[`THB_DEST_AWORD_MSB] ? 8'hF0 : 8'h0F;
  assign beat_words = rd_dest[`THB_DEST_EVICT] ? evict_valid_words :
      (rd_dest[`THB_DEST_ATOMIC] ? atomic_words : rsp_asked_words);
  assign beat_single = rd_word_single & beat_words;
  assign beat_double = rd_word_double & beat_words;

  // A word of a sector that was poisoned before it reached the write-back
  // was logged when its error was found, so only a new uncorrectable word of
  // an unpoisoned sector is logged again. It is uncorrected in a dirty sector
  // and corrected in a clean one, which is not written back.
  assign evict_new_double = |(beat_double & ~evict_poison_words);
  assign evict_dirty_double = |(beat_double & ~evict_poison_words & evict_dirty_words);
  assign evict_logged = (|beat_single) || evict_new_double;

  assign data_logged = rd_dest[`THB_DEST_EVICT] ? evict_logged :
      ((|(beat_single | beat_double)) && !rd_dest[`THB_DEST_NODATA]);
  assign data_uncorrected = rd_dest[`THB_DEST_EVICT] ? evict_dirty_double :
      ((|beat_double) && !rd_dropped);

  // Merge records
  // A sector that a merge touches without covering it whole is valid,
  // because such a write into an invalid sector fetches it first. A word the
  // merge covers whole may be one of a sector never written, and the merge
  // replaces it, so only the other words of the touched sectors are logged.
  // A merge of an atomic result carries no line and is logged at address zero.
  genvar word;
  generate
    for (word = 0; word < 8; word = word + 1) begin : gen_merge_word
      assign merge_full_words[word] = &mrg_mask[word*8+:8];
    end
  endgenerate

  assign merge_sector_words = {{4{|mrg_mask[63:32]}}, {4{|mrg_mask[31:0]}}};
  assign merge_words = merge_sector_words & ~merge_full_words;
  assign merge_single = rd_word_single & merge_words;
  assign merge_double = rd_word_double & merge_words;
  assign merge_logged = |(merge_single | merge_double);
  assign merge_uncorrected = |merge_double;
  assign merge_addr = rd_dest[`THB_DEST_MERGE] ? {mrg_line, rd_half, 6'd0} : {`THB_ADDR_W{1'b0}};

  // A merge and a read beat leave the data array's last stage in different
  // cycles, so their records share one event input
  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg <= 1'b0;
    end else begin
      data_valid_reg <= (rd_client_valid && data_logged) || (mrg_valid && merge_logged);
    end
  end

  assign data_rsp_addr = data_rsp_beat ? {rsp_addr[`THB_ADDR_W-1:7], rd_half, 6'd0} :
      {`THB_ADDR_W{1'b0}};

  always @(posedge clk) begin
    if (rd_client_valid || mrg_valid) begin
      data_uncorrected_reg <= mrg_valid ? merge_uncorrected : data_uncorrected;
      data_evict_reg       <= !mrg_valid && rd_dest[`THB_DEST_EVICT];
      data_managed_reg     <= evict_managed;
      data_line_bit_reg    <= rd_dest[`THB_DEST_LINE];
      data_rsp_addr_reg    <= mrg_valid ? merge_addr : data_rsp_addr;
    end
  end

  // A managed eviction beat names the line of its block's entry
  assign evict_line = data_managed_reg ? {evict_table_line[LINE_W-1:1], data_line_bit_reg} :
      evict_table_line;
  assign data_evt_addr = !data_evict_reg ? data_rsp_addr_reg :
      table_double ? {`THB_ADDR_W{1'b0}} : {evict_line, {`THB_ADDR_LINE_LSB{1'b0}}};

  assign data_evt_valid = data_valid_reg;
  assign data_evt_data = {
    {SYN_W{1'b0}},
    data_evt_addr,
    `THB_EVT_L2_DATA,
    data_uncorrected_reg ? `THB_EVT_SEV_UNCORRECTED : `THB_EVT_SEV_CORRECTED
  };

  // ===========================================================================
  // Decompressor events
  // ===========================================================================

  // One record for each block whose consistency check fails, at its block
  // address, when the last beat of the block leaves the decompressor
  reg                   decomp_valid_reg;
  reg  [    LINE_W-2:0] decomp_block_reg;
  wire [`THB_EVT_W-1:0] decomp_evt_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      decomp_valid_reg <= 1'b0;
    end else begin
      decomp_valid_reg <= dec_valid && dec_ready && dec_last && dec_check_fail;
    end
  end

  always @(posedge clk) begin
    if (dec_valid && dec_ready && dec_last) begin
      decomp_block_reg <= dec_line[LINE_W-1:1];
    end
  end

  // A block whose staged payload failed its parity is poisoned whole by the
  // fill path and logged once under the payload RAM
  reg zfill_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      zfill_valid_reg <= 1'b0;
    end else begin
      zfill_valid_reg <= dec_valid && dec_ready && dec_last && dec_transit;
    end
  end

  wire [`THB_EVT_W-1:0] zfill_evt_data;

  assign zfill_evt_data = {
    `THB_TRAM_L2_FILL_PAYLOAD,
    decomp_block_reg,
    {(`THB_ADDR_LINE_LSB + 1) {1'b0}},
    `THB_EVT_TRANSIT,
    `THB_EVT_SEV_UNCORRECTED
  };

  assign decomp_evt_data = {
    {SYN_W{1'b0}},
    decomp_block_reg,
    {(`THB_ADDR_LINE_LSB + 1) {1'b0}},
    `THB_EVT_DECOMP,
    `THB_EVT_SEV_UNCORRECTED
  };

  // ===========================================================================
  // Event queue
  // ===========================================================================

  wire evt_overrun;

  thb_l2_evq #(
      .TRANSITS(7)
  ) u_evq (
      .clk(clk),
      .rst_n(rst_n),
      .s_tag_evt_valid(tag_evt_valid),
      .s_tag_evt_data(tag_evt_data),
      .s_data_evt_valid(data_evt_valid),
      .s_data_evt_data(data_evt_data),
      .s_meta_evt_valid(meta_evt_valid),
      .s_meta_evt_data(meta_evt_data),
      .s_mif_evt_valid(mif_evt_valid),
      .s_mif_evt_data(mif_evt_data),
      .s_scrub_evt_valid(scrub_evt_valid),
      .s_scrub_evt_data(scrub_evt_data),
      .s_quar_evt_valid(quar_over_evt_valid),
      .s_quar_evt_data(quar_over_evt_data),
      .s_qhit_evt_valid(quar_hit_evt_valid),
      .s_qhit_evt_data(quar_hit_evt_data),
      .s_decomp_evt_valid(decomp_valid_reg),
      .s_decomp_evt_data(decomp_evt_data),
      .s_transit_evt_valid({
        wait_evt_valid,
        out_evt_valid,
        copy_record_valid,
        zfill_valid_reg,
        zev_record_valid,
        table_evt_valid
      }),
      .s_transit_evt_data({
        wait_evt_data,
        out_evt_data,
        copy_record_data,
        zfill_evt_data,
        zev_record_data,
        table_evt_data
      }),
      .m_evt_valid(m_evt_valid),
      .m_evt_data(m_evt_data),
      .overrun(evt_overrun)
  );
  wire unused_ok;
  assign unused_ok = &{
    1'b0, evt_overrun, rsp_addr[6:0], wbb_alloc_addr[`THB_ADDR_LINE_LSB-1:0], dec_line[0], rd_dest
  };

endmodule
