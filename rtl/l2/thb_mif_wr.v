// =============================================================================
// thb_mif_wr.v
// Memory interface write IDs, AW issue and B responses
// =============================================================================

`include "thb_defs.vh"

module thb_mif_wr #(
    parameter WBB_ENTRIES = `THB_L2_WBB_ENTRIES,
    parameter WBB_W = `THB_L2_WBB_W,
    parameter ID_SPACE_W = `THB_AXI_ID_W,
    parameter DATA_IDS = 208,
    parameter META_IDS = 32
) (
    input  wire                       clk,
    input  wire                       rst_n,
    output wire                       m_aw_can_load,
    output wire                       m_id_avail_data,
    output wire                       m_id_avail_meta,
    input  wire                       s_issue_valid,
    input  wire [          WBB_W-1:0] s_issue_entry,
    input  wire [    `THB_ADDR_W-1:0] s_issue_addr,
    input  wire                       s_issue_two,
    input  wire                       s_issue_meta,
    output wire [  `THB_AXI_ID_W-1:0] m_axi_awid,
    output wire [    `THB_ADDR_W-1:0] m_axi_awaddr,
    output wire [ `THB_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awlock,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire [                3:0] m_axi_awqos,
    output wire [`THB_AXI_ATOP_W-1:0] m_axi_awatop,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    input  wire [  `THB_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire                       m_resp_valid,
    input  wire                       m_resp_ready,
    output wire [          WBB_W-1:0] m_resp_entry,
    output wire [                1:0] m_resp_code,
    input  wire                       s_abandon_valid,
    input  wire [          WBB_W-1:0] s_abandon_entry,
    output wire                       busy
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam ADDR_W = `THB_ADDR_W;
  localparam ID_W = `THB_AXI_ID_W;
  localparam IDS = 1 << ID_SPACE_W;
  localparam ENTRIES = WBB_ENTRIES;
  localparam ENTRY_W = WBB_W;
  localparam DATA_ID_COUNT_W = $clog2(DATA_IDS + 1);
  localparam META_ID_COUNT_W = $clog2(META_IDS + 1);

  localparam integer DATA_IDS_VALUE = DATA_IDS;
  localparam [ID_W-1:0] FIRST_META_ID = DATA_IDS_VALUE[ID_W-1:0];
  localparam [DATA_ID_COUNT_W-1:0] DATA_IDS_FULL = DATA_IDS_VALUE[DATA_ID_COUNT_W-1:0];
  localparam integer META_IDS_VALUE = META_IDS;
  localparam [META_ID_COUNT_W-1:0] META_IDS_FULL = META_IDS_VALUE[META_ID_COUNT_W-1:0];

  localparam ID_STATE_W = 2;
  localparam [ID_STATE_W-1:0] ID_FREE = 2'd0;
  localparam [ID_STATE_W-1:0] ID_BUSY = 2'd1;
  localparam [ID_STATE_W-1:0] ID_HELD = 2'd2;

  // AW attributes
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_BEAT = 3'd6;
  localparam [3:0] CACHE_NORMAL = 4'b0011;
  localparam [2:0] PROT_DATA = 3'b000;
  localparam [3:0] QOS_NONE = 4'd0;

  // Atomics will take their own ID range above the metadata IDs and drive
  // AWATOP from the issue request. Plain writes never set it.
  localparam [`THB_AXI_ATOP_W-1:0] ATOP_NONE = {`THB_AXI_ATOP_W{1'b0}};

  // ===========================================================================
  // Declarations
  // ===========================================================================

  reg  [     ID_STATE_W-1:0] id_state_reg  [    0:IDS-1];
  reg  [        ENTRY_W-1:0] id_entry_reg  [    0:IDS-1];
  reg  [           ID_W-1:0] entry_id_reg  [0:ENTRIES-1];

  wire [           ID_W-1:0] data_id_alloc;
  wire [           ID_W-1:0] meta_id_alloc;
  wire [DATA_ID_COUNT_W-1:0] data_id_count;
  wire [META_ID_COUNT_W-1:0] meta_id_count;
  wire [           ID_W-1:0] issue_id;
  wire                       id_release;
  wire [           ID_W-1:0] abandon_id;

  reg                        aw_valid_reg;
  reg  [           ID_W-1:0] aw_id_reg;
  reg  [         ADDR_W-1:0] aw_addr_reg;
  reg                        aw_two_reg;

  reg                        b_valid_reg;
  reg  [           ID_W-1:0] b_id_reg;
  reg  [                1:0] b_resp_reg;
  wire [     ID_STATE_W-1:0] b_state;
  wire                       b_advance;
  wire                       b_step;

  genvar index;

  // ===========================================================================
  // ID pools
  // ===========================================================================

  assign issue_id   = s_issue_meta ? meta_id_alloc : data_id_alloc;
  assign id_release = b_step && (b_state != ID_FREE);

  thb_mif_free_list #(
      .COUNT  (DATA_IDS),
      .BASE   (0),
      .INDEX_W(ID_W),
      .COUNT_W(DATA_ID_COUNT_W)
  ) u_data_ids (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (s_issue_valid && !s_issue_meta),
      .alloc_index  (data_id_alloc),
      .available    (m_id_avail_data),
      .release_valid(id_release && (b_id_reg < FIRST_META_ID)),
      .release_index(b_id_reg),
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
      .alloc        (s_issue_valid && s_issue_meta),
      .alloc_index  (meta_id_alloc),
      .available    (m_id_avail_meta),
      .release_valid(id_release && (b_id_reg >= FIRST_META_ID)),
      .release_index(b_id_reg),
      .free_count   (meta_id_count)
  );

  // ===========================================================================
  // ID context
  // ===========================================================================

  assign abandon_id = entry_id_reg[s_abandon_entry];

  // A response that arrives in the cycle its entry times out frees the ID,
  // because no later response can come for it.
  generate
    for (index = 0; index < IDS; index = index + 1) begin : gen_id
      always @(posedge clk) begin
        if (!rst_n) begin
          id_state_reg[index] <= ID_FREE;
        end else if (s_issue_valid && (issue_id == index)) begin
          id_state_reg[index] <= ID_BUSY;
        end else if (id_release && (b_id_reg == index)) begin
          id_state_reg[index] <= ID_FREE;
        end else if (s_abandon_valid && (abandon_id == index)) begin
          id_state_reg[index] <= ID_HELD;
        end
      end

      always @(posedge clk) begin
        if (s_issue_valid && (issue_id == index)) begin
          id_entry_reg[index] <= s_issue_entry;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (s_issue_valid) begin
      entry_id_reg[s_issue_entry] <= issue_id;
    end
  end

  // ===========================================================================
  // AW register
  // ===========================================================================

  assign m_aw_can_load = !aw_valid_reg || m_axi_awready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else if (s_issue_valid) begin
      aw_valid_reg <= 1'b1;
    end else if (m_axi_awready) begin
      aw_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_issue_valid) begin
      aw_id_reg   <= issue_id;
      aw_addr_reg <= s_issue_addr;
      aw_two_reg  <= s_issue_two;
    end
  end

  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awid = aw_id_reg;
  assign m_axi_awaddr = aw_addr_reg;
  assign m_axi_awlen = {{(`THB_AXI_LEN_W - 1) {1'b0}}, aw_two_reg};
  assign m_axi_awsize = SIZE_BEAT;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = CACHE_NORMAL;
  assign m_axi_awprot = PROT_DATA;
  assign m_axi_awqos = QOS_NONE;
  assign m_axi_awatop = ATOP_NONE;

  // ===========================================================================
  // B stage
  // ===========================================================================

  assign b_state = id_state_reg[b_id_reg[ID_SPACE_W-1:0]];
  assign b_advance = (b_state != ID_BUSY) || m_resp_ready;
  assign b_step = b_valid_reg && b_advance;
  assign m_axi_bready = !b_valid_reg || b_advance;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (m_axi_bready) begin
      b_valid_reg <= m_axi_bvalid;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bready && m_axi_bvalid) begin
      b_id_reg   <= m_axi_bid;
      b_resp_reg <= m_axi_bresp;
    end
  end

  // Responses of held IDs are dropped
  assign m_resp_valid = b_valid_reg && (b_state == ID_BUSY);
  assign m_resp_entry = id_entry_reg[b_id_reg[ID_SPACE_W-1:0]];
  assign m_resp_code = b_resp_reg;

  // ===========================================================================
  // Status
  // ===========================================================================

  assign busy = aw_valid_reg || b_valid_reg || (data_id_count != DATA_IDS_FULL) ||
      (meta_id_count != META_IDS_FULL);

endmodule
