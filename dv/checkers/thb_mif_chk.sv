// =============================================================================
// thb_mif_chk.sv
// Bound checker for the slice memory interface
// =============================================================================

module thb_mif_chk #(
    parameter int RD_TAG_W = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         7:0] m_axi_awid,
    input logic [        39:0] m_axi_awaddr,
    input logic [         7:0] m_axi_awlen,
    input logic [         2:0] m_axi_awsize,
    input logic [         5:0] m_axi_awatop,
    input logic                m_axi_awvalid,
    input logic                m_axi_awready,
    input logic [       511:0] m_axi_wdata,
    input logic [        63:0] m_axi_wstrb,
    input logic                m_axi_wlast,
    input logic [         7:0] m_axi_wpoison,
    input logic                m_axi_wvalid,
    input logic                m_axi_wready,
    input logic [         7:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_bvalid,
    input logic                m_axi_bready,
    input logic [         7:0] m_axi_arid,
    input logic [        39:0] m_axi_araddr,
    input logic [         7:0] m_axi_arlen,
    input logic [         2:0] m_axi_arsize,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [         7:0] m_axi_rid,
    input logic [       511:0] m_axi_rdata,
    input logic [         1:0] m_axi_rresp,
    input logic                m_axi_rlast,
    input logic [         7:0] m_axi_rpoison,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready,
    input logic                s_rd_valid,
    input logic                s_rd_ready,
    input logic [RD_TAG_W-1:0] s_rd_tag,
    input logic                m_fill_valid,
    input logic                m_fill_ready,
    input logic [       511:0] m_fill_data,
    input logic [         1:0] m_fill_chunk,
    input logic [         1:0] m_fill_sector_valid,
    input logic [RD_TAG_W-1:0] m_fill_tag,
    input logic                m_fill_last,
    input logic                m_fill_err,
    input logic                s_wbb_alloc_valid,
    input logic                s_wbb_alloc_meta,
    input logic [         6:0] m_wbb_alloc_id,
    input logic [         7:0] m_wbb_room_data,
    input logic [         2:0] m_wbb_room_meta,
    input logic                s_wbb_wr_valid,
    input logic [         6:0] s_wbb_wr_id,
    input logic                s_wbb_wr_last,
    input logic                m_wdone_valid,
    input logic [         6:0] m_wdone_id,
    input logic                s_bar_valid,
    input logic                s_bar_ready,
    input logic                m_bar_done,
    input logic                s_amo_valid,
    input logic                s_amo_ready,
    input logic [         3:0] s_amo_op,
    input logic                m_amo_valid,
    input logic                m_amo_ready,
    input logic                m_evt_valid,
    input logic [        52:0] m_evt_data,
    input logic                busy
);

  // ---------------------------------------------------------------------------
  // Tracking
  // ---------------------------------------------------------------------------

  localparam int IDS = 256;
  localparam int ATOMIC_ID_BASE = 240;
  localparam int ENTRIES = 128;
  localparam int META_ENTRIES = 4;
  localparam int DATA_ENTRIES = ENTRIES - META_ENTRIES;

  bit          [    IDS-1:0] read_id_busy;
  bit          [    IDS-1:0] write_id_busy;
  bit          [    IDS-1:0] atomic_read_due;
  int unsigned               atomics;
  int unsigned               tag_count       [1<<RD_TAG_W];
  bit                        fill_owned;
  bit          [ENTRIES-1:0] entry_allocated;
  bit          [ENTRIES-1:0] entry_complete;
  int unsigned               data_allocated;
  int unsigned               meta_allocated;
  int unsigned               barriers;

  // Copies are taken with nonblocking assignments, so the properties see the
  // state from before each edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      read_id_busy    <= '0;
      write_id_busy   <= '0;
      atomic_read_due <= '0;
      atomics         <= 0;
      entry_allocated <= '0;
      entry_complete  <= '0;
      data_allocated  <= 0;
      meta_allocated  <= 0;
      barriers        <= 0;
      foreach (tag_count[i]) tag_count[i] <= 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) read_id_busy[m_axi_arid] <= 1'b1;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) read_id_busy[m_axi_rid] <= 1'b0;
      if (m_axi_awvalid && m_axi_awready) write_id_busy[m_axi_awid] <= 1'b1;
      // AtomicLoad, AtomicSwap and AtomicCompare also answer on R
      if (m_axi_awvalid && m_axi_awready && m_axi_awatop[5]) atomic_read_due[m_axi_awid] <= 1'b1;
      if (m_axi_rvalid && m_axi_rready && (int'(m_axi_rid) >= ATOMIC_ID_BASE)) begin
        atomic_read_due[m_axi_rid] <= 1'b0;
      end
      atomics <= atomics + (s_amo_valid && s_amo_ready) - (m_amo_valid && m_amo_ready);
      if (m_axi_bvalid && m_axi_bready) write_id_busy[m_axi_bid] <= 1'b0;

      if ((s_rd_valid && s_rd_ready) && !(m_fill_valid && m_fill_ready && m_fill_last &&
                                          (m_fill_tag == s_rd_tag))) begin
        tag_count[s_rd_tag] <= tag_count[s_rd_tag] + 1;
      end
      if ((m_fill_valid && m_fill_ready && m_fill_last) && !(s_rd_valid && s_rd_ready &&
                                                             (m_fill_tag == s_rd_tag))) begin
        tag_count[m_fill_tag] <= tag_count[m_fill_tag] - 1;
      end

      if (m_wdone_valid) begin
        entry_allocated[m_wdone_id] <= 1'b0;
        entry_complete[m_wdone_id]  <= 1'b0;
      end
      if (s_wbb_alloc_valid) entry_allocated[m_wbb_alloc_id] <= 1'b1;
      if (s_wbb_wr_valid && s_wbb_wr_last) entry_complete[s_wbb_wr_id] <= 1'b1;
      data_allocated <= data_allocated +
          (s_wbb_alloc_valid && !s_wbb_alloc_meta) -
          (m_wdone_valid && (int'(m_wdone_id) < DATA_ENTRIES));
      meta_allocated <= meta_allocated +
          (s_wbb_alloc_valid && s_wbb_alloc_meta) -
          (m_wdone_valid && (int'(m_wdone_id) >= DATA_ENTRIES));

      barriers <= barriers + (s_bar_valid && s_bar_ready) - m_bar_done;
    end
  end

  assign fill_owned = (tag_count[m_fill_tag] != 0);

  // ---------------------------------------------------------------------------
  // AXI handshakes
  // ---------------------------------------------------------------------------

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_awvalid && !m_axi_awready) |=>
      (m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awatop}
  )));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_wvalid && !m_axi_wready) |=>
      (m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wpoison}
  )));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_arvalid && !m_axi_arready) |=>
      (m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize}
  )));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_rvalid && !m_axi_rready) |=>
      (m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_rpoison}
  )));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_bvalid && !m_axi_bready) |=> (m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  )));

  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_fill_valid && !m_fill_ready) |=>
      (m_fill_valid && $stable(
      {m_fill_data, m_fill_chunk, m_fill_sector_valid, m_fill_tag, m_fill_last, m_fill_err}
  )));

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        m_axi_arvalid,
        m_axi_rready,
        s_rd_ready,
        m_fill_valid,
        m_wdone_valid,
        s_bar_ready,
        m_bar_done,
        m_evt_valid,
        busy
      }
  ));

  // Atomics use the top IDs, and only atomics do
  a_atomic_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> ((m_axi_awatop != '0) == (int'(m_axi_awid) >= ATOMIC_ID_BASE)));

  a_atomic_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_awvalid && (m_axi_awatop != '0)) |-> (m_axi_awlen == '0));

  a_amo_op_defined :
  assert property (@(posedge clk) disable iff (!rst_n) s_amo_valid |-> (s_amo_op <= 4'd9));

  a_amo_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_amo_valid && !m_amo_ready) |=> m_amo_valid);

  a_amo_answered :
  assert property (@(posedge clk) disable iff (!rst_n) m_amo_valid |-> (atomics != 0));

  // ---------------------------------------------------------------------------
  // IDs in flight
  // ---------------------------------------------------------------------------

  a_arid_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_arvalid && m_axi_arready) |-> !read_id_busy[m_axi_arid]);

  a_awid_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_awvalid && m_axi_awready) |-> !write_id_busy[m_axi_awid]);

  // An atomic ID waits for both its B and its R data
  a_atomic_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_awvalid && m_axi_awready) |-> !atomic_read_due[m_axi_awid]);

  a_arid_not_atomic :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (int'(m_axi_arid) < ATOMIC_ID_BASE));

  a_rid_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> (read_id_busy[m_axi_rid] || atomic_read_due[m_axi_rid]));

  a_bid_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> write_id_busy[m_axi_bid]);

  // ---------------------------------------------------------------------------
  // Read completion
  // ---------------------------------------------------------------------------

  a_fill_requested :
  assert property (@(posedge clk) disable iff (!rst_n) m_fill_valid |-> fill_owned);

  a_err_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_fill_valid && m_fill_err) |-> (m_fill_last && (m_fill_sector_valid == 2'b00)));

  // ---------------------------------------------------------------------------
  // Write-back buffer entries
  // ---------------------------------------------------------------------------

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wbb_alloc_valid |-> !entry_allocated[m_wbb_alloc_id]);

  a_alloc_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wbb_alloc_valid |-> (s_wbb_alloc_meta == (int'(m_wbb_alloc_id) >= DATA_ENTRIES)));

  a_write_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wbb_wr_valid |->
      ((entry_allocated[s_wbb_wr_id] || (s_wbb_alloc_valid && (m_wbb_alloc_id == s_wbb_wr_id))) &&
       !entry_complete[s_wbb_wr_id]));

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wdone_valid |-> (entry_allocated[m_wdone_id] && entry_complete[m_wdone_id]));

  a_room_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(m_wbb_room_data) + data_allocated) <= DATA_ENTRIES);

  a_room_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(m_wbb_room_meta) + meta_allocated) <= META_ENTRIES);

  a_barrier_pending :
  assert property (@(posedge clk) disable iff (!rst_n) m_bar_done |-> (barriers != 0));

  a_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_evt_valid |-> !$isunknown(m_evt_data));

endmodule

bind thb_mif_core thb_mif_chk #(
    .RD_TAG_W(RD_TAG_W)
) u_thb_mif_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awatop       (m_axi_awatop),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_wpoison      (m_axi_wpoison),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_bid          (m_axi_bid),
    .m_axi_bresp        (m_axi_bresp),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rpoison      (m_axi_rpoison),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .s_rd_valid         (s_rd_valid),
    .s_rd_ready         (s_rd_ready),
    .s_rd_tag           (s_rd_tag),
    .m_fill_valid       (m_fill_valid),
    .m_fill_ready       (m_fill_ready),
    .m_fill_data        (m_fill_data),
    .m_fill_chunk       (m_fill_chunk),
    .m_fill_sector_valid(m_fill_sector_valid),
    .m_fill_tag         (m_fill_tag),
    .m_fill_last        (m_fill_last),
    .m_fill_err         (m_fill_err),
    .s_wbb_alloc_valid  (s_wbb_alloc_valid),
    .s_wbb_alloc_meta   (s_wbb_alloc_meta),
    .m_wbb_alloc_id     (m_wbb_alloc_id),
    .m_wbb_room_data    (m_wbb_room_data),
    .m_wbb_room_meta    (m_wbb_room_meta),
    .s_wbb_wr_valid     (s_wbb_wr_valid),
    .s_wbb_wr_id        (s_wbb_wr_id),
    .s_wbb_wr_last      (s_wbb_wr_last),
    .m_wdone_valid      (m_wdone_valid),
    .m_wdone_id         (m_wdone_id),
    .s_bar_valid        (s_bar_valid),
    .s_bar_ready        (s_bar_ready),
    .m_bar_done         (m_bar_done),
    .s_amo_valid        (s_amo_valid),
    .s_amo_ready        (s_amo_ready),
    .s_amo_op           (s_amo_op),
    .m_amo_valid        (m_amo_valid),
    .m_amo_ready        (m_amo_ready),
    .m_evt_valid        (m_evt_valid),
    .m_evt_data         (m_evt_data),
    .busy               (busy)
);
