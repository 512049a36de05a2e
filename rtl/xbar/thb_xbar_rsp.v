// =============================================================================
// thb_xbar_rsp.v
// Crossbar response channel with virtual output queues
// =============================================================================

`include "thb_defs.vh"

module thb_xbar_rsp #(
    parameter CLUSTERS        = `THB_NUM_CLUSTERS,
    parameter SLICES          = `THB_NUM_SLICES,
    parameter CLUSTER_W       = `THB_CLUSTER_W,
    parameter SLICE_W         = `THB_SLICE_W,
    parameter WIDTH           = `THB_XRSP_W,
    parameter DEPTH           = `THB_XRSP_QDEPTH,
    parameter PACKET          = 1,
    parameter LAST_BIT        = `THB_XRSP_LAST,
    parameter USE_RAM         = 1,
    // Codes: 64-bit payload words at the bottom, then one control code word
    parameter PAYLOAD_WORDS   = 8,
    parameter CONTROL_CHECK_W = 6,
    parameter ERROR_BIT       = `THB_XRSP_ERR,
    parameter RAM_ID          = `THB_TRAM_XBAR_RSP
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Slice side
    input  wire [           SLICES-1:0] s_valid,
    input  wire [ SLICES*CLUSTER_W-1:0] s_cluster,
    input  wire [     SLICES*WIDTH-1:0] s_data,
    output wire [  SLICES*CLUSTERS-1:0] m_credit,
    // Cluster side
    output wire [         CLUSTERS-1:0] m_valid,
    input  wire [         CLUSTERS-1:0] m_ready,
    output wire [   CLUSTERS*WIDTH-1:0] m_data,
    // Allocation, observed by the checker
    output wire [  SLICES*CLUSTERS-1:0] match,
    // Errors: one record per slice, and every beat marked after a fatal one
    input  wire                         fatal,
    output wire [           SLICES-1:0] m_evt_valid,
    output wire [SLICES*`THB_EVT_W-1:0] m_evt_data
);

  localparam PAIRS = SLICES * CLUSTERS;
  localparam OUT_DEPTH = 2;
  localparam EVT_W = `THB_EVT_W;
  localparam ADDR_W = `THB_ADDR_W;
  localparam SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam ROW_W = SLICE_W + CLUSTER_W + SLOT_W;
  localparam CODED_W = WIDTH + CONTROL_CHECK_W;

  wire [      PAIRS-1:0] head_valid;
  wire [      PAIRS-1:0] head_last;
  wire [      PAIRS-1:0] head_lost;
  wire [PAIRS*WIDTH-1:0] head_data;
  wire [   CLUSTERS-1:0] room;

  `include "thb_transit_record.vh"

  // Error record of a queue row
  function [EVT_W-1:0] record_of;
    input payload;
    input control;
    input [ROW_W-1:0] row;
    begin
      record_of = thb_transit_record(RAM_ID, payload, control, {{(ADDR_W - ROW_W) {1'b0}}, row});
    end
  endfunction

  // ===========================================================================
  // Virtual output queues, one per slice and cluster
  // ===========================================================================

  // The queues of one slice share a RAM, because the slice writes one beat
  // and the allocator takes one beat from the slice in a cycle.
  genvar s;
  genvar c;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : gen_voq_slice
      localparam [SLICE_W-1:0] SLICE_INDEX = s;

      if (USE_RAM != 0) begin : gen_ram
        wire                        corrected;
        wire                        payload;
        wire                        control;
        wire [CLUSTER_W+SLOT_W-1:0] row;

        thb_xbar_shared_queue #(
            .WIDTH          (WIDTH),
            .QUEUES         (CLUSTERS),
            .DEPTH          (DEPTH),
            .ONE_POP        (1),
            .PAYLOAD_WORDS  (PAYLOAD_WORDS),
            .CONTROL_CHECK_W(CONTROL_CHECK_W),
            .MARK_LSB       (ERROR_BIT),
            .MARK_W         (1)
        ) u_voq (
            .clk          (clk),
            .rst_n        (rst_n),
            .s_valid      (s_valid[s]),
            .s_queue      (s_cluster[s*CLUSTER_W+:CLUSTER_W]),
            .s_data       (s_data[s*WIDTH+:WIDTH]),
            .pop          (match[s*CLUSTERS+:CLUSTERS]),
            .hint         ({CLUSTERS{1'b0}}),
            .head_valid   (head_valid[s*CLUSTERS+:CLUSTERS]),
            .head_data    (head_data[s*CLUSTERS*WIDTH+:CLUSTERS*WIDTH]),
            .head_lost    (head_lost[s*CLUSTERS+:CLUSTERS]),
            .ecc_corrected(corrected),
            .ecc_payload  (payload),
            .ecc_control  (control),
            .ecc_row      (row)
        );

        assign m_evt_valid[s] = corrected || payload || control;
        assign m_evt_data[s*EVT_W+:EVT_W] = record_of(payload, control, {SLICE_INDEX, row});
      end else begin : gen_flop
        // Every word is coded as a whole at the slice port and checked at
        // the head of its queue
        wire    [        CODED_W-1:0] coded;
        wire    [       CLUSTERS-1:0] single;
        wire    [       CLUSTERS-1:0] double;
        reg     [CLUSTERS*SLOT_W-1:0] slot_reg;
        reg                           taken_single;
        reg                           taken_double;
        reg     [      CLUSTER_W-1:0] taken_cluster;
        reg     [         SLOT_W-1:0] taken_slot;
        integer                       k;

        assign coded[0+:WIDTH] = s_data[s*WIDTH+:WIDTH];

        thb_secded_enc #(
            .DATA_W (WIDTH),
            .CHECK_W(CONTROL_CHECK_W)
        ) u_enc (
            .data (s_data[s*WIDTH+:WIDTH]),
            .check(coded[WIDTH+:CONTROL_CHECK_W])
        );

        for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_voq_cluster
          localparam Q = s * CLUSTERS + c;
          wire               push;
          wire [CODED_W-1:0] head;

          assign push = s_valid[s] && (s_cluster[s*CLUSTER_W+:CLUSTER_W] == c);

          /* verilator lint_off PINCONNECTEMPTY */
          // Credits bound the occupancy, so ready and count are not needed
          thb_fifo #(
              .WIDTH(CODED_W),
              .DEPTH(DEPTH)
          ) u_voq (
              .clk    (clk),
              .rst_n  (rst_n),
              .s_valid(push),
              .s_ready(),
              .s_data (coded),
              .m_valid(head_valid[Q]),
              .m_ready(match[Q]),
              .m_data (head),
              .count  ()
          );

          thb_secded_dec #(
              .DATA_W (WIDTH),
              .CHECK_W(CONTROL_CHECK_W)
          ) u_dec (
              .data      (head[0+:WIDTH]),
              .check     (head[WIDTH+:CONTROL_CHECK_W]),
              .data_out  (head_data[Q*WIDTH+:WIDTH]),
              .check_out (),
              .syndrome  (),
              .err_single(single[c]),
              .err_double(double[c])
          );
          /* verilator lint_on PINCONNECTEMPTY */

          assign head_lost[Q] = double[c];
        end

        // Queue slot of each head, for the record's row
        always @(posedge clk) begin
          if (!rst_n) begin
            slot_reg <= {(CLUSTERS * SLOT_W) {1'b0}};
          end else begin
            for (k = 0; k < CLUSTERS; k = k + 1) begin
              if (match[s*CLUSTERS+k]) begin
                slot_reg[k*SLOT_W+:SLOT_W] <= slot_reg[k*SLOT_W+:SLOT_W] + 1'b1;
              end
            end
          end
        end

        // The head taken by the allocator in this cycle
        always @(*) begin
          taken_single  = 1'b0;
          taken_double  = 1'b0;
          taken_cluster = {CLUSTER_W{1'b0}};
          taken_slot    = {SLOT_W{1'b0}};
          for (k = 0; k < CLUSTERS; k = k + 1) begin
            if (match[s*CLUSTERS+k]) begin
              taken_single  = single[k];
              taken_double  = double[k];
              taken_cluster = k[CLUSTER_W-1:0];
              taken_slot    = slot_reg[k*SLOT_W+:SLOT_W];
            end
          end
        end

        assign m_evt_valid[s] = taken_single || taken_double;
        assign m_evt_data[s*EVT_W+:EVT_W] = record_of(
            1'b0, taken_double, {SLICE_INDEX, taken_cluster, taken_slot}
        );
      end

      // A beat that lost its control fields closes any packet it was in
      for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_last
        localparam Q = s * CLUSTERS + c;
        assign head_last[Q] = (PACKET != 0) ? (head_data[Q*WIDTH+LAST_BIT] || head_lost[Q]) : 1'b1;
      end
    end
  endgenerate

  // ===========================================================================
  // Allocator
  // ===========================================================================

  thb_xbar_alloc #(
      .CLUSTERS(CLUSTERS),
      .SLICES  (SLICES),
      .SLICE_W (SLICE_W)
  ) u_alloc (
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
  // cluster's ready never reaches the allocator. A beat that lost its control
  // fields cannot be delivered and is dropped here, its credit returned.
  // After a fatal error every beat leaves with its error bit set.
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
          push = push | (match[k*CLUSTERS+c] && !head_lost[k*CLUSTERS+c]);
        end
        beat[ERROR_BIT] = beat[ERROR_BIT] || fatal;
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
