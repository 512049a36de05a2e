// =============================================================================
// thb_l1_array.v
// L1 tag and data arrays with valid walk
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_array (
    input  wire                       clk,
    input  wire                       rst_n,
    // Generation
    input  wire                       flip,
    output wire                       cur_gen,
    output wire                       sweep_done,
    output wire                       init_done,
    // Read, first stage
    input  wire                       rd_en,
    input  wire [  `THB_L1_SET_W-1:0] rd_set,
    input  wire                       rd_chunk,
    // Compare, second stage
    input  wire [  `THB_L1_TAG_W-1:0] cmp_tag,
    input  wire [  `THB_L1_SET_W-1:0] cmp_set,
    output wire [   `THB_L1_WAYS-1:0] cmp_hit,
    output wire [   `THB_L1_WAYS-1:0] cmp_tag_err,
    output reg  [`THB_L1_DATAE_W-1:0] cmp_data,
    // Victim choice
    input  wire [  `THB_L1_SET_W-1:0] victim_set,
    output wire [  `THB_L1_WAY_W-1:0] victim_way,
    // Install
    input  wire                       tag_wr_en,
    input  wire [  `THB_L1_SET_W-1:0] tag_wr_set,
    input  wire [  `THB_L1_WAY_W-1:0] tag_wr_way,
    input  wire [  `THB_L1_TAG_W-1:0] tag_wr_tag,
    // Invalidate
    input  wire                       inv_en,
    input  wire [  `THB_L1_SET_W-1:0] inv_set,
    input  wire [   `THB_L1_WAYS-1:0] inv_ways,
    // Data write
    input  wire                       data_wr_en,
    input  wire [  `THB_L1_SET_W-1:0] data_wr_set,
    input  wire [  `THB_L1_WAY_W-1:0] data_wr_way,
    input  wire                       data_wr_chunk,
    input  wire [    `THB_BEAT_W-1:0] data_wr_data,
    input  wire                       data_wr_keep_parity,
    input  wire [    `THB_MASK_W-1:0] data_wr_parity_in
);

  localparam WAYS = `THB_L1_WAYS;
  localparam SETS = `THB_L1_SETS;
  localparam SET_W = `THB_L1_SET_W;
  localparam TAG_W = `THB_L1_TAG_W;
  localparam TAGE_W = `THB_L1_TAGE_W;
  localparam DATAE_W = `THB_L1_DATAE_W;
  localparam BYTES = `THB_BEAT_BYTES;

  localparam [1:0] WALK_INIT = 2'd0;
  localparam [1:0] WALK_SWEEP = 2'd1;
  localparam [1:0] WALK_IDLE = 2'd2;

  localparam integer LAST_SET_VALUE = SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_VALUE[SET_W-1:0];

  // ===========================================================================
  // Valid and generation bits
  // ===========================================================================

  // Not reset: the walk after reset clears every set before init_done
  reg [         WAYS-1:0] valid_reg      [0:SETS-1];
  reg [         WAYS-1:0] gen_reg        [0:SETS-1];
  reg                     cur_gen_reg;
  reg [              1:0] walk_state_reg;
  reg [        SET_W-1:0] walk_set_reg;
  reg [`THB_L1_WAY_W-1:0] rotate_reg;

  assign cur_gen    = cur_gen_reg;
  assign sweep_done = (walk_state_reg == WALK_IDLE);
  assign init_done  = (walk_state_reg != WALK_INIT);

  // Walk
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_state_reg <= WALK_INIT;
      walk_set_reg   <= {SET_W{1'b0}};
      cur_gen_reg    <= 1'b0;
      rotate_reg     <= {`THB_L1_WAY_W{1'b0}};
    end else begin
      if (tag_wr_en) begin
        rotate_reg <= rotate_reg + 1'b1;
      end
      if (flip) begin
        cur_gen_reg    <= ~cur_gen_reg;
        walk_state_reg <= WALK_SWEEP;
        walk_set_reg   <= {SET_W{1'b0}};
      end else if (walk_state_reg != WALK_IDLE) begin
        walk_set_reg <= walk_set_reg + 1'b1;
        if (walk_set_reg == LAST_SET) begin
          walk_state_reg <= WALK_IDLE;
        end
      end
    end
  end

  // Sweep, invalidate and install, in that order within one cycle
  integer s;
  always @(posedge clk) begin
    for (s = 0; s < SETS; s = s + 1) begin
      if (walk_state_reg == WALK_INIT && walk_set_reg == s[SET_W-1:0]) begin
        valid_reg[s] <= {WAYS{1'b0}};
      end else begin
        valid_reg[s] <= valid_next(s[SET_W-1:0]);
      end
      if (tag_wr_en && tag_wr_set == s[SET_W-1:0]) begin
        gen_reg[s][tag_wr_way] <= cur_gen_reg;
      end
    end
  end

  function [WAYS-1:0] valid_next;
    input [SET_W-1:0] set;
    reg [WAYS-1:0] bits;
    begin
      bits = valid_reg[set];
      if (walk_state_reg == WALK_SWEEP && walk_set_reg == set) begin
        bits = bits & ~(gen_reg[set] ^{WAYS{cur_gen_reg}});
      end
      if (inv_en && inv_set == set) begin
        bits = bits & ~inv_ways;
      end
      if (tag_wr_en && tag_wr_set == set) begin
        bits[tag_wr_way] = 1'b1;
      end
      valid_next = bits;
    end
  endfunction

  // ===========================================================================
  // RAMs, one tag and one data array per way
  // ===========================================================================

  wire [ TAGE_W-1:0] tag_rdata      [0:WAYS-1];
  wire [DATAE_W-1:0] data_rdata     [0:WAYS-1];
  wire               tag_wr_parity;
  wire [  BYTES-1:0] data_wr_parity;

  thb_parity #(
      .WIDTH(TAG_W)
  ) u_tag_parity (
      .data  (tag_wr_tag),
      .parity(tag_wr_parity)
  );

  genvar g;
  generate
    for (g = 0; g < BYTES; g = g + 1) begin : gen_byte_parity
      thb_parity #(
          .WIDTH(8)
      ) u_parity (
          .data  (data_wr_data[8*g+:8]),
          .parity(data_wr_parity[g])
      );
    end

    for (g = 0; g < WAYS; g = g + 1) begin : gen_way
      thb_ram_1r1w #(
          .WIDTH (TAGE_W),
          .DEPTH (SETS),
          .ADDR_W(SET_W)
      ) u_tag_ram (
          .clk    (clk),
          .wr_en  (tag_wr_en && (tag_wr_way == g)),
          .wr_addr(tag_wr_set),
          .wr_data({tag_wr_parity, tag_wr_tag}),
          .rd_en  (rd_en),
          .rd_addr(rd_set),
          .rd_data(tag_rdata[g])
      );

      thb_ram_1r1w #(
          .WIDTH (DATAE_W),
          .DEPTH (`THB_L1_DATA_ROWS),
          .ADDR_W(`THB_L1_DATA_ROW_W)
      ) u_data_ram (
          .clk    (clk),
          .wr_en  (data_wr_en && (data_wr_way == g)),
          .wr_addr({data_wr_set, data_wr_chunk}),
          .wr_data({data_wr_keep_parity ? data_wr_parity_in : data_wr_parity, data_wr_data}),
          .rd_en  (rd_en),
          .rd_addr({rd_set, rd_chunk}),
          .rd_data(data_rdata[g])
      );

      // Compare
      wire line_live = valid_reg[cmp_set][g] && (gen_reg[cmp_set][g] == cur_gen_reg);
      wire parity_bad = ^tag_rdata[g];
      assign cmp_tag_err[g] = line_live && parity_bad;
      assign cmp_hit[g] = line_live && !parity_bad && (tag_rdata[g][TAG_W-1:0] == cmp_tag);
    end
  endgenerate

  // Hit way data
  integer w;
  always @(*) begin
    cmp_data = {DATAE_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      cmp_data = cmp_data | (data_rdata[w] & {DATAE_W{cmp_hit[w]}});
    end
  end

  // ===========================================================================
  // Victim: first free or old-generation way, else the rotating pointer
  // ===========================================================================

  wire [WAYS-1:0] victim_free = ~valid_reg[victim_set] | (gen_reg[victim_set] ^ {WAYS{cur_gen_reg}});
  wire [`THB_L1_WAY_W-1:0] victim_free_index;
  wire victim_free_found;

  thb_prio_enc #(
      .N(WAYS)
  ) u_victim_enc (
      .in   (victim_free),
      .index(victim_free_index),
      .found(victim_free_found)
  );

  assign victim_way = victim_free_found ? victim_free_index : rotate_reg;

endmodule
