// =============================================================================
// tb_ras.sv
// Unit test for the RAS register unit
// =============================================================================

`include "thb_defs.vh"
`include "thb_regs.svh"

module tb_ras;

  localparam int SLICES = `THB_NUM_SLICES;
  localparam int SOURCES = `THB_NUM_SLICES + `THB_NUM_CLUSTERS + 1;
  localparam int EVT_W = `THB_EVT_W;
  localparam int SURF_W = `THB_SURF_W;
  localparam int QUAR_ENTRIES = 16;
  localparam int QUAR_ENTRY_W = 35;
  localparam int QUEUE_DEPTH = 32;
  localparam int EPOCHS = 6;
  localparam int GROUPS = 8;
  localparam int TRANSFERS = 1500;
  localparam longint WATCHDOG_CYCLES = 400_000;

  // ===========================================================================
  // Register map, as the interface datasheet gives it
  // ===========================================================================

  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_RO_W1C,
    ACC_WO
  } access_e;

  typedef struct {
    logic [15:0]     addr;
    string           name;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     rw_mask;
    logic [31:0]     w1c_mask;
  } reg_t;

  reg_t regs[$];

  function automatic void add_reg(logic [15:0] addr, string name, access_e access,
                                  logic [31:0] reset, logic [31:0] rw_mask, logic [31:0] w1c_mask);
    reg_t r;
    r.addr = addr;
    r.name = name;
    r.access = access;
    r.reset = reset;
    r.rw_mask = rw_mask;
    r.w1c_mask = w1c_mask;
    regs.push_back(r);
  endfunction

  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_STATUS = 16'h0008;
  localparam logic [15:0] A_WCB_IDLE = 16'h0100;
  localparam logic [15:0] A_MEM_RETRY = 16'h0104;
  localparam logic [15:0] A_MEM_TIMEOUT = 16'h0108;
  localparam logic [15:0] A_SCRUB_CTRL = 16'h010C;
  localparam logic [15:0] A_MAINT_CMD = 16'h0200;
  localparam logic [15:0] A_MAINT_START_LO = 16'h0204;
  localparam logic [15:0] A_MAINT_START_HI = 16'h0208;
  localparam logic [15:0] A_MAINT_END_LO = 16'h020C;
  localparam logic [15:0] A_MAINT_END_HI = 16'h0210;
  localparam logic [15:0] A_MAINT_STATUS = 16'h0214;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0300;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0304;
  localparam logic [15:0] A_FIRST_ADDR_LO = 16'h0308;
  localparam logic [15:0] A_FIRST_ADDR_HI = 16'h030C;
  localparam logic [15:0] A_FIRST_INFO = 16'h0310;
  localparam logic [15:0] A_CE_COUNT = 16'h0314;
  localparam logic [15:0] A_UE_COUNT = 16'h0318;
  localparam logic [15:0] A_ERRQ_STATUS = 16'h0320;
  localparam logic [15:0] A_ERRQ_ADDR_LO = 16'h0324;
  localparam logic [15:0] A_ERRQ_ADDR_HI = 16'h0328;
  localparam logic [15:0] A_ERRQ_INFO = 16'h032C;
  localparam logic [15:0] A_ERRQ_POP = 16'h0330;
  localparam logic [15:0] A_GROUP_COUNT = 16'h0340;
  localparam logic [15:0] A_GROUP_END = 16'h0380;

  // Counter registers of a source group, corrected at +0 and uncorrected at +4
  function automatic logic [15:0] group_addr(int group, bit uncorrected);
    return 16'(A_GROUP_COUNT + group * 8 + (uncorrected ? 4 : 0));
  endfunction

  // Source group of an error source code, from the datasheet's group table
  function automatic int group_of(logic [3:0] src);
    case (src)
      4'd0, 4'd1: return 0;
      4'd2: return 1;
      4'd3: return 2;
      4'd4, 4'd5: return 3;
      4'd6: return 4;
      4'd7, 4'd8, 4'd9, 4'd12: return 5;
      4'd13: return 6;
      4'd14, 4'd15: return 7;
      default: return -1;
    endcase
  endfunction

  function automatic logic [15:0] quar_addr(int slice, int offset);
    return 16'(16'h0400 + slice * 16'h0100 + offset);
  endfunction

  function automatic logic [15:0] surf_addr(int entry, int offset);
    return 16'(16'h1000 + entry * 16'h0020 + offset);
  endfunction

  function automatic void build_map();
    regs.delete();
    add_reg(A_ID, "ID", ACC_RO, 32'h5448_4232, '0, '0);
    add_reg(A_VERSION, "VERSION", ACC_RO, 32'h0000_0100, '0, '0);
    add_reg(A_STATUS, "STATUS", ACC_RO, 32'h0, '0, '0);
    add_reg(A_WCB_IDLE, "WCB_IDLE", ACC_RW, 32'd64, 32'h0000_FFFF, '0);
    add_reg(A_MEM_RETRY, "MEM_RETRY", ACC_RW, 32'd3, 32'h0000_000F, '0);
    add_reg(A_MEM_TIMEOUT, "MEM_TIMEOUT", ACC_RW, 32'h40, 32'h0000_FFFF, '0);
    add_reg(A_SCRUB_CTRL, "SCRUB_CTRL", ACC_RW, 32'h0, 32'hFFFF_FF01, '0);
    add_reg(A_MAINT_CMD, "MAINT_CMD", ACC_RW, 32'h0, 32'h0000_0F07, '0);
    add_reg(A_MAINT_START_LO, "MAINT_START_LO", ACC_RW, 32'h0, 32'hFFFF_FF80, '0);
    add_reg(A_MAINT_START_HI, "MAINT_START_HI", ACC_RW, 32'h0, 32'h0000_00FF, '0);
    add_reg(A_MAINT_END_LO, "MAINT_END_LO", ACC_RW, 32'h0, 32'hFFFF_FF80, '0);
    add_reg(A_MAINT_END_HI, "MAINT_END_HI", ACC_RW, 32'h0, 32'h0000_00FF, '0);
    add_reg(A_MAINT_STATUS, "MAINT_STATUS", ACC_RO_W1C, 32'h0, '0, 32'h0000_0006);
    add_reg(A_IRQ_STATUS, "IRQ_STATUS", ACC_W1C, 32'h0, '0, 32'h0000_003F);
    add_reg(A_IRQ_ENABLE, "IRQ_ENABLE", ACC_RW, 32'h0, 32'h0000_003F, '0);
    add_reg(A_FIRST_ADDR_LO, "FIRST_ERR_ADDR_LO", ACC_RO, 32'h0, '0, '0);
    add_reg(A_FIRST_ADDR_HI, "FIRST_ERR_ADDR_HI", ACC_RO, 32'h0, '0, '0);
    add_reg(A_FIRST_INFO, "FIRST_ERR_INFO", ACC_RO_W1C, 32'h0, '0, 32'h8000_0000);
    add_reg(A_CE_COUNT, "CE_COUNT", ACC_RO_W1C, 32'h0, '0, 32'hFFFF_FFFF);
    add_reg(A_UE_COUNT, "UE_COUNT", ACC_RO_W1C, 32'h0, '0, 32'hFFFF_FFFF);
    add_reg(A_ERRQ_STATUS, "ERRQ_STATUS", ACC_RO, 32'h0, '0, '0);
    add_reg(A_ERRQ_ADDR_LO, "ERRQ_ADDR_LO", ACC_RO, 32'h0, '0, '0);
    add_reg(A_ERRQ_ADDR_HI, "ERRQ_ADDR_HI", ACC_RO, 32'h0, '0, '0);
    add_reg(A_ERRQ_INFO, "ERRQ_INFO", ACC_RO, 32'h0, '0, '0);
    add_reg(A_ERRQ_POP, "ERRQ_POP", ACC_WO, 32'h0, '0, '0);
    for (int g = 0; g < GROUPS; g++) begin
      add_reg(group_addr(g, 1'b0), $sformatf("GROUP_CE_COUNT[%0d]", g), ACC_RO_W1C, 32'h0, '0,
              32'hFFFF_FFFF);
      add_reg(group_addr(g, 1'b1), $sformatf("GROUP_UE_COUNT[%0d]", g), ACC_RO_W1C, 32'h0, '0,
              32'hFFFF_FFFF);
    end
    for (int s = 0; s < SLICES; s++) begin
      add_reg(quar_addr(s, 'h00), $sformatf("QUAR_VALID[%0d]", s), ACC_RO, 0, '0, '0);
      add_reg(quar_addr(s, 'h04), $sformatf("QUAR_CLEAR[%0d]", s), ACC_WO, 0, '0, '0);
      for (int i = 0; i < QUAR_ENTRIES; i++) begin
        add_reg(quar_addr(s, 'h80 + 8 * i), $sformatf("QUAR_ENTRY_LO[%0d][%0d]", s, i), ACC_RO, 0,
                '0, '0);
        add_reg(quar_addr(s, 'h84 + 8 * i), $sformatf("QUAR_ENTRY_HI[%0d][%0d]", s, i), ACC_RO, 0,
                '0, '0);
      end
    end
    for (int n = 0; n < 16; n++) begin
      add_reg(surf_addr(n, 'h00), $sformatf("SURF_CTRL[%0d]", n), ACC_RW, 0, 32'h0000_0033, '0);
      add_reg(surf_addr(n, 'h04), $sformatf("SURF_BASE_LO[%0d]", n), ACC_RW, 0, 32'hFFFF_0000, '0);
      add_reg(surf_addr(n, 'h08), $sformatf("SURF_BASE_HI[%0d]", n), ACC_RW, 0, 32'h0000_00FF, '0);
      add_reg(surf_addr(n, 'h0C), $sformatf("SURF_SIZE[%0d]", n), ACC_RW, 0, 32'h0FFF_0FFF, '0);
      add_reg(surf_addr(n, 'h10), $sformatf("SURF_CLEAR[%0d]", n), ACC_RW, 0, 32'hFFFF_FFFF, '0);
      add_reg(surf_addr(n, 'h14), $sformatf("SURF_META_LO[%0d]", n), ACC_RW, 0, 32'hFFFF_FF00, '0);
      add_reg(surf_addr(n, 'h18), $sformatf("SURF_META_HI[%0d]", n), ACC_RW, 0, 32'h0000_00FF, '0);
    end
  endfunction

  function automatic int find_reg(logic [15:0] addr);
    foreach (regs[k]) if (regs[k].addr == {addr[15:2], 2'b00}) return k;
    return -1;
  endfunction

  // ===========================================================================
  // Clock, reset, watchdog and the design
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  logic                                        s_apb_psel;
  logic                                        s_apb_penable;
  logic                                        s_apb_pwrite;
  logic [                                15:0] s_apb_paddr;
  logic [                                31:0] s_apb_pwdata;
  logic [                                 3:0] s_apb_pstrb;
  logic [                                 2:0] s_apb_pprot;
  logic                                        s_apb_pready;
  logic [                                31:0] s_apb_prdata;
  logic                                        s_apb_pslverr;
  logic                                        irq;
  logic [                 `THB_CFG_IDLE_W-1:0] cfg_wcb_idle;
  logic [                `THB_CFG_RETRY_W-1:0] cfg_retry;
  logic [              `THB_CFG_TIMEOUT_W-1:0] cfg_timeout;
  logic                                        cfg_scrub_enable;
  logic [                `THB_CFG_SCRUB_W-1:0] cfg_scrub_interval;
  logic                                        m_surf_wr_valid;
  logic [                                 3:0] m_surf_wr_index;
  logic [                          SURF_W-1:0] m_surf_wr_data;
  logic [                          SLICES-1:0] m_maint_valid;
  logic [                          SLICES-1:0] s_maint_ready;
  logic [                                 2:0] m_maint_op;
  logic [                                39:0] m_maint_start;
  logic [                                39:0] m_maint_end;
  logic [                                 3:0] m_maint_surface;
  logic [                          SLICES-1:0] s_maint_done;
  logic [                          SLICES-1:0] s_maint_err;
  logic [                         SOURCES-1:0] s_evt_valid;
  logic [                   SOURCES*EVT_W-1:0] s_evt_data;
  logic [             SLICES*QUAR_ENTRIES-1:0] s_quar_valid;
  logic [                          SLICES-1:0] s_quar_whole;
  logic [SLICES*QUAR_ENTRIES*QUAR_ENTRY_W-1:0] s_quar_entry;
  logic [                          SLICES-1:0] m_quar_clear_valid;
  logic [                    QUAR_ENTRIES-1:0] m_quar_clear_entries;
  logic                                        m_quar_clear_whole;
  logic                                        init_done;

  thb_ras u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_apb_psel          (s_apb_psel),
      .s_apb_penable       (s_apb_penable),
      .s_apb_pwrite        (s_apb_pwrite),
      .s_apb_paddr         (s_apb_paddr),
      .s_apb_pwdata        (s_apb_pwdata),
      .s_apb_pstrb         (s_apb_pstrb),
      .s_apb_pprot         (s_apb_pprot),
      .s_apb_pready        (s_apb_pready),
      .s_apb_prdata        (s_apb_prdata),
      .s_apb_pslverr       (s_apb_pslverr),
      .irq                 (irq),
      .cfg_wcb_idle        (cfg_wcb_idle),
      .cfg_retry           (cfg_retry),
      .cfg_timeout         (cfg_timeout),
      .cfg_scrub_enable    (cfg_scrub_enable),
      .cfg_scrub_interval  (cfg_scrub_interval),
      .m_surf_wr_valid     (m_surf_wr_valid),
      .m_surf_wr_index     (m_surf_wr_index),
      .m_surf_wr_data      (m_surf_wr_data),
      .m_maint_valid       (m_maint_valid),
      .s_maint_ready       (s_maint_ready),
      .m_maint_op          (m_maint_op),
      .m_maint_start       (m_maint_start),
      .m_maint_end         (m_maint_end),
      .m_maint_surface     (m_maint_surface),
      .s_maint_done        (s_maint_done),
      .s_maint_err         (s_maint_err),
      .s_evt_valid         (s_evt_valid),
      .s_evt_data          (s_evt_data),
      .s_quar_valid        (s_quar_valid),
      .s_quar_whole        (s_quar_whole),
      .s_quar_entry        (s_quar_entry),
      .m_quar_clear_valid  (m_quar_clear_valid),
      .m_quar_clear_entries(m_quar_clear_entries),
      .m_quar_clear_whole  (m_quar_clear_whole),
      .init_done           (init_done)
  );

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  typedef struct {
    logic [39:0] addr;
    logic        sev;
    logic [3:0]  src;
    logic [3:0]  unit;
    logic [7:0]  syn;
  } record_t;

  logic    [             31:0] rw_value           [logic [15:0]];
  logic                        maint_busy;
  logic    [              3:0] maint_pending;
  logic    [              3:0] maint_finished;
  logic                        maint_failed;
  logic                        maint_done;
  logic                        maint_err;
  logic    [              2:0] run_op;
  logic    [              3:0] run_surface;
  logic    [             39:0] run_start;
  logic    [             39:0] run_end;
  logic    [              5:0] irq_status;
  logic    [              3:0] whole_prev;
  logic    [             31:0] ce_count;
  logic    [             31:0] ue_count;
  logic    [             31:0] group_count        [2*GROUPS];
  logic                        first_valid;
  record_t                     first_record;
  record_t                     queue              [$];
  logic    [             15:0] dropped;
  logic    [      SOURCES-1:0] stage_valid;
  logic    [SOURCES*EVT_W-1:0] stage_data;
  bit                          bcast_expect;
  logic    [              3:0] bcast_index;
  logic    [       SURF_W-1:0] bcast_data;
  bit                          quar_clear_expect;
  int                          quar_clear_slice;
  logic    [             15:0] quar_clear_entries;
  logic                        quar_clear_whole;

  // Prediction for the transfer in its access phase
  logic    [             31:0] predicted_data;
  bit                          predicted_err;

  // Statistics
  int                          stat_reads;
  int                          stat_writes;
  int                          stat_slverr;
  int                          stat_events;
  int                          stat_dropped;
  int                          stat_commands;
  int                          stat_broadcasts;
  int                          stat_mid_resets;
  int                          stat_first_cycle;
  int                          stat_transit;

  function automatic void model_reset();
    rw_value.delete();
    foreach (regs[k]) if (regs[k].access == ACC_RW) rw_value[regs[k].addr] = regs[k].reset;
    maint_busy = 1'b0;
    maint_pending = '0;
    maint_finished = '0;
    maint_failed = 1'b0;
    maint_done = 1'b0;
    maint_err = 1'b0;
    irq_status = '0;
    whole_prev = '0;
    ce_count = '0;
    ue_count = '0;
    foreach (group_count[i]) group_count[i] = '0;
    first_valid = 1'b0;
    queue.delete();
    dropped = '0;
    stage_valid = '0;
    bcast_expect = 1'b0;
    quar_clear_expect = 1'b0;
  endfunction

  function automatic logic [31:0] info_word(bit valid, record_t r);
    if (!valid) return 32'h0;
    return {1'b1, r.sev, 2'b00, r.src, 4'h0, r.unit, 8'h00, r.syn};
  endfunction

  function automatic logic [QUAR_ENTRY_W-1:0] quar_entry_of(int s, int i);
    return s_quar_entry[(s*QUAR_ENTRIES+i)*QUAR_ENTRY_W+:QUAR_ENTRY_W];
  endfunction

  // Read value and error of an address, from the datasheet
  function automatic void model_read(logic [15:0] addr, output logic [31:0] data, output bit err);
    logic [15:0] a;
    int k;
    a = {addr[15:2], 2'b00};
    k = find_reg(a);
    err = (k < 0);
    data = '0;
    if (k < 0) return;
    if (regs[k].access == ACC_RW) begin
      data = rw_value[a];
      return;
    end
    case (a)
      A_ID: data = 32'h5448_4232;
      A_VERSION: data = 32'h0000_0100;
      A_STATUS: data = {24'h0, s_quar_whole, 2'b00, maint_busy, init_done};
      A_MAINT_STATUS: data = {29'h0, maint_err, maint_done, maint_busy};
      A_IRQ_STATUS: data = {26'h0, irq_status};
      A_FIRST_ADDR_LO: data = first_valid ? first_record.addr[31:0] : 32'h0;
      A_FIRST_ADDR_HI: data = first_valid ? {24'h0, first_record.addr[39:32]} : 32'h0;
      A_FIRST_INFO: data = info_word(first_valid, first_record);
      A_CE_COUNT: data = ce_count;
      A_UE_COUNT: data = ue_count;
      A_ERRQ_STATUS: data = {dropped, 10'h0, 6'(queue.size())};
      A_ERRQ_ADDR_LO: data = (queue.size() > 0) ? queue[0].addr[31:0] : 32'h0;
      A_ERRQ_ADDR_HI: data = (queue.size() > 0) ? {24'h0, queue[0].addr[39:32]} : 32'h0;
      A_ERRQ_INFO: data = info_word(queue.size() > 0, (queue.size() > 0) ? queue[0] : first_record);
      default: begin
        if (a >= A_GROUP_COUNT && a < A_GROUP_END) data = group_count[(a-A_GROUP_COUNT)/4];
        if (a >= 16'h0400 && a < 16'h0800) begin
          int s;
          int offset;
          logic [QUAR_ENTRY_W-1:0] e;
          s = (a - 16'h0400) / 16'h0100;
          offset = (a - 16'h0400) % 16'h0100;
          if (offset == 0) begin
            data = {s_quar_whole[s], 15'h0, s_quar_valid[s*QUAR_ENTRIES+:QUAR_ENTRIES]};
          end else if (offset >= 'h80) begin
            e = quar_entry_of(s, (offset - 'h80) / 8);
            if (offset % 8 == 0) data = {e[26:2], 5'h0, e[1], e[0]};
            else data = {24'h0, e[34:27]};
          end
        end
      end
    endcase
  endfunction

  // Surface entry as sent to the slices
  function automatic logic [SURF_W-1:0] surf_entry(int n);
    logic [SURF_W-1:0] e;
    logic [31:0] ctrl;
    ctrl = rw_value[surf_addr(n, 'h00)];
    e = '0;
    e[`THB_SURF_ENABLE] = ctrl[0] && (ctrl[5:4] != 2'd3);
    e[`THB_SURF_COMPRESS] = ctrl[1];
    e[`THB_SURF_FMT_MSB:`THB_SURF_FMT_LSB] = ctrl[5:4];
    e[`THB_SURF_BASE_MSB:`THB_SURF_BASE_LSB] = {
      rw_value[surf_addr(n, 'h08)][7:0], rw_value[surf_addr(n, 'h04)][31:16]
    };
    e[`THB_SURF_PITCH_MSB:`THB_SURF_PITCH_LSB] = rw_value[surf_addr(n, 'h0C)][11:0];
    e[`THB_SURF_HEIGHT_MSB:`THB_SURF_HEIGHT_LSB] = rw_value[surf_addr(n, 'h0C)][27:16];
    e[`THB_SURF_CLEAR_MSB:`THB_SURF_CLEAR_LSB] = rw_value[surf_addr(n, 'h10)];
    e[`THB_SURF_META_MSB:`THB_SURF_META_LSB] = {
      rw_value[surf_addr(n, 'h18)][7:0], rw_value[surf_addr(n, 'h14)][31:8]
    };
    return e;
  endfunction

  task automatic fail(string text);
    $display("MISMATCH at cycle %0d: %s", cycle, text);
    $fatal(1, "tb_ras failed");
  endtask

  // ===========================================================================
  // C header against the register table and the RTL encodings
  // ===========================================================================

  task automatic header_value(string name, longint header, longint expected);
    if (header != expected) fail($sformatf("header %s is %h, expected %h", name, header, expected));
  endtask

  task automatic header_mask(logic [15:0] addr, string what, logic [31:0] header);
    int k;
    k = find_reg(addr);
    if (k < 0) fail($sformatf("header names %h, which is not in the map", addr));
    else if (what == "rw") header_value({regs[k].name, " RW bits"}, header, regs[k].rw_mask);
    else if (what == "w1c") header_value({regs[k].name, " W1C bits"}, header, regs[k].w1c_mask);
    else header_value({regs[k].name, " reset"}, header, regs[k].reset);
  endtask

  task automatic check_header();
    // Offsets
    header_value("ID", `THB_HDR_ID, A_ID);
    header_value("VERSION", `THB_HDR_VERSION, A_VERSION);
    header_value("STATUS", `THB_HDR_STATUS, A_STATUS);
    header_value("WCB_IDLE", `THB_HDR_WCB_IDLE, A_WCB_IDLE);
    header_value("MEM_RETRY", `THB_HDR_MEM_RETRY, A_MEM_RETRY);
    header_value("MEM_TIMEOUT", `THB_HDR_MEM_TIMEOUT, A_MEM_TIMEOUT);
    header_value("SCRUB_CTRL", `THB_HDR_SCRUB_CTRL, A_SCRUB_CTRL);
    header_value("MAINT_CMD", `THB_HDR_MAINT_CMD, A_MAINT_CMD);
    header_value("MAINT_START_LO", `THB_HDR_MAINT_START_LO, A_MAINT_START_LO);
    header_value("MAINT_START_HI", `THB_HDR_MAINT_START_HI, A_MAINT_START_HI);
    header_value("MAINT_END_LO", `THB_HDR_MAINT_END_LO, A_MAINT_END_LO);
    header_value("MAINT_END_HI", `THB_HDR_MAINT_END_HI, A_MAINT_END_HI);
    header_value("MAINT_STATUS", `THB_HDR_MAINT_STATUS, A_MAINT_STATUS);
    header_value("IRQ_STATUS", `THB_HDR_IRQ_STATUS, A_IRQ_STATUS);
    header_value("IRQ_ENABLE", `THB_HDR_IRQ_ENABLE, A_IRQ_ENABLE);
    header_value("FIRST_ERR_ADDR_LO", `THB_HDR_FIRST_ERR_ADDR_LO, A_FIRST_ADDR_LO);
    header_value("FIRST_ERR_ADDR_HI", `THB_HDR_FIRST_ERR_ADDR_HI, A_FIRST_ADDR_HI);
    header_value("FIRST_ERR_INFO", `THB_HDR_FIRST_ERR_INFO, A_FIRST_INFO);
    header_value("CE_COUNT", `THB_HDR_CE_COUNT, A_CE_COUNT);
    header_value("UE_COUNT", `THB_HDR_UE_COUNT, A_UE_COUNT);
    header_value("ERRQ_STATUS", `THB_HDR_ERRQ_STATUS, A_ERRQ_STATUS);
    header_value("ERRQ_ADDR_LO", `THB_HDR_ERRQ_ADDR_LO, A_ERRQ_ADDR_LO);
    header_value("ERRQ_ADDR_HI", `THB_HDR_ERRQ_ADDR_HI, A_ERRQ_ADDR_HI);
    header_value("ERRQ_INFO", `THB_HDR_ERRQ_INFO, A_ERRQ_INFO);
    header_value("ERRQ_POP", `THB_HDR_ERRQ_POP, A_ERRQ_POP);
    header_value("ERR_GROUPS", `THB_HDR_ERR_GROUPS, GROUPS);
    for (int g = 0; g < GROUPS; g++) begin
      header_value("GROUP_CE_COUNT", `THB_HDR_GROUP_CE_COUNT(g), group_addr(g, 1'b0));
      header_value("GROUP_UE_COUNT", `THB_HDR_GROUP_UE_COUNT(g), group_addr(g, 1'b1));
    end
    header_value("ERR_GROUP_L1", `THB_HDR_ERR_GROUP_L1, group_of(`THB_EVT_L1_TAG));
    header_value("ERR_GROUP_L2_TAG", `THB_HDR_ERR_GROUP_L2_TAG, group_of(`THB_EVT_L2_TAG));
    header_value("ERR_GROUP_L2_DATA", `THB_HDR_ERR_GROUP_L2_DATA, group_of(`THB_EVT_L2_DATA));
    header_value("ERR_GROUP_META", `THB_HDR_ERR_GROUP_META, group_of(`THB_EVT_META_DATA));
    header_value("ERR_GROUP_WBB", `THB_HDR_ERR_GROUP_WBB, group_of(`THB_EVT_WBB));
    header_value("ERR_GROUP_MEMORY", `THB_HDR_ERR_GROUP_MEMORY, group_of(`THB_EVT_AXI_READ));
    header_value("ERR_GROUP_SCRUB", `THB_HDR_ERR_GROUP_SCRUB, group_of(`THB_EVT_SCRUB));
    header_value("ERR_GROUP_TRANSIT", `THB_HDR_ERR_GROUP_TRANSIT, group_of(`THB_EVT_TRANSIT));
    header_value("ERR_GROUP_TRANSIT", `THB_HDR_ERR_GROUP_TRANSIT, group_of(`THB_EVT_FATAL));
    header_value("QUAR_ENTRIES", `THB_HDR_QUAR_ENTRIES, QUAR_ENTRIES);
    header_value("SURFACES", `THB_HDR_SURFACES, `THB_SURFACES);
    for (int s = 0; s < SLICES; s++) begin
      header_value("QUAR_VALID", `THB_HDR_QUAR_VALID(s), quar_addr(s, 'h00));
      header_value("QUAR_CLEAR", `THB_HDR_QUAR_CLEAR(s), quar_addr(s, 'h04));
      for (int i = 0; i < QUAR_ENTRIES; i++) begin
        header_value("QUAR_ENTRY_LO", `THB_HDR_QUAR_ENTRY_LO(s, i), quar_addr(s, 'h80 + 8 * i));
        header_value("QUAR_ENTRY_HI", `THB_HDR_QUAR_ENTRY_HI(s, i), quar_addr(s, 'h84 + 8 * i));
      end
    end
    for (int n = 0; n < `THB_SURFACES; n++) begin
      header_value("SURF_CTRL", `THB_HDR_SURF_CTRL(n), surf_addr(n, 'h00));
      header_value("SURF_BASE_LO", `THB_HDR_SURF_BASE_LO(n), surf_addr(n, 'h04));
      header_value("SURF_BASE_HI", `THB_HDR_SURF_BASE_HI(n), surf_addr(n, 'h08));
      header_value("SURF_SIZE", `THB_HDR_SURF_SIZE(n), surf_addr(n, 'h0C));
      header_value("SURF_CLEAR", `THB_HDR_SURF_CLEAR(n), surf_addr(n, 'h10));
      header_value("SURF_META_LO", `THB_HDR_SURF_META_LO(n), surf_addr(n, 'h14));
      header_value("SURF_META_HI", `THB_HDR_SURF_META_HI(n), surf_addr(n, 'h18));
    end

    // Reset values and field masks
    header_mask(A_ID, "reset", `THB_HDR_ID_VALUE);
    header_mask(A_VERSION, "reset", `THB_HDR_VERSION_VALUE);
    header_mask(A_WCB_IDLE, "rw", `THB_HDR_WCB_IDLE_MASK);
    header_mask(A_MEM_RETRY, "rw", `THB_HDR_MEM_RETRY_MASK);
    header_mask(A_MEM_TIMEOUT, "rw", `THB_HDR_MEM_TIMEOUT_MASK);
    header_mask(A_SCRUB_CTRL, "rw", `THB_HDR_SCRUB_ENABLE | `THB_HDR_SCRUB_INTERVAL_MASK);
    header_mask(A_MAINT_CMD, "rw", `THB_HDR_MAINT_OP_MASK | `THB_HDR_MAINT_SURFACE_MASK);
    header_mask(A_MAINT_STATUS, "w1c",
                `THB_HDR_MAINT_STATUS_DONE | `THB_HDR_MAINT_STATUS_WRITE_ERR);
    header_mask(A_IRQ_STATUS, "w1c",
                `THB_HDR_IRQ_CORRECTED | `THB_HDR_IRQ_UNCORRECTED | `THB_HDR_IRQ_ERRQ_OVERFLOW |
                    `THB_HDR_IRQ_MAINT_DONE | `THB_HDR_IRQ_QUAR_OVERFLOW | `THB_HDR_IRQ_FATAL);
    header_mask(A_IRQ_ENABLE, "rw",
                `THB_HDR_IRQ_CORRECTED | `THB_HDR_IRQ_UNCORRECTED | `THB_HDR_IRQ_ERRQ_OVERFLOW |
                    `THB_HDR_IRQ_MAINT_DONE | `THB_HDR_IRQ_QUAR_OVERFLOW | `THB_HDR_IRQ_FATAL);
    header_mask(A_FIRST_INFO, "w1c", `THB_HDR_ERR_INFO_VALID);
    header_mask(
        surf_addr(0, 'h00), "rw",
        `THB_HDR_SURF_CTRL_ENABLE | `THB_HDR_SURF_CTRL_COMPRESS | `THB_HDR_SURF_CTRL_FMT_MASK);
    header_mask(surf_addr(0, 'h0C), "rw",
                `THB_HDR_SURF_SIZE_PITCH_MASK | `THB_HDR_SURF_SIZE_HEIGHT_MASK);
    header_value("MAINT_START", `THB_HDR_MAINT_START, 32'h8000_0000);
    header_value(
        "STATUS bits",
        `THB_HDR_STATUS_INIT_DONE | `THB_HDR_STATUS_MAINT_BUSY | `THB_HDR_STATUS_SLICE_QUAR_MASK,
        32'h0000_00F3);
    header_value("ERR_INFO fields",
                 `THB_HDR_ERR_INFO_UNCORRECTED | `THB_HDR_ERR_INFO_SOURCE_MASK |
                 `THB_HDR_ERR_INFO_UNIT_MASK | `THB_HDR_ERR_INFO_SYNDROME_MASK,
                 32'h4F0F_00FF);
    header_value("ERRQ_STATUS fields", `THB_HDR_ERRQ_COUNT_MASK | `THB_HDR_ERRQ_DROPPED_MASK,
                 32'hFFFF_003F);
    header_value("QUAR_VALID whole", `THB_HDR_QUAR_SLICE_WHOLE, 32'h8000_0000);
    header_value("QUAR_ENTRY_ADDR_MASK", `THB_HDR_QUAR_ENTRY_ADDR_MASK, 32'hFFFF_FF80);
    header_value("QUAR entry flags", `THB_HDR_QUAR_ENTRY_BLOCK | `THB_HDR_QUAR_ENTRY_SET, 32'h3);
    header_value("MEM_TIMEOUT_UNIT", `THB_HDR_MEM_TIMEOUT_UNIT, `THB_TIMEOUT_PRESCALE);
    header_value("SURF_BASE_ALIGN", `THB_HDR_SURF_BASE_ALIGN, 1 << `THB_SURF_BASE_ALIGN);
    header_value("SURF_META_ALIGN", `THB_HDR_SURF_META_ALIGN, 1 << `THB_SURF_META_ALIGN);

    // Encodings shared with the RTL
    header_value("MAINT_OP_FLUSH_RANGE", `THB_HDR_MAINT_OP_FLUSH_RANGE, `THB_MAINT_FLUSH_RANGE);
    header_value("MAINT_OP_INVAL_RANGE", `THB_HDR_MAINT_OP_INVAL_RANGE, `THB_MAINT_INVAL_RANGE);
    header_value("MAINT_OP_FLUSH_ALL", `THB_HDR_MAINT_OP_FLUSH_ALL, `THB_MAINT_FLUSH_ALL);
    header_value("MAINT_OP_INVAL_ALL", `THB_HDR_MAINT_OP_INVAL_ALL, `THB_MAINT_INVAL_ALL);
    header_value("MAINT_OP_FAST_CLEAR", `THB_HDR_MAINT_OP_FAST_CLEAR, `THB_MAINT_FAST_CLEAR);
    header_value("MAINT_OP_DECOMPRESS", `THB_HDR_MAINT_OP_DECOMPRESS, `THB_MAINT_DECOMPRESS);
    header_value("ERR_SRC_L1_TAG", `THB_HDR_ERR_SRC_L1_TAG, `THB_EVT_L1_TAG);
    header_value("ERR_SRC_L1_DATA", `THB_HDR_ERR_SRC_L1_DATA, `THB_EVT_L1_DATA);
    header_value("ERR_SRC_L2_TAG", `THB_HDR_ERR_SRC_L2_TAG, `THB_EVT_L2_TAG);
    header_value("ERR_SRC_L2_DATA", `THB_HDR_ERR_SRC_L2_DATA, `THB_EVT_L2_DATA);
    header_value("ERR_SRC_META_TAG", `THB_HDR_ERR_SRC_META_TAG, `THB_EVT_META_TAG);
    header_value("ERR_SRC_META_DATA", `THB_HDR_ERR_SRC_META_DATA, `THB_EVT_META_DATA);
    header_value("ERR_SRC_WBB", `THB_HDR_ERR_SRC_WBB, `THB_EVT_WBB);
    header_value("ERR_SRC_AXI_READ", `THB_HDR_ERR_SRC_AXI_READ, `THB_EVT_AXI_READ);
    header_value("ERR_SRC_AXI_WRITE", `THB_HDR_ERR_SRC_AXI_WRITE, `THB_EVT_AXI_WRITE);
    header_value("ERR_SRC_TIMEOUT", `THB_HDR_ERR_SRC_TIMEOUT, `THB_EVT_TIMEOUT);
    header_value("ERR_SRC_DECOMP", `THB_HDR_ERR_SRC_DECOMP, `THB_EVT_DECOMP);
    header_value("ERR_SRC_QUARANTINE", `THB_HDR_ERR_SRC_QUARANTINE, `THB_EVT_QUARANTINE);
    header_value("ERR_SRC_POISON_READ", `THB_HDR_ERR_SRC_POISON_READ, `THB_EVT_POISON_READ);
    header_value("ERR_SRC_SCRUB", `THB_HDR_ERR_SRC_SCRUB, `THB_EVT_SCRUB);
    header_value("ERR_SRC_TRANSIT", `THB_HDR_ERR_SRC_TRANSIT, `THB_EVT_TRANSIT);
    header_value("ERR_SRC_FATAL", `THB_HDR_ERR_SRC_FATAL, `THB_EVT_FATAL);
    header_value("ERR_UNIT_XBAR", `THB_HDR_ERR_UNIT_XBAR, `THB_EVT_UNIT_XBAR);
    header_value("TRAM_L1_MSHR", `THB_HDR_TRAM_L1_MSHR, `THB_TRAM_L1_MSHR);
    header_value("TRAM_L1_WCB_DATA", `THB_HDR_TRAM_L1_WCB_DATA, `THB_TRAM_L1_WCB_DATA);
    header_value("TRAM_L1_WCB_CTRL", `THB_HDR_TRAM_L1_WCB_CTRL, `THB_TRAM_L1_WCB_CTRL);
    header_value("TRAM_L1_FILL", `THB_HDR_TRAM_L1_FILL, `THB_TRAM_L1_FILL);
    header_value("TRAM_SCOPE", `THB_HDR_TRAM_SCOPE, `THB_TRAM_SCOPE);
    header_value("TRAM_XBAR_REQ", `THB_HDR_TRAM_XBAR_REQ, `THB_TRAM_XBAR_REQ);
    header_value("TRAM_XBAR_WDATA", `THB_HDR_TRAM_XBAR_WDATA, `THB_TRAM_XBAR_WDATA);
    header_value("TRAM_XBAR_RSP", `THB_HDR_TRAM_XBAR_RSP, `THB_TRAM_XBAR_RSP);
    header_value("TRAM_XBAR_ACK", `THB_HDR_TRAM_XBAR_ACK, `THB_TRAM_XBAR_ACK);
    header_value("TRAM_L2_WAIT_DATA", `THB_HDR_TRAM_L2_WAIT_DATA, `THB_TRAM_L2_WAIT_DATA);
    header_value("TRAM_L2_WAIT_CTRL", `THB_HDR_TRAM_L2_WAIT_CTRL, `THB_TRAM_L2_WAIT_CTRL);
    header_value("TRAM_L2_RSP_HOLD", `THB_HDR_TRAM_L2_RSP_HOLD, `THB_TRAM_L2_RSP_HOLD);
    header_value("TRAM_L2_RSP_QUEUE", `THB_HDR_TRAM_L2_RSP_QUEUE, `THB_TRAM_L2_RSP_QUEUE);
    header_value("TRAM_L2_FILL_PAYLOAD", `THB_HDR_TRAM_L2_FILL_PAYLOAD, `THB_TRAM_L2_FILL_PAYLOAD);
    header_value("TRAM_L2_EVICT_QUEUE", `THB_HDR_TRAM_L2_EVICT_QUEUE, `THB_TRAM_L2_EVICT_QUEUE);
    header_value("TRAM_L2_OTHER", `THB_HDR_TRAM_L2_OTHER, `THB_TRAM_L2_OTHER);
    header_value("SURF_FMT_D16", `THB_HDR_SURF_FMT_D16, `THB_ZFMT_D16);
    header_value("SURF_FMT_D24", `THB_HDR_SURF_FMT_D24, `THB_ZFMT_D24);
    header_value("SURF_FMT_D32F", `THB_HDR_SURF_FMT_D32F, `THB_ZFMT_D32F);
    header_value("ZCODE_RAW", `THB_HDR_ZCODE_RAW, `THB_ZCODE_RAW);
    header_value("ZCODE_CLEAR", `THB_HDR_ZCODE_CLEAR, `THB_ZCODE_CLEAR);
    header_value("ZCODE_P1_8X8", `THB_HDR_ZCODE_P1_8X8, `THB_ZCODE_P1_8X8);
    header_value("ZCODE_P2_8X8", `THB_HDR_ZCODE_P2_8X8, `THB_ZCODE_P2_8X8);
    header_value("ZCODE_P1_4X4", `THB_HDR_ZCODE_P1_4X4, `THB_ZCODE_P1_4X4);
    header_value("ZCODE_PX_4X4", `THB_HDR_ZCODE_PX_4X4, `THB_ZCODE_PX_4X4);
    header_value("ZCODE_OFS12", `THB_HDR_ZCODE_OFS12, `THB_ZCODE_OFS12);
    header_value("ZCODE_OFS16", `THB_HDR_ZCODE_OFS16, `THB_ZCODE_OFS16);
    header_value("ZCODE_POISON", `THB_HDR_ZCODE_POISON, `THB_ZCODE_POISON);
    $display("header: every offset, mask and code agrees");
  endtask

  // ===========================================================================
  // Reference model, one step per clock edge
  // ===========================================================================

  // Register effects take place at the edge that ends the access phase. An
  // event presented in one cycle is sampled at the end of it and applied at
  // the next edge, after the register effects of that edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      logic [15:0] a;
      logic [31:0] bytes;
      logic [31:0] ones;
      bit          ce_clear;
      bit          ue_clear;
      int          group_clear;
      bit          first_clear;
      bit          pop;
      bit          start;
      logic [ 5:0] irq_clear;
      logic [ 5:0] irq_set;
      int          space;
      int          k;

      bcast_expect = 0;
      quar_clear_expect = 0;

      // Prediction of a read in its setup phase
      if (s_apb_psel && !s_apb_penable) model_read(s_apb_paddr, predicted_data, predicted_err);

      // Register writes
      ce_clear = 0;
      ue_clear = 0;
      group_clear = -1;
      first_clear = 0;
      pop = 0;
      start = 0;
      irq_clear = '0;
      irq_set = '0;
      if (s_apb_psel && s_apb_penable && s_apb_pwrite) begin
        a = {s_apb_paddr[15:2], 2'b00};
        bytes = {
          {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
        };
        ones = s_apb_pwdata & bytes;
        k = find_reg(a);
        if (k >= 0) begin
          if (regs[k].access == ACC_RW) begin
            if (a == A_MAINT_CMD && ones[31] && maint_busy) begin
              // Ignored as a whole
            end else begin
              rw_value[a] = ((rw_value[a] & ~bytes) | (s_apb_pwdata & bytes)) & regs[k].rw_mask;
              if (a == A_MAINT_CMD && ones[31]) start = 1;
            end
            if (a >= 16'h1000) begin
              bcast_expect = 1;
              bcast_index  = 4'((a - 16'h1000) / 16'h20);
              bcast_data   = surf_entry(bcast_index);
            end
          end
          case (a)
            A_MAINT_STATUS: begin
              if (ones[1]) maint_done = 0;
              if (ones[2]) maint_err = 0;
            end
            A_IRQ_STATUS: irq_clear = ones[5:0];
            A_FIRST_INFO: first_clear = ones[31];
            A_CE_COUNT:   ce_clear = (s_apb_pstrb != 0);
            A_UE_COUNT:   ue_clear = (s_apb_pstrb != 0);
            A_ERRQ_POP:   pop = (s_apb_pstrb != 0);
            default: begin
              if (a >= A_GROUP_COUNT && a < A_GROUP_END && s_apb_pstrb != 0) begin
                group_clear = (a - A_GROUP_COUNT) / 4;
              end
              if (a >= 16'h0400 && a < 16'h0800 && (a % 16'h0100) == 16'h04) begin
                quar_clear_expect  = 1;
                quar_clear_slice   = (a - 16'h0400) / 16'h0100;
                quar_clear_entries = ones[15:0];
                quar_clear_whole   = ones[31];
              end
            end
          endcase
        end
      end

      // Maintenance
      if (start) begin
        maint_busy = 1;
        maint_pending = '1;
        maint_finished = '0;
        maint_failed = 0;
        run_op = rw_value[A_MAINT_CMD][2:0];
        run_surface = rw_value[A_MAINT_CMD][11:8];
        run_start = {rw_value[A_MAINT_START_HI][7:0], rw_value[A_MAINT_START_LO][31:0]};
        run_end = {rw_value[A_MAINT_END_HI][7:0], rw_value[A_MAINT_END_LO][31:0]};
        stat_commands++;
      end else if (maint_busy) begin
        maint_pending &= ~s_maint_ready;
        maint_finished |= s_maint_done;
        maint_failed |= (s_maint_err != 0);
        if (maint_finished == 4'hF) begin
          maint_busy = 0;
          maint_done = 1;
          if (maint_failed) maint_err = 1;
          irq_set[3] = 1;
        end
      end

      // Events of the previous cycle
      if (ce_clear) ce_count = 0;
      if (ue_clear) ue_count = 0;
      if (group_clear >= 0) group_count[group_clear] = 0;
      if (first_clear) first_valid = 0;
      space = QUEUE_DEPTH - queue.size();
      if (pop) begin
        if (queue.size() > 0) void'(queue.pop_front());
        else dropped = 0;
      end
      for (int i = 0; i < SOURCES; i++) begin
        if (stage_valid[i]) begin
          logic [EVT_W-1:0] d;
          record_t r;
          d = stage_data[i*EVT_W+:EVT_W];
          r.addr = d[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB];
          r.sev = d[`THB_EVT_SEV];
          r.src = d[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB];
          // Slices are units 0 to 3, clusters 8 to 15 and the crossbar 4
          if (i < SLICES) r.unit = 4'(i);
          else if (i < SLICES + `THB_NUM_CLUSTERS) r.unit = 4'(8 + i - SLICES);
          else r.unit = 4'(`THB_EVT_UNIT_XBAR);
          r.syn = d[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB];
          if (group_of(r.src) >= 0) begin
            int c;
            c = 2 * group_of(r.src) + int'(r.sev);
            if (group_count[c] != 32'hFFFF_FFFF) group_count[c]++;
          end
          if (r.src == `THB_EVT_FATAL) irq_set[5] = 1;
          if (r.sev) begin
            if (ue_count != 32'hFFFF_FFFF) ue_count++;
            irq_set[1] = 1;
          end else begin
            if (ce_count != 32'hFFFF_FFFF) ce_count++;
            irq_set[0] = 1;
          end
          if (!first_valid) begin
            first_valid  = 1;
            first_record = r;
          end
          if (space > 0) begin
            queue.push_back(r);
            space--;
          end else begin
            if (dropped != 16'hFFFF) dropped++;
            irq_set[2] = 1;
            stat_dropped++;
          end
          stat_events++;
        end
      end
      stage_valid = s_evt_valid;
      stage_data  = s_evt_data;

      // Quarantine overflow
      if ((s_quar_whole & ~whole_prev) != 0) irq_set[4] = 1;
      whole_prev = s_quar_whole;

      irq_status = (irq_status & ~irq_clear) | irq_set;
    end
  end

  // ===========================================================================
  // Output checks, in the middle of each cycle
  // ===========================================================================

  always @(negedge clk) begin
    if (rst_n) begin
      if (irq !== ((irq_status & rw_value[A_IRQ_ENABLE][5:0]) != 0))
        fail($sformatf("irq %b, status %b enable %b", irq, irq_status, rw_value[A_IRQ_ENABLE][5:0]
             ));
      if (cfg_wcb_idle !== rw_value[A_WCB_IDLE][15:0]) fail("cfg_wcb_idle");
      if (cfg_retry !== rw_value[A_MEM_RETRY][3:0]) fail("cfg_retry");
      if (cfg_timeout !== rw_value[A_MEM_TIMEOUT][15:0]) fail("cfg_timeout");
      if (cfg_scrub_enable !== rw_value[A_SCRUB_CTRL][0]) fail("cfg_scrub_enable");
      if (cfg_scrub_interval !== rw_value[A_SCRUB_CTRL][31:8]) fail("cfg_scrub_interval");
      if (m_maint_valid !== maint_pending)
        fail($sformatf("m_maint_valid %b, expected %b", m_maint_valid, maint_pending));
      if (m_maint_valid != 0) begin
        if (m_maint_op !== run_op || m_maint_surface !== run_surface || m_maint_start !== run_start
            || m_maint_end !== run_end)
          fail($sformatf(
               "maintenance payload op %0d surface %0d start %h end %h",
               m_maint_op,
               m_maint_surface,
               m_maint_start,
               m_maint_end
               ));
      end

      // Surface broadcast
      if (bcast_expect) begin
        if (m_surf_wr_valid !== 1'b1) fail("surface broadcast missing");
        if (m_surf_wr_index !== bcast_index || m_surf_wr_data !== bcast_data)
          fail($sformatf(
               "surface broadcast %0d %h, expected %0d %h",
               m_surf_wr_index,
               m_surf_wr_data,
               bcast_index,
               bcast_data
               ));
        stat_broadcasts++;
      end else if (m_surf_wr_valid !== 1'b0) begin
        fail("unexpected surface broadcast");
      end

      // Quarantine clear
      if (quar_clear_expect) begin
        if (m_quar_clear_valid !== 4'(1 << quar_clear_slice) ||
            m_quar_clear_entries !== quar_clear_entries || m_quar_clear_whole !== quar_clear_whole)
          fail($sformatf(
               "quarantine clear %b %h %b",
               m_quar_clear_valid,
               m_quar_clear_entries,
               m_quar_clear_whole
               ));
      end else if (m_quar_clear_valid !== 4'b0000) begin
        fail("unexpected quarantine clear");
      end
    end
  end

  // ===========================================================================
  // APB host
  // ===========================================================================

  // The host drives on the falling edge with blocking assignments, and every
  // sequence below waits on falling edges, so the design and the model sample
  // settled inputs on the rising edge.
  task automatic apb_idle();
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'($urandom);
    s_apb_paddr = 16'($urandom);
    s_apb_pwdata = $urandom;
    s_apb_pstrb = 4'($urandom);
  endtask

  // Setup phase, then a single access phase that must complete
  task automatic apb(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata);
    logic [31:0] expected;
    bit          expected_err;
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = write ? data : $urandom;
    s_apb_pstrb = write ? strb : 4'b0000;
    s_apb_pprot = 3'($urandom);
    @(negedge clk);
    s_apb_penable = 1'b1;
    expected = predicted_data;
    expected_err = predicted_err;
    if (s_apb_pready !== 1'b1) fail($sformatf("PREADY low in the access phase at %04h", addr));
    if (s_apb_pslverr !== expected_err)
      fail($sformatf(
           "%s %04h: PSLVERR %b, expected %b",
           write ? "write" : "read",
           addr,
           s_apb_pslverr,
           expected_err
           ));
    if (!write && s_apb_prdata !== expected)
      fail($sformatf("read %04h: %08h, expected %08h", addr, s_apb_prdata, expected));
    rdata = s_apb_prdata;
    if (write) stat_writes++;
    else stat_reads++;
    if (expected_err) stat_slverr++;
    @(negedge clk);
    apb_idle();
  endtask

  task automatic apb_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    apb(1'b1, addr, data, strb, unused);
  endtask

  task automatic apb_read(logic [15:0] addr, output logic [31:0] data);
    apb(1'b0, addr, 32'h0, 4'h0, data);
  endtask

  task automatic apb_check(logic [15:0] addr);
    logic [31:0] unused;
    apb_read(addr, unused);
  endtask

  // ===========================================================================
  // Slice models and stimulus
  // ===========================================================================

  int done_timer[SLICES];
  int p_maint_ready = 50;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_maint_ready <= '0;
      s_maint_done  <= '0;
      s_maint_err   <= '0;
      foreach (done_timer[s]) done_timer[s] = -1;
    end else begin
      for (int s = 0; s < SLICES; s++) begin
        s_maint_done[s] <= 1'b0;
        s_maint_err[s]  <= 1'b0;
        if (m_maint_valid[s] && s_maint_ready[s]) done_timer[s] = $urandom_range(12);
        else if (done_timer[s] > 0) done_timer[s]--;
        else if (done_timer[s] == 0) begin
          s_maint_done[s] <= 1'b1;
          s_maint_err[s]  <= ($urandom_range(9) == 0);
          done_timer[s] = -1;
        end
        s_maint_ready[s] <= ($urandom_range(99) < p_maint_ready);
      end
    end
  end

  // Event sources: 0 quiet, 1 sparse, 2 bursts, 3 every source every cycle
  int evt_mode = 0;

  // One directed record, presented in the next cycle
  bit               directed_pending = 1'b0;
  int               directed_source;
  logic [EVT_W-1:0] directed_event;

  task automatic send_event(int source, bit sev, logic [3:0] src, logic [39:0] addr,
                            logic [7:0] syn);
    directed_event = '0;
    directed_event[`THB_EVT_SEV] = sev;
    directed_event[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = src;
    directed_event[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] = addr;
    directed_event[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = syn;
    directed_source = source;
    directed_pending = 1'b1;
    @(negedge clk);
    while (directed_pending) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // Expected register values here are the datasheet's, written out by hand
  task automatic expect_reg(logic [15:0] addr, logic [31:0] mask, logic [31:0] value,
                            string what);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== value) fail($sformatf("%s: %h reads %h, expected %h under %h", what,
                                                addr, data, value, mask));
  endtask

  // Transit RAM records of the crossbar, source group 7 and the fatal bit
  task automatic transit_records();
    // The quarantine and maintenance bits move on their own in this phase
    localparam logic [31:0] IRQ_ERRORS = 32'h23;
    drain_queue();
    apb_write(A_IRQ_STATUS, 32'h3F);
    apb_write(group_addr(7, 1'b0), 32'h0);
    apb_write(group_addr(7, 1'b1), 32'h0);
    expect_reg(A_IRQ_STATUS, IRQ_ERRORS, 32'h0, "IRQ_STATUS cleared");

    send_event(SOURCES - 1, 1'b0, `THB_EVT_TRANSIT, 40'h00_0000_0123, `THB_TRAM_XBAR_WDATA);
    expect_reg(group_addr(7, 1'b0), '1, 32'd1, "GROUP_CE_COUNT[7] after one corrected record");
    expect_reg(group_addr(7, 1'b1), '1, 32'd0, "GROUP_UE_COUNT[7] after one corrected record");
    expect_reg(A_IRQ_STATUS, IRQ_ERRORS, 32'h01, "IRQ_STATUS after a corrected transit record");
    expect_reg(A_ERRQ_INFO, '1, 32'h8E04_0011, "ERRQ_INFO of a crossbar corrected record");
    expect_reg(A_ERRQ_ADDR_LO, '1, 32'h0000_0123, "ERRQ_ADDR_LO of a crossbar record");
    apb_write(A_ERRQ_POP, 32'h0);

    send_event(SOURCES - 1, 1'b1, `THB_EVT_TRANSIT, 40'h00_0000_0045, `THB_TRAM_XBAR_RSP);
    expect_reg(group_addr(7, 1'b1), '1, 32'd1, "GROUP_UE_COUNT[7] after an uncorrected record");
    expect_reg(A_IRQ_STATUS, IRQ_ERRORS, 32'h03, "IRQ_STATUS after an uncorrected transit record");
    expect_reg(A_ERRQ_INFO, '1, 32'hCE04_0012, "ERRQ_INFO of a crossbar uncorrected record");
    apb_write(A_ERRQ_POP, 32'h0);

    send_event(SOURCES - 1, 1'b1, `THB_EVT_FATAL, 40'h12_3456_7880, `THB_TRAM_XBAR_REQ);
    expect_reg(group_addr(7, 1'b1), '1, 32'd2, "GROUP_UE_COUNT[7] after a fatal record");
    expect_reg(A_IRQ_STATUS, IRQ_ERRORS, 32'h23, "IRQ_STATUS after a fatal record");
    expect_reg(A_ERRQ_INFO, '1, 32'hCF04_0010, "ERRQ_INFO of a crossbar fatal record");
    expect_reg(A_ERRQ_ADDR_HI, '1, 32'h0000_0012, "ERRQ_ADDR_HI of a crossbar fatal record");
    if (irq !== 1'b1) fail("irq low after a fatal record with every cause enabled");
    apb_write(A_IRQ_ENABLE, 32'h20);
    @(negedge clk);
    if (irq !== 1'b1) fail("irq low with only the fatal cause enabled");
    apb_write(A_IRQ_STATUS, 32'h20);
    expect_reg(A_IRQ_STATUS, IRQ_ERRORS, 32'h03, "IRQ_STATUS after the fatal bit is cleared");
    @(negedge clk);
    if (irq !== 1'b0) fail("irq high after the fatal bit is cleared");
    apb_write(A_ERRQ_POP, 32'h0);

    // A fatal record from a slice sets the same bit, with its own unit
    send_event(2, 1'b1, `THB_EVT_FATAL, 40'h00_0000_0200, `THB_TRAM_L2_WAIT_CTRL);
    expect_reg(A_IRQ_STATUS, IRQ_ERRORS, 32'h23, "IRQ_STATUS after a slice fatal record");
    expect_reg(A_ERRQ_INFO, '1, 32'hCF02_0021, "ERRQ_INFO of a slice fatal record");
    expect_reg(group_addr(7, 1'b1), '1, 32'd3, "GROUP_UE_COUNT[7] after a slice fatal record");
    apb_write(A_ERRQ_POP, 32'h0);
    apb_write(A_IRQ_ENABLE, 32'h3F);
    apb_write(A_IRQ_STATUS, 32'h3F);
    stat_transit++;
  endtask

  function automatic logic [EVT_W-1:0] random_event();
    logic [EVT_W-1:0] d;
    d = '0;
    d[`THB_EVT_SEV] = 1'($urandom);
    d[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = 4'($urandom_range(15));
    d[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] = {8'($urandom), 32'($urandom)};
    d[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = 8'($urandom);
    return d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      s_evt_valid <= '0;
    end else begin
      logic [SOURCES-1:0] v;
      v = '0;
      for (int i = 0; i < SOURCES; i++) begin
        case (evt_mode)
          1: v[i] = ($urandom_range(99) < 3);
          2: v[i] = ($urandom_range(99) < (($urandom_range(9) == 0) ? 90 : 0));
          3: v[i] = 1'b1;
          default: v[i] = 1'b0;
        endcase
      end
      if (evt_mode == 2 && $urandom_range(7) == 0) v = '1;
      s_evt_valid <= v;
      for (int i = 0; i < SOURCES; i++) s_evt_data[i*EVT_W+:EVT_W] <= random_event();
      if (directed_pending) begin
        s_evt_valid[directed_source] <= 1'b1;
        s_evt_data[directed_source*EVT_W+:EVT_W] <= directed_event;
        directed_pending = 1'b0;
      end
    end
  end

  // Quarantine state of the slices, changed now and then
  bit quar_change = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_quar_valid <= '0;
      s_quar_whole <= '0;
    end else if (quar_change && $urandom_range(63) == 0) begin
      int s;
      s = $urandom_range(SLICES - 1);
      s_quar_valid[s*QUAR_ENTRIES+:QUAR_ENTRIES] <= 16'($urandom);
      s_quar_whole[s] <= ($urandom_range(3) == 0);
      for (int i = 0; i < QUAR_ENTRIES; i++) begin
        s_quar_entry[(s*QUAR_ENTRIES+i)*QUAR_ENTRY_W+:QUAR_ENTRY_W] <= {
          3'($urandom), 32'($urandom)
        };
      end
    end
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================

  // Called on a falling edge, possibly with a transfer cut short
  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    apb_idle();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  logic [15:0] unmapped_list[] = '{
      16'h000C,
      16'h00FC,
      16'h0110,
      16'h01FC,
      16'h0218,
      16'h02FC,
      16'h031C,
      16'h0334,
      16'h0380,
      16'h03FC,
      16'h0408,
      16'h047C,
      16'h0708,
      16'h0800,
      16'h0FFC,
      16'h101C,
      16'h11FC,
      16'h1200,
      16'h2000,
      16'h8000,
      16'hFFFC
  };

  function automatic logic [15:0] random_address();
    int pick;
    pick = $urandom_range(99);
    if (pick < 8) return 16'($urandom) & 16'h1FFF | 16'($urandom_range(3));
    if (pick < 12) return unmapped_list[$urandom_range(unmapped_list.size()-1)];
    if (pick < 40) return 16'(16'h0200 + 4 * $urandom_range(5)) | 16'($urandom_range(3));
    if (pick < 50) return 16'(16'h0300 + 4 * $urandom_range(12)) | 16'($urandom_range(3));
    if (pick < 60) return 16'(A_GROUP_COUNT + 4 * $urandom_range(15)) | 16'($urandom_range(3));
    return regs[$urandom_range(regs.size()-1)].addr | 16'($urandom_range(3));
  endfunction

  // Reset values in random order, from the datasheet table
  task automatic check_reset_values();
    int order[$];
    foreach (regs[k]) order.push_back(k);
    order.shuffle();
    foreach (order[j]) begin
      logic [31:0] data;
      reg_t r;
      r = regs[order[j]];
      apb_read(r.addr, data);
      if (r.access == ACC_RO && r.addr >= 16'h0400) continue;
      if (r.addr == A_STATUS) continue;
      if (data !== r.reset) fail($sformatf("%s reset %08h, datasheet %08h", r.name, data, r.reset));
    end
  endtask

  // Every register written with all ones and then zeros, checked by type
  task automatic check_access_types();
    int order[$];
    foreach (regs[k]) order.push_back(k);
    order.shuffle();
    foreach (order[j]) begin
      reg_t r;
      logic [31:0] data;
      r = regs[order[j]];
      if (r.addr == A_MAINT_CMD) continue;
      apb_write(r.addr, 32'hFFFF_FFFF);
      apb_read(r.addr, data);
      if (r.access == ACC_RW && data !== r.rw_mask)
        fail($sformatf("%s RW bits %08h after all ones, datasheet %08h", r.name, data, r.rw_mask));
      apb_write(r.addr, 32'h0);
      apb_read(r.addr, data);
      if (r.access == ACC_RW && data !== 32'h0) fail($sformatf("%s not cleared by zero", r.name));
    end
  endtask

  task automatic random_traffic(int transfers);
    for (int t = 0; t < transfers; t++) begin
      logic [15:0] addr;
      logic [31:0] data;
      addr = random_address();
      if ($urandom_range(1) == 0) begin
        data = $urandom;
        // Keep starts of maintenance frequent but not constant
        if (addr[15:2] == A_MAINT_CMD[15:2] && $urandom_range(1) == 0) data[31] = 1'b0;
        apb_write(addr, data, 4'($urandom));
      end else begin
        apb_check(addr);
      end
      repeat ($urandom_range(3) == 0 ? $urandom_range(4) : 0) @(negedge clk);
    end
  endtask

  // Drains the record queue, checking every record on the way
  task automatic drain_queue();
    for (int n = 0; n < QUEUE_DEPTH + 2; n++) begin
      apb_check(A_ERRQ_STATUS);
      apb_check(A_ERRQ_ADDR_LO);
      apb_check(A_ERRQ_ADDR_HI);
      apb_check(A_ERRQ_INFO);
      apb_write(A_ERRQ_POP, $urandom, 4'hF);
    end
    apb_check(A_ERRQ_STATUS);
  endtask

  task automatic read_error_state();
    apb_check(A_CE_COUNT);
    apb_check(A_UE_COUNT);
    apb_check(A_FIRST_ADDR_LO);
    apb_check(A_FIRST_ADDR_HI);
    apb_check(A_FIRST_INFO);
    apb_check(A_ERRQ_STATUS);
    apb_check(A_IRQ_STATUS);
    for (int c = 0; c < 2 * GROUPS; c++) apb_check(16'(A_GROUP_COUNT + 4 * c));
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    int seed;
    seed = 1;
    if (!$value$plusargs("seed=%d", seed)) void'($value$plusargs("verilator+seed+%d", seed));
    void'($urandom(seed));
    build_map();
    check_header();
    model_reset();
    s_apb_pprot = '0;
    apb_idle();
    init_done = 1'b0;
    s_quar_valid = '0;
    s_quar_whole = '0;
    s_quar_entry = '0;
    s_evt_data = '0;

    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      do_reset($urandom_range(1, 5));

      // Access in the first cycle after reset
      apb_check(regs[$urandom_range(regs.size()-1)].addr);
      stat_first_cycle++;
      fork
        begin
          repeat ($urandom_range(4, 40)) @(negedge clk);
          init_done = 1'b1;
        end
      join_none

      check_reset_values();
      check_access_types();
      quar_change = 1'b1;

      // Unmapped addresses in both directions
      foreach (unmapped_list[j]) begin
        apb_write(unmapped_list[j], $urandom, 4'($urandom));
        apb_check(unmapped_list[j]);
      end

      // Random traffic with events from every source
      p_maint_ready = $urandom_range(10, 90);
      apb_write(A_IRQ_ENABLE, 32'h3F);
      fork
        begin
          for (int phase = 0; phase < 8; phase++) begin
            evt_mode = $urandom_range(3);
            repeat ($urandom_range(20, 200)) @(negedge clk);
          end
          evt_mode = 0;
        end
        random_traffic(TRANSFERS / 2);
      join
      repeat (4) @(negedge clk);
      read_error_state();
      drain_queue();
      read_error_state();

      // First-error record cleared while events arrive
      apb_write(A_FIRST_INFO, 32'h8000_0000, 4'h8);
      read_error_state();
      evt_mode = 1;
      repeat (30) begin
        repeat ($urandom_range(8)) @(negedge clk);
        apb_write(A_FIRST_INFO, $urandom, 4'($urandom));
        apb_check(A_FIRST_INFO);
        apb_check(A_FIRST_ADDR_LO);
        apb_check(A_FIRST_ADDR_HI);
      end
      evt_mode = 0;
      repeat (4) @(negedge clk);
      read_error_state();

      // Directed transit RAM records
      if (epoch == 0) transit_records();

      // Directed maintenance: a start while busy is ignored
      apb_write(A_MAINT_START_LO, $urandom);
      apb_write(A_MAINT_START_HI, $urandom);
      apb_write(A_MAINT_END_LO, $urandom);
      apb_write(A_MAINT_END_HI, $urandom);
      apb_write(A_MAINT_CMD, 32'h8000_0000 | 32'($urandom_range(1, 6)) | ($urandom_range(15) << 8));
      apb_write(A_MAINT_CMD, 32'h8000_0000 | 32'($urandom_range(1, 6)) | ($urandom_range(15) << 8));
      apb_check(A_MAINT_STATUS);
      apb_check(A_MAINT_CMD);
      repeat (60) @(negedge clk);
      apb_check(A_MAINT_STATUS);
      apb_check(A_IRQ_STATUS);

      // Queue overflow and dropped-count saturation
      if (epoch == 1) begin
        evt_mode = 3;
        repeat (5600) @(negedge clk);
        evt_mode = 0;
        repeat (4) @(negedge clk);
        read_error_state();
        drain_queue();
        apb_write(A_ERRQ_POP, 32'h0);
        apb_check(A_ERRQ_STATUS);
      end

      // Counter saturation, forced close to the limit through the hierarchy
      if (epoch == 2) begin
        @(negedge clk);
        u_dut.u_err.ce_reg = 32'hFFFF_FFF0;
        u_dut.u_err.ue_reg = 32'hFFFF_FFF8;
        ce_count = 32'hFFFF_FFF0;
        ue_count = 32'hFFFF_FFF8;
        for (int c = 0; c < 2 * GROUPS; c++) begin
          u_dut.u_count.count_reg[c] = 32'hFFFF_FFF8;
          group_count[c] = 32'hFFFF_FFF8;
        end
        evt_mode = 3;
        repeat (80) @(negedge clk);
        evt_mode = 0;
        repeat (4) @(negedge clk);
        read_error_state();
        if (ce_count != 32'hFFFF_FFFF || ue_count != 32'hFFFF_FFFF) fail("counters not saturated");
        foreach (group_count[c])
          if (group_count[c] != 32'hFFFF_FFFF) fail($sformatf("group counter %0d not saturated", c));
        apb_write(group_addr(2, 1'b1), 32'h0, 4'h0);
        apb_write(group_addr(6, 1'b0), 32'h0, 4'h4);
        apb_write(A_CE_COUNT, 32'h0, 4'h0);
        apb_check(A_CE_COUNT);
        apb_write(A_CE_COUNT, 32'h0, 4'h2);
        apb_write(A_UE_COUNT, 32'h1);
        read_error_state();
      end

      // More traffic, then a reset in the middle of it
      if (epoch < EPOCHS - 1) begin
        fork
          begin
            for (int phase = 0; phase < 8; phase++) begin
              evt_mode = $urandom_range(3);
              repeat ($urandom_range(10, 100)) @(negedge clk);
            end
          end
          random_traffic(TRANSFERS);
          repeat ($urandom_range(100, 3000)) @(negedge clk);
        join_any
        disable fork;
        evt_mode  = 0;
        init_done = 1'b0;
        stat_mid_resets++;
      end else begin
        random_traffic(TRANSFERS);
      end
      quar_change = 1'b0;
    end

    $display("reads %0d writes %0d slverr %0d events %0d dropped %0d commands %0d broadcasts %0d",
             stat_reads, stat_writes, stat_slverr, stat_events, stat_dropped, stat_commands,
             stat_broadcasts);
    $display("resets in traffic %0d, accesses in the first cycle after reset %0d", stat_mid_resets,
             stat_first_cycle);
    $display("directed transit RAM record sets %0d", stat_transit);
    if (stat_commands == 0 || stat_broadcasts == 0 || stat_dropped < 65535 || stat_slverr == 0 ||
        stat_transit == 0)
      fail("stimulus did not reach every case");
    $display("TEST PASSED");
    $finish;
  end

endmodule
