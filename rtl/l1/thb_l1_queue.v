// =============================================================================
// thb_l1_queue.v
// L1 request queue with replay
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_queue (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 init_done,
    // Core requests
    input  wire                 s_core_valid,
    output wire                 s_core_ready,
    input  wire [`THB_CR_W-1:0] s_core_req,
    // Issue, replay and retirement
    output wire                 unissued,
    input  wire                 issue,
    output wire [`THB_CR_W-1:0] issue_req,
    input  wire                 replay,
    input  wire                 retire
);

  localparam CR_W = `THB_CR_W;
  localparam QDEPTH = 6;
  localparam QPTR_W = 3;
  localparam QCOUNT_W = 3;
  localparam [QPTR_W-1:0] QLAST = QDEPTH - 1;
  localparam [QCOUNT_W-1:0] QFULL = QDEPTH;

  // Entries stay until they pass the decide stage
  reg  [    CR_W-1:0] queue_reg                           [0:QDEPTH-1];
  reg  [  QPTR_W-1:0] wr_reg;
  reg  [  QPTR_W-1:0] issue_reg;
  reg  [  QPTR_W-1:0] retire_reg;
  reg  [QCOUNT_W-1:0] count_reg;
  reg  [QCOUNT_W-1:0] unissued_reg;

  wire                push = s_core_valid && s_core_ready;

  assign s_core_ready = rst_n && init_done && (count_reg != QFULL);
  assign unissued = (unissued_reg != {QCOUNT_W{1'b0}});
  assign issue_req = queue_reg[issue_reg];

  function [QPTR_W-1:0] wrap_inc;
    input [QPTR_W-1:0] ptr;
    begin
      wrap_inc = (ptr == QLAST) ? {QPTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // A replay restarts issue from the oldest entry
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_reg       <= {QPTR_W{1'b0}};
      issue_reg    <= {QPTR_W{1'b0}};
      retire_reg   <= {QPTR_W{1'b0}};
      count_reg    <= {QCOUNT_W{1'b0}};
      unissued_reg <= {QCOUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_reg <= wrap_inc(wr_reg);
      end
      if (retire) begin
        retire_reg <= wrap_inc(retire_reg);
      end
      count_reg <= count_reg + {{(QCOUNT_W - 1) {1'b0}}, push} - {{(QCOUNT_W - 1) {1'b0}}, retire};
      if (replay) begin
        issue_reg    <= retire_reg;
        unissued_reg <= count_reg + {{(QCOUNT_W - 1) {1'b0}}, push};
      end else begin
        if (issue) begin
          issue_reg <= wrap_inc(issue_reg);
        end
        unissued_reg <= unissued_reg + {{(QCOUNT_W - 1) {1'b0}}, push} -
            {{(QCOUNT_W - 1) {1'b0}}, issue};
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      queue_reg[wr_reg] <= s_core_req;
    end
  end

endmodule
