// =============================================================================
// thb_l1_mshr.v
// L1 miss status registers, fill buffers and answers
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_mshr #(
    parameter MSHRS = `THB_L1_MSHRS
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      cur_gen,
    // Compare, second stage
    input  wire [                `THB_L1_LINE_W-1:0] cam_line,
    output wire [                         MSHRS-1:0] cam_match,
    // State seen by the decide stage
    output wire [                         MSHRS-1:0] valid_vec,
    output wire [                         MSHRS-1:0] noinstall_vec,
    output wire [                         MSHRS-1:0] filled_vec,
    output wire [                         MSHRS-1:0] gen_vec,
    output wire [                         MSHRS-1:0] same_type_vec,
    output wire                                      old_gen_live,
    output wire [                `THB_L1_MSHR_W-1:0] free_index,
    output wire                                      free_found,
    output wire [                         MSHRS-1:0] full_vec,
    // Decide stage commands
    input  wire                                      alloc_en,
    input  wire [                `THB_L1_LINE_W-1:0] alloc_line,
    input  wire [                  `THB_MTYPE_W-1:0] alloc_mtype,
    input  wire                                      alloc_sysscope,
    input  wire                                      alloc_noinstall,
    input  wire                                      merge_en,
    input  wire [                `THB_L1_MSHR_W-1:0] merge_index,
    input  wire [                     `THB_MR_W-1:0] entry,
    input  wire                                      mark_en,
    input  wire [                         MSHRS-1:0] mark_vec,
    // Crossbar port lookup
    input  wire [                `THB_L1_MSHR_W-1:0] send_index,
    output wire [                `THB_L1_LINE_W-1:0] send_line,
    output wire [                  `THB_MTYPE_W-1:0] send_mtype,
    output wire                                      send_sysscope,
    // Response beats
    input  wire                                      beat_valid,
    output wire                                      beat_ready,
    input  wire [                `THB_L1_MSHR_W-1:0] beat_index,
    input  wire                                      beat_chunk,
    input  wire                                      beat_last,
    input  wire                                      beat_err,
    input  wire [                   `THB_BEAT_W-1:0] beat_data,
    // Install operations
    output wire                                      fill_req_valid,
    output wire                                      fill_req_buf,
    input  wire                                      fill_req_take,
    input  wire                                      fill_buf,
    input  wire                                      fill_chunk,
    output wire [                   `THB_BEAT_W-1:0] fill_data,
    output wire [                   `THB_MASK_W-1:0] fill_parity,
    output wire [                `THB_L1_LINE_W-1:0] fill_line,
    output wire [`THB_L1_SET_W*`THB_L1_FILLBUFS-1:0] fill_buf_sets,
    output wire                                      fill_installable,
    input  wire                                      fill_done,
    // Answers
    output wire                                      ans_valid,
    input  wire                                      ans_ready,
    output wire [                     `THB_MR_W-1:0] ans_entry,
    output wire [                   `THB_BEAT_W-1:0] ans_data,
    output wire                                      ans_err,
    // Merged-request RAM errors
    output wire                                      evt_valid,
    input  wire                                      evt_ready,
    output wire [                    `THB_EVT_W-1:0] evt_data,
    output wire                                      fatal
);

  localparam MSHR_W = `THB_L1_MSHR_W;
  localparam LINE_W = `THB_L1_LINE_W;
  localparam MERGE = `THB_L1_MERGE;
  localparam COUNT_W = `THB_L1_COUNT_W;
  localparam integer FULL_VALUE = MERGE;
  localparam [COUNT_W-1:0] FULL_COUNT = FULL_VALUE[COUNT_W-1:0];
  localparam BUFS = `THB_L1_FILLBUFS;
  localparam BEAT_W = `THB_BEAT_W;
  localparam MASK_W = `THB_MASK_W;

  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_FILLING = 2'd1;
  localparam [1:0] BUF_FULL = 2'd2;

  localparam [1:0] ANS_IDLE = 2'd0;
  localparam [1:0] ANS_READ = 2'd1;
  localparam [1:0] ANS_CHECK = 2'd2;
  localparam [1:0] ANS_EMIT = 2'd3;

  localparam CODE_W = `THB_MR_CODE_W;
  localparam CHECK_W = `THB_MR_CHECK_W;
  localparam EVT_W = `THB_EVT_W;

  // ===========================================================================
  // Entries
  // ===========================================================================

  reg [MSHRS-1:0] valid_reg;
  reg [MSHRS-1:0] noinstall_reg;
  reg [MSHRS-1:0] filled_reg;
  reg [MSHRS-1:0] gen_reg;
  reg [LINE_W-1:0] line_reg[0:MSHRS-1];
  reg [`THB_MTYPE_W-1:0] mtype_reg[0:MSHRS-1];
  reg [MSHRS-1:0] sysscope_reg;
  reg [COUNT_W-1:0] count_reg[0:MSHRS-1];

  wire [MSHRS-1:0] retire_vec;
  wire [MSHRS-1:0] first_beat_vec;
  wire [MSHRS-1:0] alloc_onehot = {MSHRS{alloc_en}} & ({{(MSHRS - 1) {1'b0}}, 1'b1} << free_index);

  assign valid_vec = valid_reg;
  assign noinstall_vec = noinstall_reg;
  assign filled_vec = filled_reg;
  assign gen_vec = gen_reg;
  assign old_gen_live = |(valid_reg & (gen_reg ^{MSHRS{cur_gen}}));
  assign send_line = line_reg[send_index];
  assign send_mtype = mtype_reg[send_index];
  assign send_sysscope = sysscope_reg[send_index];

  genvar g;
  genvar n;
  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : gen_cam
      assign cam_match[g] = valid_reg[g] && (line_reg[g] == cam_line);
      assign same_type_vec[g] = (mtype_reg[g] == alloc_mtype);
      assign full_vec[g] = (count_reg[g] == FULL_COUNT);
    end
  endgenerate

  thb_prio_enc #(
      .N      (MSHRS),
      .INDEX_W(MSHR_W)
  ) u_free_enc (
      .in   (~valid_reg),
      .index(free_index),
      .found(free_found)
  );

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= {MSHRS{1'b0}};
      noinstall_reg <= {MSHRS{1'b0}};
      filled_reg    <= {MSHRS{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~retire_vec) | alloc_onehot;
      filled_reg <= (filled_reg | first_beat_vec) & ~alloc_onehot;
      noinstall_reg <= ((noinstall_reg | ({MSHRS{mark_en}} & mark_vec)) & ~alloc_onehot) |
          ({MSHRS{alloc_noinstall}} & alloc_onehot);
    end
  end

  // Payload
  always @(posedge clk) begin
    if (alloc_en) begin
      line_reg[free_index]     <= alloc_line;
      mtype_reg[free_index]    <= alloc_mtype;
      sysscope_reg[free_index] <= alloc_sysscope;
      gen_reg[free_index]      <= cur_gen;
      count_reg[free_index]    <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (merge_en) begin
      count_reg[merge_index] <= count_reg[merge_index] + 1'b1;
    end
  end

  // ===========================================================================
  // Merged requests, one RAM per slot
  // ===========================================================================

  // Every field of a merged request identifies it, so the whole word is one
  // SECDED control word. The answer engine checks all slots in a stage of
  // their own before the first answer leaves.
  reg  [   MSHR_W-1:0] ans_mshr_reg;
  reg  [`THB_MR_W-1:0] slot_entry_reg                      [0:MERGE-1];
  reg  [    MERGE-1:0] slot_single_reg;
  reg  [    MERGE-1:0] slot_double_reg;
  wire [   CODE_W-1:0] slot_rdata                          [0:MERGE-1];
  wire [`THB_MR_W-1:0] slot_fixed                          [0:MERGE-1];
  wire [    MERGE-1:0] slot_single;
  wire [    MERGE-1:0] slot_double;
  wire [    MERGE-1:0] slot_used;
  wire [  CHECK_W-1:0] entry_check;
  wire [  COUNT_W-1:0] merge_slot = count_reg[merge_index];
  wire                 slot_rd_en;
  reg  [  COUNT_W-1:0] ans_count_reg;

  thb_secded_enc #(
      .DATA_W (`THB_MR_W),
      .CHECK_W(CHECK_W)
  ) u_entry_enc (
      .data (entry),
      .check(entry_check)
  );

  // Corrected check bits and syndromes are not used
  /* verilator lint_off PINCONNECTEMPTY */
  generate
    for (g = 0; g < MERGE; g = g + 1) begin : gen_slot
      thb_ram_1r1w #(
          .WIDTH (CODE_W),
          .DEPTH (MSHRS),
          .ADDR_W(MSHR_W)
      ) u_slot_ram (
          .clk    (clk),
          .wr_en  ((alloc_en && g == 0) || (merge_en && merge_slot == g)),
          .wr_addr(alloc_en ? free_index : merge_index),
          .wr_data({entry_check, entry}),
          .rd_en  (slot_rd_en),
          .rd_addr(ans_mshr_reg),
          .rd_data(slot_rdata[g])
      );

      thb_secded_dec #(
          .DATA_W (`THB_MR_W),
          .CHECK_W(CHECK_W)
      ) u_slot_dec (
          .data      (slot_rdata[g][`THB_MR_W-1:0]),
          .check     (slot_rdata[g][CODE_W-1:`THB_MR_W]),
          .data_out  (slot_fixed[g]),
          .check_out (),
          .syndrome  (),
          .err_single(slot_single[g]),
          .err_double(slot_double[g])
      );

      assign slot_used[g] = (g < ans_count_reg);
    end
  endgenerate
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Fill buffers
  // ===========================================================================

  reg  [         1:0] buf_state_reg                                         [0:BUFS-1];
  reg  [  MSHR_W-1:0] buf_mshr_reg                                          [0:BUFS-1];
  reg  [  LINE_W-1:0] buf_line_reg                                          [0:BUFS-1];
  reg  [2*BEAT_W-1:0] buf_data_reg                                          [0:BUFS-1];
  reg  [  2*BUFS-1:0] buf_err_reg;
  reg  [2*MASK_W-1:0] buf_parity_reg                                        [0:BUFS-1];
  reg  [  2*BUFS-1:0] buf_bad_reg;
  reg  [  2*BUFS-1:0] buf_logged_reg;
  reg  [    BUFS-1:0] buf_issued_reg;
  reg  [    BUFS-1:0] buf_installed_reg;
  reg  [    BUFS-1:0] buf_answered_reg;

  wire [    BUFS-1:0] buf_free;
  wire [    BUFS-1:0] buf_filling;
  wire [    BUFS-1:0] buf_full;
  wire [    BUFS-1:0] buf_retire;
  wire                beat_take = beat_valid && beat_ready;
  wire [    BUFS-1:0] buf_match;
  wire                match_any = |buf_match;
  wire                fill_target = match_any ? buf_match[1] : !buf_free[0];

  generate
    for (g = 0; g < BUFS; g = g + 1) begin : gen_buf_state
      assign buf_free[g] = (buf_state_reg[g] == BUF_FREE);
      assign buf_filling[g] = (buf_state_reg[g] == BUF_FILLING);
      assign buf_full[g] = (buf_state_reg[g] == BUF_FULL);
      assign buf_match[g] = buf_filling[g] && (buf_mshr_reg[g] == beat_index);
      assign buf_retire[g] = buf_full[g] && buf_installed_reg[g] && buf_answered_reg[g];
    end
  endgenerate

  // A slice can send an array-read response between the two beats of a
  // non-allocating fill, so a beat joins the buffer that holds its MSHR and a
  // first beat takes a free buffer.
  assign beat_ready = match_any || (|buf_free);
  assign first_beat_vec = {MSHRS{beat_take && !match_any}} & ({{(MSHRS - 1) {1'b0}}, 1'b1} << beat_index);
  assign retire_vec = ({MSHRS{buf_retire[0]}} & ({{(MSHRS - 1) {1'b0}}, 1'b1} << buf_mshr_reg[0])) |
      ({MSHRS{buf_retire[1]}} & ({{(MSHRS - 1) {1'b0}}, 1'b1} << buf_mshr_reg[1]));

  // Byte parity is taken as a beat arrives and goes with the chunk into the
  // data array, so a flip in a buffer is caught there as a data parity
  // error. The answers use a check of every held chunk, registered, which
  // also stops the install of a line with a bad chunk.
  wire [MASK_W-1:0] beat_parity;
  wire [2*BUFS-1:0] chunk_bad;

  generate
    for (g = 0; g < MASK_W; g = g + 1) begin : gen_beat_parity
      thb_parity #(
          .WIDTH(8)
      ) u_parity (
          .data  (beat_data[8*g+:8]),
          .parity(beat_parity[g])
      );
    end
    for (g = 0; g < 2 * BUFS; g = g + 1) begin : gen_chunk_check
      wire [BEAT_W-1:0] held_data = buf_data_reg[g/2][(g%2)*BEAT_W+:BEAT_W];
      wire [MASK_W-1:0] held_parity = buf_parity_reg[g/2][(g%2)*MASK_W+:MASK_W];
      wire [MASK_W-1:0] byte_bad;
      for (n = 0; n < MASK_W; n = n + 1) begin : gen_byte
        assign byte_bad[n] = (^held_data[8*n+:8]) ^ held_parity[n];
      end
      assign chunk_bad[g] = |byte_bad;
    end
  endgenerate

  // Install requests, none for a line with a failed chunk
  assign fill_req_valid = (buf_full[0] && !buf_issued_reg[0]) || (buf_full[1] && !buf_issued_reg[1]);
  assign fill_req_buf = !(buf_full[0] && !buf_issued_reg[0]);
  assign fill_data = fill_chunk ? buf_data_reg[fill_buf][2*BEAT_W-1:BEAT_W] :
      buf_data_reg[fill_buf][BEAT_W-1:0];
  assign fill_parity = fill_chunk ? buf_parity_reg[fill_buf][2*MASK_W-1:MASK_W] :
      buf_parity_reg[fill_buf][MASK_W-1:0];
  // The install line is a copy taken with the first beat, so the tag and the
  // sets of the installs do not pass the 64-entry MSHR select. The issue stage
  // picks the write set from the sets of both buffers a stage ahead of D.
  assign fill_line = buf_line_reg[fill_buf];

  generate
    for (g = 0; g < BUFS; g = g + 1) begin : gen_buf_set
      assign fill_buf_sets[g*`THB_L1_SET_W+:`THB_L1_SET_W] = buf_line_reg[g][`THB_L1_SET_W-1:0];
    end
  endgenerate

  assign fill_installable = valid_reg[buf_mshr_reg[fill_buf]] &&
      !noinstall_reg[buf_mshr_reg[fill_buf]] &&
      (gen_reg[buf_mshr_reg[fill_buf]] == cur_gen) && !(|buf_err_reg[{fill_buf, 1'b0}+:2]) &&
      !(|buf_bad_reg[{fill_buf, 1'b0}+:2]);

  // Answer engine
  reg [1:0] ans_state_reg;
  reg ans_buf_reg;
  reg [COUNT_W-1:0] ans_slot_reg;
  reg ans_logged_reg;
  wire              ans_pick_valid = (buf_full[0] && !buf_answered_reg[0]) ||
      (buf_full[1] && !buf_answered_reg[1]);
  wire ans_pick_buf = !(buf_full[0] && !buf_answered_reg[0]);

  // The other buffer is read straight after the last answer, so a stream of
  // fills keeps the answer rate it had before the check stage was added
  wire next_pick_valid = buf_full[!ans_buf_reg] && !buf_answered_reg[!ans_buf_reg];
  wire ans_last = (ans_slot_reg + 1'b1 == ans_count_reg);
  wire [`THB_L1_MERGE_W-1:0] ans_slot = ans_slot_reg[`THB_L1_MERGE_W-1:0];
  wire ans_emit = (ans_state_reg == ANS_EMIT);
  wire slot_bad = slot_single_reg[ans_slot] || slot_double_reg[ans_slot];
  wire slot_lost = slot_double_reg[ans_slot];

  // A slot with an error is logged before it is answered. A slot whose
  // entry cannot be corrected is fatal and gets no answer, because its tag
  // and wavefront are unknown.
  wire [1:0] ans_chunk_index = {ans_buf_reg, ans_entry[`THB_MR_CHUNK]};
  wire slot_need = ans_emit && slot_bad && !ans_logged_reg;
  wire chunk_need = ans_emit && !slot_lost && buf_bad_reg[ans_chunk_index] &&
      !buf_logged_reg[ans_chunk_index];
  wire evt_need = slot_need || chunk_need;
  wire slot_done = ans_emit && !evt_need && (slot_lost || ans_ready);

  assign slot_rd_en = (ans_state_reg == ANS_READ);
  assign ans_valid = ans_emit && !evt_need && !slot_lost;
  assign ans_entry = slot_entry_reg[ans_slot];
  assign ans_data = ans_entry[`THB_MR_CHUNK] ? buf_data_reg[ans_buf_reg][2*BEAT_W-1:BEAT_W] :
      buf_data_reg[ans_buf_reg][BEAT_W-1:0];
  assign ans_err = buf_err_reg[ans_chunk_index] || buf_bad_reg[ans_chunk_index];

  // Error record
  reg [EVT_W-1:0] evt_record;

  always @(*) begin
    evt_record = {EVT_W{1'b0}};
    evt_record[`THB_EVT_SEV] = slot_lost || !slot_need;
    evt_record[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = slot_lost ? `THB_EVT_FATAL : `THB_EVT_TRANSIT;
    evt_record[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] = {buf_line_reg[ans_buf_reg], 7'd0};
    evt_record[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = slot_need ? `THB_TRAM_L1_MSHR : `THB_TRAM_L1_FILL;
  end

  assign evt_valid = evt_need;
  assign evt_data  = evt_record;
  assign fatal     = slot_need && evt_ready && slot_lost;

  integer b;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (b = 0; b < BUFS; b = b + 1) begin
        buf_state_reg[b] <= BUF_FREE;
      end
      buf_issued_reg    <= {BUFS{1'b0}};
      buf_installed_reg <= {BUFS{1'b0}};
      buf_answered_reg  <= {BUFS{1'b0}};
      buf_err_reg       <= {2 * BUFS{1'b0}};
      buf_bad_reg       <= {2 * BUFS{1'b0}};
      buf_logged_reg    <= {2 * BUFS{1'b0}};
      ans_state_reg     <= ANS_IDLE;
      ans_buf_reg       <= 1'b0;
      ans_slot_reg      <= {COUNT_W{1'b0}};
      ans_count_reg     <= {COUNT_W{1'b0}};
      ans_mshr_reg      <= {MSHR_W{1'b0}};
      ans_logged_reg    <= 1'b0;
    end else begin
      // Beats
      if (beat_take) begin
        if (!match_any) begin
          buf_state_reg[fill_target] <= beat_last ? BUF_FULL : BUF_FILLING;
          buf_mshr_reg[fill_target] <= beat_index;
          buf_err_reg[{fill_target, 1'b0}+:2] <= {beat_err && beat_chunk, beat_err && !beat_chunk};
          buf_logged_reg[{fill_target, 1'b0}+:2] <= 2'b00;
        end else begin
          if (beat_last) begin
            buf_state_reg[fill_target] <= BUF_FULL;
          end
          buf_err_reg[{fill_target, beat_chunk}] <= beat_err;
        end
      end

      // Install
      if (fill_req_take) begin
        buf_issued_reg[fill_req_buf] <= 1'b1;
      end
      if (fill_done) begin
        buf_installed_reg[fill_buf] <= 1'b1;
      end

      // Answers
      case (ans_state_reg)
        ANS_IDLE: begin
          if (ans_pick_valid) begin
            ans_state_reg <= ANS_READ;
            ans_buf_reg   <= ans_pick_buf;
            ans_mshr_reg  <= buf_mshr_reg[ans_pick_buf];
            ans_slot_reg  <= {COUNT_W{1'b0}};
          end
        end
        ANS_READ: begin
          ans_state_reg <= ANS_CHECK;
          ans_count_reg <= count_reg[ans_mshr_reg];
        end
        ANS_CHECK: begin
          ans_state_reg  <= ANS_EMIT;
          ans_logged_reg <= 1'b0;
        end
        default: begin
          if (slot_need && evt_ready) begin
            ans_logged_reg <= 1'b1;
          end
          if (chunk_need && !slot_need && evt_ready) begin
            buf_logged_reg[ans_chunk_index] <= 1'b1;
          end
          if (slot_done) begin
            ans_slot_reg   <= ans_slot_reg + 1'b1;
            ans_logged_reg <= 1'b0;
            if (ans_last) begin
              buf_answered_reg[ans_buf_reg] <= 1'b1;
              if (next_pick_valid) begin
                ans_state_reg <= ANS_READ;
                ans_buf_reg   <= !ans_buf_reg;
                ans_mshr_reg  <= buf_mshr_reg[!ans_buf_reg];
                ans_slot_reg  <= {COUNT_W{1'b0}};
              end else begin
                ans_state_reg <= ANS_IDLE;
              end
            end
          end
        end
      endcase

      // Parity of the held chunks, checked every cycle
      buf_bad_reg <= chunk_bad;

      // Retire
      for (b = 0; b < BUFS; b = b + 1) begin
        if (buf_retire[b]) begin
          buf_state_reg[b]     <= BUF_FREE;
          buf_issued_reg[b]    <= 1'b0;
          buf_installed_reg[b] <= 1'b0;
          buf_answered_reg[b]  <= 1'b0;
        end
      end
    end
  end

  // Checked merged requests
  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_single_reg <= {MERGE{1'b0}};
      slot_double_reg <= {MERGE{1'b0}};
    end else if (ans_state_reg == ANS_CHECK) begin
      slot_single_reg <= slot_single & slot_used;
      slot_double_reg <= slot_double & slot_used;
    end
  end

  always @(posedge clk) begin
    if (ans_state_reg == ANS_CHECK) begin
      for (k = 0; k < MERGE; k = k + 1) begin
        slot_entry_reg[k] <= slot_fixed[k];
      end
    end
  end

  // Beat data
  always @(posedge clk) begin
    if (beat_take) begin
      if (!match_any) begin
        buf_line_reg[fill_target] <= line_reg[beat_index];
      end
      if (beat_chunk) begin
        buf_data_reg[fill_target][2*BEAT_W-1:BEAT_W]   <= beat_data;
        buf_parity_reg[fill_target][2*MASK_W-1:MASK_W] <= beat_parity;
      end else begin
        buf_data_reg[fill_target][BEAT_W-1:0]   <= beat_data;
        buf_parity_reg[fill_target][MASK_W-1:0] <= beat_parity;
      end
    end
  end

endmodule
