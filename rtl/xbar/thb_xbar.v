// =============================================================================
// thb_xbar.v
// Eight-by-four crossbar with credited channels
// =============================================================================

`include "thb_defs.vh"

module thb_xbar #(
    parameter CLUSTERS  = `THB_NUM_CLUSTERS,
    parameter SLICES    = `THB_NUM_SLICES,
    parameter CLUSTER_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1,
    parameter SLICE_W   = (SLICES > 1) ? $clog2(SLICES) : 1
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // Cluster side, requests
    input  wire [            CLUSTERS-1:0] s_req_valid,
    input  wire [    CLUSTERS*SLICE_W-1:0] s_req_slice,
    input  wire [CLUSTERS*`THB_XREQ_W-1:0] s_req_data,
    output wire [     CLUSTERS*SLICES-1:0] m_req_credit,
    // Cluster side, write data
    input  wire [            CLUSTERS-1:0] s_wd_valid,
    input  wire [    CLUSTERS*SLICE_W-1:0] s_wd_slice,
    input  wire [ CLUSTERS*`THB_XWD_W-1:0] s_wd_data,
    output wire [     CLUSTERS*SLICES-1:0] m_wd_credit,
    // Cluster side, responses
    output wire [            CLUSTERS-1:0] m_rsp_valid,
    input  wire [            CLUSTERS-1:0] m_rsp_ready,
    output wire [CLUSTERS*`THB_XRSP_W-1:0] m_rsp_data,
    output wire [            CLUSTERS-1:0] m_ack_valid,
    input  wire [            CLUSTERS-1:0] m_ack_ready,
    output wire [CLUSTERS*`THB_XACK_W-1:0] m_ack_data,
    // Slice side, requests
    output wire [              SLICES-1:0] m_req_valid,
    input  wire [              SLICES-1:0] m_req_ready,
    output wire [  SLICES*`THB_XREQ_W-1:0] m_req_data,
    output wire [    SLICES*CLUSTER_W-1:0] m_req_cluster,
    input  wire [     SLICES*CLUSTERS-1:0] s_req_admit,
    // Slice side, write data
    output wire [              SLICES-1:0] m_wd_valid,
    input  wire [              SLICES-1:0] m_wd_ready,
    output wire [   SLICES*`THB_XWD_W-1:0] m_wd_data,
    // Slice side, responses
    input  wire [              SLICES-1:0] s_rsp_valid,
    input  wire [    SLICES*CLUSTER_W-1:0] s_rsp_cluster,
    input  wire [  SLICES*`THB_XRSP_W-1:0] s_rsp_data,
    output wire [     SLICES*CLUSTERS-1:0] m_rsp_credit,
    input  wire [              SLICES-1:0] s_ack_valid,
    input  wire [    SLICES*CLUSTER_W-1:0] s_ack_cluster,
    input  wire [  SLICES*`THB_XACK_W-1:0] s_ack_data,
    output wire [     SLICES*CLUSTERS-1:0] m_ack_credit,
    // Error records to the RAS unit
    output wire                            m_evt_valid,
    output wire [          `THB_EVT_W-1:0] m_evt_data
);

  localparam REQ_W = `THB_XREQ_W;
  localparam WD_W = `THB_XWD_W;
  localparam WD_DEPTH = `THB_XWD_QDEPTH;
  localparam PAIRS = SLICES * CLUSTERS;
  localparam EVT_W = `THB_EVT_W;

  // Code words of the queues
  localparam REQ_CHECK_W = 9;
  localparam REQ_CODED_W = REQ_W + REQ_CHECK_W;
  localparam PAYLOAD_WORDS = 8;
  localparam WD_CHECK_W = 8;
  localparam RSP_CHECK_W = 6;
  localparam ACK_CHECK_W = 5;
  localparam WD_ROW_W = SLICE_W + $clog2(WD_DEPTH);

  // Error record sources: write data per cluster, two per request end,
  // response data and acknowledgements per slice
  localparam WD_SOURCE = 0;
  localparam REQ_SOURCE = WD_SOURCE + CLUSTERS;
  localparam RSP_SOURCE = REQ_SOURCE + 2 * SLICES;
  localparam ACK_SOURCE = RSP_SOURCE + SLICES;
  localparam ERR_SOURCES = ACK_SOURCE + SLICES;

  wire [         ERR_SOURCES-1:0] err_valid;
  wire [   ERR_SOURCES*EVT_W-1:0] err_data;
  wire                            fatal;

  // ===========================================================================
  // Cluster edge registers
  // ===========================================================================

  // Every packet is registered where it enters, and the slice-end queue is
  // written one cycle later, so the route across the crossbar gets a whole
  // cycle.
  reg  [            CLUSTERS-1:0] req_in_valid_reg;
  reg  [    CLUSTERS*SLICE_W-1:0] req_in_slice_reg;
  reg  [CLUSTERS*REQ_CODED_W-1:0] req_in_data_reg;
  wire [CLUSTERS*REQ_CODED_W-1:0] req_coded;
  reg  [            CLUSTERS-1:0] wd_in_valid_reg;
  reg  [    CLUSTERS*SLICE_W-1:0] wd_in_slice_reg;
  reg  [       CLUSTERS*WD_W-1:0] wd_in_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_in_valid_reg <= {CLUSTERS{1'b0}};
      wd_in_valid_reg  <= {CLUSTERS{1'b0}};
    end else begin
      req_in_valid_reg <= s_req_valid;
      wd_in_valid_reg  <= s_wd_valid;
    end
  end

  // Requests are coded as they enter, and checked at the head of their queue
  genvar s;
  genvar c;
  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_req_code
      assign req_coded[c*REQ_CODED_W+:REQ_W] = s_req_data[c*REQ_W+:REQ_W];

      thb_secded_enc #(
          .DATA_W (REQ_W),
          .CHECK_W(REQ_CHECK_W)
      ) u_enc (
          .data (s_req_data[c*REQ_W+:REQ_W]),
          .check(req_coded[c*REQ_CODED_W+REQ_W+:REQ_CHECK_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    req_in_slice_reg <= s_req_slice;
    req_in_data_reg  <= req_coded;
    wd_in_slice_reg  <= s_wd_slice;
    wd_in_data_reg   <= s_wd_data;
  end

  // ===========================================================================
  // Write-data queues, one RAM per cluster
  // ===========================================================================

  // A cluster sends at most one beat a cycle, so its queues to the four
  // slices share one write port. Several slices can take a head in the same
  // cycle, and the refills of the heads then take turns at the read port by
  // write, so one slice takes a whole write at one beat a cycle.
  wire [     PAIRS-1:0] req_pop;
  wire [     PAIRS-1:0] wd_pop;
  wire [     PAIRS-1:0] wd_hint;
  wire [     PAIRS-1:0] wd_head_valid;
  wire [PAIRS*WD_W-1:0] wd_head_data;

  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_wd_cluster
      localparam [CLUSTER_W-1:0] CLUSTER_INDEX = c;
      wire [     SLICES-1:0] pop;
      wire [     SLICES-1:0] hint;
      wire [     SLICES-1:0] head_valid;
      wire [SLICES*WD_W-1:0] head_data;
      wire                   corrected;
      wire                   payload;
      wire                   control;
      wire [   WD_ROW_W-1:0] row;

      /* verilator lint_off PINCONNECTEMPTY */
      // A beat that lost its control fields goes on with every poison bit set
      thb_xbar_shared_queue #(
          .WIDTH          (WD_W),
          .QUEUES         (SLICES),
          .DEPTH          (WD_DEPTH),
          .ONE_POP        (0),
          .HOLD           (1),
          .LAST_BIT       (`THB_XWD_LAST),
          .PAYLOAD_WORDS  (PAYLOAD_WORDS),
          .CONTROL_CHECK_W(WD_CHECK_W),
          .MARK_LSB       (`THB_XWD_POISON_LSB),
          .MARK_W         (`THB_POISON_W)
      ) u_wd_queue (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_valid      (wd_in_valid_reg[c]),
          .s_queue      (wd_in_slice_reg[c*SLICE_W+:SLICE_W]),
          .s_data       (wd_in_data_reg[c*WD_W+:WD_W]),
          .pop          (pop),
          .hint         (hint),
          .head_valid   (head_valid),
          .head_data    (head_data),
          .head_lost    (),
          .ecc_corrected(corrected),
          .ecc_payload  (payload),
          .ecc_control  (control),
          .ecc_row      (row)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign err_valid[WD_SOURCE+c] = corrected || payload || control;
      assign err_data[(WD_SOURCE+c)*EVT_W+:EVT_W] = {
        `THB_TRAM_XBAR_WDATA,
        {(`THB_ADDR_W - CLUSTER_W - WD_ROW_W) {1'b0}},
        CLUSTER_INDEX,
        row,
        control ? `THB_EVT_FATAL : `THB_EVT_TRANSIT,
        payload || control
      };

      // Heads are passed slice-major to the slice ends
      for (s = 0; s < SLICES; s = s + 1) begin : gen_wd_head
        assign pop[s] = wd_pop[s*CLUSTERS+c];
        assign hint[s] = wd_hint[s*CLUSTERS+c];
        assign wd_head_valid[s*CLUSTERS+c] = head_valid[s];
        assign wd_head_data[(s*CLUSTERS+c)*WD_W+:WD_W] = head_data[s*WD_W+:WD_W];
      end
    end
  endgenerate

  // ===========================================================================
  // Request ends, one per slice
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // Grants and matches are read only by the bound checker
  wire [PAIRS-1:0] req_grant;
  wire [PAIRS-1:0] rsp_match;
  wire [PAIRS-1:0] ack_match;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (s = 0; s < SLICES; s = s + 1) begin : gen_slice
      wire [CLUSTERS-1:0] req_push;
      wire [CLUSTERS-1:0] wd_push;

      for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_route
        assign req_push[c] = req_in_valid_reg[c] && (req_in_slice_reg[c*SLICE_W+:SLICE_W] == s);
        assign wd_push[c]  = wd_in_valid_reg[c] && (wd_in_slice_reg[c*SLICE_W+:SLICE_W] == s);
      end

      thb_xbar_req_slice #(
          .CLUSTERS (CLUSTERS),
          .CLUSTER_W(CLUSTER_W),
          .SLICE_W  (SLICE_W),
          .SLICE_ID (s),
          .CHECK_W  (REQ_CHECK_W)
      ) u_req_slice (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_req_valid  (req_push),
          .s_req_data   (req_in_data_reg),
          .req_pop      (req_pop[s*CLUSTERS+:CLUSTERS]),
          .s_wd_valid   (wd_push),
          .wd_head_valid(wd_head_valid[s*CLUSTERS+:CLUSTERS]),
          .wd_head_data (wd_head_data[s*CLUSTERS*WD_W+:CLUSTERS*WD_W]),
          .wd_pop       (wd_pop[s*CLUSTERS+:CLUSTERS]),
          .wd_hint      (wd_hint[s*CLUSTERS+:CLUSTERS]),
          .s_req_admit  (s_req_admit[s*CLUSTERS+:CLUSTERS]),
          .m_req_valid  (m_req_valid[s]),
          .m_req_ready  (m_req_ready[s]),
          .m_req_data   (m_req_data[s*REQ_W+:REQ_W]),
          .m_req_cluster(m_req_cluster[s*CLUSTER_W+:CLUSTER_W]),
          .m_wd_valid   (m_wd_valid[s]),
          .m_wd_ready   (m_wd_ready[s]),
          .m_wd_data    (m_wd_data[s*WD_W+:WD_W]),
          .req_grant    (req_grant[s*CLUSTERS+:CLUSTERS]),
          .fatal        (fatal),
          .m_evt_valid  (err_valid[REQ_SOURCE+2*s+:2]),
          .m_evt_data   (err_data[(REQ_SOURCE+2*s)*EVT_W+:2*EVT_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Request and write-data credits
  // ===========================================================================

  // Pops are indexed slice-major, credits cluster-major
  reg  [PAIRS-1:0] req_credit_reg;
  reg  [PAIRS-1:0] wd_credit_reg;
  wire [PAIRS-1:0] req_credit_next;
  wire [PAIRS-1:0] wd_credit_next;

  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_credit_cluster
      for (s = 0; s < SLICES; s = s + 1) begin : gen_credit_slice
        assign req_credit_next[c*SLICES+s] = req_pop[s*CLUSTERS+c];
        assign wd_credit_next[c*SLICES+s]  = wd_pop[s*CLUSTERS+c];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      req_credit_reg <= {PAIRS{1'b0}};
      wd_credit_reg  <= {PAIRS{1'b0}};
    end else begin
      req_credit_reg <= req_credit_next;
      wd_credit_reg  <= wd_credit_next;
    end
  end

  assign m_req_credit = req_credit_reg & {PAIRS{rst_n}};
  assign m_wd_credit  = wd_credit_reg & {PAIRS{rst_n}};

  // ===========================================================================
  // Response data and acknowledgement channels
  // ===========================================================================

  thb_xbar_rsp #(
      .CLUSTERS(CLUSTERS),
      .SLICES  (SLICES),
      .CLUSTER_W(CLUSTER_W),
      .SLICE_W (SLICE_W),
      .WIDTH   (`THB_XRSP_W),
      .DEPTH   (`THB_XRSP_QDEPTH),
      .PACKET  (1),
      .LAST_BIT(`THB_XRSP_LAST),
      .USE_RAM (1),
      .PAYLOAD_WORDS(PAYLOAD_WORDS),
      .CONTROL_CHECK_W(RSP_CHECK_W),
      .ERROR_BIT(`THB_XRSP_ERR),
      .RAM_ID(`THB_TRAM_XBAR_RSP)
  ) u_rsp (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_rsp_valid),
      .s_cluster  (s_rsp_cluster),
      .s_data     (s_rsp_data),
      .m_credit   (m_rsp_credit),
      .m_valid    (m_rsp_valid),
      .m_ready    (m_rsp_ready),
      .m_data     (m_rsp_data),
      .match      (rsp_match),
      .fatal      (fatal),
      .m_evt_valid(err_valid[RSP_SOURCE+:SLICES]),
      .m_evt_data (err_data[RSP_SOURCE*EVT_W+:SLICES*EVT_W])
  );

  // Acknowledgements are single beats, so no packet is ever held open
  thb_xbar_rsp #(
      .CLUSTERS(CLUSTERS),
      .SLICES  (SLICES),
      .CLUSTER_W(CLUSTER_W),
      .SLICE_W (SLICE_W),
      .WIDTH   (`THB_XACK_W),
      .DEPTH   (`THB_XACK_QDEPTH),
      .PACKET  (0),
      .LAST_BIT(0),
      .USE_RAM (0),
      .PAYLOAD_WORDS(0),
      .CONTROL_CHECK_W(ACK_CHECK_W),
      .ERROR_BIT(`THB_XACK_ERR),
      .RAM_ID(`THB_TRAM_XBAR_ACK)
  ) u_ack (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_ack_valid),
      .s_cluster  (s_ack_cluster),
      .s_data     (s_ack_data),
      .m_credit   (m_ack_credit),
      .m_valid    (m_ack_valid),
      .m_ready    (m_ack_ready),
      .m_data     (m_ack_data),
      .match      (ack_match),
      .fatal      (fatal),
      .m_evt_valid(err_valid[ACK_SOURCE+:SLICES]),
      .m_evt_data (err_data[ACK_SOURCE*EVT_W+:SLICES*EVT_W])
  );

  // ===========================================================================
  // Error records
  // ===========================================================================

  thb_xbar_err #(
      .SOURCES(ERR_SOURCES)
  ) u_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_evt_valid(err_valid),
      .s_evt_data (err_data),
      .m_evt_valid(m_evt_valid),
      .m_evt_data (m_evt_data),
      .fatal      (fatal)
  );

endmodule
