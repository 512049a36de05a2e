// =============================================================================
// thb_xbar_chk.sv
// Bound checker for thb_xbar
// =============================================================================

`include "thb_defs.vh"

module thb_xbar_chk #(
    parameter int CLUSTERS  = `THB_NUM_CLUSTERS,
    parameter int SLICES    = `THB_NUM_SLICES,
    parameter int SLICE_W   = `THB_SLICE_W,
    parameter int CLUSTER_W = `THB_CLUSTER_W,
    parameter int REQ_W     = `THB_XREQ_W,
    parameter int WD_W      = `THB_XWD_W,
    parameter int RSP_W     = `THB_XRSP_W,
    parameter int ACK_W     = `THB_XACK_W,
    parameter int PAIRS     = CLUSTERS * SLICES,
    parameter int EVT_W     = `THB_EVT_W,
    // Write data per cluster, two per request end, responses and acknowledgements per slice
    parameter int ERR_SOURCES = CLUSTERS + 4 * SLICES
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [        CLUSTERS-1:0] s_req_valid,
    input logic [CLUSTERS*SLICE_W-1:0] s_req_slice,
    input logic [  CLUSTERS*REQ_W-1:0] s_req_data,
    input logic [           PAIRS-1:0] m_req_credit,
    input logic [        CLUSTERS-1:0] s_wd_valid,
    input logic [CLUSTERS*SLICE_W-1:0] s_wd_slice,
    input logic [   CLUSTERS*WD_W-1:0] s_wd_data,
    input logic [           PAIRS-1:0] m_wd_credit,
    input logic [        CLUSTERS-1:0] m_rsp_valid,
    input logic [        CLUSTERS-1:0] m_rsp_ready,
    input logic [  CLUSTERS*RSP_W-1:0] m_rsp_data,
    input logic [        CLUSTERS-1:0] m_ack_valid,
    input logic [        CLUSTERS-1:0] m_ack_ready,
    input logic [  CLUSTERS*ACK_W-1:0] m_ack_data,
    input logic [          SLICES-1:0] m_req_valid,
    input logic [          SLICES-1:0] m_req_ready,
    input logic [    SLICES*REQ_W-1:0] m_req_data,
    input logic [SLICES*CLUSTER_W-1:0] m_req_cluster,
    input logic [           PAIRS-1:0] s_req_admit,
    input logic [          SLICES-1:0] m_wd_valid,
    input logic [          SLICES-1:0] m_wd_ready,
    input logic [     SLICES*WD_W-1:0] m_wd_data,
    input logic [          SLICES-1:0] s_rsp_valid,
    input logic [SLICES*CLUSTER_W-1:0] s_rsp_cluster,
    input logic [    SLICES*RSP_W-1:0] s_rsp_data,
    input logic [           PAIRS-1:0] m_rsp_credit,
    input logic [          SLICES-1:0] s_ack_valid,
    input logic [SLICES*CLUSTER_W-1:0] s_ack_cluster,
    input logic [    SLICES*ACK_W-1:0] s_ack_data,
    input logic [           PAIRS-1:0] m_ack_credit,
    // Internal, slice-major
    input logic [           PAIRS-1:0] req_grant,
    input logic [           PAIRS-1:0] rsp_match,
    input logic [           PAIRS-1:0] ack_match,
    // Records of the queue checks, before the merge
    input logic [      ERR_SOURCES-1:0] err_valid,
    input logic [ERR_SOURCES*EVT_W-1:0] err_data
);

  // ---------------------------------------------------------------------------
  // Damage from an uncorrectable queue word
  // ---------------------------------------------------------------------------

  // A poisoned, marked or dropped packet no longer matches the models, so the
  // checks of data, order and occupancy stop at the first uncorrectable record
  // until the next reset. The testbench checks the damaged packets itself.
  logic damaged_reg;
  logic damaged_now;

  always_comb begin
    damaged_now = 1'b0;
    for (int i = 0; i < ERR_SOURCES; i++) begin
      if (err_valid[i] && err_data[i*EVT_W+`THB_EVT_SEV]) damaged_now = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) damaged_reg <= 1'b0;
    else if (damaged_now) damaged_reg <= 1'b1;
  end

  wire damaged = damaged_reg || damaged_now;

  localparam int REQ_DEPTH = `THB_XREQ_QDEPTH;
  localparam int WD_DEPTH = `THB_XWD_QDEPTH;
  localparam int RSP_DEPTH = `THB_XRSP_QDEPTH;
  localparam int ACK_DEPTH = `THB_XACK_QDEPTH;
  localparam int OUT_DEPTH = 2;

  function automatic int beats_for(logic [REQ_W-1:0] packet);
    logic [`THB_XOP_W-1:0] op;
    op = packet[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB];
    if (op == `THB_XOP_ATOMIC) return 1;
    if (op != `THB_XOP_WRITE) return 0;
    case (packet[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB])
      `THB_SIZE_128: return 2;
      `THB_SIZE_256: return 4;
      default:       return 1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Queue models
  // ---------------------------------------------------------------------------

  // Request and write-data models are indexed c*SLICES+s, responses s*CLUSTERS+c
  logic [REQ_W-1:0] req_model      [   PAIRS] [$];
  logic [ WD_W-1:0] wd_model       [   PAIRS] [$];
  int               wd_claimed     [   PAIRS];
  int               grant_cluster  [  SLICES] [$];
  int               grant_beats    [  SLICES] [$];
  int               grant_beat_seen[  SLICES];
  logic [RSP_W-1:0] rsp_model      [   PAIRS] [$];
  logic [RSP_W-1:0] rsp_out_model  [CLUSTERS] [$];
  logic [ACK_W-1:0] ack_model      [   PAIRS] [$];
  logic [ACK_W-1:0] ack_out_model  [CLUSTERS] [$];

  // Credits held by senders' packets, as the senders see them
  int               req_held       [   PAIRS];
  int               wd_held        [   PAIRS];
  int               rsp_held       [   PAIRS];
  int               ack_held       [   PAIRS];

  // Copies made with nonblocking assignments, so the properties see the
  // models as they stood during the sampled cycle
  logic [REQ_W-1:0] req_head       [   PAIRS];
  bit               req_head_valid [   PAIRS];
  int               wd_ready_beats [   PAIRS];
  logic [ WD_W-1:0] wd_expected    [  SLICES];
  bit               wd_expected_ok [  SLICES];
  logic [PAIRS-1:0] wd_left;
  bit               rsp_queued     [   PAIRS];
  logic [RSP_W-1:0] rsp_out_head   [CLUSTERS];
  bit               rsp_out_ok     [CLUSTERS];
  bit               ack_queued     [   PAIRS];
  logic [ACK_W-1:0] ack_out_head   [CLUSTERS];
  bit               ack_out_ok     [CLUSTERS];
  int               req_held_q     [   PAIRS];
  int               wd_held_q      [   PAIRS];
  int               rsp_held_q     [   PAIRS];
  int               ack_held_q     [   PAIRS];
  int               rsp_out_count  [CLUSTERS];
  int               ack_out_count  [CLUSTERS];
  bit               open_valid     [CLUSTERS];
  int               open_slice     [CLUSTERS];

  always @(posedge clk) begin
    logic [PAIRS-1:0] left;
    left = '0;
    if (!rst_n) begin
      for (int q = 0; q < PAIRS; q++) begin
        req_model[q].delete();
        wd_model[q].delete();
        rsp_model[q].delete();
        ack_model[q].delete();
        wd_claimed[q] = 0;
        req_held[q]   = 0;
        wd_held[q]    = 0;
        rsp_held[q]   = 0;
        ack_held[q]   = 0;
      end
      for (int s = 0; s < SLICES; s++) begin
        grant_cluster[s].delete();
        grant_beats[s].delete();
        grant_beat_seen[s] = 0;
      end
      for (int c = 0; c < CLUSTERS; c++) begin
        rsp_out_model[c].delete();
        ack_out_model[c].delete();
        open_valid[c] <= 1'b0;
        open_slice[c] <= 0;
      end
    end else begin
      // Departures on the slice side
      for (int s = 0; s < SLICES; s++) begin
        if (m_req_valid[s] && m_req_ready[s]) begin
          int c;
          int q;
          int beats;
          c = int'(m_req_cluster[s*CLUSTER_W+:CLUSTER_W]);
          q = c * SLICES + s;
          if (req_model[q].size() != 0) begin
            beats = beats_for(req_model[q].pop_front());
            if (beats != 0) begin
              grant_cluster[s].push_back(c);
              grant_beats[s].push_back(beats);
              wd_claimed[q] += beats;
            end
          end
        end
        if (m_wd_valid[s] && m_wd_ready[s] && grant_cluster[s].size() != 0) begin
          int c;
          int q;
          c = grant_cluster[s][0];
          q = c * SLICES + s;
          left[q] = 1'b1;
          if (wd_model[q].size() != 0) void'(wd_model[q].pop_front());
          wd_claimed[q]--;
          grant_beat_seen[s]++;
          if (grant_beat_seen[s] == grant_beats[s][0]) begin
            void'(grant_cluster[s].pop_front());
            void'(grant_beats[s].pop_front());
            grant_beat_seen[s] = 0;
          end
        end
      end

      // Departures on the cluster side, then matches into the output stages
      for (int c = 0; c < CLUSTERS; c++) begin
        if (m_rsp_valid[c] && m_rsp_ready[c] && rsp_out_model[c].size() != 0) begin
          void'(rsp_out_model[c].pop_front());
        end
        if (m_ack_valid[c] && m_ack_ready[c] && ack_out_model[c].size() != 0) begin
          void'(ack_out_model[c].pop_front());
        end
        for (int s = 0; s < SLICES; s++) begin
          int q;
          q = s * CLUSTERS + c;
          if (rsp_match[q] && rsp_model[q].size() != 0) begin
            logic [RSP_W-1:0] beat;
            beat = rsp_model[q].pop_front();
            rsp_out_model[c].push_back(beat);
            open_valid[c] <= !beat[`THB_XRSP_LAST];
            open_slice[c] <= s;
          end
          if (ack_match[q] && ack_model[q].size() != 0) begin
            ack_out_model[c].push_back(ack_model[q].pop_front());
          end
        end
      end

      // Arrivals and credit returns
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int s = 0; s < SLICES; s++) begin
          int q;
          int p;
          q = c * SLICES + s;
          p = s * CLUSTERS + c;
          if (s_req_valid[c] && (int'(s_req_slice[c*SLICE_W+:SLICE_W]) == s)) begin
            req_model[q].push_back(s_req_data[c*REQ_W+:REQ_W]);
            req_held[q]++;
          end
          if (s_wd_valid[c] && (int'(s_wd_slice[c*SLICE_W+:SLICE_W]) == s)) begin
            wd_model[q].push_back(s_wd_data[c*WD_W+:WD_W]);
            wd_held[q]++;
          end
          if (s_rsp_valid[s] && (int'(s_rsp_cluster[s*CLUSTER_W+:CLUSTER_W]) == c)) begin
            rsp_model[p].push_back(s_rsp_data[s*RSP_W+:RSP_W]);
            rsp_held[p]++;
          end
          if (s_ack_valid[s] && (int'(s_ack_cluster[s*CLUSTER_W+:CLUSTER_W]) == c)) begin
            ack_model[p].push_back(s_ack_data[s*ACK_W+:ACK_W]);
            ack_held[p]++;
          end
          if (m_req_credit[q]) req_held[q]--;
          if (m_wd_credit[q]) wd_held[q]--;
          if (m_rsp_credit[p]) rsp_held[p]--;
          if (m_ack_credit[p]) ack_held[p]--;
        end
      end
    end

    // Snapshots for the properties
    for (int q = 0; q < PAIRS; q++) begin
      req_head_valid[q] <= (req_model[q].size() != 0);
      req_head[q]       <= (req_model[q].size() != 0) ? req_model[q][0] : '0;
      wd_ready_beats[q] <= wd_model[q].size() - wd_claimed[q];
      rsp_queued[q]     <= (rsp_model[q].size() != 0);
      ack_queued[q]     <= (ack_model[q].size() != 0);
      req_held_q[q]     <= req_held[q];
      wd_held_q[q]      <= wd_held[q];
      rsp_held_q[q]     <= rsp_held[q];
      ack_held_q[q]     <= ack_held[q];
    end
    for (int s = 0; s < SLICES; s++) begin
      int q;
      wd_expected_ok[s] <= 1'b0;
      wd_expected[s]    <= '0;
      if (grant_cluster[s].size() != 0) begin
        q = grant_cluster[s][0] * SLICES + s;
        if (wd_model[q].size() != 0) begin
          wd_expected_ok[s] <= 1'b1;
          wd_expected[s]    <= wd_model[q][0];
        end
      end
    end
    for (int c = 0; c < CLUSTERS; c++) begin
      rsp_out_ok[c]    <= (rsp_out_model[c].size() != 0);
      rsp_out_head[c]  <= (rsp_out_model[c].size() != 0) ? rsp_out_model[c][0] : '0;
      ack_out_ok[c]    <= (ack_out_model[c].size() != 0);
      ack_out_head[c]  <= (ack_out_model[c].size() != 0) ? ack_out_model[c][0] : '0;
      rsp_out_count[c] <= rsp_out_model[c].size();
      ack_out_count[c] <= ack_out_model[c].size();
    end
    wd_left <= left;
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> ((m_req_valid == '0) && (m_wd_valid == '0) && (m_rsp_valid == '0) &&
                  (m_ack_valid == '0) && (m_req_credit == '0) && (m_wd_credit == '0) &&
                  (m_rsp_credit == '0) && (m_ack_credit == '0)));

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  // Each credit returns exactly one cycle after its entry leaves the queue.
  // The cycle after reset looks back at a cycle sampled in reset, so no
  // credit may return in it.
  a_rsp_credit_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_credit == ($past(rst_n) ? $past(rsp_match) : '0));

  a_ack_credit_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ack_credit == ($past(rst_n) ? $past(ack_match) : '0));

  a_wd_credit_timing :
  assert property (@(posedge clk) disable iff (!rst_n || damaged) $past(rst_n) |-> (m_wd_credit == wd_left));

  genvar gc;
  genvar gs;
  generate
    for (gc = 0; gc < CLUSTERS; gc++) begin : gen_cluster
      for (gs = 0; gs < SLICES; gs++) begin : gen_pair
        localparam int Q = gc * SLICES + gs;
        localparam int P = gs * CLUSTERS + gc;

        a_req_credit_timing :
        assert property (@(posedge clk) disable iff (!rst_n || damaged) m_req_credit[Q] == $past(
            m_req_valid[gs] && m_req_ready[gs] &&
                                     (int'(m_req_cluster[gs*CLUSTER_W+:CLUSTER_W]) == gc)
        ));

        // No sender holds more than the depth, and no credit comes back
        // that was not taken
        a_req_no_overflow :
        assert property (@(posedge clk) disable iff (!rst_n || damaged)
            (req_held_q[Q] >= 0) && (req_held_q[Q] <= REQ_DEPTH));
        a_wd_no_overflow :
        assert property (@(posedge clk) disable iff (!rst_n || damaged)
            (wd_held_q[Q] >= 0) && (wd_held_q[Q] <= WD_DEPTH));
        a_rsp_no_overflow :
        assert property (@(posedge clk) disable iff (!rst_n || damaged)
            (rsp_held_q[P] >= 0) && (rsp_held_q[P] <= RSP_DEPTH));
        a_ack_no_overflow :
        assert property (@(posedge clk) disable iff (!rst_n || damaged)
            (ack_held_q[P] >= 0) && (ack_held_q[P] <= ACK_DEPTH));
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Requests and write data
  // ---------------------------------------------------------------------------

  generate
    for (gs = 0; gs < SLICES; gs++) begin : gen_slice
      logic [CLUSTER_W-1:0] cluster;
      int                   q;
      assign cluster = m_req_cluster[gs*CLUSTER_W+:CLUSTER_W];
      assign q       = int'(cluster) * SLICES + gs;

      a_grant_onehot :
      assert property (@(posedge clk) disable iff (!rst_n || damaged) $onehot0(
          req_grant[gs*CLUSTERS+:CLUSTERS]
      ));

      a_grant_matches_cluster :
      assert property (@(posedge clk) disable iff (!rst_n || damaged)
          m_req_valid[gs] |-> req_grant[gs*CLUSTERS+int'(cluster)]);

      a_req_admitted :
      assert property (@(posedge clk) disable iff (!rst_n || damaged)
          m_req_valid[gs] |-> s_req_admit[gs*CLUSTERS+int'(cluster)]);

      // Order per cluster and slice, against the model of what went in
      a_req_in_order :
      assert property (@(posedge clk) disable iff (!rst_n || damaged)
          (m_req_valid[gs] && m_req_ready[gs]) |->
          (req_head_valid[q] && (m_req_data[gs*REQ_W+:REQ_W] == req_head[q])));

      // Every beat of a granted request is already in its queue
      a_req_data_complete :
      assert property (@(posedge clk) disable iff (!rst_n || damaged)
          (m_req_valid[gs] && m_req_ready[gs]) |->
          (wd_ready_beats[q] >= beats_for(
          m_req_data[gs*REQ_W+:REQ_W]
      )));

      // Beats leave in grant order, whole requests at a time
      a_wd_in_order :
      assert property (@(posedge clk) disable iff (!rst_n || damaged)
          (m_wd_valid[gs] && m_wd_ready[gs]) |->
          (wd_expected_ok[gs] && (m_wd_data[gs*WD_W+:WD_W] == wd_expected[gs])));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Responses and acknowledgements
  // ---------------------------------------------------------------------------

  generate
    for (gs = 0; gs < SLICES; gs++) begin : gen_row
      a_rsp_row_onehot :
      assert property (@(posedge clk) disable iff (!rst_n || damaged) $onehot0(
          rsp_match[gs*CLUSTERS+:CLUSTERS]
      ));
      a_ack_row_onehot :
      assert property (@(posedge clk) disable iff (!rst_n || damaged) $onehot0(
          ack_match[gs*CLUSTERS+:CLUSTERS]
      ));
    end

    for (gc = 0; gc < CLUSTERS; gc++) begin : gen_column
      logic [SLICES-1:0] rsp_column;
      logic [SLICES-1:0] ack_column;
      for (gs = 0; gs < SLICES; gs++) begin : gen_bit
        assign rsp_column[gs] = rsp_match[gs*CLUSTERS+gc];
        assign ack_column[gs] = ack_match[gs*CLUSTERS+gc];

        // Only a queue holding a beat is matched
        a_rsp_match_queued :
        assert property (@(posedge clk) disable iff (!rst_n || damaged)
            rsp_match[gs*CLUSTERS+gc] |-> rsp_queued[gs*CLUSTERS+gc]);
        a_ack_match_queued :
        assert property (@(posedge clk) disable iff (!rst_n || damaged)
            ack_match[gs*CLUSTERS+gc] |-> ack_queued[gs*CLUSTERS+gc]);
      end

      a_rsp_column_onehot :
      assert property (@(posedge clk) disable iff (!rst_n || damaged) $onehot0(rsp_column));
      a_ack_column_onehot :
      assert property (@(posedge clk) disable iff (!rst_n || damaged) $onehot0(ack_column));

      // Once a packet has started, its cluster takes beats from no other slice
      a_rsp_packet_atomic :
      assert property (@(posedge clk) disable iff (!rst_n || damaged)
          (open_valid[gc] && (rsp_column != '0)) |-> rsp_column[open_slice[gc]]);

      a_rsp_out_in_order :
      assert property (@(posedge clk) disable iff (!rst_n || damaged)
          (m_rsp_valid[gc] && m_rsp_ready[gc]) |->
          (rsp_out_ok[gc] && (m_rsp_data[gc*RSP_W+:RSP_W] == rsp_out_head[gc])));
      a_ack_out_in_order :
      assert property (@(posedge clk) disable iff (!rst_n || damaged)
          (m_ack_valid[gc] && m_ack_ready[gc]) |->
          (ack_out_ok[gc] && (m_ack_data[gc*ACK_W+:ACK_W] == ack_out_head[gc])));

      // Beats between the allocator and the port never exceed the stage
      a_rsp_stage_bound :
      assert property (@(posedge clk) disable iff (!rst_n || damaged)
          (rsp_out_count[gc] <= OUT_DEPTH) && (m_rsp_valid[gc] == (rsp_out_count[gc] != 0)));
      a_ack_stage_bound :
      assert property (@(posedge clk) disable iff (!rst_n || damaged)
          (ack_out_count[gc] <= OUT_DEPTH) && (m_ack_valid[gc] == (ack_out_count[gc] != 0)));
    end
  endgenerate

endmodule

bind thb_xbar thb_xbar_chk u_thb_xbar_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_req_valid  (s_req_valid),
    .s_req_slice  (s_req_slice),
    .s_req_data   (s_req_data),
    .m_req_credit (m_req_credit),
    .s_wd_valid   (s_wd_valid),
    .s_wd_slice   (s_wd_slice),
    .s_wd_data    (s_wd_data),
    .m_wd_credit  (m_wd_credit),
    .m_rsp_valid  (m_rsp_valid),
    .m_rsp_ready  (m_rsp_ready),
    .m_rsp_data   (m_rsp_data),
    .m_ack_valid  (m_ack_valid),
    .m_ack_ready  (m_ack_ready),
    .m_ack_data   (m_ack_data),
    .m_req_valid  (m_req_valid),
    .m_req_ready  (m_req_ready),
    .m_req_data   (m_req_data),
    .m_req_cluster(m_req_cluster),
    .s_req_admit  (s_req_admit),
    .m_wd_valid   (m_wd_valid),
    .m_wd_ready   (m_wd_ready),
    .m_wd_data    (m_wd_data),
    .s_rsp_valid  (s_rsp_valid),
    .s_rsp_cluster(s_rsp_cluster),
    .s_rsp_data   (s_rsp_data),
    .m_rsp_credit (m_rsp_credit),
    .s_ack_valid  (s_ack_valid),
    .s_ack_cluster(s_ack_cluster),
    .s_ack_data   (s_ack_data),
    .m_ack_credit (m_ack_credit),
    .req_grant    (req_grant),
    .rsp_match    (rsp_match),
    .ack_match    (ack_match),
    .err_valid    (err_valid),
    .err_data     (err_data)
);
