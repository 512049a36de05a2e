// =============================================================================
// thb_mif_rd_ar.v
// Read ID pools, ID table and AR issue
// =============================================================================

`include "thb_defs.vh"

module thb_mif_rd_ar #(
    parameter ID_SPACE_W      = `THB_AXI_ID_W,
    parameter DATA_IDS        = 208,
    parameter META_IDS        = 32,
    parameter SLOT_W          = 8,
    parameter SADDR_W         = 35,
    parameter DATA_ID_COUNT_W = 8,
    parameter META_ID_COUNT_W = 6
) (
    input wire clk,
    input wire rst_n,
    // Issue queue heads
    input wire data_head_valid,
    input wire meta_head_valid,
    input wire [SLOT_W-1:0] data_head_slot,
    input wire [SLOT_W-1:0] meta_head_slot,
    input wire [2:0] data_head_state,
    input wire [2:0] meta_head_state,
    input wire [SADDR_W-1:0] head_addr,
    input wire [3:0] head_sectors,
    input wire scan_act,
    input wire scan_hold,
    input wire [`THB_AXI_ID_W-1:0] scan_id,
    output wire pop_meta,
    output wire pop_data,
    output wire issue_fire,
    output wire cancel_pop,
    output wire [SLOT_W-1:0] head_slot,
    output wire [`THB_AXI_ID_W-1:0] issue_id,
    output wire [DATA_ID_COUNT_W-1:0] data_id_count,
    output wire [META_ID_COUNT_W-1:0] meta_id_count,
    // R stage lookup and ID release
    input wire r_step,
    input wire r_last_reg,
    input wire [`THB_AXI_ID_W-1:0] r_id_reg,
    output wire [1:0] r_id_state,
    output wire [SLOT_W-1:0] r_slot,
    // AR channel
    output reg ar_valid_reg,
    output wire [`THB_AXI_ID_W-1:0] m_axi_arid,
    output wire [`THB_ADDR_W-1:0] m_axi_araddr,
    output wire [`THB_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire [3:0] m_axi_arqos,
    output wire m_axi_arvalid,
    input wire m_axi_arready
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam ADDR_W = `THB_ADDR_W;
  localparam ID_W = `THB_AXI_ID_W;
  localparam IDS = 1 << ID_SPACE_W;
  localparam integer DATA_IDS_VALUE = DATA_IDS;
  localparam [ID_W-1:0] FIRST_META_ID = DATA_IDS_VALUE[ID_W-1:0];

  // Slot states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] SLOT_QUEUED = 3'd1;
  localparam [STATE_W-1:0] SLOT_CANCELLED = 3'd3;

  // ID states
  localparam ID_STATE_W = 2;
  localparam [ID_STATE_W-1:0] ID_FREE = 2'd0;
  localparam [ID_STATE_W-1:0] ID_BUSY = 2'd1;
  localparam [ID_STATE_W-1:0] ID_HELD = 2'd2;

  // AR attributes
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_SECTOR = 3'd5;
  localparam [2:0] SIZE_BEAT = 3'd6;
  localparam [3:0] CACHE_NORMAL = 4'b0011;
  localparam [2:0] PROT_DATA = 3'b000;
  localparam [3:0] QOS_NONE = 4'd0;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // ID pools
  wire [          ID_W-1:0] data_id_alloc;
  wire [          ID_W-1:0] meta_id_alloc;
  wire                      data_id_avail;
  wire                      meta_id_avail;
  wire                      id_release;
  wire                      id_release_meta;
  wire                      id_release_data;

  // ID context
  reg  [    ID_STATE_W-1:0] id_state_reg    [0:IDS-1];
  reg  [        SLOT_W-1:0] id_slot_reg     [0:IDS-1];

  // AR register
  reg  [          ID_W-1:0] ar_id_reg;
  reg  [        ADDR_W-1:0] ar_addr_reg;
  reg  [`THB_AXI_LEN_W-1:0] ar_len_reg;
  reg  [               2:0] ar_size_reg;

  // Issue selection
  wire                      ar_can_load;
  wire                      data_cancel;
  wire                      meta_cancel;
  wire                      data_go;
  wire                      meta_go;
  wire                      head_narrow;
  wire [        ADDR_W-1:0] head_araddr;
  wire [`THB_AXI_LEN_W-1:0] head_arlen;

  genvar index;

  // ===========================================================================
  // ID pools
  // ===========================================================================

  assign id_release = r_step && r_last_reg && (r_id_state != ID_FREE);
  assign id_release_meta = id_release && (r_id_reg >= FIRST_META_ID);
  assign id_release_data = id_release && (r_id_reg < FIRST_META_ID);

  thb_mif_free_list #(
      .COUNT  (DATA_IDS),
      .BASE   (0),
      .INDEX_W(ID_W),
      .COUNT_W(DATA_ID_COUNT_W)
  ) u_data_ids (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (issue_fire && !pop_meta),
      .alloc_index  (data_id_alloc),
      .available    (data_id_avail),
      .release_valid(id_release_data),
      .release_index(r_id_reg),
      .free_count   (data_id_count)
  );

  thb_mif_free_list #(
      .COUNT  (META_IDS),
      .BASE   (DATA_IDS),
      .INDEX_W(ID_W),
      .COUNT_W(META_ID_COUNT_W)
  ) u_meta_ids (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (issue_fire && pop_meta),
      .alloc_index  (meta_id_alloc),
      .available    (meta_id_avail),
      .release_valid(id_release_meta),
      .release_index(r_id_reg),
      .free_count   (meta_id_count)
  );

  // ===========================================================================
  // AR issue
  // ===========================================================================

  assign ar_can_load = !ar_valid_reg || m_axi_arready;

  // A timed-out head leaves the queue without the AR channel, so a stalled
  // channel cannot pin cancelled slots.
  assign meta_cancel = meta_head_valid && (meta_head_state == SLOT_CANCELLED);
  assign data_cancel = data_head_valid && (data_head_state == SLOT_CANCELLED);
  assign meta_go = meta_head_valid && (meta_head_state == SLOT_QUEUED) && meta_id_avail && ar_can_load;
  assign data_go = data_head_valid && (data_head_state == SLOT_QUEUED) && data_id_avail && ar_can_load;

  assign pop_meta = !scan_act && (meta_cancel || meta_go);
  assign pop_data = !scan_act && !pop_meta && (data_cancel || data_go);
  assign issue_fire = (pop_meta && meta_go) || (pop_data && data_go);
  assign cancel_pop = (pop_meta && meta_cancel) || (pop_data && data_cancel);
  assign head_slot = pop_meta ? meta_head_slot : data_head_slot;
  assign issue_id = pop_meta ? meta_id_alloc : data_id_alloc;

  // Burst shape: whole 64-byte beats when the range is chunk aligned,
  // otherwise one 32-byte narrow beat per sector so nothing past the last
  // requested sector is read.
  assign head_narrow = head_addr[0] || head_sectors[0];
  assign head_araddr = head_narrow ? {head_addr, 5'b0} : {head_addr[SADDR_W-1:1], 6'b0};
  assign head_arlen = head_narrow ? {4'b0, head_sectors - 1'b1} : {5'b0, head_sectors[3:1] - 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (issue_fire) begin
      ar_valid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue_fire) begin
      ar_id_reg   <= issue_id;
      ar_addr_reg <= head_araddr;
      ar_len_reg  <= head_arlen;
      ar_size_reg <= head_narrow ? SIZE_SECTOR : SIZE_BEAT;
    end
  end

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = ar_addr_reg;
  assign m_axi_arlen = ar_len_reg;
  assign m_axi_arsize = ar_size_reg;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = CACHE_NORMAL;
  assign m_axi_arprot = PROT_DATA;
  assign m_axi_arqos = QOS_NONE;

  // ===========================================================================
  // ID context
  // ===========================================================================

  generate
    for (index = 0; index < IDS; index = index + 1) begin : gen_id
      always @(posedge clk) begin
        if (!rst_n) begin
          id_state_reg[index] <= ID_FREE;
        end else if (issue_fire && (issue_id == index)) begin
          id_state_reg[index] <= ID_BUSY;
        end else if (id_release && (r_id_reg == index)) begin
          id_state_reg[index] <= ID_FREE;
        end else if (scan_hold && (scan_id == index)) begin
          id_state_reg[index] <= ID_HELD;
        end
      end

      always @(posedge clk) begin
        if (issue_fire && (issue_id == index)) begin
          id_slot_reg[index] <= head_slot;
        end
      end
    end
  endgenerate

  assign r_id_state = id_state_reg[r_id_reg[ID_SPACE_W-1:0]];
  assign r_slot = id_slot_reg[r_id_reg[ID_SPACE_W-1:0]];

endmodule
