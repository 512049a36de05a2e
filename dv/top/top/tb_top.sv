// =============================================================================
// tb_top.sv
// Top-level raw-path test of thb_top
// =============================================================================

`timescale 1ns / 1ps
`include "thb_defs.vh"

module tb_top;

  import thb_ref_pkg::*;

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int CLUSTERS = `THB_NUM_CLUSTERS;
  localparam int PORTS = `THB_NUM_SLICES;
  localparam int INIT_LIMIT = 1024;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam longint HANG_CYCLES = 50_000;

  localparam int L1_HIT_TARGET = 8;
  localparam int L2_HIT_TARGET = 36;
  localparam real BANDWIDTH_TARGET = 0.9 * 256.0;

  // Pages of each memory type
  localparam addr_t AGENT_BASE = 40'h00_1000_0000;
  localparam addr_t SYSTEM_BASE = 40'h00_2000_0000;
  localparam addr_t UNCACHED_BASE = 40'h00_3000_0000;
  localparam addr_t CASE_BASE = 40'h00_4000_0000;
  localparam addr_t LITMUS_BASE = 40'h00_5000_0000;
  localparam addr_t STREAM_BASE = 40'h00_6000_0000;
  localparam addr_t DEPTH_BASE = 40'h00_7000_0000;
  localparam int POOL_LINES = 96;

  typedef string string_queue_t[$];

  // Registers
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_WCB_IDLE = 16'h0100;
  localparam logic [15:0] REG_MAINT_CMD = 16'h0200;
  localparam logic [15:0] REG_MAINT_STATUS = 16'h0214;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0300;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint last_progress = 0;
  string  phase = "reset";
  longint watchdog_limit = WATCHDOG_CYCLES;

  always #1 clk = ~clk;

  string shown_phase = "";

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (phase != shown_phase) begin
      $display("[%0d] phase %s", cycle, phase);
      shown_phase = phase;
    end
    if ((watchdog_limit > 0) && (cycle > watchdog_limit)) begin
      $fatal(1, "watchdog: %0d cycles in phase %s", cycle, phase);
    end
    if (cycle - last_progress > HANG_CYCLES) begin
      foreach (model.open[uid]) begin
        $display("OPEN slice %0d %s", slice_of(model.open[uid].addr), model.describe(model.open[uid]));
      end
      $fatal(1, "hang: no response for %0d cycles in phase %s, %0d requests open", HANG_CYCLES,
             phase, model.open_count());
    end
  end

  // ===========================================================================
  // Design ports
  // ===========================================================================

  logic [    CLUSTERS-1:0] s_core_valid;
  logic [    CLUSTERS-1:0] s_core_ready;
  logic [  CLUSTERS*2-1:0] s_core_op;
  logic [  CLUSTERS*2-1:0] s_core_scope;
  logic [  CLUSTERS*2-1:0] s_core_sem;
  logic [  CLUSTERS*2-1:0] s_core_mtype;
  logic [  CLUSTERS*6-1:0] s_core_wave;
  logic [  CLUSTERS*9-1:0] s_core_tag;
  logic [ CLUSTERS*40-1:0] s_core_addr;
  logic [ CLUSTERS*64-1:0] s_core_mask;
  logic [CLUSTERS*512-1:0] s_core_wdata;
  logic [  CLUSTERS*4-1:0] s_core_amo_op;
  logic [    CLUSTERS-1:0] s_core_amo_size;
  logic [ CLUSTERS*64-1:0] s_core_amo_cmp;
  logic [    CLUSTERS-1:0] s_core_rsp_valid;
  logic [    CLUSTERS-1:0] s_core_rsp_ready;
  logic [  CLUSTERS*9-1:0] s_core_rsp_tag;
  logic [CLUSTERS*512-1:0] s_core_rsp_data;
  logic [    CLUSTERS-1:0] s_core_rsp_err;

  logic [    CLUSTERS-1:0] s_zb_valid;
  logic [    CLUSTERS-1:0] s_zb_ready;
  logic [    CLUSTERS-1:0] s_zb_write;
  logic [  CLUSTERS*2-1:0] s_zb_size;
  logic [ CLUSTERS*40-1:0] s_zb_addr;
  logic [  CLUSTERS*6-1:0] s_zb_tag;
  logic [    CLUSTERS-1:0] s_zb_wvalid;
  logic [    CLUSTERS-1:0] s_zb_wready;
  logic [CLUSTERS*512-1:0] s_zb_wdata;
  logic [ CLUSTERS*64-1:0] s_zb_wstrb;
  logic [    CLUSTERS-1:0] s_zb_wlast;
  logic [    CLUSTERS-1:0] s_zb_rsp_valid;
  logic [    CLUSTERS-1:0] s_zb_rsp_ready;
  logic [  CLUSTERS*6-1:0] s_zb_rsp_tag;
  logic [    CLUSTERS-1:0] s_zb_rsp_write;
  logic [CLUSTERS*512-1:0] s_zb_rsp_data;
  logic [  CLUSTERS*2-1:0] s_zb_rsp_beat;
  logic [    CLUSTERS-1:0] s_zb_rsp_last;
  logic [    CLUSTERS-1:0] s_zb_rsp_err;

  logic [     PORTS*8-1:0] m_axi_awid;
  logic [    PORTS*40-1:0] m_axi_awaddr;
  logic [     PORTS*8-1:0] m_axi_awlen;
  logic [     PORTS*3-1:0] m_axi_awsize;
  logic [     PORTS*2-1:0] m_axi_awburst;
  logic [       PORTS-1:0] m_axi_awlock;
  logic [     PORTS*4-1:0] m_axi_awcache;
  logic [     PORTS*3-1:0] m_axi_awprot;
  logic [     PORTS*4-1:0] m_axi_awqos;
  logic [     PORTS*6-1:0] m_axi_awatop;
  logic [       PORTS-1:0] m_axi_awvalid;
  logic [       PORTS-1:0] m_axi_awready;
  logic [   PORTS*512-1:0] m_axi_wdata;
  logic [    PORTS*64-1:0] m_axi_wstrb;
  logic [       PORTS-1:0] m_axi_wlast;
  logic [     PORTS*8-1:0] m_axi_wpoison;
  logic [       PORTS-1:0] m_axi_wvalid;
  logic [       PORTS-1:0] m_axi_wready;
  logic [     PORTS*8-1:0] m_axi_bid;
  logic [     PORTS*2-1:0] m_axi_bresp;
  logic [       PORTS-1:0] m_axi_bvalid;
  logic [       PORTS-1:0] m_axi_bready;
  logic [     PORTS*8-1:0] m_axi_arid;
  logic [    PORTS*40-1:0] m_axi_araddr;
  logic [     PORTS*8-1:0] m_axi_arlen;
  logic [     PORTS*3-1:0] m_axi_arsize;
  logic [     PORTS*2-1:0] m_axi_arburst;
  logic [       PORTS-1:0] m_axi_arlock;
  logic [     PORTS*4-1:0] m_axi_arcache;
  logic [     PORTS*3-1:0] m_axi_arprot;
  logic [     PORTS*4-1:0] m_axi_arqos;
  logic [       PORTS-1:0] m_axi_arvalid;
  logic [       PORTS-1:0] m_axi_arready;
  logic [     PORTS*8-1:0] m_axi_rid;
  logic [   PORTS*512-1:0] m_axi_rdata;
  logic [     PORTS*2-1:0] m_axi_rresp;
  logic [       PORTS-1:0] m_axi_rlast;
  logic [     PORTS*8-1:0] m_axi_rpoison;
  logic [       PORTS-1:0] m_axi_rvalid;
  logic [       PORTS-1:0] m_axi_rready;

  logic                    s_apb_psel;
  logic                    s_apb_penable;
  logic                    s_apb_pwrite;
  logic [            15:0] s_apb_paddr;
  logic [            31:0] s_apb_pwdata;
  logic [             3:0] s_apb_pstrb;
  logic [             2:0] s_apb_pprot;
  logic                    s_apb_pready;
  logic [            31:0] s_apb_prdata;
  logic                    s_apb_pslverr;
  logic                    irq;

  thb_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_core_valid    (s_core_valid),
      .s_core_ready    (s_core_ready),
      .s_core_op       (s_core_op),
      .s_core_scope    (s_core_scope),
      .s_core_sem      (s_core_sem),
      .s_core_mtype    (s_core_mtype),
      .s_core_wave     (s_core_wave),
      .s_core_tag      (s_core_tag),
      .s_core_addr     (s_core_addr),
      .s_core_mask     (s_core_mask),
      .s_core_wdata    (s_core_wdata),
      .s_core_amo_op   (s_core_amo_op),
      .s_core_amo_size (s_core_amo_size),
      .s_core_amo_cmp  (s_core_amo_cmp),
      .s_core_rsp_valid(s_core_rsp_valid),
      .s_core_rsp_ready(s_core_rsp_ready),
      .s_core_rsp_tag  (s_core_rsp_tag),
      .s_core_rsp_data (s_core_rsp_data),
      .s_core_rsp_err  (s_core_rsp_err),
      .s_zb_valid      (s_zb_valid),
      .s_zb_ready      (s_zb_ready),
      .s_zb_write      (s_zb_write),
      .s_zb_size       (s_zb_size),
      .s_zb_addr       (s_zb_addr),
      .s_zb_tag        (s_zb_tag),
      .s_zb_wvalid     (s_zb_wvalid),
      .s_zb_wready     (s_zb_wready),
      .s_zb_wdata      (s_zb_wdata),
      .s_zb_wstrb      (s_zb_wstrb),
      .s_zb_wlast      (s_zb_wlast),
      .s_zb_rsp_valid  (s_zb_rsp_valid),
      .s_zb_rsp_ready  (s_zb_rsp_ready),
      .s_zb_rsp_tag    (s_zb_rsp_tag),
      .s_zb_rsp_write  (s_zb_rsp_write),
      .s_zb_rsp_data   (s_zb_rsp_data),
      .s_zb_rsp_beat   (s_zb_rsp_beat),
      .s_zb_rsp_last   (s_zb_rsp_last),
      .s_zb_rsp_err    (s_zb_rsp_err),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awatop    (m_axi_awatop),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wpoison   (m_axi_wpoison),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rpoison   (m_axi_rpoison),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_pready    (s_apb_pready),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq)
  );

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    thb_core_bfm #(
        .CLUSTER(c)
    ) u_core (
        .clk             (clk),
        .rst_n           (rst_n),
        .s_core_valid    (s_core_valid[c]),
        .s_core_ready    (s_core_ready[c]),
        .s_core_op       (s_core_op[2*c+:2]),
        .s_core_scope    (s_core_scope[2*c+:2]),
        .s_core_sem      (s_core_sem[2*c+:2]),
        .s_core_mtype    (s_core_mtype[2*c+:2]),
        .s_core_wave     (s_core_wave[6*c+:6]),
        .s_core_tag      (s_core_tag[9*c+:9]),
        .s_core_addr     (s_core_addr[40*c+:40]),
        .s_core_mask     (s_core_mask[64*c+:64]),
        .s_core_wdata    (s_core_wdata[512*c+:512]),
        .s_core_amo_op   (s_core_amo_op[4*c+:4]),
        .s_core_amo_size (s_core_amo_size[c]),
        .s_core_amo_cmp  (s_core_amo_cmp[64*c+:64]),
        .s_core_rsp_valid(s_core_rsp_valid[c]),
        .s_core_rsp_ready(s_core_rsp_ready[c]),
        .s_core_rsp_tag  (s_core_rsp_tag[9*c+:9]),
        .s_core_rsp_data (s_core_rsp_data[512*c+:512]),
        .s_core_rsp_err  (s_core_rsp_err[c])
    );

    thb_zb_bfm #(
        .CLUSTER(c)
    ) u_zb (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_zb_valid    (s_zb_valid[c]),
        .s_zb_ready    (s_zb_ready[c]),
        .s_zb_write    (s_zb_write[c]),
        .s_zb_size     (s_zb_size[2*c+:2]),
        .s_zb_addr     (s_zb_addr[40*c+:40]),
        .s_zb_tag      (s_zb_tag[6*c+:6]),
        .s_zb_wvalid   (s_zb_wvalid[c]),
        .s_zb_wready   (s_zb_wready[c]),
        .s_zb_wdata    (s_zb_wdata[512*c+:512]),
        .s_zb_wstrb    (s_zb_wstrb[64*c+:64]),
        .s_zb_wlast    (s_zb_wlast[c]),
        .s_zb_rsp_valid(s_zb_rsp_valid[c]),
        .s_zb_rsp_ready(s_zb_rsp_ready[c]),
        .s_zb_rsp_tag  (s_zb_rsp_tag[6*c+:6]),
        .s_zb_rsp_write(s_zb_rsp_write[c]),
        .s_zb_rsp_data (s_zb_rsp_data[512*c+:512]),
        .s_zb_rsp_beat (s_zb_rsp_beat[2*c+:2]),
        .s_zb_rsp_last (s_zb_rsp_last[c]),
        .s_zb_rsp_err  (s_zb_rsp_err[c])
    );
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    thb_axi_mem u_mem (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_axi_awid   (m_axi_awid[8*p+:8]),
        .s_axi_awaddr (m_axi_awaddr[40*p+:40]),
        .s_axi_awlen  (m_axi_awlen[8*p+:8]),
        .s_axi_awsize (m_axi_awsize[3*p+:3]),
        .s_axi_awburst(m_axi_awburst[2*p+:2]),
        .s_axi_awatop (m_axi_awatop[6*p+:6]),
        .s_axi_awvalid(m_axi_awvalid[p]),
        .s_axi_awready(m_axi_awready[p]),
        .s_axi_wdata  (m_axi_wdata[512*p+:512]),
        .s_axi_wstrb  (m_axi_wstrb[64*p+:64]),
        .s_axi_wlast  (m_axi_wlast[p]),
        .s_axi_wpoison(m_axi_wpoison[8*p+:8]),
        .s_axi_wvalid (m_axi_wvalid[p]),
        .s_axi_wready (m_axi_wready[p]),
        .s_axi_bid    (m_axi_bid[8*p+:8]),
        .s_axi_bresp  (m_axi_bresp[2*p+:2]),
        .s_axi_bvalid (m_axi_bvalid[p]),
        .s_axi_bready (m_axi_bready[p]),
        .s_axi_arid   (m_axi_arid[8*p+:8]),
        .s_axi_araddr (m_axi_araddr[40*p+:40]),
        .s_axi_arlen  (m_axi_arlen[8*p+:8]),
        .s_axi_arsize (m_axi_arsize[3*p+:3]),
        .s_axi_arburst(m_axi_arburst[2*p+:2]),
        .s_axi_arvalid(m_axi_arvalid[p]),
        .s_axi_arready(m_axi_arready[p]),
        .s_axi_rid    (m_axi_rid[8*p+:8]),
        .s_axi_rdata  (m_axi_rdata[512*p+:512]),
        .s_axi_rresp  (m_axi_rresp[2*p+:2]),
        .s_axi_rlast  (m_axi_rlast[p]),
        .s_axi_rpoison(m_axi_rpoison[8*p+:8]),
        .s_axi_rvalid (m_axi_rvalid[p]),
        .s_axi_rready (m_axi_rready[p])
    );
  end

  bind thb_core_bfm thb_core_port_chk #(.CLUSTER(CLUSTER)) u_port_chk (.*);
  bind thb_zb_bfm thb_zb_port_chk #(.CLUSTER(CLUSTER)) u_port_chk (.*);

  // Spare memory, driven by the testbench to check the atomics of the model
  logic [  7:0] spare_awid;
  logic [ 39:0] spare_awaddr;
  logic [  2:0] spare_awsize;
  logic [  5:0] spare_awatop;
  logic         spare_awvalid;
  logic         spare_awready;
  logic [511:0] spare_wdata;
  logic [ 63:0] spare_wstrb;
  logic [  7:0] spare_wpoison;
  logic         spare_wvalid;
  logic         spare_wready;
  logic [  7:0] spare_bid;
  logic [  1:0] spare_bresp;
  logic         spare_bvalid;
  logic [  7:0] spare_arid;
  logic [ 39:0] spare_araddr;
  logic         spare_arvalid;
  logic         spare_arready;
  logic [  7:0] spare_rid;
  logic [511:0] spare_rdata;
  logic [  1:0] spare_rresp;
  logic         spare_rlast;
  logic [  7:0] spare_rpoison;
  logic         spare_rvalid;

  initial begin
    spare_awvalid = 1'b0;
    spare_wvalid  = 1'b0;
    spare_arvalid = 1'b0;
  end

  thb_axi_mem u_spare_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (spare_awid),
      .s_axi_awaddr (spare_awaddr),
      .s_axi_awlen  (8'd0),
      .s_axi_awsize (spare_awsize),
      .s_axi_awburst(2'b01),
      .s_axi_awatop (spare_awatop),
      .s_axi_awvalid(spare_awvalid),
      .s_axi_awready(spare_awready),
      .s_axi_wdata  (spare_wdata),
      .s_axi_wstrb  (spare_wstrb),
      .s_axi_wlast  (1'b1),
      .s_axi_wpoison(spare_wpoison),
      .s_axi_wvalid (spare_wvalid),
      .s_axi_wready (spare_wready),
      .s_axi_bid    (spare_bid),
      .s_axi_bresp  (spare_bresp),
      .s_axi_bvalid (spare_bvalid),
      .s_axi_bready (1'b1),
      .s_axi_arid   (spare_arid),
      .s_axi_araddr (spare_araddr),
      .s_axi_arlen  (8'd0),
      .s_axi_arsize (3'd6),
      .s_axi_arburst(2'b01),
      .s_axi_arvalid(spare_arvalid),
      .s_axi_arready(spare_arready),
      .s_axi_rid    (spare_rid),
      .s_axi_rdata  (spare_rdata),
      .s_axi_rresp  (spare_rresp),
      .s_axi_rlast  (spare_rlast),
      .s_axi_rpoison(spare_rpoison),
      .s_axi_rvalid (spare_rvalid),
      .s_axi_rready (1'b1)
  );

  thb_apb_bfm u_apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr)
  );

  // ===========================================================================
  // Memory access through the four models
  // ===========================================================================

  function automatic logic [7:0] mem_read(addr_t addr);
    case (port_of(
        addr
    ))
      2'd0: return g_port[0].u_mem.backdoor_read(addr);
      2'd1: return g_port[1].u_mem.backdoor_read(addr);
      2'd2: return g_port[2].u_mem.backdoor_read(addr);
      default: return g_port[3].u_mem.backdoor_read(addr);
    endcase
  endfunction

  function automatic chunk_t mem_chunk(addr_t addr);
    chunk_t data;
    for (int i = 0; i < 64; i++) data[8*i+:8] = mem_read(((addr >> 6) << 6) + addr_t'(i));
    return data;
  endfunction

  // The host writes memory directly, as another agent of the system would
  function automatic void host_write(addr_t addr, logic [7:0] value);
    /*verilator no_inline_task*/
    if (addr == trace_addr) $display("[%0d] host writes %02h to %010h", $time, value, addr);
    case (port_of(
        addr
    ))
      2'd0: g_port[0].u_mem.backdoor_write(addr, value);
      2'd1: g_port[1].u_mem.backdoor_write(addr, value);
      2'd2: g_port[2].u_mem.backdoor_write(addr, value);
      default: g_port[3].u_mem.backdoor_write(addr, value);
    endcase
    model.host_write(addr, value, stamp());
  endfunction

  function automatic void host_write_word(addr_t addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) host_write(addr + addr_t'(i), value[8*i+:8]);
  endfunction

  task automatic mem_backpressure(int ar, int aw, int w, int r, int b);
    /*verilator no_inline_task*/
    g_port[0].u_mem.set_backpressure(ar, aw, w, r, b);
    g_port[1].u_mem.set_backpressure(ar, aw, w, r, b);
    g_port[2].u_mem.set_backpressure(ar, aw, w, r, b);
    g_port[3].u_mem.set_backpressure(ar, aw, w, r, b);
  endtask

  task automatic mem_latency(int read, int write, int jitter);
    /*verilator no_inline_task*/
    g_port[0].u_mem.set_latency(read, write, jitter);
    g_port[1].u_mem.set_latency(read, write, jitter);
    g_port[2].u_mem.set_latency(read, write, jitter);
    g_port[3].u_mem.set_latency(read, write, jitter);
  endtask

  task automatic mem_stall(addr_t addr, bit is_write, int count, int cycles);
    /*verilator no_inline_task*/
    case (port_of(
        addr
    ))
      2'd0: g_port[0].u_mem.inject_stall(addr, is_write, count, cycles);
      2'd1: g_port[1].u_mem.inject_stall(addr, is_write, count, cycles);
      2'd2: g_port[2].u_mem.inject_stall(addr, is_write, count, cycles);
      default: g_port[3].u_mem.inject_stall(addr, is_write, count, cycles);
    endcase
  endtask

  task automatic mem_hold(int port, string channel, bit hold);
    /*verilator no_inline_task*/
    case (port)
      0: g_port[0].u_mem.hold_channel(channel, hold);
      1: g_port[1].u_mem.hold_channel(channel, hold);
      2: g_port[2].u_mem.hold_channel(channel, hold);
      default: g_port[3].u_mem.hold_channel(channel, hold);
    endcase
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================

  bit     init_seen;
  longint last_not_ready_status;
  longint first_ready;
  string  first_ready_port;
  longint status_zero_edge;
  string  check_errors[$];
  longint first_handshake;
  longint handshakes;

  int     chunk_mtype  [addr_t];
  addr_t  trace_addr = '1;

  // First touch of a chunk reads memory for the model
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        addr_t a;
        a = s_core_addr[40*c+:40];
        if (s_core_valid[c] && s_core_ready[c] && (s_core_op[2*c+:2] != 2'(OP_FENCE))) begin
          if ((a >> 6) == (trace_addr >> 6)) begin
            $display("[%0d] cluster %0d accepted op %0d tag %0d wave %0d addr %010h mtype %0d scope %0d sem %0d mask %016h data %02h",
                     $time, c, s_core_op[2*c+:2], s_core_tag[9*c+:9], s_core_wave[6*c+:6], a,
                     s_core_mtype[2*c+:2], s_core_scope[2*c+:2], s_core_sem[2*c+:2],
                     s_core_mask[64*c+:64], s_core_wdata[512*c+8*int'(trace_addr[5:0])+:8]);
          end
          if (model.needs_chunk(a) && ((a >> 6) == (trace_addr >> 6))) begin
            $display("[%0d] first touch of %010h reads %02h", $time, trace_addr, mem_read(trace_addr));
          end
          if (model.needs_chunk(a)) model.touch_chunk(a, mem_chunk(a));
          chunk_mtype[a>>6] = int'(s_core_mtype[2*c+:2]);
        end
        if (s_zb_valid[c] && s_zb_ready[c]) begin
          a = s_zb_addr[40*c+:40];
          for (int k = 0; k < 4; k++) begin
            addr_t chunk;
            chunk = ((a >> 8) << 8) + addr_t'(64 * k);
            if (model.needs_chunk(chunk)) model.touch_chunk(chunk, mem_chunk(chunk));
          end
        end
        if ((s_core_valid[c] && s_core_ready[c]) || (s_zb_valid[c] && s_zb_ready[c]) ||
            (s_zb_wvalid[c] && s_zb_wready[c])) begin
          handshakes++;
          if (first_handshake < 0) first_handshake = cycle;
        end
        if (s_core_rsp_valid[c] || s_zb_rsp_valid[c]) last_progress = cycle;
      end
    end
  end

  // Reset, AXI attribute and slice checks
  always @(posedge clk) begin
    if (!rst_n) begin
      if ((s_core_ready != '0) || (s_zb_ready != '0) || (s_zb_wready != '0)) begin
        $fatal(1, "a client port is ready during reset");
      end
    end else begin
      if (!init_seen && (first_ready < 0) &&
          ((s_core_ready != '0) || (s_zb_ready != '0) || (s_zb_wready != '0))) begin
        first_ready = cycle;
        first_ready_port = $sformatf("s_core_ready %02h s_zb_ready %02h s_zb_wready %02h",
                                     s_core_ready, s_zb_ready, s_zb_wready);
      end
      if (s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite &&
          (s_apb_paddr == REG_STATUS) && !s_apb_prdata[0]) begin
        status_zero_edge = cycle;
      end
      for (int p = 0; p < PORTS; p++) begin
        if (m_axi_bready[p] !== 1'b1) $fatal(1, "port %0d: BREADY low outside reset", p);
        if (m_axi_arvalid[p] && m_axi_arready[p]) begin
          check_burst(p, m_axi_araddr[40*p+:40], m_axi_arlen[8*p+:8], m_axi_arsize[3*p+:3],
                      m_axi_arburst[2*p+:2], m_axi_arlock[p], m_axi_arcache[4*p+:4],
                      m_axi_arprot[3*p+:3], m_axi_arqos[4*p+:4], "AR");
        end
        if (m_axi_awvalid[p] && m_axi_awready[p]) begin
          check_burst(p, m_axi_awaddr[40*p+:40], m_axi_awlen[8*p+:8], m_axi_awsize[3*p+:3],
                      m_axi_awburst[2*p+:2], m_axi_awlock[p], m_axi_awcache[4*p+:4],
                      m_axi_awprot[3*p+:3], m_axi_awqos[4*p+:4], "AW");
        end
        if (m_axi_rvalid[p] || m_axi_bvalid[p]) last_progress = cycle;
      end
    end
  end

  function automatic void check_burst(int port, addr_t addr, logic [7:0] len, logic [2:0] size,
                                      logic [1:0] burst, logic lock, logic [3:0] cache,
                                      logic [2:0] prot, logic [3:0] qos, string channel);
    longint bytes;
    longint start;
    bit upper_compare;
    bytes = (longint'(len) + 1) << size;
    upper_compare = (channel == "AW") && port_upper_compare(port, burst, len, size, addr);
    start = upper_compare ? (longint'(addr[7:0]) - bytes / 2) : longint'(addr[7:0]);
    if ((slice_of(addr) != 2'(port)) && !is_meta_line_of(addr, port)) begin
      $fatal(1, "%s on port %0d to %010h of slice %0d", channel, port, addr, slice_of(addr));
    end
    if ((burst != 2'b01) && !upper_compare) begin
      $fatal(1, "%s burst type %0d", channel, burst);
    end
    if ((start + bytes) > 256) begin
      $fatal(1, "%s burst at %010h of %0d bytes crosses 256 bytes", channel, addr, bytes);
    end
    if (lock || (prot != 0) || (qos != 0) || (cache != 4'b0011)) begin
      $fatal(1, "%s attributes lock %0d cache %0h prot %0d qos %0d", channel, lock, cache, prot,
             qos);
    end
  endfunction

  // The memory model decides which WRAP burst it takes
  function automatic bit port_upper_compare(int port, logic [1:0] burst, logic [7:0] len,
                                            logic [2:0] size, addr_t addr);
    logic [5:0] atop;
    atop = m_axi_awatop[6*port+:6];
    case (port)
      0: return g_port[0].u_mem.upper_compare(burst, atop, len, size, addr);
      1: return g_port[1].u_mem.upper_compare(burst, atop, len, size, addr);
      2: return g_port[2].u_mem.upper_compare(burst, atop, len, size, addr);
      default: return g_port[3].u_mem.upper_compare(burst, atop, len, size, addr);
    endcase
  endfunction

  // A failed check that leaves the model sound is reported at once and fails
  // the run at its verdict, so later phases still run. dv/known_failures.txt
  // matches the name after CHECK FAILED.
  function automatic void check_failed(string name, string text);
    /*verilator no_inline_task*/
    $display("CHECK FAILED %s: [%0d] phase %s: %s", name, cycle, phase, text);
    check_errors.push_back({name, ": ", text});
  endfunction

  // Check name of an unnamed check, from its phase
  function automatic string phase_check_name();
    /*verilator no_inline_task*/
    string name;
    name = phase.tolower();
    for (int i = 0; i < name.len(); i++) begin
      byte letter;
      letter = name.getc(i);
      if (!(((letter >= "a") && (letter <= "z")) || ((letter >= "0") && (letter <= "9")) ||
            (letter == ".") || (letter == "-"))) begin
        name.putc(i, "_");
      end
    end
    return name;
  endfunction

  function automatic void check_fail(string text);
    /*verilator no_inline_task*/
    check_failed(phase_check_name(), text);
  endfunction

  // Closing verdict, reached whatever checks failed. Every failed check name
  // is listed once, ahead of the verdict line.
  task automatic run_verdict();
    /*verilator no_inline_task*/
    int failures[string];
    string first[string];
    foreach (check_errors[i]) begin
      int colon;
      string name;
      colon = 0;
      while ((colon < check_errors[i].len()) && (check_errors[i].getc(colon) != ":")) colon++;
      name = check_errors[i].substr(0, colon - 1);
      if (!failures.exists(name)) begin
        failures[name] = 0;
        first[name] = check_errors[i];
      end
      failures[name]++;
    end
    foreach (failures[name]) begin
      $display("CHECK FAILED %s: %0d failures, first: %s", name, failures[name], first[name]);
    end
    if (check_errors.size() != 0) begin
      $display("TEST FAILED %0d checks", failures.size());
      $fatal(1, "%0d checks failed", check_errors.size());
    end
    $display("TEST PASSED");
    $finish;
  endtask

  // Every model mismatch and protocol fault ends the run with its case
  always @(posedge clk) begin
    if (model != null && model.error_count != 0) begin
      foreach (model.errors[i]) $display("MISMATCH %s", model.errors[i]);
      $fatal(1, "reference model mismatch in phase %s", phase);
    end
    for (int c = 0; c < CLUSTERS; c++) begin
      if (core_bad(c)) $fatal(1, "%s", core_text(c));
      if (zb_bad(c)) $fatal(1, "%s", zb_text(c));
    end
    if (u_apb.bad_access) $fatal(1, "%s", u_apb.bad_text);
  end

  // ===========================================================================
  // Access to the generated models by index
  // ===========================================================================

  function automatic bit core_bad(int c);
    case (c)
      0: return g_cluster[0].u_core.bad_response;
      1: return g_cluster[1].u_core.bad_response;
      2: return g_cluster[2].u_core.bad_response;
      3: return g_cluster[3].u_core.bad_response;
      4: return g_cluster[4].u_core.bad_response;
      5: return g_cluster[5].u_core.bad_response;
      6: return g_cluster[6].u_core.bad_response;
      default: return g_cluster[7].u_core.bad_response;
    endcase
  endfunction

  function automatic string core_text(int c);
    case (c)
      0: return g_cluster[0].u_core.bad_text;
      1: return g_cluster[1].u_core.bad_text;
      2: return g_cluster[2].u_core.bad_text;
      3: return g_cluster[3].u_core.bad_text;
      4: return g_cluster[4].u_core.bad_text;
      5: return g_cluster[5].u_core.bad_text;
      6: return g_cluster[6].u_core.bad_text;
      default: return g_cluster[7].u_core.bad_text;
    endcase
  endfunction

  function automatic bit zb_bad(int c);
    case (c)
      0: return g_cluster[0].u_zb.bad_response;
      1: return g_cluster[1].u_zb.bad_response;
      2: return g_cluster[2].u_zb.bad_response;
      3: return g_cluster[3].u_zb.bad_response;
      4: return g_cluster[4].u_zb.bad_response;
      5: return g_cluster[5].u_zb.bad_response;
      6: return g_cluster[6].u_zb.bad_response;
      default: return g_cluster[7].u_zb.bad_response;
    endcase
  endfunction

  function automatic string zb_text(int c);
    case (c)
      0: return g_cluster[0].u_zb.bad_text;
      1: return g_cluster[1].u_zb.bad_text;
      2: return g_cluster[2].u_zb.bad_text;
      3: return g_cluster[3].u_zb.bad_text;
      4: return g_cluster[4].u_zb.bad_text;
      5: return g_cluster[5].u_zb.bad_text;
      6: return g_cluster[6].u_zb.bad_text;
      default: return g_cluster[7].u_zb.bad_text;
    endcase
  endfunction

  function automatic int port_violations(int c);
    /*verilator no_inline_task*/
    int count;
    case (c)
      0: count = g_cluster[0].u_core.u_port_chk.violations + g_cluster[0].u_zb.u_port_chk.violations;
      1: count = g_cluster[1].u_core.u_port_chk.violations + g_cluster[1].u_zb.u_port_chk.violations;
      2: count = g_cluster[2].u_core.u_port_chk.violations + g_cluster[2].u_zb.u_port_chk.violations;
      3: count = g_cluster[3].u_core.u_port_chk.violations + g_cluster[3].u_zb.u_port_chk.violations;
      4: count = g_cluster[4].u_core.u_port_chk.violations + g_cluster[4].u_zb.u_port_chk.violations;
      5: count = g_cluster[5].u_core.u_port_chk.violations + g_cluster[5].u_zb.u_port_chk.violations;
      6: count = g_cluster[6].u_core.u_port_chk.violations + g_cluster[6].u_zb.u_port_chk.violations;
      default:
      count = g_cluster[7].u_core.u_port_chk.violations + g_cluster[7].u_zb.u_port_chk.violations;
    endcase
    return count;
  endfunction

  function automatic longint stalled_ready(int c);
    /*verilator no_inline_task*/
    case (c)
      0: return g_cluster[0].u_core.u_port_chk.stalled_ready;
      1: return g_cluster[1].u_core.u_port_chk.stalled_ready;
      2: return g_cluster[2].u_core.u_port_chk.stalled_ready;
      3: return g_cluster[3].u_core.u_port_chk.stalled_ready;
      4: return g_cluster[4].u_core.u_port_chk.stalled_ready;
      5: return g_cluster[5].u_core.u_port_chk.stalled_ready;
      6: return g_cluster[6].u_core.u_port_chk.stalled_ready;
      default: return g_cluster[7].u_core.u_port_chk.stalled_ready;
    endcase
  endfunction

  // The drivers keep the port rules the block relies on
  function automatic void check_port_rules();
    /*verilator no_inline_task*/
    int violations;
    longint stalled;
    violations = 0;
    stalled = 0;
    for (int c = 0; c < CLUSTERS; c++) begin
      violations += port_violations(c);
      stalled += stalled_ready(c);
    end
    $display("COVER %-24s %0d", "port.rsp_ready_stalled", stalled);
    if (violations != 0) $fatal(1, "%0d port rule violations by the drivers", violations);
  endfunction

  `include "tb_top_access.svh"

  // ===========================================================================
  // Phases
  // ===========================================================================

  `include "tb_top_phases.svh"
  `include "tb_top_depth_phases.svh"
  `include "tb_top_ras_phases.svh"
  `include "tb_top_maint_phases.svh"
  `include "tb_top_hazard_phases.svh"
  `include "tb_top_miss_phases.svh"
  `include "tb_top_order_phases.svh"
  `include "tb_top_meta_fail_phases.svh"
  `include "tb_top_fault_phases.svh"
  `include "tb_top_meta_lost_phases.svh"
  `include "tb_top_evict_ce_phases.svh"
  `include "tb_top_mtype_phases.svh"
  `include "tb_top_merge_ce_phases.svh"

  // ===========================================================================
  // Phase groups
  // ===========================================================================

  // Every group starts from a reset with an access in its first cycle
  // Random phase length, requests per cluster (+traffic=N overrides)
  int traffic_override = 0;

  function automatic int traffic(int requests);
    return (traffic_override > 0) ? traffic_override : requests;
  endfunction

  task automatic run_group(string group);
    /*verilator no_inline_task*/
    case (group)
      "raw": begin
        check_registers();
        directed_operations();
        depth_operations();
        review_cases();
        random_traffic(traffic(4000), 1'b1, 1'b0);
        reset_in_traffic();
        random_traffic(traffic(3000), 1'b0, 1'b0);
        readback_image();
        report_cover(raw_cover());
      end
      "targets": measure_targets();
      "litmus": begin
        litmus();
        report_cover(litmus_cover());
      end
      "atomic": begin
        memory_model_atomics();
        directed_atomics();
        case_release_atomic_sweep();
        memory_atomics();
        random_traffic(traffic(1500), 1'b1, 1'b1);
        readback_image();
        report_cover(atomic_cover());
      end
      "maint": begin
        random_traffic(traffic(1500), 1'b1, 1'b0);
        final_image();
      end
      "regs": begin
        check_registers();
        register_access();
        surface_readback();
        error_registers();
      end
      "release_race": case_release_atomic_race_sweep();
      "hazards": hazard_run();
      "maint_cmds": maint_commands_run();
      "errors": error_run();
      "scrub": scrub_run();
      "resets": reset_run();
      "misses": misses_run();
      "stall": stall_run();
      "fill_order": fill_order_run();
      "park_drain": park_drain_run();
      "park_bursts": park_burst_run();
      "meta_fail": meta_fail_run();
      "sector_ecc": sector_ecc_run();
      "sector_traffic": sector_traffic_run();
      "meta_flush_fail": meta_flush_fail_run();
      "reset_pulse": reset_pulse_run();
      "meta_lost": meta_lost_run();
      "evict_ce": evict_ce_run();
      "mtype_merge": mtype_merge_run();
      "merge_ce": merge_ce_run();
      default: $fatal(1, "unknown phase group %s", group);
    endcase
  endtask

  initial begin
    string groups;
    string group;
    model = new();
    first_handshake = -1;
    last_not_ready_status = -1;
    if ($test$plusargs("no_prune")) model.prune = 1'b0;
    void'($value$plusargs("traffic=%d", traffic_override));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    if ($value$plusargs("trace=%h", trace_addr)) begin
      model.trace_addr = trace_addr;
      g_port[0].u_mem.trace_addr = trace_addr;
      g_port[1].u_mem.trace_addr = trace_addr;
      g_port[2].u_mem.trace_addr = trace_addr;
      g_port[3].u_mem.trace_addr = trace_addr;
    end
    if (!$value$plusargs("group=%s", groups)) begin
      $fatal(1, "no phase group given: +group=raw, targets, litmus, atomic, release_race, hazards, maint, maint_cmds, regs, errors, scrub, resets, misses, stall or fill_order");
    end

    if (groups == "depth") depth_run();
    reset_block(20, 1'b1);
    group = "";
    for (int i = 0; i <= groups.len(); i++) begin
      if ((i == groups.len()) || (groups[i] == ",")) begin
        $display("[%0d] group %s", cycle, group);
        run_group(group);
        group = "";
      end else begin
        group = {group, groups[i]};
      end
    end
    check_port_rules();
    $display("checks %0d, bytes checked %0d, history entries pruned %0d, accepted requests %0d",
             model.checks_done, model.bytes_checked, model.entries_pruned, handshakes);
    run_verdict();
  end

endmodule
