// =============================================================================
// thb_fifo_chk.sv
// Bound checker for thb_fifo and thb_fifo_ram
// =============================================================================

module thb_fifo_chk #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count
);

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  logic        [WIDTH-1:0] model_q    [$];
  int unsigned             model_size;
  logic        [WIDTH-1:0] model_head;

  // Size and head are copied with nonblocking assignments, so the properties
  // see the contents from before each edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (m_valid && m_ready && (model_q.size() != 0)) begin
        void'(model_q.pop_front());
      end
      if (s_valid && s_ready) begin
        model_q.push_back(s_data);
      end
    end
    model_size <= model_q.size();
    model_head <= (model_q.size() != 0) ? model_q[0] : '0;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(count) == DEPTH) |-> !s_ready);

  a_ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(count) < DEPTH) |-> s_ready);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !m_valid);

  a_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count != '0) |-> m_valid);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == model_size);

  a_data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> (m_data == model_head));

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && !m_ready) |=> (m_valid && $stable(
      m_data
  )));

endmodule

bind thb_fifo thb_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_thb_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind thb_fifo_ram thb_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_thb_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
