// =============================================================================
// thb_xbar_req_slice.v
// Crossbar request and write-data end of one slice
// =============================================================================

`include "thb_defs.vh"

module thb_xbar_req_slice #(
    parameter CLUSTERS  = `THB_NUM_CLUSTERS,
    parameter CLUSTER_W = `THB_CLUSTER_W,
    parameter SLICE_W   = `THB_SLICE_W,
    parameter SLICE_ID  = 0,
    parameter CHECK_W   = 9
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // Cluster edge, already registered and coded
    input  wire [                      CLUSTERS-1:0] s_req_valid,
    input  wire [CLUSTERS*(`THB_XREQ_W+CHECK_W)-1:0] s_req_data,
    output wire [                      CLUSTERS-1:0] req_pop,
    input  wire [                      CLUSTERS-1:0] s_wd_valid,
    // Write-data queue heads, held at the cluster end
    input  wire [                      CLUSTERS-1:0] wd_head_valid,
    input  wire [           CLUSTERS*`THB_XWD_W-1:0] wd_head_data,
    output wire [                      CLUSTERS-1:0] wd_pop,
    output wire [                      CLUSTERS-1:0] wd_hint,
    // Slice port
    input  wire [                      CLUSTERS-1:0] s_req_admit,
    output wire                                      m_req_valid,
    input  wire                                      m_req_ready,
    output reg  [                   `THB_XREQ_W-1:0] m_req_data,
    output wire [                     CLUSTER_W-1:0] m_req_cluster,
    output wire                                      m_wd_valid,
    input  wire                                      m_wd_ready,
    output reg  [                    `THB_XWD_W-1:0] m_wd_data,
    output wire [                      CLUSTERS-1:0] req_grant,
    // Errors: a corrected request taken, and a lost one dropped
    input  wire                                      fatal,
    output wire [                               1:0] m_evt_valid,
    output wire [                  2*`THB_EVT_W-1:0] m_evt_data
);

  localparam REQ_W = `THB_XREQ_W;
  localparam WD_W = `THB_XWD_W;
  localparam REQ_DEPTH = `THB_XREQ_QDEPTH;
  localparam FREE_W = `THB_XWD_CREDIT_W;
  localparam BEATS_W = 3;
  localparam LAST_W = `THB_BEAT_INDEX_W;
  localparam GRANT_W = CLUSTER_W + LAST_W;
  localparam GRANT_DEPTH = 4;
  localparam CODED_W = REQ_W + CHECK_W;
  localparam FIFO_DEPTH = REQ_DEPTH - 1;
  localparam SLOT_W = (REQ_DEPTH > 1) ? $clog2(REQ_DEPTH) : 1;
  localparam integer LAST_INDEX = FIFO_DEPTH - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_INDEX[SLOT_W-1:0];
  localparam EVT_W = `THB_EVT_W;
  localparam ADDR_W = `THB_ADDR_W;
  localparam LINE_LSB = `THB_ADDR_LINE_LSB;
  localparam ROW_W = SLICE_W + CLUSTER_W + SLOT_W;
  localparam [SLICE_W-1:0] SLICE_INDEX = SLICE_ID;

  // ===========================================================================
  // Beats carried by a request
  // ===========================================================================

  function [BEATS_W-1:0] beats_of;
    input [`THB_XOP_W-1:0] op;
    input [`THB_SIZE_W-1:0] size;
    begin
      beats_of = 3'd0;
      if (op == `THB_XOP_ATOMIC) begin
        beats_of = 3'd1;
      end else if (op == `THB_XOP_WRITE) begin
        case (size)
          `THB_SIZE_128: beats_of = 3'd2;
          `THB_SIZE_256: beats_of = 3'd4;
          default:       beats_of = 3'd1;
        endcase
      end
    end
  endfunction

  // ===========================================================================
  // Request queues
  // ===========================================================================

  // The oldest request of each queue is checked and corrected on its way
  // into a head register, which keeps the check off the grant path. A
  // request that finds the FIFO empty and the head free goes straight into
  // the head.
  wire [  CLUSTERS*REQ_W-1:0] req_head_data;
  wire [CLUSTERS*BEATS_W-1:0] head_beats;
  wire [ CLUSTERS*SLOT_W-1:0] head_slot;
  wire [        CLUSTERS-1:0] head_single;
  wire [        CLUSTERS-1:0] eligible;
  wire [        CLUSTERS-1:0] lost;
  wire [        CLUSTERS-1:0] discard;
  wire                        grant_room;
  wire                        req_accept;

  reg  [ CLUSTERS*FREE_W-1:0] wd_free_reg;
  reg  [ CLUSTERS*FREE_W-1:0] wd_free_next;

  genvar c;
  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_cluster
      wire               fifo_valid;
      wire [CODED_W-1:0] fifo_data;
      wire               head_free;
      wire               head_bypass;
      wire               head_load;
      wire [CODED_W-1:0] coded_next;
      wire [  REQ_W-1:0] checked;
      wire               single;
      wire               double;
      reg                head_valid_reg;
      reg  [  REQ_W-1:0] head_data_reg;
      reg                head_single_reg;
      reg                head_double_reg;
      reg  [BEATS_W-1:0] head_beats_reg;
      reg  [ SLOT_W-1:0] head_slot_reg;
      reg  [ SLOT_W-1:0] read_slot_reg;

      assign head_free   = !head_valid_reg || req_pop[c];
      assign head_bypass = s_req_valid[c] && head_free && !fifo_valid;
      assign head_load   = head_free && (fifo_valid || s_req_valid[c]);
      assign coded_next  = fifo_valid ? fifo_data : s_req_data[c*CODED_W+:CODED_W];

      /* verilator lint_off PINCONNECTEMPTY */
      // Credits bound the occupancy, so ready and count are not needed
      thb_fifo #(
          .WIDTH(CODED_W),
          .DEPTH(FIFO_DEPTH)
      ) u_req_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_req_valid[c] && !head_bypass),
          .s_ready(),
          .s_data (s_req_data[c*CODED_W+:CODED_W]),
          .m_valid(fifo_valid),
          .m_ready(head_free),
          .m_data (fifo_data),
          .count  ()
      );

      // Every field of a request identifies or orders it, so the whole
      // packet is one control code word
      thb_secded_dec #(
          .DATA_W (REQ_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      (coded_next[0+:REQ_W]),
          .check     (coded_next[REQ_W+:CHECK_W]),
          .data_out  (checked),
          .check_out (),
          .syndrome  (),
          .err_single(single),
          .err_double(double)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // FIFO entry of the next head, for the record's row
      always @(posedge clk) begin
        if (!rst_n) begin
          read_slot_reg <= {SLOT_W{1'b0}};
        end else if (head_free && fifo_valid) begin
          read_slot_reg <= (read_slot_reg == LAST_SLOT) ? {SLOT_W{1'b0}} : read_slot_reg + 1'b1;
        end
      end

      // Head register
      always @(posedge clk) begin
        if (!rst_n) begin
          head_valid_reg  <= 1'b0;
          head_single_reg <= 1'b0;
          head_double_reg <= 1'b0;
        end else if (head_load) begin
          head_valid_reg  <= 1'b1;
          head_single_reg <= single;
          head_double_reg <= double;
        end else if (req_pop[c]) begin
          head_valid_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (head_load) begin
          head_data_reg <= checked;
          head_beats_reg <= beats_of(
              checked[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB],
              checked[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB]
          );
          head_slot_reg <= read_slot_reg;
        end
      end

      assign req_head_data[c*REQ_W+:REQ_W] = head_data_reg;
      assign head_beats[c*BEATS_W+:BEATS_W] = head_beats_reg;
      assign head_slot[c*SLOT_W+:SLOT_W] = head_slot_reg;
      assign head_single[c] = head_single_reg;
      assign lost[c] = head_valid_reg && head_double_reg;

      // A request competes once its beats are all queued
      assign eligible[c] = head_valid_reg && !head_double_reg && s_req_admit[c] &&
          ({1'b0, wd_free_reg[c*FREE_W+:FREE_W]} >= {2'b00, head_beats_reg}) &&
          (grant_room || (head_beats_reg == {BEATS_W{1'b0}}));

      assign req_pop[c] = (req_accept && req_grant[c]) || discard[c];
    end
  endgenerate

  // A request whose fields were lost is dropped from the head, one a cycle
  assign discard = lost & ~(lost - 1'b1);

  // ===========================================================================
  // Request arbiter
  // ===========================================================================

  wire grant_valid;

  thb_rr_arb #(
      .N(CLUSTERS)
  ) u_req_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .advance    (req_accept),
      .grant      (req_grant),
      .grant_index(m_req_cluster),
      .grant_valid(grant_valid)
  );

  assign m_req_valid = rst_n && grant_valid;
  assign req_accept  = m_req_valid && m_req_ready;

  reg [BEATS_W-1:0] granted_beats;
  integer i;

  always @(*) begin
    m_req_data    = {REQ_W{1'b0}};
    granted_beats = {BEATS_W{1'b0}};
    for (i = 0; i < CLUSTERS; i = i + 1) begin
      m_req_data    = m_req_data | ({REQ_W{req_grant[i]}} & req_head_data[i*REQ_W+:REQ_W]);
      granted_beats = granted_beats | ({BEATS_W{req_grant[i]}} & head_beats[i*BEATS_W+:BEATS_W]);
    end
  end

  // ===========================================================================
  // Unclaimed write beats per cluster
  // ===========================================================================

  // A dropped request claims no beats, because its size was lost with it

  always @(*) begin
    for (i = 0; i < CLUSTERS; i = i + 1) begin
      wd_free_next[i*FREE_W+:FREE_W] = wd_free_reg[i*FREE_W+:FREE_W] + {{(FREE_W - 1) {1'b0}}, s_wd_valid[i]};
      if (req_accept && req_grant[i]) begin
        wd_free_next[i*FREE_W+:FREE_W] = wd_free_next[i*FREE_W+:FREE_W] -
            {{(FREE_W - BEATS_W) {1'b0}}, head_beats[i*BEATS_W+:BEATS_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wd_free_reg <= {(CLUSTERS * FREE_W) {1'b0}};
    end else begin
      wd_free_reg <= wd_free_next;
    end
  end

  // ===========================================================================
  // Grant order for write data
  // ===========================================================================

  // The oldest grant sits in a head register with the one-hot select of its
  // cluster, and the FIFO behind it holds the rest
  wire                 grant_push;
  wire [  GRANT_W-1:0] grant_entry;
  wire                 grant_pop;
  wire                 grant_fifo_valid;
  wire [  GRANT_W-1:0] grant_fifo_data;
  wire                 grant_head_free;
  wire                 grant_bypass;
  wire                 grant_load;
  wire [  GRANT_W-1:0] grant_load_entry;
  wire [CLUSTER_W-1:0] load_cluster;
  wire [ CLUSTERS-1:0] load_select;
  wire [ CLUSTERS-1:0] fifo_select;
  wire [ CLUSTERS-1:0] select_next;
  wire [   LAST_W-1:0] head_last;
  wire [   LAST_W-1:0] granted_last;
  reg                  grant_head_valid_reg;
  reg  [   LAST_W-1:0] grant_last_reg;
  reg  [ CLUSTERS-1:0] wd_select_reg;

  // Last beat index of 1, 2 or 4 beats
  assign granted_last     = granted_beats[2] ? 2'd3 : (granted_beats[1] ? 2'd1 : 2'd0);
  assign grant_push       = req_accept && (granted_beats != {BEATS_W{1'b0}});
  assign grant_entry      = {m_req_cluster, granted_last};

  assign grant_head_free  = !grant_head_valid_reg || grant_pop;
  assign grant_bypass     = grant_push && grant_head_free && !grant_fifo_valid;
  assign grant_load       = grant_head_free && (grant_fifo_valid || grant_push);
  assign grant_load_entry = grant_fifo_valid ? grant_fifo_data : grant_entry;
  assign load_cluster     = grant_load_entry[GRANT_W-1:LAST_W];

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the registered full flag is used, to keep the pop out of the arbiter
  thb_fifo #(
      .WIDTH(GRANT_W),
      .DEPTH(GRANT_DEPTH - 1)
  ) u_grant_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(grant_push && !grant_bypass),
      .s_ready(grant_room),
      .s_data (grant_entry),
      .m_valid(grant_fifo_valid),
      .m_ready(grant_head_free),
      .m_data (grant_fifo_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_load_select
      assign load_select[c] = (load_cluster == c);
      assign fifo_select[c] = (grant_fifo_data[GRANT_W-1:LAST_W] == c);
    end
  endgenerate

  assign select_next = grant_load ? load_select : (grant_pop ? {CLUSTERS{1'b0}} : wd_select_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_head_valid_reg <= 1'b0;
      wd_select_reg        <= {CLUSTERS{1'b0}};
    end else begin
      grant_head_valid_reg <= grant_load || (grant_head_valid_reg && !grant_pop);
      wd_select_reg        <= select_next;
    end
  end

  always @(posedge clk) begin
    if (grant_load) begin
      grant_last_reg <= grant_load_entry[LAST_W-1:0];
    end
  end

  assign head_last = grant_last_reg;

  // Expected pops of the next cycle, for the reads of the write-data RAMs.
  // A grant that is pushed in this cycle is left out, to keep the request
  // arbiter off the RAM read path.
  assign wd_hint = {CLUSTERS{m_wd_ready}} &
      (grant_pop ? ({CLUSTERS{grant_fifo_valid}} & fifo_select) : wd_select_reg);

  // ===========================================================================
  // Write-data output
  // ===========================================================================

  reg  [  LAST_W-1:0] beat_reg;
  reg  [  LAST_W-1:0] beat_next;
  wire [CLUSTERS-1:0] wd_select;
  wire                wd_accept;
  wire                beat_last;

  assign wd_select  = wd_select_reg;
  assign wd_pop     = wd_select & {CLUSTERS{wd_accept}};
  assign m_wd_valid = rst_n && |(wd_select & wd_head_valid);
  assign wd_accept  = m_wd_valid && m_wd_ready;
  assign beat_last  = (beat_reg == head_last);
  assign grant_pop  = wd_accept && beat_last;

  // After a fatal error every write beat leaves poisoned whole, because a
  // dropped write can leave its beats to the requests behind it
  always @(*) begin
    m_wd_data = {WD_W{1'b0}};
    for (i = 0; i < CLUSTERS; i = i + 1) begin
      m_wd_data = m_wd_data | ({WD_W{wd_select[i]}} & wd_head_data[i*WD_W+:WD_W]);
    end
    m_wd_data[`THB_XWD_POISON_MSB:`THB_XWD_POISON_LSB] =
        m_wd_data[`THB_XWD_POISON_MSB:`THB_XWD_POISON_LSB] | {`THB_POISON_W{fatal}};
  end

  always @(*) begin
    beat_next = beat_reg;
    if (wd_accept) begin
      beat_next = beat_last ? {LAST_W{1'b0}} : beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {LAST_W{1'b0}};
    end else begin
      beat_reg <= beat_next;
    end
  end

  // ===========================================================================
  // Error records
  // ===========================================================================

  reg                  granted_single;
  reg  [   SLOT_W-1:0] discard_slot;
  reg  [CLUSTER_W-1:0] discard_cluster;
  wire [   ADDR_W-1:0] granted_line;
  wire [    ROW_W-1:0] discard_row;

  always @(*) begin
    granted_single  = 1'b0;
    discard_slot    = {SLOT_W{1'b0}};
    discard_cluster = {CLUSTER_W{1'b0}};
    for (i = 0; i < CLUSTERS; i = i + 1) begin
      granted_single = granted_single || (req_grant[i] && head_single[i]);
      if (discard[i]) begin
        discard_slot    = head_slot[i*SLOT_W+:SLOT_W];
        discard_cluster = i[CLUSTER_W-1:0];
      end
    end
  end

  assign granted_line = {
    m_req_data[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB+LINE_LSB], {LINE_LSB{1'b0}}
  };
  assign discard_row = {SLICE_INDEX, discard_cluster, discard_slot};

  // Corrected request, with its line address
  assign m_evt_valid[0] = req_accept && granted_single;
  assign m_evt_data[0+:EVT_W] = {
    `THB_TRAM_XBAR_REQ, granted_line, `THB_EVT_TRANSIT, `THB_EVT_SEV_CORRECTED
  };

  // Dropped request, with its queue row
  assign m_evt_valid[1] = |discard;
  assign m_evt_data[EVT_W+:EVT_W] = {
    `THB_TRAM_XBAR_REQ,
    {(ADDR_W - ROW_W) {1'b0}},
    discard_row,
    `THB_EVT_FATAL,
    `THB_EVT_SEV_UNCORRECTED
  };

endmodule
