// =============================================================================
// thb_l2_staging_backdoor.svh
// Bit flips in the staging RAMs of one L2 slice
// =============================================================================

// Included inside a testbench module that defines THB_STG as the path to one
// thb_l2_slice instance and has a clock named clk. A bit index of -1 flips
// nothing, so one call flips one or two bits of a row.

// ===========================================================================
// Write-back line table and its copy
// ===========================================================================

function automatic void staging_line_flip(bit copy, int row, int bit_a, int bit_b);
  if (!copy) begin
    if (bit_a >= 0) `THB_STG.u_err.u_wbb_line.mem_reg[row][bit_a] ^= 1'b1;
    if (bit_b >= 0) `THB_STG.u_err.u_wbb_line.mem_reg[row][bit_b] ^= 1'b1;
  end else begin
    if (bit_a >= 0) `THB_STG.u_err.u_wbb_line_copy.mem_reg[row][bit_a] ^= 1'b1;
    if (bit_b >= 0) `THB_STG.u_err.u_wbb_line_copy.mem_reg[row][bit_b] ^= 1'b1;
  end
endfunction

// Waits for the allocation of a WBB entry for the line and flips its row in
// the table or the copy once the allocation has written it
task automatic staging_line_arm(bit copy, logic [32:0] line, int bit_a, int bit_b, output int row);
  @(negedge clk);
  while (!(`THB_STG.u_err.wbb_alloc_valid && (`THB_STG.u_err.wbb_alloc_addr[39:7] == line))) begin
    @(negedge clk);
  end
  row = int'(`THB_STG.u_err.wbb_alloc_id);
  @(negedge clk);
  staging_line_flip(copy, row, bit_a, bit_b);
endtask

// ===========================================================================
// Eviction beat queues
// ===========================================================================

// The task waits for the next beat pushed into the queue and flips its row
// where the push put it: a RAM row, or the youngest entry of the FIFO's
// output stage when the push bypassed the RAM. The FIFO checker's copy of
// the row is flipped with it, so that the checker follows the fault.
`define THB_STG_BEATS(L) `THB_STG.u_zpath.u_zevict.gen_line[L].u_beats

function automatic void staging_beats_flip_row(int line, bit to_ram, int addr, int bit_index);
  int last;
  if (bit_index < 0) return;
  if (line == 0) begin
    if (to_ram) `THB_STG_BEATS(0).u_ram.mem_reg[addr][bit_index] ^= 1'b1;
    else if (`THB_STG_BEATS(0).stage_count_reg == 2)
      `THB_STG_BEATS(0).stage1_reg[bit_index] ^= 1'b1;
    else `THB_STG_BEATS(0).stage0_reg[bit_index] ^= 1'b1;
    last = `THB_STG_BEATS(0).u_thb_fifo_chk.model_q.size() - 1;
    `THB_STG_BEATS(0).u_thb_fifo_chk.model_q[last][bit_index] ^= 1'b1;
    if (last == 0) `THB_STG_BEATS(0).u_thb_fifo_chk.model_head[bit_index] ^= 1'b1;
  end else begin
    if (to_ram) `THB_STG_BEATS(1).u_ram.mem_reg[addr][bit_index] ^= 1'b1;
    else if (`THB_STG_BEATS(1).stage_count_reg == 2)
      `THB_STG_BEATS(1).stage1_reg[bit_index] ^= 1'b1;
    else `THB_STG_BEATS(1).stage0_reg[bit_index] ^= 1'b1;
    last = `THB_STG_BEATS(1).u_thb_fifo_chk.model_q.size() - 1;
    `THB_STG_BEATS(1).u_thb_fifo_chk.model_q[last][bit_index] ^= 1'b1;
    if (last == 0) `THB_STG_BEATS(1).u_thb_fifo_chk.model_head[bit_index] ^= 1'b1;
  end
endfunction

function automatic bit staging_beats_push(int line);
  if (line == 0) return `THB_STG_BEATS(0).s_valid && `THB_STG_BEATS(0).s_ready;
  return `THB_STG_BEATS(1).s_valid && `THB_STG_BEATS(1).s_ready;
endfunction

task automatic staging_beats_flip(int line, int bit_a, int bit_b);
  bit to_ram;
  int addr;
  @(negedge clk);
  while (!staging_beats_push(line)) @(negedge clk);
  to_ram = (line == 0) ? `THB_STG_BEATS(0).ram_wr_en : `THB_STG_BEATS(1).ram_wr_en;
  addr   = int'((line == 0) ? `THB_STG_BEATS(0).wr_addr_reg : `THB_STG_BEATS(1).wr_addr_reg);
  @(negedge clk);
  staging_beats_flip_row(line, to_ram, addr, bit_a);
  staging_beats_flip_row(line, to_ram, addr, bit_b);
endtask

// ===========================================================================
// Fill payload staging
// ===========================================================================

// The task waits for the next write of sector 0 of any slot and flips the
// stored row after the write edge, so every later read of the slot finds it
`define THB_STG_PAYLOAD `THB_STG.u_zpath.u_zfill.gen_row[0].gen_half[0].u_payload

task automatic staging_payload_flip(int bit_a, int bit_b, output int slot);
  @(negedge clk);
  while (!`THB_STG_PAYLOAD.wr_en) @(negedge clk);
  slot = int'(`THB_STG_PAYLOAD.wr_addr);
  @(negedge clk);
  if (bit_a >= 0) `THB_STG_PAYLOAD.mem_reg[slot][bit_a] ^= 1'b1;
  if (bit_b >= 0) `THB_STG_PAYLOAD.mem_reg[slot][bit_b] ^= 1'b1;
endtask

`undef THB_STG_PAYLOAD
`undef THB_STG_BEATS

// ===========================================================================
// Wait-data RAM
// ===========================================================================

// Waits for the next row landed in the wait-data RAM and flips it once the
// write edge has passed, before the data engine can read it
task automatic staging_wait_arm(int bit_a, int bit_b, output int row);
  @(negedge clk);
  while (!`THB_STG.u_dq.land_valid) @(negedge clk);
  row = int'({`THB_STG.u_dq.land_entry, `THB_STG.u_dq.land_slot});
  @(negedge clk);
  if (bit_a >= 0) `THB_STG.u_dq.u_wait_data.mem_reg[row][bit_a] ^= 1'b1;
  if (bit_b >= 0) `THB_STG.u_dq.u_wait_data.mem_reg[row][bit_b] ^= 1'b1;
endtask
