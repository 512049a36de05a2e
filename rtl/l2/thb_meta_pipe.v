// =============================================================================
// thb_meta_pipe.v
// Metadata tag pipeline from arbitration to decide
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_meta_fields.vh"

module thb_meta_pipe #(
    parameter SET_W        = `THB_META_SET_W,
    parameter TRACKERS     = `THB_META_TRACKERS,
    parameter TRK_W        = `THB_META_TRK_W,
    parameter WAIT_ENTRIES = `THB_META_WAIT
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // Code operations
    input  wire                                 s_code_valid,
    output wire                                 s_code_ready,
    input  wire [           `THB_META_OP_W-1:0] s_code_op,
    input  wire [              `THB_ADDR_W-1:0] s_code_line,
    input  wire [       `THB_META_NIBBLE_W-1:0] s_code_nibble,
    input  wire [             `THB_ZCODE_W-1:0] s_code_value,
    input  wire [          `THB_META_TAG_W-1:0] s_code_tag,
    // Maintenance
    input  wire                                 s_maint_valid,
    output wire                                 s_maint_ready,
    input  wire [        `THB_META_MAINT_W-1:0] s_maint_op,
    output wire                                 m_maint_done,
    output wire                                 init_done,
    // Trackers
    input  wire [                 TRACKERS-1:0] trk_active,
    input  wire [TRACKERS*`THB_META_LINE_W-1:0] trk_line_flat,
    input  wire [               TRACKERS*2-1:0] trk_way_flat,
    input  wire [                      TRK_W:0] trk_free_count,
    input  wire [       $clog2(WAIT_ENTRIES):0] wait_free_count,
    output wire                                 alloc_valid,
    output wire [         `THB_META_LINE_W-1:0] alloc_line,
    output wire [                          1:0] alloc_way,
    output wire                                 append_valid,
    output wire [                    TRK_W-1:0] append_trk,
    output wire [           `THB_META_OP_W-1:0] append_op,
    output wire [       `THB_META_NIBBLE_W-1:0] append_nibble,
    output wire [             `THB_ZCODE_W-1:0] append_value,
    output wire [          `THB_META_TAG_W-1:0] append_tag,
    output wire                                 busy_a_valid,
    output wire [                    SET_W-1:0] busy_a_set,
    output wire                                 busy_b_valid,
    output wire [                    SET_W-1:0] busy_b_set,
    input  wire                                 replay_valid,
    input  wire                                 replay_failed,
    input  wire                                 replay_lost,
    input  wire [                    TRK_W-1:0] replay_trk,
    input  wire [           `THB_META_OP_W-1:0] replay_op,
    input  wire [       `THB_META_NIBBLE_W-1:0] replay_nibble,
    input  wire [             `THB_ZCODE_W-1:0] replay_value,
    input  wire [          `THB_META_TAG_W-1:0] replay_tag,
    output wire                                 replay_grant,
    output wire                                 fill_grant,
    output wire [                    TRK_W-1:0] fill_grant_trk,
    output wire [                    TRK_W-1:0] known_trk,
    output wire [       `THB_META_NIBBLE_W-1:0] known_nibble,
    input  wire                                 known_bit,
    // Fill buffer
    input  wire                                 fill_valid,
    input  wire [                    TRK_W-1:0] fill_trk,
    input  wire                                 fill_release,
    input  wire                                 fill_err,
    input  wire                                 fill_merged,
    // Room behind the pipeline
    input  wire [                          2:0] resp_free,
    input  wire [                          2:0] queue_free,
    input  wire [                          3:0] pend_free,
    input  wire [                          2:0] tag_evt_free,
    input  wire [                          2:0] data_evt_free,
    input  wire                                 maint_busy,
    input  wire                                 lost_accept,
    output wire                                 maint_lost,
    // Data stage command
    output wire                                 d_valid,
    output wire [          `THB_META_ACT_W-1:0] d_action,
    output wire                                 d_evict,
    output wire                                 d_maint,
    output wire [                    SET_W+1:0] d_row,
    output wire [         `THB_META_LINE_W-1:0] d_line,
    output wire [         `THB_META_LINE_W-1:0] d_victim_line,
    output wire [       `THB_META_NIBBLE_W-1:0] d_nibble,
    output wire [             `THB_ZCODE_W-1:0] d_value,
    output wire [          `THB_META_TAG_W-1:0] d_req_tag,
    // Tag error events
    output wire                                 tag_evt_valid,
    output wire [               `THB_EVT_W-1:0] tag_evt_data
);


  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam WAYS = `THB_META_WAYS;
  localparam SETS = 1 << SET_W;
  localparam LINE_W = `THB_META_LINE_W;
  localparam TE_TAG_W = LINE_W - SET_W;
  localparam TE_W = TE_TAG_W + 2;
  localparam TE_TAG_MSB = TE_W - 1;
  localparam CHECK_W = `THB_MTE_CHECK_W;
  localparam CODED_W = TE_W + CHECK_W;
  localparam OP_W = `THB_META_OP_W;
  localparam NIBBLE_W = `THB_META_NIBBLE_W;
  localparam CODE_W = `THB_ZCODE_W;
  localparam TAG_W = `THB_META_TAG_W;
  localparam KIND_W = `THB_META_KIND_W;
  localparam ACT_W = `THB_META_ACT_W;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  integer                    index;

  // Init and maintenance walks
  wire    [       SET_W-1:0] init_set;
  wire                       walk_active;
  wire    [       SET_W-1:0] walk_set;
  wire    [             1:0] walk_way;
  wire    [        OP_W-1:0] walk_op;
  wire                       drain;
  wire                       drained;
  wire                       new_idle;

  // Hold slots for misses with no free way
  reg     [             1:0] hold_valid_reg;
  reg     [        OP_W-1:0] hold_op_reg      [     0:1];
  reg     [      LINE_W-1:0] hold_line_reg    [     0:1];
  reg     [    NIBBLE_W-1:0] hold_nibble_reg  [     0:1];
  reg     [      CODE_W-1:0] hold_value_reg   [     0:1];
  reg     [       TAG_W-1:0] hold_tag_reg     [     0:1];
  reg                        t_from_hold_reg;
  reg                        t_hold_slot_reg;
  wire                       hold_free_slot;

  // T stage
  reg                        t_valid_reg;
  reg     [      KIND_W-1:0] t_kind_reg;
  reg     [        OP_W-1:0] t_op_reg;
  reg     [      LINE_W-1:0] t_line_reg;
  reg     [    NIBBLE_W-1:0] t_nibble_reg;
  reg     [      CODE_W-1:0] t_value_reg;
  reg     [       TAG_W-1:0] t_req_tag_reg;
  reg     [       TRK_W-1:0] t_trk_reg;
  reg     [             1:0] t_way_reg;
  reg     [    TRACKERS-1:0] t_set_match_reg;
  reg     [    TRACKERS-1:0] t_line_match_reg;
  reg     [       TRK_W-1:0] t_line_trk_reg;
  reg                        t_failed_reg;
  reg                        t_lost_reg;
  reg                        t_merged_reg;

  // D stage
  reg                        d_valid_reg;
  reg     [       ACT_W-1:0] d_action_reg;
  reg                        d_evict_reg;
  reg                        d_maint_reg;
  reg     [       SET_W-1:0] d_set_reg;
  reg     [             1:0] d_way_reg;
  reg     [      LINE_W-1:0] d_line_reg;
  reg     [      LINE_W-1:0] d_victim_reg;
  reg     [    NIBBLE_W-1:0] d_nibble_reg;
  reg     [      CODE_W-1:0] d_value_reg;
  reg     [       TAG_W-1:0] d_req_tag_reg;
  reg     [        WAYS-1:0] d_tag_we_reg;
  reg     [        TE_W-1:0] d_entry_reg      [0:WAYS-1];
  reg                        d_evt_valid_reg;
  reg     [  `THB_EVT_W-1:0] d_evt_data_reg;

  // E stage occupancy
  reg                        e_valid_reg;
  reg                        e_maint_reg;

  // Pseudo-LRU, node 0 picks the pair, nodes 1 and 2 the way
  reg     [             2:0] lru_reg          [0:SETS-1];

  // Arbitration
  wire                       grant;
  wire                       grant_hold;
  wire                       grant_walk;
  wire                       hold_pick;
  wire    [      KIND_W-1:0] a_kind;
  wire    [        OP_W-1:0] a_op;
  wire    [      LINE_W-1:0] a_line;
  wire    [    NIBBLE_W-1:0] a_nibble;
  wire    [      CODE_W-1:0] a_value;
  wire    [       TAG_W-1:0] a_req_tag;
  wire    [       TRK_W-1:0] a_trk;
  wire    [             1:0] a_way;
  wire    [    TRACKERS-1:0] a_set_match;
  wire    [    TRACKERS-1:0] a_line_match;
  wire    [       TRK_W-1:0] a_line_trk;

  // Tag check
  wire    [     CODED_W-1:0] tag_rd_data      [0:WAYS-1];
  wire    [     CODED_W-1:0] tag_wr_data      [0:WAYS-1];
  wire    [        TE_W-1:0] entry            [0:WAYS-1];
  wire    [   WAYS*TE_W-1:0] entry_flat;
  wire    [WAYS*CHECK_W-1:0] syndrome_flat;
  wire    [        WAYS-1:0] single;
  wire    [        WAYS-1:0] double;
  wire    [       SET_W-1:0] t_set;

  // Decide
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [        WAYS-1:0] pending;
  wire                       cam_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [       TRK_W-1:0] cam_trk;
  wire    [       ACT_W-1:0] action;
  wire    [             1:0] way_sel;
  wire                       evict;
  wire                       alloc;
  wire                       append;
  wire                       hold;
  wire                       touch;
  wire    [        WAYS-1:0] tag_we;
  wire    [   WAYS*TE_W-1:0] tag_entry_flat;
  wire                       evt_valid;
  wire    [             1:0] evt_way;
  wire    [     CHECK_W-1:0] evt_syndrome;
  wire    [        TE_W-1:0] evt_entry;
  wire    [      LINE_W-1:0] evt_line;

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  thb_meta_arb #(
      .SET_W       (SET_W),
      .TRACKERS    (TRACKERS),
      .TRK_W       (TRK_W),
      .WAIT_ENTRIES(WAIT_ENTRIES)
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .s_code_valid    (s_code_valid),
      .s_code_ready    (s_code_ready),
      .s_code_op       (s_code_op),
      .s_code_line     (s_code_line),
      .s_code_nibble   (s_code_nibble),
      .s_code_value    (s_code_value),
      .s_code_tag      (s_code_tag),
      .trk_active      (trk_active),
      .trk_line_flat   (trk_line_flat),
      .trk_way_flat    (trk_way_flat),
      .trk_free_count  (trk_free_count),
      .wait_free_count (wait_free_count),
      .replay_valid    (replay_valid),
      .replay_trk      (replay_trk),
      .replay_op       (replay_op),
      .replay_nibble   (replay_nibble),
      .replay_value    (replay_value),
      .replay_tag      (replay_tag),
      .fill_valid      (fill_valid),
      .fill_trk        (fill_trk),
      .fill_release    (fill_release),
      .hold_valid      (hold_valid_reg),
      .hold_op_flat    ({hold_op_reg[1], hold_op_reg[0]}),
      .hold_line_flat  ({hold_line_reg[1], hold_line_reg[0]}),
      .hold_nibble_flat({hold_nibble_reg[1], hold_nibble_reg[0]}),
      .hold_value_flat ({hold_value_reg[1], hold_value_reg[0]}),
      .hold_tag_flat   ({hold_tag_reg[1], hold_tag_reg[0]}),
      .walk_active     (walk_active),
      .walk_set        (walk_set),
      .walk_way        (walk_way),
      .walk_op         (walk_op),
      .drain           (drain),
      .t_valid         (t_valid_reg),
      .t_code          (t_valid_reg && (t_kind_reg == `THB_META_KIND_CODE)),
      .t_set           (t_set),
      .d_valid         (d_valid_reg),
      .d_set           (d_set_reg),
      .e_valid         (e_valid_reg),
      .new_idle        (new_idle),
      .resp_free       (resp_free),
      .queue_free      (queue_free),
      .pend_free       (pend_free),
      .tag_evt_free    (tag_evt_free),
      .data_evt_free   (data_evt_free),
      .grant           (grant),
      .grant_hold      (grant_hold),
      .grant_walk      (grant_walk),
      .hold_pick       (hold_pick),
      .replay_grant    (replay_grant),
      .fill_grant      (fill_grant),
      .fill_grant_trk  (fill_grant_trk),
      .a_kind          (a_kind),
      .a_op            (a_op),
      .a_line          (a_line),
      .a_nibble        (a_nibble),
      .a_value         (a_value),
      .a_req_tag       (a_req_tag),
      .a_trk           (a_trk),
      .a_way           (a_way),
      .a_set_match     (a_set_match),
      .a_line_match    (a_line_match),
      .a_line_trk      (a_line_trk)
  );

  // ===========================================================================
  // Init walk and maintenance
  // ===========================================================================

  // Every code operation accepted before a FLUSH or INVALIDATE has left the
  // queue, the hold slots, the trackers and the stages
  assign drained = new_idle && (hold_valid_reg == 2'b00) && (trk_active == {TRACKERS{1'b0}}) &&
      !t_valid_reg && !d_valid_reg && !e_valid_reg;

  thb_meta_walk #(
      .SET_W(SET_W)
  ) u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_maint_valid(s_maint_valid),
      .s_maint_ready(s_maint_ready),
      .s_maint_op   (s_maint_op),
      .m_maint_done (m_maint_done),
      .init_done    (init_done),
      .init_set     (init_set),
      .walk_active  (walk_active),
      .walk_set     (walk_set),
      .walk_way     (walk_way),
      .walk_op      (walk_op),
      .grant_walk   (grant_walk),
      .drain        (drain),
      .drained      (drained),
      .t_maint      (t_valid_reg && (t_kind_reg == `THB_META_KIND_MAINT)),
      .d_maint      (d_valid_reg && d_maint_reg),
      .e_maint      (e_maint_reg),
      .maint_busy   (maint_busy),
      .lost_accept  (lost_accept),
      .maint_lost   (maint_lost)
  );

  // ===========================================================================
  // Tag RAMs, one per way
  // ===========================================================================

  // The corrected check bits are not needed, because a corrected entry is
  // encoded again before it is written
  /* verilator lint_off PINCONNECTEMPTY */

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : gen_way
      wire [CHECK_W-1:0] check;

      thb_ram_1r1w #(
          .WIDTH(CODED_W),
          .DEPTH(SETS)
      ) u_ram (
          .clk    (clk),
          .wr_en  (!init_done || d_tag_we_reg[way]),
          .wr_addr(init_done ? d_set_reg : init_set),
          .wr_data(tag_wr_data[way]),
          .rd_en  (grant),
          .rd_addr(a_line[2+:SET_W]),
          .rd_data(tag_rd_data[way])
      );

      // An all-zero word is a valid codeword, so the init walk writes zero
      thb_secded_enc #(
          .DATA_W (TE_W),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data (d_entry_reg[way]),
          .check(check)
      );

      assign tag_wr_data[way] = init_done ? {check, d_entry_reg[way]} : {CODED_W{1'b0}};

      thb_secded_dec #(
          .DATA_W (TE_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      (tag_rd_data[way][TE_W-1:0]),
          .check     (tag_rd_data[way][CODED_W-1:TE_W]),
          .data_out  (entry[way]),
          .check_out (),
          .syndrome  (syndrome_flat[way*CHECK_W+:CHECK_W]),
          .err_single(single[way]),
          .err_double(double[way])
      );

      assign entry_flat[way*TE_W+:TE_W] = entry[way];
    end
  endgenerate

  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Tag check and decide
  // ===========================================================================

  assign t_set = t_line_reg[2+:SET_W];

  thb_meta_decide #(
      .TRACKERS(TRACKERS),
      .TRK_W   (TRK_W),
      .TE_TAG_W(TE_TAG_W),
      .TE_W    (TE_W)
  ) u_decide (
      .t_kind        (t_kind_reg),
      .t_op          (t_op_reg),
      .t_tag         ({t_line_reg[LINE_W-1:SET_W+2], t_line_reg[1:0]}),
      .t_way         (t_way_reg),
      .t_lru         (lru_reg[t_set]),
      .t_set_match   (t_set_match_reg),
      .t_line_match  (t_line_match_reg),
      .t_line_trk    (t_line_trk_reg),
      .t_failed      (t_failed_reg),
      .t_lost        (t_lost_reg),
      .t_known       (known_bit),
      .t_merged      (t_merged_reg),
      .trk_active    (trk_active),
      .trk_way_flat  (trk_way_flat),
      .entry_flat    (entry_flat),
      .syndrome_flat (syndrome_flat),
      .single        (single),
      .double        (double),
      .pending       (pending),
      .cam_hit       (cam_hit),
      .cam_trk       (cam_trk),
      .action        (action),
      .way_sel       (way_sel),
      .evict         (evict),
      .alloc         (alloc),
      .append        (append),
      .hold          (hold),
      .touch         (touch),
      .tag_we        (tag_we),
      .tag_entry_flat(tag_entry_flat),
      .evt_valid     (evt_valid),
      .evt_way       (evt_way),
      .evt_syndrome  (evt_syndrome)
  );

  // Event line
  // A corrected entry names its own line, which need not be the accessed one
  // (another line of the set, or a maintenance walk that carries only the
  // set). A double-bit entry names nothing, so the accessed line is logged.
  assign evt_entry = entry[evt_way];
  assign evt_line = (single[evt_way] && (double == {WAYS{1'b0}}) && evt_entry[`THB_MTE_VALID]) ? {
    evt_entry[TE_TAG_MSB:`THB_MTE_TAG_LSB+2], t_set, evt_entry[`THB_MTE_TAG_LSB+1:`THB_MTE_TAG_LSB]
  } : t_line_reg;

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      t_valid_reg      <= 1'b0;
      t_kind_reg       <= `THB_META_KIND_CODE;
      t_op_reg         <= {OP_W{1'b0}};
      t_line_reg       <= {LINE_W{1'b0}};
      t_nibble_reg     <= {NIBBLE_W{1'b0}};
      t_value_reg      <= {CODE_W{1'b0}};
      t_req_tag_reg    <= {TAG_W{1'b0}};
      t_trk_reg        <= {TRK_W{1'b0}};
      t_way_reg        <= 2'd0;
      t_set_match_reg  <= {TRACKERS{1'b0}};
      t_line_match_reg <= {TRACKERS{1'b0}};
      t_failed_reg     <= 1'b0;
      t_lost_reg       <= 1'b0;
      t_merged_reg     <= 1'b0;
      t_line_trk_reg   <= {TRK_W{1'b0}};
      d_valid_reg      <= 1'b0;
      d_action_reg     <= `THB_META_ACT_NONE;
      d_evict_reg      <= 1'b0;
      d_maint_reg      <= 1'b0;
      d_set_reg        <= {SET_W{1'b0}};
      d_way_reg        <= 2'd0;
      d_line_reg       <= {LINE_W{1'b0}};
      d_victim_reg     <= {LINE_W{1'b0}};
      d_nibble_reg     <= {NIBBLE_W{1'b0}};
      d_value_reg      <= {CODE_W{1'b0}};
      d_req_tag_reg    <= {TAG_W{1'b0}};
      d_tag_we_reg     <= {WAYS{1'b0}};
      d_evt_valid_reg  <= 1'b0;
      d_evt_data_reg   <= {`THB_EVT_W{1'b0}};
      e_valid_reg      <= 1'b0;
      e_maint_reg      <= 1'b0;
      for (index = 0; index < WAYS; index = index + 1) begin
        d_entry_reg[index] <= {TE_W{1'b0}};
      end
    end else begin
      // The T fields load every cycle and only t_valid_reg marks them. The
      // grant then drives no enable of the stage.
      t_valid_reg      <= grant;
      t_kind_reg       <= a_kind;
      t_op_reg         <= a_op;
      t_line_reg       <= a_line;
      t_nibble_reg     <= a_nibble;
      t_value_reg      <= a_value;
      t_req_tag_reg    <= a_req_tag;
      t_trk_reg        <= a_trk;
      t_way_reg        <= a_way;
      t_set_match_reg  <= a_set_match;
      t_line_match_reg <= a_line_match;
      t_line_trk_reg   <= a_line_trk;
      t_failed_reg     <= (a_kind == `THB_META_KIND_FILL) ? fill_err : replay_failed;
      t_lost_reg       <= replay_lost;
      t_merged_reg     <= fill_merged;

      d_valid_reg      <= t_valid_reg;
      d_tag_we_reg     <= t_valid_reg ? tag_we : {WAYS{1'b0}};
      d_evt_valid_reg  <= t_valid_reg && evt_valid;
      if (t_valid_reg) begin
        d_action_reg <= action;
        d_evict_reg <= evict;
        d_maint_reg <= (t_kind_reg == `THB_META_KIND_MAINT);
        d_set_reg <= t_set;
        d_way_reg <= way_sel;
        d_line_reg <= t_line_reg;
        d_victim_reg <= {
          entry[way_sel][TE_TAG_MSB:`THB_MTE_TAG_LSB+2],
          t_set,
          entry[way_sel][`THB_MTE_TAG_LSB+1:`THB_MTE_TAG_LSB]
        };
        d_nibble_reg <= t_nibble_reg;
        d_value_reg <= t_value_reg;
        d_req_tag_reg <= t_req_tag_reg;
        d_evt_data_reg <= {
          {(`THB_EVT_SYN_MSB - `THB_EVT_SYN_LSB + 1 - CHECK_W) {1'b0}},
          evt_syndrome,
          evt_line,
          6'd0,
          `THB_EVT_META_TAG,
          (double != {WAYS{1'b0}})
        };
        for (index = 0; index < WAYS; index = index + 1) begin
          d_entry_reg[index] <= tag_entry_flat[index*TE_W+:TE_W];
        end
      end

      e_valid_reg <= d_valid_reg;
      e_maint_reg <= d_valid_reg && d_maint_reg;
    end
  end

  // Hold slots. New operations stop once a slot is taken, but the one
  // accepted while the first miss was deciding can still hold, so two slots
  // are needed. A held operation keeps its slot until it decides otherwise.
  assign hold_free_slot = hold_valid_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg  <= 2'b00;
      t_from_hold_reg <= 1'b0;
      t_hold_slot_reg <= 1'b0;
      for (index = 0; index < 2; index = index + 1) begin
        hold_op_reg[index]     <= {OP_W{1'b0}};
        hold_line_reg[index]   <= {LINE_W{1'b0}};
        hold_nibble_reg[index] <= {NIBBLE_W{1'b0}};
        hold_value_reg[index]  <= {CODE_W{1'b0}};
        hold_tag_reg[index]    <= {TAG_W{1'b0}};
      end
    end else begin
      t_from_hold_reg <= grant_hold;
      if (grant_hold) begin
        t_hold_slot_reg <= hold_pick;
      end
      if (t_valid_reg && t_from_hold_reg) begin
        if (!hold) begin
          hold_valid_reg[t_hold_slot_reg] <= 1'b0;
        end
      end else if (t_valid_reg && hold) begin
        hold_valid_reg[hold_free_slot]  <= 1'b1;
        hold_op_reg[hold_free_slot]     <= t_op_reg;
        hold_line_reg[hold_free_slot]   <= t_line_reg;
        hold_nibble_reg[hold_free_slot] <= t_nibble_reg;
        hold_value_reg[hold_free_slot]  <= t_value_reg;
        hold_tag_reg[hold_free_slot]    <= t_req_tag_reg;
      end
    end
  end

  // Pseudo-LRU update
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < SETS; index = index + 1) begin
        lru_reg[index] <= 3'd0;
      end
    end else if (t_valid_reg && touch) begin
      if (way_sel[1]) begin
        lru_reg[t_set][0] <= 1'b0;
        lru_reg[t_set][2] <= !way_sel[0];
      end else begin
        lru_reg[t_set][0] <= 1'b1;
        lru_reg[t_set][1] <= !way_sel[0];
      end
    end
  end


  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign alloc_valid = t_valid_reg && alloc;
  assign alloc_line = t_line_reg;
  assign alloc_way = way_sel;
  assign append_valid = t_valid_reg && append;
  assign append_trk = cam_trk;
  assign append_op = t_op_reg;
  assign append_nibble = t_nibble_reg;
  assign append_value = t_value_reg;
  assign append_tag = t_req_tag_reg;

  assign known_trk = t_trk_reg;
  assign known_nibble = t_nibble_reg;

  assign busy_a_valid = t_valid_reg;
  assign busy_a_set = t_set;
  assign busy_b_valid = d_valid_reg;
  assign busy_b_set = d_set_reg;

  assign d_valid = d_valid_reg;
  assign d_action = d_action_reg;
  assign d_evict = d_evict_reg;
  assign d_maint = d_maint_reg;
  assign d_row = {d_set_reg, d_way_reg};
  assign d_line = d_line_reg;
  assign d_victim_line = d_victim_reg;
  assign d_nibble = d_nibble_reg;
  assign d_value = d_value_reg;
  assign d_req_tag = d_req_tag_reg;

  assign tag_evt_valid = d_evt_valid_reg;
  assign tag_evt_data = d_evt_data_reg;

  wire unused_ok;
  assign unused_ok = &{1'b0, evt_entry[`THB_MTE_DIRTY]};

endmodule
