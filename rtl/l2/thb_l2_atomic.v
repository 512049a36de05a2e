// =============================================================================
// thb_l2_atomic.v
// L2 atomic unit with its line hazard table
// =============================================================================

`include "thb_defs.vh"

module thb_l2_atomic #(
    parameter ENTRIES = 16,
    parameter ENTRY_W = 4,
    parameter TAG_W   = 16,
    parameter PLACE_W = 14
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // Data-array access of the slice, checked against the table
    input  wire                                      s_access_valid,
    output wire                                      s_access_ready,
    input  wire [`THB_ADDR_W-`THB_ADDR_LINE_LSB-1:0] s_access_line,
    input  wire                                      s_access_atomic,
    input  wire [                 `THB_AMO_OP_W-1:0] s_access_op,
    input  wire                                      s_access_size,
    input  wire [           `THB_ADDR_CHUNK_LSB-1:0] s_access_offset,
    input  wire [               `THB_AMO_DATA_W-1:0] s_access_operand,
    input  wire [               `THB_AMO_DATA_W-1:0] s_access_compare,
    input  wire                                      s_access_error,
    input  wire                                      s_access_through,
    input  wire [                         TAG_W-1:0] s_access_tag,
    input  wire [                       PLACE_W-1:0] s_access_place,
    output wire [                       ENTRY_W-1:0] m_access_entry,
    // Old word from the data array
    input  wire                                      s_old_valid,
    input  wire [                       ENTRY_W-1:0] s_old_entry,
    input  wire [               `THB_AMO_DATA_W-1:0] s_old_word,
    input  wire                                      s_old_double,
    // Old value to the response port
    output wire                                      m_result_valid,
    output wire [                         TAG_W-1:0] m_result_tag,
    output wire [                   `THB_BEAT_W-1:0] m_result_data,
    output wire                                      m_result_err,
    // New word to the data array
    output wire                                      m_write_valid,
    input  wire                                      m_write_ready,
    output wire [                       PLACE_W-1:0] m_write_place,
    output wire [`THB_ADDR_W-`THB_ADDR_LINE_LSB-1:0] m_write_line,
    output wire [                   `THB_BEAT_W-1:0] m_write_data,
    output wire [                   `THB_MASK_W-1:0] m_write_mask,
    output wire                                      m_write_through,
    output wire                                      busy
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam LINE_W = `THB_ADDR_W - `THB_ADDR_LINE_LSB;
  localparam OP_W = `THB_AMO_OP_W;
  localparam OFFSET_W = `THB_ADDR_CHUNK_LSB;
  localparam DATA_W = `THB_AMO_DATA_W;
  localparam HALF_W = DATA_W / 2;
  localparam WORDS = `THB_POISON_W;
  localparam WORD_BYTES = DATA_W / 8;
  localparam COUNT_W = $clog2(ENTRIES + 1);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Table
  reg  [   ENTRIES-1:0] entry_valid_reg;
  reg  [   ENTRIES-1:0] entry_valid_next;
  reg  [    LINE_W-1:0] line_reg          [0:ENTRIES-1];
  reg  [      OP_W-1:0] op_reg            [0:ENTRIES-1];
  reg                   size_reg          [0:ENTRIES-1];
  reg  [  OFFSET_W-1:0] offset_reg        [0:ENTRIES-1];
  reg  [    DATA_W-1:0] operand_reg       [0:ENTRIES-1];
  reg  [    DATA_W-1:0] compare_reg       [0:ENTRIES-1];
  reg                   error_reg         [0:ENTRIES-1];
  reg                   through_reg       [0:ENTRIES-1];
  reg  [     TAG_W-1:0] tag_reg           [0:ENTRIES-1];
  reg  [   PLACE_W-1:0] place_reg         [0:ENTRIES-1];
  reg  [    DATA_W-1:0] new_word_reg      [0:ENTRIES-1];

  wire [   ENTRIES-1:0] line_match;
  wire                  line_busy;
  wire [   ENTRY_W-1:0] free_entry;
  wire                  free_found;
  wire                  access_fire;
  wire                  allocate;
  wire [    DATA_W-1:0] operand_aligned;

  // Input stage
  reg                   in_valid_reg;
  reg  [   ENTRY_W-1:0] in_entry_reg;
  reg  [    DATA_W-1:0] in_word_reg;
  reg                   in_double_reg;
  wire                  in_upper;
  wire [    DATA_W-1:0] in_old;

  // ALU result
  wire                  alu_valid;
  wire [   ENTRY_W-1:0] result_entry;
  wire                  alu_size;
  wire                  alu_fail;
  wire                  alu_write;
  wire [    DATA_W-1:0] alu_old;
  wire [    DATA_W-1:0] alu_new;
  wire [WORD_BYTES-1:0] result_lanes;
  wire [    DATA_W-1:0] result_word;
  wire [    DATA_W-1:0] result_masked;
  wire [  OFFSET_W-1:0] result_offset;

  // Write queue
  wire                  write_push;
  wire                  write_queue_ready;
  wire [   ENTRY_W-1:0] write_entry;
  wire                  write_fire;
  wire [   COUNT_W-1:0] write_count;
  wire [  OFFSET_W-1:0] write_offset;
  wire [WORD_BYTES-1:0] write_lanes;

  // ===========================================================================
  // Hazard check and allocation
  // ===========================================================================

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : gen_match
      assign line_match[entry] = entry_valid_reg[entry] && (line_reg[entry] == s_access_line);
    end
  endgenerate

  assign line_busy = |line_match;

  // The next free entry is picked a cycle ahead and kept until it is used,
  // so the entry offered with a waiting atomic stays stable
  wire [ENTRY_W-1:0] pick_entry;
  wire               pick_found;
  reg  [ENTRY_W-1:0] free_entry_reg;
  reg                free_found_reg;

  thb_prio_enc #(
      .N      (ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_free (
      .in   (~entry_valid_next),
      .index(pick_entry),
      .found(pick_found)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      free_entry_reg <= {ENTRY_W{1'b0}};
      free_found_reg <= 1'b1;
    end else if (allocate || !free_found_reg) begin
      free_entry_reg <= pick_entry;
      free_found_reg <= pick_found;
    end
  end

  assign free_entry = free_entry_reg;
  assign free_found = free_found_reg;
  assign s_access_ready = !line_busy && (!s_access_atomic || free_found);
  assign m_access_entry = free_entry;
  assign access_fire = s_access_valid && s_access_ready;
  assign allocate = access_fire && s_access_atomic;

  // A 32-bit operand in the upper lanes is stored at bit 0 for the ALU
  assign operand_aligned = (!s_access_size && s_access_offset[2]) ?
      {{HALF_W{1'b0}}, s_access_operand[DATA_W-1:HALF_W]} : s_access_operand;

  always @(posedge clk) begin
    if (allocate) begin
      line_reg[free_entry]    <= s_access_line;
      op_reg[free_entry]      <= s_access_op;
      size_reg[free_entry]    <= s_access_size;
      offset_reg[free_entry]  <= s_access_offset;
      operand_reg[free_entry] <= operand_aligned;
      compare_reg[free_entry] <= s_access_compare;
      error_reg[free_entry]   <= s_access_error;
      through_reg[free_entry] <= s_access_through;
      tag_reg[free_entry]     <= s_access_tag;
      place_reg[free_entry]   <= s_access_place;
    end
    if (alu_valid && alu_write) begin
      new_word_reg[result_entry] <= alu_new;
    end
  end

  // ===========================================================================
  // Entry valid bits
  // ===========================================================================

  // An entry stays busy until its write is accepted by the array, because the
  // array keeps the order of commands to one bank and a younger read of the
  // line can only be queued behind it from then on.
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : gen_valid
      localparam [ENTRY_W-1:0] INDEX = entry;
      wire set_entry;
      wire clear_result;
      wire clear_write;

      assign set_entry = allocate && (free_entry == INDEX);
      assign clear_result = alu_valid && !alu_write && (result_entry == INDEX);
      assign clear_write = write_fire && (write_entry == INDEX);

      always @(*) begin
        entry_valid_next[entry] = (entry_valid_reg[entry] || set_entry) &&
            !clear_result && !clear_write;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {ENTRIES{1'b0}};
    end else begin
      entry_valid_reg <= entry_valid_next;
    end
  end

  // ===========================================================================
  // Input stage
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_old_valid;
    end
  end

  always @(posedge clk) begin
    in_entry_reg  <= s_old_entry;
    in_word_reg   <= s_old_word;
    in_double_reg <= s_old_double;
  end

  assign in_upper = !size_reg[in_entry_reg] && offset_reg[in_entry_reg][2];
  assign in_old   = in_upper ? {{HALF_W{1'b0}}, in_word_reg[DATA_W-1:HALF_W]} : in_word_reg;

  // ===========================================================================
  // ALU
  // ===========================================================================

  thb_l2_atomic_alu #(
      .ENTRY_W(ENTRY_W)
  ) u_alu (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (in_valid_reg),
      .s_entry  (in_entry_reg),
      .s_op     (op_reg[in_entry_reg]),
      .s_size   (size_reg[in_entry_reg]),
      .s_fail   (in_double_reg || error_reg[in_entry_reg]),
      .s_old    (in_old),
      .s_operand(operand_reg[in_entry_reg]),
      .s_compare(compare_reg[in_entry_reg]),
      .m_valid  (alu_valid),
      .m_entry  (result_entry),
      .m_size   (alu_size),
      .m_fail   (alu_fail),
      .m_write  (alu_write),
      .m_old    (alu_old),
      .m_new    (alu_new)
  );

  // ===========================================================================
  // Result beat
  // ===========================================================================

  assign result_offset = offset_reg[result_entry];
  assign result_lanes  = alu_size ? {WORD_BYTES{1'b1}} : (result_offset[2] ? 8'hF0 : 8'h0F);
  assign result_word   = alu_size ? alu_old : {alu_old[HALF_W-1:0], alu_old[HALF_W-1:0]};

  genvar lane;
  generate
    for (lane = 0; lane < WORD_BYTES; lane = lane + 1) begin : gen_result_lane
      assign result_masked[8*lane+:8] = result_lanes[lane] ? result_word[8*lane+:8] : 8'h00;
    end
  endgenerate

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_result_word
      localparam [2:0] WORD_INDEX = word;
      assign m_result_data[DATA_W*word+:DATA_W] =
          (!alu_fail && (result_offset[OFFSET_W-1:3] == WORD_INDEX)) ? result_masked : {DATA_W{1'b0}};
    end
  endgenerate

  assign m_result_valid = alu_valid;
  assign m_result_tag = tag_reg[result_entry];
  assign m_result_err = alu_fail;

  // ===========================================================================
  // Write queue
  // ===========================================================================

  assign write_push = alu_valid && alu_write;

  thb_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_write_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(write_push),
      .s_ready(write_queue_ready),
      .s_data (result_entry),
      .m_valid(m_write_valid),
      .m_ready(m_write_ready),
      .m_data (write_entry),
      .count  (write_count)
  );

  assign write_fire = m_write_valid && m_write_ready;
  assign write_offset = offset_reg[write_entry];
  assign write_lanes = size_reg[write_entry] ? {WORD_BYTES{1'b1}} :
      (write_offset[2] ? 8'hF0 : 8'h0F);

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_write_word
      localparam [2:0] WORD_INDEX = word;
      assign m_write_mask[WORD_BYTES*word+:WORD_BYTES] =
          (write_offset[OFFSET_W-1:3] == WORD_INDEX) ? write_lanes : {WORD_BYTES{1'b0}};
    end
  endgenerate

  assign m_write_data = {WORDS{new_word_reg[write_entry]}};
  assign m_write_place = place_reg[write_entry];
  assign m_write_line = line_reg[write_entry];
  assign m_write_through = through_reg[write_entry];

  assign busy = |entry_valid_reg;

  // The queue room is watched by the bound checker
  wire unused_ok;
  assign unused_ok = &{1'b0, write_queue_ready, write_count, result_offset[1:0], write_offset[1:0]};

endmodule
