// =============================================================================
// thb_l1_sendq.v
// L1 send queue, up to three pushes a cycle
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_sendq (
    input  wire                     clk,
    input  wire                     rst_n,
    // Pushes from the decide stage, in order
    input  wire                     push0_en,
    input  wire [    `THB_SC_W-1:0] push0_cmd,
    input  wire                     push1_en,
    input  wire [    `THB_SC_W-1:0] push1_cmd,
    output wire                     room,
    // Pushes of the scope unit and the WCB
    input  wire                     scope_pkt_valid,
    input  wire                     scope_pkt_acquire,
    input  wire [ `THB_SLICE_W-1:0] scope_pkt_slice,
    output wire                     scope_pkt_take,
    input  wire                     wcb_aux_valid,
    input  wire [`THB_L1_WCB_W-1:0] wcb_aux_index,
    output wire                     wcb_aux_take,
    // Head
    output wire                     head_valid,
    output wire [    `THB_SC_W-1:0] head,
    input  wire                     pop
);

  localparam SC_W = `THB_SC_W;
  localparam QDEPTH = `THB_L1_SENDQ_DEPTH;
  localparam QPTR_W = 4;
  localparam QCOUNT_W = `THB_L1_SENDQ_W;
  localparam [QCOUNT_W-1:0] QDEPTH_COUNT = QDEPTH;
  localparam [QCOUNT_W-1:0] PUSH_ROOM = 3;

  reg  [    SC_W-1:0] queue_reg [0:QDEPTH-1];
  reg  [  QPTR_W-1:0] wr_reg;
  reg  [  QPTR_W-1:0] rd_reg;
  reg  [QCOUNT_W-1:0] count_reg;
  wire                aux_push;
  wire [    SC_W-1:0] aux_cmd;

  assign room = (QDEPTH_COUNT - count_reg) >= PUSH_ROOM;
  assign aux_push = room && (scope_pkt_valid || wcb_aux_valid);
  assign scope_pkt_take = room && scope_pkt_valid;
  assign wcb_aux_take = room && !scope_pkt_valid && wcb_aux_valid;
  assign aux_cmd = scope_pkt_valid ?
      {4'd0, scope_pkt_slice, (scope_pkt_acquire ? `THB_SC_ACQUIRE : `THB_SC_BARRIER)} :
      {2'd0, wcb_aux_index, `THB_SC_WCB};

  wire [QPTR_W-1:0] slot_a = wr_reg;
  wire [QPTR_W-1:0] slot_b = wr_reg + {{(QPTR_W - 1) {1'b0}}, push0_en};
  wire [QPTR_W-1:0] slot_c = slot_b + {{(QPTR_W - 1) {1'b0}}, push1_en};
  wire [1:0] push_count = {1'b0, push0_en} + {1'b0, push1_en} + {1'b0, aux_push};

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_reg    <= {QPTR_W{1'b0}};
      rd_reg    <= {QPTR_W{1'b0}};
      count_reg <= {QCOUNT_W{1'b0}};
    end else begin
      wr_reg <= slot_c + {{(QPTR_W - 1) {1'b0}}, aux_push};
      rd_reg <= rd_reg + {{(QPTR_W - 1) {1'b0}}, pop};
      count_reg <= count_reg + {{(QCOUNT_W - 2) {1'b0}}, push_count} -
          {{(QCOUNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push0_en) begin
      queue_reg[slot_a] <= push0_cmd;
    end
    if (push1_en) begin
      queue_reg[slot_b] <= push1_cmd;
    end
    if (aux_push) begin
      queue_reg[slot_c] <= aux_cmd;
    end
  end

  assign head_valid = (count_reg != {QCOUNT_W{1'b0}});
  assign head = queue_reg[rd_reg];

endmodule
