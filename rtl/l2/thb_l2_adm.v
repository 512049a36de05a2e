// =============================================================================
// thb_l2_adm.v
// L2 slice admission, credits and write-data landing
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_adm (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         init_done,
    // Crossbar requests and write data
    input  wire                         s_req_valid,
    output wire                         s_req_ready,
    input  wire [      `THB_XREQ_W-1:0] s_req_data,
    input  wire [   `THB_CLUSTER_W-1:0] s_req_cluster,
    output wire [`THB_NUM_CLUSTERS-1:0] m_req_admit,
    input  wire                         s_wd_valid,
    output wire                         s_wd_ready,
    input  wire [       `THB_XWD_W-1:0] s_wd_data,
    input  wire [`THB_NUM_CLUSTERS-1:0] s_rsp_credit,
    input  wire [`THB_NUM_CLUSTERS-1:0] s_ack_credit,
    // Response room
    input  wire                         room_release,
    input  wire [   `THB_CLUSTER_W-1:0] room_cluster,
    input  wire                         room_two,
    input  wire [        `THB_RI_W-1:0] fill_cand_room,
    input  wire [        `THB_RI_W-1:0] line_cand_room,
    input  wire [        `THB_RI_W-1:0] park_cand_room,
    output wire                         fill_room_ok,
    output wire                         line_room_ok,
    output wire                         park_room_ok,
    input  wire                         grant_fill,
    input  wire                         grant_line,
    input  wire                         grant_park,
    input  wire                         fwd_claim,
    input  wire [   `THB_CLUSTER_W-1:0] fwd_cluster,
    input  wire                         fwd_two,
    input  wire                         fwd_room,
    input  wire [`THB_NUM_CLUSTERS-1:0] replay_wait,
    output wire [`THB_NUM_CLUSTERS-1:0] fwd_room_one,
    output wire [`THB_NUM_CLUSTERS-1:0] fwd_room_two,
    output wire [`THB_NUM_CLUSTERS-1:0] fwd_room_four,
    // Slice resources
    input  wire [     `THB_L2_WAIT_W:0] wait_free_count,
    input  wire [   `THB_L2_WAIT_W-1:0] wait_free0,
    input  wire [   `THB_L2_WAIT_W-1:0] wait_free1,
    input  wire [      `THB_L2_TRK_W:0] trk_free_count,
    input  wire [                  7:0] wbb_room,
    input  wire [                  5:0] na_room,
    input  wire                         res_park,
    input  wire                         res_release,
    output wire                         park_ok,
    output wire                         wbb_spare,
    output wire                         trk_spare,
    // Wait entry allocation
    output wire                         alloc0,
    output wire                         alloc1,
    output wire [        `THB_WD_W-1:0] alloc_desc0,
    output wire [        `THB_WD_W-1:0] alloc_desc1,
    output wire [                  2:0] alloc_left,
    // Input queue head
    output wire                         m_in_valid,
    input  wire                         m_in_ready,
    output wire [        `THB_WD_W-1:0] m_in_desc,
    output wire [   `THB_L2_WAIT_W-1:0] m_in_entry,
    output wire                         m_in_pair,
    output wire [   `THB_L2_WAIT_W-1:0] m_in_pair_entry,
    // Reads replayed to refetch a clean sector
    input  wire                         s_refetch_valid,
    output wire                         s_refetch_ready,
    input  wire [   `THB_L2_WAIT_W-1:0] s_refetch_entry,
    input  wire [        `THB_WD_W-1:0] s_refetch_desc,
    // Landing of write beats
    output wire                         land_valid,
    output wire [   `THB_L2_WAIT_W-1:0] land_entry,
    output wire                         land_slot,
    output wire [  `THB_L2_WDATA_W-1:0] land_data,
    output wire [                  1:0] land_touched,
    output wire [                  1:0] land_full,
    output wire                         land_part_last
);

  localparam CLUSTERS = `THB_NUM_CLUSTERS;
  localparam WAIT_W = `THB_L2_WAIT_W;
  localparam DESC_W = `THB_WD_W;
  localparam RSP_CREDIT_W = `THB_XRSP_CREDIT_W;
  localparam ACK_CREDIT_W = `THB_XACK_CREDIT_W;
  localparam integer RSP_CREDITS = `THB_XRSP_QDEPTH;
  localparam integer ACK_CREDITS = `THB_XACK_QDEPTH;
  localparam IN_W = DESC_W + 2 * WAIT_W + 1;
  localparam LAND_W = 2 * WAIT_W + 3 + 1;
  localparam RES_W = 9;
  localparam [RSP_CREDIT_W-1:0] RSP_FULL = RSP_CREDITS[RSP_CREDIT_W-1:0];
  localparam [ACK_CREDIT_W-1:0] ACK_FULL = ACK_CREDITS[ACK_CREDIT_W-1:0];
  localparam [RSP_CREDIT_W-1:0] LARGEST_RESPONSE = 4;
  localparam [WAIT_W:0] TWO_WAITS = 2;
  localparam [RSP_CREDIT_W-1:0] ONE_BEAT = 1;
  localparam [RSP_CREDIT_W-1:0] TWO_BEATS = 2;

  // ===========================================================================
  // Request decode
  // ===========================================================================

  wire [ `THB_XOP_W-1:0] req_op;
  wire [`THB_SIZE_W-1:0] req_size;
  wire [`THB_ADDR_W-1:0] req_addr;
  wire                   req_is_read;
  wire                   req_is_write;
  wire                   req_is_atomic;
  wire                   req_two;
  wire [            2:0] req_beats;
  wire [            2:0] req_wbeats;
  wire                   accept;
  wire [     DESC_W-1:0] base_desc;

  assign req_op = s_req_data[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB];
  assign req_size = s_req_data[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB];
  assign req_addr = s_req_data[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB];
  assign req_is_read = (req_op == `THB_XOP_READ);
  assign req_is_write = (req_op == `THB_XOP_WRITE);
  assign req_is_atomic = (req_op == `THB_XOP_ATOMIC);
  assign req_two = (req_is_read || req_is_write) && (req_size == `THB_SIZE_256);

  // Response beats of a read, write beats of a write
  assign req_beats = (req_size == `THB_SIZE_256) ? 3'd4 : (req_size == `THB_SIZE_128) ? 3'd2 : 3'd1;
  assign req_wbeats = req_is_write ? req_beats : (req_is_atomic ? 3'd1 : 3'd0);

  assign base_desc[`THB_WD_OP_MSB:`THB_WD_OP_LSB] = req_op;
  assign base_desc[`THB_WD_MTYPE_MSB:`THB_WD_MTYPE_LSB] =
      s_req_data[`THB_XREQ_MTYPE_MSB:`THB_XREQ_MTYPE_LSB];
  assign base_desc[`THB_WD_SYSSCOPE] = s_req_data[`THB_XREQ_SYSSCOPE];
  assign base_desc[`THB_WD_SIZE_MSB:`THB_WD_SIZE_LSB] = req_size;
  assign base_desc[`THB_WD_ADDR_MSB:`THB_WD_ADDR_LSB] = req_addr;
  assign base_desc[`THB_WD_UNIT] = s_req_data[`THB_XREQ_UNIT];
  assign base_desc[`THB_WD_INDEX_MSB:`THB_WD_INDEX_LSB] =
      s_req_data[`THB_XREQ_INDEX_MSB:`THB_XREQ_INDEX_LSB];
  assign base_desc[`THB_WD_CLUSTER_MSB:`THB_WD_CLUSTER_LSB] = s_req_cluster;
  assign base_desc[`THB_WD_PART] = 1'b0;
  assign base_desc[`THB_WD_PRIMARY_MSB:`THB_WD_PRIMARY_LSB] = wait_free0;

  assign alloc0 = accept;
  assign alloc1 = accept && req_two;
  assign alloc_desc0 = base_desc;
  // Response beats of a read or atomic, line parts of a write, none otherwise
  assign alloc_left  = req_is_write ? (req_two ? 3'd2 : 3'd1) :
      (req_is_read ? req_beats : {2'd0, req_is_atomic});

  // Second line of a 256-byte request
  generate
    if (1) begin : gen_second_desc
      reg [DESC_W-1:0] desc;
      always @(*) begin
        desc = base_desc;
        desc[`THB_WD_ADDR_LSB+7] = 1'b1;
        desc[`THB_WD_PART] = 1'b1;
      end
      assign alloc_desc1 = desc;
    end
  endgenerate

  // ===========================================================================
  // Response room per cluster
  // ===========================================================================

  // Room counts the free slots of the cluster's response queue at the
  // crossbar that no request holds. Admission takes it from the registered
  // count, so the crossbar sees no late path. Forwarded fill beats then
  // take what admission left, and tracker replays what both left.
  reg  [CLUSTERS*RSP_CREDIT_W-1:0] rsp_credit_reg;
  wire [             CLUSTERS-1:0] replay_room_one;
  wire [             CLUSTERS-1:0] replay_room_two;
  wire [             CLUSTERS-1:0] replay_room_four;
  wire                             grant_room;
  wire [            `THB_RI_W-1:0] grant_info;
  reg  [CLUSTERS*ACK_CREDIT_W-1:0] ack_credit_reg;
  wire [             CLUSTERS-1:0] credit_ok;

  genvar c;
  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : gen_credit
      wire                    take_here;
      wire [RSP_CREDIT_W-1:0] rsp_take;
      wire [ACK_CREDIT_W-1:0] ack_take;
      wire [RSP_CREDIT_W-1:0] rsp_now;
      wire [ACK_CREDIT_W-1:0] ack_now;
      wire [RSP_CREDIT_W-1:0] after_admit;
      wire [RSP_CREDIT_W-1:0] claim_here;
      wire [RSP_CREDIT_W-1:0] fwd_take;
      wire [RSP_CREDIT_W-1:0] grant_take;
      wire [RSP_CREDIT_W-1:0] release_here;

      assign take_here = accept && (s_req_cluster == c);
      assign rsp_take = (take_here && req_is_read) ? {1'b0, req_beats} :
          {{(RSP_CREDIT_W - 1) {1'b0}}, take_here && req_is_atomic};
      assign ack_take = {{(ACK_CREDIT_W - 1) {1'b0}}, take_here && !req_is_read && !req_is_atomic};
      assign rsp_now = rsp_credit_reg[c*RSP_CREDIT_W+:RSP_CREDIT_W];
      assign ack_now = ack_credit_reg[c*ACK_CREDIT_W+:ACK_CREDIT_W];

      // A replay waiting for room of this cluster goes ahead of its admissions
      assign credit_ok[c] = (rsp_now >= LARGEST_RESPONSE) && (ack_now != {ACK_CREDIT_W{1'b0}}) &&
          !replay_wait[c];

      assign after_admit = rsp_now - rsp_take;
      assign claim_here = (fwd_claim && (fwd_cluster == c)) ?
          (fwd_two ? TWO_BEATS : ONE_BEAT) : {RSP_CREDIT_W{1'b0}};
      assign fwd_take = fwd_room ? claim_here : {RSP_CREDIT_W{1'b0}};
      assign grant_take = (grant_room &&
          (grant_info[`THB_RI_CLUSTER_MSB:`THB_RI_CLUSTER_LSB] == c)) ?
          (grant_info[`THB_RI_TWO] ? TWO_BEATS : ONE_BEAT) : {RSP_CREDIT_W{1'b0}};
      assign release_here = (room_release && (room_cluster == c)) ?
          (room_two ? TWO_BEATS : ONE_BEAT) : {RSP_CREDIT_W{1'b0}};

      assign fwd_room_one[c] = (after_admit >= ONE_BEAT);
      assign fwd_room_two[c] = (after_admit >= TWO_BEATS);
      assign fwd_room_four[c] = (after_admit >= LARGEST_RESPONSE);
      assign replay_room_one[c] = (after_admit >= claim_here + ONE_BEAT);
      assign replay_room_two[c] = (after_admit >= claim_here + TWO_BEATS);
      assign replay_room_four[c] = (after_admit >= claim_here + LARGEST_RESPONSE);

      always @(posedge clk) begin
        if (!rst_n) begin
          rsp_credit_reg[c*RSP_CREDIT_W+:RSP_CREDIT_W] <= RSP_FULL;
          ack_credit_reg[c*ACK_CREDIT_W+:ACK_CREDIT_W] <= ACK_FULL;
        end else begin
          rsp_credit_reg[c*RSP_CREDIT_W+:RSP_CREDIT_W] <=
              after_admit - fwd_take - grant_take + release_here +
              {{(RSP_CREDIT_W - 1) {1'b0}}, s_rsp_credit[c]};
          ack_credit_reg[c*ACK_CREDIT_W+:ACK_CREDIT_W] <=
              ack_now - ack_take + {{(ACK_CREDIT_W - 1) {1'b0}}, s_ack_credit[c]};
        end
      end
    end
  endgenerate

  // Room of the tracker replays
  // A replayed read or atomic is granted only with room for its part, and
  // takes it at the grant
  function room_fits;
    input [`THB_RI_W-1:0] info;
    input [CLUSTERS-1:0] one;
    input [CLUSTERS-1:0] two;
    input [CLUSTERS-1:0] four;
    reg [`THB_CLUSTER_W-1:0] cluster;
    begin
      cluster = info[`THB_RI_CLUSTER_MSB:`THB_RI_CLUSTER_LSB];
      room_fits = !info[`THB_RI_NEED] || (info[`THB_RI_FOUR] ? four[cluster] :
          (info[`THB_RI_TWO] ? two[cluster] : one[cluster]));
    end
  endfunction

  assign fill_room_ok = room_fits(
      fill_cand_room, replay_room_one, replay_room_two, replay_room_four
  );
  assign line_room_ok = room_fits(
      line_cand_room, replay_room_one, replay_room_two, replay_room_four
  );
  assign park_room_ok = room_fits(
      park_cand_room, replay_room_one, replay_room_two, replay_room_four
  );

  assign grant_info = grant_fill ? fill_cand_room : (grant_line ? line_cand_room : park_cand_room);
  assign grant_room = (grant_fill || grant_line || grant_park) && grant_info[`THB_RI_NEED];

  // ===========================================================================
  // Reservations and admission
  // ===========================================================================

  // One tracker and one WBB entry per line part between admission and decide
  reg  [RES_W-1:0] reserved_reg;
  wire [RES_W-1:0] reserved_next;
  wire             in_room;
  wire             land_room;
  wire             common_ok;
  wire [RES_W-1:0] need;
  wire             refetch_go;
  wire             refetch_take;

  assign need = reserved_reg + 9'd2;
  assign reserved_next = reserved_reg + {8'd0, accept} + {8'd0, accept && req_two} +
      {8'd0, res_park} + {8'd0, refetch_take} - {8'd0, res_release};

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {RES_W{1'b0}};
    end else begin
      reserved_reg <= reserved_next;
    end
  end

  assign common_ok = init_done && in_room && land_room &&
      (wait_free_count >= TWO_WAITS) &&
      ({1'b0, trk_free_count} >= need) &&
      ({1'b0, wbb_room} >= need) &&
      ({3'd0, na_room} >= need);

  // An extra eviction at decide may take a WBB entry beyond the reserved ones
  assign wbb_spare = ({1'b0, wbb_room} >= reserved_reg + 9'd3);

  // A maintenance block fetch takes a tracker beyond the reserved ones
  assign trk_spare = ({1'b0, trk_free_count} >= reserved_reg + 9'd3);

  // A parked replay may take one of each
  assign park_ok = ({1'b0, trk_free_count} > reserved_reg) &&
      ({1'b0, wbb_room} > reserved_reg) &&
      ({3'd0, na_room} > reserved_reg);

  assign m_req_admit = {CLUSTERS{common_ok}} & credit_ok;
  assign s_req_ready = common_ok && credit_ok[s_req_cluster];
  assign accept = s_req_valid && s_req_ready;

  // ===========================================================================
  // Input queue
  // ===========================================================================

  wire [  IN_W-1:0] in_push;
  wire [  IN_W-1:0] in_head;
  wire              in_head_valid;
  wire              in_pop;
  wire              in_two;
  wire [WAIT_W-1:0] in_entry0;
  wire [WAIT_W-1:0] in_entry1;
  wire [DESC_W-1:0] in_desc;
  reg               part_reg;

  assign in_push = {base_desc, wait_free0, wait_free1, req_two};

  /* verilator lint_off PINCONNECTEMPTY */
  // Admission checks the registered room, so occupancy is not needed
  thb_fifo #(
      .WIDTH(IN_W),
      .DEPTH(4)
  ) u_in_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(accept),
      .s_ready(in_room),
      .s_data (in_push),
      .m_valid(in_head_valid),
      .m_ready(in_pop),
      .m_data (in_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {in_desc, in_entry0, in_entry1, in_two} = in_head;
  assign in_pop = in_head_valid && m_in_ready && !refetch_go && (!in_two || part_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      part_reg <= 1'b0;
    end else if (in_head_valid && m_in_ready && !refetch_go) begin
      part_reg <= in_two && !part_reg;
    end
  end

  generate
    if (1) begin : gen_head_desc
      reg [DESC_W-1:0] desc;
      always @(*) begin
        desc = in_desc;
        if (part_reg) begin
          desc[`THB_WD_ADDR_LSB+7] = 1'b1;
          desc[`THB_WD_PART] = 1'b1;
        end
      end
      assign m_in_desc = refetch_go ? s_refetch_desc : desc;
    end
  endgenerate

  // A refetch goes ahead of new requests between the parts of none, and
  // takes a reservation as a parked replay does
  assign refetch_go = s_refetch_valid && park_ok && !part_reg;
  assign s_refetch_ready = refetch_go && m_in_ready;
  assign refetch_take = s_refetch_valid && s_refetch_ready;

  assign m_in_valid = in_head_valid || refetch_go;
  assign m_in_entry = refetch_go ? s_refetch_entry : (part_reg ? in_entry1 : in_entry0);
  assign m_in_pair = in_two && !part_reg && !refetch_go;
  assign m_in_pair_entry = in_entry1;

  // ===========================================================================
  // Write-data landing
  // ===========================================================================

  wire [     LAND_W-1:0] land_push;
  wire [     LAND_W-1:0] land_head;
  wire                   land_head_valid;
  wire                   land_pop;
  wire [     WAIT_W-1:0] land_e0;
  wire [     WAIT_W-1:0] land_e1;
  wire [            2:0] land_beats;
  wire                   land_addr6;
  reg  [            1:0] beat_reg;
  wire                   beat_last;
  wire [`THB_MASK_W-1:0] beat_mask;

  assign land_push = {wait_free0, wait_free1, req_wbeats, req_addr[6]};

  /* verilator lint_off PINCONNECTEMPTY */
  thb_fifo #(
      .WIDTH(LAND_W),
      .DEPTH(4)
  ) u_land_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(accept && (req_wbeats != 3'd0)),
      .s_ready(land_room),
      .s_data (land_push),
      .m_valid(land_head_valid),
      .m_ready(land_pop),
      .m_data (land_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {land_e0, land_e1, land_beats, land_addr6} = land_head;
  assign s_wd_ready = land_head_valid;
  assign land_valid = s_wd_valid && land_head_valid;
  assign beat_last = ({1'b0, beat_reg} == (land_beats - 3'd1));
  assign land_pop = land_valid && beat_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 2'd0;
    end else if (land_valid) begin
      beat_reg <= beat_last ? 2'd0 : beat_reg + 2'd1;
    end
  end

  // Beats 2 and 3 of a block belong to the second line part
  assign land_entry = beat_reg[1] ? land_e1 : land_e0;
  assign land_slot = (land_beats == 3'd1) ? land_addr6 : beat_reg[0];
  assign land_part_last = beat_last || (beat_reg == 2'd1);
  assign land_data = s_wd_data[`THB_XWD_POISON_MSB:`THB_XWD_DATA_LSB];
  assign beat_mask = s_wd_data[`THB_XWD_MASK_MSB:`THB_XWD_MASK_LSB];
  assign land_touched = {|beat_mask[63:32], |beat_mask[31:0]};
  assign land_full = {&beat_mask[63:32], &beat_mask[31:0]};

  // Atomic operands and the beat's last flag are not used by the raw path
  wire unused_ok;
  assign unused_ok = &{
    1'b0,
    s_req_data[`THB_XREQ_AMO_CMP_MSB:`THB_XREQ_AMO_OP_LSB],
    s_wd_data[`THB_XWD_LAST],
    grant_info[`THB_RI_FOUR]
  };

endmodule
