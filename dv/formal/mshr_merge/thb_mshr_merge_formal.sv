// =============================================================================
// thb_mshr_merge_formal.sv
// Formal harness for the L1 MSHR merge and answers
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_mshr_merge_formal #(
    parameter FREE_W = 2
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      cur_gen,
    input wire [        FREE_W-1:0] req_low,
    input wire                      req_chunk,
    input wire [               1:0] req_tag,
    input wire                      alloc_en,
    input wire [  `THB_MTYPE_W-1:0] alloc_mtype,
    input wire                      alloc_sysscope,
    input wire                      alloc_noinstall,
    input wire                      merge_en,
    input wire [`THB_L1_MSHR_W-1:0] merge_index,
    input wire                      mark_en,
    input wire [ `THB_L1_MSHRS-1:0] mark_vec,
    input wire [`THB_L1_MSHR_W-1:0] send_index,
    input wire                      beat_valid,
    input wire [`THB_L1_MSHR_W-1:0] beat_index,
    input wire                      beat_chunk,
    input wire                      beat_err,
    input wire                      beat_bit,
    input wire                      fill_req_take,
    input wire                      fill_buf,
    input wire                      fill_chunk,
    input wire                      fill_done,
    input wire                      ans_ready,
    input wire                      evt_ready
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam MSHRS = `THB_L1_MSHRS;
  localparam MSHR_W = `THB_L1_MSHR_W;
  localparam LINE_W = `THB_L1_LINE_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam MASK_W = `THB_MASK_W;
  localparam BUFS = `THB_L1_FILLBUFS;
  localparam ENTRY_W = `THB_MR_W;
  localparam WORD_W = 3;

  // ===========================================================================
  // Unit
  // ===========================================================================

  // Merged requests differ in their chunk and two tag bits, other fields zero
  wire [ENTRY_W-1:0] entry = {
    {(ENTRY_W - `THB_MR_CHUNK - 1) {1'b0}}, req_chunk, {(`THB_MR_CHUNK - 2) {1'b0}}, req_tag
  };
  wire [WORD_W-1:0] req_word = {req_chunk, req_tag};

  // Lines differ in their low bits and beats in bit 0, other bits are zero
  wire [LINE_W-1:0] req_line = {{(LINE_W - FREE_W) {1'b0}}, req_low};
  wire [BEAT_W-1:0] beat_data = {{(BEAT_W - 1) {1'b0}}, beat_bit};

  wire [MSHRS-1:0] cam_match;
  wire [MSHRS-1:0] valid_vec;
  wire [MSHRS-1:0] noinstall_vec;
  wire [MSHRS-1:0] filled_vec;
  wire [MSHRS-1:0] gen_vec;
  wire old_gen_live;
  wire [MSHR_W-1:0] free_index;
  wire free_found;
  wire [MSHRS-1:0] full_vec;
  wire [LINE_W-1:0] send_line;
  wire [`THB_MTYPE_W-1:0] send_mtype;
  wire send_sysscope;
  wire beat_ready;
  wire fill_req_valid;
  wire fill_req_buf;
  wire [BEAT_W-1:0] fill_data;
  wire [MASK_W-1:0] fill_parity;
  wire [LINE_W-1:0] fill_line;
  wire [`THB_L1_SET_W*BUFS-1:0] fill_buf_sets;
  wire fill_installable;
  wire ans_valid;
  wire [ENTRY_W-1:0] ans_entry;
  wire [BEAT_W-1:0] ans_data;
  wire ans_err;
  wire evt_valid;
  wire [`THB_EVT_W-1:0] evt_data;
  wire fatal;
  wire beat_last;

  thb_l1_mshr u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cur_gen         (cur_gen),
      .cam_line        (req_line),
      .cam_match       (cam_match),
      .valid_vec       (valid_vec),
      .noinstall_vec   (noinstall_vec),
      .filled_vec      (filled_vec),
      .gen_vec         (gen_vec),
      .old_gen_live    (old_gen_live),
      .free_index      (free_index),
      .free_found      (free_found),
      .full_vec        (full_vec),
      .alloc_en        (alloc_en),
      .alloc_line      (req_line),
      .alloc_mtype     (alloc_mtype),
      .alloc_sysscope  (alloc_sysscope),
      .alloc_noinstall (alloc_noinstall),
      .merge_en        (merge_en),
      .merge_index     (merge_index),
      .entry           (entry),
      .mark_en         (mark_en),
      .mark_vec        (mark_vec),
      .send_index      (send_index),
      .send_line       (send_line),
      .send_mtype      (send_mtype),
      .send_sysscope   (send_sysscope),
      .beat_valid      (beat_valid),
      .beat_ready      (beat_ready),
      .beat_index      (beat_index),
      .beat_chunk      (beat_chunk),
      .beat_last       (beat_last),
      .beat_err        (beat_err),
      .beat_data       (beat_data),
      .fill_req_valid  (fill_req_valid),
      .fill_req_buf    (fill_req_buf),
      .fill_req_take   (fill_req_take),
      .fill_buf        (fill_buf),
      .fill_chunk      (fill_chunk),
      .fill_data       (fill_data),
      .fill_parity     (fill_parity),
      .fill_line       (fill_line),
      .fill_buf_sets   (fill_buf_sets),
      .fill_installable(fill_installable),
      .fill_done       (fill_done),
      .ans_valid       (ans_valid),
      .ans_ready       (ans_ready),
      .ans_entry       (ans_entry),
      .ans_data        (ans_data),
      .ans_err         (ans_err),
      .evt_valid       (evt_valid),
      .evt_ready       (evt_ready),
      .evt_data        (evt_data),
      .fatal           (fatal)
  );

  // ===========================================================================
  // Misses and their fills
  // ===========================================================================

  // Line, beats, data and error of each MSHR since its allocation
  reg started_reg = 1'b0;
  reg [LINE_W-1:0] line_reg[0:MSHRS-1];
  reg [1:0] beats_reg[0:MSHRS-1];
  reg [MSHRS-1:0] first_chunk_reg;
  reg [BEAT_W-1:0] data_reg[0:MSHRS*2-1];
  reg [MSHRS*2-1:0] err_reg;
  reg [BUFS-1:0] install_reg;

  wire beat_take = beat_valid && beat_ready;
  wire [MSHRS-1:0] current = valid_vec & ~noinstall_vec & ~(gen_vec ^{MSHRS{cur_gen}});
  wire [MSHRS-1:0] open = cam_match & current & ~filled_vec;

  assign beat_last = (beats_reg[beat_index] == 2'd1);

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n) begin
      install_reg <= {BUFS{1'b0}};
    end else begin
      if (fill_done) begin
        install_reg[fill_buf] <= 1'b0;
      end
      if (fill_req_take) begin
        install_reg[fill_req_buf] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_en) begin
      line_reg[free_index]  <= req_line;
      beats_reg[free_index] <= 2'd0;
    end
    if (beat_take) begin
      beats_reg[beat_index] <= beats_reg[beat_index] + 1'b1;
      data_reg[{beat_index, beat_chunk}] <= beat_data;
      err_reg[{beat_index, beat_chunk}] <= beat_err;
      if (beats_reg[beat_index] == 2'd0) begin
        first_chunk_reg[beat_index] <= beat_chunk;
      end
    end
  end

  // ===========================================================================
  // Two tagged requests
  // ===========================================================================

  // Both words are arbitrary but distinct. Each enters at most once, first
  // before second, by an allocation or a merge.
  (* anyconst *)reg  [WORD_W-1:0] first_word;
  (* anyconst *)reg  [WORD_W-1:0] second_word;

  reg               first_in_reg;
  reg               first_done_reg;
  reg  [MSHR_W-1:0] first_mshr_reg;
  reg  [LINE_W-1:0] first_line_reg;
  reg               second_in_reg;
  reg               second_done_reg;
  reg  [MSHR_W-1:0] second_mshr_reg;
  reg  [LINE_W-1:0] second_line_reg;

  wire              enter = alloc_en || merge_en;
  wire [MSHR_W-1:0] enter_mshr = alloc_en ? free_index : merge_index;
  wire              enter_first = enter && (req_word == first_word);
  wire              enter_second = enter && (req_word == second_word);
  wire [WORD_W-1:0] ans_word = {ans_entry[`THB_MR_CHUNK], ans_entry[1:0]};
  wire              show_first = ans_valid && (ans_word == first_word);
  wire              show_second = ans_valid && (ans_word == second_word);
  wire [  MSHR_W:0] first_chunk = {first_mshr_reg, first_word[WORD_W-1]};
  wire [  MSHR_W:0] second_chunk = {second_mshr_reg, second_word[WORD_W-1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      first_in_reg    <= 1'b0;
      first_done_reg  <= 1'b0;
      second_in_reg   <= 1'b0;
      second_done_reg <= 1'b0;
    end else begin
      if (enter_first) begin
        first_in_reg <= 1'b1;
      end
      if (enter_second) begin
        second_in_reg <= 1'b1;
      end
      if (show_first && ans_ready) begin
        first_done_reg <= 1'b1;
      end
      if (show_second && ans_ready) begin
        second_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (enter_first) begin
      first_mshr_reg <= enter_mshr;
      first_line_reg <= req_line;
    end
    if (enter_second) begin
      second_mshr_reg <= enter_mshr;
      second_line_reg <= req_line;
    end
  end

  // ===========================================================================
  // Decide stage and slice rules
  // ===========================================================================

  // A load merges into the open MSHR of its line, else allocates one. An
  // installable allocation needs no current MSHR of the line. A slice sends
  // two beats for each miss, one per chunk, and an install ends once taken.
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    assume (first_word != second_word);
    if (rst_n) begin
      assume (!(alloc_en && merge_en));
      if (alloc_en) begin
        assume (free_found);
      end
      if (alloc_en && !alloc_noinstall) begin
        assume ((cam_match & current) == {MSHRS{1'b0}});
      end
      if (merge_en) begin
        assume (open[merge_index] && !full_vec[merge_index]);
      end
      if (beat_valid) begin
        assume (valid_vec[beat_index] && (beats_reg[beat_index] != 2'd2));
        if (beats_reg[beat_index] == 2'd1) begin
          assume (beat_chunk != first_chunk_reg[beat_index]);
        end
      end
      if (fill_req_take) begin
        assume (fill_req_valid);
      end
      if (fill_done) begin
        assume (install_reg[fill_buf]);
      end
      if (enter_first) begin
        assume (!first_in_reg);
      end
      if (enter_second) begin
        assume (!second_in_reg && first_in_reg);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  genvar g;
  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : gen_mshr
      always @(*) begin
        if (started_reg && rst_n) begin
          // The compare finds exactly the live MSHRs of the line
          assert (cam_match[g] == (valid_vec[g] && (line_reg[g] == req_line)));
          assert (!valid_vec[g] || (beats_reg[g] != 2'd3));
        end
      end
    end
  endgenerate

  always @(*) begin
    if (started_reg && rst_n) begin
      // A tagged request is answered once, after it entered
      a_first_once : assert (!show_first || (first_in_reg && !first_done_reg));
      a_second_once : assert (!show_second || (second_in_reg && !second_done_reg));

      // Its MSHR stays allocated until it is answered
      a_first_held : assert (!first_in_reg || first_done_reg || valid_vec[first_mshr_reg]);
      a_second_held : assert (!second_in_reg || second_done_reg || valid_vec[second_mshr_reg]);

      // The answer comes from the complete fill of an MSHR of its own line
      a_first_fill :
      assert (!show_first || ((beats_reg[first_mshr_reg] == 2'd2) &&
          (line_reg[first_mshr_reg] == first_line_reg) &&
          (ans_data == data_reg[first_chunk]) && (ans_err == err_reg[first_chunk])));
      a_second_fill :
      assert (!show_second || ((beats_reg[second_mshr_reg] == 2'd2) &&
          (line_reg[second_mshr_reg] == second_line_reg) &&
          (ans_data == data_reg[second_chunk]) && (ans_err == err_reg[second_chunk])));

      // Requests merged into one miss are answered in merge order
      a_order :
      assert (!show_second || !first_in_reg || first_done_reg ||
          (first_mshr_reg != second_mshr_reg));

      // No error is reported without an injected one
      a_no_event : assert (!evt_valid && !fatal);
    end
  end

endmodule
