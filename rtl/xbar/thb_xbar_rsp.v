// =============================================================================
// thb_xbar_rsp.v
// Crossbar response channel with virtual output queues
// =============================================================================

`include "thb_defs.vh"

module thb_xbar_rsp #(
    parameter WIDTH    = `THB_XRSP_W,
    parameter DEPTH    = `THB_XRSP_QDEPTH,
    parameter PACKET   = 1,
    parameter LAST_BIT = `THB_XRSP_LAST,
    parameter USE_RAM  = 1
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    // Slice side
    input  wire [                  `THB_NUM_SLICES-1:0] s_valid,
    input  wire [   `THB_NUM_SLICES*`THB_CLUSTER_W-1:0] s_cluster,
    input  wire [            `THB_NUM_SLICES*WIDTH-1:0] s_data,
    output wire [`THB_NUM_SLICES*`THB_NUM_CLUSTERS-1:0] m_credit,
    // Cluster side
    output wire [                `THB_NUM_CLUSTERS-1:0] m_valid,
    input  wire [                `THB_NUM_CLUSTERS-1:0] m_ready,
    output wire [          `THB_NUM_CLUSTERS*WIDTH-1:0] m_data,
    // Allocation, observed by the checker
    output wire [`THB_NUM_SLICES*`THB_NUM_CLUSTERS-1:0] match
);

  localparam SLICES = `THB_NUM_SLICES;
  localparam CLUSTERS = `THB_NUM_CLUSTERS;
  localparam CLUSTER_W = `THB_CLUSTER_W;
  localparam PAIRS = SLICES * CLUSTERS;
  localparam OUT_DEPTH = 2;

  wire [      PAIRS-1:0] head_valid;
  wire [      PAIRS-1:0] head_last;
  wire [PAIRS*WIDTH-1:0] head_data;
  wire [   CLUSTERS-1:0] room;

  // ===========================================================================
  // Virtual output queues, one per slice and cluster
  // ===========================================================================

  // The queues of one slice share a RAM, because the slice writes one beat
  // and the allocator takes one beat from the slice in a cycle.
  genvar s;
  genvar c;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : gen_voq_slice
      if (USE_RAM != 0) begin : gen_ram
        thb_xbar_shared_queue #(
            .WIDTH  (WIDTH),
            .QUEUES (CLUSTERS),
            .DEPTH  (DEPTH),
            .ONE_POP(1)
        ) u_voq (
            .clk       (clk),
            .rst_n     (rst_n),
            .s_valid   (s_valid[s]),
            .s_queue   (s_cluster[s*CLUSTER_W+:CLUSTER_W]),
            .s_data    (s_data[s*WIDTH+:WIDTH]),
            .pop       (match[s*CLUSTERS+:CLUSTERS]),
            .head_valid(head_valid[s*CLUSTERS+:CLUSTERS]),
            .head_data (head_data[s*CLUSTERS*WIDTH+:CLUSTERS*WIDTH])
        );
      end else begin : gen_flop
        for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_voq_cluster
          localparam Q = s * CLUSTERS + c;
          wire push;

          assign push = s_valid[s] && (s_cluster[s*CLUSTER_W+:CLUSTER_W] == c);

          /* verilator lint_off PINCONNECTEMPTY */
          // Credits bound the occupancy, so ready and count are not needed
          thb_fifo #(
              .WIDTH(WIDTH),
              .DEPTH(DEPTH)
          ) u_voq (
              .clk    (clk),
              .rst_n  (rst_n),
              .s_valid(push),
              .s_ready(),
              .s_data (s_data[s*WIDTH+:WIDTH]),
              .m_valid(head_valid[Q]),
              .m_ready(match[Q]),
              .m_data (head_data[Q*WIDTH+:WIDTH]),
              .count  ()
          );
          /* verilator lint_on PINCONNECTEMPTY */
        end
      end

      for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_last
        localparam Q = s * CLUSTERS + c;
        assign head_last[Q] = (PACKET != 0) ? head_data[Q*WIDTH+LAST_BIT] : 1'b1;
      end
    end
  endgenerate

  // ===========================================================================
  // Allocator
  // ===========================================================================

  thb_xbar_alloc u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .head_valid(head_valid),
      .head_last (head_last),
      .room      (room),
      .match     (match)
  );

  // ===========================================================================
  // Output stage per cluster
  // ===========================================================================

  // Room is the registered not-full flag of a two-entry stage, so the
  // cluster's ready never reaches the allocator.
  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_out
      reg     [WIDTH-1:0] beat;
      reg                 push;
      wire                stage_valid;
      integer             k;

      always @(*) begin
        beat = {WIDTH{1'b0}};
        push = 1'b0;
        for (k = 0; k < SLICES; k = k + 1) begin
          beat = beat | ({WIDTH{match[k*CLUSTERS+c]}} & head_data[(k*CLUSTERS+c)*WIDTH+:WIDTH]);
          push = push | match[k*CLUSTERS+c];
        end
      end

      /* verilator lint_off PINCONNECTEMPTY */
      thb_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(OUT_DEPTH)
      ) u_out_stage (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(push),
          .s_ready(room[c]),
          .s_data (beat),
          .m_valid(stage_valid),
          .m_ready(m_ready[c]),
          .m_data (m_data[c*WIDTH+:WIDTH]),
          .count  ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign m_valid[c] = rst_n && stage_valid;
    end
  endgenerate

  // ===========================================================================
  // Credit return, one cycle after a beat leaves its queue
  // ===========================================================================

  reg [PAIRS-1:0] credit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= {PAIRS{1'b0}};
    end else begin
      credit_reg <= match;
    end
  end

  assign m_credit = credit_reg & {PAIRS{rst_n}};

endmodule
