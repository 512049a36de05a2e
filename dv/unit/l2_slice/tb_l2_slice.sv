// =============================================================================
// tb_l2_slice.sv
// L2 slice raw-path testbench and reference model
// =============================================================================

`timescale 1ns / 1ps
`include "thb_defs.vh"

module tb_l2_slice;

  import thb_zcodec_ref_pkg::*;

  // ===========================================================================
  // Parameters, clock and reset
  // ===========================================================================

  localparam int SLICE_ID = 2;
  localparam int CLUSTERS = `THB_NUM_CLUSTERS;
  localparam int STALL_LIMIT = 30000;
  localparam int INIT_LIMIT = 1024;
  localparam int RSP_DEPTH = `THB_XRSP_QDEPTH;
  localparam int ACK_DEPTH = `THB_XACK_QDEPTH;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint last_progress = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                      s_req_valid;
  logic                      s_req_ready;
  logic [   `THB_XREQ_W-1:0] s_req_data;
  logic [`THB_CLUSTER_W-1:0] s_req_cluster;
  logic [      CLUSTERS-1:0] m_req_admit;
  logic                      s_wd_valid;
  logic                      s_wd_ready;
  logic [    `THB_XWD_W-1:0] s_wd_data;
  logic                      m_rsp_valid;
  logic [`THB_CLUSTER_W-1:0] m_rsp_cluster;
  logic [   `THB_XRSP_W-1:0] m_rsp_data;
  logic [      CLUSTERS-1:0] s_rsp_credit;
  logic                      m_ack_valid;
  logic [`THB_CLUSTER_W-1:0] m_ack_cluster;
  logic [   `THB_XACK_W-1:0] m_ack_data;
  logic [      CLUSTERS-1:0] s_ack_credit;
  logic                      m_maint_done;
  logic                      m_maint_err;
  logic                      s_maint_ready;
  logic                      m_evt_valid;
  logic [    `THB_EVT_W-1:0] m_evt_data;
  logic [              15:0] m_quar_valid;
  logic                      m_quar_whole;
  logic [          16*35-1:0] m_quar_entry;
  logic [              15:0] cfg_timeout = 16'd0;
  logic                      s_quar_clear_valid = 1'b0;
  logic [              15:0] s_quar_clear_entries = '0;
  logic                      s_quar_clear_whole = 1'b0;
  logic                      init_done;
  logic                      s_surf_wr_valid = 1'b0;
  logic [               3:0] s_surf_wr_index = 4'd0;
  logic [   `THB_SURF_W-1:0] s_surf_wr_data = '0;
  logic                      s_maint_valid = 1'b0;
  logic [               2:0] s_maint_op = 3'd0;
  logic [              39:0] s_maint_start = '0;
  logic [              39:0] s_maint_end = '0;
  logic [               3:0] s_maint_surface = '0;
  logic                      scrub_enable = 1'b0;
  logic [              23:0] scrub_interval = '0;

  logic [               7:0] awid;
  logic [              39:0] awaddr;
  logic [               7:0] awlen;
  logic [               2:0] awsize;
  logic [               1:0] awburst;
  logic                      awlock;
  logic [               3:0] awcache;
  logic [               2:0] awprot;
  logic [               3:0] awqos;
  logic [               5:0] awatop;
  logic                      awvalid;
  logic                      awready;
  logic [             511:0] wdata;
  logic [              63:0] wstrb;
  logic                      wlast;
  logic [               7:0] wpoison;
  logic                      wvalid;
  logic                      wready;
  logic [               7:0] bid;
  logic [               1:0] bresp;
  logic                      bvalid;
  logic                      bready;
  logic [               7:0] arid;
  logic [              39:0] araddr;
  logic [               7:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;
  logic                      arlock;
  logic [               3:0] arcache;
  logic [               2:0] arprot;
  logic [               3:0] arqos;
  logic                      arvalid;
  logic                      arready;
  logic [               7:0] rid;
  logic [             511:0] rdata;
  logic [               1:0] rresp;
  logic                      rlast;
  logic [               7:0] rpoison;
  logic                      rvalid;
  logic                      rready;

  thb_l2_slice #(
      .SLICE_ID(SLICE_ID)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_req_valid       (s_req_valid),
      .s_req_ready       (s_req_ready),
      .s_req_data        (s_req_data),
      .s_req_cluster     (s_req_cluster),
      .m_req_admit       (m_req_admit),
      .s_wd_valid        (s_wd_valid),
      .s_wd_ready        (s_wd_ready),
      .s_wd_data         (s_wd_data),
      .m_rsp_valid       (m_rsp_valid),
      .m_rsp_cluster     (m_rsp_cluster),
      .m_rsp_data        (m_rsp_data),
      .s_rsp_credit      (s_rsp_credit),
      .m_ack_valid       (m_ack_valid),
      .m_ack_cluster     (m_ack_cluster),
      .m_ack_data        (m_ack_data),
      .s_ack_credit      (s_ack_credit),
      .m_axi_awid        (awid),
      .m_axi_awaddr      (awaddr),
      .m_axi_awlen       (awlen),
      .m_axi_awsize      (awsize),
      .m_axi_awburst     (awburst),
      .m_axi_awlock      (awlock),
      .m_axi_awcache     (awcache),
      .m_axi_awprot      (awprot),
      .m_axi_awqos       (awqos),
      .m_axi_awatop      (awatop),
      .m_axi_awvalid     (awvalid),
      .m_axi_awready     (awready),
      .m_axi_wdata       (wdata),
      .m_axi_wstrb       (wstrb),
      .m_axi_wlast       (wlast),
      .m_axi_wpoison     (wpoison),
      .m_axi_wvalid      (wvalid),
      .m_axi_wready      (wready),
      .m_axi_bid         (bid),
      .m_axi_bresp       (bresp),
      .m_axi_bvalid      (bvalid),
      .m_axi_bready      (bready),
      .m_axi_arid        (arid),
      .m_axi_araddr      (araddr),
      .m_axi_arlen       (arlen),
      .m_axi_arsize      (arsize),
      .m_axi_arburst     (arburst),
      .m_axi_arlock      (arlock),
      .m_axi_arcache     (arcache),
      .m_axi_arprot      (arprot),
      .m_axi_arqos       (arqos),
      .m_axi_arvalid     (arvalid),
      .m_axi_arready     (arready),
      .m_axi_rid         (rid),
      .m_axi_rdata       (rdata),
      .m_axi_rresp       (rresp),
      .m_axi_rlast       (rlast),
      .m_axi_rpoison     (rpoison),
      .m_axi_rvalid      (rvalid),
      .m_axi_rready      (rready),
      .cfg_retry         (4'd2),
      .cfg_timeout       (cfg_timeout),
      .cfg_scrub_enable  (scrub_enable),
      .cfg_scrub_interval(scrub_interval),
      .s_surf_wr_valid   (s_surf_wr_valid),
      .s_surf_wr_index   (s_surf_wr_index),
      .s_surf_wr_data    (s_surf_wr_data),
      .s_maint_valid     (s_maint_valid),
      .s_maint_ready     (s_maint_ready),
      .s_maint_op        (s_maint_op),
      .s_maint_start     (s_maint_start),
      .s_maint_end       (s_maint_end),
      .s_maint_surface   (s_maint_surface),
      .m_maint_done      (m_maint_done),
      .m_maint_err       (m_maint_err),
      .m_evt_valid       (m_evt_valid),
      .m_evt_data        (m_evt_data),
      .m_quar_valid      (m_quar_valid),
      .m_quar_whole      (m_quar_whole),
      .m_quar_entry      (m_quar_entry),
      .s_quar_clear_valid(s_quar_clear_valid),
      .s_quar_clear_entries(s_quar_clear_entries),
      .s_quar_clear_whole(s_quar_clear_whole),
      .init_done         (init_done)
  );

  thb_axi_mem #(
      .READ_LATENCY  (60),
      .WRITE_LATENCY (30),
      .LATENCY_JITTER(20)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awatop (awatop),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wpoison(wpoison),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rpoison(rpoison),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready)
  );

  // ===========================================================================
  // Request records
  // ===========================================================================

  typedef struct packed {
    logic [2:0]  op;
    logic [1:0]  mtype;
    logic        sysscope;
    logic [1:0]  size;
    logic [39:0] addr;
    logic        unit;
    logic [6:0]  index;
    logic [2:0]  cluster;
    logic [3:0]  amo_op;
    logic        amo_size;
    logic [63:0] amo_cmp;
  } req_t;

  typedef struct packed {
    req_t          req;
    logic [2047:0] data;
    logic [255:0]  mask;
    logic [2:0]    beats;
  } item_t;

  typedef struct packed {
    logic          is_read;
    logic          is_atomic;
    logic [1:0]    size;
    logic [39:0]   addr;
    logic [3:0]    chunks_left;
    logic [2:0]    beats_left;
    logic [2047:0] data;
    longint        seq;
    logic [2:0]    op;
    logic          want_err;
    logic [3:0]    err_chunks;
  } expect_t;

  typedef struct packed {
    longint     seq;
    logic [7:0] value;
  } wt_t;

  item_t          send_q               [CLUSTERS]          [$];
  item_t          wd_q                 [       $];
  expect_t        expect_table         [int];
  logic    [ 7:0] image                [logic      [39:0]];
  wt_t            wt_history           [logic      [39:0]] [$];
  bit             host_written         [logic      [39:0]];
  bit             index_busy           [CLUSTERS]          [2] [128];
  longint         rsp_credit_q         [CLUSTERS]          [$];
  longint         ack_credit_q         [CLUSTERS]          [$];
  int             rsp_held             [CLUSTERS];
  int             ack_held             [CLUSTERS];
  int             open_key             [CLUSTERS];
  longint         accept_seq = 0;
  longint         barrier_ack_cycle = 0;
  logic    [39:0] trace_line = 0;
  int             credit_delay_max = 4;
  bit             credit_hold          [CLUSTERS];
  int             wd_gap_pct = 10;
  longint         rsp_beats = 0;
  longint         first_rsp_cycle = 0;
  longint         last_rsp_cycle = 0;
  longint         accepted = 0;
  int             errors_seen = 0;
  bit             amo_error_lines      [logic      [39:0]];
  longint         amo_l2_done = 0;
  longint         amo_mem_done = 0;
  longint         amo_errors = 0;
  // Response room cases: reads open, completion order
  longint         reads_open = 0;
  longint         reads_done           [CLUSTERS];
  longint         done_seq             [CLUSTERS]          [$];
  logic    [39:0] done_addr            [CLUSTERS]          [$];
  longint         axi_reads_open = 0;
  int             send_limit = 6;
  bit             barrier_write_failed = 1'b0;

  // ===========================================================================
  // Depth surfaces
  // ===========================================================================

  typedef struct {
    bit          enable;
    bit          compress;
    logic [1:0]  format;
    logic [39:0] base;
    int          pitch;
    int          height;
    logic [31:0] clear;
    logic [39:0] meta_base;
  } surface_t;

  surface_t surfaces             [16];

  // Blocks whose reads must fail: a lost code or a failed fill
  bit       error_blocks         [logic [39:0]];
  // Lines and sets quarantined by the cases, as the interface datasheet
  // requires for a failed write or a double-bit tag error
  bit       quar_lines           [logic [32:0]];
  bit       quar_write_lines     [logic [32:0]];
  // 64-byte chunks whose reads must fail: a double-bit data word
  bit       error_chunks         [logic [33:0]];
  int       managed_errors = 0;
  int       managed_accesses = 0;

  function automatic int surface_of(logic [39:0] a);
    for (int i = 0; i < 16; i++) begin
      if (surfaces[i].enable && (surfaces[i].format != 2'd3) && (a >= surfaces[i].base) &&
          (a < surfaces[i].base + 40'(surfaces[i].pitch) * 40'(surfaces[i].height) * 40'd256)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Metadata line and nibble of a block, from the interface rule
  function automatic logic [46:0] code_place(logic [39:0] a);
    int s;
    logic [39:0] g;
    logic [39:0] j;
    s = surface_of(a);
    g = (a - surfaces[s].base) >> 8;
    j = g >> 2;
    return {surfaces[s].meta_base + (j >> 7) * 40'd256 + 40'(SLICE_ID) * 40'd64, 7'(j)};
  endfunction

  function automatic logic [3:0] memory_code(logic [39:0] a);
    logic [46:0] p;
    logic [ 7:0] b;
    p = code_place(a);
    b = u_mem.backdoor_read(p[46:7] + 40'(p[6:1]));
    return p[0] ? b[7:4] : b[3:0];
  endfunction

  function automatic void preset_code(logic [39:0] a, logic [3:0] code);
    logic [46:0] p;
    logic [ 7:0] b;
    p = code_place(a);
    b = u_mem.backdoor_read(p[46:7] + 40'(p[6:1]));
    if (p[0]) b[7:4] = code;
    else b[3:0] = code;
    u_mem.backdoor_write(p[46:7] + 40'(p[6:1]), b);
  endfunction

  task automatic write_surface(int index, bit compress, logic [1:0] format, logic [39:0] base,
                               int pitch, int height, logic [31:0] clear, logic [39:0] meta_base);
    logic [`THB_SURF_W-1:0] d;
    d = '0;
    d[`THB_SURF_ENABLE] = 1'b1;
    d[`THB_SURF_COMPRESS] = compress;
    d[`THB_SURF_FMT_MSB:`THB_SURF_FMT_LSB] = format;
    d[`THB_SURF_BASE_MSB:`THB_SURF_BASE_LSB] = base[39:16];
    d[`THB_SURF_PITCH_MSB:`THB_SURF_PITCH_LSB] = 12'(pitch);
    d[`THB_SURF_HEIGHT_MSB:`THB_SURF_HEIGHT_LSB] = 12'(height);
    d[`THB_SURF_META_MSB:`THB_SURF_META_LSB] = meta_base[39:8];
    d[`THB_SURF_CLEAR_MSB:`THB_SURF_CLEAR_LSB] = clear;
    @(posedge clk);
    s_surf_wr_valid <= 1'b1;
    s_surf_wr_index <= 4'(index);
    s_surf_wr_data  <= d;
    @(posedge clk);
    s_surf_wr_valid <= 1'b0;
    surfaces[index] = '{1'b1, compress, format, base, pitch, height, clear, meta_base};
  endtask

  // Flush of the metadata cache, so memory holds every code
  task automatic flush_codes();
    s_maint_valid <= 1'b1;
    s_maint_op <= `THB_MAINT_FLUSH_ALL;
    @(negedge clk);
    while (!s_maint_ready) @(negedge clk);
    @(posedge clk);
    s_maint_valid <= 1'b0;
    while (!m_maint_done) @(negedge clk);
  endtask

  // ===========================================================================
  // Address helpers
  // ===========================================================================

  function automatic logic [1:0] fold2(logic [39:0] a);
    logic [1:0] f;
    f = 2'b00;
    for (int pair = 10; pair < 40; pair += 2) f ^= a[pair+:2];
    return f;
  endfunction

  function automatic logic [39:0] make_addr(logic [20:0] tag_hi, logic [8:0] set, logic a7,
                                            logic [6:0] offset);
    logic [39:0] a;
    a = {tag_hi, set, 2'b00, a7, offset};
    a[9:8] = 2'(SLICE_ID) ^ fold2(a);
    return a;
  endfunction

  // Memory type of a 256-byte block, fixed for the whole run
  function automatic logic [1:0] mtype_of(logic [39:0] a);
    logic [31:0] h;
    h = a[39:8] * 32'h2545_F491;
    if (h[31:27] < 5'd19) return `THB_MTYPE_AGENT;
    if (h[31:27] < 5'd26) return `THB_MTYPE_SYSTEM;
    return `THB_MTYPE_UNCACHED;
  endfunction

  function automatic logic [7:0] image_read(logic [39:0] a);
    return image.exists(a) ? image[a] : u_mem.pattern_byte(a);
  endfunction

  function automatic int beats_of(logic [2:0] op, logic [1:0] size);
    if (op == `THB_XOP_ATOMIC) return 1;
    if (op == `THB_XOP_WRITE) return (size == `THB_SIZE_256) ? 4 : (size == `THB_SIZE_128) ? 2 : 1;
    return 0;
  endfunction

  function automatic int rsp_beats_of(logic [1:0] size);
    return (size == `THB_SIZE_256) ? 4 : (size == `THB_SIZE_128) ? 2 : 1;
  endfunction

  // First byte of write beat b
  function automatic logic [39:0] beat_base(logic [39:0] a, int b);
    return {a[39:6], 6'd0} + 40'(64 * b);
  endfunction

  function automatic int key_of(logic [2:0] cluster, logic unit, logic [6:0] index);
    return int'(cluster) * 256 + int'(unit) * 128 + int'(index);
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  task automatic model_accept(item_t it);
    expect_t e;
    req_t r;
    int first_chunk;
    int chunks;
    logic [39:0] a;
    int lo;
    int hi;
    r = it.req;
    if (trace_line != 0 && (r.addr[39:8] == trace_line[39:8])) begin
      $display("%0t trace seq %0d cluster %0d op %0d mtype %0d sys %0d size %0d addr %h mask %h",
               $time, accept_seq, r.cluster, r.op, r.mtype, r.sysscope, r.size, r.addr, it.mask);
    end
    e = '0;
    e.size = r.size;
    e.addr = r.addr;
    e.op = r.op;
    e.seq = accept_seq;
    accept_seq++;
    // Only agent-coherent accesses reach a surface; the others fail and change nothing
    if (surface_of(
            r.addr
        ) >= 0 && r.mtype != `THB_MTYPE_AGENT &&
            (r.op == `THB_XOP_READ || r.op == `THB_XOP_WRITE || r.op == `THB_XOP_ATOMIC)) begin
      e.want_err = 1'b1;
      e.is_read = (r.op != `THB_XOP_WRITE);
      e.is_atomic = (r.op == `THB_XOP_ATOMIC);
      e.beats_left = 3'(rsp_beats_of(r.size));
      for (int c = 0; c < rsp_beats_of(r.size); c++) e.chunks_left[int'(r.addr[7:6])+c] = 1'b1;
      expect_table[key_of(r.cluster, r.unit, r.index)] = e;
      managed_errors++;
      return;
    end
    if (surface_of(r.addr) >= 0) managed_accesses++;
    if (r.op == `THB_XOP_READ && error_blocks.exists({r.addr[39:8], 8'd0})) begin
      e.want_err = 1'b1;
    end
    // A write or atomic to a line entry of the quarantine fails and changes
    // nothing
    if ((r.op == `THB_XOP_WRITE || r.op == `THB_XOP_ATOMIC) && (it.mask != '0) &&
        quar_write_lines.exists(r.addr[39:7])) begin
      e.want_err = 1'b1;
      e.is_read = (r.op == `THB_XOP_ATOMIC);
      e.is_atomic = (r.op == `THB_XOP_ATOMIC);
      e.beats_left = 3'(rsp_beats_of(r.size));
      for (int c = 0; c < rsp_beats_of(r.size); c++) e.chunks_left[int'(r.addr[7:6])+c] = 1'b1;
      expect_table[key_of(r.cluster, r.unit, r.index)] = e;
      return;
    end
    if (r.op == `THB_XOP_READ && quar_lines.exists(r.addr[39:7])) begin
      e.want_err = 1'b1;
    end
    // A barrier that counts a failed memory write ends with an error
    if (r.op == `THB_XOP_SYS_BARRIER) e.want_err = barrier_write_failed;
    case (r.op)
      `THB_XOP_READ: begin
        e.is_read = 1'b1;
        chunks = rsp_beats_of(r.size);
        first_chunk = int'(r.addr[7:6]);
        e.beats_left = 3'(chunks);
        for (int c = 0; c < chunks; c++) begin
          e.chunks_left[first_chunk+c] = 1'b1;
          // Only the beats of poisoned chunks fail
          if (error_chunks.exists({r.addr[39:8], 2'(first_chunk + c)})) begin
            e.err_chunks[first_chunk+c] = 1'b1;
          end
          lo = 0;
          hi = 63;
          if (r.size == `THB_SIZE_32) begin
            lo = r.addr[5] ? 32 : 0;
            hi = lo + 31;
          end
          for (int byte_index = 0; byte_index < 64; byte_index++) begin
            a = {r.addr[39:8], 8'd0} + 40'((first_chunk + c) * 64 + byte_index);
            e.data[(first_chunk+c)*512+byte_index*8+:8] =
                (byte_index >= lo && byte_index <= hi) ? image_read(a) : 8'h00;
          end
        end
      end
      `THB_XOP_WRITE: begin
        for (int b = 0; b < int'(it.beats); b++) begin
          for (int byte_index = 0; byte_index < 64; byte_index++) begin
            if (it.mask[b*64+byte_index]) begin
              a = beat_base(r.addr, b) + 40'(byte_index);
              image[a] = it.data[b*512+byte_index*8+:8];
              if (r.mtype != `THB_MTYPE_AGENT) begin
                wt_history[a].push_back('{e.seq, it.data[b*512+byte_index*8+:8]});
              end
            end
          end
        end
      end
      `THB_XOP_ATOMIC: begin
        e.is_read = 1'b1;
        e.is_atomic = 1'b1;
        e.beats_left = 3'd1;
        e.chunks_left[r.addr[7:6]] = 1'b1;
        model_atomic(it, e);
      end
      default: ;
    endcase
    expect_table[key_of(r.cluster, r.unit, r.index)] = e;
  endtask

  // Old value and update of an atomic, from the opcode table of the reference
  // package. An atomic on a line the case poisoned fails.
  task automatic model_atomic(item_t it, inout expect_t e);
    req_t r;
    int bytes;
    int chunk;
    logic [39:0] a;
    logic [63:0] old_value;
    logic [63:0] operand;
    thb_amo_ref_pkg::amo_result_t res;
    r = it.req;
    bytes = r.amo_size ? 8 : 4;
    chunk = int'(r.addr[7:6]);
    old_value = '0;
    operand = '0;
    for (int i = 0; i < bytes; i++) begin
      a = r.addr + 40'(i);
      old_value[i*8+:8] = image_read(a);
      operand[i*8+:8] = it.data[(int'(r.addr[5:0])+i)*8+:8];
    end
    res = thb_amo_ref_pkg::amo_apply(r.amo_op, bytes, old_value, operand, r.amo_cmp);
    if (amo_error_lines.exists({r.addr[39:7], 7'd0})) res.err = 1'b1;
    if (res.err) begin
      e.want_err = 1'b1;
      amo_errors++;
      return;
    end
    for (int i = 0; i < bytes; i++) begin
      a = r.addr + 40'(i);
      e.data[chunk*512+(int'(r.addr[5:0])+i)*8+:8] = res.old_value[i*8+:8];
      if (res.write) begin
        image[a] = res.new_value[i*8+:8];
        if (r.mtype != `THB_MTYPE_AGENT) begin
          wt_history[a].push_back('{e.seq, res.new_value[i*8+:8]});
        end
      end
    end
    if (r.mtype == `THB_MTYPE_AGENT) amo_l2_done++;
    else amo_mem_done++;
  endtask

  // A write to memory accepted before the barrier is in memory, or a later one
  task automatic check_barrier(longint bar_seq);
    logic [7:0] now_value;
    bit ok;
    bit have_old;
    logic [7:0] old_value;
    foreach (wt_history[a]) begin
      have_old = 1'b0;
      ok = 1'b0;
      foreach (wt_history[a][i]) begin
        if (wt_history[a][i].seq < bar_seq) begin
          have_old  = 1'b1;
          old_value = wt_history[a][i].value;
        end
      end
      if (!have_old) continue;
      now_value = u_mem.backdoor_read(a);
      if (now_value == old_value) ok = 1'b1;
      foreach (wt_history[a][i]) begin
        if ((wt_history[a][i].seq > bar_seq) && (wt_history[a][i].value == now_value)) ok = 1'b1;
      end
      if (!ok) begin
        $fatal(1, "MISMATCH barrier: memory %h holds %h, expected %h or later", a, now_value,
               old_value);
      end
    end
  endtask

  // After a reset the memory image is the truth, and the surface table is empty
  task automatic model_reset();
    for (int i = 0; i < 16; i++) surfaces[i].enable = 1'b0;
    image.delete();
    wt_history.delete();
    host_written.delete();
    expect_table.delete();
    for (int c = 0; c < CLUSTERS; c++) begin
      send_q[c].delete();
      rsp_credit_q[c].delete();
      ack_credit_q[c].delete();
      rsp_held[c] = 0;
      ack_held[c] = 0;
      open_key[c] = -1;
      for (int u = 0; u < 2; u++) for (int i = 0; i < 128; i++) index_busy[c][u][i] = 1'b0;
    end
    reads_open = 0;
    wd_q.delete();
    foreach (u_mem.memory[a]) image[a] = u_mem.memory[a];
  endtask

  // ===========================================================================
  // Crossbar side: requests and write data
  // ===========================================================================

  logic  [CLUSTERS-1:0] head_valid;
  item_t                head_item      [CLUSTERS];
  int                   rr_next;
  logic                 select_valid;
  int                   select_cluster;
  item_t                wd_head;
  logic                 wd_valid_reg;

  function automatic logic [`THB_XREQ_W-1:0] pack_req(req_t r);
    logic [`THB_XREQ_W-1:0] p;
    p = '0;
    p[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] = r.op;
    p[`THB_XREQ_MTYPE_MSB:`THB_XREQ_MTYPE_LSB] = r.mtype;
    p[`THB_XREQ_SYSSCOPE] = r.sysscope;
    p[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB] = r.size;
    p[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB] = r.addr;
    p[`THB_XREQ_UNIT] = r.unit;
    p[`THB_XREQ_INDEX_MSB:`THB_XREQ_INDEX_LSB] = r.index;
    p[`THB_XREQ_AMO_OP_MSB:`THB_XREQ_AMO_OP_LSB] = r.amo_op;
    p[`THB_XREQ_AMO_SIZE] = r.amo_size;
    p[`THB_XREQ_AMO_CMP_MSB:`THB_XREQ_AMO_CMP_LSB] = r.amo_cmp;
    return p;
  endfunction

  // The crossbar offers a cluster's head only while the slice admits it
  always_comb begin
    select_valid   = 1'b0;
    select_cluster = 0;
    for (int k = 0; k < CLUSTERS; k++) begin
      int c;
      c = (rr_next + k) % CLUSTERS;
      if (!select_valid && head_valid[c] && m_req_admit[c]) begin
        select_valid   = 1'b1;
        select_cluster = c;
      end
    end
  end

  assign s_req_valid   = rst_n && select_valid;
  assign s_req_data    = pack_req(head_item[select_cluster].req);
  assign s_req_cluster = 3'(select_cluster);
  assign s_wd_valid    = wd_valid_reg;
  assign s_wd_data     = {(wd_head.beats == 3'd1), 8'd0, wd_head.mask[63:0], wd_head.data[511:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_next      <= 0;
      wd_valid_reg <= 1'b0;
      head_valid   <= '0;
    end else begin
      if (s_req_valid && s_req_ready) begin
        item_t it;
        it = send_q[select_cluster].pop_front();
        if (!init_done) $fatal(1, "MISMATCH request accepted before init_done");
        model_accept(it);
        accepted++;
        if (it.req.op == `THB_XOP_READ) reads_open++;
        last_progress = cycle;
        for (int b = 0; b < int'(it.beats); b++) begin
          item_t beat;
          beat = '0;
          beat.data[511:0] = it.data[b*512+:512];
          beat.mask[63:0] = it.mask[b*64+:64];
          beat.beats = 3'((b == int'(it.beats) - 1) ? 1 : 2);
          wd_q.push_back(beat);
        end
        rr_next <= (select_cluster + 1) % CLUSTERS;
      end
      if (s_wd_valid && s_wd_ready) begin
        void'(wd_q.pop_front());
      end
      wd_valid_reg <= (wd_q.size() > 0) && ($urandom_range(99) >= wd_gap_pct);
      if (wd_q.size() > 0) wd_head <= wd_q[0];
      for (int c = 0; c < CLUSTERS; c++) begin
        head_valid[c] <= (send_q[c].size() > 0);
        if (send_q[c].size() > 0) head_item[c] <= send_q[c][0];
      end
    end
  end

  // ===========================================================================
  // Crossbar side: responses, acknowledgements and credits
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      s_rsp_credit <= '0;
      s_ack_credit <= '0;
    end else begin
      if (m_rsp_valid) check_response();
      if (m_ack_valid) check_ack();
      for (int c = 0; c < CLUSTERS; c++) begin
        s_rsp_credit[c] <= 1'b0;
        s_ack_credit[c] <= 1'b0;
        if ((rsp_credit_q[c].size() > 0) && (rsp_credit_q[c][0] <= cycle) && !credit_hold[c]) begin
          void'(rsp_credit_q[c].pop_front());
          s_rsp_credit[c] <= 1'b1;
          rsp_held[c]--;
        end
        if ((ack_credit_q[c].size() > 0) && (ack_credit_q[c][0] <= cycle)) begin
          void'(ack_credit_q[c].pop_front());
          s_ack_credit[c] <= 1'b1;
          ack_held[c]--;
        end
      end
    end
  end

  task automatic check_response();
    int c;
    int key;
    int chunk;
    logic err;
    logic last;
    logic [511:0] data;
    expect_t e;
    c = int'(m_rsp_cluster);
    key = key_of(
        m_rsp_cluster,
        m_rsp_data[`THB_XRSP_UNIT],
        m_rsp_data[`THB_XRSP_INDEX_MSB:`THB_XRSP_INDEX_LSB]
    );
    chunk = int'(m_rsp_data[`THB_XRSP_BEAT_MSB:`THB_XRSP_BEAT_LSB]);
    err = m_rsp_data[`THB_XRSP_ERR];
    last = m_rsp_data[`THB_XRSP_LAST];
    data = m_rsp_data[`THB_XRSP_DATA_MSB:`THB_XRSP_DATA_LSB];
    last_progress = cycle;
    rsp_beats++;
    if (first_rsp_cycle == 0) first_rsp_cycle = cycle;
    last_rsp_cycle = cycle;
    rsp_held[c]++;
    if (rsp_held[c] > RSP_DEPTH) $fatal(1, "MISMATCH cluster %0d response credit overrun", c);
    rsp_credit_q[c].push_back(cycle + longint'($urandom_range(credit_delay_max)));
    if (!expect_table.exists(key) || !expect_table[key].is_read) begin
      $fatal(1, "MISMATCH unexpected response beat cluster %0d key %0d chunk %0d", c, key, chunk);
    end
    // Responses to one cluster never interleave
    if ((open_key[c] >= 0) && (open_key[c] != key)) begin
      $fatal(1, "MISMATCH cluster %0d response key %0d interleaved with key %0d", c, key,
             open_key[c]);
    end
    open_key[c] = last ? -1 : key;
    e = expect_table[key];
    if (!e.chunks_left[chunk]) begin
      $fatal(1, "MISMATCH response chunk %0d of %h sent twice or not asked", chunk, e.addr);
    end
    if (e.want_err || e.err_chunks[chunk]) begin
      if (!err) $fatal(1, "MISMATCH read of %h chunk %0d answered without error", e.addr, chunk);
    end else begin
      if (err) begin
        $fatal(1, "MISMATCH %s of %h chunk %0d answered with error",
               e.is_atomic ? "atomic" : "read", e.addr, chunk);
      end
      if (data !== e.data[chunk*512+:512] && !host_window_ok(e, chunk, data)) begin
        $display("case: %s size %0d addr %h chunk %0d seq %0d", e.is_atomic ? "atomic" : "read",
                 e.size, e.addr, chunk, e.seq);
        for (int w = 7; w >= 0; w--) begin
          $display("  word %0d got %h expected %h", w, data[w*64+:64], e.data[chunk*512+w*64+:64]);
        end
        $fatal(1, "MISMATCH read data");
      end
    end
    if (last != (e.beats_left == 3'd1)) begin
      $fatal(1, "MISMATCH last flag on chunk %0d of %h", chunk, e.addr);
    end
    e.chunks_left[chunk] = 1'b0;
    e.beats_left--;
    if (e.beats_left == 0) begin
      if (e.is_read && !e.is_atomic) begin
        reads_open--;
        reads_done[c]++;
        done_seq[c].push_back(e.seq);
        done_addr[c].push_back(e.addr);
      end
      expect_table.delete(key);
      index_busy[c][m_rsp_data[`THB_XRSP_UNIT]][m_rsp_data[`THB_XRSP_INDEX_MSB:`THB_XRSP_INDEX_LSB]] = 0;
    end else begin
      expect_table[key] = e;
    end
  endtask

  // A byte the host wrote after the read was accepted may hold either value
  function automatic bit host_window_ok(expect_t e, int chunk, logic [511:0] data);
    logic [39:0] a;
    for (int b = 0; b < 64; b++) begin
      a = {e.addr[39:8], 8'd0} + 40'(chunk * 64 + b);
      if (data[b*8+:8] !== e.data[chunk*512+b*8+:8]) begin
        if (!host_written.exists(a) || data[b*8+:8] !== image_read(a)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check_ack();
    int c;
    int key;
    expect_t e;
    c = int'(m_ack_cluster);
    key = key_of(
        m_ack_cluster,
        m_ack_data[`THB_XACK_UNIT],
        m_ack_data[`THB_XACK_INDEX_MSB:`THB_XACK_INDEX_LSB]
    );
    last_progress = cycle;
    ack_held[c]++;
    if (ack_held[c] > ACK_DEPTH)
      $fatal(1, "MISMATCH cluster %0d acknowledgement credit overrun", c);
    ack_credit_q[c].push_back(cycle + longint'($urandom_range(credit_delay_max)));
    if (!expect_table.exists(key) || expect_table[key].is_read) begin
      $fatal(1, "MISMATCH unexpected acknowledgement cluster %0d key %0d", c, key);
    end
    e = expect_table[key];
    if (m_ack_data[`THB_XACK_ERR] != e.want_err) begin
      $fatal(1, "MISMATCH acknowledgement error %0d for %h, expected %0d",
             m_ack_data[`THB_XACK_ERR], e.addr, e.want_err);
    end
    if (e.op == `THB_XOP_SYS_BARRIER) begin
      check_barrier(e.seq);
      barrier_ack_cycle = cycle;
    end
    expect_table.delete(key);
    index_busy[c][m_ack_data[`THB_XACK_UNIT]][m_ack_data[`THB_XACK_INDEX_MSB:`THB_XACK_INDEX_LSB]] = 0;
  endtask

  // ===========================================================================
  // Initialization and watchdog checks
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && !init_done) begin
      if (m_req_admit != '0) $fatal(1, "MISMATCH admit before init_done");
      if (s_wd_ready) $fatal(1, "MISMATCH write data taken before init_done");
    end
    if (rst_n && (expect_table.size() > 0 || head_valid != '0) &&
        (cycle - last_progress > STALL_LIMIT)) begin
      foreach (expect_table[k]) begin
        $display("outstanding key %0d op %0d addr %h seq %0d", k, expect_table[k].op,
                 expect_table[k].addr, expect_table[k].seq);
      end
      dump_state();
      $fatal(1, "WATCHDOG: no progress for %0d cycles", STALL_LIMIT);
    end
  end

  // Decide-stage trace of one block, for the log
  always @(posedge clk) begin
    if (rst_n && trace_line != 0 && u_dut.u_tag.d_valid_reg &&
        (u_dut.u_tag.d_desc_reg[47:16] == trace_line[39:8] ||
         u_dut.u_tag.d_set == trace_line[18:10])) begin
      $display(
          "%0t D kind %0d kill %0d entry %0d trk %0d set %0d addr %h decision %0d hit %0d way %0d victim %0d touched %b full %b mac %0d",
          $time, u_dut.u_tag.d_op_reg[2:0], u_dut.u_tag.kill, u_dut.u_tag.d_op_reg[11:5],
          u_dut.u_tag.d_op_reg[18:12], u_dut.u_tag.d_set, u_dut.u_tag.d_desc_reg[47:8],
          u_dut.u_tag.u_decide.decision, u_dut.u_tag.u_decide.hit, u_dut.u_tag.u_decide.hit_way,
          u_dut.u_tag.u_decide.victim, u_dut.u_tag.d_touched_reg, u_dut.u_tag.d_full_reg,
          u_dut.u_tag.m_mac_valid);
    end
  end

  // Slice state at a hang, for the log
  task automatic dump_state();
    for (int t = 0; t < `THB_L2_TRACKERS; t++) begin
      if (u_dut.u_trk.state_reg[t] != 0) begin
        $display("tracker %0d state %0d line %h na %0d lne %0d pne %0d infl %0d wwait %0d wbb %0d",
                 t, u_dut.u_trk.state_reg[t], u_dut.u_trk.line_reg[t], u_dut.u_trk.na_reg[t],
                 u_dut.u_trk.lne_reg[t], u_dut.u_trk.pne_reg[t], u_dut.u_trk.infl_reg[t],
                 u_dut.u_trk.wwait_reg[t], u_dut.u_trk.wbb_reg[t]);
      end
    end
    for (int e = 0; e < 64; e++) begin
      if (u_dut.u_trk.u_pool.busy_reg[e]) begin
        $display("entry %0d op %0d addr %h part %0d own_done %0d left %0d part_left %0d ready %0d",
                 e, u_dut.u_trk.u_pool.desc_reg[e][2:0], u_dut.u_trk.u_pool.desc_reg[e][47:8],
                 u_dut.u_trk.u_pool.desc_reg[e][59], u_dut.u_trk.u_pool.own_done_reg[e],
                 u_dut.u_trk.u_pool.left_reg[e], u_dut.u_trk.u_pool.part_left_reg[e],
                 u_dut.u_trk.u_pool.ready_reg[e]);
      end
    end
    $display("wait entries free %0d, input valid %0d, kill buffer %0d", u_dut.wait_free_count,
             u_dut.in_valid, u_dut.u_tag.kb_count_reg);
    for (int e = 0; e < 128; e++) begin
      if (u_dut.u_mif.u_wbb.state_reg[e] != 0) begin
        $display("wbb entry %0d state %0d barrier %0d", e, u_dut.u_mif.u_wbb.state_reg[e],
                 u_dut.u_mif.u_wbb.bar_pending_reg[e]);
      end
    end
    $display("barrier busy %0d, code queue %0d, meta hold %0d", u_dut.u_mif.u_wbb.bar_busy_reg,
             u_dut.code_count, u_dut.meta_hold_reg);
  endtask

  // ===========================================================================
  // Stimulus tasks
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int free_index(int c, int unit);
    int start;
    start = $urandom_range(127);
    for (int k = 0; k < 128; k++) begin
      if (!index_busy[c][unit][(start+k)%128]) return (start + k) % 128;
    end
    return -1;
  endfunction

  // Unit of the requests queued by issue, random when negative
  int issue_unit = -1;

  // Queue one request; waits while the cluster has no free index
  task automatic issue(int c, logic [2:0] op, logic [1:0] mtype, logic sysscope, logic [1:0] size,
                       logic [39:0] addr, logic [2047:0] data, logic [255:0] mask,
                       logic [3:0] amo_op = 4'd0, logic amo_size = 1'b1,
                       logic [63:0] amo_cmp = 64'd0);
    item_t it;
    int unit;
    int index;
    unit = $urandom_range(1);
    if (issue_unit >= 0) unit = issue_unit;
    index = free_index(c, unit);
    while ((index < 0) || (send_q[c].size() >= send_limit)) begin
      @(posedge clk);
      index = free_index(c, unit);
    end
    index_busy[c][unit][index] = 1'b1;
    it = '0;
    it.req.op = op;
    it.req.mtype = mtype;
    it.req.sysscope = sysscope;
    it.req.size = size;
    it.req.addr = addr;
    it.req.unit = 1'(unit);
    it.req.index = 7'(index);
    it.req.cluster = 3'(c);
    it.req.amo_op = amo_op;
    it.req.amo_size = amo_size;
    it.req.amo_cmp = amo_cmp;
    it.data = data;
    it.mask = mask;
    it.beats = 3'(beats_of(op, size));
    send_q[c].push_back(it);
  endtask

  function automatic logic [2047:0] random_data();
    logic [2047:0] d;
    for (int w = 0; w < 64; w++) d[w*32+:32] = $urandom();
    return d;
  endfunction

  // Byte mask of a write, sector by sector full, partial or empty
  function automatic logic [255:0] random_mask(logic [1:0] size, logic [39:0] addr, int full_pct);
    logic [255:0] m;
    int sectors;
    int first;
    m = '0;
    sectors = (size == `THB_SIZE_256) ? 8 : (size == `THB_SIZE_128) ? 4 :
        (size == `THB_SIZE_64) ? 2 : 1;
    first = (size == `THB_SIZE_32) ? int'(addr[5]) : 0;
    for (int s = 0; s < sectors; s++) begin
      int r;
      r = $urandom_range(99);
      if (r < full_pct) m[(first+s)*32+:32] = '1;
      else if (r < 97) m[(first+s)*32+:32] = {$urandom(), $urandom()} & {$urandom(), $urandom()};
    end
    return m;
  endfunction

  task automatic write_full(int c, logic [1:0] mtype, logic [1:0] size, logic [39:0] addr);
    issue(c, `THB_XOP_WRITE, mtype, 1'b0, size, addr, random_data(), random_mask(size, addr, 100));
  endtask

  task automatic write_partial(int c, logic [1:0] mtype, logic [1:0] size, logic [39:0] addr);
    issue(c, `THB_XOP_WRITE, mtype, 1'b0, size, addr, random_data(), random_mask(size, addr, 0));
  endtask

  task automatic read(int c, logic [1:0] mtype, logic sysscope, logic [1:0] size,
                      logic [39:0] addr);
    issue(c, `THB_XOP_READ, mtype, sysscope, size, addr, '0, '0);
  endtask

  // Operand at its lanes, random bytes and a random mask elsewhere
  task automatic atomic(int c, logic [1:0] mtype, logic sysscope, logic [39:0] addr,
                        logic [3:0] op, logic size, logic [63:0] operand, logic [63:0] cmp);
    logic [2047:0] d;
    logic [ 255:0] m;
    d = random_data();
    m = {192'd0, $urandom(), $urandom()};
    for (int i = 0; i < (size ? 8 : 4); i++) d[(int'(addr[5:0])+i)*8+:8] = operand[i*8+:8];
    issue(c, `THB_XOP_ATOMIC, mtype, sysscope, `THB_SIZE_64, addr, d, m, op, size, cmp);
  endtask

  function automatic logic [63:0] image_word(logic [39:0] addr, logic size);
    logic [63:0] w;
    w = '0;
    for (int i = 0; i < (size ? 8 : 4); i++) w[i*8+:8] = image_read(addr + 40'(i));
    return w;
  endfunction

  task automatic random_atomic(int c, logic [1:0] mtype, logic [39:0] line_addr);
    logic [39:0] a;
    logic size;
    logic [3:0] op;
    logic [63:0] cmp;
    size = 1'($urandom());
    a = {line_addr[39:7], 7'($urandom())};
    a[2:0] = 3'd0;
    if (!size) a[2] = 1'($urandom());
    op = ($urandom_range(99) < 4) ? 4'(10 + $urandom_range(5)) : 4'($urandom_range(9));
    // The memory model takes no WRAP burst, which an AtomicCompare in the
    // upper half of its pair needs
    if ((mtype != `THB_MTYPE_AGENT) && (op == `THB_AMO_CAS)) begin
      if (size) a[3] = 1'b0;
      else a[2] = 1'b0;
    end
    cmp = ($urandom_range(1) == 1) ? image_word(a, size) : {$urandom(), $urandom()};
    atomic(c, mtype, (mtype == `THB_MTYPE_SYSTEM) && ($urandom_range(1) == 1), a, op, size,
           {$urandom(), $urandom()}, cmp);
  endtask

  task automatic fence(int c, logic [2:0] op);
    issue(c, op, `THB_MTYPE_AGENT, 1'b1, `THB_SIZE_64, 40'd0, '0, '0);
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      quiet++;
      if (expect_table.size() > 0 || wd_q.size() > 0) quiet = 0;
      for (int c = 0; c < CLUSTERS; c++) if (send_q[c].size() > 0) quiet = 0;
    end
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    model_reset();
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    int n;
    n = 0;
    while (!init_done) begin
      @(posedge clk);
      n++;
      if (n > INIT_LIMIT) $fatal(1, "MISMATCH init_done later than %0d cycles", INIT_LIMIT);
    end
    $display("init_done %0d cycles after reset", n);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  logic [8:0] set_a;
  logic [8:0] set_b;

  // Tag accesses of one set, counted at the RAM ports
  int tag_reads;
  int tag_writes;
  logic [8:0] count_set;
  always @(posedge clk) begin
    if (rst_n && u_dut.u_tag.ram_read_fire && (u_dut.u_tag.ram_read_set == count_set)) tag_reads++;
    if (rst_n && u_dut.u_tag.ram_write_fire && (u_dut.u_tag.ram_write_set == count_set))
      tag_writes++;
  end

  // Tag operations (grants) of one set, with the cycle of each
  int set_grants;
  longint set_grant_cycles[$];
  logic [2:0] set_grant_kinds[$];
  always @(posedge clk) begin
    if (rst_n && u_dut.u_tag.a_grant && (u_dut.u_tag.ram_read_set == count_set)) begin
      set_grants++;
      set_grant_cycles.push_back(cycle);
      set_grant_kinds.push_back(u_dut.u_tag.a_op[2:0]);
    end
  end

  // Kinds and cycles of the counted grants, for the log
  function automatic string grant_list();
    string text;
    string kind_name;
    text = "";
    foreach (set_grant_kinds[n]) begin
      case (set_grant_kinds[n])
        3'd0: kind_name = "NEW";
        3'd1: kind_name = "PARK";
        3'd2: kind_name = "FILL";
        3'd3: kind_name = "LINE";
        3'd4: kind_name = "SWEEP";
        3'd5: kind_name = "MAINT";
        default: kind_name = "?";
      endcase
      text = {text, $sformatf(" %s@%0d", kind_name, set_grant_cycles[n] - set_grant_cycles[0])};
    end
    return text;
  endfunction

  task automatic case_basic();
    /*verilator no_inline_task*/
    logic [39:0] a;
    $display("case: hits and misses");
    a = make_addr(21'h1234, set_a, 1'b0, 7'd0);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    write_full(2, `THB_MTYPE_AGENT, `THB_SIZE_64, a + 64);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 64);
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, a + 32);
    wait_idle();
  endtask

  task automatic case_tag_accesses();
    /*verilator no_inline_task*/
    logic [39:0] a;
    int read_miss;
    int write_miss;
    $display("case: tag accesses per line (finding 11)");
    a = make_addr(21'h0777, set_b, 1'b1, 7'd0);
    count_set = set_b;
    tag_reads = 0;
    tag_writes = 0;
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    wait_idle();
    read_miss = tag_reads + tag_writes;
    a = make_addr(21'h0778, set_b, 1'b1, 7'd0);
    tag_reads = 0;
    tag_writes = 0;
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    wait_idle();
    write_miss = tag_reads + tag_writes;
    $display("tag accesses: line read miss %0d, whole-line write miss %0d (limit 3)", read_miss,
             write_miss);
    if (read_miss > 3 || write_miss > 3) $fatal(1, "MISMATCH more than three tag accesses");
    count_set = 9'h1ff;
  endtask

  task automatic case_sectors();
    /*verilator no_inline_task*/
    logic [39:0] a;
    $display("case: sector fills and write-allocate");
    a = make_addr(21'h0abc, set_a, 1'b1, 7'd32);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_32, a);
    wait_idle();
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a - 32);
    wait_idle();
    a = make_addr(21'h0abd, set_a, 1'b0, 7'd64);
    write_partial(2, `THB_MTYPE_AGENT, `THB_SIZE_32, a);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a - 64);
    wait_idle();
  endtask

  task automatic case_merge();
    /*verilator no_inline_task*/
    logic [39:0] a;
    $display("case: merges on a pending line");
    a = make_addr(21'h0bcd, set_b, 1'b0, 7'd0);
    u_mem.hold_channel("r", 1'b1);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    write_partial(1, `THB_MTYPE_AGENT, `THB_SIZE_64, a);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    write_full(3, `THB_MTYPE_AGENT, `THB_SIZE_32, a + 96);
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 64);
    issue(5, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, {a[39:8], 8'd0}, random_data(),
          random_mask(`THB_SIZE_256, a, 50));
    read(6, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, {a[39:8], 8'd0});
    wait_cycles(300);
    u_mem.hold_channel("r", 1'b0);
    wait_idle();
  endtask

  task automatic case_memory_types();
    /*verilator no_inline_task*/
    logic [39:0] a;
    $display("case: writes and reads at every memory type");
    a = make_addr(21'h0c01, set_a, 1'b0, 7'd0);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_128, a);
    wait_idle();
    write_partial(1, `THB_MTYPE_SYSTEM, `THB_SIZE_64, a);
    read(2, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, a);
    read(3, `THB_MTYPE_SYSTEM, 1'b1, `THB_SIZE_64, a);
    a = make_addr(21'h0c02, set_a, 1'b1, 7'd0);
    write_partial(4, `THB_MTYPE_SYSTEM, `THB_SIZE_128, a);
    read(5, `THB_MTYPE_SYSTEM, 1'b1, `THB_SIZE_32, a + 32);
    a = make_addr(21'h0c03, set_a, 1'b0, 7'd0);
    read(6, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_64, a);
    write_partial(7, `THB_MTYPE_UNCACHED, `THB_SIZE_64, a);
    read(0, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_64, a);
    write_full(1, `THB_MTYPE_UNCACHED, `THB_SIZE_256, {a[39:8], 8'd0});
    read(2, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_256, {a[39:8], 8'd0});
    atomic(3, `THB_MTYPE_UNCACHED, 1'b0, a, `THB_AMO_ADD, 1'b1, 64'd1, 64'd0);
    fence(4, `THB_XOP_SYS_BARRIER);
    wait_idle();
  endtask

  task automatic check_memory_line(logic [39:0] a);
    for (int i = 0; i < 128; i++) begin
      if (u_mem.backdoor_read(a + 40'(i)) !== image_read(a + 40'(i))) begin
        $fatal(1, "MISMATCH memory %h holds %h, expected %h", a + 40'(i),
               u_mem.backdoor_read(a + 40'(i)), image_read(a + 40'(i)));
      end
    end
  endtask

  task automatic case_atomics();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] b;
    logic [39:0] u;
    logic size;
    logic [39:0] w;
    $display("case: atomics in the L2");
    a = make_addr(21'h6001, 9'd70, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    wait_idle();
    for (int op = 0; op < 12; op++) begin
      size = 1'(op % 2);
      w = a + 40'(8 * (op % 16)) + ((!size && (op % 4 == 2)) ? 40'd4 : 40'd0);
      atomic(op % 8, `THB_MTYPE_AGENT, 1'b0, w, 4'(op), size, {$urandom(), $urandom()},
             (op == 9) ? image_word(w, size) : 64'd0);
      wait_idle();
    end
    atomic(1, `THB_MTYPE_AGENT, 1'b0, a + 40'd72, `THB_AMO_CAS, 1'b1, 64'd5, 64'd7);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    wait_idle();

    // A miss fills the line first
    b = make_addr(21'h6002, 9'd70, 1'b1, 7'd0);
    atomic(1, `THB_MTYPE_AGENT, 1'b0, b + 40'd16, `THB_AMO_ADD, 1'b1, 64'd5, 64'd0);
    atomic(2, `THB_MTYPE_AGENT, 1'b0, b + 40'd100, `THB_AMO_SMIN, 1'b0, 64'hFFFF_FFF0, 64'd0);
    wait_idle();
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, b);
    wait_idle();

    // Counters from eight clusters end exact
    for (int n = 0; n < 24; n++) begin
      atomic(n % 8, `THB_MTYPE_AGENT, 1'b0, a + 40'd8, `THB_AMO_ADD, 1'b1, 64'd1, 64'd0);
    end
    wait_idle();
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();

    // Younger stores and loads of the line wait for the result, on a hit
    // and on a pending miss
    for (int pass = 0; pass < 2; pass++) begin
      u = (pass == 0) ? a : make_addr(21'h6003, 9'd71, 1'b0, 7'd0);
      atomic(0, `THB_MTYPE_AGENT, 1'b0, u + 40'd8, `THB_AMO_ADD, 1'b1, 64'd7, 64'd0);
      write_partial(1, `THB_MTYPE_AGENT, `THB_SIZE_64, u);
      read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, u);
      atomic(3, `THB_MTYPE_AGENT, 1'b0, u + 40'd8, `THB_AMO_SWAP, 1'b1, 64'h1234, 64'd0);
      write_full(4, `THB_MTYPE_AGENT, `THB_SIZE_32, u);
      read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, u);
      wait_idle();
    end

    // A line installed poisoned by a failed fill under a waiting write
    $display("case: atomic on a poisoned line");
    u = make_addr(21'h6004, 9'd72, 1'b0, 7'd0);
    u_mem.inject_error(u, 1'b0, 12, 2'b10);
    error_blocks[{u[39:8], 8'd0}] = 1'b1;
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, u);
    wait_cycles(8);
    write_full(1, `THB_MTYPE_AGENT, `THB_SIZE_64, u);
    wait_idle();
    u_mem.clear_injections();
    amo_error_lines[u] = 1'b1;
    atomic(2, `THB_MTYPE_AGENT, 1'b0, u + 40'd8, `THB_AMO_ADD, 1'b1, 64'd1, 64'd0);
    atomic(3, `THB_MTYPE_AGENT, 1'b0, u + 40'd36, `THB_AMO_SWAP, 1'b0, 64'd1, 64'd0);
    wait_idle();

    $display("case: AXI5 atomics");
    // System scope on a cached system-coherent line drops the copy
    u = make_addr(21'h6005, 9'd73, 1'b0, 7'd0);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_128, u);
    wait_idle();
    atomic(1, `THB_MTYPE_SYSTEM, 1'b1, u + 40'd8, `THB_AMO_ADD, 1'b1, 64'd3, 64'd0);
    read(2, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, u);
    atomic(3, `THB_MTYPE_SYSTEM, 1'b0, u + 40'd20, `THB_AMO_UMAX, 1'b0, 64'hFFFF_0000, 64'd0);
    atomic(4, `THB_MTYPE_SYSTEM, 1'b1, u + 40'd80, `THB_AMO_CAS, 1'b1, 64'd9,
           image_word(u + 40'd80, 1'b1));
    read(5, `THB_MTYPE_SYSTEM, 1'b1, `THB_SIZE_128, u);
    wait_idle();

    // Uncached, with a younger store and load of the line held by the
    // atomic's write response
    u = make_addr(21'h6006, 9'd73, 1'b1, 7'd0);
    atomic(0, `THB_MTYPE_UNCACHED, 1'b0, u + 40'd4, `THB_AMO_XOR, 1'b0, 64'h5555_AAAA, 64'd0);
    wait_idle();
    u_mem.hold_channel("b", 1'b1);
    atomic(1, `THB_MTYPE_UNCACHED, 1'b0, u + 40'd8, `THB_AMO_AND, 1'b1, 64'h0F0F_0F0F_0F0F_0F0F,
           64'd0);
    write_full(2, `THB_MTYPE_UNCACHED, `THB_SIZE_64, u);
    read(3, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_64, u);
    atomic(4, `THB_MTYPE_UNCACHED, 1'b0, u + 40'd8, `THB_AMO_OR, 1'b1, 64'h1, 64'd0);
    wait_cycles(200);
    u_mem.hold_channel("b", 1'b0);
    wait_idle();
    check_memory_line(u);

    // A dirty copy is written back before the atomic goes out
    u = make_addr(21'h6007, 9'd74, 1'b1, 7'd0);
    write_partial(0, `THB_MTYPE_AGENT, `THB_SIZE_128, u);
    wait_idle();
    u_mem.hold_channel("aw", 1'b1);
    atomic(1, `THB_MTYPE_UNCACHED, 1'b0, u + 40'd24, `THB_AMO_ADD, 1'b1, 64'd9, 64'd0);
    wait_cycles(100);
    u_mem.hold_channel("aw", 1'b0);
    wait_idle();
    check_memory_line(u);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, u);
    wait_idle();

    // A system release racing an agent atomic on one system-coherent line:
    // the barrier's check needs the atomic's value in memory
    $display("case: system release racing an agent atomic");
    u = make_addr(21'h6008, 9'd75, 1'b0, 7'd0);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, u);
    wait_idle();
    u_mem.hold_channel("aw", 1'b1);
    write_full(1, `THB_MTYPE_SYSTEM, `THB_SIZE_64, u);
    wait_cycles(4);
    atomic(2, `THB_MTYPE_SYSTEM, 1'b0, u + 40'd16, `THB_AMO_ADD, 1'b1, 64'd11, 64'd0);
    wait_cycles(4);
    fence(3, `THB_XOP_SYS_BARRIER);
    wait_cycles(100);
    u_mem.hold_channel("aw", 1'b0);
    wait_idle();
    check_memory_line(u);

    // The same race on an agent-coherent line, where the atomic stays in the L2
    atomic(4, `THB_MTYPE_AGENT, 1'b0, a + 40'd8, `THB_AMO_ADD, 1'b1, 64'd1, 64'd0);
    fence(5, `THB_XOP_SYS_BARRIER);
    wait_idle();
    $display("atomics so far: %0d in the L2, %0d in memory, %0d failed", amo_l2_done,
             amo_mem_done, amo_errors);
  endtask

  task automatic case_evictions();
    /*verilator no_inline_task*/
    logic [39:0] a;
    $display("case: dirty evictions");
    for (int t = 0; t < 20; t++) begin
      a = make_addr(21'h1000 + 21'(t), set_b, t[0], 7'd0);
      if (t % 3 == 0) write_partial(t % 8, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
      else write_full(t % 8, `THB_MTYPE_AGENT, `THB_SIZE_64, a);
    end
    wait_idle();
    for (int t = 0; t < 20; t++) begin
      a = make_addr(21'h1000 + 21'(t), set_b, t[0], 7'd0);
      read((t + 3) % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    end
    wait_idle();
  endtask

  // Finding 1: a dirty victim under a nearly full WBB, read again at once
  // while the write-back cannot reach memory
  task automatic case_wbb_full();
    /*verilator no_inline_task*/
    logic [39:0] v;
    logic [39:0] a;
    int room;
    $display("case: dirty eviction under a full write-back buffer (finding 1)");
    v = make_addr(21'h1500, 9'd77, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, v);
    wait_idle();
    for (int t = 1; t < 16; t++) begin
      write_full(t % 8, `THB_MTYPE_AGENT, `THB_SIZE_128, make_addr(
                 21'h1500 + 21'(t), 9'd77, 1'b0, 7'd0));
    end
    wait_idle();
    u_mem.hold_channel("aw", 1'b1);
    room = int'(u_dut.u_mif.m_wbb_room_data);
    for (int i = 0; i < room - 6; i++) begin
      a = make_addr(21'h1600 + 21'(i), 9'(i), 1'b0, 7'd0);
      if (mtype_of(a) == `THB_MTYPE_UNCACHED)
        write_full(i % 8, `THB_MTYPE_UNCACHED, `THB_SIZE_64, a);
      else write_full(i % 8, `THB_MTYPE_SYSTEM, `THB_SIZE_64, a);
    end
    wait_cycles(200);
    write_full(3, `THB_MTYPE_AGENT, `THB_SIZE_128, make_addr(21'h1510, 9'd77, 1'b0, 7'd0));
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, v);
    read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, v);
    wait_cycles(400);
    u_mem.hold_channel("aw", 1'b0);
    wait_idle();
  endtask

  // Finding 8: seventeen misses to one set while every fill is held
  task automatic case_seventeen();
    /*verilator no_inline_task*/
    logic [39:0] a;
    $display("case: seventeen misses to one set (finding 8)");
    u_mem.hold_channel("r", 1'b1);
    for (int t = 0; t < 17; t++) begin
      a = make_addr(21'h2000 + 21'(t), set_a, 1'b1, 7'd0);
      read(t % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    end
    a = make_addr(21'h2000 + 21'd16, set_a, 1'b1, 7'd0);
    write_partial(1, `THB_MTYPE_AGENT, `THB_SIZE_64, a);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    a = make_addr(21'h2000 + 21'd3, set_a, 1'b1, 7'd0);
    write_partial(3, `THB_MTYPE_AGENT, `THB_SIZE_64, a);
    a = make_addr(21'h2100, set_a, 1'b0, 7'd0);
    write_full(4, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_cycles(400);
    u_mem.hold_channel("r", 1'b0);
    wait_idle();
  endtask

  // Finding 3: two system acquires with a system-coherent fill in flight
  task automatic case_two_acquires();
    /*verilator no_inline_task*/
    logic [39:0] a;
    longint done;
    $display("case: two system acquires with a held system-coherent fill (finding 3)");
    a = make_addr(21'h3000, set_b, 1'b0, 7'd0);
    u_mem.inject_stall(a, 1'b0, 1, 600);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, a);
    wait_cycles(50);
    fence(1, `THB_XOP_SYS_ACQUIRE);
    wait_cycles(30);
    fence(2, `THB_XOP_SYS_ACQUIRE);
    wait_cycles(30);
    read(3, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, a);
    done = u_mem.reads_done;
    while (u_mem.reads_done == done) @(posedge clk);
    for (int i = 0; i < 64; i++) begin
      logic [7:0] value;
      value = 8'($urandom());
      u_mem.backdoor_write(a + 40'(i), value);
      image[a+40'(i)] = value;
      host_written[a+40'(i)] = 1'b1;
    end
    while (expect_table.size() > 0) @(posedge clk);
    read(4, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, a);
    wait_idle();
  endtask

  // Single-bit tag error: the operation is killed, the entry corrected and
  // replayed, and one corrected event is reported
  int tag_events;
  always @(posedge clk) begin
    if (rst_n && m_evt_valid && m_evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == `THB_EVT_L2_TAG &&
        m_evt_data[`THB_EVT_SEV] == `THB_EVT_SEV_CORRECTED) begin
      tag_events++;
    end
  end

  task automatic case_tag_ecc();
    /*verilator no_inline_task*/
    logic [39:0] a;
    int events_before;
    $display("case: single-bit tag error, correction and replay");
    // Set 240 sits in bank 0, row 60, and a fresh set fills way 0 first
    a = make_addr(21'h6000, 9'd240, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    wait_idle();
    events_before = tag_events;
    u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[60][5] =
        !u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[60][5];
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 64);
    wait_idle();
    if (tag_events != events_before + 1) begin
      $fatal(1, "MISMATCH %0d corrected tag events, expected 1", tag_events - events_before);
    end
  endtask

  // ===========================================================================
  // Quarantine
  // ===========================================================================

  int quar_hit_events;
  int axi_write_ue_events;
  int tag_ue_events;
  int timeout_ue_events;
  int data_ue_events;
  int poison_ue_events;
  int axi_read_ue_events;
  int data_ce_events;
  logic [`THB_EVT_W-1:0] poison_last_event;
  always @(posedge clk) begin
    if (rst_n && m_evt_valid && (m_evt_data[`THB_EVT_SEV] == `THB_EVT_SEV_CORRECTED) &&
        (m_evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == `THB_EVT_L2_DATA)) begin
      data_ce_events++;
    end
  end
  always @(posedge clk) begin
    if (rst_n && m_evt_valid && m_evt_data[`THB_EVT_SEV] == `THB_EVT_SEV_UNCORRECTED) begin
      case (m_evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB])
        `THB_EVT_QUARANTINE: quar_hit_events++;
        `THB_EVT_AXI_WRITE: axi_write_ue_events++;
        `THB_EVT_L2_TAG: tag_ue_events++;
        `THB_EVT_TIMEOUT: timeout_ue_events++;
        `THB_EVT_L2_DATA: data_ue_events++;
        `THB_EVT_POISON_READ: begin
          poison_ue_events++;
          poison_last_event = m_evt_data;
        end
        `THB_EVT_AXI_READ: axi_read_ue_events++;
        default: ;
      endcase
    end
  end

  task automatic clear_quarantine(logic [15:0] entries, bit whole);
    @(negedge clk);
    s_quar_clear_valid = 1'b1;
    s_quar_clear_entries = entries;
    s_quar_clear_whole = whole;
    @(negedge clk);
    s_quar_clear_valid = 1'b0;
    s_quar_clear_entries = '0;
    s_quar_clear_whole = 1'b0;
  endtask

  // A dirty line whose write-back fails after its retries is quarantined:
  // its next read fails and reads no memory, until the entry is cleared
  // Cycles in which the atomic unit's write waits behind an engine command
  // that the data array has not yet taken
  longint amo_write_held = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_amo.stage_held_reg && u_dut.u_amo.write_valid) amo_write_held++;
  end

  task automatic case_atomic_array_port();
    /*verilator no_inline_task*/
    logic [39:0] lines[8];
    longint held_before;
    bit traffic_done;
    $display("case: atomic writes under data array back-pressure");
    for (int n = 0; n < 16; n++) begin
      write_full(n % 8, `THB_MTYPE_AGENT, `THB_SIZE_128, make_addr(21'h6100 + 21'(n), 9'd77, 1'b0,
                                                                   7'd0));
      if (n % 2 == 0) lines[n/2] = make_addr(21'h6100 + 21'(n), 9'd77, 1'b0, 7'd0);
    end
    wait_idle();
    held_before = amo_write_held;
    traffic_done = 1'b0;

    // Partial writes go through read-modify-write on the lower half of even
    // ways, so one bank of the array backs up. The array's ready is also held
    // low for a few cycles now and then.
    fork
      begin
        for (int round = 0; round < 24; round++) begin
          for (int n = 0; n < 8; n++) begin
            if ((n + round) % 3 == 0) begin
              atomic(n, `THB_MTYPE_AGENT, 1'b0, lines[n] + 40'(8 * (round % 8)), `THB_AMO_ADD,
                     1'b1, 64'(round + 1), 64'd0);
            end else if ((n + round) % 3 == 1) begin
              write_partial(n, `THB_MTYPE_AGENT, `THB_SIZE_64, lines[n]);
            end else begin
              read(n, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, lines[n]);
            end
          end
        end
        wait_idle();
        traffic_done = 1'b1;
      end
      begin
        while (!traffic_done) begin
          // Forced between edges, so every flop sees one value at the edge
          wait_cycles(37);
          @(negedge clk);
          force u_dut.u_data.s_cmd_ready = 1'b0;
          wait_cycles(5);
          @(negedge clk);
          release u_dut.u_data.s_cmd_ready;
        end
      end
    join
    $display("atomic writes held behind an offered command: %0d cycles",
             amo_write_held - held_before);
    if (amo_write_held == held_before) begin
      $fatal(1, "MISMATCH no atomic write met an engine command waiting at the array");
    end
  endtask

  // An AXI5 atomic that gets SLVERR fails at once. Memory may have performed
  // it, so it is never sent again.
  task automatic case_atomic_mem_error();
    /*verilator no_inline_task*/
    logic [39:0] u;
    longint done_before;
    int ue_before;
    $display("case: AXI5 atomic with an error response is not retried");
    u = make_addr(21'h6110, 9'd78, 1'b0, 7'd0);
    done_before = u_mem.atomics_done;
    ue_before = axi_write_ue_events;
    u_mem.inject_error(u, 1'b1, 1, 2'b10);
    amo_error_lines[u] = 1'b1;
    atomic(0, `THB_MTYPE_UNCACHED, 1'b0, u + 40'd8, `THB_AMO_ADD, 1'b1, 64'd5, 64'd0);
    wait_idle();
    u_mem.clear_injections();
    amo_error_lines.delete(u);
    if (u_mem.atomics_done != done_before + 1) begin
      $fatal(1, "MISMATCH %0d AXI5 atomics for one failed atomic", u_mem.atomics_done - done_before);
    end
    if (axi_write_ue_events != ue_before + 1) begin
      $fatal(1, "MISMATCH %0d uncorrected write events, expected 1", axi_write_ue_events - ue_before);
    end

    // The line is unchanged and the next atomic is performed once
    atomic(1, `THB_MTYPE_SYSTEM, 1'b1, u + 40'd8, `THB_AMO_ADD, 1'b1, 64'd6, 64'd0);
    read(2, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_128, u);
    wait_idle();
    if (u_mem.atomics_done != done_before + 2) begin
      $fatal(1, "MISMATCH %0d AXI5 atomics, expected 2", u_mem.atomics_done - done_before);
    end
    check_memory_line(u);
  endtask

  // Replays of atomics from a non-allocating list onto a line still cached
  longint amo_replay_short = 0;
  longint amo_replay_stale = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_tag.respin_now && u_dut.u_tag.u_decide.reuse_short) amo_replay_short++;
    if (rst_n && u_dut.u_amo.cmd_stale) amo_replay_stale++;
  end

  // A cached tracker owns the line while a system read's list replays an
  // atomic. Its memory read is held so that it lands after the atomic is
  // decided, and the atomic's AW is held so that the read still sees the
  // value from before it. The fill must then install nothing, and a later
  // hit must not return that value.
  task automatic case_atomic_replay_pending();
    /*verilator no_inline_task*/
    logic [39:0] u;
    longint stale_before;
    $display("case: atomic replayed from a list while a fill of its line is pending");
    u = make_addr(21'h6120, 9'd79, 1'b0, 7'd0);
    stale_before = amo_replay_stale;
    u_mem.inject_stall(u, 1'b0, 1, 80);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_128, u);
    wait_cycles(12);
    read(1, `THB_MTYPE_SYSTEM, 1'b1, `THB_SIZE_64, u);
    wait_cycles(12);
    u_mem.hold_channel("aw", 1'b1);
    atomic(2, `THB_MTYPE_SYSTEM, 1'b1, u + 40'd8, `THB_AMO_ADD, 1'b1, 64'd13, 64'd0);
    wait_cycles(400);
    u_mem.hold_channel("aw", 1'b0);
    wait_idle();
    u_mem.clear_injections();
    if (amo_replay_stale != stale_before + 1) begin
      $fatal(1, "MISMATCH %0d pending fills marked stale, expected 1",
             amo_replay_stale - stale_before);
    end
    read(3, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_128, u);
    wait_idle();
    check_memory_line(u);
  endtask

  // The same replay onto a dirty line while the WBB has no spare entry. The
  // line holds an agent-coherent write, as the case of the dirty copy above.
  task automatic case_atomic_replay_short();
    /*verilator no_inline_task*/
    logic [39:0] u;
    logic [39:0] a;
    longint short_before;
    int room;
    $display("case: atomic replayed from a list onto a dirty line with the WBB short");
    u = make_addr(21'h6130, 9'd80, 1'b0, 7'd0);
    short_before = amo_replay_short;
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_32, u + 40'd96);
    wait_idle();
    u_mem.inject_stall(u, 1'b0, 1, 600);
    read(1, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_32, u);
    wait_cycles(4);
    atomic(2, `THB_MTYPE_UNCACHED, 1'b0, u + 40'd16, `THB_AMO_ADD, 1'b1, 64'd21, 64'd0);
    wait_cycles(20);
    u_mem.hold_channel("aw", 1'b1);
    room = int'(u_dut.u_mif.m_wbb_room_data);
    // Two more writes than fit, so admission stops and no entry is spare
    for (int i = 0; i < room; i++) begin
      a = make_addr(21'h6140 + 21'(i), 9'(i), 1'b0, 7'd0);
      write_full(i % 8, `THB_MTYPE_UNCACHED, `THB_SIZE_64, a);
    end
    wait_cycles(900);
    u_mem.hold_channel("aw", 1'b0);
    wait_idle();
    u_mem.clear_injections();
    $display("replays waiting for a spare WBB entry: %0d cycles", amo_replay_short - short_before);
    if (amo_replay_short == short_before) begin
      $fatal(1, "MISMATCH the replayed atomic never waited for a spare WBB entry");
    end
    check_memory_line(u);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, u);
    wait_idle();
  endtask

  // ===========================================================================
  // Atomic and ordering hazards
  // ===========================================================================

  // Waits until no request to the address is outstanding
  task automatic wait_addr_done(logic [39:0] a, int limit);
    bit open;
    for (int n = 0; n < limit; n++) begin
      open = 1'b0;
      foreach (expect_table[k]) if (expect_table[k].addr == a) open = 1'b1;
      if (!open) return;
      @(posedge clk);
    end
    $fatal(1, "MISMATCH request to %h still open after %0d cycles", a, limit);
  endtask

  // A system-coherent fill is read at once and answered late, while an
  // atomic replayed from a system read's list goes to memory and responds. A
  // load accepted after that response must return the atomic's result, not
  // the value the fill holds. The atomic must have marked the pending fill
  // stale, or the case never met the hazard.
  task automatic case_hazard_stale_load();
    /*verilator no_inline_task*/
    logic [39:0] u;
    longint stale_before;
    $display("case: load after an atomic that overtook a held system-coherent fill");
    u = make_addr(21'h7D30, 9'd404, 1'b0, 7'd0);
    stale_before = amo_replay_stale;
    u_mem.inject_stall_early(u, 1, 900);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_128, u);
    wait_cycles(12);
    read(1, `THB_MTYPE_SYSTEM, 1'b1, `THB_SIZE_64, u);
    wait_cycles(12);
    atomic(2, `THB_MTYPE_SYSTEM, 1'b1, u + 40'd8, `THB_AMO_ADD, 1'b1, 64'd13, 64'd0);
    // The atomic is in the table only once the slice has taken it
    while (send_q[2].size() > 0) @(posedge clk);
    wait_addr_done(u + 40'd8, 800);
    if (amo_replay_stale != stale_before + 1) begin
      $fatal(1, "MISMATCH %0d pending fills marked stale, expected 1",
             amo_replay_stale - stale_before);
    end
    read(3, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_128, u);
    read(4, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, u);
    wait_idle();
    u_mem.clear_injections();
    check_memory_line(u);
  endtask

  // An agent-coherent write in an uncached read's list takes a cached
  // tracker when it replays. The atomic behind it in the list finds that
  // fill pending and must read the write's bytes, and the cacheable read
  // behind the atomic must read the atomic's result.
  task automatic case_hazard_agent_replay();
    /*verilator no_inline_task*/
    logic [39:0] v;
    logic [255:0] m;
    $display("case: atomic and cacheable read replayed onto an agent-coherent pending fill");
    v = make_addr(21'h7D40, 9'd405, 1'b0, 7'd0);
    u_mem.inject_stall(v, 1'b0, 2, 300);
    read(0, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_64, v);
    wait_cycles(12);
    m = '0;
    m[15:8] = 8'hFF;
    issue(1, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, v, random_data(), m);
    wait_cycles(4);
    atomic(2, `THB_MTYPE_UNCACHED, 1'b0, v + 40'd8, `THB_AMO_ADD, 1'b1, 64'd21, 64'd0);
    wait_cycles(4);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, v);
    wait_idle();
    u_mem.clear_injections();
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, v);
    fence(5, `THB_XOP_SYS_BARRIER);
    wait_idle();
  endtask

  // An agent-coherent write and an agent-coherent read join the list of an
  // uncached read held in memory. The read, replayed from that list, returns
  // the write's bytes from the array and not the older bytes in memory.
  task automatic case_hazard_na_agent_read();
    /*verilator no_inline_task*/
    logic [ 39:0] v;
    logic [255:0] m;
    int           waited;
    $display("case: agent-coherent read replayed from an uncached read's list");
    v = make_addr(21'h7D48, 9'd406, 1'b0, 7'd0);
    u_mem.inject_stall(v, 1'b0, 1, 300);
    read(0, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_64, v);
    waited = 0;
    while (!na_table_holds(v)) begin
      @(posedge clk);
      waited++;
      if (waited > 200) $fatal(1, "MISMATCH uncached read of %h never entered the table", v);
    end
    m = '0;
    m[15:8] = 8'hFF;
    issue(1, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, v, random_data(), m);
    wait_cycles(4);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, v);
    read(3, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, v);
    wait_idle();
    u_mem.clear_injections();
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, v);
    fence(5, `THB_XOP_SYS_BARRIER);
    wait_idle();
  endtask

  // A barrier behind a steady stream of atomics bound for memory waits only
  // for those decided before it started. Slow memory keeps atomics waiting
  // for the memory interface in every cycle of the stream.
  task automatic case_hazard_barrier_stream();
    /*verilator no_inline_task*/
    int count;
    longint issued_all;
    longint asked;
    logic [39:0] a;
    $display("case: system barrier under a steady stream of memory atomics");
    count = 300;
    issued_all = 0;
    asked = 0;
    barrier_ack_cycle = 0;
    u_mem.set_latency(400, 400, 20);
    fork
      begin
        for (int i = 0; i < count; i++) begin
          a = make_addr(21'h7E00 + 21'(i), 9'(i * 7), 1'b0, 7'd0);
          atomic(i % 6, `THB_MTYPE_UNCACHED, 1'b0, a + 40'd8, `THB_AMO_ADD, 1'b1, 64'(i), 64'd0);
        end
        issued_all = cycle;
      end
      begin
        wait_cycles(300);
        asked = cycle;
        fence(7, `THB_XOP_SYS_BARRIER);
        while (barrier_ack_cycle < asked) begin
          @(posedge clk);
          if ($test$plusargs("hazard_trace") && (cycle % 250 == 0)) begin
            $display("%0d atomics to memory %0d %0d epoch %0d deferred %0d %0d barrier %0d %0d %0d",
                     cycle - asked, u_dut.u_amo.pending0_reg, u_dut.u_amo.pending1_reg,
                     u_dut.u_tag.epoch_reg, u_dut.u_tag.u_gen.defer_count0_reg,
                     u_dut.u_tag.u_gen.defer_count1_reg, u_dut.out_bar_valid, u_dut.amo_mem_idle,
                     u_dut.bar_ready);
          end
        end
      end
    join
    wait_idle();
    u_mem.set_latency(60, 30, 20);
    $display("barrier acknowledged %0d cycles after it was issued, stream issued after %0d",
             barrier_ack_cycle - asked, issued_all - asked);
    if (barrier_ack_cycle > issued_all) begin
      $fatal(1, "MISMATCH the barrier waited until the stream of atomics ended");
    end
  endtask

  // An AXI5 atomic whose responses are held past the timeout may still be
  // performed, so its line is quarantined. A later load, store and atomic
  // fail, reach no memory and raise no data error record.
  task automatic case_hazard_atomic_timeout();
    /*verilator no_inline_task*/
    logic [39:0] z;
    int entry;
    int ue_before;
    int reads_before;
    int writes_before;
    int atomics_before;
    int data_ue_before;
    int data_ce_before;
    logic [15:0] quar_before;
    $display("case: timed-out AXI5 atomic quarantines its line");
    z = make_addr(21'h7D10, 9'd402, 1'b0, 7'd0);
    quar_before = m_quar_valid;
    ue_before = timeout_ue_events;
    cfg_timeout = 16'd4;
    u_mem.inject_stall(z, 1'b1, 1, 1500);
    amo_error_lines[z] = 1'b1;
    atomic(0, `THB_MTYPE_UNCACHED, 1'b0, z + 40'd8, `THB_AMO_ADD, 1'b1, 64'd3, 64'd0);
    wait_idle();
    amo_error_lines.delete(z);
    cfg_timeout = 16'd0;
    wait_cycles(20);
    if (timeout_ue_events != ue_before + 1) begin
      $fatal(1, "MISMATCH %0d timeout events, expected 1", timeout_ue_events - ue_before);
    end
    entry = -1;
    for (int i = 0; i < 16; i++) if (m_quar_valid[i] && !quar_before[i]) entry = i;
    if (entry < 0) $fatal(1, "MISMATCH timed-out atomic left no quarantine entry");
    if (m_quar_entry[entry*35+:35] != {z[39:7], 2'b00}) begin
      $fatal(1, "MISMATCH quarantine entry %h, expected line %h", m_quar_entry[entry*35+:35], z);
    end

    // A load and a store of the line fail without touching memory
    quar_lines[z[39:7]] = 1'b1;
    quar_write_lines[z[39:7]] = 1'b1;
    reads_before = int'(u_mem.reads_done);
    writes_before = int'(u_mem.writes_done);
    atomics_before = int'(u_mem.atomics_done);
    data_ue_before = data_ue_events;
    data_ce_before = data_ce_events;
    read(1, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, z);
    wait_idle();
    write_full(2, `THB_MTYPE_SYSTEM, `THB_SIZE_64, z + 40'd64);
    wait_idle();
    atomic(5, `THB_MTYPE_UNCACHED, 1'b0, z + 40'd16, `THB_AMO_ADD, 1'b1, 64'd9, 64'd0);
    wait_idle();
    if (int'(u_mem.reads_done) != reads_before || int'(u_mem.writes_done) != writes_before ||
        int'(u_mem.atomics_done) != atomics_before) begin
      $fatal(1, "MISMATCH a load, store or atomic of the quarantined line reached memory");
    end
    if ((data_ue_events != data_ue_before) || (data_ce_events != data_ce_before)) begin
      $fatal(1, "MISMATCH %0d uncorrected and %0d corrected data records for the quarantined line",
             data_ue_events - data_ue_before, data_ce_events - data_ce_before);
    end

    // The late atomic lands in memory. After the clear the line is written
    // whole, so memory and model agree again.
    wait_cycles(1600);
    u_mem.clear_injections();
    clear_quarantine(16'(1) << entry, 1'b0);
    quar_lines.delete(z[39:7]);
    quar_write_lines.delete(z[39:7]);
    write_full(3, `THB_MTYPE_UNCACHED, `THB_SIZE_128, z);
    wait_idle();
    read(4, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_128, z);
    wait_idle();
  endtask

  // An atomic waits at the memory interface for a timed-out atomic of its
  // line. Atomics to other lines must not wait behind it.
  task automatic case_hazard_line_wait();
    /*verilator no_inline_task*/
    logic [39:0] x;
    logic [39:0] y;
    bit open;
    int waited;
    $display("case: atomics to other lines pass an atomic waiting for its line");
    x = make_addr(21'h7D00, 9'd401, 1'b0, 7'd0);
    cfg_timeout = 16'd4;
    u_mem.inject_stall(x, 1'b1, 1, 1500);
    amo_error_lines[x] = 1'b1;
    atomic(0, `THB_MTYPE_UNCACHED, 1'b0, x + 40'd8, `THB_AMO_ADD, 1'b1, 64'd5, 64'd0);
    wait_idle();
    amo_error_lines.delete(x);
    cfg_timeout = 16'd0;
    for (int i = 0; i < 16; i++) begin
      if (m_quar_valid[i] && (m_quar_entry[i*35+:35] == {x[39:7], 2'b00})) begin
        clear_quarantine(16'(1) << i, 1'b0);
      end
    end
    atomic(1, `THB_MTYPE_UNCACHED, 1'b0, x + 40'd16, `THB_AMO_ADD, 1'b1, 64'd7, 64'd0);
    wait_cycles(20);
    for (int i = 0; i < 8; i++) begin
      y = make_addr(21'h7D50 + 21'(i), 9'(410 + i), 1'b0, 7'd0);
      atomic(2 + i % 6, `THB_MTYPE_UNCACHED, 1'b0, y + 40'd8, `THB_AMO_ADD, 1'b1, 64'(i), 64'd0);
    end
    waited = 0;
    open = 1'b1;
    while (open && waited < 800) begin
      @(posedge clk);
      waited++;
      open = 1'b0;
      foreach (expect_table[k]) if (expect_table[k].addr[39:7] != x[39:7]) open = 1'b1;
      for (int c = 0; c < CLUSTERS; c++) if (send_q[c].size() > 0) open = 1'b1;
    end
    if (open) $fatal(1, "MISMATCH atomics to other lines waited behind an atomic for its line");
    $display("atomics to other lines done in %0d cycles", waited);
    wait_idle();
    u_mem.clear_injections();
    write_full(0, `THB_MTYPE_UNCACHED, `THB_SIZE_128, x);
    wait_idle();
  endtask

  // A whole-sector write waiting on a fill that returns the sector poisoned
  // clears the poison
  task automatic case_hazard_poison_write();
    /*verilator no_inline_task*/
    logic [39:0] p;
    $display("case: whole-sector write over a poisoned fill");
    p = make_addr(21'h7D20, 9'd403, 1'b0, 7'd0);
    u_mem.backdoor_set_poison(p + 40'd8, 1'b1);
    u_mem.inject_stall(p, 1'b0, 1, 200);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, p + 40'd64);
    wait_cycles(20);
    write_full(1, `THB_MTYPE_AGENT, `THB_SIZE_32, p);
    wait_idle();
    u_mem.clear_injections();
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, p);
    wait_idle();
    u_mem.backdoor_set_poison(p + 40'd8, 1'b0);
  endtask

  // A line filled with one poisoned sector fails only the beat that holds it,
  // on the fill and on a later hit, and a read of the clean sector beside it
  // is served
  task automatic case_hazard_poison_chunk();
    /*verilator no_inline_task*/
    logic [39:0] p;
    $display("case: line read with one poisoned sector");
    p = make_addr(21'h7D60, 9'd406, 1'b0, 7'd0);
    u_mem.backdoor_set_poison(p + 40'd40, 1'b1);
    error_chunks[p[39:6]] = 1'b1;
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, p);
    wait_idle();
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, p);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, p + 40'd64);
    wait_idle();
    error_chunks.delete(p[39:6]);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, p);
    wait_idle();
    write_full(4, `THB_MTYPE_AGENT, `THB_SIZE_128, p);
    wait_idle();
    u_mem.backdoor_set_poison(p + 40'd40, 1'b0);
  endtask

  // An AXI5 atomic answered OKAY with RPOISON on its word fails, and its
  // record is one of poisoned read data, not of an error response
  task automatic case_hazard_atomic_poison();
    /*verilator no_inline_task*/
    logic [39:0] p;
    int poison_before;
    int read_before;
    $display("case: AXI5 atomic on a poisoned word");
    p = make_addr(21'h7D70, 9'd420, 1'b0, 7'd0);
    poison_before = poison_ue_events;
    read_before = axi_read_ue_events;
    u_mem.backdoor_set_poison(p + 40'd8, 1'b1);
    amo_error_lines[p] = 1'b1;
    // Adding zero leaves memory as the model holds it, performed or not
    atomic(0, `THB_MTYPE_UNCACHED, 1'b0, p + 40'd8, `THB_AMO_ADD, 1'b1, 64'd0, 64'd0);
    wait_idle();
    wait_cycles(20);
    amo_error_lines.delete(p);
    u_mem.backdoor_set_poison(p + 40'd8, 1'b0);
    if ((poison_ue_events != poison_before + 1) || (axi_read_ue_events != read_before)) begin
      $fatal(1, "MISMATCH %0d poison and %0d AXI read error records for a poisoned atomic, expected 1 and 0",
             poison_ue_events - poison_before, axi_read_ue_events - read_before);
    end
    if ((poison_last_event[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] != p + 40'd8) ||
        (poison_last_event[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] != 8'h02)) begin
      $fatal(1, "MISMATCH poisoned atomic record address %h syndrome %h, expected %h and 02",
             poison_last_event[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB],
             poison_last_event[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB], p + 40'd8);
    end
  endtask

  task automatic hazard_cases();
    /*verilator no_inline_task*/
    string only;
    if (!$value$plusargs("hazard_only=%s", only)) only = "";
    if (only == "" || only == "poison_write") case_hazard_poison_write();
    if (only == "" || only == "poison_chunk") case_hazard_poison_chunk();
    if (only == "" || only == "stale_load") case_hazard_stale_load();
    if (only == "" || only == "agent_replay") case_hazard_agent_replay();
    if (only == "" || only == "na_agent_read") case_hazard_na_agent_read();
    if (only == "" || only == "atomic_timeout") case_hazard_atomic_timeout();
    if (only == "" || only == "line_wait") case_hazard_line_wait();
    if (only == "" || only == "barrier_stream") case_hazard_barrier_stream();
    if (only == "" || only == "atomic_poison") case_hazard_atomic_poison();
  endtask

  // ===========================================================================
  // Park list and non-allocating list of one line
  // ===========================================================================

  // Stimulus timing only: the line has an entry in the non-allocating read table
  function automatic bit na_table_holds(logic [39:0] a);
    for (int s = 0; s < 32; s++) begin
      if (u_dut.u_tag.u_na.na_valid_reg[s] &&
          (u_dut.u_tag.u_na.na_line_reg[s*33+:33] == a[39:7])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  string park_only;

  task automatic wait_answered(int limit, string what);
    bit open;
    for (int n = 0; n < limit; n++) begin
      open = (expect_table.size() > 0) || (wd_q.size() > 0);
      for (int c = 0; c < CLUSTERS; c++) if (send_q[c].size() > 0) open = 1'b1;
      if (!open) return;
      @(posedge clk);
    end
    $fatal(1, "MISMATCH %0d requests of %s still open after %0d cycles", expect_table.size(), what,
           limit);
  endtask

  // Store with a fixed byte mask in one 64-byte chunk
  task automatic store_chunk(int c, logic [39:0] a, logic [63:0] chunk_mask);
    logic [255:0] m;
    m = '0;
    m[63:0] = chunk_mask;
    issue(c, `THB_XOP_WRITE, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, a, random_data(), m);
  endtask

  // A plain atomic parks on the fill of its system-coherent line, and the
  // requests behind it park too. When the fill ends, the atomic's park replay
  // enters the line in the non-allocating read table. A store accepted then
  // must still be performed after the older store S1 that waits in the park
  // list, so memory ends with its bytes.
  task automatic case_park_store_order();
    /*verilator no_inline_task*/
    logic [39:0] x;
    int limit;
    $display("case: new store to a line whose park list drains into a non-allocating list");
    x = make_addr(21'h7E10, 9'd411, 1'b0, 7'd0);
    u_mem.set_latency(40, 40, 0);
    u_mem.inject_stall(x, 1'b0, 1, 100);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_128, x);
    wait_cycles(8);

    // Four requests join the fill
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, x + 40'd64);
    write_partial(0, `THB_MTYPE_SYSTEM, `THB_SIZE_32, x + 40'd32);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_32, x);
    write_partial(0, `THB_MTYPE_SYSTEM, `THB_SIZE_64, x + 40'd64);
    wait_cycles(8);

    // The atomic parks the set, and eleven requests park behind it
    atomic(0, `THB_MTYPE_SYSTEM, 1'b0, x + 40'h78, `THB_AMO_ADD, 1'b1, 64'd5, 64'd0);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, x);
    write_partial(0, `THB_MTYPE_SYSTEM, `THB_SIZE_64, x + 40'd64);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_128, x);
    write_partial(0, `THB_MTYPE_SYSTEM, `THB_SIZE_64, x);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_32, x + 40'd96);
    random_atomic(0, `THB_MTYPE_SYSTEM, x);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, x + 40'd64);
    store_chunk(0, x, 64'h1b7c_8b0c_8a57_ec68);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, x);
    write_partial(0, `THB_MTYPE_SYSTEM, `THB_SIZE_32, x + 40'd96);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_128, x);

    // S2 and a load of its chunk as soon as the park list drains
    limit = 2000;
    while (!na_table_holds(x)) begin
      limit--;
      if (limit == 0) $fatal(1, "MISMATCH the atomic never entered %h in the table", x);
      @(posedge clk);
    end
    store_chunk(0, x, 64'h666e_80d3_aa2a_5be1);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, x);
    wait_answered(3000, "the park-order burst");

    // Every write of the line is in memory once a system barrier is done
    fence(0, `THB_XOP_SYS_BARRIER);
    wait_answered(3000, "the barrier after the park-order burst");
    u_mem.clear_injections();
    u_mem.set_latency(60, 30, 20);
    check_memory_line(x);
  endtask

  // Bursts of loads, stores and atomics to one system-coherent line, parked
  // behind an atomic on the line's fill. The non-allocating list fills while
  // the park list still drains, and every request must be answered.
  task automatic case_park_list_progress();
    /*verilator no_inline_task*/
    logic [39:0] y;
    int pick;
    $display("case: bursts that drain a park list into a non-allocating list");
    u_mem.set_latency(40, 40, 0);
    for (int burst = 0; burst < 8; burst++) begin
      y = make_addr(21'h7E20 + 21'(burst), 9'(420 + burst), 1'b0, 7'd0);
      u_mem.inject_stall(y, 1'b0, 1, 60);
      read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_128, y);
      wait_cycles(8);
      atomic(0, `THB_MTYPE_SYSTEM, 1'b0, y + 40'h78, `THB_AMO_ADD, 1'b1, 64'd3, 64'd0);
      for (int i = 0; i < 24; i++) begin
        pick = $urandom_range(99);
        if (pick < 45) begin
          read(0, `THB_MTYPE_SYSTEM, 1'($urandom_range(1)), `THB_SIZE_64,
               y + 40'($urandom_range(1) * 64));
        end else if (pick < 75) begin
          write_partial(0, `THB_MTYPE_SYSTEM, `THB_SIZE_64, y + 40'($urandom_range(1) * 64));
        end else begin
          random_atomic(0, `THB_MTYPE_SYSTEM, y);
        end
      end
      wait_answered(4000, $sformatf("burst %0d", burst));
      fence(0, `THB_XOP_SYS_BARRIER);
      wait_answered(3000, $sformatf("the barrier after burst %0d", burst));
      u_mem.clear_injections();
      check_memory_line(y);
    end
    u_mem.set_latency(60, 30, 20);
  endtask

  task automatic case_quarantine_write();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] b;
    int entry;
    int ue_before;
    int hit_before;
    int reads_before;
    int writes_before;
    $display("case: failed write-back quarantines its line");
    a = make_addr(21'h7100, 9'd301, 1'b1, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    wait_idle();
    ue_before = axi_write_ue_events;
    // Three attempts with two retries
    u_mem.inject_error(a, 1'b1, 3, 2'b10);
    for (int t = 0; t < 20; t++) begin
      b = make_addr(21'h7200 + 21'(t), 9'd301, 1'b0, 7'd0);
      read(t % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, b);
    end
    wait_idle();
    u_mem.clear_injections();
    if (axi_write_ue_events != ue_before + 1) begin
      $fatal(1, "MISMATCH %0d uncorrected write events, expected 1", axi_write_ue_events - ue_before);
    end
    entry = -1;
    for (int i = 0; i < 16; i++) begin
      if (m_quar_valid[i]) begin
        if (entry >= 0) $fatal(1, "MISMATCH more than one quarantine entry");
        entry = i;
      end
    end
    if (entry < 0) $fatal(1, "MISMATCH failed write left no quarantine entry");
    if (m_quar_entry[entry*35+:35] != {a[39:7], 2'b00} || m_quar_whole) begin
      $fatal(1, "MISMATCH quarantine entry %h, expected line %h", m_quar_entry[entry*35+:35], a);
    end

    // Reads of the line fail without a memory read, its neighbour is served
    quar_lines[a[39:7]] = 1'b1;
    hit_before = quar_hit_events;
    reads_before = int'(u_mem.reads_done);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 64);
    wait_idle();
    if (int'(u_mem.reads_done) != reads_before) begin
      $fatal(1, "MISMATCH a quarantined line was read from memory");
    end
    if (quar_hit_events != hit_before + 2) begin
      $fatal(1, "MISMATCH %0d quarantine hit events, expected 2", quar_hit_events - hit_before);
    end
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, {a[39:8], 8'd0});
    wait_idle();

    // Writes and an atomic to the line fail and change nothing, so the line
    // still reads as failed without a memory read
    quar_write_lines[a[39:7]] = 1'b1;
    reads_before = int'(u_mem.reads_done);
    writes_before = int'(u_mem.writes_done);
    write_full(4, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    wait_idle();
    write_partial(5, `THB_MTYPE_AGENT, `THB_SIZE_64, a + 64);
    atomic(6, `THB_MTYPE_AGENT, 1'b0, a + 8, 4'd0, 1'b1, 64'd5, 64'd0);
    wait_idle();
    read(7, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();
    if (int'(u_mem.reads_done) != reads_before || int'(u_mem.writes_done) != writes_before) begin
      $fatal(1, "MISMATCH a failed write or atomic reached memory");
    end
    quar_write_lines.delete(a[39:7]);

    // After the clear the line is written whole, so memory and model agree
    clear_quarantine(16'(1) << entry, 1'b0);
    quar_lines.delete(a[39:7]);
    if (m_quar_valid != '0) $fatal(1, "MISMATCH quarantine entry left after its clear");
    write_full(4, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    wait_idle();
  endtask

  // A write-back whose response comes after the timeout may still land after
  // a younger write, so its line is quarantined as well
  task automatic case_quarantine_timeout();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] b;
    int entry;
    int ue_before;
    int reads_before;
    int waited;
    $display("case: timed-out write-back quarantines its line");
    a = make_addr(21'h7300, 9'd302, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    wait_idle();
    ue_before = timeout_ue_events;
    // Four ticks of 64 cycles, far below the held response
    cfg_timeout = 16'd4;
    u_mem.inject_stall(a, 1'b1, 1, 1500);
    for (int t = 0; t < 20; t++) begin
      b = make_addr(21'h7400 + 21'(t), 9'd302, 1'b0, 7'd0);
      read(t % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, b);
    end
    wait_idle();
    waited = 0;
    while (m_quar_valid == '0 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    if (m_quar_valid == '0) $fatal(1, "MISMATCH timed-out write left no quarantine entry");
    wait_cycles(20);
    if (timeout_ue_events != ue_before + 1) begin
      $fatal(1, "MISMATCH %0d timeout events, expected 1", timeout_ue_events - ue_before);
    end
    entry = -1;
    for (int i = 0; i < 16; i++) if (m_quar_valid[i]) entry = i;
    if ($countones(m_quar_valid) != 1 || m_quar_entry[entry*35+:35] != {a[39:7], 2'b00}) begin
      $fatal(1, "MISMATCH quarantine entry %h, expected line %h", m_quar_entry[entry*35+:35], a);
    end
    quar_lines[a[39:7]] = 1'b1;
    reads_before = int'(u_mem.reads_done);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();
    if (int'(u_mem.reads_done) != reads_before) begin
      $fatal(1, "MISMATCH a quarantined line was read from memory");
    end

    // The memory model stores a write when its data arrives, so the late
    // write holds the line once the response has come back
    wait_cycles(1600);
    cfg_timeout = 16'd0;
    u_mem.clear_injections();
    clear_quarantine(16'(1) << entry, 1'b0);
    quar_lines.delete(a[39:7]);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    wait_idle();
  endtask

  // ===========================================================================
  // Write-back held past the timeout
  // ===========================================================================

  int mif_bar_done_count = 0;
  int mif_bar_err_count = 0;
  logic [32:0] retire_watch_line = '1;
  longint retire_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_mif.m_bar_done) begin
      mif_bar_done_count++;
      if (u_dut.u_mif.m_bar_err) mif_bar_err_count++;
    end
    if (rst_n && u_dut.u_mif.m_wdone_valid && u_dut.u_mif.m_wdone_err &&
        (u_dut.u_mif.m_wdone_addr[39:7] == retire_watch_line)) begin
      retire_cycle = cycle;
    end
  end

  // The entry retires at the timeout once its line is quarantined. A system
  // barrier, a flush and misses on the line complete long before the late
  // response, and every entry and write ID is free once it has come back.
  task automatic case_wb_timeout();
    /*verilator no_inline_task*/
    localparam int STALL = 4000;
    logic [39:0] a;
    longint start;
    longint took;
    longint alloc_cycle;
    int done_before;
    int err_before;
    int ue_before;
    int bar_err_before;
    int reads_before;
    int entry;
    $display("case: write-back held past the timeout");
    a = make_addr(21'h7500, 9'd303, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    wait_idle();
    ue_before = timeout_ue_events;
    bar_err_before = mif_bar_err_count;
    cfg_timeout = 16'd4;
    u_mem.inject_stall(a, 1'b1, 1, STALL);

    // Flush, then a system barrier and a miss while the write is held
    settle_done();
    done_before = maint_done_count;
    err_before = maint_err_count;
    start = cycle;
    maint_issue(`THB_MAINT_FLUSH_RANGE, a, a + 40'd128, 0);

    // The flush drops the line as it allocates the write-back, so the read
    // below misses and finds the WBB entry
    @(negedge clk);
    while (!(u_dut.u_err.wbb_alloc_valid && (u_dut.u_err.wbb_alloc_addr[39:7] == a[39:7]))) begin
      @(negedge clk);
    end
    alloc_cycle = cycle;
    retire_watch_line = a[39:7];
    retire_cycle = 0;
    barrier_ack_cycle = 0;
    wait_cycles(4);
    barrier_write_failed = 1'b1;
    fence(1, `THB_XOP_SYS_BARRIER);
    quar_lines[a[39:7]] = 1'b1;
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    while (maint_done_count == done_before) begin
      @(posedge clk);
      if (cycle - start > STALL / 2) $fatal(1, "MISMATCH flush still waiting on the held write");
    end
    if (maint_err_count != err_before + 1) $fatal(1, "MISMATCH flush of a timed-out write without error");
    maint_err_count = err_before;
    wait_idle();
    barrier_write_failed = 1'b0;
    took = cycle - start;
    if (took > STALL / 2) begin
      $fatal(1, "MISMATCH barrier or miss done %0d cycles after the flush, past the timeout", took);
    end

    // The memory interface datasheet bounds the timeout by cfg_timeout ticks
    // of 64 cycles and one scan of 128 entries from the write's queueing,
    // which follows the allocation by the array read of the line
    if ((retire_cycle == 0) || (retire_cycle - alloc_cycle > 4 * 64 + 128 + 100)) begin
      $fatal(1, "MISMATCH write-back retired %0d cycles after its allocation",
             retire_cycle - alloc_cycle);
    end
    if ((barrier_ack_cycle < retire_cycle) || (barrier_ack_cycle - retire_cycle > 100)) begin
      $fatal(1, "MISMATCH barrier acknowledged %0d cycles after the retirement",
             barrier_ack_cycle - retire_cycle);
    end
    $display("wb timeout: allocated at %0d, retired at %0d, barrier at %0d, flush done by %0d",
             alloc_cycle - start, retire_cycle - start, barrier_ack_cycle - start, took);
    if (mif_bar_err_count != bar_err_before + 1) begin
      $fatal(1, "MISMATCH memory interface barrier ended without the write's error");
    end
    if (timeout_ue_events != ue_before + 1) begin
      $fatal(1, "MISMATCH %0d timeout events, expected 1", timeout_ue_events - ue_before);
    end
    entry = -1;
    for (int i = 0; i < 16; i++) begin
      if (m_quar_valid[i] && (m_quar_entry[i*35+:35] == {a[39:7], 2'b00})) entry = i;
    end
    if (entry < 0) $fatal(1, "MISMATCH timed-out write-back left no quarantine entry");

    // A later miss finds the quarantine, not the retired entry
    reads_before = int'(u_mem.reads_done);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    wait_idle();
    if (int'(u_mem.reads_done) != reads_before) begin
      $fatal(1, "MISMATCH a quarantined line was read from memory");
    end

    // Late response, then every entry and ID is free
    while (cycle - start < STALL) @(posedge clk);
    while (u_dut.mif_busy && (cycle - start < 2 * STALL)) @(posedge clk);
    if (u_dut.mif_busy) begin
      $fatal(1, "MISMATCH memory interface busy %0d cycles after the flush: rd %0b wbb %0b wr %0b amo %0b",
             cycle - start, u_dut.u_mif.rd_busy, u_dut.u_mif.wbb_busy, u_dut.u_mif.wr_busy,
             u_dut.u_mif.amo_busy);
    end
    if ((u_dut.u_mif.u_wbb.data_free_count != u_dut.u_mif.u_wbb.DATA_FULL) ||
        (u_dut.u_mif.u_wbb.meta_free_count != u_dut.u_mif.u_wbb.META_FULL)) begin
      $fatal(1, "MISMATCH free WBB entries %0d data, %0d metadata after the late response",
             u_dut.u_mif.u_wbb.data_free_count, u_dut.u_mif.u_wbb.meta_free_count);
    end
    $display("wb timeout: flush, barrier and miss done in %0d cycles, idle after %0d, response held %0d",
             took, cycle - start, STALL);
    cfg_timeout = 16'd0;
    u_mem.clear_injections();
    clear_quarantine(16'(1) << entry, 1'b0);
    quar_lines.delete(a[39:7]);
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    wait_idle();
  endtask

  // ===========================================================================
  // Staging RAM errors
  // ===========================================================================

`define THB_STG u_dut
  `include "thb_l2_staging_backdoor.svh"
`undef THB_STG

  int staging_row;
  int staging_slot;

  // Records of one source whose identifier, severity and address match
  function automatic int heard_staging(logic [3:0] source, logic [7:0] ram, bit uncorrected,
                                       logic [39:0] a, int lsb);
    int n;
    n = 0;
    foreach (evt_heard[i]) begin
      if ((evt_heard[i][`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == source) &&
          (evt_heard[i][`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] == ram) &&
          (evt_heard[i][`THB_EVT_SEV] == uncorrected) &&
          ((evt_addr(evt_heard[i]) >> lsb) == (a >> lsb))) begin
        n++;
      end
    end
    return n;
  endfunction

  // WBB line table: one flipped bit is corrected in every record that names
  // the line, and two flipped bits are a fatal record with the row. The
  // write-back itself never depends on the table.
  task automatic case_staging_line_table(bit two);
    /*verilator no_inline_task*/
    logic [39:0] d;
    int records;
    $display("case: WBB line table, %0d flipped bits", two ? 2 : 1);
    evt_heard.delete();
    evt_listen = 1'b1;
    d = make_addr(two ? 21'h7C21 : 21'h7C11, two ? 9'd316 : 9'd315, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, d);
    wait_idle();
    wait_cycles(50);
    flip_double(d + 40'd72);
    error_chunks[d[39:6]+34'd1] = 1'b1;
    fork
      staging_line_arm(1'b0, d[39:7], 5, two ? 21 : -1, staging_row);
    join_none
    for (int t = 0; t < 20; t++) begin
      read(t % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, make_addr(21'h7D40 + 21'(t), d[18:10],
                                                                  1'b0, 7'd0));
    end
    wait fork;
    wait_idle();
    wait_cycles(200);
    if (!u_mem.backdoor_get_poison(d + 40'd72)) begin
      $fatal(1, "MISMATCH the write-back of %h carried no poison", d + 40'd72);
    end
    if (!two) begin
      records = heard_staging(`THB_EVT_TRANSIT, `THB_TRAM_L2_OTHER, 1'b0, d, 7);
      if ((records == 0) || (records != heard_source(`THB_EVT_TRANSIT)) ||
          (heard_count(`THB_EVT_L2_DATA, d, 7) != 1)) begin
        show_heard();
        $fatal(1, "MISMATCH line table single-bit: %0d corrected records at %h, %0d data records",
               records, d, heard_count(`THB_EVT_L2_DATA, d, 7));
      end
    end else begin
      records = heard_staging(`THB_EVT_FATAL, `THB_TRAM_L2_OTHER, 1'b1, 40'(staging_row), 0);
      if ((records == 0) || (records != heard_source(`THB_EVT_FATAL)) ||
          (heard_count(`THB_EVT_L2_DATA, 40'd0, 0) != 1)) begin
        show_heard();
        $fatal(1, "MISMATCH line table double-bit: %0d fatal records at row %0d, %0d data records",
               records, staging_row, heard_count(`THB_EVT_L2_DATA, 40'd0, 0));
      end
    end
    $display("line table: %0d records of row %0d", records, staging_row);
    staging_line_flip(1'b0, staging_row, 5, two ? 21 : -1);
    error_chunks.delete(d[39:6] + 34'd1);
    u_mem.backdoor_set_poison(d + 40'd72, 1'b0);
    evt_listen = 1'b0;
  endtask

  // Eviction beat queue: the first beat of a compressed block leaves the
  // queue with one or two flipped bits in its first data word. One bit is
  // corrected and the block is stored as the reference encodes it. Two bits
  // poison the word, so the block is stored raw with that sector poisoned
  // and a later read of it gets an error.
  task automatic case_staging_evict_queue(bit two);
    logic [39:0] a;
    zblock_t blk;
    $display("case: eviction beat queue, %0d flipped bits", two ? 2 : 1);
    a = block_addr(0, two ? 25 : 24, two ? 9'd72 : 9'd71);

    // Small offsets from one D32F pattern, so the block compresses and no
    // two beats are equal
    blk = '0;
    for (int p = 0; p < pixel_count(surfaces[0].format); p++) begin
      set_raster(blk, surfaces[0].format, p, longint'(32'h3F00_0000 + 32'(p)));
    end
    issue(0, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a, blk, {256{1'b1}});
    wait_idle();
    evt_heard.delete();
    evt_listen = 1'b1;
    fork
      staging_beats_flip(0, 3, two ? 17 : -1);
    join_none
    maint_run(`THB_MAINT_FLUSH_RANGE, a, a + 40'd256, 0, "staging flush");
    wait fork;
    flush_codes();
    wait_idle();
    wait_cycles(100);
    if ((heard_staging(`THB_EVT_TRANSIT, `THB_TRAM_L2_EVICT_QUEUE, two, a, 7) != 1) ||
        (heard_source(`THB_EVT_TRANSIT) != 1)) begin
      show_heard();
      $fatal(1, "MISMATCH eviction queue: %0d records, expected one at %h", heard_source(
             `THB_EVT_TRANSIT), a);
    end
    if (!two) begin
      check_stored(a);
    end else begin
      if (memory_code(a) !== `THB_ZCODE_RAW) begin
        $fatal(1, "MISMATCH block %h with a poisoned word stored with code %0d", a, memory_code(a));
      end
      if (!u_mem.backdoor_get_poison(a)) begin
        $fatal(1, "MISMATCH block %h stored raw without poison on its first sector", a);
      end
      error_chunks[a[39:6]] = 1'b1;
      read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
      wait_idle();
    end
    evt_listen = 1'b0;
  endtask

  // Fill payload staging: a flipped bit in sector 0 of a staged raw block
  // fails its parity, so the block is poisoned whole and logged once
  task automatic case_staging_fill_payload();
    /*verilator no_inline_task*/
    logic [39:0] b;
    logic [3:0] code;
    $display("case: fill payload staging, one flipped bit");
    b = block_addr(2, 29, 9'd93);
    code = store_encoded(b, random_data());
    evt_heard.delete();
    evt_listen = 1'b1;
    error_blocks[b] = 1'b1;
    fork
      staging_payload_flip(40, -1, staging_slot);
    join_none
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, b);
    wait fork;
    wait_idle();
    wait_cycles(40);
    if ((heard_staging(`THB_EVT_TRANSIT, `THB_TRAM_L2_FILL_PAYLOAD, 1'b1, b, 8) != 1) ||
        (heard_source(`THB_EVT_TRANSIT) != 1) || (heard_source(`THB_EVT_DECOMP) != 0)) begin
      show_heard();
      $fatal(1, "MISMATCH fill payload: %0d transit records, expected one at %h (code %0d)",
             heard_source(`THB_EVT_TRANSIT), b, code);
    end
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, b + 40'd128);
    wait_idle();
    evt_listen = 1'b0;
  endtask

  // Double-bit data error in a dirty line: every read of the word fails, and
  // the write-back carries the poison
  task automatic case_data_double_dirty();
    /*verilator no_inline_task*/
    logic [39:0] d;
    logic [39:0] b;
    logic [63:0] word;
    logic [71:0] stored;
    int ue_before;
    int found;
    $display("case: double-bit data error in a dirty line");
    d = make_addr(21'h7500, 9'd303, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, d);
    wait_idle();
    wait_cycles(50);
    // Find the first word of the line among the rows of set 303 (rows 2424
    // to 2431), in bank 0 for an even way and bank 2 for an odd one
    for (int i = 0; i < 8; i++) word[i*8+:8] = image_read(d + 40'(i));
    found = 0;
    for (int row = 2424; row < 2432; row++) begin
      for (int bank = 0; bank < 4; bank += 2) begin
        stored = peek(bank, 0, row);
        if (stored[63:0] == word) begin
          stored[3]  = !stored[3];
          stored[40] = !stored[40];
          poke(bank, 0, row, stored);
          found++;
        end
      end
    end
    if (found != 1) $fatal(1, "MISMATCH first word of %h found %0d times in set 303", d, found);
    ue_before = data_ue_events;
    error_chunks[d[39:6]] = 1'b1;
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d);
    wait_idle();
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d + 64);
    wait_idle();
    if (data_ue_events != ue_before + 2) begin
      $fatal(1, "MISMATCH %0d uncorrected data events, expected 2", data_ue_events - ue_before);
    end

    // Evicted, the line leaves with the word poisoned
    for (int t = 0; t < 20; t++) begin
      b = make_addr(21'h7600 + 21'(t), 9'd303, 1'b0, 7'd0);
      read(t % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, b);
    end
    wait_idle();
    wait_cycles(200);
    if (!u_mem.poison_memory.exists(d >> 3) || !u_mem.poison_memory[d>>3]) begin
      $fatal(1, "MISMATCH the write-back of %h carried no poison", d);
    end
    // The refetched word comes back with RPOISON, so its read must fail
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d);
    wait_idle();

    // A whole-line write clears the poison
    error_chunks.delete(d[39:6]);
    write_full(6, `THB_MTYPE_AGENT, `THB_SIZE_128, d);
    read(7, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d);
    wait_idle();
  endtask

  // Double-bit data error in a clean line: the reader gets memory's data, the
  // sector is read from memory again into its way, and the event is corrected
  task automatic case_data_double_clean();
    /*verilator no_inline_task*/
    logic [39:0] d;
    logic [63:0] word;
    logic [71:0] stored;
    logic [71:0] original;
    int ue_before;
    int ce_before;
    int reads_before;
    int found;
    int found_bank;
    int found_row;
    $display("case: double-bit data error in a clean line");
    d = make_addr(21'h7800, 9'd305, 1'b0, 7'd0);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, d);
    wait_idle();
    wait_cycles(50);
    // First word of the line among the rows of set 305 (rows 2440 to 2447)
    for (int i = 0; i < 8; i++) word[i*8+:8] = image_read(d + 40'(i));
    found = 0;
    found_bank = 0;
    found_row = 0;
    for (int row = 2440; row < 2448; row++) begin
      for (int bank = 0; bank < 4; bank += 2) begin
        stored = peek(bank, 0, row);
        if (stored[63:0] == word) begin
          original = stored;
          stored[5]  = !stored[5];
          stored[50] = !stored[50];
          poke(bank, 0, row, stored);
          found_bank = bank;
          found_row = row;
          found++;
        end
      end
    end
    if (found != 1) $fatal(1, "MISMATCH first word of %h found %0d times in set 305", d, found);
    ue_before = data_ue_events;
    ce_before = data_ce_events;
    reads_before = int'(u_mem.reads_done);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, d);
    wait_idle();
    if (data_ue_events != ue_before) begin
      $fatal(1, "MISMATCH %0d uncorrected data events for a clean line", data_ue_events - ue_before);
    end
    if (data_ce_events != ce_before + 1) begin
      $fatal(1, "MISMATCH %0d corrected data events, expected 1", data_ce_events - ce_before);
    end
    if (int'(u_mem.reads_done) == reads_before) begin
      $fatal(1, "MISMATCH the clean line %h was not read from memory again", d);
    end
    if (peek(found_bank, 0, found_row) !== original) begin
      $fatal(1, "MISMATCH the refetched word of %h is not the word written by its fill", d);
    end

    // The line hits again with no error and no event
    reads_before = int'(u_mem.reads_done);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d);
    wait_idle();
    if ((int'(u_mem.reads_done) != reads_before) || (data_ce_events != ce_before + 1)) begin
      $fatal(1, "MISMATCH the refetched line %h missed or logged again", d);
    end
  endtask

  // Many refetches at once. A clean line has a double-bit word in each half.
  // A read of the second half refetches it, and while memory holds the
  // refetch back, reads of the whole line join its fill. They replay back
  // to back when it lands, and every replay finds the bad word of the first
  // half. The replays hold the tag pipeline, so the refetches wait in their
  // queue, which must take them all. No read may get an error.
  int refetch_depth_max;
  always @(posedge clk) begin
    if (rst_n && (int'(u_dut.u_out.u_refetch.count) > refetch_depth_max)) begin
      refetch_depth_max = int'(u_dut.u_out.u_refetch.count);
    end
  end

  task automatic case_refetch_queue_full();
    /*verilator no_inline_task*/
    localparam int READERS = 32;
    logic [39:0] d;
    int ue_before;
    int ce_before;
    $display("case: refetch of a clean half by many replayed reads");
    d = make_addr(21'h7C00, 9'd370, 1'b0, 7'd0);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, d);
    wait_idle();
    wait_cycles(50);
    flip_double(d);
    flip_double(d + 40'd64);

    ue_before = data_ue_events;
    ce_before = data_ce_events;
    u_mem.hold_channel("r", 1'b1);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d + 40'd64);
    wait_cycles(100);
    for (int k = 0; k < READERS; k++) read(k % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, d);
    wait_cycles(300);
    refetch_depth_max = 0;
    u_mem.hold_channel("r", 1'b0);
    wait_idle();
    $display("refetch queue held at most %0d reads", refetch_depth_max);
    if (data_ue_events != ue_before) begin
      $fatal(1, "MISMATCH %0d uncorrected data events for a clean line",
             data_ue_events - ue_before);
    end
    if (data_ce_events < ce_before + 2) begin
      $fatal(1, "MISMATCH %0d corrected data events for the two bad words of %h",
             data_ce_events - ce_before, d);
    end
    if (refetch_depth_max <= 4) begin
      $fatal(1, "MISMATCH the refetch queue held at most %0d reads", refetch_depth_max);
    end
  endtask

  // A read refetched for a double-bit word in a clean sector must not return
  // a store of its own cluster accepted after it. The store covers the bad
  // word and is decided while the read's beat is in flight, so the sector is
  // dirty with the newer bytes when the read is replayed.
  task automatic case_refetch_younger_write();
    /*verilator no_inline_task*/
    logic [39:0] d;
    int ue_before;
    int ce_before;
    $display("case: refetched read with a younger store to the word");
    d = make_addr(21'h7C01, 9'd371, 1'b0, 7'd0);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, d);
    wait_idle();
    wait_cycles(50);
    flip_double(d);

    ue_before = data_ue_events;
    ce_before = data_ce_events;
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d);
    issue(1, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, d, random_data(), 256'hFF);
    // A read after the store, while the refetch reads memory, sees the store
    wait_cycles(20);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d);
    wait_idle();
    if (data_ue_events != ue_before) begin
      $fatal(1, "MISMATCH %0d uncorrected data events for a clean line",
             data_ue_events - ue_before);
    end
    if (data_ce_events != ce_before + 1) begin
      $fatal(1, "MISMATCH %0d corrected data events, expected 1", data_ce_events - ce_before);
    end

    // Later reads see the store
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, d);
    wait_idle();
  endtask

  // Poisoned granules from memory: a cached line keeps the poison of its
  // sector and an uncached read fails on its chunk, while the other chunk of
  // each line is served. A whole-line write clears the cached poison.
  task automatic case_poison_fill();
    /*verilator no_inline_task*/
    logic [39:0] p;
    logic [39:0] q;
    int events_before;
    $display("case: poisoned fills, cached and uncached");
    p = make_addr(21'h7A00, 9'd350, 1'b0, 7'd0);
    q = make_addr(21'h7A01, 9'd351, 1'b0, 7'd0);
    events_before = poison_ue_events;
    u_mem.backdoor_set_poison(p + 40'd24, 1'b1);
    u_mem.backdoor_set_poison(q + 40'd64 + 40'd40, 1'b1);
    error_chunks[p[39:6]] = 1'b1;
    error_chunks[q[39:6]+34'd1] = 1'b1;

    // Cached line: miss and hit of the poisoned chunk, then the other chunk
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, p);
    wait_idle();
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, p + 40'd64);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, p);
    wait_idle();

    // Uncached reads of both chunks
    read(3, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_64, q + 40'd64);
    read(4, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_64, q);
    wait_idle();
    if (poison_ue_events != events_before + 2) begin
      $fatal(1, "MISMATCH %0d poison read events, expected 2", poison_ue_events - events_before);
    end

    // A whole-line write clears the poison of the cached copy
    error_chunks.delete(p[39:6]);
    write_full(5, `THB_MTYPE_AGENT, `THB_SIZE_128, p);
    read(6, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, p);
    wait_idle();
    u_mem.backdoor_set_poison(p + 40'd24, 1'b0);
    u_mem.backdoor_set_poison(q + 40'd64 + 40'd40, 1'b0);
    error_chunks.delete(q[39:6] + 34'd1);
  endtask

  // ===========================================================================
  // Error record cases
  // ===========================================================================

  // Every record of the slice while a case listens
  bit                    evt_listen = 1'b0;
  logic [`THB_EVT_W-1:0] evt_heard        [$];

  always @(posedge clk) begin
    if (rst_n && evt_listen && m_evt_valid) evt_heard.push_back(m_evt_data);
  end

  function automatic logic [39:0] evt_addr(logic [`THB_EVT_W-1:0] r);
    return r[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB];
  endfunction

  // Records heard of one source whose address matches from bit lsb up
  function automatic int heard_count(logic [3:0] source, logic [39:0] a, int lsb);
    int n;
    n = 0;
    foreach (evt_heard[i]) begin
      if ((evt_heard[i][`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == source) &&
          ((evt_addr(evt_heard[i]) >> lsb) == (a >> lsb))) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int heard_source(logic [3:0] source);
    int n;
    n = 0;
    foreach (evt_heard[i]) if (evt_heard[i][`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == source) n++;
    return n;
  endfunction

  function automatic int heard_uncorrected(logic [3:0] source);
    int n;
    n = 0;
    foreach (evt_heard[i]) begin
      if ((evt_heard[i][`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == source) &&
          (evt_heard[i][`THB_EVT_SEV] == `THB_EVT_SEV_UNCORRECTED)) begin
        n++;
      end
    end
    return n;
  endfunction

  task automatic show_heard();
    foreach (evt_heard[i]) begin
      $display("record: source %0d address %h uncorrected %0b",
               evt_heard[i][`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB], evt_addr(evt_heard[i]),
               evt_heard[i][`THB_EVT_SEV]);
    end
  endtask

  // Reserved codes in memory for blocks whose metadata is not cached. Every
  // read of such a block fails, and every failed decode is one uncorrected
  // decompressor record at the block address. A block whose payload comes
  // back poisoned fails its decode too, but is logged once, as RPOISON, and
  // a block whose code is POISON is not logged again.
  task automatic case_decomp_errors();
    /*verilator no_inline_task*/
    localparam int BLOCKS = 6;
    logic [39:0] a[BLOCKS];
    logic [39:0] b;
    logic [39:0] p;
    logic [3:0] code;
    $display("case: reserved codes and a poisoned payload of compressed blocks");
    evt_heard.delete();
    evt_listen = 1'b1;
    for (int n = 0; n < BLOCKS; n++) begin
      a[n] = block_addr(2, 26, 9'(60 + 7 * n));
      preset_code(a[n], 4'h8 + 4'(n));
      error_blocks[a[n]] = 1'b1;
    end

    // All reads in flight together, so the failures meet in the event queue
    for (int n = 0; n < BLOCKS; n++) begin
      if (n % 2 == 1) read(n, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a[n]);
      else read(n, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a[n] + ((n == 2) ? 40'd128 : 40'd0));
    end
    wait_idle();
    wait_cycles(40);
    for (int n = 0; n < BLOCKS; n++) begin
      if (heard_count(`THB_EVT_DECOMP, a[n], 8) != 1) begin
        show_heard();
        $fatal(1, "MISMATCH %0d decompressor records for block %h with code %0d, expected 1",
               heard_count(`THB_EVT_DECOMP, a[n], 8), a[n], 8 + n);
      end
    end
    foreach (evt_heard[i]) begin
      if ((evt_heard[i][`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == `THB_EVT_DECOMP) &&
          (evt_heard[i][`THB_EVT_SEV] != `THB_EVT_SEV_UNCORRECTED ||
           evt_addr(evt_heard[i]) != {evt_addr(evt_heard[i])[39:8], 8'd0})) begin
        $fatal(1, "MISMATCH decompressor record %h is not uncorrected at a block address",
               evt_heard[i]);
      end
    end

    // The failed block is installed with every sector poisoned, so a second
    // read fails from the poison and adds no record
    read(7, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a[0] + 40'd128);
    wait_idle();
    wait_cycles(40);
    if (heard_count(`THB_EVT_DECOMP, a[0], 8) != 1) begin
      show_heard();
      $fatal(1, "MISMATCH %0d decompressor records after a second read of %h, expected 1",
             heard_count(`THB_EVT_DECOMP, a[0], 8), a[0]);
    end

    // A coded block whose payload is poisoned in memory, and a block of the
    // same metadata line whose code is POISON, both set before the line is read
    b = block_addr(2, 27, 9'd90);
    p = block_addr(2, 27, 9'd95);
    code = store_encoded(b, constant_block(2, 64'h0012_3456));
    if (code == `THB_ZCODE_RAW) $fatal(1, "MISMATCH constant block %h stored raw", b);
    u_mem.backdoor_set_poison(b, 1'b1);
    error_blocks[b] = 1'b1;
    preset_code(p, `THB_ZCODE_POISON);
    error_blocks[p] = 1'b1;
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, b);
    wait_idle();
    wait_cycles(40);
    if ((heard_count(`THB_EVT_POISON_READ, b, 8) != 1) || (heard_count(`THB_EVT_DECOMP, b, 8) != 0))
        begin
      show_heard();
      $fatal(1, "MISMATCH poisoned payload of %h: %0d poison and %0d decompressor records", b,
             heard_count(`THB_EVT_POISON_READ, b, 8), heard_count(`THB_EVT_DECOMP, b, 8));
    end

    // A POISON code was logged when it was set, so its block fails with no
    // record of its own
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, p + 40'd128);
    wait_idle();
    wait_cycles(40);
    if (heard_count(`THB_EVT_DECOMP, p, 8) != 0) begin
      show_heard();
      $fatal(1, "MISMATCH block %h with a POISON code has a decompressor record", p);
    end

    if (heard_source(`THB_EVT_DECOMP) != BLOCKS) begin
      show_heard();
      $fatal(1, "MISMATCH %0d decompressor records, expected %0d", heard_source(`THB_EVT_DECOMP),
             BLOCKS);
    end
    $display("decompressor records %0d, poison records %0d", heard_source(`THB_EVT_DECOMP),
             heard_source(`THB_EVT_POISON_READ));
    u_mem.backdoor_set_poison(b, 1'b0);
    evt_listen = 1'b0;
  endtask

  // Write-back of a dirty line with a double-bit word that no read found: one
  // uncorrected record at the line. A dirty line whose sector came poisoned
  // from memory is written back poisoned with no record of its own.
  task automatic case_wbb_line_records();
    /*verilator no_inline_task*/
    logic [39:0] d;
    logic [39:0] p;
    logic [255:0] mask;
    $display("case: write-back records carry their line");
    evt_heard.delete();
    evt_listen = 1'b1;
    d = make_addr(21'h7C00, 9'd313, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, d);
    wait_idle();
    wait_cycles(50);
    flip_double(d + 40'd72);
    error_chunks[d[39:6]+34'd1] = 1'b1;
    for (int t = 0; t < 20; t++) begin
      read(t % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, make_addr(21'h7D00 + 21'(t), 9'd313, 1'b0,
                                                                  7'd0));
    end
    wait_idle();
    wait_cycles(200);
    if (!u_mem.backdoor_get_poison(d + 40'd72)) begin
      $fatal(1, "MISMATCH the write-back of %h carried no poison", d + 40'd72);
    end
    if ((heard_source(`THB_EVT_L2_DATA) != 1) || (heard_count(`THB_EVT_L2_DATA, d, 7) != 1) ||
        (heard_uncorrected(`THB_EVT_L2_DATA) != 1)) begin
      show_heard();
      $fatal(1, "MISMATCH write-back of %h: %0d data records, %0d at its line, expected one", d,
             heard_source(`THB_EVT_L2_DATA), heard_count(`THB_EVT_L2_DATA, d, 7));
    end

    // A sector filled poisoned, then written in part, keeps its poison
    evt_heard.delete();
    p = make_addr(21'h7C01, 9'd314, 1'b0, 7'd0);
    u_mem.backdoor_set_poison(p + 40'd24, 1'b1);
    error_chunks[p[39:6]] = 1'b1;
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, p);
    wait_idle();
    mask = '0;
    mask[3:0] = 4'hf;
    issue(1, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, p, random_data(), mask);
    wait_idle();
    for (int t = 0; t < 20; t++) begin
      read(t % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, make_addr(21'h7E00 + 21'(t), 9'd314, 1'b0,
                                                                  7'd0));
    end
    wait_idle();
    wait_cycles(200);
    if (!u_mem.backdoor_get_poison(p + 40'd24)) begin
      $fatal(1, "MISMATCH the write-back of %h carried no poison", p + 40'd24);
    end
    if ((heard_source(`THB_EVT_L2_DATA) != 0) || (heard_source(`THB_EVT_POISON_READ) != 1)) begin
      show_heard();
      $fatal(1, "MISMATCH poisoned sector of %h: %0d data and %0d poison records, expected 0 and 1",
             p, heard_source(`THB_EVT_L2_DATA), heard_source(`THB_EVT_POISON_READ));
    end
    error_chunks.delete(d[39:6] + 34'd1);
    error_chunks.delete(p[39:6]);
    u_mem.backdoor_set_poison(d + 40'd72, 1'b0);
    u_mem.backdoor_set_poison(p + 40'd24, 1'b0);
    evt_listen = 1'b0;
  endtask

  // A double-bit word in each line of a dirty managed pair. In the clean
  // line the reader gets memory's data from a fresh decode of the block, the
  // pair stays resident and the dirty line keeps its bytes. In the dirty
  // line the reader gets an error, and the block is stored raw with the
  // word poisoned.
  task automatic case_managed_double();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] c;
    zblock_t blk;
    logic [3:0] code;
    int ue_before;
    int ce_before;
    $display("case: double-bit words in a dirty managed pair");
    a = block_addr(2, 28, 9'd120);
    // A depth ramp encodes as a plane and has no repeated word
    blk = '0;
    for (int p = 0; p < pixel_count(surfaces[2].format); p++) begin
      set_raster(blk, surfaces[2].format, p, 64'(24'h10_0000 + 24'(p * 37)));
    end
    code = store_encoded(a, blk);
    if (code == `THB_ZCODE_RAW) $fatal(1, "MISMATCH ramp block %h stored raw", a);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a + 40'd128);
    wait_idle();
    wait_cycles(50);

    // Clean line
    ue_before = data_ue_events;
    ce_before = data_ce_events;
    flip_double(a + 40'd128);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 40'd128);
    wait_idle();
    if (data_ue_events != ue_before || data_ce_events != ce_before + 1) begin
      $fatal(1, "MISMATCH clean line of %h: %0d uncorrected and %0d corrected records", a,
             data_ue_events - ue_before, data_ce_events - ce_before);
    end
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();

    // Dirty line
    c = a + 40'd8;
    flip_double(c);
    error_chunks[c[39:6]] = 1'b1;
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();
    if (data_ue_events != ue_before + 1) begin
      $fatal(1, "MISMATCH dirty line of %h: %0d uncorrected records, expected 1", a,
             data_ue_events - ue_before);
    end
    maint_run(`THB_MAINT_FLUSH_RANGE, a, a + 40'd256, 0, "flush of the managed pair");
    if (memory_code(a) != `THB_ZCODE_RAW) begin
      $fatal(1, "MISMATCH block %h with a poisoned word stored with code %0d", a, memory_code(a));
    end
    if (!u_mem.backdoor_get_poison(c)) $fatal(1, "MISMATCH the write-back of %h carried no poison", c);
    for (int i = 0; i < 256; i++) begin
      if ((i / 32 != 0) && (u_mem.backdoor_read(a + 40'(i)) !== image[a+40'(i)])) begin
        $fatal(1, "MISMATCH byte %h of the flushed block holds %h, expected %h", a + 40'(i),
               u_mem.backdoor_read(a + 40'(i)), image[a+40'(i)]);
      end
    end
    read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    read(6, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 40'd128);
    wait_idle();
    error_chunks.delete(c[39:6]);
    u_mem.backdoor_set_poison(c, 1'b0);
  endtask

  // A managed block stored as a plane, its line 0 written whole, so the pair
  // is dirty and line 1 is as memory holds it. The read of line 1 waits for
  // the pair fill, which the write's acknowledgement does not.
  task automatic dirty_ramp_pair(logic [39:0] a, int step);
    zblock_t blk;
    logic [3:0] code;
    blk = '0;
    for (int p = 0; p < pixel_count(surfaces[2].format); p++) begin
      set_raster(blk, surfaces[2].format, p, 64'(24'h20_0000 + 24'(p * step)));
    end
    code = store_encoded(a, blk);
    if (code == `THB_ZCODE_RAW) $fatal(1, "MISMATCH ramp block %h stored raw", a);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a + 40'd128);
    wait_idle();
    wait_cycles(50);
  endtask

  // Refetch of the clean line of a dirty pair with a write to the dirty line
  // waiting on it. The fill writes the refetched line only, so the dirty line
  // keeps the whole-line write and takes the waiting one, and the flushed
  // block decodes to the model's bytes.
  task automatic case_refetch_fetched_only();
    /*verilator no_inline_task*/
    logic [39:0] a;
    int ue_before;
    int ce_before;
    $display("case: refetch fill writes the refetched line only");
    a = block_addr(2, 29, 9'd121);
    dirty_ramp_pair(a, 41);
    ue_before = data_ue_events;
    ce_before = data_ce_events;
    flip_double(a + 40'd192);
    u_mem.hold_channel("r", 1'b1);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 40'd192);
    wait_cycles(100);
    write_partial(2, `THB_MTYPE_AGENT, `THB_SIZE_64, a + 40'd64);
    wait_cycles(100);
    u_mem.hold_channel("r", 1'b0);
    wait_idle();
    if (data_ue_events != ue_before || data_ce_events != ce_before + 1) begin
      $fatal(1, "MISMATCH refetched line of %h: %0d uncorrected and %0d corrected records", a,
             data_ue_events - ue_before, data_ce_events - ce_before);
    end
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
    maint_run(`THB_MAINT_FLUSH_RANGE, a, a + 40'd256, 0, "flush of the refetched pair");
    maint_run(`THB_MAINT_INVAL_RANGE, a, a + 40'd256, 0, "invalidate of the refetched pair");
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
  endtask

  // While one line of a pair is refetched, requests to the other line join
  // the refetch tracker. A write and a read of the dirty line wait for the
  // fill, and the read returns the write.
  task automatic case_refetch_pair_join();
    /*verilator no_inline_task*/
    logic [39:0] a;
    longint reads_before;
    int ue_before;
    int ce_before;
    $display("case: the other line of a refetched pair joins the refetch");
    a = block_addr(2, 30, 9'd122);
    dirty_ramp_pair(a, 43);
    ce_before = data_ce_events;
    flip_double(a + 40'd128);
    u_mem.hold_channel("r", 1'b1);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 40'd128);
    wait_cycles(100);
    reads_before = reads_done[3];
    write_partial(2, `THB_MTYPE_AGENT, `THB_SIZE_64, a);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_cycles(200);
    if (reads_done[3] != reads_before) begin
      $fatal(1, "MISMATCH a read of line 0 of %h was answered while line 1 was refetched", a);
    end
    u_mem.hold_channel("r", 1'b0);
    wait_idle();
    if (data_ce_events != ce_before + 1) begin
      $fatal(1, "MISMATCH refetched line of %h: %0d corrected records", a,
             data_ce_events - ce_before);
    end

    // The dirty line keeps its written mark, so its own double-bit word fails
    ue_before = data_ue_events;
    flip_double(a + 40'd8);
    error_chunks[a[39:6]] = 1'b1;
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();
    error_chunks.delete(a[39:6]);
    if (data_ue_events != ue_before + 1) begin
      $fatal(1, "MISMATCH dirty line of %h: %0d uncorrected records, expected 1", a,
             data_ue_events - ue_before);
    end
  endtask

  // Double-bit tag error: the entry is dropped, never replayed as decoded, and
  // the set is quarantined. A line still in the set is served, the lost dirty
  // line and every other line that must come from memory fail.
  task automatic case_tag_double();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] b;
    logic [39:0] c;
    int entry;
    int ue_before;
    int reads_before;
    logic [`THB_TE_CODED_W-1:0] entry_before;
    logic [`THB_TE_CODED_W-1:0] entry_after;
    $display("case: double-bit tag error, set quarantine");
    // Way 0 of set 240 is in bank 0, row 60, and holds the line of the
    // single-bit case
    a = make_addr(21'h6000, 9'd240, 1'b0, 7'd0);
    b = make_addr(21'h6001, 9'd240, 1'b1, 7'd0);
    c = make_addr(21'h6002, 9'd240, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    write_full(1, `THB_MTYPE_AGENT, `THB_SIZE_128, b);
    wait_idle();
    if (u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[60][`THB_TE_VALID_MSB:`THB_TE_VALID_LSB] == 4'd0) begin
      $fatal(1, "MISMATCH way 0 of set 240 does not hold the line");
    end
    ue_before = tag_ue_events;
    entry_before = u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[60];
    u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[60][5] =
        !u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[60][5];
    u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[60][9] =
        !u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[60][9];
    quar_lines[a[39:7]] = 1'b1;
    reads_before = int'(u_mem.reads_done);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();
    if (tag_ue_events != ue_before + 1) begin
      $fatal(1, "MISMATCH %0d uncorrected tag events, expected 1", tag_ue_events - ue_before);
    end
    if (int'(u_mem.reads_done) != reads_before) begin
      $fatal(1, "MISMATCH a line of the quarantined set was read from memory");
    end
    // The decoder's guess names another line, which must never become resident
    entry_after = u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[60];
    if (entry_after[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB] != 4'd0 &&
        entry_after[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB] != entry_before[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB]) begin
      $fatal(1, "MISMATCH the decoded entry %h was kept", entry_after);
    end
    entry = -1;
    for (int i = 0; i < 16; i++) begin
      if (m_quar_valid[i]) begin
        if (entry >= 0) $fatal(1, "MISMATCH more than one quarantine entry");
        entry = i;
      end
    end
    if (entry < 0) $fatal(1, "MISMATCH double-bit tag error left no quarantine entry");
    if (!m_quar_entry[entry*35] || m_quar_entry[entry*35+1] ||
        m_quar_entry[entry*35+2+3+:9] != 9'd240) begin
      $fatal(1, "MISMATCH quarantine entry %h, expected set 240", m_quar_entry[entry*35+:35]);
    end

    // The other line of the set still hits, a line not in the cache fails
    quar_lines[c[39:7]] = 1'b1;
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, b);
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, c);
    read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 64);
    wait_idle();

    // Cleared, the lost line is written whole again so memory and model agree
    clear_quarantine(16'(1) << entry, 1'b0);
    quar_lines.delete(a[39:7]);
    quar_lines.delete(c[39:7]);
    write_full(6, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    read(7, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, c);
    wait_idle();
  endtask

  // Index of the one quarantine entry, which must name the set
  function automatic int quarantine_set_entry(logic [8:0] set);
    int entry;
    entry = -1;
    for (int i = 0; i < 16; i++) begin
      if (m_quar_valid[i]) begin
        if (entry >= 0) $fatal(1, "MISMATCH more than one quarantine entry");
        entry = i;
      end
    end
    if (entry < 0) $fatal(1, "MISMATCH double-bit tag error left no quarantine entry");
    if (!m_quar_entry[entry*35] || m_quar_entry[entry*35+2+3+:9] != set) begin
      $fatal(1, "MISMATCH quarantine entry %h, expected set %0d", m_quar_entry[entry*35+:35], set);
    end
    return entry;
  endfunction

  // Entries of set 250, for the case below
  logic [`THB_TE_CODED_W-1:0] set250_entry[16];
  for (genvar w = 0; w < 16; w++) begin : gen_set250
    assign set250_entry[w] = u_dut.u_tag.u_ram.gen_bank[0].gen_way[w].u_ram.mem_reg[62];
  end

  // The tracker of a pending way still fills it after a double-bit error
  // drops the entry, so a miss of the quarantined set must not take the way.
  // Set 250 sits in bank 0, row 62.
  task automatic case_tag_double_pending();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] c;
    logic [39:0] d;
    logic [`THB_TE_CODED_W-1:0] entry_now;
    int entry;
    int ue_before;
    int waited;
    $display("case: double-bit tag error in a pending entry");
    a = make_addr(21'h6100, 9'd250, 1'b0, 7'd0);
    c = make_addr(21'h6101, 9'd250, 1'b0, 7'd0);
    d = make_addr(21'h6102, 9'd250, 1'b1, 7'd0);
    ue_before = tag_ue_events;
    u_mem.hold_channel("r", 1'b1);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    waited = 0;
    while (!u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[62][`THB_TE_PENDING] &&
           (waited < 400)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 400) $fatal(1, "MISMATCH the miss of set 250 left way 0 not pending");
    repeat (10) @(posedge clk);
    @(negedge clk);
    u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[62][5] =
        !u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[62][5];
    u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[62][9] =
        !u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[62][9];

    // A whole-line write would take the dropped way without a fill
    quar_write_lines[c[39:7]] = 1'b1;
    quar_lines[c[39:7]] = 1'b1;
    quar_lines[d[39:7]] = 1'b1;
    write_full(2, `THB_MTYPE_AGENT, `THB_SIZE_128, c);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d);
    repeat (300) @(posedge clk);
    u_mem.hold_channel("r", 1'b0);
    wait_idle();
    if (tag_ue_events != ue_before + 1) begin
      $fatal(1, "MISMATCH %0d uncorrected tag events, expected 1", tag_ue_events - ue_before);
    end
    entry = quarantine_set_entry(9'd250);

    // The fill closed its own way, and no way of the set holds the write
    entry_now = u_dut.u_tag.u_ram.gen_bank[0].gen_way[0].u_ram.mem_reg[62];
    if (entry_now[`THB_TE_PENDING] || entry_now[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB] == 4'd0 ||
        entry_now[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB] != {a[39:19], a[7]}) begin
      $fatal(1, "MISMATCH way 0 of set 250 holds %h, not the filled line", entry_now);
    end
    for (int w = 0; w < 16; w++) begin
      logic [`THB_TE_CODED_W-1:0] e;
      e = set250_entry[w];
      if (e[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB] != 4'd0 &&
          e[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB] == {c[39:19], c[7]}) begin
        $fatal(1, "MISMATCH way %0d of the quarantined set took the failed write", w);
      end
    end
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();

    clear_quarantine(16'(1) << entry, 1'b0);
    quar_write_lines.delete(c[39:7]);
    quar_lines.delete(c[39:7]);
    quar_lines.delete(d[39:7]);
    write_full(5, `THB_MTYPE_AGENT, `THB_SIZE_128, c);
    read(6, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, c);
    read(7, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d);
    wait_idle();
  endtask

  // A double-bit error in the set word quarantines the set as one in an entry
  // does. Set 260 sits in bank 0, row 65.
  task automatic case_tag_double_setword();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] b;
    logic [39:0] c;
    int entry;
    int ue_before;
    $display("case: double-bit error in the set word");
    a = make_addr(21'h6200, 9'd260, 1'b0, 7'd0);
    b = make_addr(21'h6201, 9'd260, 1'b1, 7'd0);
    c = make_addr(21'h6202, 9'd260, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    write_full(1, `THB_MTYPE_AGENT, `THB_SIZE_128, b);
    wait_idle();
    ue_before = tag_ue_events;
    @(negedge clk);
    u_dut.u_tag.u_ram.u_words.mem_reg[260][3] = !u_dut.u_tag.u_ram.u_words.mem_reg[260][3];
    u_dut.u_tag.u_ram.u_words.mem_reg[260][17] = !u_dut.u_tag.u_ram.u_words.mem_reg[260][17];
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, b);
    wait_idle();
    if (tag_ue_events != ue_before + 1) begin
      $fatal(1, "MISMATCH %0d uncorrected tag events, expected 1", tag_ue_events - ue_before);
    end
    entry = quarantine_set_entry(9'd260);

    // Cached lines still hit, a write and a read of a missing line fail
    quar_write_lines[c[39:7]] = 1'b1;
    quar_lines[c[39:7]] = 1'b1;
    write_full(3, `THB_MTYPE_AGENT, `THB_SIZE_128, c);
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, c);
    read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    write_partial(6, `THB_MTYPE_AGENT, `THB_SIZE_64, b + 64);
    wait_idle();
    read(7, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, b);
    wait_idle();
    if (tag_ue_events != ue_before + 1) begin
      $fatal(1, "MISMATCH %0d uncorrected tag events after the set word was rewritten",
             tag_ue_events - ue_before);
    end

    clear_quarantine(16'(1) << entry, 1'b0);
    quar_write_lines.delete(c[39:7]);
    quar_lines.delete(c[39:7]);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, c);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, c);
    wait_idle();
  endtask

  // ===========================================================================
  // Managed blocks
  // ===========================================================================

  // Decide-stage outcomes of managed requests, so every case shows it ran
  int pair_fills = 0;
  int pair_writes = 0;
  int respins = 0;
  int splits = 0;
  int code_writes = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_tag.d_valid_reg && !u_dut.u_tag.d_err_reg) begin
      case (u_dut.u_tag.u_decide.decision)
        5'd20:   pair_fills++;
        5'd21:   pair_writes++;
        5'd22:   respins++;
        default: ;
      endcase
    end
    if (rst_n && u_dut.u_tag.split_now) splits++;
    if (rst_n && u_dut.code_valid && u_dut.code_ready && (u_dut.code_op == `THB_META_OP_WRITE)) begin
      code_writes++;
    end
  end

  task automatic report_managed();
    $display("managed decisions: pair fills %0d, whole-block allocations %0d, respins %0d, one-pass pair evictions %0d",
             pair_fills, pair_writes, respins, splits);
    $display("code writes %0d, refused accesses %0d", code_writes, managed_errors);
    if (pair_fills == 0 || pair_writes == 0 || splits == 0 || code_writes == 0) begin
      $fatal(1, "MISMATCH a managed path was never taken");
    end
  endtask

  localparam logic [39:0] SURF_BASE = 40'h80_0000_0000;
  localparam logic [39:0] META_BASE = 40'hc0_0000_0000;

  // Blocks n of a surface share a set and differ in A[23:19]
  function automatic logic [39:0] block_addr(int surface_index, int n, logic [8:0] set);
    return make_addr({surfaces[surface_index].base[39:24], 5'(n)}, set, 1'b0, 7'd0);
  endfunction

  task automatic setup_surfaces();
    // D32F with compression, D16 without, D24 with; 16 MB each
    write_surface(0, 1'b1, `THB_ZFMT_D32F, SURF_BASE, 256, 256, 32'h3F80_0000, META_BASE);
    write_surface(1, 1'b0, `THB_ZFMT_D16, SURF_BASE + 40'h100_0000, 256, 256, 32'h0000_FFFF,
                  META_BASE + 40'h10_0000);
    write_surface(2, 1'b1, `THB_ZFMT_D24, SURF_BASE + 40'h200_0000, 256, 256, 32'h00FF_FFFF,
                  META_BASE + 40'h20_0000);
  endtask

  task automatic case_managed_pairs();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [8:0] set;
    longint reads0;
    int worst_write;
    int block_read;
    int errors0;
    $display("case: whole-block writes to managed pairs");
    set = 9'd60;
    count_set = set;
    worst_write = 0;
    for (int n = 0; n < 4; n++) begin
      a = block_addr(n % 3, n, set);
      tag_reads = 0;
      tag_writes = 0;
      reads0 = u_mem.reads_done;
      write_full(n, `THB_MTYPE_AGENT, `THB_SIZE_256, a);
      wait_idle();
      if (tag_reads + tag_writes > worst_write) worst_write = tag_reads + tag_writes;
      if (u_mem.reads_done != reads0) $fatal(1, "MISMATCH whole-block write to %h read memory", a);
    end
    a = block_addr(0, 8, set);
    preset_code(a, `THB_ZCODE_RAW);
    tag_reads  = 0;
    tag_writes = 0;
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
    block_read = tag_reads + tag_writes;
    $display("tag accesses: whole-block write %0d, block read miss %0d (limit 3)", worst_write,
             block_read);
    if (worst_write > 3) $fatal(1, "MISMATCH whole-block write above three tag accesses");
    count_set = 9'h1ff;

    // A partial write to a missing block fills the block first
    a = block_addr(1, 9, set);
    preset_code(a, `THB_ZCODE_RAW);
    write_partial(1, `THB_MTYPE_AGENT, `THB_SIZE_64, a + 128);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, a + 32);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    write_full(4, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    wait_idle();
    for (int n = 0; n < 10; n++) begin
      if (n < 4 || n > 7) begin
        read(n % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, block_addr(n < 8 ? n % 3 : n - 8, n, set
             ));
      end
    end
    wait_idle();

    $display("case: system-coherent and uncached accesses to a managed block");
    errors0 = managed_errors;
    a = block_addr(0, 0, set);
    read(0, `THB_MTYPE_SYSTEM, 1'b0, `THB_SIZE_64, a);
    read(1, `THB_MTYPE_SYSTEM, 1'b1, `THB_SIZE_128, a + 128);
    read(2, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_256, a);
    write_full(3, `THB_MTYPE_SYSTEM, `THB_SIZE_64, a);
    write_full(4, `THB_MTYPE_UNCACHED, `THB_SIZE_256, a);
    wait_idle();
    read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
    if (managed_errors != errors0 + 5) $fatal(1, "MISMATCH managed error cases not all issued");
  endtask

  // Finding 8 with pairs: eight pairs pending, the ninth fill parks
  task automatic case_nine_fills();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [ 8:0] set;
    $display("case: nine managed fills to one set (finding 8)");
    set = 9'd61;
    for (int n = 0; n < 9; n++) preset_code(block_addr(0, 16 + n, set), `THB_ZCODE_RAW);
    u_mem.hold_channel("r", 1'b1);
    for (int n = 0; n < 9; n++) begin
      a = block_addr(0, 16 + n, set);
      if (n % 2 == 0) read(n % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 128 + 64);
      else read(n % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    end
    a = block_addr(0, 24, set);
    write_partial(1, `THB_MTYPE_AGENT, `THB_SIZE_64, a);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a + 128);
    a = block_addr(0, 19, set);
    write_partial(3, `THB_MTYPE_AGENT, `THB_SIZE_32, a + 160);
    wait_cycles(400);
    u_mem.hold_channel("r", 1'b0);
    wait_idle();
    for (int n = 0; n < 9; n++) begin
      read(n % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, block_addr(0, 16 + n, set));
    end
    wait_idle();
  endtask

  // Dirty pairs evicted by managed and plain misses, read again, codes checked
  task automatic case_managed_evictions();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] written[$];
    logic [39:0] hold_line;
    logic [8:0] set;
    $display("case: managed pair evictions and re-reads");
    set = 9'd62;
    for (int n = 0; n < 12; n++) begin
      a = block_addr(n % 3, n, set);
      if (n % 4 == 3) begin
        preset_code(a, `THB_ZCODE_RAW);
        write_partial(n % 8, `THB_MTYPE_AGENT, `THB_SIZE_64, a + 64);
      end else begin
        write_block(n % 8, a, n);
        written.push_back(a);
      end
      if (n % 3 == 1)
        write_full((n + 1) % 8, `THB_MTYPE_AGENT, `THB_SIZE_128, make_addr(
                   21'h3000 + 21'(n), set, 1'(n), 7'd0));
    end
    wait_idle();

    // An eviction while the code line of its block is still being fetched
    a = block_addr(0, 12, set);
    write_block(0, a, 12);
    written.push_back(a);
    wait_idle();
    hold_line = code_place(a) >> 7;
    u_mem.inject_stall(hold_line, 1'b0, 1, 300);
    for (int n = 13; n < 22; n++) begin
      a = block_addr(0, n, set);
      write_block(n % 8, a, n);
      written.push_back(a);
    end
    wait_idle();

    for (int n = 0; n < 22; n++) begin
      a = block_addr(n < 12 ? n % 3 : 0, n, set);
      read(n % 8, `THB_MTYPE_AGENT, 1'b0, (n % 2 == 1) ? `THB_SIZE_128 : `THB_SIZE_256,
           a + ((n % 2 == 1) ? 40'd128 : 40'd0));
    end
    wait_idle();
    flush_codes();
    foreach (written[i]) check_stored(written[i]);
    $display(
        "codes and payloads checked in memory: %0d blocks, RAW %0d CLEAR %0d P1_8X8 %0d OFS12 %0d",
        written.size(), stored_codes[0], stored_codes[1], stored_codes[2], stored_codes[6]);
    if (stored_codes[`THB_ZCODE_CLEAR] == 0 || stored_codes[`THB_ZCODE_RAW] == 0) begin
      $fatal(1, "MISMATCH evictions reached too few codes");
    end
  endtask

  // ===========================================================================
  // Managed evictions under set pressure
  // ===========================================================================

  // Line address of every WBB entry, from the allocation port
  logic [39:0] wbb_line_of[128];
  logic [39:0] zev_block;
  logic [39:0] zev_order[$];
  int          zev_blocks = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.wbb_alloc_valid) begin
      wbb_line_of[u_dut.wbb_alloc_id] <= {u_dut.wbb_alloc_addr[39:7], 7'd0};
    end
  end

  // The four beats the compressor side takes for one block must be line 0
  // then line 1 of that block
  always @(posedge clk) begin
    logic [39:0] line;
    if (rst_n && u_dut.u_zpath.u_zevict.beat_pop) begin
      line = wbb_line_of[u_dut.u_zpath.u_zevict.beat_wbb];
      if (u_dut.u_zpath.u_zevict.index_reg == 2'd0) begin
        zev_block = {line[39:8], 8'd0};
        zev_order.push_back(zev_block);
        zev_blocks++;
      end
      if (({line[39:8], 8'd0} != zev_block) || (line[7] != u_dut.u_zpath.u_zevict.index_reg[1])) begin
        $fatal(1, "MISMATCH eviction beat %0d of block %h comes from line %h",
               u_dut.u_zpath.u_zevict.index_reg, zev_block, line);
      end
    end
  end

  // Fill path trace, with +fill_trace: memory read requests, fill beats,
  // decompressor input and output, forwarded beats, data commands and
  // response beats
  bit fill_trace = 1'b0;

  initial fill_trace = $test$plusargs("fill_trace");

  always @(posedge clk) begin
    if (rst_n && fill_trace) begin
      if (u_dut.trk_out_rd_valid) $display("[%0d] trace memory read", cycle);
      if (u_dut.trk_in_fill_valid && u_dut.trk_in_fill_ready) begin
        $display("[%0d] trace fill beat chunk %0d last %b", cycle, u_dut.trk_in_fill_chunk,
                 u_dut.trk_in_fill_last);
      end
      if (u_dut.u_zpath.u_zfill.u_zdecomp.s_valid && u_dut.u_zpath.u_zfill.u_zdecomp.s_ready) begin
        $display("[%0d] trace decoder in", cycle);
      end
      if (u_dut.dec_valid && u_dut.dec_ready) begin
        $display("[%0d] trace decoded beat %0d", cycle, u_dut.dec_index);
      end
      if (u_dut.fwd_taken) $display("[%0d] trace forwarded beat", cycle);
      if (u_dut.fill_done_valid) $display("[%0d] trace fill done", cycle);
      if (m_rsp_valid) $display("[%0d] trace response beat", cycle);
    end
  end

  // Eviction trace of the managed path, with +zev_trace
  bit zev_trace = 1'b0;

  initial zev_trace = $test$plusargs("zev_trace");

  always @(posedge clk) begin
    if (rst_n && zev_trace) begin
      if (u_dut.u_tag.m_mac_valid && u_dut.u_tag.u_decide.mac[`THB_MAC_EV]) begin
        $display("[%0d] ev decision %0d kind %0d set %0d way %0d dirty %h managed %b respin %b wbb %0d line %h code_push %b",
                 cycle, u_dut.u_tag.u_decide.decision, u_dut.u_tag.u_decide.kind,
                 u_dut.u_tag.u_decide.set,
                 u_dut.u_tag.u_decide.mac[`THB_MAC_EV_WAY_MSB:`THB_MAC_EV_WAY_LSB],
                 u_dut.u_tag.u_decide.mac[`THB_MAC_EV_DIRTY_MSB:`THB_MAC_EV_DIRTY_LSB],
                 u_dut.u_tag.u_decide.mac[`THB_MAC_EV_MANAGED], u_dut.u_tag.respin_now,
                 u_dut.wbb_alloc_id, u_dut.wbb_alloc_addr, u_dut.code_push);
      end
      if (u_dut.zev_beat) begin
        $display("[%0d] zev beat wbb %0d line %h", cycle,
                 u_dut.rd_dest[`THB_DEST_WBB_MSB:`THB_DEST_WBB_LSB],
                 wbb_line_of[u_dut.rd_dest[`THB_DEST_WBB_MSB:`THB_DEST_WBB_LSB]]);
      end
      if (u_dut.code_push) $display("[%0d] code push %h", cycle, u_dut.code_push_addr);
      if (u_dut.u_zpath.zev_surf_valid) $display("[%0d] zev surface compress %b", cycle, u_dut.u_zpath.zev_surf_compress);
      if (u_dut.u_zpath.u_zevict.code_push) begin
        $display("[%0d] zev code %0d block %h", cycle, u_dut.u_zpath.u_zevict.code_value,
                 zev_order.size() != 0 ? zev_order[0] : 40'hx);
      end
    end
  end

  // Last code written for each block, and by whom
  logic [3:0] code_written [logic [39:0]];
  logic [3:0] code_packed  [logic [39:0]];

  // Blocks whose surface was looked up, waiting for their code write
  logic [39:0] code_looked[$];

  always @(posedge clk) begin
    if (!rst_n) code_looked.delete();
    if (rst_n && u_dut.u_zpath.u_code.look_done) begin
      code_looked.push_back(u_dut.u_zpath.u_code.head_block);
    end
    if (rst_n && u_dut.u_zpath.u_code.write_done && (code_looked.size() != 0)) begin
      logic [39:0] block;
      block = code_looked.pop_front();
      if (u_dut.meta_code_in_valid && u_dut.meta_code_in_ready &&
          (u_dut.meta_code_in_op == `THB_META_OP_WRITE)) begin
        code_written[block] = u_dut.code_value;
      end
    end
    // Blocks leave the compressor side in the order their first beats entered
    if (rst_n && u_dut.u_zpath.u_zevict.code_push && (zev_order.size() != 0)) begin
      code_packed[zev_order.pop_front()] = u_dut.u_zpath.u_zevict.code_value;
    end
  end

  // Block of surface s at a grain: 0 block, 1 lines, 2 chunks, 3 sectors
  task automatic write_block_grain(int c, logic [39:0] a, zblock_t blk, int grain);
    logic [255:0] mask;
    int bytes;
    bytes = (grain == 0) ? 256 : (grain == 1) ? 128 : (grain == 2) ? 64 : 32;
    for (int off = 0; off < 256; off += bytes) begin
      logic [1:0] size;
      logic [2047:0] data;
      size = (grain == 0) ? `THB_SIZE_256 : (grain == 1) ? `THB_SIZE_128 :
          (grain == 2) ? `THB_SIZE_64 : `THB_SIZE_32;
      data = blk >> ((off / 64) * 512);
      mask = '0;
      if (grain == 3) mask[(off%64)+:32] = '1;
      else mask = {256{1'b1}} >> (256 - bytes);
      issue((c + off / bytes) % 8, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, size, a + 40'(off), data,
            mask);
    end
  endtask

  // Code, payload and decode of a block in memory, against the reference codec
  function automatic void check_stored_full(logic [39:0] a);
    int s;
    zblock_t blk;
    zblock_t stored;
    zenc_t enc;
    zdec_t dec;
    logic [3:0] got;
    s = surface_of(a);
    for (int i = 0; i < 256; i++) blk[8*i+:8] = image_read(a + 40'(i));
    for (int i = 0; i < 256; i++) stored[8*i+:8] = u_mem.backdoor_read(a + 40'(i));
    enc = encode(blk, surfaces[s].format, surfaces[s].clear, 8'h00);
    got = memory_code(a);
    if (got !== enc.code) begin
      $display("block %h: last code written %0d (%0d), last packed %0d (%0d)", a,
               code_written.exists(a) ? code_written[a] : 4'hx, code_written.exists(a),
               code_packed.exists(a) ? code_packed[a] : 4'hx, code_packed.exists(a));
      $fatal(1, "MISMATCH block %h stored with code %s, reference chooses %s", a, code_name(got),
             code_name(enc.code));
    end
    for (int i = 0; i < 32 * int'(enc.sectors); i++) begin
      if (stored[8*i+:8] !== enc.payload[8*i+:8]) begin
        $fatal(1, "MISMATCH payload byte %0d of block %h (%s)", i, a, code_name(got));
      end
    end
    dec = decode(got, surfaces[s].format, surfaces[s].clear, stored, 8'h00);
    if (dec.fail || (dec.block !== blk)) $fatal(1, "MISMATCH block %h does not decode", a);
    stored_codes[got]++;
  endfunction

  task automatic case_evict_pressure();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] blocks[$];
    int surface_pick[2] = '{0, 2};
    $display("case: managed evictions of many blocks per set under plain traffic");
    for (int k = 0; k < 16; k++) stored_codes[k] = 0;
    thb_zcodec_stim_pkg::cases.delete();
    thb_zcodec_stim_pkg::add_constants(`THB_ZFMT_D24);
    thb_zcodec_stim_pkg::add_planes(`THB_ZFMT_D24);
    thb_zcodec_stim_pkg::add_two_planes(`THB_ZFMT_D24);
    for (int set = 0; set < 4; set++) begin
      for (int n = 0; n < 20; n++) begin
        blocks.push_back(block_addr(surface_pick[n%2], n, 9'(200 + set)));
      end
    end
    for (int layer = 0; layer < 3; layer++) begin
      foreach (blocks[i]) begin
        zblock_t blk;
        int s;
        int r;
        a = blocks[i];
        s = surface_of(a);
        r = $urandom_range(5);
        if (r == 0) blk = clear_block(s);
        else if (r == 1 || surfaces[s].format == `THB_ZFMT_D32F) begin
          blk = constant_block(s, 64'($urandom_range(1 << 20)));
        end else if (r < 5) begin
          blk = thb_zcodec_stim_pkg::cases[$urandom_range(thb_zcodec_stim_pkg::cases.size() - 1)
              ].block;
        end else blk = random_data();
        write_block_grain($urandom_range(7), a, blk, $urandom_range(3));
        if ($urandom_range(1) == 0) begin
          logic [39:0] plain;
          plain = make_addr(21'h2800 + 21'($urandom_range(63)), a[18:10], 1'($urandom_range(1)),
                            7'd0);
          if ($urandom_range(1) == 0) read($urandom_range(7), `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64,
                                           plain);
          else write_full($urandom_range(7), `THB_MTYPE_AGENT, `THB_SIZE_128, plain);
        end
      end
    end
    wait_idle();
    foreach (blocks[i]) read(i % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, blocks[i]);
    wait_idle();
    flush_codes();
    foreach (blocks[i]) check_stored_full(blocks[i]);
    $display("pressure evictions: %0d blocks checked, %0d blocks compressed on eviction, codes RAW %0d CLEAR %0d P1_8X8 %0d P2_8X8 %0d P1_4X4 %0d PX_4X4 %0d OFS12 %0d OFS16 %0d",
             blocks.size(), zev_blocks, stored_codes[0], stored_codes[1], stored_codes[2],
             stored_codes[3], stored_codes[4], stored_codes[5], stored_codes[6], stored_codes[7]);
  endtask

  // Whole-block write of a clear, constant or random block
  task automatic write_block(int c, logic [39:0] a, int kind);
    zblock_t blk;
    int s;
    s = surface_of(a);
    if (kind % 3 == 0) blk = clear_block(s);
    else if (kind % 3 == 1) blk = constant_block(s, 64'(kind * 977));
    else blk = random_data();
    issue(c, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a, blk, {256{1'b1}});
  endtask

  function automatic zblock_t constant_block(int s, longint unsigned v);
    zblock_t blk;
    blk = '0;
    for (int p = 0; p < pixel_count(surfaces[s].format); p++)
    set_raster(blk, surfaces[s].format, p, v);
    return blk;
  endfunction

  // The code and payload memory must hold for a block evicted from the image
  function automatic void check_stored(logic [39:0] a);
    int s;
    zblock_t blk;
    zenc_t enc;
    logic [3:0] want;
    s = surface_of(a);
    for (int i = 0; i < 256; i++) blk[8*i+:8] = image_read(a + 40'(i));
    enc  = encode(blk, surfaces[s].format, surfaces[s].clear, 8'h00);
    want = surfaces[s].compress ? enc.code : `THB_ZCODE_RAW;
    if (memory_code(a) !== want) begin
      $fatal(1, "MISMATCH code of block %h in memory %0d, expected %0d", a, memory_code(a), want);
    end
    stored_codes[want]++;
    if (want != `THB_ZCODE_RAW) begin
      for (int i = 0; i < 32 * int'(enc.sectors); i++) begin
        if (u_mem.backdoor_read(a + 40'(i)) !== enc.payload[8*i+:8]) begin
          $fatal(1, "MISMATCH payload byte %0d of block %h", i, a);
        end
      end
    end
  endfunction

  int stored_codes[16];

  // Stores a block in memory in its encoded form, from the reference codec,
  // and returns its code. The image keeps the decoded bytes.
  function automatic logic [3:0] store_encoded(logic [39:0] a, zblock_t blk);
    int s;
    zenc_t enc;
    s   = surface_of(a);
    enc = encode(blk, surfaces[s].format, surfaces[s].clear, 8'h00);
    for (int i = 0; i < 32 * int'(enc.sectors); i++) begin
      u_mem.backdoor_write(a + 40'(i), enc.payload[8*i+:8]);
    end
    for (int i = 0; i < 256; i++) image[a+40'(i)] = blk[8*i+:8];
    preset_code(a, enc.code);
    return enc.code;
  endfunction

  function automatic zblock_t clear_block(int s);
    zblock_t blk;
    blk = '0;
    for (int p = 0; p < pixel_count(surfaces[s].format); p++) begin
      set_raster(blk, surfaces[s].format, p, longint'(surfaces[s].clear));
    end
    return blk;
  endfunction

  int code_seen[16];

  // Blocks of every format stored encoded, read back through the decompressor
  task automatic case_compressed_fills();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [3:0] code;
    int count;
    $display("case: compressed fills of D32F, D16 and D24 blocks");
    for (int c = 0; c < 16; c++) code_seen[c] = 0;
    count = 0;
    for (int s = 0; s < 3; s++) begin
      thb_zcodec_stim_pkg::cases.delete();
      thb_zcodec_stim_pkg::add_constants(surfaces[s].format);
      thb_zcodec_stim_pkg::add_planes(surfaces[s].format);
      thb_zcodec_stim_pkg::add_two_planes(surfaces[s].format);
      thb_zcodec_stim_pkg::add_diagonals(surfaces[s].format);
      for (int n = 0; n < 24; n++) begin
        a = block_addr(s, 26 + n % 6, 9'(100 + n / 6));
        if (n == 0) code = store_encoded(a, clear_block(s));
        else if (n == 1) code = store_encoded(a, random_data());
        else begin
          code = store_encoded(
              a, thb_zcodec_stim_pkg::cases[(n*7)%thb_zcodec_stim_pkg::cases.size()].block);
        end
        code_seen[code]++;
        count++;
      end
    end
    for (int s = 0; s < 3; s++) begin
      for (int n = 0; n < 24; n++) begin
        a = block_addr(s, 26 + n % 6, 9'(100 + n / 6));
        case (n % 4)
          0: read(n % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
          1: read(n % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a + 128);
          2: read(n % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 64);
          default: read(n % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, a + 160);
        endcase
        if (n % 5 == 0) write_partial((n + 1) % 8, `THB_MTYPE_AGENT, `THB_SIZE_64, a + 128);
      end
    end
    wait_idle();
    for (int s = 0; s < 3; s++) begin
      for (int n = 0; n < 24; n++) begin
        read(n % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, block_addr(s, 26 + n % 6, 9'(100 + n / 6)
             ));
      end
    end
    wait_idle();
    $display(
        "compressed fills: %0d blocks, codes RAW %0d CLEAR %0d P1_8X8 %0d P2_8X8 %0d P1_4X4 %0d PX_4X4 %0d OFS12 %0d OFS16 %0d",
        count, code_seen[0], code_seen[1], code_seen[2], code_seen[3], code_seen[4], code_seen[5],
        code_seen[6], code_seen[7]);
    if (code_seen[`THB_ZCODE_CLEAR] == 0 || code_seen[`THB_ZCODE_P1_8X8] == 0) begin
      $fatal(1, "MISMATCH compressed cases reached too few codes");
    end
  endtask

  // First response beat after a read miss, compressed against raw, with the
  // code line already cached and a fixed memory latency
  task automatic case_fill_latency();
    /*verilator no_inline_task*/
    logic [39:0] a;
    longint t0;
    int raw_cycles;
    int packed_cycles;
    logic [3:0] code;
    $display("case: compressed against raw fill latency");
    thb_zcodec_stim_pkg::cases.delete();
    thb_zcodec_stim_pkg::add_planes(`THB_ZFMT_D16);
    u_mem.set_latency(60, 30, 0);
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    a = block_addr(1, 25, 9'd111);
    code = store_encoded(a, thb_zcodec_stim_pkg::cases[0].block);
    a = block_addr(1, 25, 9'd110);
    void'(store_encoded(a, clear_block(1)));
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();
    a = block_addr(1, 25, 9'd111);
    t0 = cycle;
    first_rsp_cycle = 0;
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();
    packed_cycles = int'(first_rsp_cycle - t0);
    a = make_addr(21'h0e00, 9'd111, 1'b0, 7'd0);
    t0 = cycle;
    first_rsp_cycle = 0;
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    wait_idle();
    raw_cycles = int'(first_rsp_cycle - t0);
    $display("fill latency: compressed (%s) %0d cycles, raw %0d cycles, difference %0d (limit 12)",
             code_name(code), packed_cycles, raw_cycles, packed_cycles - raw_cycles);
    u_mem.set_latency(60, 30, 20);
    u_mem.set_backpressure(90, 90, 90, 90, 90);
  endtask

  // The same figure for one block of every code each format can take. Each
  // block's code line is warmed by a read of the block beside it, and each
  // raw read goes to a plain line of the same set.
  localparam int FILL_TARGET = 12;
  int fill_worst = -1000;

  // First unpoisoned directed block of the surface's format that the
  // reference codec stores with the given code
  function automatic bit directed_block(int s, logic [3:0] code, output zblock_t blk);
    blk = '0;
    foreach (thb_zcodec_stim_pkg::cases[i]) begin
      zenc_t enc;
      if ((thb_zcodec_stim_pkg::cases[i].fmt != surfaces[s].format) ||
          (thb_zcodec_stim_pkg::cases[i].poison != 0)) begin
        continue;
      end
      enc = encode(thb_zcodec_stim_pkg::cases[i].block, surfaces[s].format, surfaces[s].clear,
                   8'h00);
      if (enc.code == code) begin
        blk = thb_zcodec_stim_pkg::cases[i].block;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic case_fill_latency_codes();
    /*verilator no_inline_task*/
    logic [3:0] codes[8];
    logic [39:0] blocks[$];
    logic [3:0] block_codes[$];
    logic [39:0] a;
    longint t0;
    int packed_cycles;
    int raw_cycles;
    $display("case: compressed against raw fill latency of every code");
    codes = '{`THB_ZCODE_RAW, `THB_ZCODE_CLEAR, `THB_ZCODE_P1_8X8, `THB_ZCODE_P2_8X8,
              `THB_ZCODE_P1_4X4, `THB_ZCODE_PX_4X4, `THB_ZCODE_OFS12, `THB_ZCODE_OFS16};
    u_mem.set_latency(60, 30, 0);
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    thb_zcodec_stim_pkg::cases.delete();
    thb_zcodec_stim_pkg::build_directed();

    // Every block and its code are in memory before the first read caches
    // the code line of the blocks
    for (int s = 0; s < 3; s++) begin
      foreach (codes[c]) begin
        zblock_t blk;
        if (!directed_block(s, codes[c], blk)) continue;
        a = block_addr(s, 19, 9'(2 * blocks.size() + 1));
        void'(store_encoded(a, blk));
        void'(store_encoded(a - 40'h400, clear_block(s)));
        blocks.push_back(a);
        block_codes.push_back(codes[c]);
      end
    end

    // The block beside each one warms its code line
    foreach (blocks[k]) begin
      read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, blocks[k] - 40'h400);
      wait_idle();
      wait_cycles(20);
      t0 = cycle;
      first_rsp_cycle = 0;
      read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, blocks[k]);
      wait_idle();
      packed_cycles = int'(first_rsp_cycle - t0);
      wait_cycles(20);
      t0 = cycle;
      first_rsp_cycle = 0;
      read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, make_addr(21'h0e40, blocks[k][18:10], 1'b0, 7'd0));
      wait_idle();
      raw_cycles = int'(first_rsp_cycle - t0);
      $display("FIGURE fill latency %-4s %-6s: compressed %0d cycles, raw %0d, difference %0d (target at most %0d)",
               format_name(surfaces[surface_of(blocks[k])].format), code_name(block_codes[k]),
               packed_cycles, raw_cycles, packed_cycles - raw_cycles, FILL_TARGET);
      if (packed_cycles - raw_cycles > fill_worst) fill_worst = packed_cycles - raw_cycles;
    end
    $display("FIGURE fill latency, worst: %0d cycles over raw over %0d codes (target at most %0d)",
             fill_worst, blocks.size(), FILL_TARGET);
    if (blocks.size() == 0) $fatal(1, "MISMATCH no block reached the fill latency measurement");
    u_mem.set_latency(60, 30, 20);
    u_mem.set_backpressure(90, 90, 90, 90, 90);
  endtask

  // ===========================================================================
  // Block read latency
  // ===========================================================================

  // First response beat of a back end's 256-byte read of a managed block of
  // every code each format can take, against the same read of a plain block
  // of the same set. Memory answers after 100 cycles, the code line is
  // warmed by a read of the block beside each one, and both counts start at
  // the cycle the read is accepted.
  localparam int BLOCK_READ_TARGET = 12;
  longint block_accept_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && s_req_valid && s_req_ready && (block_accept_cycle == 0)) begin
      block_accept_cycle = cycle;
    end
  end

  task automatic timed_block_read(logic [39:0] a, output int cycles);
    wait_cycles(20);
    block_accept_cycle = 0;
    first_rsp_cycle = 0;
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
    if ((block_accept_cycle == 0) || (first_rsp_cycle == 0)) begin
      $fatal(1, "MISMATCH block read of %h was not timed", a);
    end
    cycles = int'(first_rsp_cycle - block_accept_cycle);
  endtask

  task automatic case_block_read_latency();
    /*verilator no_inline_task*/
    logic [3:0] codes[8];
    logic [39:0] blocks[$];
    logic [3:0] block_codes[$];
    logic [39:0] a;
    int packed_cycles;
    int raw_cycles;
    int worst;
    $display("case: block read latency of every code against a plain block");
    codes = '{`THB_ZCODE_RAW, `THB_ZCODE_CLEAR, `THB_ZCODE_P1_8X8, `THB_ZCODE_P2_8X8,
              `THB_ZCODE_P1_4X4, `THB_ZCODE_PX_4X4, `THB_ZCODE_OFS12, `THB_ZCODE_OFS16};
    u_mem.set_latency(100, 30, 0);
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    issue_unit = `THB_UNIT_ZB;
    thb_zcodec_stim_pkg::cases.delete();
    thb_zcodec_stim_pkg::build_directed();

    // Blocks and codes in memory before the first read caches the code line.
    // The clear block of each surface stands in for CLEAR.
    for (int s = 0; s < 3; s++) begin
      foreach (codes[c]) begin
        zblock_t blk;
        if (codes[c] == `THB_ZCODE_CLEAR) begin
          blk = clear_block(s);
        end else if (!directed_block(s, codes[c], blk)) begin
          continue;
        end
        a = block_addr(s, 18, 9'(201 + 2 * blocks.size()));
        if (store_encoded(a, blk) != codes[c]) begin
          $fatal(1, "MISMATCH block %h stored with another code", a);
        end
        void'(store_encoded(a - 40'h400, clear_block(s)));
        blocks.push_back(a);
        block_codes.push_back(codes[c]);
      end
    end

    // Plain block of the same set after each managed one
    worst = -1000;
    foreach (blocks[k]) begin
      read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, blocks[k] - 40'h400);
      wait_idle();
      timed_block_read(blocks[k], packed_cycles);
      timed_block_read(make_addr(21'h0e80, blocks[k][18:10], 1'b0, 7'd0), raw_cycles);
      $display("FIGURE block read latency %-4s %-6s: compressed %0d cycles, raw %0d, difference %0d (target at most %0d)",
               format_name(surfaces[surface_of(blocks[k])].format), code_name(block_codes[k]),
               packed_cycles, raw_cycles, packed_cycles - raw_cycles, BLOCK_READ_TARGET);
      if (packed_cycles - raw_cycles > worst) worst = packed_cycles - raw_cycles;
    end
    $display("FIGURE block read latency, worst: %0d cycles over raw over %0d codes (target at most %0d)",
             worst, blocks.size(), BLOCK_READ_TARGET);
    issue_unit = -1;
    u_mem.set_latency(60, 30, 20);
    u_mem.set_backpressure(90, 90, 90, 90, 90);
    if (blocks.size() == 0) $fatal(1, "MISMATCH no block reached the block read measurement");
    if (worst > BLOCK_READ_TARGET) begin
      $fatal(1, "MISMATCH block read of a compressed block %0d cycles behind raw, more than %0d",
             worst, BLOCK_READ_TARGET);
    end
  endtask

  // Reads answered from the decoded beats of a pair fill. Each block is read
  // once, by a miss of one size: a reserved code, a coded block with a
  // poisoned payload granule and a RAW block with one poisoned sector, then
  // good blocks with a write waiting behind the first read.
  longint fwd_beats = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.fwd_taken) fwd_beats++;
  end

  function automatic logic [39:0] size_offset(logic [1:0] size);
    case (size)
      `THB_SIZE_32: return 40'd160;
      `THB_SIZE_64: return 40'd64;
      `THB_SIZE_128: return 40'd128;
      default: return 40'd0;
    endcase
  endfunction

  task automatic case_fill_forward();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [3:0] code;
    logic [1:0] sizes[4];
    longint beats0;
    $display("case: reads answered from decoded beats");
    sizes  = '{`THB_SIZE_32, `THB_SIZE_64, `THB_SIZE_128, `THB_SIZE_256};
    beats0 = fwd_beats;
    thb_zcodec_stim_pkg::cases.delete();
    thb_zcodec_stim_pkg::add_planes(`THB_ZFMT_D24);

    // Every block and its code are in memory before the first read caches
    // their code line. Sets 300 to 303 hold a reserved code, 310 to 313 a
    // coded block with a poisoned payload granule, 320 to 323 a RAW block
    // with sector 1 poisoned and 330 to 333 good blocks.
    foreach (sizes[k]) begin
      a = block_addr(2, 14, 9'(300 + k));
      preset_code(a, 4'h9);
      error_blocks[a] = 1'b1;

      a = block_addr(2, 14, 9'(310 + k));
      code = store_encoded(a, thb_zcodec_stim_pkg::cases[0].block);
      if (code == `THB_ZCODE_RAW || code == `THB_ZCODE_CLEAR) begin
        $fatal(1, "MISMATCH forward case block stored with code %0d", code);
      end
      u_mem.backdoor_set_poison(a + 40'd8, 1'b1);
      error_blocks[a] = 1'b1;

      a = block_addr(2, 14, 9'(320 + k));
      code = store_encoded(a, random_data());
      if (code != `THB_ZCODE_RAW) $fatal(1, "MISMATCH random block stored with code %0d", code);
      u_mem.backdoor_set_poison(a + 40'd40, 1'b1);
      error_chunks[a[39:6]] = 1'b1;

      a = block_addr(2, 14, 9'(330 + k));
      void'(store_encoded(a, thb_zcodec_stim_pkg::cases[k%thb_zcodec_stim_pkg::cases.size()].block));
    end

    // A block that fails its checks answers every read with an error
    foreach (sizes[k]) begin
      a = block_addr(2, 14, 9'(300 + k));
      read(k, `THB_MTYPE_AGENT, 1'b0, sizes[k], a + size_offset(sizes[k]));
      a = block_addr(2, 14, 9'(310 + k));
      read(k + 4, `THB_MTYPE_AGENT, 1'b0, sizes[k], a + size_offset(sizes[k]));
    end
    wait_idle();

    // A RAW block fails only in the chunk of its poisoned sector
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, block_addr(2, 14, 9'd320) + 40'd32);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, block_addr(2, 14, 9'd321) + 40'd64);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, block_addr(2, 14, 9'd322));
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, block_addr(2, 14, 9'd323));
    wait_idle();

    // Good blocks: a write waits behind the first read, then the whole block
    // is read again
    foreach (sizes[k]) begin
      a = block_addr(2, 14, 9'(330 + k));
      read(k, `THB_MTYPE_AGENT, 1'b0, sizes[k], a + size_offset(sizes[k]));
      write_partial(k + 4, `THB_MTYPE_AGENT, `THB_SIZE_64, a + (size_offset(sizes[k]) & ~40'd63));
    end
    wait_idle();
    foreach (sizes[k]) begin
      read(k, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, block_addr(2, 14, 9'(330 + k)));
    end
    wait_idle();

    for (int k = 0; k < 4; k++) begin
      u_mem.backdoor_set_poison(block_addr(2, 14, 9'(310 + k)) + 40'd8, 1'b0);
      u_mem.backdoor_set_poison(block_addr(2, 14, 9'(320 + k)) + 40'd40, 1'b0);
    end
    $display("reads answered from decoded beats: %0d beats", fwd_beats - beats0);
    if (fwd_beats - beats0 < 16) begin
      $fatal(1, "MISMATCH only %0d beats answered from decoded beats", fwd_beats - beats0);
    end
  endtask

  // Decoded blocks a cycle with every depth read missing
  longint dec_blocks = 0;
  longint dec_first = 0;
  longint dec_last = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.dec_valid && u_dut.dec_ready && u_dut.dec_last) begin
      dec_blocks++;
      if (dec_first == 0) dec_first = cycle;
      dec_last = cycle;
    end
  end

  task automatic case_codec_rate();
    /*verilator no_inline_task*/
    logic [39:0] a;
    longint blocks0;
    real cycles_per_block;
    $display("case: decoder rate with every depth read missing");
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    credit_delay_max = 1;
    for (int n = 0; n < 64; n++) begin
      a = block_addr(1, 22 + n / 32, 9'(n % 32));
      void'(store_encoded(
          a, thb_zcodec_stim_pkg::cases[n%thb_zcodec_stim_pkg::cases.size()].block
      ));
    end
    // Warm the code lines
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, block_addr(1, 22, 9'd0));
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, block_addr(1, 23, 9'd0));
    wait_idle();
    blocks0   = dec_blocks;
    dec_first = 0;
    for (int n = 1; n < 64; n++) begin
      if (n != 32)
        read(n % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, block_addr(1, 22 + n / 32, 9'(n % 32)));
    end
    wait_idle();
    cycles_per_block = real'(dec_last - dec_first) / real'(dec_blocks - blocks0 - 1);
    $display("FIGURE decoder rate: %0.2f cycles a block over %0d blocks (target 4)", cycles_per_block,
             dec_blocks - blocks0);
    credit_delay_max = 4;
    u_mem.set_backpressure(90, 90, 90, 90, 90);
  endtask

  // Blocks through the compressor on the write-backs of a flush all
  longint comp_blocks = 0;
  longint comp_first = 0;
  longint comp_last = 0;
  bit     comp_window = 1'b0;

  always @(posedge clk) begin
    if (rst_n && comp_window && u_dut.u_zpath.u_zevict.code_push) begin
      comp_blocks++;
      if (comp_first == 0) comp_first = cycle;
      comp_last = cycle;
    end
  end

  task automatic case_compressor_rate();
    /*verilator no_inline_task*/
    logic [39:0] blocks[$];
    real cycles_per_block;
    $display("case: compressor rate on the write-backs of a flush all");
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    credit_delay_max = 1;
    thb_zcodec_stim_pkg::cases.delete();
    thb_zcodec_stim_pkg::add_planes(`THB_ZFMT_D24);
    thb_zcodec_stim_pkg::add_two_planes(`THB_ZFMT_D24);
    for (int n = 0; n < 64; n++) begin
      logic [39:0] a;
      a = block_addr(2, 24 + n / 32, 9'(n % 32));
      issue(n % 8, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a,
            thb_zcodec_stim_pkg::cases[n%thb_zcodec_stim_pkg::cases.size()].block, {256{1'b1}});
      blocks.push_back(a);
    end
    wait_idle();
    comp_blocks = 0;
    comp_first  = 0;
    comp_window = 1'b1;
    flush_codes();
    wait_idle();
    comp_window = 1'b0;
    foreach (blocks[i]) check_stored_full(blocks[i]);
    if (comp_blocks < 2) $fatal(1, "MISMATCH the flush passed %0d blocks through the compressor",
                                comp_blocks);
    cycles_per_block = real'(comp_last - comp_first) / real'(comp_blocks - 1);
    $display("FIGURE compressor rate: %0.2f cycles a block over %0d blocks (target 4)",
             cycles_per_block, comp_blocks);
    credit_delay_max = 4;
    u_mem.set_backpressure(90, 90, 90, 90, 90);
  endtask

  // A metadata line read that fails while data trackers wait on its codes
  task automatic case_code_read_fails();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] code_line;
    $display("case: metadata read failing under waiting fills");
    a = block_addr(2, 17, 9'd0);
    code_line = code_place(a) >> 7;
    u_mem.inject_error(code_line, 1'b0, 12, 2'b10);
    u_mem.hold_channel("r", 1'b1);
    for (int n = 0; n < 6; n++) begin
      a = block_addr(2, 17, 9'(n));
      error_blocks[a] = 1'b1;
      read(n % 8, `THB_MTYPE_AGENT, 1'b0, (n % 2 == 1) ? `THB_SIZE_256 : `THB_SIZE_64, a);
    end
    wait_cycles(200);
    u_mem.hold_channel("r", 1'b0);
    wait_idle();
    u_mem.clear_injections();
  endtask

  // A metadata line read that times out while data trackers wait on its codes
  task automatic case_code_read_timeout();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] code_line;
    int ue_before;
    $display("case: metadata read timing out under waiting fills");
    a = block_addr(2, 21, 9'd8);
    code_line = 40'(code_place(a) >> 7);
    ue_before = timeout_ue_events;
    // Four ticks of 64 cycles, far below the held response
    cfg_timeout = 16'd4;
    u_mem.inject_stall(code_line, 1'b0, 1, 1500);
    // The blocks are stored encoded, so the read after the timeout decodes
    for (int n = 0; n < 7; n++) void'(store_encoded(block_addr(2, 21, 9'(8 + n)), random_data()));
    for (int n = 0; n < 6; n++) begin
      a = block_addr(2, 21, 9'(8 + n));
      error_blocks[a] = 1'b1;
      read(n % 8, `THB_MTYPE_AGENT, 1'b0, (n % 2 == 1) ? `THB_SIZE_256 : `THB_SIZE_64, a);
    end
    wait_idle();
    $display("metadata read timeout: %0d timeout events", timeout_ue_events - ue_before);
    wait_cycles(1600);
    cfg_timeout = 16'd0;
    u_mem.clear_injections();

    // Only the requests that waited on the failed read fail. With memory
    // healthy again a block of the line that no request waited for returns
    // its data.
    for (int n = 0; n < 6; n++) error_blocks.delete(block_addr(2, 21, 9'(8 + n)));
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, block_addr(2, 21, 9'd14));
    wait_idle();
  endtask

  // A failed metadata read fails only the requests waiting on it. A code
  // written while the line is unknown is merged with the codes in memory.
  task automatic case_code_read_fails_later();
    /*verilator no_inline_task*/
    logic [39:0] a[4];
    logic [39:0] b[4];
    logic [39:0] line_a;
    logic [39:0] line_b;
    int wait_meta;
    bit flush_ended;
    $display("case: requests after a failed metadata read");
    for (int n = 0; n < 4; n++) begin
      a[n] = block_addr(2, 22, 9'(40 + n));
      b[n] = block_addr(2, 23, 9'(40 + n));
      void'(store_encoded(a[n], random_data()));
      void'(store_encoded(b[n], random_data()));
    end
    line_a = 40'(code_place(a[0]) >> 7);
    line_b = 40'(code_place(b[0]) >> 7);
    for (int n = 1; n < 4; n++) begin
      if ((40'(code_place(a[n]) >> 7) != line_a) || (40'(code_place(b[n]) >> 7) != line_b))
        $fatal(1, "MISMATCH blocks of the case are not in one metadata line");
    end

    // Only the waiting read fails, later reads of the line return data
    u_mem.inject_error(line_a, 1'b0, 12, 2'b10);
    error_blocks[a[0]] = 1'b1;
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a[0]);
    wait_idle();
    u_mem.clear_injections();
    error_blocks.delete(a[0]);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a[1]);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a[2] + 40'd64);
    wait_idle();

    // An eviction's code waits on a read that fails. The flush leaves
    // memory with the stored codes and the evicted block's new code.
    write_block(3, b[3], 2);
    wait_idle();
    u_mem.hold_read(line_b);
    // The read and its two retries fail, so the one re-read merges
    u_mem.inject_error(line_b, 1'b0, 3, 2'b10);
    error_blocks[b[0]] = 1'b1;
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, b[0]);
    wait_cycles(50);
    flush_ended = 1'b0;
    fork
      begin
        flush_codes();
        flush_ended = 1'b1;
      end
    join_none
    // The flush's walk waits for the read's pending lines, so the read is
    // released once the eviction's code write has reached the metadata cache
    wait_meta = 0;
    while (!(u_dut.meta_code_in_valid && u_dut.meta_code_in_ready &&
             (u_dut.meta_code_in_op == `THB_META_OP_WRITE) &&
             (u_dut.meta_code_in_line[39:6] == line_b[39:6]))) begin
      @(posedge clk);
      wait_meta++;
      if (wait_meta > 20000) $fatal(1, "MISMATCH eviction code write never sent");
    end
    wait_cycles(50);
    u_mem.release_read(line_b);
    while (!flush_ended) @(posedge clk);
    wait_idle();
    u_mem.clear_injections();
    error_blocks.delete(b[0]);
    for (int n = 0; n < 4; n++) begin
      check_stored(a[n]);
      check_stored(b[n]);
    end
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, b[1]);
    read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, b[3]);
    wait_idle();
  endtask

  // A failed block fill under an acknowledged write installs the block dirty
  // and poisoned
  task automatic case_failed_block_fill();
    /*verilator no_inline_task*/
    logic [39:0] a;
    $display("case: failed managed fill with a waiting write");
    a = block_addr(2, 18, 9'd5);
    void'(store_encoded(a, random_data()));
    u_mem.inject_error(a, 1'b0, 12, 2'b10);
    u_mem.inject_error(a + 128, 1'b0, 12, 2'b10);
    error_blocks[a] = 1'b1;
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    write_partial(1, `THB_MTYPE_AGENT, `THB_SIZE_64, a + 128);
    wait_idle();

    // With memory healthy again, only a block installed poisoned still fails
    u_mem.clear_injections();
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
  endtask

  `include "tb_l2_slice_meta_lost.svh"

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  logic [ 8:0] pool_set[ 4];
  logic [20:0] pool_tag[24];

  task automatic random_traffic(int count, int reset_at);
    logic [39:0] a;
    logic [1:0] size;
    logic [1:0] mtype;
    int r;
    int c;
    for (int n = 0; n < count; n++) begin
      if (n == reset_at) begin
        wait_cycles($urandom_range(40));
        $display("reset in mid-traffic after %0d requests", n);
        do_reset(3 + $urandom_range(5));
        read(c, mtype_of(a), 1'b0, `THB_SIZE_64, {a[39:6], 6'd0});
        wait_init();
      end
      c = $urandom_range(CLUSTERS - 1);
      r = $urandom_range(3);
      size = (r == 0) ? `THB_SIZE_32 : (r == 1) ? `THB_SIZE_64 : (r == 2) ? `THB_SIZE_128 :
          `THB_SIZE_256;
      if ($urandom_range(99) < 50) size = `THB_SIZE_64;
      a = make_addr(pool_tag[$urandom_range(23)], pool_set[$urandom_range(3)], 1'($urandom()),
                    7'($urandom()));
      case (size)
        `THB_SIZE_32: a[4:0] = 5'd0;
        `THB_SIZE_64: a[5:0] = 6'd0;
        `THB_SIZE_128: a[6:0] = 7'd0;
        default: a[7:0] = 8'd0;
      endcase
      mtype = mtype_of(a);
      r = $urandom_range(99);
      if (r < 2) random_atomic(c, mtype, a);
      else if (r < 3) fence(c, `THB_XOP_SYS_BARRIER);
      else if (r < 4) fence(c, `THB_XOP_SYS_ACQUIRE);
      else if (r < 52)
        read(c, mtype, (mtype == `THB_MTYPE_SYSTEM) && ($urandom_range(1) == 1), size, a);
      else begin
        issue(c, `THB_XOP_WRITE, mtype, 1'b0, size, a, random_data(), random_mask(size, a, 60));
      end
      if ($urandom_range(99) < 3) wait_cycles($urandom_range(60));
    end
    wait_idle();
  endtask

  // Every agent-coherent line of the pool read back, memory checked by a barrier
  task automatic final_check();
    logic [39:0] a;
    $display("case: final read-back");
    for (int s = 0; s < 4; s++) begin
      for (int t = 0; t < 24; t++) begin
        for (int h = 0; h < 2; h++) begin
          a = make_addr(pool_tag[t], pool_set[s], 1'(h), 7'd0);
          read((s + t) % 8, mtype_of(a), 1'b0, `THB_SIZE_128, a);
        end
      end
    end
    for (int c = 0; c < CLUSTERS; c++) fence(c, `THB_XOP_SYS_BARRIER);
    wait_idle();
  endtask

  // ===========================================================================
  // Hit bandwidth
  // ===========================================================================

  task automatic hit_bandwidth();
    logic [39:0] lines[32];
    $display("case: hit bandwidth");
    for (int i = 0; i < 32; i++) begin
      lines[i] = make_addr(21'h5000 + 21'(i), 9'(100 + i), 1'($urandom()), 7'd0);
      read(i % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, lines[i]);
    end
    wait_idle();
    credit_delay_max = 1;
    wd_gap_pct = 0;
    stream_hits(lines, `THB_SIZE_64, 200, "hit bandwidth");
    stream_hits(lines, `THB_SIZE_128, 100, "line hit bandwidth");
    credit_delay_max = 4;
    wd_gap_pct = 10;
  endtask

  // Every cluster streams reads of one size to the resident lines
  task automatic stream_hits(logic [39:0] lines[32], logic [1:0] size, int count, string name);
    longint beats0;
    real bandwidth;
    beats0 = rsp_beats;
    first_rsp_cycle = 0;
    fork
      for (int c = 0; c < CLUSTERS; c++) begin
        automatic int cc = c;
        fork
          for (int n = 0; n < count; n++) begin
            read(cc, `THB_MTYPE_AGENT, 1'b0, size, lines[$urandom_range(31
                 )] + ((size == `THB_SIZE_64) ? 40'(64 * $urandom_range(1)) : 40'd0));
          end
        join_none
      end
    join
    wait fork;
    wait_idle();
    bandwidth = 64.0 * real'(rsp_beats - beats0) / real'(last_rsp_cycle - first_rsp_cycle + 1);
    $display("%s: %0.1f bytes a cycle over %0d beats (target 64)", name, bandwidth,
             rsp_beats - beats0);
  endtask

  // ===========================================================================
  // Response room
  // ===========================================================================

  // Reads between their AR handshake and their last R beat
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_reads_open <= 0;
    end else begin
      axi_reads_open <= axi_reads_open + longint'(arvalid && arready) -
          longint'(rvalid && rready && rlast);
    end
  end

  // Clusters 1 to 7 send hits on the resident lines and misses on fresh
  // lines, back to back; returns their response bytes a cycle
  task automatic others_stream(logic [39:0] hot[32], int count, int fresh_base, output real rate);
    longint start;
    longint stop;
    longint done0[CLUSTERS];
    int target;
    for (int c = 0; c < CLUSTERS; c++) done0[c] = reads_done[c];
    start = cycle;
    fork
      for (int c = 1; c < CLUSTERS; c++) begin
        automatic int cc = c;
        fork
          for (int n = 0; n < count; n++) begin
            if (n % 4 == 3) begin
              read(cc, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128,
                   make_addr(21'h0_8000 + 21'(fresh_base + n * 8 + cc), 9'($urandom_range(511)),
                             1'($urandom()), 7'd0));
            end else begin
              read(cc, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, hot[$urandom_range(31)]);
            end
          end
        join_none
      end
    join
    wait fork;
    // Every read of clusters 1 to 7 answered
    target = 0;
    while (target == 0) begin
      target = 1;
      for (int c = 1; c < CLUSTERS; c++) begin
        if (reads_done[c] - done0[c] < longint'(count)) target = 0;
      end
      if (target == 0) @(posedge clk);
    end
    stop = cycle;
    rate = 128.0 * real'(7 * count) / real'(stop - start);
  endtask

  // One cluster withholds its response credits for thousands of cycles
  task automatic case_stalled_cluster();
    /*verilator no_inline_task*/
    logic [39:0] hot[32];
    logic [39:0] own[4];
    logic [39:0] shared;
    real base_rate;
    real held_rate;
    int shared_open;
    longint c0_done0;
    longint held_cycles;
    $display("case: cluster 0 withholds its response credits");
    u_mem.set_latency(100, 30, 10);
    credit_delay_max = 1;
    for (int i = 0; i < 32; i++) begin
      hot[i] = make_addr(21'h6000 + 21'(i), 9'(200 + i), 1'($urandom()), 7'd0);
      read(1 + i % 7, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, hot[i]);
    end
    for (int i = 0; i < 4; i++) begin
      own[i] = make_addr(21'h6100 + 21'(i), 9'(240 + i), 1'b0, 7'd0);
      read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, own[i]);
    end
    wait_idle();
    others_stream(hot, 300, 0, base_rate);
    $display("others alone: %0.1f bytes a cycle", base_rate);

    // Cluster 0 misses on the shared line, then uses up its room with two
    // block hits, so the fill finds no room for its read
    credit_hold[0] = 1'b1;
    held_cycles = cycle;
    c0_done0 = reads_done[0];
    done_seq[0].delete();
    done_addr[0].delete();
    // Cluster 0's requests wait in its queue while it has no room
    send_limit = 64;
    shared = make_addr(21'h6200, 9'd260, 1'b0, 7'd0);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, shared);
    for (int i = 0; i < 2; i++) read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, own[i]);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, shared + 64);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, shared);
    for (int i = 2; i < 4; i++) read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, own[i]);
    wait_cycles(40);
    for (int c = 1; c < 4; c++) read(c, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, shared);
    write_full(4, `THB_MTYPE_AGENT, `THB_SIZE_64, shared + 64);
    read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, shared + 64);

    // The others keep their rate on other lines while cluster 0 holds
    others_stream(hot, 300, 4000, held_rate);
    $display("others while cluster 0 holds its credits: %0.1f bytes a cycle", held_rate);
    wait_cycles(3000);
    shared_open = 0;
    foreach (expect_table[k]) begin
      if (expect_table[k].addr[39:7] == shared[39:7]) shared_open++;
    end
    $display("after %0d cycles held: cluster 0 answered %0d reads, %0d requests of its line open",
             cycle - held_cycles, reads_done[0] - c0_done0, shared_open);
    if (held_rate < 0.9 * base_rate) begin
      $fatal(1, "MISMATCH others fell to %0.1f bytes a cycle from %0.1f while cluster 0 held",
             held_rate, base_rate);
    end

    // Credits return; every request completes and cluster 0 in order
    credit_hold[0] = 1'b0;
    wait_idle();
    if (reads_done[0] - c0_done0 != 7) begin
      $fatal(1, "MISMATCH cluster 0 answered %0d of its 7 reads", reads_done[0] - c0_done0);
    end
    for (int i = 1; i < done_seq[0].size(); i++) begin
      for (int j = 0; j < i; j++) begin
        if ((done_addr[0][i][39:7] == done_addr[0][j][39:7]) && (done_seq[0][i] < done_seq[0][j])) begin
          $fatal(1, "MISMATCH cluster 0 reads of %h answered out of order", done_addr[0][i]);
        end
      end
    end
    $display("cluster 0: every read answered, reads of one line in order");
    send_limit = 6;
    u_mem.set_latency(60, 30, 20);
    credit_delay_max = 4;
  endtask

  // Four 256-byte reads of cluster 0 miss while the second line of each
  // waits behind a read of cluster 1, which withholds its credits. The
  // first lines fill and wait in the hold RAM for their second lines, so
  // they alone must not take all of cluster 0's room.
  task automatic case_block_misses();
    /*verilator no_inline_task*/
    logic [39:0] block[4];
    logic [39:0] own[2];
    $display("case: block reads of one cluster waiting for their second lines");
    u_mem.set_latency(100, 30, 0);
    for (int i = 0; i < 2; i++) begin
      own[i] = make_addr(21'h6400 + 21'(i), 9'(300 + i), 1'b0, 7'd0);
      read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, own[i]);
    end
    wait_idle();
    send_limit = 64;
    credit_hold[1] = 1'b1;
    for (int i = 0; i < 4; i++) begin
      block[i] = make_addr(21'h6300 + 21'(i), 9'(280 + i), 1'b0, 7'd0);
      read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, block[i] + 128);
    end
    for (int i = 0; i < 2; i++) read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, own[i]);
    wait_cycles(30);
    for (int i = 0; i < 4; i++) read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, block[i]);
    wait_cycles(600);
    credit_hold[1] = 1'b0;
    wait_idle();
    send_limit = 6;
    u_mem.set_latency(60, 30, 20);
  endtask

  // Every read misses at 192 cycles of memory latency
  task automatic case_reads_in_flight();
    /*verilator no_inline_task*/
    longint window_start;
    longint window_stop;
    longint open_sum;
    longint axi_sum;
    longint lines0;
    longint done_total;
    real in_flight;
    real bandwidth;
    int count;
    count = 250;
    $display("case: line reads in flight, every read missing");
    u_mem.set_latency(192, 30, 0);
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    credit_delay_max = 1;
    open_sum = 0;
    axi_sum = 0;
    window_start = 0;
    window_stop = 0;
    fork
      begin
        for (int c = 0; c < CLUSTERS; c++) begin
          automatic int cc = c;
          fork
            for (int n = 0; n < count; n++) begin
              read(cc, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128,
                   make_addr(21'h1_0000 + 21'(n * CLUSTERS + cc), 9'($urandom_range(511)),
                             1'($urandom()), 7'd0));
            end
          join_none
        end
        wait fork;
      end
      // Window: from 400 cycles in to the last request sent
      begin
        wait_cycles(400);
        window_start = cycle;
        lines0 = 0;
        for (int c = 0; c < CLUSTERS; c++) lines0 += reads_done[c];
        while (reads_left_to_send()) begin
          @(posedge clk);
          open_sum += reads_open;
          axi_sum += axi_reads_open;
        end
        window_stop = cycle;
        done_total = 0;
        for (int c = 0; c < CLUSTERS; c++) done_total += reads_done[c];
      end
    join
    wait_idle();
    in_flight = real'(open_sum) / real'(window_stop - window_start);
    bandwidth = 128.0 * real'(done_total - lines0) / real'(window_stop - window_start);
    $display("reads in flight: %0.1f on average over %0d cycles (target at least 96)", in_flight,
             window_stop - window_start);
    $display("read bandwidth: %0.1f bytes a cycle against 64 (one line every two cycles)",
             bandwidth);
    $display("reads at the memory port: %0.1f on average",
             real'(axi_sum) / real'(window_stop - window_start));
    u_mem.set_latency(60, 30, 20);
    u_mem.set_backpressure(90, 90, 90, 90, 90);
    credit_delay_max = 4;
    if (in_flight < 96.0) begin
      $fatal(1, "MISMATCH %0.1f reads in flight on average, fewer than 96", in_flight);
    end
  endtask

  // True while some cluster still has reads of the window to send
  function automatic bit reads_left_to_send();
    for (int c = 0; c < CLUSTERS; c++) begin
      if (send_q[c].size() > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Block tag operations
  // ===========================================================================

  // Every grant of the set counts, respins and their replays included. Both
  // misses give up a dirty pair.
  task automatic case_block_grants();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [ 8:0] set;
    int          read_miss;
    int          write_miss;
    $display("case: tag operations of managed block misses over dirty pairs");
    set = 9'd62;
    a   = block_addr(0, 12, set);
    preset_code(a, `THB_ZCODE_RAW);
    for (int n = 0; n < 8; n++) begin
      write_full(n, `THB_MTYPE_AGENT, `THB_SIZE_256, block_addr(n % 3, n, set));
    end
    wait_idle();

    count_set  = set;
    set_grants = 0;
    set_grant_cycles.delete();
    set_grant_kinds.delete();
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
    read_miss = set_grants;
    $display("grants of the block read miss:%s", grant_list());

    set_grants = 0;
    set_grant_cycles.delete();
    set_grant_kinds.delete();
    write_full(1, `THB_MTYPE_AGENT, `THB_SIZE_256, block_addr(2, 13, set));
    wait_idle();
    write_miss = set_grants;
    $display("grants of the whole-block write:%s", grant_list());
    count_set = 9'h1ff;

    $display("tag operations: managed block read miss %0d (at most 2), whole-block write %0d (at most 1)",
             read_miss, write_miss);
    if (read_miss > 2) begin
      check_failed("block_grants.read_miss", $sformatf("%0d tag operations, budget 2", read_miss));
    end
    if (write_miss > 1) begin
      check_failed("block_grants.block_write", $sformatf("%0d tag operations, budget 1", write_miss));
    end
  endtask

  `include "tb_l2_slice_block.svh"

  // Line reads of one missing block from two clusters, with the grant
  // distance measured; distances 1, 2 and 3 must each occur
  task automatic case_grant_spacing();
    /*verilator no_inline_task*/
    logic   [39:0] a;
    logic   [ 8:0] set;
    longint        distance;
    bit            seen    [8];
    $display("case: two line reads of one block 1, 2 and 3 grants apart");
    foreach (seen[d]) seen[d] = 1'b0;
    for (int round = 0; round < 2; round++) begin
      for (int delay = 0; delay < 6; delay++) begin
        preset_code(block_addr(round, 20 + delay, 9'(100 + round * 8 + delay)), `THB_ZCODE_RAW);
      end
    end
    for (int round = 0; round < 2; round++) begin
      for (int delay = 0; delay < 6; delay++) begin
        set = 9'(100 + round * 8 + delay);
        a   = block_addr(round, 20 + delay, set);
        wait_idle();
        count_set = set;
        set_grant_cycles.delete();
        read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a + 40'(128 * round));
        wait_cycles(delay);
        read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a + 40'(128 * (1 - round)));
        wait_idle();
        count_set = 9'h1ff;
        if (set_grant_cycles.size() < 2) $fatal(1, "MISMATCH fewer than two grants of set %0d", set);
        distance = set_grant_cycles[1] - set_grant_cycles[0];
        $display("block %h: second line read %0d grants after the first", a, distance);
        if (distance < 8) seen[distance] = 1'b1;

        // A second copy of the block would answer one of these reads stale
        write_full(3, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
        write_full(4, `THB_MTYPE_AGENT, `THB_SIZE_128, a + 128);
        read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
        read(6, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a + 128);
        wait_idle();
      end
    end
    if (!seen[1] || !seen[2] || !seen[3]) begin
      $fatal(1, "MISMATCH grant distances 1, 2 and 3 not all taken (%0b %0b %0b)", seen[1],
             seen[2], seen[3]);
    end
  endtask

  // Hits that use up the response credits of a cluster
  task automatic use_credits(int c, logic [39:0] line_addr, int reads);
    for (int n = 0; n < reads; n++) read(c, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, line_addr);
  endtask

  // A fill that finds no response room for a waiting read must not merge the
  // writes behind that read
  task automatic case_fill_room();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] hot;
    logic [ 8:0] set;

    // Codes first, because a metadata line read for one block holds the next
    preset_code(block_addr(0, 4, 9'd141), `THB_ZCODE_RAW);
    for (int held = 0; held < 2; held++) preset_code(block_addr(1, 5, 9'(152 + held)), `THB_ZCODE_RAW);

    $display("case: load then store of one line, response credits held");
    for (int managed = 0; managed < 2; managed++) begin
      set = 9'(140 + managed);
      hot = case_line(7, set);
      read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, hot);
      wait_idle();
      a = (managed == 1) ? block_addr(0, 4, set) : case_line(8, set);
      u_mem.inject_stall(a, 1'b0, 1, 200);
      credit_hold[0] = 1'b1;
      read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
      write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_64, a);
      use_credits(0, hot, 4);
      wait_cycles(600);
      credit_hold[0] = 1'b0;
      wait_idle();
      read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
      wait_idle();
    end

    $display("case: read, read, write from three clusters on one missing line");
    for (int managed = 0; managed < 2; managed++) begin
      for (int held = 0; held < 2; held++) begin
        set = 9'(150 + managed * 2 + held);
        hot = case_line(7, set);
        read(held + 1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, hot);
        wait_idle();
        a = (managed == 1) ? block_addr(1, 5, set) : case_line(9, set);
        u_mem.inject_stall(a, 1'b0, 1, 200);
        credit_hold[held+1] = 1'b1;
        read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
        wait_cycles(1);
        read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
        wait_cycles(1);
        write_full(3, `THB_MTYPE_AGENT, `THB_SIZE_64, a);
        use_credits(held + 1, hot, 4);
        wait_cycles(600);
        credit_hold[held+1] = 1'b0;
        wait_idle();
        read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
        wait_idle();
      end
    end
  endtask

  // ===========================================================================
  // Never-written sectors
  // ===========================================================================

  // Words of a never-written sector keep whatever the RAM held, so the test
  // writes words with failing check bits there. No read, atomic, scrub pass
  // or eviction of the line may log them.
  function automatic logic [71:0] spoil(logic [71:0] good, int n);
    logic [71:0] bad;
    bad = good;
    bad[(n*7)%64] = !bad[(n*7)%64];
    if (n % 2 == 0) bad[64+(n%8)] = !bad[64+(n%8)];
    return bad;
  endfunction

  task automatic spoil_unwritten(int bank, int row);
    logic [71:0] good;
    good = peek(bank, 0, row);
    for (int w = 4; w < 8; w++) poke(bank, w, row, spoil(good, w));
    for (int w = 0; w < 8; w++) poke(bank + 1, w, row, spoil(good, w + 8));
  endtask

  int unwritten_failures;

  // Each path is checked and reported before the case fails
  task automatic expect_no_records(string what);
    if (evt_heard.size() != 0) begin
      show_heard();
      $display("MISMATCH %0d records after %s of a line with never-written sectors",
               evt_heard.size(), what);
      unwritten_failures++;
    end
    evt_heard.delete();
  endtask

  task automatic case_unwritten_sectors();
    /*verilator no_inline_task*/
    localparam logic [8:0] SET = 9'd6;
    logic [39:0] a;
    logic [63:0] word;
    logic [71:0] stored;
    int found;
    int found_bank;
    int found_row;
    longint start;
    $display("case: one written sector beside never-written ones");
    a = make_addr(21'h1a000, SET, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_32, a);
    wait_idle();
    wait_cycles(50);

    // First word of the sector among the rows of its set, bank 0 or 2
    for (int i = 0; i < 8; i++) word[i*8+:8] = image_read(a + 40'(i));
    found = 0;
    found_bank = 0;
    found_row = 0;
    for (int row = int'(SET) * 8; row < int'(SET) * 8 + 8; row++) begin
      for (int bank = 0; bank < 4; bank += 2) begin
        stored = peek(bank, 0, row);
        if (stored[63:0] == word) begin
          found_bank = bank;
          found_row = row;
          found++;
        end
      end
    end
    if (found != 1) $fatal(1, "MISMATCH first word of %h found %0d times in its set", a, found);
    spoil_unwritten(found_bank, found_row);
    evt_heard.delete();
    evt_listen = 1'b1;
    unwritten_failures = 0;

    // Sector read and an atomic on the written sector
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, a);
    wait_idle();
    atomic(2, `THB_MTYPE_AGENT, 1'b0, a + 40'd8, `THB_AMO_ADD, 1'b1, 64'h0123_4567_89ab_cdef,
           64'd0);
    wait_idle();
    wait_cycles(50);
    expect_no_records("a read and an atomic");

    // Scrub pass over the set
    spoil_unwritten(found_bank, found_row);
    scrub_interval <= 24'd2;
    scrub_enable <= 1'b1;
    start = cycle;
    while (u_dut.u_maint.u_scrub.line_reg[`THB_L2_SET_W+`THB_L2_WAY_W-1:`THB_L2_WAY_W] != SET + 9'd1)
    begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "MISMATCH scrubber did not pass set %0d", SET);
    end
    scrub_enable <= 1'b0;
    wait_cycles(100);
    expect_no_records("a scrub pass");

    // Eviction by 20 other lines of the set
    spoil_unwritten(found_bank, found_row);
    for (int t = 0; t < 20; t++) begin
      read(t % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, make_addr(21'h1a100 + 21'(t), SET, 1'b0,
                                                                   7'd0));
    end
    wait_idle();
    wait_cycles(200);
    expect_no_records("an eviction");
    evt_listen = 1'b0;
    check_memory_line(a);
    for (int g = 0; g < 16; g++) begin
      if (u_mem.poison_memory.exists((a >> 3) + 40'(g)) && u_mem.poison_memory[(a>>3)+40'(g)]) begin
        $fatal(1, "MISMATCH granule %0d of %h written with poison", g, a);
      end
    end
    if (unwritten_failures != 0) $fatal(1, "MISMATCH records from never-written sectors");
    $display("no records from the never-written sectors");
  endtask

  `include "tb_l2_slice_evict_ce.svh"
  `include "tb_l2_slice_merge_ce.svh"
  `include "tb_l2_slice_wait_ecc.svh"
  `include "tb_l2_slice_reach.svh"
  `include "tb_l2_slice_rsp_ecc.svh"

  // ===========================================================================
  // Verdict
  // ===========================================================================

  // A named check that lets the run go on to its verdict.
  // dv/known_failures.txt matches the name after CHECK FAILED.
  string check_errors[$];

  function automatic void check_failed(string name, string text);
    $display("CHECK FAILED %s: %s", name, text);
    check_errors.push_back(name);
  endfunction

  task automatic run_verdict();
    if (check_errors.size() != 0) begin
      $display("TEST FAILED %0d checks", check_errors.size());
      $fatal(1, "%0d checks failed", check_errors.size());
    end
    $display("TEST PASSED");
    $finish;
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace=%h", trace_line));
    void'($urandom(seed));
    count_set = 9'h1ff;
    for (int s = 0; s < 4; s++) pool_set[s] = 9'($urandom());
    for (int t = 0; t < 24; t++) pool_tag[t] = 21'($urandom()) & 21'h0f_ffff;
    set_a = 9'd17;
    set_b = 9'd300;
    u_mem.set_backpressure(90, 90, 90, 90, 90);
    for (int c = 0; c < CLUSTERS; c++) begin
      rsp_held[c] = 0;
      ack_held[c] = 0;
      open_key[c] = -1;
    end

    // Reset with a request waiting for the first admitted cycle
    do_reset(5);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, make_addr(21'h42, 9'd5, 1'b0, 7'd0));
    wait_init();
    wait_idle();

    // Never-written sectors alone
    if ($test$plusargs("unwritten_sectors")) begin
      case_unwritten_sectors();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("evict_ce")) begin
      case_evict_ce();
      final_check();
      run_verdict();
    end

    if ($test$plusargs("merge_ce")) begin
      case_merge_ce();
      final_check();
      run_verdict();
    end

    if ($test$plusargs("wait_ecc")) begin
      case_wait_ecc();
      final_check();
      run_verdict();
    end

    // Decompress in place alone
    if ($test$plusargs("decompress")) begin
      setup_surfaces();
      case_decompress();
      $display("TEST PASSED");
      $finish;
    end

    // Fast clear cases alone
    if ($test$plusargs("fast_clear")) begin
      setup_surfaces();
      case_fast_clear();
      case_clear_race();
      case_clear_parked();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    // Requests of one line between its set's park list and a tracker's list
    if ($test$plusargs("park_lists")) begin
      if (!$value$plusargs("park_only=%s", park_only)) park_only = "";
      if (park_only == "" || park_only == "store_order") case_park_store_order();
      if (park_only == "" || park_only == "progress") case_park_list_progress();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    // The atomic and ordering hazards alone
    if ($test$plusargs("hazards")) begin
      hazard_cases();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("refetch_queue")) begin
      case_refetch_queue_full();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("refetch_order")) begin
      case_refetch_younger_write();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    // The poisoned refetch alone
    if ($test$plusargs("poison_refetch_read")) begin
      case_data_double_dirty();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("decomp_errors")) begin
      setup_surfaces();
      case_decomp_errors();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("wbb_lines")) begin
      case_wbb_line_records();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("wb_timeout")) begin
      case_wb_timeout();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("staging")) begin
      case_staging_line_table(1'b0);
      case_staging_line_table(1'b1);
      setup_surfaces();
      case_staging_evict_queue(1'b0);
      case_staging_evict_queue(1'b1);
      case_staging_fill_payload();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("rsp_ecc")) begin
      case_rsp_ecc();
      final_check();
      run_verdict();
    end

    if ($test$plusargs("managed_double")) begin
      setup_surfaces();
      case_managed_double();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("refetch_pair")) begin
      setup_surfaces();
      case_refetch_fetched_only();
      case_refetch_pair_join();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("stalled")) begin
      case_block_misses();
      case_stalled_cluster();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("block_grants")) begin
      setup_surfaces();
      case_block_grants();
      final_check();
      run_verdict();
    end

    if ($test$plusargs("block_split")) begin
      setup_surfaces();
      case_block_split();
      final_check();
      run_verdict();
    end

    if ($test$plusargs("meta_fill_lost")) begin
      setup_surfaces();
      case_meta_fill_lost(1'b0, 9'd60);
      case_meta_fill_lost(1'b1, 9'd70);
      case_meta_fill_lost_write(9'd90);
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("meta_line_lost")) begin
      setup_surfaces();
      case_meta_line_lost((seed % 2 == 1) ? 2'b10 : 2'b11);
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("in_flight")) begin
      case_reads_in_flight();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("grant_spacing")) begin
      setup_surfaces();
      case_grant_spacing();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("fill_room")) begin
      setup_surfaces();
      case_fill_room();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("reach")) begin
      setup_surfaces();
      case_reach_served_join();
      case_reach_fill_room();
      final_check();
      run_verdict();
    end

    if ($test$plusargs("block_read")) begin
      setup_surfaces();
      case_block_read_latency();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("depth")) begin
      setup_surfaces();
      case_fill_latency_codes();
      case_fill_forward();
      case_evict_pressure();
      case_codec_rate();
      case_compressor_rate();
      case_code_read_timeout();
      final_check();
      $display("TEST PASSED");
      $finish;
    end

    case_basic();
    case_tag_accesses();
    case_sectors();
    case_merge();
    case_memory_types();
    case_atomics();
    case_atomic_array_port();
    case_atomic_mem_error();
    case_atomic_replay_pending();
    case_atomic_replay_short();
    case_evictions();
    case_seventeen();
    case_wbb_full();
    case_two_acquires();
    case_cases_from_model();
    case_tag_ecc();
    case_flush_range();
    case_invalidate_range();
    case_flush_all();
    case_invalidate_all();
    case_scrub();
    case_scrub_double();
    case_quarantine_write();
    case_quarantine_timeout();
    case_tag_double();
    case_tag_double_pending();
    case_tag_double_setword();
    case_data_double_dirty();
    case_data_double_clean();
    case_refetch_queue_full();
    case_refetch_younger_write();
    case_poison_fill();
    setup_surfaces();
    case_managed_pairs();
    case_nine_fills();
    case_managed_evictions();
    report_managed();
    case_compressed_fills();
    case_fill_latency();
    case_codec_rate();
    case_code_read_fails();
    case_code_read_fails_later();
    case_failed_block_fill();
    case_fast_clear();
    case_clear_race();
    case_clear_parked();

    $display("case: random traffic with reset");
    random_traffic(1500, (seed % 2 == 1) ? 700 : -1);
    random_traffic(1500, -1);
    final_check();
    hit_bandwidth();

    $display("requests accepted %0d, response beats %0d", accepted, rsp_beats);
    $display("atomics: %0d in the L2, %0d in memory, %0d failed", amo_l2_done, amo_mem_done,
             amo_errors);
    if (amo_l2_done == 0 || amo_mem_done == 0 || amo_errors == 0) begin
      $fatal(1, "MISMATCH an atomic path was never taken");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "WATCHDOG: run exceeded its cycle budget");
  end

  // ===========================================================================
  // Counterexamples of the tag-pipeline model, on a 16-way set
  // ===========================================================================

  function automatic logic [39:0] case_line(int n, logic [8:0] set);
    return make_addr(21'h4000 + 21'(n), set, 1'b0, 7'd0);
  endfunction

  // Fills the set with lines whose reads stay in memory for a while
  task automatic hold_ways(int count, logic [8:0] set, int first, int cycles);
    for (int n = 0; n < count; n++) begin
      u_mem.inject_stall(case_line(first + n, set), 1'b0, 1, cycles);
      read(3 + n % 5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, case_line(first + n, set));
    end
  endtask

  task automatic wait_read_done();
    longint done;
    done = u_mem.reads_done;
    while (u_mem.reads_done == done) @(posedge clk);
  endtask

  task automatic case_cases_from_model();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] b;
    logic [39:0] c;
    logic [ 8:0] set;

    $display("case: l2tag_fill_merge");
    set = 9'd40;
    a   = case_line(0, set);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    wait_read_done();
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    wait_idle();

    $display("case: l2tag_no_way_parks");
    set = 9'd41;
    hold_ways(14, set, 10, 400);
    a = case_line(0, set);
    b = case_line(1, set);
    c = case_line(2, set);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, b);
    wait_cycles(2);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, c);
    wait_idle();

    // The store must reach decide between the fill of A and the replay of
    // the parked load, so the case runs over a range of delays
    $display("case: l2tag_park_behind");
    for (int delay = 0; delay < 24; delay += 2) begin
      set = 9'(200 + delay);
      hold_ways(14, set, 30, 300);
      a = case_line(0, set);
      b = case_line(1, set);
      c = case_line(2, set);
      u_mem.inject_stall(a, 1'b0, 1, 20);
      u_mem.inject_stall(b, 1'b0, 1, 24);
      wait_cycles(40);
      read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
      wait_cycles(4);
      read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, b);
      wait_cycles(4);
      read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, c);
      wait_read_done();
      wait_cycles(delay);
      write_full(2, `THB_MTYPE_AGENT, `THB_SIZE_128, c);
      wait_idle();
    end

    $display("case: l2tag_uncached_read_visible");
    set = 9'd43;
    for (int same = 0; same < 2; same++) begin
      a = make_addr(21'h4100 + 21'(same), set, 1'b0, 7'd0);
      u_mem.inject_stall(a, 1'b0, 1, 200);
      read(0, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_64, a);
      wait_cycles(2);
      write_full(same == 1 ? 0 : 1, `THB_MTYPE_UNCACHED, `THB_SIZE_64, a);
      wait_idle();
      fence(2, `THB_XOP_SYS_BARRIER);
      wait_idle();
    end

    $display("case: l2tag_uncached_write_wbb_match");
    set = 9'd45;
    a   = make_addr(21'h4200, set, 1'b0, 7'd0);
    u_mem.hold_channel("aw", 1'b1);
    write_full(0, `THB_MTYPE_UNCACHED, `THB_SIZE_64, a);
    wait_cycles(1);
    read(0, `THB_MTYPE_UNCACHED, 1'b0, `THB_SIZE_64, a);
    wait_cycles(300);
    u_mem.hold_channel("aw", 1'b0);
    wait_idle();

    $display("case: l2tag_victim_wbb_match");
    set = 9'd44;
    a   = case_line(0, set);
    b   = case_line(1, set);
    c   = case_line(2, set);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, c);
    wait_idle();
    for (int n = 0; n < 14; n++) begin
      read(n % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, case_line(50 + n, set));
      wait_idle();
    end
    write_full(1, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    wait_idle();
    u_mem.hold_channel("aw", 1'b1);
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, b);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, c);
    wait_cycles(400);
    u_mem.hold_channel("aw", 1'b0);
    wait_idle();
  endtask

  // ===========================================================================
  // Maintenance commands and scrubber
  // ===========================================================================

  int maint_done_count = 0;
  int maint_err_count = 0;
  int held_cycles = 0;
  int data_events = 0;
  logic [`THB_EVT_W-1:0] last_data_event;
  logic [`THB_EVT_W-1:0] scrub_events[$];

  always @(posedge clk) begin
    if (rst_n && u_dut.new_hold && u_dut.in_valid) held_cycles++;
    if (rst_n && m_maint_done) begin
      maint_done_count++;
      if (m_maint_err) maint_err_count++;
    end
    if (rst_n && m_evt_valid && m_evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == `THB_EVT_SCRUB) begin
      data_events++;
      last_data_event = m_evt_data;
      scrub_events.push_back(m_evt_data);
    end
  end

  // A done pulse seen by a waiting task is counted one edge later
  task automatic settle_done();
    @(negedge clk);
    while (m_maint_done) @(negedge clk);
  endtask

  // Returns once the slice has taken the command
  task automatic maint_issue(logic [2:0] op, logic [39:0] lo, logic [39:0] hi, int surface);
    @(posedge clk);
    s_maint_valid <= 1'b1;
    s_maint_op <= op;
    s_maint_start <= lo;
    s_maint_end <= hi;
    s_maint_surface <= 4'(surface);
    @(negedge clk);
    while (!s_maint_ready) @(negedge clk);
    @(posedge clk);
    s_maint_valid <= 1'b0;
  endtask

  task automatic maint_wait(int done_before, string what);
    longint start;
    start = cycle;
    while (maint_done_count == done_before) begin
      @(posedge clk);
      if (cycle - start > 200000) $fatal(1, "MISMATCH %s not done in 200000 cycles", what);
    end
    if (maint_err_count != 0) $fatal(1, "MISMATCH %s completed with an error", what);
    $display("%s done in %0d cycles", what, cycle - start);
  endtask

  task automatic maint_run(logic [2:0] op, logic [39:0] lo, logic [39:0] hi, int surface,
                           string what);
    int done_before;
    settle_done();
    done_before = maint_done_count;
    maint_issue(op, lo, hi, surface);
    maint_wait(done_before, what);
  endtask

  // A byte the model knows for a plain line, with memory as the only other copy
  function automatic bit plain_byte(logic [39:0] a);
    return (surface_of(a) < 0) && !host_written.exists(a);
  endfunction

  function automatic bit in_range(logic [39:0] a, logic [39:0] lo, logic [39:0] hi);
    return ({a[39:7], 7'd0} >= lo) && ({a[39:7], 7'd0} < hi);
  endfunction

  // Every byte written to a plain line of the range is in memory
  task automatic check_flushed(logic [39:0] lo, logic [39:0] hi, string what);
    int count;
    count = 0;
    foreach (image[a]) begin
      if (plain_byte(a) && in_range(a, lo, hi)) begin
        if (u_mem.backdoor_read(a) !== image[a]) begin
          $fatal(1, "MISMATCH %s: memory %h holds %h, expected %h", what, a, u_mem.backdoor_read(a),
                 image[a]);
        end
        count++;
      end
    end
    $display("%s: %0d bytes checked in memory", what, count);
  endtask

  // A dropped line reads as memory holds it
  task automatic model_invalidate(logic [39:0] lo, logic [39:0] hi);
    foreach (image[a]) begin
      if (plain_byte(a) && in_range(a, lo, hi)) image[a] = u_mem.backdoor_read(a);
    end
  endtask

  function automatic bit line_in_memory(logic [39:0] line);
    for (int i = 0; i < 128; i++) begin
      if (image.exists(line + 40'(i)) && (u_mem.backdoor_read(line + 40'(i)) !== image[line+40'(i)]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [39:0] range_line(int n, bit in_window);
    return make_addr(in_window ? (21'h15100 + 21'(n % 2)) : (21'h15102 + 21'(n % 2)), 9'(37 * n + 5),
                     1'(n / 2), 7'd0);
  endfunction

  task automatic case_flush_range();
    /*verilator no_inline_task*/
    logic [39:0] lo;
    logic [39:0] hi;
    longint reads0;
    $display("case: flush range");
    lo = {21'h15100, 19'd0};
    hi = {21'h15102, 19'd0};
    for (int n = 0; n < 8; n++) begin
      write_full(n, `THB_MTYPE_AGENT, `THB_SIZE_128, range_line(n, 1'b1));
      write_full(n, `THB_MTYPE_AGENT, `THB_SIZE_128, range_line(n, 1'b0));
    end
    wait_idle();
    maint_run(`THB_MAINT_FLUSH_RANGE, lo, hi, 0, "flush range");
    check_flushed(lo, hi, "flush range");
    for (int n = 0; n < 8; n++) begin
      if (line_in_memory(range_line(n, 1'b0))) begin
        $fatal(1, "MISMATCH flush range wrote back %h outside the range", range_line(n, 1'b0));
      end
    end

    // Lines of the range are gone, the others still hit
    reads0 = u_mem.reads_done;
    for (int n = 0; n < 8; n++) read(n, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, range_line(n, 1'b1));
    wait_idle();
    if (u_mem.reads_done - reads0 != 8) begin
      $fatal(1, "MISMATCH %0d memory reads after flush range, expected 8", u_mem.reads_done - reads0);
    end
    reads0 = u_mem.reads_done;
    for (int n = 0; n < 8; n++) read(n, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, range_line(n, 1'b0));
    wait_idle();
    if (u_mem.reads_done != reads0) $fatal(1, "MISMATCH lines outside the flushed range missed");
  endtask

  task automatic case_invalidate_range();
    /*verilator no_inline_task*/
    logic [39:0] lo;
    logic [39:0] hi;
    $display("case: invalidate range");
    lo = {21'h15102, 19'd0};
    hi = {21'h15104, 19'd0};
    for (int n = 0; n < 8; n++) begin
      write_full(n, `THB_MTYPE_AGENT, `THB_SIZE_128, range_line(n, 1'b0));
      write_partial(n, `THB_MTYPE_AGENT, `THB_SIZE_64, range_line(n, 1'b1) + 64);
    end
    wait_idle();
    maint_run(`THB_MAINT_INVAL_RANGE, lo, hi, 0, "invalidate range");
    for (int n = 0; n < 8; n++) begin
      if (line_in_memory(range_line(n, 1'b0))) begin
        $fatal(1, "MISMATCH invalidate range wrote back %h", range_line(n, 1'b0));
      end
    end
    model_invalidate(lo, hi);
    for (int n = 0; n < 8; n++) begin
      read(n, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, range_line(n, 1'b0));
      read(n, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, range_line(n, 1'b1));
    end
    wait_idle();
  endtask

  task automatic case_flush_all();
    /*verilator no_inline_task*/
    $display("case: flush all");
    for (int n = 0; n < 24; n++) begin
      write_full(n % 8, `THB_MTYPE_AGENT, `THB_SIZE_128, make_addr(21'h16000 + 21'(n), 9'(n * 21),
                                                                      1'(n), 7'd0));
    end
    wait_idle();
    maint_run(`THB_MAINT_FLUSH_ALL, 40'd0, 40'd0, 0, "flush all");
    check_flushed(40'd0, {40{1'b1}}, "flush all");
  endtask

  task automatic case_invalidate_all();
    /*verilator no_inline_task*/
    logic [39:0] a;
    $display("case: invalidate all");
    for (int n = 0; n < 8; n++) begin
      a = make_addr(21'h16100 + 21'(n), 9'(n * 53 + 2), 1'b0, 7'd0);
      write_full(n, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    end
    wait_idle();
    maint_run(`THB_MAINT_INVAL_ALL, 40'd0, 40'd0, 0, "invalidate all");
    wait_cycles(200);
    model_invalidate(40'd0, {40{1'b1}});
    for (int n = 0; n < 8; n++) begin
      read(n, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128,
           make_addr(21'h16100 + 21'(n), 9'(n * 53 + 2), 1'b0, 7'd0));
    end
    wait_idle();
  endtask

  // A single-bit flip in a line that no client touches is found and fixed
  // by the scrubber. The line is the only one of its empty set, so it sits
  // in way 0: bank 0 holds half 0 at row {set, 3'b000}.
  task automatic case_scrub();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [71:0] original;
    logic [71:0] flipped;
    int events_before;
    longint start;
    $display("case: scrubber pass with a single-bit data error");
    a = make_addr(21'h17000, 9'd1, 1'b0, 7'd0);
    write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    wait_idle();
    wait_cycles(50);
    original = peek(0, 3, 8);
    flipped = original;
    flipped[17] = ~flipped[17];
    poke(0, 3, 8, flipped);
    events_before = data_events;
    scrub_interval <= 24'd2;
    scrub_enable <= 1'b1;
    start = cycle;
    while (data_events == events_before) begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "MISMATCH scrubber found no error in 20000 cycles");
    end
    scrub_enable <= 1'b0;
    wait_cycles(100);
    if (data_events != events_before + 1) begin
      $fatal(1, "MISMATCH %0d data events from one flip", data_events - events_before);
    end
    if (last_data_event[`THB_EVT_SEV] !== `THB_EVT_SEV_CORRECTED ||
        last_data_event[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] !== a) begin
      $fatal(1, "MISMATCH scrubber event %h", last_data_event);
    end
    if (peek(0, 3, 8) !== original) begin
      $fatal(1, "MISMATCH scrubber left %h, expected %h", peek(0, 3, 8), original);
    end
    $display("scrubber corrected the word in %0d cycles", cycle - start);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    wait_idle();
  endtask

  // Every block of the surface now reads as its clear value
  // Flips two bits of the first word of a line, found among the rows of its
  // set in bank 0 (even way) or bank 2 (odd way)
  task automatic flip_double(logic [39:0] a);
    logic [63:0] word;
    logic [71:0] stored;
    int found;
    int first_row;
    for (int i = 0; i < 8; i++) word[i*8+:8] = image_read(a + 40'(i));
    first_row = int'(a[18:10]) * 8;
    found = 0;
    for (int row = first_row; row < first_row + 8; row++) begin
      // The half picks the bank within its way parity
      for (int bank = int'(a[6]); bank < 4; bank += 2) begin
        stored = peek(bank, int'(a[5:3]), row);
        if (stored[63:0] == word) begin
          stored[5]  = !stored[5];
          stored[44] = !stored[44];
          poke(bank, int'(a[5:3]), row, stored);
          found++;
        end
      end
    end
    if (found != 1) $fatal(1, "MISMATCH word %h found %0d times in its set", a, found);
  endtask

  // The scrubber finds a double-bit word in a clean line, which is dropped
  // and refetched, and one in a dirty line, which is poisoned
  task automatic case_scrub_double();
    /*verilator no_inline_task*/
    logic [39:0] c;
    logic [39:0] d;
    int events_before;
    bit seen_clean;
    bit seen_dirty;
    longint start;
    $display("case: scrubber finds double-bit words in a clean and a dirty line");
    c = make_addr(21'h17100, 9'd2, 1'b0, 7'd0);
    d = make_addr(21'h17200, 9'd3, 1'b0, 7'd0);
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, c);
    write_full(2, `THB_MTYPE_AGENT, `THB_SIZE_128, d);
    wait_idle();
    wait_cycles(50);
    flip_double(c);
    flip_double(d);
    error_chunks[d[39:6]] = 1'b1;
    events_before = scrub_events.size();
    scrub_interval <= 24'd2;
    scrub_enable <= 1'b1;
    start = cycle;
    seen_clean = 1'b0;
    seen_dirty = 1'b0;
    while (!(seen_clean && seen_dirty)) begin
      @(posedge clk);
      if (cycle - start > 40000) $fatal(1, "MISMATCH scrubber reports missing after 40000 cycles");
      for (int i = events_before; i < scrub_events.size(); i++) begin
        if (scrub_events[i][`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] == c) begin
          if (scrub_events[i][`THB_EVT_SEV] !== `THB_EVT_SEV_CORRECTED) begin
            $fatal(1, "MISMATCH clean line %h reported uncorrected", c);
          end
          seen_clean = 1'b1;
        end else if (scrub_events[i][`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] == d) begin
          if (scrub_events[i][`THB_EVT_SEV] !== `THB_EVT_SEV_UNCORRECTED) begin
            $fatal(1, "MISMATCH dirty line %h reported corrected", d);
          end
          seen_dirty = 1'b1;
        end
      end
      events_before = scrub_events.size();
    end
    scrub_enable <= 1'b0;
    wait_cycles(100);
    $display("scrubber reported both lines in %0d cycles", cycle - start);

    // The clean line reads as memory holds it, the dirty one fails
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, c);
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d);
    read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d + 64);
    wait_idle();

    // The report poisoned the word's sector in the tag, so the eviction sends
    // every granule of that sector with WPOISON
    for (int t = 0; t < 20; t++) begin
      read(t % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, make_addr(21'h17300 + 21'(t), 9'd3, 1'b0,
                                                                   7'd0));
    end
    wait_idle();
    wait_cycles(200);
    for (int g = 0; g < 4; g++) begin
      if (!u_mem.poison_memory.exists((d >> 3) + 40'(g)) || !u_mem.poison_memory[(d>>3)+40'(g)]) begin
        $fatal(1, "MISMATCH granule %0d of the scrubbed dirty sector of %h written without poison", g,
               d);
      end
    end
    if (u_mem.poison_memory.exists((d >> 3) + 40'd4) && u_mem.poison_memory[(d>>3)+40'd4]) begin
      $fatal(1, "MISMATCH the second sector of %h written with poison", d);
    end
    read(6, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, d);
    wait_idle();
    error_chunks.delete(d[39:6]);
    write_full(6, `THB_MTYPE_AGENT, `THB_SIZE_128, d);
    wait_idle();
  endtask

  task automatic model_clear_surface(int s);
    zblock_t blk;
    logic [39:0] a;
    blk = clear_block(s);
    foreach (image[a]) begin
      if (surface_of(a) == s) image[a] = blk[8*int'(a[7:0])+:8];
    end
  endtask

  function automatic void model_clear_block(logic [39:0] a);
    zblock_t blk;
    blk = clear_block(surface_of(a));
    for (int i = 0; i < 256; i++) image[{a[39:8], 8'd0}+40'(i)] = blk[8*i+:8];
  endfunction

  // Review finding 17: a read and a small store during the clear are held
  // until the block is CLEAR
  task automatic case_fast_clear();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] blocks[$];
    logic [39:0] race;
    int done_before;
    $display("case: fast clear (finding 17)");
    for (int n = 0; n < 6; n++) begin
      a = block_addr(0, n + 8, 9'(200 + n));
      write_block(n, a, n + 1);
      blocks.push_back(a);
    end
    wait_idle();
    race = block_addr(0, 9, 9'd230);
    held_cycles = 0;
    settle_done();
    done_before = maint_done_count;
    maint_issue(`THB_MAINT_FAST_CLEAR, 40'd0, 40'd0, 0);
    model_clear_surface(0);
    foreach (blocks[i]) model_clear_block(blocks[i]);
    model_clear_block(race);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, race);
    write_partial(2, `THB_MTYPE_AGENT, `THB_SIZE_32, race + 32);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, race);
    maint_wait(done_before, "fast clear");
    wait_idle();
    $display("fast clear held the request queue for %0d cycles", held_cycles);
    if (held_cycles == 0) $fatal(1, "MISMATCH no request was held during the fast clear");
    foreach (blocks[i]) read(i, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, blocks[i]);
    wait_idle();
    flush_codes();
    if (maint_err_count != 0) $fatal(1, "MISMATCH flush after fast clear failed");
    foreach (blocks[i]) begin
      if (memory_code(blocks[i]) !== `THB_ZCODE_CLEAR) begin
        $fatal(1, "MISMATCH code of cleared block %h is %0d", blocks[i], memory_code(blocks[i]));
      end
    end
    check_stored(race);
    for (int n = 0; n < 8; n++) begin
      a = block_addr(0, 3 * n + 1, 9'(n * 61));
      if (!image.exists(a) && (memory_code(a) !== `THB_ZCODE_CLEAR)) begin
        $fatal(1, "MISMATCH code of untouched block %h is %0d", a, memory_code(a));
      end
    end
  endtask

  // A dirty block is evicted while the metadata line of its super-tile is
  // still being fetched, and a fast clear of its surface starts meanwhile
  task automatic case_clear_race();
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] code_line;
    int done_before;
    int stall_rule;
    longint stall_start;
    $display("case: eviction under a metadata miss and a fast clear");

    // Nothing is dirty after the flush, so dropping the whole cache changes
    // no value and leaves the block's metadata line out of the cache. The
    // flush starts on a rising edge, because its task raises valid at once.
    @(posedge clk);
    flush_codes();
    maint_run(`THB_MAINT_INVAL_ALL, 40'd0, 40'd0, 0, "invalidate all");
    a = block_addr(2, 31, 9'd411);
    write_block(0, a, 2);
    wait_idle();
    code_line = code_place(a) >> 7;
    u_mem.inject_stall(code_line, 1'b0, 1, 1500);
    stall_rule = u_mem.stall_rules.size() - 1;
    stall_start = cycle;
    for (int n = 0; n < 20; n++) begin
      write_full(n % 8, `THB_MTYPE_AGENT, `THB_SIZE_128, make_addr(21'h16200 + 21'(n), 9'd411,
                                                                      1'(n), 7'd0));
    end
    wait_idle();
    settle_done();
    done_before = maint_done_count;
    // The clear starts as soon as the held metadata read is out
    while (u_mem.stall_rules[stall_rule].count != 0 && cycle - stall_start < 1000) begin
      @(posedge clk);
    end
    if (u_mem.stall_rules[stall_rule].count != 0 || cycle - stall_start >= 1000) begin
      $fatal(1, "MISMATCH the metadata read of the evicted block is not in flight (%0d, %0d cycles)",
             u_mem.stall_rules[stall_rule].count, cycle - stall_start);
    end
    $display("fast clear starts %0d cycles after the held metadata read was set up",
             cycle - stall_start);
    maint_issue(`THB_MAINT_FAST_CLEAR, 40'd0, 40'd0, 2);
    model_clear_surface(2);
    model_clear_block(a);
    maint_wait(done_before, "fast clear under a metadata miss");
    wait_idle();
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
    flush_codes();
    if (memory_code(a) !== `THB_ZCODE_CLEAR) begin
      $fatal(1, "MISMATCH code of the raced block %h is %0d", a, memory_code(a));
    end
  endtask

  // A small store to a block stored compressed parks before a fast clear,
  // because every way pair of its set has a pending line, and the pending
  // reads end long after the walk would pass the set. The store was
  // acknowledged before the command, so the block must end CLEAR, never
  // filled from its old code and dirty after the walk.
  task automatic case_clear_parked();
    /*verilator no_inline_task*/
    logic [  39:0] a;
    logic [  39:0] word;
    logic [2047:0] data;
    logic [ 255:0] mask;
    logic [   8:0] set;
    zblock_t       blk;
    int            done_before;
    $display("case: store parked across a fast clear");
    set = 9'd40;
    a = block_addr(0, 21, set);
    write_block(3, a, 1);
    wait_idle();
    maint_run(`THB_MAINT_FLUSH_RANGE, a, a + 40'd256, 0, "flush before the parked store");
    check_stored(a);
    if (memory_code(a) == `THB_ZCODE_CLEAR) $fatal(1, "MISMATCH block %h is stored CLEAR", a);

    // Sixteen raw reads hold every way of the set for a while
    hold_ways(16, set, 40, 400);
    wait_cycles(60);
    word = a + 40'd160;
    data = random_data();
    mask = '0;
    mask[32+:32] = $urandom();
    issue(4, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_32, word, data, mask);
    wait_cycles(40);
    if (u_dut.u_trk.pne_reg == '0) $fatal(1, "MISMATCH the store to %h did not park", word);

    settle_done();
    done_before = maint_done_count;
    maint_issue(`THB_MAINT_FAST_CLEAR, 40'd0, 40'd0, 0);
    model_clear_surface(0);
    model_clear_block(a);
    maint_wait(done_before, "fast clear over a parked store");
    wait_idle();
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
    flush_codes();
    if (memory_code(a) !== `THB_ZCODE_CLEAR) begin
      $fatal(1, "MISMATCH code of block %h after the parked store and the clear is %0d", a,
             memory_code(a));
    end
  endtask

  // ===========================================================================
  // Decompress in place
  // ===========================================================================

  // Slice of a block address, from the interface hash
  function automatic bit own_block(logic [39:0] a);
    return (a[9:8] ^ fold2(a)) == 2'(SLICE_ID);
  endfunction

  // A 16 KB window of surface 0 holds blocks stored encoded by the reference
  // codec, blocks written through the slice and flushed, and dirty blocks.
  // After command 6 every block of the window must be stored raw with code
  // RAW, and the blocks beside the window must keep their codes.
  task automatic case_decompress();
    /*verilator no_inline_task*/
    logic [39:0] lo;
    logic [39:0] hi;
    logic [39:0] a;
    logic [39:0] window[$];
    logic [39:0] beside[$];
    logic [3:0] beside_code[$];
    int kind[$];
    int stored;
    $display("case: decompress in place");
    lo = SURF_BASE + 40'h40_0000;
    hi = lo + 40'h4000;
    thb_zcodec_stim_pkg::cases.delete();
    thb_zcodec_stim_pkg::add_constants(surfaces[0].format);
    thb_zcodec_stim_pkg::add_planes(surfaces[0].format);
    thb_zcodec_stim_pkg::add_two_planes(surfaces[0].format);
    thb_zcodec_stim_pkg::add_diagonals(surfaces[0].format);
    for (a = lo; a < hi; a += 40'd256) begin
      if (own_block(a)) begin
        window.push_back(a);
        kind.push_back(window.size() % 3);
      end
    end

    // Stored encoded and never cached, window and beside the window. These
    // go first, because the metadata line is not cached yet.
    stored = 0;
    foreach (window[i]) begin
      if (kind[i] == 0) begin
        void'(store_encoded(window[i], thb_zcodec_stim_pkg::cases[
              (7*i)%thb_zcodec_stim_pkg::cases.size()].block));
        stored++;
      end
    end
    for (a = lo - 40'h1000; a < hi + 40'h1000; a += 40'd256) begin
      if (own_block(a) && ((a < lo) || (a >= hi))) begin
        beside.push_back(a);
        beside_code.push_back(store_encoded(a, thb_zcodec_stim_pkg::cases[
                                             beside.size()%thb_zcodec_stim_pkg::cases.size()].block));
      end
    end

    // Written through the slice, then flushed, so the slice stores them
    foreach (window[i]) if (kind[i] == 1) write_block(i % 8, window[i], i);
    wait_idle();
    maint_run(`THB_MAINT_FLUSH_RANGE, lo, hi, 0, "flush before decompress");
    foreach (window[i]) if (kind[i] == 1) check_stored(window[i]);

    // Dirty in the cache when the command starts
    foreach (window[i]) if (kind[i] == 2) write_block(i % 8, window[i], i + 5);
    wait_idle();
    $display("decompress window: %0d blocks, %0d stored encoded, %0d beside it", window.size(),
             stored, beside.size());

    maint_run(`THB_MAINT_DECOMPRESS, lo, hi, 0, "decompress in place");
    wait_idle();
    foreach (window[i]) begin
      if (memory_code(window[i]) !== `THB_ZCODE_RAW) begin
        $fatal(1, "MISMATCH code of block %h after decompress is %0d", window[i],
               memory_code(window[i]));
      end
      for (int b = 0; b < 256; b++) begin
        if (u_mem.backdoor_read(window[i] + 40'(b)) !== image_read(window[i] + 40'(b))) begin
          $fatal(1, "MISMATCH byte %0d of decompressed block %h is %h, expected %h", b, window[i],
                 u_mem.backdoor_read(window[i] + 40'(b)), image_read(window[i] + 40'(b)));
        end
      end
    end
    foreach (beside[i]) begin
      if (memory_code(beside[i]) !== beside_code[i]) begin
        $fatal(1, "MISMATCH code of block %h beside the range is %0d, expected %0d", beside[i],
               memory_code(beside[i]), beside_code[i]);
      end
    end

    // Reads return the same bytes after the command
    foreach (window[i]) read(i % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, window[i]);
    wait_idle();
  endtask

  // Data array backdoor
  localparam int WORDS = 8;
  `define L2D_MEM(b, w) u_dut.u_data.gen_bank[b].u_bank.gen_word[w].u_ram.mem_reg
  `include "thb_l2_data_backdoor.svh"

endmodule
