// =============================================================================
// thb_meta_arb.v
// Metadata pipeline source arbitration and tracker compares
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_meta_fields.vh"

module thb_meta_arb #(
    parameter SET_W        = `THB_META_SET_W,
    parameter TRACKERS     = `THB_META_TRACKERS,
    parameter TRK_W        = `THB_META_TRK_W,
    parameter WAIT_ENTRIES = `THB_META_WAIT
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 init_done,
    // Code operations
    input  wire                                 s_code_valid,
    output wire                                 s_code_ready,
    input  wire [           `THB_META_OP_W-1:0] s_code_op,
    input  wire [              `THB_ADDR_W-1:0] s_code_line,
    input  wire [       `THB_META_NIBBLE_W-1:0] s_code_nibble,
    input  wire [             `THB_ZCODE_W-1:0] s_code_value,
    input  wire [          `THB_META_TAG_W-1:0] s_code_tag,
    // Trackers
    input  wire [                 TRACKERS-1:0] trk_active,
    input  wire [TRACKERS*`THB_META_LINE_W-1:0] trk_line_flat,
    input  wire [               TRACKERS*2-1:0] trk_way_flat,
    input  wire [                      TRK_W:0] trk_free_count,
    input  wire [       $clog2(WAIT_ENTRIES):0] wait_free_count,
    input  wire                                 replay_valid,
    input  wire [                    TRK_W-1:0] replay_trk,
    input  wire [           `THB_META_OP_W-1:0] replay_op,
    input  wire [       `THB_META_NIBBLE_W-1:0] replay_nibble,
    input  wire [             `THB_ZCODE_W-1:0] replay_value,
    input  wire [          `THB_META_TAG_W-1:0] replay_tag,
    input  wire                                 fill_valid,
    input  wire [                    TRK_W-1:0] fill_trk,
    input  wire                                 fill_release,
    // Hold slots
    input  wire [                          1:0] hold_valid,
    input  wire [         2*`THB_META_OP_W-1:0] hold_op_flat,
    input  wire [       2*`THB_META_LINE_W-1:0] hold_line_flat,
    input  wire [     2*`THB_META_NIBBLE_W-1:0] hold_nibble_flat,
    input  wire [           2*`THB_ZCODE_W-1:0] hold_value_flat,
    input  wire [        2*`THB_META_TAG_W-1:0] hold_tag_flat,
    // Maintenance walk
    input  wire                                 walk_active,
    input  wire [                    SET_W-1:0] walk_set,
    input  wire [                          1:0] walk_way,
    input  wire [           `THB_META_OP_W-1:0] walk_op,
    input  wire                                 drain,
    // Stages behind arbitration
    input  wire                                 t_valid,
    input  wire                                 t_code,
    input  wire [                    SET_W-1:0] t_set,
    input  wire                                 d_valid,
    input  wire [                    SET_W-1:0] d_set,
    input  wire                                 e_valid,
    output wire                                 new_idle,
    input  wire [                          2:0] resp_free,
    input  wire [                          2:0] queue_free,
    input  wire [                          3:0] pend_free,
    input  wire [                          2:0] tag_evt_free,
    input  wire [                          2:0] data_evt_free,
    // Grants
    output wire                                 grant,
    output wire                                 grant_hold,
    output wire                                 grant_walk,
    output wire                                 hold_pick,
    output wire                                 replay_grant,
    output wire                                 fill_grant,
    output wire [                    TRK_W-1:0] fill_grant_trk,
    // Granted operation
    output reg  [         `THB_META_KIND_W-1:0] a_kind,
    output reg  [           `THB_META_OP_W-1:0] a_op,
    output reg  [         `THB_META_LINE_W-1:0] a_line,
    output reg  [       `THB_META_NIBBLE_W-1:0] a_nibble,
    output reg  [             `THB_ZCODE_W-1:0] a_value,
    output reg  [          `THB_META_TAG_W-1:0] a_req_tag,
    output reg  [                    TRK_W-1:0] a_trk,
    output reg  [                          1:0] a_way,
    output reg  [                 TRACKERS-1:0] a_set_match,
    output reg  [                 TRACKERS-1:0] a_line_match,
    output reg  [                    TRK_W-1:0] a_line_trk
);

  localparam LINE_W = `THB_META_LINE_W;
  localparam OP_W = `THB_META_OP_W;
  localparam NIBBLE_W = `THB_META_NIBBLE_W;
  localparam CODE_W = `THB_ZCODE_W;
  localparam TAG_W = `THB_META_TAG_W;
  localparam WAIT_W = $clog2(WAIT_ENTRIES);
  localparam NEW_W = OP_W + LINE_W + NIBBLE_W + CODE_W + TAG_W;

  // Candidate sources, in priority order
  localparam SOURCES = 7;
  localparam [2:0] SRC_FILL = 3'd0;
  localparam [2:0] SRC_REPLAY = 3'd1;
  localparam [2:0] SRC_HOLD0 = 3'd2;
  localparam [2:0] SRC_HOLD1 = 3'd3;
  localparam [2:0] SRC_WALK = 3'd4;
  localparam [2:0] SRC_QUEUE = 3'd5;
  localparam [2:0] SRC_PORT = 3'd6;

  // ===========================================================================
  // New operation queue
  // ===========================================================================

  // An operation that finds the queue empty goes straight to arbitration and
  // is queued only when it is not granted. Ready is formed from registers
  // alone, so it does not depend on the offered line. It also waits for a
  // free tracker and for empty hold slots, as a grant does.
  wire                queue_valid;
  wire                queue_ready;
  wire [   NEW_W-1:0] queue_head;
  wire                queue_push;
  wire                queue_pop;
  wire [    OP_W-1:0] queue_op;
  wire [  LINE_W-1:0] queue_line;
  wire [NIBBLE_W-1:0] queue_nibble;
  wire [  CODE_W-1:0] queue_value;
  wire [   TAG_W-1:0] queue_tag;
  wire [  LINE_W-1:0] port_line;
  wire                code_room;
  wire                new_valid;
  wire                new_ok;
  wire                grant_new;

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(NEW_W),
      .DEPTH(2)
  ) u_new_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_push),
      .s_ready(queue_ready),
      .s_data ({s_code_op, port_line, s_code_nibble, s_code_value, s_code_tag}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign port_line = s_code_line[`THB_ADDR_W-1:6];
  assign {queue_op, queue_line, queue_nibble, queue_value, queue_tag} = queue_head;

  // A FLUSH or INVALIDATE first finishes the operations accepted before it,
  // so the code port is closed until the walk starts
  assign s_code_ready = init_done && queue_ready && code_room && (hold_valid == 2'b00) && !drain;
  assign new_valid = queue_valid || (s_code_valid && !drain);
  assign queue_push = s_code_valid && s_code_ready && (queue_valid || !grant_new);
  assign queue_pop = grant_new && queue_valid;
  assign new_idle = !queue_valid;

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  wire [SET_W-1:0] fill_set;
  wire [SET_W-1:0] new_set;
  wire [      1:0] inflight;
  wire             room;
  wire [      1:0] hold_slot_ok;
  wire             hold_ok;
  wire             fill_ok;
  wire             walk_ok;
  wire             grant_fill;
  wire             grant_replay;
  reg              fill_issued_reg;

  assign fill_set = trk_line_flat[fill_trk*LINE_W+2+:SET_W];
  assign new_set = queue_valid ? queue_line[2+:SET_W] : port_line[2+:SET_W];

  // Every operation between A and E may push one response, one write-back
  // and one event of each kind, so a grant needs room for all of them.
  assign inflight = {1'b0, t_valid} + {1'b0, d_valid} + {1'b0, e_valid};
  assign room = ({1'b0, resp_free} > {2'b00, inflight}) &&
      ({1'b0, queue_free} > {2'b00, inflight}) &&
      (pend_free > {2'b00, inflight}) &&
      ({1'b0, tag_evt_free} > {2'b00, inflight}) &&
      ({1'b0, data_evt_free} > {2'b00, inflight});

  assign code_room = (trk_free_count > {{TRK_W{1'b0}}, t_code}) &&
      (wait_free_count > {{WAIT_W{1'b0}}, t_code});

  function automatic set_free(input [SET_W-1:0] set);
    set_free = !(t_valid && (t_set == set)) && !(d_valid && (d_set == set));
  endfunction

  assign fill_ok = fill_valid && !fill_issued_reg && set_free(fill_set);
  assign hold_slot_ok[0] = hold_valid[0] && code_room && set_free(hold_line_flat[2+:SET_W]);
  assign hold_slot_ok[1] = hold_valid[1] && code_room && set_free(hold_line_flat[LINE_W+2+:SET_W]);
  assign hold_ok = |hold_slot_ok;
  assign hold_pick = !hold_slot_ok[0];
  assign walk_ok = walk_active && set_free(walk_set);
  assign new_ok = new_valid && (hold_valid == 2'b00) && code_room && set_free(new_set);

  assign grant_fill = init_done && room && fill_ok;
  assign grant_replay = init_done && room && !fill_ok && replay_valid;
  assign grant_hold = init_done && room && !fill_ok && !replay_valid && hold_ok;
  assign grant_walk = init_done && room && !fill_ok && !replay_valid && !hold_ok && walk_ok;
  assign grant_new = init_done && room && !fill_ok && !replay_valid && !hold_ok && !walk_ok &&
      new_ok;
  assign grant = grant_fill || grant_replay || grant_hold || grant_walk || grant_new;

  assign replay_grant = grant_replay;
  assign fill_grant = grant_fill;
  assign fill_grant_trk = fill_trk;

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
  // Tracker compares of every source
  // ===========================================================================

  // Each source line is compared with the trackers in parallel with the
  // arbitration, and the grant only selects among the results. The code port
  // and the queue head are compared separately so that no mux sits in front
  // of the compares.
  wire [SOURCES*LINE_W-1:0] source_line;
  reg [SOURCES*TRACKERS-1:0] source_set_match;
  reg [SOURCES*TRACKERS-1:0] source_line_match;
  reg [SOURCES*TRK_W-1:0] source_line_trk;
  integer source;
  integer index;

  assign source_line[SRC_FILL*LINE_W+:LINE_W]   = trk_line_flat[fill_trk*LINE_W+:LINE_W];
  assign source_line[SRC_REPLAY*LINE_W+:LINE_W] = trk_line_flat[replay_trk*LINE_W+:LINE_W];
  assign source_line[SRC_HOLD0*LINE_W+:LINE_W]  = hold_line_flat[0+:LINE_W];
  assign source_line[SRC_HOLD1*LINE_W+:LINE_W]  = hold_line_flat[LINE_W+:LINE_W];
  assign source_line[SRC_WALK*LINE_W+:LINE_W]   = {{(LINE_W - SET_W - 2) {1'b0}}, walk_set, 2'd0};
  assign source_line[SRC_QUEUE*LINE_W+:LINE_W]  = queue_line;
  assign source_line[SRC_PORT*LINE_W+:LINE_W]   = port_line;

  always @(*) begin
    source_set_match  = {(SOURCES * TRACKERS) {1'b0}};
    source_line_match = {(SOURCES * TRACKERS) {1'b0}};
    source_line_trk   = {(SOURCES * TRK_W) {1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      for (index = 0; index < TRACKERS; index = index + 1) begin
        source_set_match[source*TRACKERS+index] = trk_active[index] &&
            (trk_line_flat[index*LINE_W+2+:SET_W] == source_line[source*LINE_W+2+:SET_W]);
        source_line_match[source*TRACKERS+index] = trk_active[index] &&
            (trk_line_flat[index*LINE_W+:LINE_W] == source_line[source*LINE_W+:LINE_W]);
        if (source_line_match[source*TRACKERS+index]) begin
          source_line_trk[source*TRK_W+:TRK_W] = index[TRK_W-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Source mux
  // ===========================================================================

  reg [2:0] pick;

  always @(*) begin
    if (fill_ok) begin
      pick = SRC_FILL;
    end else if (replay_valid) begin
      pick = SRC_REPLAY;
    end else if (hold_ok) begin
      pick = hold_pick ? SRC_HOLD1 : SRC_HOLD0;
    end else if (walk_ok) begin
      pick = SRC_WALK;
    end else if (queue_valid) begin
      pick = SRC_QUEUE;
    end else begin
      pick = SRC_PORT;
    end
  end

  always @(*) begin
    a_kind       = `THB_META_KIND_CODE;
    a_op         = queue_valid ? queue_op : s_code_op;
    a_line       = source_line[pick*LINE_W+:LINE_W];
    a_nibble     = queue_valid ? queue_nibble : s_code_nibble;
    a_value      = queue_valid ? queue_value : s_code_value;
    a_req_tag    = queue_valid ? queue_tag : s_code_tag;
    a_trk        = replay_trk;
    a_way        = trk_way_flat[replay_trk*2+:2];
    a_set_match  = source_set_match[pick*TRACKERS+:TRACKERS];
    a_line_match = source_line_match[pick*TRACKERS+:TRACKERS];
    a_line_trk   = source_line_trk[pick*TRK_W+:TRK_W];
    if (fill_ok) begin
      a_kind = `THB_META_KIND_FILL;
      a_trk  = fill_trk;
      a_way  = trk_way_flat[fill_trk*2+:2];
    end else if (replay_valid) begin
      a_kind    = `THB_META_KIND_REPLAY;
      a_op      = replay_op;
      a_nibble  = replay_nibble;
      a_value   = replay_value;
      a_req_tag = replay_tag;
    end else if (hold_ok) begin
      a_op      = hold_op_flat[hold_pick*OP_W+:OP_W];
      a_nibble  = hold_nibble_flat[hold_pick*NIBBLE_W+:NIBBLE_W];
      a_value   = hold_value_flat[hold_pick*CODE_W+:CODE_W];
      a_req_tag = hold_tag_flat[hold_pick*TAG_W+:TAG_W];
    end else if (walk_ok) begin
      a_kind = `THB_META_KIND_MAINT;
      a_op   = walk_op;
      a_way  = walk_way;
    end
  end

  wire unused_ok;
  assign unused_ok = &{1'b0, s_code_line[5:0]};

endmodule
