// =============================================================================
// tb_l2_slice_merge_ce.svh
// Slice cases for data errors found by merges
// =============================================================================

// Included inside tb_l2_slice, whose data array backdoor, record helpers,
// model and eviction helpers it uses.

// ===========================================================================
// Stimulus and checks
// ===========================================================================

// Write of the bytes set in a 64-byte chunk mask
task automatic merge_ce_store(int c, logic [1:0] size, logic [39:0] a, logic [63:0] bytes);
  /*verilator no_inline_task*/
  logic [255:0] mask;
  mask = {192'd0, bytes};
  issue(c, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, size, a, random_data(), mask);
endtask

task automatic merge_ce_flip(int bank, int word, int row, int bits);
  /*verilator no_inline_task*/
  logic [71:0] stored;
  int          first;
  first = $urandom_range(62, 0);
  stored = peek(bank, word, row);
  stored[first] = !stored[first];
  if (bits == 2) stored[first+1] = !stored[first+1];
  poke(bank, word, row, stored);
endtask

// Records heard since the flip: data records of the line by severity, and
// nothing else
task automatic merge_ce_check(string name, logic [39:0] a, int corrected, int uncorrected);
  /*verilator no_inline_task*/
  logic [`THB_EVT_W-1:0] record;
  int                    ce;
  int                    ue;
  ce = 0;
  ue = 0;
  foreach (evt_heard[i]) begin
    record = evt_heard[i];
    if ((record[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == `THB_EVT_L2_DATA) &&
        (record[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB+7] == a[39:7])) begin
      if (record[`THB_EVT_SEV] == `THB_EVT_SEV_CORRECTED) ce++;
      else ue++;
    end
  end
  if ((ce != corrected) || (ue != uncorrected) || (evt_heard.size() != ce + ue)) begin
    show_heard();
    check_failed(name, $sformatf(
                 "%0d records, %0d corrected and %0d uncorrected data records of %h, expected %0d and %0d",
                 evt_heard.size(),
                 ce,
                 ue,
                 a,
                 corrected,
                 uncorrected
                 ));
  end
endtask

// ===========================================================================
// Cases
// ===========================================================================

// A clean line filled whole, one word of sector 1 given a single-bit or a
// double-bit error, and half of that word written. The merge must log the
// word once. A corrected word is written back, so a later read logs nothing,
// and an uncorrectable one stays, so the later read fails and logs again.
task automatic merge_ce_write(string name, logic [39:0] a, int bits);
  /*verilator no_inline_task*/
  int bank;
  int row;
  $display("case: %0d-bit error found by the merge of a partial write", bits);
  read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 40'd64);
  wait_idle();
  wait_cycles(50);
  evict_ce_find(a, 2, bank, row);
  merge_ce_flip(bank, 4, row, bits);
  evt_heard.delete();
  evt_listen = 1'b1;

  merge_ce_store(1, `THB_SIZE_32, a + 40'd32, 64'h0000_000f_0000_0000);
  wait_idle();
  wait_cycles(50);
  merge_ce_check({name, ".merge"}, a, (bits == 1) ? 1 : 0, (bits == 1) ? 0 : 1);

  if (bits == 2) error_chunks[a[39:6]] = 1'b1;
  read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
  wait_idle();
  wait_cycles(50);
  merge_ce_check({name, ".read"}, a, (bits == 1) ? 1 : 0, (bits == 1) ? 0 : 2);
  evt_listen = 1'b0;

  // A whole-line write replaces the uncorrectable word
  if (bits == 2) begin
    error_chunks.delete(a[39:6]);
    write_full(3, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    wait_idle();
  end
  evt_heard.delete();
endtask

// Sector 0 written whole into a line not in the slice, then a write of part
// of sectors 0 and 1, which fetches sectors 1 to 3. While memory holds the
// fill back, an unwritten word of sector 0 is given a single-bit error. The
// fill serves the write by merging it into half 0, and that merge must log
// the word.
task automatic merge_ce_fill(string name, logic [39:0] a);
  /*verilator no_inline_task*/
  int bank;
  int row;
  $display("case: single-bit error found by the merge of a write served by its fill");
  write_full(0, `THB_MTYPE_AGENT, `THB_SIZE_32, a);
  wait_idle();
  wait_cycles(50);
  evict_ce_find(a, 1, bank, row);
  evt_heard.delete();
  evt_listen = 1'b1;

  u_mem.hold_channel("r", 1'b1);
  merge_ce_store(1, `THB_SIZE_64, a, 64'h0000_000f_0000_000f);
  wait_cycles(200);
  merge_ce_flip(bank, 1, row, 1);
  u_mem.hold_channel("r", 1'b0);
  wait_idle();
  wait_cycles(50);
  merge_ce_check({name, ".merge"}, a, 1, 0);

  read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
  wait_idle();
  wait_cycles(50);
  merge_ce_check({name, ".read"}, a, 1, 0);
  evt_listen = 1'b0;
  evt_heard.delete();
endtask

task automatic case_merge_ce();
  /*verilator no_inline_task*/
  merge_ce_write("merge_ce.single", make_addr(21'h1d000, 9'd51, 1'b0, 7'd0), 1);
  merge_ce_write("merge_ce.double", make_addr(21'h1d200, 9'd52, 1'b0, 7'd0), 2);
  merge_ce_fill("merge_ce.fill", make_addr(21'h1d400, 9'd53, 1'b0, 7'd0));
endtask
