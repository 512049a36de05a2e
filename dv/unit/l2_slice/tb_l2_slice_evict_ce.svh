// =============================================================================
// tb_l2_slice_evict_ce.svh
// Slice cases for data errors in evicted sectors
// =============================================================================

// Included inside tb_l2_slice, whose data array backdoor, record helpers and
// model it uses.

// ===========================================================================
// Half 0 of a line in the data array
// ===========================================================================

// The row of half 0 is found by its words, which must match the model in
// the first sector or in both, and in exactly one row of banks 0 and 2
task automatic evict_ce_find(logic [39:0] a, int sectors, output int bank, output int row);
  /*verilator no_inline_task*/
  logic [63:0] word;
  logic [71:0] stored;
  int          found;
  bit          same;
  found = 0;
  bank  = 0;
  row   = 0;
  for (int r = int'(a[18:10]) * 8; r < int'(a[18:10]) * 8 + 8; r++) begin
    for (int b = 0; b < 4; b += 2) begin
      same = 1'b1;
      for (int w = 0; w < 4 * sectors; w++) begin
        for (int i = 0; i < 8; i++) word[i*8+:8] = image_read(a + 40'(8 * w + i));
        stored = peek(b, w, r);
        if (stored[63:0] !== word) same = 1'b0;
      end
      if (same) begin
        bank = b;
        row  = r;
        found++;
      end
    end
  end
  if (found != 1) begin
    $fatal(1, "MISMATCH half 0 of %h found %0d times in its set", a, found);
  end
endtask

// ===========================================================================
// Eviction and its checks
// ===========================================================================

task automatic evict_ce_evict(logic [39:0] a, logic [20:0] tag_base);
  /*verilator no_inline_task*/
  logic [39:0] other;
  for (int t = 0; t < 20; t++) begin
    other = make_addr(tag_base + 21'(t), a[18:10], 1'b0, 7'd0);
    read(t % 8, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, other);
  end
  wait_idle();
  wait_cycles(200);
endtask

// Records heard since the flip, and the line in memory against the model
task automatic evict_ce_check(string name, logic [39:0] a, int corrected);
  /*verilator no_inline_task*/
  logic [`THB_EVT_W-1:0] record;
  int                    found;
  int                    bad_bytes;
  int                    poisoned;
  found = 0;
  foreach (evt_heard[i]) begin
    record = evt_heard[i];
    if ((record[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == `THB_EVT_L2_DATA) &&
        (record[`THB_EVT_SEV] == `THB_EVT_SEV_CORRECTED) &&
        (record[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB+7] == a[39:7])) begin
      found++;
    end
  end
  if ((found != corrected) || (evt_heard.size() != corrected)) begin
    show_heard();
    check_failed({name, ".records"}, $sformatf(
                 "%0d records, %0d of them corrected data records of %h, expected %0d and %0d",
                 evt_heard.size(),
                 found,
                 a,
                 corrected,
                 corrected
                 ));
  end

  bad_bytes = 0;
  for (int i = 0; i < 128; i++) begin
    if (u_mem.backdoor_read(a + 40'(i)) !== image_read(a + 40'(i))) bad_bytes++;
  end
  if (bad_bytes != 0) begin
    check_failed({name, ".memory"}, $sformatf("%0d bytes of %h differ", bad_bytes, a));
  end

  poisoned = 0;
  for (int g = 0; g < 16; g++) begin
    if (u_mem.backdoor_get_poison(a + 40'(8 * g))) poisoned++;
  end
  if (poisoned != 0) begin
    check_failed({name, ".poison"}, $sformatf("%0d granules of %h poisoned", poisoned, a));
  end
  evt_heard.delete();
endtask

// ===========================================================================
// Cases
// ===========================================================================

// A clean line filled whole, one word of sector 1 given a single-bit or a
// double-bit error, sector 0 then written whole, and the line evicted. The
// eviction reads half 0 for its dirty sector, and the word of the clean
// sector must give exactly one corrected record at the line.
task automatic evict_ce_clean(string name, logic [39:0] a, int bits, logic [20:0] tag_base);
  /*verilator no_inline_task*/
  logic [71:0] stored;
  int          bank;
  int          row;
  int          word;
  int          first;
  $display("case: %0d-bit error in a clean sector of an evicted half", bits);
  read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 40'd64);
  wait_idle();
  wait_cycles(50);
  evict_ce_find(a, 2, bank, row);

  word = 4 + $urandom_range(3, 0);
  first = $urandom_range(62, 0);
  stored = peek(bank, word, row);
  stored[first] = !stored[first];
  if (bits == 2) stored[first+1] = !stored[first+1];
  poke(bank, word, row, stored);
  evt_heard.delete();
  evt_listen = 1'b1;

  write_full(1, `THB_MTYPE_AGENT, `THB_SIZE_32, a);
  wait_idle();
  evict_ce_evict(a, tag_base);
  evt_listen = 1'b0;
  evict_ce_check(name, a, 1);
endtask

// One sector written to a line not in the slice, and words of the sector
// beside it given single-bit and double-bit errors. Its eviction must log
// nothing.
task automatic evict_ce_unwritten(string name, logic [39:0] a, logic [20:0] tag_base);
  /*verilator no_inline_task*/
  logic [71:0] good;
  logic [71:0] bad;
  int          bank;
  int          row;
  $display("case: errors in a never-written sector of an evicted half");
  write_full(2, `THB_MTYPE_AGENT, `THB_SIZE_32, a);
  wait_idle();
  wait_cycles(50);
  evict_ce_find(a, 1, bank, row);

  good = peek(bank, 0, row);
  for (int w = 4; w < 8; w++) begin
    bad = good;
    bad[w*5] = !bad[w*5];
    if (w % 2 == 1) bad[w*5+1] = !bad[w*5+1];
    poke(bank, w, row, bad);
  end
  evt_heard.delete();
  evt_listen = 1'b1;

  evict_ce_evict(a, tag_base);
  evt_listen = 1'b0;
  evict_ce_check(name, a, 0);
endtask

task automatic case_evict_ce();
  /*verilator no_inline_task*/
  evict_ce_clean("evict_ce.single", make_addr(21'h1c000, 9'd41, 1'b0, 7'd0), 1, 21'h1c100);
  evict_ce_clean("evict_ce.double", make_addr(21'h1c200, 9'd42, 1'b0, 7'd0), 2, 21'h1c300);
  evict_ce_unwritten("evict_ce.unwritten", make_addr(21'h1c400, 9'd43, 1'b0, 7'd0), 21'h1c500);
endtask
