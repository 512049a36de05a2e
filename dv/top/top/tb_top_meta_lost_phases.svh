// =============================================================================
// tb_top_meta_lost_phases.svh
// Metadata line that memory never reads back
// =============================================================================

// =============================================================================
// Constants
// =============================================================================

localparam int          META_LOST_FIRST_SURFACE = 2;
localparam int          META_LOST_PITCH         = 16;
localparam int          META_LOST_HEIGHT        = 4;
localparam int          META_LOST_TIMEOUT_UNITS = 4;
localparam int          META_LOST_FAILURES      = 1_000_000;
localparam int          META_LOST_FLUSH_BOUND   = 20_000;
localparam int          META_LOST_RECOVER_BOUND = 100_000;
localparam int          META_LOST_COMMAND_BOUND = 20_000;
localparam int          META_LOST_QUIET         = 2000;
localparam int          META_LOST_GATE_HITS     = 4;
localparam int          META_LOST_SOURCE_GATE   = 11;
localparam logic [31:0] META_LOST_RETRY_RESET   = 32'd3;
localparam logic [31:0] META_LOST_TIMEOUT_RESET = 32'h40;

addr_t  meta_lost_line;
int     meta_lost_port = -1;
longint meta_lost_reads;
int     meta_lost_failed;

// =============================================================================
// Reads of the line at memory
// =============================================================================

// Every read burst that covers the line counts, retries included
always @(posedge clk) begin
  if (rst_n && (meta_lost_port >= 0)) begin
    for (int p = 0; p < PORTS; p++) begin
      addr_t first;
      addr_t last;
      if ((p != meta_lost_port) || !m_axi_arvalid[p] || !m_axi_arready[p]) continue;
      first = m_axi_araddr[40*p+:40];
      last  = first + ((addr_t'(m_axi_arlen[8*p+:8]) + 1) << m_axi_arsize[3*p+:3]) - 1;
      if (((first >> 6) <= (meta_lost_line >> 6)) && ((last >> 6) >= (meta_lost_line >> 6))) begin
        meta_lost_reads++;
      end
    end
  end
end

// =============================================================================
// Helpers
// =============================================================================

function automatic void meta_lost_check(string check, string text);
  /*verilator no_inline_task*/
  check_failed({"meta_lost.", check}, text);
endfunction

// Maintenance command polled until done or the bound runs out
task automatic meta_lost_command(logic [31:0] command, int bound, output logic [31:0] status,
                                 output longint took);
  /*verilator no_inline_task*/
  longint start;
  start = cycle;
  apb_write(REG_MAINT_CMD, command);
  status = '0;
  while (!status[1] && (cycle - start < longint'(bound))) begin
    apb_read(REG_MAINT_STATUS, status);
    last_progress = cycle;
  end
  took = cycle - start;
endtask

task automatic meta_lost_wait_done(int bound, output logic [31:0] status, output longint took);
  /*verilator no_inline_task*/
  longint start;
  start  = cycle;
  status = '0;
  while (!status[1] && (cycle - start < longint'(bound))) begin
    apb_read(REG_MAINT_STATUS, status);
    last_progress = cycle;
  end
  took = cycle - start;
endtask

// Records popped under the check's name, counters and interrupt bits cleared
task automatic meta_lost_clear_log(string check, string label);
  /*verilator no_inline_task*/
  error_record_t records[$];
  read_records({"meta_lost.", check}, records);
  foreach (records[i]) meta_lost_check(check, {label, ": unexpected record: ", record_text(records[i])});
  apb_write(REG_CE_COUNT, 32'h0);
  apb_write(REG_UE_COUNT, 32'h0);
  apb_write(REG_FIRST_ERR_INFO, 32'h8000_0000);
  apb_write(REG_IRQ_STATUS, 32'h3F);
endtask

task automatic meta_lost_status_clear();
  /*verilator no_inline_task*/
  apb_write(REG_MAINT_STATUS, 32'h6);
  apb_write(REG_IRQ_STATUS, 32'h8);
endtask

// An entry of the slice's table that names the line. The slice is given,
// because a metadata line belongs to the slice of its bits 7:6 and not to
// the slice that the address hash names.
task automatic meta_lost_quarantined(int slice, addr_t line, output bit found,
                                     output logic [31:0] valid);
  /*verilator no_inline_task*/
  logic [15:0] base;
  base = REG_QUAR_BASE + 16'(slice * 256);
  apb_read(base, valid);
  found = 1'b0;
  for (int i = 0; i < 16; i++) begin
    logic [31:0] low;
    logic [31:0] high;
    if (!valid[i]) continue;
    apb_read(base + 16'(16'h80 + 8 * i), low);
    apb_read(base + 16'(16'h84 + 8 * i), high);
    if (!low[0] && ({high[7:0], low[31:7]} == line[39:7])) found = 1'b1;
  end
endtask

// New contents whose code differs from the block's plane: CLEAR for the
// first written block and RAW for the second
function automatic zblock_t meta_lost_content(int n, int k);
  /*verilator no_inline_task*/
  return meta_fail_content(n, (k == 0) ? 3 : 6);
endfunction

// =============================================================================
// One case
// =============================================================================

// A D24 surface of 16 by 4 blocks, every block written whole, flushed and
// dropped. Every read of the first metadata line of one slice is then
// answered with DECERR or SLVERR, two plane blocks of that line are written
// whole with contents of other codes, and flush all follows.
task automatic meta_lost_case(int n, int slice, logic [1:0] resp, int retry);
  /*verilator no_inline_task*/
  addr_t line;
  addr_t blocks[$];
  addr_t written[$];
  addr_t others[$];
  zblock_t data;
  error_record_t records[$];
  logic [31:0] status;
  logic [31:0] valid;
  logic [31:0] ce;
  logic [31:0] ue;
  longint took;
  longint reads_done;
  longint reads_quiet;
  int read_failed;
  int read_retried;
  int gate_hits;
  int uids[$];
  int owner[$];
  int mark;
  int limit;
  bit found;
  string label;
  label = $sformatf("%s on slice %0d, MEM_RETRY %0d", (resp == 2'b11) ? "DECERR" : "SLVERR",
                    slice, retry);
  phase = {"meta lost set-up, ", label};
  mark  = check_errors.size();
  limit = 2 * (1 + retry);
  model.held_errors.delete();

  // Surface written whole and dropped from the caches
  describe_surface(n, `THB_ZFMT_D24, 1'b1, META_LOST_PITCH, META_LOST_HEIGHT, -1);
  program_surface(n);
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t block;
    block = surface_base(n) + (addr_t'(b) << 8);
    write_block(b % CLUSTERS, block, meta_fail_content(n, b), 0);
  end
  flush_drop_all();

  // Blocks of the line, and the blocks of other slices
  line = surface_meta(n) + addr_t'(64 * slice);
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t block;
    block = surface_base(n) + (addr_t'(b) << 8);
    if (code_line(n, block) == line) begin
      blocks.push_back(block);
      if ((written.size() < 2) && (b % 8 != 3) && (b % 8 != 6)) written.push_back(block);
    end else if (int'(slice_of(block)) != slice) begin
      others.push_back(block);
    end
  end
  if ((written.size() < 2) || (others.size() == 0)) begin
    $fatal(1, "metadata line %010h holds %0d plane blocks, %0d blocks elsewhere", line,
           written.size(), others.size());
  end
  foreach (written[k]) begin
    if (meta_fail_code(n, meta_lost_content(n, k)) == meta_fail_code(n, depth_expect[written[k]])) begin
      $fatal(1, "new contents of %010h keep its code", written[k]);
    end
  end
  meta_lost_clear_log("setup_record", label);

  // Every read of the line fails from here on
  phase = {"meta lost writes, ", label};
  apb_write(REG_MEM_RETRY, 32'(retry));
  apb_write(REG_MEM_TIMEOUT, 32'(META_LOST_TIMEOUT_UNITS));
  mem_error(line, 1'b0, META_LOST_FAILURES, resp);
  meta_lost_line  = line;
  meta_lost_reads = 0;
  meta_lost_port  = slice;
  foreach (blocks[i]) begin
    model.taint_line(blocks[i]);
    model.taint_line(blocks[i] + 128);
  end
  foreach (written[k]) write_block(k % CLUSTERS, written[k], meta_lost_content(n, k), 0);
  wait_all_idle();

  // Flush all ends, reporting the codes it could not store
  phase = {"meta lost flush, ", label};
  meta_lost_command(32'h8000_0003, META_LOST_FLUSH_BOUND, status, took);
  $display("[%0d] META_LOST %s: MAINT_STATUS %08h after %0d cycles, %0d reads of %010h", cycle,
           label, status, took, meta_lost_reads, line);
  if (!status[1]) begin
    meta_lost_check("flush_done", $sformatf(
                    "%s: flush all not done in %0d cycles, %0d reads of metadata line %010h",
                    label, META_LOST_FLUSH_BOUND, meta_lost_reads, line));

    // Memory answers the line again, so that the run can go on
    meta_clear_errors(slice);
    meta_lost_wait_done(META_LOST_RECOVER_BOUND, status, took);
    if (!status[1]) begin
      $fatal(1, "%s: flush all not done %0d cycles after memory answered the line again", label,
             META_LOST_RECOVER_BOUND);
    end
    $display("[%0d] META_LOST %s: done %0d cycles after memory answered the line again", cycle,
             label, took);
  end
  if (status != 32'h6) begin
    meta_lost_check("flush_status", $sformatf("%s: flush all ends with MAINT_STATUS %08h, expected 00000006",
                                              label, status));
  end
  meta_lost_status_clear();

  // Reads of the line, during the flush and after it
  reads_done = meta_lost_reads;
  wait_cycles(META_LOST_QUIET);
  last_progress = cycle;
  reads_quiet = meta_lost_reads - reads_done;
  if (meta_lost_reads > longint'(limit)) begin
    meta_lost_check("line_reads", $sformatf("%s: %0d reads of metadata line %010h, at most %0d expected",
                                            label, meta_lost_reads, line, limit));
  end
  if (reads_quiet != 0) begin
    meta_lost_check("quiet", $sformatf("%s: %0d reads of metadata line %010h in the %0d cycles after the flush",
                                       label, reads_quiet, line, META_LOST_QUIET));
  end

  // Records and counters
  phase = {"meta lost checks, ", label};
  read_records("meta_lost.record", records);
  read_failed  = 0;
  read_retried = 0;
  gate_hits    = 0;
  foreach (records[i]) begin
    bit same;
    same = (records[i].addr[39:7] == line[39:7]);
    if (same && (int'(records[i].info[27:24]) == SOURCE_AXI_READ) && records[i].info[30]) begin
      read_failed++;
    end else if (same && (int'(records[i].info[27:24]) == SOURCE_AXI_READ)) begin
      read_retried++;
    end else if (same && (int'(records[i].info[27:24]) == META_LOST_SOURCE_GATE) && records[i].info[30]) begin
      gate_hits++;
    end else begin
      meta_lost_check("record", {label, ": record of no failed read of the line: ",
                                 record_text(records[i])});
    end
  end
  if ((read_failed < 1) || (read_failed > 2) || (read_retried > 2 * retry) ||
      (gate_hits > META_LOST_GATE_HITS)) begin
    meta_lost_check("record", $sformatf(
                    "%s: %0d uncorrected and %0d corrected source 7 records and %0d quarantine hits for %010h, expected 1 to 2, at most %0d and at most %0d",
                    label, read_failed, read_retried, gate_hits, line, 2 * retry,
                    META_LOST_GATE_HITS));
  end
  apb_read(REG_CE_COUNT, ce);
  apb_read(REG_UE_COUNT, ue);
  if ((ue > 32'(2 + META_LOST_GATE_HITS)) || (ce > 32'(2 * retry)) ||
      (ue != 32'(read_failed + gate_hits)) || (ce != 32'(read_retried))) begin
    meta_lost_check("count", $sformatf(
                    "%s: CE_COUNT %0d UE_COUNT %0d, expected at most %0d and %0d and equal to the %0d and %0d records",
                    label, ce, ue, 2 * retry, 2 + META_LOST_GATE_HITS, read_retried,
                    read_failed + gate_hits));
  end
  meta_lost_quarantined(slice, line, found, valid);
  if (!found) begin
    meta_lost_check("quarantine", $sformatf(
                    "%s: no entry of slice %0d names metadata line %010h (QUAR_VALID %08h)", label,
                    slice, line, valid));
  end

  // Blocks dropped, so that the reads below need their codes
  meta_lost_command(32'h8000_0004, META_LOST_COMMAND_BOUND, status, took);
  if (status != 32'h2) begin
    meta_lost_check("invalidate", $sformatf("%s: invalidate all ends with MAINT_STATUS %08h after %0d cycles, expected 00000002",
                                            label, status, took));
  end
  meta_lost_status_clear();
  meta_lost_clear_log("invalidate_record", label);

  // Blocks of the other slices return their data
  phase = {"meta lost reads, ", label};
  reads_done = meta_lost_reads;
  foreach (others[i]) begin
    uids.push_back(zb_read(i % CLUSTERS, 3, others[i]));
    owner.push_back(i % CLUSTERS);
  end
  foreach (others[i]) begin
    zb_wait(owner[i], uids[i]);
    if (zb_error(owner[i], uids[i])) begin
      meta_lost_check("other_read", $sformatf("%s: read of %010h answered with an error", label,
                                              others[i]));
    end else if (zb_data(owner[i], uids[i]) != depth_expect[others[i]]) begin
      meta_lost_check("other_read", $sformatf("%s: read of %010h returned other data", label,
                                              others[i]));
    end
  end

  // A written block is never decoded with the code memory still holds
  foreach (written[k]) begin
    int uid;
    uid = zb_read(k % CLUSTERS, 3, written[k]);
    zb_wait(k % CLUSTERS, uid);
    if (zb_error(k % CLUSTERS, uid)) continue;
    data = zb_data(k % CLUSTERS, uid);
    meta_lost_check("later_read", $sformatf("%s: read of %010h whose new code was lost returned %s",
                                            label, written[k],
                                            (data == depth_expect[written[k]]) ? "its new data" :
                                            "other data"));
  end
  wait_all_idle();
  if (meta_lost_reads != reads_done) begin
    meta_lost_check("gate", $sformatf("%s: %0d reads of metadata line %010h for the later reads",
                                      label, meta_lost_reads - reads_done, line));
  end
  records.delete();
  read_records("meta_lost.late_record", records);
  foreach (records[i]) begin
    if ((records[i].addr[39:7] == line[39:7]) && (int'(records[i].info[27:24]) == META_LOST_SOURCE_GATE)) continue;
    meta_lost_check("late_record", {label, ": record after the flush: ", record_text(records[i])});
  end
  if (model.held_errors.size() != 0) begin
    meta_lost_check("model", $sformatf("%s: %0d mismatches, first %s", label,
                                       model.held_errors.size(), model.held_errors[0]));
  end
  model.held_errors.delete();

  // Memory, registers and table back to normal
  meta_lost_port = -1;
  meta_clear_errors(slice);
  apb_write(REG_MEM_RETRY, META_LOST_RETRY_RESET);
  apb_write(REG_MEM_TIMEOUT, META_LOST_TIMEOUT_RESET);
  apb_write(REG_QUAR_BASE + 16'(slice * 256) + 16'h04, 32'h8000_FFFF);
  meta_lost_clear_log("end_record", label);
  if (check_errors.size() != mark) meta_lost_failed++;
  $display("[%0d] META_LOST %-40s %s", cycle, label, (check_errors.size() == mark) ? "PASSED" :
           $sformatf("FAILED (%0d checks)", check_errors.size() - mark));
endtask

task automatic meta_lost_run();
  /*verilator no_inline_task*/
  int n;
  meta_lost_failed = 0;
  model.hold_errors = 1'b1;
  mem_latency(60, 30, 0);
  n = META_LOST_FIRST_SURFACE;
  for (int retry = 0; retry <= 2; retry++) begin
    meta_lost_case(n, n % PORTS, 2'b11, retry);
    meta_lost_case(n + 1, (n + 1) % PORTS, 2'b10, retry);
    n += 2;
  end
  model.hold_errors = 1'b0;
  mem_latency(192, 96, 8);
  $display("meta lost cases failed: %0d of 6", meta_lost_failed);
endtask
