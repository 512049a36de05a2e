  // ===========================================================================
  // shadow_17.vh
  // Output buffer shadow for mutant row 17
  // ===========================================================================

  // The packer's payload is read only by the output buffers, so the mutant
  // differs from the design only in a shadow of those buffers. Its code and
  // sectors must match the original's, which keeps every other register of
  // the two equal, and its payload must match up to the block's last beat.
  reg [BLOCK_W-1:0] shadow_obuf_payload_reg[0:OBUF_DEPTH-1];
  reg               shadow_first_reg = 1'b1;

  always @(posedge clk) begin
    shadow_first_reg <= 1'b0;
    if (obuf_load) begin
      shadow_obuf_payload_reg[obuf_tail_reg] <= shadow_pack_payload;
    end
  end

  wire [BEAT_W-1:0] shadow_m_data =
      shadow_obuf_payload_reg[obuf_head_reg][out_beat_reg*BEAT_W+:BEAT_W];

  // Blocks that hold a credit but have not reached a buffer
  wire [2:0] shadow_in_flight = {2'd0, rd_next_beat_reg != 2'd0} +
      {2'd0, rd_valid_reg && (rd_beat_reg == 2'd3)} +
      {2'd0, step_valid_reg && (step_beat_reg == 2'd3)} +
      {2'd0, class_valid_reg && (class_beat_reg == 2'd3)} +
      {2'd0, res_done_reg} + {2'd0, f1_valid_reg};
  wire [2:0] shadow_buffered = {2'd0, obuf_valid_reg[0]} + {2'd0, obuf_valid_reg[1]} +
      {2'd0, obuf_valid_reg[2]} + {2'd0, obuf_valid_reg[3]};

  integer shadow_entry;
  integer shadow_beat;
  integer shadow_offset;
  integer shadow_term;
  integer shadow_start;

  // Design and mutant start from one state
  always @(*) begin
    for (shadow_start = 0; shadow_start < OBUF_DEPTH; shadow_start = shadow_start + 1) begin
      if (shadow_first_reg) begin
        assume (!rst_n);
        assume (shadow_obuf_payload_reg[shadow_start] == obuf_payload_reg[shadow_start]);
      end
    end
  end

  // Packer contract, proved alone and then assumed
`ifdef CHILD_CONTRACT
`define SHADOW_CONTRACT assert
`else
`define SHADOW_CONTRACT assume
`endif

  always @(*) begin
    `SHADOW_CONTRACT (shadow_pack_code == pack_code);
    `SHADOW_CONTRACT (shadow_pack_sectors == pack_sectors);
    for (shadow_term = 0; shadow_term < 4; shadow_term = shadow_term + 1) begin
      if (shadow_term <= pack_last_beat) begin
        `SHADOW_CONTRACT (shadow_pack_payload[shadow_term*BEAT_W+:BEAT_W] ==
                          pack_payload[shadow_term*BEAT_W+:BEAT_W]);
      end
    end
  end

`ifndef CHILD_CONTRACT
  // Loops stay outside the conditions, so their indices are never latches
  always @(*) begin
    if (!shadow_first_reg) begin
      // Mutant output
      assert (shadow_m_data == m_data);

      // Credits and buffers
      assert (unused_credit_count + shadow_in_flight + shadow_buffered == OBUF_DEPTH);
      assert (obuf_tail_reg == obuf_head_reg + shadow_buffered[OBUF_W-1:0]);
      assert (!obuf_load || !obuf_valid_reg[obuf_tail_reg]);

      // Output beats stay within the head buffer's last beat
      assert (out_beat_reg <= obuf_last_beat_reg[obuf_head_reg]);
      assert (obuf_valid_reg[obuf_head_reg] || (out_beat_reg == 2'd0));
    end
  end

  always @(*) begin
    for (shadow_offset = 0; shadow_offset < OBUF_DEPTH; shadow_offset = shadow_offset + 1) begin
      if (!shadow_first_reg) begin
        assert (obuf_valid_reg[obuf_head_reg+shadow_offset[OBUF_W-1:0]] ==
                (shadow_offset < shadow_buffered));
      end
    end
  end

  always @(*) begin
    for (shadow_entry = 0; shadow_entry < OBUF_DEPTH; shadow_entry = shadow_entry + 1) begin
      for (shadow_beat = 0; shadow_beat < 4; shadow_beat = shadow_beat + 1) begin
        if (!shadow_first_reg && (shadow_beat <= obuf_last_beat_reg[shadow_entry])) begin
          assert (shadow_obuf_payload_reg[shadow_entry][shadow_beat*BEAT_W+:BEAT_W] ==
                  obuf_payload_reg[shadow_entry][shadow_beat*BEAT_W+:BEAT_W]);
        end
      end
    end
  end
`endif
