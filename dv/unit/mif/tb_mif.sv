// =============================================================================
// tb_mif.sv
// Unit testbench for the slice memory interface
// =============================================================================


`include "thb_defs.vh"

module tb_mif;

  import thb_amo_ref_pkg::*;

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int TAG_W = 8;
  localparam int TAGS = 1 << TAG_W;
  localparam int ENTRIES = `THB_L2_WBB_ENTRIES;
  localparam int META_ENTRIES = `THB_L2_WBB_META;
  localparam longint WATCHDOG_CYCLES = 120000;
  localparam int ATOMIC_ID_BASE = 240;
  localparam int PRESCALE = `THB_TIMEOUT_PRESCALE;

  typedef logic [`THB_ADDR_W-1:0] addr_t;

  typedef struct {
    bit       active;
    addr_t    addr;
    int       sectors;
    bit       meta;
    bit       exp_err;
    bit       any_err;
    bit [7:0] got;
    longint   start;
  } read_t;

  typedef struct {
    addr_t addr;
    int    sectors;
    bit    meta;
    bit    exp_err;
  } read_req_t;

  typedef struct {
    bit           active;
    int           seq;
    addr_t        line;
    bit           meta;
    logic [511:0] data[2];
    logic [63:0]  mask[2];
    logic [7:0]   poison[2];
    bit           has_half[2];
    bit           exp_err;
    bit           any_err;
    bit           timeout_ok;
  } entry_t;

  typedef struct {
    int     id;
    int     half;
    bit     last;
    longint due;
  } wr_item_t;

  typedef struct {
    addr_t line;
    bit    meta;
    bit    exp_err;
    bit    timeout_ok;
  } alloc_req_t;

  typedef struct {
    int id;
    int seq;
  } snap_t;

  typedef struct {
    addr_t       addr;
    int          op;
    bit          size;
    bit          store;
    logic [63:0] operand;
    logic [63:0] compare;
  } amo_req_t;

  typedef struct {
    bit           active;
    int           seq;
    addr_t        addr;
    bit           exp_err;
    logic [511:0] data;
    longint       start;
  } amo_expect_t;

  // Atomic as seen by the memory side
  typedef struct {
    logic [7:0] id;
    addr_t      addr;
    logic [2:0] size;
    logic [1:0] burst;
    logic [5:0] atop;
  } amem_aw_t;

  typedef struct {
    logic [7:0]   id;
    longint       due;
    logic [1:0]   resp;
    logic [511:0] data;
    logic [7:0]   poison;
  } amem_rsp_t;

  typedef struct {
    addr_t addr;
    int    seq;
  } amo_snap_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [7:0] awid, arid, bid, rid;
  logic [39:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awlock, arlock;
  logic [3:0] awcache, arcache, awqos, arqos;
  logic [5:0] awatop;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [511:0] wdata, rdata;
  logic [63:0] wstrb;
  logic [7:0] wpoison, rpoison;

  logic rd_valid = 1'b0, rd_ready, rd_meta = 1'b0;
  addr_t rd_addr = '0;
  logic [3:0] rd_sectors = 4'd1;
  logic [TAG_W-1:0] rd_tag = '0;
  logic fill_valid, fill_ready = 1'b1, fill_meta, fill_last, fill_err;
  logic [511:0] fill_data;
  logic [1:0] fill_chunk, fill_halves;
  logic [7:0] fill_poison;
  logic [TAG_W-1:0] fill_tag;
  logic alloc_valid = 1'b0, alloc_meta = 1'b0;
  addr_t alloc_addr = '0;
  logic [6:0] alloc_id;
  logic [7:0] room_data;
  logic [2:0] room_meta;
  logic wr_valid = 1'b0, wr_half = 1'b0, wr_last = 1'b0;
  logic [  6:0] wr_id = '0;
  logic [511:0] wr_data = '0;
  logic [ 63:0] wr_mask = '0;
  logic [  7:0] wr_poison = '0;
  logic wdone_valid, wdone_err;
  logic [6:0] wdone_id;
  addr_t wdone_addr;
  logic match_valid = 1'b0, match_hit;
  logic [32:0] match_line = '0;
  logic [ 6:0] match_id;
  logic bar_valid = 1'b0, bar_ready, bar_done, bar_err;
  logic [ 3:0] cfg_retry = 4'd2;
  logic [15:0] cfg_timeout = 16'd0;
  logic evt_valid, busy;

  // Atomic request port
  logic amo_valid = 1'b0, amo_ready, amo_size = 1'b0, amo_store = 1'b0;
  addr_t amo_addr = '0;
  logic [3:0] amo_op = '0;
  logic [63:0] amo_operand = '0, amo_compare = '0;
  logic [TAG_W-1:0] amo_tag = '0;
  logic amo_rsp_valid, amo_rsp_ready = 1'b1, amo_rsp_err;
  logic [TAG_W-1:0] amo_rsp_tag;
  logic [511:0] amo_rsp_data;

  // Memory side of the atomic splitter
  logic mem_awvalid, mem_awready, mem_wvalid, mem_wready, mem_bvalid, mem_bready;
  logic mem_rvalid, mem_rready, mem_rlast;
  logic [7:0] mem_bid, mem_rid, mem_rpoison;
  logic [1:0] mem_bresp, mem_rresp;
  logic [511:0] mem_rdata;
  logic amem_awready = 1'b0, amem_wready = 1'b0;
  logic amem_bvalid = 1'b0, amem_rvalid = 1'b0;
  logic [7:0] amem_bid = '0, amem_rid = '0, amem_rpoison = '0;
  logic [1:0] amem_bresp = '0, amem_rresp = '0;
  logic [511:0] amem_rdata = '0;
  logic w_head_valid = 1'b0, w_head_atomic = 1'b0;
  logic [`THB_EVT_W-1:0] evt_data;

  thb_mif_core #(
      .RD_TAG_W(TAG_W)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .m_axi_awid         (awid),
      .m_axi_awaddr       (awaddr),
      .m_axi_awlen        (awlen),
      .m_axi_awsize       (awsize),
      .m_axi_awburst      (awburst),
      .m_axi_awlock       (awlock),
      .m_axi_awcache      (awcache),
      .m_axi_awprot       (awprot),
      .m_axi_awqos        (awqos),
      .m_axi_awatop       (awatop),
      .m_axi_awvalid      (awvalid),
      .m_axi_awready      (awready),
      .m_axi_wdata        (wdata),
      .m_axi_wstrb        (wstrb),
      .m_axi_wlast        (wlast),
      .m_axi_wpoison      (wpoison),
      .m_axi_wvalid       (wvalid),
      .m_axi_wready       (wready),
      .m_axi_bid          (bid),
      .m_axi_bresp        (bresp),
      .m_axi_bvalid       (bvalid),
      .m_axi_bready       (bready),
      .m_axi_arid         (arid),
      .m_axi_araddr       (araddr),
      .m_axi_arlen        (arlen),
      .m_axi_arsize       (arsize),
      .m_axi_arburst      (arburst),
      .m_axi_arlock       (arlock),
      .m_axi_arcache      (arcache),
      .m_axi_arprot       (arprot),
      .m_axi_arqos        (arqos),
      .m_axi_arvalid      (arvalid),
      .m_axi_arready      (arready),
      .m_axi_rid          (rid),
      .m_axi_rdata        (rdata),
      .m_axi_rresp        (rresp),
      .m_axi_rlast        (rlast),
      .m_axi_rpoison      (rpoison),
      .m_axi_rvalid       (rvalid),
      .m_axi_rready       (rready),
      .s_rd_valid         (rd_valid),
      .s_rd_ready         (rd_ready),
      .s_rd_addr          (rd_addr),
      .s_rd_sectors       (rd_sectors),
      .s_rd_tag           (rd_tag),
      .s_rd_meta          (rd_meta),
      .m_fill_valid       (fill_valid),
      .m_fill_ready       (fill_ready),
      .m_fill_data        (fill_data),
      .m_fill_chunk       (fill_chunk),
      .m_fill_sector_valid(fill_halves),
      .m_fill_poison      (fill_poison),
      .m_fill_tag         (fill_tag),
      .m_fill_meta        (fill_meta),
      .m_fill_last        (fill_last),
      .m_fill_err         (fill_err),
      .s_wbb_alloc_valid  (alloc_valid),
      .s_wbb_alloc_meta   (alloc_meta),
      .s_wbb_alloc_addr   (alloc_addr),
      .m_wbb_alloc_id     (alloc_id),
      .m_wbb_room_data    (room_data),
      .m_wbb_room_meta    (room_meta),
      .s_wbb_wr_valid     (wr_valid),
      .s_wbb_wr_id        (wr_id),
      .s_wbb_wr_half      (wr_half),
      .s_wbb_wr_data      (wr_data),
      .s_wbb_wr_mask      (wr_mask),
      .s_wbb_wr_poison    (wr_poison),
      .s_wbb_wr_last      (wr_last),
      .m_wdone_valid      (wdone_valid),
      .m_wdone_id         (wdone_id),
      .m_wdone_addr       (wdone_addr),
      .m_wdone_err        (wdone_err),
      .s_match_valid      (match_valid),
      .s_match_line       (match_line),
      .m_match_hit        (match_hit),
      .m_match_id         (match_id),
      .s_amo_valid        (amo_valid),
      .s_amo_ready        (amo_ready),
      .s_amo_addr         (amo_addr),
      .s_amo_op           (amo_op),
      .s_amo_size         (amo_size),
      .s_amo_operand      (amo_operand),
      .s_amo_compare      (amo_compare),
      .s_amo_store        (amo_store),
      .s_amo_tag          (amo_tag),
      .m_amo_valid        (amo_rsp_valid),
      .m_amo_ready        (amo_rsp_ready),
      .m_amo_tag          (amo_rsp_tag),
      .m_amo_data         (amo_rsp_data),
      .m_amo_err          (amo_rsp_err),
      .s_bar_valid        (bar_valid),
      .s_bar_ready        (bar_ready),
      .m_bar_done         (bar_done),
      .m_bar_err          (bar_err),
      .cfg_retry          (cfg_retry),
      .cfg_timeout        (cfg_timeout),
      .m_evt_valid        (evt_valid),
      .m_evt_data         (evt_data),
      .busy               (busy)
  );

  thb_axi_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awatop (awatop),
      .s_axi_awvalid(mem_awvalid),
      .s_axi_awready(mem_awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wpoison(wpoison),
      .s_axi_wvalid (mem_wvalid),
      .s_axi_wready (mem_wready),
      .s_axi_bid    (mem_bid),
      .s_axi_bresp  (mem_bresp),
      .s_axi_bvalid (mem_bvalid),
      .s_axi_bready (mem_bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (mem_rid),
      .s_axi_rdata  (mem_rdata),
      .s_axi_rresp  (mem_rresp),
      .s_axi_rlast  (mem_rlast),
      .s_axi_rpoison(mem_rpoison),
      .s_axi_rvalid (mem_rvalid),
      .s_axi_rready (mem_rready)
  );

  // ===========================================================================
  // Atomic splitter: atomics are served here, the rest by the memory model
  // ===========================================================================

  // W beats follow their AW in handshake order. The memory model answers
  // first on B and R, and an atomic response is offered only when it is idle,
  // so a response once offered is taken in the same cycle (the interface
  // is always ready for atomic IDs).
  assign mem_awvalid = awvalid && (awatop == 6'd0);
  assign awready = (awatop != 6'd0) ? amem_awready : mem_awready;
  assign mem_wvalid = wvalid && w_head_valid && !w_head_atomic;
  assign wready = w_head_valid && (w_head_atomic ? amem_wready : mem_wready);
  assign bvalid = mem_bvalid || amem_bvalid;
  assign bid = mem_bvalid ? mem_bid : amem_bid;
  assign bresp = mem_bvalid ? mem_bresp : amem_bresp;
  assign mem_bready = bready;
  assign rvalid = mem_rvalid || amem_rvalid;
  assign rid = mem_rvalid ? mem_rid : amem_rid;
  assign rdata = mem_rvalid ? mem_rdata : amem_rdata;
  assign rresp = mem_rvalid ? mem_rresp : amem_rresp;
  assign rlast = mem_rvalid ? mem_rlast : 1'b1;
  assign rpoison = mem_rvalid ? mem_rpoison : amem_rpoison;
  assign mem_rready = rready;

  // ===========================================================================
  // Reference state
  // ===========================================================================

  longint cycle = 0;
  string phase = "reset";

  read_t read_table[TAGS];
  int free_tags[$];
  read_req_t read_pending[$];
  bit read_presenting = 1'b0;
  read_req_t read_current;
  int read_current_tag;
  int reads_outstanding = 0;
  longint fills_ok = 0;
  longint fills_err = 0;
  int read_gap_pct = 0;
  int fill_ready_pct = 100;

  entry_t entries[ENTRIES];
  int entry_seq = 0;
  // Allocations whose write retired with an error, and barriers so failed
  bit failed_seq[int];
  int bars_failed = 0;
  int line_order[addr_t][$];
  alloc_req_t alloc_pending[$];
  wr_item_t wr_pending[$];
  int entries_outstanding = 0;
  longint wdones_ok = 0;
  longint wdones_err = 0;

  logic [7:0] ref_bytes[addr_t];
  bit ref_poison[addr_t];
  logic [47:0] poison_events[$];
  bit unknown_line[addr_t];
  bit written_line[addr_t];
  bit aw_line_busy[addr_t];
  addr_t aw_id_line[256];
  bit allow_line_overlap = 1'b0;
  bit force_full_mask = 1'b0;

  bit match_expect_valid = 1'b0;
  bit match_expect_hit;
  int match_expect_id;
  int match_pct = 0;
  int bar_pct = 0;
  snap_t bar_snapshots[$][$];
  int bars_outstanding = 0;

  int events[16][2];

  // Atomics, requester side
  amo_req_t amo_pending[$];
  bit amo_presenting = 1'b0;
  amo_req_t amo_current;
  int amo_current_tag;
  int amo_free_tags[$];
  amo_expect_t amo_table[TAGS];
  int amo_outstanding = 0;
  int amo_seq = 0;
  int amo_inflight_seq[addr_t];
  amo_snap_t amo_bar_snapshots[$][$];
  int amo_bar_waited = 0;
  bit amem_fail_addr[addr_t];
  bit amo_timeout_addr[addr_t];
  int amo_gap_pct = 0;
  int amo_rsp_ready_pct = 100;
  longint amos_ok = 0;
  longint amos_err = 0;

  // Atomics, memory side
  amem_aw_t amem_aw_q[$];
  bit w_route[$];
  amem_rsp_t amem_b_q[$];
  amem_rsp_t amem_r_q[$];
  addr_t amem_id_addr[256];
  bit amem_id_b[256];
  bit amem_id_r[256];
  bit amem_line_busy[addr_t];
  bit amem_b_offered = 1'b0;
  bit amem_r_offered = 1'b0;
  int amem_latency = 20;
  int amem_jitter = 20;
  int amem_aw_pct = 100;
  int amem_w_pct = 100;
  longint amem_served = 0;
  int amem_wrap = 0;

  bit release_reset = 1'b0;
  bit first_cycle_access = 1'b0;

  // Bandwidth window
  bit measure = 1'b0;
  longint measure_cycles = 0;
  longint measure_beats = 0;
  longint measure_inflight_sum = 0;
  int measure_inflight_max = 0;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [7:0] ref_byte(addr_t addr);
    logic [31:0] mix;
    if (ref_bytes.exists(addr)) return ref_bytes[addr];
    // Same formula as the memory model's contents of an unwritten byte
    mix = addr[31:0] * 32'h9E37_79B1 ^ {24'd0, addr[39:32]};
    return mix[23:16] ^ mix[7:0];
  endfunction

  function automatic bit ref_granule_poison(addr_t addr);
    return ref_poison.exists(addr >> 3) ? ref_poison[addr>>3] : 1'b0;
  endfunction

  function automatic void fail(string message);
    $display("MISMATCH [%s] cycle %0d: %s", phase, cycle, message);
    $fatal(1, "tb_mif failed");
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic logic [511:0] random_beat();
    logic [511:0] value;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [63:0] random_mask();
    int kind;
    logic [63:0] mask;
    kind = $urandom_range(9);
    if (kind < 4) return '1;
    if (kind == 4) return '0;
    if (kind == 5) return {32'h0, 32'hFFFF_FFFF};
    if (kind == 6) return {32'hFFFF_FFFF, 32'h0};
    mask = {$urandom(), $urandom()};
    return mask;
  endfunction

  // ===========================================================================
  // Request tasks
  // ===========================================================================

  task automatic queue_read(addr_t addr, int sectors, bit meta, bit exp_err);
    read_req_t request;
    request.addr = addr;
    request.sectors = sectors;
    request.meta = meta;
    request.exp_err = exp_err;
    read_pending.push_back(request);
  endtask

  function automatic addr_t random_block(int region);
    return {8'(region), 32'($urandom())} & ~40'hFF;
  endfunction

  task automatic queue_random_read(int region, int meta_pct);
    int start;
    int count;
    int shape;
    addr_t block;
    block = random_block(region);
    shape = $urandom_range(3);
    if (shape == 0) begin
      start = $urandom_range(7);
      count = 1;
    end else if (shape == 1) begin
      start = $urandom_range(1) * 4;
      count = 4;
    end else if (shape == 2) begin
      start = 0;
      count = $urandom_range(8, 1);
    end else begin
      start = $urandom_range(7);
      count = $urandom_range(8 - start, 1);
    end
    queue_read(block + addr_t'(start * 32), count, $urandom_range(99) < meta_pct, 1'b0);
  endtask

  task automatic queue_write(addr_t line, bit meta, bit exp_err, bit timeout_ok);
    alloc_req_t request;
    request.line = line;
    request.meta = meta;
    request.exp_err = exp_err;
    request.timeout_ok = timeout_ok;
    alloc_pending.push_back(request);
  endtask

  task automatic queue_atomic(addr_t addr, int op, bit size, bit store, logic [63:0] operand,
                              logic [63:0] compare);
    amo_req_t request;
    request.addr = addr;
    request.op = op;
    request.size = size;
    request.store = store;
    request.operand = operand;
    request.compare = compare;
    amo_pending.push_back(request);
  endtask

  task automatic queue_random_atomic(addr_t region, int lines);
    addr_t addr;
    int op;
    bit size;
    size = $urandom_range(1);
    op   = $urandom_range(9);
    addr = region + addr_t'($urandom_range(lines - 1) * 128 + $urandom_range(15) * 8);
    if (!size) addr = addr + addr_t'($urandom_range(1) * 4);
    queue_atomic(addr, op, size, $urandom_range(3) == 0, {$urandom(), $urandom()}, ($urandom_range(1
                 ) == 0) ? 64'($urandom_range(3)) : {$urandom(), $urandom()});
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while ((read_pending.size() != 0) || read_presenting || (reads_outstanding != 0) ||
           (alloc_pending.size() != 0) || (wr_pending.size() != 0) ||
           (entries_outstanding != 0) || (bars_outstanding != 0) ||
           (amo_pending.size() != 0) || amo_presenting || (amo_outstanding != 0)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "not idle after %0d cycles: reads %0d/%0d entries %0d/%0d bars %0d",
             limit,
             read_pending.size(),
             reads_outstanding,
             alloc_pending.size(),
             entries_outstanding,
             bars_outstanding
             ));
      end
    end
  endtask

  task automatic check_quiet(int limit);
    int waited;
    waited = 0;
    while (busy) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail("DUT busy with nothing outstanding");
    end
  endtask

  // Resets clear the reference of every request in flight. Lines that may
  // have been written by a lost write are no longer compared.
  task automatic apply_reset(int cycles, bit access_first_cycle);
    @(negedge clk);
    rst_n = 1'b0;
    read_presenting = 1'b0;
    rd_valid = 1'b0;
    amo_valid = 1'b0;
    amo_presenting = 1'b0;
    alloc_valid = 1'b0;
    wr_valid = 1'b0;
    match_valid = 1'b0;
    bar_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    foreach (read_table[tag]) read_table[tag].active = 1'b0;
    free_tags.delete();
    for (int tag = 0; tag < TAGS; tag++) free_tags.push_back(tag);
    read_pending.delete();
    reads_outstanding = 0;
    foreach (entries[id]) begin
      if (entries[id].active) unknown_line[entries[id].line] = 1'b1;
      entries[id].active = 1'b0;
    end
    line_order.delete();
    alloc_pending.delete();
    wr_pending.delete();
    entries_outstanding = 0;
    aw_line_busy.delete();
    bar_snapshots.delete();
    // An atomic cut off by the reset may or may not have reached memory
    foreach (amo_table[tag]) begin
      if (amo_table[tag].active) unknown_line[amo_table[tag].addr>>7] = 1'b1;
      amo_table[tag].active = 1'b0;
    end
    amo_free_tags.delete();
    for (int tag = 0; tag < TAGS; tag++) amo_free_tags.push_back(tag);
    amo_pending.delete();
    amo_outstanding = 0;
    amo_inflight_seq.delete();
    amo_bar_snapshots.delete();
    bars_outstanding   = 0;
    match_expect_valid = 1'b0;
    if (access_first_cycle) begin
      queue_read(random_block(5) + 40'h80, 4, 1'b0, 1'b0);
      queue_write(random_block(6) >> 7, 1'b0, 1'b0, 1'b0);
      first_cycle_access = 1'b1;
    end
    release_reset = 1'b1;
    @(posedge clk);
  endtask

  // ===========================================================================
  // Stimulus, driven at the falling edge
  // ===========================================================================

  task automatic drive_reads();
    if (read_presenting) return;
    rd_valid = 1'b0;
    if ((read_pending.size() == 0) || (free_tags.size() == 0)) return;
    if (!first_cycle_access && ($urandom_range(99) < read_gap_pct)) return;
    read_current = read_pending.pop_front();
    read_current_tag = free_tags.pop_front();
    read_presenting = 1'b1;
    rd_valid = 1'b1;
    rd_addr = read_current.addr;
    rd_sectors = 4'(read_current.sectors);
    rd_meta = read_current.meta;
    rd_tag = TAG_W'(read_current_tag);
  endtask

  task automatic drive_atomic();
    if (amo_presenting) return;
    amo_valid = 1'b0;
    if ((amo_pending.size() == 0) || (amo_free_tags.size() == 0)) return;
    if ($urandom_range(99) < amo_gap_pct) return;
    amo_current = amo_pending.pop_front();
    amo_current_tag = amo_free_tags.pop_front();
    amo_presenting = 1'b1;
    amo_valid = 1'b1;
    amo_addr = amo_current.addr;
    amo_op = 4'(amo_current.op);
    amo_size = amo_current.size;
    amo_store = amo_current.store;
    amo_operand = amo_current.operand;
    amo_compare = amo_current.compare;
    amo_tag = TAG_W'(amo_current_tag);
  endtask

  task automatic drive_alloc();
    alloc_req_t request;
    int id;
    bit two;
    alloc_valid = 1'b0;
    if (alloc_pending.size() == 0) return;
    request = alloc_pending[0];
    if (request.meta ? (room_meta == 0) : (room_data == 0)) return;
    if (!first_cycle_access && ($urandom_range(99) < 20)) return;
    void'(alloc_pending.pop_front());
    alloc_valid = 1'b1;
    alloc_meta  = request.meta;
    alloc_addr  = (request.line << 7) | 40'($urandom_range(127));
    #1;
    id = alloc_id;
    if (entries[id].active) fail($sformatf("entry %0d allocated twice", id));
    if (request.meta != (id >= ENTRIES - META_ENTRIES)) fail($sformatf("entry %0d class", id));
    entries[id].active = 1'b1;
    entries[id].seq = ++entry_seq;
    entries[id].line = request.line;
    entries[id].meta = request.meta;
    entries[id].exp_err = request.exp_err;
    entries[id].any_err = request.exp_err || request.timeout_ok;
    entries[id].timeout_ok = request.timeout_ok;
    line_order[request.line].push_back(id);
    entries_outstanding++;
    written_line[request.line] = 1'b1;
    two = force_full_mask || ($urandom_range(3) != 0);
    entries[id].has_half[0] = 1'b0;
    entries[id].has_half[1] = 1'b0;
    for (int half = 0; half < 2; half++) begin
      entries[id].data[half] = random_beat();
      entries[id].mask[half] = force_full_mask ? '1 : random_mask();
      entries[id].poison[half] = (!force_full_mask && ($urandom_range(9) == 0)) ? 8'($urandom()) :
          8'h0;
    end
    begin
      wr_item_t item;
      int first_half;
      first_half = $urandom_range(1);
      item.id = id;
      item.due = cycle + $urandom_range(first_cycle_access ? 0 : 12);
      if (two) begin
        item.half = first_half;
        item.last = 1'b0;
        wr_pending.push_back(item);
        item.half = 1 - first_half;
        item.last = 1'b1;
        item.due  = item.due + $urandom_range(6);
        wr_pending.push_back(item);
        entries[id].has_half[0] = 1'b1;
        entries[id].has_half[1] = 1'b1;
      end else begin
        item.half = first_half;
        item.last = 1'b1;
        wr_pending.push_back(item);
        entries[id].has_half[first_half] = 1'b1;
      end
    end
  endtask

  task automatic drive_write_data();
    wr_item_t item;
    wr_valid = 1'b0;
    foreach (wr_pending[i]) begin
      if (wr_pending[i].due <= cycle) begin
        item = wr_pending[i];
        wr_pending.delete(i);
        wr_valid = 1'b1;
        wr_id = 7'(item.id);
        wr_half = item.half[0];
        wr_data = entries[item.id].data[item.half];
        wr_mask = entries[item.id].mask[item.half];
        wr_poison = entries[item.id].poison[item.half];
        wr_last = item.last;
        break;
      end
    end
  endtask

  task automatic drive_side();
    match_valid = ($urandom_range(99) < match_pct) && (line_order.size() != 0);
    if (match_valid) begin
      if ($urandom_range(3) == 0) begin
        match_line = 33'($urandom());
      end else begin
        addr_t pick;
        int skip;
        skip = $urandom_range(line_order.size() - 1);
        foreach (line_order[line]) begin
          if (skip == 0) begin
            pick = line;
            break;
          end
          skip--;
        end
        match_line = pick[32:0];
      end
    end
    if (!bar_valid) bar_valid = ($urandom_range(999) < bar_pct);
  endtask

  always @(negedge clk) begin
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
    end
    if (rst_n) begin
      drive_reads();
      drive_atomic();
      drive_alloc();
      drive_write_data();
      drive_side();
      fill_ready = ($urandom_range(99) < fill_ready_pct);
      amo_rsp_ready = ($urandom_range(99) < amo_rsp_ready_pct);
    end
  end

  // ===========================================================================
  // Monitors, at the rising edge
  // ===========================================================================

  task automatic check_fill();
    int tag;
    int start;
    int sector;
    addr_t block;
    addr_t byte_addr;
    read_t request;
    tag = fill_tag;
    request = read_table[tag];
    if (!request.active) fail($sformatf("fill for tag %0d with no request", tag));
    if (fill_meta != request.meta) fail($sformatf("fill meta for tag %0d", tag));
    if (fill_err && !fill_last) fail("error beat without last");
    block = (request.addr >> 8) << 8;
    start = request.addr[7:5];
    for (int half = 0; half < 2; half++) begin
      if (fill_halves[half]) begin
        sector = fill_chunk * 2 + half;
        if ((sector < start) || (sector >= start + request.sectors)) begin
          fail($sformatf(
               "tag %0d sector %0d outside request %h+%0d",
               tag,
               sector,
               request.addr,
               request.sectors
               ));
        end
        if (request.got[sector]) fail($sformatf("tag %0d sector %0d twice", tag, sector));
        read_table[tag].got[sector] = 1'b1;
        for (int b = 0; b < 32; b++) begin
          byte_addr = block + addr_t'(sector * 32 + b);
          if (fill_data[(half*32+b)*8+:8] !== ref_byte(byte_addr)) begin
            fail($sformatf(
                 "tag %0d data at %h: %h, expected %h",
                 tag,
                 byte_addr,
                 fill_data[(half*32+b)*8+:8],
                 ref_byte(
                     byte_addr
                 )
                 ));
          end
        end
        for (int g = 0; g < 4; g++) begin
          byte_addr = block + addr_t'(fill_chunk * 64 + half * 32 + g * 8);
          if (fill_poison[half*4+g] !== ref_granule_poison(byte_addr)) begin
            fail($sformatf("tag %0d poison at %h", tag, byte_addr));
          end
        end
      end
    end
    if (fill_last) begin
      if (fill_err) begin
        if (!read_table[tag].any_err) fail($sformatf("tag %0d failed at %h", tag, request.addr));
        fills_err++;
      end else begin
        if (read_table[tag].exp_err) fail($sformatf("tag %0d succeeded at %h", tag, request.addr));
        for (int s = start; s < start + request.sectors; s++) begin
          if (!read_table[tag].got[s]) fail($sformatf("tag %0d sector %0d missing", tag, s));
        end
        fills_ok++;
      end
      read_table[tag].active = 1'b0;
      free_tags.push_back(tag);
      reads_outstanding--;
    end
  endtask

  task automatic check_wdone();
    int id;
    addr_t line;
    entry_t entry;
    addr_t byte_addr;
    id = wdone_id;
    entry = entries[id];
    if (!entry.active) fail($sformatf("done for free entry %0d", id));
    line = entry.line;
    if (wdone_addr !== (line << 7)) fail($sformatf("entry %0d done address %h", id, wdone_addr));
    if (line_order[line][0] != id)
      fail($sformatf("entry %0d of line %h done out of order", id, line));
    void'(line_order[line].pop_front());
    if (line_order[line].size() == 0) line_order.delete(line);
    if (wdone_err) begin
      if (!entry.any_err) fail($sformatf("entry %0d failed, line %h", id, line));
      failed_seq[entry.seq] = 1'b1;
      if (entry.timeout_ok) unknown_line[line] = 1'b1;
      wdones_err++;
    end else begin
      if (entry.exp_err) fail($sformatf("entry %0d succeeded, line %h", id, line));
      for (int half = 0; half < 2; half++) begin
        if (entry.has_half[half]) begin
          for (int b = 0; b < 64; b++) begin
            if (entry.mask[half][b]) begin
              ref_bytes[(line<<7)+addr_t'(half*64+b)] = entry.data[half][b*8+:8];
            end
          end
          for (int g = 0; g < 8; g++) begin
            if (|entry.mask[half][g*8+:8]) begin
              byte_addr = (line << 7) + addr_t'(half * 64 + g * 8);
              ref_poison[byte_addr>>3] = entry.poison[half][g];
            end
          end
        end
      end
      wdones_ok++;
    end
    entries[id].active = 1'b0;
    entries_outstanding--;
  endtask

  // Expected result from the opcode table, applied in acceptance order
  task automatic accept_atomic();
    amo_expect_t expect_entry;
    amo_result_t result;
    logic [63:0] old_value;
    int bytes;
    int lane;
    bit fails;
    bytes = amo_current.size ? 8 : 4;
    lane = amo_current.addr[5:0];
    old_value = '0;
    for (int b = 0; b < bytes; b++) old_value[8*b+:8] = ref_byte(amo_current.addr + addr_t'(b));
    result = amo_apply(amo_current.op, bytes, old_value, amo_current.operand, amo_current.compare);
    fails = ref_granule_poison(amo_current.addr) || amem_fail_addr.exists(amo_current.addr) ||
        amo_timeout_addr.exists(amo_current.addr);
    expect_entry.active = 1'b1;
    expect_entry.seq = ++amo_seq;
    expect_entry.addr = amo_current.addr;
    expect_entry.exp_err = fails;
    expect_entry.start = cycle;
    expect_entry.data = '0;
    if (!fails && !(amo_current.store && (amo_current.op < 8))) begin
      for (int b = 0; b < bytes; b++) expect_entry.data[8*(lane+b)+:8] = old_value[8*b+:8];
    end
    if (!fails && result.write) begin
      for (int b = 0; b < bytes; b++) begin
        ref_bytes[amo_current.addr+addr_t'(b)] = result.new_value[8*b+:8];
      end
    end
    written_line[amo_current.addr>>7] = 1'b1;
    amo_inflight_seq[amo_current.addr] = expect_entry.seq;
    amo_table[amo_current_tag] = expect_entry;
    amo_outstanding++;
    amo_presenting = 1'b0;
  endtask

  task automatic check_atomic_result();
    int tag;
    tag = amo_rsp_tag;
    if (!amo_table[tag].active) fail($sformatf("atomic result for idle tag %0d", tag));
    if (amo_rsp_err !== amo_table[tag].exp_err) begin
      fail($sformatf(
           "atomic tag %0d at %h err %0d, expected %0d",
           tag,
           amo_table[tag].addr,
           amo_rsp_err,
           amo_table[tag].exp_err
           ));
    end
    if (!amo_rsp_err && (amo_rsp_data !== amo_table[tag].data)) begin
      fail($sformatf(
           "atomic tag %0d at %h data %h, expected %h",
           tag,
           amo_table[tag].addr,
           amo_rsp_data,
           amo_table[tag].data
           ));
    end
    // A timeout is reported between cfg_timeout - 1 and cfg_timeout ticks after
    // acceptance, plus one scan of the entries and the result register
    if (amo_timeout_addr.exists(amo_table[tag].addr)) begin
      longint waited;
      waited = cycle - amo_table[tag].start;
      if ((waited < (cfg_timeout - 1) * PRESCALE) || (waited > cfg_timeout * PRESCALE + 24)) begin
        fail($sformatf("atomic at %h timed out after %0d cycles", amo_table[tag].addr, waited));
      end
    end
    if (amo_rsp_err) amos_err++;
    else amos_ok++;
    amo_table[tag].active = 1'b0;
    amo_free_tags.push_back(tag);
    amo_outstanding--;
  endtask

  // Shortest burst over the masked chunks of the oldest entry of the line
  task automatic check_aw();
    addr_t line;
    int id;
    bit used[2];
    line = awaddr >> 7;
    if (!allow_line_overlap && aw_line_busy.exists(line)) begin
      fail($sformatf("second write to line %h in flight", line));
    end
    aw_line_busy[line] = 1'b1;
    aw_id_line[awid]   = line;
    if (!line_order.exists(line)) return;
    id = line_order[line][0];
    for (int half = 0; half < 2; half++) begin
      used[half] = entries[id].has_half[half] && (entries[id].mask[half] != 0);
    end
    if ((awlen != 8'(used[0] && used[1])) || (awaddr[6] != (!used[0] && used[1])) ||
        (awaddr[5:0] != 0) || (awsize != 3'd6)) begin
      fail($sformatf(
           "entry %0d burst addr %h len %0d, chunks %0d%0d", id, awaddr, awlen, used[1], used[0]));
    end
  endtask

  always @(posedge clk) begin
    snap_t snapshot[$];
    if (!rst_n) begin
      match_expect_valid <= 1'b0;
    end else begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) fail("watchdog");

      // Match answers from the previous cycle
      if (match_expect_valid) begin
        if ((match_hit != match_expect_hit) || (match_hit && (match_id != match_expect_id))) begin
          fail($sformatf(
               "match hit %0d id %0d, expected %0d id %0d",
               match_hit,
               match_id,
               match_expect_hit,
               match_expect_id
               ));
        end
      end
      match_expect_valid = match_valid;
      if (match_valid) begin
        addr_t line;
        line = addr_t'(match_line);
        match_expect_hit = 1'b0;
        if (line_order.exists(line)) begin
          int count;
          count = line_order[line].size();
          if (!((count == 1) && wdone_valid && (wdone_id == line_order[line][0]))) begin
            match_expect_hit = 1'b1;
            match_expect_id  = line_order[line][$];
          end
        end
      end

      // Atomics, accepted before a barrier of the same cycle is recorded
      if (amo_valid && amo_ready) accept_atomic();
      if (amo_rsp_valid && amo_rsp_ready) check_atomic_result();

      // Barrier snapshot, before this cycle's frees
      if (bar_valid && bar_ready) begin
        amo_snap_t amo_snapshot[$];
        foreach (amo_inflight_seq[addr]) begin
          amo_snap_t item;
          item.addr = addr;
          item.seq  = amo_inflight_seq[addr];
          amo_snapshot.push_back(item);
        end
        if (amo_snapshot.size() > amo_bar_waited) amo_bar_waited = amo_snapshot.size();
        amo_bar_snapshots.push_back(amo_snapshot);
        snapshot.delete();
        foreach (entries[id]) begin
          if (entries[id].active && !(wdone_valid && (wdone_id == id))) begin
            snap_t item;
            item.id  = id;
            item.seq = entries[id].seq;
            snapshot.push_back(item);
          end
        end
        bar_snapshots.push_back(snapshot);
        bars_outstanding++;
        bar_valid <= 1'b0;
      end
      if (bar_done) begin
        if (bar_snapshots.size() == 0) fail("barrier done with none pending");
        snapshot = bar_snapshots.pop_front();
        begin
          amo_snap_t amo_snapshot[$];
          amo_snapshot = amo_bar_snapshots.pop_front();
          foreach (amo_snapshot[i]) begin
            if (amo_inflight_seq.exists(
                    amo_snapshot[i].addr
                ) && (amo_inflight_seq[amo_snapshot[i].addr] == amo_snapshot[i].seq)) begin
              fail($sformatf("barrier done before the atomic at %h", amo_snapshot[i].addr));
            end
          end
        end
        begin
          bit failed;
          failed = 1'b0;
          foreach (snapshot[i]) if (failed_seq.exists(snapshot[i].seq)) failed = 1'b1;
          if (bar_err !== failed) fail($sformatf("barrier error %b, expected %b", bar_err, failed));
          if (failed) bars_failed++;
        end
        foreach (snapshot[i]) begin
          if (entries[snapshot[i].id].active && (entries[snapshot[i].id].seq == snapshot[i].seq)) begin
            fail($sformatf("barrier done before entry %0d", snapshot[i].id));
          end
        end
        bars_outstanding--;
      end

      // Read requests
      if (rd_valid && rd_ready) begin
        read_table[read_current_tag].active = 1'b1;
        read_table[read_current_tag].addr = read_current.addr;
        read_table[read_current_tag].sectors = read_current.sectors;
        read_table[read_current_tag].meta = read_current.meta;
        read_table[read_current_tag].exp_err = read_current.exp_err;
        read_table[read_current_tag].any_err = read_current.exp_err || (cfg_timeout != 0);
        read_table[read_current_tag].got = '0;
        read_table[read_current_tag].start = cycle;
        reads_outstanding++;
        read_presenting = 1'b0;
      end
      if (first_cycle_access) begin
        if (!rd_ready) fail("read not accepted in the first cycle after reset");
        first_cycle_access = 1'b0;
      end

      if (fill_valid && fill_ready) check_fill();
      if (wdone_valid) check_wdone();
      if (awvalid && awready && (awatop == 6'd0)) check_aw();
      if (bvalid && bready && (int'(bid) < ATOMIC_ID_BASE)) aw_line_busy.delete(aw_id_line[bid]);
      if (evt_valid) begin
        events[evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB]][evt_data[`THB_EVT_SEV]]++;
        if (evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == `THB_EVT_POISON_READ) begin
          poison_events.push_back(evt_data[`THB_EVT_SYN_MSB:`THB_EVT_ADDR_LSB]);
        end
      end

      if (measure) begin
        measure_cycles++;
        if (rvalid && rready) measure_beats++;
        measure_inflight_sum += u_mem.reads_in_flight;
        if (u_mem.reads_in_flight > measure_inflight_max) begin
          measure_inflight_max = u_mem.reads_in_flight;
        end
      end
    end
  end

  // ===========================================================================
  // Atomic memory, served from the AXI5 operation table
  // ===========================================================================

  function automatic bit pick_due(ref amem_rsp_t queue[$], output int index);
    foreach (queue[i]) begin
      if (queue[i].due <= cycle) begin
        index = i;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic amem_retire(int id);
    amo_inflight_seq.delete(amem_id_addr[id]);
    amem_line_busy.delete(amem_id_addr[id] >> 7);
  endtask

  task automatic amem_accept_aw();
    amem_aw_t aw;
    int total;
    int bytes;
    bit compare;
    if (int'(awid) < ATOMIC_ID_BASE) fail($sformatf("atomic with ID %0d", awid));
    if (amem_id_b[awid] || amem_id_r[awid]) fail($sformatf("atomic ID %0d reused in flight", awid));
    if (amem_line_busy.exists(awaddr >> 7)) fail($sformatf("two atomics to line of %h", awaddr));
    if (awlen != 0) fail("atomic with more than one beat");
    compare = (awatop == 6'b110001);
    total   = 1 << awsize;
    bytes   = compare ? total / 2 : total;
    if (!(bytes == 4 || bytes == 8)) fail($sformatf("atomic size %0d", awsize));
    if ((awaddr % bytes) != 0) fail($sformatf("atomic address %h not aligned", awaddr));
    if (awburst != ((compare && ((awaddr % total) != 0)) ? 2'b10 : 2'b01)) begin
      fail($sformatf("atomic burst %0d at %h", awburst, awaddr));
    end
    if (awburst == 2'b10) amem_wrap++;
    aw.id = awid;
    aw.addr = awaddr;
    aw.size = awsize;
    aw.burst = awburst;
    aw.atop = awatop;
    amem_aw_q.push_back(aw);
    amem_id_addr[awid] = awaddr;
    amem_id_b[awid] = 1'b1;
    amem_line_busy[awaddr>>7] = 1'b1;
  endtask

  task automatic amem_serve();
    amem_aw_t aw;
    amem_rsp_t rsp;
    logic [63:0] old_value;
    logic [63:0] operand;
    logic [63:0] compare_value;
    logic [63:0] swap_value;
    logic [63:0] new_value;
    logic [63:0] keep;
    logic [63:0] strobes;
    longint old_signed;
    longint operand_signed;
    int total;
    int bytes;
    int lane;
    int base;
    int other;
    bit compare;
    bit poisoned;
    bit failed;
    aw = amem_aw_q.pop_front();
    compare = (aw.atop == 6'b110001);
    total = 1 << aw.size;
    bytes = compare ? total / 2 : total;
    lane = aw.addr[5:0];
    base = compare ? (lane / total) * total : lane;
    other = (lane == base) ? base + bytes : base;
    strobes = '0;
    for (int b = 0; b < (compare ? total : bytes); b++) strobes[base+b] = 1'b1;
    if (!wlast) fail("atomic W beat without wlast");
    if (wstrb !== strobes) fail($sformatf("atomic at %h strobes %h", aw.addr, wstrb));

    keep = (bytes == 8) ? '1 : 64'hFFFF_FFFF;
    old_value = '0;
    operand = '0;
    swap_value = '0;
    for (int b = 0; b < bytes; b++) begin
      old_value[8*b+:8] = u_mem.backdoor_read(aw.addr + addr_t'(b));
      operand[8*b+:8]   = wdata[8*(lane+b)+:8];
      if (compare) swap_value[8*b+:8] = wdata[8*(other+b)+:8];
    end
    compare_value = operand;
    old_signed = (bytes == 8) ? longint'($signed(old_value)) : longint'($signed(old_value[31:0]));
    operand_signed = (bytes == 8) ? longint'($signed(operand)) : longint'($signed(operand[31:0]));
    if (compare) begin
      new_value = (old_value == compare_value) ? swap_value : old_value;
    end else if (aw.atop == 6'b110000) begin
      new_value = operand;
    end else begin
      case (aw.atop[2:0])
        3'b000:  new_value = old_value + operand;
        3'b001:  new_value = old_value & ~operand;
        3'b010:  new_value = old_value ^ operand;
        3'b011:  new_value = old_value | operand;
        3'b100:  new_value = (old_signed > operand_signed) ? old_value : operand;
        3'b101:  new_value = (old_signed < operand_signed) ? old_value : operand;
        3'b110:  new_value = (old_value > operand) ? old_value : operand;
        default: new_value = (old_value < operand) ? old_value : operand;
      endcase
    end
    new_value &= keep;

    poisoned = u_mem.backdoor_get_poison(aw.addr);
    failed   = amem_fail_addr.exists(aw.addr);
    if (!poisoned && !failed) begin
      for (int b = 0; b < bytes; b++) u_mem.backdoor_write(aw.addr + addr_t'(b), new_value[8*b+:8]);
    end
    amem_served++;

    rsp.id = aw.id;
    rsp.resp = failed ? `THB_AXI_RESP_SLVERR : `THB_AXI_RESP_OKAY;
    rsp.due = cycle + amem_latency + $urandom_range(amem_jitter);
    rsp.data = '0;
    rsp.poison = '0;
    amem_b_q.push_back(rsp);
    if (aw.atop[5]) begin
      rsp.due = cycle + amem_latency + $urandom_range(amem_jitter);
      for (int b = 0; b < 64; b++) rsp.data[8*b+:8] = 8'hEE;
      for (int b = 0; b < bytes; b++) rsp.data[8*(lane+b)+:8] = old_value[8*b+:8];
      rsp.poison[lane/8] = poisoned;
      amem_r_q.push_back(rsp);
      amem_id_r[aw.id] = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    int index;
    if (!rst_n) begin
      amem_aw_q.delete();
      w_route.delete();
      amem_b_q.delete();
      amem_r_q.delete();
      amem_line_busy.delete();
      foreach (amem_id_b[id]) begin
        amem_id_b[id] = 1'b0;
        amem_id_r[id] = 1'b0;
      end
      amem_b_offered = 1'b0;
      amem_r_offered = 1'b0;
      amem_awready  <= 1'b0;
      amem_wready   <= 1'b0;
      amem_bvalid   <= 1'b0;
      amem_rvalid   <= 1'b0;
      w_head_valid  <= 1'b0;
      w_head_atomic <= 1'b0;
    end else begin
      if (arvalid && (int'(arid) >= ATOMIC_ID_BASE))
        fail($sformatf("read with atomic ID %0d", arid));
      if (awvalid && awready) begin
        if (awatop != 6'd0) begin
          amem_accept_aw();
        end else if (int'(awid) >= ATOMIC_ID_BASE) begin
          fail($sformatf("write with atomic ID %0d", awid));
        end
        w_route.push_back(awatop != 6'd0);
      end
      if (wvalid && wready) begin
        if (w_route[0]) amem_serve();
        if (wlast) void'(w_route.pop_front());
      end

      // Responses leave only when the memory model is idle on the channel
      if (amem_b_offered && !mem_bvalid) begin
        if (!bready) fail("atomic B not taken");
        amem_id_b[amem_bid] = 1'b0;
        if (!amem_id_r[amem_bid]) amem_retire(amem_bid);
        amem_b_offered = 1'b0;
      end
      if (!amem_b_offered && pick_due(amem_b_q, index)) begin
        amem_bid   <= amem_b_q[index].id;
        amem_bresp <= amem_b_q[index].resp;
        amem_b_q.delete(index);
        amem_b_offered = 1'b1;
      end
      amem_bvalid <= amem_b_offered;

      if (amem_r_offered && !mem_rvalid) begin
        if (!rready) fail("atomic R not taken");
        amem_id_r[amem_rid] = 1'b0;
        if (!amem_id_b[amem_rid]) amem_retire(amem_rid);
        amem_r_offered = 1'b0;
      end
      if (!amem_r_offered && pick_due(amem_r_q, index)) begin
        amem_rid     <= amem_r_q[index].id;
        amem_rresp   <= amem_r_q[index].resp;
        amem_rdata   <= amem_r_q[index].data;
        amem_rpoison <= amem_r_q[index].poison;
        amem_r_q.delete(index);
        amem_r_offered = 1'b1;
      end
      amem_rvalid   <= amem_r_offered;

      amem_awready  <= ($urandom_range(99) < amem_aw_pct);
      amem_wready   <= ($urandom_range(99) < amem_w_pct);
      w_head_valid  <= (w_route.size() != 0);
      w_head_atomic <= (w_route.size() != 0) && w_route[0];
    end
  end

  // ===========================================================================
  // Final memory comparison
  // ===========================================================================

  task automatic compare_memory();
    int lines;
    lines = 0;
    foreach (written_line[line]) begin
      if (!unknown_line.exists(line)) begin
        lines++;
        for (int b = 0; b < 128; b++) begin
          if (u_mem.backdoor_read(
                  (line << 7) + addr_t'(b)
              ) !== ref_byte(
                  (line << 7) + addr_t'(b)
              )) begin
            fail($sformatf("memory byte %h", (line << 7) + addr_t'(b)));
          end
        end
        for (int g = 0; g < 16; g++) begin
          if (u_mem.backdoor_get_poison(
                  (line << 7) + addr_t'(g * 8)
              ) !== ref_granule_poison(
                  (line << 7) + addr_t'(g * 8)
              )) begin
            fail($sformatf("memory poison %h", (line << 7) + addr_t'(g * 8)));
          end
        end
      end
    end
    $display("tb_mif: %0d written lines compared with the reference", lines);
  endtask

  function automatic int event_count(int source, int severity);
    return events[source][severity];
  endfunction

  task automatic expect_events(string what, int source, int corrected, int uncorrected);
    // Records pass through a queue and an arbiter after the completion
    wait_cycles(16);
    if ((events[source][0] != corrected) || (events[source][1] != uncorrected)) begin
      fail($sformatf(
           "%s events %0d corrected %0d uncorrected, expected %0d and %0d",
           what,
           events[source][0],
           events[source][1],
           corrected,
           uncorrected
           ));
    end
  endtask

  task automatic clear_events();
    foreach (events[i, j]) events[i][j] = 0;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    addr_t block;
    addr_t line;
    int count;
    real rate;
    real inflight;

    for (int tag = 0; tag < TAGS; tag++) free_tags.push_back(tag);
    for (int tag = 0; tag < TAGS; tag++) amo_free_tags.push_back(tag);
    clear_events();

    // Reset, then a read and a write in the first cycle after it
    phase = "first cycle after reset";
    cfg_retry = 4'd2;
    cfg_timeout = 16'd0;
    u_mem.set_latency(40, 20, 8);
    apply_reset(4, 1'b1);
    wait_idle(5000);
    check_quiet(50);

    // Every sector shape of a block, data and metadata queues
    phase = "sector shapes";
    for (int start = 0; start < 8; start++) begin
      for (int sectors = 1; sectors <= 8 - start; sectors++) begin
        block = random_block(1);
        for (int g = 0; g < 32; g++) begin
          if ($urandom_range(7) == 0) begin
            u_mem.backdoor_set_poison(block + addr_t'(g * 8), 1'b1);
            ref_poison[(block+addr_t'(g*8))>>3] = 1'b1;
          end
        end
        queue_read(block + addr_t'(start * 32), sectors, (start + sectors) % 3 == 0, 1'b0);
      end
    end
    wait_idle(20000);
    $display("tb_mif: sector shapes passed, %0d fills", fills_ok);

    // Poisoned granules of whole-block reads: one record per poisoned beat,
    // with the beat address and the granule mask as syndrome
    phase = "poison read";
    wait_idle(20000);
    clear_events();
    poison_events.delete();
    begin
      logic [47:0] expect_q[$];
      for (int n = 0; n < 6; n++) begin
        logic [7:0] mask [4];
        block = random_block(2);
        for (int chunk = 0; chunk < 4; chunk++) begin
          mask[chunk] = (n % 2 == 0) ? 8'(1 << $urandom_range(7)) : 8'($urandom());
          if ($urandom_range(3) == 0) mask[chunk] = 8'd0;
          for (int g = 0; g < 8; g++) begin
            if (mask[chunk][g]) begin
              u_mem.backdoor_set_poison(block + addr_t'(chunk * 64 + g * 8), 1'b1);
              ref_poison[(block+addr_t'(chunk*64+g*8))>>3] = 1'b1;
            end
          end
          if (mask[chunk] != 8'd0) expect_q.push_back({mask[chunk], block + addr_t'(chunk * 64)});
        end
        queue_read(block, 8, 1'b0, 1'b0);
      end
      wait_idle(20000);
      expect_events("poison read", `THB_EVT_POISON_READ, 0, expect_q.size());
      foreach (expect_q[i]) begin
        int found;
        found = -1;
        foreach (poison_events[k]) if (found < 0 && poison_events[k] == expect_q[i]) found = k;
        if (found < 0) fail($sformatf("no poison record for %h", expect_q[i]));
        else poison_events.delete(found);
      end
    end
    $display("tb_mif: poison read passed");

    // Full-rate line reads
    phase = "bandwidth";
    u_mem.set_latency(192, 96, 8);
    u_mem.set_order(1'b1, 1'b1);
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    fill_ready_pct = 100;
    read_gap_pct   = 0;
    for (int i = 0; i < 3000; i++)
    queue_read(random_block(2) + addr_t'($urandom_range(1) * 128), 4, 1'b0, 1'b0);
    wait_cycles(600);
    measure = 1'b1;
    wait_cycles(4000);
    measure = 1'b0;
    wait_idle(20000);
    rate = real'(measure_beats) / real'(measure_cycles);
    inflight = real'(measure_inflight_sum) / real'(measure_cycles);
    $display("tb_mif: read bandwidth %0.3f beats/cycle (%0.1f bytes/cycle, %0.2f GB/s at 480 MHz)",
             rate, rate * 64.0, rate * 64.0 * 0.48);
    $display("tb_mif: reads in flight at memory: mean %0.1f, max %0d (latency 192 to 200 cycles)",
             inflight, measure_inflight_max);
    if (rate < 0.95) fail("read bandwidth below 95% of one beat a cycle");
    if (measure_inflight_max < 96) fail("fewer than 96 reads in flight");

    // Mixed random traffic with back-pressure everywhere
    phase = "random traffic";
    u_mem.set_latency(64, 48, 64);
    u_mem.set_backpressure(70, 60, 70, 60, 70);
    fill_ready_pct = 70;
    read_gap_pct = 30;
    match_pct = 30;
    bar_pct = 5;
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 150; i++) begin
        queue_random_read(3, 15);
        if ($urandom_range(1) == 0) begin
          queue_write(40'h300000 + addr_t'($urandom_range(47)), $urandom_range(9) == 0, 1'b0, 1'b0);
        end
        if ($urandom_range(4) == 0) queue_random_atomic(40'h3100_0000, 24);
      end
      wait_idle(60000);
    end
    match_pct = 0;
    bar_pct   = 0;
    $display("tb_mif: random traffic passed, %0d fills, %0d writes", fills_ok, wdones_ok);

    // Error responses below and above the retry count
    phase = "errors";
    u_mem.set_latency(40, 30, 8);
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    fill_ready_pct = 100;
    read_gap_pct = 0;
    cfg_retry = 4'd2;
    clear_events();
    for (int errors = 1; errors <= 3; errors++) begin
      block = random_block(4);
      u_mem.inject_error(block, 1'b0, errors,
                         (errors == 2) ? `THB_AXI_RESP_DECERR : `THB_AXI_RESP_SLVERR);
      queue_read(block, 4, 1'b0, errors > 2);
      block = random_block(4);
      u_mem.inject_error(block, 1'b0, errors, `THB_AXI_RESP_SLVERR);
      queue_read(block + 40'h20, 1, 1'b1, errors > 2);
      line = random_block(4) >> 7;
      u_mem.inject_error((line << 7), 1'b1, errors, `THB_AXI_RESP_SLVERR);
      queue_write(line, 1'b0, errors > 2, 1'b0);
      line = random_block(4) >> 7;
      u_mem.inject_error((line << 7), 1'b1, errors, `THB_AXI_RESP_DECERR);
      queue_write(line, 1'b1, errors > 2, 1'b0);
    end
    wait_idle(20000);
    // Failed attempts: 1 + 2 + 3 for each of two reads and two writes
    expect_events("read error", `THB_EVT_AXI_READ, 2 * (1 + 2 + 2), 2);
    expect_events("write error", `THB_EVT_AXI_WRITE, 2 * (1 + 2 + 2), 2);
    cfg_retry = 4'd0;
    clear_events();
    block = random_block(4);
    u_mem.inject_error(block, 1'b0, 1, `THB_AXI_RESP_SLVERR);
    queue_read(block, 8, 1'b0, 1'b1);
    wait_idle(20000);
    expect_events("read error, no retry", `THB_EVT_AXI_READ, 0, 1);
    cfg_retry = 4'd2;
    $display("tb_mif: error responses passed");

    // Address channels held past the timeout
    phase = "timeout";
    clear_events();
    cfg_timeout = 16'd4;
    u_mem.hold_channel("ar", 1'b1);
    u_mem.hold_channel("aw", 1'b1);
    for (int i = 0; i < 12; i++) queue_read(random_block(7), 4, i % 4 == 0, 1'b1);
    for (int i = 0; i < 6; i++) queue_write(random_block(7) >> 7, i % 3 == 0, 1'b1, 1'b1);
    wait_idle(4 * PRESCALE + 2 * 144 + 200);
    expect_events("timeout", `THB_EVT_TIMEOUT, 0, 18);
    u_mem.hold_channel("ar", 1'b0);
    u_mem.hold_channel("aw", 1'b0);
    wait_cycles(400);
    check_quiet(400);

    // A late read response after its timeout is dropped
    clear_events();
    block = random_block(7);
    u_mem.inject_stall(block, 1'b0, 1, 1200);
    queue_read(block, 4, 1'b0, 1'b1);
    line = random_block(7) >> 7;
    u_mem.inject_stall((line << 7), 1'b1, 1, 1200);
    queue_write(line, 1'b0, 1'b1, 1'b1);
    wait_idle(4 * PRESCALE + 2 * 144 + 200);
    expect_events("late response timeout", `THB_EVT_TIMEOUT, 0, 2);
    if (!busy) fail("held IDs not reported busy");
    check_quiet(2000);

    // A write held past its timeout retires at the timeout, and a barrier
    // that counts it ends there with an error, before the late response
    begin
      int failed_before;
      clear_events();
      failed_before = bars_failed;
      u_mem.hold_channel("aw", 1'b1);
      line = random_block(7) >> 7;
      queue_write(line, 1'b0, 1'b1, 1'b1);
      while (entries_outstanding == 0) @(posedge clk);
      @(negedge clk);
      bar_valid = 1'b1;
      wait_idle(4 * PRESCALE + 2 * 128 + 200);
      if (bars_failed != failed_before + 1) fail("barrier behind a timed-out write without error");
      expect_events("held write timeout", `THB_EVT_TIMEOUT, 0, 1);
      if (!busy) fail("write ID held for the late response not reported busy");
      u_mem.hold_channel("aw", 1'b0);
      check_quiet(2000);
    end
    cfg_timeout = 16'd0;
    u_mem.clear_injections();
    $display("tb_mif: timeouts passed, %0d barriers ended with an error", bars_failed);

    // Metadata reads pass a full data queue
    phase = "metadata queue";
    u_mem.hold_channel("ar", 1'b1);
    for (int i = 0; i < 130; i++) queue_read(random_block(8), 1, 1'b0, 1'b0);
    wait_cycles(400);
    if (reads_outstanding != 130) fail($sformatf("%0d data reads accepted", reads_outstanding));
    queue_read(random_block(8), 2, 1'b1, 1'b0);
    wait_cycles(6);
    if (reads_outstanding != 131) fail("metadata read waited behind data reads");
    u_mem.hold_channel("ar", 1'b0);
    wait_idle(5000);
    $display("tb_mif: metadata queue passed");

    // AXI5 atomics: every opcode, size and form against edge values
    phase = "atomics";
    begin
      logic [63:0] edges[6];
      int batch;
      int done_cases;
      edges = '{
          64'h0,
          64'h1,
          64'h7FFF_FFFF,
          64'h8000_0000,
          64'h8000_0000_0000_0000,
          64'hFFFF_FFFF_FFFF_FFFF
      };
      u_mem.set_latency(40, 30, 8);
      u_mem.set_backpressure(80, 80, 80, 80, 80);
      fill_ready_pct = 100;
      read_gap_pct = 0;
      amo_gap_pct = 10;
      amo_rsp_ready_pct = 70;
      amem_aw_pct = 70;
      amem_w_pct = 70;
      amem_latency = 20;
      amem_jitter = 30;
      clear_events();
      done_cases = 0;
      for (int op = 0; op < 10; op++) begin
        for (int form = 0; form < 4; form++) begin
          bit size;
          bit store;
          size  = form[0];
          store = form[1];
          if (store && (op >= 8)) continue;
          // A swap sets each old value, then the operation runs on it. Sixteen
          // lines take turns, so the swaps of a batch overlap.
          for (batch = 0; batch < 36; batch += 12) begin
            for (int k = 0; k < 12; k++) begin
              addr_t addr;
              int i;
              i = (batch + k) / 6;
              addr = 40'h3200_0000 + addr_t'(k * 128 + ((op + form + k) % 8) * 8);
              if (!size) addr = addr + addr_t'(((batch + k) % 2) * 4);
              queue_atomic(addr, `THB_AMO_SWAP, size, 1'b0, edges[i], '0);
            end
            for (int k = 0; k < 12; k++) begin
              addr_t addr;
              int i;
              int j;
              logic [63:0] compare;
              i = (batch + k) / 6;
              j = (batch + k) % 6;
              addr = 40'h3200_0000 + addr_t'(k * 128 + ((op + form + k) % 8) * 8);
              if (!size) addr = addr + addr_t'(((batch + k) % 2) * 4);
              compare = (j % 2 == 0) ? edges[i] : edges[i] ^ 64'h1_0000_0001;
              queue_atomic(addr, op, size, store, edges[j], compare);
              done_cases++;
            end
          end
        end
      end
      wait_idle(60000);
      $display("tb_mif: atomic opcode table passed, %0d cases, %0d wrapped compares", done_cases,
               amem_wrap);
      if (amem_wrap == 0) fail("no compare in the upper half of its pair");

      // Mixed random atomics over a few lines
      for (int i = 0; i < 400; i++) queue_random_atomic(40'h3300_0000, 6);
      wait_idle(60000);

      // Failed atomics: error responses and a poisoned target
      clear_events();
      for (int i = 0; i < 4; i++) begin
        addr_t addr;
        addr = 40'h3400_0000 + addr_t'(i * 128 + 8);
        amem_fail_addr[addr] = 1'b1;
        queue_atomic(addr, i, 1'b1, i == 3, 64'h5, 64'h0);
      end
      for (int i = 0; i < 3; i++) begin
        addr_t addr;
        addr = 40'h3400_1000 + addr_t'(i * 128 + 16);
        u_mem.backdoor_set_poison(addr, 1'b1);
        ref_poison[addr>>3] = 1'b1;
        queue_atomic(addr, 7 + i, i == 0, 1'b0, 64'h9, 64'h0);
      end
      wait_idle(20000);
      expect_events("atomic write error", `THB_EVT_AXI_WRITE, 0, 4);
      expect_events("atomic poison", `THB_EVT_POISON_READ, 0, 3);
      amem_fail_addr.delete();

      // An atomic answered after its timeout completes with an error, and its
      // ID stays in use until the late responses arrive
      clear_events();
      cfg_timeout = 16'd4;
      amo_rsp_ready_pct = 100;
      amem_latency = 1200;
      amem_jitter = 0;
      for (int i = 0; i < 2; i++) begin
        addr_t addr;
        addr = 40'h3400_2000 + addr_t'(i * 128 + 24);
        amo_timeout_addr[addr] = 1'b1;
        unknown_line[addr>>7] = 1'b1;
        queue_atomic(addr, 0, 1'b1, 1'b0, 64'h5, 64'h0);
      end
      wait_idle(4 * PRESCALE + 400);
      expect_events("atomic timeout", `THB_EVT_TIMEOUT, 0, 2);
      if (!busy) fail("atomic IDs held for late responses not reported busy");
      check_quiet(2000);
      cfg_timeout = 16'd0;
      amo_timeout_addr.delete();
      amem_latency = 20;
      amem_jitter = 30;

      // A barrier waits for the atomics accepted before it
      amem_latency = 400;
      amem_jitter = 0;
      amo_gap_pct = 0;
      amo_rsp_ready_pct = 100;
      for (int i = 0; i < 6; i++)
      queue_atomic(40'h3500_0000 + addr_t'(i * 128), 0, 1'b1, 1'b0, 1, 0);
      while (amo_outstanding != 6) @(posedge clk);
      @(negedge clk);
      bar_valid = 1'b1;
      wait_idle(5000);
      if (amo_bar_waited < 6) fail($sformatf("barrier saw %0d atomics in flight", amo_bar_waited));
      amem_latency = 20;
      amem_jitter  = 30;
      $display("tb_mif: atomics passed, %0d answered, %0d failed, %0d served by memory", amos_ok,
               amos_err, amem_served);
    end
    amo_gap_pct = 0;
    amo_rsp_ready_pct = 100;
    amem_aw_pct = 100;
    amem_w_pct = 100;

    // Bit flips in the write-back buffer rows
    phase = "wbb ecc";
    clear_events();
    force_full_mask = 1'b1;
    u_mem.hold_channel("aw", 1'b1);
    queue_write(random_block(9) >> 7, 1'b0, 1'b0, 1'b0);
    wait_cycles(40);
    line = random_block(9) >> 7;
    queue_write(line, 1'b0, 1'b0, 1'b0);
    queue_write(line + 1, 1'b0, 1'b0, 1'b0);
    wait_cycles(40);
    begin
      int single_id;
      int double_id;
      addr_t double_line;
      single_id   = line_order[line][0];
      double_line = line + 1;
      double_id   = line_order[double_line][0];
      // One flipped bit in word 2 of the first half, two in word 5 of the second
      u_dut.u_wbb.u_data.mem_reg[single_id*2][2*64+17] ^= 1'b1;
      u_dut.u_wbb.u_data.mem_reg[double_id*2+1][5*64+3] ^= 1'b1;
      u_dut.u_wbb.u_data.mem_reg[double_id*2+1][5*64+40] ^= 1'b1;
      u_mem.hold_channel("aw", 1'b0);
      wait_idle(2000);
      expect_events("wbb ecc", `THB_EVT_WBB, 1, 1);
      if (!u_mem.backdoor_get_poison((double_line << 7) + 64 + 5 * 8)) begin
        fail("uncorrectable WBB word written without poison");
      end
      unknown_line[double_line] = 1'b1;
    end

    // A corrected row is written back, so the retry of a failed write reads
    // it clean and logs no second event
    clear_events();
    u_mem.hold_channel("aw", 1'b1);
    line = random_block(9) >> 7;
    queue_write(line, 1'b0, 1'b0, 1'b0);
    wait_cycles(40);
    begin
      int fixed_id;
      logic [$bits(u_dut.u_wbb.u_data.mem_reg[0])-1:0] written;
      fixed_id = line_order[line][0];
      written = u_dut.u_wbb.u_data.mem_reg[fixed_id*2+1];
      u_dut.u_wbb.u_data.mem_reg[fixed_id*2+1][6*64+29] ^= 1'b1;
      u_mem.inject_error(line << 7, 1'b1, 1, `THB_AXI_RESP_SLVERR);
      u_mem.hold_channel("aw", 1'b0);
      wait_idle(2000);
      expect_events("wbb ecc retried", `THB_EVT_WBB, 1, 0);
      expect_events("wbb ecc retried", `THB_EVT_AXI_WRITE, 1, 0);
      if (u_dut.u_wbb.u_data.mem_reg[fixed_id*2+1] !== written) begin
        fail("corrected WBB row not written back");
      end
    end
    force_full_mask = 1'b0;
    $display("tb_mif: wbb ecc passed");

    // Reset in the middle of traffic
    phase = "reset under traffic";
    u_mem.set_latency(64, 48, 32);
    u_mem.set_backpressure(80, 80, 80, 80, 80);
    fill_ready_pct = 80;
    read_gap_pct   = 10;
    for (int i = 0; i < 400; i++) begin
      queue_random_read(3, 10);
      queue_write(40'h380000 + addr_t'($urandom_range(63)), $urandom_range(9) == 0, 1'b0, 1'b0);
      if ($urandom_range(3) == 0) queue_random_atomic(40'h3600_0000, 16);
    end
    wait_cycles(300 + $urandom_range(500));
    apply_reset(3, 1'b1);
    wait_idle(20000);
    for (int i = 0; i < 200; i++) begin
      queue_random_read(3, 10);
      queue_write(40'h3C0000 + addr_t'($urandom_range(63)), $urandom_range(9) == 0, 1'b0, 1'b0);
      if ($urandom_range(3) == 0) queue_random_atomic(40'h3700_0000, 16);
    end
    wait_idle(40000);
    check_quiet(200);

    compare_memory();
    $display("tb_mif: %0d fills, %0d failed fills, %0d writes, %0d failed writes in %0d cycles",
             fills_ok, fills_err, wdones_ok, wdones_err, cycle);
    $display("tb_mif: %0d atomics answered, %0d failed", amos_ok, amos_err);
    $display("TEST PASSED");
    $finish;
  end

endmodule
