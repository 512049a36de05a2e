// =============================================================================
// thb_l2_maint_sel.v
// Lines of a probed set that a command takes
// =============================================================================

`include "thb_defs.vh"

module thb_l2_maint_sel #(
    parameter SLICE_ID = 0
) (
    // Command
    input  wire                                       op_all,
    input  wire                                       op_decompress,
    input  wire [ `THB_ADDR_W-`THB_ADDR_LINE_LSB-1:0] start_line,
    input  wire [ `THB_ADDR_W-`THB_ADDR_LINE_LSB-1:0] end_line,
    input  wire [`THB_ADDR_W-`THB_ADDR_BLOCK_LSB-1:0] start_block,
    input  wire [  `THB_ADDR_W-`THB_ADDR_BLOCK_LSB:0] end_block,
    // Probed set
    input  wire [                  `THB_L2_SET_W-1:0] set,
    input  wire [         `THB_L2_WAYS*`THB_TE_W-1:0] entries,
    // Ways to act on, ways to wait for, and the tags of the set
    output reg  [                   `THB_L2_WAYS-1:0] act_ways,
    output reg  [                   `THB_L2_WAYS-1:0] wait_ways,
    output reg  [     `THB_L2_WAYS*`THB_L2_TAG_W-1:0] tags
);

  localparam ADDR_W = `THB_ADDR_W;
  localparam WAYS = `THB_L2_WAYS;
  localparam TAG_W = `THB_L2_TAG_W;
  localparam TE_W = `THB_TE_W;
  localparam SET_W = `THB_L2_SET_W;
  localparam SLICE_W = `THB_SLICE_W;
  localparam SECTORS = `THB_L2_SECTORS;
  localparam LINE_W = ADDR_W - `THB_ADDR_LINE_LSB;
  localparam BLOCK_W = ADDR_W - `THB_ADDR_BLOCK_LSB;
  localparam KB_W = ADDR_W - `THB_ADDR_FOLD_LSB;

  localparam [SLICE_W-1:0] OWN_SLICE = SLICE_ID;

  // ===========================================================================
  // Address of an entry
  // ===========================================================================

  function [SLICE_W-1:0] fold_of;
    input [KB_W-1:0] kb;
    integer pair;
    begin
      fold_of = {SLICE_W{1'b0}};
      for (pair = 0; pair < KB_W; pair = pair + 2) begin
        fold_of = fold_of ^ kb[pair+:2];
      end
    end
  endfunction

  // Line address A[39:7] of a tag entry in a set of this slice
  function [LINE_W-1:0] line_of;
    input [TAG_W-1:0] tag;
    input [SET_W-1:0] set_index;
    reg [KB_W-1:0] kb;
    begin
      kb = {tag[TAG_W-1:1], set_index};
      line_of = {kb, OWN_SLICE ^ fold_of(kb), tag[0]};
    end
  endfunction

  // ===========================================================================
  // Selection
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  reg     [   TE_W-1:0] entry;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [ LINE_W-1:0] line;
  reg     [BLOCK_W-1:0] block;
  reg                   present;
  reg                   dirty;
  reg                   in_range;
  integer               way;

  always @(*) begin
    act_ways = {WAYS{1'b0}};
    wait_ways = {WAYS{1'b0}};
    tags = {WAYS * TAG_W{1'b0}};
    entry = {TE_W{1'b0}};
    line = {LINE_W{1'b0}};
    block = {BLOCK_W{1'b0}};
    present = 1'b0;
    dirty = 1'b0;
    in_range = 1'b0;
    for (way = 0; way < WAYS; way = way + 1) begin
      entry = entries[way*TE_W+:TE_W];
      tags[way*TAG_W+:TAG_W] = entry[`THB_TE_TAG_LSB+:TAG_W];
      line = line_of(entry[`THB_TE_TAG_LSB+:TAG_W], set);
      block = line[LINE_W-1:1];
      present = entry[`THB_TE_PENDING] || (entry[`THB_TE_VALID_LSB+:SECTORS] != {SECTORS{1'b0}});
      dirty = (entry[`THB_TE_DIRTY_LSB+:SECTORS] != {SECTORS{1'b0}});

      // A managed block is taken whole when either of its lines is in range
      if (op_all) begin
        in_range = 1'b1;
      end else if (entry[`THB_TE_MANAGED] || op_decompress) begin
        in_range = (block >= start_block) && ({1'b0, block} < end_block);
      end else begin
        in_range = (line >= start_line) && (line < end_line);
      end
      if (op_decompress) begin
        in_range = in_range && entry[`THB_TE_MANAGED] && (dirty || entry[`THB_TE_PENDING]);
      end

      if (present && in_range) begin
        if (entry[`THB_TE_PENDING]) begin
          wait_ways[way] = 1'b1;
        end else begin
          act_ways[way] = 1'b1;
        end
      end
    end
  end

endmodule
