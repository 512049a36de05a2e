// =============================================================================
// tb_top_merge_ce_phases.svh
// Data errors found by a merge in the L2 data array
// =============================================================================

// =============================================================================
// Constants
// =============================================================================

localparam int MERGE_CE_SET = 300;
localparam int MERGE_CE_PARTIAL = 0;
localparam int MERGE_CE_CONTROL = 1;
localparam int MERGE_CE_FILL = 2;
localparam int MERGE_CE_DOUBLE = 3;
localparam int MERGE_CE_VARIANTS = 4;
localparam int MERGE_CE_WAVE = 1;
localparam int MERGE_CE_RECORD_WAIT = 400;
localparam int MERGE_CE_PENDING_BUDGET = 2000;
localparam int MERGE_CE_FILL_BUDGET = 2000;

// =============================================================================
// Helpers
// =============================================================================

function automatic string merge_ce_label(int variant);
  case (variant)
    MERGE_CE_PARTIAL: return "partial";
    MERGE_CE_CONTROL: return "control";
    MERGE_CE_FILL: return "fill";
    default: return "double";
  endcase
endfunction

// Every record in the queue must be an L2 data record of the line from the
// slice, and exactly the given numbers of each kind must be there
task automatic merge_ce_expect_records(string name, string stimulus, int s, addr_t line,
                                       int corrected, int uncorrected);
  /*verilator no_inline_task*/
  error_record_t records[$];
  int seen_corrected;
  int seen_uncorrected;
  string seen;
  read_records({name, "_record"}, records);
  seen_corrected = 0;
  seen_uncorrected = 0;
  seen = "";
  foreach (records[i]) begin
    seen = {seen, (i == 0) ? "" : "; ", record_text(records[i])};
    if ((int'(records[i].info[27:24]) == SOURCE_L2_DATA) && (int'(records[i].info[19:16]) == s) &&
        (records[i].addr[39:7] == line[39:7])) begin
      if (records[i].info[30]) seen_uncorrected++;
      else seen_corrected++;
      $display("[%0d] %s slice %0d: %s", cycle, name, s, record_text(records[i]));
    end else begin
      named_fail({name, "_record"}, $sformatf(
                 "%s: record of another source or line: %s", stimulus, record_text(records[i])));
    end
  end
  if ((seen_corrected != corrected) || (seen_uncorrected != uncorrected)) begin
    named_fail({name, "_record"}, $sformatf(
               {
                 "%s: expected %0d corrected and %0d uncorrected source 3 records of slice %0d ",
                 "for line %010h, seen %0d and %0d (%s)"
               },
               stimulus,
               corrected,
               uncorrected,
               s,
               line,
               seen_corrected,
               seen_uncorrected,
               (seen == "") ? "no record" : seen
               ));
  end
  expect_counts({name, "_count"}, corrected, uncorrected);
  expect_irq_status({name, "_irq"}, 32'h0000_003F, {30'h0, uncorrected != 0, corrected != 0});
endtask

function automatic void merge_ce_expect_sectors(string name, addr_t line, logic [3:0] valid,
                                                logic [3:0] dirty);
  /*verilator no_inline_task*/
  logic [3:0] seen_valid;
  logic [3:0] seen_dirty;
  if (!l2_line_sectors(line, seen_valid, seen_dirty)) begin
    named_fail({name, ".setup"}, $sformatf("line %010h not in the L2", line));
  end else if (((seen_valid & valid) != valid) || (seen_dirty != dirty)) begin
    named_fail({name, ".setup"}, $sformatf(
               "line %010h: valid sectors %04b dirty %04b, expected at least %04b and exactly %04b",
               line,
               seen_valid,
               seen_dirty,
               valid,
               dirty
               ));
  end
endfunction

// Store to bytes 32 to 35 of the line, then an agent release
task automatic merge_ce_store(string name, int s, addr_t line);
  /*verilator no_inline_task*/
  int uid;
  void'(core_store_word(s, MERGE_CE_WAVE, line + 40'd32, 64'($urandom), 4, MTYPE_AGENT));
  uid = core_fence(s, MERGE_CE_WAVE, SCOPE_AGENT, 2);
  core_wait(s, uid);
  if (core_err(s, uid)) named_fail({name, ".response"}, "agent release after the store failed");
endtask

// Coded word 4 of half 0 of the line, bytes 32 to 39
function automatic logic [L2_WORD_W-1:0] merge_ce_peek(addr_t line, int way);
  /*verilator no_inline_task*/
  return l2_data_peek(int'(slice_of(line)), 2 * (way % 2), 4, int'(line[18:10]) * 8 + way / 2);
endfunction

// One or two data bits of that word flipped, or 0 when the line is absent
function automatic bit merge_ce_flip(addr_t line, bit two);
  /*verilator no_inline_task*/
  int way;
  logic [71:0] mask;
  way = l2_find_way(line);
  if (way < 0) return 1'b0;
  mask = flip_mask(64, two);
  l2_data_poke(int'(slice_of(line)), 2 * (way % 2), 4, int'(line[18:10]) * 8 + way / 2,
               merge_ce_peek(line, way) ^ mask[L2_WORD_W-1:0]);
  return 1'b1;
endfunction

// The fill's data for bytes 32 to 39 of the line is seen in the array before
// the held store is merged into it, and one bit of it is flipped there
task automatic merge_ce_fill_flip(string name, addr_t line);
  /*verilator no_inline_task*/
  int way;
  longint begun;
  logic [63:0] fill_word;
  logic [L2_WORD_W-1:0] old_value;
  logic [L2_WORD_W-1:0] value;
  bit flipped;

  // Pending way of the held fill
  way   = -1;
  begun = cycle;
  while ((way < 0) && (cycle - begun < longint'(MERGE_CE_PENDING_BUDGET))) begin
    wait_cycles(1);
    way = l2_find_way(line);
  end
  if (way < 0) begin
    named_fail({name, ".setup"}, $sformatf(
               "line %010h not pending %0d cycles after its store", line, MERGE_CE_PENDING_BUDGET));
    mem_hold_read(line, 1'b0);
    return;
  end
  for (int i = 0; i < 8; i++) fill_word[8*i+:8] = mem_read(line + 40'd32 + addr_t'(i));
  old_value = merge_ce_peek(line, way);

  // Release the read and watch the word
  mem_hold_read(line, 1'b0);
  flipped = 1'b0;
  begun   = cycle;
  while (!flipped && (cycle - begun < longint'(MERGE_CE_FILL_BUDGET))) begin
    @(posedge clk);
    value = merge_ce_peek(line, way);
    if (value[63:0] == fill_word) begin
      void'(merge_ce_flip(line, 1'b0));
      flipped = 1'b1;
      $display("[%0d] %s slice %0d: fill word %016h in way %0d after %0d cycles, now %018h", cycle,
               name, slice_of(line), fill_word, way, cycle - begun, merge_ce_peek(line, way));
    end else if (value != old_value) begin
      named_fail({name, ".setup"}, $sformatf(
                 "word at %010h changed from %018h to %018h before the fill data %016h was seen",
                 line + 40'd32,
                 old_value,
                 value,
                 fill_word
                 ));
      return;
    end
  end
  if (!flipped) begin
    named_fail({name, ".setup"}, $sformatf(
               "fill data %016h of %010h not in the array after %0d cycles",
               fill_word,
               line + 40'd32,
               MERGE_CE_FILL_BUDGET
               ));
  end
endtask

// =============================================================================
// One round
// =============================================================================

// Partial: whole-line fill, flip, store, chunk 0 read. Control: the same
// without the store. Fill: store to the missing line with its memory read
// held, flip between the fill write and the merge. Double: as partial with a
// two-bit flip.
task automatic merge_ce_round(int variant, int s);
  /*verilator no_inline_task*/
  string label;
  string name;
  string stimulus;
  addr_t line;
  bit two;
  int uid;
  label = merge_ce_label(variant);
  name  = {"merge_ce.", label};
  two   = (variant == MERGE_CE_DOUBLE);
  line  = sector_line(s, MERGE_CE_SET + variant, 0);

  // Clean log
  phase = $sformatf("merge ce %s slice %0d set-up", label, s);
  expect_no_records("merge_ce.late_record");
  clear_error_log();
  if (l2_find_way(line) >= 0) begin
    named_fail({name, ".setup"}, $sformatf("line %010h is in the L2 before its fill", line));
  end

  if (variant == MERGE_CE_FILL) begin
    // Store into the missing line, flip under the merge
    mem_hold_read(line, 1'b1);
    merge_ce_store(name, s, line);
    merge_ce_fill_flip(name, line);
    stimulus = $sformatf(
        "store to bytes 32 to 35 of missing line %010h, 1-bit data flip after the fill", line);
  end else begin
    // Whole line from a chunk 1 read, then the flip
    uid = zb_read(s, 1, line + 64);
    zb_wait(s, uid);
    if (zb_failed(s, uid)) named_fail({name, ".response"}, "chunk 1 read of the fill failed");
    wait_cycles(ARRAY_SETTLE);
    merge_ce_expect_sectors(name, line, 4'hF, 4'h0);
    if (!merge_ce_flip(line, two)) begin
      named_fail({name, ".setup"}, $sformatf("no way holds %010h for the flip", line));
    end
    stimulus = $sformatf("%0d-bit data flip in the word at %010h", two ? 2 : 1, line + 40'd32);
    if (variant != MERGE_CE_CONTROL) begin
      merge_ce_store(name, s, line);
      stimulus = {stimulus, ", store to bytes 32 to 35 and agent release"};
    end
  end
  $display("[%0d] %s slice %0d: %s", cycle, name, s, stimulus);

  // Records of the merge
  if (variant != MERGE_CE_CONTROL) begin
    phase = $sformatf("merge ce %s slice %0d merge", label, s);
    wait_cycles(MERGE_CE_RECORD_WAIT);
    merge_ce_expect_sectors(name, line, 4'b0010, 4'b0010);
    merge_ce_expect_records({name, ".merge"}, {stimulus, ", before the chunk 0 read"}, s, line,
                            two ? 0 : 1, two ? 1 : 0);
    clear_error_log();
  end
  if (two) model.lose_sector(line + 40'd32);

  // Chunk 0 read, and its records
  phase = $sformatf("merge ce %s slice %0d read", label, s);
  uid   = zb_read(s, 1, line);
  zb_wait(s, uid);
  if (zb_failed(s, uid) != two) begin
    named_fail({name, ".response"}, $sformatf(
               "chunk 0 read of %010h %s", line, two ? "returned no error" : "failed"));
  end
  wait_cycles(MERGE_CE_RECORD_WAIT);
  merge_ce_expect_records({name, ".read"}, {stimulus, ", then a chunk 0 read"}, s, line,
                          (variant == MERGE_CE_CONTROL) ? 1 : 0, two ? 1 : 0);

  // Responses against the model
  model.drain();
  named_model_errors({name, ".model"});
endtask

// =============================================================================
// Merge CE run
// =============================================================================

task automatic merge_ce_run();
  /*verilator no_inline_task*/
  model.hold_errors = 1'b1;
  clear_error_log();
  for (int variant = 0; variant < MERGE_CE_VARIANTS; variant++) begin
    for (int s = 0; s < PORTS; s++) merge_ce_round(variant, s);
  end
  phase = "merge ce end";
  expect_no_records("merge_ce.late_record");
  clear_error_log();
  model.hold_errors = 1'b0;
endtask
