// =============================================================================
// thb_fifo_formal.sv
// Formal harness for thb_fifo and thb_fifo_ram
// =============================================================================

module thb_fifo_formal #(
    parameter RAM     = 0,
    parameter WIDTH   = 4,
    parameter DEPTH   = 3,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready
);

  localparam integer DEPTH_VALUE = DEPTH;

  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [COUNT_W-1:0] count;

  generate
    if (RAM != 0) begin : gen_ram
      thb_fifo_ram #(
          .WIDTH  (WIDTH),
          .DEPTH  (DEPTH),
          .COUNT_W(COUNT_W)
      ) u_dut (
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
    end else begin : gen_flop
      thb_fifo #(
          .WIDTH  (WIDTH),
          .DEPTH  (DEPTH),
          .COUNT_W(COUNT_W)
      ) u_dut (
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
    end
  endgenerate

  // ===========================================================================
  // Two tagged words
  // ===========================================================================

  // Words first and second are arbitrary but distinct. Each enters at most
  // once, first before second, so every copy seen at the output is the one
  // pushed. The position counts the words ahead of a tagged word.
  (* anyconst *) reg [WIDTH-1:0] first_word;
  (* anyconst *) reg [WIDTH-1:0] second_word;

  reg started_reg = 1'b0;
  reg [COUNT_W-1:0] occupancy_reg;
  wire first_out;
  wire first_in;
  wire first_gone;
  wire first_at_head;
  wire [COUNT_W-1:0] first_ahead;
  wire second_out;
  wire second_in;
  wire second_gone;
  wire second_at_head;
  wire [COUNT_W-1:0] second_ahead;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;
  wire push_first = push && (s_data == first_word);
  wire push_second = push && (s_data == second_word);

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n) begin
      occupancy_reg <= {COUNT_W{1'b0}};
    end else begin
      occupancy_reg <= occupancy_reg + push - pop;
    end
  end

  thb_formal_tag #(
      .COUNT_W(COUNT_W)
  ) u_first_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_tag (push_first),
      .pop      (pop),
      .occupancy(occupancy_reg),
      .is_out   (first_out),
      .is_in    (first_in),
      .is_gone  (first_gone),
      .at_head  (first_at_head),
      .ahead_reg(first_ahead)
  );

  thb_formal_tag #(
      .COUNT_W(COUNT_W)
  ) u_second_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_tag (push_second),
      .pop      (pop),
      .occupancy(occupancy_reg),
      .is_out   (second_out),
      .is_in    (second_in),
      .is_gone  (second_gone),
      .at_head  (second_at_head),
      .ahead_reg(second_ahead)
  );

  // ===========================================================================
  // Source and sink
  // ===========================================================================

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    assume (first_word != second_word);
    if (rst_n && push_first) begin
      assume (first_out);
    end
    if (rst_n && push_second) begin
      assume ((second_out) && (!first_out));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(*) begin
    if (started_reg && rst_n) begin
      // Flow control
      a_count : assert (count == occupancy_reg);
      a_count_range : assert (occupancy_reg <= DEPTH_VALUE);
      a_no_push_when_full : assert (!((occupancy_reg == DEPTH_VALUE) && s_ready));
      a_ready_when_not_full : assert ((occupancy_reg == DEPTH_VALUE) || s_ready);
      a_no_pop_when_empty : assert ((occupancy_reg != {COUNT_W{1'b0}}) == m_valid);

      // A tagged word is the head exactly when the words ahead of it have left
      a_first_shown : assert (!first_at_head || (m_valid && (m_data == first_word)));
      a_second_shown : assert (!second_at_head || (m_valid && (m_data == second_word)));

      // A tagged word leaves once, from the head, and second after first
      a_first_once : assert (!(pop && (m_data == first_word)) || first_at_head);
      a_second_once : assert (!(pop && (m_data == second_word)) || second_at_head);
      a_order :
      assert ((second_out) || (first_gone) || ((first_in) && (first_ahead < second_ahead)));
    end
  end

endmodule
