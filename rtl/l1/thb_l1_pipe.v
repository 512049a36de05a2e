// -----------------------------------------------------------------------------
// thb_l1_pipe.v
// L1 request queue and request pipeline
// -----------------------------------------------------------------------------

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_pipe (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           init_done,
    // Core requests
    input  wire                           s_core_valid,
    output wire                           s_core_ready,
    input  wire [          `THB_CR_W-1:0] s_core_req,
    // Arrays
    output wire                           arr_rd_en,
    output wire [      `THB_L1_SET_W-1:0] arr_rd_set,
    output wire                           arr_rd_chunk,
    output wire [      `THB_L1_TAG_W-1:0] arr_cmp_tag,
    output wire [      `THB_L1_SET_W-1:0] arr_cmp_set,
    input  wire [       `THB_L1_WAYS-1:0] arr_cmp_hit,
    input  wire [       `THB_L1_WAYS-1:0] arr_cmp_tag_err,
    input  wire [    `THB_L1_DATAE_W-1:0] arr_cmp_data,
    output wire [      `THB_L1_SET_W-1:0] arr_victim_set,
    input  wire [      `THB_L1_WAY_W-1:0] arr_victim_way,
    output wire                           arr_tag_wr_en,
    output wire [      `THB_L1_SET_W-1:0] arr_tag_wr_set,
    output wire [      `THB_L1_WAY_W-1:0] arr_tag_wr_way,
    output wire [      `THB_L1_TAG_W-1:0] arr_tag_wr_tag,
    output wire                           arr_inv_en,
    output wire [      `THB_L1_SET_W-1:0] arr_inv_set,
    output wire [       `THB_L1_WAYS-1:0] arr_inv_ways,
    output wire                           arr_data_wr_en,
    output wire [      `THB_L1_SET_W-1:0] arr_data_wr_set,
    output wire [      `THB_L1_WAY_W-1:0] arr_data_wr_way,
    output wire                           arr_data_wr_chunk,
    output wire [        `THB_BEAT_W-1:0] arr_data_wr_data,
    // MSHRs
    output wire [     `THB_L1_LINE_W-1:0] mshr_cam_line,
    input  wire [      `THB_L1_MSHRS-1:0] mshr_cam_match,
    input  wire [      `THB_L1_MSHRS-1:0] mshr_valid_vec,
    input  wire [      `THB_L1_MSHRS-1:0] mshr_noinstall_vec,
    input  wire [      `THB_L1_MSHRS-1:0] mshr_filled_vec,
    input  wire [      `THB_L1_MSHRS-1:0] mshr_gen_vec,
    input  wire [     `THB_L1_MSHR_W-1:0] mshr_free_index,
    input  wire                           mshr_free_found,
    output wire [     `THB_L1_MSHR_W-1:0] mshr_count_index,
    input  wire [    `THB_L1_COUNT_W-1:0] mshr_count_value,
    output wire                           mshr_alloc_en,
    output wire [     `THB_L1_LINE_W-1:0] mshr_alloc_line,
    output wire [       `THB_MTYPE_W-1:0] mshr_alloc_mtype,
    output wire                           mshr_alloc_sysscope,
    output wire                           mshr_alloc_noinstall,
    output wire                           mshr_merge_en,
    output wire [     `THB_L1_MSHR_W-1:0] mshr_merge_index,
    output wire [          `THB_MR_W-1:0] mshr_entry,
    output wire                           mshr_mark_en,
    output wire [      `THB_L1_MSHRS-1:0] mshr_mark_vec,
    input  wire                           fill_req_valid,
    input  wire                           fill_req_buf,
    output wire                           fill_req_take,
    output wire                           fill_buf,
    output wire                           fill_chunk,
    input  wire [        `THB_BEAT_W-1:0] fill_data,
    input  wire [     `THB_L1_LINE_W-1:0] fill_line,
    input  wire                           fill_installable,
    output wire                           fill_done,
    // Write-combining buffer
    output wire [     `THB_L1_LINE_W-1:0] wcb_cam_line,
    input  wire [`THB_L1_WCB_ENTRIES-1:0] wcb_cam_match,
    input  wire [`THB_L1_WCB_ENTRIES-1:0] wcb_valid_vec,
    input  wire [`THB_L1_WCB_ENTRIES-1:0] wcb_queued_vec,
    input  wire [`THB_L1_WCB_ENTRIES-1:0] wcb_epoch_vec,
    input  wire [      `THB_L1_WCB_W-1:0] wcb_free_index,
    input  wire                           wcb_free_found,
    input  wire [      `THB_L1_WCB_W-1:0] wcb_oldest_index,
    input  wire                           wcb_oldest_found,
    output wire                           wcb_write_en,
    output wire                           wcb_write_alloc,
    output wire [      `THB_L1_WCB_W-1:0] wcb_write_index,
    output wire [     `THB_L1_LINE_W-1:0] wcb_write_line,
    output wire [       `THB_MTYPE_W-1:0] wcb_write_mtype,
    output wire                           wcb_write_chunk,
    output wire [        `THB_MASK_W-1:0] wcb_write_mask,
    output wire [        `THB_BEAT_W-1:0] wcb_write_data,
    output wire [        `THB_WAVE_W-1:0] wcb_write_wave,
    output wire                           wcb_merge_read,
    input  wire                           wcb_write_full,
    input  wire                           wcb_write_wave_new,
    output wire                           wcb_push_en,
    output wire [      `THB_L1_WCB_W-1:0] wcb_push_index,
    // Crossbar port
    output wire                           push0_en,
    output wire [          `THB_SC_W-1:0] push0_cmd,
    output wire                           push1_en,
    output wire [          `THB_SC_W-1:0] push1_cmd,
    input  wire                           sendq_room,
    output wire                           slot_alloc_en,
    output wire [        `THB_XREQ_W-1:0] slot_alloc_req,
    output wire [        `THB_BEAT_W-1:0] slot_alloc_data,
    output wire [        `THB_MASK_W-1:0] slot_alloc_mask,
    output wire [          `THB_MR_W-1:0] slot_alloc_entry,
    output wire                           slot_alloc_respond,
    input  wire [     `THB_L1_SLOT_W-1:0] slot_free_index,
    input  wire                           slot_free_found,
    // Scope unit
    input  wire                           cur_gen,
    input  wire                           cur_epoch,
    output wire                           scope_start_en,
    output wire [                    1:0] scope_start_kind,
    output wire                           scope_start_rel,
    output wire                           scope_start_rel_sys,
    output wire                           scope_start_acq,
    output wire                           scope_start_acq_sys,
    input  wire [         `THB_WAVES-1:0] scope_rel_done_vec,
    input  wire [         `THB_WAVES-1:0] scope_idle_vec,
    output wire                           scope_rel_clear_en,
    output wire                           item_inc_en,
    output wire                           wave_wr_inc_en,
    output wire                           ld_inc_en,
    output wire [        `THB_WAVE_W-1:0] d_wave,
    output wire [    `THB_CORE_TAG_W-1:0] d_tag,
    // Hit responses
    output wire                           hit_valid,
    input  wire                           hit_ready,
    output wire [    `THB_CORE_TAG_W-1:0] hit_tag,
    output wire [        `THB_BEAT_W-1:0] hit_data,
    // Error events
    output wire                           m_evt_valid,
    output wire [         `THB_EVT_W-1:0] m_evt_data
);


  localparam CR_W = `THB_CR_W;
  localparam QDEPTH = 6;
  localparam QPTR_W = 3;
  localparam QCOUNT_W = 3;
  localparam [QPTR_W-1:0] QLAST = QDEPTH - 1;
  localparam [QCOUNT_W-1:0] QFULL = QDEPTH;
  localparam WAYS = `THB_L1_WAYS;
  localparam WAY_W = `THB_L1_WAY_W;
  localparam SET_W = `THB_L1_SET_W;
  localparam LINE_W = `THB_L1_LINE_W;
  localparam MSHRS = `THB_L1_MSHRS;
  localparam WCBS = `THB_L1_WCB_ENTRIES;
  localparam BEAT_W = `THB_BEAT_W;
  localparam BYTES = `THB_BEAT_BYTES;
  localparam HIT_W = `THB_CORE_TAG_W + BEAT_W;

  // Scope operation kinds
  localparam [1:0] KIND_FENCE = 2'd0;
  localparam [1:0] KIND_RELEASE = 2'd1;
  localparam [1:0] KIND_ACQ_DATA = 2'd2;

  // FIFO occupancy and the hit way's found flag (hit_any) are not needed
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Request queue, entries kept until they pass the decide stage
  // ===========================================================================

  reg  [    CR_W-1:0] queue_reg                           [0:QDEPTH-1];
  reg  [  QPTR_W-1:0] queue_wr_reg;
  reg  [  QPTR_W-1:0] queue_issue_reg;
  reg  [  QPTR_W-1:0] queue_retire_reg;
  reg  [QCOUNT_W-1:0] queue_count_reg;
  reg  [QCOUNT_W-1:0] queue_unissued_reg;

  wire                push = s_core_valid && s_core_ready;
  wire                hit_fifo_ready;
  wire                replay;
  wire                retire;
  wire                core_issue;
  wire                park_issue;
  wire                park_valid;
  wire [    CR_W-1:0] park_req;
  wire                park_line_s2;
  wire                park_take;
  wire                park_leave;
  wire                fill_issue0;
  reg                 fill_f1_reg;
  reg                 fill_f1_buf_reg;

  assign s_core_ready = rst_n && init_done && (queue_count_reg != QFULL);

  function [QPTR_W-1:0] wrap_inc;
    input [QPTR_W-1:0] ptr;
    begin
      wrap_inc = (ptr == QLAST) ? {QPTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // Fills take the issue slot first, as two back-to-back operations
  assign fill_issue0 = !fill_f1_reg && fill_req_valid;
  assign fill_req_take = fill_issue0;
  assign core_issue = !fill_f1_reg && !fill_req_valid && !replay && !park_issue &&
      (queue_unissued_reg != {QCOUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_reg       <= {QPTR_W{1'b0}};
      queue_issue_reg    <= {QPTR_W{1'b0}};
      queue_retire_reg   <= {QPTR_W{1'b0}};
      queue_count_reg    <= {QCOUNT_W{1'b0}};
      queue_unissued_reg <= {QCOUNT_W{1'b0}};
      fill_f1_reg        <= 1'b0;
      fill_f1_buf_reg    <= 1'b0;
    end else begin
      if (push) begin
        queue_wr_reg <= wrap_inc(queue_wr_reg);
      end
      if (retire) begin
        queue_retire_reg <= wrap_inc(queue_retire_reg);
      end
      queue_count_reg <= queue_count_reg + {{(QCOUNT_W - 1) {1'b0}}, push} -
          {{(QCOUNT_W - 1) {1'b0}}, retire};
      if (replay) begin
        queue_issue_reg    <= queue_retire_reg;
        queue_unissued_reg <= queue_count_reg + {{(QCOUNT_W - 1) {1'b0}}, push};
      end else begin
        if (core_issue) begin
          queue_issue_reg <= wrap_inc(queue_issue_reg);
        end
        queue_unissued_reg <= queue_unissued_reg + {{(QCOUNT_W - 1) {1'b0}}, push} -
            {{(QCOUNT_W - 1) {1'b0}}, core_issue};
      end
      fill_f1_reg     <= fill_issue0;
      fill_f1_buf_reg <= fill_req_buf;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      queue_reg[queue_wr_reg] <= s_core_req;
    end
  end

  // ===========================================================================
  // Stage 1, array read, and stage 2, compare
  // ===========================================================================

  reg            s1_valid_reg;
  reg            s1_park_reg;
  reg            s2_park_reg;
  reg            s1_fill_reg;
  reg            s1_fill_buf_reg;
  reg            s1_fill_chunk_reg;
  reg [CR_W-1:0] s1_req_reg;
  reg            s2_valid_reg;
  reg            s2_fill_reg;
  reg            s2_fill_buf_reg;
  reg            s2_fill_chunk_reg;
  reg [CR_W-1:0] s2_req_reg;

  localparam S_CHUNK = `THB_CR_ADDR_LSB + `THB_ADDR_CHUNK_LSB;
  localparam S_LINE = `THB_CR_ADDR_LSB + `THB_ADDR_LINE_LSB;

  wire [LINE_W-1:0] s2_line = s2_req_reg[`THB_CR_ADDR_MSB:S_LINE];

  // A fence's address field is ignored, so it reads no array
  wire s1_fence = s1_req_reg[`THB_CR_OP_MSB:`THB_CR_OP_LSB] == `THB_OP_FENCE;

  assign arr_rd_en = s1_valid_reg && !s1_fill_reg && !s1_fence;
  assign arr_rd_set = s1_req_reg[S_LINE+:SET_W];
  assign arr_rd_chunk = s1_req_reg[S_CHUNK];
  assign arr_cmp_tag = s2_line[LINE_W-1:SET_W];
  assign arr_cmp_set = s2_line[SET_W-1:0];
  assign mshr_cam_line = s2_line;
  assign wcb_cam_line = s2_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= fill_issue0 || fill_f1_reg || core_issue || park_issue;
      s2_valid_reg <= s1_valid_reg && (s1_fill_reg || !replay);
    end
  end

  always @(posedge clk) begin
    s1_fill_reg       <= fill_issue0 || fill_f1_reg;
    s1_fill_buf_reg   <= fill_f1_reg ? fill_f1_buf_reg : fill_req_buf;
    s1_fill_chunk_reg <= fill_f1_reg;
    s1_req_reg        <= park_issue ? park_req : queue_reg[queue_issue_reg];
    s1_park_reg       <= park_issue;
    s2_park_reg       <= s1_park_reg;
    s2_fill_reg       <= s1_fill_reg;
    s2_fill_buf_reg   <= s1_fill_buf_reg;
    s2_fill_chunk_reg <= s1_fill_chunk_reg;
    s2_req_reg        <= s1_req_reg;
  end

  // ===========================================================================
  // Decide stage registers
  // ===========================================================================

  reg                       d_valid_reg;
  reg                       d_fill_reg;
  reg                       d_park_reg;
  reg                       d_park_line_reg;
  reg                       d_fill_buf_reg;
  reg                       d_fill_chunk_reg;
  reg [           CR_W-1:0] d_req_reg;
  reg [           WAYS-1:0] d_hit_reg;
  reg [           WAYS-1:0] d_tag_err_reg;
  reg [`THB_L1_DATAE_W-1:0] d_data_reg;
  reg [          MSHRS-1:0] d_mshr_match_reg;
  reg [           WCBS-1:0] d_wcb_match_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= s2_valid_reg && (s2_fill_reg || !replay);
    end
  end

  always @(posedge clk) begin
    d_fill_reg       <= s2_fill_reg;
    d_park_reg       <= s2_park_reg;
    d_fill_buf_reg   <= s2_fill_buf_reg;
    d_fill_chunk_reg <= s2_fill_chunk_reg;
    d_req_reg        <= s2_req_reg;
    d_hit_reg        <= arr_cmp_hit;
    d_tag_err_reg    <= arr_cmp_tag_err;
    d_data_reg       <= arr_cmp_data;
    d_mshr_match_reg <= mshr_cam_match;
    d_wcb_match_reg  <= wcb_cam_match;
  end

  // ===========================================================================
  // Release park
  // ===========================================================================

  wire park_issue_free = !fill_f1_reg && !fill_req_valid && !replay;

  thb_l1_park u_park (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_free  (park_issue_free),
      .issue       (park_issue),
      .req         (park_req),
      .valid       (park_valid),
      .replay      (replay),
      .take        (park_take),
      .leave       (park_leave),
      .d_req       (d_req_reg),
      .s2_line     (s2_line),
      .line_s2     (park_line_s2),
      .rel_done_vec(scope_rel_done_vec)
  );

  always @(posedge clk) begin
    d_park_line_reg <= park_line_s2;
  end

  // Request fields
  wire [   `THB_OP_W-1:0] op = d_req_reg[`THB_CR_OP_MSB:`THB_CR_OP_LSB];
  wire [`THB_SCOPE_W-1:0] scope = d_req_reg[`THB_CR_SCOPE_MSB:`THB_CR_SCOPE_LSB];
  wire [  `THB_SEM_W-1:0] sem = d_req_reg[`THB_CR_SEM_MSB:`THB_CR_SEM_LSB];
  wire [`THB_MTYPE_W-1:0] mtype = d_req_reg[`THB_CR_MTYPE_MSB:`THB_CR_MTYPE_LSB];
  wire [ `THB_ADDR_W-1:0] addr = d_req_reg[`THB_CR_ADDR_MSB:`THB_CR_ADDR_LSB];
  wire [ `THB_MASK_W-1:0] mask = d_req_reg[`THB_CR_MASK_MSB:`THB_CR_MASK_LSB];
  wire [      BEAT_W-1:0] wdata = d_req_reg[`THB_CR_WDATA_MSB:`THB_CR_WDATA_LSB];
  wire [      LINE_W-1:0] line = addr[`THB_ADDR_W-1:`THB_ADDR_LINE_LSB];
  wire [       SET_W-1:0] set = addr[`THB_ADDR_LINE_LSB+:SET_W];
  wire                    chunk = addr[`THB_ADDR_CHUNK_LSB];

  assign d_wave = d_req_reg[`THB_CR_WAVE_MSB:`THB_CR_WAVE_LSB];
  assign d_tag  = d_req_reg[`THB_CR_TAG_MSB:`THB_CR_TAG_LSB];

  // ===========================================================================
  // Hazards against the two previous decide cycles
  // ===========================================================================

  // Tag or valid changes of a set: younger operations of that set replay
  reg  [               1:0] hist_tag_valid_reg;
  reg  [         SET_W-1:0] hist_tag_set_reg     [0:1];
  // Store-hit writes: forwarded into the younger operation's chunk
  reg  [               1:0] hist_data_valid_reg;
  reg  [     SET_W+WAY_W:0] hist_data_addr_reg   [0:1];
  reg  [        BEAT_W-1:0] hist_data_reg        [0:1];
  // Allocations of the previous cycle, not yet seen by the compare stage
  reg                       prev_mshr_valid_reg;
  reg  [        LINE_W-1:0] prev_mshr_line_reg;
  reg  [`THB_L1_MSHR_W-1:0] prev_mshr_index_reg;
  reg                       prev_wcb_valid_reg;
  reg  [        LINE_W-1:0] prev_wcb_line_reg;
  reg  [ `THB_L1_WCB_W-1:0] prev_wcb_index_reg;

  wire [         WAY_W-1:0] hit_way;
  wire                      hit_any = |d_hit_reg;

  thb_prio_enc #(
      .N(WAYS)
  ) u_hit_enc (
      .in   (d_hit_reg),
      .index(hit_way),
      .found()
  );

  wire [SET_W+WAY_W:0] my_data_addr = {set, chunk, hit_way};
  wire fwd0 = hist_data_valid_reg[0] && (hist_data_addr_reg[0] == my_data_addr);
  wire fwd1 = hist_data_valid_reg[1] && (hist_data_addr_reg[1] == my_data_addr);
  wire tag_hazard = (hist_tag_valid_reg[0] && (hist_tag_set_reg[0] == set)) ||
      (hist_tag_valid_reg[1] && (hist_tag_set_reg[1] == set));
  wire [BEAT_W-1:0] sel_data = fwd0 ? hist_data_reg[0] : fwd1 ? hist_data_reg[1] :
      d_data_reg[BEAT_W-1:0];

  // Data parity of the hit chunk
  wire [BYTES-1:0] byte_bad;
  genvar g;
  generate
    for (g = 0; g < BYTES; g = g + 1) begin : gen_data_check
      assign byte_bad[g] = ^{d_data_reg[BEAT_W+g], d_data_reg[8*g+:8]};
    end
  endgenerate
  // Only accesses check parity. A fence's compare results belong to the set
  // of its unused address field and would log another line's error.
  wire checked = (op != `THB_OP_FENCE);
  wire data_err = checked && hit_any && !fwd0 && !fwd1 && (|byte_bad);
  wire tag_err = checked && (|d_tag_err_reg);
  wire hit_ok = hit_any && !data_err;

  // MSHR and WCB matches, with the previous allocation added
  wire [MSHRS-1:0] mshr_match = d_mshr_match_reg |
      ({MSHRS{prev_mshr_valid_reg && (prev_mshr_line_reg == line)}} &
       ({{(MSHRS - 1) {1'b0}}, 1'b1} << prev_mshr_index_reg));
  wire [WCBS-1:0] wcb_match = (d_wcb_match_reg |
      ({WCBS{prev_wcb_valid_reg && (prev_wcb_line_reg == line)}} &
       ({{(WCBS - 1) {1'b0}}, 1'b1} << prev_wcb_index_reg))) & wcb_valid_vec;
  wire [MSHRS-1:0] mshr_live = mshr_match & mshr_valid_vec;
  wire [MSHRS-1:0] mshr_current = mshr_live & ~mshr_noinstall_vec &
      ~(mshr_gen_vec ^ {MSHRS{cur_gen}});
  wire [MSHRS-1:0] mshr_open = mshr_current & ~mshr_filled_vec;
  wire mshr_filled_wait = |(mshr_current & mshr_filled_vec);
  wire [`THB_L1_MSHR_W-1:0] mshr_open_index;
  wire mshr_open_found;
  wire [WCBS-1:0] wcb_unqueued = wcb_match & ~wcb_queued_vec;
  wire [WCBS-1:0] wcb_open = wcb_unqueued & ~(wcb_epoch_vec ^{WCBS{cur_epoch}});
  wire wcb_stale = |(wcb_unqueued & (wcb_epoch_vec ^{WCBS{cur_epoch}}));
  wire [`THB_L1_WCB_W-1:0] wcb_open_index;
  wire wcb_open_found;

  thb_prio_enc #(
      .N(MSHRS)
  ) u_mshr_open_enc (
      .in   (mshr_open),
      .index(mshr_open_index),
      .found(mshr_open_found)
  );

  thb_prio_enc #(
      .N(WCBS)
  ) u_wcb_open_enc (
      .in   (wcb_open),
      .index(wcb_open_index),
      .found(wcb_open_found)
  );

  assign mshr_count_index = mshr_open_index;
  wire merge_full = (mshr_count_value == `THB_L1_MERGE);

  // ===========================================================================
  // Decide
  // ===========================================================================

  wire core = d_valid_reg && !d_fill_reg;
  wire is_load = core && (op == `THB_OP_LOAD);
  wire is_store = core && (op == `THB_OP_STORE);
  wire is_atomic = core && (op == `THB_OP_ATOMIC);
  wire is_fence = core && (op == `THB_OP_FENCE);
  wire [`THB_SEM_W-1:0] sem_eff = (op == `THB_OP_FENCE && sem == `THB_SEM_NONE) ?
      `THB_SEM_ACQ_REL : sem;
  wire has_acq = sem_eff[0];
  wire has_rel = sem_eff[1];
  wire scoped = (scope != `THB_SCOPE_WG);
  wire sys = (scope == `THB_SCOPE_SYSTEM);
  wire uncached = (mtype == `THB_MTYPE_UNCACHED);
  wire load_acq = has_acq && scoped;
  wire load_forced = load_acq || uncached || (sys && mtype == `THB_MTYPE_SYSTEM);
  wire store_release = is_store && has_rel;
  wire store_bypass = is_store && (uncached || has_rel);
  wire store_plain = is_store && !store_bypass;
  wire store_empty = store_plain && (mask == {`THB_MASK_W{1'b0}});
  wire rel_wait = (store_release || is_atomic) && has_rel && scoped;
  wire rel_ready = scope_rel_done_vec[d_wave];
  wire atomic_acq = is_atomic && has_acq && scoped;
  wire access = is_load || is_store || is_atomic;
  wire wcb_full_wait = !wcb_free_found;

  // Reasons to replay, in order of precedence
  wire block_hazard = access && !store_empty && (tag_hazard || wcb_stale);
  wire block_release = rel_wait && !rel_ready;
  wire block_load = is_load && (load_forced ? (!mshr_free_found || !sendq_room) :
      hit_ok ? !hit_fifo_ready :
      mshr_filled_wait ? 1'b1 :
      mshr_open_found ? merge_full : (!mshr_free_found || !sendq_room));
  wire block_store = store_plain && !store_empty &&
      (!sendq_room || (!wcb_open_found && wcb_full_wait));
  wire block_bypass = (store_bypass || is_atomic) && (!slot_free_found || !sendq_room);

  // Another release waits for the parked one, because its drain must cover
  // the parked store, which is counted only when it is sent
  wire starts_release = rel_wait || (is_fence && has_rel && scoped);
  wire block_park = !d_park_reg && park_valid &&
      ((access && !store_empty && d_park_line_reg) || starts_release);

  // An access with a parity error waits while the second event of an earlier
  // access is pending, so no event is dropped
  wire evt_pending;
  wire block_event = core && !store_empty && (tag_err || data_err) && evt_pending;

  wire block = block_hazard || block_release || block_load || block_store || block_bypass ||
      block_park || block_event;

  // A release that can be parked retires from the queue instead of replaying
  assign park_take = core && !d_park_reg && block_release && !park_valid && scope_idle_vec[d_wave];

  assign replay = core && block && !park_take;
  wire go = core && !block;
  assign retire = !d_park_reg && (go || park_take);
  assign park_leave = go && d_park_reg;

  // Parity errors turn the way invalid and the access into a miss
  wire err_inval = go && !store_empty && (tag_err || data_err);
  wire bypass_inval = go && (store_bypass || is_atomic) && hit_any;
  wire load_hit = go && is_load && !load_forced && hit_ok;
  wire load_miss = go && is_load && !load_hit;
  wire load_merge = load_miss && !load_forced && mshr_open_found;
  wire load_alloc = load_miss && !load_merge;
  wire store_go = go && store_plain && !store_empty;
  wire store_hit = store_go && hit_ok;
  wire bypass_go = go && (store_bypass || is_atomic);
  wire wcb_ahead = (load_alloc || bypass_go) && wcb_open_found;

  // Oldest open entry leaves when a new one is needed and none is in flight
  wire wcb_evict = store_plain && !store_empty && !block_hazard && sendq_room && !wcb_open_found &&
      wcb_full_wait && wcb_oldest_found && !(|(wcb_valid_vec & wcb_queued_vec));

  // ===========================================================================
  // Decide outputs
  // ===========================================================================

  wire [`THB_MR_W-1:0] entry = {
    (load_acq && is_load) || atomic_acq, cur_epoch, chunk, d_wave, d_tag
  };

  // MSHRs
  assign mshr_alloc_en = load_alloc;
  assign mshr_alloc_line = line;
  assign mshr_alloc_mtype = mtype;
  assign mshr_alloc_sysscope = sys;
  assign mshr_alloc_noinstall = load_forced;
  assign mshr_merge_en = load_merge;
  assign mshr_merge_index = mshr_open_index;
  assign mshr_entry = entry;
  assign mshr_mark_en = store_go || bypass_go;
  assign mshr_mark_vec = mshr_live;

  // WCB
  assign wcb_write_en = store_go;
  assign wcb_write_alloc = !wcb_open_found;
  assign wcb_write_index = wcb_open_index;
  assign wcb_write_line = line;
  assign wcb_write_mtype = mtype;
  assign wcb_write_chunk = chunk;
  assign wcb_write_mask = mask;
  assign wcb_write_data = wdata;
  assign wcb_write_wave = d_wave;

  // The chunk is read for the merge unless the store allocates or covers it
  assign wcb_merge_read = store_plain && !store_empty && wcb_open_found && !(&mask);
  wire wcb_send_full = store_go && wcb_write_full;
  assign wcb_push_en = wcb_ahead || wcb_send_full || wcb_evict;
  assign wcb_push_index = wcb_evict ? wcb_oldest_index : wcb_open_index;

  // Send queue: the WCB entry of the line goes first
  wire [`THB_SC_W-1:0] wcb_cmd = {2'd0, wcb_push_index, `THB_SC_WCB};
  wire [`THB_SC_W-1:0] own_cmd = load_alloc ? {mshr_free_index, `THB_SC_MSHR} :
      {3'd0, slot_free_index, `THB_SC_SLOT};
  wire own_push = load_alloc || bypass_go;

  assign push0_en  = wcb_push_en || own_push;
  assign push0_cmd = wcb_push_en ? wcb_cmd : own_cmd;
  assign push1_en  = wcb_push_en && own_push;
  assign push1_cmd = own_cmd;

  // Bypass slot
  reg [`THB_XREQ_W-1:0] slot_req;
  always @(*) begin
    slot_req = {`THB_XREQ_W{1'b0}};
    slot_req[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] = is_atomic ? `THB_XOP_ATOMIC : `THB_XOP_WRITE;
    slot_req[`THB_XREQ_MTYPE_MSB:`THB_XREQ_MTYPE_LSB] = mtype;
    slot_req[`THB_XREQ_SYSSCOPE] = sys;
    slot_req[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB] = `THB_SIZE_64;
    slot_req[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB] = is_atomic ? addr :
        {addr[`THB_ADDR_W-1:`THB_ADDR_CHUNK_LSB], 6'd0};
    slot_req[`THB_XREQ_AMO_OP_MSB:`THB_XREQ_AMO_OP_LSB] =
        d_req_reg[`THB_CR_AMO_OP_MSB:`THB_CR_AMO_OP_LSB];
    slot_req[`THB_XREQ_AMO_SIZE] = d_req_reg[`THB_CR_AMO_SIZE];
    slot_req[`THB_XREQ_AMO_CMP_MSB:`THB_XREQ_AMO_CMP_LSB] =
        d_req_reg[`THB_CR_AMO_CMP_MSB:`THB_CR_AMO_CMP_LSB];
    slot_req[`THB_XREQ_UNIT] = `THB_UNIT_L1;
    slot_req[`THB_XREQ_INDEX_MSB:`THB_XREQ_INDEX_LSB] = `THB_L1_SRC_SLOT | {4'd0, slot_free_index};
  end

  assign slot_alloc_en = bypass_go;
  assign slot_alloc_req = slot_req;
  assign slot_alloc_data = wdata;
  assign slot_alloc_mask = mask;
  assign slot_alloc_entry = entry;
  assign slot_alloc_respond = store_release;

  // Scope unit
  wire start_fence = go && is_fence;
  wire start_release = core && rel_wait && !rel_ready && scope_idle_vec[d_wave] && !block_park;
  wire start_acq_data = (go && is_load && load_acq) || (bypass_go && atomic_acq);

  assign scope_start_en = start_fence || start_release || start_acq_data;
  assign scope_start_kind = start_fence ? KIND_FENCE : start_release ? KIND_RELEASE : KIND_ACQ_DATA;
  assign scope_start_rel = has_rel && scoped;
  assign scope_start_rel_sys = sys;
  assign scope_start_acq = has_acq && scoped;
  assign scope_start_acq_sys = sys;
  assign scope_rel_clear_en = go && rel_wait;

  // Counters
  assign item_inc_en = (store_go && !wcb_open_found) || bypass_go;
  assign wave_wr_inc_en = (store_go && wcb_write_wave_new) || bypass_go;
  assign ld_inc_en = load_miss;

  // ===========================================================================
  // Array updates
  // ===========================================================================

  wire fill_op = d_valid_reg && d_fill_reg;
  reg fill_install_reg;
  reg [WAY_W-1:0] fill_way_reg;
  wire [SET_W-1:0] fill_set = fill_line[SET_W-1:0];
  wire fill_install0 = fill_op && !d_fill_chunk_reg && fill_installable;
  wire fill_install1 = fill_op && d_fill_chunk_reg && fill_install_reg && fill_installable;

  assign fill_buf = d_fill_buf_reg;
  assign fill_chunk = d_fill_chunk_reg;
  assign fill_done = fill_op && d_fill_chunk_reg;
  assign arr_victim_set = fill_set;

  // Store hit merges its bytes into the chunk read with it
  reg [BEAT_W-1:0] store_merged;
  integer i;
  always @(*) begin
    for (i = 0; i < BYTES; i = i + 1) begin
      store_merged[8*i+:8] = mask[i] ? wdata[8*i+:8] : sel_data[8*i+:8];
    end
  end

  assign arr_inv_en = err_inval || bypass_inval || fill_install0;
  assign arr_inv_set = fill_op ? fill_set : set;
  assign arr_inv_ways = fill_op ? ({{(WAYS - 1) {1'b0}}, 1'b1} << arr_victim_way) :
      ((d_tag_err_reg | (data_err ? d_hit_reg : {WAYS{1'b0}})) & {WAYS{err_inval}}) |
      (d_hit_reg & {WAYS{bypass_inval}});

  assign arr_tag_wr_en = fill_install1;
  assign arr_tag_wr_set = fill_set;
  assign arr_tag_wr_way = fill_way_reg;
  assign arr_tag_wr_tag = fill_line[LINE_W-1:SET_W];

  assign arr_data_wr_en = fill_install0 || fill_install1 || store_hit;
  assign arr_data_wr_set = fill_op ? fill_set : set;
  assign arr_data_wr_way = fill_install0 ? arr_victim_way : fill_op ? fill_way_reg : hit_way;
  assign arr_data_wr_chunk = fill_op ? d_fill_chunk_reg : chunk;
  assign arr_data_wr_data = fill_op ? fill_data : store_merged;

  wire tag_change = arr_inv_en || arr_tag_wr_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_tag_valid_reg  <= 2'b00;
      hist_data_valid_reg <= 2'b00;
      prev_mshr_valid_reg <= 1'b0;
      prev_wcb_valid_reg  <= 1'b0;
      fill_install_reg    <= 1'b0;
    end else begin
      hist_tag_valid_reg  <= {hist_tag_valid_reg[0], tag_change};
      hist_data_valid_reg <= {hist_data_valid_reg[0], store_hit};
      prev_mshr_valid_reg <= load_alloc;
      prev_wcb_valid_reg  <= store_go && !wcb_open_found;
      if (fill_op && !d_fill_chunk_reg) begin
        fill_install_reg <= fill_install0;
      end
    end
  end

  always @(posedge clk) begin
    hist_tag_set_reg[0]   <= arr_inv_set;
    hist_tag_set_reg[1]   <= hist_tag_set_reg[0];
    hist_data_addr_reg[0] <= {set, chunk, hit_way};
    hist_data_addr_reg[1] <= hist_data_addr_reg[0];
    hist_data_reg[0]      <= store_merged;
    hist_data_reg[1]      <= hist_data_reg[0];
    prev_mshr_line_reg    <= line;
    prev_mshr_index_reg   <= mshr_free_index;
    prev_wcb_line_reg     <= line;
    prev_wcb_index_reg    <= wcb_free_index;
    if (fill_install0) begin
      fill_way_reg <= arr_victim_way;
    end
  end

  // ===========================================================================
  // Hit responses and error events
  // ===========================================================================

  wire [HIT_W-1:0] hit_head;

  thb_fifo #(
      .WIDTH(HIT_W),
      .DEPTH(4)
  ) u_hit_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(load_hit),
      .s_ready(hit_fifo_ready),
      .s_data ({d_tag, sel_data}),
      .m_valid(hit_valid),
      .m_ready(hit_ready),
      .m_data (hit_head),
      .count  ()
  );

  assign hit_tag  = hit_head[HIT_W-1:BEAT_W];
  assign hit_data = hit_head[BEAT_W-1:0];

  thb_l1_events u_events (
      .clk         (clk),
      .rst_n       (rst_n),
      .err_inval   (err_inval),
      .tag_err     (tag_err),
      .data_err    (data_err),
      .line        (line),
      .tag_err_ways(d_tag_err_reg),
      .hit_ways    (d_hit_reg),
      .pending     (evt_pending),
      .m_evt_valid (m_evt_valid),
      .m_evt_data  (m_evt_data)
  );

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
