// =============================================================================
// thb_l1_chk.sv
// Bound checkers for thb_l1 and its MSHRs and WCB
// =============================================================================

`include "thb_defs.vh"

// =============================================================================
// Ports of thb_l1
// =============================================================================

module thb_l1_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_done,
    input logic                       s_core_valid,
    input logic                       s_core_ready,
    input logic [      `THB_OP_W-1:0] s_core_op,
    input logic [     `THB_SEM_W-1:0] s_core_sem,
    input logic [`THB_CORE_TAG_W-1:0] s_core_tag,
    input logic                       s_core_rsp_valid,
    input logic                       s_core_rsp_ready,
    input logic [`THB_CORE_TAG_W-1:0] s_core_rsp_tag,
    input logic [    `THB_BEAT_W-1:0] s_core_rsp_data,
    input logic                       s_zb_ready,
    input logic                       s_zb_wready,
    input logic                       s_zb_rsp_valid,
    input logic                       s_zb_rsp_ready,
    input logic [  `THB_ZB_TAG_W-1:0] s_zb_rsp_tag,
    input logic                       m_req_valid,
    input logic [   `THB_SLICE_W-1:0] m_req_slice,
    input logic [    `THB_XREQ_W-1:0] m_req_data,
    input logic [`THB_NUM_SLICES-1:0] s_req_credit,
    input logic                       m_wd_valid,
    input logic [   `THB_SLICE_W-1:0] m_wd_slice,
    input logic [`THB_NUM_SLICES-1:0] s_wd_credit,
    input logic                       s_rsp_valid,
    input logic                       s_rsp_ready,
    input logic [    `THB_XRSP_W-1:0] s_rsp_data,
    input logic                       s_ack_valid,
    input logic                       s_ack_ready
);

  `include "thb_slice_hash.vh"

  localparam int SLICES = `THB_NUM_SLICES;
  localparam int TAGS = 1 << `THB_CORE_TAG_W;

  // ---------------------------------------------------------------------------
  // Reset and initialization
  // ---------------------------------------------------------------------------

  a_no_ready_before_init :
  assert property (@(posedge clk) (!rst_n || !init_done) |-> !(s_core_ready || s_zb_ready || s_zb_wready));

  a_no_send_in_reset :
  assert property (@(posedge clk) !rst_n |=> (!m_req_valid && !m_wd_valid) || !rst_n);

  a_no_rsp_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_core_rsp_valid && !s_zb_rsp_valid);

  // ---------------------------------------------------------------------------
  // Handshakes held until taken
  // ---------------------------------------------------------------------------

  a_core_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_core_rsp_valid && !s_core_rsp_ready |=> s_core_rsp_valid && $stable(
      s_core_rsp_tag
  ) && $stable(
      s_core_rsp_data
  ));

  a_zb_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_zb_rsp_valid && !s_zb_rsp_ready |=> s_zb_rsp_valid && $stable(
      s_zb_rsp_tag
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_core_ready, s_core_rsp_valid, m_req_valid, m_wd_valid, s_rsp_ready, s_ack_ready}
  ));

  // ---------------------------------------------------------------------------
  // Response beats of one packet arrive back to back
  // ---------------------------------------------------------------------------

  localparam int SOURCE_W = `THB_XRSP_INDEX_MSB - `THB_XRSP_INDEX_LSB + 2;

  wire  [SOURCE_W-1:0] rsp_source = s_rsp_data[`THB_XRSP_INDEX_MSB:`THB_XRSP_UNIT];
  logic                rsp_open_reg;
  logic [SOURCE_W-1:0] rsp_open_source_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_open_reg <= 1'b0;
    end else if (s_rsp_valid && s_rsp_ready) begin
      rsp_open_reg        <= !s_rsp_data[`THB_XRSP_LAST];
      rsp_open_source_reg <= rsp_source;
    end
  end

  a_rsp_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rsp_valid && rsp_open_reg |-> rsp_source == rsp_open_source_reg);

  // ---------------------------------------------------------------------------
  // Credits held by the L1, per slice
  // ---------------------------------------------------------------------------

  int req_held[SLICES];
  int wd_held [SLICES];

  always @(posedge clk) begin
    for (int s = 0; s < SLICES; s++) begin
      if (!rst_n) begin
        req_held[s] <= 0;
        wd_held[s]  <= 0;
      end else begin
        req_held[s] <= req_held[s] + int'(m_req_valid && m_req_slice == s) - int'(s_req_credit[s]);
        wd_held[s]  <= wd_held[s] + int'(m_wd_valid && m_wd_slice == s) - int'(s_wd_credit[s]);
      end
    end
  end

  for (genvar s = 0; s < SLICES; s++) begin : gen_credit
    a_req_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_held[s] >= 0 && req_held[s] <= `THB_XREQ_QDEPTH);

    a_wd_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        wd_held[s] >= 0 && wd_held[s] <= `THB_XWD_QDEPTH);
  end

  // Requests with an address go to the slice of their address
  a_slice_hash :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && (m_req_data[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] <= `THB_XOP_ATOMIC) |->
      m_req_slice == thb_slice_of(
      m_req_data[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB]
  ));

  // ---------------------------------------------------------------------------
  // One response per request that has one
  // ---------------------------------------------------------------------------

  bit tag_open[TAGS];
  bit rsp_unknown;
  bit rsp_double;

  always @(posedge clk) begin
    bit responds;
    responds = (s_core_op != `THB_OP_STORE) || s_core_sem[1];
    if (!rst_n) begin
      for (int t = 0; t < TAGS; t++) tag_open[t] <= 1'b0;
      rsp_unknown <= 1'b0;
      rsp_double  <= 1'b0;
    end else begin
      rsp_unknown <= s_core_rsp_valid && s_core_rsp_ready && !tag_open[s_core_rsp_tag];
      rsp_double  <= s_core_valid && s_core_ready && responds && tag_open[s_core_tag] &&
          !(s_core_rsp_valid && s_core_rsp_ready && s_core_rsp_tag == s_core_tag);
      if (s_core_rsp_valid && s_core_rsp_ready) tag_open[s_core_rsp_tag] <= 1'b0;
      if (s_core_valid && s_core_ready && responds) tag_open[s_core_tag] <= 1'b1;
    end
  end

  a_response_for_request :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_unknown);

  a_tag_reused_open :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_double);

endmodule

// =============================================================================
// MSHR invariants
// =============================================================================

module thb_l1_mshr_chk #(
    parameter int MSHRS  = `THB_L1_MSHRS,
    parameter int LINE_W = 33
) (
    input logic              clk,
    input logic              rst_n,
    input logic              cur_gen,
    input logic [ MSHRS-1:0] valid_reg,
    input logic [ MSHRS-1:0] noinstall_reg,
    input logic [ MSHRS-1:0] gen_reg,
    input logic [LINE_W-1:0] line_reg     [MSHRS],
    input logic [       1:0] mtype_reg    [MSHRS],
    input logic [       3:0] count_reg    [MSHRS],
    input logic              alloc_en,
    input logic [       1:0] alloc_mtype,
    input logic              free_found,
    input logic              merge_en,
    input logic [       5:0] merge_index,
    input logic              beat_valid,
    input logic              beat_ready
);

  bit two_installable;
  bit count_bad;

  always @(posedge clk) begin
    bit dup;
    bit bad;
    dup = 1'b0;
    bad = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      if (valid_reg[i] && (count_reg[i] == 0 || count_reg[i] > `THB_L1_MERGE)) bad = 1'b1;
      for (int j = i + 1; j < MSHRS; j++) begin
        if (valid_reg[i] && valid_reg[j] && !noinstall_reg[i] && !noinstall_reg[j] &&
            gen_reg[i] == cur_gen && gen_reg[j] == cur_gen && line_reg[i] == line_reg[j])
          dup = 1'b1;
      end
    end
    two_installable <= dup;
    count_bad <= bad;
  end

  a_one_installable_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_installable);

  a_merge_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) !count_bad);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_en |-> free_found);

  a_merge_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_en |-> valid_reg[merge_index] && !noinstall_reg[merge_index] &&
      count_reg[merge_index] < `THB_L1_MERGE);

  a_merge_same_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_en |-> mtype_reg[merge_index] == alloc_mtype);

  a_alloc_or_merge :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_en && merge_en));

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({beat_valid, beat_ready}));

endmodule

// =============================================================================
// WCB invariants
// =============================================================================

module thb_l1_wcb_chk #(
    parameter int ENTRIES = `THB_L1_WCB_ENTRIES,
    parameter int LINE_W  = 33
) (
    input logic               clk,
    input logic               rst_n,
    input logic               cur_epoch,
    input logic [ENTRIES-1:0] valid_reg,
    input logic [ENTRIES-1:0] queued_reg,
    input logic [ENTRIES-1:0] epoch_reg,
    input logic [ LINE_W-1:0] line_reg        [ENTRIES],
    input logic [        1:0] mtype_reg       [ENTRIES],
    input logic               ack_en,
    input logic [        3:0] ack_index,
    input logic               push_en,
    input logic [        3:0] push_index,
    input logic               write_en,
    input logic               write_alloc,
    input logic [        3:0] write_index,
    input logic [        1:0] write_mtype,
    input logic               write_chunk,
    input logic               free_found,
    input logic               merge_read,
    input logic               beat_read,
    input logic [        3:0] beat_index,
    input logic               beat_half,
    input logic               merge_valid_reg,
    input logic [        4:0] merge_row_reg,
    input logic               bypass_valid_reg
);

  bit two_open;

  always @(posedge clk) begin
    bit dup;
    dup = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (valid_reg[i] && valid_reg[j] && !queued_reg[i] && !queued_reg[j] &&
            epoch_reg[i] == cur_epoch && epoch_reg[j] == cur_epoch && line_reg[i] == line_reg[j])
          dup = 1'b1;
      end
    end
    two_open <= dup;
  end

  a_one_open_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_open);

  a_ack_sent_entry :
  assert property (@(posedge clk) disable iff (!rst_n) ack_en |-> valid_reg[ack_index] && queued_reg[ack_index]);

  a_push_open_entry :
  assert property (@(posedge clk) disable iff (!rst_n) push_en |-> valid_reg[push_index] && !queued_reg[push_index]);

  a_merge_open_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_en && !write_alloc |-> valid_reg[write_index] && !queued_reg[write_index]);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) write_en && write_alloc |-> free_found);

  a_merge_same_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_en && !write_alloc |-> mtype_reg[write_index] == write_mtype);

  // Data RAM: one read a cycle, a merge read of the row being written takes
  // the bypass, and a beat is read only from a queued entry whose last write
  // has landed
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(merge_read && beat_read));

  a_merge_read_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read && write_en |-> !write_alloc && valid_reg[write_index] && !queued_reg[write_index]);

  a_merge_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_read && merge_valid_reg && ({write_index, write_chunk} == merge_row_reg)
      |=> bypass_valid_reg);

  a_no_bypass_without_read :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_read |=> !bypass_valid_reg);

  a_beat_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_read && merge_valid_reg |-> ({beat_index, beat_half} != merge_row_reg));

  a_beat_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_read |-> valid_reg[beat_index] && queued_reg[beat_index]);

  a_beat_no_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_read |-> !(write_en && !write_alloc && write_index == beat_index));

  a_ram_write_valid :
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid_reg |-> valid_reg[merge_row_reg[4:1]]);

endmodule

// =============================================================================
// Release park
// =============================================================================

module thb_l1_park_chk (
    input logic clk,
    input logic rst_n,
    input logic valid_reg,
    input logic busy_reg,
    input logic ready,
    input logic take,
    input logic issue,
    input logic leave,
    input logic replay
);

  a_busy_valid :
  assert property (@(posedge clk) disable iff (!rst_n) busy_reg |-> valid_reg);

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !valid_reg);

  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> ready);

  a_leave_busy :
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> busy_reg);

  a_take_no_replay :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !replay);

endmodule

// Queue retirement around the park, checked in thb_l1_pipe
module thb_l1_retire_chk (
    input logic clk,
    input logic rst_n,
    input logic park_take,
    input logic park_leave,
    input logic replay,
    input logic retire
);

  a_take_retires :
  assert property (@(posedge clk) disable iff (!rst_n) park_take |-> retire && !replay);

  a_leave_no_retire :
  assert property (@(posedge clk) disable iff (!rst_n) park_leave |-> !retire);

endmodule

// =============================================================================
// Fences, checked in thb_l1_issue and thb_l1_pipe
// =============================================================================

// A fence's address field is ignored, so it reads no array and acts on no
// parity error
module thb_l1_fence_read_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 arr_rd_en,
    input logic [`THB_CR_W-1:0] s1_req_reg
);

  wire s1_fence = s1_req_reg[`THB_CR_OP_MSB:`THB_CR_OP_LSB] == `THB_OP_FENCE;

  a_fence_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) s1_fence |-> !arr_rd_en);

endmodule

module thb_l1_fence_chk (
    input logic clk,
    input logic rst_n,
    input logic is_fence,
    input logic err_inval,
    input logic tag_err,
    input logic data_err
);

  a_fence_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) is_fence |-> !(err_inval || tag_err || data_err));

endmodule

// =============================================================================
// Array controls taken from flops, checked in thb_l1_issue and thb_l1_pipe
// =============================================================================

// The read flops match the S1 operation they were issued with
module thb_l1_read_en_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     arr_rd_en,
    input logic [`THB_L1_SET_W-1:0] arr_rd_set,
    input logic                     arr_rd_chunk,
    input logic                     s1_valid_reg,
    input logic                     s1_fill_reg,
    input logic [    `THB_CR_W-1:0] s1_req_reg
);

  localparam int S_CHUNK = `THB_CR_ADDR_LSB + `THB_ADDR_CHUNK_LSB;
  localparam int S_SET = `THB_CR_ADDR_LSB + `THB_ADDR_LINE_LSB;

  wire s1_fence = s1_req_reg[`THB_CR_OP_MSB:`THB_CR_OP_LSB] == `THB_OP_FENCE;

  a_read_en_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_rd_en == (s1_valid_reg && !s1_fill_reg && !s1_fence));

  a_read_addr_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_rd_en |-> arr_rd_set == s1_req_reg[S_SET+:`THB_L1_SET_W] &&
      arr_rd_chunk == s1_req_reg[S_CHUNK]);

endmodule

// The write set and chunk chosen in S2 are those of the fill buffer or
// request in D
module thb_l1_wr_set_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      d_valid,
    input logic                      d_fill,
    input logic                      d_fill_chunk,
    input logic [     `THB_CR_W-1:0] d_req,
    input logic [`THB_L1_LINE_W-1:0] fill_line,
    input logic [ `THB_L1_SET_W-1:0] d_wr_set,
    input logic                      d_wr_chunk
);

  localparam int S_CHUNK = `THB_CR_ADDR_LSB + `THB_ADDR_CHUNK_LSB;
  localparam int S_SET = `THB_CR_ADDR_LSB + `THB_ADDR_LINE_LSB;

  wire [`THB_L1_SET_W-1:0] expected_set = d_fill ? fill_line[`THB_L1_SET_W-1:0] :
      d_req[S_SET+:`THB_L1_SET_W];
  wire expected_chunk = d_fill ? d_fill_chunk : d_req[S_CHUNK];

  a_wr_set_matches :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> d_wr_set == expected_set);

  a_wr_chunk_matches :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> d_wr_chunk == expected_chunk);

endmodule

// The merge-full and WCB flags are AND-ORs of the open vectors, so at most
// one MSHR and one WCB entry may be open for the line in D
module thb_l1_merge_chk (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           d_valid,
    input logic [      `THB_L1_MSHRS-1:0] mshr_open,
    input logic [`THB_L1_WCB_ENTRIES-1:0] wcb_open
);

  a_one_open_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> $onehot0(mshr_open));

  a_one_open_wcb :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> $onehot0(wcb_open));

endmodule

// The WCB flags picked by the one-hot open entry match the indexed entry
module thb_l1_wcb_flags_chk (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           write_en,
    input logic                           write_alloc,
    input logic [      `THB_L1_WCB_W-1:0] write_index,
    input logic [`THB_L1_WCB_ENTRIES-1:0] write_select,
    input logic [        `THB_WAVE_W-1:0] write_wave,
    input logic [      2*`THB_MASK_W-1:0] mask_before,
    input logic [      2*`THB_MASK_W-1:0] write_mask_line,
    input logic [         `THB_WAVES-1:0] waves_before,
    input logic                           write_full,
    input logic                           write_wave_new
);

  a_select_matches_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_en |-> write_select == (write_alloc ? '0 : (`THB_L1_WCB_ENTRIES'(1) << write_index)));

  a_full_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_en |-> write_full == &(mask_before | write_mask_line));

  a_wave_new_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_en |-> write_wave_new == !waves_before[write_wave]);

endmodule

// =============================================================================
// Parity error events
// =============================================================================

module thb_l1_event_chk (
    input logic clk,
    input logic rst_n,
    input logic err_inval,
    input logic pending_reg,
    input logic m_evt_valid
);

  a_event_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) err_inval |-> !pending_reg);

  a_pending_sent :
  assert property (@(posedge clk) disable iff (!rst_n) pending_reg |-> m_evt_valid);

endmodule

// =============================================================================
// Transit RAM error records
// =============================================================================

// Every record offered by a transit RAM finds room, and the fatal state
// holds until reset
module thb_l1_evq_chk (
    input logic clk,
    input logic rst_n,
    input logic wcb_evt_valid,
    input logic wcb_ready,
    input logic scope_evt_valid,
    input logic scope_ready,
    input logic mshr_evt_valid,
    input logic mshr_evt_ready,
    input logic mshr_fatal,
    input logic pipe_evt_valid,
    input logic m_evt_valid,
    input logic fatal
);

  a_wcb_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) wcb_evt_valid |-> wcb_ready);

  a_scope_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) scope_evt_valid |-> scope_ready);

  a_fatal_taken :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_fatal |-> mshr_evt_valid && mshr_evt_ready);

  a_fatal_held :
  assert property (@(posedge clk) disable iff (!rst_n) fatal |=> fatal);

  a_fatal_set :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_fatal |=> fatal);

  a_pipe_record_sent :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_evt_valid |=> m_evt_valid);

endmodule

// An answer never leaves for a merged request that could not be corrected
module thb_l1_mshr_ans_chk (
    input logic clk,
    input logic rst_n,
    input logic ans_valid,
    input logic slot_lost,
    input logic evt_valid,
    input logic evt_ready,
    input logic slot_bad,
    input logic ans_logged_reg
);

  a_no_answer_lost :
  assert property (@(posedge clk) disable iff (!rst_n) ans_valid |-> !slot_lost);

  a_logged_before_answer :
  assert property (@(posedge clk) disable iff (!rst_n) ans_valid && slot_bad |-> ans_logged_reg);

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready |=> evt_valid);

endmodule

bind thb_l1 thb_l1_chk u_thb_l1_chk (.*);

bind thb_l1_evq thb_l1_evq_chk u_thb_l1_evq_chk (.*);

bind thb_l1_mshr thb_l1_mshr_ans_chk u_thb_l1_mshr_ans_chk (.*);

bind thb_l1_park thb_l1_park_chk u_thb_l1_park_chk (.*);

bind thb_l1_pipe thb_l1_retire_chk u_thb_l1_retire_chk (.*);

bind thb_l1_events thb_l1_event_chk u_thb_l1_event_chk (.*);

bind thb_l1_issue thb_l1_fence_read_chk u_thb_l1_fence_read_chk (.*);

bind thb_l1_pipe thb_l1_fence_chk u_thb_l1_fence_chk (.*);

bind thb_l1_issue thb_l1_read_en_chk u_thb_l1_read_en_chk (.*);

bind thb_l1_pipe thb_l1_wr_set_chk u_thb_l1_wr_set_chk (.*);

bind thb_l1_pipe thb_l1_merge_chk u_thb_l1_merge_chk (.*);

bind thb_l1_wcb thb_l1_wcb_flags_chk u_thb_l1_wcb_flags_chk (.*);

bind thb_l1_mshr thb_l1_mshr_chk u_thb_l1_mshr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cur_gen      (cur_gen),
    .valid_reg    (valid_reg),
    .noinstall_reg(noinstall_reg),
    .gen_reg      (gen_reg),
    .line_reg     (line_reg),
    .mtype_reg    (mtype_reg),
    .count_reg    (count_reg),
    .alloc_en     (alloc_en),
    .alloc_mtype  (alloc_mtype),
    .free_found   (free_found),
    .merge_en     (merge_en),
    .merge_index  (merge_index),
    .beat_valid   (beat_valid),
    .beat_ready   (beat_ready)
);

bind thb_l1_wcb thb_l1_wcb_chk u_thb_l1_wcb_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cur_epoch       (cur_epoch),
    .valid_reg       (valid_reg),
    .queued_reg      (queued_reg),
    .epoch_reg       (epoch_reg),
    .line_reg        (line_reg),
    .mtype_reg       (mtype_reg),
    .ack_en          (ack_en),
    .ack_index       (ack_index),
    .push_en         (push_en),
    .push_index      (push_index),
    .write_en        (write_en),
    .write_alloc     (write_alloc),
    .write_index     (write_index),
    .write_mtype     (write_mtype),
    .write_chunk     (write_chunk),
    .free_found      (free_found),
    .merge_read      (merge_read),
    .beat_read       (beat_read),
    .beat_index      (beat_index),
    .beat_half       (beat_half),
    .merge_valid_reg (merge_valid_reg),
    .merge_row_reg   (merge_row_reg),
    .bypass_valid_reg(bypass_valid_reg)
);
