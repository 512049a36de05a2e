// =============================================================================
// thb_meta_decide.v
// Metadata tag check and decide of the T stage
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_meta_fields.vh"

module thb_meta_decide #(
    parameter TRACKERS = `THB_META_TRACKERS,
    parameter TRK_W    = `THB_META_TRK_W,
    parameter TE_TAG_W = `THB_MTE_TAG_W,
    parameter TE_W     = `THB_MTE_W
) (
    // Operation in T
    input  wire [               `THB_META_KIND_W-1:0] t_kind,
    input  wire [                 `THB_META_OP_W-1:0] t_op,
    input  wire [                       TE_TAG_W-1:0] t_tag,
    input  wire [                                1:0] t_way,
    input  wire [                                2:0] t_lru,
    input  wire [                       TRACKERS-1:0] t_set_match,
    input  wire [                       TRACKERS-1:0] t_line_match,
    input  wire [                          TRK_W-1:0] t_line_trk,
    input  wire                                       t_failed,
    input  wire                                       t_lost,
    input  wire                                       t_known,
    input  wire                                       t_merged,
    // Trackers
    input  wire [                       TRACKERS-1:0] trk_active,
    input  wire [                     TRACKERS*2-1:0] trk_way_flat,
    // Decoded tag entries of the set
    input  wire [            `THB_META_WAYS*TE_W-1:0] entry_flat,
    input  wire [`THB_META_WAYS*`THB_MTE_CHECK_W-1:0] syndrome_flat,
    input  wire [                 `THB_META_WAYS-1:0] single,
    input  wire [                 `THB_META_WAYS-1:0] double,
    // Tracker state of the set
    output reg  [                 `THB_META_WAYS-1:0] pending,
    output reg                                        cam_hit,
    output reg  [                          TRK_W-1:0] cam_trk,
    // Decision
    output reg  [                `THB_META_ACT_W-1:0] action,
    output reg  [                                1:0] way_sel,
    output reg                                        evict,
    output reg                                        alloc,
    output reg                                        append,
    output reg                                        hold,
    output reg                                        touch,
    // Tag writes and error event
    output reg  [                 `THB_META_WAYS-1:0] tag_we,
    output reg  [            `THB_META_WAYS*TE_W-1:0] tag_entry_flat,
    output reg                                        evt_valid,
    output reg  [                                1:0] evt_way,
    output reg  [               `THB_MTE_CHECK_W-1:0] evt_syndrome
);

  localparam WAYS = `THB_META_WAYS;
  localparam CHECK_W = `THB_MTE_CHECK_W;

  integer            index;

  wire    [WAYS-1:0] usable;
  wire    [WAYS-1:0] dirty;
  wire    [WAYS-1:0] hit;
  wire    [     1:0] lru_way;
  wire    [     1:0] hit_way;
  reg     [     1:0] victim_way;
  reg                victim_found;
  reg                own_we;
  reg     [TE_W-1:0] own_entry;

  // ===========================================================================
  // Tag check
  // ===========================================================================

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : gen_way
      assign usable[way] = entry_flat[way*TE_W+`THB_MTE_VALID] && !double[way];
      assign dirty[way] = entry_flat[way*TE_W+`THB_MTE_DIRTY];
      assign hit[way] = usable[way] && (entry_flat[way*TE_W+`THB_MTE_TAG_LSB+:TE_TAG_W] == t_tag);
    end
  endgenerate

  assign lru_way = t_lru[0] ? {1'b1, t_lru[2]} : {1'b0, t_lru[1]};
  assign hit_way = hit[1] ? 2'd1 : hit[2] ? 2'd2 : hit[3] ? 2'd3 : 2'd0;

  // Tracker match and pending ways, from the matches found in A. The set
  // interlock keeps any tracker of this set from being allocated between A
  // and T, but one can retire meanwhile, so every match is masked again with
  // the trackers still active.
  always @(*) begin
    pending = {WAYS{1'b0}};
    for (index = 0; index < TRACKERS; index = index + 1) begin
      if (t_set_match[index] && trk_active[index]) begin
        pending[trk_way_flat[index*2+:2]] = 1'b1;
      end
    end
    cam_hit = |(t_line_match & trk_active);
    cam_trk = t_line_trk;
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
    way_sel   = t_way;
    evict     = 1'b0;
    own_we    = 1'b0;
    own_entry = {t_tag, 1'b1, 1'b1};
    alloc     = 1'b0;
    append    = 1'b0;
    hold      = 1'b0;
    touch     = 1'b0;

    case (t_kind)
      `THB_META_KIND_CODE: begin
        if (cam_hit) begin
          append = 1'b1;
        end else if (hit != {WAYS{1'b0}}) begin
          way_sel = hit_way;
          touch   = 1'b1;
          case (t_op)
            `THB_META_OP_READ:  action = `THB_META_ACT_READ;
            `THB_META_OP_WRITE: action = `THB_META_ACT_WRITE;
            default:            action = `THB_META_ACT_CLEAR;
          endcase
          own_we = (t_op != `THB_META_OP_READ) && !dirty[hit_way];
        end else if (!victim_found) begin
          hold = 1'b1;
        end else begin
          way_sel = victim_way;
          touch   = 1'b1;
          evict   = usable[victim_way] && dirty[victim_way];
          own_we  = 1'b1;
          if (t_op == `THB_META_OP_CLEAR) begin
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
      // because the lost dirty bit cannot be told from a clean one. After a
      // failed fill the entry stays invalid, so the line is never hit or
      // written back before the tracker reads it again.
      `THB_META_KIND_REPLAY: begin
        touch = 1'b1;
        case (t_op)
          `THB_META_OP_READ:  action = `THB_META_ACT_READ;
          `THB_META_OP_WRITE: action = `THB_META_ACT_WRITE;
          default:            action = `THB_META_ACT_CLEAR;
        endcase
        // Unknown codes after a failed read, dropped codes of a lost line
        if ((t_op == `THB_META_OP_READ) && (t_lost || (t_failed && !t_known))) begin
          action = `THB_META_ACT_UNKNOWN;
        end else if (t_lost) begin
          action = `THB_META_ACT_NONE;
        end
        own_we = !t_failed && !t_lost && (double[t_way] ||
            ((t_op != `THB_META_OP_READ) && !(usable[t_way] && dirty[t_way])));
      end

      // Failed fill invalid, merged fill dirty
      `THB_META_KIND_FILL: begin
        action    = `THB_META_ACT_FILL;
        own_we    = 1'b1;
        own_entry = t_failed ? {t_tag, 1'b0, 1'b0} : {t_tag, t_merged, 1'b1};
      end

      // Ways that a tracker owns are left to it
      default: begin
        if (!pending[t_way]) begin
          if (t_op == `THB_META_MAINT_FLUSH) begin
            evict     = usable[t_way] && dirty[t_way];
            own_we    = evict;
            own_entry = {entry_flat[t_way*TE_W+`THB_MTE_TAG_LSB+:TE_TAG_W], 1'b0, 1'b1};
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
    evt_way      = 2'd0;
    evt_syndrome = {CHECK_W{1'b0}};
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      tag_we[index] = single[index] || double[index];
      tag_entry_flat[index*TE_W+:TE_W] = double[index] ? {TE_W{1'b0}} :
          entry_flat[index*TE_W+:TE_W];
      if (own_we && (way_sel == index[1:0])) begin
        tag_we[index] = 1'b1;
        tag_entry_flat[index*TE_W+:TE_W] = own_entry;
      end
      if (single[index] || double[index]) begin
        evt_valid    = 1'b1;
        evt_way      = index[1:0];
        evt_syndrome = syndrome_flat[index*CHECK_W+:CHECK_W];
      end
    end
  end

endmodule
