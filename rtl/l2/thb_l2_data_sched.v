// =============================================================================
// thb_l2_data_sched.v
// Bank scheduler for the data array
// =============================================================================

module thb_l2_data_sched #(
    parameter BANKS  = 4,
    parameter BANK_W = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [ BANKS-1:0] head_valid,
    input  wire [ BANKS-1:0] head_write,
    input  wire [ BANKS-1:0] head_rmw,
    input  wire [ BANKS-1:0] head_pair_first,
    input  wire [ BANKS-1:0] head_pair_second,
    input  wire [ BANKS-1:0] partner_incoming,
    input  wire [ BANKS-1:0] bank_hold,
    input  wire              i_valid,
    input  wire              i_rmw,
    input  wire [BANK_W-1:0] i_bank,
    input  wire              r_valid,
    input  wire [BANK_W-1:0] r_bank,
    output wire [ BANKS-1:0] write_pick,
    output wire [ BANKS-1:0] read_pick,
    output wire [ BANKS-1:0] second_pick,
    output wire              read_issue,
    output wire [BANK_W-1:0] read_bank
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Second half of a pair, forced in the cycle after its first
  reg               second_valid_reg;
  reg  [BANK_W-1:0] second_bank_reg;
  wire              second_valid_next;
  wire [BANK_W-1:0] second_bank_next;

  wire [ BANKS-1:0] read_req;
  wire [ BANKS-1:0] grant;
  wire [BANK_W-1:0] grant_index;
  wire              grant_valid;

  // ===========================================================================
  // Per-bank requests
  // ===========================================================================

  // The halves of a line sit in banks that differ only in bit 0, so the
  // partner of bank b is b ^ 1.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
      localparam PARTNER = bank ^ 1;
      wire reserved;
      wire bank_free;
      wire partner_ready;
      wire partner_clear;
      wire read_kind;

      assign reserved = second_valid_reg && (second_bank_reg == bank);
      assign bank_free = !bank_hold[bank] && !reserved;

      // Partner bank must hold the second half now or take it this cycle
      assign partner_ready = (head_valid[PARTNER] && head_pair_second[PARTNER]) ||
          partner_incoming[bank];

      // Next cycle the partner bank belongs to the second half. Any write
      // back from the operation now in the read stage would land on that same
      // cycle, so the pair waits while that operation uses the partner bank.
      assign partner_clear = !(r_valid && (r_bank == PARTNER)) &&
          !(i_valid && i_rmw && (i_bank == PARTNER));

      assign read_kind = head_rmw[bank] || (!head_write[bank] && !head_pair_second[bank] &&
          (!head_pair_first[bank] || (partner_ready && partner_clear)));

      assign read_req[bank] = !second_valid_reg && head_valid[bank] && bank_free && read_kind;
      assign write_pick[bank] = head_valid[bank] && bank_free && head_write[bank] &&
          !head_rmw[bank];
      assign second_pick[bank] = reserved;
    end
  endgenerate

  // ===========================================================================
  // Read slot, one a cycle
  // ===========================================================================

  thb_rr_arb #(
      .N      (BANKS),
      .INDEX_W(BANK_W)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (read_req),
      .advance    (1'b1),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign read_pick = grant;
  assign read_issue = grant_valid || second_valid_reg;
  assign read_bank = second_valid_reg ? second_bank_reg : grant_index;

  // Pair state
  assign second_valid_next = |(grant & head_pair_first);
  assign second_bank_next = grant_index ^ {{(BANK_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      second_valid_reg <= 1'b0;
    end else begin
      second_valid_reg <= second_valid_next;
    end
  end

  always @(posedge clk) begin
    if (second_valid_next) begin
      second_bank_reg <= second_bank_next;
    end
  end

endmodule
