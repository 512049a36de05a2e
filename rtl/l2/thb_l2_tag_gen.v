// =============================================================================
// thb_l2_tag_gen.v
// Generation sweep, acquires and deferred writes
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_gen #(
    parameter OP_W = 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   acq_push,
    input  wire [       OP_W-1:0] c_op_reg,
    input  wire                   c_valid_reg,
    input  wire                   d_defer_epoch_reg,
    input  wire [       OP_W-1:0] d_op_reg,
    input  wire                   d_valid_reg,
    input  wire                   defer_dec,
    input  wire                   defer_inc,
    input  wire [            1:0] gen_live,
    input  wire [            1:0] kb_count_reg,
    input  wire [     3*OP_W-1:0] kb_reg,
    input  wire [       OP_W-1:0] r_op_reg,
    input  wire                   r_valid_reg,
    input  wire                   s_bar_start,
    input  wire                   sweep_grant,
    output wire                   cur_gen,
    output reg                    cur_gen_reg,
    output wire                   defer_epoch,
    output reg                    epoch_reg,
    output wire [           10:0] m_acq_info,
    output wire                   m_acq_valid,
    output wire                   m_defer_clear,
    output reg                    sweep_active_reg,
    output reg  [`THB_L2_SET_W:0] sweep_ptr_reg,
    input  wire [           10:0] d_info,
    output wire                   flip
);

  localparam SET_W = `THB_L2_SET_W;
  localparam KIND_SWEEP = 3'd4;
  localparam OP_KIND_LSB = 0;

  // ===========================================================================
  // Sweep and system acquire
  // ===========================================================================

  wire        sweep_in_flight;
  wire        acq_head_valid;
  wire [10:0] acq_head;

  /* verilator lint_off PINCONNECTEMPTY */
  // Each acquire holds an acknowledgement credit, so the queue never fills
  thb_fifo #(
      .WIDTH(11),
      .DEPTH(`THB_NUM_CLUSTERS * `THB_XACK_QDEPTH)
  ) u_acquires (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(acq_push),
      .s_ready(),
      .s_data (d_info),
      .m_valid(acq_head_valid),
      .m_ready(flip),
      .m_data (acq_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  function is_sweep;
    input valid;
    input [2:0] kind;
    begin
      is_sweep = valid && (kind == KIND_SWEEP);
    end
  endfunction

  assign sweep_in_flight = is_sweep(
      r_valid_reg, r_op_reg[OP_KIND_LSB+:3]
  ) || is_sweep(
      c_valid_reg, c_op_reg[OP_KIND_LSB+:3]
  ) || is_sweep(
      d_valid_reg, d_op_reg[OP_KIND_LSB+:3]
  ) || is_sweep(
      kb_count_reg != 2'd0, kb_reg[OP_KIND_LSB+:3]
  ) || is_sweep(
      kb_count_reg > 2'd1, kb_reg[OP_W+OP_KIND_LSB+:3]
  ) || is_sweep(
      kb_count_reg > 2'd2, kb_reg[2*OP_W+OP_KIND_LSB+:3]
  );

  // A flip waits for the sweep and for every older-generation tracker
  assign flip = acq_head_valid && !sweep_active_reg && !gen_live[!cur_gen_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_gen_reg      <= 1'b0;
      sweep_active_reg <= 1'b0;
      sweep_ptr_reg    <= {(SET_W + 1) {1'b0}};
    end else begin
      if (flip) begin
        cur_gen_reg      <= !cur_gen_reg;
        sweep_active_reg <= 1'b1;
        sweep_ptr_reg    <= {(SET_W + 1) {1'b0}};
      end else begin
        if (sweep_grant) begin
          sweep_ptr_reg <= sweep_ptr_reg + 1'b1;
        end
        if (sweep_active_reg && sweep_ptr_reg[SET_W] && !sweep_in_flight) begin
          sweep_active_reg <= 1'b0;
        end
      end
    end
  end

  assign cur_gen = cur_gen_reg;
  assign m_acq_valid = flip;
  assign m_acq_info = acq_head;

  // ===========================================================================
  // Deferred writes and the system barrier
  // ===========================================================================

  reg [6:0] defer_count0_reg;
  reg [6:0] defer_count1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg        <= 1'b0;
      defer_count0_reg <= 7'd0;
      defer_count1_reg <= 7'd0;
    end else begin
      if (s_bar_start) begin
        epoch_reg <= !epoch_reg;
      end
      defer_count0_reg <= defer_count0_reg + {6'd0, defer_inc && !epoch_reg} -
          {6'd0, defer_dec && !d_defer_epoch_reg};
      defer_count1_reg <= defer_count1_reg + {6'd0, defer_inc && epoch_reg} -
          {6'd0, defer_dec && d_defer_epoch_reg};
    end
  end

  assign defer_epoch   = epoch_reg;
  assign m_defer_clear = epoch_reg ? (defer_count0_reg == 7'd0) : (defer_count1_reg == 7'd0);


  wire unused_ok;
  assign unused_ok = &{1'b0, r_op_reg, c_op_reg, d_op_reg, kb_reg};

endmodule
