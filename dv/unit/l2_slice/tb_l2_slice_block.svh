// =============================================================================
// tb_l2_slice_block.svh
// Slice cases for block tag operations
// =============================================================================

// Included inside tb_l2_slice, whose request tasks, surfaces and decide
// counters it uses.

// ===========================================================================
// Dirty pairs given up in one pass
// ===========================================================================

// Every pair of the set holds a written block. Plain misses then give up
// dirty pairs as victims, new blocks give them up as pairs, and every block
// is read back through its pair fill.
task automatic case_block_split();
  /*verilator no_inline_task*/
  logic [39:0] written      [$];
  logic [39:0] a;
  logic [ 8:0] set;
  int          start;
  int          plain_splits;
  int          block_splits;
  $display("case: dirty pairs given up in one decide pass");
  set = 9'd74;

  // Dirty pairs
  for (int n = 0; n < 8; n++) begin
    a = block_addr(n % 3, 40 + n, set);
    write_block(n % 8, a, n);
    written.push_back(a);
  end
  wait_idle();

  // Plain misses over dirty pairs
  start = splits;
  for (int i = 0; i < 4; i++) begin
    write_full(i, `THB_MTYPE_AGENT, `THB_SIZE_128, make_addr(21'h5200 + 21'(i), set, 1'(i), 7'd0));
    read(i + 4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, make_addr(
         21'h5300 + 21'(i), set, 1'(i + 1), 7'd0));
  end
  wait_idle();
  plain_splits = splits - start;

  // Block misses over dirty pairs, reads and whole-block writes
  for (int n = 0; n < 8; n++) begin
    a = block_addr(n % 3, 40 + n, set);
    write_block(n % 8, a, n + 1);
  end
  wait_idle();
  for (int n = 0; n < 4; n++) preset_code(block_addr(n % 3, 48 + n, set), `THB_ZCODE_RAW);
  start = splits;
  for (int n = 0; n < 4; n++) begin
    read(n, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, block_addr(n % 3, 48 + n, set));
    a = block_addr((n + 1) % 3, 52 + n, set);
    write_block(n + 4, a, n + 2);
    written.push_back(a);
  end
  wait_idle();
  block_splits = splits - start;

  // Read back
  foreach (written[i]) begin
    read(i % 8, `THB_MTYPE_AGENT, 1'b0, (i % 2 == 1) ? `THB_SIZE_128 : `THB_SIZE_256,
         written[i] + ((i % 2 == 1) ? 40'd128 : 40'd0));
  end
  wait_idle();

  $display("one-pass pair evictions: plain misses %0d, block misses %0d, respins %0d",
           plain_splits, block_splits, respins);
  if (plain_splits == 0) begin
    check_failed("block_split.plain_victim", "no plain miss gave up a dirty pair in one pass");
  end
  if (block_splits == 0) begin
    check_failed("block_split.block_miss", "no block miss gave up a dirty pair in one pass");
  end
endtask
