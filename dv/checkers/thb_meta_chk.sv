// =============================================================================
// thb_meta_chk.sv
// Bound checkers for the metadata cache and its trackers
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_meta_fields.vh"

// =============================================================================
// Boundary
// =============================================================================

module thb_meta_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_look_valid,
    input logic                       m_look_valid,
    input logic                       s_code_valid,
    input logic                       s_code_ready,
    input logic [ `THB_META_OP_W-1:0] s_code_op,
    input logic [    `THB_ADDR_W-1:0] s_code_line,
    input logic [`THB_META_TAG_W-1:0] s_code_tag,
    input logic                       m_code_valid,
    input logic                       m_code_ready,
    input logic [`THB_META_TAG_W-1:0] m_code_tag,
    input logic [   `THB_ZCODE_W-1:0] m_code_value,
    input logic                       m_code_err,
    input logic                       m_rd_valid,
    input logic                       m_rd_ready,
    input logic [    `THB_ADDR_W-1:0] m_rd_addr,
    input logic [`THB_META_TRK_W-1:0] m_rd_tag,
    input logic                       m_wb_valid,
    input logic                       m_wb_ready,
    input logic [    `THB_ADDR_W-1:0] m_wb_addr,
    input logic [    `THB_BEAT_W-1:0] m_wb_data,
    input logic [  `THB_POISON_W-1:0] m_wb_poison,
    input logic                       s_maint_ready,
    input logic                       m_maint_done,
    input logic                       m_lost_valid,
    input logic                       m_lost_ready,
    input logic [    `THB_ADDR_W-1:0] m_lost_line,
    input logic                       init_done
);

  // ---------------------------------------------------------------------------
  // Outstanding READs, in acceptance order
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [`THB_META_TAG_W-1:0] tag;
    logic [`THB_ADDR_W-1:0]     line;
  } read_t;

  read_t read_q[$];
  logic response_known;
  logic response_in_order;

  // The response must name an outstanding READ, and no older READ of the same
  // line may still be outstanding
  always_comb begin
    response_known    = 1'b0;
    response_in_order = 1'b1;
    for (int i = 0; i < read_q.size(); i++) begin
      if (!response_known && (read_q[i].tag == m_code_tag)) begin
        response_known = 1'b1;
        for (int j = 0; j < i; j++) begin
          if (read_q[j].line == read_q[i].line) response_in_order = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_q.delete();
    end else begin
      if (m_code_valid && m_code_ready) begin
        for (int i = 0; i < read_q.size(); i++) begin
          if (read_q[i].tag == m_code_tag) begin
            read_q.delete(i);
            break;
          end
        end
      end
      if (s_code_valid && s_code_ready && (s_code_op == `THB_META_OP_READ)) begin
        read_q.push_back('{tag: s_code_tag, line: s_code_line});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_code_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_code_valid && !m_code_ready) |=> (m_code_valid && $stable(
      {m_code_tag, m_code_value, m_code_err}
  )));

  a_rd_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_rd_valid && !m_rd_ready) |=> (m_rd_valid && $stable(
      {m_rd_addr, m_rd_tag}
  )));

  a_wb_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_wb_valid && !m_wb_ready) |=> (m_wb_valid && $stable(
      {m_wb_addr, m_wb_data, m_wb_poison}
  )));

  a_lost_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_lost_valid && !m_lost_ready) |=> (m_lost_valid && $stable(
      m_lost_line
  )));

  a_rd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd_valid |-> (m_rd_addr[5:0] == 6'd0));

  a_lost_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_lost_valid |-> (m_lost_line[5:0] == 6'd0));

  // ---------------------------------------------------------------------------
  // Responses and order
  // ---------------------------------------------------------------------------

  a_code_only_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_code_valid |-> response_known);

  a_code_line_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_code_valid && m_code_ready) |-> response_in_order);

  // An unknown code is flagged only on a response and always reads POISON
  a_code_err_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_code_err |-> m_code_valid);

  a_code_err_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_code_err |-> (m_code_value == `THB_ZCODE_POISON));

  // ---------------------------------------------------------------------------
  // Init, lookup and maintenance
  // ---------------------------------------------------------------------------

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> (!s_code_ready && !s_maint_ready));

  a_look_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) s_look_valid |=> m_look_valid);

  a_look_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) !s_look_valid |=> !m_look_valid);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_maint_done |=> !m_maint_done);

endmodule

// =============================================================================
// Trackers and wait pool
// =============================================================================

module thb_meta_trk_chk #(
    parameter int WAIT_ENTRIES = 32
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [`THB_META_TRACKERS-1:0] trk_active,
    input logic [     `THB_META_TRK_W:0] trk_free_count,
    input logic [$clog2(WAIT_ENTRIES):0] wait_free_count,
    input logic [      WAIT_ENTRIES-1:0] wait_used,
    input logic [                  15:0] list_total,
    input logic                          alloc_valid,
    input logic                          append_valid,
    input logic [   `THB_META_TRK_W-1:0] append_trk,
    input logic                          replay_grant,
    input logic [   `THB_META_TRK_W-1:0] replay_pick,
    input logic [`THB_META_TRACKERS-1:0] retire,
    input logic [   `THB_META_TRK_W-1:0] free_trk,
    input logic                          m_rd_valid,
    input logic                          m_rd_ready,
    input logic [   `THB_META_TRK_W-1:0] m_rd_tag,
    input logic [`THB_META_TRACKERS-1:0] reread_start,
    input logic [`THB_META_TRACKERS-1:0] written
);

  // Tracker pool never over 16
  a_trk_count :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_free_count + $countones(
      trk_active
  )) == `THB_META_TRACKERS);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> (trk_free_count != 0));

  a_append_room :
  assert property (@(posedge clk) disable iff (!rst_n) append_valid |-> (wait_free_count != 0));

  a_append_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      (append_valid && !alloc_valid) |-> trk_active[append_trk]);

  // No lost wait entry
  a_wait_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (16'(wait_free_count) + list_total) == 16'(WAIT_ENTRIES));

  a_wait_used :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(wait_used) == list_total);

  // A pop and an append never meet on one list
  a_pop_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(replay_grant && append_valid && !alloc_valid && (append_trk == replay_pick)));

  a_one_retire :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(retire) <= 1);

  // Reads of the line since each allocation
  int reads_since_alloc[`THB_META_TRACKERS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (reads_since_alloc[i]) reads_since_alloc[i] <= 0;
    end else begin
      if (alloc_valid) reads_since_alloc[free_trk] <= 0;
      if (m_rd_valid && m_rd_ready) reads_since_alloc[m_rd_tag] <= reads_since_alloc[m_rd_tag] + 1;
    end
  end

  a_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_rd_valid && m_rd_ready) |-> (reads_since_alloc[m_rd_tag] < 2));

  // A failed line is read again only for the codes written meanwhile
  a_reread_written :
  assert property (@(posedge clk) disable iff (!rst_n) (reread_start & ~written) == '0);

endmodule

// =============================================================================
// Tag pipeline
// =============================================================================

module thb_meta_pipe_chk (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           t_valid,
    input logic                                           t_from_hold,
    input logic                                           hold,
    input logic [                                    1:0] hold_valid,
    input logic                                           alloc_valid,
    input logic                                           append_valid,
    input logic [                   `THB_META_LINE_W-1:0] t_line,
    input logic [                 `THB_META_TRACKERS-1:0] trk_active,
    input logic [`THB_META_TRACKERS*`THB_META_LINE_W-1:0] trk_line_flat,
    input logic [               `THB_META_TRACKERS*2-1:0] trk_way_flat,
    input logic [                                    3:0] pending,
    input logic                                           cam_hit,
    input logic [                    `THB_META_TRK_W-1:0] cam_trk
);

  // Tracker matches carried from A equal a fresh compare in T
  logic [                3:0] fresh_pending;
  logic                       fresh_hit;
  logic [`THB_META_TRK_W-1:0] fresh_trk;

  always_comb begin
    fresh_pending = '0;
    fresh_hit = 1'b0;
    fresh_trk = '0;
    for (int i = 0; i < `THB_META_TRACKERS; i++) begin
      if (trk_active[i] &&
          (trk_line_flat[i*`THB_META_LINE_W+2+:`THB_META_SET_W] == t_line[7:2])) begin
        fresh_pending[trk_way_flat[i*2+:2]] = 1'b1;
      end
      if (trk_active[i] && (trk_line_flat[i*`THB_META_LINE_W+:`THB_META_LINE_W] == t_line)) begin
        fresh_hit = 1'b1;
        fresh_trk = i[`THB_META_TRK_W-1:0];
      end
    end
  end

  a_pending_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) t_valid |-> (pending == fresh_pending));

  a_cam_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid |-> ((cam_hit == fresh_hit) && (!cam_hit || (cam_trk == fresh_trk))));

  // A new miss that holds always finds a free slot
  a_hold_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (t_valid && hold && !t_from_hold) |-> (hold_valid != 2'b11));

  a_alloc_appends :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> append_valid);

endmodule

bind thb_meta thb_meta_chk u_chk (.*);

bind thb_meta_pipe thb_meta_pipe_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .t_valid      (t_valid_reg),
    .t_from_hold  (t_from_hold_reg),
    .hold         (hold),
    .hold_valid   (hold_valid_reg),
    .alloc_valid  (alloc_valid),
    .append_valid (append_valid),
    .t_line       (t_line_reg),
    .trk_active   (trk_active),
    .trk_line_flat(trk_line_flat),
    .trk_way_flat (trk_way_flat),
    .pending      (pending),
    .cam_hit      (cam_hit),
    .cam_trk      (cam_trk)
);

bind thb_meta_trk thb_meta_trk_chk #(
    .WAIT_ENTRIES(WAIT_ENTRIES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trk_active(trk_active),
    .trk_free_count(trk_free_count),
    .wait_free_count(wait_free_count),
    .wait_used(wait_used_reg),
    .list_total     (16'(count_reg[0]) + 16'(count_reg[1]) + 16'(count_reg[2]) +
                     16'(count_reg[3]) + 16'(count_reg[4]) + 16'(count_reg[5]) +
                     16'(count_reg[6]) + 16'(count_reg[7]) + 16'(count_reg[8]) +
                     16'(count_reg[9]) + 16'(count_reg[10]) + 16'(count_reg[11]) +
                     16'(count_reg[12]) + 16'(count_reg[13]) + 16'(count_reg[14]) +
                     16'(count_reg[15])),
    .alloc_valid(alloc_valid),
    .append_valid(append_valid),
    .append_trk(append_trk),
    .replay_grant(replay_grant),
    .replay_pick(replay_pick),
    .retire(retire),
    .free_trk(free_trk),
    .m_rd_valid(m_rd_valid),
    .m_rd_ready(m_rd_ready),
    .m_rd_tag(m_rd_tag),
    .reread_start(reread_start),
    .written(written_reg)
);
