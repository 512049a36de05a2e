// =============================================================================
// thb_l2_code_chk.sv
// Code queue checks
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_code_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       s_wr_push,
    input logic       s_rd_push,
    input logic       decide_ready,
    input logic       issue_push,
    input logic       issue_ready,
    input logic [3:0] count,
    input logic       look_done,
    input logic       m_look_valid,
    input logic       s_zcode_valid,
    input logic       s_zcode_ready,
    input logic       m_code_valid,
    input logic       m_code_ready,
    input logic [1:0] m_code_op
);

  // Queues have no back-pressure, so they must never overflow
  a_decide_room :
  assert property (@(posedge clk) disable iff (!rst_n) (s_wr_push || s_rd_push) |-> decide_ready);

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue_push |-> issue_ready);

  // The decide stage keeps both queues together at eight entries or fewer
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 4'd8);

  // A lookup is answered in the next cycle, and only one is open at a time
  a_look_answer :
  assert property (@(posedge clk) disable iff (!rst_n) m_look_valid |=> look_done);

  a_look_single :
  assert property (@(posedge clk) disable iff (!rst_n) look_done |-> !m_look_valid);

  // A code from the compressor is taken only while it is offered
  a_zcode_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_zcode_ready |-> s_zcode_valid);

  // A code write carries the compressor's code of the same cycle
  a_write_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_code_valid && (m_code_op == `THB_META_OP_WRITE)) |-> s_zcode_valid);

  // An offered operation holds until it is taken
  a_code_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_code_valid && !m_code_ready) |=> (m_code_valid && $stable(m_code_op)));

endmodule

bind thb_l2_code thb_l2_code_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_wr_push    (s_wr_push),
    .s_rd_push    (s_rd_push),
    .decide_ready (u_queue.s_ready),
    .issue_push   (issue_push),
    .issue_ready  (u_issue.s_ready),
    .count        (count),
    .look_done    (look_done),
    .m_look_valid (m_look_valid),
    .s_zcode_valid(s_zcode_valid),
    .s_zcode_ready(s_zcode_ready),
    .m_code_valid (m_code_valid),
    .m_code_ready (m_code_ready),
    .m_code_op    (m_code_op)
);
