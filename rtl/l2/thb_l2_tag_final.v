// =============================================================================
// thb_l2_tag_final.v
// Final tag entries of a tracker's line
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_final (
    input  wire                   amo_l2,
    input  wire                   cur_gen,
    input  wire [            3:0] eff_full,
    input  wire [            3:0] eff_touched,
    input  wire [            3:0] full,
    input  wire                   is_write,
    input  wire [            2:0] kind,
    input  wire                   na_line,
    input  wire [`THB_ADDR_W-1:0] req_addr,
    input  wire                   syscoh,
    input  wire [  `THB_TI_W-1:0] ti,
    input  wire                   ti_stale,
    output wire [  `THB_TE_W-1:0] final_entry,
    output wire                   final_op,
    output wire [            3:0] line_poison,
    output wire [  `THB_TE_W-1:0] pair_final0,
    output wire [  `THB_TE_W-1:0] pair_final1,
    output wire                   pair_op,
    output wire [            3:0] pair_op_way,
    output wire                   serve_agent_write,
    output wire [            3:0] write_clean
);

  localparam TE_W = `THB_TE_W;
  localparam TRK_W = `THB_L2_TRK_W;
  localparam KIND_FILL = 3'd2;

  // Final entry of a tracker's line
  wire [3:0] written_all;
  wire       fill_ok;
  wire       gen_ok;

  // A write served from the fill that covers a sector whole clears its poison

  assign write_clean = (is_write && !ti[`THB_TI_PAIR]) ? full : 4'd0;

  // A fill that failed leaves an atomic's sector as it was. The fill of a
  // maintenance block with no request waiting carries no request.
  assign serve_agent_write = (is_write || (amo_l2 && !ti[`THB_TI_ERR])) && !syscoh &&
      !((kind == KIND_FILL) && na_line);
  assign written_all = ti[`THB_TI_WRITTEN_MSB:`THB_TI_WRITTEN_LSB] |
      (serve_agent_write ? eff_touched : 4'd0);
  assign fill_ok = !ti[`THB_TI_ERR];
  assign gen_ok = (!ti[`THB_TI_SYSCOH] || (ti[`THB_TI_GEN] == cur_gen)) && !ti_stale;
  assign final_op = !ti[`THB_TI_LNE] && (ti[`THB_TI_INFL_MSB:`THB_TI_INFL_LSB] == 3'd1);
  assign final_entry = !gen_ok ? {TE_W{1'b0}} : {
    1'b0,
    {TRK_W{1'b0}},
    1'b0,
    1'b0,
    ti[`THB_TI_GEN],
    ti[`THB_TI_SYSCOH],
    (ti[`THB_TI_POISON_MSB:`THB_TI_POISON_LSB] & ~write_clean) |
        (fill_ok ? 4'd0 : (written_all & ti[`THB_TI_FETCH_MSB:`THB_TI_FETCH_LSB])),
    ti[`THB_TI_DIRTY_MSB:`THB_TI_DIRTY_LSB] | written_all,
    ti[`THB_TI_VALID_MSB:`THB_TI_VALID_LSB] |
        (fill_ok ? ti[`THB_TI_FETCH_MSB:`THB_TI_FETCH_LSB] :
                   (written_all & ti[`THB_TI_FETCH_MSB:`THB_TI_FETCH_LSB])),
    ti[`THB_TI_TAG_MSB:`THB_TI_TAG_LSB]
  };

  // Final entries of a managed pair, line 0 in the even way
  wire [3:0] written_lo;
  wire [3:0] written_hi;
  wire       pair_written;

  assign pair_op = ti[`THB_TI_PAIR];
  assign pair_op_way = {ti[`THB_TI_WAY_MSB:`THB_TI_WAY_LSB+1], req_addr[7]};
  assign written_lo = ti[`THB_TI_WRITTEN_MSB:`THB_TI_WRITTEN_LSB] |
      ((serve_agent_write && !req_addr[7]) ? eff_touched : 4'd0);
  assign written_hi = ti[`THB_TI_WRITTEN_HI_MSB:`THB_TI_WRITTEN_HI_LSB] |
      ((serve_agent_write && req_addr[7]) ? eff_touched : 4'd0);
  assign pair_written = (written_lo != 4'd0) || (written_hi != 4'd0);

  // Poison of each line of a pair, with the full sectors of this write cleared
  wire [3:0] pair_poison_lo;
  wire [3:0] pair_poison_hi;

  assign pair_poison_lo = ti[`THB_TI_POISON_MSB:`THB_TI_POISON_LSB] &
      ~((serve_agent_write && !req_addr[7]) ? eff_full : 4'd0);
  assign pair_poison_hi = ti[`THB_TI_POISON_HI_MSB:`THB_TI_POISON_HI_LSB] &
      ~((serve_agent_write && req_addr[7]) ? eff_full : 4'd0);
  assign line_poison = (pair_op && req_addr[7]) ? ti[`THB_TI_POISON_HI_MSB:`THB_TI_POISON_HI_LSB] :
      ti[`THB_TI_POISON_MSB:`THB_TI_POISON_LSB];

  // Refetch of one line, the other line kept as it was
  wire one;
  wire fetch_hi;
  wire mark_lo;
  wire mark_hi;
  wire pair_kept;
  wire pair_dirty;
  wire pair_raw;

  assign one = ti[`THB_TI_ONE];
  assign fetch_hi = ti[`THB_TI_WAY_LSB];
  assign mark_lo = (written_lo != 4'd0) || (one && fetch_hi && ti[`THB_TI_KEEP_WRITTEN]);
  assign mark_hi = (written_hi != 4'd0) || (one && !fetch_hi && ti[`THB_TI_KEEP_WRITTEN]);
  assign pair_kept = pair_written || (one && (ti[`THB_TI_DIRTY_MSB:`THB_TI_DIRTY_LSB] != 4'd0));
  assign pair_dirty = pair_kept || ti[`THB_TI_BLOCK];
  assign pair_raw = ti[`THB_TI_BLOCK] || (one && ti[`THB_TI_KEEP_RAW]);

  // A failed fill under acknowledged writes keeps the block, every sector
  // poisoned. A block that failed its decode comes with every sector poisoned.
  // A block fetched by maintenance is installed dirty and raw. A failed
  // refetch of a dirty pair poisons the fetched line only, and one of a clean
  // pair drops the block.
  function [TE_W-1:0] pair_final;
    input half;
    begin
      if (fill_ok) begin
        pair_final = {
          half ? mark_hi : mark_lo,
          {TRK_W{1'b0}},
          1'b0,
          1'b1,
          pair_raw,
          1'b0,
          half ? pair_poison_hi : pair_poison_lo,
          pair_dirty ? 4'hF : 4'd0,
          4'hF,
          ti[`THB_TI_TAG_MSB:`THB_TI_TAG_LSB+1],
          half
        };
      end else if (pair_kept) begin
        pair_final = {
          half ? mark_hi : mark_lo,
          {TRK_W{1'b0}},
          1'b0,
          1'b1,
          pair_raw,
          1'b0,
          (one && (half != fetch_hi)) ? (half ? pair_poison_hi : pair_poison_lo) : 4'hF,
          4'hF,
          4'hF,
          ti[`THB_TI_TAG_MSB:`THB_TI_TAG_LSB+1],
          half
        };
      end else begin
        pair_final = {TE_W{1'b0}};
      end
    end
  endfunction

  assign pair_final0 = pair_final(1'b0);
  assign pair_final1 = pair_final(1'b1);

  wire unused_ok;
  assign unused_ok = &{1'b0, req_addr, ti};

endmodule
