// =============================================================================
// thb_l2_quar.v
// Quarantine table of one L2 slice
// =============================================================================

`include "thb_defs.vh"

module thb_l2_quar #(
    parameter ENTRIES = 16,
    parameter ENTRY_W = 35
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Write-back buffer writes, marking entries that hold a managed block
    input  wire                       s_wbb_wr_valid,
    input  wire [  `THB_L2_WBB_W-1:0] s_wbb_wr_id,
    input  wire                       s_wbb_wr_managed,
    // Memory write completions
    input  wire                       s_wdone_valid,
    input  wire [  `THB_L2_WBB_W-1:0] s_wdone_id,
    input  wire [    `THB_ADDR_W-1:0] s_wdone_addr,
    input  wire                       s_wdone_err,
    // Set entries from the tag pipeline
    input  wire                       s_set_valid,
    input  wire [    `THB_ADDR_W-1:0] s_set_addr,
    // Line of an AXI5 atomic that timed out or of a lost metadata line
    input  wire                       s_lost_valid,
    output wire                       s_lost_ready,
    input  wire [    `THB_ADDR_W-1:0] s_lost_addr,
    // Lookup of a memory read
    input  wire [    `THB_ADDR_W-1:0] look_addr,
    output wire                       look_hit,
    // Lookup of a write or atomic in the tag pipeline
    input  wire [    `THB_ADDR_W-1:0] look_req_addr,
    output wire                       look_req_hit,
    output wire                       look_req_set_hit,
    // Table towards the RAS unit
    output wire [        ENTRIES-1:0] m_quar_valid,
    output wire                       m_quar_whole,
    output wire [ENTRIES*ENTRY_W-1:0] m_quar_entry,
    input  wire                       s_clear_valid,
    input  wire [        ENTRIES-1:0] s_clear_entries,
    input  wire                       s_clear_whole,
    // Overflow event
    output wire                       m_evt_valid,
    output wire [     `THB_EVT_W-1:0] m_evt_data
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam ADDR_W = `THB_ADDR_W;
  localparam WBB_ENTRIES = 1 << `THB_L2_WBB_W;
  localparam INDEX_W = $clog2(ENTRIES);

  // Entry: address bits 39:7, whole block, set
  localparam E_SET = 0;
  localparam E_BLOCK = 1;
  localparam E_ADDR_LSB = 2;
  localparam LINE_LSB = 7;
  localparam LINE_W = ADDR_W - LINE_LSB;
  localparam SET_OFFSET = `THB_L2_SET_LSB - LINE_LSB;
  localparam SET_W = `THB_L2_SET_W;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  reg     [WBB_ENTRIES-1:0] managed_reg;
  reg     [    ENTRIES-1:0] valid_reg;
  reg     [    ENTRY_W-1:0] entry_reg     [0:ENTRIES-1];
  reg                       whole_reg;
  reg                       evt_valid_reg;
  reg     [     ADDR_W-1:0] evt_addr_reg;

  wire                      line_valid;
  wire    [    ENTRY_W-1:0] line_entry;
  wire    [    ENTRY_W-1:0] set_entry;
  reg     [    ENTRIES-1:0] line_same;
  reg     [    ENTRIES-1:0] set_same;
  reg     [    ENTRIES-1:0] look_match;
  reg     [    ENTRIES-1:0] req_match;
  reg     [    ENTRIES-1:0] req_set_match;
  wire                      line_insert;
  wire                      set_insert;
  wire    [    INDEX_W-1:0] low_free;
  wire                      low_found;
  wire    [    INDEX_W-1:0] high_free;
  wire                      high_found;
  wire    [    ENTRIES-1:0] free_reversed;
  wire    [    INDEX_W-1:0] high_reversed;
  wire                      line_fits;
  wire                      set_fits;
  wire                      overflow;
  wire    [    ENTRIES-1:0] clear_mask;
  wire    [    ENTRIES-1:0] free_mask;

  integer                   index;

  // ===========================================================================
  // New entries
  // ===========================================================================

  // The whole block is taken when the failed write held a managed block,
  // because its two lines are stored together.
  always @(posedge clk) begin
    if (!rst_n) begin
      managed_reg <= {WBB_ENTRIES{1'b0}};
    end else if (s_wbb_wr_valid) begin
      managed_reg[s_wbb_wr_id] <= s_wbb_wr_managed;
    end
  end

  // A lost line waits in a register and takes the line port in a cycle
  // without a failed write. The lookups match the register as well, so the
  // line is quarantined from the cycle after it is accepted.
  reg               lost_valid_reg;
  reg  [ADDR_W-1:0] lost_addr_reg;
  wire              write_fail;
  wire              lost_turn;
  wire [ADDR_W-1:0] line_addr;

  assign write_fail = s_wdone_valid && s_wdone_err;
  assign lost_turn = lost_valid_reg && !write_fail;
  assign s_lost_ready = !lost_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_valid_reg <= 1'b0;
    end else if (s_lost_valid && s_lost_ready) begin
      lost_valid_reg <= 1'b1;
    end else if (lost_turn) begin
      lost_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_lost_valid && s_lost_ready) begin
      lost_addr_reg <= s_lost_addr;
    end
  end

  assign line_valid = write_fail || lost_turn;
  assign line_addr  = write_fail ? s_wdone_addr : lost_addr_reg;
  assign line_entry = {line_addr[ADDR_W-1:LINE_LSB], write_fail && managed_reg[s_wdone_id], 1'b0};
  assign set_entry  = {s_set_addr[ADDR_W-1:LINE_LSB], 1'b0, 1'b1};

  function automatic entry_covers;
    input [ENTRY_W-1:0] entry;
    input [LINE_W-1:0] line;
    begin
      if (entry[E_SET]) begin
        entry_covers = (entry[E_ADDR_LSB+SET_OFFSET+:SET_W] == line[SET_OFFSET+:SET_W]);
      end else if (entry[E_BLOCK]) begin
        entry_covers = (entry[ENTRY_W-1:E_ADDR_LSB+1] == line[LINE_W-1:1]);
      end else begin
        entry_covers = (entry[ENTRY_W-1:E_ADDR_LSB] == line);
      end
    end
  endfunction

  // An entry already held is not taken twice. One cleared in this cycle does
  // not count, so a failure reported with the clear is kept.
  always @(*) begin
    for (index = 0; index < ENTRIES; index = index + 1) begin
      line_same[index] = valid_reg[index] && !clear_mask[index] && !entry_reg[index][E_SET] &&
          (entry_reg[index][E_BLOCK] || !line_entry[E_BLOCK]) &&
          entry_covers(entry_reg[index], line_addr[ADDR_W-1:LINE_LSB]);
      set_same[index] = valid_reg[index] && !clear_mask[index] && entry_reg[index][E_SET] &&
          entry_covers(entry_reg[index], s_set_addr[ADDR_W-1:LINE_LSB]);
    end
  end

  assign line_insert = line_valid && (line_same == {ENTRIES{1'b0}});
  assign set_insert  = s_set_valid && (set_same == {ENTRIES{1'b0}});

  // Free slots: the line port takes the lowest, the set port the highest.
  // A slot cleared in this cycle is free, so a full table with a clear
  // keeps the new entry.
  assign free_mask   = ~valid_reg | clear_mask;

  thb_prio_enc #(
      .N      (ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_low (
      .in   (free_mask),
      .index(low_free),
      .found(low_found)
  );

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : gen_reverse
      assign free_reversed[g] = free_mask[ENTRIES-1-g];
    end
  endgenerate

  thb_prio_enc #(
      .N      (ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_high (
      .in   (free_reversed),
      .index(high_reversed),
      .found(high_found)
  );

  assign high_free = ~high_reversed;
  assign line_fits = low_found;
  assign set_fits = high_found && !(line_insert && (low_free == high_free));
  assign overflow = (line_insert && !line_fits) || (set_insert && !set_fits);

  // ===========================================================================
  // Table
  // ===========================================================================

  assign clear_mask = s_clear_valid ? (s_clear_whole ? {ENTRIES{1'b1}} : s_clear_entries) :
      {ENTRIES{1'b0}};

  // A clear applies to the table before this cycle's new entries
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      whole_reg <= 1'b0;
    end else begin
      for (index = 0; index < ENTRIES; index = index + 1) begin
        if ((line_insert && line_fits && (low_free == index[INDEX_W-1:0])) ||
            (set_insert && set_fits && (high_free == index[INDEX_W-1:0]))) begin
          valid_reg[index] <= 1'b1;
        end else if (clear_mask[index]) begin
          valid_reg[index] <= 1'b0;
        end
      end
      if (overflow) begin
        whole_reg <= 1'b1;
      end else if (s_clear_valid && s_clear_whole) begin
        whole_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < ENTRIES; index = index + 1) begin
      if (line_insert && line_fits && (low_free == index[INDEX_W-1:0])) begin
        entry_reg[index] <= line_entry;
      end else if (set_insert && set_fits && (high_free == index[INDEX_W-1:0])) begin
        entry_reg[index] <= set_entry;
      end
    end
  end

  // ===========================================================================
  // Lookup
  // ===========================================================================

  always @(*) begin
    for (index = 0; index < ENTRIES; index = index + 1) begin
      look_match[index] = valid_reg[index] &&
          entry_covers(entry_reg[index], look_addr[ADDR_W-1:LINE_LSB]);
    end
  end

  wire lost_look_hit;
  wire lost_req_hit;

  assign lost_look_hit = lost_valid_reg &&
      (lost_addr_reg[ADDR_W-1:LINE_LSB] == look_addr[ADDR_W-1:LINE_LSB]);
  assign look_hit = whole_reg || (look_match != {ENTRIES{1'b0}}) || lost_look_hit;

  // Writes and atomics fail on line and block entries only. A set entry
  // stands for lines lost from the cache, which a write may replace.
  always @(*) begin
    for (index = 0; index < ENTRIES; index = index + 1) begin
      req_match[index] = valid_reg[index] && !entry_reg[index][E_SET] &&
          entry_covers(entry_reg[index], look_req_addr[ADDR_W-1:LINE_LSB]);
    end
  end

  assign lost_req_hit = lost_valid_reg &&
      (lost_addr_reg[ADDR_W-1:LINE_LSB] == look_req_addr[ADDR_W-1:LINE_LSB]);
  assign look_req_hit = whole_reg || (req_match != {ENTRIES{1'b0}}) || lost_req_hit;

  // A miss to a quarantined set must not take a way, because a way dropped
  // by the tag error may still belong to a tracker
  always @(*) begin
    for (index = 0; index < ENTRIES; index = index + 1) begin
      req_set_match[index] = valid_reg[index] && entry_reg[index][E_SET] &&
          entry_covers(entry_reg[index], look_req_addr[ADDR_W-1:LINE_LSB]);
    end
  end

  assign look_req_set_hit = whole_reg || (req_set_match != {ENTRIES{1'b0}});

  // ===========================================================================
  // Overflow event
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= 1'b0;
    end else begin
      evt_valid_reg <= overflow && !whole_reg;
    end
  end

  always @(posedge clk) begin
    if (overflow) begin
      evt_addr_reg <= (line_insert && !line_fits) ? line_addr : s_set_addr;
    end
  end

  assign m_evt_valid = evt_valid_reg;
  assign m_evt_data = {
    {(`THB_EVT_SYN_MSB - `THB_EVT_SYN_LSB + 1) {1'b0}},
    evt_addr_reg,
    `THB_EVT_QUARANTINE,
    `THB_EVT_SEV_UNCORRECTED
  };

  // ===========================================================================
  // RAS view
  // ===========================================================================

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : gen_view
      assign m_quar_entry[g*ENTRY_W+:ENTRY_W] = valid_reg[g] ? entry_reg[g] : {ENTRY_W{1'b0}};
    end
  endgenerate

  assign m_quar_valid = valid_reg;
  assign m_quar_whole = whole_reg;

  wire unused_ok;
  assign unused_ok = &{1'b0, look_addr[LINE_LSB-1:0], look_req_addr[LINE_LSB-1:0]};

endmodule
