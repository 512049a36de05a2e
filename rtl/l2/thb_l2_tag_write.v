// =============================================================================
// thb_l2_tag_write.v
// Tag write stage, write history and error events
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag_write (
    input  wire                                               clk,
    input  wire                                               rst_n,
    // C stage
    input  wire                                               c_rd,
    input  wire [                          `THB_L2_SET_W-1:0] c_set,
    input  wire [           `THB_L2_WAYS*`THB_TE_CODED_W-1:0] c_row_reg,
    input  wire [`THB_L2_SETWORD_W+`THB_L2_SETWORD_CHECK-1:0] c_word_reg,
    output wire                                               c_double,
    output wire                                               c_err,
    output wire [                                        7:0] c_first_syn,
    output wire [                           `THB_L2_WAYS-1:0] c_from_ram,
    output wire [                 `THB_L2_WAYS*`THB_TE_W-1:0] c_row,
    output wire [                      `THB_L2_SETWORD_W-1:0] c_word,
    output wire                                               c_word_from_ram,
    output wire [                           `THB_L2_WAYS-1:0] c_double_way,
    output wire                                               c_word_double,
    // D stage
    input  wire [                          `THB_L2_SET_W-1:0] d_set,
    input  wire [                 `THB_L2_WAYS*`THB_TE_W-1:0] d_row_reg,
    input  wire [                      `THB_L2_SETWORD_W-1:0] d_word_reg,
    output reg  [                 `THB_L2_WAYS*`THB_TE_W-1:0] d_row,
    output reg  [                      `THB_L2_SETWORD_W-1:0] d_word,
    input  wire                                               d_double_reg,
    input  wire [                           `THB_L2_WAYS-1:0] d_double_way_reg,
    input  wire                                               d_word_double_reg,
    input  wire [                                        7:0] d_syn_reg,
    input  wire [                 `THB_L2_WAYS*`THB_TE_W-1:0] dec_row_new,
    input  wire [                           `THB_L2_WAYS-1:0] dec_row_we,
    input  wire [                      `THB_L2_SETWORD_W-1:0] dec_word_new,
    input  wire                                               dec_word_we,
    input  wire                                               decided,
    input  wire                                               kill_err,
    input  wire                                               respin_now,
    // W stage and tag RAM write
    input  wire                                               init_done_reg,
    input  wire [                            `THB_L2_SET_W:0] init_ptr_reg,
    output reg                                                w_valid_reg,
    output reg  [                          `THB_L2_SET_W-1:0] w_set_reg,
    output reg  [                           `THB_L2_WAYS-1:0] w_way_en_reg,
    output wire [           `THB_L2_WAYS*`THB_TE_CODED_W-1:0] ram_wr_row,
    output wire [                          `THB_L2_SET_W-1:0] ram_wr_set,
    output wire [                           `THB_L2_WAYS-1:0] ram_wr_way_en,
    output wire [`THB_L2_SETWORD_W+`THB_L2_SETWORD_CHECK-1:0] ram_wr_word,
    output wire                                               ram_wr_word_en,
    output wire                                               ram_write_fire,
    output wire [                          `THB_L2_SET_W-1:0] ram_write_set,
    // Error events
    output wire [                             `THB_EVT_W-1:0] m_evt_data,
    output wire                                               m_evt_valid
);

  localparam WAYS = `THB_L2_WAYS;
  localparam SET_W = `THB_L2_SET_W;
  localparam TE_W = `THB_TE_W;
  localparam CHECK_W = `THB_TE_CHECK_W;
  localparam CODED_W = `THB_TE_CODED_W;
  localparam SW_W = `THB_L2_SETWORD_W;
  localparam SW_CHECK_W = `THB_L2_SETWORD_CHECK;
  localparam ROW_W = WAYS * TE_W;

  integer way;
  genvar g;

  // ===========================================================================
  // Write history
  // ===========================================================================

  reg [ROW_W-1:0] w_row_reg;
  reg             w_word_en_reg;
  reg [ SW_W-1:0] w_word_reg;
  reg             h1_valid_reg;
  reg [SET_W-1:0] h1_set_reg;
  reg [ WAYS-1:0] h1_way_en_reg;
  reg [ROW_W-1:0] h1_row_reg;
  reg             h1_word_en_reg;
  reg [ SW_W-1:0] h1_word_reg;
  reg             h2_valid_reg;
  reg [SET_W-1:0] h2_set_reg;
  reg [ WAYS-1:0] h2_way_en_reg;
  reg [ROW_W-1:0] h2_row_reg;
  reg             h2_word_en_reg;
  reg [ SW_W-1:0] h2_word_reg;
  reg [   WAYS:0] d_bypass_reg;

  // ===========================================================================
  // C: check and row bypass
  // ===========================================================================

  thb_l2_tag_check u_check (
      .c_rd           (c_rd),
      .c_row_reg      (c_row_reg),
      .c_set          (c_set),
      .c_word_reg     (c_word_reg),
      .h1_row_reg     (h1_row_reg),
      .h1_set_reg     (h1_set_reg),
      .h1_valid_reg   (h1_valid_reg),
      .h1_way_en_reg  (h1_way_en_reg),
      .h1_word_en_reg (h1_word_en_reg),
      .h1_word_reg    (h1_word_reg),
      .h2_row_reg     (h2_row_reg),
      .h2_set_reg     (h2_set_reg),
      .h2_valid_reg   (h2_valid_reg),
      .h2_way_en_reg  (h2_way_en_reg),
      .h2_word_en_reg (h2_word_en_reg),
      .h2_word_reg    (h2_word_reg),
      .w_row_reg      (w_row_reg),
      .w_set_reg      (w_set_reg),
      .w_valid_reg    (w_valid_reg),
      .w_way_en_reg   (w_way_en_reg),
      .w_word_en_reg  (w_word_en_reg),
      .w_word_reg     (w_word_reg),
      .c_double       (c_double),
      .c_err          (c_err),
      .c_first_syn    (c_first_syn),
      .c_from_ram     (c_from_ram),
      .c_row          (c_row),
      .c_word         (c_word),
      .c_word_from_ram(c_word_from_ram),
      .c_double_way   (c_double_way),
      .c_word_double  (c_word_double)
  );

  // ===========================================================================
  // D: row bypass
  // ===========================================================================

  // The bypass selects are kept registers of this stage, so no valid flag or
  // write enable gates them
  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      d_row[way*TE_W+:TE_W] = d_bypass_reg[way] ?
          w_row_reg[way*TE_W+:TE_W] : d_row_reg[way*TE_W+:TE_W];
    end
    d_word = d_bypass_reg[WAYS] ? w_word_reg : d_word_reg;
  end

  // ===========================================================================
  // W: tag write
  // ===========================================================================

  wire [ WAYS-1:0] w_way_en_next;
  wire             w_word_en_next;
  wire [ROW_W-1:0] w_row_next;
  wire [ SW_W-1:0] w_word_next;

  // A killed operation writes back its corrected row. An entry or set word
  // with a double-bit error is written as zero instead, because the decoder's
  // output for it may name another line.
  reg  [   WAYS:0] kill_bypass_reg;
  reg  [ROW_W-1:0] kill_row;
  reg  [ SW_W-1:0] kill_word;

  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      kill_row[way*TE_W+:TE_W] = (d_double_way_reg[way] &&
          !kill_bypass_reg[way]) ?
          {TE_W{1'b0}} : d_row[way*TE_W+:TE_W];
    end
    kill_word = (d_word_double_reg && !kill_bypass_reg[WAYS]) ? {SW_W{1'b0}} : d_word;
  end

  assign w_way_en_next = kill_err ? {WAYS{1'b1}} :
      ((decided || respin_now) ? dec_row_we : {WAYS{1'b0}});
  assign w_word_en_next = kill_err ? 1'b1 : (decided && dec_word_we);
  assign w_row_next = kill_err ? kill_row : dec_row_new;
  assign w_word_next = kill_err ? kill_word : dec_word_new;

  // Bypass selects of the next D stage. The operation now in C is in D when
  // this write is in W, so its set match is folded with the write enables
  // here and each select of the D stage's row bypass is one register. Each
  // way and the set word have a kept copy, and the kill row a second one, so
  // the selects share no fanout tree with the write enables.
  wire [WAYS:0] bypass_next;

  assign bypass_next = {w_word_en_next, w_way_en_next} & {(WAYS + 1) {c_set == d_set}};

  generate
    for (g = 0; g <= WAYS; g = g + 1) begin : g_bypass
      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) begin
          d_bypass_reg[g]    <= 1'b0;
          kill_bypass_reg[g] <= 1'b0;
        end else begin
          d_bypass_reg[g]    <= bypass_next[g];
          kill_bypass_reg[g] <= bypass_next[g];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg  <= 1'b0;
      h1_valid_reg <= 1'b0;
      h2_valid_reg <= 1'b0;
    end else begin
      w_valid_reg  <= (w_way_en_next != {WAYS{1'b0}}) || w_word_en_next;
      h1_valid_reg <= w_valid_reg;
      h2_valid_reg <= h1_valid_reg;
    end
  end

  always @(posedge clk) begin
    w_set_reg      <= d_set;
    w_way_en_reg   <= w_way_en_next;
    w_row_reg      <= w_row_next;
    w_word_en_reg  <= w_word_en_next;
    w_word_reg     <= w_word_next;
    h1_set_reg     <= w_set_reg;
    h1_way_en_reg  <= w_way_en_reg;
    h1_row_reg     <= w_row_reg;
    h1_word_en_reg <= w_word_en_reg;
    h1_word_reg    <= w_word_reg;
    h2_set_reg     <= h1_set_reg;
    h2_way_en_reg  <= h1_way_en_reg;
    h2_row_reg     <= h1_row_reg;
    h2_word_en_reg <= h1_word_en_reg;
    h2_word_reg    <= h1_word_reg;
  end

  // Encode the written entries
  wire [WAYS*CODED_W-1:0] w_coded;
  wire [  SW_CHECK_W-1:0] w_word_check;

  generate
    for (g = 0; g < WAYS; g = g + 1) begin : gen_encode
      thb_secded_enc #(
          .DATA_W (TE_W),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data (w_row_reg[g*TE_W+:TE_W]),
          .check(w_coded[g*CODED_W+TE_W+:CHECK_W])
      );
      assign w_coded[g*CODED_W+:TE_W] = w_row_reg[g*TE_W+:TE_W];
    end
  endgenerate

  thb_secded_enc #(
      .DATA_W (SW_W),
      .CHECK_W(SW_CHECK_W)
  ) u_word_enc (
      .data (w_word_reg),
      .check(w_word_check)
  );

  // The initialization walk writes zero entries, whose code is zero
  assign ram_wr_way_en = init_done_reg ? (w_valid_reg ? w_way_en_reg : {WAYS{1'b0}}) : {WAYS{1'b1}};
  assign ram_wr_word_en = init_done_reg ? (w_valid_reg && w_word_en_reg) : 1'b1;
  assign ram_wr_set = init_done_reg ? w_set_reg : init_ptr_reg[SET_W-1:0];
  assign ram_wr_row = init_done_reg ? w_coded : {WAYS * CODED_W{1'b0}};
  assign ram_wr_word = init_done_reg ? {w_word_check, w_word_reg} : {(SW_W + SW_CHECK_W) {1'b0}};
  assign ram_write_fire = init_done_reg && w_valid_reg && (w_way_en_reg != {WAYS{1'b0}});
  assign ram_write_set = w_set_reg;

  // ===========================================================================
  // Error events
  // ===========================================================================

  reg                  evt_valid_reg;
  reg [`THB_EVT_W-1:0] evt_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= 1'b0;
    end else begin
      evt_valid_reg <= kill_err;
    end
  end

  always @(posedge clk) begin
    if (kill_err) begin
      evt_data_reg <= {
        d_syn_reg,
        {(`THB_ADDR_W - SET_W - `THB_L2_SET_LSB) {1'b0}},
        d_set,
        {`THB_L2_SET_LSB{1'b0}},
        `THB_EVT_L2_TAG,
        d_double_reg ? `THB_EVT_SEV_UNCORRECTED : `THB_EVT_SEV_CORRECTED
      };
    end
  end

  assign m_evt_valid = evt_valid_reg;
  assign m_evt_data  = evt_data_reg;

  wire unused_ok;
  assign unused_ok = &{1'b0, init_ptr_reg[SET_W]};

endmodule
