// =============================================================================
// thb_meta_pipe.v
// Metadata tag pipeline from arbitration to decide
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_meta_fields.vh"

module thb_meta_pipe (
    input  wire                                           clk,
    input  wire                                           rst_n,
    // Code operations
    input  wire                                           s_code_valid,
    output wire                                           s_code_ready,
    input  wire [                     `THB_META_OP_W-1:0] s_code_op,
    input  wire [                        `THB_ADDR_W-1:0] s_code_line,
    input  wire [                 `THB_META_NIBBLE_W-1:0] s_code_nibble,
    input  wire [                       `THB_ZCODE_W-1:0] s_code_value,
    input  wire [                    `THB_META_TAG_W-1:0] s_code_tag,
    // Maintenance
    input  wire                                           s_maint_valid,
    output wire                                           s_maint_ready,
    input  wire [                  `THB_META_MAINT_W-1:0] s_maint_op,
    output wire                                           m_maint_done,
    output wire                                           init_done,
    // Trackers
    input  wire [                 `THB_META_TRACKERS-1:0] trk_active,
    input  wire [`THB_META_TRACKERS*`THB_META_LINE_W-1:0] trk_line_flat,
    input  wire [               `THB_META_TRACKERS*2-1:0] trk_way_flat,
    input  wire [                      `THB_META_TRK_W:0] trk_free_count,
    input  wire [               $clog2(`THB_META_WAIT):0] wait_free_count,
    output wire                                           alloc_valid,
    output wire [                   `THB_META_LINE_W-1:0] alloc_line,
    output wire [                                    1:0] alloc_way,
    output wire                                           append_valid,
    output wire [                    `THB_META_TRK_W-1:0] append_trk,
    output wire [                     `THB_META_OP_W-1:0] append_op,
    output wire [                 `THB_META_NIBBLE_W-1:0] append_nibble,
    output wire [                       `THB_ZCODE_W-1:0] append_value,
    output wire [                    `THB_META_TAG_W-1:0] append_tag,
    output wire                                           busy_a_valid,
    output wire [                    `THB_META_SET_W-1:0] busy_a_set,
    output wire                                           busy_b_valid,
    output wire [                    `THB_META_SET_W-1:0] busy_b_set,
    input  wire                                           replay_valid,
    input  wire [                    `THB_META_TRK_W-1:0] replay_trk,
    input  wire [                     `THB_META_OP_W-1:0] replay_op,
    input  wire [                 `THB_META_NIBBLE_W-1:0] replay_nibble,
    input  wire [                       `THB_ZCODE_W-1:0] replay_value,
    input  wire [                    `THB_META_TAG_W-1:0] replay_tag,
    output wire                                           replay_grant,
    output wire                                           fill_grant,
    output wire [                    `THB_META_TRK_W-1:0] fill_grant_trk,
    // Fill buffer
    input  wire                                           fill_valid,
    input  wire [                    `THB_META_TRK_W-1:0] fill_trk,
    input  wire                                           fill_release,
    // Room behind the pipeline
    input  wire [                                    2:0] resp_free,
    input  wire [                                    2:0] queue_free,
    input  wire [                                    3:0] pend_free,
    input  wire [                                    2:0] tag_evt_free,
    input  wire [                                    2:0] data_evt_free,
    input  wire                                           maint_busy,
    // Data stage command
    output wire                                           d_valid,
    output wire [                    `THB_META_ACT_W-1:0] d_action,
    output wire                                           d_evict,
    output wire                                           d_maint,
    output wire [                    `THB_META_ROW_W-1:0] d_row,
    output wire [                   `THB_META_LINE_W-1:0] d_line,
    output wire [                   `THB_META_LINE_W-1:0] d_victim_line,
    output wire [                 `THB_META_NIBBLE_W-1:0] d_nibble,
    output wire [                       `THB_ZCODE_W-1:0] d_value,
    output wire [                    `THB_META_TAG_W-1:0] d_req_tag,
    // Tag error events
    output wire                                           tag_evt_valid,
    output wire [                         `THB_EVT_W-1:0] tag_evt_data
);

  // ===========================================================================
  // Fields and states
  // ===========================================================================

  localparam TRACKERS = `THB_META_TRACKERS;
  localparam TRK_W = `THB_META_TRK_W;
  localparam WAYS = `THB_META_WAYS;
  localparam SETS = `THB_META_SETS;
  localparam SET_W = `THB_META_SET_W;
  localparam LINE_W = `THB_META_LINE_W;
  localparam TE_W = `THB_MTE_W;
  localparam TE_TAG_W = `THB_MTE_TAG_W;
  localparam CHECK_W = `THB_MTE_CHECK_W;
  localparam CODED_W = `THB_MTE_CODED_W;
  localparam OP_W = `THB_META_OP_W;
  localparam NIBBLE_W = `THB_META_NIBBLE_W;
  localparam CODE_W = `THB_ZCODE_W;
  localparam TAG_W = `THB_META_TAG_W;
  localparam KIND_W = `THB_META_KIND_W;
  localparam ACT_W = `THB_META_ACT_W;
  localparam MAINT_W = `THB_META_MAINT_W;
  localparam WALK_W = SET_W + 2;
  localparam WAIT_W = $clog2(`THB_META_WAIT);

  localparam MSTATE_W = 2;
  localparam [MSTATE_W-1:0] M_IDLE = 2'd0;
  localparam [MSTATE_W-1:0] M_WALK = 2'd1;
  localparam [MSTATE_W-1:0] M_FINISH = 2'd2;

  localparam integer LAST_SET_VALUE = SETS - 1;
  localparam integer LAST_WALK_VALUE = SETS * WAYS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_VALUE[SET_W-1:0];
  localparam [WALK_W-1:0] LAST_WALK = LAST_WALK_VALUE[WALK_W-1:0];

  // ===========================================================================
  // Declarations
  // ===========================================================================

  integer                  index;

  // Init and maintenance
  reg                      init_done_reg;
  reg     [     SET_W-1:0] init_set_reg;
  reg     [  MSTATE_W-1:0] maint_state_reg;
  reg     [   MAINT_W-1:0] maint_op_reg;
  reg     [    WALK_W-1:0] walk_reg;
  reg                      maint_done_reg;

  // Hold slots for misses with no free way
  reg     [           1:0] hold_valid_reg;
  reg     [      OP_W-1:0] hold_op_reg      [     0:1];
  reg     [    LINE_W-1:0] hold_line_reg    [     0:1];
  reg     [  NIBBLE_W-1:0] hold_nibble_reg  [     0:1];
  reg     [    CODE_W-1:0] hold_value_reg   [     0:1];
  reg     [     TAG_W-1:0] hold_tag_reg     [     0:1];
  reg                      t_from_hold_reg;
  reg                      t_hold_slot_reg;

  // T stage
  reg                      t_valid_reg;
  reg     [    KIND_W-1:0] t_kind_reg;
  reg     [      OP_W-1:0] t_op_reg;
  reg     [    LINE_W-1:0] t_line_reg;
  reg     [  NIBBLE_W-1:0] t_nibble_reg;
  reg     [    CODE_W-1:0] t_value_reg;
  reg     [     TAG_W-1:0] t_req_tag_reg;
  reg     [     TRK_W-1:0] t_trk_reg;
  reg     [           1:0] t_way_reg;
  reg     [  TRACKERS-1:0] t_set_match_reg;
  reg     [  TRACKERS-1:0] t_line_match_reg;
  reg     [     TRK_W-1:0] t_line_trk_reg;

  // D stage
  reg                      d_valid_reg;
  reg     [     ACT_W-1:0] d_action_reg;
  reg                      d_evict_reg;
  reg                      d_maint_reg;
  reg     [     SET_W-1:0] d_set_reg;
  reg     [           1:0] d_way_reg;
  reg     [    LINE_W-1:0] d_line_reg;
  reg     [    LINE_W-1:0] d_victim_reg;
  reg     [  NIBBLE_W-1:0] d_nibble_reg;
  reg     [    CODE_W-1:0] d_value_reg;
  reg     [     TAG_W-1:0] d_req_tag_reg;
  reg     [      WAYS-1:0] d_tag_we_reg;
  reg     [      TE_W-1:0] d_entry_reg      [0:WAYS-1];
  reg                      d_evt_valid_reg;
  reg     [`THB_EVT_W-1:0] d_evt_data_reg;

  // E stage occupancy
  reg                      e_valid_reg;
  reg                      e_maint_reg;

  // Pseudo-LRU, node 0 picks the pair, nodes 1 and 2 the way
  reg     [           2:0] lru_reg          [0:SETS-1];

  // Arbitration
  wire    [     SET_W-1:0] fill_set;
  wire    [     SET_W-1:0] new_set;
  wire    [     SET_W-1:0] walk_set;
  wire    [           1:0] inflight;
  wire                     room;
  wire                     code_room;
  wire                     t_code;
  wire                     fill_ok;
  wire    [           1:0] hold_slot_ok;
  wire                     hold_ok;
  wire                     hold_pick;
  wire                     hold_free_slot;
  wire                     walk_ok;
  wire                     new_ok;
  wire                     grant_fill;
  wire                     grant_replay;
  wire                     grant_hold;
  wire                     grant_walk;
  wire                     grant_new;
  wire                     grant;
  wire                     new_valid;
  wire    [      OP_W-1:0] new_op;
  wire    [    LINE_W-1:0] new_line;
  wire    [  NIBBLE_W-1:0] new_nibble;
  wire    [    CODE_W-1:0] new_value;
  wire    [     TAG_W-1:0] new_req_tag;
  reg     [    KIND_W-1:0] a_kind;
  reg     [      OP_W-1:0] a_op;
  reg     [    LINE_W-1:0] a_line;
  reg     [  NIBBLE_W-1:0] a_nibble;
  reg     [    CODE_W-1:0] a_value;
  reg     [     TAG_W-1:0] a_req_tag;
  reg     [     TRK_W-1:0] a_trk;
  reg     [           1:0] a_way;
  reg     [  TRACKERS-1:0] a_set_match;
  reg     [  TRACKERS-1:0] a_line_match;
  reg     [     TRK_W-1:0] a_line_trk;
  reg                      fill_issued_reg;

  // Tag check
  wire    [   CODED_W-1:0] tag_rd_data      [0:WAYS-1];
  wire    [   CODED_W-1:0] tag_wr_data      [0:WAYS-1];
  wire    [      TE_W-1:0] entry            [0:WAYS-1];
  wire    [   CHECK_W-1:0] syndrome         [0:WAYS-1];
  wire    [      WAYS-1:0] single;
  wire    [      WAYS-1:0] double;
  wire    [      WAYS-1:0] usable;
  wire    [      WAYS-1:0] dirty;
  wire    [      WAYS-1:0] hit;
  reg     [      WAYS-1:0] pending;
  reg                      cam_hit;
  reg     [     TRK_W-1:0] cam_trk;
  wire    [     SET_W-1:0] t_set;
  wire    [  TE_TAG_W-1:0] t_tag;
  wire    [           2:0] t_lru;
  wire    [           1:0] lru_way;
  wire    [           1:0] hit_way;
  reg     [           1:0] victim_way;
  reg                      victim_found;

  // Decide
  reg     [     ACT_W-1:0] action;
  reg     [           1:0] way_sel;
  reg                      evict;
  reg                      own_we;
  reg     [      TE_W-1:0] own_entry;
  reg                      alloc;
  reg                      append;
  reg                      hold;
  reg                      touch;
  reg     [      WAYS-1:0] tag_we;
  reg     [      TE_W-1:0] tag_entry        [0:WAYS-1];
  reg                      evt_valid;
  reg     [   CHECK_W-1:0] evt_syndrome;

  // ===========================================================================
  // New operation queue
  // ===========================================================================

  // An operation that finds the queue empty goes straight to arbitration and
  // is queued only when it is not granted. Ready is formed from registers
  // alone, so it does not depend on the offered line. It also waits for a
  // free tracker and for empty hold slots, as a grant does.
  localparam NEW_W = OP_W + LINE_W + NIBBLE_W + CODE_W + TAG_W;

  wire             queue_valid;
  wire             queue_ready;
  wire [NEW_W-1:0] queue_head;
  wire             queue_push;
  wire             queue_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(NEW_W),
      .DEPTH(2)
  ) u_new_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_push),
      .s_ready(queue_ready),
      .s_data ({s_code_op, s_code_line[`THB_ADDR_W-1:6], s_code_nibble, s_code_value, s_code_tag}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s_code_ready = init_done_reg && queue_ready && code_room && (hold_valid_reg == 2'b00);
  assign new_valid = queue_valid || s_code_valid;
  assign {new_op, new_line, new_nibble, new_value, new_req_tag} = queue_valid ? queue_head :
      {s_code_op, s_code_line[`THB_ADDR_W-1:6], s_code_nibble, s_code_value, s_code_tag};
  assign queue_push = s_code_valid && s_code_ready && (queue_valid || !grant_new);
  assign queue_pop = grant_new && queue_valid;

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  assign fill_set = trk_line_flat[fill_trk*LINE_W+2+:SET_W];
  assign new_set = new_line[7:2];
  assign walk_set = walk_reg[WALK_W-1:2];

  // Every operation between A and E may push one response, one write-back
  // and one event of each kind, so a grant needs room for all of them.
  assign inflight = {1'b0, t_valid_reg} + {1'b0, d_valid_reg} + {1'b0, e_valid_reg};
  assign room = ({1'b0, resp_free} > {2'b00, inflight}) &&
      ({1'b0, queue_free} > {2'b00, inflight}) &&
      (pend_free > {2'b00, inflight}) &&
      ({1'b0, tag_evt_free} > {2'b00, inflight}) &&
      ({1'b0, data_evt_free} > {2'b00, inflight});

  assign t_code = t_valid_reg && (t_kind_reg == `THB_META_KIND_CODE);
  assign code_room = (trk_free_count > {{TRK_W{1'b0}}, t_code}) &&
      (wait_free_count > {{WAIT_W{1'b0}}, t_code});

  function automatic set_free(input [SET_W-1:0] set);
    set_free = !(t_valid_reg && (t_line_reg[7:2] == set)) && !(d_valid_reg && (d_set_reg == set));
  endfunction

  assign fill_ok = fill_valid && !fill_issued_reg && set_free(fill_set);
  assign hold_slot_ok[0] = hold_valid_reg[0] && code_room && set_free(hold_line_reg[0][7:2]);
  assign hold_slot_ok[1] = hold_valid_reg[1] && code_room && set_free(hold_line_reg[1][7:2]);
  assign hold_ok = |hold_slot_ok;
  assign hold_pick = !hold_slot_ok[0];
  assign walk_ok = (maint_state_reg == M_WALK) && set_free(walk_set);
  assign new_ok = new_valid && (hold_valid_reg == 2'b00) && code_room && set_free(new_set);

  assign grant_fill = init_done_reg && room && fill_ok;
  assign grant_replay = init_done_reg && room && !fill_ok && replay_valid;
  assign grant_hold = init_done_reg && room && !fill_ok && !replay_valid && hold_ok;
  assign grant_walk = init_done_reg && room && !fill_ok && !replay_valid && !hold_ok && walk_ok;
  assign grant_new = init_done_reg && room && !fill_ok && !replay_valid && !hold_ok && !walk_ok &&
      new_ok;
  assign grant = grant_fill || grant_replay || grant_hold || grant_walk || grant_new;

  assign replay_grant = grant_replay;
  assign fill_grant = grant_fill;
  assign fill_grant_trk = fill_trk;

  // Source mux
  always @(*) begin
    a_kind    = `THB_META_KIND_CODE;
    a_op      = new_op;
    a_line    = new_line;
    a_nibble  = new_nibble;
    a_value   = new_value;
    a_req_tag = new_req_tag;
    a_trk     = replay_trk;
    a_way     = trk_way_flat[replay_trk*2+:2];
    if (fill_ok) begin
      a_kind = `THB_META_KIND_FILL;
      a_line = trk_line_flat[fill_trk*LINE_W+:LINE_W];
      a_trk  = fill_trk;
      a_way  = trk_way_flat[fill_trk*2+:2];
    end else if (replay_valid) begin
      a_kind    = `THB_META_KIND_REPLAY;
      a_op      = replay_op;
      a_line    = trk_line_flat[replay_trk*LINE_W+:LINE_W];
      a_nibble  = replay_nibble;
      a_value   = replay_value;
      a_req_tag = replay_tag;
    end else if (hold_ok) begin
      a_op      = hold_op_reg[hold_pick];
      a_line    = hold_line_reg[hold_pick];
      a_nibble  = hold_nibble_reg[hold_pick];
      a_value   = hold_value_reg[hold_pick];
      a_req_tag = hold_tag_reg[hold_pick];
    end else if (walk_ok) begin
      a_kind = `THB_META_KIND_MAINT;
      a_op   = maint_op_reg;
      a_line = {{(LINE_W - SET_W - 2) {1'b0}}, walk_set, 2'd0};
      a_way  = walk_reg[1:0];
    end
  end

  // Trackers of the granted set and line
  always @(*) begin
    a_line_trk = {TRK_W{1'b0}};
    for (index = 0; index < TRACKERS; index = index + 1) begin
      a_set_match[index]  = trk_active[index] &&
          (trk_line_flat[index*LINE_W+2+:SET_W] == a_line[7:2]);
      a_line_match[index] = trk_active[index] && (trk_line_flat[index*LINE_W+:LINE_W] == a_line);
      if (a_line_match[index]) begin
        a_line_trk = index[TRK_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_issued_reg <= 1'b0;
    end else if (grant_fill) begin
      fill_issued_reg <= 1'b1;
    end else if (fill_release) begin
      fill_issued_reg <= 1'b0;
    end
  end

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
          .wr_en  (!init_done_reg || d_tag_we_reg[way]),
          .wr_addr(init_done_reg ? d_set_reg : init_set_reg),
          .wr_data(tag_wr_data[way]),
          .rd_en  (grant),
          .rd_addr(a_line[7:2]),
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

      assign tag_wr_data[way] = init_done_reg ? {check, d_entry_reg[way]} : {CODED_W{1'b0}};

      thb_secded_dec #(
          .DATA_W (TE_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      (tag_rd_data[way][TE_W-1:0]),
          .check     (tag_rd_data[way][CODED_W-1:TE_W]),
          .data_out  (entry[way]),
          .check_out (),
          .syndrome  (syndrome[way]),
          .err_single(single[way]),
          .err_double(double[way])
      );

      assign usable[way] = entry[way][`THB_MTE_VALID] && !double[way];
      assign dirty[way] = entry[way][`THB_MTE_DIRTY];
      assign hit[way] = usable[way] && (entry[way][`THB_MTE_TAG_MSB:`THB_MTE_TAG_LSB] == t_tag);
    end
  endgenerate

  // ===========================================================================
  // Tag check
  // ===========================================================================

  assign t_set   = t_line_reg[7:2];
  assign t_tag   = {t_line_reg[LINE_W-1:8], t_line_reg[1:0]};
  assign t_lru   = lru_reg[t_set];
  assign lru_way = t_lru[0] ? {1'b1, t_lru[2]} : {1'b0, t_lru[1]};
  assign hit_way = hit[1] ? 2'd1 : hit[2] ? 2'd2 : hit[3] ? 2'd3 : 2'd0;

  // Tracker match and pending ways, from the matches found in A. The set
  // interlock keeps any tracker of this set from being allocated between A
  // and T, but one can retire meanwhile, so every match is masked again with
  // the trackers still active.
  always @(*) begin
    pending = {WAYS{1'b0}};
    for (index = 0; index < TRACKERS; index = index + 1) begin
      if (t_set_match_reg[index] && trk_active[index]) begin
        pending[trk_way_flat[index*2+:2]] = 1'b1;
      end
    end
    cam_hit = |(t_line_match_reg & trk_active);
    cam_trk = t_line_trk_reg;
  end

  // The victim is the lowest free way, else the pseudo-LRU way, else the
  // lowest way that no tracker owns
  always @(*) begin
    victim_found = 1'b1;
    victim_way   = 2'd0;
    if ((~pending & ~usable) != {WAYS{1'b0}}) begin
      victim_way = !(pending[0] || usable[0]) ? 2'd0 :
                   !(pending[1] || usable[1]) ? 2'd1 :
                   !(pending[2] || usable[2]) ? 2'd2 : 2'd3;
    end else if (!pending[lru_way]) begin
      victim_way = lru_way;
    end else if (~pending != {WAYS{1'b0}}) begin
      victim_way = !pending[0] ? 2'd0 : !pending[1] ? 2'd1 : !pending[2] ? 2'd2 : 2'd3;
    end else begin
      victim_found = 1'b0;
    end
  end

  // ===========================================================================
  // Decide
  // ===========================================================================

  always @(*) begin
    action    = `THB_META_ACT_NONE;
    way_sel   = t_way_reg;
    evict     = 1'b0;
    own_we    = 1'b0;
    own_entry = {t_tag, 1'b1, 1'b1};
    alloc     = 1'b0;
    append    = 1'b0;
    hold      = 1'b0;
    touch     = 1'b0;

    case (t_kind_reg)
      `THB_META_KIND_CODE: begin
        if (cam_hit) begin
          append = 1'b1;
        end else if (hit != {WAYS{1'b0}}) begin
          way_sel = hit_way;
          touch   = 1'b1;
          case (t_op_reg)
            `THB_META_OP_READ:  action = `THB_META_ACT_READ;
            `THB_META_OP_WRITE: action = `THB_META_ACT_WRITE;
            default:            action = `THB_META_ACT_CLEAR;
          endcase
          own_we = (t_op_reg != `THB_META_OP_READ) && !dirty[hit_way];
        end else if (!victim_found) begin
          hold = 1'b1;
        end else begin
          way_sel = victim_way;
          touch   = 1'b1;
          evict   = usable[victim_way] && dirty[victim_way];
          own_we  = 1'b1;
          if (t_op_reg == `THB_META_OP_CLEAR) begin
            action = `THB_META_ACT_CLEAR;
          end else begin
            alloc     = 1'b1;
            append    = 1'b1;
            own_entry = {t_tag, 1'b0, 1'b0};
          end
        end
      end

      // A replay always finds its line on the tracker's way. A READ rewrites
      // the entry only after a double-bit error, and then marks it dirty,
      // because the lost dirty bit cannot be told from a clean one.
      `THB_META_KIND_REPLAY: begin
        touch = 1'b1;
        case (t_op_reg)
          `THB_META_OP_READ:  action = `THB_META_ACT_READ;
          `THB_META_OP_WRITE: action = `THB_META_ACT_WRITE;
          default:            action = `THB_META_ACT_CLEAR;
        endcase
        own_we = double[t_way_reg] ||
            ((t_op_reg != `THB_META_OP_READ) && !(usable[t_way_reg] && dirty[t_way_reg]));
      end

      `THB_META_KIND_FILL: begin
        action    = `THB_META_ACT_FILL;
        own_we    = 1'b1;
        own_entry = {t_tag, 1'b0, 1'b1};
      end

      // Ways that a tracker owns are left to it
      default: begin
        if (!pending[t_way_reg]) begin
          if (t_op_reg == `THB_META_MAINT_FLUSH) begin
            evict     = usable[t_way_reg] && dirty[t_way_reg];
            own_we    = evict;
            own_entry = {entry[t_way_reg][`THB_MTE_TAG_MSB:`THB_MTE_TAG_LSB], 1'b0, 1'b1};
          end else begin
            own_we    = 1'b1;
            own_entry = {TE_W{1'b0}};
          end
        end
      end
    endcase
  end

  // Own way and every corrected or dropped way
  always @(*) begin
    evt_valid    = 1'b0;
    evt_syndrome = {CHECK_W{1'b0}};
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      tag_we[index]    = single[index] || double[index];
      tag_entry[index] = double[index] ? {TE_W{1'b0}} : entry[index];
      if (own_we && (way_sel == index[1:0])) begin
        tag_we[index]    = 1'b1;
        tag_entry[index] = own_entry;
      end
      if (single[index] || double[index]) begin
        evt_valid    = 1'b1;
        evt_syndrome = syndrome[index];
      end
    end
  end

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
          entry[way_sel][`THB_MTE_TAG_MSB:`THB_MTE_TAG_LSB+2],
          t_set,
          entry[way_sel][`THB_MTE_TAG_LSB+1:`THB_MTE_TAG_LSB]
        };
        d_nibble_reg <= t_nibble_reg;
        d_value_reg <= t_value_reg;
        d_req_tag_reg <= t_req_tag_reg;
        d_evt_data_reg <= {
          {(`THB_EVT_SYN_MSB - `THB_EVT_SYN_LSB + 1 - CHECK_W) {1'b0}},
          evt_syndrome,
          t_line_reg,
          6'd0,
          `THB_EVT_META_TAG,
          (double != {WAYS{1'b0}})
        };
        for (index = 0; index < WAYS; index = index + 1) begin
          d_entry_reg[index] <= tag_entry[index];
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
  // Init walk and maintenance
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg   <= 1'b0;
      init_set_reg    <= {SET_W{1'b0}};
      maint_state_reg <= M_IDLE;
      maint_op_reg    <= {MAINT_W{1'b0}};
      walk_reg        <= {WALK_W{1'b0}};
      maint_done_reg  <= 1'b0;
    end else begin
      if (!init_done_reg) begin
        init_set_reg <= init_set_reg + 1'b1;
        if (init_set_reg == LAST_SET) begin
          init_done_reg <= 1'b1;
        end
      end

      maint_done_reg <= 1'b0;
      case (maint_state_reg)
        M_IDLE: begin
          if (s_maint_valid && init_done_reg) begin
            maint_op_reg <= s_maint_op;
            walk_reg     <= {WALK_W{1'b0}};
            if ((s_maint_op == `THB_META_MAINT_FLUSH) || (s_maint_op == `THB_META_MAINT_INVAL)) begin
              maint_state_reg <= M_WALK;
            end else begin
              maint_state_reg <= M_FINISH;
            end
          end
        end
        M_WALK: begin
          if (grant_walk) begin
            walk_reg <= walk_reg + 1'b1;
            if (walk_reg == LAST_WALK) begin
              maint_state_reg <= M_FINISH;
            end
          end
        end
        default: begin
          if (!(t_valid_reg && (t_kind_reg == `THB_META_KIND_MAINT)) &&
              !(d_valid_reg && d_maint_reg) && !e_maint_reg && !maint_busy) begin
            maint_state_reg <= M_IDLE;
            maint_done_reg  <= 1'b1;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign s_maint_ready = init_done_reg && (maint_state_reg == M_IDLE);
  assign m_maint_done = maint_done_reg;
  assign init_done = init_done_reg;

  assign alloc_valid = t_valid_reg && alloc;
  assign alloc_line = t_line_reg;
  assign alloc_way = way_sel;
  assign append_valid = t_valid_reg && append;
  assign append_trk = cam_trk;
  assign append_op = t_op_reg;
  assign append_nibble = t_nibble_reg;
  assign append_value = t_value_reg;
  assign append_tag = t_req_tag_reg;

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
  assign unused_ok = &{1'b0, s_code_line[5:0], t_trk_reg};

endmodule
