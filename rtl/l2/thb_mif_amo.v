// =============================================================================
// thb_mif_amo.v
// AXI5 atomic transactions of the memory interface
// =============================================================================

`include "thb_defs.vh"

module thb_mif_amo #(
    parameter TAG_W   = 8,
    parameter ENTRIES = 16,
    parameter ENTRY_W = 4,
    parameter ID_BASE = 240
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [`THB_CFG_TIMEOUT_W-1:0] cfg_timeout,
    input  wire [`THB_CFG_TIMEOUT_W-1:0] age_now,
    // Requests
    input  wire                          s_amo_valid,
    output wire                          s_amo_ready,
    input  wire [       `THB_ADDR_W-1:0] s_amo_addr,
    input  wire [     `THB_AMO_OP_W-1:0] s_amo_op,
    input  wire                          s_amo_size,
    input  wire [   `THB_AMO_DATA_W-1:0] s_amo_operand,
    input  wire [   `THB_AMO_DATA_W-1:0] s_amo_compare,
    input  wire                          s_amo_store,
    input  wire [             TAG_W-1:0] s_amo_tag,
    // Results
    output wire                          m_amo_valid,
    input  wire                          m_amo_ready,
    output wire [             TAG_W-1:0] m_amo_tag,
    output wire [       `THB_BEAT_W-1:0] m_amo_data,
    output wire                          m_amo_err,
    output wire                          m_amo_lost,
    output wire [       `THB_ADDR_W-1:0] m_amo_addr,
    // Write address and data, merged with the write-back traffic
    output wire                          m_aw_valid,
    input  wire                          m_aw_ready,
    output wire [     `THB_AXI_ID_W-1:0] m_aw_id,
    output wire [       `THB_ADDR_W-1:0] m_aw_addr,
    output wire [                   2:0] m_aw_size,
    output wire [                   1:0] m_aw_burst,
    output wire [   `THB_AXI_ATOP_W-1:0] m_aw_atop,
    output wire                          m_w_valid,
    input  wire                          m_w_ready,
    output wire [       `THB_BEAT_W-1:0] m_w_data,
    output wire [       `THB_MASK_W-1:0] m_w_strb,
    // Responses routed by ID
    input  wire                          s_b_valid,
    input  wire [           ENTRY_W-1:0] s_b_entry,
    input  wire [                   1:0] s_b_resp,
    input  wire                          s_r_valid,
    input  wire [           ENTRY_W-1:0] s_r_entry,
    input  wire [       `THB_BEAT_W-1:0] s_r_data,
    input  wire [                   1:0] s_r_resp,
    input  wire [     `THB_POISON_W-1:0] s_r_poison,
    // System barrier
    input  wire                          s_bar_mark,
    output wire                          m_bar_clear,
    // Error events
    output wire                          evt_valid,
    output wire [        `THB_EVT_W-1:0] evt_data,
    input  wire                          evt_ready,
    output wire                          busy
);

  // ===========================================================================
  // Fields and encodings
  // ===========================================================================

  localparam DATA_W = `THB_AMO_DATA_W;
  localparam HALF_W = DATA_W / 2;
  localparam SLOT_BYTES = 16;
  localparam SLOT_W = 8 * SLOT_BYTES;
  localparam SLOTS = `THB_BEAT_BYTES / SLOT_BYTES;
  localparam WORDS = `THB_POISON_W;
  localparam COUNT_W = $clog2(ENTRIES + 1);
  localparam AGE_W = `THB_CFG_TIMEOUT_W;
  localparam integer LAST_ENTRY_VALUE = ENTRIES - 1;
  localparam [ENTRY_W-1:0] LAST_ENTRY = LAST_ENTRY_VALUE[ENTRY_W-1:0];

  localparam [1:0] ATOP_STORE = 2'b01;
  localparam [1:0] ATOP_LOAD = 2'b10;
  localparam [5:0] ATOP_SWAP = 6'b110000;
  localparam [5:0] ATOP_COMPARE = 6'b110001;
  localparam [2:0] ATOP_ADD = 3'b000;
  localparam [2:0] ATOP_CLR = 3'b001;
  localparam [2:0] ATOP_EOR = 3'b010;
  localparam [2:0] ATOP_SET = 3'b011;
  localparam [2:0] ATOP_SMAX = 3'b100;
  localparam [2:0] ATOP_SMIN = 3'b101;
  localparam [2:0] ATOP_UMAX = 3'b110;
  localparam [2:0] ATOP_UMIN = 3'b111;

  localparam [1:0] BURST_INCR = 2'b01;
  localparam [1:0] BURST_WRAP = 2'b10;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Entries, one per ID
  reg  [    ENTRIES-1:0] valid_reg;
  reg  [    ENTRIES-1:0] need_read_reg;
  reg  [    ENTRIES-1:0] got_write_reg;
  reg  [    ENTRIES-1:0] got_read_reg;
  reg  [    ENTRIES-1:0] write_err_reg;
  reg  [    ENTRIES-1:0] read_err_reg;
  reg  [    ENTRIES-1:0] done_reg;
  reg  [    ENTRIES-1:0] marked_reg;
  reg  [    ENTRIES-1:0] expired_reg;
  reg  [    ENTRIES-1:0] released_reg;
  reg  [    ENTRIES-1:0] wait_reg;
  reg  [    ENTRIES-1:0] ready_reg;
  reg  [    ENTRIES-1:0] tail_reg;
  reg  [    ENTRIES-1:0] valid_next;
  reg  [    ENTRIES-1:0] need_read_next;
  reg  [    ENTRIES-1:0] got_write_next;
  reg  [    ENTRIES-1:0] got_read_next;
  reg  [    ENTRIES-1:0] write_err_next;
  reg  [    ENTRIES-1:0] read_err_next;
  reg  [    ENTRIES-1:0] done_next;
  reg  [    ENTRIES-1:0] marked_next;
  reg  [    ENTRIES-1:0] expired_next;
  reg  [    ENTRIES-1:0] released_next;
  reg  [    ENTRIES-1:0] wait_next;
  reg  [    ENTRIES-1:0] ready_next;
  reg  [    ENTRIES-1:0] tail_next;
  wire [    ENTRIES-1:0] free_vec;
  reg  [    ENTRY_W-1:0] pred_reg         [0:ENTRIES-1];
  reg  [`THB_ADDR_W-1:0] addr_reg         [0:ENTRIES-1];
  reg                    size_reg         [0:ENTRIES-1];
  reg  [      TAG_W-1:0] tag_reg          [0:ENTRIES-1];
  reg  [            5:0] atop_reg         [0:ENTRIES-1];
  reg  [     SLOT_W-1:0] slot_data_reg    [0:ENTRIES-1];
  reg  [ SLOT_BYTES-1:0] slot_strb_reg    [0:ENTRIES-1];
  reg  [     DATA_W-1:0] old_reg          [0:ENTRIES-1];
  reg  [            1:0] resp_reg         [0:ENTRIES-1];
  reg  [      WORDS-1:0] rpoison_reg      [0:ENTRIES-1];
  reg  [      AGE_W-1:0] stamp_reg        [0:ENTRIES-1];

  // Timeout scan
  reg  [    ENTRY_W-1:0] scan_reg;
  wire [      AGE_W-1:0] scan_elapsed;
  wire                   scan_expired;

  // Acceptance
  wire [    ENTRIES-1:0] line_match;
  wire [    ENTRY_W-1:0] free_entry;
  wire                   free_found;
  wire                   accept;
  wire                   accept_waits;
  wire [    ENTRY_W-1:0] pred_entry;
  wire [    ENTRY_W-1:0] launch_entry;
  wire                   launch_go;
  wire                   push;
  wire [    ENTRY_W-1:0] push_entry;
  wire                   launch_room;
  wire                   aw_queue_ready;
  wire                   w_queue_ready;
  wire [    ENTRY_W-1:0] aw_entry;
  wire [    ENTRY_W-1:0] w_entry;
  wire [    COUNT_W-1:0] aw_count;
  wire [    COUNT_W-1:0] w_count;
  wire                   is_compare;
  wire                   returns_data;
  reg  [            2:0] atomic_code;
  wire [     DATA_W-1:0] operand_sent;
  wire [   2*DATA_W-1:0] pair;
  wire [   2*DATA_W-1:0] pair_swapped;
  wire                   pair_upper;
  wire [     SLOT_W-1:0] slot_value;
  wire [ SLOT_BYTES-1:0] slot_bytes;
  wire [            3:0] slot_shift;
  wire [     SLOT_W-1:0] slot_data;
  wire [ SLOT_BYTES-1:0] slot_strb;

  // Responses
  wire [     DATA_W-1:0] read_word;
  wire                   read_poison;
  wire [`THB_ADDR_W-1:0] read_addr;

  // Result register
  reg                    result_valid_reg;
  reg  [      TAG_W-1:0] result_tag_reg;
  reg  [`THB_BEAT_W-1:0] result_data_reg;
  reg                    result_err_reg;
  reg                    result_lost_reg;
  reg  [`THB_ADDR_W-1:0] result_addr_reg;
  wire [    ENTRY_W-1:0] done_entry;
  wire                   done_found;
  wire                   done_err;
  wire                   result_load;
  wire [     DATA_W-1:0] done_lanes;
  wire [     DATA_W-1:0] done_word;
  wire [`THB_ADDR_W-1:0] done_addr;

  genvar entry;
  genvar word;

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  // One atomic per line is in flight, because AXI orders nothing across IDs.
  // A later atomic of the line takes its entry at once and waits there for
  // the entry before it, so atomics to other lines are not held.
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : gen_match
      assign line_match[entry] = valid_reg[entry] &&
          (addr_reg[entry][`THB_ADDR_W-1:`THB_ADDR_LINE_LSB] ==
           s_amo_addr[`THB_ADDR_W-1:`THB_ADDR_LINE_LSB]);
    end
  endgenerate

  thb_prio_enc #(
      .N      (ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_free (
      .in   (~valid_reg),
      .index(free_entry),
      .found(free_found)
  );

  // The entries of a line free in order, so the youngest one is the one to
  // wait for. One that frees in the same cycle wakes the new atomic at once,
  // which keeps the result handshake off the launch path.
  assign accept_waits = |line_match;

  /* verilator lint_off PINCONNECTEMPTY */
  thb_prio_enc #(
      .N      (ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_pred (
      .in   (line_match & tail_reg),
      .index(pred_entry),
      .found()
  );

  // A waiting atomic whose line is free launches ahead of new ones
  thb_prio_enc #(
      .N      (ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_launch (
      .in   (ready_reg),
      .index(launch_entry),
      .found()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign launch_room = aw_queue_ready && w_queue_ready;
  assign launch_go = (|ready_reg) && launch_room;
  assign s_amo_ready = rst_n && free_found && launch_room && !(|ready_reg);
  assign accept = s_amo_valid && s_amo_ready;
  assign push = launch_go || (accept && !accept_waits);
  assign push_entry = launch_go ? launch_entry : free_entry;

  // ===========================================================================
  // Transaction shape
  // ===========================================================================

  assign is_compare = (s_amo_op == `THB_AMO_CAS);
  assign returns_data = !s_amo_store || (s_amo_op == `THB_AMO_SWAP) || is_compare;

  always @(*) begin
    case (s_amo_op)
      `THB_AMO_AND:  atomic_code = ATOP_CLR;
      `THB_AMO_OR:   atomic_code = ATOP_SET;
      `THB_AMO_XOR:  atomic_code = ATOP_EOR;
      `THB_AMO_SMIN: atomic_code = ATOP_SMIN;
      `THB_AMO_SMAX: atomic_code = ATOP_SMAX;
      `THB_AMO_UMIN: atomic_code = ATOP_UMIN;
      `THB_AMO_UMAX: atomic_code = ATOP_UMAX;
      default:       atomic_code = ATOP_ADD;
    endcase
  end

  // AND is sent as a clear of the inverted operand
  assign operand_sent = (s_amo_op == `THB_AMO_AND) ? ~s_amo_operand : s_amo_operand;

  // Compare value at the lanes of the address, swap value in the other half
  assign pair = s_amo_size ? {s_amo_operand, s_amo_compare} :
      {{DATA_W{1'b0}}, s_amo_operand[HALF_W-1:0], s_amo_compare[HALF_W-1:0]};
  assign pair_upper = s_amo_size ? s_amo_addr[3] : s_amo_addr[2];
  assign pair_swapped = s_amo_size ? {pair[DATA_W-1:0], pair[2*DATA_W-1:DATA_W]} :
      {{DATA_W{1'b0}}, pair[HALF_W-1:0], pair[DATA_W-1:HALF_W]};

  assign slot_value = is_compare ? (pair_upper ? pair_swapped : pair) :
      {{DATA_W{1'b0}}, s_amo_size ? operand_sent : {{HALF_W{1'b0}}, operand_sent[HALF_W-1:0]}};
  assign slot_bytes = is_compare ? (s_amo_size ? 16'hFFFF : 16'h00FF) :
      (s_amo_size ? 16'h00FF : 16'h000F);

  // A compare starts at the pair boundary, every other atomic at its address
  assign slot_shift = !is_compare ? s_amo_addr[3:0] : (s_amo_size ? 4'd0 : {s_amo_addr[3], 3'd0});
  assign slot_data = slot_value << (8 * slot_shift);
  assign slot_strb = slot_bytes << slot_shift;

  always @(posedge clk) begin
    if (accept) begin
      pred_reg[free_entry] <= pred_entry;
    end
  end

  always @(posedge clk) begin
    // A waiting atomic starts to age when it launches
    if (launch_go) begin
      stamp_reg[launch_entry] <= age_now;
    end
    if (accept) begin
      addr_reg[free_entry]      <= s_amo_addr;
      stamp_reg[free_entry]     <= age_now;
      size_reg[free_entry]      <= s_amo_size;
      tag_reg[free_entry]       <= s_amo_tag;
      slot_data_reg[free_entry] <= slot_data;
      slot_strb_reg[free_entry] <= slot_strb;
      if (is_compare) begin
        atop_reg[free_entry] <= ATOP_COMPARE;
      end else if (s_amo_op == `THB_AMO_SWAP) begin
        atop_reg[free_entry] <= ATOP_SWAP;
      end else begin
        atop_reg[free_entry] <= {s_amo_store ? ATOP_STORE : ATOP_LOAD, 1'b0, atomic_code};
      end
    end
  end

  // ===========================================================================
  // Launch queues
  // ===========================================================================

  thb_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_aw_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(aw_queue_ready),
      .s_data (push_entry),
      .m_valid(m_aw_valid),
      .m_ready(m_aw_ready),
      .m_data (aw_entry),
      .count  (aw_count)
  );

  thb_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_w_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(w_queue_ready),
      .s_data (push_entry),
      .m_valid(m_w_valid),
      .m_ready(m_w_ready),
      .m_data (w_entry),
      .count  (w_count)
  );

  assign m_aw_id = ID_BASE + {{(`THB_AXI_ID_W - ENTRY_W) {1'b0}}, aw_entry};
  assign m_aw_addr = addr_reg[aw_entry];
  assign m_aw_atop = atop_reg[aw_entry];
  assign m_aw_size = {1'b0, 1'b1, size_reg[aw_entry]} + {2'b00, (atop_reg[aw_entry] == ATOP_COMPARE)};

  // A compare whose address is the upper half of its pair wraps to the pair
  // start, which is the one single-beat WRAP burst that AXI5 allows
  assign m_aw_burst = ((atop_reg[aw_entry] == ATOP_COMPARE) &&
      (size_reg[aw_entry] ? addr_reg[aw_entry][3] : addr_reg[aw_entry][2])) ?
      BURST_WRAP : BURST_INCR;

  assign m_w_data = {SLOTS{slot_data_reg[w_entry]}};
  assign m_w_strb = {{(`THB_MASK_W - SLOT_BYTES) {1'b0}}, slot_strb_reg[w_entry]} <<
      (SLOT_BYTES * addr_reg[w_entry][5:4]);

  // ===========================================================================
  // Responses
  // ===========================================================================

  assign read_addr = addr_reg[s_r_entry];
  assign read_word = s_r_data[DATA_W*read_addr[5:3]+:DATA_W];
  assign read_poison = s_r_poison[read_addr[5:3]];

  always @(posedge clk) begin
    if (s_r_valid) begin
      old_reg[s_r_entry]     <= read_word;
      rpoison_reg[s_r_entry] <= s_r_poison;
    end
  end

  // First failing response of the entry, for the event syndrome
  always @(posedge clk) begin
    if (accept) begin
      resp_reg[free_entry] <= `THB_AXI_RESP_OKAY;
    end
    if (s_r_valid && (s_r_resp != `THB_AXI_RESP_OKAY)) begin
      resp_reg[s_r_entry] <= s_r_resp;
    end
    if (s_b_valid && (s_b_resp != `THB_AXI_RESP_OKAY)) begin
      resp_reg[s_b_entry] <= s_b_resp;
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : gen_state
      localparam [ENTRY_W-1:0] INDEX = entry;
      wire allocate;
      wire write_arrives;
      wire read_arrives;
      wire release_entry;
      wire answered;
      wire times_out;
      wire free_now;
      wire write_seen;
      wire read_seen;

      assign allocate = accept && (free_entry == INDEX);
      assign write_arrives = s_b_valid && (s_b_entry == INDEX);
      assign read_arrives = s_r_valid && (s_r_entry == INDEX);
      assign release_entry = result_load && (done_entry == INDEX);
      assign write_seen = got_write_reg[entry] || write_arrives;
      assign read_seen = got_read_reg[entry] || read_arrives || !need_read_reg[entry];
      assign answered = write_seen && read_seen;
      assign times_out = scan_expired && (scan_reg == INDEX) && !answered;

      // A timed-out atomic gives its result at once, but keeps its ID and its
      // line until the late responses arrive, which are then dropped
      assign free_now = valid_reg[entry] && answered && (release_entry || released_reg[entry]);
      assign free_vec[entry] = free_now;

      always @(*) begin
        valid_next[entry] = (valid_reg[entry] && !free_now) || allocate;
        need_read_next[entry] = allocate ? returns_data : need_read_reg[entry];
        got_write_next[entry] = !allocate && write_seen;
        got_read_next[entry] = !allocate && (got_read_reg[entry] || read_arrives);
        write_err_next[entry] = !allocate && (write_err_reg[entry] ||
            (write_arrives && (s_b_resp != `THB_AXI_RESP_OKAY)));
        read_err_next[entry] = !allocate && (read_err_reg[entry] ||
            (read_arrives && ((s_r_resp != `THB_AXI_RESP_OKAY) || read_poison)));
        expired_next[entry] = !allocate && (expired_reg[entry] || times_out);
        released_next[entry] = !allocate && !free_now && (released_reg[entry] || release_entry);
        done_next[entry] = !allocate && !release_entry && valid_reg[entry] &&
            !released_reg[entry] && (answered || expired_reg[entry] || times_out);
        marked_next[entry] = !release_entry && !released_reg[entry] && (marked_reg[entry] ||
            (s_bar_mark && (valid_reg[entry] || allocate)));
        wait_next[entry] = allocate ? accept_waits :
            (wait_reg[entry] && !(launch_go && (launch_entry == INDEX)));
        ready_next[entry] = allocate ? (accept_waits && free_vec[pred_entry]) :
            (!(launch_go && (launch_entry == INDEX)) &&
             (ready_reg[entry] || (wait_reg[entry] && free_vec[pred_reg[entry]])));
        tail_next[entry] = allocate || (tail_reg[entry] && !(accept && accept_waits &&
            (pred_entry == INDEX)));
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= {ENTRIES{1'b0}};
      need_read_reg <= {ENTRIES{1'b0}};
      got_write_reg <= {ENTRIES{1'b0}};
      got_read_reg  <= {ENTRIES{1'b0}};
      write_err_reg <= {ENTRIES{1'b0}};
      read_err_reg  <= {ENTRIES{1'b0}};
      done_reg      <= {ENTRIES{1'b0}};
      marked_reg    <= {ENTRIES{1'b0}};
      expired_reg   <= {ENTRIES{1'b0}};
      released_reg  <= {ENTRIES{1'b0}};
      wait_reg      <= {ENTRIES{1'b0}};
      ready_reg     <= {ENTRIES{1'b0}};
      tail_reg      <= {ENTRIES{1'b0}};
    end else begin
      valid_reg     <= valid_next;
      need_read_reg <= need_read_next;
      got_write_reg <= got_write_next;
      got_read_reg  <= got_read_next;
      write_err_reg <= write_err_next;
      read_err_reg  <= read_err_next;
      done_reg      <= done_next;
      marked_reg    <= marked_next;
      expired_reg   <= expired_next;
      released_reg  <= released_next;
      wait_reg      <= wait_next;
      ready_reg     <= ready_next;
      tail_reg      <= tail_next;
    end
  end

  // ===========================================================================
  // Timeout scan
  // ===========================================================================

  // One entry is examined a cycle, so a timeout is seen at most 16 cycles late
  assign scan_elapsed = age_now - stamp_reg[scan_reg];
  assign scan_expired = (cfg_timeout != {AGE_W{1'b0}}) && valid_reg[scan_reg] &&
      !wait_reg[scan_reg] && !released_reg[scan_reg] && !expired_reg[scan_reg] && !done_reg[scan_reg] &&
      (scan_elapsed >= cfg_timeout);

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_reg <= {ENTRY_W{1'b0}};
    end else begin
      scan_reg <= (scan_reg == LAST_ENTRY) ? {ENTRY_W{1'b0}} : scan_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  thb_prio_enc #(
      .N      (ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_done (
      .in   (done_reg),
      .index(done_entry),
      .found(done_found)
  );

  // A failed atomic waits for room in the event queue, so no record is lost
  assign done_err = write_err_reg[done_entry] || read_err_reg[done_entry] ||
      expired_reg[done_entry];
  assign result_load = done_found && (!result_valid_reg || m_amo_ready) && (!done_err || evt_ready);

  assign done_addr = addr_reg[done_entry];
  assign done_lanes = size_reg[done_entry] ? {DATA_W{1'b1}} :
      (done_addr[2] ? {{HALF_W{1'b1}}, {HALF_W{1'b0}}} : {{HALF_W{1'b0}}, {HALF_W{1'b1}}});
  assign done_word = old_reg[done_entry] & done_lanes;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= 1'b0;
    end else if (result_load) begin
      result_valid_reg <= 1'b1;
    end else if (m_amo_ready) begin
      result_valid_reg <= 1'b0;
    end
  end

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_result_word
      localparam [2:0] WORD_INDEX = word;
      always @(posedge clk) begin
        if (result_load) begin
          result_data_reg[DATA_W*word+:DATA_W] <=
              (!done_err && need_read_reg[done_entry] && (done_addr[5:3] == WORD_INDEX)) ?
              done_word : {DATA_W{1'b0}};
        end
      end
    end
  endgenerate

  // A timed-out atomic may still be performed in memory, so the slice
  // quarantines its line
  always @(posedge clk) begin
    if (result_load) begin
      result_tag_reg  <= tag_reg[done_entry];
      result_err_reg  <= done_err;
      result_lost_reg <= expired_reg[done_entry];
      result_addr_reg <= done_addr;
    end
  end

  assign m_amo_valid = result_valid_reg;
  assign m_amo_tag = result_tag_reg;
  assign m_amo_data = result_data_reg;
  assign m_amo_err = result_err_reg;
  assign m_amo_lost = result_lost_reg;
  assign m_amo_addr = result_addr_reg;

  // ===========================================================================
  // Events, barrier and status
  // ===========================================================================

  // A read answered OKAY failed on its poison alone
  wire done_poison_only;

  assign done_poison_only = !expired_reg[done_entry] && !write_err_reg[done_entry] &&
      (resp_reg[done_entry] == `THB_AXI_RESP_OKAY);

  assign evt_valid = result_load && done_err;
  assign evt_data[`THB_EVT_SEV] = `THB_EVT_SEV_UNCORRECTED;
  assign evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = expired_reg[done_entry] ? `THB_EVT_TIMEOUT :
      write_err_reg[done_entry] ? `THB_EVT_AXI_WRITE :
      done_poison_only ? `THB_EVT_POISON_READ : `THB_EVT_AXI_READ;
  assign evt_data[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] = done_addr;
  assign evt_data[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = expired_reg[done_entry] ? 8'd0 :
      done_poison_only ? rpoison_reg[done_entry] : {6'd0, resp_reg[done_entry]};

  assign m_bar_clear = !(|marked_reg);
  assign busy = (|valid_reg) || result_valid_reg;

  wire unused_ok;
  assign unused_ok = &{1'b0, aw_count, w_count, read_addr[2:0], read_addr[`THB_ADDR_W-1:6],
                       done_addr[1:0]};

endmodule
