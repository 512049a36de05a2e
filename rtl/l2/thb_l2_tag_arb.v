// =============================================================================
// thb_l2_tag_arb.v
// Tag pipeline sources, replay buffer and grant
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_arb #(
    parameter OP_W = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    output wire                      init_done,
    output wire [   `THB_L2_SET_W:0] init_ptr,
    // New requests
    input  wire                      s_in_valid,
    output wire                      s_in_ready,
    input  wire [     `THB_WD_W-1:0] s_in_desc,
    input  wire [`THB_L2_WAIT_W-1:0] s_in_entry,
    input  wire                      in_entry_ready,
    input  wire                      in_pair,
    input  wire                      in_pair_ready,
    input  wire                      in_pair_full,
    input  wire                      new_hold,
    // Tracker sources
    input  wire                      fill_cand_valid,
    input  wire [ `THB_L2_TRK_W-1:0] fill_cand_trk,
    input  wire [`THB_L2_WAIT_W-1:0] fill_cand_entry,
    input  wire [ `THB_L2_SET_W-1:0] fill_cand_set,
    input  wire                      fill_cand_none,
    input  wire                      line_cand_valid,
    input  wire [ `THB_L2_TRK_W-1:0] line_cand_trk,
    input  wire [`THB_L2_WAIT_W-1:0] line_cand_entry,
    input  wire [ `THB_L2_SET_W-1:0] line_cand_set,
    input  wire                      line_cand_na,
    input  wire                      park_cand_valid,
    input  wire [ `THB_L2_TRK_W-1:0] park_cand_trk,
    input  wire [`THB_L2_WAIT_W-1:0] park_cand_entry,
    input  wire [ `THB_L2_SET_W-1:0] park_cand_set,
    input  wire                      park_ok,
    output wire                      grant_fill,
    output wire                      grant_line,
    output wire                      grant_park,
    output wire [ `THB_L2_TRK_W-1:0] grant_trk,
    input  wire                      fill_room_ok,
    input  wire                      line_room_ok,
    input  wire                      park_room_ok,
    // Maintenance and sweep sources
    input  wire                      maint_cand_valid,
    input  wire [ `THB_L2_SET_W-1:0] maint_cand_set,
    input  wire                      maint_cand_block,
    input  wire [ `THB_L2_TAG_W-1:0] maint_cand_tag,
    output wire                      grant_maint,
    input  wire                      sweep_active,
    input  wire [   `THB_L2_SET_W:0] sweep_ptr,
    output wire                      sweep_grant,
    // Operations in the pipeline
    input  wire                      kill,
    input  wire                      kill_after_d,
    input  wire                      pair_busy,
    input  wire                      r_valid,
    input  wire [          OP_W-1:0] r_op,
    input  wire                      c_valid,
    input  wire [          OP_W-1:0] c_op,
    input  wire                      d_valid,
    input  wire [          OP_W-1:0] d_op,
    output reg  [        3*OP_W-1:0] kb_reg,
    output reg  [               1:0] kb_count_reg,
    input  wire [               3:0] w_bank_busy,
    input  wire [`THB_L2_MACQ_W-1:0] mac_count,
    input  wire [               3:0] code_count,
    // Grant
    output wire                      a_grant,
    output wire [          OP_W-1:0] a_op
);

  localparam SETS = `THB_L2_SETS;
  localparam SET_W = `THB_L2_SET_W;
  localparam TRK_W = `THB_L2_TRK_W;
  localparam WAIT_W = `THB_L2_WAIT_W;
  localparam MAC_DEPTH = `THB_L2_MAC_DEPTH;
  localparam CODE_DEPTH = 8;

  `include "l2/thb_l2_tag_codes.vh"

  function [1:0] bank_of;
    input [SET_W-1:0] set;
    begin
      bank_of = set[1:0] ^ set[3:2] ^ set[5:4] ^ set[7:6] ^ {1'b0, set[8]};
    end
  endfunction

  function [OP_W-1:0] make_op;
    input [2:0] kind;
    input rd;
    input na;
    input [WAIT_W-1:0] entry;
    input [TRK_W-1:0] trk;
    input [SET_W-1:0] set;
    input blk;
    begin
      make_op = {{`THB_L2_TAG_W{1'b0}}, blk, set, trk, entry, na, rd, kind};
    end
  endfunction

  // ===========================================================================
  // Initialization walk
  // ===========================================================================

  reg [SET_W:0] init_ptr_reg;
  reg           init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_ptr_reg  <= {(SET_W + 1) {1'b0}};
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      init_ptr_reg  <= init_ptr_reg + 1'b1;
      init_done_reg <= (init_ptr_reg == SETS - 1);
    end
  end

  assign init_done = init_done_reg;
  assign init_ptr  = init_ptr_reg;

  // ===========================================================================
  // Kill replay buffer
  // ===========================================================================

  wire              kb_pop;
  reg  [3*OP_W-1:0] kb_next;
  reg  [       1:0] kb_count_next;

  // Squashed operations keep their order ahead of anything still buffered
  always @(*) begin
    kb_next = kb_reg;
    kb_count_next = kb_count_reg;
    if (kill) begin
      kb_next = {3 * OP_W{1'b0}};
      kb_count_next = 2'd0;
      if (!kill_after_d) begin
        kb_next[0+:OP_W] = d_op;
        kb_count_next = 2'd1;
      end
      if (c_valid) begin
        kb_next[kb_count_next*OP_W+:OP_W] = c_op;
        kb_count_next = kb_count_next + 2'd1;
      end
      if (r_valid) begin
        kb_next[kb_count_next*OP_W+:OP_W] = r_op;
        kb_count_next = kb_count_next + 2'd1;
      end
      if (kb_count_reg != 2'd0 && kb_count_next != 2'd3) begin
        kb_next[kb_count_next*OP_W+:OP_W] = kb_reg[0+:OP_W];
        kb_count_next = kb_count_next + 2'd1;
      end
      if (kb_count_reg == 2'd2 && kb_count_next != 2'd3) begin
        kb_next[kb_count_next*OP_W+:OP_W] = kb_reg[OP_W+:OP_W];
        kb_count_next = kb_count_next + 2'd1;
      end
    end else if (kb_pop) begin
      kb_next = {{OP_W{1'b0}}, kb_reg[3*OP_W-1:OP_W]};
      kb_count_next = kb_count_reg - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      kb_count_reg <= 2'd0;
    end else begin
      kb_count_reg <= kb_count_next;
    end
  end

  always @(posedge clk) begin
    kb_reg <= kb_next;
  end

  // ===========================================================================
  // A: arbitration
  // ===========================================================================

  wire             in_line_op;
  wire             in_needs_data;
  wire             new_ok;
  wire [SET_W-1:0] in_set;
  wire             sel_kb;
  wire             sel_fill;
  wire             sel_line;
  wire             sel_park;
  wire             sel_maint;
  wire             sel_sweep;
  wire             sel_new;
  wire             a_valid;
  wire             bank_busy;
  wire             mac_room;
  wire             code_room;
  wire [      4:0] ops_ahead;

  assign in_line_op = (s_in_desc[`THB_WD_OP_MSB:`THB_WD_OP_LSB] == `THB_XOP_READ) ||
      (s_in_desc[`THB_WD_OP_MSB:`THB_WD_OP_LSB] == `THB_XOP_WRITE) ||
      (s_in_desc[`THB_WD_OP_MSB:`THB_WD_OP_LSB] == `THB_XOP_ATOMIC);
  assign in_needs_data = (s_in_desc[`THB_WD_OP_MSB:`THB_WD_OP_LSB] == `THB_XOP_WRITE) ||
      (s_in_desc[`THB_WD_OP_MSB:`THB_WD_OP_LSB] == `THB_XOP_ATOMIC);
  assign in_set = s_in_desc[`THB_WD_ADDR_LSB+`THB_L2_SET_LSB+:SET_W];
  // Both parts of a block write land before the first is decided, so the
  // decide stage can see a whole-block write
  assign new_ok = s_in_valid && !new_hold &&
      (!in_needs_data || (in_entry_ready && (!in_pair || in_pair_ready)));

  // A replayed read or atomic needs response room for its part
  wire fill_go;
  wire line_go;
  wire park_go;

  assign fill_go = fill_cand_valid && fill_room_ok;
  assign line_go = line_cand_valid && line_room_ok;
  assign park_go = park_cand_valid && park_ok && park_room_ok;

  assign sel_kb = (kb_count_reg != 2'd0);
  assign sel_fill = !sel_kb && fill_go;
  assign sel_line = !sel_kb && !fill_go && line_go;
  assign sel_park = !sel_kb && !fill_go && !line_go && park_go;
  assign sel_maint = !sel_kb && !fill_go && !line_go && !park_go && maint_cand_valid;
  assign sel_sweep = !sel_kb && !fill_go && !line_go && !park_go && !maint_cand_valid &&
      sweep_active && !sweep_ptr[SET_W];
  assign sel_new = !sel_kb && !fill_go && !line_go && !park_go && !maint_cand_valid &&
      !(sweep_active && !sweep_ptr[SET_W]) && new_ok;

  assign a_op = sel_kb ? kb_reg[0+:OP_W] : sel_fill ? make_op(
      KIND_FILL, 1'b0, fill_cand_none, fill_cand_entry, fill_cand_trk, fill_cand_set, 1'b0
  ) : sel_line ? make_op(
      KIND_LINE, line_cand_na, line_cand_na, line_cand_entry, line_cand_trk, line_cand_set, 1'b0
  ) : sel_park ? make_op(
      KIND_PARK, 1'b1, 1'b0, park_cand_entry, park_cand_trk, park_cand_set, 1'b0
  ) : sel_maint ? (make_op(
      KIND_MAINT, 1'b1, 1'b0, {WAIT_W{1'b0}}, {TRK_W{1'b0}}, maint_cand_set, maint_cand_block
  ) | {maint_cand_tag, {OP_TAG_LSB{1'b0}}}) : sel_sweep ? make_op(
      KIND_SWEEP, 1'b1, 1'b0, {WAIT_W{1'b0}}, {TRK_W{1'b0}}, sweep_ptr[SET_W-1:0], 1'b0
  ) : make_op(
      KIND_NEW, in_line_op, 1'b0, s_in_entry, {TRK_W{1'b0}}, in_set, in_pair && in_pair_full
  );

  assign a_valid = sel_kb || sel_fill || sel_line || sel_park || sel_maint || sel_sweep || sel_new;

  // The W stage owns its tag bank this cycle
  assign bank_busy = a_op[OP_RD] && w_bank_busy[bank_of(a_op[OP_SET_LSB+:SET_W])];

  // Every operation between A and D may queue one data macro, and so may
  // the held eviction of a pair
  assign ops_ahead = {4'd0, r_valid} + {4'd0, c_valid} + {4'd0, d_valid} + {3'd0, kb_count_reg} +
      {4'd0, pair_busy};
  assign mac_room = ({1'b0, mac_count} + {1'b0, ops_ahead}) < MAC_DEPTH;
  assign code_room = ({1'b0, code_count} + ops_ahead) < CODE_DEPTH;

  assign a_grant = init_done_reg && a_valid && !kill && !bank_busy && mac_room && code_room;
  assign kb_pop = a_grant && sel_kb;

  assign grant_fill = a_grant && sel_fill;
  assign grant_line = a_grant && sel_line;
  assign grant_park = a_grant && sel_park;
  assign grant_trk = sel_fill ? fill_cand_trk : (sel_line ? line_cand_trk : park_cand_trk);
  assign sweep_grant = a_grant && sel_sweep;
  assign grant_maint = a_grant && sel_maint;
  assign s_in_ready = a_grant && sel_new;

  wire unused_ok;
  assign unused_ok = &{1'b0, s_in_desc};

endmodule
