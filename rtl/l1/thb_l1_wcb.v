// =============================================================================
// thb_l1_wcb.v
// L1 write-combining buffer
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_wcb #(
    parameter ENTRIES = `THB_L1_WCB_ENTRIES
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        cur_epoch,
    input  wire [ `THB_CFG_IDLE_W-1:0] cfg_wcb_idle,
    // Compare, second stage
    input  wire [  `THB_L1_LINE_W-1:0] cam_line,
    output wire [         ENTRIES-1:0] cam_match,
    // State seen by the decide stage
    output wire [         ENTRIES-1:0] valid_vec,
    output wire [         ENTRIES-1:0] queued_vec,
    output wire [         ENTRIES-1:0] epoch_vec,
    output wire [         ENTRIES-1:0] same_type_vec,
    output wire [   `THB_L1_WCB_W-1:0] free_index,
    output wire                        free_found,
    output wire [   `THB_L1_WCB_W-1:0] oldest_index,
    output wire                        oldest_found,
    // Store from the decide stage
    input  wire                        write_en,
    input  wire                        write_alloc,
    input  wire [   `THB_L1_WCB_W-1:0] write_index,
    input  wire [         ENTRIES-1:0] write_select,
    input  wire [  `THB_L1_LINE_W-1:0] write_line,
    input  wire [    `THB_MTYPE_W-1:0] write_mtype,
    input  wire                        write_chunk,
    input  wire [     `THB_MASK_W-1:0] write_mask,
    input  wire [     `THB_BEAT_W-1:0] write_data,
    input  wire [     `THB_WAVE_W-1:0] write_wave,
    input  wire                        merge_read,
    output wire                        write_full,
    output wire                        write_wave_new,
    // Send from the decide stage
    input  wire                        push_en,
    input  wire [   `THB_L1_WCB_W-1:0] push_index,
    // Send on its own (release, idle time)
    output wire                        aux_valid,
    output wire [   `THB_L1_WCB_W-1:0] aux_index,
    input  wire                        aux_take,
    // Crossbar port lookup
    input  wire [   `THB_L1_WCB_W-1:0] send_index,
    output wire [  `THB_L1_LINE_W-1:0] send_line,
    output wire [    `THB_MTYPE_W-1:0] send_mtype,
    output wire                        beat_ready,
    input  wire                        beat_read,
    input  wire [   `THB_L1_WCB_W-1:0] beat_index,
    input  wire                        beat_half,
    output wire [     `THB_BEAT_W-1:0] beat_data,
    output wire [`THB_TB_GRANULES-1:0] beat_poison,
    output wire [     `THB_MASK_W-1:0] beat_mask,
    // Acknowledgement
    input  wire                        ack_en,
    input  wire [   `THB_L1_WCB_W-1:0] ack_index,
    output wire                        ack_epoch,
    output wire [      `THB_WAVES-1:0] ack_waves,
    // Data RAM errors
    input  wire                        evt_hold,
    output reg                         evt_valid,
    output reg  [      `THB_EVT_W-1:0] evt_data
);

  localparam INDEX_W = `THB_L1_WCB_W;
  localparam LINE_W = `THB_L1_LINE_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam MASK_W = `THB_MASK_W;
  localparam IDLE_W = `THB_CFG_IDLE_W;
  localparam WAVES = `THB_WAVES;

  // ===========================================================================
  // Entries
  // ===========================================================================

  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] queued_reg;
  reg [ENTRIES-1:0] epoch_reg;
  reg [ENTRIES-1:0] older_reg[0:ENTRIES-1];
  reg [IDLE_W-1:0] idle_reg[0:ENTRIES-1];
  reg [LINE_W-1:0] line_reg[0:ENTRIES-1];
  reg [`THB_MTYPE_W-1:0] mtype_reg[0:ENTRIES-1];
  reg [2*MASK_W-1:0] byte_mask_reg[0:ENTRIES-1];
  reg [WAVES-1:0] waves_reg[0:ENTRIES-1];

  wire [INDEX_W-1:0] target = write_alloc ? free_index : write_index;
  wire [    2*MASK_W-1:0] write_mask_line = write_chunk ? {write_mask, {MASK_W{1'b0}}} :
      {{MASK_W{1'b0}}, write_mask};
  wire [2*MASK_W-1:0] mask_before = write_alloc ? {2 * MASK_W{1'b0}} : byte_mask_reg[write_index];
  wire [WAVES-1:0] waves_before = write_alloc ? {WAVES{1'b0}} : waves_reg[write_index];
  wire [ENTRIES-1:0] open_vec = valid_reg & ~queued_reg;
  wire [ENTRIES-1:0] write_onehot = {ENTRIES{write_en}} &
      ({{(ENTRIES - 1) {1'b0}}, 1'b1} << target);
  wire [     ENTRIES-1:0] alloc_onehot = {ENTRIES{write_en && write_alloc}} &
      ({{(ENTRIES - 1) {1'b0}}, 1'b1} << free_index);
  wire [ENTRIES-1:0] ack_onehot = {ENTRIES{ack_en}} & ({{(ENTRIES - 1) {1'b0}}, 1'b1} << ack_index);
  wire [     ENTRIES-1:0] push_onehot = {ENTRIES{push_en}} & ({{(ENTRIES - 1) {1'b0}}, 1'b1} << push_index);
  wire [     ENTRIES-1:0] aux_onehot = {ENTRIES{aux_take}} & ({{(ENTRIES - 1) {1'b0}}, 1'b1} << aux_index);

  assign valid_vec  = valid_reg;
  assign queued_vec = queued_reg;
  assign epoch_vec  = epoch_reg;
  assign send_line  = line_reg[send_index];
  assign send_mtype = mtype_reg[send_index];
  assign ack_epoch  = epoch_reg[ack_index];
  assign ack_waves  = waves_reg[ack_index];

  // The full and new-wavefront flags are found for every entry and picked by
  // the one-hot open entry. That keeps the index encoder and the 128-bit mask
  // select off the path to the send queue.
  wire [ENTRIES-1:0] full_if_written;
  wire [ENTRIES-1:0] wave_seen;

  assign write_full = |(write_select & full_if_written);
  assign write_wave_new = !(|(write_select & wave_seen));

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : gen_cam
      assign cam_match[g] = valid_reg[g] && (line_reg[g] == cam_line);
      assign same_type_vec[g] = (mtype_reg[g] == write_mtype);
      assign full_if_written[g] = &(byte_mask_reg[g] | write_mask_line);
      assign wave_seen[g] = waves_reg[g][write_wave];
    end
  endgenerate

  thb_prio_enc #(
      .N      (ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_free_enc (
      .in   (~valid_reg),
      .index(free_index),
      .found(free_found)
  );

  // Oldest open entry, from the age matrix
  wire [ENTRIES-1:0] oldest_vec;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : gen_oldest
      assign oldest_vec[g] = open_vec[g] && !(|(older_reg[g] & open_vec));
    end
  endgenerate

  thb_prio_enc #(
      .N      (ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_oldest_enc (
      .in   (oldest_vec),
      .index(oldest_index),
      .found(oldest_found)
  );

  // ===========================================================================
  // Sends that need no request: release flip and idle time
  // ===========================================================================

  wire [ENTRIES-1:0] touch_onehot = write_onehot | push_onehot;
  wire [ENTRIES-1:0] forced_vec = open_vec & (epoch_reg ^ {ENTRIES{cur_epoch}}) & ~touch_onehot;
  wire [ENTRIES-1:0] idle_vec;
  wire [INDEX_W-1:0] forced_index;
  wire forced_found;
  wire [INDEX_W-1:0] idle_index;
  wire idle_found;

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : gen_idle
      assign idle_vec[g] = open_vec[g] && !touch_onehot[g] && (idle_reg[g] >= cfg_wcb_idle);
    end
  endgenerate

  thb_prio_enc #(
      .N      (ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_forced_enc (
      .in   (forced_vec),
      .index(forced_index),
      .found(forced_found)
  );

  thb_prio_enc #(
      .N      (ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_idle_enc (
      .in   (idle_vec),
      .index(idle_index),
      .found(idle_found)
  );

  assign aux_valid = forced_found || idle_found;
  assign aux_index = forced_found ? forced_index : idle_index;

  // ===========================================================================
  // Update
  // ===========================================================================

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {ENTRIES{1'b0}};
      queued_reg <= {ENTRIES{1'b0}};
    end else begin
      valid_reg  <= (valid_reg & ~ack_onehot) | alloc_onehot;
      queued_reg <= ((queued_reg | push_onehot | aux_onehot) & ~alloc_onehot) & ~ack_onehot;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (alloc_onehot[i]) begin
        older_reg[i] <= valid_reg & ~ack_onehot;
      end else begin
        older_reg[i] <= older_reg[i] & ~alloc_onehot;
      end
      if (write_onehot[i]) begin
        idle_reg[i] <= {IDLE_W{1'b0}};
      end else if (idle_reg[i] != {IDLE_W{1'b1}}) begin
        idle_reg[i] <= idle_reg[i] + 1'b1;
      end

      if (write_onehot[i]) begin
        if (write_alloc) begin
          line_reg[i]  <= write_line;
          mtype_reg[i] <= write_mtype;
          epoch_reg[i] <= cur_epoch;
        end
        byte_mask_reg[i] <= mask_before | write_mask_line;
        waves_reg[i] <= waves_before | ({{(WAVES - 1) {1'b0}}, 1'b1} << write_wave);
      end
    end
  end

  // ===========================================================================
  // Data RAM, one chunk a row, merged by read-modify-write
  // ===========================================================================

  // A store reads its chunk in D and writes the merged chunk one cycle later.
  // The masks above are updated in D, so every decision still sees the store
  // at once. The RAM write lands at least two cycles before a write-data beat
  // of the entry can be read, because a send passes the send queue and the
  // write-data order FIFO first.
  //
  // Each 64-bit granule of a row carries a poison bit and SECDED over both.
  // The merge corrects the old chunk before it merges and encodes again. A
  // granule that cannot be corrected stays poisoned unless the store writes
  // all its bytes. Errors count only in granules that hold bytes of the
  // entry, because the other granules of a row are left from earlier entries.
  localparam ROW_W = INDEX_W + 1;
  localparam GRANULES = `THB_TB_GRANULES;
  localparam CODE_W = `THB_TB_W;
  localparam EVT_W = `THB_EVT_W;

  reg merge_valid_reg;
  reg merge_read_reg;
  reg [ROW_W-1:0] merge_row_reg;
  reg [MASK_W-1:0] merge_mask_reg;
  reg [BEAT_W-1:0] merge_data_reg;
  reg [GRANULES-1:0] merge_have_reg;
  reg bypass_valid_reg;
  reg [BEAT_W-1:0] bypass_data_reg;
  reg [GRANULES-1:0] bypass_poison_reg;
  reg [BEAT_W-1:0] merged;
  reg [GRANULES-1:0] merged_poison;
  integer b;

  wire [ROW_W-1:0] merge_read_row = {write_index, write_chunk};
  wire [ROW_W-1:0] beat_row = {beat_index, beat_half};
  wire ram_rd_en = merge_read || beat_read;
  wire [ROW_W-1:0] ram_rd_row = merge_read ? merge_read_row : beat_row;
  wire [CODE_W-1:0] ram_rd_code;
  wire [CODE_W-1:0] ram_wr_code;
  wire [BEAT_W-1:0] ram_rd_data;
  wire [GRANULES-1:0] ram_rd_poison;
  wire [GRANULES-1:0] ram_rd_single;
  wire [GRANULES-1:0] ram_rd_double;
  wire    [  MASK_W-1:0] chunk_before = write_chunk ? mask_before[2*MASK_W-1:MASK_W] :
      mask_before[MASK_W-1:0];
  wire    [  MASK_W-1:0] beat_mask_now = beat_half ? byte_mask_reg[beat_index][2*MASK_W-1:MASK_W] :
      byte_mask_reg[beat_index][MASK_W-1:0];
  wire [BEAT_W-1:0] old_data = bypass_valid_reg ? bypass_data_reg : ram_rd_data;
  wire    [GRANULES-1:0] old_poison = bypass_valid_reg ? bypass_poison_reg :
      {GRANULES{merge_read_reg}} & (ram_rd_poison | ram_rd_double);
  wire [GRANULES-1:0] chunk_have;
  wire [GRANULES-1:0] beat_have;

  // Merge reads go first, so a store never waits for a send
  assign beat_ready = !merge_read && !evt_hold;
  assign beat_mask  = beat_mask_now;

  genvar k;
  generate
    for (k = 0; k < GRANULES; k = k + 1) begin : gen_have
      assign chunk_have[k] = |chunk_before[8*k+:8];
      assign beat_have[k]  = |beat_mask_now[8*k+:8];
    end
  endgenerate

  always @(*) begin
    for (b = 0; b < MASK_W; b = b + 1) begin
      merged[8*b+:8] = merge_mask_reg[b] ? merge_data_reg[8*b+:8] : old_data[8*b+:8];
    end
    for (b = 0; b < GRANULES; b = b + 1) begin
      merged_poison[b] = merge_have_reg[b] && old_poison[b] && !(&merge_mask_reg[8*b+:8]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_valid_reg  <= 1'b0;
      bypass_valid_reg <= 1'b0;
    end else begin
      merge_valid_reg  <= write_en;
      bypass_valid_reg <= merge_read && merge_valid_reg && (merge_read_row == merge_row_reg);
    end
  end

  always @(posedge clk) begin
    if (write_en) begin
      merge_row_reg  <= {target, write_chunk};
      merge_mask_reg <= write_mask;
      merge_data_reg <= write_data;
      merge_read_reg <= merge_read;
      merge_have_reg <= chunk_have;
    end
    if (merge_valid_reg) begin
      bypass_data_reg   <= merged;
      bypass_poison_reg <= merged_poison;
    end
  end

  thb_l1_beat_enc u_merge_enc (
      .data  (merged),
      .poison(merged_poison),
      .code  (ram_wr_code)
  );

  thb_ram_1r1w #(
      .WIDTH (CODE_W),
      .DEPTH (2 * ENTRIES),
      .ADDR_W(ROW_W)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (merge_valid_reg),
      .wr_addr(merge_row_reg),
      .wr_data(ram_wr_code),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_row),
      .rd_data(ram_rd_code)
  );

  thb_l1_beat_dec u_read_dec (
      .code      (ram_rd_code),
      .data      (ram_rd_data),
      .poison    (ram_rd_poison),
      .err_single(ram_rd_single),
      .err_double(ram_rd_double)
  );

  // ===========================================================================
  // Write-data beats
  // ===========================================================================

  reg                beat_check_reg;
  reg [GRANULES-1:0] beat_have_reg;
  reg [  LINE_W-1:0] beat_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_check_reg <= 1'b0;
    end else begin
      beat_check_reg <= beat_read && !merge_read;
    end
  end

  always @(posedge clk) begin
    if (beat_read) begin
      beat_have_reg <= beat_have;
      beat_line_reg <= line_reg[beat_index];
    end
  end

  assign beat_data   = ram_rd_data;
  assign beat_poison = beat_have_reg & (ram_rd_poison | ram_rd_double);

  // ===========================================================================
  // Error records
  // ===========================================================================

  // One RAM read a cycle, so at most one record a cycle. The record leaves a
  // cycle after the read data, and the L1 holds stores and beat reads while
  // its record queue is short of room.
  wire merge_checked = merge_valid_reg && merge_read_reg && !bypass_valid_reg;
  wire [GRANULES-1:0] check_have = merge_checked ? merge_have_reg :
      beat_check_reg ? beat_have_reg : {GRANULES{1'b0}};
  wire found_single = |(check_have & ram_rd_single);
  wire found_double = |(check_have & ram_rd_double);
  wire [LINE_W-1:0] found_line = merge_checked ? line_reg[merge_row_reg[ROW_W-1:1]] : beat_line_reg;
  reg [EVT_W-1:0] found_record;

  always @(*) begin
    found_record = {EVT_W{1'b0}};
    found_record[`THB_EVT_SEV] = found_double;
    found_record[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = `THB_EVT_TRANSIT;
    found_record[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] = {found_line, 7'd0};
    found_record[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = `THB_TRAM_L1_WCB_DATA;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
    end else begin
      evt_valid <= found_single || found_double;
    end
  end

  always @(posedge clk) begin
    evt_data <= found_record;
  end

endmodule
