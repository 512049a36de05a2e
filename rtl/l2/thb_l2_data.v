// =============================================================================
// thb_l2_data.v
// L2 slice data array with bank scheduler and SECDED
// =============================================================================

`include "thb_defs.vh"

module thb_l2_data #(
    parameter DEST_W      = 16,
    parameter QUEUE_DEPTH = 4,
    parameter SIDE_DEPTH  = 2,
    parameter SET_W       = `THB_L2_SET_W
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // Command
    input  wire                     s_cmd_valid,
    output wire                     s_cmd_ready,
    input  wire                     s_cmd_write,
    input  wire [        SET_W-1:0] s_cmd_set,
    input  wire [`THB_L2_WAY_W-1:0] s_cmd_way,
    input  wire                     s_cmd_half,
    input  wire [  `THB_MASK_W-1:0] s_cmd_mask,
    input  wire [  `THB_BEAT_W-1:0] s_cmd_data,
    input  wire                     s_cmd_pair,
    input  wire [       DEST_W-1:0] s_cmd_dest,
    input  wire                     s_cmd_block,
    input  wire [`THB_POISON_W-1:0] s_cmd_poison,
    // Side queues of whole-block fills, one half per bank
    input  wire                     s_side_write,
    input  wire [              1:0] s_side_bank,
    input  wire [  `THB_BEAT_W-1:0] s_side_data,
    output wire                     side_room,
    // Read data
    output wire                     m_rd_valid,
    output wire [  `THB_BEAT_W-1:0] m_rd_data,
    output wire [       DEST_W-1:0] m_rd_dest,
    output wire                     m_rd_half,
    output wire [`THB_POISON_W-1:0] m_rd_word_single,
    output wire [`THB_POISON_W-1:0] m_rd_word_double,
    // Merge report, with the dest, half and word flags of the read port
    output wire                     m_mrg_valid,
    output wire [  `THB_MASK_W-1:0] m_mrg_mask,
    output wire                     busy
);

  // ===========================================================================
  // Geometry and queue entry
  // ===========================================================================

  localparam BANKS = `THB_L2_DATA_BANKS;
  localparam BANK_W = 2;
  localparam ROW_W = `THB_L2_BANK_ROW_W - `THB_L2_SET_W + SET_W;
  localparam ROWS = `THB_L2_BANK_ROWS >> (`THB_L2_SET_W - SET_W);
  localparam WAY_W = `THB_L2_WAY_W;
  localparam DATA_W = `THB_BEAT_W;
  localparam MASK_W = `THB_MASK_W;
  localparam WORDS = `THB_POISON_W;
  localparam WORD_W = 64;
  localparam BYTE_W = 8;
  localparam WORD_BYTES = WORD_W / BYTE_W;
  localparam CHECK_W = `THB_ECC64_CHECK_W;
  localparam CODED_W = `THB_ECC64_CODED_W;
  localparam CHECKS_W = WORDS * CHECK_W;
  localparam ROW_CODED_W = WORDS * CODED_W;

  localparam E_WRITE = 0;
  localparam E_RMW = 1;
  localparam E_PAIR_FIRST = 2;
  localparam E_PAIR_SECOND = 3;
  localparam E_HALF = 4;
  localparam E_ROW_LSB = 5;
  localparam E_DEST_LSB = E_ROW_LSB + ROW_W;
  localparam E_MASK_LSB = E_DEST_LSB + DEST_W;
  localparam E_DATA_LSB = E_MASK_LSB + MASK_W;
  localparam E_CHECK_LSB = E_DATA_LSB + DATA_W;
  localparam E_POISON_LSB = E_CHECK_LSB + CHECKS_W;
  localparam ENTRY_W = E_POISON_LSB + WORDS;

  localparam [WORDS-1:0] ALL_WORDS = {WORDS{1'b1}};

  // Two check bits are inverted on a word written poisoned, as the merge does
  localparam [CHECK_W-1:0] POISON_FLIP = {{(CHECK_W - 2) {1'b0}}, 2'b11};

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Intake
  wire [           BANK_W-1:0] cmd_bank;
  wire [            ROW_W-1:0] cmd_row;
  wire [            WORDS-1:0] cmd_word_any;
  wire [            WORDS-1:0] cmd_word_all;
  wire                         cmd_rmw;
  wire                         cmd_pair_first;
  wire [         CHECKS_W-1:0] cmd_check;
  wire [         CHECKS_W-1:0] cmd_check_poisoned;
  wire [          ENTRY_W-1:0] cmd_entry;
  wire                         cmd_accept;
  wire                         block_accept;
  reg                          pair_open_reg;

  // Bank queues
  wire [            BANKS-1:0] push;
  wire [            BANKS-1:0] pop;
  wire [            BANKS-1:0] queue_ready;
  wire [            BANKS-1:0] head_valid;
  wire [    BANKS*ENTRY_W-1:0] head_entry;
  wire [            BANKS-1:0] head_write;
  wire [            BANKS-1:0] head_rmw;
  wire [            BANKS-1:0] head_pair_first;
  wire [            BANKS-1:0] head_pair_second;
  wire [      BANKS*ROW_W-1:0] head_row;
  wire [      BANKS*WORDS-1:0] head_full_words;
  wire [BANKS*ROW_CODED_W-1:0] head_coded;
  wire [            BANKS-1:0] partner_incoming;

  // Side queues
  wire [            BANKS-1:0] side_ready;
  wire [            BANKS-1:0] side_valid;
  wire [         CHECKS_W-1:0] side_in_check;

  // Scheduler
  wire [            BANKS-1:0] bank_hold;
  wire [            BANKS-1:0] bank_lock;
  wire [            BANKS-1:0] write_pick;
  wire [            BANKS-1:0] read_pick;
  wire [            BANKS-1:0] second_pick;
  wire [            BANKS-1:0] bank_write;
  wire [      BANKS*WORDS-1:0] bank_write_words;
  wire                         read_issue;
  wire [           BANK_W-1:0] read_bank;
  wire [          ENTRY_W-1:0] read_entry;

  // Read pipeline: issue, RAM read, data out
  reg                          i_valid_reg;
  reg                          i_rmw_reg;
  reg  [           BANK_W-1:0] i_bank_reg;
  reg  [            ROW_W-1:0] i_row_reg;
  reg                          i_half_reg;
  reg  [           DEST_W-1:0] i_dest_reg;
  reg  [            WORDS-1:0] i_cancel_reg;

  reg                          r_valid_reg;
  reg                          r_rmw_reg;
  reg  [           BANK_W-1:0] r_bank_reg;
  reg  [            ROW_W-1:0] r_row_reg;
  reg                          r_half_reg;
  reg  [           DEST_W-1:0] r_dest_reg;
  reg  [            WORDS-1:0] r_cancel_reg;

  reg                          d_valid_reg;
  reg                          d_rmw_reg;
  reg  [           BANK_W-1:0] d_bank_reg;
  reg  [            ROW_W-1:0] d_row_reg;
  reg                          d_half_reg;
  reg  [           DEST_W-1:0] d_dest_reg;
  reg  [            WORDS-1:0] d_cancel_reg;
  reg  [           DATA_W-1:0] d_data_reg;
  reg  [            WORDS-1:0] d_single_reg;
  reg  [            WORDS-1:0] d_double_reg;

  wire                         i_hit;
  wire                         r_hit;
  wire [            WORDS-1:0] r_cancel_next;
  wire [            WORDS-1:0] d_cancel_next;

  // RAM read and check
  wire [BANKS*ROW_CODED_W-1:0] bank_rdata;
  wire [            BANKS-1:0] bank_active;
  wire [      ROW_CODED_W-1:0] r_coded;
  wire [           DATA_W-1:0] r_data;
  wire [            WORDS-1:0] r_single;
  wire [            WORDS-1:0] r_double;

  // Write back from the data-out stage
  wire [            BANKS-1:0] d_write;
  wire [            BANKS-1:0] rmw_done;
  wire [           MASK_W-1:0] d_new_mask;
  wire [           DATA_W-1:0] d_new_data;
  wire [            WORDS-1:0] d_new_poison;
  wire [            WORDS-1:0] d_write_words;
  wire [      ROW_CODED_W-1:0] d_write_coded;

  // ===========================================================================
  // Command intake
  // ===========================================================================

  assign cmd_bank = {s_cmd_way[0], s_cmd_half};
  assign cmd_row  = {s_cmd_set, s_cmd_way[WAY_W-1:1]};

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_cmd_word
      assign cmd_word_any[word] = |s_cmd_mask[word*WORD_BYTES+:WORD_BYTES];
      assign cmd_word_all[word] = &s_cmd_mask[word*WORD_BYTES+:WORD_BYTES];
    end
  endgenerate

  // A write that covers only part of some word goes through read-modify-write
  assign cmd_rmw = s_cmd_write && (|(cmd_word_any & ~cmd_word_all));
  assign cmd_pair_first = !s_cmd_write && s_cmd_pair && !pair_open_reg;

  thb_l2_data_enc #(
      .WORDS  (WORDS),
      .WORD_W (WORD_W),
      .CHECK_W(CHECK_W)
  ) u_cmd_enc (
      .data (s_cmd_data),
      .check(cmd_check)
  );

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_cmd_poison
      assign cmd_check_poisoned[word*CHECK_W+:CHECK_W] = cmd_check[word*CHECK_W+:CHECK_W] ^
          (s_cmd_poison[word] ? POISON_FLIP : {CHECK_W{1'b0}});
    end
  endgenerate

  assign cmd_entry = {
    s_cmd_poison,
    cmd_check_poisoned,
    s_cmd_data,
    s_cmd_mask,
    s_cmd_dest,
    cmd_row,
    s_cmd_half,
    pair_open_reg,
    cmd_pair_first,
    cmd_rmw,
    s_cmd_write
  };

  // A block write enters all four bank queues at once. Its halves were
  // written to the side queues beforehand, so it waits for nothing else.
  assign s_cmd_ready = rst_n && (s_cmd_block ? (&queue_ready) : queue_ready[cmd_bank]);
  assign cmd_accept = s_cmd_valid && s_cmd_ready;
  assign block_accept = cmd_accept && s_cmd_block;

  // The command after the first half of a pair is its second half
  always @(posedge clk) begin
    if (!rst_n) begin
      pair_open_reg <= 1'b0;
    end else if (cmd_accept) begin
      pair_open_reg <= cmd_pair_first;
    end
  end

  // ===========================================================================
  // Side queues
  // ===========================================================================

  // A whole-block fill writes its four halves here, one a cycle, with their
  // check bits, and then sends one block write on the command port
  thb_l2_data_enc #(
      .WORDS  (WORDS),
      .WORD_W (WORD_W),
      .CHECK_W(CHECK_W)
  ) u_side_enc (
      .data (s_side_data),
      .check(side_in_check)
  );

  assign side_room = rst_n && side_ready[s_side_bank];

  // ===========================================================================
  // Bank queues
  // ===========================================================================

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_queue
      localparam [BANK_W-1:0] BANK_ID = bank;
      localparam PARTNER = bank ^ 1;
      localparam HEAD = bank * ENTRY_W;
      // Occupancy is not needed beyond the ready and valid of the queue
      /* verilator lint_off UNUSEDSIGNAL */
      wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
      /* verilator lint_on UNUSEDSIGNAL */

      wire [DATA_W+CHECKS_W-1:0] side_head;
      wire [        ENTRY_W-1:0] block_entry;
      wire [        ENTRY_W-1:0] queue_entry;

      /* verilator lint_off PINCONNECTEMPTY */
      thb_fifo #(
          .WIDTH(DATA_W + CHECKS_W),
          .DEPTH(SIDE_DEPTH)
      ) u_side (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_side_write && (s_side_bank == BANK_ID)),
          .s_ready(side_ready[bank]),
          .s_data ({side_in_check, s_side_data}),
          .m_valid(side_valid[bank]),
          .m_ready(block_accept),
          .m_data (side_head),
          .count  ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign block_entry = {
        {WORDS{1'b0}},
        side_head[DATA_W+:CHECKS_W],
        side_head[0+:DATA_W],
        {MASK_W{1'b1}},
        s_cmd_dest,
        cmd_row,
        BANK_ID[0],
        3'b000,
        1'b1
      };
      assign queue_entry = s_cmd_block ? block_entry : cmd_entry;
      assign push[bank] = cmd_accept && (s_cmd_block || (cmd_bank == BANK_ID));

      thb_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(push[bank]),
          .s_ready(queue_ready[bank]),
          .s_data (queue_entry),
          .m_valid(head_valid[bank]),
          .m_ready(pop[bank]),
          .m_data (head_entry[HEAD+:ENTRY_W]),
          .count  (queue_count)
      );

      // Head fields
      assign head_write[bank] = head_entry[HEAD+E_WRITE];
      assign head_rmw[bank] = head_entry[HEAD+E_RMW];
      assign head_pair_first[bank] = head_entry[HEAD+E_PAIR_FIRST];
      assign head_pair_second[bank] = head_entry[HEAD+E_PAIR_SECOND];
      assign head_row[bank*ROW_W+:ROW_W] = head_entry[HEAD+E_ROW_LSB+:ROW_W];

      for (word = 0; word < WORDS; word = word + 1) begin : gen_head_word
        assign head_full_words[bank*WORDS+word] =
            &head_entry[HEAD+E_MASK_LSB+word*WORD_BYTES+:WORD_BYTES];
        assign head_coded[bank*ROW_CODED_W+word*CODED_W+:CODED_W] = {
          head_entry[HEAD+E_CHECK_LSB+word*CHECK_W+:CHECK_W],
          head_entry[HEAD+E_DATA_LSB+word*WORD_W+:WORD_W]
        };
      end

      // Second half arriving now into an empty partner queue
      assign partner_incoming[bank] = pair_open_reg && push[PARTNER] && !head_valid[PARTNER];

      // A merge keeps its bank from the read until its write is issued
      assign bank_lock[bank] = (i_valid_reg && i_rmw_reg && (i_bank_reg == BANK_ID)) ||
          (r_valid_reg && r_rmw_reg && (r_bank_reg == BANK_ID));
      assign d_write[bank] = d_valid_reg && (d_bank_reg == BANK_ID) &&
          (d_rmw_reg || (|(d_single_reg & ~d_cancel_reg)));
      assign rmw_done[bank] = d_valid_reg && d_rmw_reg && (d_bank_reg == BANK_ID);
      assign bank_hold[bank] = bank_lock[bank] || d_write[bank];

      assign pop[bank] = write_pick[bank] || (read_pick[bank] && !head_rmw[bank]) ||
          second_pick[bank] || rmw_done[bank];

      // Writes picked now, for cancelling older write backs of the same row
      assign bank_write[bank] = write_pick[bank] || (read_pick[bank] && head_rmw[bank]);
      assign bank_write_words[bank*WORDS+:WORDS] = head_rmw[bank] ? ALL_WORDS :
          head_full_words[bank*WORDS+:WORDS];
    end
  endgenerate

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  thb_l2_data_sched #(
      .BANKS (BANKS),
      .BANK_W(BANK_W)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_valid      (head_valid),
      .head_write      (head_write),
      .head_rmw        (head_rmw),
      .head_pair_first (head_pair_first),
      .head_pair_second(head_pair_second),
      .partner_incoming(partner_incoming),
      .bank_hold       (bank_hold),
      .i_valid         (i_valid_reg),
      .i_rmw           (i_rmw_reg),
      .i_bank          (i_bank_reg),
      .r_valid         (r_valid_reg),
      .r_bank          (r_bank_reg),
      .write_pick      (write_pick),
      .read_pick       (read_pick),
      .second_pick     (second_pick),
      .read_issue      (read_issue),
      .read_bank       (read_bank)
  );

  assign read_entry = head_entry[read_bank*ENTRY_W+:ENTRY_W];

  // ===========================================================================
  // Banks
  // ===========================================================================

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
      wire                   issue_read;
      wire [      WORDS-1:0] issue_words;
      wire [      ROW_W-1:0] issue_row;
      wire [ROW_CODED_W-1:0] issue_wdata;

      // A write back from the data-out stage takes the bank first
      assign issue_read = read_pick[bank] || second_pick[bank];
      assign issue_words = d_write[bank] ? d_write_words :
          (write_pick[bank] ? head_full_words[bank*WORDS+:WORDS] : {WORDS{1'b0}});
      assign issue_row = d_write[bank] ? d_row_reg : head_row[bank*ROW_W+:ROW_W];
      assign issue_wdata = d_write[bank] ? d_write_coded :
          head_coded[bank*ROW_CODED_W+:ROW_CODED_W];

      thb_l2_data_bank #(
          .ROWS   (ROWS),
          .ROW_W  (ROW_W),
          .WORDS  (WORDS),
          .CODED_W(CODED_W)
      ) u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .issue_read (issue_read),
          .issue_words(issue_words),
          .issue_row  (issue_row),
          .issue_wdata(issue_wdata),
          .rdata      (bank_rdata[bank*ROW_CODED_W+:ROW_CODED_W]),
          .active     (bank_active[bank])
      );
    end
  endgenerate

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  // Write-back cancel on a later write to the same row
  assign i_hit = i_valid_reg && bank_write[i_bank_reg] &&
      (head_row[i_bank_reg*ROW_W+:ROW_W] == i_row_reg);
  assign r_hit = r_valid_reg && bank_write[r_bank_reg] &&
      (head_row[r_bank_reg*ROW_W+:ROW_W] == r_row_reg);
  assign r_cancel_next = i_cancel_reg |
      (i_hit ? bank_write_words[i_bank_reg*WORDS+:WORDS] : {WORDS{1'b0}});
  assign d_cancel_next = r_cancel_reg |
      (r_hit ? bank_write_words[r_bank_reg*WORDS+:WORDS] : {WORDS{1'b0}});

  // Check and correct
  assign r_coded = bank_rdata[r_bank_reg*ROW_CODED_W+:ROW_CODED_W];

  thb_l2_data_dec #(
      .WORDS  (WORDS),
      .WORD_W (WORD_W),
      .CHECK_W(CHECK_W),
      .CODED_W(CODED_W)
  ) u_dec (
      .coded     (r_coded),
      .data      (r_data),
      .err_single(r_single),
      .err_double(r_double)
  );

  // Stage valids
  always @(posedge clk) begin
    if (!rst_n) begin
      i_valid_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
    end else begin
      i_valid_reg <= read_issue;
      r_valid_reg <= i_valid_reg;
      d_valid_reg <= r_valid_reg;
    end
  end

  // Stage payloads
  always @(posedge clk) begin
    if (read_issue) begin
      i_rmw_reg    <= read_entry[E_RMW];
      i_bank_reg   <= read_bank;
      i_row_reg    <= read_entry[E_ROW_LSB+:ROW_W];
      i_half_reg   <= read_entry[E_HALF];
      i_dest_reg   <= read_entry[E_DEST_LSB+:DEST_W];
      i_cancel_reg <= {WORDS{1'b0}};
    end

    if (i_valid_reg) begin
      r_rmw_reg    <= i_rmw_reg;
      r_bank_reg   <= i_bank_reg;
      r_row_reg    <= i_row_reg;
      r_half_reg   <= i_half_reg;
      r_dest_reg   <= i_dest_reg;
      r_cancel_reg <= r_cancel_next;
    end

    if (r_valid_reg) begin
      d_rmw_reg    <= r_rmw_reg;
      d_bank_reg   <= r_bank_reg;
      d_row_reg    <= r_row_reg;
      d_half_reg   <= r_half_reg;
      d_dest_reg   <= r_dest_reg;
      d_cancel_reg <= d_cancel_next;
      d_data_reg   <= r_data;
      d_single_reg <= r_single;
      d_double_reg <= r_double;
    end
  end

  // ===========================================================================
  // Merge and write back
  // ===========================================================================

  // A merge still sits at the head of its bank queue, so its bytes come from there
  assign d_new_mask   = head_entry[d_bank_reg*ENTRY_W+E_MASK_LSB+:MASK_W];
  assign d_new_data   = head_entry[d_bank_reg*ENTRY_W+E_DATA_LSB+:DATA_W];
  assign d_new_poison = head_entry[d_bank_reg*ENTRY_W+E_POISON_LSB+:WORDS];

  thb_l2_data_merge #(
      .WORDS  (WORDS),
      .WORD_W (WORD_W),
      .CHECK_W(CHECK_W),
      .CODED_W(CODED_W),
      .BYTE_W (BYTE_W)
  ) u_merge (
      .rmw        (d_rmw_reg),
      .read_data  (d_data_reg),
      .read_single(d_single_reg),
      .read_double(d_double_reg),
      .cancel     (d_cancel_reg),
      .new_mask   (d_new_mask),
      .new_data   (d_new_data),
      .new_poison (d_new_poison),
      .write_words(d_write_words),
      .write_coded(d_write_coded)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign m_rd_valid = rst_n && d_valid_reg && !d_rmw_reg;
  assign m_rd_data = d_data_reg;
  assign m_rd_dest = d_dest_reg;
  assign m_rd_half = d_half_reg;
  assign m_rd_word_single = d_single_reg;
  assign m_rd_word_double = d_double_reg;

  // A merge has no read beat, so its check results leave on the read port's
  // fields with their own valid
  assign m_mrg_valid = rst_n && d_valid_reg && d_rmw_reg;
  assign m_mrg_mask = d_new_mask;

  assign busy = (|head_valid) || i_valid_reg || r_valid_reg || d_valid_reg || (|bank_active);

  // Side queue heads are checked by the bound checker only
  wire unused_ok;
  assign unused_ok = &{1'b0, side_valid};

endmodule
