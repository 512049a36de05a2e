// =============================================================================
// thb_ras_maint.v
// Maintenance command registers and slice handshake
// =============================================================================

`include "thb_defs.vh"

module thb_ras_maint (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             write_hit,
    input  wire [      `THB_APB_ADDR_W-3:0] word,
    input  wire [      `THB_APB_DATA_W-1:0] write_ones,
    input  wire [      `THB_APB_DATA_W-1:0] control_merged,
    output wire [      `THB_APB_DATA_W-1:0] cmd_image,
    output reg  [32-`THB_ADDR_LINE_LSB-1:0] start_lo_reg,
    output reg  [       `THB_ADDR_W-32-1:0] start_hi_reg,
    output reg  [32-`THB_ADDR_LINE_LSB-1:0] end_lo_reg,
    output reg  [       `THB_ADDR_W-32-1:0] end_hi_reg,
    output reg                              busy_reg,
    output reg                              status_done_reg,
    output reg                              status_err_reg,
    output wire                             complete,
    output wire [      `THB_NUM_SLICES-1:0] m_maint_valid,
    input  wire [      `THB_NUM_SLICES-1:0] s_maint_ready,
    output wire [      `THB_MAINT_OP_W-1:0] m_maint_op,
    output wire [          `THB_ADDR_W-1:0] m_maint_start,
    output wire [          `THB_ADDR_W-1:0] m_maint_end,
    output wire [    `THB_SURF_INDEX_W-1:0] m_maint_surface,
    input  wire [      `THB_NUM_SLICES-1:0] s_maint_done,
    input  wire [      `THB_NUM_SLICES-1:0] s_maint_err
);

  // ===========================================================================
  // Fields and addresses
  // ===========================================================================

  localparam APB_ADDR_W = `THB_APB_ADDR_W;
  localparam DATA_W = `THB_APB_DATA_W;
  localparam ADDR_W = `THB_ADDR_W;
  localparam SLICES = `THB_NUM_SLICES;
  localparam OP_W = `THB_MAINT_OP_W;
  localparam INDEX_W = `THB_SURF_INDEX_W;

  // Range registers hold address bits 31:7 and 39:32
  localparam LINE_LSB = `THB_ADDR_LINE_LSB;
  localparam RANGE_LO_W = 32 - LINE_LSB;
  localparam RANGE_HI_W = ADDR_W - 32;

  localparam [APB_ADDR_W-1:0] ADDR_MAINT_CMD = 16'h0200;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_START_LO = 16'h0204;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_START_HI = 16'h0208;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_END_LO = 16'h020C;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_END_HI = 16'h0210;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_STATUS = 16'h0214;

  // MAINT_CMD and MAINT_STATUS bits
  localparam CMD_SURFACE_LSB = 8;
  localparam CMD_START = 31;
  localparam STATUS_DONE = 1;
  localparam STATUS_ERR = 2;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  reg  [   OP_W-1:0] cmd_op_reg;
  reg  [INDEX_W-1:0] cmd_surface_reg;
  reg  [ SLICES-1:0] pending_reg;
  reg  [ SLICES-1:0] finished_reg;
  reg                failed_reg;
  reg  [   OP_W-1:0] run_op_reg;
  reg  [INDEX_W-1:0] run_surface_reg;
  reg  [ ADDR_W-1:0] run_start_reg;
  reg  [ ADDR_W-1:0] run_end_reg;
  wire               start_request;
  wire               start;
  wire [ SLICES-1:0] finished_all;

  // ===========================================================================
  // Maintenance
  // ===========================================================================

  assign cmd_image = {
    {DATA_W - CMD_SURFACE_LSB - INDEX_W{1'b0}},
    cmd_surface_reg,
    {CMD_SURFACE_LSB - OP_W{1'b0}},
    cmd_op_reg
  };
  assign start_request = write_hit && (word == ADDR_MAINT_CMD[APB_ADDR_W-1:2]) && write_ones[CMD_START];

  // A start while a command runs is dropped together with its fields
  assign start = start_request && !busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_op_reg      <= {OP_W{1'b0}};
      cmd_surface_reg <= {INDEX_W{1'b0}};
      start_lo_reg    <= {RANGE_LO_W{1'b0}};
      start_hi_reg    <= {RANGE_HI_W{1'b0}};
      end_lo_reg      <= {RANGE_LO_W{1'b0}};
      end_hi_reg      <= {RANGE_HI_W{1'b0}};
    end else if (write_hit) begin
      case (word)
        ADDR_MAINT_CMD[APB_ADDR_W-1:2]: begin
          if (!(start_request && busy_reg)) begin
            cmd_op_reg      <= control_merged[0+:OP_W];
            cmd_surface_reg <= control_merged[CMD_SURFACE_LSB+:INDEX_W];
          end
        end
        ADDR_MAINT_START_LO[APB_ADDR_W-1:2]: begin
          start_lo_reg <= control_merged[LINE_LSB+:RANGE_LO_W];
        end
        ADDR_MAINT_START_HI[APB_ADDR_W-1:2]: begin
          start_hi_reg <= control_merged[0+:RANGE_HI_W];
        end
        ADDR_MAINT_END_LO[APB_ADDR_W-1:2]: begin
          end_lo_reg <= control_merged[LINE_LSB+:RANGE_LO_W];
        end
        ADDR_MAINT_END_HI[APB_ADDR_W-1:2]: begin
          end_hi_reg <= control_merged[0+:RANGE_HI_W];
        end
        default: begin
        end
      endcase
    end
  end

  // A slice may report done in the cycle it accepts, or any time after
  assign finished_all = finished_reg | s_maint_done;
  assign complete = busy_reg && (finished_all == {SLICES{1'b1}});

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      pending_reg     <= {SLICES{1'b0}};
      finished_reg    <= {SLICES{1'b0}};
      failed_reg      <= 1'b0;
      status_done_reg <= 1'b0;
      status_err_reg  <= 1'b0;
    end else begin
      if (start) begin
        busy_reg     <= 1'b1;
        pending_reg  <= {SLICES{1'b1}};
        finished_reg <= {SLICES{1'b0}};
        failed_reg   <= 1'b0;
      end else if (busy_reg) begin
        pending_reg  <= pending_reg & ~s_maint_ready;
        finished_reg <= finished_all;
        failed_reg   <= failed_reg || (s_maint_err != {SLICES{1'b0}});
        if (complete) begin
          busy_reg <= 1'b0;
        end
      end

      // Completion sets a status bit even when the same write clears it
      if (complete) begin
        status_done_reg <= 1'b1;
      end else if (write_hit && (word == ADDR_MAINT_STATUS[APB_ADDR_W-1:2]) && write_ones[STATUS_DONE]) begin
        status_done_reg <= 1'b0;
      end
      if (complete && (failed_reg || (s_maint_err != {SLICES{1'b0}}))) begin
        status_err_reg <= 1'b1;
      end else if (write_hit && (word == ADDR_MAINT_STATUS[APB_ADDR_W-1:2]) && write_ones[STATUS_ERR]) begin
        status_err_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      run_op_reg      <= control_merged[0+:OP_W];
      run_surface_reg <= control_merged[CMD_SURFACE_LSB+:INDEX_W];
      run_start_reg   <= {start_hi_reg, start_lo_reg, {LINE_LSB{1'b0}}};
      run_end_reg     <= {end_hi_reg, end_lo_reg, {LINE_LSB{1'b0}}};
    end
  end

  assign m_maint_valid = pending_reg;
  assign m_maint_op = run_op_reg;
  assign m_maint_start = run_start_reg;
  assign m_maint_end = run_end_reg;
  assign m_maint_surface = run_surface_reg;

endmodule
