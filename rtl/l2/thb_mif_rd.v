// =============================================================================
// thb_mif_rd.v
// Memory interface read queues, AR issue and fill return
// =============================================================================

`include "thb_defs.vh"

module thb_mif_rd #(
    parameter ID_SPACE_W = `THB_AXI_ID_W,
    parameter RD_TAG_W   = 8,
    parameter DATA_SLOTS = 128,
    parameter META_SLOTS = 16,
    parameter DATA_IDS   = 208,
    parameter META_IDS   = 32
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [  `THB_CFG_RETRY_W-1:0] cfg_retry,
    input  wire [`THB_CFG_TIMEOUT_W-1:0] cfg_timeout,
    input  wire [`THB_CFG_TIMEOUT_W-1:0] age_now,
    input  wire                          s_rd_valid,
    output wire                          s_rd_ready,
    input  wire [       `THB_ADDR_W-1:0] s_rd_addr,
    input  wire [                   3:0] s_rd_sectors,
    input  wire [          RD_TAG_W-1:0] s_rd_tag,
    input  wire                          s_rd_meta,
    output wire                          m_fill_valid,
    input  wire                          m_fill_ready,
    output wire [       `THB_BEAT_W-1:0] m_fill_data,
    output wire [                   1:0] m_fill_chunk,
    output wire [                   1:0] m_fill_sector_valid,
    output wire [     `THB_POISON_W-1:0] m_fill_poison,
    output wire [          RD_TAG_W-1:0] m_fill_tag,
    output wire                          m_fill_meta,
    output wire                          m_fill_last,
    output wire                          m_fill_err,
    output wire [     `THB_AXI_ID_W-1:0] m_axi_arid,
    output wire [       `THB_ADDR_W-1:0] m_axi_araddr,
    output wire [    `THB_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                   2:0] m_axi_arsize,
    output wire [                   1:0] m_axi_arburst,
    output wire                          m_axi_arlock,
    output wire [                   3:0] m_axi_arcache,
    output wire [                   2:0] m_axi_arprot,
    output wire [                   3:0] m_axi_arqos,
    output wire                          m_axi_arvalid,
    input  wire                          m_axi_arready,
    input  wire [     `THB_AXI_ID_W-1:0] m_axi_rid,
    input  wire [       `THB_BEAT_W-1:0] m_axi_rdata,
    input  wire [                   1:0] m_axi_rresp,
    input  wire                          m_axi_rlast,
    input  wire [     `THB_POISON_W-1:0] m_axi_rpoison,
    input  wire                          m_axi_rvalid,
    output wire                          m_axi_rready,
    output wire                          evt_valid,
    output wire [        `THB_EVT_W-1:0] evt_data,
    input  wire                          evt_ready,
    output wire                          busy
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam ADDR_W = `THB_ADDR_W;
  localparam SECTOR_LSB = 5;
  localparam SADDR_W = ADDR_W - SECTOR_LSB;
  localparam SECTORS_W = 4;
  localparam BEAT_W = 3;
  localparam BEATS = 8;
  localparam ID_W = `THB_AXI_ID_W;
  localparam SLOTS = DATA_SLOTS + META_SLOTS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam DATA_SLOT_COUNT_W = $clog2(DATA_SLOTS + 1);
  localparam META_SLOT_COUNT_W = $clog2(META_SLOTS + 1);
  localparam DATA_ID_COUNT_W = $clog2(DATA_IDS + 1);
  localparam META_ID_COUNT_W = $clog2(META_IDS + 1);
  localparam AGE_W = `THB_CFG_TIMEOUT_W;
  localparam RETRY_W = `THB_CFG_RETRY_W;
  localparam REQ_W = SADDR_W + SECTORS_W + RD_TAG_W;
  localparam FILL_W = `THB_BEAT_W + 2 + 2 + `THB_POISON_W + RD_TAG_W + 3;

  localparam integer DATA_SLOTS_VALUE = DATA_SLOTS;
  localparam [SLOT_W-1:0] FIRST_META_SLOT = DATA_SLOTS_VALUE[SLOT_W-1:0];
  localparam integer DATA_IDS_VALUE = DATA_IDS;
  localparam [DATA_SLOT_COUNT_W-1:0] DATA_SLOTS_FULL = DATA_SLOTS_VALUE[DATA_SLOT_COUNT_W-1:0];
  localparam integer META_SLOTS_VALUE = META_SLOTS;
  localparam [META_SLOT_COUNT_W-1:0] META_SLOTS_FULL = META_SLOTS_VALUE[META_SLOT_COUNT_W-1:0];
  localparam [DATA_ID_COUNT_W-1:0] DATA_IDS_FULL = DATA_IDS_VALUE[DATA_ID_COUNT_W-1:0];
  localparam integer META_IDS_VALUE = META_IDS;
  localparam [META_ID_COUNT_W-1:0] META_IDS_FULL = META_IDS_VALUE[META_ID_COUNT_W-1:0];
  localparam integer LAST_SLOT_VALUE = SLOTS - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_VALUE[SLOT_W-1:0];

  // Slot states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] SLOT_FREE = 3'd0;
  localparam [STATE_W-1:0] SLOT_QUEUED = 3'd1;
  localparam [STATE_W-1:0] SLOT_ISSUED = 3'd2;
  localparam [STATE_W-1:0] SLOT_CANCELLED = 3'd3;
  localparam [STATE_W-1:0] SLOT_DEAD = 3'd4;

  // ID states
  localparam ID_STATE_W = 2;
  localparam [ID_STATE_W-1:0] ID_BUSY = 2'd1;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Input queues
  wire [            REQ_W-1:0] request;
  wire [       SECTOR_LSB-1:0] unused_offset;
  wire                         data_in_s_ready;
  wire                         meta_in_s_ready;
  wire                         data_in_valid;
  wire                         meta_in_valid;
  wire [            REQ_W-1:0] data_in_data;
  wire [            REQ_W-1:0] meta_in_data;

  // Slot pools
  wire                         data_alloc;
  wire                         meta_alloc;
  wire [           SLOT_W-1:0] data_alloc_slot;
  wire [           SLOT_W-1:0] meta_alloc_slot;
  wire                         data_slot_avail;
  wire                         meta_slot_avail;
  wire [DATA_SLOT_COUNT_W-1:0] data_slot_count;
  wire [META_SLOT_COUNT_W-1:0] meta_slot_count;
  wire                         slot_release;
  wire [           SLOT_W-1:0] slot_release_index;
  wire                         slot_release_meta;

  // Issue queues
  wire                         data_issue_push;
  wire                         meta_issue_push;
  wire [           SLOT_W-1:0] data_issue_push_slot;
  wire [           SLOT_W-1:0] meta_issue_push_slot;
  wire                         data_head_valid;
  wire                         meta_head_valid;
  wire [           SLOT_W-1:0] data_head_slot;
  wire [           SLOT_W-1:0] meta_head_slot;

  // Slot context
  reg  [          STATE_W-1:0] slot_state_reg       [0:SLOTS-1];
  reg  [          SADDR_W-1:0] slot_addr_reg        [0:SLOTS-1];
  reg  [        SECTORS_W-1:0] slot_sectors_reg     [0:SLOTS-1];
  reg  [         RD_TAG_W-1:0] slot_tag_reg         [0:SLOTS-1];
  reg  [            AGE_W-1:0] slot_stamp_reg       [0:SLOTS-1];
  reg  [          RETRY_W-1:0] slot_retry_reg       [0:SLOTS-1];
  reg  [             ID_W-1:0] slot_id_reg          [0:SLOTS-1];
  reg  [           BEAT_W-1:0] slot_beat_reg        [0:SLOTS-1];
  reg                          slot_error_reg       [0:SLOTS-1];
  reg  [                  1:0] slot_err_resp_reg    [0:SLOTS-1];
  reg  [            BEATS-1:0] slot_delivered_reg   [0:SLOTS-1];

  // Issue selection
  wire [  DATA_ID_COUNT_W-1:0] data_id_count;
  wire [  META_ID_COUNT_W-1:0] meta_id_count;
  wire                         ar_valid_reg;
  wire [          STATE_W-1:0] data_head_state;
  wire [          STATE_W-1:0] meta_head_state;
  wire                         pop_meta;
  wire                         pop_data;
  wire                         issue_fire;
  wire                         cancel_pop;
  wire [           SLOT_W-1:0] head_slot;
  wire [             ID_W-1:0] issue_id;
  wire [          SADDR_W-1:0] head_addr;
  wire [        SECTORS_W-1:0] head_sectors;

  // R stage
  reg                          r_valid_reg;
  reg  [             ID_W-1:0] r_id_reg;
  reg  [      `THB_BEAT_W-1:0] r_data_reg;
  reg  [                  1:0] r_resp_reg;
  reg                          r_last_reg;
  reg  [    `THB_POISON_W-1:0] r_poison_reg;
  wire                         r_advance;
  wire [       ID_STATE_W-1:0] r_id_state;
  wire [           SLOT_W-1:0] r_slot;
  wire                         r_live;
  wire                         r_slot_meta;
  wire [          SADDR_W-1:0] r_addr;
  wire                         r_odd_count;
  wire [           BEAT_W-1:0] r_beat;
  wire [                  2:0] r_start;
  wire                         r_narrow;
  wire [                  2:0] r_sector;
  wire [                  1:0] r_chunk;
  wire [                  1:0] r_halves;
  wire                         r_beat_err;
  wire                         r_attempt_err;
  wire                         r_fresh;
  wire                         r_retry_left;
  wire                         r_final_ok;
  wire                         r_final_err;
  wire                         r_retry;
  wire                         r_push;
  wire                         r_done;
  wire                         r_step;
  wire [                  1:0] r_err_code;
  wire                         r_event;
  wire                         r_poison_event;
  wire                         r_poison_first;
  reg                          r_poison_sent_reg;

  // Timeout scan
  reg  [           SLOT_W-1:0] scan_ptr_reg;
  wire [          STATE_W-1:0] scan_state;
  wire [            AGE_W-1:0] scan_elapsed;
  wire                         scan_expired;
  wire                         scan_dead;
  wire                         scan_act;
  wire                         scan_timeout;
  wire                         scan_cancel;
  wire                         scan_hold;
  wire                         scan_free;
  wire [             ID_W-1:0] scan_id;

  // Fill queue
  wire                         fill_push;
  wire                         fill_s_ready;
  wire [           FILL_W-1:0] fill_push_data;
  wire [           FILL_W-1:0] fill_head;
  wire [                  1:0] fill_chunk;
  wire [                  1:0] fill_halves;
  wire [         RD_TAG_W-1:0] fill_tag;
  wire                         fill_meta;
  wire                         fill_last;
  wire                         fill_err;

  genvar index;

  // ===========================================================================
  // Input queues
  // ===========================================================================

  // Requests are sector aligned, so the low address bits are dropped
  assign s_rd_ready = s_rd_meta ? meta_in_s_ready : data_in_s_ready;
  assign request = {s_rd_addr[ADDR_W-1:SECTOR_LSB], s_rd_sectors, s_rd_tag};
  /* verilator lint_off UNUSEDSIGNAL */
  assign unused_offset = s_rd_addr[SECTOR_LSB-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // A retry takes the issue queue push port, so a new request waits a cycle
  assign data_alloc = data_in_valid && data_slot_avail && !(r_retry && r_step && !r_slot_meta);
  assign meta_alloc = meta_in_valid && meta_slot_avail && !(r_retry && r_step && r_slot_meta);

  // ===========================================================================
  // Slot pools
  // ===========================================================================

  assign slot_release = (r_step && r_done) || scan_free;
  assign slot_release_index = scan_act ? scan_ptr_reg : r_slot;
  assign slot_release_meta = (slot_release_index >= FIRST_META_SLOT);

  // ===========================================================================
  // Issue queues
  // ===========================================================================

  assign data_issue_push = data_alloc || (r_retry && r_step && !r_slot_meta);
  assign meta_issue_push = meta_alloc || (r_retry && r_step && r_slot_meta);
  assign data_issue_push_slot = data_alloc ? data_alloc_slot : r_slot;
  assign meta_issue_push_slot = meta_alloc ? meta_alloc_slot : r_slot;

  // ===========================================================================
  // Queues and pools
  // ===========================================================================

  thb_mif_rd_queues #(
      .DATA_SLOTS       (DATA_SLOTS),
      .META_SLOTS       (META_SLOTS),
      .SLOT_W           (SLOT_W),
      .REQ_W            (REQ_W),
      .FILL_W           (FILL_W),
      .DATA_SLOT_COUNT_W(DATA_SLOT_COUNT_W),
      .META_SLOT_COUNT_W(META_SLOT_COUNT_W)
  ) u_queues (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_rd_valid          (s_rd_valid),
      .s_rd_meta           (s_rd_meta),
      .request             (request),
      .data_in_s_ready     (data_in_s_ready),
      .meta_in_s_ready     (meta_in_s_ready),
      .data_in_valid       (data_in_valid),
      .meta_in_valid       (meta_in_valid),
      .data_in_data        (data_in_data),
      .meta_in_data        (meta_in_data),
      .data_alloc          (data_alloc),
      .meta_alloc          (meta_alloc),
      .data_alloc_slot     (data_alloc_slot),
      .meta_alloc_slot     (meta_alloc_slot),
      .data_slot_avail     (data_slot_avail),
      .meta_slot_avail     (meta_slot_avail),
      .data_slot_count     (data_slot_count),
      .meta_slot_count     (meta_slot_count),
      .slot_release        (slot_release),
      .slot_release_index  (slot_release_index),
      .slot_release_meta   (slot_release_meta),
      .pop_meta            (pop_meta),
      .pop_data            (pop_data),
      .data_issue_push     (data_issue_push),
      .meta_issue_push     (meta_issue_push),
      .data_issue_push_slot(data_issue_push_slot),
      .meta_issue_push_slot(meta_issue_push_slot),
      .data_head_valid     (data_head_valid),
      .meta_head_valid     (meta_head_valid),
      .data_head_slot      (data_head_slot),
      .meta_head_slot      (meta_head_slot),
      .fill_push           (fill_push),
      .fill_s_ready        (fill_s_ready),
      .fill_push_data      (fill_push_data),
      .m_fill_valid        (m_fill_valid),
      .m_fill_ready        (m_fill_ready),
      .fill_head           (fill_head)
  );

  // ===========================================================================
  // AR issue
  // ===========================================================================

  assign data_head_state = slot_state_reg[data_head_slot];
  assign meta_head_state = slot_state_reg[meta_head_slot];
  assign head_addr = slot_addr_reg[head_slot];
  assign head_sectors = slot_sectors_reg[head_slot];

  thb_mif_rd_ar #(
      .ID_SPACE_W     (ID_SPACE_W),
      .DATA_IDS       (DATA_IDS),
      .META_IDS       (META_IDS),
      .SLOT_W         (SLOT_W),
      .SADDR_W        (SADDR_W),
      .DATA_ID_COUNT_W(DATA_ID_COUNT_W),
      .META_ID_COUNT_W(META_ID_COUNT_W)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .data_head_valid(data_head_valid),
      .meta_head_valid(meta_head_valid),
      .data_head_slot(data_head_slot),
      .meta_head_slot(meta_head_slot),
      .data_head_state(data_head_state),
      .meta_head_state(meta_head_state),
      .head_addr(head_addr),
      .head_sectors(head_sectors),
      .scan_act(scan_act),
      .scan_hold(scan_hold),
      .scan_id(scan_id),
      .pop_meta(pop_meta),
      .pop_data(pop_data),
      .issue_fire(issue_fire),
      .cancel_pop(cancel_pop),
      .head_slot(head_slot),
      .issue_id(issue_id),
      .data_id_count(data_id_count),
      .meta_id_count(meta_id_count),
      .r_step(r_step),
      .r_last_reg(r_last_reg),
      .r_id_reg(r_id_reg),
      .r_id_state(r_id_state),
      .r_slot(r_slot),
      .ar_valid_reg(ar_valid_reg),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready)
  );

  // ===========================================================================
  // R stage
  // ===========================================================================

  assign r_advance = !scan_act && fill_s_ready && evt_ready && !r_poison_first;
  assign r_step = r_valid_reg && r_advance;
  assign m_axi_rready = !r_valid_reg || r_advance;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else if (m_axi_rready) begin
      r_valid_reg <= m_axi_rvalid;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rready && m_axi_rvalid) begin
      r_id_reg     <= m_axi_rid;
      r_data_reg   <= m_axi_rdata;
      r_resp_reg   <= m_axi_rresp;
      r_last_reg   <= m_axi_rlast;
      r_poison_reg <= m_axi_rpoison;
    end
  end

  // Beats of a held ID, or of an ID not in use, are dropped
  assign r_live = (r_id_state == ID_BUSY);
  assign r_slot_meta = (r_slot >= FIRST_META_SLOT);

  // Beat placement
  assign r_addr = slot_addr_reg[r_slot];
  assign r_odd_count = slot_sectors_reg[r_slot][0];
  assign r_beat = slot_beat_reg[r_slot];
  assign r_start = r_addr[2:0];
  assign r_narrow = r_start[0] || r_odd_count;
  assign r_sector = r_start + r_beat;
  assign r_chunk = r_narrow ? r_sector[2:1] : (r_start[2:1] + r_beat[1:0]);
  assign r_halves = r_narrow ? (r_sector[0] ? 2'b10 : 2'b01) : 2'b11;

  // Outcome
  assign r_beat_err = r_resp_reg[1];
  assign r_attempt_err = slot_error_reg[r_slot] || r_beat_err;
  assign r_fresh = !r_beat_err && !slot_delivered_reg[r_slot][r_beat];
  assign r_retry_left = (slot_retry_reg[r_slot] < cfg_retry);
  assign r_final_ok = r_live && r_last_reg && !r_attempt_err;
  assign r_final_err = r_live && r_last_reg && r_attempt_err && !r_retry_left;
  assign r_retry = r_live && r_last_reg && r_attempt_err && r_retry_left;
  assign r_done = r_final_ok || r_final_err;
  assign r_push = r_live && (r_fresh || r_done);
  assign r_err_code = r_beat_err ? r_resp_reg : slot_err_resp_reg[r_slot];
  assign r_event = r_live && r_last_reg && r_attempt_err;
  assign r_poison_event = r_live && r_fresh && (r_poison_reg != {`THB_POISON_W{1'b0}});

  // A poisoned last beat of a failed attempt has two records. The beat is
  // held one cycle and reports the poison first.
  assign r_poison_first = r_valid_reg && r_event && r_poison_event && !r_poison_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_poison_sent_reg <= 1'b0;
    end else if (r_step) begin
      r_poison_sent_reg <= 1'b0;
    end else if (r_poison_first && !scan_act && evt_ready) begin
      r_poison_sent_reg <= 1'b1;
    end
  end

  // ===========================================================================
  // Timeout scan
  // ===========================================================================

  // One slot is examined per cycle. The age is the distance from the stamp
  // taken at queueing to the shared tick count, so retries keep their age.
  assign scan_state = slot_state_reg[scan_ptr_reg];
  assign scan_elapsed = age_now - slot_stamp_reg[scan_ptr_reg];
  assign scan_expired = (cfg_timeout != {AGE_W{1'b0}}) && (scan_elapsed >= cfg_timeout) &&
      ((scan_state == SLOT_QUEUED) || (scan_state == SLOT_ISSUED));
  assign scan_dead = (scan_state == SLOT_DEAD);
  assign scan_timeout = scan_expired && fill_s_ready && evt_ready;
  assign scan_act = scan_dead || scan_timeout;
  assign scan_cancel = scan_timeout && (scan_state == SLOT_QUEUED);
  assign scan_hold = scan_timeout && (scan_state == SLOT_ISSUED);
  assign scan_free = scan_dead || scan_hold;
  assign scan_id = slot_id_reg[scan_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_ptr_reg <= {SLOT_W{1'b0}};
    end else if (!scan_expired || scan_act) begin
      scan_ptr_reg <= (scan_ptr_reg == LAST_SLOT) ? {SLOT_W{1'b0}} : scan_ptr_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Slot context
  // ===========================================================================

  generate
    for (index = 0; index < SLOTS; index = index + 1) begin : gen_slot
      wire alloc_hit;
      wire issue_hit;
      wire cancel_hit;
      wire r_hit;

      assign alloc_hit = (data_alloc && (data_alloc_slot == index)) ||
          (meta_alloc && (meta_alloc_slot == index));
      assign issue_hit = (issue_fire || cancel_pop) && (head_slot == index);
      assign cancel_hit = cancel_pop && (head_slot == index);
      assign r_hit = r_step && r_live && (r_slot == index);

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_state_reg[index] <= SLOT_FREE;
        end else if (alloc_hit) begin
          slot_state_reg[index] <= SLOT_QUEUED;
        end else if (cancel_hit) begin
          slot_state_reg[index] <= SLOT_DEAD;
        end else if (issue_hit) begin
          slot_state_reg[index] <= SLOT_ISSUED;
        end else if (r_hit && r_retry) begin
          slot_state_reg[index] <= SLOT_QUEUED;
        end else if (r_hit && r_done) begin
          slot_state_reg[index] <= SLOT_FREE;
        end else if (scan_act && (scan_ptr_reg == index)) begin
          slot_state_reg[index] <= scan_cancel ? SLOT_CANCELLED : SLOT_FREE;
        end
      end

      // Request fields
      always @(posedge clk) begin
        if (alloc_hit) begin
          {slot_addr_reg[index], slot_sectors_reg[index], slot_tag_reg[index]} <=
              (index < DATA_SLOTS) ? data_in_data : meta_in_data;
          slot_stamp_reg[index] <= age_now;
        end
      end

      // Attempt progress
      always @(posedge clk) begin
        if (alloc_hit) begin
          slot_retry_reg[index]     <= {RETRY_W{1'b0}};
          slot_delivered_reg[index] <= {BEATS{1'b0}};
        end else if (issue_fire && (head_slot == index)) begin
          slot_id_reg[index]    <= issue_id;
          slot_beat_reg[index]  <= {BEAT_W{1'b0}};
          slot_error_reg[index] <= 1'b0;
        end else if (r_hit) begin
          slot_beat_reg[index] <= r_beat + 1'b1;
          if (r_beat_err) begin
            slot_error_reg[index]    <= 1'b1;
            slot_err_resp_reg[index] <= r_resp_reg;
          end
          if (r_fresh && !r_final_err) begin
            slot_delivered_reg[index][r_beat] <= 1'b1;
          end
          if (r_retry) begin
            slot_retry_reg[index] <= slot_retry_reg[index] + 1'b1;
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Fill queue and events
  // ===========================================================================

  assign fill_push = scan_timeout || (r_step && r_push);

  // A timeout beat reports the request's first chunk with no valid halves
  assign fill_chunk = scan_timeout ? slot_addr_reg[scan_ptr_reg][2:1] : r_chunk;
  assign fill_halves = (scan_timeout || r_final_err || !r_fresh) ? 2'b00 : r_halves;
  assign fill_tag = scan_timeout ? slot_tag_reg[scan_ptr_reg] : slot_tag_reg[r_slot];
  assign fill_meta = scan_timeout ? (scan_ptr_reg >= FIRST_META_SLOT) : r_slot_meta;
  assign fill_last = scan_timeout || r_done;
  assign fill_err = scan_timeout || r_final_err;
  assign fill_push_data = {
    r_data_reg,
    fill_chunk,
    fill_halves,
    scan_timeout ? {`THB_POISON_W{1'b0}} : r_poison_reg,
    fill_tag,
    fill_meta,
    fill_last,
    fill_err
  };

  assign {
    m_fill_data,
    m_fill_chunk,
    m_fill_sector_valid,
    m_fill_poison,
    m_fill_tag,
    m_fill_meta,
    m_fill_last,
    m_fill_err
  } = fill_head;

  // One record per failed attempt, timeout or poisoned beat
  wire evt_poison;

  assign evt_poison = !scan_timeout &&
      ((r_poison_first && !scan_act) || (r_step && r_poison_event && !r_event));
  assign evt_valid = scan_timeout || (r_step && r_event) || evt_poison;
  assign evt_data[`THB_EVT_SEV] = scan_timeout || r_final_err || evt_poison;
  assign evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = scan_timeout ? `THB_EVT_TIMEOUT :
      (evt_poison ? `THB_EVT_POISON_READ : `THB_EVT_AXI_READ);
  assign evt_data[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] = scan_timeout ?
      {slot_addr_reg[scan_ptr_reg], 5'b0} :
      (evt_poison ? {r_addr[SADDR_W-1:3], r_chunk, 1'b0, 5'b0} : {r_addr, 5'b0});
  assign evt_data[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = scan_timeout ? 8'd0 :
      (evt_poison ? r_poison_reg : {6'd0, r_err_code});

  // ===========================================================================
  // Status
  // ===========================================================================

  assign busy = data_in_valid || meta_in_valid || ar_valid_reg || r_valid_reg || m_fill_valid ||
      (data_slot_count != DATA_SLOTS_FULL) || (meta_slot_count != META_SLOTS_FULL) ||
      (data_id_count != DATA_IDS_FULL) || (meta_id_count != META_IDS_FULL);

endmodule
