// =============================================================================
// thb_l2_atomic_chk.sv
// Bound checker for the L2 atomic unit
// =============================================================================

`include "thb_defs.vh"

module thb_l2_atomic_chk #(
    parameter ENTRIES = 16,
    parameter ENTRY_W = 4,
    parameter PLACE_W = 14
) (
    input wire                                      clk,
    input wire                                      rst_n,
    input wire                                      s_access_valid,
    input wire                                      s_access_ready,
    input wire [`THB_ADDR_W-`THB_ADDR_LINE_LSB-1:0] s_access_line,
    input wire                                      s_access_atomic,
    input wire [                       ENTRY_W-1:0] m_access_entry,
    input wire                                      s_old_valid,
    input wire [                       ENTRY_W-1:0] s_old_entry,
    input wire                                      alu_valid,
    input wire [                       ENTRY_W-1:0] result_entry,
    input wire                                      alu_write,
    input wire                                      m_result_valid,
    input wire                                      write_push,
    input wire                                      write_queue_ready,
    input wire                                      m_write_valid,
    input wire                                      m_write_ready,
    input wire [                       ENTRY_W-1:0] write_entry,
    input wire [`THB_ADDR_W-`THB_ADDR_LINE_LSB-1:0] m_write_line,
    input wire [                       PLACE_W-1:0] m_write_place,
    input wire [                   `THB_BEAT_W-1:0] m_write_data,
    input wire [                   `THB_MASK_W-1:0] m_write_mask,
    input wire                                      m_write_through
);

  localparam LINE_W = `THB_ADDR_W - `THB_ADDR_LINE_LSB;

  // ===========================================================================
  // Shadow of the atomics in flight
  // ===========================================================================

  localparam [1:0] PHASE_READ = 2'd0;
  localparam [1:0] PHASE_ALU = 2'd1;
  localparam [1:0] PHASE_WRITE = 2'd2;

  logic [ENTRIES-1:0] live;
  logic [ LINE_W-1:0] line [ENTRIES];
  logic [        1:0] phase[ENTRIES];

  always @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      // No access passes an atomic of its line, and one atomic per line
      if (s_access_valid && s_access_ready) begin
        for (int e = 0; e < ENTRIES; e++) begin
          if (live[e] && (line[e] == s_access_line))
            $error("access to line %h passed the atomic of entry %0d", s_access_line, e);
        end
      end

      if (s_old_valid) begin
        if (!live[s_old_entry] || phase[s_old_entry] != PHASE_READ)
          $error("old word for entry %0d, which waits for no read", s_old_entry);
        phase[s_old_entry] <= PHASE_ALU;
      end

      if (alu_valid) begin
        if (!live[result_entry]) $error("result for free entry %0d", result_entry);
        if (alu_write) begin
          phase[result_entry] <= PHASE_WRITE;
        end else begin
          live[result_entry] <= 1'b0;
        end
      end

      if (m_write_valid && m_write_ready) begin
        if (!live[write_entry] || phase[write_entry] != PHASE_WRITE)
          $error("write of entry %0d, which has no result to write", write_entry);
        if (m_write_line != line[write_entry])
          $error(
              "write of entry %0d to line %h, its line is %h",
              write_entry,
              m_write_line,
              line[write_entry]
          );
        live[write_entry] <= 1'b0;
      end

      if (s_access_valid && s_access_ready && s_access_atomic) begin
        if (live[m_access_entry]) $error("entry %0d allocated while in use", m_access_entry);
        live[m_access_entry]  <= 1'b1;
        line[m_access_entry]  <= s_access_line;
        phase[m_access_entry] <= PHASE_READ;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // One result for every old word, after the two ALU stages and the input stage
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s_old_valid |-> ##3 m_result_valid);

  a_result_cause :
  assert property (@(posedge clk) disable iff (!rst_n) m_result_valid |-> $past(s_old_valid, 3));

  // The write queue has a place for every entry
  a_write_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_queue_ready);

  // Held writes keep their payload
  a_write_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      (m_write_valid && !m_write_ready) |=>
        (m_write_valid && $stable(
      {m_write_place, m_write_line, m_write_data, m_write_mask, m_write_through}
  )));

  // A write touches one aligned 4- or 8-byte group
  a_write_mask :
  assert property (@(posedge clk) disable iff (!rst_n) m_write_valid |-> ($countones(
      m_write_mask
  ) == 4 || $countones(
      m_write_mask
  ) == 8));

endmodule

bind thb_l2_atomic thb_l2_atomic_chk #(
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W),
    .PLACE_W(PLACE_W)
) u_chk (.*);
