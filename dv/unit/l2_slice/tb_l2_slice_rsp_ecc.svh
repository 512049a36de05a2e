// =============================================================================
// tb_l2_slice_rsp_ecc.svh
// Slice cases for the response hold RAM and queue codes
// =============================================================================

// Included inside tb_l2_slice, whose model, record helpers and verdict it
// uses. The word layouts are those of the slice datasheet's response port
// section: a hold word holds eight 64-bit data words from bit 0, their eight
// check bytes from bit 512 and the control field from bit 576 (error, chunk,
// unit, index, cluster, line), and a queue word holds the 16-bit item.

localparam int RSP_HOLD_DATA_BIT = 5;
localparam int RSP_HOLD_DATA_OTHER = 17;
localparam int RSP_HOLD_CTRL_LSB = 576;
localparam int RSP_HOLD_CTRL_INDEX = RSP_HOLD_CTRL_LSB + 4;
localparam int RSP_HOLD_CTRL_CLUSTER = RSP_HOLD_CTRL_LSB + 11;
localparam int RSP_QUEUE_BIT = 3;
localparam int RSP_QUEUE_OTHER = 12;
localparam int RSP_LOST_WAIT = 2000;

`define THB_RSP_HOLD u_dut.u_out.u_hold

// ===========================================================================
// Backdoors
// ===========================================================================

// Waits for the hold RAM write of a beat of the line and flips its row once
// the write edge has passed, before the row can be read
task automatic rsp_hold_flip(logic [32:0] line, int bit_a, int bit_b, output int row);
  /*verilator no_inline_task*/
  @(negedge clk);
  while (!(`THB_RSP_HOLD.s_beat_valid && (`THB_RSP_HOLD.s_beat_line == line))) @(negedge clk);
  row = int'(`THB_RSP_HOLD.s_beat_row);
  @(negedge clk);
  if (bit_a >= 0) `THB_RSP_HOLD.u_ram.mem_reg[row][bit_a] ^= 1'b1;
  if (bit_b >= 0) `THB_RSP_HOLD.u_ram.mem_reg[row][bit_b] ^= 1'b1;
endtask

// Queue rows written since the last reset, counted by the testbench
int rsp_queue_pushes;
always @(posedge clk) begin
  if (!rst_n) rsp_queue_pushes <= 0;
  else if (`THB_RSP_HOLD.u_queue.s_valid && `THB_RSP_HOLD.u_queue.s_ready) rsp_queue_pushes++;
end

// Flips the next item that is written to a queue row, and the FIFO
// checker's copy of it, so that the checker follows the fault. The rows and
// the checker's head are written with nonblocking assignments, as the FIFO
// and the checker write them.
task automatic rsp_queue_flip_row(int slot, int bit_index);
  int last;
  if (bit_index < 0) return;
  `THB_RSP_HOLD.u_queue.entries_reg[slot][bit_index] <=
      !`THB_RSP_HOLD.u_queue.entries_reg[slot][bit_index];
  last = `THB_RSP_HOLD.u_queue.u_thb_fifo_chk.model_q.size() - 1;
  `THB_RSP_HOLD.u_queue.u_thb_fifo_chk.model_q[last][bit_index] ^= 1'b1;
  if (last == 0) begin
    `THB_RSP_HOLD.u_queue.u_thb_fifo_chk.model_head[bit_index] <=
        !`THB_RSP_HOLD.u_queue.u_thb_fifo_chk.model_head[bit_index];
  end
endtask

bit rsp_queue_done;

task automatic rsp_queue_flip(int bit_a, int bit_b, output int slot);
  /*verilator no_inline_task*/
  @(negedge clk);
  while (!(`THB_RSP_HOLD.u_queue.s_valid && `THB_RSP_HOLD.u_queue.s_ready)) @(negedge clk);
  slot = rsp_queue_pushes % 128;
  @(negedge clk);
  rsp_queue_flip_row(slot, bit_a);
  rsp_queue_flip_row(slot, bit_b);
  rsp_queue_done = 1'b1;
endtask

// ===========================================================================
// Checks
// ===========================================================================

// Exactly one record, of the given source, severity, identifier and address
task automatic rsp_ecc_records(string name, logic [3:0] source, bit uncorrected, logic [7:0] ram,
                               logic [39:0] a);
  /*verilator no_inline_task*/
  int matched;
  matched = heard_staging(source, ram, uncorrected, a, 0);
  $display("%s: %0d records, %0d of source %0d identifier %02h at %h", name, evt_heard.size(),
           matched, source, ram, a);
  if ((matched != 1) || (evt_heard.size() != 1)) begin
    show_heard();
    check_failed({name, ".records"}, $sformatf(
                 "%0d records, %0d of source %0d identifier %02h at %h, expected one",
                 evt_heard.size(),
                 matched,
                 source,
                 ram,
                 a
                 ));
  end
endtask

// A fatal case leaves the lost request open, so the slice is reset after it
task automatic rsp_ecc_lost(string name, int open_limit);
  /*verilator no_inline_task*/
  if (expect_table.size() > open_limit) begin
    check_failed({name, ".others"}, $sformatf(
                 "%0d requests unanswered %0d cycles after the fatal error, at most %0d lost",
                 expect_table.size(),
                 RSP_LOST_WAIT,
                 open_limit
                 ));
  end
  do_reset(5);
  wait_init();
  wait_idle();
endtask

// ===========================================================================
// Hold RAM cases
// ===========================================================================

// A 64-byte read of a written line, with one or two bits flipped in a data
// word or in the control field of its held beat
task automatic rsp_ecc_hold(string name, logic [39:0] a, int bit_a, int bit_b, bit data_field);
  /*verilator no_inline_task*/
  int row;
  bit two;
  two = (bit_b >= 0);
  $display("case: hold RAM, %0d flipped bits in the %s field", two ? 2 : 1,
           data_field ? "data" : "control");
  write_full(1, `THB_MTYPE_AGENT, `THB_SIZE_128, {a[39:7], 7'd0});
  wait_idle();
  evt_heard.delete();
  evt_listen = 1'b1;
  if (two && data_field) error_chunks[a[39:6]] = 1'b1;
  fork
    rsp_hold_flip(a[39:7], bit_a, bit_b, row);
  join_none
  read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
  wait fork;
  if (two && !data_field) begin
    wait_cycles(RSP_LOST_WAIT);
    rsp_ecc_records(name, `THB_EVT_FATAL, 1'b1, `THB_TRAM_L2_RSP_HOLD, 40'(row));
    if (expect_table.size() != 1) begin
      check_failed({name, ".dropped"}, $sformatf(
                   "%0d reads unanswered, expected the one whose beat was lost", expect_table.size()
                   ));
    end
    evt_listen = 1'b0;
    rsp_ecc_lost(name, 1);
    return;
  end
  wait_idle();
  wait_cycles(40);
  rsp_ecc_records(name, `THB_EVT_TRANSIT, two, `THB_TRAM_L2_RSP_HOLD, {a[39:7], 7'd0});
  error_chunks.delete(a[39:6]);
  evt_listen = 1'b0;

  // The RAM row is rewritten by the next beat, so the read is answered again
  read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
  wait_idle();
endtask

// ===========================================================================
// Response queue cases
// ===========================================================================

// Reads of every size from every cluster to lines in the cache, until an
// item waits in a queue row behind a four-beat item and has been flipped
task automatic rsp_ecc_queue(string name, int bit_a, int bit_b);
  /*verilator no_inline_task*/
  logic [39:0] lines[16];
  logic [1:0] size;
  int slot;
  int rounds;
  bit two;
  two = (bit_b >= 0);
  $display("case: response queue, %0d flipped bits", two ? 2 : 1);
  for (int i = 0; i < 16; i++) begin
    lines[i] = make_addr(21'h6E00 + 21'(i), 9'd400 + 9'(i / 2), 1'(i), 7'd0);
    write_full(i % 8, `THB_MTYPE_AGENT, `THB_SIZE_256, {lines[i][39:8], 8'd0});
  end
  wait_idle();
  evt_heard.delete();
  evt_listen = 1'b1;
  rsp_queue_done = 1'b0;
  fork
    rsp_queue_flip(bit_a, bit_b, slot);
  join_none
  rounds = 0;
  while (!rsp_queue_done && (rounds < 64)) begin
    for (int c = 0; c < CLUSTERS; c++) begin
      size = ((c + rounds) % 3 == 0) ? `THB_SIZE_256 : ((c % 2 == 0) ? `THB_SIZE_64 :
                                                        `THB_SIZE_128);
      read(c, `THB_MTYPE_AGENT, 1'b0, size, {lines[(c+rounds)%16][39:8], 8'd0});
    end
    rounds++;
    wait_cycles(2);
  end
  if (!rsp_queue_done) begin
    disable fork;
    check_failed({name, ".reached"}, "no item waited in a queue row in 64 rounds of reads");
    evt_listen = 1'b0;
    wait_idle();
    return;
  end
  wait fork;
  if (two) begin
    wait_cycles(RSP_LOST_WAIT);
    rsp_ecc_records(name, `THB_EVT_FATAL, 1'b1, `THB_TRAM_L2_RSP_QUEUE, 40'(slot));
    evt_listen = 1'b0;
    rsp_ecc_lost(name, 1);
    return;
  end
  wait_idle();
  wait_cycles(40);
  rsp_ecc_records(name, `THB_EVT_TRANSIT, 1'b0, `THB_TRAM_L2_RSP_QUEUE, 40'(slot));
  evt_listen = 1'b0;
endtask

task automatic case_rsp_ecc();
  /*verilator no_inline_task*/
  rsp_ecc_hold("rsp_ecc.hold_data_single", make_addr(21'h6D01, 9'd380, 1'b0, 7'd64),
               RSP_HOLD_DATA_BIT, -1, 1'b1);
  rsp_ecc_hold("rsp_ecc.hold_data_double", make_addr(21'h6D02, 9'd381, 1'b1, 7'd0),
               RSP_HOLD_DATA_BIT, RSP_HOLD_DATA_OTHER, 1'b1);
  rsp_ecc_hold("rsp_ecc.hold_control_single", make_addr(21'h6D03, 9'd382, 1'b0, 7'd0),
               RSP_HOLD_CTRL_INDEX, -1, 1'b0);
  rsp_ecc_hold("rsp_ecc.hold_control_double", make_addr(21'h6D04, 9'd383, 1'b1, 7'd64),
               RSP_HOLD_CTRL_INDEX, RSP_HOLD_CTRL_CLUSTER, 1'b0);
  rsp_ecc_queue("rsp_ecc.queue_single", RSP_QUEUE_BIT, -1);
  rsp_ecc_queue("rsp_ecc.queue_double", RSP_QUEUE_BIT, RSP_QUEUE_OTHER);
endtask

`undef THB_RSP_HOLD
