// =============================================================================
// thb_ras.v
// APB4 register unit for RAS and maintenance
// =============================================================================

`include "thb_defs.vh"

module thb_ras #(
    parameter QUAR_ENTRIES = 16,
    parameter QUAR_ENTRY_W = 35,
    parameter ERRQ_DEPTH   = 32
) (
    input  wire                                                        clk,
    input  wire                                                        rst_n,
    // APB4
    input  wire                                                        s_apb_psel,
    input  wire                                                        s_apb_penable,
    input  wire                                                        s_apb_pwrite,
    input  wire [                                 `THB_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                                 `THB_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                                                 3:0] s_apb_pstrb,
    // Protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                                 2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                                        s_apb_pready,
    output wire [                                 `THB_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                                        s_apb_pslverr,
    output wire                                                        irq,
    // Configuration
    output wire [                                 `THB_CFG_IDLE_W-1:0] cfg_wcb_idle,
    output wire [                                `THB_CFG_RETRY_W-1:0] cfg_retry,
    output wire [                              `THB_CFG_TIMEOUT_W-1:0] cfg_timeout,
    output wire                                                        cfg_scrub_enable,
    output wire [                                `THB_CFG_SCRUB_W-1:0] cfg_scrub_interval,
    // Surface table broadcast
    output wire                                                        m_surf_wr_valid,
    output wire [                               `THB_SURF_INDEX_W-1:0] m_surf_wr_index,
    output wire [                                     `THB_SURF_W-1:0] m_surf_wr_data,
    // Maintenance
    output wire [                                 `THB_NUM_SLICES-1:0] m_maint_valid,
    input  wire [                                 `THB_NUM_SLICES-1:0] s_maint_ready,
    output wire [                                 `THB_MAINT_OP_W-1:0] m_maint_op,
    output wire [                                     `THB_ADDR_W-1:0] m_maint_start,
    output wire [                                     `THB_ADDR_W-1:0] m_maint_end,
    output wire [                               `THB_SURF_INDEX_W-1:0] m_maint_surface,
    input  wire [                                 `THB_NUM_SLICES-1:0] s_maint_done,
    input  wire [                                 `THB_NUM_SLICES-1:0] s_maint_err,
    // Error events, slices 0 to 3, clusters 0 to 7, then the crossbar
    input  wire [                 `THB_NUM_SLICES+`THB_NUM_CLUSTERS:0] s_evt_valid,
    input  wire [`THB_EVT_W*(`THB_NUM_SLICES+`THB_NUM_CLUSTERS+1)-1:0] s_evt_data,
    // Quarantine tables of the slices
    input  wire [                    `THB_NUM_SLICES*QUAR_ENTRIES-1:0] s_quar_valid,
    input  wire [                                 `THB_NUM_SLICES-1:0] s_quar_whole,
    input  wire [       `THB_NUM_SLICES*QUAR_ENTRIES*QUAR_ENTRY_W-1:0] s_quar_entry,
    output wire [                                 `THB_NUM_SLICES-1:0] m_quar_clear_valid,
    output wire [                                    QUAR_ENTRIES-1:0] m_quar_clear_entries,
    output wire                                                        m_quar_clear_whole,
    // Status
    input  wire                                                        init_done
);

  // ===========================================================================
  // Fields and addresses
  // ===========================================================================

  localparam APB_ADDR_W = `THB_APB_ADDR_W;
  localparam DATA_W = `THB_APB_DATA_W;
  localparam ADDR_W = `THB_ADDR_W;
  localparam SLICES = `THB_NUM_SLICES;
  localparam SLICE_W = `THB_SLICE_W;
  localparam SOURCES = `THB_NUM_SLICES + `THB_NUM_CLUSTERS + 1;
  localparam IDLE_W = `THB_CFG_IDLE_W;
  localparam RETRY_W = `THB_CFG_RETRY_W;
  localparam TIMEOUT_W = `THB_CFG_TIMEOUT_W;
  localparam SCRUB_W = `THB_CFG_SCRUB_W;
  localparam WORD_W = APB_ADDR_W - 2;

  // Maintenance range registers hold address bits 31:7 and 39:32
  localparam LINE_LSB = `THB_ADDR_LINE_LSB;
  localparam RANGE_LO_W = 32 - LINE_LSB;
  localparam RANGE_HI_W = ADDR_W - 32;

  // Quarantine entry from a slice: address bits 39:7, whole block, set
  localparam QUAR_INDEX_W = 4;
  localparam QUAR_SET = 0;
  localparam QUAR_BLOCK = 1;
  localparam QUAR_ADDR_LSB = 2;

  localparam IRQ_W = 6;
  localparam IRQ_CORRECTED = 0;
  localparam IRQ_UNCORRECTED = 1;
  localparam IRQ_OVERFLOW = 2;
  localparam IRQ_MAINT_DONE = 3;
  localparam IRQ_QUARANTINE = 4;
  localparam IRQ_FATAL = 5;

  localparam [DATA_W-1:0] ID_VALUE = 32'h5448_4232;
  localparam [DATA_W-1:0] VERSION_VALUE = 32'h0000_0100;
  localparam [IDLE_W-1:0] WCB_IDLE_RESET = 16'd64;
  localparam [RETRY_W-1:0] RETRY_RESET = 4'd3;
  localparam [TIMEOUT_W-1:0] TIMEOUT_RESET = 16'h0040;

  localparam [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam [APB_ADDR_W-1:0] ADDR_VERSION = 16'h0004;
  localparam [APB_ADDR_W-1:0] ADDR_STATUS = 16'h0008;
  localparam [APB_ADDR_W-1:0] ADDR_WCB_IDLE = 16'h0100;
  localparam [APB_ADDR_W-1:0] ADDR_MEM_RETRY = 16'h0104;
  localparam [APB_ADDR_W-1:0] ADDR_MEM_TIMEOUT = 16'h0108;
  localparam [APB_ADDR_W-1:0] ADDR_SCRUB_CTRL = 16'h010C;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_CMD = 16'h0200;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_START_LO = 16'h0204;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_START_HI = 16'h0208;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_END_LO = 16'h020C;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_END_HI = 16'h0210;
  localparam [APB_ADDR_W-1:0] ADDR_MAINT_STATUS = 16'h0214;
  localparam [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0300;
  localparam [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0304;
  localparam [APB_ADDR_W-1:0] ADDR_FIRST_ADDR_LO = 16'h0308;
  localparam [APB_ADDR_W-1:0] ADDR_FIRST_ADDR_HI = 16'h030C;
  localparam [APB_ADDR_W-1:0] ADDR_FIRST_INFO = 16'h0310;
  localparam [APB_ADDR_W-1:0] ADDR_CE_COUNT = 16'h0314;
  localparam [APB_ADDR_W-1:0] ADDR_UE_COUNT = 16'h0318;
  localparam [APB_ADDR_W-1:0] ADDR_ERRQ_STATUS = 16'h0320;
  localparam [APB_ADDR_W-1:0] ADDR_ERRQ_ADDR_LO = 16'h0324;
  localparam [APB_ADDR_W-1:0] ADDR_ERRQ_ADDR_HI = 16'h0328;
  localparam [APB_ADDR_W-1:0] ADDR_ERRQ_INFO = 16'h032C;
  localparam [APB_ADDR_W-1:0] ADDR_ERRQ_POP = 16'h0330;

  // Quarantine window 0x0400 to 0x07FF and surface window 0x1000 to 0x11FF
  localparam QUAR_WINDOW_LSB = 10;
  localparam [APB_ADDR_W-1:QUAR_WINDOW_LSB] QUAR_WINDOW = 6'b000001;
  localparam [7:0] QUAR_VALID_OFFSET = 8'h00;
  localparam [7:0] QUAR_CLEAR_OFFSET = 8'h04;
  localparam QUAR_ENTRY_BIT = 7;
  localparam SURF_WINDOW_LSB = 9;
  localparam [APB_ADDR_W-1:SURF_WINDOW_LSB] SURF_WINDOW = 7'b0001000;
  localparam [2:0] SURF_UNMAPPED = 3'd7;

  // Counters per source group, 0x0340 to 0x037F
  localparam COUNT_WINDOW_LSB = 6;
  localparam [APB_ADDR_W-1:COUNT_WINDOW_LSB] COUNT_WINDOW = 10'h00D;

  // MAINT_STATUS and QUAR_CLEAR bits
  localparam STATUS_BUSY = 0;
  localparam STATUS_DONE = 1;
  localparam STATUS_ERR = 2;
  localparam CLEAR_WHOLE = 31;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // APB
  reg                              ready_reg;
  reg     [            DATA_W-1:0] prdata_reg;
  reg                              pslverr_reg;

  // Configuration
  reg     [            IDLE_W-1:0] wcb_idle_reg;
  reg     [           RETRY_W-1:0] retry_reg;
  reg     [         TIMEOUT_W-1:0] timeout_reg;
  reg                              scrub_enable_reg;
  reg     [           SCRUB_W-1:0] scrub_interval_reg;

  // Maintenance registers
  wire    [        RANGE_LO_W-1:0] start_lo_reg;
  wire    [        RANGE_HI_W-1:0] start_hi_reg;
  wire    [        RANGE_LO_W-1:0] end_lo_reg;
  wire    [        RANGE_HI_W-1:0] end_hi_reg;
  wire                             busy_reg;
  wire                             status_done_reg;
  wire                             status_err_reg;

  // Interrupts
  reg     [             IRQ_W-1:0] irq_status_reg;
  reg     [             IRQ_W-1:0] irq_enable_reg;
  reg     [            SLICES-1:0] whole_prev_reg;

  // Quarantine clear
  reg     [            SLICES-1:0] quar_clear_valid_reg;
  reg     [      QUAR_ENTRIES-1:0] quar_clear_entries_reg;
  reg                              quar_clear_whole_reg;

  // Access decode
  wire                             setup;
  wire                             access;
  wire                             write;
  wire    [            WORD_W-1:0] word;
  wire    [            DATA_W-1:0] byte_mask;
  wire    [            DATA_W-1:0] write_ones;
  reg                              hit_control;
  reg     [            DATA_W-1:0] control_data;
  wire                             hit_quar;
  wire    [           SLICE_W-1:0] quar_slice;
  wire    [      QUAR_INDEX_W-1:0] quar_index;
  wire                             quar_entry_hit;
  wire                             quar_valid_hit;
  wire                             quar_clear_hit;
  reg     [            DATA_W-1:0] quar_data;
  reg     [      QUAR_ENTRY_W-1:0] quar_entry;
  wire                             hit_surf;
  wire    [            DATA_W-1:0] surf_data;
  wire                             count_window;
  wire                             count_hit;
  wire                             hit_count;
  wire    [            DATA_W-1:0] count_data;
  wire    [           SOURCES-1:0] held_evt_valid;
  wire    [SOURCES*`THB_EVT_W-1:0] held_evt_data;
  wire                             mapped;
  wire    [            DATA_W-1:0] read_data;

  // Register writes
  wire                             write_hit;
  wire    [            DATA_W-1:0] cmd_image;
  wire    [            DATA_W-1:0] control_merged;
  wire                             complete;

  // Error log
  wire    [            DATA_W-1:0] ce_count;
  wire    [            DATA_W-1:0] ue_count;
  wire    [            ADDR_W-1:0] first_addr;
  wire    [            DATA_W-1:0] first_info;
  wire    [                   5:0] queue_count;
  wire    [                  15:0] queue_dropped;
  wire    [            ADDR_W-1:0] head_addr;
  wire    [            DATA_W-1:0] head_info;
  wire                             corrected_seen;
  wire                             uncorrected_seen;
  wire                             overflow_seen;
  wire                             fatal_seen;
  wire    [             IRQ_W-1:0] irq_set;

  integer                          entry;

  // ===========================================================================
  // APB timing
  // ===========================================================================

  // Read data and the error flag are registered in the setup phase, so they
  // leave the unit straight from flops in the access phase.
  assign setup  = s_apb_psel && !(s_apb_penable && ready_reg);
  assign access = s_apb_psel && s_apb_penable && ready_reg;
  assign write  = access && s_apb_pwrite;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg   <= 1'b0;
      prdata_reg  <= {DATA_W{1'b0}};
      pslverr_reg <= 1'b0;
    end else begin
      ready_reg   <= 1'b1;
      pslverr_reg <= setup && !mapped;
      if (setup && !s_apb_pwrite) begin
        prdata_reg <= read_data;
      end
    end
  end

  assign s_apb_pready = ready_reg;
  assign s_apb_prdata = prdata_reg;
  assign s_apb_pslverr = pslverr_reg;

  // ===========================================================================
  // Address decode and read data
  // ===========================================================================

  assign word = s_apb_paddr[APB_ADDR_W-1:2];
  assign byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  assign write_ones = s_apb_pwdata & byte_mask;

  always @(*) begin
    hit_control  = 1'b1;
    control_data = {DATA_W{1'b0}};
    case (word)
      ADDR_ID[APB_ADDR_W-1:2]: control_data = ID_VALUE;
      ADDR_VERSION[APB_ADDR_W-1:2]: control_data = VERSION_VALUE;
      ADDR_STATUS[APB_ADDR_W-1:2]: begin
        control_data[0] = init_done;
        control_data[1] = busy_reg;
        control_data[4+:SLICES] = s_quar_whole;
      end
      ADDR_WCB_IDLE[APB_ADDR_W-1:2]: control_data[0+:IDLE_W] = wcb_idle_reg;
      ADDR_MEM_RETRY[APB_ADDR_W-1:2]: control_data[0+:RETRY_W] = retry_reg;
      ADDR_MEM_TIMEOUT[APB_ADDR_W-1:2]: control_data[0+:TIMEOUT_W] = timeout_reg;
      ADDR_SCRUB_CTRL[APB_ADDR_W-1:2]: begin
        control_data[0] = scrub_enable_reg;
        control_data[8+:SCRUB_W] = scrub_interval_reg;
      end
      ADDR_MAINT_CMD[APB_ADDR_W-1:2]: control_data = cmd_image;
      ADDR_MAINT_START_LO[APB_ADDR_W-1:2]: control_data[LINE_LSB+:RANGE_LO_W] = start_lo_reg;
      ADDR_MAINT_START_HI[APB_ADDR_W-1:2]: control_data[0+:RANGE_HI_W] = start_hi_reg;
      ADDR_MAINT_END_LO[APB_ADDR_W-1:2]: control_data[LINE_LSB+:RANGE_LO_W] = end_lo_reg;
      ADDR_MAINT_END_HI[APB_ADDR_W-1:2]: control_data[0+:RANGE_HI_W] = end_hi_reg;
      ADDR_MAINT_STATUS[APB_ADDR_W-1:2]: begin
        control_data[STATUS_BUSY] = busy_reg;
        control_data[STATUS_DONE] = status_done_reg;
        control_data[STATUS_ERR]  = status_err_reg;
      end
      ADDR_IRQ_STATUS[APB_ADDR_W-1:2]: control_data[0+:IRQ_W] = irq_status_reg;
      ADDR_IRQ_ENABLE[APB_ADDR_W-1:2]: control_data[0+:IRQ_W] = irq_enable_reg;
      ADDR_FIRST_ADDR_LO[APB_ADDR_W-1:2]: control_data = first_addr[DATA_W-1:0];
      ADDR_FIRST_ADDR_HI[APB_ADDR_W-1:2]: control_data[0+:RANGE_HI_W] = first_addr[ADDR_W-1:32];
      ADDR_FIRST_INFO[APB_ADDR_W-1:2]: control_data = first_info;
      ADDR_CE_COUNT[APB_ADDR_W-1:2]: control_data = ce_count;
      ADDR_UE_COUNT[APB_ADDR_W-1:2]: control_data = ue_count;
      ADDR_ERRQ_STATUS[APB_ADDR_W-1:2]: begin
        control_data[0+:6]   = queue_count;
        control_data[16+:16] = queue_dropped;
      end
      ADDR_ERRQ_ADDR_LO[APB_ADDR_W-1:2]: control_data = head_addr[DATA_W-1:0];
      ADDR_ERRQ_ADDR_HI[APB_ADDR_W-1:2]: control_data[0+:RANGE_HI_W] = head_addr[ADDR_W-1:32];
      ADDR_ERRQ_INFO[APB_ADDR_W-1:2]: control_data = head_info;
      ADDR_ERRQ_POP[APB_ADDR_W-1:2]: control_data = {DATA_W{1'b0}};
      default: hit_control = 1'b0;
    endcase
  end

  // Quarantine window
  assign hit_quar = (s_apb_paddr[APB_ADDR_W-1:QUAR_WINDOW_LSB] == QUAR_WINDOW) &&
      (quar_valid_hit || quar_clear_hit || quar_entry_hit);
  assign quar_slice = s_apb_paddr[9:8];
  assign quar_index = s_apb_paddr[6:3];
  assign quar_entry_hit = s_apb_paddr[QUAR_ENTRY_BIT];
  assign quar_valid_hit = (s_apb_paddr[7:2] == QUAR_VALID_OFFSET[7:2]);
  assign quar_clear_hit = (s_apb_paddr[7:2] == QUAR_CLEAR_OFFSET[7:2]);

  always @(*) begin
    quar_entry = {QUAR_ENTRY_W{1'b0}};
    for (entry = 0; entry < SLICES * QUAR_ENTRIES; entry = entry + 1) begin
      if (entry[SLICE_W+QUAR_INDEX_W-1:0] == {quar_slice, quar_index}) begin
        quar_entry = s_quar_entry[entry*QUAR_ENTRY_W+:QUAR_ENTRY_W];
      end
    end
  end

  always @(*) begin
    quar_data = {DATA_W{1'b0}};
    if (quar_valid_hit) begin
      quar_data[0+:QUAR_ENTRIES] = s_quar_valid[quar_slice*QUAR_ENTRIES+:QUAR_ENTRIES];
      quar_data[CLEAR_WHOLE] = s_quar_whole[quar_slice];
    end else if (quar_entry_hit && !s_apb_paddr[2]) begin
      quar_data[LINE_LSB+:RANGE_LO_W] = quar_entry[QUAR_ADDR_LSB+:RANGE_LO_W];
      quar_data[QUAR_BLOCK] = quar_entry[QUAR_BLOCK];
      quar_data[QUAR_SET] = quar_entry[QUAR_SET];
    end else if (quar_entry_hit) begin
      quar_data[0+:RANGE_HI_W] = quar_entry[QUAR_ADDR_LSB+RANGE_LO_W+:RANGE_HI_W];
    end
  end

  // Surface window
  assign hit_surf = (s_apb_paddr[APB_ADDR_W-1:SURF_WINDOW_LSB] == SURF_WINDOW) &&
      (s_apb_paddr[4:2] != SURF_UNMAPPED);

  // Counter window
  assign count_window = (s_apb_paddr[APB_ADDR_W-1:COUNT_WINDOW_LSB] == COUNT_WINDOW);
  assign hit_count = count_window && count_hit;

  assign mapped = hit_control || hit_quar || hit_surf || hit_count;
  assign read_data = hit_surf ? surf_data : (hit_quar ? quar_data : (hit_count ? count_data : control_data));

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  // The read image of the addressed register, with the strobed bytes replaced
  assign control_merged = (control_data & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign write_hit = write && hit_control;

  always @(posedge clk) begin
    if (!rst_n) begin
      wcb_idle_reg       <= WCB_IDLE_RESET;
      retry_reg          <= RETRY_RESET;
      timeout_reg        <= TIMEOUT_RESET;
      scrub_enable_reg   <= 1'b0;
      scrub_interval_reg <= {SCRUB_W{1'b0}};
      irq_enable_reg     <= {IRQ_W{1'b0}};
    end else if (write_hit) begin
      case (word)
        ADDR_WCB_IDLE[APB_ADDR_W-1:2]: begin
          wcb_idle_reg <= control_merged[0+:IDLE_W];
        end
        ADDR_MEM_RETRY[APB_ADDR_W-1:2]: begin
          retry_reg <= control_merged[0+:RETRY_W];
        end
        ADDR_MEM_TIMEOUT[APB_ADDR_W-1:2]: begin
          timeout_reg <= control_merged[0+:TIMEOUT_W];
        end
        ADDR_SCRUB_CTRL[APB_ADDR_W-1:2]: begin
          scrub_enable_reg   <= control_merged[0];
          scrub_interval_reg <= control_merged[8+:SCRUB_W];
        end
        ADDR_IRQ_ENABLE[APB_ADDR_W-1:2]: begin
          irq_enable_reg <= control_merged[0+:IRQ_W];
        end
        default: begin
        end
      endcase
    end
  end

  assign cfg_wcb_idle = wcb_idle_reg;
  assign cfg_retry = retry_reg;
  assign cfg_timeout = timeout_reg;
  assign cfg_scrub_enable = scrub_enable_reg;
  assign cfg_scrub_interval = scrub_interval_reg;

  // ===========================================================================
  // Maintenance
  // ===========================================================================

  thb_ras_maint u_maint (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_hit      (write_hit),
      .word           (word),
      .write_ones     (write_ones),
      .control_merged (control_merged),
      .cmd_image      (cmd_image),
      .start_lo_reg   (start_lo_reg),
      .start_hi_reg   (start_hi_reg),
      .end_lo_reg     (end_lo_reg),
      .end_hi_reg     (end_hi_reg),
      .busy_reg       (busy_reg),
      .status_done_reg(status_done_reg),
      .status_err_reg (status_err_reg),
      .complete       (complete),
      .m_maint_valid  (m_maint_valid),
      .s_maint_ready  (s_maint_ready),
      .m_maint_op     (m_maint_op),
      .m_maint_start  (m_maint_start),
      .m_maint_end    (m_maint_end),
      .m_maint_surface(m_maint_surface),
      .s_maint_done   (s_maint_done),
      .s_maint_err    (s_maint_err)
  );

  // ===========================================================================
  // Quarantine clear
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      quar_clear_valid_reg <= {SLICES{1'b0}};
    end else begin
      quar_clear_valid_reg <= {SLICES{1'b0}};
      if (write && hit_quar && quar_clear_hit) begin
        quar_clear_valid_reg[quar_slice] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (write && hit_quar && quar_clear_hit) begin
      quar_clear_entries_reg <= write_ones[0+:QUAR_ENTRIES];
      quar_clear_whole_reg   <= write_ones[CLEAR_WHOLE];
    end
  end

  assign m_quar_clear_valid = quar_clear_valid_reg;
  assign m_quar_clear_entries = quar_clear_entries_reg;
  assign m_quar_clear_whole = quar_clear_whole_reg;

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  assign irq_set[IRQ_CORRECTED] = corrected_seen;
  assign irq_set[IRQ_UNCORRECTED] = uncorrected_seen;
  assign irq_set[IRQ_OVERFLOW] = overflow_seen;
  assign irq_set[IRQ_MAINT_DONE] = complete;
  assign irq_set[IRQ_QUARANTINE] = (s_quar_whole & ~whole_prev_reg) != {SLICES{1'b0}};
  assign irq_set[IRQ_FATAL] = fatal_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      whole_prev_reg <= {SLICES{1'b0}};
    end else begin
      whole_prev_reg <= s_quar_whole;
      if (write_hit && (word == ADDR_IRQ_STATUS[APB_ADDR_W-1:2])) begin
        irq_status_reg <= (irq_status_reg & ~write_ones[0+:IRQ_W]) | irq_set;
      end else begin
        irq_status_reg <= irq_status_reg | irq_set;
      end
    end
  end

  assign irq = (irq_status_reg & irq_enable_reg) != {IRQ_W{1'b0}};

  // ===========================================================================
  // Units
  // ===========================================================================

  thb_ras_surf u_surf (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid       (write && hit_surf),
      .wr_index       (s_apb_paddr[8:5]),
      .wr_select      (s_apb_paddr[4:2]),
      .wr_data        (s_apb_pwdata),
      .wr_strb        (s_apb_pstrb),
      .rd_index       (s_apb_paddr[8:5]),
      .rd_select      (s_apb_paddr[4:2]),
      .rd_data        (surf_data),
      .m_surf_wr_valid(m_surf_wr_valid),
      .m_surf_wr_index(m_surf_wr_index),
      .m_surf_wr_data (m_surf_wr_data)
  );

  thb_ras_err #(
      .SOURCES(SOURCES),
      .DEPTH  (ERRQ_DEPTH)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .s_evt_valid(s_evt_valid),
      .s_evt_data(s_evt_data),
      .ce_clear(write_hit && (word == ADDR_CE_COUNT[APB_ADDR_W-1:2]) && (s_apb_pstrb != 4'b0000)),
      .ue_clear(write_hit && (word == ADDR_UE_COUNT[APB_ADDR_W-1:2]) && (s_apb_pstrb != 4'b0000)),
      .first_clear(write_hit && (word == ADDR_FIRST_INFO[APB_ADDR_W-1:2]) && write_ones[31]),
      .queue_pop(write_hit && (word == ADDR_ERRQ_POP[APB_ADDR_W-1:2]) && (s_apb_pstrb != 4'b0000)),
      .ce_count(ce_count),
      .ue_count(ue_count),
      .first_addr(first_addr),
      .first_info(first_info),
      .queue_count(queue_count),
      .queue_dropped(queue_dropped),
      .head_addr(head_addr),
      .head_info(head_info),
      .corrected_seen(corrected_seen),
      .uncorrected_seen(uncorrected_seen),
      .overflow_seen(overflow_seen),
      .fatal_seen(fatal_seen),
      .m_evt_valid(held_evt_valid),
      .m_evt_data(held_evt_data)
  );

  thb_ras_count #(
      .SOURCES(SOURCES)
  ) u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_evt_valid(held_evt_valid),
      .s_evt_data (held_evt_data),
      .rd_index   (s_apb_paddr[5:2]),
      .rd_hit     (count_hit),
      .rd_data    (count_data),
      .clear_valid(write && hit_count && (s_apb_pstrb != 4'b0000)),
      .clear_index(s_apb_paddr[5:2])
  );

endmodule
