// =============================================================================
// tb_top_meta_fail_phases.svh
// Failed metadata fill, then the rest of its line
// =============================================================================

// =============================================================================
// Constants
// =============================================================================

localparam int META_FAIL_FIRST_SURFACE = 2;
localparam int META_FAIL_PITCH = 16;
localparam int META_FAIL_HEIGHT = 4;
localparam int META_FAIL_TIMEOUT_UNITS = 3;
localparam int META_FAIL_HOLD = 1500;
localparam int META_FAIL_SETTLE = 200;
localparam int META_FAIL_LATER = 2000;
localparam int META_FAIL_SECTOR = 1;
localparam logic [31:0] META_FAIL_RETRY_RESET = 32'd3;
localparam logic [31:0] META_FAIL_TIMEOUT_RESET = 32'h40;

// Request made after the failed read
localparam int META_FAIL_READ_B1 = 0;
localparam int META_FAIL_REWRITE_B2 = 1;
localparam int META_FAIL_AGAIN_B0 = 2;

int meta_fail_failed;

// =============================================================================
// Helpers
// =============================================================================

function automatic void meta_fail_check(string check, string text);
  /*verilator no_inline_task*/
  check_failed({"meta_fail.", check}, text);
endfunction

// Mostly planes, with a CLEAR block and a RAW block in every eight, so that
// the line holds several codes
function automatic zblock_t meta_fail_content(int n, int b);
  /*verilator no_inline_task*/
  zblock_t data;
  case (b % 8)
    3: begin
      for (int i = 0; i < 64; i++) data[32*i+:32] = depth_clear[n];
    end
    6: begin
      for (int i = 0; i < 64; i++) data[32*i+:32] = {8'd0, 24'($urandom)};
    end
    default: data = plane_block(depth_format[n]);
  endcase
  return data;
endfunction

function automatic logic [3:0] meta_fail_code(int n, zblock_t data);
  /*verilator no_inline_task*/
  zenc_t enc;
  enc = thb_zcodec_ref_pkg::encode(data, depth_format[n], depth_clear[n], 8'h00);
  return enc.code;
endfunction

// Every record in the queue
task automatic meta_fail_records(output record_t found[$]);
  /*verilator no_inline_task*/
  round_records.delete();
  round_dropped = 0;
  drain_records();
  found = round_records;
  round_records.delete();
  if (round_dropped != 0) meta_fail_check("record", $sformatf("%0d records dropped", round_dropped));
  round_dropped = 0;
endtask

// Every block of the line read whole, one failed check for all the reads
task automatic meta_fail_read_line(addr_t blocks[$], string label);
  /*verilator no_inline_task*/
  int uids[$];
  int failed;
  string first;
  foreach (blocks[i]) uids.push_back(zb_read(i % CLUSTERS, 3, blocks[i]));
  foreach (blocks[i]) zb_wait(i % CLUSTERS, uids[i]);
  failed = 0;
  first  = "";
  foreach (blocks[i]) begin
    string text;
    text = "";
    if (zb_error(i % CLUSTERS, uids[i])) text = $sformatf("%010h answered with an error", blocks[i]);
    else if (zb_data(i % CLUSTERS, uids[i]) != depth_expect[blocks[i]]) begin
      text = $sformatf("%010h returned other data", blocks[i]);
    end
    if (text != "") begin
      failed++;
      if (first == "") first = text;
    end
  end
  if (failed != 0) begin
    meta_fail_check("line_read", $sformatf("%s: %0d of %0d blocks of the line failed, first %s",
                                           label, failed, blocks.size(), first));
  end
endtask

// Back-end read of a block, one failed check for an error or other data
task automatic meta_fail_block_read(int c, addr_t block, string check, string label);
  /*verilator no_inline_task*/
  int uid;
  uid = zb_read(c, 3, block);
  zb_wait(c, uid);
  if (zb_error(c, uid)) begin
    meta_fail_check(check, $sformatf("%s: back-end read of %010h answered with an error", label,
                                     block));
  end else if (zb_data(c, uid) != depth_expect[block]) begin
    meta_fail_check(check, $sformatf("%s: back-end read of %010h returned other data", label,
                                     block));
  end
endtask

// B0 read again by a back end and a cluster, then one whole sector of it
// rewritten, written back and read twice. Memory must then hold B0 with a
// code that the reference codec decodes to the new data.
task automatic meta_fail_again(int n, addr_t b0, string label);
  /*verilator no_inline_task*/
  record_t found[$];
  zblock_t data;
  zblock_t fresh;
  zblock_t payload;
  zdec_t decoded;
  logic [3:0] code;
  logic [7:0] poison;
  int poisoned;
  int uid;
  int load;

  // Waiting block, memory answering normally
  uid  = zb_read(1, 3, b0);
  load = core_load(2, 0, b0 + 40'h80, MTYPE_AGENT);
  zb_wait(1, uid);
  core_wait(2, load);
  if (zb_error(1, uid)) begin
    meta_fail_check("b0_read", $sformatf("%s: back-end read of %010h answered with an error",
                                         label, b0));
  end else if (zb_data(1, uid) != depth_expect[b0]) begin
    meta_fail_check("b0_read", $sformatf("%s: back-end read of %010h returned other data", label,
                                         b0));
  end
  if (core_err(2, load)) begin
    meta_fail_check("b0_read", $sformatf("%s: cluster load of %010h answered with an error",
                                         label, b0 + 40'h80));
  end else if (core_chunk(2, load) != depth_expect[b0][1024+:512]) begin
    meta_fail_check("b0_read", $sformatf("%s: cluster load of %010h returned other data", label,
                                         b0 + 40'h80));
  end
  wait_all_idle();
  meta_fail_records(found);
  foreach (found[i]) begin
    meta_fail_check("b0_record", $sformatf(
                    "%s: record source %0d address %010h for the reads of B0 after memory answered normally",
                    label, found[i].info[27:24], found[i].addr));
  end

  // One new sector of B0
  data = depth_expect[b0];
  fresh = plane_block(depth_format[n]);
  while (fresh[256*META_FAIL_SECTOR+:256] == data[256*META_FAIL_SECTOR+:256]) begin
    fresh = plane_block(depth_format[n]);
  end
  data[256*META_FAIL_SECTOR+:256] = fresh[256*META_FAIL_SECTOR+:256];
  uid = zb_write(3, 0, b0 + addr_t'(32 * META_FAIL_SECTOR), data, '1);
  zb_wait(3, uid);
  if (zb_error(3, uid)) begin
    meta_fail_check("b0_sector_write", $sformatf("%s: sector write at %010h answered with an error",
                                                 label, b0 + addr_t'(32 * META_FAIL_SECTOR)));
  end
  depth_expect[b0] = data;
  wait_all_idle();
  flush_drop_all();

  // Memory image of B0 through the reference codec
  code = code_in_memory(n, b0);
  payload = memory_block(b0);
  poison = '0;
  poisoned = 0;
  for (int g = 0; g < 32; g++) begin
    if (mem_poisoned(b0 + addr_t'(8 * g))) begin
      poison[g/4] = 1'b1;
      poisoned++;
    end
  end
  decoded = thb_zcodec_ref_pkg::decode(code, depth_format[n], depth_clear[n], payload, poison);
  if (poisoned != 0) begin
    meta_fail_check("b0_memory", $sformatf("%s: %0d of 32 granules of %010h poisoned in memory",
                                           label, poisoned, b0));
  end
  if (decoded.fail) begin
    meta_fail_check("b0_memory", $sformatf(
                    "%s: code %s of %010h in memory does not decode its payload (items %07b)",
                    label, thb_zcodec_ref_pkg::code_name(code), b0, decoded.items));
  end else if (decoded.block != data) begin
    meta_fail_check("b0_memory", $sformatf(
                    "%s: code %s of %010h in memory decodes to other data than the block with its new sector",
                    label, thb_zcodec_ref_pkg::code_name(code), b0));
  end

  // Two reads after the write-back
  meta_fail_block_read(4, b0, "b0_sector_read", {label, ", first read"});
  meta_fail_block_read(5, b0, "b0_sector_read", {label, ", second read"});
endtask

// =============================================================================
// One case
// =============================================================================

// A D24 surface of 16 by 4 blocks, every block written whole, flushed and
// dropped, so the metadata cache holds none of it. The read of B0's metadata
// line then gets SLVERR once or is held past the timeout. Afterwards B1 is
// read, or B2 is rewritten and the whole line is flushed, dropped and read
// back, or B0 is read again and one sector of it rewritten.
task automatic meta_fail_case(int n, bit timeout, int follow);
  /*verilator no_inline_task*/
  addr_t line;
  addr_t blocks[$];
  addr_t b0;
  addr_t b1;
  addr_t b2;
  logic [7:0] old_line[64];
  logic [7:0] want_line[64];
  record_t found[$];
  string label;
  string prefix;
  int uid;
  int load;
  int logged;
  int high;
  int mark;
  int wrong;
  int first;
  zblock_t data;
  label = "metadata read SLVERR";
  if (timeout) label = "metadata read timed out";
  case (follow)
    META_FAIL_READ_B1:    label = {label, ", then B1 read"};
    META_FAIL_REWRITE_B2: label = {label, ", then B2 rewritten"};
    default:              label = {label, ", then B0 read and a sector of it rewritten"};
  endcase
  prefix = (follow == META_FAIL_AGAIN_B0) ? "b0_" : "";
  phase = {"meta fail ", label};
  mark = check_errors.size();
  model.held_errors.delete();

  // Surface written whole and dropped from the caches
  describe_surface(n, `THB_ZFMT_D24, 1'b1, META_FAIL_PITCH, META_FAIL_HEIGHT, -1);
  program_surface(n);
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t block;
    block = surface_base(n) + (addr_t'(b) << 8);
    write_block(b % CLUSTERS, block, meta_fail_content(n, b), 0);
  end
  flush_drop_all();

  // Blocks of the first block's metadata line
  line = code_line(n, surface_base(n));
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t block;
    block = surface_base(n) + (addr_t'(b) << 8);
    if (code_line(n, block) == line) blocks.push_back(block);
  end
  if (blocks.size() < 3) $fatal(1, "metadata line %010h holds %0d blocks", line, blocks.size());
  b0 = blocks[0];
  b1 = blocks[1];
  b2 = blocks[2];
  for (int i = 0; i < 64; i++) old_line[i] = mem_read(line + addr_t'(i));
  foreach (blocks[i]) begin
    if (code_in_memory(n, blocks[i]) != meta_fail_code(n, depth_expect[blocks[i]])) begin
      meta_fail_check("setup", $sformatf("%s: code %0h of %010h in memory after the flush, the reference chooses %0h",
                                         label, code_in_memory(n, blocks[i]), blocks[i],
                                         meta_fail_code(n, depth_expect[blocks[i]])));
    end
  end

  // Failed metadata fill of B0
  meta_fail_records(found);
  apb_write(REG_MEM_RETRY, 32'd0);
  apb_write(REG_MEM_TIMEOUT, 32'(META_FAIL_TIMEOUT_UNITS));
  if (timeout) mem_stall(line, 1'b0, 1, META_FAIL_HOLD);
  else mem_error(line, 1'b0, 1, 2'b10);
  model.taint_line(b0);
  model.taint_line(b0 + 128);
  uid = zb_read(0, 3, b0);
  zb_wait(0, uid);
  if (!zb_error(0, uid)) begin
    meta_fail_check("first_read", $sformatf("%s: read of %010h answered without an error",
                                             label, b0));
  end
  wait_cycles(timeout ? META_FAIL_HOLD : META_FAIL_SETTLE);
  last_progress = cycle;
  meta_fail_records(found);
  logged = 0;
  foreach (found[i]) begin
    if (found[i].info[30] && (int'(found[i].info[27:24]) == (timeout ? SOURCE_TIMEOUT :
                                                             SOURCE_AXI_READ))) begin
      logged++;
    end else begin
      meta_fail_check("record", $sformatf("%s: record source %0d unit %0d address %010h info %08h",
                                          label, found[i].info[27:24], found[i].info[19:16],
                                          found[i].addr, found[i].info));
    end
  end
  if (logged != 1) begin
    meta_fail_check("record", $sformatf("%s: %0d uncorrected records of source %0d for the failed read of %010h, one expected",
                                        label, logged, timeout ? SOURCE_TIMEOUT : SOURCE_AXI_READ,
                                        line));
  end
  memory_clear_injections();
  apb_write(REG_MEM_RETRY, META_FAIL_RETRY_RESET);
  apb_write(REG_MEM_TIMEOUT, META_FAIL_TIMEOUT_RESET);
  apb_write(REG_FIRST_ERR_INFO, 32'h8000_0000);
  apb_write(REG_UE_COUNT, 32'h0);
  apb_write(REG_IRQ_STATUS, 32'h1F);

  wait_cycles(META_FAIL_LATER);
  last_progress = cycle;
  if (follow == META_FAIL_READ_B1) begin

    // Another block of the line, memory answering normally
    uid  = zb_read(1, 3, b1);
    load = core_load(2, 0, b1 + 40'h80, MTYPE_AGENT);
    zb_wait(1, uid);
    core_wait(2, load);
    if (zb_error(1, uid)) begin
      meta_fail_check("later_read", $sformatf("%s: back-end read of %010h answered with an error",
                                              label, b1));
    end else if (zb_data(1, uid) != depth_expect[b1]) begin
      meta_fail_check("later_read", $sformatf("%s: back-end read of %010h returned other data",
                                              label, b1));
    end
    if (core_err(2, load)) begin
      meta_fail_check("later_read", $sformatf("%s: cluster load of %010h answered with an error",
                                              label, b1 + 40'h80));
    end else if (core_chunk(2, load) != depth_expect[b1][1024+:512]) begin
      meta_fail_check("later_read", $sformatf("%s: cluster load of %010h returned other data",
                                              label, b1 + 40'h80));
    end
  end else if (follow == META_FAIL_REWRITE_B2) begin

    // New code for B2, then the line written back and read again
    data = plane_block(depth_format[n]);
    while (meta_fail_code(n, data) == meta_fail_code(n, depth_expect[b2])) begin
      data = (meta_fail_code(n, depth_expect[b2]) == `THB_ZCODE_CLEAR) ?
          plane_block(depth_format[n]) : meta_fail_content(n, 3);
    end
    write_block(3, b2, data, 0);
    wait_all_idle();
    flush_drop_all();
    want_line = old_line;
    void'(code_byte(n, b2, high));
    if (high) want_line[int'(code_byte(n, b2, high) - line)][7:4] = meta_fail_code(n, data);
    else want_line[int'(code_byte(n, b2, high) - line)][3:0] = meta_fail_code(n, data);
    wrong = 0;
    first = -1;
    for (int i = 0; i < 64; i++) begin
      if (mem_read(line + addr_t'(i)) != want_line[i]) begin
        wrong++;
        if (first < 0) first = i;
      end
    end
    if (wrong != 0) begin
      meta_fail_check("codes", $sformatf(
                      "%s: %0d of 64 bytes of metadata line %010h differ from the old codes with B2's new one, first %010h holds %02h, expected %02h",
                      label, wrong, line, line + addr_t'(first), mem_read(line + addr_t'(first)),
                      want_line[first]));
    end
    meta_fail_read_line(blocks, label);
  end else begin
    meta_fail_again(n, b0, label);
  end

  // Nothing more is logged once memory answers
  wait_all_idle();
  meta_fail_records(found);
  foreach (found[i]) begin
    meta_fail_check({prefix, "record"}, $sformatf(
                    "%s: record source %0d address %010h after memory answered normally", label,
                    found[i].info[27:24], found[i].addr));
  end
  if (model.held_errors.size() != 0) begin
    meta_fail_check({prefix, "model"}, $sformatf("%s: %0d mismatches, first %s", label,
                                       model.held_errors.size(), model.held_errors[0]));
  end
  model.held_errors.delete();
  if (check_errors.size() != mark) meta_fail_failed++;
  $display("[%0d] META_FAIL %-50s %s", cycle, label, (check_errors.size() == mark) ? "PASSED" :
           $sformatf("FAILED (%0d checks)", check_errors.size() - mark));
endtask

task automatic meta_fail_run();
  /*verilator no_inline_task*/
  meta_fail_failed = 0;
  model.hold_errors = 1'b1;
  mem_latency(60, 30, 0);
  meta_fail_case(META_FAIL_FIRST_SURFACE, 1'b0, META_FAIL_READ_B1);
  meta_fail_case(META_FAIL_FIRST_SURFACE + 1, 1'b1, META_FAIL_READ_B1);
  meta_fail_case(META_FAIL_FIRST_SURFACE + 2, 1'b0, META_FAIL_REWRITE_B2);
  meta_fail_case(META_FAIL_FIRST_SURFACE + 3, 1'b1, META_FAIL_REWRITE_B2);
  meta_fail_case(META_FAIL_FIRST_SURFACE + 4, 1'b0, META_FAIL_AGAIN_B0);
  meta_fail_case(META_FAIL_FIRST_SURFACE + 5, 1'b1, META_FAIL_AGAIN_B0);
  model.hold_errors = 1'b0;
  mem_latency(192, 96, 8);
  $display("meta fail cases failed: %0d of 6", meta_fail_failed);
endtask
