// =============================================================================
// thb_meta_walk.v
// Metadata tag init walk and maintenance walk
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_meta_fields.vh"

module thb_meta_walk #(
    parameter SET_W = `THB_META_SET_W
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Maintenance
    input  wire                         s_maint_valid,
    output wire                         s_maint_ready,
    input  wire [`THB_META_MAINT_W-1:0] s_maint_op,
    output wire                         m_maint_done,
    // Init walk
    output wire                         init_done,
    output wire [            SET_W-1:0] init_set,
    // Walk position and its grant
    output wire                         walk_active,
    output wire [            SET_W-1:0] walk_set,
    output wire [                  1:0] walk_way,
    output wire [`THB_META_MAINT_W-1:0] walk_op,
    input  wire                         grant_walk,
    // Code operations accepted before the command
    output wire                         drain,
    input  wire                         drained,
    // Walk operations still in the pipeline
    input  wire                         t_maint,
    input  wire                         d_maint,
    input  wire                         e_maint,
    input  wire                         maint_busy,
    // Lines lost since the last walk
    input  wire                         lost_accept,
    output wire                         maint_lost
);

  localparam SETS = 1 << SET_W;
  localparam WAYS = `THB_META_WAYS;
  localparam MAINT_W = `THB_META_MAINT_W;
  localparam WALK_W = SET_W + 2;

  localparam MSTATE_W = 2;
  localparam [MSTATE_W-1:0] M_IDLE = 2'd0;
  localparam [MSTATE_W-1:0] M_WALK = 2'd1;
  localparam [MSTATE_W-1:0] M_FINISH = 2'd2;
  localparam [MSTATE_W-1:0] M_DRAIN = 2'd3;

  localparam integer LAST_SET_VALUE = SETS - 1;
  localparam integer LAST_WALK_VALUE = SETS * WAYS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_VALUE[SET_W-1:0];
  localparam [WALK_W-1:0] LAST_WALK = LAST_WALK_VALUE[WALK_W-1:0];

  reg                 init_done_reg;
  reg  [   SET_W-1:0] init_set_reg;
  reg  [MSTATE_W-1:0] maint_state_reg;
  reg  [ MAINT_W-1:0] maint_op_reg;
  reg  [  WALK_W-1:0] walk_reg;
  reg                 maint_done_reg;
  reg                 lost_seen_reg;
  wire                walk_command;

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
              maint_state_reg <= M_DRAIN;
            end else begin
              maint_state_reg <= M_FINISH;
            end
          end
        end
        M_DRAIN: begin
          if (drained) begin
            maint_state_reg <= M_WALK;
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
          if (!t_maint && !d_maint && !e_maint && !maint_busy) begin
            maint_state_reg <= M_IDLE;
            maint_done_reg  <= 1'b1;
          end
        end
      endcase
    end
  end

  assign s_maint_ready = init_done_reg && (maint_state_reg == M_IDLE);
  assign m_maint_done = maint_done_reg;
  assign init_done = init_done_reg;
  assign init_set = init_set_reg;
  assign walk_active = (maint_state_reg == M_WALK);
  assign drain = (maint_state_reg == M_DRAIN);
  assign walk_set = walk_reg[WALK_W-1:2];
  assign walk_way = walk_reg[1:0];
  assign walk_op = maint_op_reg;

  // Lines lost since the last walk done
  assign walk_command = (maint_op_reg == `THB_META_MAINT_FLUSH) ||
      (maint_op_reg == `THB_META_MAINT_INVAL);

  // A line accepted in the cycle of a done is reported with the next done
  always @(posedge clk) begin
    if (!rst_n) begin
      lost_seen_reg <= 1'b0;
    end else if (lost_accept) begin
      lost_seen_reg <= 1'b1;
    end else if (maint_done_reg && walk_command) begin
      lost_seen_reg <= 1'b0;
    end
  end

  assign maint_lost = lost_seen_reg && walk_command;

endmodule
