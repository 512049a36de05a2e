// =============================================================================
// tb_top_evict_ce_phases.svh
// Data errors in clean sectors of an evicted half
// =============================================================================

// =============================================================================
// Constants
// =============================================================================

localparam int EVICT_CE_SET = 120;
localparam int EVICT_CE_SINGLE = 0;
localparam int EVICT_CE_DOUBLE = 1;
localparam int EVICT_CE_UNWRITTEN = 2;
localparam int EVICT_CE_READ = 3;
localparam int EVICT_CE_VARIANTS = 4;
localparam int EVICT_CE_RECORD_WAIT = 2000;

// =============================================================================
// Helpers
// =============================================================================

function automatic string evict_ce_label(int variant);
  case (variant)
    EVICT_CE_SINGLE: return "single";
    EVICT_CE_DOUBLE: return "double";
    EVICT_CE_UNWRITTEN: return "unwritten";
    default: return "read";
  endcase
endfunction

// Valid and dirty sectors of the line's tag entry; returns 0 when absent
function automatic bit l2_line_sectors(addr_t line, output logic [3:0] valid,
                                       output logic [3:0] dirty);
  /*verilator no_inline_task*/
  logic [8:0] set;
  logic [L2_TAG_CODED_W-1:0] entry;
  int way;
  valid = '0;
  dirty = '0;
  set   = line[18:10];
  way   = l2_find_way(line);
  if (way < 0) return 1'b0;
  entry = l2_tag_peek(int'(slice_of(line)), l2_bank_of(set), way, int'(set[8:2]));
  valid = entry[25:22];
  dirty = entry[29:26];
  return 1'b1;
endfunction

function automatic void expect_line_sectors(string what, addr_t line, logic [3:0] valid,
                                            logic [3:0] dirty);
  /*verilator no_inline_task*/
  logic [3:0] seen_valid;
  logic [3:0] seen_dirty;
  if (!l2_line_sectors(line, seen_valid, seen_dirty)) begin
    named_fail("evict_ce.setup", $sformatf("line %010h not in the L2 %s", line, what));
  end else if ((seen_valid != valid) || (seen_dirty != dirty)) begin
    named_fail("evict_ce.setup", $sformatf(
               "line %010h %s: valid sectors %04b dirty %04b, expected %04b and %04b", line, what,
               seen_valid, seen_dirty, valid, dirty));
  end
endfunction

// =============================================================================
// One round
// =============================================================================

// The line is filled whole by a chunk 1 read, except in the unwritten
// variant, which writes only sector 0. The read variant reads chunk 0 in
// place of the eviction.
task automatic evict_ce_round(int variant, int s);
  /*verilator no_inline_task*/
  string label;
  string name;
  addr_t line;
  addr_t where;
  bit whole;
  int uid;
  int fillers[$];
  int matched;
  error_record_t records[$];
  label  = evict_ce_label(variant);
  name   = {"evict_ce.", label};
  whole  = (variant != EVICT_CE_UNWRITTEN);
  line   = sector_line(s, EVICT_CE_SET + variant, 0);
  expect_no_records("evict_ce.late_record");
  clear_error_log();

  // Whole line from a chunk 1 read
  phase = $sformatf("evict ce %s slice %0d set-up", label, s);
  if (l2_find_way(line) >= 0) begin
    named_fail("evict_ce.setup", $sformatf("line %010h is in the L2 before its first access",
                                           line));
  end
  if (whole) begin
    uid = zb_read(s, 1, line + 64);
    zb_wait(s, uid);
    if (zb_failed(s, uid)) named_fail({name, ".response"}, "chunk read of the fill failed");
    wait_cycles(ARRAY_SETTLE);
    expect_line_sectors("after its chunk read", line, 4'hF, 4'h0);
  end else begin
    uid = zb_write(s, 0, line, random_block(), '1);
    zb_wait(s, uid);
    if (zb_failed(s, uid)) named_fail({name, ".response"}, "sector 0 write failed");
    wait_cycles(ARRAY_SETTLE);
    expect_line_sectors("after its sector 0 write", line, 4'h1, 4'h1);
  end

  // Flip in a word of sector 1
  where = line + 40'd32 + addr_t'(8 * $urandom_range(3));
  if (!l2_data_inject(where, variant == EVICT_CE_DOUBLE)) begin
    named_fail("evict_ce.setup", $sformatf("no way holds %010h for the flip", line));
  end
  $display("[%0d] %s slice %0d: line %010h, %0d-bit flip in the word at %010h", cycle, name, s,
           line, (variant == EVICT_CE_DOUBLE) ? 2 : 1, where);

  // Sector 0 dirty
  if (whole) begin
    uid = zb_write(s, 0, line, random_block(), '1);
    zb_wait(s, uid);
    if (zb_failed(s, uid)) named_fail({name, ".response"}, "sector 0 write failed");
    wait_cycles(ARRAY_SETTLE);
    expect_line_sectors("after its sector 0 write", line, 4'hF, 4'h1);
  end

  // Eviction, or the read of chunk 0 in its place
  if (variant == EVICT_CE_READ) begin
    phase = $sformatf("evict ce read slice %0d read", s);
    uid = zb_read(s, 1, line);
    zb_wait(s, uid);
    if (zb_failed(s, uid)) named_fail({name, ".response"}, "chunk 0 read failed");
  end else begin
    phase = $sformatf("evict ce %s slice %0d eviction", label, s);
    for (int k = 1; k <= SECTOR_FILLERS; k++) begin
      fillers.push_back(core_load(s, k % 16, sector_line(s, EVICT_CE_SET + variant, k),
                                  MTYPE_AGENT));
    end
    foreach (fillers[i]) core_wait(s, fillers[i]);
    if (l2_find_way(line) >= 0) begin
      for (int k = SECTOR_FILLERS + 1; k <= SECTOR_FILLERS + SECTOR_EXTRA_FILLERS; k++) begin
        fillers.push_back(core_load(s, k % 16, sector_line(s, EVICT_CE_SET + variant, k),
                                    MTYPE_AGENT));
      end
      foreach (fillers[i]) core_wait(s, fillers[i]);
    end
    foreach (fillers[i]) begin
      if (core_err(s, fillers[i])) named_fail({name, ".response"}, "load of another line failed");
    end
    if (l2_find_way(line) >= 0) begin
      named_fail("evict_ce.evicted", $sformatf(
                 "line %010h still in the L2 after %0d loads of its set", line, fillers.size()));
    end
  end
  wait_cycles(EVICT_CE_RECORD_WAIT);

  // One corrected L2 data record of the line, or none
  phase = $sformatf("evict ce %s slice %0d checks", label, s);
  read_records({name, ".record"}, records);
  matched = 0;
  foreach (records[i]) begin
    if (whole && (matched == 0) && (int'(records[i].info[27:24]) == SOURCE_L2_DATA) &&
        (int'(records[i].info[19:16]) == s) && !records[i].info[30] &&
        (records[i].addr[39:7] == line[39:7])) begin
      matched++;
      $display("[%0d] %s slice %0d: %s", cycle, name, s, record_text(records[i]));
    end else begin
      named_fail({name, ".record"}, {"unexpected record: ", record_text(records[i])});
    end
  end
  if (whole && (matched == 0)) begin
    named_fail({name, ".record"}, $sformatf(
               "no corrected source 3 record of slice %0d for line %010h (%0d records)", s, line,
               records.size()));
  end
  expect_counts({name, ".count"}, whole ? 1 : 0, 0);
  expect_irq_status({name, ".irq"}, 32'h0000_003F, whole ? 32'h1 : 32'h0);

  // Responses against the model, then the evicted line in memory
  model.drain();
  named_model_errors({name, ".model"});
  if (variant != EVICT_CE_READ) begin
    check_memory_line({name, ".memory"}, line);
    for (int g = 0; g < 16; g++) begin
      if (mem_poisoned(line + addr_t'(8 * g))) begin
        named_fail({name, ".memory"}, $sformatf("memory granule %010h is poisoned",
                                                line + addr_t'(8 * g)));
      end
    end
  end
endtask

// =============================================================================
// Evict CE run
// =============================================================================

task automatic evict_ce_run();
  /*verilator no_inline_task*/
  error_record_t records[$];
  bit seen[PORTS];
  int allowed;
  model.hold_errors = 1'b1;
  clear_error_log();
  for (int variant = 0; variant < EVICT_CE_VARIANTS; variant++) begin
    for (int s = 0; s < PORTS; s++) evict_ce_round(variant, s);
  end
  expect_no_records("evict_ce.late_record");
  clear_error_log();

  // Every dirty sector through a flush. The lines of the read variant were
  // read once, and a second corrected record of each is let through
  // because the interface does not say whether the read repairs the word.
  phase = "evict ce flush";
  flush_image("evict_ce");
  read_records("evict_ce.flush_record", records);
  allowed = 0;
  foreach (seen[s]) seen[s] = 1'b0;
  foreach (records[i]) begin
    int unit;
    addr_t line;
    unit = int'(records[i].info[19:16]);
    line = sector_line(unit % PORTS, EVICT_CE_SET + EVICT_CE_READ, 0);
    if ((int'(records[i].info[27:24]) == SOURCE_L2_DATA) && !records[i].info[30] &&
        (unit < PORTS) && !seen[unit] && (records[i].addr[39:7] == line[39:7])) begin
      seen[unit] = 1'b1;
      allowed++;
    end else begin
      named_fail("evict_ce.flush_record", {"unexpected record: ", record_text(records[i])});
    end
  end
  expect_counts("evict_ce.flush_count", allowed, 0);
  expect_irq_status("evict_ce.flush_irq", 32'h0000_0006, 32'h0);
  model.hold_errors = 1'b0;
endtask
