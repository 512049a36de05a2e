// =============================================================================
// thb_l2_trk_work.v
// Line work steps of each tracker
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_trk_work #(
    parameter TRKS = `THB_L2_TRACKERS
) (
    // Tracker state
    input  wire [       TRKS*4-1:0] state,
    input  wire [         TRKS-1:0] pair,
    input  wire [         TRKS-1:0] na,
    input  wire [         TRKS-1:0] lne,
    input  wire [         TRKS-1:0] wwait,
    input  wire [         TRKS-1:0] wwait2,
    input  wire [         TRKS-1:0] wbb_done,
    input  wire [         TRKS-1:0] zok,
    input  wire [         TRKS-1:0] code_err,
    input  wire [         TRKS-1:0] code_empty,
    // Events
    input  wire                     start_valid,
    input  wire [`THB_L2_TRK_W-1:0] start_trk,
    input  wire                     sib_grant,
    input  wire [`THB_L2_TRK_W-1:0] sib_trk,
    input  wire                     slot_grant,
    input  wire [`THB_L2_TRK_W-1:0] slot_trk,
    input  wire                     nodata_push,
    input  wire [`THB_L2_TRK_W-1:0] nodata_trk,
    input  wire                     m_rd_ready,
    input  wire [`THB_L2_TRK_W-1:0] rd_trk,
    input  wire                     fill_take,
    input  wire [`THB_L2_TRK_W-1:0] fill_trk,
    input  wire                     s_fill_last,
    input  wire                     s_fill_err,
    input  wire                     fill_done_valid,
    input  wire [`THB_L2_TRK_W-1:0] fill_done_trk,
    input  wire                     grant_fill,
    input  wire [`THB_L2_TRK_W-1:0] grant_trk,
    input  wire                     cmd_line_done,
    input  wire                     cmd_join,
    input  wire [`THB_L2_TRK_W-1:0] cmd_trk,
    input  wire [`THB_L2_TRK_W-1:0] cmd_trk2,
    // Steps
    output reg  [       TRKS*4-1:0] state_next,
    output reg  [         TRKS-1:0] work_done,
    output reg  [         TRKS-1:0] err_load
);

  localparam TRK_W = `THB_L2_TRK_W;

  `include "l2/thb_l2_trk_states.vh"

  always @(*) begin : line_work
    integer t;
    reg [3:0] now;
    reg line_app;

    for (t = 0; t < TRKS; t = t + 1) begin
      now = state[t*4+:4];
      line_app = cmd_join && (cmd_trk2 == t[TRK_W-1:0]);
      state_next[t*4+:4] = now;
      work_done[t] = 1'b0;
      err_load[t] = 1'b0;
      case (now)
        ST_START: begin
          if (start_valid && (start_trk == t[TRK_W-1:0])) begin
            if (pair[t]) begin
              state_next[t*4+:4] = ST_SIB;
            end else begin
              state_next[t*4+:4] = (wwait[t] && !wbb_done[t]) ? ST_WAITW : ST_RDQ;
            end
          end
        end
        ST_SIB: begin
          if (sib_grant && (sib_trk == t[TRK_W-1:0])) begin
            state_next[t*4+:4] = ST_SIBR;
          end
        end
        ST_SIBR: begin
          state_next[t*4+:4] = ST_WAITW;
        end
        ST_WAITW: begin
          if (!wwait[t] && !wwait2[t]) begin
            state_next[t*4+:4] = pair[t] ? ST_CODE : ST_RDQ;
          end
        end
        ST_CODE: begin
          // A code whose metadata line read failed fails the fill as a failed
          // payload read does, with no payload read and no decode
          if (zok[t] && code_err[t]) begin
            state_next[t*4+:4] = ST_FILLED;
            err_load[t] = 1'b1;
          end else if (zok[t]) begin
            state_next[t*4+:4] = code_empty[t] ? ST_NODATA :
                (slot_grant && (slot_trk == t[TRK_W-1:0])) ? ST_RDQ : ST_SLOT;
          end
        end
        ST_SLOT: begin
          if (slot_grant && (slot_trk == t[TRK_W-1:0])) begin
            state_next[t*4+:4] = ST_RDQ;
          end
        end
        ST_NODATA: begin
          if (nodata_push && (nodata_trk == t[TRK_W-1:0])) begin
            state_next[t*4+:4] = ST_FILLQ;
          end
        end
        ST_RDQ: begin
          if (m_rd_ready && (rd_trk == t[TRK_W-1:0])) begin
            state_next[t*4+:4] = ST_READ;
          end
        end
        ST_READ: begin
          if (fill_take && (fill_trk == t[TRK_W-1:0]) && s_fill_last) begin
            if (na[t]) begin
              if (lne[t] || line_app) begin
                state_next[t*4+:4] = ST_DRAIN;
              end else begin
                work_done[t] = 1'b1;
              end
            end else begin
              // A failed pair read skips the decoder
              state_next[t*4+:4] = (pair[t] && s_fill_err) ? ST_FILLED : ST_FILLQ;
              err_load[t] = 1'b1;
            end
          end
        end
        ST_FILLQ: begin
          if (fill_done_valid && (fill_done_trk == t[TRK_W-1:0])) begin
            state_next[t*4+:4] = ST_FILLED;
          end
        end
        ST_FILLED: begin
          if (grant_fill && (grant_trk == t[TRK_W-1:0])) begin
            state_next[t*4+:4] = ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (cmd_line_done && (cmd_trk == t[TRK_W-1:0])) begin
            work_done[t] = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

endmodule
