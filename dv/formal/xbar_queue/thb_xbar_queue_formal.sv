// =============================================================================
// thb_xbar_queue_formal.sv
// Formal harness for thb_xbar_shared_queue
// =============================================================================

module thb_xbar_queue_formal #(
    parameter QUEUES          = 2,
    parameter DEPTH           = 2,
    parameter ONE_POP         = 1,
    parameter HOLD            = 0,
    parameter PAYLOAD_WORDS   = 1,
    parameter CONTROL_W       = 4,
    parameter CONTROL_CHECK_W = 4,
    parameter WIDTH           = PAYLOAD_WORDS * 64 + CONTROL_W,
    parameter LAST_BIT        = WIDTH - 1,
    parameter MARK_LSB        = PAYLOAD_WORDS * 64,
    // Longest packet in words, and the bound on a head's wait for a refill
    parameter PACKET          = 2,
    parameter WAIT_LIMIT      = 2,
    // Low bits of each payload word left free, the others held at zero
    parameter FREE_W          = 64,
    parameter QUEUE_W         = (QUEUES > 1) ? $clog2(QUEUES) : 1,
    parameter ADDR_W          = QUEUE_W + ((DEPTH > 1) ? $clog2(DEPTH) : 1)
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_valid,
    input wire [QUEUE_W-1:0] s_queue,
    input wire [  WIDTH-1:0] s_data,
    input wire [ QUEUES-1:0] pop,
    // Any hint, because it only chooses which reads are tried
    input wire [ QUEUES-1:0] hint
);

  localparam OCC_W = $clog2(DEPTH + 1);
  localparam PACKET_W = $clog2(PACKET + 1);
  localparam WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam integer WAIT_LIMIT_VALUE = WAIT_LIMIT;
  localparam integer PACKET_LAST_VALUE = PACKET - 1;
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [63:0] FREE_MASK = (FREE_W >= 64) ? {64{1'b1}} : ((64'd1 << FREE_W) - 64'd1);

  wire [      QUEUES-1:0] head_valid;
  wire [QUEUES*WIDTH-1:0] head_data;
  wire [      QUEUES-1:0] head_lost;
  wire                    ecc_corrected;
  wire                    ecc_payload;
  wire                    ecc_control;
  wire [      ADDR_W-1:0] ecc_row;

  thb_xbar_shared_queue #(
      .WIDTH          (WIDTH),
      .QUEUES         (QUEUES),
      .DEPTH          (DEPTH),
      .ONE_POP        (ONE_POP),
      .HOLD           (HOLD),
      .LAST_BIT       (LAST_BIT),
      .PAYLOAD_WORDS  (PAYLOAD_WORDS),
      .CONTROL_CHECK_W(CONTROL_CHECK_W),
      .MARK_LSB       (MARK_LSB),
      .MARK_W         (1),
      .QUEUE_W        (QUEUE_W),
      .ADDR_W         (ADDR_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_queue      (s_queue),
      .s_data       (s_data),
      .pop          (pop),
      .hint         (hint),
      .head_valid   (head_valid),
      .head_data    (head_data),
      .head_lost    (head_lost),
      .ecc_corrected(ecc_corrected),
      .ecc_payload  (ecc_payload),
      .ecc_control  (ecc_control),
      .ecc_row      (ecc_row)
  );

  // ===========================================================================
  // Occupancy per queue
  // ===========================================================================

  reg started_reg = 1'b0;
  reg [QUEUES*OCC_W-1:0] occupancy_reg;

  integer i;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    for (i = 0; i < QUEUES; i = i + 1) begin
      if (!rst_n) begin
        occupancy_reg[i*OCC_W+:OCC_W] <= {OCC_W{1'b0}};
      end else begin
        occupancy_reg[i*OCC_W+:OCC_W] <= occupancy_reg[i*OCC_W+:OCC_W] +
            (s_valid && (s_queue == i)) - pop[i];
      end
    end
  end

  // ===========================================================================
  // Packets and refill wait
  // ===========================================================================

  // Words pushed into each queue since the last word of a packet, and the
  // cycles the tagged queue's head has been empty while the queue holds words
  reg [QUEUES*PACKET_W-1:0] packet_reg;
  reg [         WAIT_W-1:0] wait_reg;

  always @(posedge clk) begin
    for (i = 0; i < QUEUES; i = i + 1) begin
      if (!rst_n) begin
        packet_reg[i*PACKET_W+:PACKET_W] <= {PACKET_W{1'b0}};
      end else if (s_valid && (s_queue == i)) begin
        packet_reg[i*PACKET_W+:PACKET_W] <= s_data[LAST_BIT] ? {PACKET_W{1'b0}} :
            packet_reg[i*PACKET_W+:PACKET_W] + 1'b1;
      end
    end
    if (!rst_n || tag_valid || (tag_occupancy == {OCC_W{1'b0}})) begin
      wait_reg <= {WAIT_W{1'b0}};
    end else if (wait_reg != WAIT_LIMIT_VALUE) begin
      wait_reg <= wait_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Two tagged words of one queue
  // ===========================================================================

  // The queue and both words are arbitrary. Each word enters that queue at
  // most once, first before second.
  (* anyconst *) reg [QUEUE_W-1:0] tag_queue;
  (* anyconst *) reg [WIDTH-1:0] first_word;
  (* anyconst *) reg [WIDTH-1:0] second_word;

  wire first_out;
  wire first_in;
  wire first_gone;
  wire first_at_head;
  wire [OCC_W-1:0] first_ahead;
  wire second_out;
  wire second_in;
  wire second_gone;
  wire second_at_head;
  wire [OCC_W-1:0] second_ahead;

  wire [OCC_W-1:0] tag_occupancy = occupancy_reg[tag_queue*OCC_W+:OCC_W];
  wire [WIDTH-1:0] tag_head = head_data[tag_queue*WIDTH+:WIDTH];
  wire tag_valid = head_valid[tag_queue];
  wire tag_lost = head_lost[tag_queue];
  wire tag_pop = pop[tag_queue];
  wire tag_push = s_valid && (s_queue == tag_queue);
  wire push_first = tag_push && (s_data == first_word);
  wire push_second = tag_push && (s_data == second_word);

  thb_formal_tag #(
      .COUNT_W(OCC_W)
  ) u_first_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_tag (push_first),
      .pop      (tag_pop),
      .occupancy(tag_occupancy),
      .is_out   (first_out),
      .is_in    (first_in),
      .is_gone  (first_gone),
      .at_head  (first_at_head),
      .ahead_reg(first_ahead)
  );

  thb_formal_tag #(
      .COUNT_W(OCC_W)
  ) u_second_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_tag (push_second),
      .pop      (tag_pop),
      .occupancy(tag_occupancy),
      .is_out   (second_out),
      .is_in    (second_in),
      .is_gone  (second_gone),
      .at_head  (second_at_head),
      .ahead_reg(second_ahead)
  );

  // ===========================================================================
  // Senders and receivers
  // ===========================================================================

  // A push needs a credit of its queue, and a head leaves only when valid.
  // With the read port held per packet, every packet ends within PACKET words.
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    assume (first_word != second_word);
    if (rst_n) begin
      assume (!s_valid || (s_queue < QUEUES));
      for (i = 0; i < PAYLOAD_WORDS; i = i + 1) begin
        assume ((s_data[i*64+:64] & ~FREE_MASK) == 64'd0);
      end
      assume (!s_valid || (occupancy_reg[s_queue*OCC_W+:OCC_W] != DEPTH_VALUE));
      assume ((pop & ~head_valid) == {QUEUES{1'b0}});
      if (ONE_POP != 0) begin
        assume ((pop & (pop - 1'b1)) == {QUEUES{1'b0}});
      end
      if ((HOLD != 0) && s_valid && (packet_reg[s_queue*PACKET_W+:PACKET_W] == PACKET_LAST_VALUE)) begin
        assume (s_data[LAST_BIT]);
      end
      if (push_first) begin
        assume (first_out);
      end
      if (push_second) begin
        assume ((second_out) && (!first_out));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(*) begin
    if (started_reg && rst_n) begin
      // Without injected errors no code error is reported
      a_no_error : assert (!ecc_corrected && !ecc_payload && !ecc_control && !tag_lost);

      // A tagged word is the head once the words ahead of it have left. With
      // the read port shared by several pops a head may wait for its refill.
      a_first_shown :
      assert (!first_at_head || (tag_valid ? (tag_head == first_word) : (ONE_POP == 0)));
      a_second_shown :
      assert (!second_at_head || (tag_valid ? (tag_head == second_word) : (ONE_POP == 0)));
      a_refill_bound : assert (wait_reg < WAIT_LIMIT_VALUE);
      a_head_held : assert (!tag_valid || (tag_occupancy != {OCC_W{1'b0}}));

      // A tagged word leaves once, from the head, and second after first
      a_first_once : assert (!(tag_pop && (tag_head == first_word)) || first_at_head);
      a_second_once : assert (!(tag_pop && (tag_head == second_word)) || second_at_head);
      a_order :
      assert ((second_out) || (first_gone) || ((first_in) && (first_ahead < second_ahead)));
    end
  end

endmodule
