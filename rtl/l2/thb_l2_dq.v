// =============================================================================
// thb_l2_dq.v
// L2 slice data command engine
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_dq #(
    parameter DEST_W    = `THB_L2_DEST_W,
    parameter MAC_DEPTH = `THB_L2_MAC_DEPTH
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Macros from the decide stage
    input  wire                       s_mac_valid,
    input  wire [     `THB_MAC_W-1:0] s_mac_data,
    output wire [ `THB_L2_MACQ_W-1:0] mac_count,
    // Fill writes
    input  wire                       s_fill_valid,
    output wire                       s_fill_ready,
    input  wire [      `THB_FW_W-1:0] s_fill_data,
    input  wire                       s_fill_block,
    // Wait-data RAM write port
    input  wire                       land_valid,
    input  wire [ `THB_L2_WAIT_W-1:0] land_entry,
    input  wire                       land_slot,
    input  wire [`THB_L2_WDATA_W-1:0] land_data,
    // Data array command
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
    // Side queues of the data array, halves of whole-block fills
    output wire                       m_side_write,
    output wire [                1:0] m_side_bank,
    output wire [    `THB_BEAT_W-1:0] m_side_data,
    input  wire                       side_room,
    // Array read data, eviction beats only
    input  wire                       s_rd_valid,
    input  wire [    `THB_BEAT_W-1:0] s_rd_data,
    input  wire [         DEST_W-1:0] s_rd_dest,
    input  wire                       s_rd_half,
    input  wire [  `THB_POISON_W-1:0] s_rd_word_double,
    // Descriptor of a write's wait entry, read as the write leaves E1
    output wire [ `THB_L2_WAIT_W-1:0] look_entry,
    input  wire [      `THB_WD_W-1:0] look_desc,
    // Merge reports of the data array, and the line of a merge of this engine
    input  wire                       s_mrg_valid,
    input  wire [         DEST_W-1:0] s_mrg_dest,
    output wire [ `THB_L2_LINE_W-1:0] mrg_line,
    // Error record of the wait-data RAM
    output wire                       m_evt_valid,
    output wire [     `THB_EVT_W-1:0] m_evt_data,
    // Write-back buffer data
    output wire                       m_wbb_valid,
    output wire [  `THB_L2_WBB_W-1:0] m_wbb_id,
    output wire                       m_wbb_half,
    output wire [    `THB_BEAT_W-1:0] m_wbb_data,
    output wire [    `THB_MASK_W-1:0] m_wbb_mask,
    output wire [  `THB_POISON_W-1:0] m_wbb_poison,
    output wire                       m_wbb_last,
    // Completions
    output wire                       start_valid,
    output wire [  `THB_L2_TRK_W-1:0] start_trk,
    output wire                       fill_done_valid,
    output wire [  `THB_L2_TRK_W-1:0] fill_done_trk,
    output wire                       wdone_valid,
    output wire [ `THB_L2_WAIT_W-1:0] wdone_entry
);

  localparam MAC_W = `THB_MAC_W;
  localparam FW_W = `THB_FW_W;
  localparam WAIT_W = `THB_L2_WAIT_W;
  localparam WDATA_W = `THB_L2_WDATA_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam MASK_W = `THB_MASK_W;
  localparam WBB_W = `THB_L2_WBB_W;
  localparam POISON_W = `THB_POISON_W;
  localparam SECTOR_BYTES = `THB_SECTOR_BYTES;
  localparam LINE_W = `THB_L2_LINE_W;
  localparam SLOTS = `THB_L2_MERGE_SLOTS;
  localparam SLOT_W = `THB_DEST_SLOT_MSB - `THB_DEST_SLOT_LSB + 1;
  localparam WORDS = MASK_W / 8;
  localparam WORD_W = BEAT_W / WORDS;
  localparam CHECK_W = `THB_ECC64_CHECK_W;
  localparam CTRL_W = MASK_W + POISON_W;
  localparam RAM_W = WDATA_W + (WORDS + 1) * CHECK_W;

  `include "thb_transit_record.vh"

  // Micro-command steps of one macro
  localparam STEP_EV0 = 0;
  localparam STEP_EV1 = 1;
  localparam STEP_ACC0 = 2;
  localparam STEP_ACC1 = 3;

  // ===========================================================================
  // Queues
  // ===========================================================================

  wire             mac_valid;
  wire [MAC_W-1:0] mac;
  wire             mac_pop;
  wire             fill_valid;
  wire [ FW_W-1:0] fill;
  wire             fill_block;
  wire             fill_pop;
  wire             mac_push_ready;

  thb_fifo #(
      .WIDTH(MAC_W),
      .DEPTH(MAC_DEPTH)
  ) u_mac_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_mac_valid),
      .s_ready(mac_push_ready),
      .s_data (s_mac_data),
      .m_valid(mac_valid),
      .m_ready(mac_pop),
      .m_data (mac),
      .count  (mac_count)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(FW_W + 1),
      .DEPTH(2)
  ) u_fill_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_fill_valid),
      .s_ready(s_fill_ready),
      .s_data ({s_fill_block, s_fill_data}),
      .m_valid(fill_valid),
      .m_ready(fill_pop),
      .m_data ({fill_block, fill}),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Wait-data RAM
  // ===========================================================================

  // A row holds the data, byte mask and poison of one half, with SECDED
  // check bits for each data word and one set for the mask and poison
  wire                         ram_rd_en;
  wire [             WAIT_W:0] ram_rd_addr;
  wire [            RAM_W-1:0] ram_rd_data;
  wire [(WORDS+1)*CHECK_W-1:0] land_check;
  wire [           BEAT_W-1:0] ram_data;
  wire [           MASK_W-1:0] ram_mask;
  wire [         POISON_W-1:0] ram_poison;
  wire [            WORDS-1:0] ram_word_single;
  wire [            WORDS-1:0] ram_word_double;
  wire                         ram_ctrl_single;
  wire                         ram_ctrl_double;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_land_word
      thb_secded_enc #(
          .DATA_W (WORD_W),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data (land_data[word*WORD_W+:WORD_W]),
          .check(land_check[word*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  thb_secded_enc #(
      .DATA_W (CTRL_W),
      .CHECK_W(CHECK_W)
  ) u_ctrl_enc (
      .data (land_data[BEAT_W+:CTRL_W]),
      .check(land_check[WORDS*CHECK_W+:CHECK_W])
  );

  thb_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(2 * `THB_L2_WAITS)
  ) u_wait_data (
      .clk    (clk),
      .wr_en  (land_valid),
      .wr_addr({land_entry, land_slot}),
      .wr_data({land_check, land_data}),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_ram_word
      thb_secded_dec #(
          .DATA_W (WORD_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      (ram_rd_data[word*WORD_W+:WORD_W]),
          .check     (ram_rd_data[WDATA_W+word*CHECK_W+:CHECK_W]),
          .data_out  (ram_data[word*WORD_W+:WORD_W]),
          .check_out (),
          .syndrome  (),
          .err_single(ram_word_single[word]),
          .err_double(ram_word_double[word])
      );
    end
  endgenerate

  thb_secded_dec #(
      .DATA_W (CTRL_W),
      .CHECK_W(CHECK_W)
  ) u_ctrl_dec (
      .data      (ram_rd_data[BEAT_W+:CTRL_W]),
      .check     (ram_rd_data[WDATA_W+WORDS*CHECK_W+:CHECK_W]),
      .data_out  ({ram_poison, ram_mask}),
      .check_out (),
      .syndrome  (),
      .err_single(ram_ctrl_single),
      .err_double(ram_ctrl_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // E1: macro expansion
  // ===========================================================================

  reg  [3:0] steps_reg;
  reg        steps_loaded_reg;
  wire [3:0] steps_init;
  wire [3:0] steps;
  wire       advance;
  wire       e1_from_fill;
  wire       e1_from_mac;
  wire       e1_valid;
  reg  [1:0] step;
  wire [3:0] steps_left;
  wire       mac_ev;
  wire       mac_rd;
  wire       mac_wr;
  wire [1:0] mac_ev_half;
  wire [1:0] mac_half;

  assign mac_ev = mac[`THB_MAC_EV];
  assign mac_rd = mac[`THB_MAC_RD];
  assign mac_wr = mac[`THB_MAC_WR];
  assign mac_ev_half = mac[`THB_MAC_EV_HALF_MSB:`THB_MAC_EV_HALF_LSB];
  assign mac_half = mac[`THB_MAC_HALF_MSB:`THB_MAC_HALF_LSB];
  assign steps_init = {(mac_rd || mac_wr) ? mac_half : 2'b00, mac_ev ? mac_ev_half : 2'b00};
  assign steps = steps_loaded_reg ? steps_reg : steps_init;

  always @(*) begin
    step = 2'd0;
    if (steps[STEP_EV0]) step = STEP_EV0[1:0];
    else if (steps[STEP_EV1]) step = STEP_EV1[1:0];
    else if (steps[STEP_ACC0]) step = STEP_ACC0[1:0];
    else step = STEP_ACC1[1:0];
  end

  assign steps_left = steps & ~(4'b0001 << step);

  // Halves of a whole block
  // Each half goes to its bank's side queue in the data array without using
  // the command port, and the last one also sends the block write, which
  // takes all four halves in one command.
  wire fill_last;
  wire side_only;
  wire fill_cmd;

  assign fill_last = fill[`THB_FW_LAST];
  assign side_only = fill_valid && fill_block && !fill_last;
  assign fill_cmd = fill_valid && !side_only && (!fill_block || side_room);

  // Fill writes first, except inside a macro, so the two halves of an
  // eviction stay adjacent as the data array requires of a pair. A macro with
  // nothing left to issue retires at once. A waiting macro also takes the
  // cycle after every fill write, because raw fills can write every cycle
  // and would otherwise hold back the reads that answer them.
  reg  mac_turn_reg;
  wire mac_turn;
  wire mac_first;

  assign mac_turn = mac_turn_reg && mac_valid && (steps != 4'd0);
  assign mac_first = steps_loaded_reg || !fill_cmd || mac_turn;
  assign e1_from_fill = fill_cmd && !mac_first;
  assign e1_from_mac = mac_first && mac_valid && (steps != 4'd0);
  assign e1_valid = e1_from_fill || e1_from_mac;
  assign fill_pop = (e1_from_fill && advance) || (side_only && side_room);
  assign mac_pop = mac_valid && ((steps == 4'd0) || (mac_first && advance && (steps_left == 4'd0)));

  always @(posedge clk) begin
    if (!rst_n) begin
      mac_turn_reg <= 1'b0;
    end else begin
      mac_turn_reg <= e1_from_fill && advance;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      steps_reg        <= 4'd0;
      steps_loaded_reg <= 1'b0;
    end else if (mac_pop) begin
      steps_loaded_reg <= 1'b0;
    end else if (e1_from_mac && advance) begin
      steps_reg        <= steps_left;
      steps_loaded_reg <= 1'b1;
    end
  end

  // Macro retire notifications
  assign start_valid = mac_pop && mac[`THB_MAC_START];
  assign start_trk   = mac[`THB_MAC_TRK_MSB:`THB_MAC_TRK_LSB];
  assign wdone_valid = mac_pop && mac_wr;
  assign wdone_entry = mac[`THB_MAC_ENTRY_MSB:`THB_MAC_ENTRY_LSB];

  // Micro-command fields
  wire                step_ev;
  wire                step_half;
  wire                step_last_half;
  wire [         3:0] sect;
  wire [  MASK_W-1:0] sect_mask;
  wire [  MASK_W-1:0] ev_mask;
  wire [POISON_W-1:0] ev_poison;
  wire [  DEST_W-1:0] ev_dest;
  wire [  DEST_W-1:0] rd_dest;
  wire [         1:0] ev_valid_half;
  wire [         1:0] ev_dirty_half;
  wire [         1:0] ev_pois_half;
  wire [         1:0] rd_pois_half;

  assign step_ev = (step == STEP_EV0[1:0]) || (step == STEP_EV1[1:0]);
  assign step_half = step[0];
  assign step_last_half = step_ev ? !(step == STEP_EV0[1:0] && mac_ev_half[1]) :
      !(step == STEP_ACC0[1:0] && mac_half[1]);
  assign sect = mac[`THB_MAC_SECT_MSB:`THB_MAC_SECT_LSB];
  assign sect_mask = step_half ? {{SECTOR_BYTES{sect[3]}}, {SECTOR_BYTES{sect[2]}}} :
      {{SECTOR_BYTES{sect[1]}}, {SECTOR_BYTES{sect[0]}}};
  assign ev_valid_half = step_half ? mac[`THB_MAC_EV_VALID_LSB+3:`THB_MAC_EV_VALID_LSB+2] :
      mac[`THB_MAC_EV_VALID_LSB+1:`THB_MAC_EV_VALID_LSB];
  assign ev_dirty_half = step_half ? mac[`THB_MAC_EV_DIRTY_LSB+3:`THB_MAC_EV_DIRTY_LSB+2] :
      mac[`THB_MAC_EV_DIRTY_LSB+1:`THB_MAC_EV_DIRTY_LSB];
  assign ev_pois_half = step_half ? mac[`THB_MAC_EV_POIS_LSB+3:`THB_MAC_EV_POIS_LSB+2] :
      mac[`THB_MAC_EV_POIS_LSB+1:`THB_MAC_EV_POIS_LSB];
  assign rd_pois_half = step_half ? mac[`THB_MAC_POIS_LSB+3:`THB_MAC_POIS_LSB+2] :
      mac[`THB_MAC_POIS_LSB+1:`THB_MAC_POIS_LSB];

  generate
    if (1) begin : gen_dest
      reg [DEST_W-1:0] evd;
      reg [DEST_W-1:0] rdd;
      always @(*) begin
        evd = {DEST_W{1'b0}};
        evd[`THB_DEST_EVICT] = 1'b1;
        evd[`THB_DEST_WBB_MSB:`THB_DEST_WBB_LSB] = mac[`THB_MAC_EV_WBB_MSB:`THB_MAC_EV_WBB_LSB];
        evd[`THB_DEST_LAST] = step_last_half;
        if (mac[`THB_MAC_EV_MANAGED]) begin
          evd[`THB_DEST_LINE] = mac[`THB_MAC_EV_WAY_LSB];
        end
        evd[`THB_DEST_VALID_MSB:`THB_DEST_VALID_LSB] = ev_valid_half;
        evd[`THB_DEST_DIRTY_MSB:`THB_DEST_DIRTY_LSB] = ev_dirty_half;
        evd[`THB_DEST_POIS_MSB:`THB_DEST_POIS_LSB] = ev_pois_half;
        evd[`THB_DEST_ZCOMP] = mac[`THB_MAC_EV_MANAGED];
        rdd = {DEST_W{1'b0}};
        rdd[`THB_DEST_ENTRY_MSB:`THB_DEST_ENTRY_LSB] = mac[`THB_MAC_ENTRY_MSB:`THB_MAC_ENTRY_LSB];
        rdd[`THB_DEST_ERR] = mac[`THB_MAC_ERR] || (|rd_pois_half);
        rdd[`THB_DEST_CLEAN] = mac[`THB_MAC_CLEAN];
        rdd[`THB_DEST_NODATA] = mac[`THB_MAC_ERR];
        rdd[`THB_DEST_ATOMIC] = mac[`THB_MAC_AMO];
      end
      assign ev_dest = evd;
      assign rd_dest = rdd;
    end
  endgenerate

  // A fill write is marked as a block write when it closes a whole block
  wire [DEST_W-1:0] fill_dest;

  assign fill_dest = {{(DEST_W - 1) {1'b0}}, fill_block} << `THB_DEST_BLOCK;

  assign ev_mask   = sect_mask;
  assign ev_poison = {POISON_W{1'b0}};

  // ===========================================================================
  // E2: wait-data row read and check
  // ===========================================================================

  reg                      e2_valid_reg;
  reg                      e2_arr_reg;
  reg                      e2_wbb_reg;
  reg                      e2_write_reg;
  reg                      e2_from_ram_reg;
  reg  [`THB_L2_SET_W-1:0] e2_set_reg;
  reg  [`THB_L2_WAY_W-1:0] e2_way_reg;
  reg                      e2_half_reg;
  reg  [       MASK_W-1:0] e2_filter_reg;
  reg  [       BEAT_W-1:0] e2_data_reg;
  reg  [       MASK_W-1:0] e2_mask_reg;
  reg  [       DEST_W-1:0] e2_dest_reg;
  reg  [        WBB_W-1:0] e2_wbb_id_reg;
  reg                      e2_wbb_last_reg;
  reg                      e2_fill_last_reg;
  reg                      e2_pair_reg;
  reg  [`THB_L2_TRK_W-1:0] e2_trk_reg;
  reg  [       LINE_W-1:0] e2_line_reg;
  wire                     slot_wait;
  wire [       DEST_W-1:0] merge_dest;
  wire                     evict_beat;
  wire                     arr_done;
  wire                     wbb_done;
  wire                     e3_done;
  wire                     issue;
  wire [       BEAT_W-1:0] e2_data;
  wire [       MASK_W-1:0] e2_mask;
  wire [     POISON_W-1:0] e2_poison;
  wire [     POISON_W-1:0] e2_lost;

  reg e3_valid_reg;
  reg e3_arr_reg;
  reg e3_wbb_reg;

  assign evict_beat = s_rd_valid && s_rd_dest[`THB_DEST_EVICT];
  assign arr_done = !e3_arr_reg || (m_cmd_ready && !slot_wait);
  assign wbb_done = !e3_wbb_reg || !evict_beat;
  assign e3_done = e3_valid_reg && arr_done && wbb_done;
  assign issue = e2_valid_reg && (!e3_valid_reg || e3_done);
  assign advance = e1_valid && (!e2_valid_reg || issue);

  // The RAM row is read as the command moves into E2
  assign ram_rd_en = advance && e1_from_mac && !step_ev && mac_wr;
  assign ram_rd_addr = {mac[`THB_MAC_ENTRY_MSB:`THB_MAC_ENTRY_LSB], step_half};

  always @(posedge clk) begin
    if (!rst_n) begin
      e2_valid_reg <= 1'b0;
      e2_arr_reg   <= 1'b0;
      e2_wbb_reg   <= 1'b0;
    end else if (advance) begin
      e2_valid_reg <= 1'b1;
      e2_arr_reg   <= e1_from_fill || step_ev || mac_rd || mac[`THB_MAC_ARRAY];
      e2_wbb_reg   <= e1_from_mac && !step_ev && mac_wr && mac[`THB_MAC_WBB];
    end else if (issue) begin
      e2_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      e2_write_reg <= e1_from_fill || (!step_ev && mac_wr);
      e2_from_ram_reg <= !e1_from_fill && !step_ev && mac_wr;
      e2_set_reg       <= e1_from_fill ? fill[`THB_FW_SET_MSB:`THB_FW_SET_LSB] :
          mac[`THB_MAC_SET_MSB:`THB_MAC_SET_LSB];
      e2_way_reg       <= e1_from_fill ? fill[`THB_FW_WAY_MSB:`THB_FW_WAY_LSB] :
          (step_ev ? mac[`THB_MAC_EV_WAY_MSB:`THB_MAC_EV_WAY_LSB] :
           mac[`THB_MAC_WAY_MSB:`THB_MAC_WAY_LSB]);
      e2_half_reg <= e1_from_fill ? fill[`THB_FW_HALF] : step_half;
      e2_filter_reg <= step_ev ? ev_mask : sect_mask;
      e2_data_reg <= fill[`THB_FW_DATA_MSB:`THB_FW_DATA_LSB];
      e2_mask_reg <= fill[`THB_FW_MASK_MSB:`THB_FW_MASK_LSB];
      e2_dest_reg <= e1_from_fill ? fill_dest : (step_ev ? ev_dest : rd_dest);
      e2_wbb_id_reg <= mac[`THB_MAC_WBB_MSB:`THB_MAC_WBB_LSB];
      e2_wbb_last_reg <= step_last_half;
      e2_fill_last_reg <= e1_from_fill && fill[`THB_FW_LAST];
      e2_pair_reg <= e1_from_mac && (step == STEP_EV0[1:0]) && mac_ev_half[1];
      e2_trk_reg <= fill[`THB_FW_TRK_MSB:`THB_FW_TRK_LSB];
      e2_line_reg <= look_desc[`THB_WD_ADDR_MSB:`THB_WD_ADDR_LSB+`THB_ADDR_LINE_LSB];
    end
  end

  // A word lost in the RAM is written poisoned. With its mask lost, every
  // byte of the half is written poisoned, because the bytes it was meant to
  // write are not known.
  assign e2_lost = ram_word_double | {WORDS{ram_ctrl_double}};
  assign e2_data = e2_from_ram_reg ? ram_data : e2_data_reg;
  assign e2_mask = e2_from_ram_reg ? (ram_ctrl_double ? {MASK_W{1'b1}} : ram_mask) : e2_mask_reg;
  assign e2_poison = ram_poison | e2_lost;

  // ===========================================================================
  // E3: issue to the data array and the WBB
  // ===========================================================================

  // The checked row is registered before it is issued. Its decode took most
  // of the cycle, and the merge test and the ports came after it.
  reg                      e3_write_reg;
  reg                      e3_from_ram_reg;
  reg  [`THB_L2_SET_W-1:0] e3_set_reg;
  reg  [`THB_L2_WAY_W-1:0] e3_way_reg;
  reg                      e3_half_reg;
  reg  [       MASK_W-1:0] e3_filter_reg;
  reg  [       BEAT_W-1:0] e3_data_reg;
  reg  [       MASK_W-1:0] e3_mask_reg;
  reg  [     POISON_W-1:0] e3_poison_reg;
  reg  [     POISON_W-1:0] e3_lost_reg;
  reg  [       DEST_W-1:0] e3_dest_reg;
  reg  [        WBB_W-1:0] e3_wbb_id_reg;
  reg                      e3_wbb_last_reg;
  reg                      e3_fill_last_reg;
  reg                      e3_pair_reg;
  reg  [`THB_L2_TRK_W-1:0] e3_trk_reg;
  reg  [       LINE_W-1:0] e3_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e3_valid_reg <= 1'b0;
      e3_arr_reg   <= 1'b0;
      e3_wbb_reg   <= 1'b0;
    end else if (issue) begin
      e3_valid_reg <= 1'b1;
      e3_arr_reg   <= e2_arr_reg;
      e3_wbb_reg   <= e2_wbb_reg;
    end else begin
      if (e3_done) begin
        e3_valid_reg <= 1'b0;
      end
      if (m_cmd_ready && !slot_wait) begin
        e3_arr_reg <= 1'b0;
      end
      if (!evict_beat) begin
        e3_wbb_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      e3_write_reg     <= e2_write_reg;
      e3_from_ram_reg  <= e2_from_ram_reg;
      e3_set_reg       <= e2_set_reg;
      e3_way_reg       <= e2_way_reg;
      e3_half_reg      <= e2_half_reg;
      e3_filter_reg    <= e2_filter_reg;
      e3_data_reg      <= e2_data;
      e3_mask_reg      <= e2_mask;
      e3_poison_reg    <= e2_poison;
      e3_lost_reg      <= e2_lost;
      e3_dest_reg      <= e2_dest_reg;
      e3_wbb_id_reg    <= e2_wbb_id_reg;
      e3_wbb_last_reg  <= e2_wbb_last_reg;
      e3_fill_last_reg <= e2_fill_last_reg;
      e3_pair_reg      <= e2_pair_reg;
      e3_trk_reg       <= e2_trk_reg;
      e3_line_reg      <= e2_line_reg;
    end
  end

  assign m_cmd_valid = e3_valid_reg && e3_arr_reg && !slot_wait;
  assign m_cmd_write = e3_write_reg;
  assign m_cmd_set = e3_set_reg;
  assign m_cmd_way = e3_way_reg;
  assign m_cmd_half = e3_half_reg;
  assign m_cmd_mask = e3_from_ram_reg ? (e3_mask_reg & e3_filter_reg) : e3_mask_reg;
  assign m_cmd_data = e3_data_reg;
  assign m_cmd_dest = e3_from_ram_reg ? merge_dest : e3_dest_reg;
  assign m_cmd_pair = e3_pair_reg;

  // Side queue writes
  assign m_side_write = fill_valid && fill_block && side_room && (side_only || (e1_from_fill && advance));
  assign m_side_bank = {fill[`THB_FW_WAY_LSB], fill[`THB_FW_HALF]};
  assign m_side_data = fill[`THB_FW_DATA_MSB:`THB_FW_DATA_LSB];

  // A fill's last beat is reported once it is in the data array's queue
  assign fill_done_valid = e3_done && e3_fill_last_reg;
  assign fill_done_trk = e3_trk_reg;

  // ===========================================================================
  // Merge table
  // ===========================================================================

  // A write that covers part of a word is a merge in the data array, whose
  // check results come back on the merge report without a line address. The
  // line is kept here in a slot named by the command's dest until the report
  // frees it. A write from the wait-data RAM waits in E3 while the next slot
  // is taken, which the register alone decides.
  reg  [SLOT_W-1:0] slot_next_reg;
  reg  [ SLOTS-1:0] slot_busy_reg;
  reg  [LINE_W-1:0] slot_line_reg [0:SLOTS-1];
  wire [ WORDS-1:0] cmd_word_any;
  wire [ WORDS-1:0] cmd_word_all;
  wire              cmd_merge;
  wire              slot_take;
  wire              slot_free;
  wire [SLOT_W-1:0] slot_done;

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_cmd_word
      assign cmd_word_any[word] = |m_cmd_mask[word*8+:8];
      assign cmd_word_all[word] = &m_cmd_mask[word*8+:8];
    end
  endgenerate

  assign cmd_merge = |(cmd_word_any & ~cmd_word_all);
  assign slot_wait = e3_from_ram_reg && slot_busy_reg[slot_next_reg];
  assign slot_take = m_cmd_valid && m_cmd_ready && e3_from_ram_reg && cmd_merge;
  assign slot_free = s_mrg_valid && s_mrg_dest[`THB_DEST_MERGE];
  assign slot_done = s_mrg_dest[`THB_DEST_SLOT_MSB:`THB_DEST_SLOT_LSB];

  generate
    if (1) begin : gen_merge_dest
      reg [DEST_W-1:0] dest;
      always @(*) begin
        dest = {DEST_W{1'b0}};
        dest[`THB_DEST_MERGE] = cmd_merge;
        dest[`THB_DEST_SLOT_MSB:`THB_DEST_SLOT_LSB] = slot_next_reg;
        dest[`THB_DEST_WPOIS_MSB:`THB_DEST_WPOIS_LSB] = e3_lost_reg;
      end
      assign merge_dest = dest;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_next_reg <= {SLOT_W{1'b0}};
      slot_busy_reg <= {SLOTS{1'b0}};
    end else begin
      if (slot_take) begin
        slot_next_reg <= slot_next_reg + 1'b1;
      end
      slot_busy_reg <= (slot_busy_reg | ({{(SLOTS - 1) {1'b0}}, slot_take} << slot_next_reg)) &
          ~({{(SLOTS - 1) {1'b0}}, slot_free} << slot_done);
    end
  end

  always @(posedge clk) begin
    if (slot_take) begin
      slot_line_reg[slot_next_reg] <= e3_line_reg;
    end
  end

  assign look_entry = mac[`THB_MAC_ENTRY_MSB:`THB_MAC_ENTRY_LSB];
  assign mrg_line   = slot_line_reg[slot_done];

  // ===========================================================================
  // Wait-data RAM records
  // ===========================================================================

  // One record for each row read with a failing word, in the first cycle of
  // the write in E2, at the half of the write's line. The mask and poison are
  // a control field, so their double-bit error is fatal.
  reg                    e2_first_reg;
  reg                    ram_evt_valid_reg;
  reg  [ `THB_EVT_W-1:0] ram_evt_data_reg;
  wire [`THB_ADDR_W-1:0] ram_evt_addr;

  assign ram_evt_addr = {e2_line_reg, e2_half_reg, {(`THB_ADDR_LINE_LSB - 1) {1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) begin
      e2_first_reg      <= 1'b0;
      ram_evt_valid_reg <= 1'b0;
    end else begin
      e2_first_reg <= ram_rd_en;
      ram_evt_valid_reg <= e2_first_reg &&
          ((|(ram_word_single | ram_word_double)) || ram_ctrl_single || ram_ctrl_double);
    end
  end

  always @(posedge clk) begin
    if (e2_first_reg) begin
      ram_evt_data_reg <= thb_transit_record(`THB_TRAM_L2_WAIT_DATA, |ram_word_double,
                                             ram_ctrl_double, ram_evt_addr);
    end
  end

  assign m_evt_valid = ram_evt_valid_reg;
  assign m_evt_data  = ram_evt_data_reg;

  // ===========================================================================
  // Write-back buffer data
  // ===========================================================================

  wire [  MASK_W-1:0] evict_mask;
  wire [POISON_W-1:0] evict_poison;
  wire [         1:0] evict_dirty;
  wire [         1:0] evict_pois;

  assign evict_dirty = s_rd_dest[`THB_DEST_DIRTY_MSB:`THB_DEST_DIRTY_LSB];
  assign evict_pois = s_rd_dest[`THB_DEST_POIS_MSB:`THB_DEST_POIS_LSB];
  assign evict_mask = {{SECTOR_BYTES{evict_dirty[1]}}, {SECTOR_BYTES{evict_dirty[0]}}};
  assign evict_poison = ({{4{evict_pois[1]}}, {4{evict_pois[0]}}} | s_rd_word_double) &
      {{4{evict_dirty[1]}}, {4{evict_dirty[0]}}};

  assign m_wbb_valid = evict_beat || (e3_valid_reg && e3_wbb_reg);
  assign m_wbb_id = evict_beat ? s_rd_dest[`THB_DEST_WBB_MSB:`THB_DEST_WBB_LSB] : e3_wbb_id_reg;
  assign m_wbb_half = evict_beat ? s_rd_half : e3_half_reg;
  assign m_wbb_data = evict_beat ? s_rd_data : e3_data_reg;
  assign m_wbb_mask = evict_beat ? evict_mask : e3_mask_reg;
  assign m_wbb_poison = evict_beat ? evict_poison : e3_poison_reg;
  assign m_wbb_last = evict_beat ? s_rd_dest[`THB_DEST_LAST] : e3_wbb_last_reg;

  wire unused_ok;
  assign unused_ok = &{1'b0, mac_push_ready, ev_poison, s_rd_dest, s_mrg_dest, look_desc};

endmodule
