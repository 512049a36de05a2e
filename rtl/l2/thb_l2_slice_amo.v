// =============================================================================
// thb_l2_slice_amo.v
// Atomic paths of the L2 slice
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_slice_amo #(
    parameter DEST_W   = `THB_L2_DEST_W,
    parameter TRACKERS = `THB_L2_TRACKERS
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Admission
    input  wire                       adm_valid,
    input  wire                       adm_two,
    input  wire [ `THB_L2_WAIT_W-1:0] adm_entry0,
    input  wire [ `THB_L2_WAIT_W-1:0] adm_entry1,
    input  wire [    `THB_XREQ_W-1:0] adm_req,
    // Landing of write beats
    input  wire                       land_valid,
    input  wire [ `THB_L2_WAIT_W-1:0] land_entry,
    input  wire [    `THB_BEAT_W-1:0] land_data,
    // Data engine commands
    input  wire                       s_cmd_valid,
    output wire                       s_cmd_ready,
    input  wire                       s_cmd_write,
    input  wire [  `THB_L2_SET_W-1:0] s_cmd_set,
    input  wire [  `THB_L2_WAY_W-1:0] s_cmd_way,
    input  wire                       s_cmd_half,
    input  wire [    `THB_MASK_W-1:0] s_cmd_mask,
    input  wire [    `THB_BEAT_W-1:0] s_cmd_data,
    input  wire [         DEST_W-1:0] s_cmd_dest,
    input  wire                       s_cmd_pair,
    // Data array commands
    output wire                       m_cmd_valid,
    input  wire                       m_cmd_ready,
    output wire                       m_cmd_write,
    output wire [  `THB_L2_SET_W-1:0] m_cmd_set,
    output wire [  `THB_L2_WAY_W-1:0] m_cmd_way,
    output wire                       m_cmd_half,
    output wire [    `THB_MASK_W-1:0] m_cmd_mask,
    output wire [    `THB_BEAT_W-1:0] m_cmd_data,
    output wire [         DEST_W-1:0] m_cmd_dest,
    output wire                       m_cmd_pair,
    // Data array read beats
    input  wire                       rd_valid,
    input  wire [    `THB_BEAT_W-1:0] rd_data,
    input  wire [         DEST_W-1:0] rd_dest,
    input  wire [  `THB_POISON_W-1:0] rd_word_double,
    // Tracker allocations of the decide stage
    input  wire                       cmd_alloc,
    input  wire                       cmd_reuse,
    input  wire [  `THB_L2_TRK_W-1:0] free_trk,
    input  wire [  `THB_L2_TRK_W-1:0] cmd_trk,
    input  wire [      `THB_TA_W-1:0] cmd_alloc_info,
    input  wire                       cmd_epoch,
    input  wire                       epoch,
    // Cached trackers whose fill an atomic in memory has overtaken
    input  wire                       cmd_stale,
    input  wire [  `THB_L2_TRK_W-1:0] cmd_trk2,
    input  wire [  `THB_L2_TRK_W-1:0] d_trk,
    output wire                       d_trk_stale,
    // Tracker memory reads
    input  wire                       s_trd_valid,
    output wire                       s_trd_ready,
    input  wire [    `THB_ADDR_W-1:0] s_trd_addr,
    input  wire [                3:0] s_trd_sectors,
    input  wire [                7:0] s_trd_tag,
    output wire                       m_trd_valid,
    input  wire                       m_trd_ready,
    output wire [    `THB_ADDR_W-1:0] m_trd_addr,
    output wire [                3:0] m_trd_sectors,
    output wire [                7:0] m_trd_tag,
    // AXI5 atomics at the memory interface
    output wire                       m_amo_valid,
    input  wire                       m_amo_ready,
    output wire [    `THB_ADDR_W-1:0] m_amo_addr,
    output wire [  `THB_AMO_OP_W-1:0] m_amo_op,
    output wire                       m_amo_size,
    output wire [`THB_AMO_DATA_W-1:0] m_amo_operand,
    output wire [`THB_AMO_DATA_W-1:0] m_amo_compare,
    output wire [                7:0] m_amo_tag,
    input  wire                       s_amo_valid,
    output wire                       s_amo_ready,
    input  wire [                7:0] s_amo_tag,
    input  wire [    `THB_BEAT_W-1:0] s_amo_data,
    input  wire                       s_amo_err,
    // Tracker fill beats
    input  wire                       s_fill_valid,
    output wire                       s_fill_ready,
    input  wire [    `THB_BEAT_W-1:0] s_fill_data,
    input  wire [                1:0] s_fill_chunk,
    input  wire [                1:0] s_fill_sector_valid,
    input  wire [                7:0] s_fill_tag,
    input  wire                       s_fill_last,
    input  wire                       s_fill_err,
    input  wire [  `THB_POISON_W-1:0] s_fill_poison,
    output wire                       m_fill_valid,
    input  wire                       m_fill_ready,
    output wire [    `THB_BEAT_W-1:0] m_fill_data,
    output wire [                1:0] m_fill_chunk,
    output wire [                1:0] m_fill_sector_valid,
    output wire [                7:0] m_fill_tag,
    output wire                       m_fill_last,
    output wire                       m_fill_err,
    output wire [  `THB_POISON_W-1:0] m_fill_poison,
    // Response beats
    input  wire                       s_na_valid,
    output wire                       s_na_ready,
    input  wire [ `THB_L2_WAIT_W-1:0] s_na_entry,
    input  wire [                1:0] s_na_chunk,
    input  wire [    `THB_BEAT_W-1:0] s_na_data,
    input  wire                       s_na_err,
    output wire                       m_na_valid,
    input  wire                       m_na_ready,
    output wire [ `THB_L2_WAIT_W-1:0] m_na_entry,
    output wire [                1:0] m_na_chunk,
    output wire [    `THB_BEAT_W-1:0] m_na_data,
    output wire                       m_na_err,
    // No atomic of the earlier barrier epoch is between its tracker and the
    // memory interface
    output wire                       mem_idle,
    output wire [       TRACKERS-1:0] rd_block,
    output wire                       busy
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam WAITS = `THB_L2_WAITS;
  localparam WAIT_W = `THB_L2_WAIT_W;
  localparam TRKS = `THB_L2_TRACKERS;
  localparam TRK_W = `THB_L2_TRK_W;
  localparam DATA_W = `THB_AMO_DATA_W;
  localparam HALF_W = DATA_W / 2;
  localparam OP_W = `THB_AMO_OP_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam LINE_W = `THB_ADDR_W - `THB_ADDR_LINE_LSB;
  localparam OFFSET_W = 8;
  localparam ENTRY_W = 4;
  localparam TAG_W = 5 + WAIT_W;
  localparam PLACE_W = `THB_L2_SET_W + `THB_L2_WAY_W + 1;
  localparam RESULT_DEPTH = 16;
  localparam CREDIT_W = 5;
  localparam PENDING_W = TRK_W + 1;

  // ===========================================================================
  // Request fields per wait entry
  // ===========================================================================

  reg  [   WAITS-1:0] atomic_reg;
  reg  [    OP_W-1:0] op_reg      [0:WAITS-1];
  reg                 size_reg    [0:WAITS-1];
  reg  [OFFSET_W-1:0] offset_reg  [0:WAITS-1];
  reg  [  DATA_W-1:0] compare_reg [0:WAITS-1];
  reg  [  DATA_W-1:0] operand_reg [0:WAITS-1];
  wire                adm_atomic;
  wire [OFFSET_W-1:0] land_offset;

  assign adm_atomic  = (adm_req[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] == `THB_XOP_ATOMIC);
  assign land_offset = offset_reg[land_entry];

  always @(posedge clk) begin
    if (!rst_n) begin
      atomic_reg <= {WAITS{1'b0}};
    end else if (adm_valid) begin
      atomic_reg[adm_entry0] <= adm_atomic;
      if (adm_two) begin
        atomic_reg[adm_entry1] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (adm_valid && adm_atomic) begin
      op_reg[adm_entry0]      <= adm_req[`THB_XREQ_AMO_OP_MSB:`THB_XREQ_AMO_OP_LSB];
      size_reg[adm_entry0]    <= adm_req[`THB_XREQ_AMO_SIZE];
      offset_reg[adm_entry0]  <= adm_req[`THB_XREQ_ADDR_LSB+:OFFSET_W];
      compare_reg[adm_entry0] <= adm_req[`THB_XREQ_AMO_CMP_MSB:`THB_XREQ_AMO_CMP_LSB];
    end
    // The beat of an atomic lands after its admission
    if (land_valid) begin
      operand_reg[land_entry] <= land_data[land_offset[5:3]*DATA_W+:DATA_W];
    end
  end

  // ===========================================================================
  // Command stage
  // ===========================================================================

  // Engine commands wait here with their atomic fields, so the hazard check
  // and the 64-to-1 field read fall in different cycles and the engine's
  // ready comes from a register.
  localparam STAGE_DEPTH = 2;
  localparam STAGE_W = 1 + `THB_L2_SET_W + `THB_L2_WAY_W + 1 + `THB_MASK_W + BEAT_W + DEST_W + 1 +
      OP_W + 1 + OFFSET_W + DATA_W + DATA_W;

  wire [       WAIT_W-1:0] stage_in_wait;
  wire                     stage_valid;
  wire                     stage_pop;
  wire [      STAGE_W-1:0] stage_head;
  wire                     stage_write;
  wire [`THB_L2_SET_W-1:0] stage_set;
  wire [`THB_L2_WAY_W-1:0] stage_way;
  wire                     stage_half;
  wire [  `THB_MASK_W-1:0] stage_mask;
  wire [       BEAT_W-1:0] stage_data;
  wire [       DEST_W-1:0] stage_dest;
  wire                     stage_pair;
  wire [         OP_W-1:0] stage_op;
  wire                     stage_size;
  wire [     OFFSET_W-1:0] stage_offset;
  wire [       DATA_W-1:0] stage_operand;
  wire [       DATA_W-1:0] stage_compare;

  assign stage_in_wait = s_cmd_dest[`THB_DEST_ENTRY_MSB:`THB_DEST_ENTRY_LSB];

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(STAGE_W),
      .DEPTH(STAGE_DEPTH)
  ) u_cmd_stage (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_cmd_valid),
      .s_ready(s_cmd_ready),
      .s_data({
        s_cmd_write,
        s_cmd_set,
        s_cmd_way,
        s_cmd_half,
        s_cmd_mask,
        s_cmd_data,
        s_cmd_dest,
        s_cmd_pair,
        op_reg[stage_in_wait],
        size_reg[stage_in_wait],
        offset_reg[stage_in_wait],
        operand_reg[stage_in_wait],
        compare_reg[stage_in_wait]
      }),
      .m_valid(stage_valid),
      .m_ready(stage_pop),
      .m_data(stage_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {stage_write, stage_set, stage_way, stage_half, stage_mask, stage_data, stage_dest,
          stage_pair, stage_op, stage_size, stage_offset, stage_operand, stage_compare} =
      stage_head;

  // ===========================================================================
  // Array command gate and the atomic unit
  // ===========================================================================

  wire                   acc_atomic;
  wire [     WAIT_W-1:0] acc_wait;
  wire                   acc_ready;
  wire                   acc_valid;
  wire [    ENTRY_W-1:0] acc_entry;
  wire                   credit_ok;
  wire                   write_valid;
  wire                   write_turn;
  wire                   write_ready;
  wire [    PLACE_W-1:0] write_place;
  wire [     BEAT_W-1:0] write_data;
  wire [`THB_MASK_W-1:0] write_mask;
  wire                   gate_open;
  wire                   cmd_take;
  wire                   stage_offered;
  reg                    pair_open_reg;
  reg                    stage_held_reg;
  wire [   CREDIT_W-1:0] credit_reg;
  reg  [     DEST_W-1:0] amo_dest;

  assign acc_atomic = stage_dest[`THB_DEST_ATOMIC] && !stage_dest[`THB_DEST_EVICT] && !stage_write;
  assign acc_wait = stage_dest[`THB_DEST_ENTRY_MSB:`THB_DEST_ENTRY_LSB];
  assign credit_ok = (credit_reg != {CREDIT_W{1'b0}});

  // The unit's write goes first, except between the halves of an eviction
  // pair, which the data array needs back to back. It also waits while an
  // engine command offered last cycle is still on the port, so the port
  // keeps a valid-ready handshake.
  assign write_turn = write_valid && !pair_open_reg && !stage_held_reg;
  assign write_ready = write_turn && m_cmd_ready;
  assign gate_open = !write_turn && acc_ready && (!acc_atomic || credit_ok);
  assign acc_valid = stage_valid && m_cmd_ready && !write_turn && (!acc_atomic || credit_ok);
  assign stage_offered = stage_valid && gate_open;
  assign stage_pop = stage_offered && m_cmd_ready;
  assign cmd_take = stage_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_open_reg  <= 1'b0;
      stage_held_reg <= 1'b0;
    end else begin
      if (cmd_take) begin
        pair_open_reg <= stage_pair;
      end
      stage_held_reg <= stage_offered && !m_cmd_ready;
    end
  end

  always @(*) begin
    amo_dest = {DEST_W{1'b0}};
    amo_dest[`THB_DEST_ATOMIC] = 1'b1;
    amo_dest[`THB_DEST_AWORD_MSB:`THB_DEST_AWORD_LSB] = stage_offset[5:3];
    amo_dest[`THB_DEST_AENTRY_MSB:`THB_DEST_AENTRY_LSB] = acc_entry;
    amo_dest[`THB_DEST_NODATA] = stage_dest[`THB_DEST_NODATA];
  end

  assign m_cmd_valid = write_turn || stage_offered;
  assign m_cmd_write = write_turn || stage_write;
  assign m_cmd_set   = write_turn ? write_place[PLACE_W-1:`THB_L2_WAY_W+1] : stage_set;
  assign m_cmd_way   = write_turn ? write_place[`THB_L2_WAY_W:1] : stage_way;
  assign m_cmd_half  = write_turn ? write_place[0] : stage_half;
  assign m_cmd_mask  = write_turn ? write_mask : stage_mask;
  assign m_cmd_data  = write_turn ? write_data : stage_data;
  assign m_cmd_dest  = write_turn ? {DEST_W{1'b0}} : (acc_atomic ? amo_dest : stage_dest);
  assign m_cmd_pair  = !write_turn && stage_pair;

  // Old words of atomics
  wire       old_valid;
  wire [2:0] old_word;

  assign old_valid = rd_valid && rd_dest[`THB_DEST_ATOMIC] && !rd_dest[`THB_DEST_EVICT];
  assign old_word  = rd_dest[`THB_DEST_AWORD_MSB:`THB_DEST_AWORD_LSB];

  wire              result_valid;
  wire [ TAG_W-1:0] result_tag;
  wire [BEAT_W-1:0] result_data;
  wire              result_err;
  wire [LINE_W-1:0] write_line;
  wire              write_through;
  wire              unit_busy;

  // Every line sits in one place while it is cached, so the place stands for
  // the line in the hazard table
  thb_l2_atomic #(
      .TAG_W  (TAG_W),
      .PLACE_W(PLACE_W)
  ) u_atomic (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_access_valid  (acc_valid),
      .s_access_ready  (acc_ready),
      .s_access_line   ({{(LINE_W - PLACE_W + 1) {1'b0}}, stage_set, stage_way}),
      .s_access_atomic (acc_atomic),
      .s_access_op     (stage_op),
      .s_access_size   (stage_size),
      .s_access_offset (stage_offset[5:0]),
      .s_access_operand(stage_operand),
      .s_access_compare(stage_compare),
      .s_access_error  (stage_dest[`THB_DEST_ERR]),
      .s_access_through(1'b0),
      .s_access_tag    ({stage_offset[7:3], acc_wait}),
      .s_access_place  ({stage_set, stage_way, stage_half}),
      .m_access_entry  (acc_entry),
      .s_old_valid     (old_valid),
      .s_old_entry     (rd_dest[`THB_DEST_AENTRY_MSB:`THB_DEST_AENTRY_LSB]),
      .s_old_word      (rd_data[old_word*DATA_W+:DATA_W]),
      .s_old_double    (rd_word_double[old_word]),
      .m_result_valid  (result_valid),
      .m_result_tag    (result_tag),
      .m_result_data   (result_data),
      .m_result_err    (result_err),
      .m_write_valid   (write_valid),
      .m_write_ready   (write_ready),
      .m_write_place   (write_place),
      .m_write_line    (write_line),
      .m_write_data    (write_data),
      .m_write_mask    (write_mask),
      .m_write_through (write_through),
      .busy            (unit_busy)
  );

  // ===========================================================================
  // Result queue
  // ===========================================================================

  wire result_head_valid;
  wire unused_result_ready;

  thb_l2_slice_amo_result #(
      .RESULT_DEPTH(RESULT_DEPTH),
      .CREDIT_W    (CREDIT_W)
  ) u_result (
      .clk                (clk),
      .rst_n              (rst_n),
      .result_valid       (result_valid),
      .result_tag         (result_tag),
      .result_data        (result_data),
      .result_err         (result_err),
      .unused_result_ready(unused_result_ready),
      .result_head_valid  (result_head_valid),
      .cmd_take           (cmd_take),
      .acc_atomic         (acc_atomic),
      .credit_reg         (credit_reg),
      .s_na_valid         (s_na_valid),
      .s_na_ready         (s_na_ready),
      .s_na_entry         (s_na_entry),
      .s_na_chunk         (s_na_chunk),
      .s_na_data          (s_na_data),
      .s_na_err           (s_na_err),
      .m_na_valid         (m_na_valid),
      .m_na_ready         (m_na_ready),
      .m_na_entry         (m_na_entry),
      .m_na_chunk         (m_na_chunk),
      .m_na_data          (m_na_data),
      .m_na_err           (m_na_err)
  );

  // ===========================================================================
  // AXI5 atomics
  // ===========================================================================

  reg  [     TRKS-1:0] trk_amo_reg;
  reg  [   WAIT_W-1:0] trk_entry_reg [0:TRKS-1];
  reg  [     TRKS-1:0] trk_epoch_reg;
  reg  [PENDING_W-1:0] pending0_reg;
  reg  [PENDING_W-1:0] pending1_reg;
  wire [    TRK_W-1:0] info_trk;
  wire [   WAIT_W-1:0] info_entry;
  wire                 info_amo;
  wire                 info_take;

  assign info_take  = cmd_alloc || cmd_reuse;
  assign info_trk   = cmd_alloc ? free_trk : cmd_trk;
  assign info_entry = cmd_alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB];
  assign info_amo   = cmd_alloc_info[`THB_TA_NA] && atomic_reg[info_entry];

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_amo_reg <= {TRKS{1'b0}};
    end else if (info_take) begin
      trk_amo_reg[info_trk] <= info_amo;
    end
  end

  always @(posedge clk) begin
    if (info_take) begin
      trk_entry_reg[info_trk] <= info_entry;
      trk_epoch_reg[info_trk] <= cmd_epoch;
    end
  end

  // A cached tracker that still owned the line when an atomic replayed from a
  // list went to memory fetched the value from before the atomic. Its fill
  // then installs nothing, so the mark is kept until the tracker is reused.
  reg [TRKS-1:0] trk_stale_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_stale_reg <= {TRKS{1'b0}};
    end else begin
      if (cmd_alloc) begin
        trk_stale_reg[free_trk] <= 1'b0;
      end
      if (cmd_stale) begin
        trk_stale_reg[cmd_trk2] <= 1'b1;
      end
    end
  end

  assign d_trk_stale = trk_stale_reg[d_trk];

  // A tracker of an atomic offers its memory read as an atomic instead
  wire              rd_amo;
  wire [WAIT_W-1:0] rd_entry;
  wire              rd_reserved;
  wire              amo_take;
  wire              refuse_take;
  wire              amo_upper;
  reg               refuse_valid_reg;
  reg  [       7:0] refuse_tag_reg;

  assign rd_amo = trk_amo_reg[s_trd_tag[TRK_W-1:0]];
  assign rd_entry = trk_entry_reg[s_trd_tag[TRK_W-1:0]];
  assign rd_reserved = (op_reg[rd_entry] > `THB_AMO_CAS);

  assign m_trd_valid = s_trd_valid && !rd_amo;
  assign m_trd_addr = s_trd_addr;
  assign m_trd_sectors = s_trd_sectors;
  assign m_trd_tag = s_trd_tag;
  assign s_trd_ready = !rd_amo ? m_trd_ready : (rd_reserved ? !refuse_valid_reg : m_amo_ready);

  assign amo_upper = !size_reg[rd_entry] && offset_reg[rd_entry][2];
  assign m_amo_valid = s_trd_valid && rd_amo && !rd_reserved;
  assign m_amo_addr = {s_trd_addr[`THB_ADDR_W-1:OFFSET_W], offset_reg[rd_entry]};
  assign m_amo_op = op_reg[rd_entry];
  assign m_amo_size = size_reg[rd_entry];
  assign m_amo_operand = amo_upper ? {{HALF_W{1'b0}}, operand_reg[rd_entry][DATA_W-1:HALF_W]} :
      operand_reg[rd_entry];
  assign m_amo_compare = compare_reg[rd_entry];
  assign m_amo_tag = s_trd_tag;
  assign amo_take = m_amo_valid && m_amo_ready;

  // A reserved opcode never reaches memory. It fails here, in tracker order.
  assign refuse_take = s_trd_valid && rd_amo && rd_reserved && !refuse_valid_reg;

  // Atomics decided but not yet at the memory interface hold a barrier of a
  // later epoch. Each is counted in its barrier epoch, so the ones decided
  // after the barrier started never hold it.
  wire rd_epoch;
  wire leave;
  wire enter;

  assign rd_epoch = trk_epoch_reg[s_trd_tag[TRK_W-1:0]];
  assign leave = amo_take || refuse_take;
  assign enter = info_take && info_amo;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending0_reg <= {PENDING_W{1'b0}};
      pending1_reg <= {PENDING_W{1'b0}};
    end else begin
      pending0_reg <= pending0_reg + {{(PENDING_W - 1) {1'b0}}, enter && !cmd_epoch} -
          {{(PENDING_W - 1) {1'b0}}, leave && !rd_epoch};
      pending1_reg <= pending1_reg + {{(PENDING_W - 1) {1'b0}}, enter && cmd_epoch} -
          {{(PENDING_W - 1) {1'b0}}, leave && rd_epoch};
    end
  end

  assign mem_idle = epoch ? (pending0_reg == {PENDING_W{1'b0}}) :
      (pending1_reg == {PENDING_W{1'b0}});

  // The trackers offer their reads lowest first, so atomics of the current
  // epoch are held back until the earlier epoch has left. Otherwise steady
  // traffic on low trackers could keep a barrier waiting.
  genvar trk;
  generate
    for (trk = 0; trk < TRKS; trk = trk + 1) begin : gen_rd_block
      assign rd_block[trk] = !mem_idle && trk_amo_reg[trk] && (trk_epoch_reg[trk] == epoch);
    end
  endgenerate

  // The old value returns to the tracker as its only fill beat
  wire              res_valid;
  wire [       7:0] res_tag;
  wire              res_err;
  wire [WAIT_W-1:0] res_entry;
  wire              res_turn;
  wire              refuse_turn;

  assign res_valid = s_amo_valid || refuse_valid_reg;
  assign res_tag = s_amo_valid ? s_amo_tag : refuse_tag_reg;
  assign res_err = !s_amo_valid || s_amo_err;
  assign res_entry = trk_entry_reg[res_tag[TRK_W-1:0]];
  assign res_turn = res_valid && !s_fill_valid;
  assign refuse_turn = res_turn && !s_amo_valid;
  assign s_amo_ready = !s_fill_valid && m_fill_ready;
  assign s_fill_ready = m_fill_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      refuse_valid_reg <= 1'b0;
    end else if (refuse_take) begin
      refuse_valid_reg <= 1'b1;
    end else if (refuse_turn && m_fill_ready) begin
      refuse_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (refuse_take) begin
      refuse_tag_reg <= s_trd_tag;
    end
  end

  assign m_fill_valid = s_fill_valid || res_valid;
  assign m_fill_data = res_turn ? (res_err ? {BEAT_W{1'b0}} : s_amo_data) : s_fill_data;
  assign m_fill_chunk = res_turn ? offset_reg[res_entry][7:6] : s_fill_chunk;
  assign m_fill_sector_valid = res_turn ? (res_err ? 2'b00 : 2'b11) : s_fill_sector_valid;
  assign m_fill_tag = res_turn ? res_tag : s_fill_tag;
  assign m_fill_last = res_turn || s_fill_last;
  assign m_fill_err = res_turn ? res_err : s_fill_err;
  assign m_fill_poison = res_turn ? {`THB_POISON_W{1'b0}} : s_fill_poison;

  assign busy = unit_busy || result_head_valid || (pending0_reg != {PENDING_W{1'b0}}) ||
      (pending1_reg != {PENDING_W{1'b0}});

  wire unused_ok;
  assign unused_ok = &{
    1'b0,
    write_line,
    write_through,
    unused_result_ready,
    adm_req,
    rd_dest,
    cmd_alloc_info,
    land_offset
  };

endmodule
