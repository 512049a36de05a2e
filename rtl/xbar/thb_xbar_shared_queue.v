// =============================================================================
// thb_xbar_shared_queue.v
// Credited queues sharing one RAM with head registers
// =============================================================================

`include "thb_defs.vh"

module thb_xbar_shared_queue #(
    parameter WIDTH   = 524,
    parameter QUEUES  = 8,
    parameter DEPTH   = 8,
    parameter ONE_POP = 1,
    // Keep the read port with a queue until it reads a word with this bit set
    parameter HOLD    = 0,
    parameter LAST_BIT = 0,
    // 64-bit payload words at the bottom of the word, each with its own code;
    // the bits above them form one control code word
    parameter PAYLOAD_WORDS = 8,
    parameter CONTROL_CHECK_W = 8,
    // Bits set on a damaged payload word, spread evenly over the words
    parameter MARK_LSB = 512,
    parameter MARK_W = 1,
    parameter QUEUE_W = (QUEUES > 1) ? $clog2(QUEUES) : 1,
    parameter ADDR_W = QUEUE_W + ((DEPTH > 1) ? $clog2(DEPTH) : 1)
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // One push a cycle
    input  wire                    s_valid,
    input  wire [     QUEUE_W-1:0] s_queue,
    input  wire [       WIDTH-1:0] s_data,
    // Heads, and the heads expected to leave in the next cycle
    input  wire [      QUEUES-1:0] pop,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read only when the port is held
    input  wire [      QUEUES-1:0] hint,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [      QUEUES-1:0] head_valid,
    output wire [QUEUES*WIDTH-1:0] head_data,
    // The control fields of the head were lost
    output wire [      QUEUES-1:0] head_lost,
    // Code check of the word read in the previous cycle
    output wire                    ecc_corrected,
    output wire                    ecc_payload,
    output wire                    ecc_control,
    output wire [      ADDR_W-1:0] ecc_row
);

  localparam SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam STORED_W = SLOT_W + 1;
  localparam RAM_DEPTH = QUEUES * (1 << SLOT_W);
  localparam WORD_W = 64;
  localparam WORD_CHECK_W = `THB_ECC64_CHECK_W;
  localparam PAYLOAD_W = PAYLOAD_WORDS * WORD_W;
  localparam CONTROL_W = WIDTH - PAYLOAD_W;
  localparam CODED_W = WIDTH + PAYLOAD_WORDS * WORD_CHECK_W + CONTROL_CHECK_W;
  localparam CHECK_LSB = WIDTH;
  localparam CONTROL_CHECK_LSB = WIDTH + PAYLOAD_WORDS * WORD_CHECK_W;

  // Head register per queue, filled by bypass or from the RAM
  reg  [          WIDTH-1:0] stage_reg       [0:QUEUES-1];
  reg  [         QUEUES-1:0] stage_valid_reg;
  reg  [         QUEUES-1:0] stage_lost_reg;
  reg  [         QUEUES-1:0] fetch_reg;
  reg  [         ADDR_W-1:0] fetch_addr_reg;

  // Partition pointers and fill
  reg  [  QUEUES*SLOT_W-1:0] wr_slot_reg;
  reg  [  QUEUES*SLOT_W-1:0] rd_slot_reg;
  reg  [QUEUES*STORED_W-1:0] stored_reg;

  wire [         QUEUES-1:0] push;
  wire [         QUEUES-1:0] stored_empty;
  wire [         QUEUES-1:0] head_free;
  wire [         QUEUES-1:0] want_read;
  wire [         QUEUES-1:0] read_grant;
  wire [         QUEUES-1:0] read_commit;
  wire [         QUEUES-1:0] bypass;
  wire                       read_valid;
  wire                       ram_wr_en;
  wire [         ADDR_W-1:0] ram_wr_addr;
  wire [         ADDR_W-1:0] ram_rd_addr;
  wire [        CODED_W-1:0] ram_wr_data;
  wire [        CODED_W-1:0] ram_rd_data;
  wire [          WIDTH-1:0] read_data;
  wire                       read_lost;

  // ===========================================================================
  // Heads and refill requests
  // ===========================================================================

  // A head is free for the next cycle when it is empty or leaves now. Only a
  // queue with words in the RAM asks for a read, so the bypass never passes
  // an older word.
  genvar q;
  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : gen_head
      assign push[q]                   = s_valid && (s_queue == q);
      assign stored_empty[q]           = (stored_reg[q*STORED_W+:STORED_W] == {STORED_W{1'b0}});
      assign head_valid[q]             = stage_valid_reg[q] || fetch_reg[q];
      assign head_free[q]              = !head_valid[q] || pop[q];
      assign bypass[q]                 = push[q] && stored_empty[q] && head_free[q];
      assign head_data[q*WIDTH+:WIDTH] = fetch_reg[q] ? read_data : stage_reg[q];
      assign head_lost[q]              = fetch_reg[q] ? read_lost : stage_lost_reg[q];
    end
  endgenerate

  // ===========================================================================
  // Read port
  // ===========================================================================

  // With one pop a cycle at most one queue can ask, and the arbiter is left
  // out of the allocator's path.
  generate
    if (ONE_POP != 0) begin : gen_one_read
      reg [QUEUE_W-1:0] index;
      wire [QUEUE_W-1:0] read_queue;
      integer k;

      always @(*) begin
        index = {QUEUE_W{1'b0}};
        for (k = 0; k < QUEUES; k = k + 1) begin
          index = index | ({QUEUE_W{want_read[k]}} & k[QUEUE_W-1:0]);
        end
      end

      assign want_read   = head_free & ~stored_empty;
      assign read_grant  = want_read;
      assign read_commit = read_grant;
      assign read_queue  = index;
      assign read_valid  = |want_read;
      assign ram_rd_addr = {read_queue, rd_slot_reg[read_queue*SLOT_W+:SLOT_W]};
    end else if (HOLD == 0) begin : gen_read_arb
      wire [QUEUE_W-1:0] read_queue;

      assign want_read = head_free & ~stored_empty;

      thb_rr_arb #(
          .N(QUEUES)
      ) u_read_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (want_read),
          .advance    (read_valid),
          .grant      (read_grant),
          .grant_index(read_queue),
          .grant_valid(read_valid)
      );

      assign read_commit = read_grant;
      assign ram_rd_addr = {read_queue, rd_slot_reg[read_queue*SLOT_W+:SLOT_W]};
    end else begin : gen_read_hold
      // The read is chosen a cycle ahead, so the RAM address comes from a
      // register and no pop reaches the macros. A read for a held head is
      // tried when the hint expects the head to leave, and its word is
      // dropped if the head stays.
      //
      // The port stays with the queue that read the first word of a packet
      // until it reads the last one, so two heads that drain at once take
      // turns by packet. The holder only has priority, and loses it when its
      // word is dropped, so a stalled head never blocks the others. Empty
      // heads go before the hinted reads of other queues.
      reg     [    RAM_DEPTH-1:0] last_reg;
      reg     [       QUEUES-1:0] hold_reg;
      reg                         read_valid_reg;
      reg     [       QUEUES-1:0] read_grant_reg;
      reg     [       ADDR_W-1:0] read_addr_reg;
      reg     [       ADDR_W-1:0] addr_next;
      reg                         last_next;
      wire    [       QUEUES-1:0] wasted;
      wire    [       QUEUES-1:0] hold_live;
      wire    [       QUEUES-1:0] avail;
      wire    [       QUEUES-1:0] empty_next;
      wire    [       QUEUES-1:0] hold_want;
      wire    [       QUEUES-1:0] empty_want;
      wire    [       QUEUES-1:0] arb_req;
      wire    [       QUEUES-1:0] grant_next;
      wire                        valid_next;
      wire    [       QUEUES-1:0] next_last;
      wire    [QUEUES*SLOT_W-1:0] slot_next;
      wire                        hold_update;
      integer                     k;

      assign read_grant  = read_grant_reg;
      assign read_valid  = read_valid_reg;
      assign ram_rd_addr = read_addr_reg;
      assign read_commit = read_grant & head_free;
      assign wasted      = read_grant & ~head_free;
      assign hold_live   = hold_reg & ~wasted;

      // Candidates for the next cycle's read
      for (q = 0; q < QUEUES; q = q + 1) begin : gen_next_read
        localparam [QUEUE_W-1:0] QUEUE_INDEX = q;
        wire [STORED_W-1:0] stored = stored_reg[q*STORED_W+:STORED_W];
        wire                written = ram_wr_en && push[q];

        assign slot_next[q*SLOT_W+:SLOT_W] = rd_slot_reg[q*SLOT_W+:SLOT_W] +
            {{(SLOT_W - 1) {1'b0}}, read_commit[q]};
        assign avail[q] = (stored > {{(STORED_W - 1) {1'b0}}, read_grant[q]}) || written;
        assign empty_next[q] = head_free[q] && !read_grant[q];
        assign want_read[q] = avail[q] && (empty_next[q] || hint[q]);

        // The last flag of a word written in this cycle is not in last_reg yet
        assign next_last[q] = (written && (wr_slot_reg[q*SLOT_W+:SLOT_W] ==
            slot_next[q*SLOT_W+:SLOT_W])) ? s_data[LAST_BIT] :
            last_reg[{QUEUE_INDEX, slot_next[q*SLOT_W+:SLOT_W]}];
      end

      assign hold_want = want_read & hold_live;
      assign empty_want = want_read & empty_next;
      assign arb_req = (hold_want != {QUEUES{1'b0}}) ? hold_want :
          ((empty_want != {QUEUES{1'b0}}) ? empty_want : want_read);
      assign hold_update = valid_next &&
          ((hold_live == {QUEUES{1'b0}}) || (|(grant_next & hold_live)));

      /* verilator lint_off PINCONNECTEMPTY */
      thb_rr_arb #(
          .N(QUEUES)
      ) u_read_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (arb_req),
          .advance    (valid_next),
          .grant      (grant_next),
          .grant_index(),
          .grant_valid(valid_next)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      always @(*) begin
        addr_next = {ADDR_W{1'b0}};
        last_next = 1'b0;
        for (k = 0; k < QUEUES; k = k + 1) begin
          addr_next = addr_next | ({ADDR_W{grant_next[k]}} &
              {k[QUEUE_W-1:0], slot_next[k*SLOT_W+:SLOT_W]});
          last_next = last_next | (grant_next[k] && next_last[k]);
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          last_reg <= {RAM_DEPTH{1'b0}};
        end else if (ram_wr_en) begin
          last_reg[ram_wr_addr] <= s_data[LAST_BIT];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          hold_reg       <= {QUEUES{1'b0}};
          read_valid_reg <= 1'b0;
          read_grant_reg <= {QUEUES{1'b0}};
          read_addr_reg  <= {ADDR_W{1'b0}};
        end else begin
          hold_reg       <= hold_update ? (last_next ? {QUEUES{1'b0}} : grant_next) : hold_live;
          read_valid_reg <= valid_next;
          read_grant_reg <= grant_next;
          read_addr_reg  <= addr_next;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Write port
  // ===========================================================================

  assign ram_wr_en   = s_valid && !(|bypass);
  assign ram_wr_addr = {s_queue, wr_slot_reg[s_queue*SLOT_W+:SLOT_W]};

  // ===========================================================================
  // Head update
  // ===========================================================================

  // A fetched word that is not taken in its cycle is kept in the head
  integer i;

  always @(posedge clk) begin
    for (i = 0; i < QUEUES; i = i + 1) begin
      if (bypass[i]) begin
        stage_reg[i] <= s_data;
      end else if (fetch_reg[i] && !pop[i]) begin
        stage_reg[i] <= read_data;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_lost_reg <= {QUEUES{1'b0}};
    end else begin
      for (i = 0; i < QUEUES; i = i + 1) begin
        if (bypass[i]) begin
          stage_lost_reg[i] <= 1'b0;
        end else if (fetch_reg[i] && !pop[i]) begin
          stage_lost_reg[i] <= read_lost;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {QUEUES{1'b0}};
      fetch_reg       <= {QUEUES{1'b0}};
      fetch_addr_reg  <= {ADDR_W{1'b0}};
    end else begin
      stage_valid_reg <= bypass | (stage_valid_reg & ~pop) | (fetch_reg & ~pop);
      fetch_reg       <= read_commit;
      if (|read_commit) begin
        fetch_addr_reg <= ram_rd_addr;
      end
    end
  end

  // ===========================================================================
  // Partition pointers
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_slot_reg <= {(QUEUES * SLOT_W) {1'b0}};
      rd_slot_reg <= {(QUEUES * SLOT_W) {1'b0}};
      stored_reg  <= {(QUEUES * STORED_W) {1'b0}};
    end else begin
      for (i = 0; i < QUEUES; i = i + 1) begin
        if (ram_wr_en && push[i]) begin
          wr_slot_reg[i*SLOT_W+:SLOT_W] <= wr_slot_reg[i*SLOT_W+:SLOT_W] + 1'b1;
        end
        if (read_commit[i]) begin
          rd_slot_reg[i*SLOT_W+:SLOT_W] <= rd_slot_reg[i*SLOT_W+:SLOT_W] + 1'b1;
        end
        if (ram_wr_en && push[i] && !read_commit[i]) begin
          stored_reg[i*STORED_W+:STORED_W] <= stored_reg[i*STORED_W+:STORED_W] + 1'b1;
        end else if (read_commit[i] && !(ram_wr_en && push[i])) begin
          stored_reg[i*STORED_W+:STORED_W] <= stored_reg[i*STORED_W+:STORED_W] - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Codes
  // ===========================================================================

  // Only words that pass through the RAM are coded. The check runs in the
  // cycle the word is offered as the head, so a refill still takes one cycle.
  wire [PAYLOAD_WORDS-1:0] word_single;
  wire [PAYLOAD_WORDS-1:0] word_double;
  wire [       MARK_W-1:0] word_marks;
  wire [        WIDTH-1:0] corrected;
  wire                     control_single;
  wire                     control_double;

  genvar w;
  generate
    for (w = 0; w < PAYLOAD_WORDS; w = w + 1) begin : gen_word
      /* verilator lint_off PINCONNECTEMPTY */
      thb_secded_enc #(
          .DATA_W (WORD_W),
          .CHECK_W(WORD_CHECK_W)
      ) u_enc (
          .data (s_data[w*WORD_W+:WORD_W]),
          .check(ram_wr_data[CHECK_LSB+w*WORD_CHECK_W+:WORD_CHECK_W])
      );

      thb_secded_dec #(
          .DATA_W (WORD_W),
          .CHECK_W(WORD_CHECK_W)
      ) u_dec (
          .data      (ram_rd_data[w*WORD_W+:WORD_W]),
          .check     (ram_rd_data[CHECK_LSB+w*WORD_CHECK_W+:WORD_CHECK_W]),
          .data_out  (corrected[w*WORD_W+:WORD_W]),
          .check_out (),
          .syndrome  (),
          .err_single(word_single[w]),
          .err_double(word_double[w])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end

    // Mark bit of each damaged word
    for (w = 0; w < MARK_W; w = w + 1) begin : gen_mark
      localparam FIRST = w * PAYLOAD_WORDS / MARK_W;
      localparam COUNT = PAYLOAD_WORDS / MARK_W;
      assign word_marks[w] = |word_double[FIRST+:COUNT];
    end
  endgenerate

  /* verilator lint_off PINCONNECTEMPTY */
  thb_secded_enc #(
      .DATA_W (CONTROL_W),
      .CHECK_W(CONTROL_CHECK_W)
  ) u_control_enc (
      .data (s_data[PAYLOAD_W+:CONTROL_W]),
      .check(ram_wr_data[CONTROL_CHECK_LSB+:CONTROL_CHECK_W])
  );

  thb_secded_dec #(
      .DATA_W (CONTROL_W),
      .CHECK_W(CONTROL_CHECK_W)
  ) u_control_dec (
      .data      (ram_rd_data[PAYLOAD_W+:CONTROL_W]),
      .check     (ram_rd_data[CONTROL_CHECK_LSB+:CONTROL_CHECK_W]),
      .data_out  (corrected[PAYLOAD_W+:CONTROL_W]),
      .check_out (),
      .syndrome  (),
      .err_single(control_single),
      .err_double(control_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ram_wr_data[0+:WIDTH] = s_data;

  // A word whose control fields are lost carries every mark
  reg [WIDTH-1:0] marked;

  always @(*) begin
    marked = corrected;
    if (control_double) begin
      marked[MARK_LSB+:MARK_W] = {MARK_W{1'b1}};
    end else begin
      marked[MARK_LSB+:MARK_W] = corrected[MARK_LSB+:MARK_W] | word_marks;
    end
  end

  assign read_data = marked;
  assign read_lost = control_double;

  assign ecc_corrected = (|fetch_reg) && ((|word_single) || control_single);
  assign ecc_payload = (|fetch_reg) && (|word_double);
  assign ecc_control = (|fetch_reg) && control_double;
  assign ecc_row = fetch_addr_reg;

  // ===========================================================================
  // Storage
  // ===========================================================================

  thb_ram_1r1w #(
      .WIDTH (CODED_W),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (read_valid),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

endmodule
